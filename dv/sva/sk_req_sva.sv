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
  assert property (@(posedge clk) !rst_n |-> !s_req_ready && !m_rsp_valid && !s_rel_ready &&
                   !fn_ready && !fn_done && !ev_valid && !cm_valid && !wr_valid && !wr_rsv_release &&
                   !crel_valid && p1_op == `SK_OP_NONE);

  // response port holds its offer
  a_rsp_hold :
  assert property (m_rsp_valid && !m_rsp_ready |=> m_rsp_valid && $stable(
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
  assert property (wf_valid |-> $past(ww_any) || ww_any);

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
