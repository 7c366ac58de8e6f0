`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_sva (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic wr_rsv_valid,
    input logic wr_start_ok,
    input logic wr_start_ok_extra,
    input logic start_same_rid,
    input logic wr_rsv_release,
    input logic wa_valid,
    input logic [`SK_WACK_W-1:0] wa_kind,
    input logic [`SK_WALKER_W-1:0] wa_walker,
    input logic ww_any,
    input logic [`SK_WALKERS-1:0] walker_held,
    input logic wf_valid,
    input logic [`SK_WALKER_W-1:0] wf_walker,
    input logic dl_valid,
    input logic [`SK_WALKER_W-1:0] dl_walker,
    input logic dl_rewait_others,
    input logic [`SK_ST_W-1:0] dl_status,
    input logic fl_valid,
    input logic fl_ready,
    input logic [`SK_WALKER_W-1:0] fl_walker,
    input logic [`SK_VPN_W-1:0] fl_vpn,
    input logic [`SK_PPN_W-1:0] fl_ppn,
    input logic pc_req_valid,
    input logic pc_req_ready,
    input logic [`SK_WALKER_W-1:0] pc_req_walker,
    input logic pc_upd_valid,
    input logic inv_valid,
    input logic inv_done,
    input logic m_ar_valid,
    input logic m_ar_ready,
    input logic [`SK_AXI_ID_W-1:0] m_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    input logic [1:0] m_ar_len,
    input logic [`SK_PTW_N-1:0] w_free,
    input logic [`SK_PTW_N-1:0] w_rsv,
    input logic [`SK_PTW_N-1:0] start_pending,
    input logic run_reg,
    input logic wf_last_reg,
    input logic [`SK_PTW_N-1:0] w_need_ar,
    input logic [`SK_PTW_N-1:0] w_need_dl,
    input logic [`SK_PTW_N-1:0] alloc_en,
    input logic [`SK_PTW_N-1:0] reserve_en,
    input logic [`SK_PTW_N*`SK_PTW_READS_W-1:0] w_reads,
    input logic [`SK_PTW_N-1:0] w_stale,
    input logic mr_valid,
    input logic [`SK_AXI_ID_W-1:0] mr_id
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // reset holds every valid low
  a_reset_quiet :
  assert property (disable iff (1'b0) !rst_n |=> !wa_valid && !wf_valid && !dl_valid && !fl_valid &&
                   !pc_req_valid && !pc_upd_valid && !inv_done && !m_ar_valid);

  // handshakes hold until taken
  a_ar_hold :
  assert property (m_ar_valid && !m_ar_ready |=> m_ar_valid && $stable(
      m_ar_id
  ) && $stable(
      m_ar_addr
  ));
  a_ar_shape :
  assert property (m_ar_valid |-> m_ar_len == 2'd0 && m_ar_addr[3:0] == 4'h0 &&
                   m_ar_id < `SK_PTW_N);
  a_pc_hold :
  assert property (pc_req_valid && !pc_req_ready |=> pc_req_valid && $stable(pc_req_walker));
  // a fill may be withdrawn only when an invalidation makes it stale
  a_fl_hold :
  assert property (fl_valid && !fl_ready && !inv_valid |=> fl_valid && $stable(
      fl_walker
  ) && $stable(
      fl_vpn
  ) && $stable(
      fl_ppn
  ));

  // every walk request is answered exactly one cycle later
  a_answer :
  assert property (wr_valid |=> wa_valid);
  a_no_answer :
  assert property (!wr_valid |=> !wa_valid);
  a_kind :
  assert property (wa_valid |-> wa_kind <= `SK_WACK_CONTAINED);
  a_release_alone :
  assert property (!(wr_valid && wr_rsv_release));

  // a join never meets the delivery of its walker
  a_join_before_delivery :
  assert property (wa_valid && wa_kind == `SK_WACK_JOIN && dl_valid |-> wa_walker != dl_walker);
  a_rewait_fault :
  assert property (dl_valid && dl_rewait_others |-> dl_status == `SK_ST_PAGE_FAULT);

  // reservations
  a_wf_waiting :
  assert property (wf_valid |-> ww_any);
  a_wf_free :
  assert property (wf_valid |-> w_free[wf_walker]);
  // a free walker never stays free while an eligible miss waits
  a_wf_no_idle :
  assert property (run_reg && ww_any && !wf_last_reg && (w_free & ~start_pending) != '0 |-> wf_valid);
  a_wf_spaced :
  assert property (wf_valid |=> !wf_valid);
  a_held :
  assert property (walker_held == ~w_free);

  // a new miss starts a walker only when sk_req allows it and no slot is
  // answered WAIT or sent back to waiting in its cycle
  a_start_allowed :
  assert property (wr_valid && !wr_rsv_valid && !(start_same_rid ? wr_start_ok_extra : wr_start_ok)
                   |=> !(wa_valid && wa_kind == `SK_WACK_START));
  a_start_not_entering :
  assert property (wr_valid && !wr_rsv_valid &&
                   ((wa_valid && wa_kind == `SK_WACK_WAIT) || (dl_valid && dl_rewait_others))
                   |=> !(wa_valid && wa_kind == `SK_WACK_START));
  a_alloc_free :
  assert property ((alloc_en & ~(w_free | w_rsv)) == '0);
  a_alloc_reserve :
  assert property ((alloc_en & reserve_en) == '0);

  // invalidation
  a_done_in_window :
  assert property (inv_done |-> $past(inv_valid));
  a_done_once :
  assert property (inv_done |=> !inv_done);

  // a fill never comes from a stale walker
  a_fill_fresh :
  assert property (fl_valid |-> !w_stale[fl_walker]);

  // one table read outstanding per walker
  logic [`SK_PTW_N-1:0] reading;
  always @(posedge clk) begin
    if (!rst_n) begin
      reading <= '0;
    end else begin
      if (m_ar_valid && m_ar_ready) reading[m_ar_id[`SK_WALKER_W-1:0]] <= 1'b1;
      if (mr_valid && mr_id < `SK_PTW_N) reading[mr_id[`SK_WALKER_W-1:0]] <= 1'b0;
    end
  end
  a_one_read :
  assert property (m_ar_valid && m_ar_ready |-> !reading[m_ar_id[`SK_WALKER_W-1:0]]);

  // levels fall in each stage, so no walk passes 48 reads
  genvar g;
  generate
    for (g = 0; g < `SK_PTW_N; g = g + 1) begin : g_walker
      a_read_bound :
      assert property (w_reads[g*`SK_PTW_READS_W+:`SK_PTW_READS_W] <= `SK_PTW_READS_MAX);
      a_read_issue_bound :
      assert property (w_need_ar[g] |-> w_reads[g*`SK_PTW_READS_W+:`SK_PTW_READS_W] < `SK_PTW_READS_MAX);
    end
  endgenerate

  c_join :
  cover property (wa_valid && wa_kind == `SK_WACK_JOIN);
  c_result :
  cover property (wa_valid && wa_kind == `SK_WACK_RESULT);
  c_contained :
  cover property (wa_valid && wa_kind == `SK_WACK_CONTAINED);
  c_rewait :
  cover property (dl_valid && dl_rewait_others);
  c_reserve :
  cover property (wf_valid);

endmodule

bind sk_ptw sk_ptw_sva u_sva (.*);

module sk_ptw_wcache_sva #(
    parameter int OWNER_W = 17
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              hold,
    input logic                              fill_en,
    input logic                              write_now,
    input logic                              clear_req,
    input logic                              clear_ack,
    input logic                              clr_run,
    input logic [             `SK_DOM_W-1:0] clr_domain,
    input logic                              clr_stage2,
    input logic [        `SK_WC_ENTRIES-1:0] valid,
    input logic [OWNER_W*`SK_WC_ENTRIES-1:0] owner
);

  localparam int Groups = `SK_WC_ENTRIES / `SK_WC_CLEAR_GROUP;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  function automatic logic owned(int e, logic [`SK_DOM_W-1:0] domain, logic stage2);
    logic [OWNER_W-1:0] o;
    o = owner[e*OWNER_W+:OWNER_W];
    return o[OWNER_W-1:1] == domain && (stage2 || o[0] == `SK_PTW_S1);
  endfunction

  // no fill is taken or written while an invalidation of pages is open
  a_no_fill_in_window :
  assert property (hold |-> !fill_en && !write_now);

  // a clear runs inside its request and takes one cycle to start and one per group
  a_clear_in_request :
  assert property (clr_run |-> clear_req);
  a_clear_time :
  assert property (clear_req && !clr_run && !$past(clr_run) |-> ##Groups clear_ack);
  a_ack_once :
  assert property (clear_ack |=> !clear_ack);

  // once acknowledged, no valid entry belongs to the cleared domain and stage
  genvar e;
  generate
    for (e = 0; e < `SK_WC_ENTRIES; e = e + 1) begin : g_entry
      a_cleared :
      assert property (clear_ack |=> !(valid[e] && owned(e, clr_domain, clr_stage2)));
      // an entry leaves only through a clear of its own domain and stage. The
      // sampled rst_n keeps an attempt from starting at the edge of a reset of
      // one cycle, whose release the disable condition already sees.
      a_exact :
      assert property (rst_n && valid[e] && !(clr_run && owned(
          e, clr_domain, clr_stage2
      )) |=> valid[e]);
    end
  endgenerate

  c_clear :
  cover property (clear_ack);

endmodule

bind sk_ptw_wcache sk_ptw_wcache_sva #(
    .OWNER_W(OWNER_W)
) u_wcache_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .hold      (hold),
    .fill_en   (fill_en),
    .write_now (write_now),
    .clear_req (clear_req),
    .clear_ack (clear_ack),
    .clr_run   (clr_run_reg),
    .clr_domain(clr_domain_reg),
    .clr_stage2(clr_stage2_reg),
    .valid     (valid_reg),
    .owner     (owner_reg)
);

module sk_ptw_contain_sva (
    input logic clk,
    input logic rst_n,
    input logic sweep_reg,
    input logic op_valid_reg,
    input logic op_read_reg,
    input logic pw_valid_reg,
    input logic rd_valid_reg,
    input logic cut_valid_reg,
    input logic st_valid_reg
);

  // reset starts the sweep with the bit-array port idle
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> sweep_reg && !op_valid_reg && !op_read_reg &&
                   !pw_valid_reg && !rd_valid_reg && !cut_valid_reg && !st_valid_reg);

  // a bit write follows the read of its row
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pw_valid_reg) |-> $past(op_read_reg));

endmodule

bind sk_ptw_contain sk_ptw_contain_sva u_contain_sva (.*);
