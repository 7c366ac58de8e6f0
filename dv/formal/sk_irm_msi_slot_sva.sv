`include "sk_irm_defs.vh"

module sk_irm_msi_slot_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_msi_valid,
    input logic                   s_msi_ready,
    input logic                   p1_valid,
    input logic [  `IRM_OP_W-1:0] p1_op,
    input logic [`IRM_SLOT_W-1:0] p1_slot,
    input logic                   p1_kill,
    input logic                   req_valid,
    input logic                   req_ready,
    input logic [  `IRM_OP_W-1:0] req_op,
    input logic [`IRM_SLOT_W-1:0] req_slot,
    input logic                   p4_valid,
    input logic [ `IRM_RES_W-1:0] p4_result,
    input logic [`IRM_SLOT_W-1:0] p4_slot,
    input logic                   cop_valid,
    input logic                   cop_ready,
    input logic [  `IRM_OP_W-1:0] cop_op,
    input logic                   epoch,
    input logic                   ready_reg,
    input logic                   msi_go,
    input logic                   relook_go,
    input logic [`IRM_SLOT_W-1:0] relook_slot,
    input logic [`IRM_SLOT_W-1:0] take_slot,
    input logic [ `IRM_SLOTS-1:0] free_reg,
    input logic [ `IRM_SLOTS-1:0] wait_reg,
    input logic [ `IRM_SLOTS-1:0] parked_reg
);

  localparam SLOTS = `IRM_SLOTS;

  // interrupt operations carried from cycle 1 to the result in cycle 4
  wire p1_interrupt = p1_valid && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS ||
      p1_op == `IRM_OP_FAULT || p1_op == `IRM_OP_REPLAY);
  wire p1_live = p1_interrupt && !p1_kill;

  logic [2:4] stage_valid;
  logic [`IRM_SLOT_W-1:0] stage_slot[2:4];
  always @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {p1_live, stage_valid[2:3]};
    stage_slot[2] <= p1_slot;
    stage_slot[3] <= stage_slot[2];
    stage_slot[4] <= stage_slot[3];
  end

  // slot owners, and the slots that wait on a fetch or for an engine
  wire replay = req_valid && req_ready && req_op == `IRM_OP_REPLAY;
  wire p4_end = p4_valid && (p4_result == `IRM_RES_REMAP || p4_result == `IRM_RES_POST ||
      p4_result == `IRM_RES_FAULT);
  wire p4_miss = p4_valid && p4_result == `IRM_RES_MISS;
  wire p4_park = p4_valid && p4_result == `IRM_RES_PARK;

  logic [SLOTS-1:0] owned;
  logic [SLOTS-1:0] waiting;
  logic [SLOTS-1:0] parked;
  always @(posedge clk) begin
    if (!rst_n) begin
      owned   <= '0;
      waiting <= '0;
      parked  <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if ((p1_kill && p1_slot == s) || (p4_end && p4_slot == s)) owned[s] <= 1'b0;
        else if (msi_go && take_slot == s) owned[s] <= 1'b1;
        if (p4_miss && p4_slot == s) waiting[s] <= 1'b1;
        else if (replay && req_slot == s) waiting[s] <= 1'b0;
        if (p4_park && p4_slot == s) parked[s] <= 1'b1;
        else if (relook_go && relook_slot == s) parked[s] <= 1'b0;
      end
    end
  end

  // what the cache and the command unit may do
  m_result_due :
  assume property (@(posedge clk) disable iff (!rst_n) p4_valid == stage_valid[4]);
  m_result_slot :
  assume property (@(posedge clk) disable iff (!rst_n) p4_valid |-> p4_slot == stage_slot[4]);
  m_result_kind :
  assume property (@(posedge clk) disable iff (!rst_n) p4_valid |-> p4_end || p4_miss || p4_park);
  m_req_op :
  assume property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_op == `IRM_OP_FILL || req_op == `IRM_OP_REPLAY);
  m_replay_waits :
  assume property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == `IRM_OP_REPLAY |-> waiting[req_slot]);
  m_cop_op :
  assume property (@(posedge clk) disable iff (!rst_n)
      cop_valid |-> cop_op == `IRM_OP_INV || cop_op == `IRM_OP_FLIP);

  // exclusive ownership
  a_take_unowned :
  assert property (@(posedge clk) disable iff (!rst_n) msi_go |-> !owned[take_slot]);
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) s_msi_ready |-> !owned[take_slot]);
  a_kill_owned :
  assert property (@(posedge clk) disable iff (!rst_n) p1_kill |-> owned[p1_slot]);
  a_end_owned :
  assert property (@(posedge clk) disable iff (!rst_n) p4_end |-> owned[p4_slot]);
  a_relook_parked :
  assert property (@(posedge clk) disable iff (!rst_n) relook_go |-> parked[relook_slot]);
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0({msi_go, cop_ready, req_ready, relook_go}));
  a_free :
  assert property (@(posedge clk) disable iff (!rst_n) free_reg == ~owned);
  a_wait :
  assert property (@(posedge clk) disable iff (!rst_n) wait_reg == waiting);
  a_park :
  assert property (@(posedge clk) disable iff (!rst_n) parked_reg == parked);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    wire [2:0] places = 3'(p1_interrupt && p1_slot == s) +
        3'(stage_valid[2] && stage_slot[2] == s) + 3'(stage_valid[3] && stage_slot[3] == s) +
        3'(stage_valid[4] && stage_slot[4] == s) + 3'(waiting[s]) + 3'(parked[s]);
    a_placed :
    assert property (@(posedge clk) disable iff (!rst_n) places == 3'(owned[s]));
  end

  // ready is a register, and the epoch moves only with a FLIP in cycle 1
  a_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) s_msi_ready == ready_reg);
  a_epoch_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      1'b1 |=> (epoch != $past(epoch)) == $past(p1_valid && p1_op == `IRM_OP_FLIP));

  c_all_owned :
  cover property (@(posedge clk) disable iff (!rst_n) owned == '1);
  c_kill_replay :
  cover property (@(posedge clk) disable iff (!rst_n) p1_kill && p1_op == `IRM_OP_REPLAY);
  c_relook :
  cover property (@(posedge clk) disable iff (!rst_n) relook_go);

endmodule

bind sk_irm_msi sk_irm_msi_slot_sva u_slot_sva (
    .*,
    .free_reg  (u_slots.free_reg),
    .wait_reg  (u_slots.wait_reg),
    .parked_reg(u_slots.parked_reg)
);
