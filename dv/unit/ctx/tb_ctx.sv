`include "sk_defs.vh"

module tb_ctx;

  localparam int BUFS = `SK_CBUFS;
  localparam int WALKERS = `SK_WALKERS;
  localparam int DEV_ENTRIES = 64;
  localparam logic [`SK_PPN_W-1:0] DT_BASE = 40'h00_0001_0000;
  localparam logic [`SK_RID_W:0] DT_SIZE = 17'h0_8000;
  localparam int TIMEOUT = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;
  int   errors = 0;
  localparam int ERROR_LIMIT = 10;

  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // pipeline and channel signals
  logic [`SK_OP_W-1:0] p1_op;
  logic [`SK_SLOT_W-1:0] p1_slot;
  logic p1_cbuf_valid;
  logic [`SK_CBUF_W-1:0] p1_cbuf;
  logic [`SK_RID_W-1:0] p1_rid;
  logic c2_hit;
  logic c2_stale;
  logic [`SK_ST_W-1:0] c2_status;
  logic [`SK_REASON_W-1:0] c2_reason;
  logic [`SK_DOM_W-1:0] c2_domain;
  logic [`SK_MODE_W-1:0] c2_mode;
  logic c2_r;
  logic c2_w;
  logic c2_ats;
  logic [`SK_PT_SIZE_W-1:0] c2_pt_size;
  logic [`SK_PPN_W-1:0] c3_s2_root;
  logic [`SK_DEPTH_W-1:0] c3_s2_depth;
  logic [`SK_PPN_W-1:0] c3_pt_ptr;
  logic cm_valid;
  logic [`SK_SLOT_W-1:0] cm_slot;
  logic [`SK_RID_W-1:0] cm_rid;
  logic cm_ack_valid;
  logic [`SK_SLOT_W-1:0] cm_ack_slot;
  logic cm_ack_accept;
  logic [`SK_CBUF_W-1:0] cm_ack_buf;
  logic cm_ack_done;
  logic cd_valid;
  logic [`SK_CBUF_W-1:0] cd_buf;
  logic crel_valid;
  logic [`SK_CBUF_W-1:0] crel_buf;
  logic cbuf_avail;
  logic pc_req_valid;
  logic pc_req_ready;
  logic [`SK_WALKER_W-1:0] pc_req_walker;
  logic [`SK_RID_W-1:0] pc_req_rid;
  logic [`SK_DOM_W-1:0] pc_req_domain;
  logic [`SK_PASID_W-1:0] pc_req_pasid;
  logic [`SK_PPN_W-1:0] pc_req_pt_ptr;
  logic pc_rsp_valid;
  logic [`SK_WALKER_W-1:0] pc_rsp_walker;
  logic [`SK_ST_W-1:0] pc_rsp_status;
  logic [`SK_REASON_W-1:0] pc_rsp_reason;
  logic [`SK_PPN_W-1:0] pc_rsp_root;
  logic [`SK_DEPTH_W-1:0] pc_rsp_depth;
  logic pc_rsp_root_spa_valid;
  logic [`SK_PPN_W-1:0] pc_rsp_root_spa;
  logic pc_upd_valid;
  logic [`SK_RID_W-1:0] pc_upd_rid;
  logic [`SK_PASID_W-1:0] pc_upd_pasid;
  logic [`SK_PPN_W-1:0] pc_upd_root_spa;
  logic inv_valid;
  logic [`SK_INV_W-1:0] inv_type;
  logic [`SK_RID_W-1:0] inv_rid;
  logic [`SK_DOM_W-1:0] inv_domain;
  logic inv_stage2;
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
  logic [`SK_PPN_W-1:0] cfg_dt_base;
  logic [`SK_RID_W:0] cfg_dt_size;

  sk_ctx u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .p1_op                (p1_op),
      .p1_slot              (p1_slot),
      .p1_cbuf_valid        (p1_cbuf_valid),
      .p1_cbuf              (p1_cbuf),
      .p1_rid               (p1_rid),
      .c2_hit               (c2_hit),
      .c2_stale             (c2_stale),
      .c2_status            (c2_status),
      .c2_reason            (c2_reason),
      .c2_domain            (c2_domain),
      .c2_mode              (c2_mode),
      .c2_r                 (c2_r),
      .c2_w                 (c2_w),
      .c2_ats               (c2_ats),
      .c2_pt_size           (c2_pt_size),
      .c3_s2_root           (c3_s2_root),
      .c3_s2_depth          (c3_s2_depth),
      .c3_pt_ptr            (c3_pt_ptr),
      .cm_valid             (cm_valid),
      .cm_slot              (cm_slot),
      .cm_rid               (cm_rid),
      .cm_ack_valid         (cm_ack_valid),
      .cm_ack_slot          (cm_ack_slot),
      .cm_ack_accept        (cm_ack_accept),
      .cm_ack_buf           (cm_ack_buf),
      .cm_ack_done          (cm_ack_done),
      .cd_valid             (cd_valid),
      .cd_buf               (cd_buf),
      .crel_valid           (crel_valid),
      .crel_buf             (crel_buf),
      .cbuf_avail           (cbuf_avail),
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
      .cfg_dt_base          (cfg_dt_base),
      .cfg_dt_size          (cfg_dt_size)
  );

  bit trace = 0;

  always @(posedge clk) begin
    if (trace && rst_n) begin
      if (p1_op == `SK_OP_LOOKUP)
        $display("%0d p1 rid %h cbuf %0d/%0d", cyc, p1_rid, p1_cbuf_valid, p1_cbuf);
      if (cm_valid) $display("%0d cm slot %0d rid %h", cyc, cm_slot, cm_rid);
      if (cm_ack_valid)
        $display(
            "%0d ack slot %0d accept %0d buf %0d done %0d",
            cyc,
            cm_ack_slot,
            cm_ack_accept,
            cm_ack_buf,
            cm_ack_done
        );
      if (cd_valid) $display("%0d cd buf %0d", cyc, cd_buf);
      if (crel_valid) $display("%0d crel buf %0d", cyc, crel_buf);
      if (inv_valid)
        $display(
            "%0d inv type %0d rid %h dom %h s2 %0d done %0d",
            cyc,
            inv_type,
            inv_rid,
            inv_domain,
            inv_stage2,
            inv_done
        );
      if (c2_hit)
        $display(
            "%0d c2 hit stale %0d st %0d dom %h mode %0d",
            cyc,
            c2_stale,
            c2_status,
            c2_domain,
            c2_mode
        );
      if (m_ar_valid && m_ar_ready)
        $display("%0d ar id %0d addr %h len %0d", cyc, m_ar_id, m_ar_addr, m_ar_len);
      if (mr_valid) $display("%0d r id %0d resp %0d last %0d", cyc, mr_id, mr_resp, mr_last);
    end
  end

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_ctx: stopped after %0d errors", errors);
  endfunction

  // entry encodings and their expected decode

  typedef struct packed {
    logic [`SK_ST_W-1:0]      status;
    logic [`SK_REASON_W-1:0]  reason;
    logic [`SK_DOM_W-1:0]     domain;
    logic [`SK_MODE_W-1:0]    mode;
    logic                     r;
    logic                     w;
    logic                     ats;
    logic [`SK_PT_SIZE_W-1:0] pt_size;
    logic [`SK_PPN_W-1:0]     s2_root;
    logic [`SK_DEPTH_W-1:0]   s2_depth;
    logic [`SK_PPN_W-1:0]     pt_ptr;
  } dev_t;

  typedef struct packed {
    logic [`SK_ST_W-1:0]     status;
    logic [`SK_REASON_W-1:0] reason;
    logic [`SK_PPN_W-1:0]    root;
    logic [`SK_DEPTH_W-1:0]  depth;
  } pctx_t;

  function automatic logic [255:0] make_dte(input logic v, input int mode, input int domain,
                                            input logic r, input logic w, input logic ats,
                                            input int depth, input int pt_size,
                                            input logic [39:0] s2_root, input logic [39:0] pt_ptr);
    logic [255:0] e = '0;
    e[0] = v;
    e[3:1] = mode[2:0];
    e[4] = r;
    e[5] = w;
    e[6] = ats;
    e[31:16] = domain[15:0];
    e[34:32] = depth[2:0];
    e[44:40] = pt_size[4:0];
    e[115:76] = s2_root;
    e[179:140] = pt_ptr;
    return e;
  endfunction

  function automatic dev_t decode_dte(input logic [255:0] e);
    dev_t d;
    logic [255:0] rsvd;
    int mode;
    int depth;
    int pt_size;
    // every bit outside the named fields is reserved
    rsvd = '1;
    rsvd[6:0] = '0;
    rsvd[31:16] = '0;
    rsvd[34:32] = '0;
    rsvd[44:40] = '0;
    rsvd[115:76] = '0;
    rsvd[179:140] = '0;
    mode = e[3:1];
    depth = e[34:32];
    pt_size = e[44:40];
    d = '0;
    d.domain = e[31:16];
    d.mode = e[3:1];
    d.r = e[4];
    d.w = e[5];
    d.ats = e[6];
    d.pt_size = e[44:40];
    d.s2_root = e[115:76];
    d.s2_depth = e[34:32];
    d.pt_ptr = e[179:140];
    if (!e[0]) begin
      d.status = `SK_ST_INVALID_DTE;
      d.reason = `SK_IDE_NOT_VALID;
    end else if (mode > 4 || ((mode == 2 || mode == 4) && (depth < 1 || depth > 6)) ||
                 ((mode == 3 || mode == 4) && pt_size > 20) || ((e & rsvd) != '0)) begin
      d.status = `SK_ST_INVALID_DTE;
      d.reason = `SK_IDE_RESERVED;
    end else begin
      d.status = `SK_ST_OK;
    end
    return d;
  endfunction

  function automatic logic [127:0] make_pte(input logic v, input int depth,
                                            input logic [39:0] root);
    logic [127:0] e = '0;
    e[0] = v;
    e[3:1] = depth[2:0];
    e[51:12] = root;
    return e;
  endfunction

  function automatic pctx_t decode_pte(input logic [127:0] e);
    pctx_t p;
    logic [127:0] rsvd;
    int depth;
    rsvd = '1;
    rsvd[3:0] = '0;
    rsvd[51:12] = '0;
    depth = e[3:1];
    p.root = e[51:12];
    p.depth = e[3:1];
    p.reason = '0;
    if (!e[0]) begin
      p.status = `SK_ST_INVALID_DTE;
      p.reason = `SK_IDE_PASID_NOT_VALID;
    end else if (depth < 1 || depth > 6 || ((e & rsvd) != '0)) begin
      p.status = `SK_ST_INVALID_DTE;
      p.reason = `SK_IDE_PASID_RESERVED;
    end else begin
      p.status = `SK_ST_OK;
    end
    return p;
  endfunction

  // memory: 16-byte beats, latency, backpressure and error responses

  logic [127:0] mem[logic [47:0]];
  logic [1:0] mem_err[logic [47:0]];
  int lat_min = 4;
  int lat_max = 20;
  int ar_ready_pct = 80;
  int foreign_pct = 5;
  int ar_count = 0;

  typedef struct {
    logic [3:0]  id;
    logic [47:0] beat_addr;
    int          beats;
    int          sent;
    int          due;
  } read_t;

  read_t reads[$];

  function automatic logic [51:0] dte_addr(input int rid);
    return {DT_BASE, 12'h000} + 52'(rid * 32);
  endfunction

  function automatic logic [51:0] pte_addr(input logic [39:0] pt_ptr, input int pasid);
    return {pt_ptr, 12'h000} + 52'(pasid * 16);
  endfunction

  task automatic write_dte(input int rid, input logic [255:0] e);
    logic [47:0] a = dte_addr(rid) >> 4;
    mem[a]   = e[127:0];
    mem[a+1] = e[255:128];
  endtask

  task automatic write_pte(input logic [39:0] pt_ptr, input int pasid, input logic [127:0] e);
    mem[pte_addr(pt_ptr, pasid)>>4] = e;
  endtask

  function automatic logic [127:0] mem_read(input logic [47:0] a);
    if (mem.exists(a)) return mem[a];
    return '0;
  endfunction

  function automatic logic [1:0] mem_resp(input logic [47:0] a);
    if (mem_err.exists(a)) return mem_err[a];
    return `SK_AXI_RESP_OKAY;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      reads.delete();
    end else if (m_ar_valid && m_ar_ready) begin
      read_t rd;
      rd.id = m_ar_id;
      rd.beat_addr = m_ar_addr[51:4];
      rd.beats = int'(m_ar_len) + 1;
      rd.sent = 0;
      rd.due = cyc + lat_min + $urandom_range(lat_max - lat_min);
      reads.push_back(rd);
      ar_count++;
    end
  end

  always @(negedge clk) begin
    m_ar_ready <= rst_n && ($urandom_range(99) < ar_ready_pct);
    mr_valid <= 1'b0;
    mr_id <= '0;
    mr_data <= '0;
    mr_resp <= '0;
    mr_last <= 1'b0;
    if (rst_n) begin
      automatic int ready[$];
      foreach (reads[i]) if (reads[i].due <= cyc) ready.push_back(i);
      if (ready.size() > 0 && $urandom_range(99) < 85) begin
        automatic int k = ready[$urandom_range(ready.size()-1)];
        automatic logic [47:0] a = reads[k].beat_addr + 48'(reads[k].sent);
        mr_valid <= 1'b1;
        mr_id <= reads[k].id;
        mr_data <= mem_read(a);
        mr_resp <= mem_resp(a);
        mr_last <= (reads[k].sent + 1 == reads[k].beats);
        reads[k].sent++;
        if (reads[k].sent == reads[k].beats) reads.delete(k);
      end else if ($urandom_range(99) < foreign_pct) begin
        // beats of other sources share the bus
        mr_valid <= 1'b1;
        mr_id <= 4'($urandom_range(7));
        mr_data <= {$urandom, $urandom, $urandom, $urandom};
        mr_resp <= 2'($urandom_range(3));
        mr_last <= 1'($urandom_range(1));
      end
    end
  end

  // lookup pipeline driver and monitor

  typedef struct {
    int          id;
    int          cycle1;
    logic [15:0] rid;
    logic        replay;
    logic [1:0]  buf_index;
    logic        hit;
    logic        stale;
    dev_t        dev;
  } lookup_t;

  lookup_t lk_queue[$];
  lookup_t lk_done[int];
  lookup_t st2;
  lookup_t st3;
  logic st2_valid = 1'b0;
  logic st3_valid = 1'b0;
  int lk_next_id = 0;
  int bubble_pct = 20;
  logic drive_lookup = 1'b0;
  lookup_t drive_rec;

  always @(negedge clk) begin
    p1_op <= `SK_OP_NONE;
    p1_cbuf_valid <= 1'b0;
    p1_cbuf <= '0;
    p1_rid <= '0;
    p1_slot <= '0;
    drive_lookup <= 1'b0;
    if (rst_n && lk_queue.size() > 0 && $urandom_range(99) >= bubble_pct) begin
      automatic lookup_t rec = lk_queue.pop_front();
      rec.cycle1 = cyc;
      p1_op <= `SK_OP_LOOKUP;
      p1_cbuf_valid <= rec.replay;
      p1_cbuf <= rec.buf_index;
      p1_rid <= rec.rid;
      p1_slot <= 6'(rec.id);
      drive_lookup <= 1'b1;
      drive_rec <= rec;
      // a buffer may be released in the cycle its last replay is in cycle 1
      if (rec.replay) begin
        buf_users[rec.buf_index]--;
        buf_release[rec.buf_index] = 1'b1;
      end
    end else if (rst_n && $urandom_range(99) < 10) begin
      // maintenance cycles pass through without a lookup
      p1_op <= 2'($urandom_range(2, 3));
    end
  end

  always @(posedge clk) begin
    if (st3_valid) begin
      st3.dev.s2_root  = c3_s2_root;
      st3.dev.s2_depth = c3_s2_depth;
      st3.dev.pt_ptr   = c3_pt_ptr;
      lk_done[st3.id]  = st3;
    end
    if (st2_valid) begin
      st2.hit = c2_hit;
      st2.stale = c2_stale;
      st2.dev.status = c2_status;
      st2.dev.reason = c2_reason;
      st2.dev.domain = c2_domain;
      st2.dev.mode = c2_mode;
      st2.dev.r = c2_r;
      st2.dev.w = c2_w;
      st2.dev.ats = c2_ats;
      st2.dev.pt_size = c2_pt_size;
    end
    st3 = st2;
    st3_valid = st2_valid && rst_n;
    st2 = drive_rec;
    st2_valid = drive_lookup && rst_n;
  end

  task automatic lookup(input logic [15:0] rid, input logic replay, input logic [1:0] buf_index,
                        output lookup_t result);
    lookup_t rec;
    int id = lk_next_id++;
    int start = cyc;
    rec = '{default: '0};
    rec.id = id;
    rec.rid = rid;
    rec.replay = replay;
    rec.buf_index = buf_index;
    lk_queue.push_back(rec);
    while (!lk_done.exists(
        id
    )) begin
      @(posedge clk);
      if (cyc - start > TIMEOUT) begin
        fail("lookup timed out");
        return;
      end
    end
    result = lk_done[id];
    lk_done.delete(id);
  endtask

  // miss handling as the request unit does it

  typedef struct {
    logic        valid;
    logic [5:0]  slot;
    logic [15:0] rid;
  } miss_t;

  miss_t cm_sched[int];
  int ack_cycle[int];
  logic ack_accept[int];
  logic [1:0] ack_buf[int];
  logic ack_done[int];
  int cd_count[BUFS];
  int cd_last[BUFS];
  int buf_users[BUFS];
  logic buf_release[BUFS];
  int cm_count = 0;
  int crel_count = 0;

  always @(negedge clk) begin
    cm_valid <= 1'b0;
    cm_slot  <= '0;
    cm_rid   <= '0;
    if (rst_n && cm_sched.exists(cyc)) begin
      cm_valid <= 1'b1;
      cm_slot  <= cm_sched[cyc].slot;
      cm_rid   <= cm_sched[cyc].rid;
      cm_sched.delete(cyc);
      cm_count++;
    end
  end

  always @(posedge clk) begin
    if (rst_n && cm_ack_valid) begin
      ack_cycle[cm_ack_slot] = cyc;
      ack_accept[cm_ack_slot] = cm_ack_accept;
      ack_buf[cm_ack_slot] = cm_ack_buf;
      ack_done[cm_ack_slot] = cm_ack_done;
      if (cm_ack_accept) buf_users[cm_ack_buf]++;
    end
    if (rst_n && cd_valid) begin
      cd_count[cd_buf]++;
      cd_last[cd_buf] = cyc;
    end
  end

  int crel_pct = 50;

  // a release is held back in the cycle an acknowledge names the buffer
  always @(negedge clk) begin
    crel_valid <= 1'b0;
    crel_buf   <= '0;
    if (rst_n) begin
      for (int b = 0; b < BUFS; b++) begin
        if (buf_release[b] && buf_users[b] == 0 &&
            !(cm_ack_valid && cm_ack_accept && cm_ack_buf == 2'(b)) &&
            $urandom_range(
                99
            ) < crel_pct) begin
          crel_valid <= 1'b1;
          crel_buf   <= 2'(b);
          buf_release[b] = 1'b0;
          crel_count++;
          break;
        end
      end
    end
  end

  logic [63:0] slot_busy = '0;

  task automatic take_slot(output int slot);
    slot = -1;
    while (slot < 0) begin
      for (int n = 0; n < 64; n++) begin
        if (!slot_busy[n]) begin
          slot = n;
          slot_busy[n] = 1'b1;
          break;
        end
      end
      if (slot < 0) @(posedge clk);
    end
  endtask

  // one request: probe, on a miss fetch and replay, retry while no buffer is free
  task automatic access (input logic [15:0] rid, output lookup_t result, output int fetches);
    int slot;
    take_slot(slot);
    access_slot(slot, rid, result, fetches);
    slot_busy[slot] = 1'b0;
  endtask

  task automatic access_slot(input int slot, input logic [15:0] rid, output lookup_t result,
                             output int fetches);
    lookup_t rec;
    int start = cyc;
    fetches = 0;
    forever begin
      lookup(rid, 1'b0, 2'd0, rec);
      if (rec.hit) begin
        result = rec;
        return;
      end
      ack_cycle.delete(slot);
      cm_sched[rec.cycle1+4] = '{valid: 1'b1, slot: 6'(slot), rid: rid};
      while (!ack_cycle.exists(slot)) @(posedge clk);
      if (ack_accept[slot]) begin
        int b = ack_buf[slot];
        fetches++;
        if (!ack_done[slot]) begin
          int acked = ack_cycle[slot];
          while (!(cd_count[b] > 0 && cd_last[b] > acked)) begin
            @(posedge clk);
            if (cyc - start > TIMEOUT) begin
              fail("fetch done timed out");
              return;
            end
          end
        end
        lookup(rid, 1'b1, 2'(b), rec);
        if (!rec.hit) fail($sformatf("replay of rid %0h did not hit", rid));
        result = rec;
        return;
      end
      while (!cbuf_avail) @(posedge clk);
      if (cyc - start > TIMEOUT) begin
        fail("access timed out");
        return;
      end
    end
  endtask

  function automatic void check_dev(input string what, input lookup_t rec, input dev_t exp);
    if (rec.dev.status !== exp.status || rec.dev.reason !== exp.reason) begin
      fail($sformatf(
           "%s rid %0h: status %0d reason %0h, expected %0d %0h",
           what,
           rec.rid,
           rec.dev.status,
           rec.dev.reason,
           exp.status,
           exp.reason
           ));
      return;
    end
    if (exp.status != `SK_ST_OK) return;
    if (rec.dev.domain !== exp.domain || rec.dev.mode !== exp.mode || rec.dev.r !== exp.r ||
        rec.dev.w !== exp.w || rec.dev.ats !== exp.ats || rec.dev.pt_size !== exp.pt_size ||
        rec.dev.s2_root !== exp.s2_root || rec.dev.s2_depth !== exp.s2_depth ||
        rec.dev.pt_ptr !== exp.pt_ptr) begin
      fail($sformatf("%s rid %0h: fields %p, expected %p", what, rec.rid, rec.dev, exp));
    end
  endfunction

  // pasid requests from the walkers

  typedef struct {
    logic        pending;
    logic [15:0] rid;
    logic [15:0] domain;
    logic [19:0] pasid;
    logic [39:0] pt_ptr;
  } preq_t;

  typedef struct {
    pctx_t       ctx;
    logic        spa_valid;
    logic [39:0] spa;
    int          cycle;
  } prsp_t;

  preq_t preq[WALKERS];
  logic presented = 1'b0;
  int present_walker = 0;
  prsp_t prsp[int];
  int pc_accept_cycle[WALKERS];

  always @(negedge clk) begin
    if (!rst_n) begin
      presented = 1'b0;
      pc_req_valid <= 1'b0;
    end else if (!presented) begin
      automatic int start = $urandom_range(WALKERS - 1);
      pc_req_valid <= 1'b0;
      for (int n = 0; n < WALKERS; n++) begin
        automatic int w = (start + n) % WALKERS;
        if (preq[w].pending) begin
          presented = 1'b1;
          present_walker = w;
          pc_req_valid <= 1'b1;
          pc_req_walker <= 3'(w);
          pc_req_rid <= preq[w].rid;
          pc_req_domain <= preq[w].domain;
          pc_req_pasid <= preq[w].pasid;
          pc_req_pt_ptr <= preq[w].pt_ptr;
          break;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && pc_req_valid && pc_req_ready) begin
      preq[present_walker].pending = 1'b0;
      pc_accept_cycle[present_walker] = cyc;
      presented = 1'b0;
    end
    if (rst_n && pc_rsp_valid) begin
      prsp_t r;
      r.ctx.status = pc_rsp_status;
      r.ctx.reason = pc_rsp_reason;
      r.ctx.root = pc_rsp_root;
      r.ctx.depth = pc_rsp_depth;
      r.spa_valid = pc_rsp_root_spa_valid;
      r.spa = pc_rsp_root_spa;
      r.cycle = cyc;
      if (prsp.exists(pc_rsp_walker)) fail("second pasid response for one request");
      prsp[pc_rsp_walker] = r;
    end
  end

  task automatic pasid_access(input int walker, input logic [15:0] rid, input logic [15:0] domain,
                              input logic [19:0] pasid, input logic [39:0] pt_ptr,
                              output prsp_t result);
    int start = cyc;
    while (preq[walker].pending) @(posedge clk);
    prsp.delete(walker);
    preq[walker] = '{pending: 1'b1, rid: rid, domain: domain, pasid: pasid, pt_ptr: pt_ptr};
    while (!prsp.exists(
        walker
    )) begin
      @(posedge clk);
      if (cyc - start > TIMEOUT) begin
        fail("pasid request timed out");
        return;
      end
    end
    result = prsp[walker];
    prsp.delete(walker);
  endtask

  function automatic void check_pctx(input string what, input prsp_t r, input pctx_t exp);
    if (r.ctx.status !== exp.status || r.ctx.reason !== exp.reason) begin
      fail($sformatf(
           "%s: status %0d reason %0h, expected %0d %0h",
           what,
           r.ctx.status,
           r.ctx.reason,
           exp.status,
           exp.reason
           ));
    end else if (exp.status == `SK_ST_OK && (r.ctx.root !== exp.root || r.ctx.depth !== exp.depth))
    begin
      fail($sformatf(
           "%s: root %0h depth %0d, expected %0h %0d",
           what,
           r.ctx.root,
           r.ctx.depth,
           exp.root,
           exp.depth
           ));
    end
  endfunction

  task automatic pasid_update(input logic [15:0] rid, input logic [19:0] pasid,
                              input logic [39:0] spa);
    @(negedge clk);
    pc_upd_valid <= 1'b1;
    pc_upd_rid <= rid;
    pc_upd_pasid <= pasid;
    pc_upd_root_spa <= spa;
    @(negedge clk);
    pc_upd_valid <= 1'b0;
  endtask

  // invalidations

  int inv_done_count = 0;
  int inv_last_done = 0;

  always @(posedge clk) begin
    if (rst_n && inv_done) begin
      inv_done_count++;
      inv_last_done = cyc;
      if (!inv_valid) fail("inv_done outside the window");
    end
  end

  task automatic invalidate(input logic [1:0] kind, input logic [15:0] rid,
                            input logic [15:0] domain, input logic stage2);
    int seen = inv_done_count;
    int start = cyc;
    @(negedge clk);
    inv_valid <= 1'b1;
    inv_type <= kind;
    inv_rid <= rid;
    inv_domain <= domain;
    inv_stage2 <= stage2;
    while (inv_done_count == seen) begin
      @(posedge clk);
      if (cyc - start > TIMEOUT) begin
        fail("invalidation timed out");
        break;
      end
    end
    @(negedge clk);
    inv_valid <= 1'b0;
    @(negedge clk);
    if (inv_done_count != seen + 1) fail("more than one inv_done");
  endtask

  task automatic hold_inv(input int cycles);
    @(negedge clk);
    inv_valid  <= 1'b1;
    inv_type   <= `SK_INV_PAGES;
    inv_stage2 <= 1'b0;
    repeat (cycles) @(negedge clk);
    inv_valid <= 1'b0;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    for (int b = 0; b < BUFS; b++) begin
      buf_users[b]   = 0;
      buf_release[b] = 1'b0;
    end
    for (int w = 0; w < WALKERS; w++) preq[w].pending = 1'b0;
    lk_queue.delete();
    cm_sched.delete();
    prsp.delete();
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  // expected device entry from the memory image
  function automatic dev_t expect_dev(input int rid);
    dev_t d = '0;
    logic [47:0] a = dte_addr(rid) >> 4;
    logic [1:0] r0 = mem_resp(a);
    logic [1:0] r1 = mem_resp(a + 1);
    if (rid >= int'(cfg_dt_size)) begin
      d.status = `SK_ST_INVALID_DTE;
      d.reason = `SK_IDE_RID_RANGE;
    end else if (r0[1] || r1[1]) begin
      d.status = `SK_ST_DT_HW_ERROR;
      d.reason = (r0[1] ? r0 : r1) == `SK_AXI_RESP_DECERR ? `SK_HW_DECERR : `SK_HW_SLVERR;
    end else begin
      d = decode_dte({mem_read(a + 1), mem_read(a)});
    end
    return d;
  endfunction

  function automatic pctx_t expect_pctx(input logic [39:0] pt_ptr, input int pasid);
    pctx_t p = '0;
    logic [47:0] a = pte_addr(pt_ptr, pasid) >> 4;
    logic [1:0] r = mem_resp(a);
    if (r[1]) begin
      p.status = `SK_ST_DT_HW_ERROR;
      p.reason = (r == `SK_AXI_RESP_DECERR) ? `SK_HW_DECERR : `SK_HW_SLVERR;
    end else begin
      p = decode_pte(mem_read(a));
    end
    return p;
  endfunction

  logic [51:0] last_ar_addr;
  logic [1:0] last_ar_len;
  int refused = 0;
  int accepted = 0;
  int quiet_errors = 0;
  bit rst_was_high = 1'b1;

  always @(posedge clk) begin
    if (m_ar_valid && m_ar_ready) begin
      last_ar_addr = m_ar_addr;
      last_ar_len  = m_ar_len;
    end
    if (rst_n && cm_ack_valid && !cm_ack_accept) refused++;
    if (rst_n && cm_ack_valid && cm_ack_accept) accepted++;
    // cbuf_avail and pc_req_ready may be high in reset, and the miss
    // acknowledge and done are clear from its second cycle
    if (!rst_n && (pc_rsp_valid || inv_done || m_ar_valid)) quiet_errors++;
    if (!rst_n && !rst_was_high && (cm_ack_valid || cd_valid)) quiet_errors++;
    rst_was_high = rst_n;
  end

  task automatic expect_fetches(input string what, input int got, input int want);
    if (got != want) fail($sformatf("%s: %0d fetches, expected %0d", what, got, want));
  endtask

  task automatic dev_case(input string what, input int rid, input int want_fetches);
    lookup_t rec;
    int f;
    access (16'(rid), rec, f);
    if (want_fetches >= 0) expect_fetches(what, f, want_fetches);
    check_dev(what, rec, expect_dev(rid));
  endtask

  task automatic test_basic();
    int reads_before;
    write_dte(16'h0012, make_dte(1, 4, 16'h0042, 1, 0, 1, 4, 8, 40'h12345, 40'hABCDE));
    reads_before = ar_count;
    dev_case("first fetch", 16'h0012, 1);
    if (ar_count != reads_before + 1) fail("fetch did not read once");
    if (last_ar_addr != dte_addr(16'h0012) || last_ar_len != 2'd1)
      fail($sformatf("device read at %0h len %0d", last_ar_addr, last_ar_len));
    dev_case("cached", 16'h0012, 0);
    if (ar_count != reads_before + 1) fail("cached lookup read memory");
  endtask

  task automatic test_merge();
    int reads_before = ar_count;
    lat_min = 40;
    lat_max = 60;
    write_dte(16'h0200, make_dte(1, 2, 16'h0007, 1, 1, 0, 3, 0, 40'h55555, 40'h0));
    fork
      dev_case("merge a", 16'h0200, 1);
      dev_case("merge b", 16'h0200, 1);
      dev_case("merge c", 16'h0200, 1);
    join
    if (ar_count != reads_before + 1)
      fail($sformatf("merged misses read %0d times", ar_count - reads_before));
    lat_min = 4;
    lat_max = 20;
  endtask

  task automatic test_checks();
    int base = 16'h0300;
    int reads_before;
    logic [255:0] e;
    logic [255:0] good = make_dte(1, 4, 16'h0101, 1, 1, 1, 6, 20, 40'h11111, 40'h22222);
    write_dte(base + 0, make_dte(0, 4, 16'h0101, 1, 1, 1, 6, 20, 40'h11111, 40'h22222));
    write_dte(base + 1, make_dte(1, 5, 16'h0101, 1, 1, 1, 6, 20, 40'h11111, 40'h22222));
    write_dte(base + 2, make_dte(1, 2, 16'h0101, 1, 1, 1, 0, 20, 40'h11111, 40'h22222));
    write_dte(base + 3, make_dte(1, 4, 16'h0101, 1, 1, 1, 7, 20, 40'h11111, 40'h22222));
    write_dte(base + 4, make_dte(1, 3, 16'h0101, 1, 1, 1, 0, 21, 40'h11111, 40'h22222));
    write_dte(base + 5, make_dte(1, 1, 16'h0101, 1, 1, 1, 0, 31, 40'h11111, 40'h22222));
    write_dte(base + 6, make_dte(1, 0, 16'h0101, 0, 0, 0, 7, 0, 40'h0, 40'h0));
    write_dte(base + 7, make_dte(1, 7, 16'h0101, 1, 1, 1, 6, 20, 40'h11111, 40'h22222));
    write_dte(base + 8, good);
    foreach (e[i]) begin
      if (i == 7 || i == 35 || i == 45 || i == 64 || i == 116 || i == 130 || i == 180 ||
          i == 255) begin
        logic [255:0] bad = good;
        bad[i] = 1'b1;
        write_dte(base + 16 + i % 64, bad);
      end
    end
    write_dte(base + 9, good);
    write_dte(base + 10, good);
    write_dte(base + 11, good);
    mem_err[dte_addr(base+9)>>4] = `SK_AXI_RESP_SLVERR;
    mem_err[(dte_addr(base+10)>>4)+1] = `SK_AXI_RESP_DECERR;
    mem_err[dte_addr(base+11)>>4] = `SK_AXI_RESP_DECERR;
    mem_err[(dte_addr(base+11)>>4)+1] = `SK_AXI_RESP_SLVERR;
    for (int n = 0; n < 12; n++) begin
      dev_t exp = expect_dev(base + n);
      dev_case($sformatf("check %0d", n), base + n, 1);
      dev_case($sformatf("check %0d again", n), base + n, exp.status == `SK_ST_OK ? 0 : 1);
    end
    for (int n = 16; n < 80; n++) begin
      if (mem.exists(dte_addr(base + n) >> 4)) begin
        dev_case($sformatf("reserved %0d", n), base + n, 1);
        dev_case($sformatf("reserved %0d again", n), base + n, 1);
      end
    end
    reads_before = ar_count;
    dev_case("rid range", int'(DT_SIZE), 1);
    dev_case("rid range top", 16'hFFFF, 1);
    if (ar_count != reads_before) fail("rid out of range read memory");
  endtask

  // a move of the device table while reads wait on the address channel. The first read
  // holds the channel, so the second is issued only after the move and must still read
  // the table whose size it was checked against.
  task automatic test_table_move();
    localparam logic [`SK_PPN_W-1:0] NEW_BASE = 40'h00_0002_0000;
    logic [255:0] first = make_dte(1, 1, 16'h0015, 1, 1, 0, 0, 0, 40'h0, 40'h0);
    logic [255:0] second = make_dte(1, 2, 16'h0014, 1, 0, 0, 3, 0, 40'h14000, 40'h0);
    logic [255:0] outside = make_dte(1, 2, 16'h0EEE, 0, 1, 0, 3, 0, 40'hEE000, 40'h0);
    logic [47:0] a = ({NEW_BASE, 12'h000} + 52'(16'h0014 * 32)) >> 4;
    int seen = accepted;
    int reads_before = ar_count;
    write_dte(16'h0015, first);
    write_dte(16'h0014, second);
    mem[a] = outside[127:0];
    mem[a+1] = outside[255:128];
    cfg_dt_size = 17'd64;
    ar_ready_pct = 0;
    repeat (2) @(negedge clk);
    fork
      begin
        lookup_t rec;
        int f;
        access (16'h0015, rec, f);
        check_dev("table move first", rec, decode_dte(first));
      end
      begin
        lookup_t rec;
        int f;
        repeat (2) @(posedge clk);
        access (16'h0014, rec, f);
        check_dev("table move second", rec, decode_dte(second));
      end
      begin
        while (accepted < seen + 2) @(posedge clk);
        @(negedge clk);
        cfg_dt_base = NEW_BASE;
        cfg_dt_size = 17'd16;
        repeat (8) @(negedge clk);
        ar_ready_pct = 100;
      end
    join
    if (ar_count != reads_before + 2) fail("table move: reads lost or added");
    if (last_ar_addr != dte_addr(16'h0014)) begin
      fail($sformatf(
           "read after the table move at %0h, expected %0h", last_ar_addr, dte_addr(16'h0014)));
    end
    cfg_dt_base  = DT_BASE;
    cfg_dt_size  = DT_SIZE;
    ar_ready_pct = 80;
    invalidate(`SK_INV_DEVICE, 16'h0014, 16'h0, 1'b0);
    invalidate(`SK_INV_DEVICE, 16'h0015, 16'h0, 1'b0);
  endtask

  task automatic test_buffers_full();
    int seen = refused;
    lat_min = 150;
    lat_max = 200;
    for (int n = 0; n < 6; n++) begin
      write_dte(16'h0400 + n, make_dte(1, 1, n, 1, 0, 0, 0, 0, 40'h0, 40'h0));
    end
    fork
      dev_case("full 0", 16'h0400, 1);
      dev_case("full 1", 16'h0401, 1);
      dev_case("full 2", 16'h0402, 1);
      dev_case("full 3", 16'h0403, 1);
      begin
        repeat (20) @(posedge clk);
        if (cbuf_avail) fail("cbuf_avail with every buffer busy");
        dev_case("full 4", 16'h0404, 1);
      end
      begin
        repeat (22) @(posedge clk);
        dev_case("full 5", 16'h0405, 1);
      end
    join
    if (refused == seen) fail("no miss was refused with every buffer busy");
    lat_min = 4;
    lat_max = 20;
  endtask

  task automatic test_stale();
    lookup_t rec;
    int f;
    lat_min = 40;
    lat_max = 50;
    write_dte(16'h0500, make_dte(1, 3, 16'h0033, 1, 1, 0, 0, 4, 40'h0, 40'h44444));
    fork
      begin
        access (16'h0500, rec, f);
        if (!rec.stale) fail("fetch during an invalidation not stale");
        check_dev("stale fetch", rec, expect_dev(16'h0500));
      end
      begin
        repeat (15) @(posedge clk);
        invalidate(`SK_INV_PAGES, 16'h0, 16'h0033, 1'b0);
      end
    join
    lat_min = 4;
    lat_max = 20;
    dev_case("after stale fetch", 16'h0500, 1);
    dev_case("after refetch", 16'h0500, 0);
  endtask

  task automatic test_inv_device();
    write_dte(16'h0600, make_dte(1, 2, 16'h0060, 1, 1, 0, 4, 0, 40'h60000, 40'h0));
    write_dte(16'h0601, make_dte(1, 2, 16'h0061, 1, 0, 0, 4, 0, 40'h61000, 40'h0));
    dev_case("inv a", 16'h0600, 1);
    dev_case("inv b", 16'h0601, 1);
    write_dte(16'h0600, make_dte(1, 4, 16'h0060, 0, 1, 1, 5, 9, 40'h60001, 40'h60002));
    invalidate(`SK_INV_DEVICE, 16'h0600, 16'h0, 1'b0);
    dev_case("inv a after", 16'h0600, 1);
    dev_case("inv b after", 16'h0601, 0);
    invalidate(`SK_INV_PAGES, 16'h0600, 16'h0060, 1'b1);
    dev_case("pages keep device entry", 16'h0600, 0);
  endtask

  // a second request of a device at each offset from its first, released at once, so
  // that one probe misses in the fill cycle and asks for the entry again
  task automatic test_refill_race();
    crel_pct = 100;
    bubble_pct = 0;
    ar_ready_pct = 100;
    lat_min = 20;
    lat_max = 20;
    for (int delay = 16; delay < 40; delay++) begin
      write_dte(16'h0900 + delay, make_dte(1, 2, delay, 1, 1, 0, 3, 0, 40'h90000, 40'h0));
      fork
        dev_case("refill race first", 16'h0900 + delay, 1);
        begin
          lookup_t rec;
          int f;
          repeat (delay) @(posedge clk);
          access (16'h0900 + delay, rec, f);
          check_dev("refill race second", rec, expect_dev(16'h0900 + delay));
        end
      join
      dev_case("refill race after", 16'h0900 + delay, 0);
    end
    crel_pct = 50;
    bubble_pct = 20;
    ar_ready_pct = 80;
    lat_min = 4;
    lat_max = 20;
  endtask

  // lookups of the victim while a fill replaces it
  task automatic test_victim_race();
    write_dte(16'h0A00, make_dte(1, 1, 16'h00A0, 1, 1, 0, 0, 0, 40'h0, 40'h0));
    write_dte(16'h0A01, make_dte(1, 2, 16'h00A1, 0, 1, 1, 5, 0, 40'hA1000, 40'h0));
    for (int n = 0; n < DEV_ENTRIES; n++) begin
      write_dte(16'h0A10 + n, make_dte(1, 1, 16'h0A10 + n, 1, 0, 0, 0, 0, 40'h0, 40'h0));
    end
    for (int round = 0; round < 8; round++) begin
      bit stop = 0;
      dev_case("victim", 16'h0A00, -1);
      for (int n = 1; n < DEV_ENTRIES; n++) dev_case("victim fill", 16'h0A10 + n, -1);
      bubble_pct = round * 10;
      fork
        begin
          dev_case("victim replacement", 16'h0A01, 1);
          stop = 1;
        end
        while (!stop) begin
          dev_case("victim lookup", 16'h0A00, -1);
        end
        while (!stop) begin
          dev_case("victim lookup", 16'h0A00, -1);
        end
      join
      invalidate(`SK_INV_DEVICE, 16'h0A01, 16'h0, 1'b0);
    end
    bubble_pct = 20;
  endtask

  task automatic test_replacement();
    for (int n = 0; n <= DEV_ENTRIES; n++) begin
      write_dte(16'h0700 + n, make_dte(1, 1, n, 1, 1, 0, 0, 0, 40'h0, 40'h0));
    end
    for (int n = 0; n < DEV_ENTRIES; n++) dev_case("fill", 16'h0700 + n, 1);
    for (int n = 0; n < DEV_ENTRIES; n++) dev_case("resident", 16'h0700 + n, 0);
    dev_case("one more", 16'h0700 + DEV_ENTRIES, 1);
    for (int n = 1; n <= DEV_ENTRIES; n++) dev_case("kept", 16'h0700 + n, 0);
    dev_case("evicted", 16'h0700, 1);
  endtask

  // pasid contexts
  task automatic pasid_case(input string what, input int walker, input int rid, input int domain,
                            input int pasid, input logic [39:0] pt_ptr, input int want_reads,
                            output prsp_t r);
    int reads_before = ar_count;
    pasid_access(walker, 16'(rid), 16'(domain), 20'(pasid), pt_ptr, r);
    check_pctx(what, r, expect_pctx(pt_ptr, pasid));
    if (want_reads >= 0 && ar_count - reads_before != want_reads) begin
      fail($sformatf("%s: %0d reads, expected %0d", what, ar_count - reads_before, want_reads));
    end
  endtask

  task automatic test_pasid_basic();
    prsp_t r;
    logic [39:0] pt = 40'h55000;
    write_pte(pt, 20'h00123, make_pte(1, 4, 40'h00777));
    pasid_case("pasid fetch", 2, 16'h0030, 5, 20'h00123, pt, 1, r);
    if (last_ar_addr != pte_addr(pt, 20'h00123) || last_ar_len != 2'd0)
      fail($sformatf("pasid read at %0h len %0d", last_ar_addr, last_ar_len));
    if (r.spa_valid) fail("root spa valid after a fetch");
    pasid_case("pasid hit", 3, 16'h0030, 5, 20'h00123, pt, 0, r);
    if (r.spa_valid) fail("root spa valid reads_before an update");
    pasid_update(16'h0030, 20'h00123, 40'hAAAAA);
    repeat (6) @(posedge clk);
    pasid_case("pasid spa", 4, 16'h0030, 5, 20'h00123, pt, 0, r);
    if (!r.spa_valid || r.spa != 40'hAAAAA) fail("root spa not kept");
    pasid_case("other rid", 4, 16'h0031, 5, 20'h00123, pt, 1, r);
    pasid_case("other pasid", 5, 16'h0030, 5, 20'h00124, pt, 1, r);
  endtask

  task automatic test_pasid_checks();
    prsp_t r;
    logic [39:0] pt = 40'h56000;
    logic [127:0] bad = make_pte(1, 3, 40'h00888);
    write_pte(pt, 0, make_pte(0, 3, 40'h00888));
    write_pte(pt, 1, make_pte(1, 0, 40'h00888));
    write_pte(pt, 2, make_pte(1, 7, 40'h00888));
    bad[5] = 1'b1;
    write_pte(pt, 3, bad);
    bad = make_pte(1, 3, 40'h00888);
    bad[100] = 1'b1;
    write_pte(pt, 4, bad);
    write_pte(pt, 5, make_pte(1, 6, 40'h00888));
    write_pte(pt, 6, make_pte(1, 1, 40'h00888));
    write_pte(pt, 7, make_pte(1, 2, 40'h00888));
    mem_err[pte_addr(pt, 6)>>4] = `SK_AXI_RESP_SLVERR;
    mem_err[pte_addr(pt, 7)>>4] = `SK_AXI_RESP_DECERR;
    for (int n = 0; n < 8; n++) begin
      pctx_t exp = expect_pctx(pt, n);
      pasid_case($sformatf("pasid check %0d", n), n, 16'h0040, 6, n, pt, 1, r);
      pasid_case($sformatf("pasid check %0d again", n), n, 16'h0040, 6, n, pt,
                 exp.status == `SK_ST_OK ? 0 : 1, r);
    end
  endtask

  task automatic test_pasid_join();
    int reads_before = ar_count;
    logic [39:0] pt = 40'h57000;
    lat_min = 40;
    lat_max = 60;
    write_pte(pt, 9, make_pte(1, 5, 40'h00999));
    fork
      begin
        prsp_t r;
        pasid_access(0, 16'h0050, 16'h0007, 20'd9, pt, r);
        check_pctx("join 0", r, expect_pctx(pt, 9));
      end
      begin
        prsp_t r;
        pasid_access(1, 16'h0050, 16'h0007, 20'd9, pt, r);
        check_pctx("join 1", r, expect_pctx(pt, 9));
      end
      begin
        prsp_t r;
        repeat (5) @(posedge clk);
        pasid_access(6, 16'h0050, 16'h0007, 20'd9, pt, r);
        check_pctx("join 6", r, expect_pctx(pt, 9));
      end
    join
    if (ar_count != reads_before + 1)
      fail($sformatf("joined misses read %0d times", ar_count - reads_before));
    lat_min = 4;
    lat_max = 20;
  endtask

  task automatic test_pasid_inv();
    prsp_t r;
    logic [39:0] pt_a = 40'h58000;
    logic [39:0] pt_b = 40'h59000;
    write_pte(pt_a, 1, make_pte(1, 4, 40'h0A001));
    write_pte(pt_a, 2, make_pte(1, 4, 40'h0A002));
    write_pte(pt_b, 1, make_pte(1, 4, 40'h0B001));
    pasid_case("inv fill a1", 0, 16'h0060, 16'h0010, 1, pt_a, 1, r);
    pasid_case("inv fill a2", 1, 16'h0060, 16'h0010, 2, pt_a, 1, r);
    pasid_case("inv fill b1", 2, 16'h0061, 16'h0011, 1, pt_b, 1, r);
    invalidate(`SK_INV_PAGES, 16'h0, 16'h0010, 1'b0);
    pasid_case("stage 1 keeps a1", 0, 16'h0060, 16'h0010, 1, pt_a, 0, r);
    write_pte(pt_a, 1, make_pte(1, 3, 40'h0A101));
    invalidate(`SK_INV_DEVICE, 16'h0060, 16'h0, 1'b0);
    pasid_case("device a1", 0, 16'h0060, 16'h0010, 1, pt_a, 1, r);
    pasid_case("device a2", 1, 16'h0060, 16'h0010, 2, pt_a, 1, r);
    pasid_case("device keeps b1", 2, 16'h0061, 16'h0011, 1, pt_b, 0, r);
    invalidate(`SK_INV_PAGES, 16'h0, 16'h0011, 1'b1);
    pasid_case("domain b1", 2, 16'h0061, 16'h0011, 1, pt_b, 1, r);
    pasid_case("domain keeps a1", 0, 16'h0060, 16'h0010, 1, pt_a, 0, r);
  endtask

  task automatic test_pasid_stale();
    prsp_t r;
    logic [39:0] pt = 40'h5A000;
    lat_min = 40;
    lat_max = 50;
    write_pte(pt, 3, make_pte(1, 2, 40'h0C003));
    fork
      pasid_case("stale pasid fetch", 3, 16'h0070, 16'h0020, 3, pt, 1, r);
      begin
        repeat (12) @(posedge clk);
        invalidate(`SK_INV_PAGES, 16'h0, 16'h0999, 1'b0);
      end
    join
    lat_min = 4;
    lat_max = 20;
    pasid_case("stale pasid not kept", 3, 16'h0070, 16'h0020, 3, pt, 1, r);
    pasid_case("refetch kept", 3, 16'h0070, 16'h0020, 3, pt, 0, r);
  endtask

  // reset in mid-traffic, then a request in the first cycle after it
  task automatic test_reset();
    lookup_t rec;
    int f;
    prsp_t r;
    lat_min = 30;
    lat_max = 60;
    write_dte(16'h0800, make_dte(1, 2, 16'h0080, 1, 1, 0, 2, 0, 40'h80000, 40'h0));
    write_pte(40'h5B000, 1, make_pte(1, 2, 40'h0D001));
    dev_case("before reset", 16'h0800, 1);
    fork
      begin
        fork
          dev_case("cut by reset", 16'h0801, 1);
          pasid_case("cut by reset", 0, 16'h0080, 16'h0080, 1, 40'h5B000, 1, r);
          invalidate(`SK_INV_DEVICE, 16'h0800, 16'h0, 1'b0);
        join
      end
      begin
        repeat (12) @(posedge clk);
      end
    join_any
    disable fork;
    inv_valid <= 1'b0;
    slot_busy = '0;
    quiet_errors = 0;
    bubble_pct = 0;
    reset_dut(3);
    if (quiet_errors != 0) fail("valid or ready output high during reset");
    lat_min = 4;
    lat_max = 20;
    bubble_pct = 0;
    fork
      dev_case("first after reset", 16'h0800, 1);
      pasid_case("pasid first after reset", 1, 16'h0080, 16'h0080, 1, 40'h5B000, -1, r);
      begin
        @(posedge clk);
        if (!rst_n || p1_op != `SK_OP_LOOKUP || !pc_req_valid || !pc_req_ready) begin
          fail("no request in the first cycle after reset");
        end
      end
    join
    bubble_pct = 20;
    pasid_case("pasid after reset", 1, 16'h0080, 16'h0080, 1, 40'h5B000, 0, r);
  endtask

  // random traffic with invalidations that change entries
  localparam int RAND_RIDS = 80;
  localparam int RAND_PASIDS = 4;
  localparam int RAND_BASE = 16'h1000;

  logic [255:0] prev_dte[RAND_RIDS];
  int dte_changed[RAND_RIDS];
  logic [127:0] prev_pte[RAND_RIDS][RAND_PASIDS];
  int rand_checks = 0;
  int rand_hits = 0;
  int rand_spa = 0;
  bit rand_stop = 0;

  function automatic logic [39:0] rand_pt(input int n);
    return 40'h60000 + 40'(n);
  endfunction

  function automatic logic [39:0] spa_of(input int rid, input int pasid, input logic [39:0] root);
    return root ^ 40'(rid << 20) ^ 40'(pasid << 8) ^ 40'h5_0000_0000;
  endfunction

  function automatic logic [255:0] random_dte(input int n);
    int mode = $urandom_range(4);
    logic [255:0] e;
    e = make_dte(
        1,
        mode,
        n % 8,
        1'($urandom),
        1'($urandom),
        1'($urandom),
        $urandom_range(
            1, 6
        ),
        $urandom_range(
            20
        ),
        40'($urandom),
        40'($urandom)
    );
    case ($urandom_range(
        19
    ))
      0: e[0] = 1'b0;
      1: e[$urandom_range(255, 180)] = 1'b1;
      2: e[3:1] = 3'($urandom_range(7, 5));
      default: ;
    endcase
    return e;
  endfunction

  function automatic logic [127:0] random_pte();
    logic [127:0] e = make_pte(1, $urandom_range(1, 6), 40'($urandom));
    if ($urandom_range(15) == 0) e[0] = 1'b0;
    if ($urandom_range(15) == 0) e[$urandom_range(127, 52)] = 1'b1;
    return e;
  endfunction

  task automatic rand_dev_agent();
    while (!rand_stop) begin
      int n = $urandom_range(RAND_RIDS - 1);
      int rid = RAND_BASE + n;
      lookup_t rec;
      int f;
      int start = cyc;
      dev_t now;
      dev_t old;
      access (16'(rid), rec, f);
      now = expect_dev(rid);
      old = decode_dte(prev_dte[n]);
      rand_checks++;
      if (f == 0) rand_hits++;
      if (rec.stale) continue;
      if (start > dte_changed[n]) begin
        check_dev("random", rec, now);
      end else if (rec.dev != now && !(rec.dev.status == old.status && rec.dev.reason == old.reason
                 && (old.status != `SK_ST_OK || (rec.dev.domain == old.domain &&
                 rec.dev.s2_root == old.s2_root && rec.dev.pt_ptr == old.pt_ptr)))) begin
        check_dev("random overlapped", rec, now);
      end
      repeat ($urandom_range(3)) @(posedge clk);
    end
  endtask

  task automatic rand_walker(input int walker);
    while (!rand_stop) begin
      int n = $urandom_range(RAND_RIDS - 1);
      int pasid = $urandom_range(RAND_PASIDS - 1);
      int start = cyc;
      prsp_t r;
      pctx_t now;
      pasid_access(walker, 16'(RAND_BASE + n), 16'(n % 8), 20'(pasid), rand_pt(n), r);
      now = expect_pctx(rand_pt(n), pasid);
      rand_checks++;
      if (r.spa_valid) begin
        rand_spa++;
        if (r.spa != spa_of(n, pasid, r.ctx.root)) fail("root spa from another entry");
      end
      if (start > dte_changed[n]) begin
        check_pctx("random pasid", r, now);
      end else if (r.ctx != now && r.ctx != decode_pte(prev_pte[n][pasid])) begin
        check_pctx("random pasid overlapped", r, now);
      end
      if (r.ctx.status == `SK_ST_OK && !r.spa_valid && $urandom_range(1)) begin
        fork
          begin
            automatic logic [15:0] rid = 16'(RAND_BASE + n);
            automatic int p = pasid;
            automatic logic [39:0] spa = spa_of(n, pasid, r.ctx.root);
            @(negedge clk);
            if (!pc_upd_valid) begin
              pc_upd_valid <= 1'b1;
              pc_upd_rid <= rid;
              pc_upd_pasid <= 20'(p);
              pc_upd_root_spa <= spa;
              @(negedge clk);
              pc_upd_valid <= 1'b0;
            end
          end
        join_none
      end
      repeat ($urandom_range(4)) @(posedge clk);
    end
  endtask

  task automatic rand_invalidator();
    while (!rand_stop) begin
      int n = $urandom_range(RAND_RIDS - 1);
      repeat ($urandom_range(40, 200)) @(posedge clk);
      if (rand_stop) break;
      case ($urandom_range(
          2
      ))
        0: begin
          // a device entry and its pasid table change together with the invalidation, and
          // lookups that overlap the change may see either version
          dte_changed[n] = cyc + TIMEOUT;
          prev_dte[n] = {
            mem_read((dte_addr(RAND_BASE + n) >> 4) + 1), mem_read(dte_addr(RAND_BASE + n) >> 4)
          };
          for (int p = 0; p < RAND_PASIDS; p++) begin
            prev_pte[n][p] = mem_read(pte_addr(rand_pt(n), p) >> 4);
            write_pte(rand_pt(n), p, random_pte());
          end
          write_dte(RAND_BASE + n, random_dte(n));
          invalidate(`SK_INV_DEVICE, 16'(RAND_BASE + n), 16'h0, 1'b0);
          dte_changed[n] = cyc;
        end
        1: invalidate(`SK_INV_PAGES, 16'h0, 16'($urandom_range(7)), 1'b1);
        default: invalidate(`SK_INV_PAGES, 16'h0, 16'($urandom_range(7)), 1'b0);
      endcase
    end
  endtask

  task automatic test_random(input int cycles);
    for (int n = 0; n < RAND_RIDS; n++) begin
      write_dte(RAND_BASE + n, random_dte(n));
      prev_dte[n] = {
        mem_read((dte_addr(RAND_BASE + n) >> 4) + 1), mem_read(dte_addr(RAND_BASE + n) >> 4)
      };
      dte_changed[n] = 0;
      for (int p = 0; p < RAND_PASIDS; p++) begin
        write_pte(rand_pt(n), p, random_pte());
        prev_pte[n][p] = mem_read(pte_addr(rand_pt(n), p) >> 4);
      end
      if ($urandom_range(24) == 0) mem_err[dte_addr(RAND_BASE+n)>>4] = `SK_AXI_RESP_SLVERR;
      if ($urandom_range(24) == 0) mem_err[pte_addr(rand_pt(n), 0)>>4] = `SK_AXI_RESP_DECERR;
    end
    lat_min = 4;
    lat_max = 80;
    ar_ready_pct = 60;
    rand_stop = 0;
    fork
      rand_dev_agent();
      rand_dev_agent();
      rand_dev_agent();
      rand_dev_agent();
      rand_dev_agent();
      rand_dev_agent();
      rand_walker(0);
      rand_walker(1);
      rand_walker(2);
      rand_walker(3);
      rand_walker(4);
      rand_walker(5);
      rand_walker(6);
      rand_walker(7);
      rand_invalidator();
      begin
        repeat (cycles) @(posedge clk);
        rand_stop = 1;
      end
    join
    $display("random: %0d results checked, %0d device hits, %0d root spa hits", rand_checks,
             rand_hits, rand_spa);
    if (rand_hits == 0 || rand_spa == 0) fail("random traffic hit no cache");
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace = $test$plusargs("trace");
    p1_op = `SK_OP_NONE;
    cm_valid = 1'b0;
    crel_valid = 1'b0;
    pc_req_valid = 1'b0;
    pc_upd_valid = 1'b0;
    inv_valid = 1'b0;
    inv_type = `SK_INV_NONE;
    inv_rid = '0;
    inv_domain = '0;
    inv_stage2 = 1'b0;
    m_ar_ready = 1'b0;
    mr_valid = 1'b0;
    cfg_dt_base = DT_BASE;
    cfg_dt_size = DT_SIZE;
    for (int b = 0; b < BUFS; b++) begin
      cd_count[b] = 0;
      cd_last[b] = 0;
      buf_users[b] = 0;
      buf_release[b] = 1'b0;
    end
    for (int w = 0; w < WALKERS; w++) preq[w] = '{default: '0};
    repeat (4) @(negedge clk);
    if (quiet_errors != 0) fail("valid or ready output high during reset");
    rst_n <= 1'b1;
    test_basic();
    test_merge();
    test_checks();
    test_table_move();
    test_buffers_full();
    test_stale();
    test_inv_device();
    test_replacement();
    test_refill_race();
    test_victim_race();
    test_pasid_basic();
    test_pasid_checks();
    test_pasid_join();
    test_pasid_inv();
    test_pasid_stale();
    test_reset();
    test_random(20000);
    repeat (10) @(posedge clk);
    if (errors == 0) begin
      $display("tb_ctx: PASS (%0d lookups, %0d misses, %0d releases, %0d reads)", lk_next_id,
               cm_count, crel_count, ar_count);
      $display("TEST PASSED ctx");
    end else begin
      $fatal(1, "tb_ctx: FAIL with %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #2000000;
    $error("tb_ctx: global timeout");
    $finish;
  end

endmodule
