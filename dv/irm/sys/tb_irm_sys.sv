`timescale 1ns / 1ps
module tb_irm_sys;
  import sk_irm_tb_pkg::*;
  import sk_irm_ref_pkg::*;

  logic clk;
  logic rst_n;

  sk_irm_harness harness (.*);

  `include "sk_irm_tb_board.svh"
  `include "sk_irm_tb_tasks.svh"
  `include "sk_irm_sys_probe.svh"
  `include "sk_irm_sys_races.svh"
  `include "sk_irm_sys_posting.svh"
  `include "sk_irm_sys_storms.svh"
  `include "sk_irm_sys_reset.svh"
  `include "sk_irm_sys_random.svh"

  string test_name;
  longint watchdog_cycles;
  string names[$];
  int chosen = -1;
  bit test_over;

  // A process for each test: one dispatcher calling every test compiles into a
  // single function too large for the coverage build.

  initial begin
    wait (chosen == 0);
    test_fill_replay_invalidate();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 1);
    test_invalidation_between_read_and_fill();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 2);
    test_inv_race_fill();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 3);
    test_inv_race_replay();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 4);
    test_inv_race_all();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 5);
    test_table_read_error_coalesced();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 6);
    test_post_words_slow_load();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 7);
    test_post_load_error_other_word();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 8);
    test_atomic_error_pending();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 9);
    test_atomic_error_control();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 10);
    test_urgent_under_sn();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 11);
    test_migration_between_atomics();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 12);
    test_sn_change_between_atomics();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 13);
    test_completion_wait_slow_postings();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 14);
    test_full_log_completion_interrupt();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 15);
    test_storm_not_present();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 16);
    test_storm_beyond_table();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 17);
    test_storm_other_device();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 18);
    test_contain_cycling();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 19);
    test_contain_below_threshold();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 20);
    test_reset_alone();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 21);
    test_reset_mid_traffic_first_cycle();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 22);
    test_reset_contained_device();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 23);
    test_remap_throughput_64();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 24);
    test_hit_latency();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 25);
    test_post_throughput_64();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 26);
    test_isolation_fault_single();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 27);
    test_isolation_fault_cycling();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 28);
    test_posted_storm_isolation();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 29);
    test_random();
    test_over = 1'b1;
  end

  initial begin
    wait (chosen == 30);
    test_remap_throughput_rid_handles();
    test_over = 1'b1;
  end

  initial begin
    names = '{"fill_replay_invalidate", "invalidation_between_read_and_fill", "inv_race_fill",
              "inv_race_replay", "inv_race_all", "table_read_error_coalesced",
              "post_words_slow_load", "post_load_error_other_word", "atomic_error_pending",
              "atomic_error_control", "urgent_under_sn", "migration_between_atomics",
              "sn_change_between_atomics", "completion_wait_slow_postings",
              "full_log_completion_interrupt", "storm_not_present", "storm_beyond_table",
              "storm_other_device", "contain_cycling", "contain_below_threshold", "reset_alone",
              "reset_mid_traffic_first_cycle", "reset_contained_device", "remap_throughput_64",
              "hit_latency", "post_throughput_64", "isolation_fault_single",
              "isolation_fault_cycling", "posted_storm_isolation", "random",
              "remap_throughput_rid_handles"};
    rst_n = 1'b0;
    if (!$value$plusargs("test=%s", test_name)) test_name = "fill_replay_invalidate";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 3_000_000;
    void'($value$plusargs("trace=%d", trace_handle));
    foreach (names[i]) if (names[i] == test_name) chosen = i;
    if (chosen < 0) $fatal(1, "unknown test %s", test_name);
    wait (test_over);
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
