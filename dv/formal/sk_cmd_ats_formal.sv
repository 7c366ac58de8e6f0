`include "sk_defs.vh"

module sk_cmd_ats_formal (
    input logic                   clk,
    input logic                   rst_n,
    input logic [           31:0] cfg_ats_timeout,
    input logic                   req_valid,
    input logic [  `SK_RID_W-1:0] req_rid,
    input logic                   req_pasid_valid,
    input logic [`SK_PASID_W-1:0] req_pasid,
    input logic [   `SK_VA_W-1:0] req_addr,
    input logic [ `SK_SIZE_W-1:0] req_size,
    input logic                   m_atsi_ready,
    input logic                   s_atsc_valid,
    input logic [  `SK_RID_W-1:0] s_atsc_rid,
    input logic [ `SK_ITAG_W-1:0] s_atsc_itag,
    input logic                   ev_ready,
    input logic [            2:0] watch_tracker,
    input logic [            4:0] watch_itag
);

  localparam TRACKERS = 8;
  localparam T_SEND = 2'd1;
  localparam T_WAIT = 2'd2;

  logic                   req_ready;
  logic                   busy;
  logic                   m_atsi_valid;
  logic [  `SK_RID_W-1:0] m_atsi_rid;
  logic                   m_atsi_pasid_valid;
  logic [`SK_PASID_W-1:0] m_atsi_pasid;
  logic [   `SK_VA_W-1:0] m_atsi_addr;
  logic [ `SK_SIZE_W-1:0] m_atsi_size;
  logic [ `SK_ITAG_W-1:0] m_atsi_itag;
  logic                   s_atsc_ready;
  logic                   ev_valid;
  logic [  `SK_RID_W-1:0] ev_rid;
  logic                   ev_pasid_valid;
  logic [`SK_PASID_W-1:0] ev_pasid;
  logic [   `SK_VA_W-1:0] ev_addr;

  sk_cmd_ats dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .req_valid         (req_valid),
      .req_ready         (req_ready),
      .req_rid           (req_rid),
      .req_pasid_valid   (req_pasid_valid),
      .req_pasid         (req_pasid),
      .req_addr          (req_addr),
      .req_size          (req_size),
      .busy              (busy),
      .m_atsi_valid      (m_atsi_valid),
      .m_atsi_ready      (m_atsi_ready),
      .m_atsi_rid        (m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid      (m_atsi_pasid),
      .m_atsi_addr       (m_atsi_addr),
      .m_atsi_size       (m_atsi_size),
      .m_atsi_itag       (m_atsi_itag),
      .s_atsc_valid      (s_atsc_valid),
      .s_atsc_ready      (s_atsc_ready),
      .s_atsc_rid        (s_atsc_rid),
      .s_atsc_itag       (s_atsc_itag),
      .ev_valid          (ev_valid),
      .ev_ready          (ev_ready),
      .ev_rid            (ev_rid),
      .ev_pasid_valid    (ev_pasid_valid),
      .ev_pasid          (ev_pasid),
      .ev_addr           (ev_addr)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // the timeout register is written only while no invalidation is
  // outstanding, and one tracker and one itag are watched closely
  logic [31:0] timeout_last;
  logic [ 2:0] watch_tracker_last;
  logic [ 4:0] watch_itag_last;
  always @(posedge clk) begin
    timeout_last       <= cfg_ats_timeout;
    watch_tracker_last <= watch_tracker;
    watch_itag_last    <= watch_itag;
  end
  always @(*) begin
    if (initialized) begin
      assume (cfg_ats_timeout == timeout_last);
      assume (watch_tracker == watch_tracker_last);
      assume (watch_itag == watch_itag_last);
    end
  end

  // a programmed timeout of 0 acts as 1
  wire [31:0] period = (cfg_ats_timeout == 32'd0) ? 32'd1 : cfg_ats_timeout;
  wire [39:0] period_wide = {8'd0, period};

  wire accept = req_valid && req_ready;

  function automatic logic outstanding(input logic [1:0] state);
    return state == T_SEND || state == T_WAIT;
  endfunction

  // cycles since the watched tracker's handshake and since the watched
  // itag entered quarantine
  logic [39:0] wait_age;
  logic [39:0] quar_age;
  always @(posedge clk) begin
    if (dut.sent && dut.send_reg == watch_tracker) wait_age <= 40'd0;
    else wait_age <= wait_age + 40'd1;
    if (dut.enter_vec[watch_itag]) quar_age <= 40'd0;
    else quar_age <= quar_age + 40'd1;
  end

  wire  [ 1:0] w_state = dut.state_reg[watch_tracker];
  wire  [39:0] w_timer = {8'd0, dut.timer_reg[watch_tracker]};
  wire         q_valid = dut.quar_reg[watch_itag];
  wire  [ 5:0] q_ticks = dut.quar_ticks_reg[watch_itag];

  // a quarantine lasts quarantine_ticks ticks of an eighth of the period,
  // and q_phase is how far the timer has run into the current tick
  wire  [39:0] eighth_wide = {8'd0, ((period - 32'd1) >> 3) + 32'd1};
  wire  [ 5:0] q_total = dut.quarantine_ticks;
  wire  [ 5:0] q_ticks_seen = q_total - q_ticks;
  logic [39:0] q_elapsed;
  always @(*) begin
    q_elapsed = 40'd0;
    for (int e = 1; e <= 33; e++) begin
      if (q_ticks_seen == e[5:0]) q_elapsed = 40'(e) * eighth_wide;
    end
  end
  wire  [39:0] q_phase = quar_age + {8'd0, dut.period_reg} - q_elapsed;

  logic [ 1:0] w_state_last;
  logic [39:0] w_timer_last;
  logic        was_reset;
  always @(posedge clk) begin
    was_reset    <= !rst_n;
    w_state_last <= w_state;
    w_timer_last <= w_timer;
  end

`ifdef SK_FORMAL_OWNERSHIP
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // allocation takes the first itag at or after the pointer that is
      // neither outstanding nor quarantined
      a_alloc_free : assert (!accept || !dut.itag_busy[dut.itag_next]);
      // a completion matches at most one tracker, and never one and a quarantine
      a_one_match : assert ((dut.match_vec & (dut.match_vec - 1'b1)) == '0);
      a_late_dropped : assert (!dut.quar_match || dut.match_vec == '0);
      a_busy : assert (dut.busy == |dut.outstanding_vec);
    end
  end
`endif

  // shared by both groups
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the request register belongs to the one tracker that is sending
      a_send_tracker :
      assert (!dut.atsi_valid_reg ||
                               (dut.state_reg[dut.send_reg] == T_SEND &&
                                dut.itag_reg[dut.send_reg] == dut.atsi_itag_reg));
      // nothing is outstanding or quarantined while the first request waits
      a_first_idle :
      assert (!dut.first_reg ||
                             (dut.quar_reg == '0 && dut.outstanding_vec == '0 &&
                              !dut.atsi_valid_reg && !m_atsi_valid));
      a_first_run : assert (dut.first_reg || !dut.first_run_reg);
    end
  end

`ifdef SK_FORMAL_OWNERSHIP
  for (genvar o = 1; o < 32; o = o + 1) begin : g_skip
    wire [4:0] skipped = dut.alloc_ptr_reg + o[4:0];
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_alloc_order : assert (!(accept && o[4:0] < 5'(dut.itag_next - dut.alloc_ptr_reg)) || dut.itag_busy[skipped]);
      end
    end
  end
`endif

`ifdef SK_FORMAL_WAIT
  // cycles since the first request after reset restarted the period timer
  logic [39:0] first_age;
  logic        first_reg_before;
  always @(posedge clk) begin
    if (dut.first_start) first_age <= 40'd0;
    else first_age <= first_age + 40'd1;
    first_reg_before <= dut.first_reg;
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the first request can be accepted only more than one period after
      // it arrived, so it is presented at least T + 2 cycles after that
      a_first_age :
      assert (!dut.first_run_reg || first_age + {8'd0, dut.period_reg} == period_wide);
      a_first_wait :
      assert (was_reset || !first_reg_before || dut.first_reg || first_age == period_wide + 40'd1);
    end
  end
`endif

`ifdef SK_FORMAL_WAIT
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the watched tracker times out exactly one period after its handshake
      a_wait_age : assert (w_state != T_WAIT || w_timer + wait_age == period_wide);
      a_expire_age : assert (!dut.due_vec[watch_tracker] || wait_age == period_wide);
      a_timer_runs :
      assert (was_reset || w_state != T_WAIT || w_state_last != T_WAIT ||
                             w_timer == w_timer_last - 40'd1);
    end
  end
`endif

`ifdef SK_FORMAL_QUARANTINE
  // ticks since the watched itag entered quarantine, and whether its
  // quarantine could end in the last cycle
  logic [ 5:0] q_seen;
  logic        q_valid_last;
  logic        q_end_last;
  logic        tick_last;
  logic        first_reg_last;
  logic [31:0] period_reg_last;
  always @(posedge clk) begin
    if (dut.enter_vec[watch_itag]) q_seen <= 6'd0;
    else if (q_valid && dut.tick) q_seen <= q_seen + 6'd1;
    q_valid_last <= q_valid;
    q_end_last       <= (dut.quar_match && dut.atsc_itag_reg == watch_itag) ||
        (dut.tick && q_ticks == 6'd1);
    tick_last <= dut.tick;
    first_reg_last <= dut.first_reg;
    period_reg_last <= dut.period_reg;
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the shared timer ticks every eighth of a period, rounded up
      a_period_bound :
      assert (dut.first_run_reg ? dut.period_reg <= period : {8'd0, dut.period_reg} < eighth_wide);
      a_reload : assert (dut.reload_reg == (was_reset ? 32'd0 : (period - 32'd1) >> 3));
      a_reset_first : assert (!was_reset || dut.first_reg);
      a_period_runs :
      assert (was_reset || first_reg_last ||
                              ({8'd0, dut.period_reg} == (tick_last ? eighth_wide - 40'd1 :
                                                           {8'd0, period_reg_last} - 40'd1)));
      // the watched itag's first tick comes within an eighth of a period, and
      // its quarantine ends only at its last tick or its late completion
      a_ticks_bound : assert (!q_valid || (q_ticks >= 6'd1 && q_ticks <= q_total));
      a_ticks_seen : assert (!q_valid || q_seen + q_ticks == q_total);
      a_first_tick :
      assert (!(q_valid && q_seen == 6'd0) || quar_age + {8'd0, dut.period_reg} < eighth_wide);
      a_quarantine_kept : assert (was_reset || !q_valid_last || q_valid || q_end_last);
      // so the quarantine is longer than 4T and at most 4.125T + 29 cycles
      a_ticks_enough : assert ({34'd0, q_total - 6'd1} * eighth_wide >= (period_wide << 2));
      a_ticks_few :
      assert ((({34'd0, q_total} * eighth_wide) << 3) <=
                            (period_wide << 5) + period_wide + 40'd232);
    end
  end
`endif

`ifdef SK_FORMAL_QUARANTINE_CYCLES
  // the same bounds counted in cycles, for timeouts up to 4095 only, because
  // the solver did not finish in 15 minutes for every timeout
  always @(*) assume (cfg_ats_timeout <= 32'd4095);
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      a_period_bound :
      assert (dut.first_run_reg ? dut.period_reg <= period : {8'd0, dut.period_reg} < eighth_wide);
      a_reload : assert (dut.reload_reg == (was_reset ? 32'd0 : (period - 32'd1) >> 3));
      a_reset_first : assert (!was_reset || dut.first_reg);
      a_ticks_bound : assert (!q_valid || (q_ticks >= 6'd1 && q_ticks <= q_total));
      a_quarantine_phase :
      assert (!q_valid ||
                                   (quar_age + {8'd0, dut.period_reg} >= q_elapsed &&
                                    q_phase < eighth_wide));
      a_quarantine_max :
      assert (!q_valid || ((quar_age + 40'd1) << 3) <= (period_wide << 5) + period_wide + 40'd232);
      a_quarantine_min :
      assert (!(q_valid && dut.tick && q_ticks == 6'd1) || quar_age >= (period_wide << 2));
    end
  end
`endif

`ifdef SK_FORMAL_COVER
  // the proofs are not vacuous: a timeout, an expiry and a dropped late
  // completion are reached from reset
  always @(*) assume (cfg_ats_timeout <= 32'd2);
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_timeout : cover (dut.due_vec[watch_tracker]);
      c_expiry : cover (q_valid && dut.tick && q_ticks == 6'd1);
      c_late_completion : cover (dut.quar_match);
    end
  end
`endif

  genvar t, u;
  for (t = 0; t < TRACKERS; t = t + 1) begin : g_tracker
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_one_send :
        assert (dut.state_reg[t] != T_SEND || (dut.atsi_valid_reg && dut.send_reg == t));
      end
    end
`ifdef SK_FORMAL_OWNERSHIP
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        // an outstanding itag is never quarantined, and only one tracker sends
        a_not_quarantined :
        assert (!outstanding(dut.state_reg[t]) || !dut.quar_reg[dut.itag_reg[t]]);
      end
    end
    for (u = t + 1; u < TRACKERS; u = u + 1) begin : g_other
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          a_itag_unique :
          assert (!(outstanding(
              dut.state_reg[t]
          ) && outstanding(
              dut.state_reg[u]
          ) && dut.itag_reg[t] == dut.itag_reg[u]));
        end
      end
    end
`endif
`ifdef SK_FORMAL_WAIT
    // handshakes are one a cycle, so no two trackers are due together
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_timer_bound : assert (dut.state_reg[t] != T_WAIT || dut.timer_reg[t] <= period);
      end
    end
    for (u = t + 1; u < TRACKERS; u = u + 1) begin : g_timers
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          a_timers_distinct :
          assert (!(dut.state_reg[t] == T_WAIT && dut.state_reg[u] == T_WAIT &&
                    dut.timer_reg[t] == dut.timer_reg[u]));
        end
      end
    end
`endif
  end

endmodule
