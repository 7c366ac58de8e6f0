`include "sk_defs.vh"

module sk_tlb_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic [    `SK_OP_W-1:0] p1_op,
    input logic                    mnt_valid,
    input logic                    mnt_scan,
    input logic                    t3_hit,
    input logic [  `SK_SIZE_W-1:0] t3_size,
    input logic                    t5_hit,
    input logic [  `SK_SIZE_W-1:0] t5_size,
    input logic                    fl_valid,
    input logic                    fl_ready,
    input logic [`SK_WALKER_W-1:0] fl_walker,
    input logic [   `SK_VPN_W-1:0] fl_vpn,
    input logic [   `SK_PPN_W-1:0] fl_ppn,
    input logic                    fp_valid,
    input logic                    inv_valid,
    input logic                    inv_done,
    input logic                    hold_valid,
    input logic                    ram_write,
    input logic                    micro_write,
    input logic                    micro_clear
);

  localparam int MAX_FILLS = 5;

  // fills accepted and not yet answered on fp
  int   fills_out;
  logic done_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fills_out <= 0;
      done_seen <= 1'b0;
    end else begin
      fills_out <= fills_out + int'(fl_valid && fl_ready) - int'(fp_valid);
      done_seen <= inv_valid && (done_seen || inv_done);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // reset is released on a clock edge, where disable iff already sees it high, so the
  // antecedents also test the sampled reset
  logic rst_n_q;
  wire  live = rst_n && rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // reset
  a_ready_in_reset :
  assert property (!rst_n |-> !fl_ready);
  a_quiet_after_reset :
  assert property (rst_n && !rst_n_q |-> !mnt_valid && !fp_valid && !inv_done && !t3_hit && !t5_hit);

  // maintenance requests
  a_scan_in_window :
  assert property (disable iff (!rst_n) live && mnt_valid && mnt_scan |-> inv_valid);
  a_fill_out_of_window :
  assert property (disable iff (!rst_n) live && mnt_valid && !mnt_scan |-> !inv_valid && hold_valid);
  a_fill_request_held :
  assert property (disable iff (!rst_n)
    live && mnt_valid && !mnt_scan ##1 p1_op != `SK_OP_FILL && !inv_valid
    |-> mnt_valid && !mnt_scan);
  a_scan_request_held :
  assert property (disable iff (!rst_n)
    live && mnt_valid && mnt_scan ##1 p1_op != `SK_OP_SCAN |-> mnt_valid && mnt_scan);
  a_fill_granted_on_request :
  assert property (disable iff (!rst_n) live && p1_op == `SK_OP_FILL |-> $past(
      mnt_valid && !mnt_scan
  ));
  a_scan_granted_on_request :
  assert property (disable iff (!rst_n) live && p1_op == `SK_OP_SCAN |-> $past(
      mnt_valid && mnt_scan
  ));

  // fill channel
  // a fill not taken when the window opens comes from a stale walk and is
  // withdrawn, so the hold is checked only while inv_valid is low
  a_fill_held_stable :
  assert property (disable iff (!rst_n)
    live && fl_valid && !fl_ready && !inv_valid
    |=> fl_valid && $stable(fl_walker) && $stable(fl_vpn) && $stable(fl_ppn));
  a_fill_withdrawn_in_window :
  assert property (disable iff (!rst_n)
    live && fl_valid && !fl_ready ##1 !fl_valid |-> $past(inv_valid));
  a_one_fill_held :
  assert property (disable iff (!rst_n) live && hold_valid |-> !fl_ready);
  a_fills_bounded :
  assert property (disable iff (!rst_n) live |-> fills_out >= 0 && fills_out <= MAX_FILLS);
  a_fp_answers_a_fill :
  assert property (disable iff (!rst_n) live && fp_valid |-> fills_out > 0);

  // invalidation
  a_done_in_window :
  assert property (disable iff (!rst_n) live && inv_done |-> inv_valid);
  a_done_once :
  assert property (disable iff (!rst_n) live && inv_done |-> !done_seen);
  a_no_ram_write_in_window :
  assert property (disable iff (!rst_n) live && ram_write |-> !inv_valid);
  a_no_micro_write_in_window :
  assert property (disable iff (!rst_n) live && micro_write |-> !inv_valid);
  a_micro_write_apart_from_clear :
  assert property (disable iff (!rst_n) live |-> !(micro_write && micro_clear));

  // results
  a_iotlb_sizes :
  assert property (disable iff (!rst_n)
    live && t5_hit |-> t5_size == `SK_PAGE_4K || t5_size == `SK_PAGE_2M);
  a_micro_sizes :
  assert property (disable iff (!rst_n)
    live && t3_hit |-> t3_size >= `SK_PAGE_4K && t3_size <= `SK_PAGE_512G);

  c_scan_step :
  cover property (disable iff (!rst_n) p1_op == `SK_OP_SCAN);
  c_fill_dropped_while_held :
  cover property (disable iff (!rst_n) hold_valid && inv_valid ##1 fp_valid);
  c_fill_withdrawn :
  cover property (disable iff (!rst_n) fl_valid && !fl_ready && inv_valid ##1 !fl_valid);
  c_micro_hit :
  cover property (disable iff (!rst_n) t3_hit);
  c_iotlb_hit :
  cover property (disable iff (!rst_n) t5_hit);

endmodule

bind sk_tlb sk_tlb_sva u_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .p1_op      (p1_op),
    .mnt_valid  (mnt_valid),
    .mnt_scan   (mnt_scan),
    .t3_hit     (t3_hit),
    .t3_size    (t3_size),
    .t5_hit     (t5_hit),
    .t5_size    (t5_size),
    .fl_valid   (fl_valid),
    .fl_ready   (fl_ready),
    .fl_walker  (fl_walker),
    .fl_vpn     (fl_vpn),
    .fl_ppn     (fl_ppn),
    .fp_valid   (fp_valid),
    .inv_valid  (inv_valid),
    .inv_done   (inv_done),
    .hold_valid (hold_valid_reg),
    .ram_write  (write_enable),
    .micro_write(u_micro.write_valid),
    .micro_clear(micro_clear)
);
