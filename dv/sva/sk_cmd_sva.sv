`include "sk_defs.vh"

module sk_cmd_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_atsi_valid,
    input logic                      m_atsi_ready,
    input logic [     `SK_RID_W-1:0] m_atsi_rid,
    input logic                      m_atsi_pasid_valid,
    input logic [   `SK_PASID_W-1:0] m_atsi_pasid,
    input logic [      `SK_VA_W-1:0] m_atsi_addr,
    input logic [    `SK_SIZE_W-1:0] m_atsi_size,
    input logic [    `SK_ITAG_W-1:0] m_atsi_itag,
    input logic                      s_atsc_ready,
    input logic                      inv_valid,
    input logic [     `SK_INV_W-1:0] inv_type,
    input logic [     `SK_RID_W-1:0] inv_rid,
    input logic [     `SK_DOM_W-1:0] inv_domain,
    input logic [   `SK_PASID_W-1:0] inv_pasid,
    input logic                      inv_all_pasid,
    input logic                      inv_stage2,
    input logic                      inv_all_addr,
    input logic [     `SK_VPN_W-1:0] inv_vpn,
    input logic [    `SK_SIZE_W-1:0] inv_size,
    input logic                      inv_done_ctx,
    input logic                      inv_done_tlb,
    input logic                      inv_done_ptw,
    input logic                      fn_valid,
    input logic                      fn_ready,
    input logic                      fn_dma,
    input logic                      fn_done,
    input logic                      ev_valid,
    input logic [`SK_EVT_TYPE_W-1:0] ev_type,
    input logic                      cw_irq,
    input logic                      halt_irq,
    input logic                      m_ar_valid,
    input logic                      m_ar_ready,
    input logic [  `SK_AXI_ID_W-1:0] m_ar_id,
    input logic [`SK_AXI_ADDR_W-1:0] m_ar_addr,
    input logic [               1:0] m_ar_len,
    input logic                      m_aw_valid,
    input logic                      m_aw_ready,
    input logic [  `SK_AXI_ID_W-1:0] m_aw_id,
    input logic [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    input logic [`SK_AXI_DATA_W-1:0] m_aw_data,
    input logic [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input logic                      cfg_cmd_head_wr,
    input logic [`SK_RING_LOG_W-1:0] cfg_cmd_log,
    input logic                      cfg_halt_clr,
    input logic [`SK_RING_OFF_W-1:0] st_cmd_head,
    input logic                      st_cmd_halted,
    input logic [              31:0] st_cw_count,
    input logic                      ats_busy,
    input logic                      halt
);

  // outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(fn_valid || ev_valid || cw_irq || halt_irq ||
      m_ar_valid || m_aw_valid));
  // the invalidation valid follows the state alone, which is clear from the
  // second cycle of reset
  a_reset_inv_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !inv_valid);
  // the top level gates the ats handshakes with rst_n, here they only follow
  // their registers, which are clear from the second cycle of reset
  a_reset_ats_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !(m_atsi_valid || s_atsc_ready));

  // handshakes hold until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ar_valid && !m_ar_ready |=> m_ar_valid && $stable(
      {m_ar_id, m_ar_addr, m_ar_len}
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_valid && !m_aw_ready |=> m_aw_valid && $stable(
      {m_aw_id, m_aw_addr, m_aw_data, m_aw_strb}
  ));
  // m_atsi_valid follows its register in reset, so the sampled rst_n keeps an
  // attempt from starting at the edge of a one-cycle reset
  a_atsi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && m_atsi_valid && !m_atsi_ready |=> m_atsi_valid && $stable(
      {m_atsi_rid, m_atsi_pasid_valid, m_atsi_pasid, m_atsi_addr, m_atsi_size, m_atsi_itag}
  ));
  a_fence_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fn_valid && !fn_ready |=> fn_valid && $stable(
      fn_dma
  ));

  // memory requests
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_ar_valid |-> m_ar_id == `SK_AXI_ID_CMD_RD && m_ar_addr[3:0] == 4'd0 &&
      {1'b0, m_ar_addr[5:4]} + {1'b0, m_ar_len} <= 3'd3);
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_valid |-> m_aw_id == `SK_AXI_ID_CMD_WR && m_aw_addr[1:0] == 2'd0 &&
      m_aw_strb == (16'hF << {m_aw_addr[3:2], 2'b00}));

  // one fence at a time, and a dma fence only after the ats invalidations
  logic fence_open;
  always_ff @(posedge clk) begin
    if (!rst_n) fence_open <= 1'b0;
    else if (fn_valid && fn_ready) fence_open <= 1'b1;
    else if (fn_done) fence_open <= 1'b0;
  end
  a_one_fence :
  assert property (@(posedge clk) disable iff (!rst_n) fn_valid |-> !fence_open);
  a_dma_fence_drained :
  assert property (@(posedge clk) disable iff (!rst_n) fn_valid && fn_dma |-> !ats_busy);
  a_fence_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(fn_valid && (inv_valid || m_aw_valid)));

  // the invalidation bus holds until every unit is done, then rests a cycle
  logic [2:0] done_seen;
  always_ff @(posedge clk) begin
    if (!rst_n || !inv_valid) done_seen <= 3'b000;
    else done_seen <= done_seen | {inv_done_ptw, inv_done_tlb, inv_done_ctx};
  end
  a_inv_until_done :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid ##1 !inv_valid |-> $past(
      &(done_seen |{inv_done_ptw, inv_done_tlb, inv_done_ctx})
  ));
  a_inv_released :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid && &(done_seen | {inv_done_ptw, inv_done_tlb, inv_done_ctx}) |=> !inv_valid);
  a_inv_stable :
  assert property (@(posedge clk) disable iff (!rst_n) inv_valid && $past(
      inv_valid
  ) |-> $stable(
      {
        inv_type,
        inv_rid,
        inv_domain,
        inv_pasid,
        inv_all_pasid,
        inv_stage2,
        inv_all_addr,
        inv_vpn,
        inv_size
      }
  ));
  a_inv_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      inv_valid |-> inv_type == `SK_INV_DEVICE || inv_type == `SK_INV_PAGES);

  // halt and completion
  a_halt_with_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      halt_irq |-> ev_valid && (ev_type == `SK_EVT_ILLEGAL_COMMAND ||
      ev_type == `SK_EVT_COMMAND_HW_ERROR));
  a_halt_sets :
  assert property (@(posedge clk) disable iff (!rst_n) halt |=> st_cmd_halted);
  a_halted_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_cmd_halted && !cfg_halt_clr |=> st_cmd_halted);
  // the count and the head fall to 0 in a reset, which may last one cycle
  a_cw_count_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      st_cw_count
  ) |-> st_cw_count == $past(
      st_cw_count
  ) + 32'd1);
  a_cw_irq_with_count :
  assert property (@(posedge clk) disable iff (!rst_n) cw_irq |-> $changed(st_cw_count));

  // the head moves one entry at a time unless software loads it
  wire [`SK_RING_OFF_W-1:0] ring_mask = ~({`SK_RING_OFF_W{1'b1}} << (cfg_cmd_log + 5'd4));
  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      st_cmd_head
  ) && !$past(
      cfg_cmd_head_wr
  ) |-> st_cmd_head == (($past(
      st_cmd_head
  ) + 19'd16) & ring_mask));

  c_halt :
  cover property (@(posedge clk) halt_irq);
  c_timeout_event :
  cover property (@(posedge clk) ev_valid && ev_type == `SK_EVT_IOTLB_INV_TIMEOUT);
  c_full_burst :
  cover property (@(posedge clk) m_ar_valid && m_ar_ready && m_ar_len == 2'd3);
  c_cw_irq :
  cover property (@(posedge clk) cw_irq);
  c_dones_together :
  cover property (@(posedge clk) inv_done_ctx && inv_done_tlb && inv_done_ptw);

endmodule

module sk_cmd_fetch_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] count_reg,
    input logic [3:0] reserve_reg,
    input logic [3:0] reserve_waiting,
    input logic       beat,
    input logic       mr_last,
    input logic       cmd_pop,
    input logic       cmd_valid,
    input logic       run
);

  // command buffer
  a_buffer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg + reserve_reg <= 4'd8);
  a_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_pop |-> cmd_valid && run);
  a_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !run |=> count_reg == 4'd0);

  // every beat, early last beats included, belongs to a burst that holds a reservation
  a_beat_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> reserve_reg > reserve_waiting);

  c_buffer_full :
  cover property (@(posedge clk) count_reg == 4'd8);

endmodule

module sk_cmd_ats_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] state_reg     [0:7],
    input logic [`SK_ITAG_W-1:0] itag_reg      [0:7],
    input logic [          31:0] quar_reg,
    input logic                  atsi_valid_reg,
    input logic [`SK_ITAG_W-1:0] atsi_itag_reg,
    input logic [           2:0] send_reg,
    input logic                  busy,
    input logic                  first_reg,
    input logic                  m_atsi_valid,
    input logic                  quar_match,
    input logic [           7:0] match_vec
);

  localparam T_FREE = 2'd0;
  localparam T_SEND = 2'd1;
  localparam T_WAIT = 2'd2;

  // an outstanding tracker owns its itag alone, and never a quarantined one
  for (genvar i = 0; i < 8; i++) begin : g_pair
    wire outstanding = state_reg[i] == T_SEND || state_reg[i] == T_WAIT;
    a_not_quarantined :
    assert property (@(posedge clk) disable iff (!rst_n) outstanding |-> !quar_reg[itag_reg[i]]);
    for (genvar j = i + 1; j < 8; j++) begin : g_other
      a_itag_unique :
      assert property (@(posedge clk) disable iff (!rst_n)
          outstanding && (state_reg[j] == T_SEND || state_reg[j] == T_WAIT) |->
          itag_reg[i] != itag_reg[j]);
    end
  end

  a_send_tracker :
  assert property (@(posedge clk) disable iff (!rst_n)
      atsi_valid_reg |-> state_reg[send_reg] == T_SEND && itag_reg[send_reg] == atsi_itag_reg);
  a_busy_while_sending :
  assert property (@(posedge clk) disable iff (!rst_n) atsi_valid_reg |-> busy);
  a_first_waits :
  assert property (@(posedge clk) disable iff (!rst_n) first_reg |-> !m_atsi_valid);
  a_late_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) quar_match |-> match_vec == 8'd0);

  c_quarantine :
  cover property (@(posedge clk) quar_reg != 32'd0 && state_reg[0] == T_FREE);
  c_late_completion :
  cover property (@(posedge clk) quar_match);
  c_all_busy :
  cover property (@(posedge clk) state_reg[0] != T_FREE && state_reg[1] != T_FREE &&
      state_reg[2] != T_FREE && state_reg[3] != T_FREE && state_reg[4] != T_FREE &&
      state_reg[5] != T_FREE && state_reg[6] != T_FREE && state_reg[7] != T_FREE);
  c_many_quarantined :
  cover property (@(posedge clk) $countones(quar_reg) > 8);

endmodule

bind sk_cmd sk_cmd_sva u_sk_cmd_sva (.*);
bind sk_cmd_fetch sk_cmd_fetch_sva u_sk_cmd_fetch_sva (.*);
bind sk_cmd_ats sk_cmd_ats_sva u_sk_cmd_ats_sva (.*);
