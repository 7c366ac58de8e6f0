`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

`define SAME(path) (gold.path == gate.path)

module mutant25_miter (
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

  // walker states
  localparam [3:0] ENGINE = 4'd5;
  localparam [3:0] READ_REQ = 4'd6;
  localparam [3:0] READ_WAIT = 4'd7;

  localparam [`SK_PG_W-1:0] IDX_MASK = {
    {(`SK_PG_W - `SK_PG_IDX_HI - 1) {1'b0}}, {`SK_PTW_IDX_W{1'b1}}, {`SK_PG_IDX_LO{1'b0}}
  };

  logic                      gold_wa_valid;
  logic [    `SK_SLOT_W-1:0] gold_wa_slot;
  logic [    `SK_WACK_W-1:0] gold_wa_kind;
  logic [  `SK_WALKER_W-1:0] gold_wa_walker;
  logic [      `SK_ST_W-1:0] gold_wa_status;
  logic [  `SK_REASON_W-1:0] gold_wa_reason;
  logic [     `SK_PPN_W-1:0] gold_wa_ppn;
  logic [    `SK_SIZE_W-1:0] gold_wa_size;
  logic                      gold_wa_r;
  logic                      gold_wa_w;
  logic [   `SK_WALKERS-1:0] gold_walker_held;
  logic                      gold_wf_valid;
  logic [  `SK_WALKER_W-1:0] gold_wf_walker;
  logic                      gold_dl_valid;
  logic [  `SK_WALKER_W-1:0] gold_dl_walker;
  logic [      `SK_ST_W-1:0] gold_dl_status;
  logic [  `SK_REASON_W-1:0] gold_dl_reason;
  logic [     `SK_PPN_W-1:0] gold_dl_ppn;
  logic [    `SK_SIZE_W-1:0] gold_dl_size;
  logic                      gold_dl_r;
  logic                      gold_dl_w;
  logic                      gold_dl_rewait_others;
  logic [     `SK_RID_W-1:0] gold_dl_rid;
  logic                      gold_fl_valid;
  logic [  `SK_WALKER_W-1:0] gold_fl_walker;
  logic [     `SK_DOM_W-1:0] gold_fl_domain;
  logic [   `SK_PASID_W-1:0] gold_fl_pasid;
  logic                      gold_fl_s1;
  logic                      gold_fl_s2;
  logic [     `SK_VPN_W-1:0] gold_fl_vpn;
  logic [    `SK_SIZE_W-1:0] gold_fl_size;
  logic [     `SK_PPN_W-1:0] gold_fl_ppn;
  logic                      gold_fl_r;
  logic                      gold_fl_w;
  logic                      gold_pc_req_valid;
  logic [  `SK_WALKER_W-1:0] gold_pc_req_walker;
  logic [     `SK_RID_W-1:0] gold_pc_req_rid;
  logic [     `SK_DOM_W-1:0] gold_pc_req_domain;
  logic [   `SK_PASID_W-1:0] gold_pc_req_pasid;
  logic [     `SK_PPN_W-1:0] gold_pc_req_pt_ptr;
  logic                      gold_pc_upd_valid;
  logic [     `SK_RID_W-1:0] gold_pc_upd_rid;
  logic [   `SK_PASID_W-1:0] gold_pc_upd_pasid;
  logic [     `SK_PPN_W-1:0] gold_pc_upd_root_spa;
  logic                      gold_inv_done;
  logic                      gold_m_ar_valid;
  logic [  `SK_AXI_ID_W-1:0] gold_m_ar_id;
  logic [`SK_AXI_ADDR_W-1:0] gold_m_ar_addr;
  logic [               1:0] gold_m_ar_len;
  logic                      gold_st_contain_valid;
  logic [     `SK_RID_W-1:0] gold_st_contain_rid;

  logic                      gate_wa_valid;
  logic [    `SK_SLOT_W-1:0] gate_wa_slot;
  logic [    `SK_WACK_W-1:0] gate_wa_kind;
  logic [  `SK_WALKER_W-1:0] gate_wa_walker;
  logic [      `SK_ST_W-1:0] gate_wa_status;
  logic [  `SK_REASON_W-1:0] gate_wa_reason;
  logic [     `SK_PPN_W-1:0] gate_wa_ppn;
  logic [    `SK_SIZE_W-1:0] gate_wa_size;
  logic                      gate_wa_r;
  logic                      gate_wa_w;
  logic [   `SK_WALKERS-1:0] gate_walker_held;
  logic                      gate_wf_valid;
  logic [  `SK_WALKER_W-1:0] gate_wf_walker;
  logic                      gate_dl_valid;
  logic [  `SK_WALKER_W-1:0] gate_dl_walker;
  logic [      `SK_ST_W-1:0] gate_dl_status;
  logic [  `SK_REASON_W-1:0] gate_dl_reason;
  logic [     `SK_PPN_W-1:0] gate_dl_ppn;
  logic [    `SK_SIZE_W-1:0] gate_dl_size;
  logic                      gate_dl_r;
  logic                      gate_dl_w;
  logic                      gate_dl_rewait_others;
  logic [     `SK_RID_W-1:0] gate_dl_rid;
  logic                      gate_fl_valid;
  logic [  `SK_WALKER_W-1:0] gate_fl_walker;
  logic [     `SK_DOM_W-1:0] gate_fl_domain;
  logic [   `SK_PASID_W-1:0] gate_fl_pasid;
  logic                      gate_fl_s1;
  logic                      gate_fl_s2;
  logic [     `SK_VPN_W-1:0] gate_fl_vpn;
  logic [    `SK_SIZE_W-1:0] gate_fl_size;
  logic [     `SK_PPN_W-1:0] gate_fl_ppn;
  logic                      gate_fl_r;
  logic                      gate_fl_w;
  logic                      gate_pc_req_valid;
  logic [  `SK_WALKER_W-1:0] gate_pc_req_walker;
  logic [     `SK_RID_W-1:0] gate_pc_req_rid;
  logic [     `SK_DOM_W-1:0] gate_pc_req_domain;
  logic [   `SK_PASID_W-1:0] gate_pc_req_pasid;
  logic [     `SK_PPN_W-1:0] gate_pc_req_pt_ptr;
  logic                      gate_pc_upd_valid;
  logic [     `SK_RID_W-1:0] gate_pc_upd_rid;
  logic [   `SK_PASID_W-1:0] gate_pc_upd_pasid;
  logic [     `SK_PPN_W-1:0] gate_pc_upd_root_spa;
  logic                      gate_inv_done;
  logic                      gate_m_ar_valid;
  logic [  `SK_AXI_ID_W-1:0] gate_m_ar_id;
  logic [`SK_AXI_ADDR_W-1:0] gate_m_ar_addr;
  logic [               1:0] gate_m_ar_len;
  logic                      gate_st_contain_valid;
  logic [     `SK_RID_W-1:0] gate_st_contain_rid;

  sk_ptw gold (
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
      .wa_valid             (gold_wa_valid),
      .wa_slot              (gold_wa_slot),
      .wa_kind              (gold_wa_kind),
      .wa_walker            (gold_wa_walker),
      .wa_status            (gold_wa_status),
      .wa_reason            (gold_wa_reason),
      .wa_ppn               (gold_wa_ppn),
      .wa_size              (gold_wa_size),
      .wa_r                 (gold_wa_r),
      .wa_w                 (gold_wa_w),
      .ww_any               (ww_any),
      .walker_held          (gold_walker_held),
      .wf_valid             (gold_wf_valid),
      .wf_walker            (gold_wf_walker),
      .dl_valid             (gold_dl_valid),
      .dl_walker            (gold_dl_walker),
      .dl_status            (gold_dl_status),
      .dl_reason            (gold_dl_reason),
      .dl_ppn               (gold_dl_ppn),
      .dl_size              (gold_dl_size),
      .dl_r                 (gold_dl_r),
      .dl_w                 (gold_dl_w),
      .dl_rewait_others     (gold_dl_rewait_others),
      .dl_rid               (gold_dl_rid),
      .fl_valid             (gold_fl_valid),
      .fl_ready             (fl_ready),
      .fl_walker            (gold_fl_walker),
      .fl_domain            (gold_fl_domain),
      .fl_pasid             (gold_fl_pasid),
      .fl_s1                (gold_fl_s1),
      .fl_s2                (gold_fl_s2),
      .fl_vpn               (gold_fl_vpn),
      .fl_size              (gold_fl_size),
      .fl_ppn               (gold_fl_ppn),
      .fl_r                 (gold_fl_r),
      .fl_w                 (gold_fl_w),
      .fp_valid             (fp_valid),
      .fp_walker            (fp_walker),
      .pc_req_valid         (gold_pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (gold_pc_req_walker),
      .pc_req_rid           (gold_pc_req_rid),
      .pc_req_domain        (gold_pc_req_domain),
      .pc_req_pasid         (gold_pc_req_pasid),
      .pc_req_pt_ptr        (gold_pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (gold_pc_upd_valid),
      .pc_upd_rid           (gold_pc_upd_rid),
      .pc_upd_pasid         (gold_pc_upd_pasid),
      .pc_upd_root_spa      (gold_pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_type             (inv_type),
      .inv_rid              (inv_rid),
      .inv_domain           (inv_domain),
      .inv_stage2           (inv_stage2),
      .inv_done             (gold_inv_done),
      .m_ar_valid           (gold_m_ar_valid),
      .m_ar_ready           (m_ar_ready),
      .m_ar_id              (gold_m_ar_id),
      .m_ar_addr            (gold_m_ar_addr),
      .m_ar_len             (gold_m_ar_len),
      .mr_valid             (mr_valid),
      .mr_id                (mr_id),
      .mr_data              (mr_data),
      .mr_resp              (mr_resp),
      .mr_last              (mr_last),
      .cfg_contain_thresh   (cfg_contain_thresh),
      .st_contain_valid     (gold_st_contain_valid),
      .st_contain_rid       (gold_st_contain_rid)
  );

  sk_ptw_gate gate (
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
      .wa_valid             (gate_wa_valid),
      .wa_slot              (gate_wa_slot),
      .wa_kind              (gate_wa_kind),
      .wa_walker            (gate_wa_walker),
      .wa_status            (gate_wa_status),
      .wa_reason            (gate_wa_reason),
      .wa_ppn               (gate_wa_ppn),
      .wa_size              (gate_wa_size),
      .wa_r                 (gate_wa_r),
      .wa_w                 (gate_wa_w),
      .ww_any               (ww_any),
      .walker_held          (gate_walker_held),
      .wf_valid             (gate_wf_valid),
      .wf_walker            (gate_wf_walker),
      .dl_valid             (gate_dl_valid),
      .dl_walker            (gate_dl_walker),
      .dl_status            (gate_dl_status),
      .dl_reason            (gate_dl_reason),
      .dl_ppn               (gate_dl_ppn),
      .dl_size              (gate_dl_size),
      .dl_r                 (gate_dl_r),
      .dl_w                 (gate_dl_w),
      .dl_rewait_others     (gate_dl_rewait_others),
      .dl_rid               (gate_dl_rid),
      .fl_valid             (gate_fl_valid),
      .fl_ready             (fl_ready),
      .fl_walker            (gate_fl_walker),
      .fl_domain            (gate_fl_domain),
      .fl_pasid             (gate_fl_pasid),
      .fl_s1                (gate_fl_s1),
      .fl_s2                (gate_fl_s2),
      .fl_vpn               (gate_fl_vpn),
      .fl_size              (gate_fl_size),
      .fl_ppn               (gate_fl_ppn),
      .fl_r                 (gate_fl_r),
      .fl_w                 (gate_fl_w),
      .fp_valid             (fp_valid),
      .fp_walker            (fp_walker),
      .pc_req_valid         (gate_pc_req_valid),
      .pc_req_ready         (pc_req_ready),
      .pc_req_walker        (gate_pc_req_walker),
      .pc_req_rid           (gate_pc_req_rid),
      .pc_req_domain        (gate_pc_req_domain),
      .pc_req_pasid         (gate_pc_req_pasid),
      .pc_req_pt_ptr        (gate_pc_req_pt_ptr),
      .pc_rsp_valid         (pc_rsp_valid),
      .pc_rsp_walker        (pc_rsp_walker),
      .pc_rsp_status        (pc_rsp_status),
      .pc_rsp_reason        (pc_rsp_reason),
      .pc_rsp_root          (pc_rsp_root),
      .pc_rsp_depth         (pc_rsp_depth),
      .pc_rsp_root_spa_valid(pc_rsp_root_spa_valid),
      .pc_rsp_root_spa      (pc_rsp_root_spa),
      .pc_upd_valid         (gate_pc_upd_valid),
      .pc_upd_rid           (gate_pc_upd_rid),
      .pc_upd_pasid         (gate_pc_upd_pasid),
      .pc_upd_root_spa      (gate_pc_upd_root_spa),
      .inv_valid            (inv_valid),
      .inv_type             (inv_type),
      .inv_rid              (inv_rid),
      .inv_domain           (inv_domain),
      .inv_stage2           (inv_stage2),
      .inv_done             (gate_inv_done),
      .m_ar_valid           (gate_m_ar_valid),
      .m_ar_ready           (m_ar_ready),
      .m_ar_id              (gate_m_ar_id),
      .m_ar_addr            (gate_m_ar_addr),
      .m_ar_len             (gate_m_ar_len),
      .mr_valid             (mr_valid),
      .mr_id                (mr_id),
      .mr_data              (mr_data),
      .mr_resp              (mr_resp),
      .mr_last              (mr_last),
      .cfg_contain_thresh   (cfg_contain_thresh),
      .st_contain_valid     (gate_st_contain_valid),
      .st_contain_rid       (gate_st_contain_rid)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;

  // reset in the first cycle, free after it
  always @(*) begin
    if (!initialized) begin
      assume (!rst_n);
    end
  end

  // unit registers outside the walkers and the engine
  wire top_same =
  `SAME(run_reg)
  &&
  `SAME(r6_valid_reg)
  &&
  `SAME(r6_slot_reg)
  &&
  `SAME(r6_kind_reg)
  &&
  `SAME(r6_walker_reg)
  &&
  `SAME(r6_rsv_reg)
  &&
  `SAME(r6_rsv_walker_reg)
  &&
  `SAME(r6_join_own_reg)
  &&
  `SAME(r6_rid_reg)
  &&
  `SAME(r6_domain_reg)
  &&
  `SAME(r6_mode_reg)
  &&
  `SAME(r6_pasid_reg)
  &&
  `SAME(r6_vpn_reg)
  &&
  `SAME(r6_s2_root_reg)
  &&
  `SAME(r6_s2_depth_reg)
  &&
  `SAME(r6_pt_ptr_reg)
  &&
  `SAME(r6_stale_reg)
  &&
  `SAME(r6_res_reg)
  &&
  `SAME(rel6_valid_reg)
  &&
  `SAME(rel6_rid_reg)
  &&
  `SAME(dl_valid_reg)
  &&
  `SAME(dl_rewait_reg)
  &&
  `SAME(wf_last_reg)
  &&
  `SAME(pc_valid_reg)
  &&
  `SAME(pc_walker_reg)
  &&
  `SAME(pc_rid_reg)
  &&
  `SAME(pc_domain_reg)
  &&
  `SAME(pc_pasid_reg)
  &&
  `SAME(pc_ptr_reg)
  &&
  `SAME(ar_valid_reg)
  &&
  `SAME(ar_walker_reg)
  &&
  `SAME(ar_addr_reg)
  &&
  `SAME(dl_walker_reg)
  &&
  `SAME(dl_res_reg)
  &&
  `SAME(dl_rid_reg)
  &&
  `SAME(fl_valid_reg)
  &&
  `SAME(fl_walker_reg)
  &&
  `SAME(fl_domain_reg)
  &&
  `SAME(fl_pasid_reg)
  &&
  `SAME(fl_s1_reg)
  &&
  `SAME(fl_s2_reg)
  &&
  `SAME(fl_vpn_reg)
  &&
  `SAME(fl_size_reg)
  &&
  `SAME(fl_ppn_reg)
  &&
  `SAME(fl_r_reg)
  &&
  `SAME(fl_w_reg)
  &&
  `SAME(inv_finished_reg)
  &&
  `SAME(inv_done_reg)
  &&
  `SAME(u_pc_arb.mask_reg)
  &&
  `SAME(u_ar_arb.mask_reg)
  &&
  `SAME(u_dl_arb.mask_reg)
  &&
  `SAME(u_fl_arb.mask_reg)
  ;

  // engine registers other than the step records
  wire engine_same =
  `SAME(u_engine.u_arb.mask_reg)
  &&
  `SAME(u_engine.e1_valid_reg)
  &&
  `SAME(u_engine.e1_walker_reg)
  &&
  `SAME(u_engine.e1_mode_reg)
  &&
  `SAME(u_engine.e1_domain_reg)
  &&
  `SAME(u_engine.e1_pasid_reg)
  &&
  `SAME(u_engine.e1_vpn_reg)
  &&
  `SAME(u_engine.e1_rid_reg)
  &&
  `SAME(u_engine.e1_s2_root_reg)
  &&
  `SAME(u_engine.e1_s1_root_reg)
  &&
  `SAME(u_engine.e1_entry_reg)
  &&
  `SAME(u_engine.e1_resp_reg)
  &&
  `SAME(u_engine.e1_stale_reg)
  &&
  `SAME(u_engine.e1_ia_reg)
  &&
  `SAME(u_engine.e1_depth_reg)
  &&
  `SAME(u_engine.e1_table_job_reg)
  &&
  `SAME(u_engine.e2_walker_reg)
  &&
  `SAME(u_engine.e2_probe_reg)
  &&
  `SAME(u_engine.e2_tag_reg)
  &&
  `SAME(u_engine.e2_hit_pg_reg)
  &&
  `SAME(u_engine.e2_next_reg)
  &&
  `SAME(u_engine.e2_res_reg)
  &&
  `SAME(u_engine.e2_stale_reg)
  &&
  `SAME(u_engine.e2_fill_reg)
  &&
  `SAME(u_engine.e2_fill_idx_reg)
  &&
  `SAME(u_engine.e2_fill_tag_reg)
  &&
  `SAME(u_engine.e2_fill_ppn_reg)
  &&
  `SAME(u_engine.e2_fill_r_reg)
  &&
  `SAME(u_engine.e2_fill_w_reg)
  &&
  `SAME(u_engine.e2_upd_reg)
  &&
  `SAME(u_engine.e2_rid_reg)
  &&
  `SAME(u_engine.e2_pasid_reg)
  &&
  `SAME(u_engine.upd_valid_reg)
  &&
  `SAME(u_engine.upd_rid_reg)
  &&
  `SAME(u_engine.upd_pasid_reg)
  &&
  `SAME(u_engine.upd_spa_reg)
  ;

  wire [`SK_PG_W-1:0] e1_diff = gold.u_engine.e1_pg_reg ^ gate.u_engine.e1_pg_reg;
  wire [`SK_PG_W-1:0] e2_diff = gold.u_engine.e2_pg_reg ^ gate.u_engine.e2_pg_reg;
  wire e1_step_probe = gold.u_engine.e1_pg_reg[`SK_PG_STEP] == `SK_PTW_STEP_PROBE;
  wire e2_step_probe = gold.u_engine.e2_pg_reg[`SK_PG_STEP] == `SK_PTW_STEP_PROBE;
  wire e2_next_read = gold.u_engine.e2_next_reg == `SK_PTW_NEXT_READ;

  // both copies power up in the same state
  always @(*) begin
    if (!initialized) begin
      assume (top_same && engine_same && e1_diff == '0 && e2_diff == '0);
    end
  end

  // inputs of the walk cache and the containment unit
  wire wc_inputs_same =
  `SAME(u_engine.u_wcache.probe_en)
  &&
  `SAME(u_engine.u_wcache.probe_idx)
  &&
  `SAME(u_engine.u_wcache.probe_tag)
  &&
  `SAME(u_engine.u_wcache.fill_en)
  &&
  `SAME(u_engine.u_wcache.fill_idx)
  &&
  `SAME(u_engine.u_wcache.fill_tag)
  &&
  `SAME(u_engine.u_wcache.fill_domain)
  &&
  `SAME(u_engine.u_wcache.fill_stage)
  &&
  `SAME(u_engine.u_wcache.fill_ppn)
  &&
  `SAME(u_engine.u_wcache.fill_r)
  &&
  `SAME(u_engine.u_wcache.fill_w)
  &&
  `SAME(u_engine.u_wcache.hold)
  &&
  `SAME(u_engine.u_wcache.clear_req)
  &&
  `SAME(u_engine.u_wcache.clear_domain)
  &&
  `SAME(u_engine.u_wcache.clear_stage2)
  ;

  wire contain_inputs_same =
  `SAME(u_contain.rd_en)
  &&
  `SAME(u_contain.rd_rid)
  &&
  `SAME(u_contain.ev_a_valid)
  &&
  `SAME(u_contain.ev_a_rid)
  &&
  `SAME(u_contain.ev_a_inc)
  &&
  `SAME(u_contain.ev_a_dec)
  &&
  `SAME(u_contain.ev_b_valid)
  &&
  `SAME(u_contain.ev_b_rid)
  &&
  `SAME(u_contain.ev_b_slots)
  &&
  `SAME(u_contain.ev_b_fault)
  &&
  `SAME(u_contain.ev_b_ok)
  &&
  `SAME(u_contain.clr_req)
  &&
  `SAME(u_contain.clr_rid)
  &&
  `SAME(u_contain.cfg_thresh)
  ;

  // equal inputs in every earlier cycle, so the real units hold equal state
  logic wc_history_same = 1'b1;
  logic contain_history_same = 1'b1;
  always @(posedge clk) begin
    wc_history_same <= wc_history_same && wc_inputs_same;
    contain_history_same <= contain_history_same && contain_inputs_same;
  end

  // answers are tied while the real units would give both copies the same one.
  // the probe hit, rd_stolen and clr_ack also depend on an input of the same
  // cycle (probe_tag, rd_en and clr_req), every other answer on state alone
  always @(*) begin
    if (wc_history_same) begin
      assume (
      `SAME(u_engine.u_wcache.free_ppn)
      &&
      `SAME(u_engine.u_wcache.free_r)
      &&
      `SAME(u_engine.u_wcache.free_w)
      &&
      `SAME(u_engine.u_wcache.free_ack)
      );
    end
    if (wc_history_same && `SAME(u_engine.u_wcache.probe_tag)) begin
      assume (`SAME(u_engine.u_wcache.free_hit));
    end
    if (contain_history_same) begin
      assume (
      `SAME(u_contain.free_contained)
      &&
      `SAME(u_contain.free_cut)
      &&
      `SAME(u_contain.free_cut_rid)
      &&
      `SAME(u_contain.free_st)
      &&
      `SAME(u_contain.free_st_rid)
      );
    end
    if (contain_history_same && `SAME(u_contain.rd_en)) begin
      assume (`SAME(u_contain.free_stolen));
    end
    if (contain_history_same && `SAME(u_contain.clr_req)) begin
      assume (`SAME(u_contain.free_ack));
    end
  end

  // both copies drive both units alike
  always @(*) begin
    a_wc_inputs : assert (wc_inputs_same);
    a_contain_inputs : assert (contain_inputs_same);
    a_wc_history : assert (wc_history_same);
    a_contain_history : assert (contain_history_same);
  end

  // outputs
  always @(*) begin
    a_wa_valid : assert (gold_wa_valid == gate_wa_valid);
    a_wa_slot : assert (gold_wa_slot == gate_wa_slot);
    a_wa_kind : assert (gold_wa_kind == gate_wa_kind);
    a_wa_walker : assert (gold_wa_walker == gate_wa_walker);
    a_wa_status : assert (gold_wa_status == gate_wa_status);
    a_wa_reason : assert (gold_wa_reason == gate_wa_reason);
    a_wa_ppn : assert (gold_wa_ppn == gate_wa_ppn);
    a_wa_size : assert (gold_wa_size == gate_wa_size);
    a_wa_r : assert (gold_wa_r == gate_wa_r);
    a_wa_w : assert (gold_wa_w == gate_wa_w);
    a_walker_held : assert (gold_walker_held == gate_walker_held);
    a_wf_valid : assert (gold_wf_valid == gate_wf_valid);
    a_wf_walker : assert (gold_wf_walker == gate_wf_walker);
    a_dl_valid : assert (gold_dl_valid == gate_dl_valid);
    a_dl_walker : assert (gold_dl_walker == gate_dl_walker);
    a_dl_status : assert (gold_dl_status == gate_dl_status);
    a_dl_reason : assert (gold_dl_reason == gate_dl_reason);
    a_dl_ppn : assert (gold_dl_ppn == gate_dl_ppn);
    a_dl_size : assert (gold_dl_size == gate_dl_size);
    a_dl_r : assert (gold_dl_r == gate_dl_r);
    a_dl_w : assert (gold_dl_w == gate_dl_w);
    a_dl_rewait_others : assert (gold_dl_rewait_others == gate_dl_rewait_others);
    a_dl_rid : assert (gold_dl_rid == gate_dl_rid);
    a_fl_valid : assert (gold_fl_valid == gate_fl_valid);
    a_fl_walker : assert (gold_fl_walker == gate_fl_walker);
    a_fl_domain : assert (gold_fl_domain == gate_fl_domain);
    a_fl_pasid : assert (gold_fl_pasid == gate_fl_pasid);
    a_fl_s1 : assert (gold_fl_s1 == gate_fl_s1);
    a_fl_s2 : assert (gold_fl_s2 == gate_fl_s2);
    a_fl_vpn : assert (gold_fl_vpn == gate_fl_vpn);
    a_fl_size : assert (gold_fl_size == gate_fl_size);
    a_fl_ppn : assert (gold_fl_ppn == gate_fl_ppn);
    a_fl_r : assert (gold_fl_r == gate_fl_r);
    a_fl_w : assert (gold_fl_w == gate_fl_w);
    a_pc_req_valid : assert (gold_pc_req_valid == gate_pc_req_valid);
    a_pc_req_walker : assert (gold_pc_req_walker == gate_pc_req_walker);
    a_pc_req_rid : assert (gold_pc_req_rid == gate_pc_req_rid);
    a_pc_req_domain : assert (gold_pc_req_domain == gate_pc_req_domain);
    a_pc_req_pasid : assert (gold_pc_req_pasid == gate_pc_req_pasid);
    a_pc_req_pt_ptr : assert (gold_pc_req_pt_ptr == gate_pc_req_pt_ptr);
    a_pc_upd_valid : assert (gold_pc_upd_valid == gate_pc_upd_valid);
    a_pc_upd_rid : assert (gold_pc_upd_rid == gate_pc_upd_rid);
    a_pc_upd_pasid : assert (gold_pc_upd_pasid == gate_pc_upd_pasid);
    a_pc_upd_root_spa : assert (gold_pc_upd_root_spa == gate_pc_upd_root_spa);
    a_inv_done : assert (gold_inv_done == gate_inv_done);
    a_m_ar_valid : assert (gold_m_ar_valid == gate_m_ar_valid);
    a_m_ar_id : assert (gold_m_ar_id == gate_m_ar_id);
    a_m_ar_addr : assert (gold_m_ar_addr == gate_m_ar_addr);
    a_m_ar_len : assert (gold_m_ar_len == gate_m_ar_len);
    a_st_contain_valid : assert (gold_st_contain_valid == gate_st_contain_valid);
    a_st_contain_rid : assert (gold_st_contain_rid == gate_st_contain_rid);
  end

  // the copies differ only in the table index of step records that probe
  always @(*) begin
    a_top_same : assert (top_same);
    a_engine_same : assert (engine_same);
    a_e1_rest : assert ((e1_diff & ~IDX_MASK) == '0);
    a_e2_rest : assert ((e2_diff & ~IDX_MASK) == '0);
    a_e1_idx : assert ((e1_diff & IDX_MASK) == '0 || e1_step_probe);
    a_e2_idx : assert ((e2_diff & IDX_MASK) == '0 || (e2_step_probe && !e2_next_read));
  end

  genvar g;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_walker
      wire same =
      `SAME(g_walker[g].u_walker.state_reg)
      &&
      `SAME(g_walker[g].u_walker.fill_reg)
      &&
      `SAME(g_walker[g].u_walker.rid_reg)
      &&
      `SAME(g_walker[g].u_walker.domain_reg)
      &&
      `SAME(g_walker[g].u_walker.mode_reg)
      &&
      `SAME(g_walker[g].u_walker.pasid_reg)
      &&
      `SAME(g_walker[g].u_walker.vpn_reg)
      &&
      `SAME(g_walker[g].u_walker.s2_root_reg)
      &&
      `SAME(g_walker[g].u_walker.s2_depth_reg)
      &&
      `SAME(g_walker[g].u_walker.pt_ptr_reg)
      &&
      `SAME(g_walker[g].u_walker.s1_root_reg)
      &&
      `SAME(g_walker[g].u_walker.s1_depth_reg)
      &&
      `SAME(g_walker[g].u_walker.stale_reg)
      &&
      `SAME(g_walker[g].u_walker.cut_reg)
      &&
      `SAME(g_walker[g].u_walker.cut_done_reg)
      &&
      `SAME(g_walker[g].u_walker.entry_reg)
      &&
      `SAME(g_walker[g].u_walker.resp_reg)
      &&
      `SAME(g_walker[g].u_walker.res_reg)
      &&
      `SAME(g_walker[g].u_walker.own_reg)
      &&
      `SAME(g_walker[g].u_walker.reads_reg)
      ;

      wire [3:0] state = gold.g_walker[g].u_walker.state_reg;
      wire [`SK_PG_W-1:0] pg = gold.g_walker[g].u_walker.pg_reg;
      wire [`SK_PG_W-1:0] pg_diff = pg ^ gate.g_walker[g].u_walker.pg_reg;
      wire reading = (state == READ_REQ) || (state == READ_WAIT);
      wire probing = pg[`SK_PG_STEP] == `SK_PTW_STEP_PROBE;
      wire in_e1 = gold.u_engine.e1_walker_reg[g];
      wire in_e2 = gold.u_engine.e2_walker_reg[g];

      always @(*) begin
        if (!initialized) begin
          assume (same && pg_diff == '0);
        end
      end

      always @(*) begin
        a_walker_same : assert (same);
        a_pg_rest : assert ((pg_diff & ~IDX_MASK) == '0);
        a_pg_idx : assert ((pg_diff & IDX_MASK) == '0 || (probing && !reading));
      end

      // a write back reaches only the walker that waits for it
      always @(*) begin
        if (initialized) begin
          a_in_e1 : assert (!in_e1 || state == ENGINE);
          a_in_e2 : assert (!in_e2 || state == ENGINE);
          a_in_one : assert (!(in_e1 && in_e2));
        end
      end
    end
  endgenerate

endmodule
