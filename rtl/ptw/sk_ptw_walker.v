`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_walker (
    input wire clk,
    input wire rst_n,

    input wire                   alloc_en,
    input wire [  `SK_RID_W-1:0] alloc_rid,
    input wire [  `SK_DOM_W-1:0] alloc_domain,
    input wire [ `SK_MODE_W-1:0] alloc_mode,
    input wire [`SK_PASID_W-1:0] alloc_pasid,
    input wire [  `SK_VPN_W-1:0] alloc_vpn,
    input wire [  `SK_PPN_W-1:0] alloc_s2_root,
    input wire [`SK_DEPTH_W-1:0] alloc_s2_depth,
    input wire [  `SK_PPN_W-1:0] alloc_pt_ptr,
    input wire                   alloc_stale,
    input wire                   alloc_cut,
    input wire                   reserve_en,
    input wire                   release_en,
    input wire                   join_own,

    input wire                    pc_sent,
    input wire                    pc_rsp_en,
    input wire [    `SK_ST_W-1:0] pc_rsp_status,
    input wire [`SK_REASON_W-1:0] pc_rsp_reason,
    input wire [   `SK_PPN_W-1:0] pc_rsp_root,
    input wire [ `SK_DEPTH_W-1:0] pc_rsp_depth,
    input wire                    pc_rsp_root_spa_valid,
    input wire [   `SK_PPN_W-1:0] pc_rsp_root_spa,

    input wire                      ar_sent,
    input wire                      rd_ret,
    input wire [`SK_AXI_DATA_W-1:0] rd_data,
    input wire [               1:0] rd_resp,

    input wire                      eng_pick,
    input wire                      wb_en,
    input wire [`SK_PTW_NEXT_W-1:0] wb_next,
    input wire [      `SK_PG_W-1:0] wb_pg,
    input wire [  `SK_RS_W_ALL-1:0] wb_res,

    input wire dl_pick,
    input wire fl_load,
    input wire fl_sent,
    input wire fl_drop,
    input wire fp_en,
    input wire inv_valid,
    input wire cut_en,

    output wire st_free,
    output wire st_rsv,
    output wire st_joinable,
    output wire st_holding,
    output wire need_pc,
    output wire need_step,
    output wire need_ar,
    output wire need_dl,
    output wire need_fl,

    output wire [      `SK_RID_W-1:0] rid,
    output wire [      `SK_DOM_W-1:0] domain,
    output wire [     `SK_MODE_W-1:0] mode,
    output wire [    `SK_PASID_W-1:0] pasid,
    output wire [      `SK_VPN_W-1:0] vpn,
    output wire [      `SK_PPN_W-1:0] s2_root,
    output wire [    `SK_DEPTH_W-1:0] s2_depth,
    output wire [      `SK_PPN_W-1:0] pt_ptr,
    output wire [      `SK_PPN_W-1:0] s1_root,
    output wire [    `SK_DEPTH_W-1:0] s1_depth,
    output wire                       stale,
    output wire                       cut_done,
    output wire [      `SK_PTE_W-1:0] entry,
    output wire [                1:0] resp,
    output wire [       `SK_PG_W-1:0] pg,
    output wire [   `SK_RS_W_ALL-1:0] res,
    output wire [  `SK_PTW_OWN_W-1:0] own_slots,
    output wire [`SK_PTW_READS_W-1:0] reads
);

  localparam STATE_W = 4;
  localparam FREE = 4'd0;
  localparam RSV = 4'd1;
  localparam CTX_REQ = 4'd2;
  localparam CTX_WAIT = 4'd3;
  localparam STEP = 4'd4;
  localparam ENGINE = 4'd5;
  localparam READ_REQ = 4'd6;
  localparam READ_WAIT = 4'd7;
  localparam DONE = 4'd8;
  localparam HOLD = 4'd9;

  localparam FILL_W = 2;
  localparam FILL_NEED = 2'd0;
  localparam FILL_LOADED = 2'd1;
  localparam FILL_SENT = 2'd2;

  localparam HALF_W = `SK_AXI_DATA_W / 2;

  reg  [        STATE_W-1:0] state_reg;
  reg  [         FILL_W-1:0] fill_reg;
  reg  [      `SK_RID_W-1:0] rid_reg;
  reg  [      `SK_DOM_W-1:0] domain_reg;
  reg  [     `SK_MODE_W-1:0] mode_reg;
  reg  [    `SK_PASID_W-1:0] pasid_reg;
  reg  [      `SK_VPN_W-1:0] vpn_reg;
  reg  [      `SK_PPN_W-1:0] s2_root_reg;
  reg  [    `SK_DEPTH_W-1:0] s2_depth_reg;
  reg  [      `SK_PPN_W-1:0] pt_ptr_reg;
  reg  [      `SK_PPN_W-1:0] s1_root_reg;
  reg  [    `SK_DEPTH_W-1:0] s1_depth_reg;
  reg                        stale_reg;
  reg                        cut_reg;
  reg                        cut_done_reg;
  reg  [      `SK_PTE_W-1:0] entry_reg;
  reg  [                1:0] resp_reg;
  reg  [       `SK_PG_W-1:0] pg_reg;
  reg  [   `SK_RS_W_ALL-1:0] res_reg;
  reg  [  `SK_PTW_OWN_W-1:0] own_reg;
  reg  [`SK_PTW_READS_W-1:0] reads_reg;

  wire                       active = (state_reg != FREE) && (state_reg != RSV);
  wire                       closed = (state_reg == DONE) || (state_reg == HOLD);
  wire                       res_ok = (res_reg[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] == `SK_ST_OK);

  // contained result, cut at a read return
  wire [   `SK_RS_W_ALL-1:0] cut_res;
  assign cut_res[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] = `SK_ST_PAGE_FAULT;
  assign cut_res[`SK_RS_REASON_HI:`SK_RS_REASON_LO] = `SK_PF_CONTAINED;
  assign cut_res[`SK_RS_PPN_HI:`SK_RS_PPN_LO] = {`SK_PPN_W{1'b0}};
  assign cut_res[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO] = `SK_PAGE_4K;
  assign cut_res[`SK_RS_R] = 1'b0;
  assign cut_res[`SK_RS_W] = 1'b0;

  // context error result
  wire [`SK_RS_W_ALL-1:0] ctx_res;
  assign ctx_res[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] = pc_rsp_status;
  assign ctx_res[`SK_RS_REASON_HI:`SK_RS_REASON_LO] = pc_rsp_reason;
  assign ctx_res[`SK_RS_PPN_HI:`SK_RS_PPN_LO] = {`SK_PPN_W{1'b0}};
  assign ctx_res[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO] = `SK_PAGE_4K;
  assign ctx_res[`SK_RS_R] = 1'b0;
  assign ctx_res[`SK_RS_W] = 1'b0;

  // first stage-1 step after the context
  wire [`SK_PG_W-1:0] ctx_pg;
  assign ctx_pg[`SK_PG_STAGE] = `SK_PTW_S1;
  assign ctx_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_MAIN;
  assign ctx_pg[`SK_PG_STEP] = `SK_PTW_STEP_PROBE;
  assign ctx_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = 3'd1;
  assign ctx_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = {`SK_PPN_W{1'b0}};
  assign ctx_pg[`SK_PG_ACC_R] = 1'b1;
  assign ctx_pg[`SK_PG_ACC_W] = 1'b1;
  assign ctx_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = {`SK_PTW_IDX_W{1'b0}};
  assign ctx_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO] = {`SK_PPN_W{1'b0}};
  assign ctx_pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO] = pc_rsp_depth;
  assign ctx_pg[`SK_PG_S1_R] = 1'b1;
  assign ctx_pg[`SK_PG_S1_W] = 1'b1;
  assign ctx_pg[`SK_PG_S1_SIZE_HI:`SK_PG_S1_SIZE_LO] = `SK_PAGE_4K;
  assign ctx_pg[`SK_PG_S1_BASE_HI:`SK_PG_S1_BASE_LO] =
      (mode_reg == `SK_MODE_S1) ? pc_rsp_root : pc_rsp_root_spa;
  assign ctx_pg[`SK_PG_S1_BASE_V] = (mode_reg == `SK_MODE_S1) || pc_rsp_root_spa_valid;

  // first step of a new walk: stage 2 only probes at once, the others fetch the context
  wire [`SK_PG_W-1:0] alloc_pg;
  assign alloc_pg[`SK_PG_STAGE] = (alloc_mode == `SK_MODE_S2) ? `SK_PTW_S2 : `SK_PTW_S1;
  assign alloc_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_MAIN;
  assign alloc_pg[`SK_PG_STEP] = `SK_PTW_STEP_PROBE;
  assign alloc_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = 3'd1;
  assign alloc_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = {`SK_PPN_W{1'b0}};
  assign alloc_pg[`SK_PG_ACC_R] = 1'b1;
  assign alloc_pg[`SK_PG_ACC_W] = 1'b1;
  assign alloc_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = {`SK_PTW_IDX_W{1'b0}};
  assign alloc_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO] = {`SK_PPN_W{1'b0}};
  assign alloc_pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO] = 3'd0;
  assign alloc_pg[`SK_PG_S1_R] = 1'b1;
  assign alloc_pg[`SK_PG_S1_W] = 1'b1;
  assign alloc_pg[`SK_PG_S1_SIZE_HI:`SK_PG_S1_SIZE_LO] = `SK_PAGE_4K;
  assign alloc_pg[`SK_PG_S1_BASE_HI:`SK_PG_S1_BASE_LO] = {`SK_PPN_W{1'b0}};
  assign alloc_pg[`SK_PG_S1_BASE_V] = 1'b0;

  wire ctx_ok = (pc_rsp_status == `SK_ST_OK);
  wire half_sel = pg_reg[`SK_PG_IDX_LO];
  wire [`SK_PTE_W-1:0] rd_entry = half_sel ? rd_data[`SK_AXI_DATA_W-1:HALF_W] : rd_data[HALF_W-1:0];
  wire fill_want = res_ok && !stale_reg && !cut_done_reg;

  // state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= FREE;
      fill_reg <= FILL_NEED;
      stale_reg <= 1'b0;
      cut_reg <= 1'b0;
      cut_done_reg <= 1'b0;
      own_reg <= {`SK_PTW_OWN_W{1'b0}};
      reads_reg <= {`SK_PTW_READS_W{1'b0}};
    end else begin
      case (state_reg)
        FREE: begin
          if (alloc_en) begin
            state_reg <= (alloc_mode == `SK_MODE_S2) ? STEP : CTX_REQ;
          end else if (reserve_en) begin
            state_reg <= RSV;
          end
        end
        RSV: begin
          if (alloc_en) begin
            state_reg <= (alloc_mode == `SK_MODE_S2) ? STEP : CTX_REQ;
          end else if (release_en) begin
            state_reg <= FREE;
          end
        end
        CTX_REQ: begin
          if (pc_sent) begin
            state_reg <= CTX_WAIT;
          end
        end
        CTX_WAIT: begin
          if (pc_rsp_en) begin
            state_reg <= ctx_ok ? STEP : DONE;
          end
        end
        STEP: begin
          if (eng_pick) begin
            state_reg <= ENGINE;
          end
        end
        ENGINE: begin
          if (wb_en) begin
            case (wb_next)
              `SK_PTW_NEXT_STEP: state_reg <= STEP;
              `SK_PTW_NEXT_READ: state_reg <= READ_REQ;
              default: state_reg <= DONE;
            endcase
          end
        end
        READ_REQ: begin
          if (ar_sent) begin
            state_reg <= READ_WAIT;
          end
        end
        READ_WAIT: begin
          if (rd_ret) begin
            state_reg <= cut_reg ? DONE : STEP;
          end
        end
        DONE: begin
          if (dl_pick) begin
            state_reg <= fill_want ? HOLD : FREE;
          end
        end
        HOLD: begin
          case (fill_reg)
            FILL_NEED: begin
              if (stale_reg) begin
                state_reg <= FREE;
              end
            end
            FILL_LOADED: begin
              if (fl_drop) begin
                state_reg <= FREE;
              end
            end
            default: begin
              if (fp_en) begin
                state_reg <= FREE;
              end
            end
          endcase
        end
        default: state_reg <= FREE;
      endcase

      if (state_reg == DONE && dl_pick) begin
        fill_reg <= FILL_NEED;
      end else if (fl_sent) begin
        fill_reg <= FILL_SENT;
      end else if (fl_load) begin
        fill_reg <= FILL_LOADED;
      end

      // a walker active while the window is open never fills or takes joins
      if (alloc_en) begin
        stale_reg <= alloc_stale | inv_valid;
      end else if (active && inv_valid) begin
        stale_reg <= 1'b1;
      end

      if (alloc_en) begin
        cut_reg <= alloc_cut;
      end else if (active && cut_en) begin
        cut_reg <= 1'b1;
      end

      if (alloc_en) begin
        cut_done_reg <= 1'b0;
      end else if (state_reg == READ_WAIT && rd_ret && cut_reg) begin
        cut_done_reg <= 1'b1;
      end

      if (alloc_en) begin
        own_reg <= {{(`SK_PTW_OWN_W - 1) {1'b0}}, 1'b1};
      end else if (join_own) begin
        own_reg <= own_reg + 1'b1;
      end

      if (alloc_en) begin
        reads_reg <= {`SK_PTW_READS_W{1'b0}};
      end else if (ar_sent) begin
        reads_reg <= reads_reg + 1'b1;
      end
    end
  end

  // walk fields
  always @(posedge clk) begin
    if (alloc_en) begin
      rid_reg <= alloc_rid;
      domain_reg <= alloc_domain;
      mode_reg <= alloc_mode;
      pasid_reg <= alloc_pasid;
      vpn_reg <= alloc_vpn;
      s2_root_reg <= alloc_s2_root;
      s2_depth_reg <= alloc_s2_depth;
      pt_ptr_reg <= alloc_pt_ptr;
      pg_reg <= alloc_pg;
    end else if (pc_rsp_en && state_reg == CTX_WAIT) begin
      s1_root_reg <= pc_rsp_root;
      s1_depth_reg <= pc_rsp_depth;
      pg_reg <= ctx_pg;
    end else if (wb_en) begin
      pg_reg <= wb_pg;
    end

    if (pc_rsp_en && state_reg == CTX_WAIT && !ctx_ok) begin
      res_reg <= ctx_res;
    end else if (state_reg == READ_WAIT && rd_ret && cut_reg) begin
      res_reg <= cut_res;
    end else if (wb_en) begin
      res_reg <= wb_res;
    end

    if (state_reg == READ_WAIT && rd_ret) begin
      entry_reg <= rd_entry;
      resp_reg  <= rd_resp;
    end
  end

  assign st_free = (state_reg == FREE);
  assign st_rsv = (state_reg == RSV);
  assign st_joinable = active && !closed && !stale_reg && !cut_reg;
  assign st_holding = closed && !stale_reg && !cut_reg;
  assign need_pc = (state_reg == CTX_REQ);
  assign need_step = (state_reg == STEP);
  assign need_ar = (state_reg == READ_REQ);
  assign need_dl = (state_reg == DONE);
  assign need_fl = (state_reg == HOLD) && (fill_reg == FILL_NEED) && !stale_reg;

  assign rid = rid_reg;
  assign domain = domain_reg;
  assign mode = mode_reg;
  assign pasid = pasid_reg;
  assign vpn = vpn_reg;
  assign s2_root = s2_root_reg;
  assign s2_depth = s2_depth_reg;
  assign pt_ptr = pt_ptr_reg;
  assign s1_root = s1_root_reg;
  assign s1_depth = s1_depth_reg;
  assign stale = stale_reg;
  assign cut_done = cut_done_reg;
  assign entry = entry_reg;
  assign resp = resp_reg;
  assign pg = pg_reg;
  assign res = res_reg;
  assign own_slots = own_reg;
  assign reads = reads_reg;

endmodule
