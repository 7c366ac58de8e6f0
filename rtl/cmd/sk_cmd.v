`include "sk_defs.vh"

module sk_cmd (
    input wire  clk,
    input wire  rst_n,
    output wire  m_atsi_valid,
    input wire  m_atsi_ready,
    output wire [`SK_RID_W-1:0] m_atsi_rid,
    output wire  m_atsi_pasid_valid,
    output wire [`SK_PASID_W-1:0] m_atsi_pasid,
    output wire [`SK_VA_W-1:0] m_atsi_addr,
    output wire [`SK_SIZE_W-1:0] m_atsi_size,
    output wire [`SK_ITAG_W-1:0] m_atsi_itag,
    input wire  s_atsc_valid,
    output wire  s_atsc_ready,
    input wire [`SK_RID_W-1:0] s_atsc_rid,
    input wire [`SK_ITAG_W-1:0] s_atsc_itag,
    output wire  inv_valid,
    output wire [`SK_INV_W-1:0] inv_type,
    output wire [`SK_RID_W-1:0] inv_rid,
    output wire [`SK_DOM_W-1:0] inv_domain,
    output wire [`SK_PASID_W-1:0] inv_pasid,
    output wire  inv_all_pasid,
    output wire  inv_stage2,
    output wire  inv_all_addr,
    output wire [`SK_VPN_W-1:0] inv_vpn,
    output wire [`SK_SIZE_W-1:0] inv_size,
    input wire  inv_done_ctx,
    input wire  inv_done_tlb,
    input wire  inv_done_ptw,
    output wire  fn_valid,
    input wire  fn_ready,
    output wire  fn_dma,
    input wire  fn_done,
    output wire  ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [`SK_REASON_W-1:0] ev_reason,
    output wire [`SK_RID_W-1:0] ev_rid,
    output wire  ev_pasid_valid,
    output wire [`SK_PASID_W-1:0] ev_pasid,
    output wire  ev_write,
    output wire [`SK_VA_W-1:0] ev_addr,
    output wire  cw_irq,
    output wire  halt_irq,
    output wire  m_ar_valid,
    input wire  m_ar_ready,
    output wire [`SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [1:0] m_ar_len,
    output wire  m_aw_valid,
    input wire  m_aw_ready,
    output wire [`SK_AXI_ID_W-1:0] m_aw_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [`SK_AXI_DATA_W-1:0] m_aw_data,
    output wire [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input wire  mr_valid,
    input wire [`SK_AXI_ID_W-1:0] mr_id,
    input wire [`SK_AXI_DATA_W-1:0] mr_data,
    input wire [1:0] mr_resp,
    input wire  mr_last,
    input wire  mb_valid,
    input wire [`SK_AXI_ID_W-1:0] mb_id,
    input wire [1:0] mb_resp,
    input wire  cfg_cmd_en,
    input wire [`SK_PPN_W-1:0] cfg_cmd_base,
    input wire [`SK_RING_LOG_W-1:0] cfg_cmd_log,
    input wire [`SK_RING_OFF_W-1:0] cfg_cmd_tail,
    input wire  cfg_cmd_head_wr,
    input wire [`SK_RING_OFF_W-1:0] cfg_cmd_head,
    input wire  cfg_halt_clr,
    input wire [31:0] cfg_ats_timeout,
    output wire [`SK_RING_OFF_W-1:0] st_cmd_head,
    output wire  st_cmd_halted,
    output wire  st_cmd_busy,
    output wire [31:0] st_cw_count
);

  assign m_atsi_valid = 0;
  assign m_atsi_rid = 0;
  assign m_atsi_pasid_valid = 0;
  assign m_atsi_pasid = 0;
  assign m_atsi_addr = 0;
  assign m_atsi_size = 0;
  assign m_atsi_itag = 0;
  assign s_atsc_ready = 0;
  assign inv_valid = 0;
  assign inv_type = 0;
  assign inv_rid = 0;
  assign inv_domain = 0;
  assign inv_pasid = 0;
  assign inv_all_pasid = 0;
  assign inv_stage2 = 0;
  assign inv_all_addr = 0;
  assign inv_vpn = 0;
  assign inv_size = 0;
  assign fn_valid = 0;
  assign fn_dma = 0;
  assign ev_valid = 0;
  assign ev_type = 0;
  assign ev_reason = 0;
  assign ev_rid = 0;
  assign ev_pasid_valid = 0;
  assign ev_pasid = 0;
  assign ev_write = 0;
  assign ev_addr = 0;
  assign cw_irq = 0;
  assign halt_irq = 0;
  assign m_ar_valid = 0;
  assign m_ar_id = 0;
  assign m_ar_addr = 0;
  assign m_ar_len = 0;
  assign m_aw_valid = 0;
  assign m_aw_id = 0;
  assign m_aw_addr = 0;
  assign m_aw_data = 0;
  assign m_aw_strb = 0;
  assign st_cmd_head = 0;
  assign st_cmd_halted = 0;
  assign st_cmd_busy = 0;
  assign st_cw_count = 0;

endmodule
