module tb_lib;

  localparam int WIDTH = 16;
  localparam int DEPTH = 4;
  localparam int N = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // fifo under random traffic
  logic             s_valid;
  logic             s_ready;
  logic [WIDTH-1:0] s_data;
  logic             m_valid;
  logic             m_ready;
  logic [WIDTH-1:0] m_data;
  logic [      2:0] count;

  sk_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(2)
  ) u_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data (s_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .count  (count)
  );

  // round-robin arbiter
  logic [N-1:0] req;
  logic         advance;
  logic [N-1:0] grant;

  sk_rr_arb #(
      .N(N)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  // single-port ram
  logic        ram_en;
  logic        ram_we;
  logic [ 5:0] ram_addr;
  logic [31:0] ram_wdata;
  logic [31:0] ram_rdata;

  sk_ram_sp #(
      .DEPTH (64),
      .WIDTH (32),
      .ADDR_W(6)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // one-hot encoders at several widths, the 5-bit one not a power of two
  logic [ 1:0] onehot2;
  logic [ 0:0] index2;
  logic [ 3:0] onehot4;
  logic [ 1:0] index4;
  logic [ 4:0] onehot5;
  logic [ 2:0] index5;
  logic [ 7:0] onehot8;
  logic [ 2:0] index8;
  logic [31:0] onehot32;
  logic [ 4:0] index32;

  sk_onehot_index #(
      .N(2),
      .W(1)
  ) u_index2 (
      .onehot(onehot2),
      .index (index2)
  );

  sk_onehot_index #(
      .N(4),
      .W(2)
  ) u_index4 (
      .onehot(onehot4),
      .index (index4)
  );

  sk_onehot_index #(
      .N(5),
      .W(3)
  ) u_index5 (
      .onehot(onehot5),
      .index (index5)
  );

  sk_onehot_index #(
      .N(8),
      .W(3)
  ) u_index8 (
      .onehot(onehot8),
      .index (index8)
  );

  sk_onehot_index #(
      .N(32),
      .W(5)
  ) u_index32 (
      .onehot(onehot32),
      .index (index32)
  );

  logic [WIDTH-1:0] queue[$];
  logic [31:0] ram_model[64];
  bit ram_written[64];
  int errors = 0;
  localparam int ERROR_LIMIT = 10;
  int pushed = 0;
  int popped = 0;

  always @(posedge clk) begin
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_lib: stopped after %0d errors", errors);
  end

  // fifo checks against a queue model
  always @(posedge clk) begin
    if (rst_n) begin
      if (m_valid && m_ready) begin
        if (queue.size() == 0 || m_data !== queue[0]) begin
          $error("fifo: popped %h, expected %h", m_data, queue.size() ? queue[0] : 'x);
          errors++;
        end else begin
          void'(queue.pop_front());
          popped++;
        end
      end
      if (s_valid && s_ready) begin
        queue.push_back(s_data);
        pushed++;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n && (count != queue.size())) begin
      $error("fifo: count %0d, model %0d", count, queue.size());
      errors++;
    end
  end

  task automatic check_arbiter();
    int last;
    int expected;
    last = N - 1;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      req = N'($urandom);
      advance = $urandom_range(0, 3) != 0;
      #0.1;
      expected = -1;
      for (int step = 1; step <= N; step++) begin
        if (req[(last+step)%N] && expected < 0) begin
          expected = (last + step) % N;
        end
      end
      if (expected < 0) begin
        if (grant != '0) begin
          $error("arb: grant %b with no request", grant);
          errors++;
        end
      end else if (grant != (N'(1) << expected)) begin
        $error("arb: req %b last %0d grant %b, expected bit %0d", req, last, grant, expected);
        errors++;
      end
      if (advance && expected >= 0) begin
        last = expected;
      end
    end
    req = '0;
    advance = 1'b0;
  endtask

  // a zero input gives 0, one set bit its position, several the OR of theirs
  function automatic int expected_index(input logic [31:0] bits, input int n);
    int index = 0;
    for (int i = 0; i < n; i++) if (bits[i]) index |= i;
    return index;
  endfunction

  task automatic check_index(input logic [31:0] bits);
    onehot2  = bits[1:0];
    onehot4  = bits[3:0];
    onehot5  = bits[4:0];
    onehot8  = bits[7:0];
    onehot32 = bits;
    #0.1;
    if (int'(index2) != expected_index(bits, 2) || int'(index4) != expected_index(bits, 4) ||
        int'(index5) != expected_index(bits, 5) || int'(index8) != expected_index(bits, 8) ||
        int'(index32) != expected_index(bits, 32)) begin
      $error("index: input %h gives %0d %0d %0d %0d %0d", bits, index2, index4, index5, index8,
             index32);
      errors++;
    end
  endtask

  task automatic check_encoders();
    check_index('0);
    for (int i = 0; i < 32; i++) check_index(32'd1 << i);
    for (int i = 0; i < 200; i++) check_index($urandom);
  endtask

  task automatic check_ram();
    logic [5:0] address;
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(negedge clk);
      address = 6'($urandom);
      ram_en = 1'b1;
      ram_we = $urandom_range(0, 1);
      ram_addr = address;
      ram_wdata = $urandom;
      @(posedge clk);
      #0.1;
      ram_en = 1'b0;
      // a word never written may hold anything
      if (ram_we) begin
        ram_model[address]   = ram_wdata;
        ram_written[address] = 1'b1;
      end else if (ram_written[address] && ram_model[address] !== ram_rdata) begin
        $error("ram: read %h at %0d, expected %h", ram_rdata, address, ram_model[address]);
        errors++;
      end
    end
  endtask

  initial begin
    s_valid = 1'b0;
    s_data = '0;
    m_ready = 1'b0;
    req = '0;
    advance = 1'b0;
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = '0;
    ram_wdata = '0;
    onehot2 = '0;
    onehot4 = '0;
    onehot5 = '0;
    onehot8 = '0;
    onehot32 = '0;
    for (int i = 0; i < 64; i++) begin
      ram_model[i]   = 'x;
      ram_written[i] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < 2000; cycle++) begin
      @(negedge clk);
      s_valid = $urandom_range(0, 1);
      s_data = WIDTH'($urandom);
      m_ready = $urandom_range(0, 2) != 0;
    end
    @(negedge clk);
    s_valid = 1'b0;
    m_ready = 1'b1;
    repeat (DEPTH + 2) @(posedge clk);
    if (queue.size() != 0 || pushed < 100) begin
      $error("fifo: %0d pushed, %0d left", pushed, queue.size());
      errors++;
    end

    check_arbiter();
    check_ram();
    check_encoders();

    if (errors == 0) begin
      $display("TEST PASSED lib");
    end else begin
      $fatal(1, "TEST FAILED lib with %0d errors", errors);
    end
    $finish;
  end

endmodule
