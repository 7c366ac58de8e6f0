`include "sk_defs.vh"

module sk_evt_sva (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      m_aw_valid,
    input logic                      m_aw_ready,
    input logic [  `SK_AXI_ID_W-1:0] m_aw_id,
    input logic [`SK_AXI_ADDR_W-1:0] m_aw_addr,
    input logic [`SK_AXI_DATA_W-1:0] m_aw_data,
    input logic [`SK_AXI_STRB_W-1:0] m_aw_strb,
    input logic                      mb_valid,
    input logic [  `SK_AXI_ID_W-1:0] mb_id,
    input logic [               1:0] mb_resp,
    input logic                      cfg_evt_en,
    input logic                      cfg_evt_tail_wr,
    input logic                      cfg_msi_en,
    input logic                      cfg_drop_clr,
    input logic [`SK_RING_OFF_W-1:0] st_evt_tail,
    input logic [     `SK_IRQ_W-1:0] st_irq_status,
    input logic [     `SK_IRQ_W-1:0] cfg_irq_clr,
    input logic [              31:0] st_drop_count,
    input logic                      irq,
    input logic                      msi_valid,
    input logic                      event_valid,
    input logic                      event_ready
);

  // outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !m_aw_valid);
  // irq is gated with rst_n at the top level, here it is clear from the
  // second cycle of reset
  a_reset_irq_clear :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !irq);

  // write port
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_valid && !m_aw_ready |=> m_aw_valid && $stable(
      {m_aw_id, m_aw_addr, m_aw_data, m_aw_strb}
  ));
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_aw_valid |-> (m_aw_id == `SK_AXI_ID_EVT_WR && m_aw_strb == '1 && m_aw_addr[3:0] == 4'd0) ||
      (m_aw_id == `SK_AXI_ID_MSI_WR && m_aw_strb == (16'hF << {m_aw_addr[3:2], 2'b00})));
  a_message_first :
  assert property (@(posedge clk) disable iff (!rst_n) event_ready |-> !msi_valid);

  // the tail moves only on an okay response, one entry at a time. This and
  // the next two compare with the cycle before, so they skip the first cycle
  // after a reset, which may have lasted a single cycle.
  a_tail_on_okay :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $changed(
      st_evt_tail
  ) && !$past(
      cfg_evt_tail_wr
  ) |-> $past(
      mb_valid && mb_id == `SK_AXI_ID_EVT_WR && !mb_resp[1]
  ));

  // drop counter only grows unless cleared
  a_drops_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cfg_drop_clr
  ) |-> st_drop_count >= $past(
      st_drop_count
  ));

  // status bits fall only when software clears them
  a_status_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      st_irq_status
  ) & ~st_irq_status & ~$past(
      cfg_irq_clr
  )) == '0);
  a_no_wire_with_msi :
  assert property (@(posedge clk) disable iff (!rst_n) $past(cfg_msi_en) |-> !irq);

  c_message :
  cover property (@(posedge clk) m_aw_valid && m_aw_ready && m_aw_id == `SK_AXI_ID_MSI_WR);
  c_event_and_message :
  cover property (@(posedge clk) event_valid && msi_valid);
  c_error_response :
  cover property (@(posedge clk) mb_valid && mb_id == `SK_AXI_ID_EVT_WR && mb_resp[1]);

endmodule

module sk_evt_queue_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] count_reg,
    input logic [3:0] issued_reg,
    input logic [2:0] flight_reg,
    input logic [3:0] barrier_reg,
    input logic [2:0] wr_ptr_reg,
    input logic [2:0] rd_ptr_reg,
    input logic [2:0] issue_ptr_reg,
    input logic       error_reg,
    input logic       rewind_reg,
    input logic       aw_valid,
    input logic       m0,
    input logic       m1,
    input logic       p0,
    input logic       p1,
    input logic       d0,
    input logic       d1,
    input logic       v0,
    input logic       v1,
    input logic       cfg_evt_en
);

  // queue bounds and pointers
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 4'd8);
  a_issued_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issued_reg <= count_reg);
  a_flight_bound :
  assert property (@(posedge clk) disable iff (!rst_n) flight_reg <= 3'd4);
  a_barrier_bound :
  assert property (@(posedge clk) disable iff (!rst_n) barrier_reg <= count_reg);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_ptr_reg == 3'(rd_ptr_reg + count_reg[2:0]) && issue_ptr_reg == 3'(rd_ptr_reg + issued_reg[2:0]));
  a_issued_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !rewind_reg |-> issued_reg == 4'(flight_reg));

  // each event is merged, pushed or dropped, exactly once
  a_source0_once :
  assert property (@(posedge clk) disable iff (!rst_n) v0 |-> $onehot({m0, p0, d0}));
  a_source1_once :
  assert property (@(posedge clk) disable iff (!rst_n) v1 |-> $onehot({m1, p1, d1}));
  a_disabled_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_evt_en |-> !(m0 || p0 || d0 || m1 || p1 || d1 || aw_valid));
  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) error_reg || rewind_reg |-> !aw_valid);

  c_queue_full :
  cover property (@(posedge clk) count_reg == 4'd8);
  c_both_merge :
  cover property (@(posedge clk) m0 && m1);
  c_push_then_merge :
  cover property (@(posedge clk) p0 && m1);
  c_drop_then_merge :
  cover property (@(posedge clk) d0 && m1);

endmodule

bind sk_evt sk_evt_sva u_sk_evt_sva (.*);
bind sk_evt_queue sk_evt_queue_sva u_sk_evt_queue_sva (.*);
