`include "sk_defs.vh"

module sk_req (
    input wire  clk,
    input wire  rst_n,
    input wire  s_req_valid,
    output wire  s_req_ready,
    input wire [`SK_TAG_W-1:0] s_req_tag,
    input wire [`SK_RID_W-1:0] s_req_rid,
    input wire  s_req_pasid_valid,
    input wire [`SK_PASID_W-1:0] s_req_pasid,
    input wire [`SK_VA_W-1:0] s_req_addr,
    input wire [`SK_LEN_W-1:0] s_req_len,
    input wire  s_req_write,
    input wire [`SK_KIND_W-1:0] s_req_kind,
    output wire  m_rsp_valid,
    input wire  m_rsp_ready,
    output wire [`SK_TAG_W-1:0] m_rsp_tag,
    output wire  m_rsp_status,
    output wire [`SK_PA_W-1:0] m_rsp_addr,
    output wire [`SK_SIZE_W-1:0] m_rsp_size,
    output wire  m_rsp_read_ok,
    output wire  m_rsp_write_ok,
    input wire  s_rel_valid,
    output wire  s_rel_ready,
    input wire [`SK_TAG_W-1:0] s_rel_tag,
    output wire [`SK_OP_W-1:0] p1_op,
    output wire [`SK_SLOT_W-1:0] p1_slot,
    output wire  p1_cbuf_valid,
    output wire [`SK_CBUF_W-1:0] p1_cbuf,
    output wire [`SK_RID_W-1:0] p1_rid,
    output wire  p1_pasid_valid,
    output wire [`SK_PASID_W-1:0] p1_pasid,
    output wire [`SK_VA_W-1:0] p1_addr,
    output wire  p1_write,
    output wire [`SK_KIND_W-1:0] p1_kind,
    input wire  mnt_valid,
    input wire  mnt_scan,
    input wire  c2_hit,
    input wire  c2_stale,
    input wire [`SK_ST_W-1:0] c2_status,
    input wire [`SK_REASON_W-1:0] c2_reason,
    input wire [`SK_DOM_W-1:0] c2_domain,
    input wire [`SK_MODE_W-1:0] c2_mode,
    input wire  c2_r,
    input wire  c2_w,
    input wire  c2_ats,
    input wire [`SK_PT_SIZE_W-1:0] c2_pt_size,
    input wire [`SK_PPN_W-1:0] c3_s2_root,
    input wire [`SK_DEPTH_W-1:0] c3_s2_depth,
    input wire [`SK_PPN_W-1:0] c3_pt_ptr,
    input wire  t3_hit,
    input wire [`SK_PPN_W-1:0] t3_ppn,
    input wire [`SK_SIZE_W-1:0] t3_size,
    input wire  t3_r,
    input wire  t3_w,
    input wire  t5_hit,
    input wire [`SK_PPN_W-1:0] t5_ppn,
    input wire [`SK_SIZE_W-1:0] t5_size,
    input wire  t5_r,
    input wire  t5_w,
    output wire  cm_valid,
    output wire [`SK_SLOT_W-1:0] cm_slot,
    output wire [`SK_RID_W-1:0] cm_rid,
    input wire  cm_ack_valid,
    input wire [`SK_SLOT_W-1:0] cm_ack_slot,
    input wire  cm_ack_accept,
    input wire [`SK_CBUF_W-1:0] cm_ack_buf,
    input wire  cm_ack_done,
    input wire  cd_valid,
    input wire [`SK_CBUF_W-1:0] cd_buf,
    output wire  crel_valid,
    output wire [`SK_CBUF_W-1:0] crel_buf,
    input wire  cbuf_avail,
    output wire  wr_valid,
    output wire [`SK_SLOT_W-1:0] wr_slot,
    output wire  wr_rsv_valid,
    output wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    output wire  wr_rsv_release,
    output wire [`SK_RID_W-1:0] wr_rid,
    output wire [`SK_DOM_W-1:0] wr_domain,
    output wire [`SK_MODE_W-1:0] wr_mode,
    output wire [`SK_PASID_W-1:0] wr_pasid,
    output wire [`SK_VPN_W-1:0] wr_vpn,
    output wire [`SK_PPN_W-1:0] wr_s2_root,
    output wire [`SK_DEPTH_W-1:0] wr_s2_depth,
    output wire [`SK_PPN_W-1:0] wr_pt_ptr,
    output wire  wr_stale,
    input wire  wa_valid,
    input wire [`SK_SLOT_W-1:0] wa_slot,
    input wire [`SK_WACK_W-1:0] wa_kind,
    input wire [`SK_WALKER_W-1:0] wa_walker,
    input wire [`SK_ST_W-1:0] wa_status,
    input wire [`SK_REASON_W-1:0] wa_reason,
    input wire [`SK_PPN_W-1:0] wa_ppn,
    input wire [`SK_SIZE_W-1:0] wa_size,
    input wire  wa_r,
    input wire  wa_w,
    output wire  ww_any,
    input wire  wf_valid,
    input wire [`SK_WALKER_W-1:0] wf_walker,
    input wire  dl_valid,
    input wire [`SK_WALKER_W-1:0] dl_walker,
    input wire [`SK_ST_W-1:0] dl_status,
    input wire [`SK_REASON_W-1:0] dl_reason,
    input wire [`SK_PPN_W-1:0] dl_ppn,
    input wire [`SK_SIZE_W-1:0] dl_size,
    input wire  dl_r,
    input wire  dl_w,
    input wire  dl_rewait_others,
    input wire [`SK_RID_W-1:0] dl_rid,
    input wire  inv_window,
    input wire  fn_valid,
    output wire  fn_ready,
    input wire  fn_dma,
    output wire  fn_done,
    output wire  ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [`SK_REASON_W-1:0] ev_reason,
    output wire [`SK_RID_W-1:0] ev_rid,
    output wire  ev_pasid_valid,
    output wire [`SK_PASID_W-1:0] ev_pasid,
    output wire  ev_write,
    output wire [`SK_VA_W-1:0] ev_addr,
    input wire  cfg_te
);

  assign s_req_ready = 0;
  assign m_rsp_valid = 0;
  assign m_rsp_tag = 0;
  assign m_rsp_status = 0;
  assign m_rsp_addr = 0;
  assign m_rsp_size = 0;
  assign m_rsp_read_ok = 0;
  assign m_rsp_write_ok = 0;
  assign s_rel_ready = 0;
  assign p1_op = 0;
  assign p1_slot = 0;
  assign p1_cbuf_valid = 0;
  assign p1_cbuf = 0;
  assign p1_rid = 0;
  assign p1_pasid_valid = 0;
  assign p1_pasid = 0;
  assign p1_addr = 0;
  assign p1_write = 0;
  assign p1_kind = 0;
  assign cm_valid = 0;
  assign cm_slot = 0;
  assign cm_rid = 0;
  assign crel_valid = 0;
  assign crel_buf = 0;
  assign wr_valid = 0;
  assign wr_slot = 0;
  assign wr_rsv_valid = 0;
  assign wr_rsv_walker = 0;
  assign wr_rsv_release = 0;
  assign wr_rid = 0;
  assign wr_domain = 0;
  assign wr_mode = 0;
  assign wr_pasid = 0;
  assign wr_vpn = 0;
  assign wr_s2_root = 0;
  assign wr_s2_depth = 0;
  assign wr_pt_ptr = 0;
  assign wr_stale = 0;
  assign ww_any = 0;
  assign fn_ready = 0;
  assign fn_done = 0;
  assign ev_valid = 0;
  assign ev_type = 0;
  assign ev_reason = 0;
  assign ev_rid = 0;
  assign ev_pasid_valid = 0;
  assign ev_pasid = 0;
  assign ev_write = 0;
  assign ev_addr = 0;

endmodule
