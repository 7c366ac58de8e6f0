`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_formal (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      wr_valid,
    input logic [    `SK_SLOT_W-1:0] wr_slot,
    input logic                      wr_rsv_valid,
    input logic [  `SK_WALKER_W-1:0] wr_rsv_walker,
    input logic                      wr_rsv_release,
    input logic [     `SK_RID_W-1:0] wr_rid,
    input logic [     `SK_DOM_W-1:0] wr_domain,
    input logic [    `SK_MODE_W-1:0] wr_mode,
    input logic [   `SK_PASID_W-1:0] wr_pasid,
    input logic [     `SK_VPN_W-1:0] wr_vpn,
    input logic [     `SK_PPN_W-1:0] wr_s2_root,
    input logic [   `SK_DEPTH_W-1:0] wr_s2_depth,
    input logic [     `SK_PPN_W-1:0] wr_pt_ptr,
    input logic                      wr_stale,
    input logic                      wr_start_ok,
    input logic                      wr_start_ok_extra,
    input logic                      ww_any,
    input logic                      fl_ready,
    input logic                      fp_valid,
    input logic [  `SK_WALKER_W-1:0] fp_walker,
    input logic                      pc_req_ready,
    input logic                      pc_rsp_valid,
    input logic [  `SK_WALKER_W-1:0] pc_rsp_walker,
    input logic [      `SK_ST_W-1:0] pc_rsp_status,
    input logic [  `SK_REASON_W-1:0] pc_rsp_reason,
    input logic [     `SK_PPN_W-1:0] pc_rsp_root,
    input logic [   `SK_DEPTH_W-1:0] pc_rsp_depth,
    input logic                      pc_rsp_root_spa_valid,
    input logic [     `SK_PPN_W-1:0] pc_rsp_root_spa,
    input logic                      inv_valid,
    input logic [     `SK_INV_W-1:0] inv_type,
    input logic [     `SK_RID_W-1:0] inv_rid,
    input logic [     `SK_DOM_W-1:0] inv_domain,
    input logic                      inv_stage2,
    input logic                      m_ar_ready,
    input logic                      mr_valid,
    input logic [  `SK_AXI_ID_W-1:0] mr_id,
    input logic [`SK_AXI_DATA_W-1:0] mr_data,
    input logic [               1:0] mr_resp,
    input logic                      mr_last,
    input logic [  `SK_REASON_W-1:0] cfg_contain_thresh
);

  localparam N = `SK_WALKERS;
  localparam WI = `SK_WALKER_W;

  // walker states
  localparam [3:0] FREE = 4'd0;
  localparam [3:0] RSV = 4'd1;
  localparam [3:0] CTX_REQ = 4'd2;
  localparam [3:0] CTX_WAIT = 4'd3;
  localparam [3:0] STEP = 4'd4;
  localparam [3:0] ENGINE = 4'd5;
  localparam [3:0] READ_REQ = 4'd6;
  localparam [3:0] READ_WAIT = 4'd7;
  localparam [3:0] DONE = 4'd8;
  localparam [3:0] HOLD = 4'd9;
  localparam [1:0] FILL_LOADED = 2'd1;
  localparam [1:0] FILL_SENT = 2'd2;

  // memory and context answers within this many cycles in the progress proof
  localparam LATENCY = 3;
  // the longest walk: a context fetch, 88 engine steps and 48 reads, then delivery
  localparam WALK_CYCLES = 1 + (3 * LATENCY + 1) + 4 * 88 + (3 * LATENCY + 1) * 48 + 2;

  logic                      wa_valid;
  logic [    `SK_SLOT_W-1:0] wa_slot;
  logic [    `SK_WACK_W-1:0] wa_kind;
  logic [  `SK_WALKER_W-1:0] wa_walker;
  logic [      `SK_ST_W-1:0] wa_status;
  logic [  `SK_REASON_W-1:0] wa_reason;
  logic [     `SK_PPN_W-1:0] wa_ppn;
  logic [    `SK_SIZE_W-1:0] wa_size;
  logic                      wa_r;
  logic                      wa_w;
  logic [   `SK_WALKERS-1:0] walker_held;
  logic                      wf_valid;
  logic [  `SK_WALKER_W-1:0] wf_walker;
  logic                      dl_valid;
  logic [  `SK_WALKER_W-1:0] dl_walker;
  logic [      `SK_ST_W-1:0] dl_status;
  logic [  `SK_REASON_W-1:0] dl_reason;
  logic [     `SK_PPN_W-1:0] dl_ppn;
  logic [    `SK_SIZE_W-1:0] dl_size;
  logic                      dl_r;
  logic                      dl_w;
  logic                      dl_rewait_others;
  logic [     `SK_RID_W-1:0] dl_rid;
  logic                      fl_valid;
  logic [  `SK_WALKER_W-1:0] fl_walker;
  logic [     `SK_DOM_W-1:0] fl_domain;
  logic [   `SK_PASID_W-1:0] fl_pasid;
  logic                      fl_s1;
  logic                      fl_s2;
  logic [     `SK_VPN_W-1:0] fl_vpn;
  logic [    `SK_SIZE_W-1:0] fl_size;
  logic [     `SK_PPN_W-1:0] fl_ppn;
  logic                      fl_r;
  logic                      fl_w;
  logic                      pc_req_valid;
  logic [  `SK_WALKER_W-1:0] pc_req_walker;
  logic [     `SK_RID_W-1:0] pc_req_rid;
  logic [     `SK_DOM_W-1:0] pc_req_domain;
  logic [   `SK_PASID_W-1:0] pc_req_pasid;
  logic [     `SK_PPN_W-1:0] pc_req_pt_ptr;
  logic                      pc_upd_valid;
  logic [     `SK_RID_W-1:0] pc_upd_rid;
  logic [   `SK_PASID_W-1:0] pc_upd_pasid;
  logic [     `SK_PPN_W-1:0] pc_upd_root_spa;
  logic                      inv_done;
  logic                      m_ar_valid;
  logic [  `SK_AXI_ID_W-1:0] m_ar_id;
  logic [`SK_AXI_ADDR_W-1:0] m_ar_addr;
  logic [               1:0] m_ar_len;
  logic                      st_contain_valid;
  logic [     `SK_RID_W-1:0] st_contain_rid;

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
      .wr_start_ok          (wr_start_ok),
      .wr_start_ok_extra    (wr_start_ok_extra),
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

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;

  // one reset at the start
  always @(*) begin
    assume (rst_n == initialized);
  end

  function automatic logic [`SK_MODE_W-1:0] mode_of(input logic [`SK_DOM_W-1:0] domain,
                                                    input logic [3*`SK_MODE_W-1:0] table_bits);
    case (domain[1:0])
      2'd0: mode_of = table_bits[0+:`SK_MODE_W];
      2'd1: mode_of = table_bits[`SK_MODE_W+:`SK_MODE_W];
      default: mode_of = table_bits[2*`SK_MODE_W+:`SK_MODE_W];
    endcase
  endfunction

  function automatic logic depth_ok(input logic [`SK_DEPTH_W-1:0] depth);
    depth_ok = (depth >= 3'd1) && (depth <= 3'd6);
  endfunction

  function automatic logic mode_ok(input logic [`SK_MODE_W-1:0] mode);
    mode_ok = (mode == `SK_MODE_S1) || (mode == `SK_MODE_S2) || (mode == `SK_MODE_NESTED);
  endfunction

  // RIDs that share a domain use one mode, taken from a table that starts at
  // any value and keeps it
  logic [3*`SK_MODE_W-1:0] mode_table;
  always @(posedge clk) mode_table <= mode_table;

  // environment bookkeeping
  logic [N-1:0] held;
  logic [N-1:0] pc_out;
  logic [N-1:0] rd_out;
  logic [N-1:0] fill_out;
  logic inv_last;
  logic inv_done_seen;
  logic [`SK_INV_W-1:0] inv_type_last;
  logic [`SK_RID_W-1:0] inv_rid_last;
  logic [`SK_DOM_W-1:0] inv_domain_last;
  logic inv_stage2_last;

  wire [N-1:0] rsv_use = (wr_rsv_release || (wr_valid && wr_rsv_valid)) ? (1 << wr_rsv_walker) : '0;
  wire [N-1:0] rsv_give = wf_valid ? (1 << wf_walker) : '0;
  wire [N-1:0] pc_give = (pc_req_valid && pc_req_ready) ? (1 << pc_req_walker) : '0;
  wire [N-1:0] pc_take = pc_rsp_valid ? (1 << pc_rsp_walker) : '0;
  wire mr_walker_id = mr_valid && (mr_id < N);
  wire [N-1:0] rd_give = (m_ar_valid && m_ar_ready) ? (1 << m_ar_id) : '0;
  wire [N-1:0] rd_take = mr_walker_id ? (1 << mr_id) : '0;
  wire [N-1:0] fill_give = (fl_valid && fl_ready) ? (1 << fl_walker) : '0;
  wire [N-1:0] fill_take = fp_valid ? (1 << fp_walker) : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      pc_out <= '0;
      rd_out <= '0;
      fill_out <= '0;
      inv_last <= 1'b0;
      inv_done_seen <= 1'b0;
    end else begin
      held <= (held & ~rsv_use) | rsv_give;
      pc_out <= (pc_out & ~pc_take) | pc_give;
      rd_out <= (rd_out & ~rd_take) | rd_give;
      fill_out <= (fill_out & ~fill_take) | fill_give;
      inv_last <= inv_valid;
      inv_done_seen <= inv_valid && (inv_done_seen || inv_done);
    end
    inv_type_last <= inv_type;
    inv_rid_last <= inv_rid;
    inv_domain_last <= inv_domain;
    inv_stage2_last <= inv_stage2;
  end

  // requests, reservations, context answers, reads and fill passes are legal
  always @(*) begin
    if (initialized) begin
      assume (mode_ok(mode_table[0+:`SK_MODE_W]));
      assume (mode_ok(mode_table[`SK_MODE_W+:`SK_MODE_W]));
      assume (mode_ok(mode_table[2*`SK_MODE_W+:`SK_MODE_W]));
      assume (!(wr_valid && wr_rsv_release));
      assume (!wr_rsv_valid || (wr_valid && held[wr_rsv_walker]));
      assume (!wr_rsv_release || held[wr_rsv_walker]);
      assume (!wr_valid || (wr_mode == mode_of(wr_domain, mode_table)));
      assume (!wr_valid || depth_ok(wr_s2_depth));
      assume (!fp_valid || fill_out[fp_walker]);
      assume (!pc_rsp_valid || pc_out[pc_rsp_walker]);
      assume (!(pc_rsp_valid && pc_rsp_status == `SK_ST_OK) || depth_ok(pc_rsp_depth));
      assume (!mr_walker_id || rd_out[mr_id]);
      // a window is held until this unit is done, with its command unchanged
      assume (!(inv_last && !inv_done_seen) || inv_valid);
      assume (!(inv_last && inv_valid) || (inv_type == inv_type_last && inv_rid == inv_rid_last &&
          inv_domain == inv_domain_last && inv_stage2 == inv_stage2_last));
    end
  end

`ifdef SK_FORMAL_LATENCY
  // the memory and context sides answer within LATENCY cycles
  logic [2:0] ar_wait;
  logic [2:0] pc_wait;
  logic [2:0] rd_age  [N];
  logic [2:0] pc_age  [N];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_wait <= '0;
      pc_wait <= '0;
    end else begin
      ar_wait <= (m_ar_valid && !m_ar_ready) ? ar_wait + 1'b1 : '0;
      pc_wait <= (pc_req_valid && !pc_req_ready) ? pc_wait + 1'b1 : '0;
    end
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      a_ar_wait : assert (!m_ar_valid || ar_wait <= LATENCY - 1);
      a_pc_wait : assert (!pc_req_valid || pc_wait <= LATENCY - 1);
    end
  end

  always @(*) begin
    if (initialized) begin
      assume (!(m_ar_valid && ar_wait >= LATENCY - 1) || m_ar_ready);
      assume (!(pc_req_valid && pc_wait >= LATENCY - 1) || pc_req_ready);
      assume (!(mr_valid && !(mr_id < N)));
    end
  end
`endif

  // walk tracking
  logic [N-1:0] owed;
  logic [N-1:0] shadow_stale;
  logic         ask_stale_reg;
  logic [N-1:0] upd_walker_reg;
  logic         asked_reg;

  wire  [N-1:0] started = (wa_valid && wa_kind == `SK_WACK_START) ? (1 << wa_walker) : '0;
  wire  [N-1:0] delivered = dl_valid ? (1 << dl_walker) : '0;
  wire  [N-1:0] busy = ~dut.w_free & ~dut.w_rsv;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      shadow_stale <= '0;
      ask_stale_reg <= 1'b0;
      upd_walker_reg <= '0;
      asked_reg <= 1'b0;
    end else begin
      asked_reg <= wr_valid;
      owed <= (owed & ~delivered) | started;
      for (int w = 0; w < N; w++) begin
        if (started[w]) begin
          shadow_stale[w] <= ask_stale_reg || inv_valid;
        end else if (busy[w] && inv_valid) begin
          shadow_stale[w] <= 1'b1;
        end
      end
      ask_stale_reg  <= wr_stale || inv_valid;
      upd_walker_reg <= dut.u_engine.e2_walker_reg;
    end
  end

  wire [`SK_WACK_W-1:0] ask_kind = dut.ask_kind;
  wire [WI-1:0] ask_walker = dut.ask_walker;
  wire [N-1:0] wc_fill_walker = dut.u_engine.u_wcache.fill_en ? dut.u_engine.e2_walker_reg : '0;

  genvar g, h;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_walker
      wire [3:0] state = dut.g_walker[g].u_walker.state_reg;
      wire [1:0] fill = dut.g_walker[g].u_walker.fill_reg;
      wire ar_here = dut.ar_valid_reg && (dut.ar_walker_reg == g);
      wire pc_here = dut.pc_valid_reg && (dut.pc_walker_reg == g);
      wire walking = (state != FREE) && (state != RSV) && (state != HOLD);
      wire [`SK_DOM_W-1:0] domain = dut.w_domain[g*`SK_DOM_W+:`SK_DOM_W];
      wire [`SK_PASID_W-1:0] pasid = dut.w_pasid[g*`SK_PASID_W+:`SK_PASID_W];
      wire [`SK_VPN_W-1:0] vpn = dut.w_vpn[g*`SK_VPN_W+:`SK_VPN_W];
      wire [`SK_MODE_W-1:0] mode = dut.w_mode[g*`SK_MODE_W+:`SK_MODE_W];
      wire [`SK_DEPTH_W-1:0] s1_depth = dut.w_s1_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W];
      wire [`SK_DEPTH_W-1:0] s2_depth = dut.w_s2_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W];
      wire [`SK_PG_W-1:0] pg = dut.w_pg[g*`SK_PG_W+:`SK_PG_W];
      wire [`SK_PTW_READS_W-1:0] reads = dut.w_reads[g*`SK_PTW_READS_W+:`SK_PTW_READS_W];

`ifdef SK_FORMAL_KEY
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // the mode of a walk is the one of its domain
          a_mode : assert (!busy[g] || mode == mode_of(domain, mode_table));
          a_ask_mode :
          assert (!dut.r6_valid_reg || dut.r6_mode_reg == mode_of(dut.r6_domain_reg, mode_table));
          // a walker that is about to start takes the joins of its key
          a_pending_key :
          assert (!(dut.commit_start && !dut.r6_stale_reg && !inv_valid &&
              !dut.alloc_cut && dut.w_joinable[g] && domain == dut.r6_domain_reg &&
              pasid == dut.r6_pasid_reg && vpn == dut.r6_vpn_reg));
        end
      end

      for (h = g + 1; h < N; h = h + 1) begin : g_other
        always @(posedge clk) begin
          if (initialized && rst_n) begin
            // one owner per walk key
            a_one_owner :
            assert (!(dut.w_joinable[g] && dut.w_joinable[h] &&
                domain == dut.w_domain[h*`SK_DOM_W+:`SK_DOM_W] &&
                pasid == dut.w_pasid[h*`SK_PASID_W+:`SK_PASID_W] &&
                vpn == dut.w_vpn[h*`SK_VPN_W+:`SK_VPN_W]));
          end
        end
      end
`endif

      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // reservations and starts in flight find their walker free or reserved
          a_held : assert (!held[g] || state == RSV);
          a_pending_free :
          assert (!(dut.r6_valid_reg && dut.r6_kind_reg == `SK_WACK_START &&
              dut.r6_walker_reg == g) || (dut.r6_rsv_reg ? state == RSV : state == FREE));
          // requests on the ports belong to walkers that wait for them
          a_ar_owner :
          assert (!(dut.ar_valid_reg && dut.ar_walker_reg == g) ||
              (state == READ_WAIT && !rd_out[g]));
          a_rd_owner : assert (!rd_out[g] || state == READ_WAIT);
          a_pc_owner :
          assert (!(dut.pc_valid_reg && dut.pc_walker_reg == g) ||
              (state == CTX_WAIT && !pc_out[g]));
          a_pc_out_owner : assert (!pc_out[g] || state == CTX_WAIT);
          a_wait_read :
          assert (!(state == READ_WAIT) ||
              rd_out[g] || (dut.ar_valid_reg && dut.ar_walker_reg == g));
          a_wait_ctx :
          assert (!(state == CTX_WAIT) ||
              pc_out[g] || (dut.pc_valid_reg && dut.pc_walker_reg == g));
          a_fl_owner :
          assert (!(dut.fl_valid_reg && dut.fl_walker_reg == g) ||
              (state == HOLD && fill == FILL_LOADED));
          a_fill_loaded :
          assert (!(state == HOLD && fill == FILL_LOADED) ||
              (dut.fl_valid_reg && dut.fl_walker_reg == g));
          a_fill_fresh : assert (!(state == HOLD && fill == FILL_LOADED) || !dut.w_stale[g]);
          a_fill_out : assert (fill_out[g] == (state == HOLD && fill == FILL_SENT));
        end
      end

