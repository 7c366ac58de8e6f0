`include "sk_defs.vh"

module sk_req_formal (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     s_req_valid,
    input logic [              2:0] s_req_tag_low,
    input logic                     s_req_rid_low,
    input logic                     s_req_pasid_valid,
    input logic [  `SK_PASID_W-1:0] s_req_pasid,
    input logic [     `SK_VA_W-1:0] s_req_addr,
    input logic [    `SK_LEN_W-1:0] s_req_len,
    input logic                     s_req_write,
    input logic [   `SK_KIND_W-1:0] s_req_kind,
    input logic                     m_rsp_ready,
    input logic                     s_rel_valid,
    input logic [              2:0] s_rel_tag_low,
    input logic                     mnt_valid,
    input logic                     mnt_scan,
    input logic                     c2_hit,
    input logic                     c2_stale,
    input logic [     `SK_ST_W-1:0] c2_status,
    input logic [ `SK_REASON_W-1:0] c2_reason,
    input logic [    `SK_DOM_W-1:0] c2_domain,
    input logic [   `SK_MODE_W-1:0] c2_mode,
    input logic                     c2_r,
    input logic                     c2_w,
    input logic                     c2_ats,
    input logic [`SK_PT_SIZE_W-1:0] c2_pt_size,
    input logic [    `SK_PPN_W-1:0] c3_s2_root,
    input logic [  `SK_DEPTH_W-1:0] c3_s2_depth,
    input logic [    `SK_PPN_W-1:0] c3_pt_ptr,
    input logic                     t3_hit,
    input logic [    `SK_PPN_W-1:0] t3_ppn,
    input logic [   `SK_SIZE_W-1:0] t3_size,
    input logic                     t3_r,
    input logic                     t3_w,
    input logic                     t5_hit,
    input logic [    `SK_PPN_W-1:0] t5_ppn,
    input logic [   `SK_SIZE_W-1:0] t5_size,
    input logic                     t5_r,
    input logic                     t5_w,
    input logic                     cm_ack_accept,
    input logic [   `SK_CBUF_W-1:0] cm_ack_buf,
    input logic                     cm_ack_done,
    input logic                     cd_valid,
    input logic [   `SK_CBUF_W-1:0] cd_buf,
    input logic                     cbuf_avail,
    input logic [   `SK_WACK_W-1:0] wa_kind,
    input logic [ `SK_WALKER_W-1:0] wa_walker,
    input logic [     `SK_ST_W-1:0] wa_status,
    input logic [ `SK_REASON_W-1:0] wa_reason,
    input logic [    `SK_PPN_W-1:0] wa_ppn,
    input logic [   `SK_SIZE_W-1:0] wa_size,
    input logic                     wa_r,
    input logic                     wa_w,
    input logic                     wf_valid,
    input logic [  `SK_WALKERS-1:0] walker_held,
    input logic [ `SK_WALKER_W-1:0] wf_walker,
    input logic                     dl_valid,
    input logic [ `SK_WALKER_W-1:0] dl_walker,
    input logic [     `SK_ST_W-1:0] dl_status,
    input logic [ `SK_REASON_W-1:0] dl_reason,
    input logic [    `SK_PPN_W-1:0] dl_ppn,
    input logic [   `SK_SIZE_W-1:0] dl_size,
    input logic                     dl_r,
    input logic                     dl_w,
    input logic                     dl_rewait_others,
    input logic [    `SK_RID_W-1:0] dl_rid,
    input logic                     inv_window,
    input logic                     fn_valid,
    input logic                     fn_dma,
    input logic                     cfg_te
);

  localparam SLOTS = `SK_SLOTS;
  localparam TAGS = 8;
  localparam EPOCHS = 4;
  localparam S_FREE = 4'd0;
  localparam S_PIPE = 4'd1;
  localparam S_QUEUED = 4'd10;

  // eight tags and two requesters, upper bits tied low
  wire  [     `SK_TAG_W-1:0] s_req_tag = `SK_TAG_W'(s_req_tag_low);
  wire  [     `SK_RID_W-1:0] s_req_rid = {{(`SK_RID_W - 1) {1'b0}}, s_req_rid_low};
  wire  [     `SK_TAG_W-1:0] s_rel_tag = `SK_TAG_W'(s_rel_tag_low);

  logic                      s_req_ready;
  logic                      m_rsp_valid;
  logic [     `SK_TAG_W-1:0] m_rsp_tag;
  logic                      m_rsp_status;
  logic [      `SK_PA_W-1:0] m_rsp_addr;
  logic [    `SK_SIZE_W-1:0] m_rsp_size;
  logic                      m_rsp_read_ok;
  logic                      m_rsp_write_ok;
  logic                      s_rel_ready;
  logic [      `SK_OP_W-1:0] p1_op;
  logic [    `SK_SLOT_W-1:0] p1_slot;
  logic                      p1_cbuf_valid;
  logic [    `SK_CBUF_W-1:0] p1_cbuf;
  logic [     `SK_RID_W-1:0] p1_rid;
  logic                      p1_pasid_valid;
  logic [   `SK_PASID_W-1:0] p1_pasid;
  logic [      `SK_VA_W-1:0] p1_addr;
  logic                      cm_valid;
  logic [    `SK_SLOT_W-1:0] cm_slot;
  logic [     `SK_RID_W-1:0] cm_rid;
  logic                      cm_ack_valid;
  logic [    `SK_SLOT_W-1:0] cm_ack_slot;
  logic                      crel_valid;
  logic [    `SK_CBUF_W-1:0] crel_buf;
  logic                      wr_valid;
  logic [    `SK_SLOT_W-1:0] wr_slot;
  logic                      wr_rsv_valid;
  logic [  `SK_WALKER_W-1:0] wr_rsv_walker;
  logic                      wr_rsv_release;
  logic [     `SK_RID_W-1:0] wr_rid;
  logic [     `SK_DOM_W-1:0] wr_domain;
  logic [    `SK_MODE_W-1:0] wr_mode;
  logic [   `SK_PASID_W-1:0] wr_pasid;
  logic [     `SK_VPN_W-1:0] wr_vpn;
  logic [     `SK_PPN_W-1:0] wr_s2_root;
  logic [   `SK_DEPTH_W-1:0] wr_s2_depth;
  logic [     `SK_PPN_W-1:0] wr_pt_ptr;
  logic                      wr_stale;
  logic                      wa_valid;
  logic [    `SK_SLOT_W-1:0] wa_slot;
  logic                      ww_any;
  logic                      fn_ready;
  logic                      fn_done;
  logic                      ev_valid;
  logic [`SK_EVT_TYPE_W-1:0] ev_type;
  logic [  `SK_REASON_W-1:0] ev_reason;
  logic [     `SK_RID_W-1:0] ev_rid;
  logic                      ev_pasid_valid;
  logic [   `SK_PASID_W-1:0] ev_pasid;
  logic                      ev_write;
  logic [      `SK_VA_W-1:0] ev_addr;

  sk_req dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_req_valid      (s_req_valid),
      .s_req_ready      (s_req_ready),
      .s_req_tag        (s_req_tag),
      .s_req_rid        (s_req_rid),
      .s_req_pasid_valid(s_req_pasid_valid),
      .s_req_pasid      (s_req_pasid),
      .s_req_addr       (s_req_addr),
      .s_req_len        (s_req_len),
      .s_req_write      (s_req_write),
      .s_req_kind       (s_req_kind),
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
      .wf_valid         (wf_valid),
      .walker_held      (walker_held),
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

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // context and walk answers come one cycle after their request, for the
  // same slot, and nothing else about them is constrained
  logic                  cm_last;
  logic [`SK_SLOT_W-1:0] cm_slot_last;
  logic                  wr_last;
  logic [`SK_SLOT_W-1:0] wr_slot_last;

  always @(posedge clk) begin
    cm_last      <= rst_n && cm_valid;
    cm_slot_last <= cm_slot;
    wr_last      <= rst_n && wr_valid;
    wr_slot_last <= wr_slot;
  end

  assign cm_ack_valid = cm_last;
  assign cm_ack_slot  = cm_slot_last;
  assign wa_valid     = wr_last;
  assign wa_slot      = wr_slot_last;

  always @(*) assume (wa_kind <= `SK_WACK_CONTAINED);

  // the root complex's view of every tag
  wire accept = s_req_valid && s_req_ready;
  wire respond = m_rsp_valid && m_rsp_ready;
  wire [2:0] rsp_tag = m_rsp_tag[2:0];
  wire posted = s_req_write && s_req_kind != `SK_KIND_ATS;

  logic [TAGS-1:0] inflight;
  logic [TAGS-1:0] awaiting;
  logic [TAGS-1:0] tag_rid;
  logic [TAGS-1:0] tag_posted;
  logic [TAGS-1:0] tag_ats;
  logic [TAGS-1:0] earlier[TAGS];

  // a reserved kind always aborts, so every success but an ats answer waits
  // for its release
  wire released = s_rel_valid && s_rel_ready && awaiting[s_rel_tag_low];
  wire needs_release = respond && m_rsp_status == `SK_RSP_OK && !tag_ats[rsp_tag];

  // the root complex never presents a tag that the block owns
  always @(*) begin
    if (initialized && rst_n && s_req_valid) begin
      assume (!inflight[s_req_tag_low] && !awaiting[s_req_tag_low]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
      awaiting <= '0;
    end else begin
      if (respond) begin
        inflight[rsp_tag] <= 1'b0;
        if (needs_release) awaiting[rsp_tag] <= 1'b1;
      end
      if (released) awaiting[s_rel_tag_low] <= 1'b0;
      if (accept) begin
        inflight[s_req_tag_low]   <= 1'b1;
        tag_rid[s_req_tag_low]    <= s_req_rid_low;
        tag_posted[s_req_tag_low] <= posted;
        tag_ats[s_req_tag_low]    <= s_req_kind == `SK_KIND_ATS;
        for (int t = 0; t < TAGS; t++) begin
          earlier[t][s_req_tag_low] <= inflight[t] && !(respond && rsp_tag == t);
          earlier[s_req_tag_low][t] <= 1'b0;
        end
      end
    end
  end

  // tags that the fence in progress must wait for
  wire fence_go = fn_valid && fn_ready;
  logic [TAGS-1:0] covered;
  logic fence_dma;

  always @(posedge clk) begin
    if (!rst_n) begin
      covered   <= '0;
      fence_dma <= 1'b0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (fence_go) begin
          covered[t] <= (inflight[t] && !(respond && rsp_tag == t)) ||
              (fn_dma && awaiting[t] && !(released && s_rel_tag_low == t)) ||
              (fn_dma && needs_release && rsp_tag == t) || (accept && s_req_tag_low == t);
        end else begin
          covered[t] <= covered[t] && !(respond && rsp_tag == t && !(fence_dma && needs_release)) &&
              !(released && s_rel_tag_low == t);
        end
      end
      if (fence_go) fence_dma <= fn_dma;
    end
  end

  // tracker state
  localparam ENTRY_W = `SK_SLOT_W + `SK_TAG_W + 1 + `SK_PA_W + `SK_SIZE_W + 3;

  logic [           3:0] slot_state   [SLOTS];
  logic [ `SK_TAG_W-1:0] slot_tag     [SLOTS];
  logic [ `SK_RID_W-1:0] slot_rid     [SLOTS];
  logic [     SLOTS-1:0] slot_posted;
  logic [     SLOTS-1:0] slot_ats;
  logic [           1:0] slot_epoch   [SLOTS];
  logic [`SK_SLOT_W-1:0] slot_pred    [SLOTS];
  logic [     SLOTS-1:0] slot_wait;
  logic [     SLOTS-1:0] slot_tail;
  logic [     SLOTS-1:0] slot_ev_pend;

  genvar s;
  for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
    assign slot_state[s] = dut.u_table.g_slot[s].u_slot.state_reg;
    assign slot_tag[s] = dut.u_table.g_slot[s].u_slot.tag_reg;
    assign slot_rid[s] = dut.u_table.g_slot[s].u_slot.rid_reg;
    assign slot_posted[s]  = dut.u_table.g_slot[s].u_slot.write_reg &&
        dut.u_table.g_slot[s].u_slot.kind_reg != `SK_KIND_ATS;
    assign slot_ats[s] = dut.u_table.g_slot[s].u_slot.kind_reg == `SK_KIND_ATS;
    assign slot_epoch[s] = dut.u_table.g_slot[s].u_slot.epoch_reg;
    assign slot_pred[s] = dut.u_table.g_slot[s].u_slot.pred_reg;
    assign slot_wait[s] = dut.u_table.g_slot[s].u_slot.pred_wait_reg;
    assign slot_tail[s] = dut.u_table.g_slot[s].u_slot.tail_reg;
    assign slot_ev_pend[s] = dut.u_table.g_slot[s].u_slot.ev_pend_reg;
  end

  // lookups in the pipeline, and acknowledgements due
  localparam STAGES = 7;
  logic [STAGES-1:0] stage_live;
  logic [`SK_SLOT_W-1:0] stage_slot[STAGES];
  logic [`SK_TAG_W-1:0] stage_tag[STAGES];
  logic [`SK_KIND_W-1:0] stage_kind[STAGES];

  always @(*) begin
    stage_live[0] = dut.u_entry.op_reg == `SK_OP_LOOKUP;
    stage_slot[0] = dut.u_entry.slot_reg;
    stage_tag[0]  = dut.u_entry.tag_reg;
    stage_kind[0] = dut.u_entry.kind_reg;
    stage_live[1] = dut.u_pipe.p2_valid_reg;
    stage_slot[1] = dut.u_pipe.p2_slot_reg;
    stage_tag[1]  = dut.u_pipe.p2_tag_reg;
    stage_kind[1] = dut.u_pipe.p2_kind_reg;
    stage_live[2] = dut.u_pipe.p3_valid_reg;
    stage_slot[2] = dut.u_pipe.p3_slot_reg;
    stage_tag[2]  = dut.u_pipe.p3_tag_reg;
    stage_kind[2] = dut.u_pipe.p3_kind_reg;
    stage_live[3] = dut.u_pipe.p4_valid_reg && !dut.u_pipe.p4_done_reg;
    stage_slot[3] = dut.u_pipe.p4_slot_reg;
    stage_tag[3]  = dut.u_pipe.p4_tag_reg;
    stage_kind[3] = dut.u_pipe.p4_kind_reg;
    stage_live[4] = dut.u_pipe.p5_valid_reg && !dut.u_pipe.p5_done_reg;
    stage_slot[4] = dut.u_pipe.p5_slot_reg;
    stage_tag[4]  = dut.u_pipe.p5_tag_reg;
    stage_kind[4] = dut.u_pipe.p5_kind_reg;
    stage_live[5] = cm_last;
    stage_slot[5] = cm_slot_last;
    stage_tag[5]  = slot_tag[cm_slot_last];
    stage_kind[5] = dut.u_table.slot_kind[cm_slot_last*`SK_KIND_W+:`SK_KIND_W];
    stage_live[6] = wr_last;
    stage_slot[6] = wr_slot_last;
    stage_tag[6]  = slot_tag[wr_slot_last];
    stage_kind[6] = dut.u_table.slot_kind[wr_slot_last*`SK_KIND_W+:`SK_KIND_W];
  end

  wire p1_new = dut.u_entry.op_reg == `SK_OP_LOOKUP && dut.u_entry.new_reg;
  wire [`SK_SLOT_W-1:0] p1_new_slot = dut.u_entry.slot_reg;

  // response queue in order from its head
  logic [2:0] queue_count;
  logic [`SK_SLOT_W-1:0] queue_slot[4];
  logic [`SK_TAG_W-1:0] queue_tag[4];
  logic [3:0] queue_abort;
  logic [3:0] queue_release;
  logic [ENTRY_W-1:0] queue_entry;

  always @(*) begin
    queue_count = dut.u_rsp.u_queue.count_reg;
    for (int k = 0; k < 4; k++) begin
      queue_entry      = dut.u_rsp.u_queue.mem_reg[2'(dut.u_rsp.u_queue.rd_ptr_reg+k)];
      queue_slot[k]    = queue_entry[ENTRY_W-1-:`SK_SLOT_W];
      queue_tag[k]     = queue_entry[ENTRY_W-1-`SK_SLOT_W-:`SK_TAG_W];
      queue_abort[k]   = queue_entry[ENTRY_W-1-`SK_SLOT_W-`SK_TAG_W];
      queue_release[k] = queue_entry[0];
    end
  end

  // slot relations
  logic [SLOTS-1:0] held;
  logic [SLOTS-1:0] queued;
  logic [SLOTS-1:0] linked;
  logic [SLOTS-1:0] same[SLOTS];
  logic [SLOTS-1:0] older[SLOTS];

  always @(*) begin
    for (int a = 0; a < SLOTS; a++) begin
      held[a]   = slot_state[a] != S_FREE;
      queued[a] = slot_state[a] == S_QUEUED;
      linked[a] = held[a] && !(p1_new && p1_new_slot == a);
    end
    for (int a = 0; a < SLOTS; a++) begin
      for (int b = 0; b < SLOTS; b++) begin
        same[a][b]  = held[a] && held[b] && a != b && slot_rid[a] == slot_rid[b] &&
            slot_posted[a] == slot_posted[b];
        older[a][b] = held[a] && held[b] && a != b && earlier[slot_tag[a][2:0]][slot_tag[b][2:0]];
      end
    end
  end

  // number of slots holding each tag, and of each epoch
  logic [2:0] holders[TAGS];
  logic [2:0] queued_count;
  logic [3:0] epoch_slots[EPOCHS];
  logic [3:0] epoch_tags[EPOCHS];

  always @(*) begin
    queued_count = '0;
    for (int t = 0; t < TAGS; t++) holders[t] = '0;
    for (int e = 0; e < EPOCHS; e++) begin
      epoch_slots[e] = '0;
      epoch_tags[e]  = '0;
    end
    for (int k = 0; k < SLOTS; k++) begin
      queued_count = queued_count + {2'b00, queued[k]};
      for (int t = 0; t < TAGS; t++) begin
        holders[t] = holders[t] + {2'b00, held[k] && slot_tag[k] == t};
      end
      for (int e = 0; e < EPOCHS; e++) begin
        epoch_slots[e] = epoch_slots[e] + {3'b000, held[k] && slot_epoch[k] == e};
      end
    end
    for (int t = 0; t < TAGS; t++) begin
      for (int e = 0; e < EPOCHS; e++) begin
        epoch_tags[e] = epoch_tags[e] +
            {3'b000, dut.u_epoch.tag_out_reg[t] && dut.u_epoch.tag_epoch_reg[t] == e};
      end
    end
  end

  wire [`SK_TAG_W-1:0] pop_tag = dut.u_epoch.pop_tag_reg;
  wire [`SK_TAG_W-1:0] rel_tag = dut.u_epoch.rel_tag_reg;
  wire hold_due = dut.u_epoch.pop_valid_reg && dut.u_epoch.pop_release_reg;
  wire [1:0] cur_epoch = dut.u_epoch.cur_reg;

  // no slot of an older epoch, and after a dma fence no release of one
  logic older_epoch_free;
  always @(*) begin
    older_epoch_free = !(hold_due && dut.u_epoch.pop_epoch_reg != cur_epoch &&
        dut.u_epoch.fence_dma_reg);
    for (int k = 0; k < SLOTS; k++) begin
      if (held[k] && slot_epoch[k] != cur_epoch) older_epoch_free = 1'b0;
    end
    for (int t = 0; t < TAGS; t++) begin
      if (dut.u_epoch.fence_dma_reg && dut.u_epoch.tag_out_reg[t] &&
          dut.u_epoch.tag_epoch_reg[t] != cur_epoch && !(dut.u_epoch.rel_valid_reg &&
          dut.u_epoch.rel_tag_reg == t)) begin
        older_epoch_free = 1'b0;
      end
    end
  end

  logic order_ok;
  always @(*) begin
    order_ok = 1'b1;
    for (int t = 0; t < TAGS; t++) begin
      if (t != rsp_tag && inflight[t] && earlier[t][rsp_tag] && tag_rid[t] == tag_rid[rsp_tag] &&
          tag_posted[t] == tag_posted[rsp_tag]) begin
        order_ok = 1'b0;
      end
    end
  end

  // properties
  always @(*) begin
    if (initialized) begin
      // responses of one stream leave in acceptance order
      a_stream_order : assert (!respond || order_ok);
      // a response only for an outstanding tag
      a_rsp_outstanding : assert (!respond || (m_rsp_tag < TAGS && inflight[rsp_tag]));
      // a request is written only into a free slot
      a_alloc_free :
      assert (!dut.alloc_valid ||
                             (slot_state[dut.alloc_slot] == S_FREE && !slot_ev_pend[dut.alloc_slot]));
      // the fence completes only after every tag that it covers
      a_fence_drained : assert (!fn_done || covered == '0);
      a_fence_epochs : assert (!fn_done || older_epoch_free);
    end
  end

  genvar t;
  for (t = 0; t < TAGS; t = t + 1) begin : g_tag
    always @(*) begin
      if (initialized) begin
        // every outstanding tag sits in exactly one slot
        a_tag_held : assert (holders[t] == {2'b00, inflight[t]});
      end
    end
  end

  for (s = 0; s < SLOTS; s = s + 1) begin : g_held
    always @(*) begin
      if (initialized) begin
        // every held slot has an outstanding tag
        a_slot_tag : assert (!held[s] || (slot_tag[s] < TAGS && inflight[slot_tag[s][2:0]]));
      end
    end
  end

  // a dma fence that had to wait for a release
  logic release_waited;
  always @(posedge clk) begin
    if (!rst_n || fence_go) begin
      release_waited <= 1'b0;
    end else if (fence_dma && |(covered & awaiting)) begin
      release_waited <= 1'b1;
    end
  end

  // reachability of the cases that the properties are about
  always @(*) begin
    if (initialized) begin
      c_slots_full : cover (&held);
      c_stream_wait : cover (|(slot_wait & linked & ~queued));
      c_release_owed : cover (fence_dma && |(covered & awaiting));
      c_dma_fence_waited : cover (fn_done && fence_dma && release_waited);
    end
  end

  // strengthening invariants
  always @(*) begin
    if (initialized) begin
      i_queue_count :
      assert (queue_count <= 3'd4 && queued_count == queue_count &&
                              dut.u_rsp.u_queue.wr_ptr_reg == 2'(dut.u_rsp.u_queue.rd_ptr_reg + queue_count));
      i_ready_free :
      assert (!dut.u_entry.ready_reg || (slot_state[dut.u_entry.alloc_slot_reg] == S_FREE &&
                             !slot_ev_pend[dut.u_entry.alloc_slot_reg]));
      i_tags_out : assert (dut.u_epoch.tag_out_reg >> TAGS == '0);
      i_pop_tag : assert (!dut.u_epoch.pop_valid_reg || pop_tag < TAGS);
      i_fence_idle : assert (dut.u_epoch.fence_reg || covered == '0);
      i_fence_kind : assert (!dut.u_epoch.fence_reg || dut.u_epoch.fence_dma_reg == fence_dma);
      i_new_linked :
      assert (!p1_new || (held[p1_new_slot] && !slot_tail[p1_new_slot] &&
                             slot_rid[p1_new_slot] == dut.u_entry.rid_reg &&
                             slot_posted[p1_new_slot] == (dut.u_entry.write_reg &&
                             dut.u_entry.kind_reg != `SK_KIND_ATS)));
    end
  end

  for (t = 0; t < TAGS; t = t + 1) begin : g_tag_inv
    wire hold_here = hold_due && pop_tag == t;
    wire release_here = dut.u_epoch.rel_valid_reg && rel_tag == t;
    wire out_here = dut.u_epoch.tag_out_reg[t];
    wire [1:0] owner_epoch = hold_here ? dut.u_epoch.pop_epoch_reg : dut.u_epoch.tag_epoch_reg[t];
    logic [1:0] slot_owner_epoch;
    always @(*) begin
      slot_owner_epoch = '0;
      for (int k = 0; k < SLOTS; k++) begin
        if (held[k] && slot_tag[k] == t) slot_owner_epoch = slot_epoch[k];
      end
    end

    always @(*) begin
      if (initialized) begin
        i_one_owner : assert (!(inflight[t] && awaiting[t]));
        i_awaiting : assert (awaiting[t] == ((out_here && !release_here) || hold_here));
        i_hold_fresh : assert (!hold_here || !out_here);
        i_covered :
        assert (!covered[t] || (inflight[t] && slot_owner_epoch != cur_epoch) ||
                            (fence_dma && awaiting[t] && owner_epoch != cur_epoch));
      end
    end

    for (genvar u = t + 1; u < TAGS; u = u + 1) begin : g_pair
      always @(*) begin
        if (initialized) begin
          i_earlier : assert (!(inflight[t] && inflight[u] && earlier[t][u] && earlier[u][t]));
        end
      end
    end
  end

  for (genvar e = 0; e < EPOCHS; e = e + 1) begin : g_epoch
    always @(*) begin
      if (initialized) begin
        i_flight :
        assert (dut.u_epoch.flight_reg[e] == epoch_slots[e][2:0] +
                           {2'b00, dut.u_epoch.pop_valid_reg && dut.u_epoch.pop_epoch_reg == e});
        i_held : assert (dut.u_epoch.held_reg[e] == {7'd0, epoch_tags[e]});
      end
    end
  end

  for (s = 0; s < SLOTS; s = s + 1) begin : g_slot_inv
    logic older_queued;
    logic tail_ok;
    logic pred_ok;
    always @(*) begin
      older_queued = 1'b1;
      tail_ok = 1'b1;
      pred_ok = held[slot_pred[s]] && same[slot_pred[s]][s] && older[slot_pred[s]][s] &&
          !queued[slot_pred[s]] && linked[slot_pred[s]];
      for (int k = 0; k < SLOTS; k++) begin
        if (same[k][s] && older[k][s] && !queued[k]) older_queued = 1'b0;
        if (same[k][s] && older[s][k] && linked[k]) tail_ok = 1'b0;
        if (same[k][s] && older[slot_pred[s]][k] && older[k][s]) pred_ok = 1'b0;
      end
    end

    always @(*) begin
      if (initialized) begin
        i_tag_info :
        assert (!held[s] || (slot_rid[s] >> 1 == '0 &&
                             tag_rid[slot_tag[s][2:0]] == slot_rid[s][0] &&
                             tag_posted[slot_tag[s][2:0]] == slot_posted[s] &&
                             tag_ats[slot_tag[s][2:0]] == slot_ats[s]));
        i_free_tail : assert (held[s] || !slot_tail[s]);
        i_tail : assert (!linked[s] || slot_tail[s] == tail_ok);
        i_wait : assert (!linked[s] || (slot_wait[s] ? pred_ok : older_queued));
        i_queued_wait : assert (!queued[s] || !slot_wait[s]);
        i_new_youngest : assert (!(p1_new && p1_new_slot != s && held[s]) || older[s][p1_new_slot]);
      end
    end
  end

  // the age matrix orders held slots as they were accepted
  for (genvar a = 0; a < SLOTS; a = a + 1) begin : g_age
    for (genvar b = 0; b < SLOTS; b = b + 1) begin : g_other
      if (a != b) begin : g_pair
        always @(*) begin
          if (initialized && held[a] && held[b]) begin
            i_age : assert (dut.u_table.older[a*SLOTS+b] == older[a][b]);
            i_total : assert (older[a][b] != older[b][a]);
          end
        end
        for (genvar c = 0; c < SLOTS; c = c + 1) begin : g_third
          if (c != a && c != b) begin : g_chain
            always @(*) begin
              if (initialized) begin
                i_chain : assert (!(older[a][b] && older[b][c]) || older[a][c]);
              end
            end
          end
        end
      end
    end
  end

  for (genvar g = 0; g < STAGES; g = g + 1) begin : g_stage
    always @(*) begin
      if (initialized) begin
        i_stage_slot :
        assert (!stage_live[g] || (slot_state[stage_slot[g]] == S_PIPE &&
                               stage_tag[g] == slot_tag[stage_slot[g]] &&
                               stage_kind[g] == dut.u_table.slot_kind[stage_slot[g]*`SK_KIND_W+:`SK_KIND_W]));
      end
    end
    for (genvar h = g + 1; h < STAGES; h = h + 1) begin : g_other
      always @(*) begin
        if (initialized) begin
          i_stage_apart :
          assert (!(stage_live[g] && stage_live[h] && stage_slot[g] == stage_slot[h]));
        end
      end
    end
  end

  for (genvar k = 0; k < 4; k = k + 1) begin : g_queue
    always @(*) begin
      if (initialized && k < queue_count) begin
        i_queue_slot :
        assert (queued[queue_slot[k]] && queue_tag[k] == slot_tag[queue_slot[k]] &&
                               queue_release[k] == (!queue_abort[k] && !slot_ats[queue_slot[k]]));
      end
    end
    for (genvar j = k + 1; j < 4; j = j + 1) begin : g_later
      always @(*) begin
        if (initialized && j < queue_count) begin
          i_queue_apart : assert (queue_slot[k] != queue_slot[j]);
          i_queue_order :
          assert (!same[queue_slot[k]][queue_slot[j]] || older[queue_slot[k]][queue_slot[j]]);
        end
      end
    end
  end

endmodule
