`include "sk_defs.vh"

module sk_csr_axi (
    input  wire                      clk,
    input  wire                      rst_n,
    output wire [  `SK_AXI_ID_W-1:0] m_axi_awid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [               7:0] m_axi_awlen,
    output wire [               2:0] m_axi_awsize,
    output wire [               1:0] m_axi_awburst,
    output wire                      m_axi_awvalid,
    input  wire                      m_axi_awready,
    output wire [`SK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`SK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                      m_axi_wlast,
    output wire                      m_axi_wvalid,
    input  wire                      m_axi_wready,
    input  wire [  `SK_AXI_ID_W-1:0] m_axi_bid,
    input  wire [               1:0] m_axi_bresp,
    input  wire                      m_axi_bvalid,
    output wire                      m_axi_bready,
    output wire [  `SK_AXI_ID_W-1:0] m_axi_arid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [               7:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    input  wire [  `SK_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`SK_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire                      ptw_ar_valid,
    output wire                      ptw_ar_ready,
    input  wire [  `SK_AXI_ID_W-1:0] ptw_ar_id,
    input  wire [`SK_AXI_ADDR_W-1:0] ptw_ar_addr,
    input  wire [               1:0] ptw_ar_len,
    input  wire                      ctx_ar_valid,
    output wire                      ctx_ar_ready,
    input  wire [  `SK_AXI_ID_W-1:0] ctx_ar_id,
    input  wire [`SK_AXI_ADDR_W-1:0] ctx_ar_addr,
    input  wire [               1:0] ctx_ar_len,
    input  wire                      cmd_ar_valid,
    output wire                      cmd_ar_ready,
    input  wire [  `SK_AXI_ID_W-1:0] cmd_ar_id,
    input  wire [`SK_AXI_ADDR_W-1:0] cmd_ar_addr,
    input  wire [               1:0] cmd_ar_len,
    input  wire                      cmd_aw_valid,
    output wire                      cmd_aw_ready,
    input  wire [  `SK_AXI_ID_W-1:0] cmd_aw_id,
    input  wire [`SK_AXI_ADDR_W-1:0] cmd_aw_addr,
    input  wire [`SK_AXI_DATA_W-1:0] cmd_aw_data,
    input  wire [`SK_AXI_STRB_W-1:0] cmd_aw_strb,
    input  wire                      evt_aw_valid,
    output wire                      evt_aw_ready,
    input  wire [  `SK_AXI_ID_W-1:0] evt_aw_id,
    input  wire [`SK_AXI_ADDR_W-1:0] evt_aw_addr,
    input  wire [`SK_AXI_DATA_W-1:0] evt_aw_data,
    input  wire [`SK_AXI_STRB_W-1:0] evt_aw_strb,
    output wire                      mr_valid,
    output wire [  `SK_AXI_ID_W-1:0] mr_id,
    output wire [`SK_AXI_DATA_W-1:0] mr_data,
    output wire [               1:0] mr_resp,
    output wire                      mr_last,
    output wire                      mb_valid,
    output wire [  `SK_AXI_ID_W-1:0] mb_id,
    output wire [               1:0] mb_resp,
    output wire                      st_unexpected
);

  // outstanding transactions allowed per source
  localparam PTW_CAP = 8;
  localparam CTX_CAP = 4;
  localparam CMD_RD_CAP = 1;
  localparam CMD_WR_CAP = 1;
  localparam EVT_CAP = 2;
  localparam WR_MAX = CMD_WR_CAP + EVT_CAP;
  localparam WR_CNT_W = $clog2(WR_MAX + 1);

  // axi encodings
  localparam [2:0] BEAT_SIZE = 3'd4;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam LEN_W = 2;

  localparam RD_SRCS = 3;
  localparam RD_PTW = 0;
  localparam RD_CTX = 1;
  localparam RD_CMD = 2;
  localparam WR_SRCS = 2;
  localparam WR_CMD = 0;
  localparam WR_EVT = 1;

  localparam IDS = 1 << `SK_AXI_ID_W;

  localparam AR_W = `SK_AXI_ID_W + `SK_AXI_ADDR_W + LEN_W;
  localparam AW_W = `SK_AXI_ID_W + `SK_AXI_ADDR_W;
  localparam W_W = `SK_AXI_DATA_W + `SK_AXI_STRB_W;

  // the response readies rise in the first cycle after reset
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      run_reg <= 1'b0;
    end else begin
      run_reg <= 1'b1;
    end
  end

  assign m_axi_rready = run_reg;
  assign m_axi_bready = run_reg;

  // read data and write responses
  reg                       mr_valid_reg;
  reg  [  `SK_AXI_ID_W-1:0] mr_id_reg;
  reg  [`SK_AXI_DATA_W-1:0] mr_data_reg;
  reg  [               1:0] mr_resp_reg;
  reg                       mr_last_reg;
  reg                       mb_valid_reg;
  reg  [  `SK_AXI_ID_W-1:0] mb_id_reg;
  reg  [               1:0] mb_resp_reg;

  wire                      r_beat = m_axi_rvalid && run_reg;
  wire                      b_beat = m_axi_bvalid && run_reg;

  // a beat or response is passed on only when its id has a burst outstanding
  wire [           IDS-1:0] rd_open;
  wire [           IDS-1:0] rd_last_due;
  wire [           IDS-1:0] wr_open;
  wire                      r_take = r_beat && rd_open[m_axi_rid];
  wire                      b_take = b_beat && wr_open[m_axi_bid];
  reg                       unexpected_reg;

  // a missing or early rlast ends the burst at the beat where its length says or
  // where rlast came, as an error of that read
  wire                      r_due = rd_last_due[m_axi_rid];
  wire                      r_misplaced = r_take && (m_axi_rlast != r_due);
  wire [               1:0] r_resp = r_misplaced ? {1'b1, &m_axi_rresp} : m_axi_rresp;

  always @(posedge clk) begin
    if (!rst_n) begin
      mr_valid_reg <= 1'b0;
      mr_id_reg    <= {`SK_AXI_ID_W{1'b0}};
      mr_resp_reg  <= `SK_AXI_RESP_OKAY;
      mr_last_reg  <= 1'b0;
      mb_valid_reg <= 1'b0;
      mb_id_reg    <= {`SK_AXI_ID_W{1'b0}};
      mb_resp_reg  <= `SK_AXI_RESP_OKAY;
      unexpected_reg <= 1'b0;
    end else begin
      mr_valid_reg   <= r_take;
      mb_valid_reg   <= b_take;
      unexpected_reg <= (r_beat && !r_take) || r_misplaced || (b_beat && !b_take);
      if (r_take) begin
        mr_id_reg   <= m_axi_rid;
        mr_resp_reg <= r_resp;
        mr_last_reg <= m_axi_rlast || r_due;
      end
      if (b_take) begin
        mb_id_reg   <= m_axi_bid;
        mb_resp_reg <= m_axi_bresp;
      end
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      mr_data_reg <= m_axi_rdata;
    end
  end

  assign mr_valid = mr_valid_reg;
  assign mr_id    = mr_id_reg;
  assign mr_data  = mr_data_reg;
  assign mr_resp  = mr_resp_reg;
  assign mr_last  = mr_last_reg;
  assign mb_valid = mb_valid_reg;
  assign mb_id    = mb_id_reg;
  assign mb_resp  = mb_resp_reg;

  assign st_unexpected = unexpected_reg;

  // bursts outstanding per id, from the address handshake on the port to the last
  // beat or the write response. Every id has one direction, so a read beat on a write
  // id or a write response on a read id is never expected.
  wire ar_taken = m_axi_arvalid && m_axi_arready;
  wire aw_taken = m_axi_awvalid && m_axi_awready;

  genvar id;
  generate
    for (id = 0; id < IDS; id = id + 1) begin : g_open
      if (id <= `SK_AXI_ID_CMD_RD) begin : g_read
        sk_csr_burst #(
            .LEN_W(LEN_W)
        ) u_burst (
            .clk     (clk),
            .rst_n   (rst_n),
            .issue   (ar_taken && (m_axi_arid == id)),
            .len     (m_axi_arlen[LEN_W-1:0]),
            .beat    (r_beat && (m_axi_rid == id)),
            .last    (m_axi_rlast),
            .open    (rd_open[id]),
            .last_due(rd_last_due[id])
        );

        assign wr_open[id] = 1'b0;
      end else begin : g_write
        localparam CAP = (id == `SK_AXI_ID_CMD_WR) ? CMD_WR_CAP : EVT_CAP;

        sk_csr_open #(
            .CAP(CAP)
        ) u_open (
            .clk   (clk),
            .rst_n (rst_n),
            .issue (aw_taken && (m_axi_awid == id)),
            .retire(b_take && (m_axi_bid == id)),
            .open  (wr_open[id])
        );

        assign rd_open[id]     = 1'b0;
        assign rd_last_due[id] = 1'b1;
      end
    end
  endgenerate

  // credit returns by id range
  wire read_done = mr_valid_reg && mr_last_reg;
  wire ptw_done = read_done && (mr_id_reg < `SK_AXI_ID_CTX_BASE);
  wire ctx_done = read_done && (mr_id_reg >= `SK_AXI_ID_CTX_BASE) && (mr_id_reg < `SK_AXI_ID_CMD_RD);
  wire cmd_rd_done = read_done && (mr_id_reg == `SK_AXI_ID_CMD_RD);
  wire cmd_wr_done = mb_valid_reg && (mb_id_reg == `SK_AXI_ID_CMD_WR);
  wire evt_done = mb_valid_reg && (mb_id_reg >= `SK_AXI_ID_EVT_WR);

  // read arbitration
  wire [RD_SRCS-1:0] rd_valid;
  wire [RD_SRCS-1:0] rd_ready;
  wire [RD_SRCS-1:0] rd_fire;
  wire [RD_SRCS-1:0] rd_credit_next;
  wire ar_space_next;
  wire ar_push;
  wire [AR_W-1:0] ar_in;
  wire [AR_W-1:0] ar_out;

  assign rd_valid[RD_PTW] = ptw_ar_valid;
  assign rd_valid[RD_CTX] = ctx_ar_valid;
  assign rd_valid[RD_CMD] = cmd_ar_valid;

  sk_csr_rr #(
      .N(RD_SRCS)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (rd_valid),
      .credit_next(rd_credit_next),
      .space_next (ar_space_next),
      .ready      (rd_ready)
  );

  assign rd_fire = rd_valid & rd_ready;
  assign ar_push = |rd_fire;
  assign ptw_ar_ready = rd_ready[RD_PTW];
  assign ctx_ar_ready = rd_ready[RD_CTX];
  assign cmd_ar_ready = rd_ready[RD_CMD];

  assign ar_in = ({AR_W{rd_ready[RD_PTW]}} & {ptw_ar_id, ptw_ar_addr, ptw_ar_len})
               | ({AR_W{rd_ready[RD_CTX]}} & {ctx_ar_id, ctx_ar_addr, ctx_ar_len})
               | ({AR_W{rd_ready[RD_CMD]}} & {cmd_ar_id, cmd_ar_addr, cmd_ar_len});

  sk_csr_credit #(
      .CAP(PTW_CAP)
  ) u_ptw_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (rd_fire[RD_PTW]),
      .give      (ptw_done),
      .avail_next(rd_credit_next[RD_PTW])
  );

  sk_csr_credit #(
      .CAP(CTX_CAP)
  ) u_ctx_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (rd_fire[RD_CTX]),
      .give      (ctx_done),
      .avail_next(rd_credit_next[RD_CTX])
  );

  sk_csr_credit #(
      .CAP(CMD_RD_CAP)
  ) u_cmd_rd_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (rd_fire[RD_CMD]),
      .give      (cmd_rd_done),
      .avail_next(rd_credit_next[RD_CMD])
  );

  sk_csr_skid #(
      .WIDTH(AR_W)
  ) u_ar_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (ar_push),
      .s_ready_next(ar_space_next),
      .s_data      (ar_in),
      .m_valid     (m_axi_arvalid),
      .m_ready     (m_axi_arready),
      .m_data      (ar_out)
  );

  wire [LEN_W-1:0] ar_len;

  assign {m_axi_arid, m_axi_araddr, ar_len} = ar_out;
  assign m_axi_arlen = {{(8 - LEN_W) {1'b0}}, ar_len};
  assign m_axi_arsize = BEAT_SIZE;
  assign m_axi_arburst = BURST_INCR;

  // write arbitration
  wire [WR_SRCS-1:0] wr_valid;
  wire [WR_SRCS-1:0] wr_ready;
  wire [WR_SRCS-1:0] wr_fire;
  wire [WR_SRCS-1:0] wr_credit_next;
  wire               aw_space_next;
  wire               w_space_next;
  wire               wr_push;
  wire [   AW_W-1:0] aw_in;
  wire [    W_W-1:0] w_in;

  assign wr_valid[WR_CMD] = cmd_aw_valid;
  assign wr_valid[WR_EVT] = evt_aw_valid;

  sk_csr_rr #(
      .N(WR_SRCS)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .valid      (wr_valid),
      .credit_next(wr_credit_next),
      .space_next (aw_space_next && w_space_next),
      .ready      (wr_ready)
  );

  assign wr_fire = wr_valid & wr_ready;
  assign wr_push = |wr_fire;
  assign cmd_aw_ready = wr_ready[WR_CMD];
  assign evt_aw_ready = wr_ready[WR_EVT];

  assign aw_in = ({AW_W{wr_ready[WR_CMD]}} & {cmd_aw_id, cmd_aw_addr})
               | ({AW_W{wr_ready[WR_EVT]}} & {evt_aw_id, evt_aw_addr});
  assign w_in = ({W_W{wr_ready[WR_CMD]}} & {cmd_aw_data, cmd_aw_strb})
              | ({W_W{wr_ready[WR_EVT]}} & {evt_aw_data, evt_aw_strb});

  sk_csr_credit #(
      .CAP(CMD_WR_CAP)
  ) u_cmd_wr_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (wr_fire[WR_CMD]),
      .give      (cmd_wr_done),
      .avail_next(wr_credit_next[WR_CMD])
  );

  sk_csr_credit #(
      .CAP(EVT_CAP)
  ) u_evt_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .take      (wr_fire[WR_EVT]),
      .give      (evt_done),
      .avail_next(wr_credit_next[WR_EVT])
  );

  // write address

  sk_csr_skid #(
      .WIDTH(AW_W)
  ) u_aw_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (wr_push),
      .s_ready_next(aw_space_next),
      .s_data      (aw_in),
      .m_valid     (m_axi_awvalid),
      .m_ready     (m_axi_awready),
      .m_data      ({m_axi_awid, m_axi_awaddr})
  );

  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = BEAT_SIZE;
  assign m_axi_awburst = BURST_INCR;

  // write data is offered only after its address has been accepted, and
  // m_axi_wvalid is the and of two flops
  wire                w_out_valid;
  wire                w_fire = m_axi_wvalid && m_axi_wready;
  wire                aw_fire = m_axi_awvalid && m_axi_awready;
  reg  [WR_CNT_W-1:0] aw_ahead_reg;
  reg  [WR_CNT_W-1:0] aw_ahead_next;
  reg                 w_open_reg;

  always @(*) begin
    aw_ahead_next = aw_ahead_reg;
    if (aw_fire && !w_fire) begin
      aw_ahead_next = aw_ahead_reg + 1'b1;
    end else if (w_fire && !aw_fire) begin
      aw_ahead_next = aw_ahead_reg - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_ahead_reg <= {WR_CNT_W{1'b0}};
      w_open_reg   <= 1'b0;
    end else begin
      aw_ahead_reg <= aw_ahead_next;
      w_open_reg   <= (aw_ahead_next != {WR_CNT_W{1'b0}});
    end
  end

  sk_csr_skid #(
      .WIDTH(W_W)
  ) u_w_skid (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (wr_push),
      .s_ready_next(w_space_next),
      .s_data      (w_in),
      .m_valid     (w_out_valid),
      .m_ready     (m_axi_wready && w_open_reg),
      .m_data      ({m_axi_wdata, m_axi_wstrb})
  );

  assign m_axi_wvalid = w_out_valid && w_open_reg;
  assign m_axi_wlast  = 1'b1;

endmodule
