`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw (
    input wire clk,
    input wire rst_n,
    input wire wr_valid,
    input wire [`SK_SLOT_W-1:0] wr_slot,
    input wire wr_rsv_valid,
    input wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    input wire wr_rsv_release,
    input wire [`SK_RID_W-1:0] wr_rid,
    input wire [`SK_DOM_W-1:0] wr_domain,
    input wire [`SK_MODE_W-1:0] wr_mode,
    input wire [`SK_PASID_W-1:0] wr_pasid,
    input wire [`SK_VPN_W-1:0] wr_vpn,
    input wire [`SK_PPN_W-1:0] wr_s2_root,
    input wire [`SK_DEPTH_W-1:0] wr_s2_depth,
    input wire [`SK_PPN_W-1:0] wr_pt_ptr,
    input wire wr_stale,
    input wire wr_start_ok,
    input wire wr_start_ok_extra,
    output wire wa_valid,
    output wire [`SK_SLOT_W-1:0] wa_slot,
    output wire [`SK_WACK_W-1:0] wa_kind,
    output wire [`SK_WALKER_W-1:0] wa_walker,
    output wire [`SK_ST_W-1:0] wa_status,
    output wire [`SK_REASON_W-1:0] wa_reason,
    output wire [`SK_PPN_W-1:0] wa_ppn,
    output wire [`SK_SIZE_W-1:0] wa_size,
    output wire wa_r,
    output wire wa_w,
    input wire ww_any,
    output wire [`SK_WALKERS-1:0] walker_held,
    output wire wf_valid,
    output wire [`SK_WALKER_W-1:0] wf_walker,
    output wire dl_valid,
    output wire [`SK_WALKER_W-1:0] dl_walker,
    output wire [`SK_ST_W-1:0] dl_status,
    output wire [`SK_REASON_W-1:0] dl_reason,
    output wire [`SK_PPN_W-1:0] dl_ppn,
    output wire [`SK_SIZE_W-1:0] dl_size,
    output wire dl_r,
    output wire dl_w,
    output wire dl_rewait_others,
    output wire [`SK_RID_W-1:0] dl_rid,
    output wire fl_valid,
    input wire fl_ready,
    output wire [`SK_WALKER_W-1:0] fl_walker,
    output wire [`SK_DOM_W-1:0] fl_domain,
    output wire [`SK_PASID_W-1:0] fl_pasid,
    output wire fl_s1,
    output wire fl_s2,
    output wire [`SK_VPN_W-1:0] fl_vpn,
    output wire [`SK_SIZE_W-1:0] fl_size,
    output wire [`SK_PPN_W-1:0] fl_ppn,
    output wire fl_r,
    output wire fl_w,
    input wire fp_valid,
    input wire [`SK_WALKER_W-1:0] fp_walker,
    output wire pc_req_valid,
    input wire pc_req_ready,
    output wire [`SK_WALKER_W-1:0] pc_req_walker,
    output wire [`SK_RID_W-1:0] pc_req_rid,
    output wire [`SK_DOM_W-1:0] pc_req_domain,
    output wire [`SK_PASID_W-1:0] pc_req_pasid,
    output wire [`SK_PPN_W-1:0] pc_req_pt_ptr,
    input wire pc_rsp_valid,
    input wire [`SK_WALKER_W-1:0] pc_rsp_walker,
    input wire [`SK_ST_W-1:0] pc_rsp_status,
    input wire [`SK_REASON_W-1:0] pc_rsp_reason,
    input wire [`SK_PPN_W-1:0] pc_rsp_root,
    input wire [`SK_DEPTH_W-1:0] pc_rsp_depth,
    input wire pc_rsp_root_spa_valid,
    input wire [`SK_PPN_W-1:0] pc_rsp_root_spa,
    output wire pc_upd_valid,
    output wire [`SK_RID_W-1:0] pc_upd_rid,
    output wire [`SK_PASID_W-1:0] pc_upd_pasid,
    output wire [`SK_PPN_W-1:0] pc_upd_root_spa,
    input wire inv_valid,
    input wire [`SK_INV_W-1:0] inv_type,
    input wire [`SK_RID_W-1:0] inv_rid,
    input wire [`SK_DOM_W-1:0] inv_domain,
    input wire inv_stage2,
    output wire inv_done,
    output wire m_ar_valid,
    input wire m_ar_ready,
    output wire [`SK_AXI_ID_W-1:0] m_ar_id,
    output wire [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    output wire [1:0] m_ar_len,
    input wire mr_valid,
    input wire [`SK_AXI_ID_W-1:0] mr_id,
    input wire [`SK_AXI_DATA_W-1:0] mr_data,
    input wire [1:0] mr_resp,
    input wire mr_last,
    input wire [`SK_REASON_W-1:0] cfg_contain_thresh,
    output wire st_contain_valid,
    output wire [`SK_RID_W-1:0] st_contain_rid
);

  localparam N = `SK_PTW_N;
  localparam WI = `SK_WALKER_W;

  function [WI-1:0] onehot_index;
    input [N-1:0] onehot;
    integer k;
    begin
      onehot_index = {WI{1'b0}};
      for (k = 0; k < N; k = k + 1) begin
        if (onehot[k]) begin
          onehot_index = onehot_index | k[WI-1:0];
        end
      end
    end
  endfunction

  function [N-1:0] lowest;
    input [N-1:0] bits;
    begin
      lowest = bits & ~(bits - 1'b1);
    end
  endfunction

  function [N-1:0] decode;
    input [WI-1:0] index;
    begin
      decode = {{(N - 1) {1'b0}}, 1'b1} << index;
    end
  endfunction

  reg run_reg;
  always @(posedge clk) begin
    run_reg <= rst_n;
  end

  // walker state
  wire [N-1:0] w_free;
  wire [N-1:0] w_joinable;
  wire [N-1:0] w_holding;
  wire [N-1:0] w_need_pc;
  wire [N-1:0] w_need_step;
  wire [N-1:0] w_need_ar;
  wire [N-1:0] w_need_dl;
  wire [N-1:0] w_need_fl;
  wire [N*`SK_RID_W-1:0] w_rid;
  wire [N*`SK_DOM_W-1:0] w_domain;
  wire [N*`SK_MODE_W-1:0] w_mode;
  wire [N*`SK_PASID_W-1:0] w_pasid;
  wire [N*`SK_VPN_W-1:0] w_vpn;
  wire [N*`SK_PPN_W-1:0] w_s2_root;
  wire [N*`SK_DEPTH_W-1:0] w_s2_depth;
  wire [N*`SK_PPN_W-1:0] w_pt_ptr;
  wire [N*`SK_PPN_W-1:0] w_s1_root;
  wire [N*`SK_DEPTH_W-1:0] w_s1_depth;
  wire [N-1:0] w_stale;
  wire [N-1:0] w_cut_done;
  wire [N*`SK_PTE_W-1:0] w_entry;
  wire [N*2-1:0] w_resp;
  wire [N*`SK_PG_W-1:0] w_pg;
  wire [N*`SK_RS_W_ALL-1:0] w_res;
  wire [N*`SK_PTW_OWN_W-1:0] w_own;

  // read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [N-1:0] w_rsv;
  wire [N*`SK_PTW_READS_W-1:0] w_reads;
  /* verilator lint_on UNUSEDSIGNAL */

  // every table read is one beat
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = &{1'b0, mr_last};
  /* verilator lint_on UNUSEDSIGNAL */

  // walker controls
  wire [N-1:0] alloc_en;
  wire [N-1:0] reserve_en;
  wire [N-1:0] release_en;
  wire [N-1:0] join_own;
  wire [N-1:0] pc_sent;
  wire [N-1:0] pc_rsp_en;
  wire [N-1:0] ar_sent;
  wire [N-1:0] rd_ret;
  wire [N-1:0] eng_pick;
  wire [N-1:0] wb_en;
  wire [N-1:0] dl_pick;
  wire [N-1:0] fl_load;
  wire [N-1:0] fl_sent;
  wire [N-1:0] fl_drop;
  wire [N-1:0] fp_en;
  wire [N-1:0] cut_en;

  wire [`SK_PTW_NEXT_W-1:0] wb_next;
  wire [`SK_PG_W-1:0] wb_pg;
  wire [`SK_RS_W_ALL-1:0] wb_res;

  // request registered for the answer cycle
  reg r6_valid_reg;
  reg [`SK_SLOT_W-1:0] r6_slot_reg;
  reg [`SK_WACK_W-1:0] r6_kind_reg;
  reg [WI-1:0] r6_walker_reg;
  reg r6_rsv_reg;
  reg [WI-1:0] r6_rsv_walker_reg;
  reg r6_join_own_reg;
  reg [`SK_RID_W-1:0] r6_rid_reg;
  reg [`SK_DOM_W-1:0] r6_domain_reg;
  reg [`SK_MODE_W-1:0] r6_mode_reg;
  reg [`SK_PASID_W-1:0] r6_pasid_reg;
  reg [`SK_VPN_W-1:0] r6_vpn_reg;
  reg [`SK_PPN_W-1:0] r6_s2_root_reg;
  reg [`SK_DEPTH_W-1:0] r6_s2_depth_reg;
  reg [`SK_PPN_W-1:0] r6_pt_ptr_reg;
  reg r6_stale_reg;
  reg [`SK_RS_W_ALL-1:0] r6_res_reg;
  reg rel6_valid_reg;
  reg [`SK_RID_W-1:0] rel6_rid_reg;
  reg dl_valid_reg;
  reg dl_rewait_reg;

  wire rd_stolen;
  wire rd_contained;
  wire cut_valid;
  wire [`SK_RID_W-1:0] cut_rid;

  // answer of the request registered last cycle
  wire contained = r6_valid_reg && rd_contained;
  wire [`SK_WACK_W-1:0] final_kind = contained ? `SK_WACK_CONTAINED : r6_kind_reg;
  wire commit_start = r6_valid_reg && (r6_kind_reg == `SK_WACK_START) && !contained;
  wire commit_join = r6_valid_reg && (r6_kind_reg == `SK_WACK_JOIN) && !contained;
  wire give_result = r6_valid_reg && (r6_kind_reg == `SK_WACK_RESULT) && !contained;
  wire drop_rsv = r6_valid_reg && r6_rsv_reg && (final_kind != `SK_WACK_START);
  wire alloc_cut = cut_valid && (cut_rid == r6_rid_reg);

  // matching against the walkers
  reg [N-1:0] key_eq;
  reg [N-1:0] rid_eq;
  integer i;

  always @(*) begin
    for (i = 0; i < N; i = i + 1) begin
      key_eq[i] = (w_domain[i*`SK_DOM_W+:`SK_DOM_W] == wr_domain) &&
          (w_pasid[i*`SK_PASID_W+:`SK_PASID_W] == wr_pasid) &&
          (w_vpn[i*`SK_VPN_W+:`SK_VPN_W] == wr_vpn) &&
          (w_mode[i*`SK_MODE_W+:`SK_MODE_W] == wr_mode);
      rid_eq[i] = (w_rid[i*`SK_RID_W+:`SK_RID_W] == wr_rid);
    end
  end

  wire [N-1:0] r6_walker_bit = decode(r6_walker_reg);
  wire [N-1:0] start_pending =
      (r6_valid_reg && (r6_kind_reg == `SK_WACK_START) && !r6_rsv_reg) ? r6_walker_bit : {N{1'b0}};
  // a walker started in the answer cycle is not active yet but already takes joins
  wire pend_key_eq = (r6_domain_reg == wr_domain) && (r6_pasid_reg == wr_pasid) &&
      (r6_vpn_reg == wr_vpn) && (r6_mode_reg == wr_mode);
  wire pend_join = commit_start && !r6_stale_reg && !inv_valid && !alloc_cut && pend_key_eq;
  wire [N-1:0] pend_walker = pend_join ? r6_walker_bit : {N{1'b0}};
  wire [N-1:0] join_hit = ((key_eq & w_joinable) | pend_walker) & {N{!wr_stale}};
  wire [N-1:0] res_hit = key_eq & w_holding & {N{!wr_stale}};
  wire [N-1:0] free_avail = w_free & ~start_pending;
  wire [N-1:0] join_pick = lowest(join_hit);
  wire [N-1:0] res_pick = lowest(res_hit);
  wire [N-1:0] free_pick = lowest(free_avail);

  // a new miss starts no walker while a slot is answered WAIT or sent back to
  // waiting, because such a slot waits only from the next cycle. a start being
  // answered does not count in sk_req yet, so one of the same rid takes the
  // limit with one more walker
  wire wait_entering = (r6_valid_reg && r6_kind_reg == `SK_WACK_WAIT) ||
      (dl_valid_reg && dl_rewait_reg);
  wire start_same_rid = r6_valid_reg && r6_kind_reg == `SK_WACK_START && !r6_rsv_reg &&
      r6_rid_reg == wr_rid;
  wire start_allowed = start_same_rid ? wr_start_ok_extra : wr_start_ok;
  wire can_start = (|free_avail) && start_allowed && !ww_any && !rd_stolen && !wait_entering;

  reg [`SK_WACK_W-1:0] ask_kind;
  reg [WI-1:0] ask_walker;
  always @(*) begin
    if (|join_hit) begin
      ask_kind   = `SK_WACK_JOIN;
      ask_walker = onehot_index(join_pick);
    end else if (|res_hit) begin
      ask_kind   = `SK_WACK_RESULT;
      ask_walker = onehot_index(res_pick);
    end else if (wr_rsv_valid) begin
      ask_kind   = `SK_WACK_START;
      ask_walker = wr_rsv_walker;
    end else if (can_start) begin
      ask_kind   = `SK_WACK_START;
      ask_walker = onehot_index(free_pick);
    end else begin
      ask_kind   = `SK_WACK_WAIT;
      ask_walker = {WI{1'b0}};
    end
  end

  reg [`SK_RS_W_ALL-1:0] res_sel;
  always @(*) begin
    res_sel = {`SK_RS_W_ALL{1'b0}};
    for (i = 0; i < N; i = i + 1) begin
      res_sel = res_sel | ({`SK_RS_W_ALL{res_pick[i]}} & w_res[i*`SK_RS_W_ALL+:`SK_RS_W_ALL]);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      r6_valid_reg   <= 1'b0;
      rel6_valid_reg <= 1'b0;
    end else begin
      r6_valid_reg   <= wr_valid;
      rel6_valid_reg <= wr_rsv_release && !wr_valid;
    end
  end

  always @(posedge clk) begin
    r6_slot_reg <= wr_slot;
    r6_kind_reg <= ask_kind;
    r6_walker_reg <= ask_walker;
    r6_rsv_reg <= wr_rsv_valid;
    r6_rsv_walker_reg <= wr_rsv_walker;
    r6_join_own_reg <= |(join_pick & (pend_join ? {N{r6_rid_reg == wr_rid}} : rid_eq));
    r6_rid_reg <= wr_rid;
    r6_domain_reg <= wr_domain;
    r6_mode_reg <= wr_mode;
    r6_pasid_reg <= wr_pasid;
    r6_vpn_reg <= wr_vpn;
    r6_s2_root_reg <= wr_s2_root;
    r6_s2_depth_reg <= wr_s2_depth;
    r6_pt_ptr_reg <= wr_pt_ptr;
    r6_stale_reg <= wr_stale | inv_valid;
    r6_res_reg <= res_sel;
    rel6_rid_reg <= wr_rid;
  end

  // answer
  assign wa_valid = r6_valid_reg;
  assign wa_slot = r6_slot_reg;
  assign wa_kind = final_kind;
  assign wa_walker = r6_walker_reg;
  assign wa_status = contained ? `SK_ST_PAGE_FAULT :
      give_result ? r6_res_reg[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] : `SK_ST_OK;
  assign wa_reason = contained ? `SK_PF_CONTAINED :
      give_result ? r6_res_reg[`SK_RS_REASON_HI:`SK_RS_REASON_LO] : {`SK_REASON_W{1'b0}};
  // translation fields do not wait for the containment bit, a contained answer is a fault
  wire r6_result = (r6_kind_reg == `SK_WACK_RESULT);
  assign wa_ppn = r6_result ? r6_res_reg[`SK_RS_PPN_HI:`SK_RS_PPN_LO] : {`SK_PPN_W{1'b0}};
  assign wa_size = r6_result ? r6_res_reg[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO] : `SK_PAGE_4K;
  assign wa_r = r6_result && r6_res_reg[`SK_RS_R];
  assign wa_w = r6_result && r6_res_reg[`SK_RS_W];

  wire [N-1:0] release_now = wr_rsv_release ? decode(wr_rsv_walker) : {N{1'b0}};
  wire [N-1:0] release_late = drop_rsv ? decode(r6_rsv_walker_reg) : {N{1'b0}};

  assign alloc_en   = commit_start ? r6_walker_bit : {N{1'b0}};
  assign join_own   = (commit_join && r6_join_own_reg) ? r6_walker_bit : {N{1'b0}};
  assign release_en = release_now | release_late;

  // reservation of a free walker for the oldest eligible waiting miss. none
  // follows a reservation or a start by one cycle, because sk_req counts their
  // owners a cycle late
  reg wf_last_reg;
  wire [N-1:0] wf_cand = w_free & ~start_pending;
  wire wf_fire = run_reg && ww_any && !wf_last_reg && (|wf_cand);
  wire [N-1:0] wf_pick = lowest(wf_cand);

  always @(posedge clk) begin
    if (!rst_n) begin
      wf_last_reg <= 1'b0;
    end else begin
      wf_last_reg <= wf_fire || (start_pending != {N{1'b0}});
    end
  end

  assign reserve_en  = wf_fire ? wf_pick : {N{1'b0}};
  assign wf_valid    = wf_fire;
  assign wf_walker   = onehot_index(wf_pick);
  assign walker_held = ~w_free;

  // pasid context requests
  wire [N-1:0] pc_grant;
  reg pc_valid_reg;
  reg [WI-1:0] pc_walker_reg;
  reg [`SK_RID_W-1:0] pc_rid_reg;
  reg [`SK_DOM_W-1:0] pc_domain_reg;
  reg [`SK_PASID_W-1:0] pc_pasid_reg;
  reg [`SK_PPN_W-1:0] pc_ptr_reg;
  wire pc_load = (!pc_valid_reg || pc_req_ready) && (|w_need_pc);

  sk_rr_arb #(
      .N(N)
  ) u_pc_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (w_need_pc),
      .advance(pc_load),
      .grant  (pc_grant)
  );

  wire [WI-1:0] pc_index = onehot_index(pc_grant);

  always @(posedge clk) begin
    if (!rst_n) begin
      pc_valid_reg <= 1'b0;
    end else if (pc_load) begin
      pc_valid_reg <= 1'b1;
    end else if (pc_req_ready) begin
      pc_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pc_load) begin
      pc_walker_reg <= pc_index;
      pc_rid_reg <= w_rid[pc_index*`SK_RID_W+:`SK_RID_W];
      pc_domain_reg <= w_domain[pc_index*`SK_DOM_W+:`SK_DOM_W];
      pc_pasid_reg <= w_pasid[pc_index*`SK_PASID_W+:`SK_PASID_W];
      pc_ptr_reg <= w_pt_ptr[pc_index*`SK_PPN_W+:`SK_PPN_W];
    end
  end

  assign pc_sent = pc_load ? pc_grant : {N{1'b0}};
  assign pc_rsp_en = pc_rsp_valid ? decode(pc_rsp_walker) : {N{1'b0}};
  assign pc_req_valid = pc_valid_reg;
  assign pc_req_walker = pc_walker_reg;
  assign pc_req_rid = pc_rid_reg;
  assign pc_req_domain = pc_domain_reg;
  assign pc_req_pasid = pc_pasid_reg;
  assign pc_req_pt_ptr = pc_ptr_reg;

  // table reads
  wire [N-1:0] ar_grant;
  reg ar_valid_reg;
  reg [WI-1:0] ar_walker_reg;
  reg [`SK_AXI_ADDR_W-1:0] ar_addr_reg;
  wire ar_load = (!ar_valid_reg || m_ar_ready) && (|w_need_ar);

  sk_rr_arb #(
      .N(N)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (w_need_ar),
      .advance(ar_load),
      .grant  (ar_grant)
  );

  wire [WI-1:0] ar_index = onehot_index(ar_grant);
  wire [`SK_PPN_W-1:0] ar_table = w_pg[ar_index*`SK_PG_W+`SK_PG_TABLE_LO+:`SK_PPN_W];
  wire [`SK_PTW_IDX_W-2:0] ar_beat = w_pg[ar_index*`SK_PG_W+`SK_PG_IDX_LO+1+:`SK_PTW_IDX_W-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load) begin
      ar_valid_reg <= 1'b1;
    end else if (m_ar_ready) begin
      ar_valid_reg <= 1'b0;
    end
  end

  // the beat holds two entries, index bit 0 picks the half on return
  always @(posedge clk) begin
    if (ar_load) begin
      ar_walker_reg <= ar_index;
      ar_addr_reg   <= {ar_table, ar_beat, 4'b0000};
    end
  end

  assign ar_sent = ar_load ? ar_grant : {N{1'b0}};
  assign m_ar_valid = ar_valid_reg;
  assign m_ar_id = `SK_AXI_ID_PTW_BASE + {{(`SK_AXI_ID_W - WI) {1'b0}}, ar_walker_reg};
  assign m_ar_addr = ar_addr_reg;
  assign m_ar_len = 2'd0;

  wire [`SK_AXI_ID_W-1:0] mr_offset = mr_id - `SK_AXI_ID_PTW_BASE;
  wire mr_mine = mr_valid && (mr_offset < N);
  wire [WI-1:0] mr_walker = mr_offset[WI-1:0];
  assign rd_ret = mr_mine ? decode(mr_walker) : {N{1'b0}};

  // delivery
  wire [N-1:0] dl_grant;
  reg [WI-1:0] dl_walker_reg;
  reg [`SK_RS_W_ALL-1:0] dl_res_reg;
  reg [`SK_RID_W-1:0] dl_rid_reg;
  wire dl_load = |w_need_dl;

  sk_rr_arb #(
      .N(N)
  ) u_dl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (w_need_dl),
      .advance(dl_load),
      .grant  (dl_grant)
  );

  wire [WI-1:0] dl_index = onehot_index(dl_grant);
  wire [`SK_RS_W_ALL-1:0] dl_res = w_res[dl_index*`SK_RS_W_ALL+:`SK_RS_W_ALL];
  wire [`SK_ST_W-1:0] dl_res_status = dl_res[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO];

  always @(posedge clk) begin
    if (!rst_n) begin
      dl_valid_reg <= 1'b0;
    end else begin
      dl_valid_reg <= dl_load;
    end
  end

  always @(posedge clk) begin
    dl_walker_reg <= dl_index;
    dl_res_reg <= dl_res;
    dl_rewait_reg <= w_cut_done[dl_index];
    dl_rid_reg <= w_rid[dl_index*`SK_RID_W+:`SK_RID_W];
  end

  assign dl_pick = dl_load ? dl_grant : {N{1'b0}};
  assign dl_valid = dl_valid_reg;
  assign dl_walker = dl_walker_reg;
  assign dl_status = dl_res_reg[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO];
  assign dl_reason = dl_res_reg[`SK_RS_REASON_HI:`SK_RS_REASON_LO];
  assign dl_ppn = dl_res_reg[`SK_RS_PPN_HI:`SK_RS_PPN_LO];
  assign dl_size = dl_res_reg[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO];
  assign dl_r = dl_res_reg[`SK_RS_R];
  assign dl_w = dl_res_reg[`SK_RS_W];
  assign dl_rewait_others = dl_rewait_reg;
  assign dl_rid = dl_rid_reg;

  // tlb fills
  wire [N-1:0] fl_grant;
  reg fl_valid_reg;
  reg [WI-1:0] fl_walker_reg;
  reg [`SK_DOM_W-1:0] fl_domain_reg;
  reg [`SK_PASID_W-1:0] fl_pasid_reg;
  reg fl_s1_reg;
  reg fl_s2_reg;
  reg [`SK_VPN_W-1:0] fl_vpn_reg;
  reg [`SK_SIZE_W-1:0] fl_size_reg;
  reg [`SK_PPN_W-1:0] fl_ppn_reg;
  reg fl_r_reg;
  reg fl_w_reg;
  wire fl_take = fl_valid_reg && fl_ready;
  wire fl_cancel = fl_valid_reg && !fl_ready && inv_valid;
  // nothing is loaded in a window cycle, so a fill always reaches the port fresh
  wire fl_load_now = (!fl_valid_reg || fl_take) && (|w_need_fl) && !inv_valid;

  sk_rr_arb #(
      .N(N)
  ) u_fl_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (w_need_fl),
      .advance(fl_load_now),
      .grant  (fl_grant)
  );

  wire [WI-1:0] fl_index = onehot_index(fl_grant);
  wire [`SK_SIZE_W-1:0] fl_res_size = w_res[fl_index*`SK_RS_W_ALL+`SK_RS_SIZE_LO+:`SK_SIZE_W];
  wire [`SK_PPN_W-1:0] fl_res_ppn = w_res[fl_index*`SK_RS_W_ALL+`SK_RS_PPN_LO+:`SK_PPN_W];
  wire fl_res_r = w_res[fl_index*`SK_RS_W_ALL+`SK_RS_R];
  wire fl_res_w = w_res[fl_index*`SK_RS_W_ALL+`SK_RS_W];
  wire [`SK_MODE_W-1:0] fl_mode = w_mode[fl_index*`SK_MODE_W+:`SK_MODE_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      fl_valid_reg <= 1'b0;
    end else if (fl_load_now) begin
      fl_valid_reg <= 1'b1;
    end else if (fl_take || fl_cancel) begin
      fl_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (fl_load_now) begin
      fl_walker_reg <= fl_index;
      fl_domain_reg <= w_domain[fl_index*`SK_DOM_W+:`SK_DOM_W];
      fl_pasid_reg <= w_pasid[fl_index*`SK_PASID_W+:`SK_PASID_W];
      fl_s1_reg <= (fl_mode != `SK_MODE_S2);
      fl_s2_reg <= (fl_mode != `SK_MODE_S1);
      fl_vpn_reg <= w_vpn[fl_index*`SK_VPN_W+:`SK_VPN_W];
      fl_size_reg <= fl_res_size;
      fl_ppn_reg <= fl_res_ppn;
      fl_r_reg <= fl_res_r;
      fl_w_reg <= fl_res_w;
    end
  end

  assign fl_load = fl_load_now ? fl_grant : {N{1'b0}};
  assign fl_sent = fl_take ? decode(fl_walker_reg) : {N{1'b0}};
  assign fl_drop = fl_cancel ? decode(fl_walker_reg) : {N{1'b0}};
  assign fp_en = fp_valid ? decode(fp_walker) : {N{1'b0}};
  assign fl_valid = fl_valid_reg;
  assign fl_walker = fl_walker_reg;
  assign fl_domain = fl_domain_reg;
  assign fl_pasid = fl_pasid_reg;
  assign fl_s1 = fl_s1_reg;
  assign fl_s2 = fl_s2_reg;
  assign fl_vpn = fl_vpn_reg;
  assign fl_size = fl_size_reg;
  assign fl_ppn = fl_ppn_reg;
  assign fl_r = fl_r_reg;
  assign fl_w = fl_w_reg;

  // walkers
  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_walker
      assign cut_en[g] = cut_valid && (w_rid[g*`SK_RID_W+:`SK_RID_W] == cut_rid);

      sk_ptw_walker u_walker (
          .clk                  (clk),
          .rst_n                (rst_n),
          .alloc_en             (alloc_en[g]),
          .alloc_rid            (r6_rid_reg),
          .alloc_domain         (r6_domain_reg),
          .alloc_mode           (r6_mode_reg),
          .alloc_pasid          (r6_pasid_reg),
          .alloc_vpn            (r6_vpn_reg),
          .alloc_s2_root        (r6_s2_root_reg),
          .alloc_s2_depth       (r6_s2_depth_reg),
          .alloc_pt_ptr         (r6_pt_ptr_reg),
          .alloc_stale          (r6_stale_reg),
          .alloc_cut            (alloc_cut),
          .reserve_en           (reserve_en[g]),
          .release_en           (release_en[g]),
          .join_own             (join_own[g]),
          .pc_sent              (pc_sent[g]),
          .pc_rsp_en            (pc_rsp_en[g]),
          .pc_rsp_status        (pc_rsp_status),
          .pc_rsp_reason        (pc_rsp_reason),
          .pc_rsp_root          (pc_rsp_root),
          .pc_rsp_depth         (pc_rsp_depth),
          .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
          .pc_rsp_root_spa      (pc_rsp_root_spa),
          .ar_sent              (ar_sent[g]),
          .rd_ret               (rd_ret[g]),
          .rd_data              (mr_data),
          .rd_resp              (mr_resp),
          .eng_pick             (eng_pick[g]),
          .wb_en                (wb_en[g]),
          .wb_next              (wb_next),
          .wb_pg                (wb_pg),
          .wb_res               (wb_res),
          .dl_pick              (dl_pick[g]),
          .fl_load              (fl_load[g]),
          .fl_sent              (fl_sent[g]),
          .fl_drop              (fl_drop[g]),
          .fp_en                (fp_en[g]),
          .inv_valid            (inv_valid),
          .cut_en               (cut_en[g]),
          .st_free              (w_free[g]),
          .st_rsv               (w_rsv[g]),
          .st_joinable          (w_joinable[g]),
          .st_holding           (w_holding[g]),
          .need_pc              (w_need_pc[g]),
          .need_step            (w_need_step[g]),
          .need_ar              (w_need_ar[g]),
          .need_dl              (w_need_dl[g]),
          .need_fl              (w_need_fl[g]),
          .rid                  (w_rid[g*`SK_RID_W+:`SK_RID_W]),
          .domain               (w_domain[g*`SK_DOM_W+:`SK_DOM_W]),
          .mode                 (w_mode[g*`SK_MODE_W+:`SK_MODE_W]),
          .pasid                (w_pasid[g*`SK_PASID_W+:`SK_PASID_W]),
          .vpn                  (w_vpn[g*`SK_VPN_W+:`SK_VPN_W]),
          .s2_root              (w_s2_root[g*`SK_PPN_W+:`SK_PPN_W]),
          .s2_depth             (w_s2_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W]),
          .pt_ptr               (w_pt_ptr[g*`SK_PPN_W+:`SK_PPN_W]),
          .s1_root              (w_s1_root[g*`SK_PPN_W+:`SK_PPN_W]),
          .s1_depth             (w_s1_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W]),
          .stale                (w_stale[g]),
          .cut_done             (w_cut_done[g]),
          .entry                (w_entry[g*`SK_PTE_W+:`SK_PTE_W]),
          .resp                 (w_resp[g*2+:2]),
          .pg                   (w_pg[g*`SK_PG_W+:`SK_PG_W]),
          .res                  (w_res[g*`SK_RS_W_ALL+:`SK_RS_W_ALL]),
          .own_slots            (w_own[g*`SK_PTW_OWN_W+:`SK_PTW_OWN_W]),
          .reads                (w_reads[g*`SK_PTW_READS_W+:`SK_PTW_READS_W])
      );
    end
  endgenerate

  // step engine and walk cache
  wire inv_pages = inv_valid && (inv_type == `SK_INV_PAGES);
  wire wc_clear_ack;
  reg  inv_finished_reg;

  sk_ptw_engine u_engine (
      .clk            (clk),
      .rst_n          (rst_n),
      .need_step      (w_need_step),
      .w_pg           (w_pg),
      .w_mode         (w_mode),
      .w_domain       (w_domain),
      .w_pasid        (w_pasid),
      .w_vpn          (w_vpn),
      .w_rid          (w_rid),
      .w_s2_root      (w_s2_root),
      .w_s2_depth     (w_s2_depth),
      .w_s1_root      (w_s1_root),
      .w_s1_depth     (w_s1_depth),
      .w_entry        (w_entry),
      .w_resp         (w_resp),
      .w_stale        (w_stale),
      .inv_valid      (inv_valid),
      .wc_hold        (inv_pages),
      .wc_clear_req   (inv_pages && !inv_finished_reg),
      .wc_clear_domain(inv_domain),
      .wc_clear_stage2(inv_stage2),
      .wc_clear_ack   (wc_clear_ack),
      .eng_pick       (eng_pick),
      .wb_en          (wb_en),
      .wb_next        (wb_next),
      .wb_pg          (wb_pg),
      .wb_res         (wb_res),
      .pc_upd_valid   (pc_upd_valid),
      .pc_upd_rid     (pc_upd_rid),
      .pc_upd_pasid   (pc_upd_pasid),
      .pc_upd_root_spa(pc_upd_root_spa)
  );

  // containment
  wire clr_ack;
  reg inv_done_reg;
  wire clr_req = inv_valid && (inv_type == `SK_INV_DEVICE) && !inv_finished_reg;
  wire part_done = (inv_type == `SK_INV_DEVICE) ? clr_ack :
      (inv_type == `SK_INV_PAGES) ? wc_clear_ack : 1'b1;
  wire inv_finish = inv_valid && !inv_finished_reg && part_done;

  wire ev_a_valid = r6_valid_reg || rel6_valid_reg;
  wire [`SK_RID_W-1:0] ev_a_rid = r6_valid_reg ? r6_rid_reg : rel6_rid_reg;
  wire ev_a_inc = r6_valid_reg && (commit_start || (commit_join && r6_join_own_reg) ||
      (final_kind == `SK_WACK_WAIT));
  wire ev_a_dec = r6_valid_reg ? r6_rsv_reg : 1'b1;

  sk_ptw_contain u_contain (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (wr_valid),
      .rd_rid      (wr_rid),
      .rd_stolen   (rd_stolen),
      .rd_contained(rd_contained),
      .ev_a_valid  (ev_a_valid),
      .ev_a_rid    (ev_a_rid),
      .ev_a_inc    (ev_a_inc),
      .ev_a_dec    (ev_a_dec),
      .ev_b_valid  (dl_load),
      .ev_b_rid    (w_rid[dl_index*`SK_RID_W+:`SK_RID_W]),
      .ev_b_slots  (w_own[dl_index*`SK_PTW_OWN_W+:`SK_PTW_OWN_W]),
      .ev_b_fault  ((dl_res_status == `SK_ST_PAGE_FAULT) && !w_cut_done[dl_index]),
      .ev_b_ok     (dl_res_status == `SK_ST_OK),
      .clr_req     (clr_req),
      .clr_rid     (inv_rid),
      .clr_ack     (clr_ack),
      .cfg_thresh  (cfg_contain_thresh),
      .cut_valid   (cut_valid),
      .cut_rid     (cut_rid),
      .st_valid    (st_contain_valid),
      .st_rid      (st_contain_rid)
  );

  // one done pulse per invalidation window
  always @(posedge clk) begin
    if (!rst_n) begin
      inv_finished_reg <= 1'b0;
      inv_done_reg <= 1'b0;
    end else begin
      inv_done_reg <= inv_finish;
      inv_finished_reg <= inv_valid && (inv_finished_reg || inv_finish);
    end
  end

  assign inv_done = inv_done_reg;

endmodule
