`include "sk_irm_defs.vh"

module sk_irm_log_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pf_valid,
    input logic                         df_valid,
    input logic                         xf_valid,
    input logic                         cf_valid,
    input logic                         cfg_log_en,
    input logic                         cfg_log_tail_write,
    input logic                         cfg_log_drops_clear,
    input logic                         cfg_msg_en,
    input logic [       `IRM_IRQ_W-1:0] cfg_irq_clear,
    input logic [`IRM_RING_INDEX_W-1:0] st_log_tail,
    input logic [  `IRM_APB_DATA_W-1:0] st_log_drops,
    input logic                         st_log_overflow_set,
    input logic [       `IRM_IRQ_W-1:0] st_irq_status,
    input logic                         log_aw_valid,
    input logic                         log_aw_ready,
    input logic [  `IRM_AXI_ADDR_W-1:0] log_aw_addr,
    input logic [       `IRM_REC_W-1:0] log_aw_data,
    input logic                         log_b_valid,
    input logic                         own_valid,
    input logic                         own_ready,
    input logic [      `IRM_DEST_W-1:0] own_dest,
    input logic [    `IRM_VECTOR_W-1:0] own_vector,
    input logic [      `IRM_KIND_W-1:0] own_kind,
    input logic                         irq,
    input logic                         df_hold_reg,
    input logic                         xf_hold_reg,
    input logic                         cf_hold_reg,
    input logic                         enter,
    input logic                         merge,
    input logic                         push,
    input logic                         enter_lost,
    input logic                         enter_off,
    input logic                         take,
    input logic                         resp_ok,
    input logic [                  3:0] count_reg,
    input logic [                  2:0] wr_ptr_reg,
    input logic [                  2:0] rd_ptr_reg,
    input logic [                  2:0] newest_ptr,
    input logic [                 39:0] newest_key_reg,
    input logic [                  7:0] newest_repeat_reg,
    input logic [                 39:0] key_reg            [0:7],
    input logic [                  7:0] repeat_reg         [0:7],
    input logic [                  1:0] write_state_reg,
    input logic [`IRM_RING_INDEX_W-1:0] ring_mask
);

  localparam [1:0] W_RESP = 2'd2;

  // handshakes hold until taken
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_aw_valid && !log_aw_ready |=> log_aw_valid && $stable(
      {log_aw_addr, log_aw_data}
  ));
  a_own_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_valid && !own_ready |=> own_valid && $stable(
      {own_dest, own_vector, own_kind}
  ));
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) log_aw_valid |-> log_aw_addr[3:0] == 4'd0);
  a_record_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_aw_valid |-> log_aw_data[63:48] == 16'd0);

  // one record write in flight
  logic write_open;
  always_ff @(posedge clk) begin
    if (!rst_n) write_open <= 1'b0;
    else if (log_aw_valid && log_aw_ready) write_open <= 1'b1;
    else if (log_b_valid) write_open <= 1'b0;
  end
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) log_aw_valid |-> !write_open);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) log_b_valid |-> write_open);

  // record queue
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= 4'd8);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_reg == 3'(rd_ptr_reg + count_reg[2:0]));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_reg != 4'd8 || take);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> count_reg != 4'd0);
  a_newest_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg != 4'd0 |-> newest_key_reg == key_reg[newest_ptr] &&
      newest_repeat_reg == repeat_reg[newest_ptr]);
  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge |-> count_reg != 4'd0 && newest_repeat_reg != 8'd255);

  // every fault that enters is merged, queued or dropped, exactly one of them
  a_enter_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter |-> {1'b0, merge} + {1'b0, push} + {1'b0, enter_lost} + {1'b0, enter_off} == 2'd1);
  a_enter_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !enter |-> !(merge || push || enter_lost));
  a_pipeline_first :
  assert property (@(posedge clk) disable iff (!rst_n) pf_valid && df_hold_reg |=> df_hold_reg);
  a_posting_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      df_hold_reg && !pf_valid && !df_valid |=> !df_hold_reg);
  a_containment_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_hold_reg && !pf_valid && !df_hold_reg && !xf_valid |=> !xf_hold_reg);
  a_command_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      cf_hold_reg && !pf_valid && !df_hold_reg && !xf_hold_reg && !cf_valid |=> !cf_hold_reg);
  a_command_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      cf_hold_reg && (pf_valid || df_hold_reg || xf_hold_reg) |=> cf_hold_reg);
  a_lost_only_full :
  assert property (@(posedge clk) disable iff (!rst_n)
      enter_lost |-> count_reg == 4'd8 && !take && cfg_log_en);
  a_off_never_queued :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_log_en |-> !(push || merge));

  // the tail moves one step on an okay response, or by a load
  a_tail_on_okay :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      st_log_tail
  ) && !$past(
      cfg_log_tail_write
  ) |-> $past(
      resp_ok
  ) && st_log_tail == (($past(
      st_log_tail
  ) + 1'b1) & $past(
      ring_mask
  )));
  a_tail_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      st_log_tail
  ) |-> (st_log_tail & ~$past(
      ring_mask
  )) == '0);
  a_okay_in_resp :
  assert property (@(posedge clk) disable iff (!rst_n) resp_ok |-> write_state_reg == W_RESP);
  a_tail_write_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_log_tail_write |-> !cfg_log_en);

  // drop counter only grows, saturating, unless cleared
  a_drops_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cfg_log_drops_clear
  ) |-> st_log_drops >= $past(
      st_log_drops
  ));
  a_drops_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_log_drops_clear |=> st_log_drops == '0);

  // status bits: set by their events, fall only when cleared
  a_status_w1c :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> ($past(
      st_irq_status
  ) & ~st_irq_status & ~$past(
      cfg_irq_clear
  )) == '0);
  a_overflow_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_log_overflow_set |=> st_irq_status[`IRM_IRQ_OVERFLOW]);
  a_fault_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      resp_ok |-> ##2 st_irq_status[`IRM_IRQ_FAULT]);
  a_no_wire_with_message :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(cfg_msg_en) |-> !irq);
  a_message_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(own_valid) |-> $past(cfg_msg_en));

  c_queue_full :
  cover property (@(posedge clk) count_reg == 4'd8);
  c_queue_lost :
  cover property (@(posedge clk) enter_lost);
  c_merge_behind_write :
  cover property (@(posedge clk) merge && write_open);
  c_all_held :
  cover property (@(posedge clk) df_hold_reg && xf_hold_reg && cf_hold_reg);
  c_message :
  cover property (@(posedge clk) own_valid && own_ready);

endmodule

bind sk_irm_log sk_irm_log_sva u_sk_irm_log_sva (.*);
