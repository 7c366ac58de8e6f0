`include "sk_irm_defs.vh"

module sk_irm_drain_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   p1_valid,
    input logic [  `IRM_OP_W-1:0] p1_op,
    input logic                   p1_kill,
    input logic                   epoch,
    input logic [            1:0] msi_busy,
    input logic [            1:0] cache_busy,
    input logic [            1:0] post_busy,
    input logic                   dq_valid,
    input logic                   pb_valid,
    input logic                   cop_valid,
    input logic [  `IRM_OP_W-1:0] cop_op,
    input logic                   s2_valid_reg,
    input logic                   s2_epoch_reg,
    input logic                   s3_valid_reg,
    input logic                   s3_epoch_reg,
    input logic                   p4_valid_reg,
    input logic                   p4_epoch_reg,
    input logic                   dq_push,
    input logic                   dq_pop,
    input logic [  `IRM_DQ_W-1:0] dq_wr,
    input logic [  `IRM_DQ_W-1:0] dq_rd,
    input logic [    `IRM_DQ_W:0] dq_count,
    input logic [    `IRM_DQ_W:0] dq_epoch0_count,
    input logic [    `IRM_DQ_W:0] dq_epoch1_count,
    input logic [`IRM_DEST_W+`IRM_VECTOR_W+`IRM_KIND_W:0] dq_mem[`IRM_DQS],
    input logic [ `IRM_PBUFS-1:0] alloc_vec,
    input logic [ `IRM_PBUFS-1:0] match,
    input logic [ `IRM_PBUFS-1:0] take_vec,
    input logic [ `IRM_PBUFS-1:0] buf_valid,
    input logic [ `IRM_PBUFS-1:0] buf_epoch,
    input logic [`IRM_ENGINES-1:0] take_engine,
    input logic [`IRM_ENGINES-1:0] eng_merge,
    input logic [`IRM_ENGINES-1:0] eng_ending,
    input logic [`IRM_ENGINES-1:0] eng_live,
    input logic [`IRM_ENGINES-1:0] eng_epoch,
    input logic [            3:0] cmd_state,
    input logic                   old_epoch_reg,
    input logic                   drained_reg
);

  localparam QUEUE = `IRM_DQS;
  localparam ENTRIES = `IRM_PBUFS;
  localparam ENGINES = `IRM_ENGINES;
  localparam [3:0] S_INV = 4'd4;
  localparam [3:0] S_FLIP = 4'd6;
  localparam [3:0] S_DRAIN = 4'd7;

  // an interrupt takes its entry and the epoch in cycle 1
  wire entry_op = p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS || p1_op == `IRM_OP_REPLAY;
  wire taken = p1_valid && entry_op && !p1_kill;
  wire flip = p1_valid && p1_op == `IRM_OP_FLIP;
  wire [1:0] taken_ghost = {taken && epoch, taken && !epoch};

  // ghost epochs in cycles 2 to 4
  logic [2:4] stage_valid;
  logic [2:4] stage_epoch;
  always @(posedge clk) begin
    if (!rst_n) stage_valid <= '0;
    else stage_valid <= {taken, stage_valid[2:3]};
    stage_epoch <= {epoch, stage_epoch[2:3]};
  end

  wire [1:0] result_ghost = {stage_valid[4] && stage_epoch[4], stage_valid[4] && !stage_epoch[4]};
  wire [1:0] pb_ghost = result_ghost & {2{pb_valid}};
  wire [1:0] dq_ghost = result_ghost & {2{dq_valid}};

  // delivery queue, by location
  logic [1:0] queued[QUEUE];
  always @(posedge clk) begin
    for (int i = 0; i < QUEUE; i++) begin
      if (!rst_n || (dq_pop && dq_rd == i)) queued[i] <= 2'b00;
      if (rst_n && dq_push && dq_wr == i) queued[i] <= dq_ghost;
    end
  end

  // posting buffer and engines, where a merge adds the epoch of its interrupt
  logic [1:0] held[ENTRIES];
  logic [1:0] held_now[ENTRIES];
  logic [1:0] taken_posting;
  always @(*) begin
    taken_posting = 2'b00;
    for (int n = 0; n < ENTRIES; n++) begin
      held_now[n] = held[n] | (match[n] ? pb_ghost : 2'b00);
      if (take_vec[n]) taken_posting = taken_posting | held_now[n];
    end
  end

  always @(posedge clk) begin
    for (int n = 0; n < ENTRIES; n++) begin
      if (!rst_n || take_vec[n]) held[n] <= 2'b00;
      else if (alloc_vec[n]) held[n] <= pb_ghost;
      else held[n] <= held_now[n];
    end
  end

  logic [1:0] posting[ENGINES];
  always @(posedge clk) begin
    for (int g = 0; g < ENGINES; g++) begin
      if (!rst_n || eng_ending[g]) posting[g] <= 2'b00;
      else if (take_engine[g]) posting[g] <= taken_posting;
      else if (eng_merge[g]) posting[g] <= posting[g] | pb_ghost;
    end
  end

  // epochs still held anywhere
  logic [1:0] stage_left;
  logic [1:0] post_left;
  always @(*) begin
    stage_left = 2'b00;
    post_left  = 2'b00;
    for (int k = 2; k <= 4; k++) begin
      if (stage_valid[k]) stage_left[stage_epoch[k]] = 1'b1;
    end
    for (int i = 0; i < QUEUE; i++) post_left = post_left | queued[i];
    for (int n = 0; n < ENTRIES; n++) post_left = post_left | held[n];
    for (int g = 0; g < ENGINES; g++) post_left = post_left | posting[g];
  end
  wire [1:0] left = taken_ghost | stage_left | post_left;

  // the epoch that the last flip left behind
  logic old_epoch;
  logic flipped;
  wire report = cmd_state == S_DRAIN && drained_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      old_epoch <= 1'b0;
      flipped   <= 1'b0;
    end else if (flip) begin
      old_epoch <= epoch;
      flipped   <= 1'b1;
    end else if (report) begin
      flipped <= 1'b0;
    end
  end

  // delivery queue occupancy by epoch
  logic [QUEUE-1:0] dq_stored_epoch;
  logic [QUEUE-1:0] dq_held;
  logic [`IRM_DQ_W:0] dq_count0;
  logic [`IRM_DQ_W:0] dq_count1;
  always @(*) begin
    dq_count0 = '0;
    dq_count1 = '0;
    for (int i = 0; i < QUEUE; i++) begin
      dq_stored_epoch[i] = dq_mem[i][`IRM_DEST_W+`IRM_VECTOR_W+`IRM_KIND_W];
      dq_held[i] = (`IRM_DQ_W + 1)'(`IRM_DQ_W'(`IRM_DQ_W'(i) - dq_rd)) < dq_count;
      dq_count0 = dq_count0 + (`IRM_DQ_W + 1)'(dq_held[i] && !dq_stored_epoch[i]);
      dq_count1 = dq_count1 + (`IRM_DQ_W + 1)'(dq_held[i] && dq_stored_epoch[i]);
    end
  end

  // the drain is reported only after its flip, with nothing of the old epoch left
  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) report |-> flipped && !left[old_epoch]);

  // every interrupt is under the busy bit of its epoch in the unit that holds it
  a_msi_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (taken_ghost & ~msi_busy) == 2'b00);
  a_cache_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_left & ~cache_busy) == 2'b00);
  a_post_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (post_left & ~post_busy) == 2'b00);

  // the pipeline carries the ghost epoch
  a_stage2 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[2] |-> s2_valid_reg && s2_epoch_reg == stage_epoch[2]);
  a_stage3 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[3] |-> s3_valid_reg && s3_epoch_reg == stage_epoch[3]);
  a_stage4 :
  assert property (@(posedge clk) disable iff (!rst_n)
      stage_valid[4] |-> p4_valid_reg && p4_epoch_reg == stage_epoch[4]);

  // the delivery queue has room for every message and counts them by epoch
  a_dq_room :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid |-> dq_count != QUEUE);
  a_dq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_epoch0_count == dq_count0 && dq_epoch1_count == dq_count1);

  // the command unit's drain belongs to its own flip
  a_cop :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid |-> cop_op == (cmd_state == S_FLIP ? `IRM_OP_FLIP : `IRM_OP_INV));
  a_flip_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_state == S_FLIP |-> epoch == old_epoch_reg && !flip);
  a_flipped :
  assert property (@(posedge clk) disable iff (!rst_n) flipped |-> cmd_state == S_DRAIN);
  a_drain_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_state == S_DRAIN |-> (epoch == old_epoch_reg ? flip && !flipped :
      flipped && old_epoch == old_epoch_reg));

  for (genvar i = 0; i < QUEUE; i++) begin : g_queue
    a_queued :
    assert property (@(posedge clk) disable iff (!rst_n)
        queued[i] != 2'b00 |-> dq_held[i] && queued[i] == {dq_stored_epoch[i], !dq_stored_epoch[i]});
  end

  for (genvar n = 0; n < ENTRIES; n++) begin : g_entry
    a_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        held[n] != 2'b00 |-> buf_valid[n] && !held[n][!buf_epoch[n]]);
  end

  for (genvar g = 0; g < ENGINES; g++) begin : g_engine
    a_posting :
    assert property (@(posedge clk) disable iff (!rst_n)
        posting[g] != 2'b00 |-> eng_live[g] && !posting[g][!eng_epoch[g]]);
  end

  c_report_old_posted :
  cover property (@(posedge clk) disable iff (!rst_n)
      cmd_state == S_DRAIN && flipped && post_left[old_epoch]);
  c_report_new_posted :
  cover property (@(posedge clk) disable iff (!rst_n) report && post_left[!old_epoch]);

endmodule

bind sk_irm sk_irm_drain_sva u_sk_irm_drain_sva (
    .*,
    .s2_valid_reg   (u_cache.s2_valid_reg),
    .s2_epoch_reg   (u_cache.s2_epoch_reg),
    .s3_valid_reg   (u_cache.s3_valid_reg),
    .s3_epoch_reg   (u_cache.s3_epoch_reg),
    .p4_valid_reg   (u_cache.p4_valid_reg),
    .p4_epoch_reg   (u_cache.p4_epoch_reg),
    .dq_push        (u_post.u_delivery_queue.push),
    .dq_pop         (u_post.u_delivery_queue.pop),
    .dq_wr          (u_post.u_delivery_queue.wr_ptr_reg),
    .dq_rd          (u_post.u_delivery_queue.rd_ptr_reg),
    .dq_count       (u_post.u_delivery_queue.count_reg),
    .dq_epoch0_count(u_post.dq_epoch0_count_reg),
    .dq_epoch1_count(u_post.dq_epoch1_count_reg),
    .dq_mem         (u_post.u_delivery_queue.mem_reg),
    .alloc_vec      (u_post.u_buffer.alloc_vec),
    .match          (u_post.u_buffer.match),
    .take_vec       (u_post.u_buffer.take_vec),
    .buf_valid      (u_post.u_buffer.valid_reg),
    .buf_epoch      (u_post.u_buffer.epoch_reg),
    .take_engine    (u_post.take_engine),
    .eng_merge      (u_post.eng_merge),
    .eng_ending     (u_post.eng_ending),
    .eng_live       (u_post.eng_live),
    .eng_epoch      (u_post.eng_epoch),
    .cmd_state      (u_cmd.state_reg),
    .old_epoch_reg  (u_cmd.old_epoch_reg),
    .drained_reg    (u_cmd.drained_reg)
);
