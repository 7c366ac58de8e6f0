`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_top;
  import sk_ref_pkg::*;
  import sk_tables_pkg::*;
  import sk_tb_pkg::*;

  `include "sk_harness_signals.svh"

  logic reset_seen;
  logic first_cycle;

  initial reset_seen = 1'b0;

  sk_harness harness (.*);

  sk_tb_apb apb (.*);

  // outputs stay quiet in reset and in the first cycle after it
  always @(posedge clk) begin
    reset_seen  <= reset_seen || !rst_n;
    first_cycle <= !rst_n;
    if (reset_seen && (!rst_n || first_cycle) &&
        (s_req_ready || m_rsp_valid || s_rel_ready || m_atsi_valid || s_atsc_ready || arvalid ||
         awvalid || wvalid || rready || bready || pready || irq))
      fail($sformatf(
           {
             "output high %s: s_req_ready %b ",
             "m_rsp_valid %b s_rel_ready %b m_atsi_valid %b s_atsc_ready %b arvalid %b ",
             "awvalid %b wvalid %b rready %b bready %b pready %b irq %b"
           },
           rst_n ? "in the first cycle after reset" :
                     (first_cycle ? "in reset" : "in the first cycle of reset"),
           s_req_ready,
           m_rsp_valid,
           s_rel_ready,
           m_atsi_valid,
           s_atsc_ready,
           arvalid,
           awvalid,
           wvalid,
           rready,
           bready,
           pready,
           irq
           ));
    if (rst_n && !first_cycle && reset_seen && (!s_rel_ready || !s_atsc_ready || !pready))
      fail("s_rel_ready, s_atsc_ready or pready low outside reset");
  end

  `include "sk_tb_tasks.svh"
  `include "sk_tb_tests.svh"
  `include "sk_tb_device_checks.svh"
  `include "sk_tb_request_checks.svh"
  `include "sk_tb_te_disable.svh"
  `include "sk_tb_stream_order.svh"

  string test_name;
  int watchdog_cycles;

  initial begin
    rst_n = 1'b0;
    reset_image();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke_pass_through";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 400000;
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