`ifdef SK_FORMAL_OWED
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // a walk is owed its delivery from its start until the delivery
          a_owed : assert (owed[g] == (walking || delivered[g]));
        end
      end
`endif

`ifdef SK_FORMAL_STALE
      always @(posedge clk) begin
        if (initialized && rst_n) begin
          a_stale_mark : assert (!busy[g] || shadow_stale[g] == dut.w_stale[g]);
          a_stale_fl : assert (!(fill_give[g] && shadow_stale[g]));
          a_stale_wc : assert (!(wc_fill_walker[g] && (shadow_stale[g] || inv_valid)));
          a_stale_upd : assert (!(pc_upd_valid && upd_walker_reg[g] && shadow_stale[g]));
        end
      end
`endif

      // reads and engine steps still possible, by the fall of levels in each stage
      wire stage_s2 = pg[`SK_PG_STAGE] == `SK_PTW_S2;
      wire [`SK_PTW_JOB_W-1:0] job = pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO];
      wire decode = pg[`SK_PG_STEP] == `SK_PTW_STEP_DECODE;
      wire [7:0] level = {5'd0, pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO]};
      wire [7:0] s1_level = {5'd0, pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO]};
      wire s1_base_v = pg[`SK_PG_S1_BASE_V];
      wire [7:0] d1 = {5'd0, s1_depth};
      wire [7:0] d2 = {5'd0, s2_depth};
      wire nested = mode == `SK_MODE_NESTED;
      wire stepping = (state == STEP) || (state == ENGINE);
      wire reading = (state == READ_REQ) || (state == READ_WAIT);
      wire probing = stepping && !decode;
      wire [7:0] depth = stage_s2 ? d2 : d1;
      wire [7:0] stage_left = (state == READ_REQ) ? level :
          ((state == READ_WAIT) || decode) ? level - 8'd1 : depth;
      wire [7:0] s1_later = (!nested || !stage_s2 || job == `SK_PTW_JOB_FINAL) ? 8'd0 : s1_level;
      wire [7:0] s2_later = !nested ? 8'd0 :
          !stage_s2 ? (probing ? d1 + (s1_base_v ? 8'd0 : 8'd1) : level) :
          (job == `SK_PTW_JOB_FINAL) ? 8'd0 : s1_level;
      wire [7:0] left = (state == CTX_REQ || state == CTX_WAIT) ? (nested ? 8'd6 + 8'd7 * d2 : 8'd6) :
          (stepping || reading) ? stage_left + s1_later + s2_later * d2 : 8'd0;
      wire [7:0] s2_probes = (d2 > 8'd1) ? d2 - 8'd1 : 8'd1;
      wire [7:0] probes_now = !probing ? 8'd0 : (depth > level) ? depth - level : 8'd1;
      wire [7:0] decodes_now = probing ? depth : level;
      wire [7:0] steps_all = decodes_now + probes_now + s1_later + s2_later * (d2 + s2_probes);
      wire [7:0] steps_left = (state == CTX_REQ || state == CTX_WAIT) ?
          (nested ? 8'd11 + 8'd7 * (d2 + s2_probes) : 8'd11) :
          (state == ENGINE) ? steps_all - 8'd1 : (stepping || reading) ? steps_all : 8'd0;
      wire stage_ok = stage_s2 ?
          (nested ? job != `SK_PTW_JOB_MAIN : mode == `SK_MODE_S2 && job == `SK_PTW_JOB_MAIN) :
          (mode != `SK_MODE_S2 && job == `SK_PTW_JOB_MAIN);
      wire s1_level_ok = !stage_s2 || job == `SK_PTW_JOB_MAIN || job == `SK_PTW_JOB_FINAL ||
          (s1_level >= 8'd1 && s1_level <= 8'd6);
      wire walk_ok = stage_ok && s1_level_ok && (level >= 8'd1) && (level <= 8'd6) &&
          (!reading || decode) && (mode != `SK_MODE_S1 || s1_base_v);

`ifdef SK_FORMAL_READS
      // table reads and context requests on the ports since the walk started
      logic [6:0] port_reads;
      logic [1:0] port_ctx;
      logic [7:0] steps;

      always @(posedge clk) begin
        if (!rst_n) begin
          port_reads <= '0;
          port_ctx <= '0;
          steps <= '0;
        end else if (started[g]) begin
          port_reads <= '0;
          port_ctx <= '0;
          steps <= '0;
        end else begin
          port_reads <= port_reads + rd_give[g];
          port_ctx <= port_ctx + pc_give[g];
          steps <= steps + dut.eng_pick[g];
        end
      end

      always @(posedge clk) begin
        if (initialized && rst_n) begin
          a_port_reads : assert (port_reads <= 7'd48);
          a_port_ctx : assert (port_ctx <= 2'd1);
          a_reads : assert (reads <= `SK_PTW_READS_MAX);
          a_steps : assert (!walking || {1'b0, steps} + {1'b0, steps_left} <= 9'd88);
          a_steps_shape : assert (!probing || level < depth || level == 8'd1);
          // strengthening: the potential never passes 48, and the counters agree
          a_walk_mode : assert (!busy[g] || (mode_ok(mode) && depth_ok(s2_depth)));
          a_walk_depth :
          assert (!(stepping || reading) || mode == `SK_MODE_S2 || depth_ok(s1_depth));
          a_walk_shape : assert (!(stepping || reading) || walk_ok);
          a_left : assert (!walking || ({3'd0, reads} + {1'b0, left} <= 9'd48));
          a_reads_port : assert (!walking || ({1'b0, reads} == port_reads + ar_here));
          a_ctx_port :
          assert (!walking || (state == CTX_REQ ? (port_ctx == '0 && !pc_here) :
              (port_ctx + pc_here == (mode != `SK_MODE_S2))));
          a_ctx_mode : assert (!(state == CTX_REQ || state == CTX_WAIT) || mode != `SK_MODE_S2);
          a_ctx_first : assert (!(state == CTX_REQ || state == CTX_WAIT) || reads == '0);
        end
      end
`endif

`ifdef SK_FORMAL_LATENCY
      // time spent in each walker state
      logic [4:0] dwell;
      logic [3:0] state_last;

      always @(posedge clk) begin
        if (!rst_n) begin
          rd_age[g] <= '0;
          pc_age[g] <= '0;
          dwell <= '0;
          state_last <= FREE;
        end else begin
          rd_age[g] <= rd_give[g] ? 3'd1 : (rd_out[g] && rd_age[g] != 3'd7) ? rd_age[g] + 1'b1 : '0;
          pc_age[g] <= pc_give[g] ? 3'd1 : (pc_out[g] && pc_age[g] != 3'd7) ? pc_age[g] + 1'b1 : '0;
          state_last <= state;
          dwell <= (state == state_last && dwell != 5'd31) ? dwell + 1'b1 : 5'd1;
        end
      end

      always @(*) begin
        if (initialized) begin
          assume (!(rd_out[g] && rd_age[g] >= LATENCY) || (mr_valid && mr_id == g));
          assume (!(pc_out[g] && pc_age[g] >= LATENCY) || (pc_rsp_valid && pc_rsp_walker == g));
        end
      end

      wire [4:0] dwell_now = (state == state_last) ? dwell : 5'd0;

      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // cycles a walker stays in each state before it moves on
          a_dwell_step : assert (!(state == STEP) || dwell_now <= N - 1);
          a_dwell_engine : assert (!(state == ENGINE) || dwell_now <= 1);
          a_dwell_read_req : assert (!(state == READ_REQ) || dwell_now <= (N - 1) * LATENCY);
          a_dwell_read_wait : assert (!(state == READ_WAIT) || dwell_now <= 2 * LATENCY - 1);
          a_dwell_ctx_req : assert (!(state == CTX_REQ) || dwell_now <= (N - 1) * LATENCY);
          a_dwell_ctx_wait : assert (!(state == CTX_WAIT) || dwell_now <= 2 * LATENCY - 1);
          a_dwell_done : assert (!(state == DONE) || dwell_now <= N - 1);
          // strengthening: where the walker's request is and how long it has waited
          a_ar_age : assert (!rd_out[g] || (rd_age[g] >= 1 && rd_age[g] <= LATENCY));
          a_pc_age : assert (!pc_out[g] || (pc_age[g] >= 1 && pc_age[g] <= LATENCY));
          a_read_queued : assert (!(state == READ_WAIT && ar_here) || dwell_now == ar_wait);
          a_read_out :
          assert (!(state == READ_WAIT && rd_out[g]) ||
              (dwell_now >= rd_age[g] && dwell_now <= rd_age[g] + LATENCY - 1));
          a_ctx_queued : assert (!(state == CTX_WAIT && pc_here) || dwell_now == pc_wait);
          a_ctx_out :
          assert (!(state == CTX_WAIT && pc_out[g]) ||
              (dwell_now >= pc_age[g] && dwell_now <= pc_age[g] + LATENCY - 1));
          a_read_blocked :
          assert (!(state == READ_REQ && dwell_now >= 1) ||
              (dut.ar_valid_reg && !ar_here && dwell_now <= ar_wait + 1));
          a_ctx_blocked :
          assert (!(state == CTX_REQ && dwell_now >= 1) ||
              (dut.pc_valid_reg && !pc_here && dwell_now <= pc_wait + 1));
          a_engine_first :
          assert (!(state == ENGINE && dwell_now == 0) ||
              (dut.u_engine.e1_valid_reg && dut.u_engine.e1_walker_reg == (1 << g)));
          a_engine_second :
          assert (!(state == ENGINE && dwell_now == 1) || dut.u_engine.e2_walker_reg == (1 << g));
          a_step_passed :
          assert (!(state == STEP && dwell_now >= 1) ||
              (dut.u_engine.e1_valid_reg && dut.u_engine.e1_walker_reg != (1 << g)));
          a_done_passed :
          assert (!(state == DONE && dwell_now >= 1) ||
              (dut.dl_valid_reg && dut.dl_walker_reg != g));
        end
      end

      // cycles to the delivery: a step takes at most 4, a read 3 * LATENCY + 1
      localparam READ_COST = 3 * LATENCY + 1;
      wire [15:0] dwell_wide = {11'd0, dwell_now};
      wire [15:0] later = 16'd4 * steps_left + READ_COST * left + 16'd2;
      reg  [15:0] time_left;
      always @(*) begin
        case (state)
          STEP: time_left = later - dwell_wide;
          ENGINE: time_left = 16'd2 - dwell_wide + later;
          READ_REQ: time_left = LATENCY + 1 - dwell_wide + 2 * LATENCY + later - READ_COST;
          READ_WAIT, CTX_WAIT: time_left = 2 * LATENCY - dwell_wide + later;
          CTX_REQ: time_left = LATENCY + 1 - dwell_wide + 2 * LATENCY + later;
          DONE: time_left = 16'd2 - dwell_wide;
          default: time_left = 16'd0;
        endcase
      end

      // age of the walk since its START answer
      logic [10:0] age;
      always @(posedge clk) begin
        if (!rst_n) begin
          age <= '0;
        end else if (started[g]) begin
          age <= 11'd1;
        end else if (owed[g] && age != 11'h7ff) begin
          age <= age + 1'b1;
        end
      end

      always @(posedge clk) begin
        if (initialized && rst_n) begin
          // every walk delivers within WALK_CYCLES of its start
          a_walk_ends : assert (!owed[g] || age <= WALK_CYCLES);
          a_time_left : assert (!walking || {5'd0, age} + time_left <= WALK_CYCLES);
        end
      end
`endif
    end
  endgenerate

`ifdef SK_FORMAL_JOIN
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // a join is taken only by a walker open to it, or by the one starting now
      a_join_open :
      assert (!(wr_valid && ask_kind == `SK_WACK_JOIN) ||
          dut.w_joinable[ask_walker] || (dut.pend_join && ask_walker == dut.r6_walker_reg));
      // and lands before that walker delivers
      a_join_lands :
      assert (!(wa_valid && wa_kind == `SK_WACK_JOIN) ||
          (owed[wa_walker] && !delivered[wa_walker]));
    end
  end
`endif

`ifdef SK_FORMAL_DELIVERY
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // every request is answered in the next cycle, and only then
      a_answer : assert (wa_valid == asked_reg);
      // a delivery belongs to a started walk, and a start finds no walk owed
      a_no_invented : assert (!dl_valid || owed[dl_walker]);
      a_start_clean : assert ((started & owed) == '0);
    end
  end
`endif

`ifdef SK_FORMAL_STALE
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // a stale walker takes no joins
      a_stale_join :
      assert (!(wr_valid && ask_kind == `SK_WACK_JOIN && busy[ask_walker] &&
          shadow_stale[ask_walker]));
    end
  end
`endif

`ifdef SK_FORMAL_COVER
  // the environment reaches the cases the proofs are about
  wire [N-1:0] nested_table_read;
  for (genvar c = 0; c < N; c = c + 1) begin : g_cover
    assign nested_table_read[c] = rd_give[c] &&
        dut.w_pg[c*`SK_PG_W+`SK_PG_STAGE] == `SK_PTW_S2 &&
        dut.w_pg[c*`SK_PG_W+`SK_PG_JOB_LO+:`SK_PTW_JOB_W] == `SK_PTW_JOB_TABLE;
  end

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_join : cover (wa_valid && wa_kind == `SK_WACK_JOIN);
      c_join_pending : cover (wr_valid && ask_kind == `SK_WACK_JOIN && dut.pend_join);
      c_result : cover (wa_valid && wa_kind == `SK_WACK_RESULT);
      c_two_open : cover (&dut.w_joinable);
      c_deliver_stale : cover (dl_valid && dut.w_stale[dl_walker]);
      c_fill : cover (fl_valid && fl_ready);
      c_wc_fill : cover (dut.u_engine.u_wcache.fill_en);
      c_upd : cover (pc_upd_valid);
      c_nested_table_read : cover (|nested_table_read);
      c_cut : cover (dl_valid && dl_rewait_others);
      c_three_reads :
      cover (dl_valid && dut.w_reads[dl_walker*`SK_PTW_READS_W+:`SK_PTW_READS_W] >= 3);
    end
  end
`endif

endmodule
