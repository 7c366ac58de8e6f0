`include "sk_defs.vh"

module sk_ctx (
    input wire clk,
    input wire rst_n,
    input wire [`SK_OP_W-1:0] p1_op,
    input wire [`SK_SLOT_W-1:0] p1_slot,
    input wire p1_cbuf_valid,
    input wire [`SK_CBUF_W-1:0] p1_cbuf,
    input wire [`SK_RID_W-1:0] p1_rid,
    output wire c2_hit,
    output wire c2_stale,
    output wire [`SK_ST_W-1:0] c2_status,
    output wire [`SK_REASON_W-1:0] c2_reason,
    output wire [`SK_DOM_W-1:0] c2_domain,
    output wire [`SK_MODE_W-1:0] c2_mode,
    output wire c2_r,
    output wire c2_w,
    output wire c2_ats,
    output wire [`SK_PT_SIZE_W-1:0] c2_pt_size,
    output wire [`SK_PPN_W-1:0] c3_s2_root,
    output wire [`SK_DEPTH_W-1:0] c3_s2_depth,
    output wire [`SK_PPN_W-1:0] c3_pt_ptr,
    input wire cm_valid,
    input wire [`SK_SLOT_W-1:0] cm_slot,
    input wire [`SK_RID_W-1:0] cm_rid,
    output wire cm_ack_valid,
    output wire [`SK_SLOT_W-1:0] cm_ack_slot,
    output wire cm_ack_accept,
    output wire [`SK_CBUF_W-1:0] cm_ack_buf,
    output wire cm_ack_done,
    output wire cd_valid,
    output wire [`SK_CBUF_W-1:0] cd_buf,
    input wire crel_valid,
    input wire [`SK_CBUF_W-1:0] crel_buf,
    output wire cbuf_avail,
    input wire pc_req_valid,
    output wire pc_req_ready,
    input wire [`SK_WALKER_W-1:0] pc_req_walker,
    input wire [`SK_RID_W-1:0] pc_req_rid,
    input wire [`SK_DOM_W-1:0] pc_req_domain,
    input wire [`SK_PASID_W-1:0] pc_req_pasid,
    input wire [`SK_PPN_W-1:0] pc_req_pt_ptr,
    output wire pc_rsp_valid,
    output wire [`SK_WALKER_W-1:0] pc_rsp_walker,
    output wire [`SK_ST_W-1:0] pc_rsp_status,
    output wire [`SK_REASON_W-1:0] pc_rsp_reason,
    output wire [`SK_PPN_W-1:0] pc_rsp_root,
    output wire [`SK_DEPTH_W-1:0] pc_rsp_depth,
    output wire pc_rsp_root_spa_valid,
    output wire [`SK_PPN_W-1:0] pc_rsp_root_spa,
    input wire pc_upd_valid,
    input wire [`SK_RID_W-1:0] pc_upd_rid,
    input wire [`SK_PASID_W-1:0] pc_upd_pasid,
    input wire [`SK_PPN_W-1:0] pc_upd_root_spa,
    input wire inv_valid,
    input wire [`SK_INV_W-1:0] inv_type,
    input wire [`SK_RID_W-1:0] inv_rid,
    input wire [`SK_DOM_W-1:0] inv_domain,
    input wire inv_stage2,
    output wire inv_done,
    output wire m_ar_valid,
    input wire m_ar_ready,
    output wire [`SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [1:0] m_ar_len,
    input wire mr_valid,
    input wire [`SK_AXI_ID_W-1:0] mr_id,
    input wire [`SK_AXI_DATA_W-1:0] mr_data,
    input wire [1:0] mr_resp,
    input wire mr_last,
    input wire [`SK_PPN_W-1:0] cfg_dt_base,
    input wire [`SK_RID_W:0] cfg_dt_size
);

  localparam [1:0] INV_IDLE = 2'd0;
  localparam [1:0] INV_CLEAR = 2'd1;
  localparam [1:0] INV_PASID = 2'd2;
  localparam [1:0] INV_HOLD = 2'd3;

  // the slot number is not needed here
  wire unused_slot = ^p1_slot;

  // replay read port
  wire [`SK_ST_W-1:0] rp_status;
  wire [`SK_REASON_W-1:0] rp_reason;
  wire [`SK_DOM_W-1:0] rp_domain;
  wire [`SK_MODE_W-1:0] rp_mode;
  wire rp_r;
  wire rp_w;
  wire rp_ats;
  wire [`SK_PT_SIZE_W-1:0] rp_pt_size;
  wire [`SK_PPN_W-1:0] rp_s2_root;
  wire [`SK_DEPTH_W-1:0] rp_s2_depth;
  wire [`SK_PPN_W-1:0] rp_pt_ptr;
  wire rp_stale;

  // device-cache fill
  wire fill_valid;
  wire fill_taken;
  wire [`SK_RID_W-1:0] fill_rid;
  wire [`SK_DOM_W-1:0] fill_domain;
  wire [`SK_MODE_W-1:0] fill_mode;
  wire fill_r;
  wire fill_w;
  wire fill_ats;
  wire [`SK_PT_SIZE_W-1:0] fill_pt_size;
  wire [`SK_PPN_W-1:0] fill_s2_root;
  wire [`SK_DEPTH_W-1:0] fill_s2_depth;
  wire [`SK_PPN_W-1:0] fill_pt_ptr;

  // pasid misses, fills and deliveries
  wire [1:0] pc_inflight;
  wire pc_room;
  wire pm_valid;
  wire [`SK_WALKER_W-1:0] pm_walker;
  wire [`SK_RID_W-1:0] pm_rid;
  wire [`SK_DOM_W-1:0] pm_domain;
  wire [`SK_PASID_W-1:0] pm_pasid;
  wire [`SK_PPN_W-1:0] pm_pt_ptr;
  wire pf_valid;
  wire pf_take;
  wire [`SK_CBUF_W-1:0] pf_buf;
  wire [`SK_RID_W-1:0] pf_rid;
  wire [`SK_DOM_W-1:0] pf_domain;
  wire [`SK_PASID_W-1:0] pf_pasid;
  wire [`SK_PPN_W-1:0] pf_root;
  wire [`SK_DEPTH_W-1:0] pf_depth;
  wire pf_passed;
  wire [`SK_CBUF_W-1:0] pf_passed_buf;
  wire dl_allow;
  wire dl_pending;
  wire dl_valid;
  wire [`SK_WALKER_W-1:0] dl_walker;
  wire [`SK_ST_W-1:0] dl_status;
  wire [`SK_REASON_W-1:0] dl_reason;
  wire [`SK_PPN_W-1:0] dl_root;
  wire [`SK_DEPTH_W-1:0] dl_depth;

  // invalidation sequence
  reg [1:0] inv_state_reg;
  reg [`SK_INV_W-1:0] inv_type_reg;
  reg [`SK_RID_W-1:0] inv_rid_reg;
  reg [`SK_DOM_W-1:0] inv_domain_reg;
  reg inv_stage2_reg;
  reg inv_done_reg;
  wire inv_ack;

  wire inv_device = (inv_type_reg == `SK_INV_DEVICE);
  wire inv_pasid = inv_device || ((inv_type_reg == `SK_INV_PAGES) && inv_stage2_reg);
  wire inv_clear = (inv_state_reg == INV_CLEAR) && inv_device;

  always @(posedge clk) begin
    if (!rst_n) begin
      inv_state_reg <= INV_IDLE;
      inv_done_reg  <= 1'b0;
    end else begin
      inv_done_reg <= 1'b0;
      case (inv_state_reg)
        INV_IDLE: begin
          if (inv_valid) begin
            inv_state_reg <= INV_CLEAR;
          end
        end
        INV_CLEAR: begin
          if (inv_pasid) begin
            inv_state_reg <= INV_PASID;
          end else begin
            inv_state_reg <= INV_HOLD;
            inv_done_reg  <= 1'b1;
          end
        end
        INV_PASID: begin
          if (inv_ack) begin
            inv_state_reg <= INV_HOLD;
            inv_done_reg  <= 1'b1;
          end
        end
        default: begin
          if (!inv_valid) begin
            inv_state_reg <= INV_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (inv_state_reg == INV_IDLE) begin
      inv_type_reg   <= inv_type;
      inv_rid_reg    <= inv_rid;
      inv_domain_reg <= inv_domain;
      inv_stage2_reg <= inv_stage2;
    end
  end

  assign inv_done = rst_n && inv_done_reg;

  sk_ctx_dev u_dev (
      .clk          (clk),
      .rst_n        (rst_n),
      .p1_op        (p1_op),
      .p1_cbuf_valid(p1_cbuf_valid),
      .p1_rid       (p1_rid),
      .rp_status    (rp_status),
      .rp_reason    (rp_reason),
      .rp_domain    (rp_domain),
      .rp_mode      (rp_mode),
      .rp_r         (rp_r),
      .rp_w         (rp_w),
      .rp_ats       (rp_ats),
      .rp_pt_size   (rp_pt_size),
      .rp_s2_root   (rp_s2_root),
      .rp_s2_depth  (rp_s2_depth),
      .rp_pt_ptr    (rp_pt_ptr),
      .rp_stale     (rp_stale),
      .c2_hit       (c2_hit),
      .c2_stale     (c2_stale),
      .c2_status    (c2_status),
      .c2_reason    (c2_reason),
      .c2_domain    (c2_domain),
      .c2_mode      (c2_mode),
      .c2_r         (c2_r),
      .c2_w         (c2_w),
      .c2_ats       (c2_ats),
      .c2_pt_size   (c2_pt_size),
      .c3_s2_root   (c3_s2_root),
      .c3_s2_depth  (c3_s2_depth),
      .c3_pt_ptr    (c3_pt_ptr),
      .fill_valid   (fill_valid),
      .fill_taken   (fill_taken),
      .fill_rid     (fill_rid),
      .fill_domain  (fill_domain),
      .fill_mode    (fill_mode),
      .fill_r       (fill_r),
      .fill_w       (fill_w),
      .fill_ats     (fill_ats),
      .fill_pt_size (fill_pt_size),
      .fill_s2_root (fill_s2_root),
      .fill_s2_depth(fill_s2_depth),
      .fill_pt_ptr  (fill_pt_ptr),
      .inv_valid    (inv_valid),
      .inv_clear    (inv_clear),
      .inv_rid      (inv_rid_reg)
  );

  sk_ctx_fetch u_fetch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cm_valid     (cm_valid),
      .cm_slot      (cm_slot),
      .cm_rid       (cm_rid),
      .cm_ack_valid (cm_ack_valid),
      .cm_ack_slot  (cm_ack_slot),
      .cm_ack_accept(cm_ack_accept),
      .cm_ack_buf   (cm_ack_buf),
      .cm_ack_done  (cm_ack_done),
      .cd_valid     (cd_valid),
      .cd_buf       (cd_buf),
      .crel_valid   (crel_valid),
      .crel_buf     (crel_buf),
      .cbuf_avail   (cbuf_avail),
      .rp_buf       (p1_cbuf),
      .rp_status    (rp_status),
      .rp_reason    (rp_reason),
      .rp_domain    (rp_domain),
      .rp_mode      (rp_mode),
      .rp_r         (rp_r),
      .rp_w         (rp_w),
      .rp_ats       (rp_ats),
      .rp_pt_size   (rp_pt_size),
      .rp_s2_root   (rp_s2_root),
      .rp_s2_depth  (rp_s2_depth),
      .rp_pt_ptr    (rp_pt_ptr),
      .rp_stale     (rp_stale),
      .fill_valid   (fill_valid),
      .fill_taken   (fill_taken),
      .fill_rid     (fill_rid),
      .fill_domain  (fill_domain),
      .fill_mode    (fill_mode),
      .fill_r       (fill_r),
      .fill_w       (fill_w),
      .fill_ats     (fill_ats),
      .fill_pt_size (fill_pt_size),
      .fill_s2_root (fill_s2_root),
      .fill_s2_depth(fill_s2_depth),
      .fill_pt_ptr  (fill_pt_ptr),
      .pc_inflight  (pc_inflight),
      .pc_room      (pc_room),
      .pm_valid     (pm_valid),
      .pm_walker    (pm_walker),
      .pm_rid       (pm_rid),
      .pm_domain    (pm_domain),
      .pm_pasid     (pm_pasid),
      .pm_pt_ptr    (pm_pt_ptr),
      .pf_valid     (pf_valid),
      .pf_take      (pf_take),
      .pf_buf       (pf_buf),
      .pf_rid       (pf_rid),
      .pf_domain    (pf_domain),
      .pf_pasid     (pf_pasid),
      .pf_root      (pf_root),
      .pf_depth     (pf_depth),
      .pf_passed    (pf_passed),
      .pf_passed_buf(pf_passed_buf),
      .dl_allow     (dl_allow),
      .dl_pending   (dl_pending),
      .dl_valid     (dl_valid),
      .dl_walker    (dl_walker),
      .dl_status    (dl_status),
      .dl_reason    (dl_reason),
      .dl_root      (dl_root),
      .dl_depth     (dl_depth),
      .inv_valid    (inv_valid),
      .m_ar_valid   (m_ar_valid),
      .m_ar_ready   (m_ar_ready),
      .m_ar_id      (m_ar_id),
      .m_ar_addr    (m_ar_addr),
      .m_ar_len     (m_ar_len),
      .mr_valid     (mr_valid),
      .mr_id        (mr_id),
      .mr_data      (mr_data),
      .mr_resp      (mr_resp),
      .mr_last      (mr_last),
      .cfg_dt_base  (cfg_dt_base),
      .cfg_dt_size  (cfg_dt_size)
  );

  sk_ctx_pasid u_pasid (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pc_req_valid         (pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (pc_req_walker),
      .pc_req_rid           (pc_req_rid),
      .pc_req_domain        (pc_req_domain),
      .pc_req_pasid         (pc_req_pasid),
      .pc_req_pt_ptr        (pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (pc_upd_valid),
      .pc_upd_rid           (pc_upd_rid),
      .pc_upd_pasid         (pc_upd_pasid),
      .pc_upd_root_spa      (pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_req              (inv_state_reg == INV_PASID),
      .inv_by_rid           (inv_device),
      .inv_rid              (inv_rid_reg),
      .inv_domain           (inv_domain_reg),
      .inv_ack              (inv_ack),
      .pc_inflight          (pc_inflight),
      .pc_room              (pc_room),
      .pm_valid             (pm_valid),
      .pm_walker            (pm_walker),
      .pm_rid               (pm_rid),
      .pm_domain            (pm_domain),
      .pm_pasid             (pm_pasid),
      .pm_pt_ptr            (pm_pt_ptr),
      .pf_valid             (pf_valid),
      .pf_take              (pf_take),
      .pf_buf               (pf_buf),
      .pf_rid               (pf_rid),
      .pf_domain            (pf_domain),
      .pf_pasid             (pf_pasid),
      .pf_root              (pf_root),
      .pf_depth             (pf_depth),
      .pf_passed            (pf_passed),
      .pf_passed_buf        (pf_passed_buf),
      .dl_allow             (dl_allow),
      .dl_pending           (dl_pending),
      .dl_valid             (dl_valid),
      .dl_walker            (dl_walker),
      .dl_status            (dl_status),
      .dl_reason            (dl_reason),
      .dl_root              (dl_root),
      .dl_depth             (dl_depth)
  );

endmodule
