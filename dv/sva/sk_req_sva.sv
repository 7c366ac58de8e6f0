`include "sk_defs.vh"

module sk_req_sva (
    input wire clk,
    input wire rst_n,

    input wire                  s_req_valid,
    input wire                  s_req_ready,
    input wire [ `SK_RID_W-1:0] s_req_rid,
    input wire [  `SK_VA_W-1:0] s_req_addr,
    input wire                  m_rsp_valid,
    input wire                  m_rsp_ready,
    input wire [ `SK_TAG_W-1:0] m_rsp_tag,
    input wire                  m_rsp_status,
    input wire [  `SK_PA_W-1:0] m_rsp_addr,
    input wire [`SK_SIZE_W-1:0] m_rsp_size,
    input wire                  m_rsp_read_ok,
    input wire                  m_rsp_write_ok,
    input wire                  s_rel_ready,

    input wire [  `SK_OP_W-1:0] p1_op,
    input wire [`SK_SLOT_W-1:0] p1_slot,
    input wire [ `SK_RID_W-1:0] p1_rid,
    input wire [  `SK_VA_W-1:0] p1_addr,
    input wire                  p1_cbuf_valid,
    input wire                  p1_new,
    input wire                  avail_busy,
    input wire                  mnt_valid,

    input wire                      cm_valid,
    input wire [    `SK_SLOT_W-1:0] cm_slot,
    input wire                      cm_ack_valid,
    input wire [    `SK_SLOT_W-1:0] cm_ack_slot,
    input wire                      crel_valid,
    input wire                      wr_valid,
    input wire [    `SK_SLOT_W-1:0] wr_slot,
    input wire                      wr_rsv_valid,
    input wire                      wr_rsv_release,
    input wire                      wa_valid,
    input wire [    `SK_SLOT_W-1:0] wa_slot,
    input wire                      ww_any,
    input wire                      wf_valid,
    input wire                      fn_valid,
    input wire                      fn_ready,
    input wire                      fn_done,
    input wire                      ev_valid,
    input wire [`SK_EVT_TYPE_W-1:0] ev_type,

    input wire [ `SK_SLOTS-1:0] free_vec,
    input wire [ `SK_SLOTS-1:0] replay_sel,
    input wire [ `SK_SLOTS-1:0] replay_grant,
    input wire                  push_valid,
    input wire [`SK_SLOT_W-1:0] push_slot,
    input wire                  pop_valid,
    input wire [`SK_SLOT_W-1:0] pop_slot,
    input wire [ `SK_SLOTS-1:0] pred_wait_vec,
    input wire                  r3_valid,
    input wire [`SK_SLOT_W-1:0] r3_slot,
    input wire                  r5_valid,
    input wire [`SK_SLOT_W-1:0] r5_slot
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // nothing is offered or accepted in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !fn_ready && !fn_done && !ev_valid && !cm_valid &&
                   !wr_valid && !wr_rsv_release && p1_op == `SK_OP_NONE);
  // buffer releases follow their registers, which are clear from the second
  // cycle of reset
  a_reset_crel_clear :
  assert property (@(posedge clk) disable iff (1'b0) !rst_n ##1 !rst_n |-> !crel_valid);
  // the top level gates the port handshakes with rst_n, here they follow
  // their registers, which are clear from the second cycle of reset
  a_reset_ports_clear :
  assert property (@(posedge clk) disable iff (1'b0)
      !rst_n ##1 !rst_n |-> !s_req_ready && !m_rsp_valid && !s_rel_ready);

  // response port holds its offer. The unit's port is not gated with rst_n,
  // so the sampled rst_n keeps an attempt from starting at the edge of a
  // one-cycle reset.
  a_rsp_hold :
  assert property (rst_n && m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(
      m_rsp_tag
  ) && $stable(
      m_rsp_status
  ) && $stable(
      m_rsp_addr
  ) && $stable(
      m_rsp_size
  ) && $stable(
      m_rsp_read_ok
  ) && $stable(
      m_rsp_write_ok
  ));

  // the first cycle out of reset starts from an empty entry stage
  a_reset_first :
  assert property (@(posedge clk) disable iff (1'b0) $past(!rst_n) && rst_n |->
                   !s_req_ready && p1_op == `SK_OP_NONE && !p1_new && !p1_cbuf_valid && !avail_busy);

  // only a request from the port is new, only a replay brings a buffer
  a_new_lookup :
  assert property (p1_new |-> p1_op == `SK_OP_LOOKUP);
  a_cbuf_replay :
  assert property (p1_cbuf_valid |-> p1_op == `SK_OP_LOOKUP && !p1_new);

  // ready promises a slot and the next entry cycle
  a_ready_slot :
  assert property (s_req_ready |-> |free_vec);
  a_entry :
  assert property (s_req_valid && s_req_ready |=> p1_op == `SK_OP_LOOKUP && !p1_cbuf_valid &&
                   p1_rid == $past(
      s_req_rid
  ) && p1_addr == $past(
      s_req_addr
  ));

  // maintenance is never granted twice for one request
  a_mnt_spacing :
  assert property ((p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN) |=>
                   !(p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN));
  a_mnt_grant :
  assert property ((p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN) |-> $past(mnt_valid));

  // one miss channel a cycle, acknowledged a cycle later
  a_miss_one :
  assert property (!(cm_valid && wr_valid));
  a_rsv_walk :
  assert property (wr_rsv_valid |-> wr_valid);
  a_cm_ack :
  assert property (cm_ack_valid |-> $past(cm_valid) && cm_ack_slot == $past(cm_slot));
  a_wa :
  assert property (wa_valid |-> $past(wr_valid) && wa_slot == $past(wr_slot));
  a_wf :
  assert property (wf_valid |-> ww_any);

  // selects are one-hot and results enter the queue in stream order
  a_replay_onehot :
  assert property ($onehot0(replay_sel));
  a_grant_onehot :
  assert property ($onehot0(replay_grant));
  a_push_order :
  assert property (push_valid |-> !pred_wait_vec[push_slot]);
  a_push_pop :
  assert property (push_valid && pop_valid |-> push_slot != pop_slot);
  a_results :
  assert property (r3_valid && r5_valid |-> r3_slot != r5_slot);

  // fences complete one at a time
  a_fence_idle :
  assert property (fn_done |-> !fn_ready);

  // events name a known type
  a_event_type :
  assert property (ev_valid |-> ev_type == `SK_EVT_INVALID_DEVICE_ENTRY ||
                   ev_type == `SK_EVT_IO_PAGE_FAULT || ev_type == `SK_EVT_DEV_TABLE_HW_ERROR ||
                   ev_type == `SK_EVT_PAGE_TABLE_HW_ERROR ||
                   ev_type == `SK_EVT_INVALID_DEVICE_REQUEST);

  c_park :
  cover property (push_valid && !r3_valid && !r5_valid);
  c_backpressure :
  cover property (m_rsp_valid && !m_rsp_ready);
  c_fence :
  cover property (fn_valid && fn_ready);

endmodule

bind sk_req sk_req_sva u_sva (.*);

module sk_req_walker_sva (
    input logic clk,
    input logic rst_n,

    input logic [`SK_SLOTS*`SK_RID_W-1:0] slot_rid,
    input logic [          `SK_SLOTS-1:0] wait_vec,
    input logic [`SK_SLOTS*`SK_SLOTS-1:0] older,
    input logic [          `SK_SLOTS-1:0] capped_reg,
    input logic                           pend_valid_reg,

    input logic [ `SK_WALKERS-1:0] walker_held,
    input logic                    wf_valid,
    input logic [`SK_WALKER_W-1:0] wf_walker,
    input logic [   `SK_SLOTS-1:0] wf_grant,
    input logic                    start_valid,
    input logic [`SK_WALKER_W-1:0] start_walker,
    input logic [   `SK_RID_W-1:0] start_rid,
    input logic [   `SK_RID_W-1:0] new_rid,
    input logic                    new_start_ok,
    input logic                    new_start_ok_extra,
    input logic                    ww_any
);

  localparam N = `SK_SLOTS;
  localparam W = `SK_WALKERS;
  localparam LIMIT = 4;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reference owners, from the reservations and starts as given
  logic [`SK_RID_W-1:0] owner[W];
  logic [W-1:0] held_before;
  logic [N-1:0] wait_before;
  logic owner_late;

  // the cycle after a reservation or a start for a new miss, whose owner is
  // not counted yet
  always @(posedge clk) begin
    held_before <= walker_held;
    wait_before <= wait_vec;
    owner_late <= wf_valid || (start_valid && !walker_held[start_walker]);
    if (!rst_n) begin
      for (int w = 0; w < W; w++) owner[w] <= '0;
    end else begin
      for (int s = 0; s < N; s++) begin
        if (wf_valid && wf_grant[s]) owner[wf_walker] <= slot_rid[s*`SK_RID_W+:`SK_RID_W];
      end
      if (start_valid) owner[start_walker] <= start_rid;
    end
  end

  // a walker counts from the cycle after its reservation or start through
  // its first free cycle
  function automatic int held_by(logic [`SK_RID_W-1:0] rid);
    int count;
    count = 0;
    for (int w = 0; w < W; w++) if ((walker_held[w] || held_before[w]) && owner[w] == rid) count++;
    return count;
  endfunction

  // eligibility by the walker counts and the waiting slots' rids
  logic [`SK_RID_W-1:0] first_rid;
  logic first_found;
  logic two_rids;
  logic [N-1:0] ref_capped;
  logic [N-1:0] eligible;
  logic [N-1:0] older_eligible;
  logic granted_eligible;
  logic over_limit;
  logic new_capped;
  logic new_near;

  always_comb begin
    first_rid = '0;
    first_found = 1'b0;
    two_rids = 1'b0;
    for (int s = 0; s < N; s++) begin
      if (wait_vec[s]) begin
        if (!first_found) begin
          first_rid = slot_rid[s*`SK_RID_W+:`SK_RID_W];
          first_found = 1'b1;
        end else if (slot_rid[s*`SK_RID_W+:`SK_RID_W] != first_rid) begin
          two_rids = 1'b1;
        end
      end
    end
    for (int s = 0; s < N; s++) begin
      logic other_waits;
      other_waits = two_rids || (first_found && slot_rid[s*`SK_RID_W+:`SK_RID_W] != first_rid);
      ref_capped[s] = held_by(slot_rid[s*`SK_RID_W+:`SK_RID_W]) >= LIMIT;
      eligible[s] = wait_vec[s] && (!ref_capped[s] || !other_waits);
    end
    older_eligible = '0;
    granted_eligible = 1'b0;
    for (int g = 0; g < N; g++) begin
      if (wf_grant[g]) begin
        granted_eligible = eligible[g];
        for (int s = 0; s < N; s++) older_eligible[s] = eligible[s] && older[s*N+g];
      end
    end
    // a walker newly held by a requester past its limit while another waited
    over_limit = 1'b0;
    for (int w = 0; w < W; w++) begin
      if (walker_held[w] && !held_before[w] && held_by(owner[w]) > LIMIT) begin
        for (int s = 0; s < N; s++) begin
          if (wait_before[s] && slot_rid[s*`SK_RID_W+:`SK_RID_W] != owner[w]) over_limit = 1'b1;
        end
      end
    end
    new_capped = held_by(new_rid) >= LIMIT;
    new_near = held_by(new_rid) >= LIMIT - 1;
  end

  // a reservation goes to the oldest eligible waiting slot, and only then.
  // the cycle after a reservation neither reserves nor starts a walker
  a_rsv_offer :
  assert property (!owner_late |-> ww_any == (eligible != '0));
  a_rsv_spaced :
  assert property (owner_late |-> !wf_valid);
  a_start_spaced :
  assert property (pend_valid_reg |-> !new_start_ok && !new_start_ok_extra);
  a_rsv_onehot :
  assert property (wf_valid |-> $onehot(wf_grant));
  a_rsv_eligible :
  assert property (wf_valid |-> granted_eligible);
  a_rsv_oldest :
  assert property (wf_valid |-> older_eligible == '0);
  a_capped_exact :
  assert property (!owner_late |-> (wait_vec & (capped_reg ^ ref_capped)) == '0);

  // a new miss may start only when no eligible slot waits and its requester
  // is under the limit or nothing waits
  a_start_ok :
  assert property (new_start_ok |-> eligible == '0 && (!new_capped || wait_vec == '0));
  a_start_ok_extra :
  assert property (new_start_ok_extra |-> eligible == '0 && (!new_near || wait_vec == '0));

  // a reservation and a start never name their owners in the same cycle
  a_owner_once :
  assert property (wf_valid |=> !(start_valid && !walker_held[start_walker]));

  // and never name the same walker
  a_start_rsv_apart :
  assert property (!(wf_valid && start_valid && wf_walker == start_walker));

  // no requester is given a walker past its fourth while another one waits
  a_walker_limit :
  assert property (!over_limit);

endmodule

bind sk_req_walker sk_req_walker_sva u_walker_sva (.*);
