`include "sk_irm_defs.vh"

module sk_irm_log_account_sva (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pf_valid,
    input logic                         df_valid,
    input logic                         xf_valid,
    input logic                         cf_valid,
    input logic                         cfg_log_en,
    input logic [ `IRM_RING_SIZE_W-1:0] cfg_log_size,
    input logic                         cfg_log_tail_write,
    input logic [`IRM_RING_INDEX_W-1:0] cfg_log_tail_data,
    input logic                         cfg_log_drops_clear,
    input logic [`IRM_RING_INDEX_W-1:0] st_log_tail,
    input logic [  `IRM_APB_DATA_W-1:0] st_log_drops,
    input logic                         log_aw_valid,
    input logic                         log_aw_ready,
    input logic [  `IRM_AXI_ADDR_W-1:0] log_aw_addr,
    input logic [       `IRM_REC_W-1:0] log_aw_data,
    input logic                         log_b_valid,
    input logic                         log_b_error,
    input logic                         df_hold_reg,
    input logic                         xf_hold_reg,
    input logic                         cf_hold_reg,
    input logic                         df_drop,
    input logic                         xf_drop,
    input logic                         cf_drop,
    input logic                         enter,
    input logic                         enter_drop,
    input logic                         push,
    input logic                         merge,
    input logic                         take,
    input logic                         issue,
    input logic                         take_off,
    input logic                         take_full,
    input logic [                  9:0] drops,
    input logic [                  9:0] drops_reg,
    input logic [                  3:0] count_reg,
    input logic [                  2:0] wr_ptr_reg,
    input logic [                  2:0] rd_ptr_reg,
    input logic [                  2:0] newest_ptr,
    input logic [                 39:0] newest_key_reg,
    input logic [                  7:0] newest_repeat_reg,
    input logic [                 39:0] key_reg            [0:7],
    input logic [                  7:0] repeat_reg         [0:7],
    input logic [                  1:0] write_state_reg,
    input logic                         moved_reg
);

  localparam INDEX_W = `IRM_RING_INDEX_W;
  localparam DEPTH = 8;
  localparam SUM_W = 16;
  localparam [1:0] W_RESP = 2'd2;

  // memory: one write at a time, answered only once taken
  logic       write_open;
  logic [7:0] write_repeat;
  always @(posedge clk) begin
    if (!rst_n) write_open <= 1'b0;
    else if (log_aw_valid && log_aw_ready) write_open <= 1'b1;
    else if (log_b_valid) write_open <= 1'b0;
    if (log_aw_valid && log_aw_ready) write_repeat <= log_aw_data[15:8];
  end

  m_response_expected :
  assume property (@(posedge clk) disable iff (!rst_n) log_b_valid |-> write_open);
  m_tail_stopped :
  assume property (@(posedge clk) disable iff (!rst_n) cfg_log_tail_write |-> !cfg_log_en);

  wire written_ok = log_b_valid && !log_b_error;
  wire in_flight = log_aw_valid || write_open;

  // fault accounting: faults past each stage, written or dropped
  wire [SUM_W-1:0] oldest = SUM_W'(repeat_reg[rd_ptr_reg]) + 1'b1;
  wire [SUM_W-1:0] record = SUM_W'(write_repeat) + 1'b1;
  wire [SUM_W-1:0] source_drops = SUM_W'(df_drop) + SUM_W'(xf_drop) + SUM_W'(cf_drop);
  wire [SUM_W-1:0] early_drops = source_drops + SUM_W'(enter_drop);
  wire [SUM_W-1:0] held = SUM_W'(df_hold_reg) + SUM_W'(xf_hold_reg) + SUM_W'(cf_hold_reg);
  wire [SUM_W-1:0] writing = log_aw_valid ? SUM_W'(log_aw_data[15:8]) + 1'b1 :
      write_open ? record : '0;

  logic [SUM_W-1:0] arrived;
  logic [SUM_W-1:0] passed_arrival;
  logic [SUM_W-1:0] passed_entry;
  logic [SUM_W-1:0] passed_queue;
  logic [SUM_W-1:0] passed_take;
  logic [SUM_W-1:0] passed_write;
  logic [SUM_W-1:0] written;
  logic [SUM_W-1:0] dropped;
  always @(posedge clk) begin
    if (!rst_n) begin
      arrived        <= '0;
      passed_arrival <= '0;
      passed_entry   <= '0;
      passed_queue   <= '0;
      passed_take    <= '0;
      passed_write   <= '0;
      written        <= '0;
      dropped        <= '0;
    end else begin
      arrived        <= arrived + SUM_W'(pf_valid) + SUM_W'(df_valid) + SUM_W'(xf_valid) +
          SUM_W'(cf_valid);
      passed_arrival <= passed_arrival + SUM_W'(enter) + source_drops;
      passed_entry   <= passed_entry + SUM_W'(push) + SUM_W'(merge) + early_drops;
      passed_queue   <= passed_queue + (take ? oldest : '0) + early_drops;
      passed_take    <= passed_take + (issue ? oldest : '0) +
          (take_off || take_full ? oldest : '0) + early_drops;
      passed_write   <= passed_write + (written_ok ? record : '0) + SUM_W'(drops);
      written        <= written + (written_ok ? record : '0);
      dropped        <= dropped + SUM_W'(drops_reg);
    end
  end

  // faults in the queue, as a whole, entry by entry and in running sums
  logic [DEPTH-1:0] live;
  logic [SUM_W-1:0] in_queue;
  logic [SUM_W-1:0] entry_faults[DEPTH];
  logic [SUM_W-1:0] entry_step  [DEPTH];
  logic [SUM_W-1:0] content     [DEPTH];
  logic [SUM_W-1:0] running     [DEPTH];
  logic [SUM_W-1:0] running_step[DEPTH];
  logic [SUM_W-1:0] running_from[DEPTH];
  logic [SUM_W-1:0] queued;
  logic [DEPTH-1:0] live_expect;
  always @(*) begin
    queued = '0;
    for (int i = 0; i < DEPTH; i++) begin
      entry_step[i] = SUM_W'(push && wr_ptr_reg == i) + SUM_W'(merge && newest_ptr == i) -
          (take && rd_ptr_reg == i ? SUM_W'(repeat_reg[i]) + 1'b1 : '0);
      content[i] = live[i] ? SUM_W'(repeat_reg[i]) + 1'b1 : '0;
      live_expect[i] = 4'(3'(i - rd_ptr_reg)) < count_reg;
      running_from[i] = i == 0 ? '0 : running[i-1];
      running_step[i] = (i == 0 ? '0 : running_step[i-1]) + entry_step[i];
      queued = queued + content[i];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      live     <= '0;
      in_queue <= '0;
    end else begin
      for (int i = 0; i < DEPTH; i++) begin
        if (push && wr_ptr_reg == i) live[i] <= 1'b1;
        else if (take && rd_ptr_reg == i) live[i] <= 1'b0;
      end
      in_queue <= in_queue + SUM_W'(push) + SUM_W'(merge) - (take ? oldest : '0);
    end
    for (int i = 0; i < DEPTH; i++) begin
      if (!rst_n) begin
        entry_faults[i] <= '0;
        running[i]      <= '0;
      end else begin
        entry_faults[i] <= entry_faults[i] + entry_step[i];
        running[i]      <= running[i] + running_step[i];
      end
    end
  end

  // nothing lost or duplicated, stage by stage and in total
  a_arrival :
  assert property (@(posedge clk) disable iff (!rst_n) arrived == passed_arrival + held);
  a_entry :
  assert property (@(posedge clk) disable iff (!rst_n) passed_arrival == passed_entry);
  a_queue_stage :
  assert property (@(posedge clk) disable iff (!rst_n) passed_entry == passed_queue + in_queue);
  a_take :
  assert property (@(posedge clk) disable iff (!rst_n) passed_queue == passed_take);
  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) passed_take == passed_write + writing);
  a_drops :
  assert property (@(posedge clk) disable iff (!rst_n)
      passed_write == written + dropped + SUM_W'(drops_reg));
  a_entries :
  assert property (@(posedge clk) disable iff (!rst_n) in_queue == running[DEPTH-1]);
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    a_entry_faults :
    assert property (@(posedge clk) disable iff (!rst_n) entry_faults[i] == content[i]);
    a_running :
    assert property (@(posedge clk) disable iff (!rst_n)
        running[i] == running_from[i] + entry_faults[i]);
  end
  a_queue :
  assert property (@(posedge clk) disable iff (!rst_n) in_queue == queued);
  a_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      arrived == written + dropped + SUM_W'(drops_reg) + writing + queued + held);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) log_aw_valid |-> !write_open);
  a_write_repeat :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_open |-> write_repeat == log_aw_data[15:8]);

  // queue and writer state
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg <= DEPTH);
  a_live :
  assert property (@(posedge clk) disable iff (!rst_n) live == live_expect);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) wr_ptr_reg == 3'(rd_ptr_reg + count_reg[2:0]));
  a_newest_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_reg != '0 |-> newest_key_reg == key_reg[newest_ptr] &&
      newest_repeat_reg == repeat_reg[newest_ptr]);
  a_write_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_state_reg != 2'd3 && write_open == (write_state_reg == W_RESP));

  // a tail load while a record is out keeps the response from moving the tail
  logic reloaded;
  always @(posedge clk) begin
    if (!rst_n || !in_flight) reloaded <= 1'b0;
    else if (cfg_log_tail_write) reloaded <= 1'b1;
  end
  a_reloaded :
  assert property (@(posedge clk) disable iff (!rst_n) moved_reg == reloaded);

  // the tail moves by one after an okay response, modulo the ring, or by a load
  wire [INDEX_W-1:0] ring_mask = {INDEX_W{1'b1}} >> (3'd7 - cfg_log_size);
  wire [INDEX_W-1:0] tail_step = (st_log_tail + 1'b1) & ring_mask;
  a_tail_only_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      ##1 st_log_tail != $past(st_log_tail) && !$past(cfg_log_tail_write) |->
      $past(written_ok) && st_log_tail == $past(tail_step));
  a_tail_ok_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      written_ok && !cfg_log_tail_write && !reloaded |=> st_log_tail == $past(tail_step));
  a_tail_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_log_tail_write |=> st_log_tail == $past(cfg_log_tail_data & ring_mask));

  // the write channel holds its payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      log_aw_valid && !log_aw_ready |=> log_aw_valid && $stable(log_aw_addr) &&
      $stable(log_aw_data));

  // LOG_DROPS adds the drops of each cycle, saturating, unless cleared
  wire [`IRM_APB_DATA_W:0] drops_sum = {1'b0, st_log_drops} + 33'(drops_reg);
  wire [`IRM_APB_DATA_W-1:0] drops_expect = drops_sum[`IRM_APB_DATA_W] ? '1 :
      drops_sum[`IRM_APB_DATA_W-1:0];
  a_drops_added :
  assert property (@(posedge clk) disable iff (!rst_n)
      !cfg_log_drops_clear |=> st_log_drops == $past(drops_expect));
  a_drops_cleared :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_log_drops_clear |=> st_log_drops == '0);

  c_merged_written :
  cover property (@(posedge clk) disable iff (!rst_n) written_ok && write_repeat != '0);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg == DEPTH);
  c_error_drop :
  cover property (@(posedge clk) disable iff (!rst_n) log_b_valid && log_b_error);

endmodule

bind sk_irm_log sk_irm_log_account_sva u_account_sva (.*);
