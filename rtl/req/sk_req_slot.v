`include "sk_defs.vh"

module sk_req_slot #(
    parameter [`SK_SLOT_W-1:0] INDEX = 0,
    parameter EPOCH_W = 2
) (
    input wire clk,
    input wire rst_n,

    input wire                   alloc_valid,
    input wire [ `SK_SLOT_W-1:0] alloc_slot,
    input wire [  `SK_TAG_W-1:0] alloc_tag,
    input wire [  `SK_RID_W-1:0] alloc_rid,
    input wire                   alloc_pasid_valid,
    input wire [`SK_PASID_W-1:0] alloc_pasid,
    input wire [   `SK_VA_W-1:0] alloc_addr,
    input wire [  `SK_LEN_W-1:0] alloc_len,
    input wire                   alloc_write,
    input wire [ `SK_KIND_W-1:0] alloc_kind,
    input wire [    EPOCH_W-1:0] alloc_epoch,

    input  wire                  link_valid,
    input  wire [`SK_SLOT_W-1:0] link_slot,
    input  wire [ `SK_RID_W-1:0] link_rid,
    input  wire                  link_posted,
    input  wire [`SK_SLOT_W-1:0] link_pred,
    input  wire                  link_wait,
    output wire                  link_found,

    input wire replay_grant,

    input wire                      r3_valid,
    input wire                      r3_write,
    input wire [    `SK_SLOT_W-1:0] r3_slot,
    input wire                      r3_abort,
    input wire [     `SK_PPN_W-1:0] r3_ppn,
    input wire [    `SK_SIZE_W-1:0] r3_size,
    input wire                      r3_read_ok,
    input wire                      r3_write_ok,
    input wire                      r3_ev_valid,
    input wire [`SK_EVT_TYPE_W-1:0] r3_ev_type,
    input wire [  `SK_REASON_W-1:0] r3_ev_reason,

    input wire                      r5_valid,
    input wire                      r5_write,
    input wire [    `SK_SLOT_W-1:0] r5_slot,
    input wire                      r5_abort,
    input wire [     `SK_PPN_W-1:0] r5_ppn,
    input wire [    `SK_SIZE_W-1:0] r5_size,
    input wire                      r5_read_ok,
    input wire                      r5_write_ok,
    input wire                      r5_ev_valid,
    input wire [`SK_EVT_TYPE_W-1:0] r5_ev_type,
    input wire [  `SK_REASON_W-1:0] r5_ev_reason,

    input wire                  dev_valid,
    input wire [`SK_SLOT_W-1:0] dev_slot,
    input wire                  dev_r,
    input wire                  dev_w,

    input wire                  cm_ack_valid,
    input wire [`SK_SLOT_W-1:0] cm_ack_slot,
    input wire                  cm_ack_accept,
    input wire [`SK_CBUF_W-1:0] cm_ack_buf,
    input wire                  cm_ack_done,
    input wire                  cd_valid,
    input wire [`SK_CBUF_W-1:0] cd_buf,

    input wire                    wa_valid,
    input wire [  `SK_SLOT_W-1:0] wa_slot,
    input wire [  `SK_WACK_W-1:0] wa_kind,
    input wire [`SK_WALKER_W-1:0] wa_walker,
    input wire [    `SK_ST_W-1:0] wa_status,
    input wire [`SK_REASON_W-1:0] wa_reason,
    input wire [   `SK_PPN_W-1:0] wa_ppn,
    input wire [  `SK_SIZE_W-1:0] wa_size,
    input wire                    wa_r,
    input wire                    wa_w,

    input wire                    dl_valid,
    input wire [`SK_WALKER_W-1:0] dl_walker,
    input wire [    `SK_ST_W-1:0] dl_status,
    input wire [`SK_REASON_W-1:0] dl_reason,
    input wire [   `SK_PPN_W-1:0] dl_ppn,
    input wire [  `SK_SIZE_W-1:0] dl_size,
    input wire                    dl_r,
    input wire                    dl_w,
    input wire                    dl_rewait_others,
    input wire [   `SK_RID_W-1:0] dl_rid,

    input wire                    wf_grant,
    input wire [`SK_WALKER_W-1:0] wf_walker,

    input wire                  push_valid,
    input wire [`SK_SLOT_W-1:0] push_slot,
    input wire                  pop_valid,
    input wire [`SK_SLOT_W-1:0] pop_slot,
    input wire                  ev_grant,

    output wire st_free,
    output wire st_replay,
    output wire st_replay_buf,
    output wire st_replay_rsv,
    output wire st_cbuf_avail,
    output wire st_walker_wait,
    output wire st_parked_ready,
    output wire st_queued,
    output wire st_buf_user,
    output wire pred_wait,

    output wire [  `SK_CBUF_W-1:0] buf_index,
    output wire [`SK_WALKER_W-1:0] walker,

    output wire [  `SK_TAG_W-1:0] tag,
    output wire [  `SK_RID_W-1:0] rid,
    output wire                   pasid_valid,
    output wire [`SK_PASID_W-1:0] pasid,
    output wire [   `SK_VA_W-1:0] addr,
    output wire [  `SK_LEN_W-1:0] len,
    output wire                   write,
    output wire [ `SK_KIND_W-1:0] kind,
    output wire [    EPOCH_W-1:0] epoch,

    output wire                  res_abort,
    output wire [ `SK_PPN_W-1:0] res_ppn,
    output wire [`SK_SIZE_W-1:0] res_size,
    output wire                  res_read_ok,
    output wire                  res_write_ok,

    output wire                      ev_pend,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [  `SK_REASON_W-1:0] ev_reason
);

  // slot states
  localparam STATE_W = 4;
  localparam [STATE_W-1:0] S_FREE = 4'd0;
  localparam [STATE_W-1:0] S_PIPE = 4'd1;
  localparam [STATE_W-1:0] S_CBUF_WAIT = 4'd2;
  localparam [STATE_W-1:0] S_CBUF_AVAIL = 4'd3;
  localparam [STATE_W-1:0] S_REPLAY_BUF = 4'd4;
  localparam [STATE_W-1:0] S_REPLAY_PLAIN = 4'd5;
  localparam [STATE_W-1:0] S_REPLAY_RSV = 4'd6;
  localparam [STATE_W-1:0] S_WALKER_WAIT = 4'd7;
  localparam [STATE_W-1:0] S_WALK = 4'd8;
  localparam [STATE_W-1:0] S_PARKED = 4'd9;
  localparam [STATE_W-1:0] S_QUEUED = 4'd10;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg [`SK_CBUF_W-1:0] buf_reg;
  reg [`SK_CBUF_W-1:0] buf_next;
  reg [`SK_WALKER_W-1:0] walker_reg;
  reg [`SK_WALKER_W-1:0] walker_next;
  reg [`SK_SLOT_W-1:0] pred_reg;
  reg pred_wait_reg;
  reg tail_reg;
  reg ev_pend_reg;
  reg [`SK_EVT_TYPE_W-1:0] ev_type_reg;
  reg [`SK_REASON_W-1:0] ev_reason_reg;

  reg [`SK_TAG_W-1:0] tag_reg;
  reg [`SK_RID_W-1:0] rid_reg;
  reg pasid_valid_reg;
  reg [`SK_PASID_W-1:0] pasid_reg;
  reg [`SK_VA_W-1:0] addr_reg;
  reg [`SK_LEN_W-1:0] len_reg;
  reg write_reg;
  reg [`SK_KIND_W-1:0] kind_reg;
  reg [EPOCH_W-1:0] epoch_reg;
  reg dev_r_reg;
  reg dev_w_reg;

  reg res_abort_reg;
  reg [`SK_PPN_W-1:0] res_ppn_reg;
  reg [`SK_SIZE_W-1:0] res_size_reg;
  reg res_read_ok_reg;
  reg res_write_ok_reg;

  // events addressed to this slot
  wire me_alloc = alloc_valid && alloc_slot == INDEX;
  wire me_link = link_valid && link_slot == INDEX;
  wire me_r3 = r3_valid && r3_slot == INDEX;
  wire me_r5 = r5_valid && r5_slot == INDEX;

  // result fields are written whenever the slot passes the stage, because a
  // slot in the pipeline holds no result yet, and only the state waits for
  // the late hit signals
  wire me_r3_data = r3_write && r3_slot == INDEX;
  wire me_r5_data = r5_write && r5_slot == INDEX;
  wire me_dev = dev_valid && dev_slot == INDEX;
  wire me_cm = cm_ack_valid && cm_ack_slot == INDEX;
  wire me_wa = wa_valid && wa_slot == INDEX;
  wire me_push = push_valid && push_slot == INDEX;
  wire me_pop = pop_valid && pop_slot == INDEX;

  wire wa_walking = me_wa && (wa_kind == `SK_WACK_START || wa_kind == `SK_WACK_JOIN);
  wire wa_answer = me_wa && (wa_kind == `SK_WACK_RESULT || wa_kind == `SK_WACK_CONTAINED);
  wire wa_wait = me_wa && wa_kind == `SK_WACK_WAIT;
  wire wa_contained = wa_kind == `SK_WACK_CONTAINED;

  // a start or join acknowledged in the cycle of the delivery counts as waiting
  wire on_walker = (state_reg == S_WALK && walker_reg == dl_walker) ||
      (wa_walking && wa_walker == dl_walker);
  wire me_dl = dl_valid && on_walker;
  wire dl_other = dl_rewait_others && rid_reg != dl_rid;
  wire answer = wa_answer || (me_dl && !dl_other);

  // walker answer with this slot's own access check
  wire [`SK_ST_W-1:0] walk_status = wa_answer ? (wa_contained ? `SK_ST_PAGE_FAULT : wa_status) : dl_status;
  wire [`SK_REASON_W-1:0] walk_reason = wa_answer ? (wa_contained ? `SK_PF_CONTAINED : wa_reason) : dl_reason;
  wire [`SK_PPN_W-1:0] walk_ppn = wa_answer ? wa_ppn : dl_ppn;
  wire [`SK_SIZE_W-1:0] walk_size = wa_answer ? wa_size : dl_size;
  wire walk_r = wa_answer ? wa_r : dl_r;
  wire walk_w = wa_answer ? wa_w : dl_w;
  wire walk_rewait;
  wire walk_abort;
  wire walk_read_ok;
  wire walk_write_ok;
  wire walk_ev_valid;
  wire [`SK_EVT_TYPE_W-1:0] walk_ev_type;
  wire [`SK_REASON_W-1:0] walk_ev_reason;

  sk_req_result u_walk_result (
      .status   (walk_status),
      .reason   (walk_reason),
      .r        (walk_r),
      .w        (walk_w),
      .ats      (kind_reg == `SK_KIND_ATS),
      .write    (write_reg),
      .dev_r    (dev_r_reg),
      .dev_w    (dev_w_reg),
      .rewait   (walk_rewait),
      .abort    (walk_abort),
      .read_ok  (walk_read_ok),
      .write_ok (walk_write_ok),
      .ev_valid (walk_ev_valid),
      .ev_type  (walk_ev_type),
      .ev_reason(walk_ev_reason)
  );

  wire walk_done = answer && !walk_rewait;
  wire rewait = (answer && walk_rewait) || (me_dl && dl_other) || wa_wait;
  wire cd_hit_ack = cd_valid && cd_buf == cm_ack_buf;
  wire cd_hit_wait = cd_valid && cd_buf == buf_reg;

  // state
  always @(*) begin
    state_next  = state_reg;
    buf_next    = buf_reg;
    walker_next = walker_reg;
    if (me_pop) begin
      state_next = S_FREE;
    end else if (me_push) begin
      state_next = S_QUEUED;
    end else if (me_r3 || me_r5 || walk_done) begin
      state_next = S_PARKED;
    end else if (rewait) begin
      state_next = S_WALKER_WAIT;
    end else if (wa_walking) begin
      state_next  = S_WALK;
      walker_next = wa_walker;
    end else if (me_cm) begin
      buf_next = cm_ack_buf;
      if (!cm_ack_accept) begin
        state_next = S_CBUF_AVAIL;
      end else if (cm_ack_done || cd_hit_ack) begin
        state_next = S_REPLAY_BUF;
      end else begin
        state_next = S_CBUF_WAIT;
      end
    end else if (state_reg == S_CBUF_WAIT && cd_hit_wait) begin
      state_next = S_REPLAY_BUF;
    end else if (wf_grant) begin
      state_next  = S_REPLAY_RSV;
      walker_next = wf_walker;
    end else if (replay_grant || me_alloc) begin
      state_next = S_PIPE;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg     <= S_FREE;
      pred_wait_reg <= 1'b0;
      tail_reg      <= 1'b0;
      ev_pend_reg   <= 1'b0;
    end else begin
      state_reg <= state_next;

      if (me_link) begin
        pred_wait_reg <= link_wait;
      end else if (push_valid && push_slot == pred_reg) begin
        pred_wait_reg <= 1'b0;
      end

      if (me_link) begin
        tail_reg <= 1'b1;
      end else if (link_found || me_pop) begin
        tail_reg <= 1'b0;
      end

      if ((me_r3 && r3_ev_valid) || (me_r5 && r5_ev_valid) || (walk_done && walk_ev_valid)) begin
        ev_pend_reg <= 1'b1;
      end else if (ev_grant) begin
        ev_pend_reg <= 1'b0;
      end
    end
  end

  // storage
  always @(posedge clk) begin
    buf_reg    <= buf_next;
    walker_reg <= walker_next;
    if (me_link) begin
      pred_reg <= link_pred;
    end
    if (me_alloc) begin
      tag_reg         <= alloc_tag;
      rid_reg         <= alloc_rid;
      pasid_valid_reg <= alloc_pasid_valid;
      pasid_reg       <= alloc_pasid;
      addr_reg        <= alloc_addr;
      len_reg         <= alloc_len;
      write_reg       <= alloc_write;
      kind_reg        <= alloc_kind;
      epoch_reg       <= alloc_epoch;
    end
    if (me_dev) begin
      dev_r_reg <= dev_r;
      dev_w_reg <= dev_w;
    end
    if (me_r3_data) begin
      res_abort_reg    <= r3_abort;
      res_ppn_reg      <= r3_ppn;
      res_size_reg     <= r3_size;
      res_read_ok_reg  <= r3_read_ok;
      res_write_ok_reg <= r3_write_ok;
      ev_type_reg      <= r3_ev_type;
      ev_reason_reg    <= r3_ev_reason;
    end else if (me_r5_data) begin
      res_abort_reg    <= r5_abort;
      res_ppn_reg      <= r5_ppn;
      res_size_reg     <= r5_size;
      res_read_ok_reg  <= r5_read_ok;
      res_write_ok_reg <= r5_write_ok;
      ev_type_reg      <= r5_ev_type;
      ev_reason_reg    <= r5_ev_reason;
    end else if (walk_done) begin
      res_abort_reg    <= walk_abort;
      res_ppn_reg      <= walk_ppn;
      res_size_reg     <= walk_size;
      res_read_ok_reg  <= walk_read_ok;
      res_write_ok_reg <= walk_write_ok;
      ev_type_reg      <= walk_ev_type;
      ev_reason_reg    <= walk_ev_reason;
    end
  end

  // stream tail match for the request in cycle 1
  assign link_found = link_valid && !me_link && state_reg != S_FREE && tail_reg && rid_reg == link_rid &&
      (write_reg && kind_reg != `SK_KIND_ATS) == link_posted;

  assign st_free = state_reg == S_FREE && !ev_pend_reg;
  assign st_replay = state_reg == S_REPLAY_BUF || state_reg == S_REPLAY_PLAIN ||
      state_reg == S_REPLAY_RSV;
  assign st_replay_buf = state_reg == S_REPLAY_BUF;
  assign st_replay_rsv = state_reg == S_REPLAY_RSV;
  assign st_cbuf_avail = state_reg == S_CBUF_AVAIL;
  assign st_walker_wait = state_reg == S_WALKER_WAIT;
  assign st_parked_ready = state_reg == S_PARKED && !pred_wait_reg;
  assign st_queued = state_reg == S_QUEUED;
  assign st_buf_user = state_reg == S_CBUF_WAIT || state_reg == S_REPLAY_BUF;
  assign pred_wait = pred_wait_reg;

  assign buf_index = buf_reg;
  assign walker = walker_reg;
  assign tag = tag_reg;
  assign rid = rid_reg;
  assign pasid_valid = pasid_valid_reg;
  assign pasid = pasid_reg;
  assign addr = addr_reg;
  assign len = len_reg;
  assign write = write_reg;
  assign kind = kind_reg;
  assign epoch = epoch_reg;

  assign res_abort = res_abort_reg;
  assign res_ppn = res_ppn_reg;
  assign res_size = res_size_reg;
  assign res_read_ok = res_read_ok_reg;
  assign res_write_ok = res_write_ok_reg;

  assign ev_pend = ev_pend_reg;
  assign ev_type = ev_type_reg;
  assign ev_reason = ev_reason_reg;

endmodule
