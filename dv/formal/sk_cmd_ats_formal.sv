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
    input logic                   ev_ready
);

  localparam TRACKERS = 8;
  localparam T_FREE = 2'd0;
  localparam T_WAIT = 2'd2;
  localparam T_QUAR = 2'd3;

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

  // the timeout register is written only while no invalidation is outstanding
  logic [31:0] timeout_last;
  always @(posedge clk) timeout_last <= cfg_ats_timeout;
  always @(*) if (initialized) assume (cfg_ats_timeout == timeout_last);

  // a programmed timeout of 0 acts as 1
  wire [31:0] period = (cfg_ats_timeout == 32'd0) ? 32'd1 : cfg_ats_timeout;

  wire accept = req_valid && req_ready;

  // previous state and timer of each tracker
  logic [ 1:0] state_last[TRACKERS];
  logic [33:0] timer_last[TRACKERS];
  logic        was_reset;

  always @(posedge clk) begin
    was_reset <= !rst_n;
    for (int k = 0; k < TRACKERS; k++) begin
      state_last[k] <= dut.state_reg[k];
      timer_last[k] <= dut.timer_reg[k];
    end
  end

`ifdef SK_FORMAL_OWNERSHIP
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // a new itag is never one that a tracker holds
      a_alloc_free : assert (!accept || !dut.itag_busy[dut.itag_next]);
      // a completion frees at most one tracker
      a_one_match : assert ((dut.match_vec & (dut.match_vec - 1'b1)) == '0);
    end
  end
`endif

  genvar t, u;
  for (t = 0; t < TRACKERS; t = t + 1) begin : g_tracker
    wire held = !dut.free_vec[t];
    wire waiting = dut.state_reg[t] == T_WAIT;
    wire quarantined = dut.state_reg[t] == T_QUAR;
    wire stayed = !was_reset && state_last[t] == dut.state_reg[t];

`ifdef SK_FORMAL_TIMERS
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        // a wait ends within one timeout period and a quarantine within four
        a_wait_bound : assert (!waiting || dut.timer_reg[t] <= {2'b00, period});
        a_quarantine_bound : assert (!quarantined || dut.timer_reg[t] <= {period, 2'b00});
        a_timer_runs : assert (!(stayed && (waiting || quarantined)) ||
                               dut.timer_reg[t] == timer_last[t] - 1'b1);
      end
    end
`endif

`ifdef SK_FORMAL_OWNERSHIP
    for (u = t + 1; u < TRACKERS; u = u + 1) begin : g_other
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // exclusive ownership of itags
          a_itag_unique : assert (!(held && !dut.free_vec[u] && dut.itag_reg[t] == dut.itag_reg[u]));
        end
      end
    end
`endif
  end

endmodule
