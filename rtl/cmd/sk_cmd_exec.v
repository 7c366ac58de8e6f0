`include "sk_defs.vh"

module sk_cmd_exec (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_cmd_en,
    input  wire                      cfg_halt_clr,
    output wire                      run,
    output wire                      exec_active,
    output wire                      head_advance,
    input  wire                      cmd_valid,
    output wire                      cmd_pop,
    input  wire [     `SK_CMD_W-1:0] cmd_data,
    input  wire                      cmd_error,
    output wire                      inv_valid,
    output wire [     `SK_INV_W-1:0] inv_type,
    output wire [     `SK_RID_W-1:0] inv_rid,
    output wire [     `SK_DOM_W-1:0] inv_domain,
    output wire [   `SK_PASID_W-1:0] inv_pasid,
    output wire                      inv_all_pasid,
    output wire                      inv_stage2,
    output wire                      inv_all_addr,
    output wire [     `SK_VPN_W-1:0] inv_vpn,
    output wire [    `SK_SIZE_W-1:0] inv_size,
    input  wire                      inv_done_ctx,
    input  wire                      inv_done_tlb,
    input  wire                      inv_done_ptw,
    output wire                      fn_valid,
    input  wire                      fn_ready,
    output wire                      fn_dma,
    input  wire                      fn_done,
    output wire                      ats_valid,
    input  wire                      ats_ready,
    output wire [     `SK_RID_W-1:0] ats_rid,
    output wire                      ats_pasid_valid,
    output wire [   `SK_PASID_W-1:0] ats_pasid,
    output wire [      `SK_VA_W-1:0] ats_addr,
    output wire [    `SK_SIZE_W-1:0] ats_size,
    input  wire                      ats_busy,
    output wire                      m_aw_valid,
    input  wire                      m_aw_ready,
    output wire [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [`SK_AXI_DATA_W-1:0] m_aw_data,
    output wire [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input  wire                      mb_valid,
    input  wire [  `SK_AXI_ID_W-1:0] mb_id,
    input  wire                      mb_error,
    output wire                      halt,
    output wire [`SK_EVT_TYPE_W-1:0] halt_type,
    output wire [  `SK_REASON_W-1:0] halt_reason,
    output wire                      cw_irq,
    output wire                      st_cmd_halted,
    output wire [              31:0] st_cw_count
);

  localparam STATE_W = 4;
  localparam S_IDLE = 4'd0;
  localparam S_DECODE = 4'd1;
  localparam S_INV = 4'd2;
  localparam S_FENCE = 4'd3;
  localparam S_FENCE_WAIT = 4'd4;
  localparam S_ATS = 4'd5;
  localparam S_DRAIN = 4'd6;
  localparam S_STORE = 4'd7;
  localparam S_STORE_WAIT = 4'd8;

  localparam DONE_W = 3;
  localparam LANE_W = 2;
  localparam LANE_LO = 2;
  localparam WORD_BYTES = 4;
  localparam WORD_W = 32;
  localparam LANES = `SK_AXI_DATA_W / WORD_W;
  localparam VA_PAGE_W = `SK_VA_W - `SK_VPN_W;

  localparam [`SK_CMD_W-1:0] ONES = {`SK_CMD_W{1'b1}};

  // bits each opcode may set
  localparam [`SK_CMD_W-1:0] OPCODE_BITS =
      (ONES << `SK_CMD_OP_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_OP_HI));
  localparam [`SK_CMD_W-1:0] RID_BITS =
      (ONES << `SK_CMD_RID_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_RID_HI));
  localparam [`SK_CMD_W-1:0] DOM_BITS =
      (ONES << `SK_CMD_DOM_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_DOM_HI));
  localparam [`SK_CMD_W-1:0] PASID_BITS =
      (ONES << `SK_CMD_PASID_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_PASID_HI));
  localparam [`SK_CMD_W-1:0] SIZE_BITS =
      (ONES << `SK_CMD_SIZE_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_SIZE_HI));
  localparam [`SK_CMD_W-1:0] ADDR_BITS =
      (ONES << `SK_CMD_ADDR_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_ADDR_HI));
  localparam [`SK_CMD_W-1:0] CW_DATA_BITS =
      (ONES << `SK_CMD_CW_DATA_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_CW_DATA_HI));
  localparam [`SK_CMD_W-1:0] CW_ADDR_BITS =
      (ONES << `SK_CMD_CW_ADDR_LO) & (ONES >> (`SK_CMD_W - 1 - `SK_CMD_CW_ADDR_HI));
  localparam [`SK_CMD_W-1:0] ONE = {{(`SK_CMD_W - 1) {1'b0}}, 1'b1};
  localparam [`SK_CMD_W-1:0] RANGE_BITS = (ONE << `SK_CMD_ALL_ADDR) | SIZE_BITS | ADDR_BITS;
  localparam [`SK_CMD_W-1:0] INV_DEVICE_BITS = OPCODE_BITS | RID_BITS;
  localparam [`SK_CMD_W-1:0] INV_PAGES_BITS = OPCODE_BITS | RANGE_BITS | DOM_BITS | PASID_BITS |
      (ONE << `SK_CMD_STAGE2) | (ONE << `SK_CMD_ALL_PASID);
  localparam [`SK_CMD_W-1:0] INV_IOTLB_BITS = OPCODE_BITS | RANGE_BITS | RID_BITS | PASID_BITS |
      (ONE << `SK_CMD_PASID_V);
  localparam [`SK_CMD_W-1:0] COMPLETION_WAIT_BITS = OPCODE_BITS | CW_DATA_BITS | CW_ADDR_BITS |
      (ONE << `SK_CMD_CW_STORE) | (ONE << `SK_CMD_CW_IRQ);

  // an invalidation of every address goes to the device with the largest size
  localparam [`SK_SIZE_W-1:0] SIZE_ALL = {`SK_SIZE_W{1'b1}};

  reg [STATE_W-1:0] state_reg;
  reg [`SK_CMD_W-1:0] cmd_reg;
  reg cmd_error_reg;
  reg halted_reg;
  reg [DONE_W-1:0] done_reg;
  reg fn_valid_reg;
  reg fn_dma_reg;
  reg wait_done_reg;
  reg cw_irq_reg;
  reg [31:0] cw_count_reg;

  // fields
  wire [`SK_OPC_W-1:0] opcode = cmd_reg[`SK_CMD_OP_HI:`SK_CMD_OP_LO];
  wire [`SK_SIZE_W-1:0] size = cmd_reg[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO];
  wire [`SK_VPN_W-1:0] vpn = cmd_reg[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO];
  wire all_addr = cmd_reg[`SK_CMD_ALL_ADDR];
  wire cw_store = cmd_reg[`SK_CMD_CW_STORE];
  wire cw_irq_flag = cmd_reg[`SK_CMD_CW_IRQ];
  wire [31:0] cw_data = cmd_reg[`SK_CMD_CW_DATA_HI:`SK_CMD_CW_DATA_LO];
  wire [`SK_AXI_ADDR_W-1:0] cw_addr = {
    cmd_reg[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO], {LANE_LO{1'b0}}
  };

  // decode
  wire op_device = (opcode == `SK_OPC_INV_DEVICE);
  wire op_pages = (opcode == `SK_OPC_INV_PAGES);
  wire op_iotlb = (opcode == `SK_OPC_INV_IOTLB);
  wire op_wait = (opcode == `SK_OPC_COMPLETION_WAIT);
  wire op_known = op_device || op_pages || op_iotlb || op_wait;

  reg [`SK_CMD_W-1:0] allowed;
  always @* begin
    case (opcode)
      `SK_OPC_INV_DEVICE: allowed = INV_DEVICE_BITS;
      `SK_OPC_INV_PAGES: allowed = INV_PAGES_BITS;
      `SK_OPC_INV_IOTLB: allowed = INV_IOTLB_BITS;
      default: allowed = COMPLETION_WAIT_BITS;
    endcase
  end
  wire reserved_set = |(cmd_reg & ~allowed);

  // the page number must be aligned to the range
  wire [`SK_SIZE_W-1:0] align_bits = size - `SK_PAGE_4K;
  wire [`SK_VPN_W-1:0] align_mask = ~({`SK_VPN_W{1'b1}} << align_bits);
  wire misaligned = |(vpn & align_mask);
  wire range_bad = (op_pages || op_iotlb) && !all_addr && ((size < `SK_PAGE_4K) || misaligned);

  wire [`SK_REASON_W-1:0] illegal_reason = !op_known ? `SK_ILC_OPCODE :
      reserved_set ? `SK_ILC_RESERVED : `SK_ILC_RANGE;
  wire illegal = !op_known || reserved_set || range_bad;

  // steps
  wire in_idle = (state_reg == S_IDLE);
  wire start = in_idle && run && cmd_valid;
  wire done_all = &(done_reg |{inv_done_ptw, inv_done_tlb, inv_done_ctx});
  wire store_resp = (state_reg == S_STORE_WAIT) && mb_valid && (mb_id == `SK_AXI_ID_CMD_WR);
  wire store_error = store_resp && mb_error;
  wire decode_halt = (state_reg == S_DECODE) && (cmd_error_reg || illegal);
  wire fence_done = (state_reg == S_FENCE_WAIT) && fn_done;

  wire finish_inv = (state_reg == S_INV) && done_all;
  wire finish_ats = (state_reg == S_ATS) && ats_ready;
  wire finish_wait = (fence_done && op_wait && !cw_store) || (store_resp && !store_error);

  assign halt = decode_halt || store_error;
  assign halt_type = (decode_halt && !cmd_error_reg) ? `SK_EVT_ILLEGAL_COMMAND : `SK_EVT_COMMAND_HW_ERROR;
  assign halt_reason = store_error ? `SK_CHE_STORE : cmd_error_reg ? `SK_CHE_FETCH : illegal_reason;
  assign head_advance = finish_inv || finish_ats || finish_wait;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_IDLE;
      cmd_reg       <= {`SK_CMD_W{1'b0}};
      cmd_error_reg <= 1'b0;
      done_reg      <= {DONE_W{1'b0}};
      fn_valid_reg  <= 1'b0;
      fn_dma_reg    <= 1'b0;
    end else begin
      case (state_reg)
        S_IDLE: begin
          if (start) begin
            cmd_reg       <= cmd_data;
            cmd_error_reg <= cmd_error;
            state_reg     <= S_DECODE;
          end
        end
        S_DECODE: begin
          done_reg <= {DONE_W{1'b0}};
          if (cmd_error_reg || illegal) begin
            state_reg <= S_IDLE;
          end else if (op_device || op_pages) begin
            state_reg <= S_INV;
          end else if (op_iotlb) begin
            state_reg    <= S_FENCE;
            fn_valid_reg <= 1'b1;
            fn_dma_reg   <= 1'b0;
          end else begin
            state_reg <= S_DRAIN;
          end
        end
        S_INV: begin
          done_reg <= done_reg | {inv_done_ptw, inv_done_tlb, inv_done_ctx};
          if (done_all) begin
            state_reg <= S_IDLE;
          end
        end
        S_DRAIN: begin
          if (!ats_busy) begin
            state_reg    <= S_FENCE;
            fn_valid_reg <= 1'b1;
            fn_dma_reg   <= 1'b1;
          end
        end
        S_FENCE: begin
          if (fn_ready) begin
            state_reg    <= S_FENCE_WAIT;
            fn_valid_reg <= 1'b0;
          end
        end
        S_FENCE_WAIT: begin
          if (fn_done) begin
            if (op_iotlb) begin
              state_reg <= S_ATS;
            end else if (cw_store) begin
              state_reg <= S_STORE;
            end else begin
              state_reg <= S_IDLE;
            end
          end
        end
        S_ATS: begin
          if (ats_ready) begin
            state_reg <= S_IDLE;
          end
        end
        S_STORE: begin
          if (m_aw_ready) begin
            state_reg <= S_STORE_WAIT;
          end
        end
        S_STORE_WAIT: begin
          if (store_resp) begin
            state_reg <= S_IDLE;
          end
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  // halt, completion count and interrupt, a cycle after the wait ends
  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg    <= 1'b0;
      wait_done_reg <= 1'b0;
      cw_irq_reg    <= 1'b0;
      cw_count_reg  <= 32'd0;
    end else begin
      if (halt) begin
        halted_reg <= 1'b1;
      end else if (cfg_halt_clr) begin
        halted_reg <= 1'b0;
      end
      wait_done_reg <= finish_wait;
      cw_irq_reg    <= wait_done_reg && cw_irq_flag;
      if (wait_done_reg) begin
        cw_count_reg <= cw_count_reg + 32'd1;
      end
    end
  end

  assign run = cfg_cmd_en && !halted_reg;
  assign exec_active = !in_idle;
  assign cmd_pop = start;

  // no reset gate: the state is clear from the second cycle of reset, and a
  // gate would carry the reset port through three units
  assign inv_valid = state_reg == S_INV;
  assign inv_type = op_device ? `SK_INV_DEVICE : op_pages ? `SK_INV_PAGES : `SK_INV_NONE;
  assign inv_rid = cmd_reg[`SK_CMD_RID_HI:`SK_CMD_RID_LO];
  assign inv_domain = cmd_reg[`SK_CMD_DOM_HI:`SK_CMD_DOM_LO];
  assign inv_pasid = cmd_reg[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO];
  assign inv_all_pasid = cmd_reg[`SK_CMD_ALL_PASID];
  assign inv_stage2 = cmd_reg[`SK_CMD_STAGE2];
  assign inv_all_addr = all_addr;
  assign inv_vpn = vpn;
  assign inv_size = size;

  assign fn_valid = fn_valid_reg && rst_n;
  assign fn_dma = fn_dma_reg;

  assign ats_valid = (state_reg == S_ATS);
  assign ats_rid = cmd_reg[`SK_CMD_RID_HI:`SK_CMD_RID_LO];
  assign ats_pasid_valid = cmd_reg[`SK_CMD_PASID_V];
  assign ats_pasid = cmd_reg[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO];
  assign ats_addr = all_addr ? {`SK_VA_W{1'b0}} : {vpn, {VA_PAGE_W{1'b0}}};
  assign ats_size = all_addr ? SIZE_ALL : size;

  assign m_aw_valid = (state_reg == S_STORE) && rst_n;
  assign m_aw_addr = cw_addr;
  assign m_aw_data = {LANES{cw_data}};
  assign m_aw_strb       = {{(`SK_AXI_STRB_W - WORD_BYTES) {1'b0}}, {WORD_BYTES{1'b1}}}
      << {cw_addr[LANE_LO+LANE_W-1:LANE_LO], {LANE_W{1'b0}}};

  assign cw_irq = cw_irq_reg && rst_n;
  assign st_cmd_halted = halted_reg;
  assign st_cw_count = cw_count_reg;

endmodule
