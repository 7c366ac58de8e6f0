`include "sk_irm_defs.vh"

module tb_irm_log_formal;

  localparam int CYCLES = 40000;
  localparam INDEX_W = `IRM_RING_INDEX_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                       pf_valid;
  logic [    `IRM_CODE_W-1:0] pf_code;
  logic [     `IRM_RID_W-1:0] pf_rid;
  logic [  `IRM_HANDLE_W-1:0] pf_handle;
  logic                       df_valid;
  logic [     `IRM_RID_W-1:0] df_rid;
  logic                       xf_valid;
  logic [     `IRM_RID_W-1:0] xf_rid;
  logic                       cf_valid;
  logic [    `IRM_CODE_W-1:0] cf_code;
  logic                       cfg_log_en;
  logic [`IRM_RING_SIZE_W-1:0] cfg_log_size;
  logic [        INDEX_W-1:0] cfg_log_head;
  logic                       cfg_log_tail_write;
  logic [        INDEX_W-1:0] cfg_log_tail_data;
  logic                       cfg_log_drops_clear;
  logic [        INDEX_W-1:0] st_log_tail;
  logic [`IRM_APB_DATA_W-1:0] st_log_drops;
  logic                       st_log_overflow_set;
  logic                       st_log_error_set;
  logic [     `IRM_IRQ_W-1:0] st_irq_status;
  logic                       log_aw_valid;
  logic                       log_aw_ready;
  logic [`IRM_AXI_ADDR_W-1:0] log_aw_addr;
  logic [     `IRM_REC_W-1:0] log_aw_data;
  logic                       log_b_valid;
  logic                       log_b_error;
  logic                       own_valid;
  logic                       own_ready;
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
      .pf_info            (64'h1234),
      .df_valid           (df_valid),
      .df_rid             (df_rid),
      .df_handle          (16'd1),
      .df_addr            (52'h40),
      .xf_valid           (xf_valid),
      .xf_rid             (xf_rid),
      .xf_handle          (16'd2),
      .cf_valid           (cf_valid),
      .cf_code            (cf_code),
      .cf_index           (15'd5),
      .ev_cwait           (1'b0),
      .ev_halted          (1'b0),
      .ev_contain         (1'b0),
      .cfg_log_en         (cfg_log_en),
      .cfg_log_base       (40'h123),
      .cfg_log_size       (cfg_log_size),
      .cfg_log_head       (cfg_log_head),
      .cfg_log_tail_write (cfg_log_tail_write),
      .cfg_log_tail_data  (cfg_log_tail_data),
      .cfg_log_drops_clear(cfg_log_drops_clear),
      .cfg_msg_en         (1'b1),
      .cfg_msg_dest       (32'd7),
      .cfg_msg_vector     (8'd33),
      .cfg_msg_kind       (2'd0),
      .cfg_irq_enable     (5'h1F),
      .cfg_irq_clear      (5'h1F),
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

  // fault rates of this phase, in sixteenths
  int pf_rate = 6;
  int other_rate = 2;

  // faults from few codes, requesters and handles, so that many merge
  always @(posedge clk) begin
    pf_valid  <= rst_n && $urandom_range(15) < pf_rate;
    pf_code   <= $urandom_range(3, 4);
    pf_rid    <= $urandom_range(1);
    pf_handle <= $urandom_range(1);
    df_valid  <= rst_n && $urandom_range(15) < other_rate;
    df_rid    <= $urandom_range(1);
    xf_valid  <= rst_n && $urandom_range(15) < other_rate;
    xf_rid    <= $urandom_range(1);
    cf_valid  <= rst_n && $urandom_range(31) < other_rate;
    cf_code   <= $urandom_range(10, 12);
    own_ready <= $urandom_range(1);
  end

  // memory: takes the address at random and answers after a few cycles
  int answer_in;
  logic open;
  always @(posedge clk) begin
    log_aw_ready <= $urandom_range(2) != 0;
    log_b_valid  <= 1'b0;
    if (!rst_n) begin
      open <= 1'b0;
    end else if (log_aw_valid && log_aw_ready) begin
      open      <= 1'b1;
      answer_in <= $urandom_range(6);
    end else if (open && !log_b_valid) begin
      if (answer_in == 0) begin
        log_b_valid <= 1'b1;
        log_b_error <= $urandom_range(7) == 0;
        open        <= 1'b0;
      end else begin
        answer_in <= answer_in - 1;
      end
    end
  end

  // software: reads records now and then, stops the log, loads the tail and
  // clears the drop count
  int stop_left;
  always @(posedge clk) begin
    cfg_log_tail_write  <= 1'b0;
    cfg_log_drops_clear <= $urandom_range(511) == 0;
    if (!rst_n) begin
      cfg_log_en   <= 1'b0;
      cfg_log_head <= '0;
      stop_left    <= 0;
    end else if (stop_left != 0) begin
      stop_left <= stop_left - 1;
      if (stop_left == 1) cfg_log_en <= 1'b1;
      else if ($urandom_range(3) == 0 && !cfg_log_en) begin
        cfg_log_tail_write <= 1'b1;
        cfg_log_tail_data  <= $urandom;
      end
    end else if ($urandom_range(1023) == 0) begin
      cfg_log_en <= 1'b0;
      stop_left  <= $urandom_range(4, 40);
    end else begin
      cfg_log_en <= 1'b1;
      // a head just ahead of the tail fills the ring after a few records
      if ($urandom_range(63) == 0) cfg_log_head <= st_log_tail + $urandom_range(1, 3);
      else if ($urandom_range(63) == 0) cfg_log_head <= st_log_tail - $urandom_range(3);
    end
  end

  initial begin
    cfg_log_size = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    // the largest ring under heavy faults, so that the queue fills
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    cfg_log_size = 3'd7;
    pf_rate      = 14;
    other_rate   = 8;
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("TEST PASSED irm_log_formal");
    $finish;
  end

endmodule
