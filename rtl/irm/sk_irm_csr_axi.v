`include "sk_irm_defs.vh"

module sk_irm_csr_axi (
    input wire clk,
    input wire rst_n,

    input  wire                       fetch_ar_valid,
    output wire                       fetch_ar_ready,
    input  wire [   `IRM_FETCH_W-1:0] fetch_ar_engine,
    input  wire [      `IRM_PA_W-1:0] fetch_ar_addr,
    output wire                       fetch_r_valid,
    output wire [   `IRM_FETCH_W-1:0] fetch_r_engine,
    output wire [`IRM_AXI_DATA_W-1:0] fetch_r_data,
    output wire                       fetch_r_error,

    input  wire                       cmd_ar_valid,
    output wire                       cmd_ar_ready,
    input  wire [      `IRM_PA_W-1:0] cmd_ar_addr,
    output wire                       cmd_r_valid,
    output wire [`IRM_AXI_DATA_W-1:0] cmd_r_data,
    output wire                       cmd_r_error,
    input  wire                       cmd_aw_valid,
    output wire                       cmd_aw_ready,
    input  wire [      `IRM_PA_W-1:0] cmd_aw_addr,
    input  wire [               31:0] cmd_aw_data,
    output wire                       cmd_b_valid,
    output wire                       cmd_b_error,

    input  wire                       eng_aw_valid,
    output wire                       eng_aw_ready,
    input  wire [  `IRM_ENGINE_W-1:0] eng_aw_engine,
    input  wire [      `IRM_PA_W-1:0] eng_aw_addr,
    input  wire [    `IRM_ATOP_W-1:0] eng_aw_atop,
    input  wire [               63:0] eng_aw_operand,
    output wire                       eng_r_valid,
    output wire [  `IRM_ENGINE_W-1:0] eng_r_engine,
    output wire [`IRM_AXI_DATA_W-1:0] eng_r_data,
    output wire                       eng_r_error,
    output wire                       eng_b_valid,
    output wire [  `IRM_ENGINE_W-1:0] eng_b_engine,
    output wire                       eng_b_error,

    input  wire                       log_aw_valid,
    output wire                       log_aw_ready,
    input  wire [      `IRM_PA_W-1:0] log_aw_addr,
    input  wire [`IRM_AXI_DATA_W-1:0] log_aw_data,
    output wire                       log_b_valid,
    output wire                       log_b_error,

    output wire [  `IRM_AXI_ID_W-1:0] m_axi_awid,
    output wire [`IRM_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [    `IRM_ATOP_W-1:0] m_axi_awatop,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`IRM_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`IRM_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `IRM_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `IRM_AXI_ID_W-1:0] m_axi_arid,
    output wire [`IRM_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `IRM_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`IRM_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    output wire st_axi_unexpected_set
);

  localparam IDS = 32;
  localparam [1:0] BURST_INCR = 2'b01;
  localparam [2:0] SIZE_4 = 3'd2;
  localparam [2:0] SIZE_8 = 3'd3;
  localparam [2:0] SIZE_16 = 3'd4;
  localparam READ_SOURCES = 2;
  localparam READ_FETCH = 0;
  localparam READ_CMD = 1;
  localparam WRITE_SOURCES = 3;
  localparam WRITE_ENGINE = 0;
  localparam WRITE_CMD = 1;
  localparam WRITE_LOG = 2;

  // read address slot
  reg                      ar_valid_reg;
  reg  [`IRM_AXI_ID_W-1:0] ar_id_reg;
  reg  [    `IRM_PA_W-1:0] ar_addr_reg;

  // sources see only the slot's own state, so no port ready reaches a unit;
  // the bubble this costs is far below the memory port's rate of requests
  wire                     ar_free = !ar_valid_reg;
  wire [ READ_SOURCES-1:0] read_request = {cmd_ar_valid, fetch_ar_valid};
  wire [ READ_SOURCES-1:0] read_grant;

  sk_rr_arb #(
      .N(READ_SOURCES)
  ) u_read_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (read_request),
      .advance(ar_free),
      .grant  (read_grant)
  );

  wire read_take = ar_free && (|read_request);

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_free) begin
      ar_valid_reg <= |read_request;
    end else if (m_axi_arready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (read_take) begin
      if (read_grant[READ_CMD]) begin
        ar_id_reg   <= `IRM_AXI_ID_CMD_RD;
        ar_addr_reg <= cmd_ar_addr;
      end else begin
        ar_id_reg   <= `IRM_AXI_ID_FETCH_BASE | {2'b00, fetch_ar_engine};
        ar_addr_reg <= fetch_ar_addr;
      end
    end
  end

  assign fetch_ar_ready = ar_free && read_grant[READ_FETCH];
  assign cmd_ar_ready   = ar_free && read_grant[READ_CMD];

  assign m_axi_arvalid  = ar_valid_reg;
  assign m_axi_arid     = ar_id_reg;
  assign m_axi_araddr   = ar_addr_reg;
  assign m_axi_arlen    = 8'd0;
  assign m_axi_arsize   = SIZE_16;
  assign m_axi_arburst  = BURST_INCR;

  // write address and data slots, loaded together
  reg                        aw_valid_reg;
  reg                        w_valid_reg;
  reg  [  `IRM_AXI_ID_W-1:0] aw_id_reg;
  reg  [      `IRM_PA_W-1:0] aw_addr_reg;
  reg  [                2:0] aw_size_reg;
  reg  [    `IRM_ATOP_W-1:0] aw_atop_reg;
  reg  [`IRM_AXI_DATA_W-1:0] w_data_reg;
  reg  [`IRM_AXI_STRB_W-1:0] w_strb_reg;

  wire                       write_free = !aw_valid_reg && !w_valid_reg;
  wire [  WRITE_SOURCES-1:0] write_request = {log_aw_valid, cmd_aw_valid, eng_aw_valid};
  wire [  WRITE_SOURCES-1:0] write_grant;
  wire                       write_take = write_free && (|write_request);

  sk_rr_arb #(
      .N(WRITE_SOURCES)
  ) u_write_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (write_request),
      .advance(write_free),
      .grant  (write_grant)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      w_valid_reg  <= 1'b0;
    end else if (write_take) begin
      aw_valid_reg <= 1'b1;
      w_valid_reg  <= 1'b1;
    end else begin
      if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      if (m_axi_wready) begin
        w_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (write_take) begin
      if (write_grant[WRITE_ENGINE]) begin
        aw_id_reg   <= `IRM_AXI_ID_ENGINE_BASE | {1'b0, eng_aw_engine};
        aw_addr_reg <= eng_aw_addr;
        aw_size_reg <= SIZE_8;
        aw_atop_reg <= eng_aw_atop;
        w_data_reg  <= {eng_aw_operand, eng_aw_operand};
        w_strb_reg  <= eng_aw_addr[3] ? 16'hFF00 : 16'h00FF;
      end else if (write_grant[WRITE_CMD]) begin
        aw_id_reg   <= `IRM_AXI_ID_CMD_WR;
        aw_addr_reg <= cmd_aw_addr;
        aw_size_reg <= SIZE_4;
        aw_atop_reg <= `IRM_ATOP_NONE;
        w_data_reg  <= {4{cmd_aw_data}};
        w_strb_reg  <= 16'h000F << {cmd_aw_addr[3:2], 2'b00};
      end else begin
        aw_id_reg   <= `IRM_AXI_ID_LOG_WR;
        aw_addr_reg <= log_aw_addr;
        aw_size_reg <= SIZE_16;
        aw_atop_reg <= `IRM_ATOP_NONE;
        w_data_reg  <= log_aw_data;
        w_strb_reg  <= {`IRM_AXI_STRB_W{1'b1}};
      end
    end
  end

  assign eng_aw_ready  = write_free && write_grant[WRITE_ENGINE];
  assign cmd_aw_ready  = write_free && write_grant[WRITE_CMD];
  assign log_aw_ready  = write_free && write_grant[WRITE_LOG];

  assign m_axi_awvalid = aw_valid_reg;
  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = 8'd0;
  assign m_axi_awsize  = aw_size_reg;
  assign m_axi_awburst = BURST_INCR;
  assign m_axi_awatop  = aw_atop_reg;
  assign m_axi_wvalid  = w_valid_reg;
  assign m_axi_wdata   = w_data_reg;
  assign m_axi_wstrb   = w_strb_reg;
  assign m_axi_wlast   = 1'b1;

  // outstanding transactions, one read and one write bit per id
  reg [IDS-1:0] read_open_reg;
  reg [IDS-1:0] write_open_reg;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire aw_load = aw_fire && (m_axi_awatop == `IRM_ATOP_LOAD_SET);
  wire r_expected = read_open_reg[m_axi_rid];
  wire b_expected = write_open_reg[m_axi_bid];
  wire r_take = m_axi_rvalid && r_expected;
  wire b_take = m_axi_bvalid && b_expected;

  wire [IDS-1:0] ar_bit = {{(IDS - 1) {1'b0}}, ar_fire} << m_axi_arid;
  wire [IDS-1:0] load_bit = {{(IDS - 1) {1'b0}}, aw_load} << m_axi_awid;
  wire [IDS-1:0] aw_bit = {{(IDS - 1) {1'b0}}, aw_fire} << m_axi_awid;
  wire [IDS-1:0] r_bit = {{(IDS - 1) {1'b0}}, r_take} << m_axi_rid;
  wire [IDS-1:0] b_bit = {{(IDS - 1) {1'b0}}, b_take} << m_axi_bid;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_open_reg  <= {IDS{1'b0}};
      write_open_reg <= {IDS{1'b0}};
    end else begin
      read_open_reg  <= (read_open_reg & ~r_bit) | ar_bit | load_bit;
      write_open_reg <= (write_open_reg & ~b_bit) | aw_bit;
    end
  end

  // responses routed by id, one cycle later
  reg                       r_valid_reg;
  reg [  `IRM_AXI_ID_W-1:0] r_id_reg;
  reg [`IRM_AXI_DATA_W-1:0] r_data_reg;
  reg                       r_error_reg;
  reg                       b_valid_reg;
  reg [  `IRM_AXI_ID_W-1:0] b_id_reg;
  reg                       b_error_reg;
  reg                       unexpected_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg    <= 1'b0;
      b_valid_reg    <= 1'b0;
      unexpected_reg <= 1'b0;
    end else begin
      r_valid_reg    <= r_take;
      b_valid_reg    <= b_take;
      unexpected_reg <= (m_axi_rvalid && !r_expected) || (m_axi_bvalid && !b_expected);
    end
  end

  always @(posedge clk) begin
    if (r_take) begin
      r_id_reg    <= m_axi_rid;
      r_data_reg  <= m_axi_rdata;
      r_error_reg <= m_axi_rresp[1];
    end
    if (b_take) begin
      b_id_reg    <= m_axi_bid;
      b_error_reg <= m_axi_bresp[1];
    end
  end

  wire r_engine = (r_id_reg[4] == 1'b0);
  wire r_fetch = (r_id_reg[4:3] == 2'b10);
  wire r_cmd = (r_id_reg == `IRM_AXI_ID_CMD_RD);

  assign eng_r_valid           = r_valid_reg && r_engine;
  assign eng_r_engine          = r_id_reg[`IRM_ENGINE_W-1:0];
  assign eng_r_data            = r_data_reg;
  assign eng_r_error           = r_error_reg;
  assign fetch_r_valid         = r_valid_reg && r_fetch;
  assign fetch_r_engine        = r_id_reg[`IRM_FETCH_W-1:0];
  assign fetch_r_data          = r_data_reg;
  assign fetch_r_error         = r_error_reg;
  assign cmd_r_valid           = r_valid_reg && r_cmd;
  assign cmd_r_data            = r_data_reg;
  assign cmd_r_error           = r_error_reg;

  assign eng_b_valid           = b_valid_reg && (b_id_reg[4] == 1'b0);
  assign eng_b_engine          = b_id_reg[`IRM_ENGINE_W-1:0];
  assign eng_b_error           = b_error_reg;
  assign cmd_b_valid           = b_valid_reg && (b_id_reg == `IRM_AXI_ID_CMD_WR);
  assign cmd_b_error           = b_error_reg;
  assign log_b_valid           = b_valid_reg && (b_id_reg == `IRM_AXI_ID_LOG_WR);
  assign log_b_error           = b_error_reg;

  assign m_axi_rready          = 1'b1;
  assign m_axi_bready          = 1'b1;
  assign st_axi_unexpected_set = unexpected_reg;

  // every beat is the last of its single-beat read, and the low response
  // bit only tells OKAY from EXOKAY or SLVERR from DECERR
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_response = m_axi_rlast ^ m_axi_rresp[0] ^ m_axi_bresp[0];
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
