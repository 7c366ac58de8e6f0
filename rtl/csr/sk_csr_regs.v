`include "sk_defs.vh"

module sk_csr_regs (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      s_apb_psel,
    input  wire                      s_apb_penable,
    input  wire                      s_apb_pwrite,
    input  wire [`SK_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`SK_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [               3:0] s_apb_pstrb,
    output wire                      s_apb_pready,
    output wire [`SK_APB_DATA_W-1:0] s_apb_prdata,
    output wire                      s_apb_pslverr,
    output wire                      cfg_te,
    output wire [     `SK_PPN_W-1:0] cfg_dt_base,
    output wire [       `SK_RID_W:0] cfg_dt_size,
    output wire [  `SK_REASON_W-1:0] cfg_contain_thresh,
    input  wire                      st_contain_valid,
    input  wire [     `SK_RID_W-1:0] st_contain_rid,
    output wire                      cfg_cmd_en,
    output wire [     `SK_PPN_W-1:0] cfg_cmd_base,
    output wire [`SK_RING_LOG_W-1:0] cfg_cmd_log,
    output wire [`SK_RING_OFF_W-1:0] cfg_cmd_tail,
    output wire                      cfg_cmd_head_wr,
    output wire [`SK_RING_OFF_W-1:0] cfg_cmd_head,
    output wire                      cfg_halt_clr,
    output wire [              31:0] cfg_ats_timeout,
    // offsets are 16-byte aligned, so bits [3:0] of the heads and tails are not read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SK_RING_OFF_W-1:0] st_cmd_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      st_cmd_halted,
    input  wire                      st_cmd_busy,
    input  wire [              31:0] st_cw_count,
    output wire                      cfg_evt_en,
    output wire [     `SK_PPN_W-1:0] cfg_evt_base,
    output wire [`SK_RING_LOG_W-1:0] cfg_evt_log,
    output wire [`SK_RING_OFF_W-1:0] cfg_evt_head,
    output wire                      cfg_evt_tail_wr,
    output wire [`SK_RING_OFF_W-1:0] cfg_evt_tail,
    output wire                      cfg_msi_en,
    output wire [      `SK_PA_W-1:0] cfg_msi_addr,
    output wire [              31:0] cfg_msi_data,
    output wire [     `SK_IRQ_W-1:0] cfg_irq_en,
    output wire [     `SK_IRQ_W-1:0] cfg_irq_clr,
    output wire                      cfg_ovf_clr,
    output wire                      cfg_err_clr,
    output wire                      cfg_drop_clr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`SK_RING_OFF_W-1:0] st_evt_tail,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `SK_IRQ_W-1:0] st_irq_status,
    input  wire                      st_evt_overflow,
    input  wire                      st_evt_error,
    input  wire [              31:0] st_drop_count,
    input  wire                      st_axi_unexpected
);

  localparam DATA_W = `SK_APB_DATA_W;
  localparam STRB_W = DATA_W / 8;
  localparam CTRL_W = `SK_CTRL_MSI_EN + 1;

  // page numbers span LO[31:12] and HI[19:0]
  localparam PAGE_SHIFT = 12;
  localparam BASE_LO_W = DATA_W - PAGE_SHIFT;
  localparam BASE_HI_W = `SK_PPN_W - BASE_LO_W;

  // msi address [51:2] spans LO[31:2] and HI[19:0]
  localparam MSI_SHIFT = 2;
  localparam MSI_HI_W = `SK_PA_W - DATA_W;

  // ring offsets count 16-byte entries
  localparam OFF_SHIFT = 4;
  localparam OFF_W = `SK_RING_OFF_W - OFF_SHIFT;

  localparam DT_SIZE_W = `SK_RID_W + 1;
  localparam [DT_SIZE_W-1:0] DT_SIZE_MAX = 1 << `SK_RID_W;
  localparam CONTAIN_VALID_BIT = DATA_W - 1;

  localparam [31:0] ATS_TIMEOUT_RESET = 32'h0001_0000;
  localparam [`SK_REASON_W-1:0] CONTAIN_THRESH_RESET = 8'd16;

  reg                        ready_reg;
  reg [          DATA_W-1:0] rdata_reg;
  reg                        slverr_reg;
  reg [  `SK_APB_ADDR_W-1:0] addr_reg;

  reg [          CTRL_W-1:0] ctrl_reg;
  reg [       `SK_IRQ_W-1:0] irq_en_reg;
  reg [       `SK_PPN_W-1:0] dt_base_reg;
  reg [       BASE_LO_W-1:0] dt_lo_write_reg;
  reg [       DT_SIZE_W-1:0] dt_size_reg;
  reg [       `SK_PPN_W-1:0] cmd_base_reg;
  reg [  `SK_RING_LOG_W-1:0] cmd_log_reg;
  reg [           OFF_W-1:0] cmd_tail_reg;
  reg [       `SK_PPN_W-1:0] evt_base_reg;
  reg [  `SK_RING_LOG_W-1:0] evt_log_reg;
  reg [           OFF_W-1:0] evt_head_reg;
  reg [                31:0] ats_timeout_reg;
  reg [    `SK_REASON_W-1:0] contain_thresh_reg;
  reg [`SK_PA_W-1:MSI_SHIFT] msi_addr_reg;
  reg [                31:0] msi_data_reg;
  reg                        axi_unexpected_reg;


  // read view of the addressed register
  reg [          DATA_W-1:0] read_data;
  reg                        read_hit;

  always @(*) begin
    read_data = {DATA_W{1'b0}};
    read_hit  = 1'b1;
    case (s_apb_paddr)
      `SK_REG_ID: read_data = `SK_ID_VALUE;
      `SK_REG_VERSION: read_data = `SK_VERSION_VALUE;
      `SK_REG_CTRL: read_data[CTRL_W-1:0] = ctrl_reg;
      `SK_REG_STATUS: begin
        read_data[`SK_STATUS_CMD_HALTED]     = st_cmd_halted;
        read_data[`SK_STATUS_EVT_OVERFLOW]   = st_evt_overflow;
        read_data[`SK_STATUS_EVT_ERROR]      = st_evt_error;
        read_data[`SK_STATUS_CMD_BUSY]       = st_cmd_busy;
        read_data[`SK_STATUS_AXI_UNEXPECTED] = axi_unexpected_reg;
      end
      `SK_REG_IRQ_STATUS: read_data[`SK_IRQ_W-1:0] = st_irq_status;
      `SK_REG_IRQ_ENABLE: read_data[`SK_IRQ_W-1:0] = irq_en_reg;
      `SK_REG_DT_BASE_LO: read_data[DATA_W-1:PAGE_SHIFT] = dt_lo_write_reg;
      `SK_REG_DT_BASE_HI: read_data[BASE_HI_W-1:0] = dt_base_reg[`SK_PPN_W-1:BASE_LO_W];
      `SK_REG_DT_SIZE: read_data[DT_SIZE_W-1:0] = dt_size_reg;
      `SK_REG_CMD_BASE_LO: read_data[DATA_W-1:PAGE_SHIFT] = cmd_base_reg[BASE_LO_W-1:0];
      `SK_REG_CMD_BASE_HI: read_data[BASE_HI_W-1:0] = cmd_base_reg[`SK_PPN_W-1:BASE_LO_W];
      `SK_REG_CMD_SIZE: read_data[`SK_RING_LOG_W-1:0] = cmd_log_reg;
      `SK_REG_CMD_HEAD:
      read_data[`SK_RING_OFF_W-1:OFF_SHIFT] = st_cmd_head[`SK_RING_OFF_W-1:OFF_SHIFT];
      `SK_REG_CMD_TAIL: read_data[`SK_RING_OFF_W-1:OFF_SHIFT] = cmd_tail_reg;
      `SK_REG_EVT_BASE_LO: read_data[DATA_W-1:PAGE_SHIFT] = evt_base_reg[BASE_LO_W-1:0];
      `SK_REG_EVT_BASE_HI: read_data[BASE_HI_W-1:0] = evt_base_reg[`SK_PPN_W-1:BASE_LO_W];
      `SK_REG_EVT_SIZE: read_data[`SK_RING_LOG_W-1:0] = evt_log_reg;
      `SK_REG_EVT_HEAD: read_data[`SK_RING_OFF_W-1:OFF_SHIFT] = evt_head_reg;
      `SK_REG_EVT_TAIL:
      read_data[`SK_RING_OFF_W-1:OFF_SHIFT] = st_evt_tail[`SK_RING_OFF_W-1:OFF_SHIFT];
      `SK_REG_DROP_COUNT: read_data = st_drop_count;
      `SK_REG_CW_STATUS: read_data = st_cw_count;
      `SK_REG_ATS_TIMEOUT: read_data = ats_timeout_reg;
      `SK_REG_CONTAIN_THRESH: read_data[`SK_REASON_W-1:0] = contain_thresh_reg;
      `SK_REG_CONTAIN_LAST: begin
        read_data[`SK_RID_W-1:0]     = st_contain_rid;
        read_data[CONTAIN_VALID_BIT] = st_contain_valid;
      end
      `SK_REG_MSI_ADDR_LO: read_data[DATA_W-1:MSI_SHIFT] = msi_addr_reg[DATA_W-1:MSI_SHIFT];
      `SK_REG_MSI_ADDR_HI: read_data[MSI_HI_W-1:0] = msi_addr_reg[`SK_PA_W-1:DATA_W];
      `SK_REG_MSI_DATA: read_data = msi_data_reg;
      default: read_hit = 1'b0;
    endcase
  end

  // write strobes merge the new bytes into the view latched at setup
  wire [DATA_W-1:0] strb_mask;
  wire [DATA_W-1:0] write_data;

  genvar b;
  generate
    for (b = 0; b < STRB_W; b = b + 1) begin : g_strb
      assign strb_mask[8*b+:8] = {8{s_apb_pstrb[b]}};
    end
  endgenerate

  assign write_data = (rdata_reg & ~strb_mask) | (s_apb_pwdata & strb_mask);

  // ring sizes outside the supported range are stored clamped
  function [`SK_RING_LOG_W-1:0] clamp_log;
    input [`SK_RING_LOG_W-1:0] value;
    begin
      if (value < `SK_RING_LOG_MIN) begin
        clamp_log = `SK_RING_LOG_MIN;
      end else if (value > `SK_RING_LOG_MAX) begin
        clamp_log = `SK_RING_LOG_MAX;
      end else begin
        clamp_log = value;
      end
    end
  endfunction

  wire [DT_SIZE_W-1:0] dt_size_write = (write_data[DT_SIZE_W-1:0] > DT_SIZE_MAX) ?
      DT_SIZE_MAX : write_data[DT_SIZE_W-1:0];

  // the decode and the read view are latched every cycle, so in the access phase
  // they hold what the setup phase addressed and the register mux stays off the
  // write path
  wire write_access = s_apb_psel && s_apb_penable && s_apb_pwrite && ready_reg && !slverr_reg;
  wire cmd_idle = !ctrl_reg[`SK_CTRL_CMD_EN];
  wire evt_idle = !ctrl_reg[`SK_CTRL_EVT_EN];

  always @(posedge clk) begin
    if (!rst_n) begin
      ready_reg  <= 1'b0;
      rdata_reg  <= {DATA_W{1'b0}};
      slverr_reg <= 1'b0;
      addr_reg   <= {`SK_APB_ADDR_W{1'b0}};
    end else begin
      ready_reg  <= 1'b1;
      slverr_reg <= !read_hit;
      rdata_reg  <= read_data;
      addr_reg   <= s_apb_paddr;
    end
  end

  // programmed fields
  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg           <= {CTRL_W{1'b0}};
      irq_en_reg         <= {`SK_IRQ_W{1'b0}};
      dt_base_reg        <= {`SK_PPN_W{1'b0}};
      dt_lo_write_reg    <= {BASE_LO_W{1'b0}};
      dt_size_reg        <= {DT_SIZE_W{1'b0}};
      cmd_base_reg       <= {`SK_PPN_W{1'b0}};
      cmd_log_reg        <= `SK_RING_LOG_MIN;
      cmd_tail_reg       <= {OFF_W{1'b0}};
      evt_base_reg       <= {`SK_PPN_W{1'b0}};
      evt_log_reg        <= `SK_RING_LOG_MIN;
      evt_head_reg       <= {OFF_W{1'b0}};
      ats_timeout_reg    <= ATS_TIMEOUT_RESET;
      contain_thresh_reg <= CONTAIN_THRESH_RESET;
      msi_addr_reg       <= {(`SK_PA_W - MSI_SHIFT) {1'b0}};
      msi_data_reg       <= 32'd0;
    end else if (write_access) begin
      case (addr_reg)
        `SK_REG_CTRL: ctrl_reg <= write_data[CTRL_W-1:0];
        `SK_REG_IRQ_ENABLE: irq_en_reg <= write_data[`SK_IRQ_W-1:0];
        // the low half waits for the high half, so no fetch sees a base
        // made of two writes
        `SK_REG_DT_BASE_LO: dt_lo_write_reg <= write_data[DATA_W-1:PAGE_SHIFT];
        `SK_REG_DT_BASE_HI: dt_base_reg <= {write_data[BASE_HI_W-1:0], dt_lo_write_reg};
        `SK_REG_DT_SIZE: dt_size_reg <= dt_size_write;
        `SK_REG_CMD_BASE_LO: begin
          if (cmd_idle) begin
            cmd_base_reg[BASE_LO_W-1:0] <= write_data[DATA_W-1:PAGE_SHIFT];
          end
        end
        `SK_REG_CMD_BASE_HI: begin
          if (cmd_idle) begin
            cmd_base_reg[`SK_PPN_W-1:BASE_LO_W] <= write_data[BASE_HI_W-1:0];
          end
        end
        `SK_REG_CMD_SIZE: begin
          if (cmd_idle) begin
            cmd_log_reg <= clamp_log(write_data[`SK_RING_LOG_W-1:0]);
          end
        end
        `SK_REG_CMD_TAIL: cmd_tail_reg <= write_data[`SK_RING_OFF_W-1:OFF_SHIFT];
        `SK_REG_EVT_BASE_LO: begin
          if (evt_idle) begin
            evt_base_reg[BASE_LO_W-1:0] <= write_data[DATA_W-1:PAGE_SHIFT];
          end
        end
        `SK_REG_EVT_BASE_HI: begin
          if (evt_idle) begin
            evt_base_reg[`SK_PPN_W-1:BASE_LO_W] <= write_data[BASE_HI_W-1:0];
          end
        end
        `SK_REG_EVT_SIZE: begin
          if (evt_idle) begin
            evt_log_reg <= clamp_log(write_data[`SK_RING_LOG_W-1:0]);
          end
        end
        `SK_REG_EVT_HEAD: evt_head_reg <= write_data[`SK_RING_OFF_W-1:OFF_SHIFT];
        `SK_REG_ATS_TIMEOUT: ats_timeout_reg <= write_data;
        `SK_REG_CONTAIN_THRESH: contain_thresh_reg <= write_data[`SK_REASON_W-1:0];
        `SK_REG_MSI_ADDR_LO: msi_addr_reg[DATA_W-1:MSI_SHIFT] <= write_data[DATA_W-1:MSI_SHIFT];
        `SK_REG_MSI_ADDR_HI: msi_addr_reg[`SK_PA_W-1:DATA_W] <= write_data[MSI_HI_W-1:0];
        `SK_REG_MSI_DATA: msi_data_reg <= write_data;
        default: ;
      endcase
    end
  end

  // side-effect pulses leave in the access phase, so the units have applied them
  // by the setup phase of the next transfer and a read-back sees the result
  wire write_status = write_access && (addr_reg == `SK_REG_STATUS);
  wire write_irq_status = write_access && (addr_reg == `SK_REG_IRQ_STATUS);
  wire [`SK_IRQ_W-1:0] ones_written = s_apb_pwdata[`SK_IRQ_W-1:0] & strb_mask[`SK_IRQ_W-1:0];

  assign cfg_cmd_head_wr    = write_access && (addr_reg == `SK_REG_CMD_HEAD) && cmd_idle;
  assign cfg_cmd_head       = {write_data[`SK_RING_OFF_W-1:OFF_SHIFT], {OFF_SHIFT{1'b0}}};
  assign cfg_evt_tail_wr    = write_access && (addr_reg == `SK_REG_EVT_TAIL) && evt_idle;
  assign cfg_evt_tail       = {write_data[`SK_RING_OFF_W-1:OFF_SHIFT], {OFF_SHIFT{1'b0}}};
  assign cfg_halt_clr       = write_status && ones_written[`SK_STATUS_CMD_HALTED];
  assign cfg_ovf_clr        = write_status && ones_written[`SK_STATUS_EVT_OVERFLOW];
  assign cfg_err_clr        = write_status && ones_written[`SK_STATUS_EVT_ERROR];
  assign cfg_drop_clr       = write_access && (addr_reg == `SK_REG_DROP_COUNT);
  assign cfg_irq_clr        = {`SK_IRQ_W{write_irq_status}} & ones_written[`SK_IRQ_W-1:0];

  assign s_apb_pready       = ready_reg;
  assign s_apb_prdata       = rdata_reg;
  assign s_apb_pslverr      = slverr_reg;

  assign cfg_te             = ctrl_reg[`SK_CTRL_TE];
  assign cfg_cmd_en         = ctrl_reg[`SK_CTRL_CMD_EN];
  assign cfg_evt_en         = ctrl_reg[`SK_CTRL_EVT_EN];
  assign cfg_msi_en         = ctrl_reg[`SK_CTRL_MSI_EN];
  assign cfg_irq_en         = irq_en_reg;
  assign cfg_dt_base        = dt_base_reg;
  assign cfg_dt_size        = dt_size_reg;
  assign cfg_contain_thresh = contain_thresh_reg;
  assign cfg_ats_timeout    = ats_timeout_reg;
  assign cfg_cmd_base       = cmd_base_reg;
  assign cfg_cmd_log        = cmd_log_reg;
  assign cfg_cmd_tail       = {cmd_tail_reg, {OFF_SHIFT{1'b0}}};
  assign cfg_evt_base       = evt_base_reg;
  assign cfg_evt_log        = evt_log_reg;
  assign cfg_evt_head       = {evt_head_reg, {OFF_SHIFT{1'b0}}};
  assign cfg_msi_addr       = {msi_addr_reg, {MSI_SHIFT{1'b0}}};
  assign cfg_msi_data       = msi_data_reg;

  // memory-port protocol status, where a new event wins over a clear in the same cycle
  wire unexpected_clr = write_status && s_apb_pwdata[`SK_STATUS_AXI_UNEXPECTED] &&
      strb_mask[`SK_STATUS_AXI_UNEXPECTED];

  always @(posedge clk) begin
    if (!rst_n) begin
      axi_unexpected_reg <= 1'b0;
    end else if (st_axi_unexpected) begin
      axi_unexpected_reg <= 1'b1;
    end else if (unexpected_clr) begin
      axi_unexpected_reg <= 1'b0;
    end
  end

endmodule
