`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_sys;
  import sk_ref_pkg::*;
  import sk_tables_pkg::*;
  import sk_tb_pkg::*;

  `include "sk_harness_signals.svh"

  sk_harness harness (.*);

  sk_sys_apb apb (.*);

  `include "sk_tb_tasks.svh"
  `include "sys_monitor.svh"
  `include "sys_common.svh"
  `include "sys_ats.svh"
  `include "sys_regs.svh"
  `include "sys_fault.svh"
  `include "sys_perf.svh"
  `include "sys_reset.svh"
  `include "sys_walk_cache.svh"
  `include "sys_ats_silent.svh"
  `include "sys_axi_unexpected.svh"
  `include "sys_event_merge.svh"
  `include "sys_event_error.svh"

  string test_name;
  int watchdog_cycles;

  task automatic run_sys_test(string name);
    case (name)
      "translated_without_ats": test_translated_without_ats();
      "ats_answers": test_ats_answers();
      "ats_write_before_completion": test_ats_write_before_completion();
      "completion_wait_release_order": test_completion_wait_release_order();
      "ats_invalidation_timeout": test_ats_invalidation_timeout();
      "ats_completion_timeout_race": test_ats_completion_timeout_race();
      "ats_reset_outstanding": test_ats_reset_outstanding();
      "register_access": test_register_access();
      "msi_interrupts": test_msi_interrupts();
      "cwait_interrupt_ring_full": test_cwait_interrupt_ring_full();
      "fault_containment": test_fault_containment();
      "fault_isolation_one_read": test_fault_isolation(0);
      "fault_isolation_two_read": test_fault_isolation(1);
      "fault_isolation_hostile": test_fault_isolation(2);
      "throughput_all_hit": test_throughput_all_hit();
      "throughput_shared_iova": test_throughput_shared_iova();
      "reset_mid_traffic": test_reset_mid_traffic();
      "walk_cache_domain_invalidate": test_walk_cache_domain_invalidate();
      "ats_silent_device": test_ats_silent_device();
      "axi_unexpected_response": test_axi_unexpected_response();
      "event_merge": test_event_merge();
      "event_write_error": test_event_write_error();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    rst_n = 1'b0;
    reset_image();
    if (!$value$plusargs("test=%s", test_name)) test_name = "register_access";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 300000;
    run_sys_test(test_name);
    check_counts();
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
