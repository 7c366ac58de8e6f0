`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_req;

  import req_tb_pkg::*;

  localparam int TAGS = 1 << `SK_TAG_W;

  logic clk = 0;
  logic rst_n = 0;
  always #1.25 clk = !clk;

  // request port
  logic s_req_valid;
  wire s_req_ready;
  req_t drive;
  wire m_rsp_valid;
  logic m_rsp_ready;
  wire [`SK_TAG_W-1:0] m_rsp_tag;
  wire m_rsp_status;
  wire [`SK_PA_W-1:0] m_rsp_addr;
  wire [`SK_SIZE_W-1:0] m_rsp_size;
  wire m_rsp_read_ok;
  wire m_rsp_write_ok;
  logic s_rel_valid;
  wire s_rel_ready;
  logic [`SK_TAG_W-1:0] s_rel_tag;

  // lookup pipeline
  wire [`SK_OP_W-1:0] p1_op;
  wire [`SK_SLOT_W-1:0] p1_slot;
  wire p1_cbuf_valid;
  wire [`SK_CBUF_W-1:0] p1_cbuf;
  wire [`SK_RID_W-1:0] p1_rid;
  wire p1_pasid_valid;
  wire [`SK_PASID_W-1:0] p1_pasid;
  wire [`SK_VA_W-1:0] p1_addr;
  wire p1_write = u_dut.p1_write;
  wire [`SK_KIND_W-1:0] p1_kind = u_dut.p1_kind;
  wire mnt_valid;
  wire mnt_scan;
  wire c2_hit;
  wire c2_stale;
  wire [`SK_ST_W-1:0] c2_status;
  wire [`SK_REASON_W-1:0] c2_reason;
  wire [`SK_DOM_W-1:0] c2_domain;
  wire [`SK_MODE_W-1:0] c2_mode;
  wire c2_r;
  wire c2_w;
  wire c2_ats;
  wire [`SK_PT_SIZE_W-1:0] c2_pt_size;
  wire [`SK_PPN_W-1:0] c3_s2_root;
  wire [`SK_DEPTH_W-1:0] c3_s2_depth;
  wire [`SK_PPN_W-1:0] c3_pt_ptr;
  wire t3_hit;
  wire [`SK_PPN_W-1:0] t3_ppn;
  wire [`SK_SIZE_W-1:0] t3_size;
  wire t3_r;
  wire t3_w;
  wire t5_hit;
  wire [`SK_PPN_W-1:0] t5_ppn;
  wire [`SK_SIZE_W-1:0] t5_size;
  wire t5_r;
  wire t5_w;

  // context fetch
  wire cm_valid;
  wire [`SK_SLOT_W-1:0] cm_slot;
  wire [`SK_RID_W-1:0] cm_rid;
  wire cm_ack_valid;
  wire [`SK_SLOT_W-1:0] cm_ack_slot;
  wire cm_ack_accept;
  wire [`SK_CBUF_W-1:0] cm_ack_buf;
  wire cm_ack_done;
  wire cd_valid;
  wire [`SK_CBUF_W-1:0] cd_buf;
  wire crel_valid;
  wire [`SK_CBUF_W-1:0] crel_buf;
  wire cbuf_avail;

  // walks
  wire wr_valid;
  wire [`SK_SLOT_W-1:0] wr_slot;
  wire wr_rsv_valid;
  wire [`SK_WALKER_W-1:0] wr_rsv_walker;
  wire wr_rsv_release;
  wire [`SK_RID_W-1:0] wr_rid;
  wire [`SK_DOM_W-1:0] wr_domain;
  wire [`SK_MODE_W-1:0] wr_mode;
  wire [`SK_PASID_W-1:0] wr_pasid;
  wire [`SK_VPN_W-1:0] wr_vpn;
  wire [`SK_PPN_W-1:0] wr_s2_root;
  wire [`SK_DEPTH_W-1:0] wr_s2_depth;
  wire [`SK_PPN_W-1:0] wr_pt_ptr;
  wire wr_stale;
  wire wa_valid;
  wire [`SK_SLOT_W-1:0] wa_slot;
  wire [`SK_WACK_W-1:0] wa_kind;
  wire [`SK_WALKER_W-1:0] wa_walker;
  wire [`SK_ST_W-1:0] wa_status;
  wire [`SK_REASON_W-1:0] wa_reason;
  wire [`SK_PPN_W-1:0] wa_ppn;
  wire [`SK_SIZE_W-1:0] wa_size;
  wire wa_r;
  wire wa_w;
  wire ww_any;
  wire wr_start_ok;
  wire wr_start_ok_extra;
  wire [`SK_WALKERS-1:0] walker_held;
  wire wf_valid;
  wire [`SK_WALKER_W-1:0] wf_walker;
  wire dl_valid;
  wire [`SK_WALKER_W-1:0] dl_walker;
  wire [`SK_ST_W-1:0] dl_status;
  wire [`SK_REASON_W-1:0] dl_reason;
  wire [`SK_PPN_W-1:0] dl_ppn;
  wire [`SK_SIZE_W-1:0] dl_size;
  wire dl_r;
  wire dl_w;
  wire dl_rewait_others;
  wire [`SK_RID_W-1:0] dl_rid;

  // invalidation, fences, events
  logic inv_window;
  logic fn_valid;
  wire fn_ready;
  logic fn_dma;
  wire fn_done;
  wire ev_valid;
  wire [`SK_EVT_TYPE_W-1:0] ev_type;
  wire [`SK_REASON_W-1:0] ev_reason;
  wire [`SK_RID_W-1:0] ev_rid;
  wire ev_pasid_valid;
  wire [`SK_PASID_W-1:0] ev_pasid;
  wire ev_write;
  wire [`SK_VA_W-1:0] ev_addr;
  logic cfg_te;

  sk_req u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_tag        (drive.tag),
      .s_req_rid        (drive.rid),
      .s_req_pasid_valid(drive.pasid_valid),
      .s_req_pasid      (drive.pasid),
      .s_req_addr       (drive.addr),
      .s_req_len        (drive.len),
      .s_req_write      (drive.write),
      .s_req_kind       (drive.kind),
      .m_rsp_valid      (m_rsp_valid),
      .m_rsp_ready      (m_rsp_ready),
      .m_rsp_tag        (m_rsp_tag),
      .m_rsp_status     (m_rsp_status),
      .m_rsp_addr       (m_rsp_addr),
      .m_rsp_size       (m_rsp_size),
      .m_rsp_read_ok    (m_rsp_read_ok),
      .m_rsp_write_ok   (m_rsp_write_ok),
      .s_rel_valid      (s_rel_valid),
      .s_rel_ready      (s_rel_ready),
      .s_rel_tag        (s_rel_tag),
      .p1_op            (p1_op),
      .p1_slot          (p1_slot),
      .p1_cbuf_valid    (p1_cbuf_valid),
      .p1_cbuf          (p1_cbuf),
      .p1_rid           (p1_rid),
      .p1_pasid_valid   (p1_pasid_valid),
      .p1_pasid         (p1_pasid),
      .p1_addr          (p1_addr),
      .mnt_valid        (mnt_valid),
      .mnt_scan         (mnt_scan),
      .c2_hit           (c2_hit),
      .c2_stale         (c2_stale),
      .c2_status        (c2_status),
      .c2_reason        (c2_reason),
      .c2_domain        (c2_domain),
      .c2_mode          (c2_mode),
      .c2_r             (c2_r),
      .c2_w             (c2_w),
      .c2_ats           (c2_ats),
      .c2_pt_size       (c2_pt_size),
      .c3_s2_root       (c3_s2_root),
      .c3_s2_depth      (c3_s2_depth),
      .c3_pt_ptr        (c3_pt_ptr),
      .t3_hit           (t3_hit),
      .t3_ppn           (t3_ppn),
      .t3_size          (t3_size),
      .t3_r             (t3_r),
      .t3_w             (t3_w),
      .t5_hit           (t5_hit),
      .t5_ppn           (t5_ppn),
      .t5_size          (t5_size),
      .t5_r             (t5_r),
      .t5_w             (t5_w),
      .cm_valid         (cm_valid),
      .cm_slot          (cm_slot),
      .cm_rid           (cm_rid),
      .cm_ack_valid     (cm_ack_valid),
      .cm_ack_slot      (cm_ack_slot),
      .cm_ack_accept    (cm_ack_accept),
      .cm_ack_buf       (cm_ack_buf),
      .cm_ack_done      (cm_ack_done),
      .cd_valid         (cd_valid),
      .cd_buf           (cd_buf),
      .crel_valid       (crel_valid),
      .crel_buf         (crel_buf),
      .cbuf_avail       (cbuf_avail),
      .wr_valid         (wr_valid),
      .wr_slot          (wr_slot),
      .wr_rsv_valid     (wr_rsv_valid),
      .wr_rsv_walker    (wr_rsv_walker),
      .wr_rsv_release   (wr_rsv_release),
      .wr_rid           (wr_rid),
      .wr_domain        (wr_domain),
      .wr_mode          (wr_mode),
      .wr_pasid         (wr_pasid),
      .wr_vpn           (wr_vpn),
      .wr_s2_root       (wr_s2_root),
      .wr_s2_depth      (wr_s2_depth),
      .wr_pt_ptr        (wr_pt_ptr),
      .wr_stale         (wr_stale),
      .wr_start_ok      (wr_start_ok),
      .wr_start_ok_extra(wr_start_ok_extra),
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
      .ww_any           (ww_any),
      .walker_held      (walker_held),
      .wf_valid         (wf_valid),
      .wf_walker        (wf_walker),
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
      .inv_window       (inv_window),
      .fn_valid         (fn_valid),
      .fn_ready         (fn_ready),
      .fn_dma           (fn_dma),
      .fn_done          (fn_done),
      .ev_valid         (ev_valid),
      .ev_type          (ev_type),
      .ev_reason        (ev_reason),
      .ev_rid           (ev_rid),
      .ev_pasid_valid   (ev_pasid_valid),
      .ev_pasid         (ev_pasid),
      .ev_write         (ev_write),
      .ev_addr          (ev_addr),
      .cfg_te           (cfg_te)
  );

  req_ctx_bfm u_ctx (
      .clk          (clk),
      .rst_n        (rst_n),
      .p1_op        (p1_op),
      .p1_cbuf_valid(p1_cbuf_valid),
      .p1_cbuf      (p1_cbuf),
      .p1_rid       (p1_rid),
      .c2_hit       (c2_hit),
      .c2_stale     (c2_stale),
      .c2_status    (c2_status),
      .c2_reason    (c2_reason),
      .c2_domain    (c2_domain),
      .c2_mode      (c2_mode),
      .c2_r         (c2_r),
      .c2_w         (c2_w),
      .c2_ats       (c2_ats),
      .c2_pt_size   (c2_pt_size),
      .c3_s2_root   (c3_s2_root),
      .c3_s2_depth  (c3_s2_depth),
      .c3_pt_ptr    (c3_pt_ptr),
      .cm_valid     (cm_valid),
      .cm_slot      (cm_slot),
      .cm_rid       (cm_rid),
      .cm_ack_valid (cm_ack_valid),
      .cm_ack_slot  (cm_ack_slot),
      .cm_ack_accept(cm_ack_accept),
      .cm_ack_buf   (cm_ack_buf),
      .cm_ack_done  (cm_ack_done),
      .cd_valid     (cd_valid),
      .cd_buf       (cd_buf),
      .crel_valid   (crel_valid),
      .crel_buf     (crel_buf),
      .cbuf_avail   (cbuf_avail)
  );

  req_tlb_bfm u_tlb (
      .clk           (clk),
      .rst_n         (rst_n),
      .p1_op         (p1_op),
      .p1_rid        (p1_rid),
      .p1_pasid_valid(p1_pasid_valid),
      .p1_pasid      (p1_pasid),
      .p1_addr       (p1_addr),
      .p1_kind       (p1_kind),
      .c2_hit        (c2_hit),
      .mnt_valid     (mnt_valid),
      .mnt_scan      (mnt_scan),
      .t3_hit        (t3_hit),
      .t3_ppn        (t3_ppn),
      .t3_size       (t3_size),
      .t3_r          (t3_r),
      .t3_w          (t3_w),
      .t5_hit        (t5_hit),
      .t5_ppn        (t5_ppn),
      .t5_size       (t5_size),
      .t5_r          (t5_r),
      .t5_w          (t5_w)
  );

  req_ptw_bfm u_ptw (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_valid        (wr_valid),
      .wr_slot         (wr_slot),
      .wr_rsv_valid    (wr_rsv_valid),
      .wr_rsv_walker   (wr_rsv_walker),
      .wr_rsv_release  (wr_rsv_release),
      .wr_rid          (wr_rid),
      .wr_domain       (wr_domain),
      .wr_pasid        (wr_pasid),
      .wr_vpn          (wr_vpn),
      .wr_start_ok     (wr_start_ok),
      .wr_start_ok_extra(wr_start_ok_extra),
      .wa_valid        (wa_valid),
      .wa_slot         (wa_slot),
      .wa_kind         (wa_kind),
      .wa_walker       (wa_walker),
      .wa_status       (wa_status),
      .wa_reason       (wa_reason),
      .wa_ppn          (wa_ppn),
      .wa_size         (wa_size),
      .wa_r            (wa_r),
      .wa_w            (wa_w),
      .ww_any          (ww_any),
      .walker_held     (walker_held),
      .wf_valid        (wf_valid),
      .wf_walker       (wf_walker),
      .dl_valid        (dl_valid),
      .dl_walker       (dl_walker),
      .dl_status       (dl_status),
      .dl_reason       (dl_reason),
      .dl_ppn          (dl_ppn),
      .dl_size         (dl_size),
      .dl_r            (dl_r),
      .dl_w            (dl_w),
      .dl_rewait_others(dl_rewait_others),
      .dl_rid          (dl_rid)
  );

  // reference model state
  typedef struct {
    req_t q;
    longint seq;
    longint t0;
    int gen;
    int slot;
    bit live;
    bit responded;
    bit released;
    bit needs_release;
  } entry_t;

  entry_t entry[TAGS];
  bit tag_busy[TAGS];
  longint tag_hold_until[TAGS];
  longint release_at[TAGS];
  bit release_pending[TAGS];
  int stream_q[RIDS*2][$];
  int rsp_order[$];
  int exp_events[string];
  int seen_events[string];

  longint now = 0;
  bit trace_on;
  initial trace_on = $test$plusargs("trace");
  longint seq = 0;
  int fences_accepted = 0;
  int errors = 0;
  localparam int ERROR_LIMIT = 10;
  int accepted = 0;
  int responded = 0;
  int outstanding = 0;
  int lat_last = -1;
  longint lat_sum = 0;
  int lat_max = 0;
  int events_seen = 0;
  int fences_done = 0;

  // stimulus controls
  bit gen_enable = 0;
  int gen_percent = 70;
  int rsp_ready_percent = 100;
  int release_max = 200;
  int bogus_percent = 2;
  int fence_percent = 0;
  int inv_percent = 0;
  int kind_mix = 1;
  int rid_lo = 0;
  int rid_hi = RIDS - 1;
  req_t directed_q[$];

  function automatic string event_key(input logic [`SK_EVT_TYPE_W-1:0] t,
                                      input logic [`SK_REASON_W-1:0] reason, input req_t q);
    // a request without a pasid is logged with pasid 0
    return $sformatf(
        "%0d/%0h/%0d/%0d/%0h/%0d/%h",
        t,
        reason,
        q.rid,
        q.pasid_valid,
        q.pasid_valid ? q.pasid : '0,
        q.write,
        q.addr
    );
  endfunction

  function automatic void fail(input string msg);
    errors++;
    $error("%0d: %s", now, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_req: stopped after %0d errors", errors);
  endfunction

  function automatic logic [`SK_VA_W-1:0] pick_addr(input int rid);
    logic [`SK_VA_W-1:0] a;
    int region;
    region = $urandom % 4;
    a = 0;
    a[33:32] = region;
    case (region)
      1: a[24:21] = $urandom % 8;
      2: a[31:30] = $urandom % 2;
      default: a[15:12] = $urandom % 12;
    endcase
    a[11:0] = $urandom % 4096;
    if (dte_table[rid].mode == `SK_MODE_PASS && ($urandom % 16) == 0) a[60] = 1;
    return a;
  endfunction

  function automatic req_t random_req();
    req_t q;
    int   k;
    q.rid  = rid_lo + ($urandom % (rid_hi - rid_lo + 1));
    q.addr = pick_addr(q.rid);
    q.len  = 1 + ($urandom % 256);
    if (($urandom % 32) == 0) q.len = 0;
    if (q.addr[11:0] + q.len > 4096 && ($urandom % 4) != 0) q.addr[11:0] = 0;
    q.write = $urandom % 2;
    k = $urandom % 100;
    q.kind = `SK_KIND_UNTRANSLATED;
    if (kind_mix) begin
      if (k < 8) q.kind = `SK_KIND_TRANSLATED;
      else if (k < 16) q.kind = `SK_KIND_ATS;
      else if (k < 18) q.kind = `SK_KIND_RSVD;
    end
    // pages of a gigabyte give the same ats answer only from a walk
    if (q.kind == `SK_KIND_ATS && q.addr[33:32] == 2) q.addr[33:32] = 0;
    q.pasid_valid = 0;
    q.pasid = 0;
    if (dte_table[q.rid].mode == `SK_MODE_S1 || dte_table[q.rid].mode == `SK_MODE_NESTED) begin
      q.pasid_valid = ($urandom % 2) == 1;
      q.pasid = ($urandom % 20 == 0) ? 20'h123 : 20'($urandom % 16);
    end else if (($urandom % 40) == 0) begin
      q.pasid_valid = 1;
      q.pasid = 3;
    end
    return q;
  endfunction

  function automatic int pick_tag();
    int t;
    for (int tries = 0; tries < 64; tries++) begin
      t = $urandom % TAGS;
      if (!tag_busy[t] && tag_hold_until[t] < now) return t;
    end
    for (t = 0; t < TAGS; t++) if (!tag_busy[t] && tag_hold_until[t] < now) return t;
    return -1;
  endfunction

  function automatic bit complete(input entry_t e, input bit dma);
    return e.responded && (!dma || !e.needs_release || e.released);
  endfunction

  // model reset: the block forgets every request and fence
  function automatic void model_reset();
    for (int t = 0; t < TAGS; t++) begin
      tag_busy[t] = 0;
      entry[t].live = 0;
      release_pending[t] = 0;
      tag_hold_until[t] = now + 4;
    end
    for (int k = 0; k < RIDS * 2; k++) stream_q[k].delete();
    rsp_order.delete();
    exp_events.delete();
    seen_events.delete();
    outstanding = 0;
    fences_accepted = 0;
  endfunction

  // request driver
  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      s_req_valid <= 0;
    end else begin
      bit accept;
      accept = s_req_valid && s_req_ready;
      if (accept || !s_req_valid) begin
        s_req_valid <= 0;
        if (directed_q.size() > 0 || (gen_enable && ($urandom % 100) < gen_percent)) begin
          int t;
          t = pick_tag();
          if (t >= 0) begin
            req_t q;
            q = directed_q.size() > 0 ? directed_q.pop_front() : random_req();
            q.tag = t;
            tag_busy[t] = 1;
            drive <= q;
            s_req_valid <= 1;
          end
        end
      end
    end
  end

  // handshake bookkeeping
  bit hs_last;
  logic [`SK_TAG_W-1:0] hs_tag;
  always @(posedge clk) begin
    if (!rst_n) begin
      hs_last <= 0;
    end else begin
      hs_last <= s_req_valid && s_req_ready;
      hs_tag  <= drive.tag;
      if (s_req_valid && s_req_ready) begin
        entry_t e;
        int key;
        e.q = drive;
        e.seq = seq;
        e.t0 = now;
        e.gen = fences_accepted;
        e.slot = -1;
        e.live = 1;
        e.responded = 0;
        e.released = 0;
        e.needs_release = 0;
        entry[drive.tag] = e;
        key = int'(drive.rid) * 2 + ((drive.write && drive.kind != `SK_KIND_ATS) ? 1 : 0);
        stream_q[key].push_back(drive.tag);
        seq <= seq + 1;
        accepted++;
        outstanding++;
      end
      // the request enters the pipeline in the next cycle
      if (hs_last) begin
        if (p1_op != `SK_OP_LOOKUP || p1_rid != entry[hs_tag].q.rid || p1_addr != entry[hs_tag].q.addr)
          fail($sformatf("tag %0d did not enter the pipeline the cycle after its handshake", hs_tag
               ));
        for (int t = 0; t < TAGS; t++)
        if (entry[t].live && !entry[t].responded && entry[t].slot == p1_slot && t != hs_tag &&
              entry[t].seq < entry[hs_tag].seq)
          fail($sformatf("slot %0d given to tag %0d while tag %0d holds it", p1_slot, hs_tag, t));
        entry[hs_tag].slot = p1_slot;
        contained_answer[p1_slot] = 0;
      end
    end
  end

  // response checker
  always @(posedge clk) begin
    if (rst_n) m_rsp_ready <= ($urandom % 100) < rsp_ready_percent;
    else m_rsp_ready <= 0;
    if (rst_n && m_rsp_valid && m_rsp_ready) begin
      int t;
      int key;
      rsp_t x;
      entry_t e;
      t = m_rsp_tag;
      e = entry[t];
      if (!e.live || e.responded) begin
        fail($sformatf("response for tag %0d that is not outstanding", t));
      end else begin
        key = int'(e.q.rid) * 2 + ((e.q.write && e.q.kind != `SK_KIND_ATS) ? 1 : 0);
        if (stream_q[key].size() == 0 || stream_q[key][0] != t)
          fail($sformatf("tag %0d answered out of stream order", t));
        else void'(stream_q[key].pop_front());
        if (e.q.rid == CONTAINED_RID && e.slot >= 0 && contained_answer[e.slot])
          x = contained_rsp(e.q);
        else x = expect_rsp(e.q);
        if (m_rsp_status != x.abort || m_rsp_addr != x.addr || m_rsp_size != x.size ||
            m_rsp_read_ok != x.read_ok || m_rsp_write_ok != x.write_ok)
          fail($sformatf(
               "tag %0d rid %0d kind %0d write %0d addr %h: got status %0d addr %h size %0d r %0d w %0d, expected %0d %h %0d %0d %0d",
               t,
               e.q.rid,
               e.q.kind,
               e.q.write,
               e.q.addr,
               m_rsp_status,
               m_rsp_addr,
               m_rsp_size,
               m_rsp_read_ok,
               m_rsp_write_ok,
               x.abort,
               x.addr,
               x.size,
               x.read_ok,
               x.write_ok
               ));
        if (x.ev_valid) exp_events[event_key(x.ev_type, x.ev_reason, e.q)]++;
        if (x.ev_valid && trace_on)
          $display("%0d expect event %s", now, event_key(x.ev_type, x.ev_reason, e.q));
        lat_last = int'(now - e.t0);
        lat_sum += lat_last;
        if (lat_last > lat_max) lat_max = lat_last;
        e.responded = 1;
        e.needs_release = x.rel;
        rsp_order.push_back(t);
        entry[t] = e;
        responded++;
        outstanding--;
        if (x.rel) begin
          release_pending[t] = 1;
          release_at[t] = now + 1 + ($urandom % release_max);
        end else begin
          entry[t].live = 0;
          tag_busy[t] = 0;
          tag_hold_until[t] = now + 2;
        end
      end
    end
  end

  // releases, late and in any order, with a few for tags not outstanding
  always @(posedge clk) begin
    if (!rst_n) begin
      s_rel_valid <= 0;
    end else begin
      s_rel_valid <= 0;
      begin
        int pick;
        pick = -1;
        for (int t = 0; t < TAGS; t++)
        if (release_pending[t] && release_at[t] <= now && pick < 0) pick = t;
        if (pick >= 0) begin
          release_pending[pick] = 0;
          entry[pick].released = 1;
          entry[pick].live = 0;
          tag_busy[pick] = 0;
          tag_hold_until[pick] = now + 2;
          s_rel_valid <= 1;
          s_rel_tag   <= pick;
        end else if (($urandom % 100) < bogus_percent) begin
          int t;
          t = $urandom % TAGS;
          if (!tag_busy[t]) begin
            tag_hold_until[t] = now + 4;
            s_rel_valid <= 1;
            s_rel_tag   <= t;
          end
        end
      end
    end
  end

  // events
  always @(posedge clk) begin
    if (rst_n && ev_valid) begin
      req_t q;
      q.rid = ev_rid;
      q.pasid_valid = ev_pasid_valid;
      q.pasid = ev_pasid;
      q.write = ev_write;
      q.addr = ev_addr;
      seen_events[event_key(ev_type, ev_reason, q)]++;
      if (trace_on) $display("%0d seen event %s", now, event_key(ev_type, ev_reason, q));
      events_seen++;
    end
  end

  task automatic check_events();
    foreach (exp_events[k]) begin
      int seen_count;
      seen_count = seen_events.exists(k) ? seen_events[k] : 0;
      if (seen_count != exp_events[k])
        fail($sformatf("event %s seen %0d times, expected %0d", k, seen_count, exp_events[k]));
    end
    foreach (seen_events[k]) if (!exp_events.exists(k)) fail($sformatf("unexpected event %s", k));
    exp_events.delete();
    seen_events.delete();
  endtask

  // fences: every older request drained at completion, and the epoch that
  // is entered holds nothing
  bit fence_pending;
  bit fence_request;
  bit fence_is_dma;
  longint fence_seq;
  int fence_ready_for;
  always @(posedge clk) begin
    if (!rst_n) begin
      fn_valid <= 0;
      fence_pending <= 0;
    end else begin
      if (fn_valid && fn_ready) begin
        fn_valid <= 0;
        fence_pending <= 1;
        fence_is_dma <= fn_dma;
        fence_seq <= (s_req_valid && s_req_ready) ? seq + 1 : seq;
        fence_ready_for <= 0;
        for (int t = 0; t < TAGS; t++)
        if (entry[t].live && entry[t].gen <= fences_accepted - 3)
          fail($sformatf("fence entered the epoch of tag %0d", t));
        fences_accepted <= fences_accepted + 1;
      end else if (!fn_valid && !fence_pending && fence_request) begin
        fn_valid <= 1;
        fn_dma   <= 1;
      end else if (!fn_valid && !fence_pending && ($urandom % 1000) < fence_percent) begin
        fn_valid <= 1;
        fn_dma   <= $urandom % 2;
      end
      if (fn_done) begin
        if (!fence_pending) fail("fence done without a fence");
        for (int t = 0; t < TAGS; t++)
        if (entry[t].live && entry[t].seq < fence_seq && !complete(entry[t], fence_is_dma))
          fail($sformatf("fence done while tag %0d is not drained", t));
        fence_pending <= 0;
        fences_done++;
      end else if (fence_pending) begin
        bit drained;
        drained = 1;
        for (int t = 0; t < TAGS; t++)
        if (entry[t].live && entry[t].seq < fence_seq && !complete(entry[t], fence_is_dma))
          drained = 0;
        fence_ready_for <= drained ? fence_ready_for + 1 : 0;
        if (fence_ready_for > 12) fail("fence not done after its epochs drained");
      end
    end
  end

  // invalidation windows
  int inv_left;
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_window <= 0;
      inv_left   <= 0;
    end else if (inv_left > 0) begin
      inv_left <= inv_left - 1;
      if (inv_left == 1) inv_window <= 0;
    end else if (($urandom % 1000) < inv_percent) begin
      inv_window <= 1;
      inv_left   <= 1 + ($urandom % 16);
    end
  end

  // stale marking of walk requests
  logic [7:0] inv_hist;
  logic [7:0] c2_stale_hist;
  always @(posedge clk) begin
    inv_hist <= {inv_hist[6:0], inv_window};
    c2_stale_hist <= {c2_stale_hist[6:0], c2_hit && c2_stale};
    if (rst_n && wr_valid) begin
      bit must;
      bit may;
      must = inv_window || (|inv_hist[3:0]) || c2_stale_hist[2];
      may  = must || inv_hist[4];
      if (must && !wr_stale) fail($sformatf("walk of slot %0d not marked stale", wr_slot));
      if (wr_stale && !may) fail($sformatf("walk of slot %0d marked stale", wr_slot));
    end
  end


  always @(posedge clk) begin
    if (trace_on && rst_n) begin
      if (s_req_valid && s_req_ready)
        $display(
            "%0d req tag %0d rid %0d addr %h w %0d kind %0d pasid %0d/%0h",
            now,
            drive.tag,
            drive.rid,
            drive.addr,
            drive.write,
            drive.kind,
            drive.pasid_valid,
            drive.pasid
        );
      if (p1_op != 0)
        $display(
            "%0d p1 op %0d slot %0d rid %0d cbuf %0d/%0d pasid %0d/%0h",
            now,
            p1_op,
            p1_slot,
            p1_rid,
            p1_cbuf_valid,
            p1_cbuf,
            p1_pasid_valid,
            p1_pasid
        );
      if (c2_hit) $display("%0d c2 hit status %0d", now, c2_status);
      if (t3_hit) $display("%0d t3 hit", now);
      if (t5_hit) $display("%0d t5 hit", now);
      if (cm_valid) $display("%0d cm slot %0d rid %0d", now, cm_slot, cm_rid);
      if (cm_ack_valid)
        $display(
            "%0d cm ack slot %0d accept %0d buf %0d done %0d",
            now,
            cm_ack_slot,
            cm_ack_accept,
            cm_ack_buf,
            cm_ack_done
        );
      if (cd_valid) $display("%0d cd buf %0d", now, cd_buf);
      if (crel_valid) $display("%0d crel buf %0d", now, crel_buf);
      if (wr_valid)
        $display(
            "%0d wr slot %0d rsv %0d/%0d stale %0d",
            now,
            wr_slot,
            wr_rsv_valid,
            wr_rsv_walker,
            wr_stale
        );
      if (wr_rsv_release)
        $display(
            "%0d rsv release %0d",
            now,
            wr_rsv_walker
        );
      if (wa_valid)
        $display("%0d wa slot %0d kind %0d walker %0d", now, wa_slot, wa_kind, wa_walker);
      if (wf_valid) $display("%0d wf walker %0d", now, wf_walker);
      if (dl_valid)
        $display(
            "%0d dl walker %0d status %0d rewait %0d", now, dl_walker, dl_status, dl_rewait_others
        );
      if (m_rsp_valid && m_rsp_ready)
        $display("%0d rsp tag %0d status %0d addr %h", now, m_rsp_tag, m_rsp_status, m_rsp_addr);
      if (ev_valid)
        $display(
            "%0d ev type %0d reason %0h rid %0d pasid %0d/%0h grant %h",
            now,
            ev_type,
            ev_reason,
            ev_rid,
            ev_pasid_valid,
            ev_pasid,
            u_dut.u_table.ev_grant
        );
    end
  end

  // stimulus
  task automatic cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle(input int limit);
    int waited;
    waited = 0;
    while ((outstanding > 0 || directed_q.size() > 0 || s_req_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (outstanding > 0) fail($sformatf("%0d requests still outstanding", outstanding));
  endtask

  task automatic wait_released(input int limit);
    int waited;
    bit busy;
    waited = 0;
    do begin
      busy = 0;
      for (int t = 0; t < TAGS; t++) if (release_pending[t]) busy = 1;
      if (busy) @(posedge clk);
      waited++;
    end while (busy && waited < limit);
    cycles(8);
  endtask

  task automatic do_reset(input int n);
    rst_n <= 0;
    cycles(n);
    model_reset();
    rst_n <= 1;
  endtask

  // one request, returning its latency
  task automatic single(input req_t q, output int latency);
    int base;
    base = responded;
    directed_q.push_back(q);
    while (responded == base) @(posedge clk);
    latency = lat_last;
    cycles(4);
  endtask

  function automatic req_t plain(input int rid, input logic [`SK_VA_W-1:0] addr, input bit write);
    req_t q;
    q.rid = rid;
    q.addr = addr;
    q.len = 64;
    q.write = write;
    q.kind = `SK_KIND_UNTRANSLATED;
    q.pasid_valid = 0;
    q.pasid = 0;
    return q;
  endfunction

  // a page of the requester that translates and allows both directions
  function automatic logic [`SK_VA_W-1:0] good_page(input int rid, input int skip);
    logic [`SK_VA_W-1:0] a;
    map_t m;
    for (int p = 0; p < 4096; p++) begin
      a = {44'd0, 8'(p), 12'h040};
      m = translate(dte_table[rid].domain, 0, a);
      if (m.status == `SK_ST_OK && m.r && m.w) begin
        if (skip == 0) return a;
        skip--;
      end
    end
    return 0;
  endfunction

  task automatic test_latency();
    int lat;
    logic [`SK_VA_W-1:0] a;
    $display("latency: micro-tlb and iotlb hits, translated request");
    u_ctx.evict_percent = 0;
    u_tlb.mnt_percent = 0;
    rsp_ready_percent = 100;
    a = good_page(0, 0);
    u_tlb.force_where = 1;
    single(plain(0, a, 0), lat);
    for (int i = 0; i < 4; i++) begin
      single(plain(0, a, i % 2), lat);
      if (lat != 4) fail($sformatf("micro-tlb hit latency %0d, expected 4", lat));
    end
    $display("FIGURE req_hit_latency_utlb %0d limit 4", lat);
    u_tlb.force_where = 2;
    for (int i = 0; i < 4; i++) begin
      single(plain(0, a, i % 2), lat);
      if (lat != 6) fail($sformatf("iotlb hit latency %0d, expected 6", lat));
    end
    $display("FIGURE req_hit_latency_iotlb %0d limit 7", lat);
    u_tlb.force_where = 3;
    single(plain(0, a, 0), lat);
    $display("latency: walk %0d cycles", lat);
    wait_idle(2000);
    u_tlb.force_where   = 0;
    u_ctx.evict_percent = 2;
    u_tlb.mnt_percent   = 3;
  endtask

  // a hit behind a miss of its stream parks, and parked results of several
  // streams leave oldest first
  task automatic test_parking();
    int lat;
    int order[$];
    int base;
    logic [`SK_VA_W-1:0] a;
    logic [`SK_VA_W-1:0] b;
    $display("parking: hits behind a miss, joined walk to three streams");
    u_ctx.evict_percent = 0;
    u_tlb.mnt_percent = 0;
    a = good_page(4, 0);
    b = good_page(4, 1);
    u_tlb.force_where = 1;
    single(plain(4, a, 0), lat);
    single(plain(5, a, 0), lat);
    u_ptw.walk_min = 60;
    u_ptw.walk_max = 1;
    u_ptw.result_percent = 0;
    u_tlb.miss_page = b;
    directed_q.push_back(plain(4, b, 0));
    cycles(2);
    base = responded;
    directed_q.push_back(plain(4, a, 0));
    directed_q.push_back(plain(4, a, 0));
    cycles(30);
    if (responded != base) fail("a hit passed the miss of its own stream");
    wait_idle(400);
    // three streams joined on one walk, answered while the port is held
    u_tlb.force_where = 3;
    rsp_ready_percent = 0;
    b = good_page(4, 2);
    directed_q.push_back(plain(4, b, 0));
    directed_q.push_back(plain(5, b, 0));
    directed_q.push_back(plain(4, b, 1));
    cycles(120);
    base = responded;
    rsp_ready_percent = 100;
    wait_idle(400);
    if (responded - base != 3) fail("joined walk did not answer three requests");
    else if (entry[rsp_order[$-2]].seq > entry[rsp_order[$-1]].seq ||
             entry[rsp_order[$-1]].seq > entry[rsp_order[$]].seq)
      fail("parked results did not leave oldest first");
    u_ptw.walk_min = 3;
    u_ptw.walk_max = 40;
    u_ptw.result_percent = 10;
    u_tlb.force_where = 0;
    u_tlb.miss_page = '1;
    u_ctx.evict_percent = 2;
    u_tlb.mnt_percent = 3;
  endtask

  // a walk of a contained requester is cut, and the joined slot of another
  // requester waits for a walker again and walks on its own
  task automatic test_containment();
    int lat;
    int cut_before;
    logic [`SK_VA_W-1:0] a;
    $display("containment: joined walk cut, other requester walks again");
    u_ctx.evict_percent = 0;
    u_tlb.mnt_percent = 0;
    u_tlb.force_where = 3;
    u_ptw.result_percent = 0;
    a = good_page(12, 0);
    single(plain(12, good_page(12, 1), 0), lat);
    single(plain(13, good_page(12, 1), 0), lat);
    u_ptw.walk_min = 80;
    u_ptw.walk_max = 1;
    cut_before = u_ptw.cut;
    directed_q.push_back(plain(12, a, 0));
    directed_q.push_back(plain(13, a, 0));
    cycles(20);
    u_ptw.contain_at = u_ptw.now + 20;
    u_ptw.contain_until = u_ptw.now + 200;
    wait_idle(1000);
    if (u_ptw.cut == cut_before) fail("no walk was cut");
    u_ptw.walk_min = 3;
    u_ptw.walk_max = 40;
    u_ptw.result_percent = 10;
    u_tlb.force_where = 0;
    u_ctx.evict_percent = 2;
    u_tlb.mnt_percent = 3;
  endtask

  // all-hit traffic from two requesters with the port always ready
  task automatic test_throughput();
    int start_count;
    longint start_time;
    int lat;
    real rate;
    $display("throughput: all hits");
    u_ctx.evict_percent = 0;
    u_tlb.mnt_percent   = 0;
    u_tlb.force_where   = 4;
    rsp_ready_percent   = 100;
    single(plain(0, good_page(0, 0), 0), lat);
    single(plain(1, good_page(1, 0), 0), lat);
    for (int i = 0; i < 3000; i++) begin
      req_t q;
      q = plain(i % 2, good_page(i % 2, i % 8), (i / 2) % 2);
      if (!dte_table[i%2].r && !q.write) q.write = 1;
      if (!dte_table[i%2].w && q.write) q.write = 0;
      directed_q.push_back(q);
    end
    cycles(200);
    start_count = responded;
    start_time  = now;
    cycles(2000);
    rate = real'(responded - start_count) / real'(now - start_time);
    $display("FIGURE req_throughput_all_hit %0.3f limit 0.95", rate);
    if (rate < 0.95) fail($sformatf("all-hit throughput %0.3f below 0.95", rate));
    wait_idle(5000);
    u_tlb.force_where   = 0;
    u_ctx.evict_percent = 2;
    u_tlb.mnt_percent   = 3;
  endtask

  task automatic test_random(input int n, input int ready_percent);
    int target;
    $display("random: %0d requests, response port ready %0d%%", n, ready_percent);
    rsp_ready_percent = ready_percent;
    fence_percent = 20;
    inv_percent = 10;
    target = accepted + n;
    gen_enable = 1;
    while (accepted < target) @(posedge clk);
    gen_enable = 0;
    wait_idle(20000);
    fence_percent = 0;
    inv_percent   = 0;
  endtask

  task automatic drain_and_fence();
    wait_idle(20000);
    wait_released(2000);
    while (fence_pending || fn_valid) @(posedge clk);
    fence_request = 1;
    @(posedge clk);
    while (!(fn_valid && fn_ready)) @(posedge clk);
    fence_request = 0;
    @(posedge clk);
    while (fence_pending) @(posedge clk);
    cycles(200);
    check_events();
  endtask

  initial begin
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    else seed = $urandom;
    build_world(seed);
    $display("world seed %0d", seed);
    cfg_te = 1;
    fence_request = 0;
    for (int t = 0; t < TAGS; t++) tag_hold_until[t] = 0;
    rst_n = 0;
    cycles(8);
    rst_n <= 1;
    cycles(4);

    test_latency();
    test_parking();
    drain_and_fence();
    test_throughput();
    drain_and_fence();

    test_random(3000, 100);
    drain_and_fence();
    test_random(2000, 40);
    drain_and_fence();

    test_containment();
    drain_and_fence();

    // containment of one requester during traffic
    u_ptw.contain_at = u_ptw.now + 500;
    u_ptw.contain_until = u_ptw.now + 1500;
    test_random(2000, 80);
    drain_and_fence();

    // long walks: misses wait for walkers
    $display("long walks");
    u_ptw.walk_min = 100;
    u_ptw.walk_max = 200;
    u_tlb.force_where = 3;
    test_random(800, 90);
    drain_and_fence();
    u_ptw.walk_min = 3;
    u_ptw.walk_max = 40;
    u_tlb.force_where = 0;

    // translation off: everything aborts without an event
    $display("translation off");
    cfg_te = 0;
    te = 0;
    test_random(200, 100);
    drain_and_fence();
    cfg_te = 1;
    te = 1;

    // reset in mid-traffic, then traffic from the first cycle after it
    $display("reset under traffic");
    rsp_ready_percent = 60;
    gen_enable = 1;
    fence_percent = 20;
    cycles(700);
    do_reset(5);
    cycles(300);
    gen_enable = 0;
    wait_idle(20000);
    drain_and_fence();

    $display("accepted %0d responded %0d events %0d fences %0d, mean latency %0d, max %0d",
             accepted, responded, events_seen, fences_done,
             lat_sum / (responded > 0 ? responded : 1), lat_max);
    $display(
        "ctx misses %0d refusals %0d replays %0d, ptw starts %0d joins %0d waits %0d results %0d contained %0d cut %0d releases %0d",
        u_ctx.misses, u_ctx.refusals, u_ctx.replays, u_ptw.starts, u_ptw.joins, u_ptw.waits,
        u_ptw.results, u_ptw.contained, u_ptw.cut, u_ptw.spare_releases);
    if (errors == 0) $display("TEST PASSED req");
    else $error("TEST FAILED req: %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $error("timeout");
    $finish;
  end

endmodule
