`include "sk_irm_defs.vh"

module sk_irm_cmd_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         cfg_cmd_en,
    input logic                         cfg_cmd_head_write,
    input logic [`IRM_RING_INDEX_W-1:0] st_cmd_head,
    input logic                         st_cmd_busy,
    input logic                         st_cmd_halted,
    input logic                         cmd_ar_valid,
    input logic                         cmd_ar_ready,
    input logic [  `IRM_AXI_ADDR_W-1:0] cmd_ar_addr,
    input logic                         cmd_r_valid,
    input logic                         cmd_aw_valid,
    input logic                         cmd_aw_ready,
    input logic [  `IRM_AXI_ADDR_W-1:0] cmd_aw_addr,
    input logic [                 31:0] cmd_aw_data,
    input logic                         cmd_b_valid,
    input logic                         cop_valid,
    input logic                         cop_ready,
    input logic [        `IRM_OP_W-1:0] cop_op,
    input logic [    `IRM_HANDLE_W-1:0] cop_handle,
    input logic [                  4:0] cop_count,
    input logic                         rel_valid,
    input logic                         rel_ready,
    input logic [       `IRM_RID_W-1:0] rel_rid,
    input logic                         epoch,
    input logic [                  1:0] msi_busy,
    input logic [                  1:0] cache_busy,
    input logic [                  1:0] post_busy,
    input logic                         cf_valid,
    input logic [      `IRM_CODE_W-1:0] cf_code,
    input logic                         ev_cwait,
    input logic                         ev_halted,
    input logic [                  3:0] state_reg,
    input logic [       `IRM_OPC_W-1:0] opcode,
    input logic                         old_epoch_reg,
    input logic                         drained_reg,
    input logic [`IRM_RING_INDEX_W-1:0] ring_mask
);

  localparam [3:0] S_IDLE = 4'd0;
  localparam [3:0] S_READ = 4'd1;
  localparam [3:0] S_DATA = 4'd2;
  localparam [3:0] S_FLIP = 4'd6;
  localparam [3:0] S_DRAIN = 4'd7;

  wire drain = (epoch != old_epoch_reg) && !msi_busy[old_epoch_reg] &&
      !cache_busy[old_epoch_reg] && !post_busy[old_epoch_reg];

  // handshakes hold until taken
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_ar_valid && !cmd_ar_ready |=> cmd_ar_valid && $stable(
      cmd_ar_addr
  ));
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_aw_valid && !cmd_aw_ready |=> cmd_aw_valid && $stable(
      {cmd_aw_addr, cmd_aw_data}
  ));
  a_cop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid && !cop_ready |=> cop_valid && $stable(
      {cop_op, cop_handle, cop_count}
  ));
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_rid
  ));

  // request shapes
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ar_valid |-> cmd_ar_addr[3:0] == 4'd0);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_aw_valid |-> cmd_aw_addr[1:0] == 2'd0);
  a_cop_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid |-> cop_op == `IRM_OP_INV || cop_op == `IRM_OP_FLIP);
  a_cop_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid && cop_op == `IRM_OP_INV |-> cop_count <= `IRM_INV_COUNT_MAX);

  // one command at a time: a read starts only from idle, and a command holds
  // one request at a time until it ends
  logic cmd_open;
  always_ff @(posedge clk) begin
    if (!rst_n) cmd_open <= 1'b0;
    else if (cmd_ar_valid && cmd_ar_ready) cmd_open <= 1'b1;
    else if (state_reg == S_IDLE) cmd_open <= 1'b0;
  end
  a_one_read :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ar_valid |-> !cmd_open);
  a_read_from_idle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cmd_ar_valid
  ) |-> $past(
      state_reg == S_IDLE && cfg_cmd_en && !st_cmd_halted
  ));
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      {3'd0, cmd_ar_valid} + {3'd0, cmd_aw_valid} + {3'd0, cop_valid} + {3'd0, rel_valid} <= 4'd1);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_ar_valid || cmd_aw_valid || cop_valid || rel_valid |-> st_cmd_busy);
  a_read_state :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_ar_valid == (state_reg == S_READ));

  // the flip belongs to a completion wait, and the store waits for the drain
  a_flip_in_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid && cop_op == `IRM_OP_FLIP |-> state_reg == S_FLIP &&
      opcode == `IRM_OPC_COMPLETION_WAIT);
  a_inv_opcode :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid && cop_op == `IRM_OP_INV |-> opcode == `IRM_OPC_INV_ENTRIES ||
      opcode == `IRM_OPC_INV_ALL);
  a_drained :
  assert property (@(posedge clk) disable iff (!rst_n) drained_reg |-> $past(drain));
  a_drained_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n) drained_reg |-> $past(state_reg == S_DRAIN));
  a_store_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cmd_aw_valid) |-> $past(drained_reg));

  logic drain_seen;
  always_ff @(posedge clk) begin
    if (!rst_n) drain_seen <= 1'b0;
    else if (drained_reg) drain_seen <= 1'b1;
    else if (state_reg == S_IDLE) drain_seen <= 1'b0;
  end
  a_cwait_after_drain :
  assert property (@(posedge clk) disable iff (!rst_n) ev_cwait |-> $past(
      drain_seen || drained_reg
  ));

  // halt
  a_halt_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      cf_valid |-> ev_halted && (cf_code == `IRM_CODE_ILLEGAL_CMD ||
      cf_code == `IRM_CODE_CMD_READ || cf_code == `IRM_CODE_CMD_WRITE));
  a_halted_with_fault :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(st_cmd_halted) |-> cf_valid);
  a_halted_clears :
  assert property (@(posedge clk) disable iff (!rst_n) !cfg_cmd_en |=> !st_cmd_halted);
  a_halted_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_cmd_halted && cfg_cmd_en |=> st_cmd_halted);
  a_no_halt_and_cwait :
  assert property (@(posedge clk) disable iff (!rst_n) !(cf_valid && ev_cwait));

  // head: loaded only while stopped and idle, else one step per command
  a_head_write_stopped :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_cmd_head_write |-> !cfg_cmd_en && !st_cmd_busy);
  a_head_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      st_cmd_head
  ) && !$past(
      cfg_cmd_head_write
  ) |-> st_cmd_head == (($past(
      st_cmd_head
  ) + 1'b1) & $past(
      ring_mask
  )));
  a_head_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      st_cmd_head
  ) |-> (st_cmd_head & ~$past(
      ring_mask
  )) == '0);
  a_head_holds_on_halt :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && cf_valid |-> $stable(
      st_cmd_head
  ));

  // responses come only to the request in flight
  a_read_response :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_r_valid |-> state_reg == S_DATA);

  c_halt_read :
  cover property (@(posedge clk) cf_valid && cf_code == `IRM_CODE_CMD_READ);
  c_halt_illegal :
  cover property (@(posedge clk) cf_valid && cf_code == `IRM_CODE_ILLEGAL_CMD);
  c_halt_store :
  cover property (@(posedge clk) cf_valid && cf_code == `IRM_CODE_CMD_WRITE);
  c_cwait :
  cover property (@(posedge clk) ev_cwait);
  c_long_drain :
  cover property (@(posedge clk) state_reg == S_DRAIN && epoch != old_epoch_reg && !drain);
  c_release :
  cover property (@(posedge clk) rel_valid && rel_ready);

endmodule

bind sk_irm_cmd sk_irm_cmd_sva u_sk_irm_cmd_sva (.*);
