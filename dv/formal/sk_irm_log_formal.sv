`include "sk_irm_defs.vh"

module sk_irm_log_formal (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       pf_valid,
    input logic [                    `IRM_CODE_W-1:0] pf_code,
    input logic [                     `IRM_RID_W-1:0] pf_rid,
    input logic [                  `IRM_HANDLE_W-1:0] pf_handle,
    input logic [`IRM_REC_INFO_HI-`IRM_REC_INFO_LO:0] pf_info,
    input logic                                       df_valid,
    input logic [                     `IRM_RID_W-1:0] df_rid,
    input logic [                  `IRM_HANDLE_W-1:0] df_handle,
    input logic [                      `IRM_PA_W-1:0] df_addr,
    input logic                                       xf_valid,
    input logic [                     `IRM_RID_W-1:0] xf_rid,
    input logic [                  `IRM_HANDLE_W-1:0] xf_handle,
    input logic                                       cf_valid,
    input logic [                    `IRM_CODE_W-1:0] cf_code,
    input logic [              `IRM_RING_INDEX_W-1:0] cf_index,
    input logic                                       ev_cwait,
    input logic                                       ev_halted,
    input logic                                       ev_contain,
    input logic                                       cfg_log_en,
    input logic [                 `IRM_PA_W-13:0] cfg_log_base,
    input logic [               `IRM_RING_SIZE_W-1:0] cfg_log_size,
    input logic [              `IRM_RING_INDEX_W-1:0] cfg_log_head,
    input logic                                       cfg_log_tail_write,
    input logic [              `IRM_RING_INDEX_W-1:0] cfg_log_tail_data,
    input logic                                       cfg_log_drops_clear,
    input logic                                       cfg_msg_en,
    input logic [                    `IRM_DEST_W-1:0] cfg_msg_dest,
    input logic [                  `IRM_VECTOR_W-1:0] cfg_msg_vector,
    input logic [                    `IRM_KIND_W-1:0] cfg_msg_kind,
    input logic [                     `IRM_IRQ_W-1:0] cfg_irq_enable,
    input logic [                     `IRM_IRQ_W-1:0] cfg_irq_clear,
    input logic                                       log_aw_ready,
    input logic                                       log_b_valid,
    input logic                                       log_b_error,
    input logic                                       own_ready
);

  localparam INDEX_W = `IRM_RING_INDEX_W;
  localparam REPEAT_W = `IRM_REC_REPEAT_HI - `IRM_REC_REPEAT_LO + 1;
  localparam DEPTH = `IRM_FQS;
  localparam SUM_W = 16;
  localparam [1:0] W_IDLE = 2'd0;
  localparam [1:0] W_ADDR = 2'd1;
  localparam [1:0] W_RESP = 2'd2;

  logic [        INDEX_W-1:0] st_log_tail;
  logic [`IRM_APB_DATA_W-1:0] st_log_drops;
  logic                       st_log_overflow_set;
  logic                       st_log_error_set;
  logic [     `IRM_IRQ_W-1:0] st_irq_status;
  logic                       log_aw_valid;
  logic [`IRM_AXI_ADDR_W-1:0] log_aw_addr;
  logic [     `IRM_REC_W-1:0] log_aw_data;
  logic                       own_valid;
  logic [    `IRM_DEST_W-1:0] own_dest;
  logic [  `IRM_VECTOR_W-1:0] own_vector;
  logic [    `IRM_KIND_W-1:0] own_kind;
  logic                       irq;

  sk_irm_log dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .pf_valid           (pf_valid),
      .pf_code            (pf_code),
      .pf_rid             (pf_rid),
      .pf_handle          (pf_handle),
      .pf_info            (pf_info),
      .df_valid           (df_valid),
      .df_rid             (df_rid),
      .df_handle          (df_handle),
      .df_addr            (df_addr),
      .xf_valid           (xf_valid),
      .xf_rid             (xf_rid),
      .xf_handle          (xf_handle),
      .cf_valid           (cf_valid),
      .cf_code            (cf_code),
      .cf_index           (cf_index),
      .ev_cwait           (ev_cwait),
      .ev_halted          (ev_halted),
      .ev_contain         (ev_contain),
      .cfg_log_en         (cfg_log_en),
      .cfg_log_base       (cfg_log_base),
      .cfg_log_size       (cfg_log_size),
      .cfg_log_head       (cfg_log_head),
      .cfg_log_tail_write (cfg_log_tail_write),
      .cfg_log_tail_data  (cfg_log_tail_data),
      .cfg_log_drops_clear(cfg_log_drops_clear),
      .cfg_msg_en         (cfg_msg_en),
      .cfg_msg_dest       (cfg_msg_dest),
      .cfg_msg_vector     (cfg_msg_vector),
      .cfg_msg_kind       (cfg_msg_kind),
      .cfg_irq_enable     (cfg_irq_enable),
      .cfg_irq_clear      (cfg_irq_clear),
      .st_log_tail        (st_log_tail),
      .st_log_drops       (st_log_drops),
      .st_log_overflow_set(st_log_overflow_set),
      .st_log_error_set   (st_log_error_set),
      .st_irq_status      (st_irq_status),
      .log_aw_valid       (log_aw_valid),
      .log_aw_ready       (log_aw_ready),
      .log_aw_addr        (log_aw_addr),
      .log_aw_data        (log_aw_data),
      .log_b_valid        (log_b_valid),
      .log_b_error        (log_b_error),
      .own_valid          (own_valid),
      .own_ready          (own_ready),
      .own_dest           (own_dest),
      .own_vector         (own_vector),
      .own_kind           (own_kind),
      .irq                (irq)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // the registers load LOG_TAIL only while LOG_EN is 0
  always @(*) if (initialized) assume (!cfg_log_tail_write || !cfg_log_en);

  // memory: one write at a time, answered only once taken
  wire aw_taken = log_aw_valid && log_aw_ready;
  logic                write_open;
  logic [REPEAT_W-1:0] write_repeat;
  always @(posedge clk) begin
    if (!rst_n) begin
      write_open <= 1'b0;
    end else if (aw_taken) begin
      write_open <= 1'b1;
    end else if (log_b_valid) begin
      write_open <= 1'b0;
    end
    if (aw_taken) write_repeat <= log_aw_data[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO];
  end
  always @(*) if (initialized && !write_open) assume (!log_b_valid);

  wire written_ok = log_b_valid && !log_b_error;
  wire in_flight = log_aw_valid || write_open;

  // fault accounting. Each passed_* counter holds the faults that went past
  // a stage of the log (arrival, entry to the queue, the queue, the writer's
  // take, the write), written or dropped. Between two of them lies what the
  // stage holds.
  wire [SUM_W-1:0] oldest = SUM_W'(dut.repeat_reg[dut.rd_ptr_reg]) + 1'b1;
  wire [SUM_W-1:0] record = SUM_W'(write_repeat) + 1'b1;
  wire [SUM_W-1:0] arrivals = SUM_W'(pf_valid) + SUM_W'(df_valid) + SUM_W'(xf_valid) +
      SUM_W'(cf_valid);
  wire [SUM_W-1:0] source_drops = SUM_W'(dut.df_drop) + SUM_W'(dut.xf_drop) +
      SUM_W'(dut.cf_drop);
  wire [SUM_W-1:0] early_drops = source_drops + SUM_W'(dut.enter_drop);
  wire [SUM_W-1:0] held = SUM_W'(dut.df_hold_reg) + SUM_W'(dut.xf_hold_reg) +
      SUM_W'(dut.cf_hold_reg);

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
      arrived        <= arrived + arrivals;
      passed_arrival <= passed_arrival + SUM_W'(dut.enter) + source_drops;
      passed_entry   <= passed_entry + SUM_W'(dut.push) + SUM_W'(dut.merge) + early_drops;
      passed_queue   <= passed_queue + (dut.take ? oldest : '0) + early_drops;
      passed_take    <= passed_take + (dut.issue ? oldest : '0) +
          (dut.take_off || dut.take_full ? oldest : '0) + early_drops;
      passed_write   <= passed_write + (written_ok ? record : '0) + SUM_W'(dut.drops);
      written        <= written + (written_ok ? record : '0);
      dropped        <= dropped + SUM_W'(dut.drops_reg);
    end
  end

  // faults in the queue, counted as a whole and entry by entry. The entries
  // are added up in running sums, each the one before plus one entry, so that
  // the solver never has to regroup a long sum.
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
      entry_step[i] = SUM_W'(dut.push && dut.wr_ptr_reg == i) +
          SUM_W'(dut.merge && dut.newest_ptr == i) -
          (dut.take && dut.rd_ptr_reg == i ? SUM_W'(dut.repeat_reg[i]) + 1'b1 : '0);
      content[i] = live[i] ? SUM_W'(dut.repeat_reg[i]) + 1'b1 : '0;
      live_expect[i] = 4'(3'(i - dut.rd_ptr_reg)) < dut.count_reg;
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
        if (dut.push && dut.wr_ptr_reg == i) live[i] <= 1'b1;
        else if (dut.take && dut.rd_ptr_reg == i) live[i] <= 1'b0;
      end
      in_queue <= in_queue + SUM_W'(dut.push) + SUM_W'(dut.merge) - (dut.take ? oldest : '0);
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

  wire [SUM_W-1:0] writing = log_aw_valid ?
      SUM_W'(log_aw_data[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO]) + 1'b1 :
      write_open ? SUM_W'(write_repeat) + 1'b1 : '0;

  // a tail load while a record is out keeps the response from moving the tail
  logic reloaded;
  always @(posedge clk) begin
    if (!rst_n || !in_flight) reloaded <= 1'b0;
    else if (cfg_log_tail_write) reloaded <= 1'b1;
  end

  wire [INDEX_W-1:0] ring_mask = {INDEX_W{1'b1}} >> (3'd7 - cfg_log_size);

  // the cycle before
  logic                       past_valid;
  logic [        INDEX_W-1:0] tail_last;
  logic [        INDEX_W-1:0] mask_last;
  logic                       tail_write_last;
  logic [        INDEX_W-1:0] tail_data_last;
  logic                       ok_last;
  logic                       reloaded_last;
  logic                       aw_wait_last;
  logic [`IRM_AXI_ADDR_W-1:0] aw_addr_last;
  logic [     `IRM_REC_W-1:0] aw_data_last;
  logic [`IRM_APB_DATA_W-1:0] drops_last;
  logic [               9:0] drops_add_last;
  logic                       clear_last;
  always @(posedge clk) begin
    past_valid      <= initialized && rst_n;
    tail_last       <= st_log_tail;
    mask_last       <= ring_mask;
    tail_write_last <= cfg_log_tail_write;
    tail_data_last  <= cfg_log_tail_data;
    ok_last         <= written_ok;
    reloaded_last   <= reloaded;
    aw_wait_last    <= log_aw_valid && !log_aw_ready;
    aw_addr_last    <= log_aw_addr;
    aw_data_last    <= log_aw_data;
    drops_last      <= st_log_drops;
    drops_add_last  <= dut.drops_reg;
    clear_last      <= cfg_log_drops_clear;
  end

  wire [INDEX_W-1:0] tail_step = (tail_last + 1'b1) & mask_last;
  wire [`IRM_APB_DATA_W:0] drops_sum = {1'b0, drops_last} + 33'(drops_add_last);
  wire [`IRM_APB_DATA_W-1:0] drops_expect = drops_sum[`IRM_APB_DATA_W] ? '1 :
      drops_sum[`IRM_APB_DATA_W-1:0];

  // accounting of each stage
  wire arrival_balanced = arrived == passed_arrival + held;
  wire entry_balanced = passed_arrival == passed_entry;
  wire queue_balanced = passed_entry == passed_queue + in_queue;
  wire take_balanced = passed_queue == passed_take;
  wire write_balanced = passed_take == passed_write + writing;
  wire drops_balanced = passed_write == written + dropped + SUM_W'(dut.drops_reg);
  wire entries_balanced = in_queue == running[DEPTH-1];
  logic [DEPTH-1:0] entry_balanced_each;
  logic [DEPTH-1:0] running_balanced;
  always @(*) begin
    for (int i = 0; i < DEPTH; i++) begin
      entry_balanced_each[i] = entry_faults[i] == content[i];
      running_balanced[i] = running[i] == running_from[i] + entry_faults[i];
    end
  end

`ifdef SK_FORMAL_TOTAL
  // the stages, proved by the other tasks, add up to the whole
  always @(*) begin
    if (initialized && rst_n) begin
      assume (arrival_balanced && entry_balanced && queue_balanced && take_balanced &&
              write_balanced && drops_balanced && entries_balanced);
      for (int i = 0; i < DEPTH; i++) begin
        assume (entry_faults[i] == content[i]);
        assume (running[i] == running_from[i] + entry_faults[i]);
      end
      a_queue : assert (in_queue == queued);
      a_conserved : assert (arrived == written + dropped + SUM_W'(dut.drops_reg) + writing +
                            queued + held);
    end
  end
`endif

`ifndef SK_FORMAL_TOTAL
  // writer state, used by every proof
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      a_one_write : assert (!log_aw_valid || !write_open);
      a_write_state : assert (dut.write_state_reg != 2'd3 &&
                              write_open == (dut.write_state_reg == W_RESP));
      a_write_repeat : assert (!write_open ||
                               write_repeat == log_aw_data[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO]);
    end
  end
`endif

`ifdef SK_FORMAL_STAGES
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // nothing lost or duplicated, stage by stage
      a_arrival : assert (arrival_balanced);
      a_entry : assert (entry_balanced);
      a_queue_stage : assert (queue_balanced);
      a_take : assert (take_balanced);
      a_write : assert (write_balanced);
      a_drops : assert (drops_balanced);
    end
  end
`endif

`ifdef SK_FORMAL_ENTRIES
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // an entry holds REPEAT + 1 faults, and the entries hold the queue
      a_entry_faults : assert (entry_balanced_each == '1);
      a_count_bound : assert (dut.count_reg <= DEPTH);
      a_live : assert (live == live_expect);
      a_pointers : assert (dut.wr_ptr_reg == 3'(dut.rd_ptr_reg + dut.count_reg[2:0]));
      a_newest_copy : assert (dut.count_reg == '0 ||
                              (dut.newest_key_reg == dut.key_reg[dut.newest_ptr] &&
                               dut.newest_repeat_reg == dut.repeat_reg[dut.newest_ptr]));
    end
  end
`endif

`ifdef SK_FORMAL_RUNNING
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // the entries add up to the queue
      a_entries : assert (entries_balanced);
      a_running : assert (running_balanced == '1);
    end
  end
`endif

`ifdef SK_FORMAL_TAIL
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      a_reloaded : assert (dut.moved_reg == reloaded);
    end
    if (initialized && rst_n && past_valid) begin
      // the tail moves by one after an okay response, or by a load
      a_tail_only_ok : assert (st_log_tail == tail_last || tail_write_last ||
                               (ok_last && st_log_tail == tail_step));
      a_tail_ok_moves : assert (!ok_last || tail_write_last || reloaded_last ||
                                st_log_tail == tail_step);
      a_tail_load : assert (!tail_write_last || st_log_tail == (tail_data_last & mask_last));
      // the write channel holds its payload until ready
      a_aw_hold : assert (!aw_wait_last ||
                          (log_aw_valid && log_aw_addr == aw_addr_last &&
                           log_aw_data == aw_data_last));
      // LOG_DROPS adds the drops of each cycle, saturating
      a_drops_added : assert (clear_last || st_log_drops == drops_expect);
      a_drops_cleared : assert (!clear_last || st_log_drops == '0);
    end
  end
`endif

`ifdef SK_FORMAL_COVER
  // records merged, written and dropped, a full queue and a wrapping tail
  // are reached from reset
  always @(posedge clk) begin
    if (initialized && rst_n) begin
      c_merged_written : cover (written_ok && write_repeat != '0);
      c_queue_full : cover (dut.count_reg == DEPTH);
      c_error_drop : cover (log_b_valid && log_b_error);
      c_queue_drop : cover (dut.enter_lost);
    end
    if (initialized && rst_n && past_valid) begin
      c_tail_wraps : cover (ok_last && !tail_write_last && st_log_tail == '0 && tail_last != '0);
    end
  end
`endif

endmodule
