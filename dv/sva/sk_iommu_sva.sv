module sk_iommu_sva (
    input logic clk,
    input logic rst_n,
    input logic s_req_ready,
    input logic m_rsp_valid,
    input logic s_rel_ready,
    input logic m_atsi_valid,
    input logic s_atsc_ready,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready,
    input logic s_apb_pready,
    input logic irq
);

  logic reset_last = 1'b0;
  always_ff @(posedge clk) reset_last <= !rst_n;

  // every handshake and irq in reset, from the cycle in which rst_n falls,
  // and in the first cycle after it
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n || reset_last |-> !(s_req_ready || m_rsp_valid ||
      s_rel_ready || m_atsi_valid || s_atsc_ready || m_axi_awvalid || m_axi_wvalid ||
      m_axi_bready || m_axi_arvalid || m_axi_rready || s_apb_pready || irq));

  // the always-ready inputs outside reset
  a_ready_outside_reset :
  assert property (@(posedge clk) rst_n && !reset_last |-> s_rel_ready && s_atsc_ready &&
      m_axi_bready && m_axi_rready && s_apb_pready);

endmodule

bind sk_iommu sk_iommu_sva u_sk_iommu_sva (.*);
