`include "sk_irm_defs.vh"

module sk_irm_cmd #(
    parameter PAGE_SHIFT = 12
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    input  wire                                         cfg_cmd_en,
    input  wire [             `IRM_PA_W-PAGE_SHIFT-1:0] cfg_cmd_base,
    input  wire [                 `IRM_RING_SIZE_W-1:0] cfg_cmd_size,
    input  wire [                `IRM_RING_INDEX_W-1:0] cfg_cmd_tail,
    input  wire                                         cfg_cmd_head_write,
    input  wire [                `IRM_RING_INDEX_W-1:0] cfg_cmd_head_data,
    output wire [                `IRM_RING_INDEX_W-1:0] st_cmd_head,
    output wire                                         st_cmd_busy,
    output wire                                         st_cmd_halted,
    output wire                                         cmd_ar_valid,
    input  wire                                         cmd_ar_ready,
    output wire [                  `IRM_AXI_ADDR_W-1:0] cmd_ar_addr,
    input  wire                                         cmd_r_valid,
    input  wire [                       `IRM_CMD_W-1:0] cmd_r_data,
    input  wire                                         cmd_r_error,
    output wire                                         cmd_aw_valid,
    input  wire                                         cmd_aw_ready,
    output wire [                  `IRM_AXI_ADDR_W-1:0] cmd_aw_addr,
    output wire [  `IRM_CMD_DATA_HI-`IRM_CMD_DATA_LO:0] cmd_aw_data,
    input  wire                                         cmd_b_valid,
    input  wire                                         cmd_b_error,
    output wire                                         cop_valid,
    input  wire                                         cop_ready,
    output wire [                        `IRM_OP_W-1:0] cop_op,
    output wire [                    `IRM_HANDLE_W-1:0] cop_handle,
    output wire [`IRM_CMD_COUNT_HI-`IRM_CMD_COUNT_LO:0] cop_count,
    output wire                                         rel_valid,
    input  wire                                         rel_ready,
    output wire [                       `IRM_RID_W-1:0] rel_rid,
    input  wire                                         epoch,
    input  wire [                                  1:0] msi_busy,
    input  wire [                                  1:0] cache_busy,
    input  wire [                                  1:0] post_busy,
    output wire                                         cf_valid,
    output wire [                      `IRM_CODE_W-1:0] cf_code,
    output wire [                `IRM_RING_INDEX_W-1:0] cf_index,
    output wire                                         ev_cwait,
    output wire                                         ev_halted
);

  localparam ENTRY_SHIFT = 4;
  localparam INDEX_W = `IRM_RING_INDEX_W;
  localparam BASE_W = `IRM_PA_W - PAGE_SHIFT;
  localparam PAGE_INDEX_W = PAGE_SHIFT - ENTRY_SHIFT;
  localparam HIGH_INDEX_W = INDEX_W - PAGE_INDEX_W;
  localparam COUNT_W = `IRM_CMD_COUNT_HI - `IRM_CMD_COUNT_LO + 1;
  localparam [`IRM_RING_SIZE_W-1:0] SIZE_MAX = {`IRM_RING_SIZE_W{1'b1}};
  localparam [`IRM_CMD_W-1:0] ONES = {`IRM_CMD_W{1'b1}};
  localparam [`IRM_CMD_W-1:0] CW_ADDR_BITS =
      (ONES << `IRM_CMD_ADDR_LO) & (ONES >> (`IRM_CMD_W - 1 - `IRM_CMD_ADDR_HI));

  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_IDLE = 4'd0;
  localparam [STATE_W-1:0] S_READ = 4'd1;
  localparam [STATE_W-1:0] S_DATA = 4'd2;
  localparam [STATE_W-1:0] S_DECODE = 4'd3;
  localparam [STATE_W-1:0] S_INV = 4'd4;
  localparam [STATE_W-1:0] S_RELEASE = 4'd5;
  localparam [STATE_W-1:0] S_FLIP = 4'd6;
  localparam [STATE_W-1:0] S_DRAIN = 4'd7;
  localparam [STATE_W-1:0] S_STORE = 4'd8;
  localparam [STATE_W-1:0] S_STORE_RESP = 4'd9;

  reg [STATE_W-1:0] state_reg;
  reg [INDEX_W-1:0] head_reg;
  reg halted_reg;
  reg [`IRM_CMD_W-1:0] cmd_reg;
  reg read_error_reg;
  reg old_epoch_reg;
  reg drained_reg;

  reg ar_valid_reg;
  reg [`IRM_AXI_ADDR_W-1:0] ar_addr_reg;
  reg aw_valid_reg;
  reg cop_valid_reg;
  reg [`IRM_OP_W-1:0] cop_op_reg;
  reg [`IRM_HANDLE_W-1:0] cop_handle_reg;
  reg [COUNT_W-1:0] cop_count_reg;
  reg rel_valid_reg;
  reg cf_valid_reg;
  reg [`IRM_CODE_W-1:0] cf_code_reg;
  reg [INDEX_W-1:0] cf_index_reg;
  reg ev_cwait_reg;
  reg ev_halted_reg;

  // ring position
  wire [INDEX_W-1:0] ring_mask = {INDEX_W{1'b1}} >> (SIZE_MAX - cfg_cmd_size);
  wire [INDEX_W-1:0] head_index = head_reg & ring_mask;
  wire [INDEX_W-1:0] tail_index = cfg_cmd_tail & ring_mask;
  wire [INDEX_W-1:0] head_inc = (head_reg + 1'b1) & ring_mask;
  wire [BASE_W-1:0] page = cfg_cmd_base +
      {{(BASE_W - HIGH_INDEX_W) {1'b0}}, head_index[INDEX_W-1:PAGE_INDEX_W]};
  wire [`IRM_AXI_ADDR_W-1:0] read_addr = {page, head_index[PAGE_INDEX_W-1:0], {ENTRY_SHIFT{1'b0}}};

  // fields
  wire [`IRM_OPC_W-1:0] opcode = cmd_reg[`IRM_CMD_OPC_HI:`IRM_CMD_OPC_LO];
  wire [COUNT_W-1:0] count = cmd_reg[`IRM_CMD_COUNT_HI:`IRM_CMD_COUNT_LO];
  wire [`IRM_HANDLE_W-1:0] handle = cmd_reg[`IRM_CMD_HANDLE_HI:`IRM_CMD_HANDLE_LO];
  wire cw_store = cmd_reg[`IRM_CMD_CW_STORE];
  wire cw_irq = cmd_reg[`IRM_CMD_CW_IRQ];

  // decode
  wire op_entries = (opcode == `IRM_OPC_INV_ENTRIES);
  wire op_all = (opcode == `IRM_OPC_INV_ALL);
  wire op_release = (opcode == `IRM_OPC_RELEASE_DEVICE);
  wire op_wait = (opcode == `IRM_OPC_COMPLETION_WAIT);
  wire op_known = op_entries || op_all || op_release || op_wait;

  // the address of a wait without a store is ignored, alignment included
  reg [`IRM_CMD_W-1:0] reserved;
  always @* begin
    case (opcode)
      `IRM_OPC_INV_ENTRIES: reserved = `IRM_CMD_RSVD_INV_ENTRIES;
      `IRM_OPC_INV_ALL: reserved = `IRM_CMD_RSVD_INV_ALL;
      `IRM_OPC_RELEASE_DEVICE: reserved = `IRM_CMD_RSVD_RELEASE;
      `IRM_OPC_COMPLETION_WAIT:
      reserved = cw_store ? `IRM_CMD_RSVD_CW : (`IRM_CMD_RSVD_CW & ~CW_ADDR_BITS);
      default: reserved = {`IRM_CMD_W{1'b0}};
    endcase
  end
  wire reserved_set = |(cmd_reg & reserved);

  // a count of 16 or more leaves the whole handle in the mask
  wire [`IRM_HANDLE_W-1:0] align_mask = ~({`IRM_HANDLE_W{1'b1}} << count);
  wire range_bad = op_entries && ((count > `IRM_INV_COUNT_MAX) || (|(handle & align_mask)));
  wire illegal = !op_known || reserved_set || range_bad;

  // steps
  wire start = (state_reg == S_IDLE) && cfg_cmd_en && !halted_reg && (head_index != tail_index);
  wire decode_halt = (state_reg == S_DECODE) && (read_error_reg || illegal);
  wire store_resp = (state_reg == S_STORE_RESP) && cmd_b_valid;
  wire store_halt = store_resp && cmd_b_error;
  wire halt = decode_halt || store_halt;

  wire drain = (epoch != old_epoch_reg) && !msi_busy[old_epoch_reg] &&
      !cache_busy[old_epoch_reg] && !post_busy[old_epoch_reg];
  wire wait_done = ((state_reg == S_DRAIN) && drained_reg && !cw_store) ||
      (store_resp && !cmd_b_error);
  wire complete = ((state_reg == S_INV) && cop_ready) ||
      ((state_reg == S_RELEASE) && rel_ready) || wait_done;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= S_IDLE;
      read_error_reg <= 1'b0;
      old_epoch_reg  <= 1'b0;
      ar_valid_reg   <= 1'b0;
      ar_addr_reg    <= {`IRM_AXI_ADDR_W{1'b0}};
      aw_valid_reg   <= 1'b0;
      cop_valid_reg  <= 1'b0;
      cop_op_reg     <= `IRM_OP_INV;
      cop_handle_reg <= {`IRM_HANDLE_W{1'b0}};
      cop_count_reg  <= {COUNT_W{1'b0}};
      rel_valid_reg  <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            ar_valid_reg <= 1'b1;
            ar_addr_reg  <= read_addr;
            state_reg    <= S_READ;
          end
        end
        S_READ: begin
          if (cmd_ar_ready) begin
            ar_valid_reg <= 1'b0;
            state_reg    <= S_DATA;
          end
        end
        S_DATA: begin
          if (cmd_r_valid) begin
            read_error_reg <= cmd_r_error;
            state_reg      <= S_DECODE;
          end
        end
        S_DECODE: begin
          if (read_error_reg || illegal) begin
            state_reg <= S_IDLE;
          end else if (op_release) begin
            rel_valid_reg <= 1'b1;
            state_reg     <= S_RELEASE;
          end else if (op_wait) begin
            cop_valid_reg  <= 1'b1;
            cop_op_reg     <= `IRM_OP_FLIP;
            cop_handle_reg <= {`IRM_HANDLE_W{1'b0}};
            cop_count_reg  <= {COUNT_W{1'b0}};
            old_epoch_reg  <= epoch;
            state_reg      <= S_FLIP;
          end else begin
            cop_valid_reg  <= 1'b1;
            cop_op_reg     <= `IRM_OP_INV;
            cop_handle_reg <= op_all ? {`IRM_HANDLE_W{1'b0}} : handle;
            cop_count_reg  <= op_all ? `IRM_INV_COUNT_MAX : count;
            state_reg      <= S_INV;
          end
        end
        S_INV: begin
          if (cop_ready) begin
            cop_valid_reg <= 1'b0;
            state_reg     <= S_IDLE;
          end
        end
        S_RELEASE: begin
          if (rel_ready) begin
            rel_valid_reg <= 1'b0;
            state_reg     <= S_IDLE;
          end
        end
        S_FLIP: begin
          if (cop_ready) begin
            cop_valid_reg <= 1'b0;
            state_reg     <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (drained_reg) begin
            if (cw_store) begin
              aw_valid_reg <= 1'b1;
              state_reg    <= S_STORE;
            end else begin
              state_reg <= S_IDLE;
            end
          end
        end
        S_STORE: begin
          if (cmd_aw_ready) begin
            aw_valid_reg <= 1'b0;
            state_reg    <= S_STORE_RESP;
          end
        end
        S_STORE_RESP: begin
          if (cmd_b_valid) begin
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // command buffer
  always @(posedge clk) begin
    if ((state_reg == S_DATA) && cmd_r_valid) begin
      cmd_reg <= cmd_r_data;
    end
  end

  // The epoch moves a cycle after the flip handshake, so the busy bits are
  // only looked at once it has moved. The result is registered because the
  // busy bits come from three units.
  always @(posedge clk) begin
    if (!rst_n) begin
      drained_reg <= 1'b0;
    end else begin
      drained_reg <= (state_reg == S_DRAIN) && drain;
    end
  end

  // head and halt
  always @(posedge clk) begin
    if (!rst_n) begin
      head_reg   <= {INDEX_W{1'b0}};
      halted_reg <= 1'b0;
    end else begin
      if (cfg_cmd_head_write) begin
        head_reg <= cfg_cmd_head_data & ring_mask;
      end else if (complete) begin
        head_reg <= head_inc;
      end
      halted_reg <= cfg_cmd_en && (halted_reg || halt);
    end
  end

  // fault and events
  always @(posedge clk) begin
    if (!rst_n) begin
      cf_valid_reg  <= 1'b0;
      cf_code_reg   <= {`IRM_CODE_W{1'b0}};
      cf_index_reg  <= {INDEX_W{1'b0}};
      ev_cwait_reg  <= 1'b0;
      ev_halted_reg <= 1'b0;
    end else begin
      cf_valid_reg  <= halt;
      ev_halted_reg <= halt;
      ev_cwait_reg  <= wait_done && cw_irq;
      if (halt) begin
        cf_code_reg  <= store_halt ? `IRM_CODE_CMD_WRITE :
            read_error_reg ? `IRM_CODE_CMD_READ : `IRM_CODE_ILLEGAL_CMD;
        cf_index_reg <= head_index;
      end
    end
  end

  assign st_cmd_head = head_reg;
  assign st_cmd_busy = (state_reg != S_IDLE);
  assign st_cmd_halted = halted_reg;

  assign cmd_ar_valid = ar_valid_reg;
  assign cmd_ar_addr = ar_addr_reg;
  assign cmd_aw_valid = aw_valid_reg;
  assign cmd_aw_addr = cmd_reg[`IRM_CMD_ADDR_HI:`IRM_CMD_ADDR_LO];
  assign cmd_aw_data = cmd_reg[`IRM_CMD_DATA_HI:`IRM_CMD_DATA_LO];

  assign cop_valid = cop_valid_reg;
  assign cop_op = cop_op_reg;
  assign cop_handle = cop_handle_reg;
  assign cop_count = cop_count_reg;
  assign rel_valid = rel_valid_reg;
  assign rel_rid = cmd_reg[`IRM_CMD_RID_HI:`IRM_CMD_RID_LO];

  assign cf_valid = cf_valid_reg;
  assign cf_code = cf_code_reg;
  assign cf_index = cf_index_reg;
  assign ev_cwait = ev_cwait_reg;
  assign ev_halted = ev_halted_reg;

endmodule
