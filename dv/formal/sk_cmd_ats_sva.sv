`include "sk_defs.vh"

module sk_cmd_ats_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [          31:0] cfg_ats_timeout,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic                  m_atsi_valid,
    input logic                  busy,
    input logic [           1:0] state_reg       [ 8],
    input logic [`SK_ITAG_W-1:0] itag_reg        [ 8],
    input logic [          31:0] timer_reg       [ 8],
    input logic [           7:0] outstanding_vec,
    input logic [           7:0] match_vec,
    input logic [           7:0] due_vec,
    input logic [          31:0] quar_reg,
    input logic [           5:0] quar_ticks_reg  [32],
    input logic [           5:0] quarantine_ticks,
    input logic [          31:0] enter_vec,
    input logic                  quar_match,
    input logic [          31:0] period_reg,
    input logic                  tick,
    input logic                  first_reg,
    input logic                  first_run_reg,
    input logic [          31:0] reload_reg,
    input logic [`SK_ITAG_W-1:0] atsc_itag_reg,
    input logic                  atsi_valid_reg,
    input logic [`SK_ITAG_W-1:0] atsi_itag_reg,
    input logic [           2:0] send_reg,
    input logic                  sent,
    input logic [`SK_ITAG_W-1:0] alloc_ptr_reg,
    input logic [          31:0] itag_busy,
    input logic [`SK_ITAG_W-1:0] itag_next
);

  localparam T_SEND = 2'd1;
  localparam T_WAIT = 2'd2;

  // a programmed timeout of 0 acts as 1
  wire [31:0] period = (cfg_ats_timeout == 32'd0) ? 32'd1 : cfg_ats_timeout;
  wire [39:0] period_wide = {8'd0, period};

  wire accept = req_valid && req_ready;
  wire [`SK_ITAG_W-1:0] itag_offset = itag_next - alloc_ptr_reg;

  // allocation
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> !itag_busy[itag_next]);
  for (genvar o = 1; o < 32; o++) begin : g_skip
    a_alloc_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        accept && o[4:0] < itag_offset |-> itag_busy[5'(alloc_ptr_reg + o[4:0])]);
  end

  // completions
  a_one_match :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match_vec));
  a_late_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) quar_match |-> match_vec == 8'd0);

  // request register and first request
  a_send_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      atsi_valid_reg |-> state_reg[send_reg] == T_SEND && itag_reg[send_reg] == atsi_itag_reg);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy == |outstanding_vec);
  a_first_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_reg |-> quar_reg == 32'd0 && outstanding_vec == 8'd0 && !atsi_valid_reg &&
      !m_atsi_valid);
  a_first_run :
  assert property (@(posedge clk) disable iff (!rst_n) first_reg || !first_run_reg);

  // shared timer of eighth periods
  wire [39:0] eighth_wide = {8'd0, ((period - 32'd1) >> 3) + 32'd1};
  a_period_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      first_run_reg ? period_reg <= period : {8'd0, period_reg} < eighth_wide);
  a_reset_first :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n |=> first_reg && reload_reg == 32'd0);
  a_reload :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |=> reload_reg == (period - 32'd1) >> 3);
  a_period_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && !first_reg |=> {8'd0, period_reg} ==
      ($past(
      tick
  ) ? eighth_wide - 40'd1 : {8'd0, $past(
      period_reg
  )} - 40'd1));

  // a quarantine of quarantine_ticks ticks is longer than 4T and at most
  // 4.125T + 29 cycles
  a_ticks_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
      {34'd0, quarantine_ticks - 6'd1} * eighth_wide >= (period_wide << 2));
  a_ticks_few :
  assert property (@(posedge clk) disable iff (!rst_n)
      (({34'd0, quarantine_ticks} * eighth_wide) << 3) <=
      (period_wide << 5) + period_wide + 40'd232);

  for (genvar t = 0; t < 8; t++) begin : g_tracker
    wire outstanding = state_reg[t] == T_SEND || state_reg[t] == T_WAIT;

    // cycles since the handshake
    logic [39:0] wait_age;
    always_ff @(posedge clk) begin
      if (sent && send_reg == t) wait_age <= 40'd0;
      else wait_age <= wait_age + 40'd1;
    end

    a_timer_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_WAIT |-> timer_reg[t] <= period);
    a_not_quarantined :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !quar_reg[itag_reg[t]]);
    a_one_send :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_SEND |-> atsi_valid_reg && send_reg == t);
    a_wait_age :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_WAIT |-> {8'd0, timer_reg[t]} + wait_age == period_wide);
    a_expire_age :
    assert property (@(posedge clk) disable iff (!rst_n) due_vec[t] |-> wait_age == period_wide);
    a_timer_runs :
    assert property (@(posedge clk) disable iff (!rst_n)
        state_reg[t] == T_WAIT ##1 state_reg[t] == T_WAIT |->
        timer_reg[t] == $past(
        timer_reg[t]
    ) - 32'd1);

    for (genvar u = t + 1; u < 8; u++) begin : g_other
      a_timers_distinct :
      assert property (@(posedge clk) disable iff (!rst_n)
          state_reg[t] == T_WAIT && state_reg[u] == T_WAIT |-> timer_reg[t] != timer_reg[u]);
      a_itag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          outstanding && (state_reg[u] == T_SEND || state_reg[u] == T_WAIT) |->
          itag_reg[t] != itag_reg[u]);
    end
  end

  for (genvar i = 0; i < 32; i++) begin : g_itag
    wire  [ 5:0] ticks = quar_ticks_reg[i];
    wire  [39:0] elapsed = {34'd0, quarantine_ticks - ticks} * eighth_wide;

    // cycles and ticks since the itag entered quarantine
    logic [39:0] quar_age;
    logic [ 5:0] seen;
    always_ff @(posedge clk) begin
      if (enter_vec[i]) quar_age <= 40'd0;
      else quar_age <= quar_age + 40'd1;
      if (enter_vec[i]) seen <= 6'd0;
      else if (quar_reg[i] && tick) seen <= seen + 6'd1;
    end
    wire ending = (quar_match && atsc_itag_reg == i) || (tick && ticks == 6'd1);

    a_ticks_seen :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] |-> seen + ticks == quarantine_ticks);
    a_first_tick :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] && seen == 6'd0 |-> quar_age + {8'd0, period_reg} < eighth_wide);
    a_quarantine_kept :
    assert property (@(posedge clk) disable iff (!rst_n) quar_reg[i] && !ending |=> quar_reg[i]);

    a_ticks_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] |-> ticks >= 6'd1 && ticks <= quarantine_ticks);
    a_quarantine_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] |-> quar_age + {8'd0, period_reg} >= elapsed &&
        quar_age + {8'd0, period_reg} - elapsed < eighth_wide);
    a_quarantine_max :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] |-> ((quar_age + 40'd1) << 3) <=
        (period_wide << 5) + period_wide + 40'd232);
    a_quarantine_min :
    assert property (@(posedge clk) disable iff (!rst_n)
        quar_reg[i] && tick && ticks == 6'd1 |-> quar_age >= (period_wide << 2));
  end

  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) due_vec != 8'd0);
  c_late_completion :
  cover property (@(posedge clk) disable iff (!rst_n) quar_match);
  c_expiry :
  cover property (@(posedge clk) disable iff (!rst_n) tick && (quar_reg != 32'd0));
  c_itags_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) &itag_busy);

endmodule

bind sk_cmd_ats sk_cmd_ats_sva u_cmd_ats_sva (.*);
