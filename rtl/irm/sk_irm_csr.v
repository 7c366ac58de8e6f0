`include "sk_irm_defs.vh"

module sk_irm_csr (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`IRM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`IRM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
    output wire                       s_apb_pready,
    output wire [`IRM_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pslverr,

    output wire                         cfg_cmd_en,
    output wire                         cfg_log_en,
    output wire                         cfg_compat_pass,
    output wire                         cfg_msg_en,
    output wire [      `IRM_DEST_W-1:0] cfg_msg_dest,
    output wire [    `IRM_VECTOR_W-1:0] cfg_msg_vector,
    output wire [      `IRM_KIND_W-1:0] cfg_msg_kind,
    output wire [       `IRM_IRQ_W-1:0] cfg_irq_enable,
    output wire [       `IRM_IRQ_W-1:0] cfg_irq_clear,
    output wire [                 39:0] cfg_table_base,
    output wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size,
    output wire [                 39:0] cfg_cmd_base,
    output wire [ `IRM_RING_SIZE_W-1:0] cfg_cmd_size,
    output wire [`IRM_RING_INDEX_W-1:0] cfg_cmd_tail,
    output wire                         cfg_cmd_head_write,
    output wire [`IRM_RING_INDEX_W-1:0] cfg_cmd_head_data,
    output wire [                 39:0] cfg_log_base,
    output wire [ `IRM_RING_SIZE_W-1:0] cfg_log_size,
    output wire [`IRM_RING_INDEX_W-1:0] cfg_log_head,
    output wire                         cfg_log_tail_write,
    output wire [`IRM_RING_INDEX_W-1:0] cfg_log_tail_data,
    output wire                         cfg_log_drops_clear,
    output wire [ `IRM_THRESHOLD_W-1:0] cfg_threshold,
    output wire [    `IRM_WINDOW_W-1:0] cfg_window,
    output wire                         cfg_contain_write,
    output wire                         cfg_contain_drops_clear,

    input wire [`IRM_RING_INDEX_W-1:0] st_cmd_head,
    input wire                         st_cmd_busy,
    input wire                         st_cmd_halted,
    input wire [`IRM_RING_INDEX_W-1:0] st_log_tail,
    input wire [                 31:0] st_log_drops,
    input wire                         st_log_overflow_set,
    input wire                         st_log_error_set,
    input wire                         st_contain_full_set,
    input wire [                 31:0] st_contain_status,
    input wire [                 31:0] st_contain_drops,
    input wire [       `IRM_IRQ_W-1:0] st_irq_status,
    input wire                         st_axi_unexpected_set
);

  localparam CTRL_W = 4;
  localparam STICKY_W = 4;
  localparam MSG_VECTOR_W = 10;
  localparam BASE_HI_W = 20;
  localparam BASE_LO_W = 20;
  localparam [31:0] CONTAIN_RESET = {`IRM_CONTAIN_WINDOW_RESET, `IRM_CONTAIN_THRESHOLD_RESET};

  reg [CTRL_W-1:0] ctrl_reg;
  reg [STICKY_W-1:0] sticky_reg;
  reg [`IRM_IRQ_W-1:0] irq_enable_reg;
  reg [31:0] msg_dest_reg;
  reg [`IRM_VECTOR_W-1:0] msg_vector_reg;
  reg [`IRM_KIND_W-1:0] msg_kind_reg;
  reg [BASE_LO_W-1:0] table_lo_reg;
  reg [BASE_LO_W-1:0] staged_lo_reg;
  reg [BASE_HI_W-1:0] table_hi_reg;
  reg [`IRM_TABLE_SIZE_W-1:0] table_size_reg;
  reg [BASE_LO_W-1:0] cmd_lo_reg;
  reg [BASE_HI_W-1:0] cmd_hi_reg;
  reg [`IRM_RING_SIZE_W-1:0] cmd_size_reg;
  reg [`IRM_RING_INDEX_W-1:0] cmd_tail_reg;
  reg [BASE_LO_W-1:0] log_lo_reg;
  reg [BASE_HI_W-1:0] log_hi_reg;
  reg [`IRM_RING_SIZE_W-1:0] log_size_reg;
  reg [`IRM_RING_INDEX_W-1:0] log_head_reg;
  reg [31:0] contain_reg;

  reg [31:0] rdata_reg;
  reg error_reg;

  // access decode
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire write = access && s_apb_pwrite && !error_reg;
  wire [31:0] mask = {
    {8{s_apb_pstrb[3]}}, {8{s_apb_pstrb[2]}}, {8{s_apb_pstrb[1]}}, {8{s_apb_pstrb[0]}}
  };
  wire [31:0] wdata = s_apb_pwdata & mask;
  wire strobed = |s_apb_pstrb;
  wire [`IRM_APB_ADDR_W-1:0] addr = s_apb_paddr;

  // read view
  wire [31:0] status_view = {26'd0, st_cmd_busy, sticky_reg, st_cmd_halted};

  reg [31:0] view;
  reg mapped;
  always @* begin
    view   = 32'd0;
    mapped = 1'b1;
    case (addr)
      `IRM_REG_VERSION:        view = `IRM_VERSION_VALUE;
      `IRM_REG_CTRL:           view[CTRL_W-1:0] = ctrl_reg;
      `IRM_REG_STATUS:         view = status_view;
      `IRM_REG_IRQ_STATUS:     view[`IRM_IRQ_W-1:0] = st_irq_status;
      `IRM_REG_IRQ_ENABLE:     view[`IRM_IRQ_W-1:0] = irq_enable_reg;
      `IRM_REG_MSG_DEST:       view = msg_dest_reg;
      `IRM_REG_MSG_VECTOR:     view[MSG_VECTOR_W-1:0] = {msg_kind_reg, msg_vector_reg};
      `IRM_REG_TABLE_BASE_LO:  view[31:12] = staged_lo_reg;
      `IRM_REG_TABLE_BASE_HI:  view[BASE_HI_W-1:0] = table_hi_reg;
      `IRM_REG_TABLE_SIZE:     view[`IRM_TABLE_SIZE_W-1:0] = table_size_reg;
      `IRM_REG_CMD_BASE_LO:    view[31:12] = cmd_lo_reg;
      `IRM_REG_CMD_BASE_HI:    view[BASE_HI_W-1:0] = cmd_hi_reg;
      `IRM_REG_CMD_SIZE:       view[`IRM_RING_SIZE_W-1:0] = cmd_size_reg;
      `IRM_REG_CMD_HEAD:       view[`IRM_RING_INDEX_W-1:0] = st_cmd_head;
      `IRM_REG_CMD_TAIL:       view[`IRM_RING_INDEX_W-1:0] = cmd_tail_reg;
      `IRM_REG_LOG_BASE_LO:    view[31:12] = log_lo_reg;
      `IRM_REG_LOG_BASE_HI:    view[BASE_HI_W-1:0] = log_hi_reg;
      `IRM_REG_LOG_SIZE:       view[`IRM_RING_SIZE_W-1:0] = log_size_reg;
      `IRM_REG_LOG_HEAD:       view[`IRM_RING_INDEX_W-1:0] = log_head_reg;
      `IRM_REG_LOG_TAIL:       view[`IRM_RING_INDEX_W-1:0] = st_log_tail;
      `IRM_REG_LOG_DROPS:      view = st_log_drops;
      `IRM_REG_CONTAIN_CTRL:   view = contain_reg;
      `IRM_REG_CONTAIN_STATUS: view = st_contain_status;
      `IRM_REG_CONTAIN_DROPS:  view = st_contain_drops;
      default:                 mapped = 1'b0;
    endcase
  end

  wire setup_error = !mapped || (addr[1:0] != 2'b00);

  // setup phase captures the read data and the decode
  always @(posedge clk) begin
    if (!rst_n) begin
      rdata_reg <= 32'd0;
      error_reg <= 1'b0;
    end else if (setup) begin
      rdata_reg <= setup_error ? 32'd0 : view;
      error_reg <= setup_error;
    end
  end

  assign s_apb_pready  = 1'b1;
  assign s_apb_prdata  = (s_apb_psel && !s_apb_pwrite) ? rdata_reg : 32'd0;
  assign s_apb_pslverr = access && error_reg;

  // register writes at the end of the access phase, merged by byte strobe
  // into the word that the address reads, which is in the same place for
  // every field
  wire [31:0] merged = (view & ~mask) | wdata;

  // kind 3 is reserved on m_int, so a write of it keeps the stored kind and
  // still takes the vector byte
  wire [`IRM_KIND_W-1:0] merged_kind = merged[MSG_VECTOR_W-1:`IRM_VECTOR_W];
  wire kind_legal = (merged_kind != `IRM_KIND_RSVD);

  always @(posedge clk) begin
    if (!rst_n) begin
      ctrl_reg       <= {CTRL_W{1'b0}};
      irq_enable_reg <= {`IRM_IRQ_W{1'b0}};
      msg_dest_reg   <= 32'd0;
      msg_vector_reg <= {`IRM_VECTOR_W{1'b0}};
      msg_kind_reg   <= `IRM_KIND_FIXED;
      table_lo_reg   <= {BASE_LO_W{1'b0}};
      staged_lo_reg  <= {BASE_LO_W{1'b0}};
      table_hi_reg   <= {BASE_HI_W{1'b0}};
      table_size_reg <= {`IRM_TABLE_SIZE_W{1'b0}};
      cmd_lo_reg     <= {BASE_LO_W{1'b0}};
      cmd_hi_reg     <= {BASE_HI_W{1'b0}};
      cmd_size_reg   <= {`IRM_RING_SIZE_W{1'b0}};
      cmd_tail_reg   <= {`IRM_RING_INDEX_W{1'b0}};
      log_lo_reg     <= {BASE_LO_W{1'b0}};
      log_hi_reg     <= {BASE_HI_W{1'b0}};
      log_size_reg   <= {`IRM_RING_SIZE_W{1'b0}};
      log_head_reg   <= {`IRM_RING_INDEX_W{1'b0}};
      contain_reg    <= CONTAIN_RESET;
    end else if (write) begin
      case (addr)
        `IRM_REG_CTRL:          ctrl_reg <= merged[CTRL_W-1:0];
        `IRM_REG_IRQ_ENABLE:    irq_enable_reg <= merged[`IRM_IRQ_W-1:0];
        `IRM_REG_MSG_DEST:      msg_dest_reg <= merged;
        `IRM_REG_MSG_VECTOR: begin
          msg_vector_reg <= merged[`IRM_VECTOR_W-1:0];
          if (kind_legal) msg_kind_reg <= merged_kind;
        end
        // the low half waits for the high half, so no fetch sees a base
        // made of two writes
        `IRM_REG_TABLE_BASE_LO: staged_lo_reg <= merged[31:12];
        `IRM_REG_TABLE_BASE_HI: begin
          table_hi_reg <= merged[BASE_HI_W-1:0];
          table_lo_reg <= staged_lo_reg;
        end
        `IRM_REG_TABLE_SIZE:    table_size_reg <= merged[`IRM_TABLE_SIZE_W-1:0];
        `IRM_REG_CMD_BASE_LO:   cmd_lo_reg <= merged[31:12];
        `IRM_REG_CMD_BASE_HI:   cmd_hi_reg <= merged[BASE_HI_W-1:0];
        `IRM_REG_CMD_SIZE:      cmd_size_reg <= merged[`IRM_RING_SIZE_W-1:0];
        `IRM_REG_CMD_TAIL:      cmd_tail_reg <= merged[`IRM_RING_INDEX_W-1:0];
        `IRM_REG_LOG_BASE_LO:   log_lo_reg <= merged[31:12];
        `IRM_REG_LOG_BASE_HI:   log_hi_reg <= merged[BASE_HI_W-1:0];
        `IRM_REG_LOG_SIZE:      log_size_reg <= merged[`IRM_RING_SIZE_W-1:0];
        `IRM_REG_LOG_HEAD:      log_head_reg <= merged[`IRM_RING_INDEX_W-1:0];
        `IRM_REG_CONTAIN_CTRL:  contain_reg <= merged;
        default:                ;
      endcase
    end
  end

  // sticky status, a set in the same cycle as a clear wins
  wire [STICKY_W-1:0] sticky_set = {
    st_contain_full_set, st_axi_unexpected_set, st_log_error_set, st_log_overflow_set
  };
  wire status_write = write && (addr == `IRM_REG_STATUS);
  wire [STICKY_W-1:0] sticky_clear = status_write ? wdata[STICKY_W:1] : {STICKY_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      sticky_reg <= {STICKY_W{1'b0}};
    end else begin
      sticky_reg <= (sticky_reg & ~sticky_clear) | sticky_set;
    end
  end

  // pulses to the units in the access phase, so that a read in the next
  // transfer sees the unit's register already updated
  assign cfg_cmd_head_write = write && (addr == `IRM_REG_CMD_HEAD) &&
      !ctrl_reg[`IRM_CTRL_CMD_EN] && !st_cmd_busy;
  assign cfg_log_tail_write = write && (addr == `IRM_REG_LOG_TAIL) && !ctrl_reg[`IRM_CTRL_LOG_EN];
  assign cfg_cmd_head_data = merged[`IRM_RING_INDEX_W-1:0];
  assign cfg_log_tail_data = merged[`IRM_RING_INDEX_W-1:0];
  assign cfg_log_drops_clear = write && strobed && (addr == `IRM_REG_LOG_DROPS);
  assign cfg_contain_write = write && (addr == `IRM_REG_CONTAIN_CTRL);
  assign cfg_contain_drops_clear = write && strobed && (addr == `IRM_REG_CONTAIN_DROPS);
  assign cfg_irq_clear = (write && (addr == `IRM_REG_IRQ_STATUS)) ?
      wdata[`IRM_IRQ_W-1:0] : {`IRM_IRQ_W{1'b0}};

  assign cfg_cmd_en = ctrl_reg[`IRM_CTRL_CMD_EN];
  assign cfg_log_en = ctrl_reg[`IRM_CTRL_LOG_EN];
  assign cfg_compat_pass = ctrl_reg[`IRM_CTRL_COMPAT_PASS];
  assign cfg_msg_en = ctrl_reg[`IRM_CTRL_MSG_EN];
  assign cfg_msg_dest = msg_dest_reg;
  assign cfg_msg_vector = msg_vector_reg;
  assign cfg_msg_kind = msg_kind_reg;
  assign cfg_irq_enable = irq_enable_reg;
  assign cfg_table_base = {table_hi_reg, table_lo_reg};
  assign cfg_table_size = table_size_reg;
  assign cfg_cmd_base = {cmd_hi_reg, cmd_lo_reg};
  assign cfg_cmd_size = cmd_size_reg;
  assign cfg_cmd_tail = cmd_tail_reg;
  assign cfg_log_base = {log_hi_reg, log_lo_reg};
  assign cfg_log_size = log_size_reg;
  assign cfg_log_head = log_head_reg;
  assign cfg_threshold = contain_reg[`IRM_THRESHOLD_W-1:0];
  assign cfg_window = contain_reg[31:`IRM_THRESHOLD_W];

endmodule
