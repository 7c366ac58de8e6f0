`include "sk_defs.vh"

module sk_cmd_ats_tracker_sva (
    input wire clk,
    input wire rst_n,

    input wire                  ev_valid,
    input wire                  ev_ready,
    input wire [           1:0] state_reg    [0:7],
    input wire [           7:0] match_vec,
    input wire [           7:0] due_vec,
    input wire [           2:0] event_pick,
    input wire                  quar_match,
    input wire [          31:0] quar_reg,
    input wire [`SK_ITAG_W-1:0] atsc_itag_reg
);

  localparam T_WAIT = 2'd2;
  localparam T_LOG = 2'd3;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // a late completion is dropped and ends its quarantine
  a_late_dropped :
  assert property (quar_match |-> match_vec == 8'd0);
  a_late_ends_quarantine :
  assert property (quar_match |=> !quar_reg[$past(atsc_itag_reg)]);

  for (genvar t = 0; t < 8; t++) begin : g_tracker
    wire handed_over = ev_valid && ev_ready && (event_pick == t);

    // no tracker times out late, whatever ATS_TIMEOUT did since its handshake
    a_due_times_out :
    assert property (due_vec[t] |=> state_reg[t] == T_LOG);

    // a timed-out tracker matches nothing and keeps its event until taken
    a_timed_out_no_match :
    assert property (state_reg[t] == T_LOG |-> !match_vec[t]);
    a_event_kept :
    assert property (state_reg[t] == T_LOG && !handed_over |=> state_reg[t] == T_LOG);
    a_due_waiting :
    assert property (due_vec[t] |-> state_reg[t] == T_WAIT);
  end

  c_trackers_due_together :
  cover property ($countones(due_vec) > 1);

endmodule

bind sk_cmd_ats sk_cmd_ats_tracker_sva u_tracker_sva (.*);
