`include "sk_irm_defs.vh"

module mutant34_miter (
    input logic clk,
    input logic rst_n,
    input logic s_msi_valid,
    input logic [`IRM_RID_W-1:0] s_msi_rid,
    input logic [`IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input logic [`IRM_MSI_DATA_W-1:0] s_msi_data,
    input logic m_int_ready,
    input logic m_axi_awready,
    input logic m_axi_wready,
    input logic [`IRM_AXI_ID_W-1:0] m_axi_bid,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    input logic m_axi_arready,
    input logic [`IRM_AXI_ID_W-1:0] m_axi_rid,
    input logic [`IRM_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [1:0] m_axi_rresp,
    input logic m_axi_rlast,
    input logic m_axi_rvalid,
    input logic s_apb_psel,
    input logic s_apb_penable,
    input logic s_apb_pwrite,
    input logic [`IRM_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`IRM_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [3:0] s_apb_pstrb,
    input logic [2:0] s_apb_pprot,
    input logic [`IRM_ENTRY_W-1:0] ram_word
);

  localparam FETCHES = `IRM_FETCHES;
  localparam FETCH_W = `IRM_FETCH_W;
  localparam ENGINES = `IRM_ENGINES;
  localparam SLOTS = `IRM_SLOTS;
  localparam HANDLE_W = `IRM_HANDLE_W;
  localparam SET_W = `IRM_SET_W;
  localparam WAY_W = `IRM_WAY_W;
  localparam LINES = 1 << `IRM_CACHE_ADDR_W;
  localparam CONTAINS = `IRM_CONTAINS;
  localparam BUFFERS = `IRM_PBUFS;
  localparam DELIVERIES = `IRM_DQS;
  localparam FAULTS = `IRM_FQS;
  localparam NOTIFIES = 4;  // NOTIFY_DEPTH of sk_irm_post
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REPLAY = 3'd4;

  logic gold_s_msi_ready;
  logic gold_m_int_valid;
  logic [`IRM_DEST_W-1:0] gold_m_int_dest;
  logic [`IRM_VECTOR_W-1:0] gold_m_int_vector;
  logic [`IRM_KIND_W-1:0] gold_m_int_kind;
  logic [`IRM_AXI_ID_W-1:0] gold_m_axi_awid;
  logic [`IRM_AXI_ADDR_W-1:0] gold_m_axi_awaddr;
  logic [7:0] gold_m_axi_awlen;
  logic [2:0] gold_m_axi_awsize;
  logic [1:0] gold_m_axi_awburst;
  logic [`IRM_ATOP_W-1:0] gold_m_axi_awatop;
  logic gold_m_axi_awvalid;
  logic [`IRM_AXI_DATA_W-1:0] gold_m_axi_wdata;
  logic [`IRM_AXI_STRB_W-1:0] gold_m_axi_wstrb;
  logic gold_m_axi_wlast;
  logic gold_m_axi_wvalid;
  logic gold_m_axi_bready;
  logic [`IRM_AXI_ID_W-1:0] gold_m_axi_arid;
  logic [`IRM_AXI_ADDR_W-1:0] gold_m_axi_araddr;
  logic [7:0] gold_m_axi_arlen;
  logic [2:0] gold_m_axi_arsize;
  logic [1:0] gold_m_axi_arburst;
  logic gold_m_axi_arvalid;
  logic gold_m_axi_rready;
  logic gold_s_apb_pready;
  logic [`IRM_APB_DATA_W-1:0] gold_s_apb_prdata;
  logic gold_s_apb_pslverr;
  logic gold_irq;

  logic gate_s_msi_ready;
  logic gate_m_int_valid;
  logic [`IRM_DEST_W-1:0] gate_m_int_dest;
  logic [`IRM_VECTOR_W-1:0] gate_m_int_vector;
  logic [`IRM_KIND_W-1:0] gate_m_int_kind;
  logic [`IRM_AXI_ID_W-1:0] gate_m_axi_awid;
  logic [`IRM_AXI_ADDR_W-1:0] gate_m_axi_awaddr;
  logic [7:0] gate_m_axi_awlen;
  logic [2:0] gate_m_axi_awsize;
  logic [1:0] gate_m_axi_awburst;
  logic [`IRM_ATOP_W-1:0] gate_m_axi_awatop;
  logic gate_m_axi_awvalid;
  logic [`IRM_AXI_DATA_W-1:0] gate_m_axi_wdata;
  logic [`IRM_AXI_STRB_W-1:0] gate_m_axi_wstrb;
  logic gate_m_axi_wlast;
  logic gate_m_axi_wvalid;
  logic gate_m_axi_bready;
  logic [`IRM_AXI_ID_W-1:0] gate_m_axi_arid;
  logic [`IRM_AXI_ADDR_W-1:0] gate_m_axi_araddr;
  logic [7:0] gate_m_axi_arlen;
  logic [2:0] gate_m_axi_arsize;
  logic [1:0] gate_m_axi_arburst;
  logic gate_m_axi_arvalid;
  logic gate_m_axi_rready;
  logic gate_s_apb_pready;
  logic [`IRM_APB_DATA_W-1:0] gate_s_apb_prdata;
  logic gate_s_apb_pslverr;
  logic gate_irq;

  sk_irm gold (
      .clk(clk),
      .rst_n(rst_n),
      .s_msi_valid(s_msi_valid),
      .s_msi_ready(gold_s_msi_ready),
      .s_msi_rid(s_msi_rid),
      .s_msi_addr(s_msi_addr),
      .s_msi_data(s_msi_data),
      .m_int_valid(gold_m_int_valid),
      .m_int_ready(m_int_ready),
      .m_int_dest(gold_m_int_dest),
      .m_int_vector(gold_m_int_vector),
      .m_int_kind(gold_m_int_kind),
      .m_axi_awid(gold_m_axi_awid),
      .m_axi_awaddr(gold_m_axi_awaddr),
      .m_axi_awlen(gold_m_axi_awlen),
      .m_axi_awsize(gold_m_axi_awsize),
      .m_axi_awburst(gold_m_axi_awburst),
      .m_axi_awatop(gold_m_axi_awatop),
      .m_axi_awvalid(gold_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(gold_m_axi_wdata),
      .m_axi_wstrb(gold_m_axi_wstrb),
      .m_axi_wlast(gold_m_axi_wlast),
      .m_axi_wvalid(gold_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(gold_m_axi_bready),
      .m_axi_arid(gold_m_axi_arid),
      .m_axi_araddr(gold_m_axi_araddr),
      .m_axi_arlen(gold_m_axi_arlen),
      .m_axi_arsize(gold_m_axi_arsize),
      .m_axi_arburst(gold_m_axi_arburst),
      .m_axi_arvalid(gold_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(gold_m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(gold_s_apb_pready),
      .s_apb_prdata(gold_s_apb_prdata),
      .s_apb_pslverr(gold_s_apb_pslverr),
      .irq(gold_irq)
  );

  sk_irm_gate gate (
      .clk(clk),
      .rst_n(rst_n),
      .s_msi_valid(s_msi_valid),
      .s_msi_ready(gate_s_msi_ready),
      .s_msi_rid(s_msi_rid),
      .s_msi_addr(s_msi_addr),
      .s_msi_data(s_msi_data),
      .m_int_valid(gate_m_int_valid),
      .m_int_ready(m_int_ready),
      .m_int_dest(gate_m_int_dest),
      .m_int_vector(gate_m_int_vector),
      .m_int_kind(gate_m_int_kind),
      .m_axi_awid(gate_m_axi_awid),
      .m_axi_awaddr(gate_m_axi_awaddr),
      .m_axi_awlen(gate_m_axi_awlen),
      .m_axi_awsize(gate_m_axi_awsize),
      .m_axi_awburst(gate_m_axi_awburst),
      .m_axi_awatop(gate_m_axi_awatop),
      .m_axi_awvalid(gate_m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(gate_m_axi_wdata),
      .m_axi_wstrb(gate_m_axi_wstrb),
      .m_axi_wlast(gate_m_axi_wlast),
      .m_axi_wvalid(gate_m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(gate_m_axi_bready),
      .m_axi_arid(gate_m_axi_arid),
      .m_axi_araddr(gate_m_axi_araddr),
      .m_axi_arlen(gate_m_axi_arlen),
      .m_axi_arsize(gate_m_axi_arsize),
      .m_axi_arburst(gate_m_axi_arburst),
      .m_axi_arvalid(gate_m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(gate_m_axi_rready),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .s_apb_pready(gate_s_apb_pready),
      .s_apb_prdata(gate_s_apb_prdata),
      .s_apb_pslverr(gate_s_apb_pslverr),
      .irq(gate_irq)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // block outputs
  always @(*) begin
    if (initialized) begin
      a_s_msi_ready : assert (gold_s_msi_ready == gate_s_msi_ready);
      a_m_int_valid : assert (gold_m_int_valid == gate_m_int_valid);
      a_m_int_dest : assert (gold_m_int_dest == gate_m_int_dest);
      a_m_int_vector : assert (gold_m_int_vector == gate_m_int_vector);
      a_m_int_kind : assert (gold_m_int_kind == gate_m_int_kind);
      a_m_axi_awid : assert (gold_m_axi_awid == gate_m_axi_awid);
      a_m_axi_awaddr : assert (gold_m_axi_awaddr == gate_m_axi_awaddr);
      a_m_axi_awlen : assert (gold_m_axi_awlen == gate_m_axi_awlen);
      a_m_axi_awsize : assert (gold_m_axi_awsize == gate_m_axi_awsize);
      a_m_axi_awburst : assert (gold_m_axi_awburst == gate_m_axi_awburst);
      a_m_axi_awatop : assert (gold_m_axi_awatop == gate_m_axi_awatop);
      a_m_axi_awvalid : assert (gold_m_axi_awvalid == gate_m_axi_awvalid);
      a_m_axi_wdata : assert (gold_m_axi_wdata == gate_m_axi_wdata);
      a_m_axi_wstrb : assert (gold_m_axi_wstrb == gate_m_axi_wstrb);
      a_m_axi_wlast : assert (gold_m_axi_wlast == gate_m_axi_wlast);
      a_m_axi_wvalid : assert (gold_m_axi_wvalid == gate_m_axi_wvalid);
      a_m_axi_bready : assert (gold_m_axi_bready == gate_m_axi_bready);
      a_m_axi_arid : assert (gold_m_axi_arid == gate_m_axi_arid);
      a_m_axi_araddr : assert (gold_m_axi_araddr == gate_m_axi_araddr);
      a_m_axi_arlen : assert (gold_m_axi_arlen == gate_m_axi_arlen);
      a_m_axi_arsize : assert (gold_m_axi_arsize == gate_m_axi_arsize);
      a_m_axi_arburst : assert (gold_m_axi_arburst == gate_m_axi_arburst);
      a_m_axi_arvalid : assert (gold_m_axi_arvalid == gate_m_axi_arvalid);
      a_m_axi_rready : assert (gold_m_axi_rready == gate_m_axi_rready);
      a_s_apb_pready : assert (gold_s_apb_pready == gate_s_apb_pready);
      a_s_apb_prdata : assert (gold_s_apb_prdata == gate_s_apb_prdata);
      a_s_apb_pslverr : assert (gold_s_apb_pslverr == gate_s_apb_pslverr);
      a_irq : assert (gold_irq == gate_irq);
    end
  end

  // msi unit
  wire msi_same =
      gold.u_msi.ready_reg == gate.u_msi.ready_reg &&
      gold.u_msi.relook_age_reg == gate.u_msi.relook_age_reg &&
      gold.u_msi.epoch_reg == gate.u_msi.epoch_reg &&
      gold.u_msi.valid_reg == gate.u_msi.valid_reg &&
      gold.u_msi.op_reg == gate.u_msi.op_reg &&
      gold.u_msi.slot_reg == gate.u_msi.slot_reg &&
      gold.u_msi.fetch_reg == gate.u_msi.fetch_reg &&
      gold.u_msi.rid_reg == gate.u_msi.rid_reg &&
      gold.u_msi.handle_reg == gate.u_msi.handle_reg &&
      gold.u_msi.set_reg == gate.u_msi.set_reg &&
      gold.u_msi.addr_reg == gate.u_msi.addr_reg &&
      gold.u_msi.data_reg == gate.u_msi.data_reg &&
      gold.u_msi.code_reg == gate.u_msi.code_reg &&
      gold.u_msi.count_reg == gate.u_msi.count_reg &&
      gold.u_msi.u_slots.free_reg == gate.u_msi.u_slots.free_reg &&
      gold.u_msi.u_slots.parked_reg == gate.u_msi.u_slots.parked_reg &&
      gold.u_msi.u_slots.take_slot_reg == gate.u_msi.u_slots.take_slot_reg &&
      gold.u_msi.u_slots.u_relook_arb.mask_reg == gate.u_msi.u_slots.u_relook_arb.mask_reg &&
      gold.u_msi.u_contain.contained_reg == gate.u_msi.u_contain.contained_reg &&
      gold.u_msi.u_contain.drops_reg == gate.u_msi.u_contain.drops_reg &&
      gold.u_msi.u_contain.fault_handle_reg == gate.u_msi.u_contain.fault_handle_reg &&
      gold.u_msi.u_contain.fault_rid_reg == gate.u_msi.u_contain.fault_rid_reg &&
      gold.u_msi.u_contain.fault_valid_reg == gate.u_msi.u_contain.fault_valid_reg &&
      gold.u_msi.u_contain.full_set_reg == gate.u_msi.u_contain.full_set_reg &&
      gold.u_msi.u_contain.last_rid_reg == gate.u_msi.u_contain.last_rid_reg &&
      gold.u_msi.u_contain.last_valid_reg == gate.u_msi.u_contain.last_valid_reg &&
      gold.u_msi.u_contain.rel_rid_reg == gate.u_msi.u_contain.rel_rid_reg &&
      gold.u_msi.u_contain.rel_valid_reg == gate.u_msi.u_contain.rel_valid_reg &&
      gold.u_msi.u_contain.threshold_reg == gate.u_msi.u_contain.threshold_reg &&
      gold.u_msi.u_contain.total_reg == gate.u_msi.u_contain.total_reg &&
      gold.u_msi.u_contain.valid_reg == gate.u_msi.u_contain.valid_reg &&
      gold.u_msi.u_contain.window_reg == gate.u_msi.u_contain.window_reg &&
      gold.u_msi.u_contain.xf_handle_reg == gate.u_msi.u_contain.xf_handle_reg &&
      gold.u_msi.u_contain.xf_rid_reg == gate.u_msi.u_contain.xf_rid_reg &&
      gold.u_msi.u_contain.xf_valid_reg == gate.u_msi.u_contain.xf_valid_reg;

  logic [SLOTS-1:0] slot_same;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    assign slot_same[s] =
        gold.u_msi.u_slots.rid_reg[s] == gate.u_msi.u_slots.rid_reg[s] &&
        gold.u_msi.u_slots.handle_reg[s] == gate.u_msi.u_slots.handle_reg[s] &&
        gold.u_msi.u_slots.addr_reg[s] == gate.u_msi.u_slots.addr_reg[s] &&
        gold.u_msi.u_slots.data_reg[s] == gate.u_msi.u_slots.data_reg[s];
  end

  logic [CONTAINS-1:0] contain_same;

  for (genvar c = 0; c < CONTAINS; c++) begin : g_contain
    assign contain_same[c] =
        gold.u_msi.u_contain.rid_reg[c] == gate.u_msi.u_contain.rid_reg[c] &&
        gold.u_msi.u_contain.count_reg[c] == gate.u_msi.u_contain.count_reg[c];
  end

  // cache, less the registers behind the ram read
  wire cache_same =
      gold.u_cache.s2_valid_reg == gate.u_cache.s2_valid_reg &&
      gold.u_cache.s2_write_reg == gate.u_cache.s2_write_reg &&
      gold.u_cache.s2_line_reg == gate.u_cache.s2_line_reg &&
      gold.u_cache.s2_op_reg == gate.u_cache.s2_op_reg &&
      gold.u_cache.s2_hit_reg == gate.u_cache.s2_hit_reg &&
      gold.u_cache.s2_back_reg == gate.u_cache.s2_back_reg &&
      gold.u_cache.s2_slot_reg == gate.u_cache.s2_slot_reg &&
      gold.u_cache.s2_fetch_reg == gate.u_cache.s2_fetch_reg &&
      gold.u_cache.s2_rid_reg == gate.u_cache.s2_rid_reg &&
      gold.u_cache.s2_handle_reg == gate.u_cache.s2_handle_reg &&
      gold.u_cache.s2_addr_reg == gate.u_cache.s2_addr_reg &&
      gold.u_cache.s2_data_reg == gate.u_cache.s2_data_reg &&
      gold.u_cache.s2_code_reg == gate.u_cache.s2_code_reg &&
      gold.u_cache.s2_epoch_reg == gate.u_cache.s2_epoch_reg &&
      gold.u_cache.s3_valid_reg == gate.u_cache.s3_valid_reg &&
      gold.u_cache.s3_op_reg == gate.u_cache.s3_op_reg &&
      gold.u_cache.s3_hit_reg == gate.u_cache.s3_hit_reg &&
      gold.u_cache.s3_back_reg == gate.u_cache.s3_back_reg &&
      gold.u_cache.s3_slot_reg == gate.u_cache.s3_slot_reg &&
      gold.u_cache.s3_fetch_reg == gate.u_cache.s3_fetch_reg &&
      gold.u_cache.s3_rid_reg == gate.u_cache.s3_rid_reg &&
      gold.u_cache.s3_handle_reg == gate.u_cache.s3_handle_reg &&
      gold.u_cache.s3_set_reg == gate.u_cache.s3_set_reg &&
      gold.u_cache.s3_addr_reg == gate.u_cache.s3_addr_reg &&
      gold.u_cache.s3_data_reg == gate.u_cache.s3_data_reg &&
      gold.u_cache.s3_code_reg == gate.u_cache.s3_code_reg &&
      gold.u_cache.s3_epoch_reg == gate.u_cache.s3_epoch_reg &&
      gold.u_cache.p4_valid_reg == gate.u_cache.p4_valid_reg &&
      gold.u_cache.dq_valid_reg == gate.u_cache.dq_valid_reg &&
      gold.u_cache.pb_valid_reg == gate.u_cache.pb_valid_reg &&
      gold.u_cache.pf_valid_reg == gate.u_cache.pf_valid_reg &&
      gold.u_cache.busy_reg == gate.u_cache.busy_reg &&
      gold.u_cache.p4_slot_reg == gate.u_cache.p4_slot_reg &&
      gold.u_cache.p4_replay_reg == gate.u_cache.p4_replay_reg &&
      gold.u_cache.p4_rid_reg == gate.u_cache.p4_rid_reg &&
      gold.u_cache.p4_handle_reg == gate.u_cache.p4_handle_reg &&
      gold.u_cache.p4_epoch_reg == gate.u_cache.p4_epoch_reg &&
      gold.u_cache.p4_addr_reg == gate.u_cache.p4_addr_reg &&
      gold.u_cache.p4_data_reg == gate.u_cache.p4_data_reg &&
      gold.u_cache.u_tags.valid_reg == gate.u_cache.u_tags.valid_reg &&
      gold.u_cache.u_tags.bad_reg == gate.u_cache.u_tags.bad_reg &&
      gold.u_cache.u_tags.victim_reg == gate.u_cache.u_tags.victim_reg &&
      gold.u_cache.u_fetch.req_valid_reg == gate.u_cache.u_fetch.req_valid_reg &&
      gold.u_cache.u_fetch.req_op_reg == gate.u_cache.u_fetch.req_op_reg &&
      gold.u_cache.u_fetch.req_fetch_reg == gate.u_cache.u_fetch.req_fetch_reg &&
      gold.u_cache.u_fetch.req_slot_reg == gate.u_cache.u_fetch.req_slot_reg &&
      gold.u_cache.u_fetch.ar_valid_reg == gate.u_cache.u_fetch.ar_valid_reg &&
      gold.u_cache.u_fetch.ar_engine_reg == gate.u_cache.u_fetch.ar_engine_reg &&
      gold.u_cache.u_fetch.ar_addr_reg == gate.u_cache.u_fetch.ar_addr_reg &&
      gold.u_cache.u_fetch.back_valid_reg == gate.u_cache.u_fetch.back_valid_reg &&
      gold.u_cache.u_fetch.back_fetch_reg == gate.u_cache.u_fetch.back_fetch_reg &&
      gold.u_cache.u_fetch.back_bit_reg == gate.u_cache.u_fetch.back_bit_reg &&
      gold.u_cache.u_fetch.u_req_arb.mask_reg == gate.u_cache.u_fetch.u_req_arb.mask_reg &&
      gold.u_cache.u_fetch.u_ar_arb.mask_reg == gate.u_cache.u_fetch.u_ar_arb.mask_reg;

  logic [LINES-1:0] tag_same;

  for (genvar l = 0; l < LINES; l++) begin : g_line
    assign tag_same[l] = gold.u_cache.u_tags.tag_reg[l] == gate.u_cache.u_tags.tag_reg[l];
  end

  logic [FETCHES-1:0] fetch_engine_same;

  for (genvar f = 0; f < FETCHES; f++) begin : g_fetch_engine
    assign fetch_engine_same[f] =
        gold.u_cache.u_fetch.g_engine[f].u_engine.state_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.state_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.stale_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.stale_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.mask_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.mask_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.first_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.first_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.above_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.above_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.handle_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.handle_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.set_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.set_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.entry_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.entry_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.error_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.error_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.range_fault_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.range_fault_reg &&
        gold.u_cache.u_fetch.g_engine[f].u_engine.bad_reg ==
            gate.u_cache.u_fetch.g_engine[f].u_engine.bad_reg;
  end

  // posting unit
  wire post_same =
      gold.u_post.aw_valid_reg == gate.u_post.aw_valid_reg &&
      gold.u_post.aw_engine_reg == gate.u_post.aw_engine_reg &&
      gold.u_post.aw_addr_reg == gate.u_post.aw_addr_reg &&
      gold.u_post.aw_atop_reg == gate.u_post.aw_atop_reg &&
      gold.u_post.aw_operand_reg == gate.u_post.aw_operand_reg &&
      gold.u_post.df_valid_reg == gate.u_post.df_valid_reg &&
      gold.u_post.df_rid_reg == gate.u_post.df_rid_reg &&
      gold.u_post.df_handle_reg == gate.u_post.df_handle_reg &&
      gold.u_post.df_addr_reg == gate.u_post.df_addr_reg &&
      gold.u_post.dq_epoch0_count_reg == gate.u_post.dq_epoch0_count_reg &&
      gold.u_post.dq_epoch1_count_reg == gate.u_post.dq_epoch1_count_reg &&
      gold.u_post.port_lock_reg == gate.u_post.port_lock_reg &&
      gold.u_post.port_lock_grant_reg == gate.u_post.port_lock_grant_reg &&
      gold.u_post.post_busy_reg == gate.u_post.post_busy_reg &&
      gold.u_post.post_space_reg == gate.u_post.post_space_reg &&
      gold.u_post.u_port_arb.mask_reg == gate.u_post.u_port_arb.mask_reg &&
      gold.u_post.u_issue_arb.mask_reg == gate.u_post.u_issue_arb.mask_reg &&
      gold.u_post.u_notify_arb.mask_reg == gate.u_post.u_notify_arb.mask_reg &&
      gold.u_post.u_fault_arb.mask_reg == gate.u_post.u_fault_arb.mask_reg &&
      gold.u_post.u_buffer.valid_reg == gate.u_post.u_buffer.valid_reg &&
      gold.u_post.u_buffer.epoch_reg == gate.u_post.u_buffer.epoch_reg &&
      gold.u_post.u_buffer.urgent_reg == gate.u_post.u_buffer.urgent_reg &&
      gold.u_post.u_buffer.count_reg == gate.u_post.u_buffer.count_reg &&
      gold.u_post.u_buffer.first_pairs == gate.u_post.u_buffer.first_pairs &&
      gold.u_post.u_buffer.same_pairs == gate.u_post.u_buffer.same_pairs &&
      gold.u_post.u_delivery_queue.wr_ptr_reg == gate.u_post.u_delivery_queue.wr_ptr_reg &&
      gold.u_post.u_delivery_queue.rd_ptr_reg == gate.u_post.u_delivery_queue.rd_ptr_reg &&
      gold.u_post.u_delivery_queue.count_reg == gate.u_post.u_delivery_queue.count_reg &&
      gold.u_post.u_notify_queue.wr_ptr_reg == gate.u_post.u_notify_queue.wr_ptr_reg &&
      gold.u_post.u_notify_queue.rd_ptr_reg == gate.u_post.u_notify_queue.rd_ptr_reg &&
      gold.u_post.u_notify_queue.count_reg == gate.u_post.u_notify_queue.count_reg;

  logic [ENGINES-1:0] post_engine_same;

  for (genvar e = 0; e < ENGINES; e++) begin : g_post_engine
    assign post_engine_same[e] =
        gold.u_post.g_engine[e].u_engine.state_reg == gate.u_post.g_engine[e].u_engine.state_reg &&
        gold.u_post.g_engine[e].u_engine.epoch_reg == gate.u_post.g_engine[e].u_engine.epoch_reg &&
        gold.u_post.g_engine[e].u_engine.word_reg == gate.u_post.g_engine[e].u_engine.word_reg &&
        gold.u_post.g_engine[e].u_engine.mask_reg == gate.u_post.g_engine[e].u_engine.mask_reg &&
        gold.u_post.g_engine[e].u_engine.urgent_reg ==
            gate.u_post.g_engine[e].u_engine.urgent_reg &&
        gold.u_post.g_engine[e].u_engine.rid_reg == gate.u_post.g_engine[e].u_engine.rid_reg &&
        gold.u_post.g_engine[e].u_engine.handle_reg ==
            gate.u_post.g_engine[e].u_engine.handle_reg &&
        gold.u_post.g_engine[e].u_engine.dest_reg == gate.u_post.g_engine[e].u_engine.dest_reg &&
        gold.u_post.g_engine[e].u_engine.vector_reg ==
            gate.u_post.g_engine[e].u_engine.vector_reg &&
        gold.u_post.g_engine[e].u_engine.load_reg == gate.u_post.g_engine[e].u_engine.load_reg &&
        gold.u_post.g_engine[e].u_engine.notify_reg ==
            gate.u_post.g_engine[e].u_engine.notify_reg &&
        gold.u_post.g_engine[e].u_engine.error_reg == gate.u_post.g_engine[e].u_engine.error_reg &&
        gold.u_post.g_engine[e].u_engine.read_done_reg ==
            gate.u_post.g_engine[e].u_engine.read_done_reg &&
        gold.u_post.g_engine[e].u_engine.write_done_reg ==
            gate.u_post.g_engine[e].u_engine.write_done_reg;
  end

  logic [BUFFERS-1:0] buffer_same;

  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer
    assign buffer_same[b] =
        gold.u_post.u_buffer.word_reg[b] == gate.u_post.u_buffer.word_reg[b] &&
        gold.u_post.u_buffer.mask_reg[b] == gate.u_post.u_buffer.mask_reg[b] &&
        gold.u_post.u_buffer.rid_reg[b] == gate.u_post.u_buffer.rid_reg[b] &&
        gold.u_post.u_buffer.handle_reg[b] == gate.u_post.u_buffer.handle_reg[b] &&
        gold.u_post.u_buffer.wait_reg[b] == gate.u_post.u_buffer.wait_reg[b];
  end

  logic [DELIVERIES-1:0] delivery_same;

  for (genvar q = 0; q < DELIVERIES; q++) begin : g_delivery
    assign delivery_same[q] =
        gold.u_post.u_delivery_queue.mem_reg[q] == gate.u_post.u_delivery_queue.mem_reg[q];
  end

  logic [NOTIFIES-1:0] notify_same;

  for (genvar q = 0; q < NOTIFIES; q++) begin : g_notify
    assign notify_same[q] =
        gold.u_post.u_notify_queue.mem_reg[q] == gate.u_post.u_notify_queue.mem_reg[q];
  end

  // command unit
  wire cmd_same =
      gold.u_cmd.state_reg == gate.u_cmd.state_reg &&
      gold.u_cmd.cmd_reg == gate.u_cmd.cmd_reg &&
      gold.u_cmd.head_reg == gate.u_cmd.head_reg &&
      gold.u_cmd.read_error_reg == gate.u_cmd.read_error_reg &&
      gold.u_cmd.halted_reg == gate.u_cmd.halted_reg &&
      gold.u_cmd.drained_reg == gate.u_cmd.drained_reg &&
      gold.u_cmd.old_epoch_reg == gate.u_cmd.old_epoch_reg &&
      gold.u_cmd.ar_valid_reg == gate.u_cmd.ar_valid_reg &&
      gold.u_cmd.ar_addr_reg == gate.u_cmd.ar_addr_reg &&
      gold.u_cmd.aw_valid_reg == gate.u_cmd.aw_valid_reg &&
      gold.u_cmd.cop_valid_reg == gate.u_cmd.cop_valid_reg &&
      gold.u_cmd.cop_op_reg == gate.u_cmd.cop_op_reg &&
      gold.u_cmd.cop_handle_reg == gate.u_cmd.cop_handle_reg &&
      gold.u_cmd.cop_count_reg == gate.u_cmd.cop_count_reg &&
      gold.u_cmd.rel_valid_reg == gate.u_cmd.rel_valid_reg &&
      gold.u_cmd.cf_valid_reg == gate.u_cmd.cf_valid_reg &&
      gold.u_cmd.cf_code_reg == gate.u_cmd.cf_code_reg &&
      gold.u_cmd.cf_index_reg == gate.u_cmd.cf_index_reg &&
      gold.u_cmd.ev_cwait_reg == gate.u_cmd.ev_cwait_reg &&
      gold.u_cmd.ev_halted_reg == gate.u_cmd.ev_halted_reg;

  // fault log
  wire log_same =
      gold.u_log.df_hold_reg == gate.u_log.df_hold_reg &&
      gold.u_log.df_rid_reg == gate.u_log.df_rid_reg &&
      gold.u_log.df_handle_reg == gate.u_log.df_handle_reg &&
      gold.u_log.df_addr_reg == gate.u_log.df_addr_reg &&
      gold.u_log.xf_hold_reg == gate.u_log.xf_hold_reg &&
      gold.u_log.xf_rid_reg == gate.u_log.xf_rid_reg &&
      gold.u_log.xf_handle_reg == gate.u_log.xf_handle_reg &&
      gold.u_log.cf_hold_reg == gate.u_log.cf_hold_reg &&
      gold.u_log.cf_code_reg == gate.u_log.cf_code_reg &&
      gold.u_log.cf_index_reg == gate.u_log.cf_index_reg &&
      gold.u_log.wr_ptr_reg == gate.u_log.wr_ptr_reg &&
      gold.u_log.rd_ptr_reg == gate.u_log.rd_ptr_reg &&
      gold.u_log.count_reg == gate.u_log.count_reg &&
      gold.u_log.newest_key_reg == gate.u_log.newest_key_reg &&
      gold.u_log.newest_repeat_reg == gate.u_log.newest_repeat_reg &&
      gold.u_log.write_state_reg == gate.u_log.write_state_reg &&
      gold.u_log.aw_addr_reg == gate.u_log.aw_addr_reg &&
      gold.u_log.aw_data_reg == gate.u_log.aw_data_reg &&
      gold.u_log.tail_reg == gate.u_log.tail_reg &&
      gold.u_log.moved_reg == gate.u_log.moved_reg &&
      gold.u_log.drops_reg == gate.u_log.drops_reg &&
      gold.u_log.drop_count_reg == gate.u_log.drop_count_reg &&
      gold.u_log.overflow_reg == gate.u_log.overflow_reg &&
      gold.u_log.error_reg == gate.u_log.error_reg &&
      gold.u_log.written_reg == gate.u_log.written_reg &&
      gold.u_log.u_irq.irq_reg == gate.u_log.u_irq.irq_reg &&
      gold.u_log.u_irq.status_reg == gate.u_log.u_irq.status_reg &&
      gold.u_log.u_irq.own_valid_reg == gate.u_log.u_irq.own_valid_reg &&
      gold.u_log.u_irq.own_dest_reg == gate.u_log.u_irq.own_dest_reg &&
      gold.u_log.u_irq.own_vector_reg == gate.u_log.u_irq.own_vector_reg &&
      gold.u_log.u_irq.own_kind_reg == gate.u_log.u_irq.own_kind_reg;

  logic [FAULTS-1:0] fault_same;

  for (genvar q = 0; q < FAULTS; q++) begin : g_fault
    assign fault_same[q] =
        gold.u_log.key_reg[q] == gate.u_log.key_reg[q] &&
        gold.u_log.info_reg[q] == gate.u_log.info_reg[q] &&
        gold.u_log.repeat_reg[q] == gate.u_log.repeat_reg[q];
  end

  // registers
  wire csr_same =
      gold.u_csr.ctrl_reg == gate.u_csr.ctrl_reg &&
      gold.u_csr.error_reg == gate.u_csr.error_reg &&
      gold.u_csr.sticky_reg == gate.u_csr.sticky_reg &&
      gold.u_csr.irq_enable_reg == gate.u_csr.irq_enable_reg &&
      gold.u_csr.rdata_reg == gate.u_csr.rdata_reg &&
      gold.u_csr.staged_lo_reg == gate.u_csr.staged_lo_reg &&
      gold.u_csr.table_lo_reg == gate.u_csr.table_lo_reg &&
      gold.u_csr.table_hi_reg == gate.u_csr.table_hi_reg &&
      gold.u_csr.table_size_reg == gate.u_csr.table_size_reg &&
      gold.u_csr.cmd_lo_reg == gate.u_csr.cmd_lo_reg &&
      gold.u_csr.cmd_hi_reg == gate.u_csr.cmd_hi_reg &&
      gold.u_csr.cmd_size_reg == gate.u_csr.cmd_size_reg &&
      gold.u_csr.cmd_tail_reg == gate.u_csr.cmd_tail_reg &&
      gold.u_csr.log_lo_reg == gate.u_csr.log_lo_reg &&
      gold.u_csr.log_hi_reg == gate.u_csr.log_hi_reg &&
      gold.u_csr.log_size_reg == gate.u_csr.log_size_reg &&
      gold.u_csr.log_head_reg == gate.u_csr.log_head_reg &&
      gold.u_csr.contain_reg == gate.u_csr.contain_reg &&
      gold.u_csr.msg_dest_reg == gate.u_csr.msg_dest_reg &&
      gold.u_csr.msg_vector_reg == gate.u_csr.msg_vector_reg &&
      gold.u_csr.msg_kind_reg == gate.u_csr.msg_kind_reg;

  // memory port
  wire axi_same =
      gold.u_axi.ar_valid_reg == gate.u_axi.ar_valid_reg &&
      gold.u_axi.ar_id_reg == gate.u_axi.ar_id_reg &&
      gold.u_axi.ar_addr_reg == gate.u_axi.ar_addr_reg &&
      gold.u_axi.aw_valid_reg == gate.u_axi.aw_valid_reg &&
      gold.u_axi.aw_id_reg == gate.u_axi.aw_id_reg &&
      gold.u_axi.aw_addr_reg == gate.u_axi.aw_addr_reg &&
      gold.u_axi.aw_size_reg == gate.u_axi.aw_size_reg &&
      gold.u_axi.aw_atop_reg == gate.u_axi.aw_atop_reg &&
      gold.u_axi.w_valid_reg == gate.u_axi.w_valid_reg &&
      gold.u_axi.w_data_reg == gate.u_axi.w_data_reg &&
      gold.u_axi.w_strb_reg == gate.u_axi.w_strb_reg &&
      gold.u_axi.r_valid_reg == gate.u_axi.r_valid_reg &&
      gold.u_axi.r_id_reg == gate.u_axi.r_id_reg &&
      gold.u_axi.r_data_reg == gate.u_axi.r_data_reg &&
      gold.u_axi.r_error_reg == gate.u_axi.r_error_reg &&
      gold.u_axi.b_valid_reg == gate.u_axi.b_valid_reg &&
      gold.u_axi.b_id_reg == gate.u_axi.b_id_reg &&
      gold.u_axi.b_error_reg == gate.u_axi.b_error_reg &&
      gold.u_axi.read_open_reg == gate.u_axi.read_open_reg &&
      gold.u_axi.write_open_reg == gate.u_axi.write_open_reg &&
      gold.u_axi.unexpected_reg == gate.u_axi.unexpected_reg &&
      gold.u_axi.u_read_arb.mask_reg == gate.u_axi.u_read_arb.mask_reg &&
      gold.u_axi.u_write_arb.mask_reg == gate.u_axi.u_write_arb.mask_reg;

  // registers behind the ram read
  wire read_same =
      gold.u_cache.s2_ram_reg == gate.u_cache.s2_ram_reg &&
      gold.u_cache.u_ram.rdata == gate.u_cache.u_ram.rdata &&
      gold.u_cache.p4_result_reg == gate.u_cache.p4_result_reg &&
      gold.u_cache.p4_code_reg == gate.u_cache.p4_code_reg &&
      gold.u_cache.p4_dest_reg == gate.u_cache.p4_dest_reg &&
      gold.u_cache.p4_vector_reg == gate.u_cache.p4_vector_reg &&
      gold.u_cache.p4_kind_reg == gate.u_cache.p4_kind_reg &&
      gold.u_cache.p4_pda_reg == gate.u_cache.p4_pda_reg &&
      gold.u_cache.p4_urgent_reg == gate.u_cache.p4_urgent_reg;

  // each unit whole
  wire msi_all = msi_same && (&slot_same) && (&contain_same);
  wire cache_all = cache_same && (&tag_same) && (&fetch_engine_same);
  wire post_all = post_same && (&post_engine_same) && (&buffer_same) && (&delivery_same) &&
      (&notify_same);
  wire log_all = log_same && (&fault_same);
  wire state_same = msi_all && cache_all && post_all && cmd_same && log_all && csr_same && axi_same;

  // registers without reset power up alike in both copies, as in one netlist
  always @(*) begin
    if (!initialized) begin
      assume (state_same && read_same);
    end
  end

  always @(*) begin
    if (initialized) begin
      a_msi : assert (msi_all);
      a_cache : assert (cache_all);
      a_post : assert (post_all);
      a_cmd : assert (cmd_same);
      a_log : assert (log_all);
      a_csr : assert (csr_same);
      a_axi : assert (axi_same);
    end
  end

  // a fill enters cycle 1 only in the cycle after its request is granted
  logic               fill_granted_reg;
  logic [FETCH_W-1:0] fill_fetch_reg;

  always @(posedge clk) begin
    fill_granted_reg <= rst_n && gold.req_valid && gold.req_ready && gold.req_op == `IRM_OP_FILL;
    fill_fetch_reg   <= gold.req_fetch;
  end

  wire p1_fill = gold.p1_valid && gold.p1_op == `IRM_OP_FILL;

  always @(*) begin
    if (initialized) begin
      a_fill_granted : assert (!p1_fill || (fill_granted_reg && gold.p1_fetch == fill_fetch_reg));
      a_cop_op :
      assert (gold.u_cmd.cop_op_reg == `IRM_OP_INV || gold.u_cmd.cop_op_reg == `IRM_OP_FLIP);
      a_req_op :
      assert (!gold.u_cache.u_fetch.req_valid_reg ||
          gold.u_cache.u_fetch.req_op_reg == `IRM_OP_FILL ||
          gold.u_cache.u_fetch.req_op_reg == `IRM_OP_REPLAY);
    end
  end

  // fetch engines
  logic [FETCHES-1:0] engine_open;
  logic [FETCHES*HANDLE_W-1:0] engine_handle;

  for (genvar f = 0; f < FETCHES; f++) begin : g_engine
    wire [2:0] state = gold.u_cache.u_fetch.g_engine[f].u_engine.state_reg;
    wire stale = gold.u_cache.u_fetch.g_engine[f].u_engine.stale_reg;
    wire [HANDLE_W-1:0] handle = gold.u_cache.u_fetch.g_engine[f].u_engine.handle_reg;
    wire [SET_W-1:0] set = gold.u_cache.u_fetch.g_engine[f].u_engine.set_reg;
    wire held_fill = gold.u_cache.u_fetch.req_valid_reg &&
        gold.u_cache.u_fetch.req_op_reg == `IRM_OP_FILL &&
        gold.u_cache.u_fetch.req_fetch_reg == FETCH_W'(f);
    wire granted_fill = fill_granted_reg && fill_fetch_reg == FETCH_W'(f);

    assign engine_open[f] = state != ST_IDLE;
    assign engine_handle[f*HANDLE_W+:HANDLE_W] = handle;

    // the invalidation that marks an engine stale also clears its handle from
    // the tags, so a stale fill never hits and both copies write alike
    logic [LINES-1:0] holding;

    for (genvar l = 0; l < LINES; l++) begin : g_line
      assign holding[l] = set == SET_W'(l >> WAY_W) && gold.u_cache.u_tags.valid_reg[l] &&
          gold.u_cache.u_tags.tag_reg[l] == handle;
    end

    always @(*) begin
      if (initialized) begin
        a_state_legal : assert (state <= ST_REPLAY);
        a_idle_fresh : assert (state != ST_IDLE || !stale);
        a_held_fill : assert (!held_fill || state == ST_REPLAY);
        a_granted_fill : assert (!granted_fill || state == ST_REPLAY);
        a_stale_no_line : assert (!stale || holding == '0);
      end
    end

    for (genvar g = f + 1; g < FETCHES; g++) begin : g_other
      always @(*) begin
        if (initialized) begin
          a_one_handle :
          assert (!(engine_open[f] && engine_open[g] &&
              engine_handle[g*HANDLE_W+:HANDLE_W] == handle));
        end
      end
    end
  end

  // the gate copy reads whenever the gold copy does, and both write alike
  wire gold_write = gold.u_cache.u_ram.en && gold.u_cache.u_ram.we;
  wire gate_write = gate.u_cache.u_ram.en && gate.u_cache.u_ram.we;

  always @(*) begin
    if (initialized) begin
      a_read_more : assert (!gold.u_cache.s2_ram_reg || gate.u_cache.s2_ram_reg);
      a_read_line :
      assert (!(gold.u_cache.u_ram.en && gate.u_cache.u_ram.en) ||
          gold.u_cache.u_ram.addr == gate.u_cache.u_ram.addr);
      a_write : assert (gold_write == gate_write);
      a_write_word :
      assert (!gold_write || (gold.u_cache.u_ram.addr == gate.u_cache.u_ram.addr &&
          gold.u_cache.u_ram.wdata == gate.u_cache.u_ram.wdata));
      a_hit_read :
      assert (!(gold.u_cache.s2_valid_reg && gold.u_cache.s2_op_reg == `IRM_OP_LOOKUP &&
          gold.u_cache.s2_hit_reg) || gold.u_cache.s2_ram_reg);
      a_hit_data :
      assert (!(gold.u_cache.s3_valid_reg && gold.u_cache.s3_op_reg == `IRM_OP_LOOKUP &&
          gold.u_cache.s3_hit_reg) || gold.u_cache.u_ram.rdata == gate.u_cache.u_ram.rdata);
    end
  end

  // cycle-4 fields that the gate copy's extra reads change while their valid is low
  always @(*) begin
    if (initialized) begin
      a_p4_result :
      assert (!gold.u_cache.p4_valid_reg ||
          (gold.u_cache.p4_result_reg == gate.u_cache.p4_result_reg &&
          gold.u_cache.p4_code_reg == gate.u_cache.p4_code_reg));
      a_pf_code :
      assert (!gold.u_cache.pf_valid_reg || gold.u_cache.p4_code_reg == gate.u_cache.p4_code_reg);
      a_dq_message :
      assert (!gold.u_cache.dq_valid_reg ||
          (gold.u_cache.p4_dest_reg == gate.u_cache.p4_dest_reg &&
          gold.u_cache.p4_vector_reg == gate.u_cache.p4_vector_reg &&
          gold.u_cache.p4_kind_reg == gate.u_cache.p4_kind_reg));
      a_pb_posting :
      assert (!gold.u_cache.pb_valid_reg ||
          (gold.u_cache.p4_pda_reg == gate.u_cache.p4_pda_reg &&
          gold.u_cache.p4_vector_reg == gate.u_cache.p4_vector_reg &&
          gold.u_cache.p4_urgent_reg == gate.u_cache.p4_urgent_reg));
    end
  end

endmodule
