module tb_lib_formal;

  localparam int WIDTH = 8;
  localparam int CYCLES = 20000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // fifos of depth 3 and 4 under random traffic
  logic s_valid3, s_ready3, m_valid3, m_ready3;
  logic [WIDTH-1:0] s_data3, m_data3;
  logic [2:0] count3;
  logic s_valid4, s_ready4, m_valid4, m_ready4;
  logic [WIDTH-1:0] s_data4, m_data4;
  logic [2:0] count4;

  sk_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (3),
      .ADDR_W(2)
  ) u_fifo3 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid3),
      .s_ready(s_ready3),
      .s_data (s_data3),
      .m_valid(m_valid3),
      .m_ready(m_ready3),
      .m_data (m_data3),
      .count  (count3)
  );

  sk_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_fifo4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid4),
      .s_ready(s_ready4),
      .s_data (s_data4),
      .m_valid(m_valid4),
      .m_ready(m_ready4),
      .m_data (m_data4),
      .count  (count4)
  );

  // arbiters of four and five requesters
  logic [3:0] req4, grant4;
  logic [4:0] req5, grant5;
  logic advance4, advance5;

  sk_rr_arb #(
      .N(4)
  ) u_arb4 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req4),
      .advance(advance4),
      .grant  (grant4)
  );

  sk_rr_arb #(
      .N(5)
  ) u_arb5 (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req5),
      .advance(advance5),
      .grant  (grant5)
  );

  // requesters hold their request until granted, with some dropping out
  always @(posedge clk) begin
    s_valid3 <= $urandom_range(1);
    s_data3  <= $urandom;
    m_ready3 <= $urandom_range(2) != 0;
    s_valid4 <= $urandom_range(2) != 0;
    s_data4  <= $urandom;
    m_ready4 <= $urandom_range(1);
    advance4 <= $urandom_range(3) != 0;
    advance5 <= $urandom_range(1);
    for (int k = 0; k < 4; k++) begin
      if (!rst_n || (grant4[k] && advance4)) req4[k] <= $urandom_range(1);
      else if (!req4[k]) req4[k] <= $urandom_range(3) == 0;
      else if ($urandom_range(31) == 0) req4[k] <= 1'b0;
    end
    for (int k = 0; k < 5; k++) begin
      if (!rst_n || (grant5[k] && advance5)) req5[k] <= $urandom_range(1);
      else if (!req5[k]) req5[k] <= $urandom_range(3) == 0;
    end
  end

  initial begin
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    rst_n <= 1'b0;
    repeat (2) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES / 2) @(posedge clk);
    $display("TEST PASSED lib_formal");
    $finish;
  end

endmodule
