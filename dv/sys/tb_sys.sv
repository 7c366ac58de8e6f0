`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_sys;
  import sk_ref_pkg::*;
  import sk_tables_pkg::*;
  import sk_tb_pkg::*;

  logic clk;
  logic rst_n;

  logic s_req_valid;
  logic s_req_ready;
  logic [`SK_TAG_W-1:0] s_req_tag;
  logic [`SK_RID_W-1:0] s_req_rid;
  logic s_req_pasid_valid;
  logic [`SK_PASID_W-1:0] s_req_pasid;
  logic [`SK_VA_W-1:0] s_req_addr;
  logic [`SK_LEN_W-1:0] s_req_len;
  logic s_req_write;
  logic [`SK_KIND_W-1:0] s_req_kind;
  logic m_rsp_valid;
  logic m_rsp_ready;
  logic [`SK_TAG_W-1:0] m_rsp_tag;
  logic m_rsp_status;
  logic [`SK_PA_W-1:0] m_rsp_addr;
  logic [`SK_SIZE_W-1:0] m_rsp_size;
  logic m_rsp_read_ok;
  logic m_rsp_write_ok;
  logic s_rel_valid;
  logic s_rel_ready;
  logic [`SK_TAG_W-1:0] s_rel_tag;
  logic m_atsi_valid;
  logic m_atsi_ready;
  logic [`SK_RID_W-1:0] m_atsi_rid;
  logic m_atsi_pasid_valid;
  logic [`SK_PASID_W-1:0] m_atsi_pasid;
  logic [`SK_VA_W-1:0] m_atsi_addr;
  logic [`SK_SIZE_W-1:0] m_atsi_size;
  logic [`SK_ITAG_W-1:0] m_atsi_itag;
  logic s_atsc_valid;
  logic s_atsc_ready;
  logic [`SK_RID_W-1:0] s_atsc_rid;
  logic [`SK_ITAG_W-1:0] s_atsc_itag;

  logic [`SK_AXI_ID_W-1:0] awid;
  logic [`SK_AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awvalid;
  logic awready;
  logic [`SK_AXI_DATA_W-1:0] wdata;
  logic [`SK_AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [`SK_AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;
  logic [`SK_AXI_ID_W-1:0] arid;
  logic [`SK_AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic arvalid;
  logic arready;
  logic [`SK_AXI_ID_W-1:0] rid;
  logic [`SK_AXI_DATA_W-1:0] rdata;
  logic [1:0] rresp;
  logic rlast;
  logic rvalid;
  logic rready;

  logic psel;
  logic penable;
  logic pwrite;
  logic [`SK_APB_ADDR_W-1:0] paddr;
  logic [`SK_APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [`SK_APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  // releases and completions can also be driven here, for the first cycle after reset
  logic rc_rel_valid;
  logic [`SK_TAG_W-1:0] rc_rel_tag;
  logic own_rel_valid;
  logic [`SK_TAG_W-1:0] own_rel_tag;
  logic rc_atsc_valid;
  logic [`SK_RID_W-1:0] rc_atsc_rid;
  logic [`SK_ITAG_W-1:0] rc_atsc_itag;
  logic own_atsc_valid;
  logic [`SK_RID_W-1:0] own_atsc_rid;
  logic [`SK_ITAG_W-1:0] own_atsc_itag;

  assign s_rel_valid = rc_rel_valid | own_rel_valid;
  assign s_rel_tag = own_rel_valid ? own_rel_tag : rc_rel_tag;
  assign s_atsc_valid = rc_atsc_valid | own_atsc_valid;
  assign s_atsc_rid = own_atsc_valid ? own_atsc_rid : rc_atsc_rid;
  assign s_atsc_itag = own_atsc_valid ? own_atsc_itag : rc_atsc_itag;

  initial begin
    clk = 1'b0;
    own_rel_valid = 1'b0;
    own_rel_tag = '0;
    own_atsc_valid = 1'b0;
    own_atsc_rid = '0;
    own_atsc_itag = '0;
  end
  always #1.25 clk = ~clk;

  sk_iommu dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_tag(s_req_tag),
      .s_req_rid(s_req_rid),
      .s_req_pasid_valid(s_req_pasid_valid),
      .s_req_pasid(s_req_pasid),
      .s_req_addr(s_req_addr),
      .s_req_len(s_req_len),
      .s_req_write(s_req_write),
      .s_req_kind(s_req_kind),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_tag(m_rsp_tag),
      .m_rsp_status(m_rsp_status),
      .m_rsp_addr(m_rsp_addr),
      .m_rsp_size(m_rsp_size),
      .m_rsp_read_ok(m_rsp_read_ok),
      .m_rsp_write_ok(m_rsp_write_ok),
      .s_rel_valid(s_rel_valid),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag(s_rel_tag),
      .m_atsi_valid(m_atsi_valid),
      .m_atsi_ready(m_atsi_ready),
      .m_atsi_rid(m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid(m_atsi_pasid),
      .m_atsi_addr(m_atsi_addr),
      .m_atsi_size(m_atsi_size),
      .m_atsi_itag(m_atsi_itag),
      .s_atsc_valid(s_atsc_valid),
      .s_atsc_ready(s_atsc_ready),
      .s_atsc_rid(s_atsc_rid),
      .s_atsc_itag(s_atsc_itag),
      .m_axi_awid(awid),
      .m_axi_awaddr(awaddr),
      .m_axi_awlen(awlen),
      .m_axi_awsize(awsize),
      .m_axi_awburst(awburst),
      .m_axi_awvalid(awvalid),
      .m_axi_awready(awready),
      .m_axi_wdata(wdata),
      .m_axi_wstrb(wstrb),
      .m_axi_wlast(wlast),
      .m_axi_wvalid(wvalid),
      .m_axi_wready(wready),
      .m_axi_bid(bid),
      .m_axi_bresp(bresp),
      .m_axi_bvalid(bvalid),
      .m_axi_bready(bready),
      .m_axi_arid(arid),
      .m_axi_araddr(araddr),
      .m_axi_arlen(arlen),
      .m_axi_arsize(arsize),
      .m_axi_arburst(arburst),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
      .m_axi_rid(rid),
      .m_axi_rdata(rdata),
      .m_axi_rresp(rresp),
      .m_axi_rlast(rlast),
      .m_axi_rvalid(rvalid),
      .m_axi_rready(rready),
      .s_apb_psel(psel),
      .s_apb_penable(penable),
      .s_apb_pwrite(pwrite),
      .s_apb_paddr(paddr),
      .s_apb_pwdata(pwdata),
      .s_apb_pstrb(pstrb),
      .s_apb_pprot(pprot),
      .s_apb_pready(pready),
      .s_apb_prdata(prdata),
      .s_apb_pslverr(pslverr),
      .irq(irq)
  );

  sk_tb_rc rc (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(s_req_valid),
      .s_req_ready(s_req_ready),
      .s_req_tag(s_req_tag),
      .s_req_rid(s_req_rid),
      .s_req_pasid_valid(s_req_pasid_valid),
      .s_req_pasid(s_req_pasid),
      .s_req_addr(s_req_addr),
      .s_req_len(s_req_len),
      .s_req_write(s_req_write),
      .s_req_kind(s_req_kind),
      .m_rsp_valid(m_rsp_valid),
      .m_rsp_ready(m_rsp_ready),
      .m_rsp_tag(m_rsp_tag),
      .m_rsp_status(m_rsp_status),
      .m_rsp_addr(m_rsp_addr),
      .m_rsp_size(m_rsp_size),
      .m_rsp_read_ok(m_rsp_read_ok),
      .m_rsp_write_ok(m_rsp_write_ok),
      .s_rel_valid(rc_rel_valid),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag(rc_rel_tag),
      .m_atsi_valid(m_atsi_valid),
      .m_atsi_ready(m_atsi_ready),
      .m_atsi_rid(m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid(m_atsi_pasid),
      .m_atsi_addr(m_atsi_addr),
      .m_atsi_size(m_atsi_size),
      .m_atsi_itag(m_atsi_itag),
      .s_atsc_valid(rc_atsc_valid),
      .s_atsc_ready(s_atsc_ready),
      .s_atsc_rid(rc_atsc_rid),
      .s_atsc_itag(rc_atsc_itag)
  );

  sk_tb_mem memory (
      .clk(clk),
      .rst_n(rst_n),
      .awid(awid),
      .awaddr(awaddr),
      .awlen(awlen),
      .awsize(awsize),
      .awburst(awburst),
      .awvalid(awvalid),
      .awready(awready),
      .wdata(wdata),
      .wstrb(wstrb),
      .wlast(wlast),
      .wvalid(wvalid),
      .wready(wready),
      .bid(bid),
      .bresp(bresp),
      .bvalid(bvalid),
      .bready(bready),
      .arid(arid),
      .araddr(araddr),
      .arlen(arlen),
      .arsize(arsize),
      .arburst(arburst),
      .arvalid(arvalid),
      .arready(arready),
      .rid(rid),
      .rdata(rdata),
      .rresp(rresp),
      .rlast(rlast),
      .rvalid(rvalid),
      .rready(rready)
  );

  sk_sys_apb apb (
      .clk(clk),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .pready(pready),
      .prdata(prdata),
      .pslverr(pslverr)
  );

  `include "sk_tb_tasks.svh"
  `include "sys_monitor.svh"
  `include "sys_common.svh"
  `include "sys_ats.svh"
  `include "sys_regs.svh"
  `include "sys_fault.svh"
  `include "sys_perf.svh"
  `include "sys_reset.svh"
  `include "sys_walk_cache.svh"
  `include "sys_ats_silent.svh"
  `include "sys_axi_unexpected.svh"
  `include "sys_event_merge.svh"
  `include "sys_event_error.svh"

  string test_name;
  int watchdog_cycles;

  task automatic run_sys_test(string name);
    case (name)
      "translated_without_ats": test_translated_without_ats();
      "ats_answers": test_ats_answers();
      "ats_write_before_completion": test_ats_write_before_completion();
      "completion_wait_release_order": test_completion_wait_release_order();
      "ats_invalidation_timeout": test_ats_invalidation_timeout();
      "ats_completion_timeout_race": test_ats_completion_timeout_race();
      "ats_reset_outstanding": test_ats_reset_outstanding();
      "register_access": test_register_access();
      "msi_interrupts": test_msi_interrupts();
      "cwait_interrupt_ring_full": test_cwait_interrupt_ring_full();
      "fault_containment": test_fault_containment();
      "fault_isolation_one_read": test_fault_isolation(0);
      "fault_isolation_two_read": test_fault_isolation(1);
      "fault_isolation_hostile": test_fault_isolation(2);
      "throughput_all_hit": test_throughput_all_hit();
      "throughput_shared_iova": test_throughput_shared_iova();
      "reset_mid_traffic": test_reset_mid_traffic();
      "walk_cache_domain_invalidate": test_walk_cache_domain_invalidate();
      "ats_silent_device": test_ats_silent_device();
      "axi_unexpected_response": test_axi_unexpected_response();
      "event_merge": test_event_merge();
      "event_write_error": test_event_write_error();
      default: $fatal(1, "unknown test %s", name);
    endcase
  endtask

  initial begin
    rst_n = 1'b0;
    reset_image();
    if (!$value$plusargs("test=%s", test_name)) test_name = "register_access";
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 300000;
    run_sys_test(test_name);
    check_counts();
    if (errors != 0) $fatal(1, "test %s: %0d errors", test_name, errors);
    $display("TEST PASSED %s", test_name);
    $finish;
  end

  initial begin
    wait (cycle > 0);
    wait (cycle >= watchdog_cycles);
    $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, watchdog_cycles);
  end

endmodule
