`include "sk_irm_defs.vh"

module sk_irm_msi_formal (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           s_msi_valid,
    input logic [         `IRM_RID_W-1:0] s_msi_rid,
    input logic [    `IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input logic [    `IRM_MSI_DATA_W-1:0] s_msi_data,
    input logic                           req_valid,
    input logic [          `IRM_OP_W-1:0] req_op,
    input logic [       `IRM_FETCH_W-1:0] req_fetch,
    input logic [        `IRM_SLOT_W-1:0] req_slot,
    input logic                           fetch_free,
    input logic                           p4_valid,
    input logic [         `IRM_RES_W-1:0] p4_result,
    input logic [        `IRM_SLOT_W-1:0] p4_slot,
    input logic                           p4_replay,
    input logic [        `IRM_CODE_W-1:0] p4_code,
    input logic [         `IRM_RID_W-1:0] p4_rid,
    input logic [      `IRM_HANDLE_W-1:0] p4_handle,
    input logic                           post_space,
    input logic                           cop_valid,
    input logic [          `IRM_OP_W-1:0] cop_op,
    input logic [      `IRM_HANDLE_W-1:0] cop_handle,
    input logic [                    4:0] cop_count,
    input logic                           rel_valid,
    input logic [         `IRM_RID_W-1:0] rel_rid,
    input logic [  `IRM_TABLE_SIZE_W-1:0] cfg_table_size,
    input logic                           cfg_compat_pass,
    input logic [   `IRM_THRESHOLD_W-1:0] cfg_threshold,
    input logic [      `IRM_WINDOW_W-1:0] cfg_window,
    input logic                           cfg_contain_write,
    input logic                           cfg_contain_drops_clear
);

  localparam SLOTS = `IRM_SLOTS;

  logic                       s_msi_ready;
  logic                       p1_valid;
  logic [      `IRM_OP_W-1:0] p1_op;
  logic [    `IRM_SLOT_W-1:0] p1_slot;
  logic [   `IRM_FETCH_W-1:0] p1_fetch;
  logic [     `IRM_RID_W-1:0] p1_rid;
  logic [  `IRM_HANDLE_W-1:0] p1_handle;
  logic [`IRM_MSI_ADDR_W-1:0] p1_addr;
  logic [`IRM_MSI_DATA_W-1:0] p1_data;
  logic [    `IRM_CODE_W-1:0] p1_code;
  logic [                4:0] p1_count;
  logic                       p1_kill;
  logic                       p1_epoch;
  logic                       req_ready;
  logic                       cop_ready;
  logic                       rel_ready;
  logic                       epoch;
  logic [                1:0] msi_busy;
  logic                       xf_valid;
  logic [     `IRM_RID_W-1:0] xf_rid;
  logic [  `IRM_HANDLE_W-1:0] xf_handle;
  logic                       ev_contain;
  logic                       st_contain_full_set;
  logic [               31:0] st_contain_status;
  logic [               31:0] st_contain_drops;

  sk_irm_msi dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_msi_valid            (s_msi_valid),
      .s_msi_ready            (s_msi_ready),
      .s_msi_rid              (s_msi_rid),
      .s_msi_addr             (s_msi_addr),
      .s_msi_data             (s_msi_data),
      .p1_valid               (p1_valid),
      .p1_op                  (p1_op),
      .p1_slot                (p1_slot),
      .p1_fetch               (p1_fetch),
      .p1_rid                 (p1_rid),
      .p1_handle              (p1_handle),
      .p1_addr                (p1_addr),
      .p1_data                (p1_data),
      .p1_code                (p1_code),
      .p1_count               (p1_count),
      .p1_kill                (p1_kill),
      .p1_epoch               (p1_epoch),
      .req_valid              (req_valid),
      .req_ready              (req_ready),
      .req_op                 (req_op),
      .req_fetch              (req_fetch),
      .req_slot               (req_slot),
      .fetch_free             (fetch_free),
      .p4_valid               (p4_valid),
      .p4_result              (p4_result),
      .p4_slot                (p4_slot),
      .p4_replay              (p4_replay),
      .p4_code                (p4_code),
      .p4_rid                 (p4_rid),
      .p4_handle              (p4_handle),
      .post_space             (post_space),
      .cop_valid              (cop_valid),
      .cop_ready              (cop_ready),
      .cop_op                 (cop_op),
      .cop_handle             (cop_handle),
      .cop_count              (cop_count),
      .rel_valid              (rel_valid),
      .rel_ready              (rel_ready),
      .rel_rid                (rel_rid),
      .epoch                  (epoch),
      .msi_busy               (msi_busy),
      .xf_valid               (xf_valid),
      .xf_rid                 (xf_rid),
      .xf_handle              (xf_handle),
      .ev_contain             (ev_contain),
      .cfg_table_size         (cfg_table_size),
      .cfg_compat_pass        (cfg_compat_pass),
      .cfg_threshold          (cfg_threshold),
      .cfg_window             (cfg_window),
      .cfg_contain_write      (cfg_contain_write),
      .cfg_contain_drops_clear(cfg_contain_drops_clear),
      .st_contain_full_set    (st_contain_full_set),
      .st_contain_status      (st_contain_status),
      .st_contain_drops       (st_contain_drops)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // interrupt operations of cycle 1 that the cache carries on to cycle 4
  wire p1_interrupt = p1_valid && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS ||
      p1_op == `IRM_OP_FAULT || p1_op == `IRM_OP_REPLAY);
  wire p1_live = p1_interrupt && !p1_kill;

  logic [2:4] stage_valid;
  logic [`IRM_SLOT_W-1:0] stage_slot[2:4];
  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {p1_live, stage_valid[2:3]};
    end
    stage_slot[2] <= p1_slot;
    stage_slot[3] <= stage_slot[2];
    stage_slot[4] <= stage_slot[3];
  end

  // slots as the cache and the port see them
  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] parked;

  wire take = dut.msi_go;
  wire [`IRM_SLOT_W-1:0] take_slot = dut.take_slot;
  wire replay = req_valid && req_ready && req_op == `IRM_OP_REPLAY;
  wire relook = dut.relook_go;
  wire [`IRM_SLOT_W-1:0] relook_slot = dut.relook_slot;
  wire kill = p1_kill;
  wire p4_end = p4_valid && (p4_result == `IRM_RES_REMAP || p4_result == `IRM_RES_POST ||
      p4_result == `IRM_RES_FAULT);
  wire p4_miss = p4_valid && p4_result == `IRM_RES_MISS;
  wire p4_park = p4_valid && p4_result == `IRM_RES_PARK;

  always @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      waiting <= '0;
      parked  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if ((kill && p1_slot == s) || (p4_end && p4_slot == s)) owned[s] <= 1'b0;
        else if (take && take_slot == s) owned[s] <= 1'b1;
        if (p4_miss && p4_slot == s) waiting[s] <= 1'b1;
        else if (replay && req_slot == s) waiting[s] <= 1'b0;
        if (p4_park && p4_slot == s) parked[s] <= 1'b1;
        else if (relook && relook_slot == s) parked[s] <= 1'b0;
      end
    end
  end

  // the cache: a result for every operation that left cycle 1 alive three
  // cycles before, and a replay only for a slot that waits on a fetch
  always @(*) begin
    if (initialized) begin
      assume (p4_valid == stage_valid[4]);
      assume (!p4_valid || p4_slot == stage_slot[4]);
      assume (!p4_valid || p4_end || p4_miss || p4_park);
      assume (!req_valid || req_op == `IRM_OP_FILL || req_op == `IRM_OP_REPLAY);
      assume (!(req_valid && req_op == `IRM_OP_REPLAY) || waiting[req_slot]);
      assume (!cop_valid || cop_op == `IRM_OP_INV || cop_op == `IRM_OP_FLIP);
    end
  end

  // where each slot is
  logic [2:0] places[SLOTS];
  always @(*) begin
    for (int s = 0; s < SLOTS; s++) begin
      places[s] = 3'(p1_interrupt && p1_slot == s) + 3'(stage_valid[2] && stage_slot[2] == s) +
          3'(stage_valid[3] && stage_slot[3] == s) + 3'(stage_valid[4] && stage_slot[4] == s) +
          3'(waiting[s]) + 3'(parked[s]);
    end
  end

  // the cycle before
  logic past_valid;
  logic epoch_last;
  logic flip_last;
  always @(posedge clk) begin
    past_valid <= initialized && rst_n;
    epoch_last <= epoch;
    flip_last  <= p1_valid && p1_op == `IRM_OP_FLIP;
  end

`ifndef SK_FORMAL_COVER
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // a slot is given only while no interrupt owns it, and freed once
      a_take_unowned : assert (!take || !owned[take_slot]);
      a_kill_owned : assert (!kill || owned[p1_slot]);
      a_end_owned : assert (!p4_end || owned[p4_slot]);
      a_relook_parked : assert (!relook || parked[relook_slot]);
      // ready is the register, so it cannot follow s_msi_valid of its cycle
      a_ready_registered : assert (s_msi_ready == dut.ready_reg);
      a_one_entry : assert (3'(take) + 3'(cop_ready) + 3'(req_ready) + 3'(relook) <= 3'd1);
      // slot states of the unit match the model
      a_free : assert (dut.u_slots.free_reg == ~owned);
      a_wait : assert (dut.u_slots.wait_reg == waiting);
      a_park : assert (dut.u_slots.parked_reg == parked);
      a_take_free : assert (!s_msi_ready || !owned[dut.u_slots.take_slot_reg]);
    end
    if (initialized && rst_n && past_valid) begin
      // the epoch changes exactly on a FLIP in cycle 1
      a_epoch_flip : assert ((epoch != epoch_last) == flip_last);
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    always @(posedge clk) begin
      if (initialized && rst_n) begin
        // every owned slot is in exactly one place, so none is lost
        a_placed : assert (places[s] == 3'(owned[s]));
      end
    end
  end
`endif

`ifdef SK_FORMAL_COVER
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_all_owned : cover (owned == '1);
      c_replay_end : cover (p4_end && p4_replay);
      c_relook : cover (relook && take_slot != relook_slot);
      c_kill : cover (kill && p1_op == `IRM_OP_REPLAY);
      c_flip : cover (p1_valid && p1_op == `IRM_OP_FLIP);
    end
  end
`endif

endmodule
