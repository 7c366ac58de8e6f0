`include "sk_irm_defs.vh"

module tb_irm_msi_formal;

  localparam int CYCLES = 40000;
  localparam int SLOTS = `IRM_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                         s_msi_valid;
  logic                         s_msi_ready;
  logic [       `IRM_RID_W-1:0] s_msi_rid;
  logic [  `IRM_MSI_ADDR_W-1:0] s_msi_addr;
  logic [  `IRM_MSI_DATA_W-1:0] s_msi_data;
  logic                         p1_valid;
  logic [        `IRM_OP_W-1:0] p1_op;
  logic [      `IRM_SLOT_W-1:0] p1_slot;
  logic [     `IRM_FETCH_W-1:0] p1_fetch;
  logic [       `IRM_RID_W-1:0] p1_rid;
  logic [    `IRM_HANDLE_W-1:0] p1_handle;
  logic [  `IRM_MSI_ADDR_W-1:0] p1_addr;
  logic [  `IRM_MSI_DATA_W-1:0] p1_data;
  logic [      `IRM_CODE_W-1:0] p1_code;
  logic [                  4:0] p1_count;
  logic                         p1_kill;
  logic                         p1_epoch;
  logic                         req_valid;
  logic                         req_ready;
  logic [        `IRM_OP_W-1:0] req_op;
  logic [     `IRM_FETCH_W-1:0] req_fetch;
  logic [      `IRM_SLOT_W-1:0] req_slot;
  logic                         fetch_free;
  logic                         p4_valid;
  logic [       `IRM_RES_W-1:0] p4_result;
  logic [      `IRM_SLOT_W-1:0] p4_slot;
  logic                         p4_replay;
  logic [      `IRM_CODE_W-1:0] p4_code;
  logic [       `IRM_RID_W-1:0] p4_rid;
  logic [    `IRM_HANDLE_W-1:0] p4_handle;
  logic                         post_space;
  logic                         cop_valid;
  logic                         cop_ready;
  logic [        `IRM_OP_W-1:0] cop_op;
  logic                         rel_valid;
  logic                         rel_ready;
  logic [       `IRM_RID_W-1:0] rel_rid;
  logic                         epoch;
  logic [                  1:0] msi_busy;
  logic                         xf_valid;
  logic [       `IRM_RID_W-1:0] xf_rid;
  logic [    `IRM_HANDLE_W-1:0] xf_handle;
  logic                         ev_contain;
  logic                         st_contain_full_set;
  logic [                 31:0] st_contain_status;
  logic [                 31:0] st_contain_drops;

  sk_irm_msi dut (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .s_msi_valid            (s_msi_valid),
      .s_msi_ready            (s_msi_ready),
      .s_msi_rid              (s_msi_rid),
      .s_msi_addr             (s_msi_addr),
      .s_msi_data             (s_msi_data),
      .p1_valid               (p1_valid),
      .p1_op                  (p1_op),
      .p1_slot                (p1_slot),
      .p1_fetch               (p1_fetch),
      .p1_rid                 (p1_rid),
      .p1_handle              (p1_handle),
      .p1_addr                (p1_addr),
      .p1_data                (p1_data),
      .p1_code                (p1_code),
      .p1_count               (p1_count),
      .p1_kill                (p1_kill),
      .p1_epoch               (p1_epoch),
      .req_valid              (req_valid),
      .req_ready              (req_ready),
      .req_op                 (req_op),
      .req_fetch              (req_fetch),
      .req_slot               (req_slot),
      .fetch_free             (fetch_free),
      .p4_valid               (p4_valid),
      .p4_result              (p4_result),
      .p4_slot                (p4_slot),
      .p4_replay              (p4_replay),
      .p4_code                (p4_code),
      .p4_rid                 (p4_rid),
      .p4_handle              (p4_handle),
      .post_space             (post_space),
      .cop_valid              (cop_valid),
      .cop_ready              (cop_ready),
      .cop_op                 (cop_op),
      .cop_handle             ('0),
      .cop_count              (5'd16),
      .rel_valid              (rel_valid),
      .rel_ready              (rel_ready),
      .rel_rid                (rel_rid),
      .epoch                  (epoch),
      .msi_busy               (msi_busy),
      .xf_valid               (xf_valid),
      .xf_rid                 (xf_rid),
      .xf_handle              (xf_handle),
      .ev_contain             (ev_contain),
      .cfg_table_size         (4'd15),
      .cfg_compat_pass        (1'b1),
      .cfg_threshold          (8'd3),
      .cfg_window             (24'd400),
      .cfg_contain_write      (1'b0),
      .cfg_contain_drops_clear(1'b0),
      .st_contain_full_set    (st_contain_full_set),
      .st_contain_status      (st_contain_status),
      .st_contain_drops       (st_contain_drops)
  );

  // cycles 2 and 3 of the cache
  logic [2:3] stage_valid;
  logic [`IRM_OP_W-1:0] stage_op[2:3];
  logic [`IRM_SLOT_W-1:0] stage_slot[2:3];
  logic [`IRM_RID_W-1:0] stage_rid[2:3];

  wire p1_interrupt = p1_valid && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS ||
      p1_op == `IRM_OP_FAULT || p1_op == `IRM_OP_REPLAY);

  // slots that wait on a fetch, and how busy the traffic is in this phase
  logic [SLOTS-1:0] waiting;
  int miss_weight = 4;
  int replay_weight = 2;

  function automatic logic [`IRM_RES_W-1:0] result_of(input logic [`IRM_OP_W-1:0] op);
    int pick = $urandom_range(15);
    if (op == `IRM_OP_PASS) return `IRM_RES_REMAP;
    if (op == `IRM_OP_FAULT) return `IRM_RES_FAULT;
    if (pick < miss_weight) return `IRM_RES_MISS;
    if (op == `IRM_OP_LOOKUP && pick < miss_weight + 2) return `IRM_RES_PARK;
    return pick[0] ? `IRM_RES_REMAP : pick[1] ? `IRM_RES_POST : `IRM_RES_FAULT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      p4_valid    <= 1'b0;
      waiting     <= '0;
    end else begin
      stage_valid <= {p1_interrupt && !p1_kill, stage_valid[2]};
      p4_valid    <= stage_valid[3];
      if (p4_valid && p4_result == `IRM_RES_MISS) waiting[p4_slot] <= 1'b1;
      if (req_valid && req_ready && req_op == `IRM_OP_REPLAY) waiting[req_slot] <= 1'b0;
    end
    stage_op[2]   <= p1_op;
    stage_slot[2] <= p1_slot;
    stage_rid[2]  <= p1_rid;
    stage_op[3]   <= stage_op[2];
    stage_slot[3] <= stage_slot[2];
    stage_rid[3]  <= stage_rid[2];
    p4_result <= result_of(stage_op[3]);
    p4_slot   <= stage_slot[3];
    p4_replay <= stage_op[3] == `IRM_OP_REPLAY;
    p4_rid    <= stage_rid[3];
    p4_handle <= $urandom;
    p4_code   <= $urandom_range(1) ? `IRM_CODE_NOT_PRESENT : `IRM_CODE_SOURCE;
  end

  // fetch engine: a fill now and then, and a replay of a waiting slot
  int start;
  int slot;
  always @(posedge clk) begin
    fetch_free <= $urandom_range(2) != 0;
    post_space <= $urandom_range(15) != 0;
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else if (!req_valid || req_ready) begin
      req_valid <= 1'b0;
      if ($urandom_range(15) == 0) begin
        req_valid <= 1'b1;
        req_op    <= `IRM_OP_FILL;
        req_fetch <= $urandom;
      end else if ($urandom_range(15) < replay_weight) begin
        start = $urandom_range(SLOTS - 1);
        for (int k = 0; k < SLOTS; k++) begin
          slot = (start + k) % SLOTS;
          // a slot granted in this cycle is no longer waiting
          if (waiting[slot] && !(req_valid && req_ready && req_slot == slot)) begin
            req_valid <= 1'b1;
            req_op    <= `IRM_OP_REPLAY;
            req_slot  <= slot;
            req_fetch <= $urandom;
            break;
          end
        end
      end
    end
  end

  // command unit and the port
  always @(posedge clk) begin
    if (!rst_n) begin
      cop_valid   <= 1'b0;
      rel_valid   <= 1'b0;
      s_msi_valid <= 1'b0;
    end else begin
      if (!cop_valid || cop_ready) begin
        cop_valid <= $urandom_range(31) == 0;
        cop_op    <= $urandom_range(1) ? `IRM_OP_FLIP : `IRM_OP_INV;
      end
      rel_valid <= $urandom_range(63) == 0;
      rel_rid   <= $urandom_range(3);
      if (!s_msi_valid || s_msi_ready) begin
        s_msi_valid <= $urandom_range(3) != 0;
        s_msi_rid   <= $urandom_range(3);
        s_msi_addr  <= {12'h0FE, 4'd0, $urandom_range(255), 4'b0100};
        s_msi_data  <= $urandom_range(15) == 0 ? 32'h0000_0041 : 32'd0;
        if ($urandom_range(15) == 0) s_msi_addr[2] <= 1'b0;
        if ($urandom_range(31) == 0) s_msi_addr[1:0] <= 2'b01;
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    // slow fetches fill every slot
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    miss_weight   = 10;
    replay_weight = 1;
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("TEST PASSED irm_msi_formal");
    $finish;
  end

endmodule
