`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_xstart;

  localparam int ResetCycles = 4;
  localparam int ReadyCycle = 2;
  localparam int WatchCycles = 1200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  wire s_req_ready;
  wire m_rsp_valid;
  wire [`SK_TAG_W-1:0] m_rsp_tag;
  wire m_rsp_status;
  wire [`SK_PA_W-1:0] m_rsp_addr;
  wire [`SK_SIZE_W-1:0] m_rsp_size;
  wire m_rsp_read_ok;
  wire m_rsp_write_ok;
  wire s_rel_ready;
  wire m_atsi_valid;
  wire [`SK_RID_W-1:0] m_atsi_rid;
  wire m_atsi_pasid_valid;
  wire [`SK_PASID_W-1:0] m_atsi_pasid;
  wire [`SK_VA_W-1:0] m_atsi_addr;
  wire [`SK_SIZE_W-1:0] m_atsi_size;
  wire [`SK_ITAG_W-1:0] m_atsi_itag;
  wire s_atsc_ready;
  wire [`SK_AXI_ID_W-1:0] awid;
  wire [`SK_AXI_ADDR_W-1:0] awaddr;
  wire [7:0] awlen;
  wire [2:0] awsize;
  wire [1:0] awburst;
  wire awvalid;
  wire [`SK_AXI_DATA_W-1:0] wdata;
  wire [`SK_AXI_STRB_W-1:0] wstrb;
  wire wlast;
  wire wvalid;
  wire bready;
  wire [`SK_AXI_ID_W-1:0] arid;
  wire [`SK_AXI_ADDR_W-1:0] araddr;
  wire [7:0] arlen;
  wire [2:0] arsize;
  wire [1:0] arburst;
  wire arvalid;
  wire rready;
  wire pready;
  wire [`SK_APB_DATA_W-1:0] prdata;
  wire pslverr;
  wire irq;

  always #1.25 clk = ~clk;

  // every input is idle and known, so only the state starts unknown
  sk_iommu dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(1'b0),
      .s_req_ready(s_req_ready),
      .s_req_tag('0),
      .s_req_rid('0),
      .s_req_pasid_valid(1'b0),
      .s_req_pasid('0),
      .s_req_addr('0),
      .s_req_len('0),
      .s_req_write(1'b0),
      .s_req_kind('0),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(1'b1),
      .m_rsp_tag(m_rsp_tag),
      .m_rsp_status(m_rsp_status),
      .m_rsp_addr(m_rsp_addr),
      .m_rsp_size(m_rsp_size),
      .m_rsp_read_ok(m_rsp_read_ok),
      .m_rsp_write_ok(m_rsp_write_ok),
      .s_rel_valid(1'b0),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag('0),
      .m_atsi_valid(m_atsi_valid),
      .m_atsi_ready(1'b1),
      .m_atsi_rid(m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid(m_atsi_pasid),
      .m_atsi_addr(m_atsi_addr),
      .m_atsi_size(m_atsi_size),
      .m_atsi_itag(m_atsi_itag),
      .s_atsc_valid(1'b0),
      .s_atsc_ready(s_atsc_ready),
      .s_atsc_rid('0),
      .s_atsc_itag('0),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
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

  wire [11:0] control = {
    s_req_ready,
    m_rsp_valid,
    s_rel_ready,
    m_atsi_valid,
    s_atsc_ready,
    awvalid,
    wvalid,
    bready,
    arvalid,
    rready,
    pready,
    irq
  };

  int errors = 0;
  int ready_cycle = -1;

  initial begin
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    // cycle 1 is the first with rst_n high, each sampled at its falling edge
    for (int cycle = 1; cycle <= WatchCycles; cycle++) begin
      @(negedge clk);
      if ($isunknown(control)) begin
        if (errors < 10) $error("cycle %0d after reset: control outputs %b", cycle, control);
        errors++;
      end
      if (ready_cycle < 0 && s_req_ready === 1'b1) ready_cycle = cycle;
    end

    if (ready_cycle < 0)
      $error("s_req_ready never high in %0d cycles after reset, expected cycle %0d", WatchCycles,
             ReadyCycle);
    else if (ready_cycle != ReadyCycle)
      $error("s_req_ready first high in cycle %0d after reset, expected cycle %0d", ready_cycle,
             ReadyCycle);
    else if (errors == 0)
      $display(
          "TEST PASSED xstart: control outputs known, s_req_ready high from cycle %0d", ready_cycle
      );
    $finish;
  end

endmodule
