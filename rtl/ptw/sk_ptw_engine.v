`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_engine (
    input wire clk,
    input wire rst_n,

    input wire [            `SK_PTW_N-1:0] need_step,
    input wire [   `SK_PTW_N*`SK_PG_W-1:0] w_pg,
    input wire [ `SK_PTW_N*`SK_MODE_W-1:0] w_mode,
    input wire [  `SK_PTW_N*`SK_DOM_W-1:0] w_domain,
    input wire [`SK_PTW_N*`SK_PASID_W-1:0] w_pasid,
    input wire [  `SK_PTW_N*`SK_VPN_W-1:0] w_vpn,
    input wire [  `SK_PTW_N*`SK_RID_W-1:0] w_rid,
    input wire [  `SK_PTW_N*`SK_PPN_W-1:0] w_s2_root,
    input wire [`SK_PTW_N*`SK_DEPTH_W-1:0] w_s2_depth,
    input wire [  `SK_PTW_N*`SK_PPN_W-1:0] w_s1_root,
    input wire [`SK_PTW_N*`SK_DEPTH_W-1:0] w_s1_depth,
    input wire [  `SK_PTW_N*`SK_PTE_W-1:0] w_entry,
    input wire [          `SK_PTW_N*2-1:0] w_resp,
    input wire [            `SK_PTW_N-1:0] w_stale,

    input  wire                 inv_valid,
    input  wire                 wc_hold,
    input  wire                 wc_clear_req,
    input  wire [`SK_DOM_W-1:0] wc_clear_domain,
    input  wire                 wc_clear_stage2,
    output wire                 wc_clear_ack,

    output wire [     `SK_PTW_N-1:0] eng_pick,
    output wire [     `SK_PTW_N-1:0] wb_en,
    output wire [`SK_PTW_NEXT_W-1:0] wb_next,
    output wire [      `SK_PG_W-1:0] wb_pg,
    output wire [  `SK_RS_W_ALL-1:0] wb_res,

    output wire                   pc_upd_valid,
    output wire [  `SK_RID_W-1:0] pc_upd_rid,
    output wire [`SK_PASID_W-1:0] pc_upd_pasid,
    output wire [  `SK_PPN_W-1:0] pc_upd_root_spa
);

  localparam TAG_W = 84;
  localparam TAG_STAGE = 0;
  localparam TAG_DOM_LO = 1 + `SK_LEVEL_W;
  localparam HASH_W = `SK_WC_IDX_W;
  localparam PAD_W = `SK_VPN_W - `SK_PPN_W;

  // vpn bits that index levels 1 to l
  function [`SK_VPN_W-1:0] upto_mask;
    input [`SK_LEVEL_W-1:0] level;
    begin
      case (level)
        3'd0: upto_mask = {`SK_VPN_W{1'b0}};
        3'd1: upto_mask = {{(`SK_VPN_W - 9) {1'b0}}, {9{1'b1}}};
        3'd2: upto_mask = {{(`SK_VPN_W - 18) {1'b0}}, {18{1'b1}}};
        3'd3: upto_mask = {{(`SK_VPN_W - 27) {1'b0}}, {27{1'b1}}};
        3'd4: upto_mask = {{(`SK_VPN_W - 36) {1'b0}}, {36{1'b1}}};
        3'd5: upto_mask = {{(`SK_VPN_W - 45) {1'b0}}, {45{1'b1}}};
        default: upto_mask = {`SK_VPN_W{1'b1}};
      endcase
    end
  endfunction

  function [`SK_PTW_IDX_W-1:0] table_index;
    input [`SK_VPN_W-1:0] ia;
    input [`SK_LEVEL_W-1:0] level;
    begin
      case (level)
        3'd1: table_index = ia[8:0];
        3'd2: table_index = ia[17:9];
        3'd3: table_index = ia[26:18];
        3'd4: table_index = ia[35:27];
        3'd5: table_index = ia[44:36];
        3'd6: table_index = {2'b00, ia[51:45]};
        default: table_index = {`SK_PTW_IDX_W{1'b0}};
      endcase
    end
  endfunction

  function [`SK_SIZE_W-1:0] leaf_size;
    input [`SK_LEVEL_W-1:0] level;
    begin
      case (level)
        3'd2: leaf_size = `SK_PAGE_2M;
        3'd3: leaf_size = `SK_PAGE_1G;
        3'd4: leaf_size = `SK_PAGE_512G;
        default: leaf_size = `SK_PAGE_4K;
      endcase
    end
  endfunction

  // set index: the low index bits above the level, folded with the tag owner
  /* verilator lint_off UNUSEDSIGNAL */
  // the index bits of the level itself and below never reach the set index
  function [HASH_W-1:0] wc_hash;
    input stage;
    input [`SK_LEVEL_W-1:0] level;
    input [`SK_DOM_W-1:0] dom;
    input [`SK_PASID_W-1:0] pasid;
    input [`SK_VPN_W-1:0] ia;
    reg [HASH_W-1:0] above;
    begin
      case (level)
        3'd1: above = ia[16:9];
        3'd2: above = ia[25:18];
        3'd3: above = ia[34:27];
        3'd4: above = ia[43:36];
        3'd5: above = {1'b0, ia[51:45]};
        default: above = {HASH_W{1'b0}};
      endcase
      wc_hash = above ^ dom[7:0] ^ dom[15:8] ^ pasid[7:0] ^ pasid[15:8] ^ {pasid[19:16], level, stage};
    end
  endfunction

  function [TAG_W-1:0] wc_tag;
    input nested;
    input stage;
    input [`SK_LEVEL_W-1:0] level;
    input [`SK_DOM_W-1:0] dom;
    input [`SK_PASID_W-1:0] pasid;
    input [`SK_VPN_W-1:0] ia;
    reg [`SK_VPN_W-1:0] prefix;
    begin
      prefix = ia & ~upto_mask(level);
      wc_tag = {nested, prefix[`SK_VPN_W-1:`SK_PTW_IDX_W], pasid, dom, level, stage};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [`SK_RS_W_ALL-1:0] fault_res;
    input [`SK_ST_W-1:0] status;
    input [`SK_REASON_W-1:0] reason;
    begin
      fault_res = {`SK_RS_W_ALL{1'b0}};
      fault_res[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] = status;
      fault_res[`SK_RS_REASON_HI:`SK_RS_REASON_LO] = reason;
      fault_res[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO] = `SK_PAGE_4K;
    end
  endfunction

  function [`SK_RS_W_ALL-1:0] ok_res;
    input [`SK_PPN_W-1:0] ppn;
    input [`SK_SIZE_W-1:0] size;
    input r;
    input w;
    begin
      ok_res = {`SK_RS_W_ALL{1'b0}};
      ok_res[`SK_RS_STATUS_HI:`SK_RS_STATUS_LO] = `SK_ST_OK;
      ok_res[`SK_RS_PPN_HI:`SK_RS_PPN_LO] = ppn;
      ok_res[`SK_RS_SIZE_HI:`SK_RS_SIZE_LO] = size;
      ok_res[`SK_RS_R] = r;
      ok_res[`SK_RS_W] = w;
    end
  endfunction

  // select
  wire [`SK_PTW_N-1:0] grant;

  sk_rr_arb #(
      .N(`SK_PTW_N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (need_step),
      .advance(1'b1),
      .grant  (grant)
  );

  reg     [   `SK_PG_W-1:0] sel_pg;
  reg     [ `SK_MODE_W-1:0] sel_mode;
  reg     [  `SK_DOM_W-1:0] sel_domain;
  reg     [`SK_PASID_W-1:0] sel_pasid;
  reg     [  `SK_VPN_W-1:0] sel_vpn;
  reg     [  `SK_RID_W-1:0] sel_rid;
  reg     [  `SK_PPN_W-1:0] sel_s2_root;
  reg     [`SK_DEPTH_W-1:0] sel_s2_depth;
  reg     [  `SK_PPN_W-1:0] sel_s1_root;
  reg     [`SK_DEPTH_W-1:0] sel_s1_depth;
  reg     [  `SK_PTE_W-1:0] sel_entry;
  reg     [            1:0] sel_resp;
  reg                       sel_stale;
  integer                   i;

  always @(*) begin
    sel_pg = {`SK_PG_W{1'b0}};
    sel_mode = {`SK_MODE_W{1'b0}};
    sel_domain = {`SK_DOM_W{1'b0}};
    sel_pasid = {`SK_PASID_W{1'b0}};
    sel_vpn = {`SK_VPN_W{1'b0}};
    sel_rid = {`SK_RID_W{1'b0}};
    sel_s2_root = {`SK_PPN_W{1'b0}};
    sel_s2_depth = {`SK_DEPTH_W{1'b0}};
    sel_s1_root = {`SK_PPN_W{1'b0}};
    sel_s1_depth = {`SK_DEPTH_W{1'b0}};
    sel_entry = {`SK_PTE_W{1'b0}};
    sel_resp = 2'b00;
    sel_stale = 1'b0;
    for (i = 0; i < `SK_PTW_N; i = i + 1) begin
      sel_pg = sel_pg | ({`SK_PG_W{grant[i]}} & w_pg[i*`SK_PG_W+:`SK_PG_W]);
      sel_mode = sel_mode | ({`SK_MODE_W{grant[i]}} & w_mode[i*`SK_MODE_W+:`SK_MODE_W]);
      sel_domain = sel_domain | ({`SK_DOM_W{grant[i]}} & w_domain[i*`SK_DOM_W+:`SK_DOM_W]);
      sel_pasid = sel_pasid | ({`SK_PASID_W{grant[i]}} & w_pasid[i*`SK_PASID_W+:`SK_PASID_W]);
      sel_vpn = sel_vpn | ({`SK_VPN_W{grant[i]}} & w_vpn[i*`SK_VPN_W+:`SK_VPN_W]);
      sel_rid = sel_rid | ({`SK_RID_W{grant[i]}} & w_rid[i*`SK_RID_W+:`SK_RID_W]);
      sel_s2_root = sel_s2_root | ({`SK_PPN_W{grant[i]}} & w_s2_root[i*`SK_PPN_W+:`SK_PPN_W]);
      sel_s2_depth = sel_s2_depth |
          ({`SK_DEPTH_W{grant[i]}} & w_s2_depth[i*`SK_DEPTH_W+:`SK_DEPTH_W]);
      sel_s1_root = sel_s1_root | ({`SK_PPN_W{grant[i]}} & w_s1_root[i*`SK_PPN_W+:`SK_PPN_W]);
      sel_s1_depth = sel_s1_depth |
          ({`SK_DEPTH_W{grant[i]}} & w_s1_depth[i*`SK_DEPTH_W+:`SK_DEPTH_W]);
      sel_entry = sel_entry | ({`SK_PTE_W{grant[i]}} & w_entry[i*`SK_PTE_W+:`SK_PTE_W]);
      sel_resp = sel_resp | ({2{grant[i]}} & w_resp[i*2+:2]);
      sel_stale = sel_stale | (grant[i] & w_stale[i]);
    end
  end

  assign eng_pick = grant;

  // address under translation and depth of the stage in progress
  wire sel_s2 = (sel_pg[`SK_PG_STAGE] == `SK_PTW_S2);
  wire [`SK_VPN_W-1:0] sel_ia =
      (sel_s2 && (sel_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] != `SK_PTW_JOB_MAIN)) ?
      {{PAD_W{1'b0}}, sel_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO]} : sel_vpn;
  wire [`SK_DEPTH_W-1:0] sel_depth = sel_s2 ? sel_s2_depth : sel_s1_depth;
  wire sel_table_job = sel_s2 && (sel_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] == `SK_PTW_JOB_TABLE);

  reg e1_valid_reg;
  reg [`SK_PTW_N-1:0] e1_walker_reg;
  reg [`SK_PG_W-1:0] e1_pg_reg;
  reg [`SK_MODE_W-1:0] e1_mode_reg;
  reg [`SK_DOM_W-1:0] e1_domain_reg;
  reg [`SK_PASID_W-1:0] e1_pasid_reg;
  reg [`SK_VPN_W-1:0] e1_vpn_reg;
  reg [`SK_RID_W-1:0] e1_rid_reg;
  reg [`SK_PPN_W-1:0] e1_s2_root_reg;
  reg [`SK_PPN_W-1:0] e1_s1_root_reg;
  reg [`SK_PTE_W-1:0] e1_entry_reg;
  reg [1:0] e1_resp_reg;
  reg e1_stale_reg;
  reg [`SK_VPN_W-1:0] e1_ia_reg;
  reg [`SK_DEPTH_W-1:0] e1_depth_reg;
  reg e1_table_job_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e1_valid_reg  <= 1'b0;
      e1_walker_reg <= {`SK_PTW_N{1'b0}};
    end else begin
      e1_valid_reg  <= |grant;
      e1_walker_reg <= grant;
    end
  end

  always @(posedge clk) begin
    e1_pg_reg <= sel_pg;
    e1_mode_reg <= sel_mode;
    e1_domain_reg <= sel_domain;
    e1_pasid_reg <= sel_pasid;
    e1_vpn_reg <= sel_vpn;
    e1_rid_reg <= sel_rid;
    e1_s2_root_reg <= sel_s2_root;
    e1_s1_root_reg <= sel_s1_root;
    e1_entry_reg <= sel_entry;
    e1_resp_reg <= sel_resp;
    e1_stale_reg <= sel_stale | inv_valid;
    e1_ia_reg <= sel_ia;
    e1_depth_reg <= sel_depth;
    e1_table_job_reg <= sel_table_job;
  end

  // decode
  wire stage = e1_pg_reg[`SK_PG_STAGE];
  wire [`SK_PTW_JOB_W-1:0] job = e1_pg_reg[`SK_PG_JOB_HI:`SK_PG_JOB_LO];
  wire step = e1_pg_reg[`SK_PG_STEP];
  wire [`SK_LEVEL_W-1:0] level = e1_pg_reg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO];
  wire acc_r = e1_pg_reg[`SK_PG_ACC_R];
  wire acc_w = e1_pg_reg[`SK_PG_ACC_W];
  wire [`SK_LEVEL_W-1:0] s1_level = e1_pg_reg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO];
  wire s1_r = e1_pg_reg[`SK_PG_S1_R];
  wire s1_w = e1_pg_reg[`SK_PG_S1_W];
  wire [`SK_SIZE_W-1:0] s1_size = e1_pg_reg[`SK_PG_S1_SIZE_HI:`SK_PG_S1_SIZE_LO];
  wire [`SK_PPN_W-1:0] s1_base = e1_pg_reg[`SK_PG_S1_BASE_HI:`SK_PG_S1_BASE_LO];
  wire s1_base_v = e1_pg_reg[`SK_PG_S1_BASE_V];

  wire nested = (e1_mode_reg == `SK_MODE_NESTED);
  wire nest_tag = nested && (stage == `SK_PTW_S1);
  wire [`SK_DEPTH_W-1:0] depth = e1_depth_reg;
  wire [`SK_PASID_W-1:0] pasid_tag = (stage == `SK_PTW_S2) ? {`SK_PASID_W{1'b0}} : e1_pasid_reg;
  wire [`SK_VPN_W-1:0] ia = e1_ia_reg;
  wire [`SK_REASON_W-1:0] stage_flag = (stage == `SK_PTW_S2) ? `SK_PF_STAGE2 : 8'h00;

  // probe
  wire high_fail = |(ia & ~upto_mask(depth));
  wire probe_on = (level < depth) && !high_fail;
  wire [HASH_W-1:0] probe_idx = wc_hash(stage, level, e1_domain_reg, pasid_tag, ia);
  wire [TAG_W-1:0] probe_tag = wc_tag(nest_tag, stage, level, e1_domain_reg, pasid_tag, ia);
  wire probe_en = e1_valid_reg && (step == `SK_PTW_STEP_PROBE) && probe_on;
  wire more_probes = probe_on && ((level + 3'd1) < depth);
  wire root_known = (stage == `SK_PTW_S2) || s1_base_v;
  wire [`SK_PPN_W-1:0] root_ppn = (stage == `SK_PTW_S2) ? e1_s2_root_reg : s1_base;

  // entry checks
  wire [`SK_PTE_W-1:0] pte = e1_entry_reg;
  wire [`SK_LEVEL_W-1:0] next_level = pte[`SK_PTE_NL_HI:`SK_PTE_NL_LO];
  wire [`SK_PPN_W-1:0] pte_addr = pte[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO];
  wire pte_leaf = (next_level == 3'd0);
  wire [`SK_VPN_W-1:0] below_mask = upto_mask(level - 3'd1);
  wire [`SK_PPN_W-1:0] below_ppn = below_mask[`SK_PPN_W-1:0];
  wire bus_error = e1_resp_reg[1];
  wire not_present = !pte[`SK_PTE_P];
  wire rsvd_set = |(pte & `SK_PTE_RSVD_MASK);
  wire bad_next = (next_level == 3'd7) || (!pte_leaf && (next_level >= level));
  wire bad_leaf_level = pte_leaf && (level > `SK_LEAF_LEVEL_MAX);
  wire bad_leaf_addr = pte_leaf && |(pte_addr & below_ppn);
  wire bad_skip = !pte_leaf && |(ia & below_mask & ~upto_mask(next_level));
  wire new_r = acc_r & pte[`SK_PTE_R];
  wire new_w = acc_w & pte[`SK_PTE_W_BIT];
  wire [`SK_PPN_W-1:0] leaf_ppn = (pte_addr & ~below_ppn) | (ia[`SK_PPN_W-1:0] & below_ppn);
  wire [`SK_SIZE_W-1:0] this_size = leaf_size(level);
  wire [`SK_SIZE_W-1:0] final_size = (s1_size < this_size) ? s1_size : this_size;

  reg pf;
  reg [`SK_REASON_W-1:0] pf_reason;

  always @(*) begin
    pf = 1'b1;
    pf_reason = `SK_PF_NOT_PRESENT;
    if (not_present) begin
      pf_reason = `SK_PF_NOT_PRESENT;
    end else if (rsvd_set) begin
      pf_reason = `SK_PF_RESERVED;
    end else if (bad_next) begin
      pf_reason = `SK_PF_NEXT_LEVEL;
    end else if (bad_leaf_level) begin
      pf_reason = `SK_PF_LEAF_LEVEL;
    end else if (bad_leaf_addr) begin
      pf_reason = `SK_PF_RESERVED;
    end else if (bad_skip) begin
      pf_reason = `SK_PF_SKIPPED_BITS;
    end else begin
      pf = 1'b0;
    end
  end

  // outcome other than a walk-cache hit
  reg [`SK_PTW_NEXT_W-1:0] alt_next;
  reg [`SK_PG_W-1:0] alt_pg;
  reg [`SK_RS_W_ALL-1:0] alt_res;
  reg fill_want;

  // walk-cache fill: the next table of this stage, or for a translated stage-1 pointer the
  // stage-1 entry that now holds its system physical page
  wire f_table = e1_table_job_reg && pte_leaf;
  wire [`SK_LEVEL_W-1:0] f_level = f_table ? s1_level : next_level;
  wire [`SK_VPN_W-1:0] f_ia = f_table ? e1_vpn_reg : ia;
  wire f_stage = f_table ? `SK_PTW_S1 : stage;
  wire f_nest = f_table || nest_tag;
  wire [`SK_PASID_W-1:0] f_pasid = f_table ? e1_pasid_reg : pasid_tag;
  wire [HASH_W-1:0] fill_idx = wc_hash(f_stage, f_level, e1_domain_reg, f_pasid, f_ia);
  wire [TAG_W-1:0] fill_tag = wc_tag(f_nest, f_stage, f_level, e1_domain_reg, f_pasid, f_ia);
  wire [`SK_PPN_W-1:0] fill_ppn = f_table ? leaf_ppn : pte_addr;
  wire fill_r = f_table ? s1_r : new_r;
  wire fill_w = f_table ? s1_w : new_w;
  reg upd_want;

  always @(*) begin
    alt_next = `SK_PTW_NEXT_DONE;
    alt_pg = e1_pg_reg;
    alt_res = fault_res(`SK_ST_PAGE_FAULT, `SK_PF_HIGH_BITS | stage_flag);
    fill_want = 1'b0;
    upd_want = 1'b0;

    if (step == `SK_PTW_STEP_PROBE) begin
      if (high_fail) begin
        alt_next = `SK_PTW_NEXT_DONE;
      end else if (more_probes) begin
        alt_next = `SK_PTW_NEXT_STEP;
        alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = level + 3'd1;
      end else if (root_known) begin
        alt_next = `SK_PTW_NEXT_READ;
        alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = depth;
        alt_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = root_ppn;
        alt_pg[`SK_PG_ACC_R] = 1'b1;
        alt_pg[`SK_PG_ACC_W] = 1'b1;
        alt_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = table_index(ia, depth);
      end else begin
        // stage-1 root through stage 2 first
        alt_next = `SK_PTW_NEXT_STEP;
        alt_pg[`SK_PG_STAGE] = `SK_PTW_S2;
        alt_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_ROOT;
        alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = 3'd1;
        alt_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO] = e1_s1_root_reg;
        alt_pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO] = depth;
        alt_pg[`SK_PG_S1_R] = 1'b1;
        alt_pg[`SK_PG_S1_W] = 1'b1;
      end
    end else if (bus_error) begin
      alt_res = fault_res(`SK_ST_PT_HW_ERROR,
                          (e1_resp_reg == `SK_AXI_RESP_DECERR) ? `SK_HW_DECERR : `SK_HW_SLVERR);
    end else if (pf) begin
      alt_res = fault_res(`SK_ST_PAGE_FAULT, pf_reason | stage_flag);
    end else if (pte_leaf) begin
      alt_res = ok_res(leaf_ppn, this_size, new_r, new_w);
      if (stage == `SK_PTW_S1 && nested) begin
        // final guest physical page through stage 2
        alt_next = `SK_PTW_NEXT_STEP;
        alt_pg[`SK_PG_STAGE] = `SK_PTW_S2;
        alt_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_FINAL;
        alt_pg[`SK_PG_STEP] = `SK_PTW_STEP_PROBE;
        alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = 3'd1;
        alt_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO] = leaf_ppn;
        alt_pg[`SK_PG_S1_R] = new_r;
        alt_pg[`SK_PG_S1_W] = new_w;
        alt_pg[`SK_PG_S1_SIZE_HI:`SK_PG_S1_SIZE_LO] = this_size;
      end else if (stage == `SK_PTW_S2 && job == `SK_PTW_JOB_FINAL) begin
        alt_res = ok_res(leaf_ppn, final_size, s1_r & new_r, s1_w & new_w);
      end else if (stage == `SK_PTW_S2 && (job == `SK_PTW_JOB_ROOT || job == `SK_PTW_JOB_TABLE)) begin
        if (!new_r) begin
          alt_res = fault_res(`SK_ST_PAGE_FAULT, `SK_PF_TABLE_NOT_READABLE | `SK_PF_STAGE2);
        end else begin
          // back to stage 1 at the translated table
          alt_next = `SK_PTW_NEXT_READ;
          alt_pg[`SK_PG_STAGE] = `SK_PTW_S1;
          alt_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_MAIN;
          alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = s1_level;
          alt_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = leaf_ppn;
          alt_pg[`SK_PG_ACC_R] = s1_r;
          alt_pg[`SK_PG_ACC_W] = s1_w;
          alt_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = table_index(e1_vpn_reg, s1_level);
          if (job == `SK_PTW_JOB_ROOT) begin
            alt_pg[`SK_PG_S1_BASE_HI:`SK_PG_S1_BASE_LO] = leaf_ppn;
            alt_pg[`SK_PG_S1_BASE_V] = 1'b1;
            upd_want = 1'b1;
          end else begin
            fill_want = 1'b1;
          end
        end
      end
    end else if (stage == `SK_PTW_S1 && nested) begin
      // next stage-1 table pointer through stage 2
      alt_next = `SK_PTW_NEXT_STEP;
      alt_pg[`SK_PG_STAGE] = `SK_PTW_S2;
      alt_pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO] = `SK_PTW_JOB_TABLE;
      alt_pg[`SK_PG_STEP] = `SK_PTW_STEP_PROBE;
      alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = 3'd1;
      alt_pg[`SK_PG_GPA_HI:`SK_PG_GPA_LO] = pte_addr;
      alt_pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO] = next_level;
      alt_pg[`SK_PG_S1_R] = new_r;
      alt_pg[`SK_PG_S1_W] = new_w;
    end else begin
      alt_next = `SK_PTW_NEXT_READ;
      alt_pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO] = next_level;
      alt_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = pte_addr;
      alt_pg[`SK_PG_ACC_R] = new_r;
      alt_pg[`SK_PG_ACC_W] = new_w;
      alt_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = table_index(ia, next_level);
      fill_want = 1'b1;
    end

    // a read is decoded next, a new stage walk probes first
    if (alt_next == `SK_PTW_NEXT_READ) begin
      alt_pg[`SK_PG_STEP] = `SK_PTW_STEP_DECODE;
    end else if (alt_next == `SK_PTW_NEXT_STEP) begin
      alt_pg[`SK_PG_STEP] = `SK_PTW_STEP_PROBE;
    end
  end

  // progress for a walk-cache hit, table and permissions come from the ram
  wire [`SK_PG_W-1:0] hit_pg;
  assign hit_pg[`SK_PG_IDX_LO-1:0] = {
    e1_pg_reg[`SK_PG_IDX_LO-1:`SK_PG_STEP+1], `SK_PTW_STEP_DECODE, e1_pg_reg[`SK_PG_STEP-1:0]
  };
  assign hit_pg[`SK_PG_IDX_HI:`SK_PG_IDX_LO] = table_index(ia, level);
  assign hit_pg[`SK_PG_W-1:`SK_PG_IDX_HI+1] = e1_pg_reg[`SK_PG_W-1:`SK_PG_IDX_HI+1];

  // write back
  reg [     `SK_PTW_N-1:0] e2_walker_reg;
  reg                      e2_probe_reg;
  reg [         TAG_W-1:0] e2_tag_reg;
  reg [      `SK_PG_W-1:0] e2_hit_pg_reg;
  reg [`SK_PTW_NEXT_W-1:0] e2_next_reg;
  reg [      `SK_PG_W-1:0] e2_pg_reg;
  reg [  `SK_RS_W_ALL-1:0] e2_res_reg;
  reg                      e2_stale_reg;
  reg                      e2_fill_reg;
  reg [        HASH_W-1:0] e2_fill_idx_reg;
  reg [         TAG_W-1:0] e2_fill_tag_reg;
  reg [     `SK_PPN_W-1:0] e2_fill_ppn_reg;
  reg                      e2_fill_r_reg;
  reg                      e2_fill_w_reg;
  reg                      e2_upd_reg;
  reg [     `SK_RID_W-1:0] e2_rid_reg;
  reg [   `SK_PASID_W-1:0] e2_pasid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      e2_walker_reg <= {`SK_PTW_N{1'b0}};
      e2_probe_reg <= 1'b0;
      e2_fill_reg <= 1'b0;
      e2_upd_reg <= 1'b0;
    end else begin
      e2_walker_reg <= e1_valid_reg ? e1_walker_reg : {`SK_PTW_N{1'b0}};
      e2_probe_reg <= probe_en;
      e2_fill_reg <= e1_valid_reg && fill_want;
      e2_upd_reg <= e1_valid_reg && upd_want;
    end
  end

  always @(posedge clk) begin
    e2_tag_reg <= probe_tag;
    e2_hit_pg_reg <= hit_pg;
    e2_next_reg <= alt_next;
    e2_pg_reg <= alt_pg;
    e2_res_reg <= alt_res;
    e2_stale_reg <= e1_stale_reg | inv_valid;
    e2_fill_idx_reg <= fill_idx;
    e2_fill_tag_reg <= fill_tag;
    e2_fill_ppn_reg <= fill_ppn;
    e2_fill_r_reg <= fill_r;
    e2_fill_w_reg <= fill_w;
    e2_rid_reg <= e1_rid_reg;
    e2_pasid_reg <= e1_pasid_reg;
  end

  wire                 wc_hit;
  wire [`SK_PPN_W-1:0] wc_ppn;
  wire                 wc_r;
  wire                 wc_w;
  wire                 fresh = !e2_stale_reg && !inv_valid;

  sk_ptw_wcache #(
      .TAG_W(TAG_W)
  ) u_wcache (
      .clk         (clk),
      .rst_n       (rst_n),
      .probe_en    (probe_en),
      .probe_idx   (probe_idx),
      .probe_tag   (e2_tag_reg),
      .probe_hit   (wc_hit),
      .probe_ppn   (wc_ppn),
      .probe_r     (wc_r),
      .probe_w     (wc_w),
      .fill_en     (e2_fill_reg && fresh),
      .fill_idx    (e2_fill_idx_reg),
      .fill_tag    (e2_fill_tag_reg),
      .fill_domain (e2_fill_tag_reg[TAG_DOM_LO+:`SK_DOM_W]),
      .fill_stage  (e2_fill_tag_reg[TAG_STAGE]),
      .fill_ppn    (e2_fill_ppn_reg),
      .fill_r      (e2_fill_r_reg),
      .fill_w      (e2_fill_w_reg),
      .hold        (wc_hold),
      .clear_req   (wc_clear_req),
      .clear_domain(wc_clear_domain),
      .clear_stage2(wc_clear_stage2),
      .clear_ack   (wc_clear_ack)
  );

  wire use_hit = e2_probe_reg && wc_hit;

  reg [`SK_PG_W-1:0] hit_full_pg;
  always @(*) begin
    hit_full_pg = e2_hit_pg_reg;
    hit_full_pg[`SK_PG_TABLE_HI:`SK_PG_TABLE_LO] = wc_ppn;
    hit_full_pg[`SK_PG_ACC_R] = wc_r;
    hit_full_pg[`SK_PG_ACC_W] = wc_w;
  end

  assign wb_en   = e2_walker_reg;
  assign wb_next = use_hit ? `SK_PTW_NEXT_READ : e2_next_reg;
  assign wb_pg   = use_hit ? hit_full_pg : e2_pg_reg;
  assign wb_res  = e2_res_reg;

  // stage-1 root for the pasid context
  reg                   upd_valid_reg;
  reg [  `SK_RID_W-1:0] upd_rid_reg;
  reg [`SK_PASID_W-1:0] upd_pasid_reg;
  reg [  `SK_PPN_W-1:0] upd_spa_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      upd_valid_reg <= 1'b0;
    end else begin
      upd_valid_reg <= e2_upd_reg && fresh;
    end
  end

  always @(posedge clk) begin
    upd_rid_reg   <= e2_rid_reg;
    upd_pasid_reg <= e2_pasid_reg;
    upd_spa_reg   <= e2_pg_reg[`SK_PG_S1_BASE_HI:`SK_PG_S1_BASE_LO];
  end

  assign pc_upd_valid = upd_valid_reg;
  assign pc_upd_rid = upd_rid_reg;
  assign pc_upd_pasid = upd_pasid_reg;
  assign pc_upd_root_spa = upd_spa_reg;

endmodule
