`include "sk_defs.vh"

module sk_cmd_ats_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          31:0] cfg_ats_timeout,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [           1:0] state_reg      [8],
    input logic [`SK_ITAG_W-1:0] itag_reg       [8],
    input logic [          33:0] timer_reg      [8],
    input logic [           7:0] free_vec,
    input logic [           7:0] match_vec,
    input logic [          31:0] itag_busy,
    input logic [`SK_ITAG_W-1:0] itag_next
);

  localparam T_WAIT = 2'd2;
  localparam T_QUAR = 2'd3;

  // a programmed timeout of 0 acts as 1
  wire [31:0] period = (cfg_ats_timeout == 32'd0) ? 32'd1 : cfg_ats_timeout;

  wire accept = req_valid && req_ready;

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !itag_busy[itag_next]);
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_vec));

  genvar t, u;
  for (t = 0; t < 8; t = t + 1) begin : g_tracker
    a_wait_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_WAIT |-> timer_reg[t] <= {2'b00, period});
    a_quarantine_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_QUAR |-> timer_reg[t] <= {period, 2'b00});
    a_timer_runs :
    assert property (@(posedge clk) disable iff (!rst_n)
        (state_reg[t] == T_WAIT || state_reg[t] == T_QUAR) ##1 state_reg[t] == $past(state_reg[t])
        |-> timer_reg[t] == $past(timer_reg[t]) - 1'b1);
    c_timeout :
    cover property (@(posedge clk) disable iff (!rst_n) state_reg[t] == T_QUAR);

    for (u = t + 1; u < 8; u = u + 1) begin : g_other
      a_itag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          !free_vec[t] && !free_vec[u] |-> itag_reg[t] != itag_reg[u]);
    end
  end

endmodule

bind sk_cmd_ats sk_cmd_ats_sva u_cmd_ats_sva (.*);
