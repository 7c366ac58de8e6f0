`include "sk_defs.vh"

module sk_ptw (
    input wire  clk,
    input wire  rst_n,
    input wire  wr_valid,
    input wire [`SK_SLOT_W-1:0] wr_slot,
    input wire  wr_rsv_valid,
    input wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    input wire  wr_rsv_release,
    input wire [`SK_RID_W-1:0] wr_rid,
    input wire [`SK_DOM_W-1:0] wr_domain,
    input wire [`SK_MODE_W-1:0] wr_mode,
    input wire [`SK_PASID_W-1:0] wr_pasid,
    input wire [`SK_VPN_W-1:0] wr_vpn,
    input wire [`SK_PPN_W-1:0] wr_s2_root,
    input wire [`SK_DEPTH_W-1:0] wr_s2_depth,
    input wire [`SK_PPN_W-1:0] wr_pt_ptr,
    input wire  wr_stale,
    output wire  wa_valid,
    output wire [`SK_SLOT_W-1:0] wa_slot,
    output wire [`SK_WACK_W-1:0] wa_kind,
    output wire [`SK_WALKER_W-1:0] wa_walker,
    output wire [`SK_ST_W-1:0] wa_status,
    output wire [`SK_REASON_W-1:0] wa_reason,
    output wire [`SK_PPN_W-1:0] wa_ppn,
    output wire [`SK_SIZE_W-1:0] wa_size,
    output wire  wa_r,
    output wire  wa_w,
    input wire  ww_any,
    output wire  wf_valid,
    output wire [`SK_WALKER_W-1:0] wf_walker,
    output wire  dl_valid,
    output wire [`SK_WALKER_W-1:0] dl_walker,
    output wire [`SK_ST_W-1:0] dl_status,
    output wire [`SK_REASON_W-1:0] dl_reason,
    output wire [`SK_PPN_W-1:0] dl_ppn,
    output wire [`SK_SIZE_W-1:0] dl_size,
    output wire  dl_r,
    output wire  dl_w,
    output wire  dl_rewait_others,
    output wire [`SK_RID_W-1:0] dl_rid,
    output wire  fl_valid,
    input wire  fl_ready,
    output wire [`SK_WALKER_W-1:0] fl_walker,
    output wire [`SK_DOM_W-1:0] fl_domain,
    output wire [`SK_PASID_W-1:0] fl_pasid,
    output wire  fl_s1,
    output wire  fl_s2,
    output wire [`SK_VPN_W-1:0] fl_vpn,
    output wire [`SK_SIZE_W-1:0] fl_size,
    output wire [`SK_PPN_W-1:0] fl_ppn,
    output wire  fl_r,
    output wire  fl_w,
    input wire  fp_valid,
    input wire [`SK_WALKER_W-1:0] fp_walker,
    output wire  pc_req_valid,
    input wire  pc_req_ready,
    output wire [`SK_WALKER_W-1:0] pc_req_walker,
    output wire [`SK_RID_W-1:0] pc_req_rid,
    output wire [`SK_DOM_W-1:0] pc_req_domain,
    output wire [`SK_PASID_W-1:0] pc_req_pasid,
    output wire [`SK_PPN_W-1:0] pc_req_pt_ptr,
    input wire  pc_rsp_valid,
    input wire [`SK_WALKER_W-1:0] pc_rsp_walker,
    input wire [`SK_ST_W-1:0] pc_rsp_status,
    input wire [`SK_REASON_W-1:0] pc_rsp_reason,
    input wire [`SK_PPN_W-1:0] pc_rsp_root,
    input wire [`SK_DEPTH_W-1:0] pc_rsp_depth,
    input wire  pc_rsp_root_spa_valid,
    input wire [`SK_PPN_W-1:0] pc_rsp_root_spa,
    output wire  pc_upd_valid,
    output wire [`SK_RID_W-1:0] pc_upd_rid,
    output wire [`SK_PASID_W-1:0] pc_upd_pasid,
    output wire [`SK_PPN_W-1:0] pc_upd_root_spa,
    input wire  inv_valid,
    input wire [`SK_INV_W-1:0] inv_type,
    input wire [`SK_RID_W-1:0] inv_rid,
    input wire [`SK_DOM_W-1:0] inv_domain,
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
    input wire [`SK_REASON_W-1:0] cfg_contain_thresh,
    output wire  st_contain_valid,
    output wire [`SK_RID_W-1:0] st_contain_rid
);

  assign wa_valid = 0;
  assign wa_slot = 0;
  assign wa_kind = 0;
  assign wa_walker = 0;
  assign wa_status = 0;
  assign wa_reason = 0;
  assign wa_ppn = 0;
  assign wa_size = 0;
  assign wa_r = 0;
  assign wa_w = 0;
  assign wf_valid = 0;
  assign wf_walker = 0;
  assign dl_valid = 0;
  assign dl_walker = 0;
  assign dl_status = 0;
  assign dl_reason = 0;
  assign dl_ppn = 0;
  assign dl_size = 0;
  assign dl_r = 0;
  assign dl_w = 0;
  assign dl_rewait_others = 0;
  assign dl_rid = 0;
  assign fl_valid = 0;
  assign fl_walker = 0;
  assign fl_domain = 0;
  assign fl_pasid = 0;
  assign fl_s1 = 0;
  assign fl_s2 = 0;
  assign fl_vpn = 0;
  assign fl_size = 0;
  assign fl_ppn = 0;
  assign fl_r = 0;
  assign fl_w = 0;
  assign pc_req_valid = 0;
  assign pc_req_walker = 0;
  assign pc_req_rid = 0;
  assign pc_req_domain = 0;
  assign pc_req_pasid = 0;
  assign pc_req_pt_ptr = 0;
  assign pc_upd_valid = 0;
  assign pc_upd_rid = 0;
  assign pc_upd_pasid = 0;
  assign pc_upd_root_spa = 0;
  assign inv_done = 0;
  assign m_ar_valid = 0;
  assign m_ar_id = 0;
  assign m_ar_addr = 0;
  assign m_ar_len = 0;
  assign st_contain_valid = 0;
  assign st_contain_rid = 0;

endmodule
