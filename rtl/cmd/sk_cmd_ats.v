`include "sk_defs.vh"

module sk_cmd_ats (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [           31:0] cfg_ats_timeout,
    input  wire                   req_valid,
    output wire                   req_ready,
    input  wire [  `SK_RID_W-1:0] req_rid,
    input  wire                   req_pasid_valid,
    input  wire [`SK_PASID_W-1:0] req_pasid,
    input  wire [   `SK_VA_W-1:0] req_addr,
    input  wire [ `SK_SIZE_W-1:0] req_size,
    output wire                   busy,
    output wire                   m_atsi_valid,
    input  wire                   m_atsi_ready,
    output wire [  `SK_RID_W-1:0] m_atsi_rid,
    output wire                   m_atsi_pasid_valid,
    output wire [`SK_PASID_W-1:0] m_atsi_pasid,
    output wire [   `SK_VA_W-1:0] m_atsi_addr,
    output wire [ `SK_SIZE_W-1:0] m_atsi_size,
    output wire [ `SK_ITAG_W-1:0] m_atsi_itag,
    input  wire                   s_atsc_valid,
    output wire                   s_atsc_ready,
    input  wire [  `SK_RID_W-1:0] s_atsc_rid,
    input  wire [ `SK_ITAG_W-1:0] s_atsc_itag,
    output wire                   ev_valid,
    input  wire                   ev_ready,
    output wire [  `SK_RID_W-1:0] ev_rid,
    output wire                   ev_pasid_valid,
    output wire [`SK_PASID_W-1:0] ev_pasid,
    output wire [   `SK_VA_W-1:0] ev_addr
);

  localparam TRACKERS = 8;
  localparam TRK_W = 3;
  localparam ITAGS = 1 << `SK_ITAG_W;
  localparam VA_PAGE_W = `SK_VA_W - `SK_VPN_W;

  // a quarantine lasts 32 ticks of an eighth of the period, or 4T ticks of
  // one cycle for timeouts below 8, and one tick more because the first tick
  // can come in the cycle after the timeout
  localparam TICK_W = 6;
  localparam TICKS_FULL = 6'd33;

  localparam T_FREE = 2'd0;
  localparam T_SEND = 2'd1;
  localparam T_WAIT = 2'd2;
  localparam T_LOG = 2'd3;

  // trackers
  reg [1:0] state_reg[0:TRACKERS-1];
  reg [`SK_ITAG_W-1:0] itag_reg[0:TRACKERS-1];
  reg [`SK_RID_W-1:0] rid_reg[0:TRACKERS-1];
  reg pasid_valid_reg[0:TRACKERS-1];
  reg [`SK_PASID_W-1:0] pasid_reg[0:TRACKERS-1];
  reg [`SK_VPN_W-1:0] vpn_reg[0:TRACKERS-1];
  reg [31:0] timer_reg[0:TRACKERS-1];

  // quarantined itags
  reg [ITAGS-1:0] quar_reg;
  reg [`SK_RID_W-1:0] quar_rid_reg[0:ITAGS-1];
  reg [TICK_W-1:0] quar_ticks_reg[0:ITAGS-1];

  // shared timer of eighth periods
  reg [31:0] period_reg;

  // request out
  reg atsi_valid_reg;
  reg [`SK_RID_W-1:0] atsi_rid_reg;
  reg atsi_pasid_valid_reg;
  reg [`SK_PASID_W-1:0] atsi_pasid_reg;
  reg [`SK_VA_W-1:0] atsi_addr_reg;
  reg [`SK_SIZE_W-1:0] atsi_size_reg;
  reg [`SK_ITAG_W-1:0] atsi_itag_reg;
  reg [TRK_W-1:0] send_reg;

  // completions in
  reg ready_reg;
  reg atsc_valid_reg;
  reg [`SK_RID_W-1:0] atsc_rid_reg;
  reg [`SK_ITAG_W-1:0] atsc_itag_reg;

  // allocation
  reg [`SK_ITAG_W-1:0] alloc_ptr_reg;
  reg first_reg;
  reg first_run_reg;

  reg [TRACKERS-1:0] free_vec;
  reg [TRACKERS-1:0] outstanding_vec;
  reg [TRACKERS-1:0] log_vec;
  reg [TRACKERS-1:0] match_vec;
  reg [TRACKERS-1:0] due_vec;
  reg [ITAGS-1:0] held_vec;
  reg [ITAGS-1:0] enter_vec;
  reg [TRK_W-1:0] free_pick;
  reg [TRK_W-1:0] event_pick;
  integer t;
  integer i;

  // a programmed timeout of 0 acts as 1
  wire [31:0] timeout_period = (cfg_ats_timeout == 32'd0) ? 32'd1 : cfg_ats_timeout;
  wire tick = (period_reg == 32'd0);

  // an eighth of the period rounded up, reloaded as that less one from a
  // register, which is right from the second cycle after reset
  reg [31:0] reload_reg;
  wire short_period = (timeout_period < 32'd8);
  wire [TICK_W-1:0] quarantine_ticks = short_period ? {1'b0, timeout_period[2:0], 2'b01} : TICKS_FULL;

  always @* begin
    held_vec = {ITAGS{1'b0}};
    for (t = 0; t < TRACKERS; t = t + 1) begin
      free_vec[t] = (state_reg[t] == T_FREE);
      outstanding_vec[t] = (state_reg[t] == T_SEND) || (state_reg[t] == T_WAIT);
      log_vec[t] = (state_reg[t] == T_LOG);
      match_vec[t] = atsc_valid_reg && (state_reg[t] == T_WAIT) &&
          (itag_reg[t] == atsc_itag_reg) && (rid_reg[t] == atsc_rid_reg);
      due_vec[t] = (state_reg[t] == T_WAIT) && !match_vec[t] && (timer_reg[t] == 32'd0);
      if (outstanding_vec[t]) begin
        held_vec[itag_reg[t]] = 1'b1;
      end
    end
  end

  // every due tracker times out in the same cycle. Their itags differ, so
  // each quarantine entry takes the rid of the one tracker holding its itag.
  reg [`SK_RID_W-1:0] enter_rid[0:ITAGS-1];
  always @* begin
    for (i = 0; i < ITAGS; i = i + 1) begin
      enter_vec[i] = 1'b0;
      enter_rid[i] = {`SK_RID_W{1'b0}};
      for (t = 0; t < TRACKERS; t = t + 1) begin
        if (due_vec[t] && (itag_reg[t] == i[`SK_ITAG_W-1:0])) begin
          enter_vec[i] = 1'b1;
          enter_rid[i] = enter_rid[i] | rid_reg[t];
        end
      end
    end
  end

  // a late completion ends its quarantine and is dropped
  wire quar_match = atsc_valid_reg && quar_reg[atsc_itag_reg] &&
      (quar_rid_reg[atsc_itag_reg] == atsc_rid_reg);

  wire [ITAGS-1:0] itag_busy = held_vec | quar_reg;

  // lowest free tracker and lowest pending event
  always @* begin
    free_pick  = {TRK_W{1'b0}};
    event_pick = {TRK_W{1'b0}};
    for (t = TRACKERS - 1; t >= 0; t = t - 1) begin
      if (free_vec[t]) begin
        free_pick = t[TRK_W-1:0];
      end
      if (log_vec[t]) begin
        event_pick = t[TRK_W-1:0];
      end
    end
  end

  // next itag at or after the pointer that is neither held nor quarantined.
  // The lowest set bit is isolated with x & -x and encoded by or trees, to
  // keep the allocation path short of a 32-deep priority chain.
  wire [ITAGS-1:0] itag_free = ~itag_busy;
  wire [ITAGS-1:0] itag_at_or_after = {ITAGS{1'b1}} << alloc_ptr_reg;
  wire [ITAGS-1:0] itag_free_ahead = itag_free & itag_at_or_after;
  wire [ITAGS-1:0] itag_ahead_low = itag_free_ahead & (~itag_free_ahead + 1'b1);
  wire [ITAGS-1:0] itag_any_low = itag_free & (~itag_free + 1'b1);
  reg [`SK_ITAG_W-1:0] itag_ahead_pick;
  reg [`SK_ITAG_W-1:0] itag_any_pick;
  always @* begin
    itag_ahead_pick = {`SK_ITAG_W{1'b0}};
    itag_any_pick   = {`SK_ITAG_W{1'b0}};
    for (t = 0; t < ITAGS; t = t + 1) begin
      itag_ahead_pick = itag_ahead_pick | ({`SK_ITAG_W{itag_ahead_low[t]}} & t[`SK_ITAG_W-1:0]);
      itag_any_pick   = itag_any_pick | ({`SK_ITAG_W{itag_any_low[t]}} & t[`SK_ITAG_W-1:0]);
    end
  end
  wire [`SK_ITAG_W-1:0] itag_next = (|itag_free_ahead) ? itag_ahead_pick : itag_any_pick;

  wire accept = req_valid && req_ready;
  wire sent = atsi_valid_reg && m_atsi_ready;
  wire event_taken = ev_valid && ev_ready;
  wire first_start = first_reg && !first_run_reg && req_valid;

  assign req_ready = !first_reg && (|free_vec) && !(&itag_busy) && !atsi_valid_reg;

  // the first request after reset loads the whole period, not an eighth,
  // and waits for that tick, so that late completions of itags issued
  // before the reset cannot match it. Nothing is quarantined at that time.
  always @(posedge clk) begin
    if (!rst_n) begin
      reload_reg    <= 32'd0;
      period_reg    <= 32'd0;
      first_reg     <= 1'b1;
      first_run_reg <= 1'b0;
    end else begin
      reload_reg <= (cfg_ats_timeout == 32'd0) ? 32'd0 : (cfg_ats_timeout - 32'd1) >> 3;
      // a lowered timeout cuts the running tick short, so that a quarantine
      // that starts after the change is not stretched by an old long tick
      if (first_start) begin
        period_reg <= timeout_period;
      end else if (tick || (!first_run_reg && (period_reg > reload_reg))) begin
        period_reg <= reload_reg;
      end else begin
        period_reg <= period_reg - 32'd1;
      end

      if (first_start) begin
        first_run_reg <= 1'b1;
      end else if (first_run_reg && tick) begin
        first_reg     <= 1'b0;
        first_run_reg <= 1'b0;
      end
    end
  end

  // request register
  always @(posedge clk) begin
    if (!rst_n) begin
      atsi_valid_reg       <= 1'b0;
      atsi_rid_reg         <= {`SK_RID_W{1'b0}};
      atsi_pasid_valid_reg <= 1'b0;
      atsi_pasid_reg       <= {`SK_PASID_W{1'b0}};
      atsi_addr_reg        <= {`SK_VA_W{1'b0}};
      atsi_size_reg        <= {`SK_SIZE_W{1'b0}};
      atsi_itag_reg        <= {`SK_ITAG_W{1'b0}};
      send_reg             <= {TRK_W{1'b0}};
      alloc_ptr_reg        <= {`SK_ITAG_W{1'b0}};
    end else if (accept) begin
      atsi_valid_reg       <= 1'b1;
      atsi_rid_reg         <= req_rid;
      atsi_pasid_valid_reg <= req_pasid_valid;
      atsi_pasid_reg       <= req_pasid;
      atsi_addr_reg        <= req_addr;
      atsi_size_reg        <= req_size;
      atsi_itag_reg        <= itag_next;
      send_reg             <= free_pick;
      alloc_ptr_reg        <= itag_next + 1'b1;
    end else if (sent) begin
      atsi_valid_reg <= 1'b0;
    end
  end

  // completion register
  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg      <= 1'b0;
      atsc_valid_reg <= 1'b0;
      atsc_rid_reg   <= {`SK_RID_W{1'b0}};
      atsc_itag_reg  <= {`SK_ITAG_W{1'b0}};
    end else begin
      ready_reg      <= 1'b1;
      atsc_valid_reg <= s_atsc_valid && s_atsc_ready;
      atsc_rid_reg   <= s_atsc_rid;
      atsc_itag_reg  <= s_atsc_itag;
    end
  end

  // tracker fields
  always @(posedge clk) begin
    if (accept) begin
      itag_reg[free_pick]        <= itag_next;
      rid_reg[free_pick]         <= req_rid;
      pasid_valid_reg[free_pick] <= req_pasid_valid;
      pasid_reg[free_pick]       <= req_pasid;
      vpn_reg[free_pick]         <= req_addr[`SK_VA_W-1:VA_PAGE_W];
    end
  end

  // tracker state and timeout
  always @(posedge clk) begin
    if (!rst_n) begin
      for (t = 0; t < TRACKERS; t = t + 1) begin
        state_reg[t] <= T_FREE;
        timer_reg[t] <= 32'd0;
      end
    end else begin
      for (t = 0; t < TRACKERS; t = t + 1) begin
        case (state_reg[t])
          T_FREE: begin
            if (accept && (free_pick == t[TRK_W-1:0])) begin
              state_reg[t] <= T_SEND;
            end
          end
          T_SEND: begin
            if (sent && (send_reg == t[TRK_W-1:0])) begin
              state_reg[t] <= T_WAIT;
              timer_reg[t] <= timeout_period;
            end
          end
          T_WAIT: begin
            if (match_vec[t]) begin
              state_reg[t] <= T_FREE;
            end else if (due_vec[t]) begin
              state_reg[t] <= T_LOG;
            end else if (timer_reg[t] != 32'd0) begin
              timer_reg[t] <= timer_reg[t] - 32'd1;
            end
          end
          default: begin
            if (event_taken && (event_pick == t[TRK_W-1:0])) begin
              state_reg[t] <= T_FREE;
            end
          end
        endcase
      end
    end
  end

  // quarantine, ended by the late completion or the last tick
  always @(posedge clk) begin
    if (!rst_n) begin
      quar_reg <= {ITAGS{1'b0}};
      for (i = 0; i < ITAGS; i = i + 1) begin
        quar_ticks_reg[i] <= {TICK_W{1'b0}};
      end
    end else begin
      for (i = 0; i < ITAGS; i = i + 1) begin
        if (enter_vec[i]) begin
          quar_reg[i]       <= 1'b1;
          quar_ticks_reg[i] <= quarantine_ticks;
        end else if (quar_reg[i]) begin
          if (quar_match && (atsc_itag_reg == i[`SK_ITAG_W-1:0])) begin
            quar_reg[i] <= 1'b0;
          end else if (tick && (quar_ticks_reg[i] == 6'd1)) begin
            quar_reg[i] <= 1'b0;
          end
          if (tick) begin
            quar_ticks_reg[i] <= quar_ticks_reg[i] - 6'd1;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < ITAGS; i = i + 1) begin
      if (enter_vec[i]) begin
        quar_rid_reg[i] <= enter_rid[i];
      end
    end
  end

  assign busy               = |outstanding_vec;

  assign m_atsi_valid       = atsi_valid_reg;
  assign m_atsi_rid         = atsi_rid_reg;
  assign m_atsi_pasid_valid = atsi_pasid_valid_reg;
  assign m_atsi_pasid       = atsi_pasid_reg;
  assign m_atsi_addr        = atsi_addr_reg;
  assign m_atsi_size        = atsi_size_reg;
  assign m_atsi_itag        = atsi_itag_reg;
  assign s_atsc_ready       = ready_reg;

  assign ev_valid           = |log_vec;
  assign ev_rid             = rid_reg[event_pick];
  assign ev_pasid_valid     = pasid_valid_reg[event_pick];
  assign ev_pasid           = pasid_reg[event_pick];
  assign ev_addr            = {vpn_reg[event_pick], {VA_PAGE_W{1'b0}}};

endmodule
