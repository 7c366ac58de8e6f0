`include "sk_irm_defs.vh"

module tb_irm_post_formal;

  localparam int CYCLES = 40000;
  localparam int ENGINES = `IRM_ENGINES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  logic                        dq_valid;
  logic                        dq_epoch;
  logic                        pb_valid;
  logic [`IRM_WORD_ADDR_W-1:0] pb_word;
  logic [                 5:0] pb_bit;
  logic                        pb_urgent;
  logic                        pb_epoch;
  logic                        post_space;
  logic [                 1:0] post_busy;
  logic                        own_valid;
  logic                        own_ready;
  logic                        df_valid;
  logic [      `IRM_RID_W-1:0] df_rid;
  logic [   `IRM_HANDLE_W-1:0] df_handle;
  logic [       `IRM_PA_W-1:0] df_addr;
  logic                        eng_aw_valid;
  logic                        eng_aw_ready;
  logic [   `IRM_ENGINE_W-1:0] eng_aw_engine;
  logic [       `IRM_PA_W-1:0] eng_aw_addr;
  logic [     `IRM_ATOP_W-1:0] eng_aw_atop;
  logic [                63:0] eng_aw_operand;
  logic                        eng_r_valid;
  logic [   `IRM_ENGINE_W-1:0] eng_r_engine;
  logic [ `IRM_AXI_DATA_W-1:0] eng_r_data;
  logic                        eng_r_error;
  logic                        eng_b_valid;
  logic [   `IRM_ENGINE_W-1:0] eng_b_engine;
  logic                        eng_b_error;
  logic                        m_int_valid;
  logic                        m_int_ready;
  logic [     `IRM_DEST_W-1:0] m_int_dest;
  logic [   `IRM_VECTOR_W-1:0] m_int_vector;
  logic [     `IRM_KIND_W-1:0] m_int_kind;

  sk_irm_post dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_valid      (dq_valid),
      .dq_dest       (32'd3),
      .dq_vector     (8'd40),
      .dq_kind       (`IRM_KIND_FIXED),
      .dq_epoch      (dq_epoch),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_bit        (pb_bit),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (16'd1),
      .pb_handle     (16'd2),
      .post_space    (post_space),
      .post_busy     (post_busy),
      .own_valid     (own_valid),
      .own_ready     (own_ready),
      .own_dest      (32'd1),
      .own_vector    (8'd50),
      .own_kind      (`IRM_KIND_FIXED),
      .df_valid      (df_valid),
      .df_rid        (df_rid),
      .df_handle     (df_handle),
      .df_addr       (df_addr),
      .eng_aw_valid  (eng_aw_valid),
      .eng_aw_ready  (eng_aw_ready),
      .eng_aw_engine (eng_aw_engine),
      .eng_aw_addr   (eng_aw_addr),
      .eng_aw_atop   (eng_aw_atop),
      .eng_aw_operand(eng_aw_operand),
      .eng_r_valid   (eng_r_valid),
      .eng_r_engine  (eng_r_engine),
      .eng_r_data    (eng_r_data),
      .eng_r_error   (eng_r_error),
      .eng_b_valid   (eng_b_valid),
      .eng_b_engine  (eng_b_engine),
      .eng_b_error   (eng_b_error),
      .m_int_valid   (m_int_valid),
      .m_int_ready   (m_int_ready),
      .m_int_dest    (m_int_dest),
      .m_int_vector  (m_int_vector),
      .m_int_kind    (m_int_kind)
  );

  // postings to the four pending words of one descriptor, within the
  // promised room
  int epoch_now = 0;
  always @(posedge clk) begin
    if ($urandom_range(255) == 0) epoch_now <= !epoch_now;
    pb_valid  <= rst_n && post_space && $urandom_range(2) == 0;
    pb_word   <= $urandom_range(3);
    pb_bit    <= $urandom;
    pb_urgent <= $urandom_range(7) == 0;
    pb_epoch  <= epoch_now;
    dq_valid  <= rst_n && post_space && $urandom_range(7) == 0;
    dq_epoch  <= epoch_now;
    m_int_ready <= $urandom_range(3) != 0;
    if (!rst_n) own_valid <= 1'b0;
    else if (!own_valid || own_ready) own_valid <= $urandom_range(63) == 0;
  end

  // memory: each atomic is answered after a few cycles, the load with a
  // read beat and a write response in either order
  int b_wait[ENGINES];
  int r_wait[ENGINES];
  int start;
  int engine;
  always @(posedge clk) begin
    eng_aw_ready <= $urandom_range(3) != 0;
    eng_b_valid  <= 1'b0;
    eng_r_valid  <= 1'b0;
    if (!rst_n) begin
      eng_b_engine <= '0;
      eng_b_error  <= 1'b0;
      eng_r_engine <= '0;
      eng_r_error  <= 1'b0;
      eng_r_data   <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        b_wait[e] = -1;
        r_wait[e] = -1;
      end
    end else begin
      if (eng_aw_valid && eng_aw_ready) begin
        b_wait[eng_aw_engine] = $urandom_range(8);
        if (eng_aw_atop == `IRM_ATOP_LOAD_SET) r_wait[eng_aw_engine] = $urandom_range(8);
      end
      start = $urandom_range(ENGINES - 1);
      for (int k = 0; k < ENGINES; k++) begin
        engine = (start + k) % ENGINES;
        if (b_wait[engine] > 0) b_wait[engine] = b_wait[engine] - 1;
        if (r_wait[engine] > 0) r_wait[engine] = r_wait[engine] - 1;
      end
      for (int k = 0; k < ENGINES; k++) begin
        engine = (start + k) % ENGINES;
        if (b_wait[engine] == 0 && !eng_b_valid) begin
          eng_b_valid  <= 1'b1;
          eng_b_engine <= engine;
          eng_b_error  <= $urandom_range(31) == 0;
          b_wait[engine] = -1;
          break;
        end
      end
      for (int k = 0; k < ENGINES; k++) begin
        engine = (start + k) % ENGINES;
        if (r_wait[engine] == 0) begin
          eng_r_valid  <= 1'b1;
          eng_r_engine <= engine;
          eng_r_error  <= $urandom_range(31) == 0;
          eng_r_data   <= {$urandom, $urandom, $urandom, $urandom};
          r_wait[engine] = -1;
          break;
        end
      end
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("TEST PASSED irm_post_formal");
    $finish;
  end

endmodule
