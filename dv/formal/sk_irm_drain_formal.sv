`include "sk_irm_defs.vh"

module sk_irm_drain_formal (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_msi_valid,
    input logic [     `IRM_RID_W-1:0] s_msi_rid,
    input logic [`IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input logic [`IRM_MSI_DATA_W-1:0] s_msi_data,
    input logic                       m_int_ready,
    input logic                       m_axi_awready,
    input logic                       m_axi_wready,
    input logic [  `IRM_AXI_ID_W-1:0] m_axi_bid,
    input logic [                1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_arready,
    input logic [  `IRM_AXI_ID_W-1:0] m_axi_rid,
    input logic [`IRM_AXI_DATA_W-1:0] m_axi_rdata,
    input logic [                1:0] m_axi_rresp,
    input logic                       m_axi_rlast,
    input logic                       m_axi_rvalid,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`IRM_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`IRM_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [                3:0] s_apb_pstrb,
    input logic [                2:0] s_apb_pprot
);

  localparam QUEUE = `IRM_DQS;
  localparam ENTRIES = `IRM_PBUFS;
  localparam ENGINES = `IRM_ENGINES;
  localparam DQ_W = `IRM_DEST_W + `IRM_VECTOR_W + `IRM_KIND_W + 1;
  localparam [3:0] S_INV = 4'd4;
  localparam [3:0] S_FLIP = 4'd6;
  localparam [3:0] S_DRAIN = 4'd7;

  logic                       s_msi_ready;
  logic                       m_int_valid;
  logic [    `IRM_DEST_W-1:0] m_int_dest;
  logic [  `IRM_VECTOR_W-1:0] m_int_vector;
  logic [    `IRM_KIND_W-1:0] m_int_kind;
  logic [  `IRM_AXI_ID_W-1:0] m_axi_awid;
  logic [`IRM_AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [                7:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic [    `IRM_ATOP_W-1:0] m_axi_awatop;
  logic                       m_axi_awvalid;
  logic [`IRM_AXI_DATA_W-1:0] m_axi_wdata;
  logic [`IRM_AXI_STRB_W-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_wvalid;
  logic                       m_axi_bready;
  logic [  `IRM_AXI_ID_W-1:0] m_axi_arid;
  logic [`IRM_AXI_ADDR_W-1:0] m_axi_araddr;
  logic [                7:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic                       m_axi_arvalid;
  logic                       m_axi_rready;
  logic                       s_apb_pready;
  logic [`IRM_APB_DATA_W-1:0] s_apb_prdata;
  logic                       s_apb_pslverr;
  logic                       irq;

  sk_irm dut (.*);

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // an interrupt takes its entry and the epoch in cycle 1
  wire [`IRM_OP_W-1:0] p1_op = dut.p1_op;
  wire entry_op = p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS || p1_op == `IRM_OP_REPLAY;
  wire taken = dut.p1_valid && entry_op && !dut.p1_kill;
  wire flip = dut.p1_valid && p1_op == `IRM_OP_FLIP;
  wire epoch = dut.epoch;
  wire [1:0] taken_ghost = {taken && epoch, taken && !epoch};

  // ghost epochs in cycles 2 to 4
  logic [2:4] stage_valid;
  logic [2:4] stage_epoch;
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {taken, stage_valid[2:3]};
    end
    stage_epoch <= {epoch, stage_epoch[2:3]};
  end

  wire [1:0] result_ghost = {stage_valid[4] && stage_epoch[4], stage_valid[4] && !stage_epoch[4]};
  wire [1:0] pb_ghost = result_ghost & {2{dut.pb_valid}};
  wire [1:0] dq_ghost = result_ghost & {2{dut.dq_valid}};

  // delivery queue, by location
  wire dq_push = dut.u_post.u_delivery_queue.push;
  wire dq_pop = dut.u_post.u_delivery_queue.pop;
  wire [`IRM_DQ_W-1:0] dq_wr = dut.u_post.u_delivery_queue.wr_ptr_reg;
  wire [`IRM_DQ_W-1:0] dq_rd = dut.u_post.u_delivery_queue.rd_ptr_reg;
  wire [`IRM_DQ_W:0] dq_count = dut.u_post.u_delivery_queue.count_reg;

  logic [1:0] queued[QUEUE];
  always @(posedge clk) begin
    for (int i = 0; i < QUEUE; i++) begin
      if (!rst_n || (dq_pop && dq_rd == i)) queued[i] <= 2'b00;
      if (rst_n && dq_push && dq_wr == i) queued[i] <= dq_ghost;
    end
  end

  // posting buffer and engines: a merge adds the epoch of its interrupt
  wire [ENTRIES-1:0] alloc_vec = dut.u_post.u_buffer.alloc_vec;
  wire [ENTRIES-1:0] match = dut.u_post.u_buffer.match;
  wire [ENTRIES-1:0] take_vec = dut.u_post.u_buffer.take_vec;
  wire [ENGINES-1:0] take_engine = dut.u_post.take_engine;
  wire [ENGINES-1:0] eng_merge = dut.u_post.eng_merge;
  wire [ENGINES-1:0] eng_ending = dut.u_post.eng_ending;
  wire [ENGINES-1:0] eng_live = dut.u_post.eng_live;
  wire [ENGINES-1:0] eng_epoch = dut.u_post.eng_epoch;
  wire [ENTRIES-1:0] buf_valid = dut.u_post.u_buffer.valid_reg;
  wire [ENTRIES-1:0] buf_epoch = dut.u_post.u_buffer.epoch_reg;

  logic [1:0] held[ENTRIES];
  logic [1:0] held_now[ENTRIES];
  logic [1:0] taken_posting;
  always @(*) begin
    taken_posting = 2'b00;
    for (int n = 0; n < ENTRIES; n++) begin
      held_now[n] = held[n] | (match[n] ? pb_ghost : 2'b00);
      if (take_vec[n]) taken_posting = taken_posting | held_now[n];
    end
  end

  always @(posedge clk) begin
    for (int n = 0; n < ENTRIES; n++) begin
      if (!rst_n || take_vec[n]) held[n] <= 2'b00;
      else if (alloc_vec[n]) held[n] <= pb_ghost;
      else held[n] <= held_now[n];
    end
  end

  logic [1:0] posting[ENGINES];
  always @(posedge clk) begin
    for (int g = 0; g < ENGINES; g++) begin
      if (!rst_n || eng_ending[g]) posting[g] <= 2'b00;
      else if (take_engine[g]) posting[g] <= taken_posting;
      else if (eng_merge[g]) posting[g] <= posting[g] | pb_ghost;
    end
  end

  // epochs still held anywhere
  logic [1:0] stage_left;
  logic [1:0] post_left;
  always @(*) begin
    stage_left = 2'b00;
    post_left  = 2'b00;
    for (int k = 2; k <= 4; k++) begin
      if (stage_valid[k]) stage_left[stage_epoch[k]] = 1'b1;
    end
    for (int i = 0; i < QUEUE; i++) post_left = post_left | queued[i];
    for (int n = 0; n < ENTRIES; n++) post_left = post_left | held[n];
    for (int g = 0; g < ENGINES; g++) post_left = post_left | posting[g];
  end
  wire [1:0] left = taken_ghost | stage_left | post_left;

  // the epoch that the last flip left behind
  logic old_epoch;
  logic flipped;
  wire report = dut.u_cmd.state_reg == S_DRAIN && dut.u_cmd.drained_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      old_epoch <= 1'b0;
      flipped   <= 1'b0;
    end else if (flip) begin
      old_epoch <= epoch;
      flipped   <= 1'b1;
    end else if (report) begin
      flipped <= 1'b0;
    end
  end

  // delivery queue occupancy and the epochs it stores
  logic [`IRM_DQ_W-1:0] dq_offset[QUEUE];
  logic [QUEUE-1:0] dq_held;
  logic [QUEUE-1:0] dq_stored_epoch;
  logic [`IRM_DQ_W:0] dq_count0;
  logic [`IRM_DQ_W:0] dq_count1;
  always @(*) begin
    dq_count0 = '0;
    dq_count1 = '0;
    for (int i = 0; i < QUEUE; i++) begin
      dq_offset[i] = `IRM_DQ_W'(i) - dq_rd;
      dq_held[i] = (`IRM_DQ_W + 1)'(dq_offset[i]) < dq_count;
      dq_stored_epoch[i] = dut.u_post.u_delivery_queue.mem_reg[i][DQ_W-1];
      dq_count0 = dq_count0 + (`IRM_DQ_W + 1)'(dq_held[i] && !dq_stored_epoch[i]);
      dq_count1 = dq_count1 + (`IRM_DQ_W + 1)'(dq_held[i] && dq_stored_epoch[i]);
    end
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the drain is reported only after the flip, with nothing of the old epoch left
      a_drain : assert (!report || (flipped && !left[old_epoch]));

      // every interrupt is under the busy bit of its epoch in the unit that holds it
      a_msi_busy : assert ((taken_ghost & ~dut.msi_busy) == 2'b00);
      a_cache_busy : assert ((stage_left & ~dut.cache_busy) == 2'b00);
      a_post_busy : assert ((post_left & ~dut.post_busy) == 2'b00);

      // the pipeline carries the ghost epoch
      a_stage2 : assert (!stage_valid[2] ||
          (dut.u_cache.s2_valid_reg && dut.u_cache.s2_epoch_reg == stage_epoch[2]));
      a_stage3 : assert (!stage_valid[3] ||
          (dut.u_cache.s3_valid_reg && dut.u_cache.s3_epoch_reg == stage_epoch[3]));
      a_stage4 : assert (!stage_valid[4] ||
          (dut.u_cache.p4_valid_reg && dut.u_cache.p4_epoch_reg == stage_epoch[4]));

      // requests of the fetches
      a_req_op : assert (!dut.req_valid || dut.req_op == `IRM_OP_FILL || dut.req_op == `IRM_OP_REPLAY);

      // the delivery queue has room for every message and counts them by epoch
      a_dq_room : assert (!dut.dq_valid || dq_count != QUEUE);
      a_dq_shape : assert (dq_count <= QUEUE && dq_wr == dq_rd + `IRM_DQ_W'(dq_count));
      a_dq_count0 : assert (dut.u_post.dq_epoch0_count_reg == dq_count0);
      a_dq_count1 : assert (dut.u_post.dq_epoch1_count_reg == dq_count1);

      // the command unit's drain belongs to its own flip
      a_flip_wait : assert (dut.u_cmd.state_reg != S_FLIP ||
          (epoch == dut.u_cmd.old_epoch_reg && !flip));
      a_cop : assert ((dut.cop_valid == (dut.u_cmd.state_reg == S_INV || dut.u_cmd.state_reg == S_FLIP)) &&
          (!dut.cop_valid || dut.cop_op == (dut.u_cmd.state_reg == S_FLIP ? `IRM_OP_FLIP : `IRM_OP_INV)));
      a_flipped : assert (!flipped || dut.u_cmd.state_reg == S_DRAIN);
      a_drain_flip : assert (dut.u_cmd.state_reg != S_DRAIN || (epoch == dut.u_cmd.old_epoch_reg ?
          flip && !flipped : flipped && old_epoch == dut.u_cmd.old_epoch_reg));
    end
  end

  for (genvar i = 0; i < QUEUE; i++) begin : g_queue
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_queued : assert (queued[i] == 2'b00 ||
            (dq_held[i] && queued[i] == {dq_stored_epoch[i], !dq_stored_epoch[i]}));
      end
    end
  end

  for (genvar n = 0; n < ENTRIES; n++) begin : g_entry
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_held : assert (held[n] == 2'b00 ||
            (buf_valid[n] && held[n][!buf_epoch[n]] == 1'b0));
      end
    end
  end

  for (genvar g = 0; g < ENGINES; g++) begin : g_engine
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        a_posting : assert (posting[g] == 2'b00 ||
            (eng_live[g] && posting[g][!eng_epoch[g]] == 1'b0));
      end
    end
  end

`ifdef SK_FORMAL_COVER
  logic [1:0] engine_left;
  always @(*) begin
    engine_left = 2'b00;
    for (int g = 0; g < ENGINES; g++) engine_left = engine_left | posting[g];
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_report : cover (report);
      c_report_posted : cover (report && post_left[!old_epoch]);
      c_merge_engine : cover (|(eng_merge & eng_live) && pb_ghost != 2'b00);
      c_old_in_engine : cover (dut.u_cmd.state_reg == S_DRAIN && flipped && engine_left[old_epoch]);
    end
  end
`endif

endmodule
