`timescale 1ns / 1ps
module sk_irm_harness (
    output logic clk,
    input  logic rst_n
);
  import sk_irm_tb_pkg::*;

  initial clk = 1'b0;
  always #1.25 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  logic s_msi_valid;
  logic s_msi_ready;
  logic [15:0] s_msi_rid;
  logic [31:0] s_msi_addr;
  logic [31:0] s_msi_data;
  logic m_int_valid;
  logic m_int_ready;
  logic [31:0] m_int_dest;
  logic [7:0] m_int_vector;
  logic [1:0] m_int_kind;
  logic [4:0] m_axi_awid;
  logic [51:0] m_axi_awaddr;
  logic [7:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [5:0] m_axi_awatop;
  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [127:0] m_axi_wdata;
  logic [15:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [4:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [4:0] m_axi_arid;
  logic [51:0] m_axi_araddr;
  logic [7:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [4:0] m_axi_rid;
  logic [127:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [11:0] s_apb_paddr;
  logic [31:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic s_apb_pready;
  logic [31:0] s_apb_prdata;
  logic s_apb_pslverr;
  logic irq;

  sk_irm dut (.*);

  sk_irm_tb_msi msi (.*);

  sk_irm_tb_sink sink (.*);

  sk_irm_tb_cpu cpu (.*);

  sk_irm_tb_mem mem (
      .clk,
      .rst_n,
      .awid(m_axi_awid),
      .awaddr(m_axi_awaddr),
      .awlen(m_axi_awlen),
      .awsize(m_axi_awsize),
      .awburst(m_axi_awburst),
      .awatop(m_axi_awatop),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .wdata(m_axi_wdata),
      .wstrb(m_axi_wstrb),
      .wlast(m_axi_wlast),
      .wvalid(m_axi_wvalid),
      .wready(m_axi_wready),
      .bid(m_axi_bid),
      .bresp(m_axi_bresp),
      .bvalid(m_axi_bvalid),
      .bready(m_axi_bready),
      .arid(m_axi_arid),
      .araddr(m_axi_araddr),
      .arlen(m_axi_arlen),
      .arsize(m_axi_arsize),
      .arburst(m_axi_arburst),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .rid(m_axi_rid),
      .rdata(m_axi_rdata),
      .rresp(m_axi_rresp),
      .rlast(m_axi_rlast),
      .rvalid(m_axi_rvalid),
      .rready(m_axi_rready)
  );

  sk_irm_tb_apb apb (
      .clk,
      .rst_n,
      .psel(s_apb_psel),
      .penable(s_apb_penable),
      .pwrite(s_apb_pwrite),
      .paddr(s_apb_paddr),
      .pwdata(s_apb_pwdata),
      .pstrb(s_apb_pstrb),
      .pprot(s_apb_pprot),
      .pready(s_apb_pready),
      .prdata(s_apb_prdata),
      .pslverr(s_apb_pslverr)
  );

  // port rules of reset
  always @(posedge clk) begin
    if (!rst_n && (s_msi_ready || m_int_valid || m_axi_awvalid || m_axi_wvalid || m_axi_arvalid ||
                   m_axi_bready || m_axi_rready || s_apb_pready || irq))
      fail($sformatf({"output high in reset: s_msi_ready %b m_int_valid %b awvalid %b wvalid %b ",
                      "arvalid %b bready %b rready %b pready %b irq %b"}, s_msi_ready, m_int_valid,
                     m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready,
                     s_apb_pready, irq));
    if (rst_n && !s_apb_pready) fail("pready low outside reset");
  end

endmodule
