`include "sk_irm_defs.vh"

module mutant34_miter (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         p1_valid,
    input logic [        `IRM_OP_W-1:0] p1_op,
    input logic [      `IRM_SLOT_W-1:0] p1_slot,
    input logic [     `IRM_FETCH_W-1:0] p1_fetch,
    input logic [       `IRM_RID_W-1:0] p1_rid,
    input logic [    `IRM_HANDLE_W-1:0] p1_handle,
    input logic [       `IRM_SET_W-1:0] p1_set,
    input logic [  `IRM_MSI_ADDR_W-1:0] p1_addr,
    input logic [  `IRM_MSI_DATA_W-1:0] p1_data,
    input logic [      `IRM_CODE_W-1:0] p1_code,
    input logic [                  4:0] p1_count,
    input logic                         p1_kill,
    input logic                         p1_epoch,
    input logic                         req_ready,
    input logic                         alloc_ok,
    input logic                         fetch_ar_ready,
    input logic                         fetch_r_valid,
    input logic [     `IRM_FETCH_W-1:0] fetch_r_engine,
    input logic [  `IRM_AXI_DATA_W-1:0] fetch_r_data,
    input logic                         fetch_r_error,
    input logic [                 39:0] cfg_table_base,
    input logic [`IRM_TABLE_SIZE_W-1:0] cfg_table_size,
    input logic [     `IRM_ENTRY_W-1:0] ram_word
);

  localparam FETCHES = `IRM_FETCHES;
  localparam FETCH_W = `IRM_FETCH_W;
  localparam HANDLE_W = `IRM_HANDLE_W;
  localparam SET_W = `IRM_SET_W;
  localparam WAY_W = `IRM_WAY_W;
  localparam LINES = 1 << `IRM_CACHE_ADDR_W;
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_REPLAY = 3'd4;

  logic                        gold_req_valid;
  logic [       `IRM_OP_W-1:0] gold_req_op;
  logic [    `IRM_FETCH_W-1:0] gold_req_fetch;
  logic [     `IRM_SLOT_W-1:0] gold_req_slot;
  logic                        gold_fetch_free;
  logic                        gold_p4_valid;
  logic [      `IRM_RES_W-1:0] gold_p4_result;
  logic [     `IRM_SLOT_W-1:0] gold_p4_slot;
  logic                        gold_p4_replay;
  logic [     `IRM_CODE_W-1:0] gold_p4_code;
  logic [      `IRM_RID_W-1:0] gold_p4_rid;
  logic [   `IRM_HANDLE_W-1:0] gold_p4_handle;
  logic [                 1:0] gold_cache_busy;
  logic                        gold_dq_valid;
  logic [     `IRM_DEST_W-1:0] gold_dq_dest;
  logic [   `IRM_VECTOR_W-1:0] gold_dq_vector;
  logic [     `IRM_KIND_W-1:0] gold_dq_kind;
  logic                        gold_dq_epoch;
  logic                        gold_pb_valid;
  logic [`IRM_WORD_ADDR_W-1:0] gold_pb_word;
  logic [                 5:0] gold_pb_bit;
  logic                        gold_pb_urgent;
  logic                        gold_pb_epoch;
  logic [      `IRM_RID_W-1:0] gold_pb_rid;
  logic [   `IRM_HANDLE_W-1:0] gold_pb_handle;
  logic                        gold_pf_valid;
  logic [     `IRM_CODE_W-1:0] gold_pf_code;
  logic [      `IRM_RID_W-1:0] gold_pf_rid;
  logic [   `IRM_HANDLE_W-1:0] gold_pf_handle;
  logic [                63:0] gold_pf_info;
  logic                        gold_fetch_ar_valid;
  logic [    `IRM_FETCH_W-1:0] gold_fetch_ar_engine;
  logic [       `IRM_PA_W-1:0] gold_fetch_ar_addr;

  logic                        gate_req_valid;
  logic [       `IRM_OP_W-1:0] gate_req_op;
  logic [    `IRM_FETCH_W-1:0] gate_req_fetch;
  logic [     `IRM_SLOT_W-1:0] gate_req_slot;
  logic                        gate_fetch_free;
  logic                        gate_p4_valid;
  logic [      `IRM_RES_W-1:0] gate_p4_result;
  logic [     `IRM_SLOT_W-1:0] gate_p4_slot;
  logic                        gate_p4_replay;
  logic [     `IRM_CODE_W-1:0] gate_p4_code;
  logic [      `IRM_RID_W-1:0] gate_p4_rid;
  logic [   `IRM_HANDLE_W-1:0] gate_p4_handle;
  logic [                 1:0] gate_cache_busy;
  logic                        gate_dq_valid;
  logic [     `IRM_DEST_W-1:0] gate_dq_dest;
  logic [   `IRM_VECTOR_W-1:0] gate_dq_vector;
  logic [     `IRM_KIND_W-1:0] gate_dq_kind;
  logic                        gate_dq_epoch;
  logic                        gate_pb_valid;
  logic [`IRM_WORD_ADDR_W-1:0] gate_pb_word;
  logic [                 5:0] gate_pb_bit;
  logic                        gate_pb_urgent;
  logic                        gate_pb_epoch;
  logic [      `IRM_RID_W-1:0] gate_pb_rid;
  logic [   `IRM_HANDLE_W-1:0] gate_pb_handle;
  logic                        gate_pf_valid;
  logic [     `IRM_CODE_W-1:0] gate_pf_code;
  logic [      `IRM_RID_W-1:0] gate_pf_rid;
  logic [   `IRM_HANDLE_W-1:0] gate_pf_handle;
  logic [                63:0] gate_pf_info;
  logic                        gate_fetch_ar_valid;
  logic [    `IRM_FETCH_W-1:0] gate_fetch_ar_engine;
  logic [       `IRM_PA_W-1:0] gate_fetch_ar_addr;

  sk_irm_cache gold (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_valid       (p1_valid),
      .p1_op          (p1_op),
      .p1_slot        (p1_slot),
      .p1_fetch       (p1_fetch),
      .p1_rid         (p1_rid),
      .p1_handle      (p1_handle),
      .p1_set         (p1_set),
      .p1_addr        (p1_addr),
      .p1_data        (p1_data),
      .p1_code        (p1_code),
      .p1_count       (p1_count),
      .p1_kill        (p1_kill),
      .p1_epoch       (p1_epoch),
      .req_valid      (gold_req_valid),
      .req_ready      (req_ready),
      .req_op         (gold_req_op),
      .req_fetch      (gold_req_fetch),
      .req_slot       (gold_req_slot),
      .fetch_free     (gold_fetch_free),
      .alloc_ok       (alloc_ok),
      .p4_valid       (gold_p4_valid),
      .p4_result      (gold_p4_result),
      .p4_slot        (gold_p4_slot),
      .p4_replay      (gold_p4_replay),
      .p4_code        (gold_p4_code),
      .p4_rid         (gold_p4_rid),
      .p4_handle      (gold_p4_handle),
      .cache_busy     (gold_cache_busy),
      .dq_valid       (gold_dq_valid),
      .dq_dest        (gold_dq_dest),
      .dq_vector      (gold_dq_vector),
      .dq_kind        (gold_dq_kind),
      .dq_epoch       (gold_dq_epoch),
      .pb_valid       (gold_pb_valid),
      .pb_word        (gold_pb_word),
      .pb_bit         (gold_pb_bit),
      .pb_urgent      (gold_pb_urgent),
      .pb_epoch       (gold_pb_epoch),
      .pb_rid         (gold_pb_rid),
      .pb_handle      (gold_pb_handle),
      .pf_valid       (gold_pf_valid),
      .pf_code        (gold_pf_code),
      .pf_rid         (gold_pf_rid),
      .pf_handle      (gold_pf_handle),
      .pf_info        (gold_pf_info),
      .fetch_ar_valid (gold_fetch_ar_valid),
      .fetch_ar_ready (fetch_ar_ready),
      .fetch_ar_engine(gold_fetch_ar_engine),
      .fetch_ar_addr  (gold_fetch_ar_addr),
      .fetch_r_valid  (fetch_r_valid),
      .fetch_r_engine (fetch_r_engine),
      .fetch_r_data   (fetch_r_data),
      .fetch_r_error  (fetch_r_error),
      .cfg_table_base (cfg_table_base),
      .cfg_table_size (cfg_table_size)
  );

  sk_irm_cache_gate gate (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_valid       (p1_valid),
      .p1_op          (p1_op),
      .p1_slot        (p1_slot),
      .p1_fetch       (p1_fetch),
      .p1_rid         (p1_rid),
      .p1_handle      (p1_handle),
      .p1_set         (p1_set),
      .p1_addr        (p1_addr),
      .p1_data        (p1_data),
      .p1_code        (p1_code),
      .p1_count       (p1_count),
      .p1_kill        (p1_kill),
      .p1_epoch       (p1_epoch),
      .req_valid      (gate_req_valid),
      .req_ready      (req_ready),
      .req_op         (gate_req_op),
      .req_fetch      (gate_req_fetch),
      .req_slot       (gate_req_slot),
      .fetch_free     (gate_fetch_free),
      .alloc_ok       (alloc_ok),
      .p4_valid       (gate_p4_valid),
      .p4_result      (gate_p4_result),
      .p4_slot        (gate_p4_slot),
      .p4_replay      (gate_p4_replay),
      .p4_code        (gate_p4_code),
      .p4_rid         (gate_p4_rid),
      .p4_handle      (gate_p4_handle),
      .cache_busy     (gate_cache_busy),
      .dq_valid       (gate_dq_valid),
      .dq_dest        (gate_dq_dest),
      .dq_vector      (gate_dq_vector),
      .dq_kind        (gate_dq_kind),
      .dq_epoch       (gate_dq_epoch),
      .pb_valid       (gate_pb_valid),
      .pb_word        (gate_pb_word),
      .pb_bit         (gate_pb_bit),
      .pb_urgent      (gate_pb_urgent),
      .pb_epoch       (gate_pb_epoch),
      .pb_rid         (gate_pb_rid),
      .pb_handle      (gate_pb_handle),
      .pf_valid       (gate_pf_valid),
      .pf_code        (gate_pf_code),
      .pf_rid         (gate_pf_rid),
      .pf_handle      (gate_pf_handle),
      .pf_info        (gate_pf_info),
      .fetch_ar_valid (gate_fetch_ar_valid),
      .fetch_ar_ready (fetch_ar_ready),
      .fetch_ar_engine(gate_fetch_ar_engine),
      .fetch_ar_addr  (gate_fetch_ar_addr),
      .fetch_r_valid  (fetch_r_valid),
      .fetch_r_engine (fetch_r_engine),
      .fetch_r_data   (fetch_r_data),
      .fetch_r_error  (fetch_r_error),
      .cfg_table_base (cfg_table_base),
      .cfg_table_size (cfg_table_size)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // a fill enters cycle 1 only in the cycle after its request is granted
  logic               fill_granted_reg;
  logic [FETCH_W-1:0] fill_fetch_reg;

  always @(posedge clk) begin
    fill_granted_reg <= rst_n && gold_req_valid && req_ready && gold_req_op == `IRM_OP_FILL;
    fill_fetch_reg   <= gold_req_fetch;
  end

  always @(*) begin
    if (initialized && p1_valid && p1_op == `IRM_OP_FILL) begin
      assume (fill_granted_reg && p1_fetch == fill_fetch_reg);
    end
  end

  // pipeline registers
  wire pipe_same = gold.s2_valid_reg == gate.s2_valid_reg &&
      gold.s2_write_reg == gate.s2_write_reg &&
      gold.s2_line_reg == gate.s2_line_reg &&
      gold.s2_op_reg == gate.s2_op_reg &&
      gold.s2_hit_reg == gate.s2_hit_reg &&
      gold.s2_back_reg == gate.s2_back_reg &&
      gold.s2_slot_reg == gate.s2_slot_reg &&
      gold.s2_fetch_reg == gate.s2_fetch_reg &&
      gold.s2_rid_reg == gate.s2_rid_reg &&
      gold.s2_handle_reg == gate.s2_handle_reg &&
      gold.s2_addr_reg == gate.s2_addr_reg &&
      gold.s2_data_reg == gate.s2_data_reg &&
      gold.s2_code_reg == gate.s2_code_reg &&
      gold.s2_epoch_reg == gate.s2_epoch_reg &&
      gold.s3_valid_reg == gate.s3_valid_reg &&
      gold.s3_op_reg == gate.s3_op_reg &&
      gold.s3_hit_reg == gate.s3_hit_reg &&
      gold.s3_back_reg == gate.s3_back_reg &&
      gold.s3_slot_reg == gate.s3_slot_reg &&
      gold.s3_fetch_reg == gate.s3_fetch_reg &&
      gold.s3_rid_reg == gate.s3_rid_reg &&
      gold.s3_handle_reg == gate.s3_handle_reg &&
      gold.s3_set_reg == gate.s3_set_reg &&
      gold.s3_addr_reg == gate.s3_addr_reg &&
      gold.s3_data_reg == gate.s3_data_reg &&
      gold.s3_code_reg == gate.s3_code_reg &&
      gold.s3_epoch_reg == gate.s3_epoch_reg &&
      gold.p4_valid_reg == gate.p4_valid_reg &&
      gold.dq_valid_reg == gate.dq_valid_reg &&
      gold.pb_valid_reg == gate.pb_valid_reg &&
      gold.pf_valid_reg == gate.pf_valid_reg &&
      gold.busy_reg == gate.busy_reg &&
      gold.p4_slot_reg == gate.p4_slot_reg &&
      gold.p4_replay_reg == gate.p4_replay_reg &&
      gold.p4_rid_reg == gate.p4_rid_reg &&
      gold.p4_handle_reg == gate.p4_handle_reg &&
      gold.p4_epoch_reg == gate.p4_epoch_reg &&
      gold.p4_addr_reg == gate.p4_addr_reg &&
      gold.p4_data_reg == gate.p4_data_reg;

  // registers that follow the ram's read data
  wire read_same = gold.s2_ram_reg == gate.s2_ram_reg &&
      gold.u_ram.rdata == gate.u_ram.rdata &&
      gold.p4_result_reg == gate.p4_result_reg &&
      gold.p4_code_reg == gate.p4_code_reg &&
      gold.p4_dest_reg == gate.p4_dest_reg &&
      gold.p4_vector_reg == gate.p4_vector_reg &&
      gold.p4_kind_reg == gate.p4_kind_reg &&
      gold.p4_pda_reg == gate.p4_pda_reg &&
      gold.p4_urgent_reg == gate.p4_urgent_reg;

  // tags
  logic [LINES-1:0] tag_same;

  for (genvar l = 0; l < LINES; l++) begin : g_line
    assign tag_same[l] = gold.u_tags.tag_reg[l] == gate.u_tags.tag_reg[l];
  end

  wire tags_same = gold.u_tags.valid_reg == gate.u_tags.valid_reg &&
      gold.u_tags.bad_reg == gate.u_tags.bad_reg &&
      gold.u_tags.victim_reg == gate.u_tags.victim_reg &&
      (&tag_same);

  // fetch unit
  wire fetch_same = gold.u_fetch.req_valid_reg == gate.u_fetch.req_valid_reg &&
      gold.u_fetch.req_op_reg == gate.u_fetch.req_op_reg &&
      gold.u_fetch.req_fetch_reg == gate.u_fetch.req_fetch_reg &&
      gold.u_fetch.req_slot_reg == gate.u_fetch.req_slot_reg &&
      gold.u_fetch.ar_valid_reg == gate.u_fetch.ar_valid_reg &&
      gold.u_fetch.ar_engine_reg == gate.u_fetch.ar_engine_reg &&
      gold.u_fetch.ar_addr_reg == gate.u_fetch.ar_addr_reg &&
      gold.u_fetch.back_valid_reg == gate.u_fetch.back_valid_reg &&
      gold.u_fetch.back_fetch_reg == gate.u_fetch.back_fetch_reg &&
      gold.u_fetch.back_bit_reg == gate.u_fetch.back_bit_reg &&
      gold.u_fetch.u_req_arb.mask_reg == gate.u_fetch.u_req_arb.mask_reg &&
      gold.u_fetch.u_ar_arb.mask_reg == gate.u_fetch.u_ar_arb.mask_reg;

  logic [FETCHES-1:0] engine_same;
  logic [FETCHES-1:0] engine_open;
  logic [FETCHES*HANDLE_W-1:0] engine_handle;

  for (genvar f = 0; f < FETCHES; f++) begin : g_engine
    wire [2:0] state = gold.u_fetch.g_engine[f].u_engine.state_reg;
    wire stale = gold.u_fetch.g_engine[f].u_engine.stale_reg;
    wire [HANDLE_W-1:0] handle = gold.u_fetch.g_engine[f].u_engine.handle_reg;
    wire [SET_W-1:0] set = gold.u_fetch.g_engine[f].u_engine.set_reg;
    wire held_fill = gold.u_fetch.req_valid_reg && gold.u_fetch.req_op_reg == `IRM_OP_FILL &&
        gold.u_fetch.req_fetch_reg == FETCH_W'(f);
    wire granted_fill = fill_granted_reg && fill_fetch_reg == FETCH_W'(f);

    assign engine_same[f] =
        gold.u_fetch.g_engine[f].u_engine.state_reg ==
            gate.u_fetch.g_engine[f].u_engine.state_reg &&
        gold.u_fetch.g_engine[f].u_engine.stale_reg ==
            gate.u_fetch.g_engine[f].u_engine.stale_reg &&
        gold.u_fetch.g_engine[f].u_engine.mask_reg == gate.u_fetch.g_engine[f].u_engine.mask_reg &&
        gold.u_fetch.g_engine[f].u_engine.first_reg ==
            gate.u_fetch.g_engine[f].u_engine.first_reg &&
        gold.u_fetch.g_engine[f].u_engine.above_reg ==
            gate.u_fetch.g_engine[f].u_engine.above_reg &&
        gold.u_fetch.g_engine[f].u_engine.handle_reg ==
            gate.u_fetch.g_engine[f].u_engine.handle_reg &&
        gold.u_fetch.g_engine[f].u_engine.set_reg == gate.u_fetch.g_engine[f].u_engine.set_reg &&
        gold.u_fetch.g_engine[f].u_engine.entry_reg ==
            gate.u_fetch.g_engine[f].u_engine.entry_reg &&
        gold.u_fetch.g_engine[f].u_engine.error_reg ==
            gate.u_fetch.g_engine[f].u_engine.error_reg &&
        gold.u_fetch.g_engine[f].u_engine.range_fault_reg ==
            gate.u_fetch.g_engine[f].u_engine.range_fault_reg &&
        gold.u_fetch.g_engine[f].u_engine.bad_reg == gate.u_fetch.g_engine[f].u_engine.bad_reg;
    assign engine_open[f] = state != ST_IDLE;
    assign engine_handle[f*HANDLE_W+:HANDLE_W] = handle;

    // the invalidation that marks an engine stale also clears its handle from
    // the tags, so a stale fill never hits and both copies write alike
    logic [LINES-1:0] holding;

    for (genvar l = 0; l < LINES; l++) begin : g_line
      assign holding[l] = set == SET_W'(l >> WAY_W) && gold.u_tags.valid_reg[l] &&
          gold.u_tags.tag_reg[l] == handle;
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

  // registers without reset power up alike in both copies, as in one netlist,
  // because two gold copies would otherwise differ in their first outputs
  always @(*) begin
    if (!initialized) begin
      assume (pipe_same && read_same && tags_same && fetch_same && (&engine_same));
    end
  end

  // state of the two copies
  always @(*) begin
    if (initialized) begin
      a_pipe : assert (pipe_same);
      a_tags : assert (tags_same);
      a_fetch : assert (fetch_same);
      a_engines : assert (&engine_same);
    end
  end

  // the gate copy reads whenever the gold copy does, and both write alike
  wire gold_write = gold.u_ram.en && gold.u_ram.we;
  wire gate_write = gate.u_ram.en && gate.u_ram.we;

  always @(*) begin
    if (initialized) begin
      a_read_more : assert (!gold.s2_ram_reg || gate.s2_ram_reg);
      a_read_line :
      assert (!(gold.u_ram.en && gate.u_ram.en) || gold.u_ram.addr == gate.u_ram.addr);
      a_write : assert (gold_write == gate_write);
      a_write_word :
      assert (!gold_write ||
          (gold.u_ram.addr == gate.u_ram.addr && gold.u_ram.wdata == gate.u_ram.wdata));
      a_hit_read :
      assert (!(gold.s2_valid_reg && gold.s2_op_reg == `IRM_OP_LOOKUP &&
          gold.s2_hit_reg) || gold.s2_ram_reg);
      a_hit_data :
      assert (!(gold.s3_valid_reg && gold.s3_op_reg == `IRM_OP_LOOKUP &&
          gold.s3_hit_reg) || gold.u_ram.rdata == gate.u_ram.rdata);
    end
  end

  // outputs. The gate copy's extra reads change the entry fields of cycle 4
  // while their valid is low, and every unit behind the cache samples them
  // only under valid.
  always @(*) begin
    if (initialized) begin
      a_req :
      assert (gold_req_valid == gate_req_valid && gold_req_op == gate_req_op &&
          gold_req_fetch == gate_req_fetch && gold_req_slot == gate_req_slot);
      a_fetch_free : assert (gold_fetch_free == gate_fetch_free);
      a_p4 :
      assert (gold_p4_valid == gate_p4_valid && gold_p4_slot == gate_p4_slot &&
          gold_p4_replay == gate_p4_replay && gold_p4_rid == gate_p4_rid &&
          gold_p4_handle == gate_p4_handle);
      a_p4_result :
      assert (!gold_p4_valid || (gold_p4_result == gate_p4_result && gold_p4_code == gate_p4_code));
      a_cache_busy : assert (gold_cache_busy == gate_cache_busy);
      a_dq : assert (gold_dq_valid == gate_dq_valid && gold_dq_epoch == gate_dq_epoch);
      a_dq_message :
      assert (!gold_dq_valid || (gold_dq_dest == gate_dq_dest &&
          gold_dq_vector == gate_dq_vector && gold_dq_kind == gate_dq_kind));
      a_pb :
      assert (gold_pb_valid == gate_pb_valid && gold_pb_epoch == gate_pb_epoch &&
          gold_pb_rid == gate_pb_rid && gold_pb_handle == gate_pb_handle);
      a_pb_posting :
      assert (!gold_pb_valid || (gold_pb_word == gate_pb_word &&
          gold_pb_bit == gate_pb_bit && gold_pb_urgent == gate_pb_urgent));
      a_pf :
      assert (gold_pf_valid == gate_pf_valid && gold_pf_rid == gate_pf_rid &&
          gold_pf_handle == gate_pf_handle && gold_pf_info == gate_pf_info);
      a_pf_code : assert (!gold_pf_valid || gold_pf_code == gate_pf_code);
      a_fetch_ar :
      assert (gold_fetch_ar_valid == gate_fetch_ar_valid &&
          gold_fetch_ar_engine == gate_fetch_ar_engine && gold_fetch_ar_addr == gate_fetch_ar_addr);
    end
  end

endmodule
