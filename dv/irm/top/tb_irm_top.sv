`timescale 1ns / 1ps
module tb_irm_top;
  import sk_irm_tb_pkg::*;
  import sk_irm_ref_pkg::*;

  logic clk;
  logic rst_n;

  sk_irm_harness harness (.*);

  `include "sk_irm_tb_board.svh"
  `include "sk_irm_tb_tasks.svh"
  `include "sk_irm_tb_tests.svh"

  string test_name;
  int watchdog_cycles;

  initial begin
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2000000;
    void'($value$plusargs("trace=%d", trace_handle));
    run_test(test_name);
    if (errors != 0) $fatal(1, "test %s: %0d errors", test_name, errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    wait (cycle > 0);
    wait (cycle >= watchdog_cycles);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
