`include "sk_defs.vh"

module sk_req (
    input wire clk,
    input wire rst_n,
    input wire s_req_valid,
    output wire s_req_ready,
    input wire [`SK_TAG_W-1:0] s_req_tag,
    input wire [`SK_RID_W-1:0] s_req_rid,
    input wire s_req_pasid_valid,
    input wire [`SK_PASID_W-1:0] s_req_pasid,
    input wire [`SK_VA_W-1:0] s_req_addr,
    input wire [`SK_LEN_W-1:0] s_req_len,
    input wire s_req_write,
    input wire [`SK_KIND_W-1:0] s_req_kind,
    output wire m_rsp_valid,
    input wire m_rsp_ready,
    output wire [`SK_TAG_W-1:0] m_rsp_tag,
    output wire m_rsp_status,
    output wire [`SK_PA_W-1:0] m_rsp_addr,
    output wire [`SK_SIZE_W-1:0] m_rsp_size,
    output wire m_rsp_read_ok,
    output wire m_rsp_write_ok,
    input wire s_rel_valid,
    output wire s_rel_ready,
    input wire [`SK_TAG_W-1:0] s_rel_tag,
    output wire [`SK_OP_W-1:0] p1_op,
    output wire [`SK_SLOT_W-1:0] p1_slot,
    output wire p1_cbuf_valid,
    output wire [`SK_CBUF_W-1:0] p1_cbuf,
    output wire [`SK_RID_W-1:0] p1_rid,
    output wire p1_pasid_valid,
    output wire [`SK_PASID_W-1:0] p1_pasid,
    output wire [`SK_VA_W-1:0] p1_addr,
    input wire mnt_valid,
    input wire mnt_scan,
    input wire c2_hit,
    input wire c2_stale,
    input wire [`SK_ST_W-1:0] c2_status,
    input wire [`SK_REASON_W-1:0] c2_reason,
    input wire [`SK_DOM_W-1:0] c2_domain,
    input wire [`SK_MODE_W-1:0] c2_mode,
    input wire c2_r,
    input wire c2_w,
    input wire c2_ats,
    input wire [`SK_PT_SIZE_W-1:0] c2_pt_size,
    input wire [`SK_PPN_W-1:0] c3_s2_root,
    input wire [`SK_DEPTH_W-1:0] c3_s2_depth,
    input wire [`SK_PPN_W-1:0] c3_pt_ptr,
    input wire t3_hit,
    input wire [`SK_PPN_W-1:0] t3_ppn,
    input wire [`SK_SIZE_W-1:0] t3_size,
    input wire t3_r,
    input wire t3_w,
    input wire t5_hit,
    input wire [`SK_PPN_W-1:0] t5_ppn,
    input wire [`SK_SIZE_W-1:0] t5_size,
    input wire t5_r,
    input wire t5_w,
    output wire cm_valid,
    output wire [`SK_SLOT_W-1:0] cm_slot,
    output wire [`SK_RID_W-1:0] cm_rid,
    input wire cm_ack_valid,
    input wire [`SK_SLOT_W-1:0] cm_ack_slot,
    input wire cm_ack_accept,
    input wire [`SK_CBUF_W-1:0] cm_ack_buf,
    input wire cm_ack_done,
    input wire cd_valid,
    input wire [`SK_CBUF_W-1:0] cd_buf,
    output wire crel_valid,
    output wire [`SK_CBUF_W-1:0] crel_buf,
    input wire cbuf_avail,
    output wire wr_valid,
    output wire [`SK_SLOT_W-1:0] wr_slot,
    output wire wr_rsv_valid,
    output wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    output wire wr_rsv_release,
    output wire [`SK_RID_W-1:0] wr_rid,
    output wire [`SK_DOM_W-1:0] wr_domain,
    output wire [`SK_MODE_W-1:0] wr_mode,
    output wire [`SK_PASID_W-1:0] wr_pasid,
    output wire [`SK_VPN_W-1:0] wr_vpn,
    output wire [`SK_PPN_W-1:0] wr_s2_root,
    output wire [`SK_DEPTH_W-1:0] wr_s2_depth,
    output wire [`SK_PPN_W-1:0] wr_pt_ptr,
    output wire wr_stale,
    output wire wr_start_ok,
    output wire wr_start_ok_extra,
    input wire wa_valid,
    input wire [`SK_SLOT_W-1:0] wa_slot,
    input wire [`SK_WACK_W-1:0] wa_kind,
    input wire [`SK_WALKER_W-1:0] wa_walker,
    input wire [`SK_ST_W-1:0] wa_status,
    input wire [`SK_REASON_W-1:0] wa_reason,
    input wire [`SK_PPN_W-1:0] wa_ppn,
    input wire [`SK_SIZE_W-1:0] wa_size,
    input wire wa_r,
    input wire wa_w,
    output wire ww_any,
    input wire [`SK_WALKERS-1:0] walker_held,
    input wire wf_valid,
    input wire [`SK_WALKER_W-1:0] wf_walker,
    input wire dl_valid,
    input wire [`SK_WALKER_W-1:0] dl_walker,
    input wire [`SK_ST_W-1:0] dl_status,
    input wire [`SK_REASON_W-1:0] dl_reason,
    input wire [`SK_PPN_W-1:0] dl_ppn,
    input wire [`SK_SIZE_W-1:0] dl_size,
    input wire dl_r,
    input wire dl_w,
    input wire dl_rewait_others,
    input wire [`SK_RID_W-1:0] dl_rid,
    input wire inv_window,
    input wire fn_valid,
    output wire fn_ready,
    input wire fn_dma,
    output wire fn_done,
    output wire ev_valid,
    output wire [`SK_EVT_TYPE_W-1:0] ev_type,
    output wire [`SK_REASON_W-1:0] ev_reason,
    output wire [`SK_RID_W-1:0] ev_rid,
    output wire ev_pasid_valid,
    output wire [`SK_PASID_W-1:0] ev_pasid,
    output wire ev_write,
    output wire [`SK_VA_W-1:0] ev_addr,
    input wire cfg_te
);

  // request fields of cycle 1 kept inside the tracker
  wire p1_write;
  wire [`SK_KIND_W-1:0] p1_kind;

  localparam EPOCH_W = 2;

  wire [       EPOCH_W-1:0] cur_epoch;
  wire                      alloc_valid;
  wire [    `SK_SLOT_W-1:0] alloc_slot;

  wire [     `SK_SLOTS-1:0] free_vec;
  wire [     `SK_SLOTS-1:0] replay_cand;
  wire [     `SK_SLOTS-1:0] replay_sel;
  wire [     `SK_SLOTS-1:0] replay_grant;
  wire [    `SK_SLOT_W-1:0] replay_slot;
  wire                      replay_any;
  wire [     `SK_TAG_W-1:0] replay_tag;
  wire [     `SK_RID_W-1:0] replay_rid;
  wire                      replay_pasid_valid;
  wire [   `SK_PASID_W-1:0] replay_pasid;
  wire [      `SK_VA_W-1:0] replay_addr;
  wire [     `SK_LEN_W-1:0] replay_len;
  wire                      replay_write;
  wire [    `SK_KIND_W-1:0] replay_kind;
  wire                      replay_cbuf_valid;
  wire [    `SK_CBUF_W-1:0] replay_cbuf;
  wire                      replay_rsv_valid;
  wire [  `SK_WALKER_W-1:0] replay_rsv_walker;
  wire                      replay_avail;

  wire                      p1_new;
  wire [     `SK_TAG_W-1:0] p1_tag;
  wire [     `SK_LEN_W-1:0] p1_len;
  wire                      p1_rsv_valid;
  wire [  `SK_WALKER_W-1:0] p1_rsv_walker;
  wire                      p1_avail;
  wire                      p1_stale;

  wire                      r3_valid;
  wire                      r3_write;
  wire [    `SK_SLOT_W-1:0] r3_slot;
  wire [     `SK_TAG_W-1:0] r3_tag;
  wire [    `SK_KIND_W-1:0] r3_kind;
  wire [      `SK_PA_W-1:0] r3_addr;
  wire                      r3_abort;
  wire [     `SK_PPN_W-1:0] r3_ppn;
  wire [    `SK_SIZE_W-1:0] r3_size;
  wire                      r3_read_ok;
  wire                      r3_write_ok;
  wire                      r3_ev_valid;
  wire [`SK_EVT_TYPE_W-1:0] r3_ev_type;
  wire [  `SK_REASON_W-1:0] r3_ev_reason;
  wire                      r5_valid;
  wire                      r5_write;
  wire [    `SK_SLOT_W-1:0] r5_slot;
  wire [     `SK_TAG_W-1:0] r5_tag;
  wire [    `SK_KIND_W-1:0] r5_kind;
  wire [      `SK_PA_W-1:0] r5_addr;
  wire                      r5_abort;
  wire [     `SK_PPN_W-1:0] r5_ppn;
  wire [    `SK_SIZE_W-1:0] r5_size;
  wire                      r5_read_ok;
  wire                      r5_write_ok;
  wire                      r5_ev_valid;
  wire [`SK_EVT_TYPE_W-1:0] r5_ev_type;
  wire [  `SK_REASON_W-1:0] r5_ev_reason;

  wire                      dev_valid;
  wire [    `SK_SLOT_W-1:0] dev_slot;
  wire                      dev_r;
  wire                      dev_w;
  wire                      avail_busy;
  wire [     `SK_CBUFS-1:0] pipe_buf_users;
  wire [     `SK_CBUFS-1:0] slot_buf_users;
  wire                      cm_sent_last;
  // rid of the request in cycle 6, whose walk answer is on wa
  wire [     `SK_RID_W-1:0] cm_rid_last;

  wire [     `SK_SLOTS-1:0] pred_wait_vec;
  wire                      park_any;
  wire [    `SK_SLOT_W-1:0] park_slot;
  wire [     `SK_TAG_W-1:0] park_tag;
  wire [    `SK_KIND_W-1:0] park_kind;
  wire [      `SK_PA_W-1:0] park_addr;
  wire                      park_abort;
  wire [     `SK_PPN_W-1:0] park_ppn;
  wire [    `SK_SIZE_W-1:0] park_size;
  wire                      park_read_ok;
  wire                      park_write_ok;

  wire                      push_valid;
  wire [    `SK_SLOT_W-1:0] push_slot;
  wire                      pop_valid;
  wire [    `SK_SLOT_W-1:0] pop_slot;
  wire [     `SK_TAG_W-1:0] pop_tag;
  wire                      pop_release;
  wire [       EPOCH_W-1:0] pop_epoch;

  wire                      ev_any;
  wire [`SK_EVT_TYPE_W-1:0] sel_ev_type;
  wire [  `SK_REASON_W-1:0] sel_ev_reason;
  wire [     `SK_RID_W-1:0] sel_ev_rid;
  wire                      sel_ev_pasid_valid;
  wire [   `SK_PASID_W-1:0] sel_ev_pasid;
  wire                      sel_ev_write;
  wire [      `SK_VA_W-1:0] sel_ev_addr;

  sk_req_entry u_entry (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_req_valid       (s_req_valid),
      .s_req_ready       (s_req_ready),
      .s_req_tag         (s_req_tag),
      .s_req_rid         (s_req_rid),
      .s_req_pasid_valid (s_req_pasid_valid),
      .s_req_pasid       (s_req_pasid),
      .s_req_addr        (s_req_addr),
      .s_req_len         (s_req_len),
      .s_req_write       (s_req_write),
      .s_req_kind        (s_req_kind),
      .mnt_valid         (mnt_valid),
      .mnt_scan          (mnt_scan),
      .inv_window        (inv_window),
      .free_vec          (free_vec),
      .replay_cand       (replay_cand),
      .replay_sel        (replay_sel),
      .replay_slot       (replay_slot),
      .replay_any        (replay_any),
      .replay_tag        (replay_tag),
      .replay_rid        (replay_rid),
      .replay_pasid_valid(replay_pasid_valid),
      .replay_pasid      (replay_pasid),
      .replay_addr       (replay_addr),
      .replay_len        (replay_len),
      .replay_write      (replay_write),
      .replay_kind       (replay_kind),
      .replay_cbuf_valid (replay_cbuf_valid),
      .replay_cbuf       (replay_cbuf),
      .replay_rsv_valid  (replay_rsv_valid),
      .replay_rsv_walker (replay_rsv_walker),
      .replay_avail      (replay_avail),
      .replay_grant      (replay_grant),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .p1_op             (p1_op),
      .p1_slot           (p1_slot),
      .p1_cbuf_valid     (p1_cbuf_valid),
      .p1_cbuf           (p1_cbuf),
      .p1_rid            (p1_rid),
      .p1_pasid_valid    (p1_pasid_valid),
      .p1_pasid          (p1_pasid),
      .p1_addr           (p1_addr),
      .p1_write          (p1_write),
      .p1_kind           (p1_kind),
      .p1_new            (p1_new),
      .p1_tag            (p1_tag),
      .p1_len            (p1_len),
      .p1_rsv_valid      (p1_rsv_valid),
      .p1_rsv_walker     (p1_rsv_walker),
      .p1_avail          (p1_avail),
      .p1_stale          (p1_stale)
  );

  sk_req_pipe u_pipe (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_te        (cfg_te),
      .inv_window    (inv_window),
      .p1_op         (p1_op),
      .p1_slot       (p1_slot),
      .p1_cbuf_valid (p1_cbuf_valid),
      .p1_cbuf       (p1_cbuf),
      .p1_rid        (p1_rid),
      .p1_pasid_valid(p1_pasid_valid),
      .p1_pasid      (p1_pasid),
      .p1_addr       (p1_addr),
      .p1_write      (p1_write),
      .p1_kind       (p1_kind),
      .p1_tag        (p1_tag),
      .p1_len        (p1_len),
      .p1_rsv_valid  (p1_rsv_valid),
      .p1_rsv_walker (p1_rsv_walker),
      .p1_avail      (p1_avail),
      .p1_stale      (p1_stale),
      .c2_hit        (c2_hit),
      .c2_stale      (c2_stale),
      .c2_status     (c2_status),
      .c2_reason     (c2_reason),
      .c2_domain     (c2_domain),
      .c2_mode       (c2_mode),
      .c2_r          (c2_r),
      .c2_w          (c2_w),
      .c2_ats        (c2_ats),
      .c2_pt_size    (c2_pt_size),
      .c3_s2_root    (c3_s2_root),
      .c3_s2_depth   (c3_s2_depth),
      .c3_pt_ptr     (c3_pt_ptr),
      .t3_hit        (t3_hit),
      .t3_ppn        (t3_ppn),
      .t3_size       (t3_size),
      .t3_r          (t3_r),
      .t3_w          (t3_w),
      .t5_hit        (t5_hit),
      .t5_ppn        (t5_ppn),
      .t5_size       (t5_size),
      .t5_r          (t5_r),
      .t5_w          (t5_w),
      .r3_valid      (r3_valid),
      .r3_write      (r3_write),
      .r3_slot       (r3_slot),
      .r3_tag        (r3_tag),
      .r3_kind       (r3_kind),
      .r3_addr       (r3_addr),
      .r3_abort      (r3_abort),
      .r3_ppn        (r3_ppn),
      .r3_size       (r3_size),
      .r3_read_ok    (r3_read_ok),
      .r3_write_ok   (r3_write_ok),
      .r3_ev_valid   (r3_ev_valid),
      .r3_ev_type    (r3_ev_type),
      .r3_ev_reason  (r3_ev_reason),
      .r5_valid      (r5_valid),
      .r5_write      (r5_write),
      .r5_slot       (r5_slot),
      .r5_tag        (r5_tag),
      .r5_kind       (r5_kind),
      .r5_addr       (r5_addr),
      .r5_abort      (r5_abort),
      .r5_ppn        (r5_ppn),
      .r5_size       (r5_size),
      .r5_read_ok    (r5_read_ok),
      .r5_write_ok   (r5_write_ok),
      .r5_ev_valid   (r5_ev_valid),
      .r5_ev_type    (r5_ev_type),
      .r5_ev_reason  (r5_ev_reason),
      .dev_valid     (dev_valid),
      .dev_slot      (dev_slot),
      .dev_r         (dev_r),
      .dev_w         (dev_w),
      .cm_valid      (cm_valid),
      .cm_slot       (cm_slot),
      .cm_rid        (cm_rid),
      .wr_valid      (wr_valid),
      .wr_slot       (wr_slot),
      .wr_rsv_valid  (wr_rsv_valid),
      .wr_rsv_walker (wr_rsv_walker),
      .wr_rsv_release(wr_rsv_release),
      .wr_rid        (wr_rid),
      .wr_domain     (wr_domain),
      .wr_mode       (wr_mode),
      .wr_pasid      (wr_pasid),
      .wr_vpn        (wr_vpn),
      .wr_s2_root    (wr_s2_root),
      .wr_s2_depth   (wr_s2_depth),
      .wr_pt_ptr     (wr_pt_ptr),
      .wr_stale      (wr_stale),
      .avail_busy    (avail_busy),
      .pipe_buf_users(pipe_buf_users),
      .cm_sent_last  (cm_sent_last),
      .cm_rid_last   (cm_rid_last)
  );

  sk_req_table #(
      .EPOCH_W(EPOCH_W)
  ) u_table (
      .clk               (clk),
      .rst_n             (rst_n),
      .alloc_valid       (alloc_valid),
      .alloc_slot        (alloc_slot),
      .alloc_tag         (s_req_tag),
      .alloc_rid         (s_req_rid),
      .alloc_pasid_valid (s_req_pasid_valid),
      .alloc_pasid       (s_req_pasid),
      .alloc_addr        (s_req_addr),
      .alloc_len         (s_req_len),
      .alloc_write       (s_req_write),
      .alloc_kind        (s_req_kind),
      .alloc_epoch       (cur_epoch),
      .link_valid        (p1_op == `SK_OP_LOOKUP && p1_new),
      .link_slot         (p1_slot),
      .link_rid          (p1_rid),
      .link_posted       (p1_write && p1_kind != `SK_KIND_ATS),
      .replay_grant      (replay_grant),
      .cbuf_avail        (cbuf_avail),
      .avail_busy        (avail_busy),
      .r3_valid          (r3_valid),
      .r3_write          (r3_write),
      .r3_slot           (r3_slot),
      .r3_abort          (r3_abort),
      .r3_ppn            (r3_ppn),
      .r3_size           (r3_size),
      .r3_read_ok        (r3_read_ok),
      .r3_write_ok       (r3_write_ok),
      .r3_ev_valid       (r3_ev_valid),
      .r3_ev_type        (r3_ev_type),
      .r3_ev_reason      (r3_ev_reason),
      .r5_valid          (r5_valid),
      .r5_write          (r5_write),
      .r5_slot           (r5_slot),
      .r5_abort          (r5_abort),
      .r5_ppn            (r5_ppn),
      .r5_size           (r5_size),
      .r5_read_ok        (r5_read_ok),
      .r5_write_ok       (r5_write_ok),
      .r5_ev_valid       (r5_ev_valid),
      .r5_ev_type        (r5_ev_type),
      .r5_ev_reason      (r5_ev_reason),
      .dev_valid         (dev_valid),
      .dev_slot          (dev_slot),
      .dev_r             (dev_r),
      .dev_w             (dev_w),
      .cm_ack_valid      (cm_ack_valid),
      .cm_ack_slot       (cm_ack_slot),
      .cm_ack_accept     (cm_ack_accept),
      .cm_ack_buf        (cm_ack_buf),
      .cm_ack_done       (cm_ack_done),
      .cd_valid          (cd_valid),
      .cd_buf            (cd_buf),
      .wa_valid          (wa_valid),
      .wa_slot           (wa_slot),
      .wa_kind           (wa_kind),
      .wa_walker         (wa_walker),
      .wa_status         (wa_status),
      .wa_reason         (wa_reason),
      .wa_ppn            (wa_ppn),
      .wa_size           (wa_size),
      .wa_r              (wa_r),
      .wa_w              (wa_w),
      .dl_valid          (dl_valid),
      .dl_walker         (dl_walker),
      .dl_status         (dl_status),
      .dl_reason         (dl_reason),
      .dl_ppn            (dl_ppn),
      .dl_size           (dl_size),
      .dl_r              (dl_r),
      .dl_w              (dl_w),
      .dl_rewait_others  (dl_rewait_others),
      .dl_rid            (dl_rid),
      .walker_held       (walker_held),
      .wf_valid          (wf_valid),
      .wf_walker         (wf_walker),
      .start_valid       (wa_valid && wa_kind == `SK_WACK_START),
      .start_walker      (wa_walker),
      .start_rid         (cm_rid_last),
      .new_rid           (wr_rid),
      .new_start_ok      (wr_start_ok),
      .new_start_ok_extra(wr_start_ok_extra),
      .push_valid        (push_valid),
      .push_slot         (push_slot),
      .pop_valid         (pop_valid),
      .pop_slot          (pop_slot),
      .free_vec          (free_vec),
      .replay_cand       (replay_cand),
      .replay_sel        (replay_sel),
      .replay_slot       (replay_slot),
      .replay_any        (replay_any),
      .replay_tag        (replay_tag),
      .replay_rid        (replay_rid),
      .replay_pasid_valid(replay_pasid_valid),
      .replay_pasid      (replay_pasid),
      .replay_addr       (replay_addr),
      .replay_len        (replay_len),
      .replay_write      (replay_write),
      .replay_kind       (replay_kind),
      .replay_cbuf_valid (replay_cbuf_valid),
      .replay_cbuf       (replay_cbuf),
      .replay_rsv_valid  (replay_rsv_valid),
      .replay_rsv_walker (replay_rsv_walker),
      .replay_avail      (replay_avail),
      .ww_any            (ww_any),
      .pred_wait_vec     (pred_wait_vec),
      .park_any          (park_any),
      .park_slot         (park_slot),
      .park_tag          (park_tag),
      .park_kind         (park_kind),
      .park_addr         (park_addr),
      .park_abort        (park_abort),
      .park_ppn          (park_ppn),
      .park_size         (park_size),
      .park_read_ok      (park_read_ok),
      .park_write_ok     (park_write_ok),
      .pop_epoch         (pop_epoch),
      .ev_any            (ev_any),
      .ev_type           (sel_ev_type),
      .ev_reason         (sel_ev_reason),
      .ev_rid            (sel_ev_rid),
      .ev_pasid_valid    (sel_ev_pasid_valid),
      .ev_pasid          (sel_ev_pasid),
      .ev_write          (sel_ev_write),
      .ev_addr           (sel_ev_addr),
      .buf_users         (slot_buf_users)
  );

  sk_req_rsp u_rsp (
      .clk           (clk),
      .rst_n         (rst_n),
      .park_any      (park_any),
      .park_slot     (park_slot),
      .park_tag      (park_tag),
      .park_kind     (park_kind),
      .park_addr     (park_addr),
      .park_abort    (park_abort),
      .park_ppn      (park_ppn),
      .park_size     (park_size),
      .park_read_ok  (park_read_ok),
      .park_write_ok (park_write_ok),
      .r3_valid      (r3_valid),
      .r3_slot       (r3_slot),
      .r3_tag        (r3_tag),
      .r3_kind       (r3_kind),
      .r3_addr       (r3_addr),
      .r3_abort      (r3_abort),
      .r3_ppn        (r3_ppn),
      .r3_size       (r3_size),
      .r3_read_ok    (r3_read_ok),
      .r3_write_ok   (r3_write_ok),
      .r5_valid      (r5_valid),
      .r5_slot       (r5_slot),
      .r5_tag        (r5_tag),
      .r5_kind       (r5_kind),
      .r5_addr       (r5_addr),
      .r5_abort      (r5_abort),
      .r5_ppn        (r5_ppn),
      .r5_size       (r5_size),
      .r5_read_ok    (r5_read_ok),
      .r5_write_ok   (r5_write_ok),
      .pred_wait_vec (pred_wait_vec),
      .push_valid    (push_valid),
      .push_slot     (push_slot),
      .m_rsp_valid   (m_rsp_valid),
      .m_rsp_ready   (m_rsp_ready),
      .m_rsp_tag     (m_rsp_tag),
      .m_rsp_status  (m_rsp_status),
      .m_rsp_addr    (m_rsp_addr),
      .m_rsp_size    (m_rsp_size),
      .m_rsp_read_ok (m_rsp_read_ok),
      .m_rsp_write_ok(m_rsp_write_ok),
      .pop_valid     (pop_valid),
      .pop_slot      (pop_slot),
      .pop_tag       (pop_tag),
      .pop_release   (pop_release)
  );

  sk_req_event u_event (
      .clk            (clk),
      .rst_n          (rst_n),
      .ev_any         (ev_any),
      .sel_type       (sel_ev_type),
      .sel_reason     (sel_ev_reason),
      .sel_rid        (sel_ev_rid),
      .sel_pasid_valid(sel_ev_pasid_valid),
      .sel_pasid      (sel_ev_pasid),
      .sel_write      (sel_ev_write),
      .sel_addr       (sel_ev_addr),
      .ev_valid       (ev_valid),
      .ev_type        (ev_type),
      .ev_reason      (ev_reason),
      .ev_rid         (ev_rid),
      .ev_pasid_valid (ev_pasid_valid),
      .ev_pasid       (ev_pasid),
      .ev_write       (ev_write),
      .ev_addr        (ev_addr)
  );

  sk_req_cbuf u_cbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .cm_valid     (cm_valid),
      .cm_rid       (cm_rid),
      .cm_ack_valid (cm_ack_valid),
      .cm_ack_accept(cm_ack_accept),
      .cm_ack_buf   (cm_ack_buf),
      .cm_sent_last (cm_sent_last),
      .cm_rid_last  (cm_rid_last),
      .slot_users   (slot_buf_users),
      .pipe_users   (pipe_buf_users),
      .crel_valid   (crel_valid),
      .crel_buf     (crel_buf)
  );

  sk_req_epoch #(
      .EPOCH_W(EPOCH_W)
  ) u_epoch (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc_valid(alloc_valid),
      .cur_epoch  (cur_epoch),
      .pop_valid  (pop_valid),
      .pop_epoch  (pop_epoch),
      .pop_tag    (pop_tag),
      .pop_release(pop_release),
      .s_rel_valid(s_rel_valid),
      .s_rel_ready(s_rel_ready),
      .s_rel_tag  (s_rel_tag),
      .fn_valid   (fn_valid),
      .fn_ready   (fn_ready),
      .fn_dma     (fn_dma),
      .fn_done    (fn_done)
  );

endmodule
