`include "sk_defs.vh"

module sk_csr (
    input wire  clk,
    input wire  rst_n,
    input wire  s_apb_psel,
    input wire  s_apb_penable,
    input wire  s_apb_pwrite,
    input wire [`SK_APB_ADDR_W-1:0] s_apb_paddr,
    input wire [`SK_APB_DATA_W-1:0] s_apb_pwdata,
    input wire [3:0] s_apb_pstrb,
    input wire [2:0] s_apb_pprot,
    output wire  s_apb_pready,
    output wire [`SK_APB_DATA_W-1:0] s_apb_prdata,
    output wire  s_apb_pslverr,
    output wire [`SK_AXI_ID_W-1:0] m_axi_awid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [7:0] m_axi_awlen,
    output wire [2:0] m_axi_awsize,
    output wire [1:0] m_axi_awburst,
    output wire  m_axi_awvalid,
    input wire  m_axi_awready,
    output wire [`SK_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`SK_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire  m_axi_wlast,
    output wire  m_axi_wvalid,
    input wire  m_axi_wready,
    input wire [`SK_AXI_ID_W-1:0] m_axi_bid,
    input wire [1:0] m_axi_bresp,
    input wire  m_axi_bvalid,
    output wire  m_axi_bready,
    output wire [`SK_AXI_ID_W-1:0] m_axi_arid,
    output wire [`SK_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [7:0] m_axi_arlen,
    output wire [2:0] m_axi_arsize,
    output wire [1:0] m_axi_arburst,
    output wire  m_axi_arvalid,
    input wire  m_axi_arready,
    input wire [`SK_AXI_ID_W-1:0] m_axi_rid,
    input wire [`SK_AXI_DATA_W-1:0] m_axi_rdata,
    input wire [1:0] m_axi_rresp,
    input wire  m_axi_rlast,
    input wire  m_axi_rvalid,
    output wire  m_axi_rready,
    input wire  ptw_ar_valid,
    output wire  ptw_ar_ready,
    input wire [`SK_AXI_ID_W-1:0] ptw_ar_id,
    input wire [`SK_AXI_ADDR_W-1:0] ptw_ar_addr,
    input wire [1:0] ptw_ar_len,
    input wire  ctx_ar_valid,
    output wire  ctx_ar_ready,
    input wire [`SK_AXI_ID_W-1:0] ctx_ar_id,
    input wire [`SK_AXI_ADDR_W-1:0] ctx_ar_addr,
    input wire [1:0] ctx_ar_len,
    input wire  cmd_ar_valid,
    output wire  cmd_ar_ready,
    input wire [`SK_AXI_ID_W-1:0] cmd_ar_id,
    input wire [`SK_AXI_ADDR_W-1:0] cmd_ar_addr,
    input wire [1:0] cmd_ar_len,
    input wire  cmd_aw_valid,
    output wire  cmd_aw_ready,
    input wire [`SK_AXI_ID_W-1:0] cmd_aw_id,
    input wire [`SK_AXI_ADDR_W-1:0] cmd_aw_addr,
    input wire [`SK_AXI_DATA_W-1:0] cmd_aw_data,
    input wire [`SK_AXI_STRB_W-1:0] cmd_aw_strb,
    input wire  evt_aw_valid,
    output wire  evt_aw_ready,
    input wire [`SK_AXI_ID_W-1:0] evt_aw_id,
    input wire [`SK_AXI_ADDR_W-1:0] evt_aw_addr,
    input wire [`SK_AXI_DATA_W-1:0] evt_aw_data,
    input wire [`SK_AXI_STRB_W-1:0] evt_aw_strb,
    output wire  mr_valid,
    output wire [`SK_AXI_ID_W-1:0] mr_id,
    output wire [`SK_AXI_DATA_W-1:0] mr_data,
    output wire [1:0] mr_resp,
    output wire  mr_last,
    output wire  mb_valid,
    output wire [`SK_AXI_ID_W-1:0] mb_id,
    output wire [1:0] mb_resp,
    output wire  cfg_te,
    output wire [`SK_PPN_W-1:0] cfg_dt_base,
    output wire [`SK_RID_W:0] cfg_dt_size,
    output wire [`SK_REASON_W-1:0] cfg_contain_thresh,
    input wire  st_contain_valid,
    input wire [`SK_RID_W-1:0] st_contain_rid,
    output wire  cfg_cmd_en,
    output wire [`SK_PPN_W-1:0] cfg_cmd_base,
    output wire [`SK_RING_LOG_W-1:0] cfg_cmd_log,
    output wire [`SK_RING_OFF_W-1:0] cfg_cmd_tail,
    output wire  cfg_cmd_head_wr,
    output wire [`SK_RING_OFF_W-1:0] cfg_cmd_head,
    output wire  cfg_halt_clr,
    output wire [31:0] cfg_ats_timeout,
    input wire [`SK_RING_OFF_W-1:0] st_cmd_head,
    input wire  st_cmd_halted,
    input wire  st_cmd_busy,
    input wire [31:0] st_cw_count,
    output wire  cfg_evt_en,
    output wire [`SK_PPN_W-1:0] cfg_evt_base,
    output wire [`SK_RING_LOG_W-1:0] cfg_evt_log,
    output wire [`SK_RING_OFF_W-1:0] cfg_evt_head,
    output wire  cfg_evt_tail_wr,
    output wire [`SK_RING_OFF_W-1:0] cfg_evt_tail,
    output wire  cfg_msi_en,
    output wire [`SK_PA_W-1:0] cfg_msi_addr,
    output wire [31:0] cfg_msi_data,
    output wire [`SK_IRQ_W-1:0] cfg_irq_en,
    output wire [`SK_IRQ_W-1:0] cfg_irq_clr,
    output wire  cfg_ovf_clr,
    output wire  cfg_err_clr,
    output wire  cfg_drop_clr,
    input wire [`SK_RING_OFF_W-1:0] st_evt_tail,
    input wire [`SK_IRQ_W-1:0] st_irq_status,
    input wire  st_evt_overflow,
    input wire  st_evt_error,
    input wire [31:0] st_drop_count
);

  assign s_apb_pready = 0;
  assign s_apb_prdata = 0;
  assign s_apb_pslverr = 0;
  assign m_axi_awid = 0;
  assign m_axi_awaddr = 0;
  assign m_axi_awlen = 0;
  assign m_axi_awsize = 0;
  assign m_axi_awburst = 0;
  assign m_axi_awvalid = 0;
  assign m_axi_wdata = 0;
  assign m_axi_wstrb = 0;
  assign m_axi_wlast = 0;
  assign m_axi_wvalid = 0;
  assign m_axi_bready = 0;
  assign m_axi_arid = 0;
  assign m_axi_araddr = 0;
  assign m_axi_arlen = 0;
  assign m_axi_arsize = 0;
  assign m_axi_arburst = 0;
  assign m_axi_arvalid = 0;
  assign m_axi_rready = 0;
  assign ptw_ar_ready = 0;
  assign ctx_ar_ready = 0;
  assign cmd_ar_ready = 0;
  assign cmd_aw_ready = 0;
  assign evt_aw_ready = 0;
  assign mr_valid = 0;
  assign mr_id = 0;
  assign mr_data = 0;
  assign mr_resp = 0;
  assign mr_last = 0;
  assign mb_valid = 0;
  assign mb_id = 0;
  assign mb_resp = 0;
  assign cfg_te = 0;
  assign cfg_dt_base = 0;
  assign cfg_dt_size = 0;
  assign cfg_contain_thresh = 0;
  assign cfg_cmd_en = 0;
  assign cfg_cmd_base = 0;
  assign cfg_cmd_log = 0;
  assign cfg_cmd_tail = 0;
  assign cfg_cmd_head_wr = 0;
  assign cfg_cmd_head = 0;
  assign cfg_halt_clr = 0;
  assign cfg_ats_timeout = 0;
  assign cfg_evt_en = 0;
  assign cfg_evt_base = 0;
  assign cfg_evt_log = 0;
  assign cfg_evt_head = 0;
  assign cfg_evt_tail_wr = 0;
  assign cfg_evt_tail = 0;
  assign cfg_msi_en = 0;
  assign cfg_msi_addr = 0;
  assign cfg_msi_data = 0;
  assign cfg_irq_en = 0;
  assign cfg_irq_clr = 0;
  assign cfg_ovf_clr = 0;
  assign cfg_err_clr = 0;
  assign cfg_drop_clr = 0;

endmodule
