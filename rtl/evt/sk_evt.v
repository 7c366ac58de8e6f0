`include "sk_defs.vh"

module sk_evt (
    input wire  clk,
    input wire  rst_n,
    input wire  ev0_valid,
    input wire [`SK_EVT_TYPE_W-1:0] ev0_type,
    input wire [`SK_REASON_W-1:0] ev0_reason,
    input wire [`SK_RID_W-1:0] ev0_rid,
    input wire  ev0_pasid_valid,
    input wire [`SK_PASID_W-1:0] ev0_pasid,
    input wire  ev0_write,
    input wire [`SK_VA_W-1:0] ev0_addr,
    input wire  ev1_valid,
    input wire [`SK_EVT_TYPE_W-1:0] ev1_type,
    input wire [`SK_REASON_W-1:0] ev1_reason,
    input wire [`SK_RID_W-1:0] ev1_rid,
    input wire  ev1_pasid_valid,
    input wire [`SK_PASID_W-1:0] ev1_pasid,
    input wire  ev1_write,
    input wire [`SK_VA_W-1:0] ev1_addr,
    input wire  cw_irq,
    input wire  halt_irq,
    output wire  m_aw_valid,
    input wire  m_aw_ready,
    output wire [`SK_AXI_ID_W-1:0] m_aw_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    output wire [`SK_AXI_DATA_W-1:0] m_aw_data,
    output wire [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input wire  mb_valid,
    input wire [`SK_AXI_ID_W-1:0] mb_id,
    input wire [1:0] mb_resp,
    input wire  cfg_evt_en,
    input wire [`SK_PPN_W-1:0] cfg_evt_base,
    input wire [`SK_RING_LOG_W-1:0] cfg_evt_log,
    input wire [`SK_RING_OFF_W-1:0] cfg_evt_head,
    input wire  cfg_evt_tail_wr,
    input wire [`SK_RING_OFF_W-1:0] cfg_evt_tail,
    input wire  cfg_msi_en,
    input wire [`SK_PA_W-1:0] cfg_msi_addr,
    input wire [31:0] cfg_msi_data,
    input wire [`SK_IRQ_W-1:0] cfg_irq_en,
    input wire [`SK_IRQ_W-1:0] cfg_irq_clr,
    input wire  cfg_ovf_clr,
    input wire  cfg_err_clr,
    input wire  cfg_drop_clr,
    output wire [`SK_RING_OFF_W-1:0] st_evt_tail,
    output wire [`SK_IRQ_W-1:0] st_irq_status,
    output wire  st_evt_overflow,
    output wire  st_evt_error,
    output wire [31:0] st_drop_count,
    output wire  irq
);

  assign m_aw_valid = 0;
  assign m_aw_id = 0;
  assign m_aw_addr = 0;
  assign m_aw_data = 0;
  assign m_aw_strb = 0;
  assign st_evt_tail = 0;
  assign st_irq_status = 0;
  assign st_evt_overflow = 0;
  assign st_evt_error = 0;
  assign st_drop_count = 0;
  assign irq = 0;

endmodule
