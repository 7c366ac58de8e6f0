`include "sk_defs.vh"

module sk_req_table #(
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

    input wire                  link_valid,
    input wire [`SK_SLOT_W-1:0] link_slot,
    input wire [ `SK_RID_W-1:0] link_rid,
    input wire                  link_posted,

    input wire [`SK_SLOTS-1:0] replay_grant,
    input wire                 cbuf_avail,
    input wire                 avail_busy,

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

    input  wire [ `SK_WALKERS-1:0] walker_held,
    input  wire                    wf_valid,
    input  wire [`SK_WALKER_W-1:0] wf_walker,
    input  wire                    start_valid,
    input  wire [`SK_WALKER_W-1:0] start_walker,
    input  wire [   `SK_RID_W-1:0] start_rid,
    input  wire [   `SK_RID_W-1:0] new_rid,
    output wire                    new_start_ok,
    output wire                    new_start_ok_extra,

    input wire                  push_valid,
    input wire [`SK_SLOT_W-1:0] push_slot,
    input wire                  pop_valid,
    input wire [`SK_SLOT_W-1:0] pop_slot,

    output wire [   `SK_SLOTS-1:0] free_vec,
    output wire [   `SK_SLOTS-1:0] replay_cand,
    output wire [   `SK_SLOTS-1:0] replay_sel,
    output wire [  `SK_SLOT_W-1:0] replay_slot,
    output wire                    replay_any,
    output wire [   `SK_TAG_W-1:0] replay_tag,
    output wire [   `SK_RID_W-1:0] replay_rid,
    output wire                    replay_pasid_valid,
    output wire [ `SK_PASID_W-1:0] replay_pasid,
    output wire [    `SK_VA_W-1:0] replay_addr,
    output wire [   `SK_LEN_W-1:0] replay_len,
    output wire                    replay_write,
    output wire [  `SK_KIND_W-1:0] replay_kind,
    output wire                    replay_cbuf_valid,
    output wire [  `SK_CBUF_W-1:0] replay_cbuf,
    output wire                    replay_rsv_valid,
    output wire [`SK_WALKER_W-1:0] replay_rsv_walker,
    output wire                    replay_avail,

    output wire ww_any,

    output wire [ `SK_SLOTS-1:0] pred_wait_vec,
    output wire                  park_any,
    output wire [`SK_SLOT_W-1:0] park_slot,
    output wire [ `SK_TAG_W-1:0] park_tag,
    output wire [`SK_KIND_W-1:0] park_kind,
    output wire [  `SK_PA_W-1:0] park_addr,
    output wire                  park_abort,
    output wire [ `SK_PPN_W-1:0] park_ppn,
    output wire [`SK_SIZE_W-1:0] park_size,
    output wire                  park_read_ok,
    output wire                  park_write_ok,

    output wire [       EPOCH_W-1:0] pop_epoch,
    output wire                      ev_any,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [  `SK_REASON_W-1:0] ev_reason,
    output wire [     `SK_RID_W-1:0] ev_rid,
    output wire                      ev_pasid_valid,
    output wire [   `SK_PASID_W-1:0] ev_pasid,
    output wire                      ev_write,
    output wire [      `SK_VA_W-1:0] ev_addr,

    output wire [`SK_CBUFS-1:0] buf_users
);

  localparam N = `SK_SLOTS;

  wire [`SK_SLOTS*`SK_SLOTS-1:0] older;

  wire [N-1:0] link_found;
  wire [N-1:0] ev_pend_vec;
  wire [N-1:0] ev_grant;
  wire [N-1:0] wf_grant;
  wire [N-1:0] st_replay;
  wire [N-1:0] st_replay_buf;
  wire [N-1:0] st_replay_rsv;
  wire [N-1:0] st_cbuf_avail;
  wire [N-1:0] st_walker_wait;
  wire [N-1:0] st_parked_ready;
  wire [N-1:0] st_queued;
  wire [N-1:0] st_buf_user;
  wire [N*`SK_CBUF_W-1:0] slot_buf;
  wire [N*`SK_WALKER_W-1:0] slot_walker;
  wire [N*`SK_TAG_W-1:0] slot_tag;
  wire [N*`SK_RID_W-1:0] slot_rid;
  wire [N-1:0] slot_pasid_valid;
  wire [N*`SK_PASID_W-1:0] slot_pasid;
  wire [N*`SK_VA_W-1:0] slot_addr;
  wire [N*`SK_LEN_W-1:0] slot_len;
  wire [N-1:0] slot_write;
  wire [N*`SK_KIND_W-1:0] slot_kind;
  wire [N*EPOCH_W-1:0] slot_epoch;
  wire [N-1:0] slot_res_abort;
  wire [N*`SK_PPN_W-1:0] slot_res_ppn;
  wire [N*`SK_SIZE_W-1:0] slot_res_size;
  wire [N-1:0] slot_res_read_ok;
  wire [N-1:0] slot_res_write_ok;
  wire [N*`SK_EVT_TYPE_W-1:0] slot_ev_type;
  wire [N*`SK_REASON_W-1:0] slot_ev_reason;

  // stream link
  wire [`SK_SLOT_W-1:0] link_pred;
  reg [N-1:0] pushed;
  integer k;
  always @(*) begin
    for (k = 0; k < N; k = k + 1) begin
      pushed[k] = push_valid && push_slot == k[`SK_SLOT_W-1:0];
    end
  end
  wire link_wait = |(link_found & ~st_queued & ~pushed);

  sk_req_encode u_link_encode (
      .onehot(link_found),
      .index (link_pred)
  );

  genvar i;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_slot
      sk_req_slot #(
          .INDEX  (i[`SK_SLOT_W-1:0]),
          .EPOCH_W(EPOCH_W)
      ) u_slot (
          .clk              (clk),
          .rst_n            (rst_n),
          .alloc_valid      (alloc_valid),
          .alloc_slot       (alloc_slot),
          .alloc_tag        (alloc_tag),
          .alloc_rid        (alloc_rid),
          .alloc_pasid_valid(alloc_pasid_valid),
          .alloc_pasid      (alloc_pasid),
          .alloc_addr       (alloc_addr),
          .alloc_len        (alloc_len),
          .alloc_write      (alloc_write),
          .alloc_kind       (alloc_kind),
          .alloc_epoch      (alloc_epoch),
          .link_valid       (link_valid),
          .link_slot        (link_slot),
          .link_rid         (link_rid),
          .link_posted      (link_posted),
          .link_pred        (link_pred),
          .link_wait        (link_wait),
          .link_found       (link_found[i]),
          .replay_grant     (replay_grant[i]),
          .r3_valid         (r3_valid),
          .r3_write         (r3_write),
          .r3_slot          (r3_slot),
          .r3_abort         (r3_abort),
          .r3_ppn           (r3_ppn),
          .r3_size          (r3_size),
          .r3_read_ok       (r3_read_ok),
          .r3_write_ok      (r3_write_ok),
          .r3_ev_valid      (r3_ev_valid),
          .r3_ev_type       (r3_ev_type),
          .r3_ev_reason     (r3_ev_reason),
          .r5_valid         (r5_valid),
          .r5_write         (r5_write),
          .r5_slot          (r5_slot),
          .r5_abort         (r5_abort),
          .r5_ppn           (r5_ppn),
          .r5_size          (r5_size),
          .r5_read_ok       (r5_read_ok),
          .r5_write_ok      (r5_write_ok),
          .r5_ev_valid      (r5_ev_valid),
          .r5_ev_type       (r5_ev_type),
          .r5_ev_reason     (r5_ev_reason),
          .dev_valid        (dev_valid),
          .dev_slot         (dev_slot),
          .dev_r            (dev_r),
          .dev_w            (dev_w),
          .cm_ack_valid     (cm_ack_valid),
          .cm_ack_slot      (cm_ack_slot),
          .cm_ack_accept    (cm_ack_accept),
          .cm_ack_buf       (cm_ack_buf),
          .cm_ack_done      (cm_ack_done),
          .cd_valid         (cd_valid),
          .cd_buf           (cd_buf),
          .wa_valid         (wa_valid),
          .wa_slot          (wa_slot),
          .wa_kind          (wa_kind),
          .wa_walker        (wa_walker),
          .wa_status        (wa_status),
          .wa_reason        (wa_reason),
          .wa_ppn           (wa_ppn),
          .wa_size          (wa_size),
          .wa_r             (wa_r),
          .wa_w             (wa_w),
          .dl_valid         (dl_valid),
          .dl_walker        (dl_walker),
          .dl_status        (dl_status),
          .dl_reason        (dl_reason),
          .dl_ppn           (dl_ppn),
          .dl_size          (dl_size),
          .dl_r             (dl_r),
          .dl_w             (dl_w),
          .dl_rewait_others (dl_rewait_others),
          .dl_rid           (dl_rid),
          .wf_grant         (wf_grant[i]),
          .wf_walker        (wf_walker),
          .push_valid       (push_valid),
          .push_slot        (push_slot),
          .pop_valid        (pop_valid),
          .pop_slot         (pop_slot),
          .ev_grant         (ev_grant[i]),
          .st_free          (free_vec[i]),
          .st_replay        (st_replay[i]),
          .st_replay_buf    (st_replay_buf[i]),
          .st_replay_rsv    (st_replay_rsv[i]),
          .st_cbuf_avail    (st_cbuf_avail[i]),
          .st_walker_wait   (st_walker_wait[i]),
          .st_parked_ready  (st_parked_ready[i]),
          .st_queued        (st_queued[i]),
          .st_buf_user      (st_buf_user[i]),
          .pred_wait        (pred_wait_vec[i]),
          .buf_index        (slot_buf[i*`SK_CBUF_W+:`SK_CBUF_W]),
          .walker           (slot_walker[i*`SK_WALKER_W+:`SK_WALKER_W]),
          .tag              (slot_tag[i*`SK_TAG_W+:`SK_TAG_W]),
          .rid              (slot_rid[i*`SK_RID_W+:`SK_RID_W]),
          .pasid_valid      (slot_pasid_valid[i]),
          .pasid            (slot_pasid[i*`SK_PASID_W+:`SK_PASID_W]),
          .addr             (slot_addr[i*`SK_VA_W+:`SK_VA_W]),
          .len              (slot_len[i*`SK_LEN_W+:`SK_LEN_W]),
          .write            (slot_write[i]),
          .kind             (slot_kind[i*`SK_KIND_W+:`SK_KIND_W]),
          .epoch            (slot_epoch[i*EPOCH_W+:EPOCH_W]),
          .res_abort        (slot_res_abort[i]),
          .res_ppn          (slot_res_ppn[i*`SK_PPN_W+:`SK_PPN_W]),
          .res_size         (slot_res_size[i*`SK_SIZE_W+:`SK_SIZE_W]),
          .res_read_ok      (slot_res_read_ok[i]),
          .res_write_ok     (slot_res_write_ok[i]),
          .ev_pend          (ev_pend_vec[i]),
          .ev_type          (slot_ev_type[i*`SK_EVT_TYPE_W+:`SK_EVT_TYPE_W]),
          .ev_reason        (slot_ev_reason[i*`SK_REASON_W+:`SK_REASON_W])
      );
    end
  endgenerate

  sk_req_age u_age (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .alloc_slot (alloc_slot),
      .older      (older)
  );

  // replay select, oldest first. the free-buffer flag is registered, since a
  // late view only costs a refused replay
  reg cbuf_avail_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      cbuf_avail_reg <= 1'b0;
    end else begin
      cbuf_avail_reg <= cbuf_avail;
    end
  end

  assign replay_cand = st_replay | (st_cbuf_avail & {N{cbuf_avail_reg && !avail_busy}});

  sk_req_oldest u_replay_oldest (
      .cand (replay_cand),
      .older(older),
      .sel  (replay_sel),
      .any  (replay_any)
  );

  sk_req_encode u_replay_encode (
      .onehot(replay_sel),
      .index (replay_slot)
  );

  localparam REPLAY_W = `SK_TAG_W + `SK_RID_W + 1 + `SK_PASID_W + `SK_VA_W + `SK_LEN_W + 1 +
      `SK_KIND_W + 1 + `SK_CBUF_W + 1 + `SK_WALKER_W + 1;
  wire [N*REPLAY_W-1:0] replay_data;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_replay_data
      assign replay_data[i*REPLAY_W+:REPLAY_W] = {
        slot_tag[i*`SK_TAG_W+:`SK_TAG_W],
        slot_rid[i*`SK_RID_W+:`SK_RID_W],
        slot_pasid_valid[i],
        slot_pasid[i*`SK_PASID_W+:`SK_PASID_W],
        slot_addr[i*`SK_VA_W+:`SK_VA_W],
        slot_len[i*`SK_LEN_W+:`SK_LEN_W],
        slot_write[i],
        slot_kind[i*`SK_KIND_W+:`SK_KIND_W],
        st_replay_buf[i],
        slot_buf[i*`SK_CBUF_W+:`SK_CBUF_W],
        st_replay_rsv[i],
        slot_walker[i*`SK_WALKER_W+:`SK_WALKER_W],
        st_cbuf_avail[i]
      };
    end
  endgenerate

  sk_req_mux #(
      .WIDTH(REPLAY_W)
  ) u_replay_mux (
      .sel(replay_sel),
      .data(replay_data),
      .out({
        replay_tag,
        replay_rid,
        replay_pasid_valid,
        replay_pasid,
        replay_addr,
        replay_len,
        replay_write,
        replay_kind,
        replay_cbuf_valid,
        replay_cbuf,
        replay_rsv_valid,
        replay_rsv_walker,
        replay_avail
      })
  );

  // walker reservation for the oldest eligible waiting slot
  sk_req_walker u_walker (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_rid         (alloc_rid),
      .slot_rid          (slot_rid),
      .wait_vec          (st_walker_wait),
      .older             (older),
      .walker_held       (walker_held),
      .wf_valid          (wf_valid),
      .wf_walker         (wf_walker),
      .start_valid       (start_valid),
      .start_walker      (start_walker),
      .start_rid         (start_rid),
      .new_rid           (new_rid),
      .new_start_ok      (new_start_ok),
      .new_start_ok_extra(new_start_ok_extra),
      .ww_any            (ww_any),
      .wf_grant          (wf_grant)
  );

  // parked results whose predecessor has left, oldest first
  wire [N-1:0] park_sel;

  sk_req_oldest u_park_oldest (
      .cand (st_parked_ready),
      .older(older),
      .sel  (park_sel),
      .any  (park_any)
  );

  sk_req_encode u_park_encode (
      .onehot(park_sel),
      .index (park_slot)
  );

  localparam PARK_W = `SK_TAG_W + `SK_KIND_W + `SK_PA_W + 1 + `SK_PPN_W + `SK_SIZE_W + 2;
  wire [N*PARK_W-1:0] park_data;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_park_data
      assign park_data[i*PARK_W+:PARK_W] = {
        slot_tag[i*`SK_TAG_W+:`SK_TAG_W],
        slot_kind[i*`SK_KIND_W+:`SK_KIND_W],
        slot_addr[i*`SK_VA_W+:`SK_PA_W],
        slot_res_abort[i],
        slot_res_ppn[i*`SK_PPN_W+:`SK_PPN_W],
        slot_res_size[i*`SK_SIZE_W+:`SK_SIZE_W],
        slot_res_read_ok[i],
        slot_res_write_ok[i]
      };
    end
  endgenerate

  sk_req_mux #(
      .WIDTH(PARK_W)
  ) u_park_mux (
      .sel(park_sel),
      .data(park_data),
      .out({
        park_tag, park_kind, park_addr, park_abort, park_ppn, park_size, park_read_ok, park_write_ok
      })
  );

  // events leave oldest first, so a fault storm cannot hold a slot

  sk_req_oldest u_ev_oldest (
      .cand (ev_pend_vec),
      .older(older),
      .sel  (ev_grant),
      .any  (ev_any)
  );

  // event fields of the granted slot
  localparam EV_W = `SK_EVT_TYPE_W + `SK_REASON_W + `SK_RID_W + 1 + `SK_PASID_W + 1 + `SK_VA_W;
  wire [N*EV_W-1:0] ev_data;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_ev_data
      assign ev_data[i*EV_W+:EV_W] = {
        slot_ev_type[i*`SK_EVT_TYPE_W+:`SK_EVT_TYPE_W],
        slot_ev_reason[i*`SK_REASON_W+:`SK_REASON_W],
        slot_rid[i*`SK_RID_W+:`SK_RID_W],
        slot_pasid_valid[i],
        slot_pasid[i*`SK_PASID_W+:`SK_PASID_W],
        slot_write[i],
        slot_addr[i*`SK_VA_W+:`SK_VA_W]
      };
    end
  endgenerate

  sk_req_mux #(
      .WIDTH(EV_W)
  ) u_ev_mux (
      .sel (ev_grant),
      .data(ev_data),
      .out ({ev_type, ev_reason, ev_rid, ev_pasid_valid, ev_pasid, ev_write, ev_addr})
  );

  assign pop_epoch = slot_epoch[pop_slot*EPOCH_W+:EPOCH_W];

  // context buffers still named by a waiting or replaying slot
  genvar b;
  generate
    for (b = 0; b < `SK_CBUFS; b = b + 1) begin : g_buf
      wire [N-1:0] uses;
      for (i = 0; i < N; i = i + 1) begin : g_user
        assign uses[i] = st_buf_user[i] && slot_buf[i*`SK_CBUF_W+:`SK_CBUF_W] == b;
      end
      assign buf_users[b] = |uses;
    end
  endgenerate

endmodule
