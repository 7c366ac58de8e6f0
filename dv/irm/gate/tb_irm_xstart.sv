`timescale 1ns / 1ps
`include "sk_irm_defs.vh"

module tb_irm_xstart;

  localparam int ResetCycles = 4;
  localparam int WatchCycles = 1200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire s_msi_ready;
  wire m_int_valid;
  wire [`IRM_DEST_W-1:0] m_int_dest;
  wire [`IRM_VECTOR_W-1:0] m_int_vector;
  wire [`IRM_KIND_W-1:0] m_int_kind;
  wire [`IRM_AXI_ID_W-1:0] awid;
  wire [`IRM_AXI_ADDR_W-1:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire [`IRM_ATOP_W-1:0] awatop;
  wire awvalid;
  wire [`IRM_AXI_DATA_W-1:0] wdata;
  wire [`IRM_AXI_STRB_W-1:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [`IRM_AXI_ID_W-1:0] arid;
  wire [`IRM_AXI_ADDR_W-1:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arvalid;
  wire rready;
  wire pready;
  wire [`IRM_APB_DATA_W-1:0] prdata;
  wire pslverr;
  wire irq;

  always #1.25 clk = ~clk;

  // inputs idle and known, so only the state starts unknown
  sk_irm dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_msi_valid(1'b0),
      .s_msi_ready(s_msi_ready),
      .s_msi_rid('0),
      .s_msi_addr('0),
      .s_msi_data('0),
      .m_int_valid(m_int_valid),
      .m_int_ready(1'b1),
      .m_int_dest(m_int_dest),
      .m_int_vector(m_int_vector),
      .m_int_kind(m_int_kind),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awatop(awatop),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(1'b1),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(1'b1),
      .m_axi_bid('0),
      .m_axi_bresp('0),
      .m_axi_bvalid(1'b0),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(1'b1),
      .m_axi_rid('0),
      .m_axi_rdata('0),
      .m_axi_rresp('0),
      .m_axi_rlast(1'b0),
      .m_axi_rvalid(1'b0),
      .m_axi_rready(rready),
      .s_apb_psel(1'b0),
      .s_apb_penable(1'b0),
      .s_apb_pwrite(1'b0),
      .s_apb_paddr('0),
      .s_apb_pwdata('0),
      .s_apb_pstrb('0),
      .s_apb_pprot('0),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  wire [9:0] control = {
    s_msi_ready, m_int_valid, awvalid, wvalid, bready, arvalid, rready, pready, pslverr, irq
  };

  int errors = 0;
  int msi_ready_cycle = -1;

  initial begin
    // handshakes are gated by the reset, so they must be low while it is held
    repeat (ResetCycles) begin
      @(negedge clk);
      if ({s_msi_ready, m_int_valid, awvalid, wvalid, bready, arvalid, rready, pready, irq} !== '0)
      begin
        $error("in reset: control outputs %b", control);
        errors++;
      end
    end
    @(posedge clk);
    rst_n <= 1'b1;

    // control outputs from the first cycle after reset
    for (int cycle = 0; cycle < WatchCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (errors < 10) $error("cycle %0d after reset: control outputs %b", cycle, control);
        errors++;
      end
      if (pready !== 1'b1) begin
        if (errors < 10) $error("cycle %0d after reset: pready %b", cycle, pready);
        errors++;
      end
      if (msi_ready_cycle < 0 && s_msi_ready === 1'b1) msi_ready_cycle = cycle;
    end

    if (errors == 0)
      $display("TEST PASSED xstart: control outputs known, s_msi_ready first high %0d cycles after reset",
               msi_ready_cycle);
    $finish;
  end

endmodule
