`include "sk_defs.vh"

module sk_ctx (
    input wire  clk,
    input wire  rst_n,
    input wire [`SK_OP_W-1:0] p1_op,
    input wire [`SK_SLOT_W-1:0] p1_slot,
    input wire  p1_cbuf_valid,
    input wire [`SK_CBUF_W-1:0] p1_cbuf,
    input wire [`SK_RID_W-1:0] p1_rid,
    output wire  c2_hit,
    output wire  c2_stale,
    output wire [`SK_ST_W-1:0] c2_status,
    output wire [`SK_REASON_W-1:0] c2_reason,
    output wire [`SK_DOM_W-1:0] c2_domain,
    output wire [`SK_MODE_W-1:0] c2_mode,
    output wire  c2_r,
    output wire  c2_w,
    output wire  c2_ats,
    output wire [`SK_PT_SIZE_W-1:0] c2_pt_size,
    output wire [`SK_PPN_W-1:0] c3_s2_root,
    output wire [`SK_DEPTH_W-1:0] c3_s2_depth,
    output wire [`SK_PPN_W-1:0] c3_pt_ptr,
    input wire  cm_valid,
    input wire [`SK_SLOT_W-1:0] cm_slot,
    input wire [`SK_RID_W-1:0] cm_rid,
    output wire  cm_ack_valid,
    output wire [`SK_SLOT_W-1:0] cm_ack_slot,
    output wire  cm_ack_accept,
    output wire [`SK_CBUF_W-1:0] cm_ack_buf,
    output wire  cm_ack_done,
    output wire  cd_valid,
    output wire [`SK_CBUF_W-1:0] cd_buf,
    input wire  crel_valid,
    input wire [`SK_CBUF_W-1:0] crel_buf,
    output wire  cbuf_avail,
    input wire  pc_req_valid,
    output wire  pc_req_ready,
    input wire [`SK_WALKER_W-1:0] pc_req_walker,
    input wire [`SK_RID_W-1:0] pc_req_rid,
    input wire [`SK_DOM_W-1:0] pc_req_domain,
    input wire [`SK_PASID_W-1:0] pc_req_pasid,
    input wire [`SK_PPN_W-1:0] pc_req_pt_ptr,
    output wire  pc_rsp_valid,
    output wire [`SK_WALKER_W-1:0] pc_rsp_walker,
    output wire [`SK_ST_W-1:0] pc_rsp_status,
    output wire [`SK_REASON_W-1:0] pc_rsp_reason,
    output wire [`SK_PPN_W-1:0] pc_rsp_root,
    output wire [`SK_DEPTH_W-1:0] pc_rsp_depth,
    output wire  pc_rsp_root_spa_valid,
    output wire [`SK_PPN_W-1:0] pc_rsp_root_spa,
    input wire  pc_upd_valid,
    input wire [`SK_RID_W-1:0] pc_upd_rid,
    input wire [`SK_PASID_W-1:0] pc_upd_pasid,
    input wire [`SK_PPN_W-1:0] pc_upd_root_spa,
    input wire  inv_valid,
    input wire [`SK_INV_W-1:0] inv_type,
    input wire [`SK_RID_W-1:0] inv_rid,
    input wire [`SK_DOM_W-1:0] inv_domain,
    input wire  inv_stage2,
    output wire  inv_done,
    output wire  m_ar_valid,
    input wire  m_ar_ready,
    output wire [`SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [1:0] m_ar_len,
    input wire  mr_valid,
    input wire [`SK_AXI_ID_W-1:0] mr_id,
    input wire [`SK_AXI_DATA_W-1:0] mr_data,
    input wire [1:0] mr_resp,
    input wire  mr_last,
    input wire [`SK_PPN_W-1:0] cfg_dt_base,
    input wire [`SK_RID_W:0] cfg_dt_size
);

  assign c2_hit = 0;
  assign c2_stale = 0;
  assign c2_status = 0;
  assign c2_reason = 0;
  assign c2_domain = 0;
  assign c2_mode = 0;
  assign c2_r = 0;
  assign c2_w = 0;
  assign c2_ats = 0;
  assign c2_pt_size = 0;
  assign c3_s2_root = 0;
  assign c3_s2_depth = 0;
  assign c3_pt_ptr = 0;
  assign cm_ack_valid = 0;
  assign cm_ack_slot = 0;
  assign cm_ack_accept = 0;
  assign cm_ack_buf = 0;
  assign cm_ack_done = 0;
  assign cd_valid = 0;
  assign cd_buf = 0;
  assign cbuf_avail = 0;
  assign pc_req_ready = 0;
  assign pc_rsp_valid = 0;
  assign pc_rsp_walker = 0;
  assign pc_rsp_status = 0;
  assign pc_rsp_reason = 0;
  assign pc_rsp_root = 0;
  assign pc_rsp_depth = 0;
  assign pc_rsp_root_spa_valid = 0;
  assign pc_rsp_root_spa = 0;
  assign inv_done = 0;
  assign m_ar_valid = 0;
  assign m_ar_id = 0;
  assign m_ar_addr = 0;
  assign m_ar_len = 0;

endmodule
