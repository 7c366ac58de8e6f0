`include "sk_defs.vh"

module tb_ptw;
  import tb_ptw_pkg::*;

  localparam int SLOTS = 64;
  localparam int WALKERS = 8;

  // slot states
  localparam int S_FREE = 0;
  localparam int S_ASK = 1;
  localparam int S_WALK = 2;
  localparam int S_WAITQ = 3;
  localparam int S_REPLAY = 4;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  logic wr_valid = 1'b0;
  logic [`SK_SLOT_W-1:0] wr_slot = '0;
  logic wr_rsv_valid = 1'b0;
  logic [`SK_WALKER_W-1:0] wr_rsv_walker = '0;
  logic wr_rsv_release = 1'b0;
  logic [`SK_RID_W-1:0] wr_rid = '0;
  logic [`SK_DOM_W-1:0] wr_domain = '0;
  logic [`SK_MODE_W-1:0] wr_mode = '0;
  logic [`SK_PASID_W-1:0] wr_pasid = '0;
  logic [`SK_VPN_W-1:0] wr_vpn = '0;
  logic [`SK_PPN_W-1:0] wr_s2_root = '0;
  logic [`SK_DEPTH_W-1:0] wr_s2_depth = '0;
  logic [`SK_PPN_W-1:0] wr_pt_ptr = '0;
  logic wr_stale = 1'b0;
  logic wa_valid;
  logic [`SK_SLOT_W-1:0] wa_slot;
  logic [`SK_WACK_W-1:0] wa_kind;
  logic [`SK_WALKER_W-1:0] wa_walker;
  logic [`SK_ST_W-1:0] wa_status;
  logic [`SK_REASON_W-1:0] wa_reason;
  logic [`SK_PPN_W-1:0] wa_ppn;
  logic [`SK_SIZE_W-1:0] wa_size;
  logic wa_r;
  logic wa_w;
  logic ww_any = 1'b0;
  logic wr_start_ok = 1'b1;
  logic wr_start_ok_extra = 1'b1;
  logic [`SK_WALKERS-1:0] walker_held;
  logic wf_valid;
  logic [`SK_WALKER_W-1:0] wf_walker;
  logic dl_valid;
  logic [`SK_WALKER_W-1:0] dl_walker;
  logic [`SK_ST_W-1:0] dl_status;
  logic [`SK_REASON_W-1:0] dl_reason;
  logic [`SK_PPN_W-1:0] dl_ppn;
  logic [`SK_SIZE_W-1:0] dl_size;
  logic dl_r;
  logic dl_w;
  logic dl_rewait_others;
  logic [`SK_RID_W-1:0] dl_rid;
  logic fl_valid;
  logic fl_ready = 1'b0;
  logic [`SK_WALKER_W-1:0] fl_walker;
  logic [`SK_DOM_W-1:0] fl_domain;
  logic [`SK_PASID_W-1:0] fl_pasid;
  logic fl_s1;
  logic fl_s2;
  logic [`SK_VPN_W-1:0] fl_vpn;
  logic [`SK_SIZE_W-1:0] fl_size;
  logic [`SK_PPN_W-1:0] fl_ppn;
  logic fl_r;
  logic fl_w;
  logic fp_valid = 1'b0;
  logic [`SK_WALKER_W-1:0] fp_walker = '0;
  logic pc_req_valid;
  logic pc_req_ready = 1'b0;
  logic [`SK_WALKER_W-1:0] pc_req_walker;
  logic [`SK_RID_W-1:0] pc_req_rid;
  logic [`SK_DOM_W-1:0] pc_req_domain;
  logic [`SK_PASID_W-1:0] pc_req_pasid;
  logic [`SK_PPN_W-1:0] pc_req_pt_ptr;
  logic pc_rsp_valid = 1'b0;
  logic [`SK_WALKER_W-1:0] pc_rsp_walker = '0;
  logic [`SK_ST_W-1:0] pc_rsp_status = '0;
  logic [`SK_REASON_W-1:0] pc_rsp_reason = '0;
  logic [`SK_PPN_W-1:0] pc_rsp_root = '0;
  logic [`SK_DEPTH_W-1:0] pc_rsp_depth = '0;
  logic pc_rsp_root_spa_valid = 1'b0;
  logic [`SK_PPN_W-1:0] pc_rsp_root_spa = '0;
  logic pc_upd_valid;
  logic [`SK_RID_W-1:0] pc_upd_rid;
  logic [`SK_PASID_W-1:0] pc_upd_pasid;
  logic [`SK_PPN_W-1:0] pc_upd_root_spa;
  logic inv_valid = 1'b0;
  logic [`SK_INV_W-1:0] inv_type = '0;
  logic [`SK_RID_W-1:0] inv_rid = '0;
  logic [`SK_DOM_W-1:0] inv_domain = '0;
  logic inv_stage2 = 1'b0;
  logic inv_done;
  logic m_ar_valid;
  logic m_ar_ready;
  logic [`SK_AXI_ID_W-1:0] m_ar_id;
  logic [`SK_AXI_ADDR_W-1:0] m_ar_addr;
  logic [1:0] m_ar_len;
  logic mr_valid;
  logic [`SK_AXI_ID_W-1:0] mr_id;
  logic [`SK_AXI_DATA_W-1:0] mr_data;
  logic [1:0] mr_resp;
  logic mr_last;
  logic [`SK_REASON_W-1:0] cfg_contain_thresh = 8'd0;
  logic st_contain_valid;
  logic [`SK_RID_W-1:0] st_contain_rid;

  sk_ptw dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .wr_valid             (wr_valid),
      .wr_slot              (wr_slot),
      .wr_rsv_valid         (wr_rsv_valid),
      .wr_rsv_walker        (wr_rsv_walker),
      .wr_rsv_release       (wr_rsv_release),
      .wr_rid               (wr_rid),
      .wr_domain            (wr_domain),
      .wr_mode              (wr_mode),
      .wr_pasid             (wr_pasid),
      .wr_vpn               (wr_vpn),
      .wr_s2_root           (wr_s2_root),
      .wr_s2_depth          (wr_s2_depth),
      .wr_pt_ptr            (wr_pt_ptr),
      .wr_stale             (wr_stale),
      .wr_start_ok          (wr_start_ok),
      .wr_start_ok_extra    (wr_start_ok_extra),
      .wa_valid             (wa_valid),
      .wa_slot              (wa_slot),
      .wa_kind              (wa_kind),
      .wa_walker            (wa_walker),
      .wa_status            (wa_status),
      .wa_reason            (wa_reason),
      .wa_ppn               (wa_ppn),
      .wa_size              (wa_size),
      .wa_r                 (wa_r),
      .wa_w                 (wa_w),
      .ww_any               (ww_any),
      .walker_held          (walker_held),
      .wf_valid             (wf_valid),
      .wf_walker            (wf_walker),
      .dl_valid             (dl_valid),
      .dl_walker            (dl_walker),
      .dl_status            (dl_status),
      .dl_reason            (dl_reason),
      .dl_ppn               (dl_ppn),
      .dl_size              (dl_size),
      .dl_r                 (dl_r),
      .dl_w                 (dl_w),
      .dl_rewait_others     (dl_rewait_others),
      .dl_rid               (dl_rid),
      .fl_valid             (fl_valid),
      .fl_ready             (fl_ready),
      .fl_walker            (fl_walker),
      .fl_domain            (fl_domain),
      .fl_pasid             (fl_pasid),
      .fl_s1                (fl_s1),
      .fl_s2                (fl_s2),
      .fl_vpn               (fl_vpn),
      .fl_size              (fl_size),
      .fl_ppn               (fl_ppn),
      .fl_r                 (fl_r),
      .fl_w                 (fl_w),
      .fp_valid             (fp_valid),
      .fp_walker            (fp_walker),
      .pc_req_valid         (pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (pc_req_walker),
      .pc_req_rid           (pc_req_rid),
      .pc_req_domain        (pc_req_domain),
      .pc_req_pasid         (pc_req_pasid),
      .pc_req_pt_ptr        (pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (pc_upd_valid),
      .pc_upd_rid           (pc_upd_rid),
      .pc_upd_pasid         (pc_upd_pasid),
      .pc_upd_root_spa      (pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_type             (inv_type),
      .inv_rid              (inv_rid),
      .inv_domain           (inv_domain),
      .inv_stage2           (inv_stage2),
      .inv_done             (inv_done),
      .m_ar_valid           (m_ar_valid),
      .m_ar_ready           (m_ar_ready),
      .m_ar_id              (m_ar_id),
      .m_ar_addr            (m_ar_addr),
      .m_ar_len             (m_ar_len),
      .mr_valid             (mr_valid),
      .mr_id                (mr_id),
      .mr_data              (mr_data),
      .mr_resp              (mr_resp),
      .mr_last              (mr_last),
      .cfg_contain_thresh   (cfg_contain_thresh),
      .st_contain_valid     (st_contain_valid),
      .st_contain_rid       (st_contain_rid)
  );

  tb_ptw_mem u_mem (
      .clk     (clk),
      .rst_n   (rst_n),
      .ar_valid(m_ar_valid),
      .ar_ready(m_ar_ready),
      .ar_id   (m_ar_id),
      .ar_addr (m_ar_addr),
      .ar_len  (m_ar_len),
      .r_valid (mr_valid),
      .r_id    (mr_id),
      .r_data  (mr_data),
      .r_resp  (mr_resp),
      .r_last  (mr_last)
  );

  // configuration
  typedef struct {
    bit [15:0] domain;
    bit [2:0]  mode;
    bit [39:0] pt_ptr;
  } rid_cfg_t;

  typedef struct {
    bit [39:0] root;
    int        depth;
    bit        bad;
  } ctx_cfg_t;

  rid_cfg_t        rid_cfg  [int];
  bit       [39:0] dom_root [int];
  int              dom_depth[int];
  ctx_cfg_t        ctx_cfg  [longint];

  function automatic longint ctx_key(bit [15:0] domain, bit [19:0] pasid);
    return {28'h0, domain, pasid};
  endfunction

  // requests
  typedef struct {
    int        rid;
    bit [19:0] pasid;
    bit [51:0] vpn;
    bit        stale;
  } req_t;

  typedef struct {
    int        state;
    int        rid;
    bit [15:0] domain;
    bit [2:0]  mode;
    bit [19:0] pasid;
    bit [51:0] vpn;
    bit        stale;
    result_t   exp;
    int        exp_reads;
    result_t   old;
    bit        old_ok;
    int        walker;
    longint    age;
  } slot_t;

  typedef struct {
    bit        busy;
    bit        delivered;
    bit        stale;
    bit        fill_sent;
    bit [15:0] domain;
    bit [2:0]  mode;
    bit [19:0] pasid;
    bit [51:0] vpn;
    int        rid;
    result_t   exp;
    int        exp_reads;
    result_t   old;
    bit        old_ok;
    int        reads;
  } walker_t;

  typedef struct {
    bit [15:0] domain;
    bit [51:0] vpn;
    int        reads;
  } walk_log_t;

  typedef struct {
    int     slot;
    int     walker;
    longint due;
  } replay_t;

  typedef struct {
    int        walker;
    longint    due;
    bit [2:0]  st;
    bit [7:0]  reason;
    bit [39:0] root;
    int        depth;
    bit        spa_valid;
    bit [39:0] spa;
  } ctx_rsp_t;

  typedef struct {
    int     walker;
    longint due;
  } fp_t;

  req_t     issue_q                [      $];
  slot_t    slots                  [  SLOTS];
  walker_t  wk                     [WALKERS];
  int       waitq                  [      $];
  replay_t  replays                [      $];
  ctx_rsp_t ctx_q                  [      $];
  fp_t      fp_q                   [      $];
  walk_log_t walk_log              [      $];
  bit       contained_now          [int];
  bit       contained_ever         [int];
  int       fault_run              [int];

  longint   cycle = 0;
  longint   age_count = 0;
  int       errors = 0;
  localparam int ERROR_LIMIT = 10;
  int       checks = 0;
  int       issue_gap_pct = 0;
  int       release_pct = 0;
  int       spa_pct = 50;
  int       fl_ready_pct = 70;
  int       pc_ready_pct = 70;
  bit       expect_exact_reads = 0;
  int       inv_dones = 0;
  int       stat_kind              [      8];
  int       stat_status            [      8];
  int       stat_walks = 0;
  int       stat_max_reads = 0;
  int       stat_rewait = 0;

  // a table change raced against its invalidation, where requests presented before the
  // window closes may see the old tables
  result_t  race_old               [bit [51:0]];
  bit       race_armed = 0;
  bit       race_window_seen = 0;
  bit       race_closed = 0;
  int       race_clear_probes = 0;
  int       race_old_taken = 0;
  int       race_new_after = 0;
  int       race_pend_drops = 0;

  bit       prev_wr_valid = 0;
  int       prev_wr_slot = 0;
  bit       prev_wr_rsv = 0;
  int       prev_rsv_walker = 0;
  bit       prev_inv = 0;
  bit       hold_wr = 0;
  bit       st_seen_valid = 0;
  int       st_seen_rid = 0;

  function automatic void fail(string msg);
    errors++;
    $error("%0d: %s", cycle, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_ptw: stopped after %0d errors", errors);
  endfunction

  function automatic bit same_result(result_t a, result_t b);
    if (a.status != b.status || a.reason != b.reason) return 0;
    if (a.status != `SK_ST_OK) return 1;
    return a.ppn == b.ppn && a.size == b.size && a.r == b.r && a.w == b.w;
  endfunction

  function automatic string show(result_t a);
    return $sformatf("st %0d rs %02h ppn %h size %0d r %0d w %0d", a.status, a.reason, a.ppn,
                     a.size, a.r, a.w);
  endfunction

  function automatic result_t expected(int rid, bit [19:0] pasid, bit [51:0] vpn, output int reads);
    rid_cfg_t c;
    ctx_cfg_t x;
    result_t  res;
    c = rid_cfg[rid];
    reads = 0;
    if (c.mode != `SK_MODE_S2) begin
      x = ctx_cfg[ctx_key(c.domain, pasid)];
      if (x.bad) begin
        res = '0;
        res.status = `SK_ST_INVALID_DTE;
        res.reason = `SK_IDE_PASID_NOT_VALID;
        return res;
      end
      return ref_walk(c.mode, vpn, dom_root[c.domain], dom_depth[c.domain], x.root, x.depth, reads);
    end
    return ref_walk(c.mode, vpn, dom_root[c.domain], dom_depth[c.domain], 40'h0, 1, reads);
  endfunction

  function automatic int free_slot();
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[s].state == S_FREE) return s;
    end
    return -1;
  endfunction

  function automatic void enqueue_wait(int s);
    int pos;
    pos = waitq.size();
    for (int i = 0; i < waitq.size(); i++) begin
      if (slots[waitq[i]].age > slots[s].age) begin
        pos = i;
        break;
      end
    end
    waitq.insert(pos, s);
    slots[s].state = S_WAITQ;
  endfunction

  function automatic void finish_slot(int s, result_t got, string how);
    checks++;
    stat_status[got.status]++;
    if (slots[s].old_ok && !same_result(got, slots[s].exp) && same_result(got, slots[s].old)) begin
      race_old_taken++;
    end else if (!same_result(got, slots[s].exp)) begin
      fail($sformatf(
           "slot %0d rid %0d vpn %h %s: got %s expected %s",
           s,
           slots[s].rid,
           slots[s].vpn,
           how,
           show(
               got
           ),
           show(
               slots[s].exp
           )
           ));
    end
    if (race_old.exists(slots[s].vpn) && !slots[s].old_ok) race_new_after++;
    slots[s].state = S_FREE;
  endfunction

  function automatic bit walker_free_for_start(int w);
    if (!wk[w].busy) return 1;
    return wk[w].delivered && !wk[w].fill_sent;
  endfunction

  // answers
  function automatic void take_answer();
    int s;
    int w;
    result_t got;
    s = wa_slot;
    w = wa_walker;
    stat_kind[wa_kind]++;
    if (slots[s].state != S_ASK) fail($sformatf("answer for slot %0d not asking", s));
    // presented after the window closed, so only the new tables count
    if (race_closed || (race_window_seen && !inv_valid)) slots[s].old_ok = 0;
    if (slots[s].stale && (wa_kind == `SK_WACK_JOIN || wa_kind == `SK_WACK_RESULT)) begin
      fail($sformatf("stale request of slot %0d took kind %0d", s, wa_kind));
    end
    // no test here keeps misses coming long enough to defer a containment-bit read
    if (contained_now.exists(slots[s].rid) && wa_kind != `SK_WACK_CONTAINED) begin
      fail($sformatf("contained rid %0d got kind %0d", slots[s].rid, wa_kind));
    end
    case (wa_kind)
      `SK_WACK_START: begin
        if (prev_wr_rsv && w != prev_rsv_walker) fail("reserved replay started another walker");
        if (!walker_free_for_start(w)) fail($sformatf("start on busy walker %0d", w));
        wk[w] = '{
            busy: 1,
            delivered: 0,
            stale: slots[s].stale | inv_valid | prev_inv,
            fill_sent: 0,
            domain: slots[s].domain,
            mode: slots[s].mode,
            pasid: slots[s].pasid,
            vpn: slots[s].vpn,
            rid: slots[s].rid,
            exp: slots[s].exp,
            exp_reads: slots[s].exp_reads,
            old: slots[s].old,
            old_ok: slots[s].old_ok,
            reads: 0
        };
        slots[s].state = S_WALK;
        slots[s].walker = w;
        stat_walks++;
      end
      `SK_WACK_JOIN: begin
        if (!wk[w].busy || wk[w].delivered || wk[w].domain != slots[s].domain ||
            wk[w].pasid != slots[s].pasid || wk[w].vpn != slots[s].vpn ||
            wk[w].mode != slots[s].mode) begin
          fail($sformatf("slot %0d joined walker %0d that does not walk its page", s, w));
        end
        slots[s].state  = S_WALK;
        slots[s].walker = w;
      end
      `SK_WACK_RESULT: begin
        if (wk[w].vpn != slots[s].vpn || wk[w].domain != slots[s].domain) begin
          fail($sformatf("slot %0d took a result from walker %0d of another page", s, w));
        end
        got = '{
            status: wa_status,
            reason: wa_reason,
            ppn: wa_ppn,
            size: wa_size,
            r: wa_r,
            w: wa_w
        };
        finish_slot(s, got, "result");
      end
      `SK_WACK_WAIT: begin
        enqueue_wait(s);
      end
      `SK_WACK_CONTAINED: begin
        if (!contained_now.exists(slots[s].rid))
          fail($sformatf("rid %0d contained early", slots[s].rid));
        if (wa_status != `SK_ST_PAGE_FAULT || wa_reason != `SK_PF_CONTAINED)
          fail("contained answer fields");
        slots[s].state = S_FREE;
        checks++;
      end
      default: fail($sformatf("answer kind %0d", wa_kind));
    endcase
  endfunction

  // deliveries
  function automatic void take_delivery();
    int w;
    result_t got;
    w   = dl_walker;
    got = '{status: dl_status, reason: dl_reason, ppn: dl_ppn, size: dl_size, r: dl_r, w: dl_w};
    if (!wk[w].busy || wk[w].delivered) fail($sformatf("delivery from idle walker %0d", w));
    if (dl_rewait_others) begin
      stat_rewait++;
      if (!contained_ever.exists(dl_rid))
        fail($sformatf("walk of rid %0d cut without containment", dl_rid));
      if (dl_rid != wk[w].rid) fail("cut delivery names another rid");
      if (dl_status != `SK_ST_PAGE_FAULT || dl_reason != `SK_PF_CONTAINED)
        fail("cut delivery fields");
    end else begin
      if (!same_result(got, wk[w].exp) && !(wk[w].old_ok && same_result(got, wk[w].old))) begin
        fail($sformatf(
             "walker %0d vpn %h delivered %s expected %s", w, wk[w].vpn, show(got), show(wk[w].exp)
             ));
      end
      if (wk[w].reads > wk[w].exp_reads) begin
        fail($sformatf(
             "walker %0d made %0d reads, the reference %0d", w, wk[w].reads, wk[w].exp_reads));
      end
      if (expect_exact_reads)
        $display(
            "deepest walk: %0d reads, %0d without the walk cache", wk[w].reads, wk[w].exp_reads
        );
      if (expect_exact_reads && wk[w].exp_reads != 48) begin
        fail($sformatf("the deepest image needs %0d reads, not 48", wk[w].exp_reads));
      end
      if (!fault_run.exists(wk[w].rid)) fault_run[wk[w].rid] = 0;
      if (dl_status == `SK_ST_PAGE_FAULT) fault_run[wk[w].rid]++;
      else if (dl_status == `SK_ST_OK) fault_run[wk[w].rid] = 0;
    end
    if (wk[w].reads > 48) fail($sformatf("walker %0d made %0d reads", w, wk[w].reads));
    walk_log.push_back('{domain: wk[w].domain, vpn: wk[w].vpn, reads: wk[w].reads});
    if (wk[w].reads > stat_max_reads) stat_max_reads = wk[w].reads;
    wk[w].delivered = 1;
    for (int s = 0; s < SLOTS; s++) begin
      if (slots[s].state == S_WALK && slots[s].walker == w) begin
        if (dl_rewait_others && slots[s].rid != dl_rid) begin
          enqueue_wait(s);
        end else if (dl_rewait_others) begin
          slots[s].state = S_FREE;
          checks++;
        end else begin
          finish_slot(s, got, "delivery");
        end
      end
    end
  endfunction

  function automatic void take_fill();
    int w;
    w = fl_walker;
    checks++;
    if (!wk[w].busy || !wk[w].delivered) fail($sformatf("fill from walker %0d before delivery", w));
    if (wk[w].stale) fail($sformatf("fill from stale walker %0d", w));
    if (wk[w].exp.status != `SK_ST_OK) fail("fill from a faulted walk");
    if (fl_domain != wk[w].domain || fl_pasid != wk[w].pasid || fl_vpn != wk[w].vpn)
      fail("fill key");
    if (fl_ppn != wk[w].exp.ppn || fl_size != wk[w].exp.size || fl_r != wk[w].exp.r ||
        fl_w != wk[w].exp.w) begin
      fail("fill fields");
    end
    if (fl_s1 != (wk[w].mode != `SK_MODE_S2) || fl_s2 != (wk[w].mode != `SK_MODE_S1))
      fail("fill kind");
    wk[w].fill_sent = 1;
    fp_q.push_back('{walker: w, due: cycle + 1 + ($urandom % 12)});
  endfunction

  function automatic void take_ctx_request();
    ctx_rsp_t r;
    rid_cfg_t c;
    ctx_cfg_t x;
    int w;
    w = pc_req_walker;
    c = rid_cfg[pc_req_rid];
    if (!wk[w].busy || wk[w].rid != pc_req_rid || wk[w].pasid != pc_req_pasid)
      fail("context request fields");
    if (pc_req_domain != c.domain || pc_req_pt_ptr != c.pt_ptr) fail("context request fields");
    x = ctx_cfg[ctx_key(c.domain, pc_req_pasid)];
    r.walker = w;
    r.due = cycle + 1 + ($urandom % 15);
    r.st = x.bad ? `SK_ST_INVALID_DTE : `SK_ST_OK;
    r.reason = x.bad ? `SK_IDE_PASID_NOT_VALID : 8'h00;
    r.root = x.root;
    r.depth = x.depth;
    r.spa_valid = 0;
    r.spa = 0;
    if (c.mode == `SK_MODE_NESTED && ($urandom % 100) < spa_pct) begin
      step_t t;
      t = s2_table(dom_root[c.domain], dom_depth[c.domain], x.root);
      if (t.status == `SK_ST_OK) begin
        r.spa_valid = 1;
        r.spa = t.ppn;
      end
    end
    ctx_q.push_back(r);
  endfunction

  function automatic void check_ctx_update();
    rid_cfg_t c;
    ctx_cfg_t x;
    step_t t;
    checks++;
    c = rid_cfg[pc_upd_rid];
    x = ctx_cfg[ctx_key(c.domain, pc_upd_pasid)];
    t = s2_table(dom_root[c.domain], dom_depth[c.domain], x.root);
    if (c.mode != `SK_MODE_NESTED || t.status != `SK_ST_OK || t.ppn != pc_upd_root_spa) begin
      fail($sformatf("context update rid %0d root %h", pc_upd_rid, pc_upd_root_spa));
    end
  endfunction

  // one cycle of the neighbouring units
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (!hold_wr) wr_valid <= 1'b0;
      wr_rsv_release <= 1'b0;
      ww_any <= 1'b0;
      wr_start_ok <= 1'b1;
      wr_start_ok_extra <= 1'b1;
      fp_valid <= 1'b0;
      pc_rsp_valid <= 1'b0;
      fl_ready <= 1'b0;
      pc_req_ready <= 1'b0;
      prev_wr_valid = 0;
    end else begin
      // sample what the cycle just ending carried
      if (st_contain_valid && (!st_seen_valid || st_contain_rid != st_seen_rid)) begin
        st_seen_valid = 1;
        st_seen_rid   = st_contain_rid;
        if (!fault_run.exists(
                st_contain_rid
            ) || fault_run[st_contain_rid] < cfg_contain_thresh || cfg_contain_thresh == 0) begin
          if (!contained_ever.exists(st_contain_rid)) begin
            fail($sformatf(
                 "rid %0d contained after %0d faults",
                 st_contain_rid,
                 fault_run.exists(
                     st_contain_rid
                 ) ? fault_run[st_contain_rid] : 0
                 ));
          end
        end
        contained_now[st_contain_rid]  = 1;
        contained_ever[st_contain_rid] = 1;
      end
      if (fl_valid && fl_ready) take_fill();
      if (prev_wr_valid) begin
        if (!wa_valid || wa_slot != prev_wr_slot)
          fail($sformatf("no answer for slot %0d", prev_wr_slot));
        else take_answer();
      end else if (wa_valid) begin
        fail("answer without request");
      end
      if (dl_valid) take_delivery();
      if (wf_valid) begin
        if (!ww_any) fail("reservation while no miss waits");
        if (waitq.size() == 0) begin
          fail("reservation with an empty wait queue");
        end else begin
          int s;
          s = waitq.pop_front();
          slots[s].state = S_REPLAY;
          replays.push_back('{slot: s, walker: wf_walker, due: cycle + 2 + ($urandom % 5)});
        end
      end
      if (pc_req_valid && pc_req_ready) take_ctx_request();
      if (pc_upd_valid) check_ctx_update();
      if (m_ar_valid && m_ar_ready) wk[m_ar_id[2:0]].reads++;
      if (inv_done) inv_dones++;
      if (race_armed && inv_valid) race_window_seen = 1;
      if (race_armed && race_window_seen && !inv_valid) race_closed = 1;
      if (inv_valid && dut.u_engine.u_wcache.clr_run_reg && dut.u_engine.probe_en) begin
        race_clear_probes++;
      end
      if (inv_valid && !prev_inv && dut.u_engine.u_wcache.pend_valid_reg) race_pend_drops++;
      prev_inv = inv_valid;
      if (inv_valid) begin
        for (int w = 0; w < WALKERS; w++) begin
          if (wk[w].busy) wk[w].stale = 1;
        end
      end

      // drive the next cycle
      prev_wr_valid = wr_valid;
      prev_wr_slot = wr_slot;
      prev_wr_rsv = wr_rsv_valid;
      prev_rsv_walker = wr_rsv_walker;
      wr_valid <= 1'b0;
      wr_rsv_valid <= 1'b0;
      wr_rsv_release <= 1'b0;
      if (replays.size() != 0 && replays[0].due <= cycle) begin
        replay_t rp;
        int s;
        rp = replays.pop_front();
        s  = rp.slot;
        if (($urandom % 100) < release_pct) begin
          // the replay hit elsewhere and hands the walker back
          wr_rsv_release <= 1'b1;
          wr_rsv_walker <= 3'(rp.walker);
          wr_rid <= 16'(slots[s].rid);
          slots[s].state = S_FREE;
        end else begin
          wr_valid <= 1'b1;
          wr_slot <= 6'(s);
          wr_rsv_valid <= 1'b1;
          wr_rsv_walker <= 3'(rp.walker);
          wr_rid <= 16'(slots[s].rid);
          wr_domain <= slots[s].domain;
          wr_mode <= slots[s].mode;
          wr_pasid <= slots[s].pasid;
          wr_vpn <= slots[s].vpn;
          wr_s2_root <= dom_root[slots[s].domain];
          wr_s2_depth <= 3'(dom_depth[slots[s].domain]);
          wr_pt_ptr <= rid_cfg[slots[s].rid].pt_ptr;
          wr_stale <= slots[s].stale;
          slots[s].state = S_ASK;
        end
      end else if (issue_q.size() != 0 && ($urandom % 100) >= issue_gap_pct && free_slot() >= 0) begin
        req_t rq;
        int s;
        int reads;
        rid_cfg_t c;
        rq = issue_q.pop_front();
        s = free_slot();
        c = rid_cfg[rq.rid];
        slots[s].state = S_ASK;
        slots[s].rid = rq.rid;
        slots[s].domain = c.domain;
        slots[s].mode = c.mode;
        slots[s].pasid = rq.pasid;
        slots[s].vpn = rq.vpn;
        slots[s].stale = rq.stale;
        slots[s].exp = expected(rq.rid, rq.pasid, rq.vpn, reads);
        slots[s].exp_reads = reads;
        slots[s].old_ok = race_armed && race_old.exists(rq.vpn);
        slots[s].old = slots[s].old_ok ? race_old[rq.vpn] : slots[s].exp;
        slots[s].age = age_count++;
        wr_valid <= 1'b1;
        wr_slot <= 6'(s);
        wr_rid <= 16'(rq.rid);
        wr_domain <= c.domain;
        wr_mode <= c.mode;
        wr_pasid <= rq.pasid;
        wr_vpn <= rq.vpn;
        wr_s2_root <= dom_root[c.domain];
        wr_s2_depth <= 3'(dom_depth[c.domain]);
        wr_pt_ptr <= c.pt_ptr;
        wr_stale <= rq.stale;
      end
      ww_any   <= waitq.size() != 0;
      wr_start_ok <= waitq.size() == 0;
      wr_start_ok_extra <= waitq.size() == 0;

      fp_valid <= 1'b0;
      if (fp_q.size() != 0 && fp_q[0].due <= cycle) begin
        fp_t f;
        f = fp_q.pop_front();
        fp_valid  <= 1'b1;
        fp_walker <= 3'(f.walker);
        wk[f.walker].busy = 0;
      end
      fl_ready <= ($urandom % 100) < fl_ready_pct;
      pc_req_ready <= ($urandom % 100) < pc_ready_pct;

      pc_rsp_valid <= 1'b0;
      if (ctx_q.size() != 0 && ctx_q[0].due <= cycle) begin
        ctx_rsp_t r;
        r = ctx_q.pop_front();
        pc_rsp_valid <= 1'b1;
        pc_rsp_walker <= 3'(r.walker);
        pc_rsp_status <= r.st;
        pc_rsp_reason <= r.reason;
        pc_rsp_root <= r.root;
        pc_rsp_depth <= 3'(r.depth);
        pc_rsp_root_spa_valid <= r.spa_valid;
        pc_rsp_root_spa <= r.spa;
      end
    end
  end

  // set-up helpers
  task automatic add_domain(int domain, int depth);
    dom_root[domain]  = new_table();
    dom_depth[domain] = depth;
  endtask

  task automatic add_rid(int rid, int domain, bit [2:0] mode);
    rid_cfg[rid] = '{domain: 16'(domain), mode: mode, pt_ptr: 40'(32'h5000 + rid)};
  endtask

  task automatic add_ctx(int domain, bit [19:0] pasid, int depth, bit nested, bit bad);
    ctx_cfg_t x;
    set_guest_depth(dom_depth[domain]);
    x.root = nested ? new_gpa_table() : new_table();
    x.depth = depth;
    x.bad = bad;
    ctx_cfg[ctx_key(16'(domain), pasid)] = x;
  endtask

  function automatic bit [51:0] random_vpn(int depth);
    bit [51:0] v;
    v = 0;
    for (int l = 1; l <= depth; l++) begin
      bit [51:0] index;
      index = (($urandom % 4) == 0) ? 0 : 52'($urandom % 512);
      if (9 * (l - 1) < 52) v |= index << (9 * (l - 1));
    end
    if (9 * depth < 52) begin
      v &= (52'h1 << (9 * depth)) - 1;
      if (($urandom % 25) == 0) v |= 52'h1 << (9 * depth + ($urandom % (52 - 9 * depth)));
    end
    return v;
  endfunction

  function automatic void build_for(int rid, bit [19:0] pasid, bit [51:0] vpn, int hostile_pct);
    rid_cfg_t c;
    ctx_cfg_t x;
    c = rid_cfg[rid];
    case (c.mode)
      `SK_MODE_S2: build_plain(dom_root[c.domain], dom_depth[c.domain], vpn, hostile_pct, 25);
      `SK_MODE_S1: begin
        x = ctx_cfg[ctx_key(c.domain, pasid)];
        build_plain(x.root, x.depth, vpn, hostile_pct, 25);
      end
      default: begin
        x = ctx_cfg[ctx_key(c.domain, pasid)];
        build_nested(dom_root[c.domain], dom_depth[c.domain], x.root, x.depth, vpn, hostile_pct,
                     25);
      end
    endcase
  endfunction

  task automatic push_req(int rid, bit [19:0] pasid, bit [51:0] vpn, bit stale = 0);
    issue_q.push_back('{rid: rid, pasid: pasid, vpn: vpn, stale: stale});
  endtask

  task automatic wait_idle(int limit, string phase);
    int n;
    n = 0;
    while (n < limit) begin
      bit idle;
      @(posedge clk);
      n++;
      idle = issue_q.size() == 0 && replays.size() == 0 && waitq.size() == 0;
      for (int s = 0; s < SLOTS; s++) if (slots[s].state != S_FREE) idle = 0;
      if (idle && fp_q.size() == 0 && u_mem.idle()) break;
    end
    if (n >= limit) begin
      int left;
      left = 0;
      for (int s = 0; s < SLOTS; s++) if (slots[s].state != S_FREE) left++;
      fail($sformatf("%s: %0d slots still busy after %0d cycles", phase, left, limit));
    end
    repeat (20) @(posedge clk);
  endtask

  task automatic invalidate(bit [1:0] kind, int rid, int hold, int domain = 0, bit stage2 = 1,
                            bit now = 0);
    int seen;
    seen = inv_dones;
    if (!now) @(posedge clk);
    inv_valid <= 1'b1;
    inv_type <= kind;
    inv_rid <= 16'(rid);
    inv_domain <= 16'(domain);
    inv_stage2 <= stage2;
    repeat (hold) @(posedge clk);
    while (inv_dones == seen) @(posedge clk);
    repeat (2) @(posedge clk);
    inv_valid <= 1'b0;
    @(posedge clk);
    if (inv_dones != seen + 1)
      fail($sformatf("%0d done pulses for one invalidation", inv_dones - seen));
    if (kind == `SK_INV_DEVICE && contained_now.exists(rid)) contained_now.delete(rid);
  endtask

  task automatic do_reset(int length, int rid, bit [51:0] vpn);
    int reads;
    rid_cfg_t c;
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (length) @(posedge clk);
    issue_q.delete();
    waitq.delete();
    replays.delete();
    ctx_q.delete();
    fp_q.delete();
    contained_now.delete();
    for (int s = 0; s < SLOTS; s++) slots[s].state = S_FREE;
    for (int w = 0; w < WALKERS; w++) wk[w].busy = 0;
    // a request in the first cycle out of reset
    c = rid_cfg[rid];
    slots[0].state = S_ASK;
    slots[0].rid = rid;
    slots[0].domain = c.domain;
    slots[0].mode = c.mode;
    slots[0].pasid = 0;
    slots[0].vpn = vpn;
    slots[0].stale = 0;
    slots[0].exp = expected(rid, 0, vpn, reads);
    slots[0].exp_reads = reads;
    slots[0].old = slots[0].exp;
    slots[0].old_ok = 0;
    slots[0].age = age_count++;
    hold_wr = 1;
    rst_n <= 1'b1;
    wr_valid <= 1'b1;
    wr_slot <= 6'd0;
    wr_rsv_valid <= 1'b0;
    wr_rid <= 16'(rid);
    wr_domain <= c.domain;
    wr_mode <= c.mode;
    wr_pasid <= 20'h0;
    wr_vpn <= vpn;
    wr_s2_root <= dom_root[c.domain];
    wr_s2_depth <= 3'(dom_depth[c.domain]);
    wr_pt_ptr <= c.pt_ptr;
    wr_stale <= 1'b0;
    @(posedge clk);
    hold_wr = 0;
  endtask

  // phases
  task automatic phase_single();
    int rids[$];
    $display("phase: single-stage walks");
    for (int d = 1; d <= 6; d++) begin
      add_domain(100 + d, d);
      add_rid(200 + d, 100 + d, `SK_MODE_S2);
      rids.push_back(200 + d);
      add_domain(110 + d, 1);
      add_rid(210 + d, 110 + d, `SK_MODE_S1);
      add_ctx(110 + d, 20'h0, d, 0, 0);
      add_ctx(110 + d, 20'h33, 7 - d, 0, 0);
      rids.push_back(210 + d);
    end
    for (int n = 0; n < 400; n++) begin
      int rid;
      bit [19:0] pasid;
      bit [51:0] vpn;
      rid   = rids[$urandom%rids.size()];
      pasid = (rid_cfg[rid].mode == `SK_MODE_S1 && ($urandom % 2)) ? 20'h33 : 20'h0;
      if (rid_cfg[rid].mode == `SK_MODE_S2) vpn = random_vpn(dom_depth[rid_cfg[rid].domain]);
      else vpn = random_vpn(ctx_cfg[ctx_key(rid_cfg[rid].domain, pasid)].depth);
      build_for(rid, pasid, vpn, 8);
      push_req(rid, pasid, vpn);
      if (($urandom % 4) == 0) push_req(rid, pasid, vpn);
    end
    wait_idle(200000, "single");
  endtask

  task automatic phase_nested();
    int rids[$];
    $display("phase: nested walks");
    for (int d = 1; d <= 6; d++) begin
      add_domain(120 + d, 1 + ($urandom % 6));
      add_rid(220 + d, 120 + d, `SK_MODE_NESTED);
      add_rid(230 + d, 120 + d, `SK_MODE_NESTED);
      add_ctx(120 + d, 20'h0, d, 1, 0);
      add_ctx(120 + d, 20'h5, 1 + ($urandom % 6), 1, 0);
      add_ctx(120 + d, 20'h6, 2, 1, 1);
      rids.push_back(220 + d);
      rids.push_back(230 + d);
    end
    for (int n = 0; n < 400; n++) begin
      int rid;
      bit [19:0] pasid;
      bit [51:0] vpn;
      int pick;
      rid   = rids[$urandom%rids.size()];
      pick  = $urandom % 10;
      pasid = (pick < 5) ? 20'h0 : (pick < 9) ? 20'h5 : 20'h6;
      vpn   = random_vpn(ctx_cfg[ctx_key(rid_cfg[rid].domain, pasid)].depth);
      build_for(rid, pasid, vpn, 6);
      push_req(rid, pasid, vpn);
      if (($urandom % 4) == 0) push_req((rid >= 230) ? rid - 10 : rid + 10, pasid, vpn);
    end
    wait_idle(400000, "nested");
  endtask

  // the same page asked every cycle across a walk and its delivery
  task automatic phase_joins();
    int results;
    $display("phase: joins around delivery");
    results = stat_kind[`SK_WACK_RESULT];
    add_domain(140, 4);
    add_rid(240, 140, `SK_MODE_S2);
    add_rid(241, 140, `SK_MODE_S2);
    for (int n = 0; n < 6; n++) begin
      bit [51:0] vpn;
      vpn = random_vpn(4);
      build_for(240, 0, vpn, 0);
      issue_gap_pct = 0;
      for (int k = 0; k < 120; k++) push_req((k % 3) ? 240 : 241, 0, vpn, (k % 17) == 5);
      wait_idle(50000, "joins");
    end
    if (stat_kind[`SK_WACK_RESULT] == results) fail("no request took a held result");
  endtask

  // an axi error on a read that three joined requests share
  task automatic phase_shared_error();
    bit [51:0] vpn;
    longint unsigned addr;
    int joins;
    $display("phase: table read error shared by three requests");
    add_domain(150, 3);
    add_rid(250, 150, `SK_MODE_S2);
    add_rid(251, 150, `SK_MODE_S2);
    for (int n = 0; n < 4; n++) begin
      vpn = random_vpn(3);
      build_for(250, 0, vpn, 0);
      addr = ({24'h0, dom_root[150]} << 12) + (longint'(index_of(vpn, 3)) << 3);
      if (n >= 2) begin
        // the error on the leaf read instead of the root
        bit [63:0] e;
        bit err;
        e = read_entry(dom_root[150], index_of(vpn, 3), err);
        if (e[11:9] != 0 && e[0])
          addr = ({24'h0, e[51:12]} << 12) + (longint'(index_of(vpn, int'(e[11:9]))) << 3);
      end
      slverr[addr>>4] = 1;
      invalidate(`SK_INV_PAGES, 0, 1, 150);
      u_mem.lat_min = 40;
      u_mem.lat_max = 60;
      joins = stat_kind[`SK_WACK_JOIN];
      push_req(250, 0, vpn);
      push_req(251, 0, vpn);
      push_req(250, 0, vpn);
      wait_idle(20000, "shared error");
      if (stat_kind[`SK_WACK_JOIN] != joins + 2) fail("the three requests did not share one walk");
      slverr.delete(addr >> 4);
    end
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;
  endtask

  // the longest nested walk, 48 reads on a cold walk cache
  task automatic phase_deepest();
    bit [51:0] vpn;
    $display("phase: 48-read walks");
    add_domain(160, 6);
    add_rid(260, 160, `SK_MODE_NESTED);
    add_ctx(160, 20'h0, 6, 1, 0);
    spa_pct = 0;
    for (int n = 0; n < 3; n++) begin
      vpn = random_vpn(6);
      vpn &= (52'h1 << 52) - 1;
      build_deepest(dom_root[160], 6, ctx_cfg[ctx_key(16'd160, 20'h0)].root, 6, vpn);
      invalidate(`SK_INV_PAGES, 0, 1, 160);
      expect_exact_reads = 1;
      push_req(260, 0, vpn);
      wait_idle(20000, "deepest");
      expect_exact_reads = 0;
    end
    spa_pct = 50;
  endtask

  // fault containment of one requester, others keep their walks
  task automatic phase_contain();
    int faulty;
    int joiner;
    bit [51:0] vpn;
    bit [51:0] shared;
    int seen;
    int rewaits;
    $display("phase: fault containment");
    faulty = 16'h8270;
    joiner = 16'h8271;
    add_domain(170, 3);
    add_rid(faulty, 170, `SK_MODE_S2);
    add_rid(joiner, 170, `SK_MODE_S2);
    cfg_contain_thresh <= 8'd4;
    u_mem.lat_min = 60;
    u_mem.lat_max = 120;
    // the first rid faults on every page but one, whose walk the second rid joins
    shared = 52'h0_0000_0000_1000;
    build_plain(dom_root[170], 3, shared, 0, 0);
    rewaits = stat_rewait;
    push_req(faulty, 0, shared);
    for (int n = 0; n < 6; n++) push_req(joiner, 0, shared);
    // new misses keep arriving across the moment of containment
    issue_gap_pct = 70;
    for (int n = 0; n < 56; n++) begin
      vpn = {25'h0, 9'(n + 10), 18'h0};
      push_req(faulty, 0, vpn);
    end
    wait_idle(100000, "contain");
    issue_gap_pct = 0;
    if (stat_rewait == rewaits) fail("no walk was cut at containment");
    if (!contained_now.exists(faulty)) fail("faulting rid was not contained");
    if (contained_ever.exists(joiner)) fail("joining rid contained");
    seen = stat_kind[`SK_WACK_CONTAINED];
    for (int n = 0; n < 5; n++) push_req(faulty, 0, {25'h0, 9'(n + 60), 18'h0});
    wait_idle(20000, "contained answers");
    if (stat_kind[`SK_WACK_CONTAINED] < seen + 5) fail("contained rid still walks");
    invalidate(`SK_INV_DEVICE, faulty, 3);
    cfg_contain_thresh <= 8'd0;
    seen = stat_kind[`SK_WACK_CONTAINED];
    for (int n = 0; n < 5; n++) push_req(faulty, 0, {25'h0, 9'(n + 60), 18'h0});
    wait_idle(20000, "after release");
    if (stat_kind[`SK_WACK_CONTAINED] != seen) fail("containment not cleared by the invalidation");
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;
  endtask

  // the waiting count must survive reservations and idle cycles after a start, so a rid
  // with all its misses queued before the first fault returns is contained at the threshold
  task automatic phase_contain_waiting();
    int faulty;
    int twin;
    int seen;
    $display("phase: containment of a rid with many waiting misses");
    faulty = 16'h8372;
    twin = 16'h0372;
    add_domain(175, 3);
    add_rid(faulty, 175, `SK_MODE_S2);
    add_rid(twin, 175, `SK_MODE_S2);
    cfg_contain_thresh <= 8'd6;
    u_mem.lat_min = 600;
    u_mem.lat_max = 700;
    issue_gap_pct = 90;
    for (int n = 0; n < 40; n++) push_req(faulty, 0, {25'h0, 9'(n + 100), 18'h0});
    wait_idle(100000, "waiting misses");
    issue_gap_pct = 0;
    if (!contained_now.exists(faulty)) fail("rid with 40 waiting misses was not contained");

    // the same bit in the other bank stays clear
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;
    seen = stat_kind[`SK_WACK_CONTAINED];
    for (int n = 0; n < 3; n++) push_req(twin, 0, {25'h0, 9'(n + 200), 18'h0});
    wait_idle(20000, "other bank");
    if (stat_kind[`SK_WACK_CONTAINED] != seen) fail("containment reached the other bank");
    invalidate(`SK_INV_DEVICE, faulty, 3);
    cfg_contain_thresh <= 8'd0;
  endtask

  // random traffic with invalidations, read errors, releases and stale requests
  task automatic phase_random(int count);
    int rids[$];
    longint unsigned keys[$];
    longint unsigned errored[$];
    $display("phase: random traffic");
    foreach (rid_cfg[r]) if (r < 260 && r != 250 && r != 251) rids.push_back(r);
    fl_ready_pct  = 10;
    release_pct   = 5;
    issue_gap_pct = 30;
    for (int n = 0; n < count; n++) begin
      int rid;
      bit [19:0] pasid;
      bit [51:0] vpn;
      rid_cfg_t c;
      rid = rids[$urandom%rids.size()];
      c = rid_cfg[rid];
      pasid = 0;
      if (c.mode == `SK_MODE_S1) pasid = ($urandom % 2) ? 20'h33 : 20'h0;
      if (c.mode == `SK_MODE_NESTED) pasid = ($urandom % 2) ? 20'h5 : 20'h0;
      if (c.mode == `SK_MODE_S2) vpn = random_vpn(dom_depth[c.domain]);
      else vpn = random_vpn(ctx_cfg[ctx_key(c.domain, pasid)].depth);
      build_for(rid, pasid, vpn, 10);
      push_req(rid, pasid, vpn, ($urandom % 20) == 0);
      if (($urandom % 3) == 0) push_req(rid, pasid, vpn);
    end
    // a few table beats answer with an error
    foreach (mem[key]) keys.push_back(key);
    for (int n = 0; n < 12; n++) begin
      longint unsigned key;
      key = keys[$urandom%keys.size()];
      slverr[key>>1] = 1;
      errored.push_back(key >> 1);
    end
    for (int n = 0; n < 10; n++) begin
      repeat (200 + $urandom % 300) @(posedge clk);
      invalidate(($urandom % 2) ? `SK_INV_PAGES : `SK_INV_DEVICE, 200 + ($urandom % 40),
                 1 + $urandom % 20, rid_cfg[rids[$urandom%rids.size()]].domain, 1'($urandom));
    end
    wait_idle(400000, "random");
    foreach (errored[n]) slverr.delete(errored[n]);
    fl_ready_pct  = 70;
    release_pct   = 0;
    issue_gap_pct = 0;
  endtask

  // table that holds the entry for ia at the last level of one stage
  function automatic void find_leaf(bit [39:0] root, int depth, bit [51:0] ia,
                                    output bit [39:0] table_ppn, output int level);
    table_ppn = root;
    level = depth;
    for (int n = 0; n < 6; n++) begin
      bit [63:0] e;
      bit err;
      e = read_entry(table_ppn, index_of(ia, level), err);
      if (e[11:9] == 0 || !e[0]) return;
      table_ppn = e[51:12];
      level = int'(e[11:9]);
    end
  endfunction

  // guest page of the stage-1 table at the given level on the path of ia
  function automatic bit s1_table_gpa(int domain, bit [39:0] s1_root, int s1_depth, bit [51:0] ia,
                                      int want, output bit [39:0] gpa);
    int level;
    gpa   = s1_root;
    level = s1_depth;
    for (int n = 0; n < 6; n++) begin
      step_t t;
      bit [63:0] e;
      bit err;
      if (level == want) return 1;
      t = s2_table(dom_root[domain], dom_depth[domain], gpa);
      if (t.status != `SK_ST_OK) return 0;
      e = read_entry(t.ppn, index_of(ia, level), err);
      if (!e[0] || e[11:9] == 0 || e[11:9] >= level) return 0;
      gpa   = e[51:12];
      level = int'(e[11:9]);
    end
    return 0;
  endfunction

  // tables change under cached walks, and an invalidation must hide the old ones
  task automatic phase_change();
    bit [51:0] host_vpn;
    bit [51:0] guest_vpn;
    bit [39:0] root_entry_table;
    bit [39:0] table_ppn;
    bit [39:0] gpa;
    int level;
    bit [63:0] e;
    bit err;
    $display("phase: tables changed behind an invalidation");
    add_domain(195, 4);
    add_rid(295, 195, `SK_MODE_S2);
    add_domain(196, 3);
    add_rid(296, 196, `SK_MODE_NESTED);
    add_ctx(196, 20'h0, 3, 1, 0);
    spa_pct = 0;
    for (int n = 0; n < 4; n++) begin
      host_vpn = random_vpn(4) & 52'h0_0000_FFFF_FFFF;
      build_plain(dom_root[195], 4, host_vpn, 0, 0);
      guest_vpn = random_vpn(3) & 52'h0_0000_07FF_FFFF;
      build_nested(dom_root[196], 3, ctx_cfg[ctx_key(16'd196, 20'h0)].root, 3, guest_vpn, 0, 0);
      push_req(295, 0, host_vpn);
      push_req(295, 0, host_vpn ^ 52'h1);
      push_req(295, 0, host_vpn ^ 52'h200);
      push_req(296, 0, guest_vpn);
      push_req(296, 0, guest_vpn ^ 52'h1);
      wait_idle(20000, "change, first walks");

      // stage 2 only: a new level-2 table under the cached level-3 entry
      e = read_entry(dom_root[195], index_of(host_vpn, 4), err);
      root_entry_table = e[51:12];
      e = read_entry(root_entry_table, index_of(host_vpn, 3), err);
      if (e[0] && e[11:9] == 2) begin
        write_entry(root_entry_table, index_of(host_vpn, 3), make_entry(1, 1, 1, 2, new_table()));
        build_plain(dom_root[195], 4, host_vpn, 0, 0);
      end

      // nested: the stage-1 level-1 table moves to another, empty system page
      if (s1_table_gpa(196, ctx_cfg[ctx_key(16'd196, 20'h0)].root, 3, guest_vpn, 1, gpa)) begin
        find_leaf(dom_root[196], 3, {12'h0, gpa}, table_ppn, level);
        e = read_entry(table_ppn, index_of({12'h0, gpa}, level), err);
        if (e[0] && e[11:9] == 0) begin
          e[51:12] = random_page(level);
          write_entry(table_ppn, index_of({12'h0, gpa}, level), e);
        end
      end

      invalidate(`SK_INV_PAGES, 0, 1, 195);
      invalidate(`SK_INV_PAGES, 0, 1, 196);
      push_req(295, 0, host_vpn);
      push_req(295, 0, host_vpn ^ 52'h1);
      push_req(295, 0, host_vpn ^ 52'h200);
      push_req(296, 0, guest_vpn);
      push_req(296, 0, guest_vpn ^ 52'h1);
      wait_idle(20000, "change, second walks");
    end
    spa_pct = 50;
  endtask

  // a walk that overlaps an invalidation reads the old tables, and must not leave them cached
  task automatic phase_stale_fill();
    bit [51:0] vpn;
    $display("phase: walk across a table change");
    add_domain(197, 4);
    add_rid(297, 197, `SK_MODE_S2);
    u_mem.lat_min = 100;
    u_mem.lat_max = 100;
    for (int n = 0; n < 3; n++) begin
      vpn = random_vpn(4) & 52'h0_0000_FFFF_FFFF;
      build_plain(dom_root[197], 4, vpn, 0, 0);
      invalidate(`SK_INV_PAGES, 0, 1, 197);
      push_req(297, 0, vpn);
      repeat (150) @(posedge clk);
      write_entry(dom_root[197], index_of(vpn, 4), make_entry(1, 1, 1, 3, new_table()));
      build_plain(dom_root[197], 4, vpn, 0, 0);
      invalidate(`SK_INV_PAGES, 0, 1, 197);
      wait_idle(20000, "walk across a change");
      push_req(297, 0, vpn);
      wait_idle(20000, "walk after a change");
    end
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;
  endtask

  // table reads of the one walk of a page, from the walk log
  function automatic int logged_reads(int domain, bit [51:0] vpn);
    int found;
    int reads;
    found = 0;
    reads = -1;
    foreach (walk_log[n]) begin
      if (walk_log[n].domain == 16'(domain) && walk_log[n].vpn == vpn) begin
        found++;
        reads = walk_log[n].reads;
      end
    end
    if (found != 1) fail($sformatf("domain %0d vpn %h walked %0d times", domain, vpn, found));
    return reads;
  endfunction

  task automatic walk_one(int rid, bit [19:0] pasid, bit [51:0] vpn, output int reads);
    walk_log.delete();
    push_req(rid, pasid, vpn);
    wait_idle(20000, "single walk");
    reads = logged_reads(rid_cfg[rid].domain, vpn);
  endtask

  // pages that share every table above level 1
  function automatic bit [51:0] family_page(bit [51:0] base, int n);
    return {base[51:9], 9'(n)};
  endfunction

  // full-depth chain of one page of a family
  function automatic void build_family(bit [39:0] root, int depth, bit [51:0] base, int n);
    bit [51:0] page;
    page = family_page(base, n);
    void'(deep_s2(root, depth, page[39:0]));
  endfunction

  // two domains and a stage-1 domain with cached upper levels, invalidated one at a time,
  // after which the cleared domain walks from the root and the others read only the leaf
  task automatic phase_domain_clear();
    int rids[3];
    int doms[3];
    bit [51:0] base[3];
    int next_page;
    int reads;
    bit warm;
    $display("phase: walk-cache clear by domain and stage");
    doms = '{181, 182, 183};
    rids = '{281, 282, 283};
    add_domain(181, 3);
    add_rid(281, 181, `SK_MODE_S2);
    add_domain(182, 3);
    add_rid(282, 182, `SK_MODE_S2);
    add_domain(183, 1);
    add_rid(283, 183, `SK_MODE_S1);
    add_ctx(183, 20'h0, 3, 0, 0);
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;

    // warm, and pick other pages while two domains share a walk-cache index
    warm = 0;
    for (int attempt = 0; attempt < 8 && !warm; attempt++) begin
      warm = 1;
      next_page = 1;
      for (int d = 0; d < 3; d++) begin
        base[d] = {25'h0, 9'($urandom_range(1, 511)), 9'($urandom_range(1, 511)), 9'h0};
        for (int n = 0; n < 12; n++) begin
          build_family((d == 2) ? ctx_cfg[ctx_key(16'd183, 20'h0)].root : dom_root[doms[d]], 3,
                       base[d], n);
        end
        walk_one(rids[d], 0, family_page(base[d], 0), reads);
        if (attempt == 0 && reads != 3) begin
          fail($sformatf("cold walk of domain %0d made %0d reads", doms[d], reads));
        end
      end
      for (int d = 0; d < 3; d++) begin
        walk_one(rids[d], 0, family_page(base[d], next_page), reads);
        if (reads != 1) warm = 0;
      end
      next_page++;
    end
    if (!warm) fail("no pages found whose walk-cache entries stay apart");

    // stage 2 of the first domain
    invalidate(`SK_INV_PAGES, 0, 1, 181, 1);
    for (int d = 0; d < 3; d++) begin
      walk_one(rids[d], 0, family_page(base[d], next_page), reads);
      if (reads != ((d == 0) ? 3 : 1)) begin
        fail($sformatf("after a stage-2 clear of domain 181, domain %0d made %0d reads", doms[d],
                       reads));
      end
    end
    next_page++;

    // stage 1 of a stage-2 domain keeps its entries
    invalidate(`SK_INV_PAGES, 0, 1, 182, 0);
    for (int d = 0; d < 3; d++) begin
      walk_one(rids[d], 0, family_page(base[d], next_page), reads);
      if (reads != 1) begin
        fail($sformatf("after a stage-1 clear of domain 182, domain %0d made %0d reads", doms[d],
                       reads));
      end
    end
    next_page++;

    // stage 1 of the stage-1 domain
    invalidate(`SK_INV_PAGES, 0, 1, 183, 0);
    for (int d = 0; d < 3; d++) begin
      walk_one(rids[d], 0, family_page(base[d], next_page), reads);
      if (reads != ((d == 2) ? 3 : 1)) begin
        fail($sformatf("after a stage-1 clear of domain 183, domain %0d made %0d reads", doms[d],
                       reads));
      end
    end
    next_page++;

    // stage 2 of the second domain, with a device invalidation between that clears nothing
    invalidate(`SK_INV_DEVICE, 282, 1);
    invalidate(`SK_INV_PAGES, 0, 1, 182, 1);
    for (int d = 0; d < 3; d++) begin
      walk_one(rids[d], 0, family_page(base[d], next_page), reads);
      if (reads != ((d == 1) ? 3 : 1)) begin
        fail($sformatf("after a stage-2 clear of domain 182, domain %0d made %0d reads", doms[d],
                       reads));
      end
    end
  endtask

  // walks probe the walk cache while a clear runs, around a table change that the clear
  // covers, so requests presented before the window closes may get the old page and
  // later ones only the new
  task automatic phase_clear_race();
    bit [51:0] base;
    int reads;
    $display("phase: walks probing during a walk-cache clear");
    add_domain(184, 4);
    add_rid(284, 184, `SK_MODE_S2);
    add_domain(185, 3);
    add_rid(285, 185, `SK_MODE_S2);
    u_mem.lat_min = 2;
    u_mem.lat_max = 12;
    race_clear_probes = 0;
    race_old_taken = 0;
    race_new_after = 0;
    race_pend_drops = 0;
    for (int round = 0; round < 12; round++) begin
      base = {16'h0, 9'($urandom_range(1, 511)), 9'($urandom_range(1, 511)),
              9'($urandom_range(1, 511)), 9'h0};
      for (int n = 0; n < 16; n++) build_family(dom_root[184], 4, base, n);
      walk_one(284, 0, family_page(base, 0), reads);
      race_old.delete();
      for (int n = 0; n < 16; n++) race_old[family_page(base, n)] = expected(284, 0,
                                                                            family_page(base, n),
                                                                            reads);

      // a new level-3 table under the root, with new pages below it
      write_entry(dom_root[184], index_of(base, 4), make_entry(1, 1, 1, 3, new_table()));
      for (int n = 0; n < 16; n++) build_family(dom_root[184], 4, base, n);

      race_armed = 1;
      race_window_seen = 0;
      race_closed = 0;
      issue_gap_pct = 0;
      for (int n = 1; n < 16; n++) begin
        push_req(284, 0, family_page(base, n));
        if (n % 3 == 0) push_req(285, 0, random_vpn(3));
      end
      repeat (round) @(posedge clk);
      invalidate(`SK_INV_PAGES, 0, 1 + round % 3, 184, 1);
      for (int n = 0; n < 16; n++) push_req(284, 0, family_page(base, n));
      wait_idle(20000, "clear race");
      race_armed = 0;
      race_old.delete();
    end

    // the window opens while the walk-cache fill from a root decode waits to be written, and
    // the root entry changed after the walk read it
    for (int round = 0; round < 6; round++) begin
      base = {16'h0, 9'($urandom_range(1, 511)), 9'($urandom_range(1, 511)),
              9'($urandom_range(1, 511)), 9'h0};
      build_family(dom_root[184], 4, base, 0);
      invalidate(`SK_INV_PAGES, 0, 1, 184, 1);
      race_old.delete();
      race_old[base] = expected(284, 0, base, reads);
      race_armed = 1;
      race_window_seen = 0;
      race_closed = 0;
      push_req(284, 0, base);
      do @(posedge clk); while (!dut.u_engine.e2_fill_reg);
      write_entry(dom_root[184], index_of(base, 4), make_entry(1, 1, 1, 3, new_table()));
      build_family(dom_root[184], 4, base, 0);
      invalidate(`SK_INV_PAGES, 0, 1, 184, 1, 1);
      wait_idle(20000, "clear with a pending fill");
      race_armed = 0;
      race_old.delete();
      walk_one(284, 0, base, reads);
    end

    $display("clear race: %0d probes during clears, %0d old answers, %0d checked new, %0d fills dropped",
             race_clear_probes, race_old_taken, race_new_after, race_pend_drops);
    if (race_clear_probes == 0) fail("no walk probed the walk cache during a clear");
    if (race_old_taken == 0) fail("no request took the old tables before a window closed");
    if (race_new_after == 0) fail("no request came after a window closed");
    if (race_pend_drops == 0) fail("no window opened on a pending walk-cache fill");
    u_mem.lat_min = 2;
    u_mem.lat_max = 30;
  endtask

  // more requesters than counter entries, half of them in the upper bank
  task automatic phase_many_rids();
    $display("phase: many requesters");
    add_domain(190, 2);
    for (int n = 0; n < 80; n++) add_rid(((n % 2) ? 16'h9000 : 16'h1900) + n, 190, `SK_MODE_S2);
    cfg_contain_thresh <= 8'd200;
    for (int round = 0; round < 4; round++) begin
      for (int n = 0; n < 80; n++) begin
        bit [51:0] vpn;
        vpn = random_vpn(2);
        if (n % 3 == 0) build_for(((n % 2) ? 16'h9000 : 16'h1900) + n, 0, vpn, 0);
        push_req(((n % 2) ? 16'h9000 : 16'h1900) + n, 0, vpn);
      end
    end
    wait_idle(100000, "many requesters");
    cfg_contain_thresh <= 8'd0;
  endtask

  // reset with walks in flight, then a walk in the first cycle after it
  task automatic phase_reset();
    bit [51:0] vpn;
    $display("phase: reset in mid-traffic");
    for (int n = 0; n < 30; n++) begin
      vpn = random_vpn(4);
      build_for(204, 0, vpn, 0);
      push_req(204, 0, vpn);
    end
    repeat (60) @(posedge clk);
    add_domain(180, 2);
    add_rid(280, 180, `SK_MODE_S2);
    vpn = random_vpn(2);
    build_for(280, 0, vpn, 0);
    do_reset(3, 280, vpn);
    wait_idle(20000, "after reset");
    if (stat_kind[`SK_WACK_START] == 0) fail("no walk after reset");
  endtask

  initial begin
    int seed;
    // the simulator seed drives the stimulus unless +seed names another
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    for (int w = 0; w < WALKERS; w++) wk[w].busy = 0;
    for (int s = 0; s < SLOTS; s++) slots[s].state = S_FREE;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    // first cycle after reset
    add_domain(99, 1);
    add_rid(199, 99, `SK_MODE_S2);
    build_plain(dom_root[99], 1, 52'h17, 0, 100);
    push_req(199, 0, 52'h17);
    wait_idle(5000, "first");

    phase_single();
    phase_nested();
    phase_joins();
    phase_shared_error();
    phase_deepest();
    phase_contain();
    phase_contain_waiting();
    phase_random(600);
    phase_change();
    phase_stale_fill();
    phase_domain_clear();
    phase_clear_race();
    phase_many_rids();
    phase_reset();

    $display("walks %0d, answers start %0d join %0d wait %0d result %0d contained %0d", stat_walks,
             stat_kind[`SK_WACK_START], stat_kind[`SK_WACK_JOIN], stat_kind[`SK_WACK_WAIT],
             stat_kind[`SK_WACK_RESULT], stat_kind[`SK_WACK_CONTAINED]);
    $display("results ok %0d page fault %0d table error %0d context error %0d",
             stat_status[`SK_ST_OK], stat_status[`SK_ST_PAGE_FAULT],
             stat_status[`SK_ST_PT_HW_ERROR], stat_status[`SK_ST_INVALID_DTE]);
    $display("most reads in one walk %0d, cut deliveries %0d, checks %0d", stat_max_reads,
             stat_rewait, checks);
    if (errors == 0) $display("%0d passed, 0 failed", checks);
    else $display("%0d passed, %0d failed", checks - errors, errors);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb_ptw: timeout");
  end

endmodule
