`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_race;
  import sk_ref_pkg::*;
  import sk_tables_pkg::*;
  import sk_tb_pkg::*;

  `include "sk_harness_signals.svh"

  sk_harness harness (.*);

  sk_tb_apb apb (.*);

  `include "race_board.svh"
  `include "race_tasks.svh"
  `include "race_pipeline.svh"
  `include "race_rules.svh"
  `include "race_walkers.svh"
  `include "race_fills.svh"
  `include "race_tests.svh"

  string test_name;
  int watchdog_cycles;

  initial begin
    rst_n = 1'b0;
    reset_image();
    if (!$value$plusargs("test=%s", test_name)) test_name = "nested_random_tables";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 600000;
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
