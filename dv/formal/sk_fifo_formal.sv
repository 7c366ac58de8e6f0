module sk_fifo_formal #(
    parameter WIDTH  = 4,
    parameter DEPTH  = 3,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic [WIDTH-1:0] s_data,
    input logic             m_ready,
    input logic             pick
);

  logic             s_ready;
  logic             m_valid;
  logic [WIDTH-1:0] m_data;
  logic [ ADDR_W:0] count;

  sk_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) dut (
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

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // one pushed entry, picked at will, is followed to the output
  logic             tracking;
  logic [ADDR_W:0]  ahead;
  logic [WIDTH-1:0] tracked;
  logic [ADDR_W:0]  entries;

  wire [ADDR_W:0] queued = entries - {{ADDR_W{1'b0}}, pop};
  wire tracked_out = tracking && pop && ahead == 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
      entries  <= '0;
    end else begin
      entries <= entries + {{ADDR_W{1'b0}}, push} - {{ADDR_W{1'b0}}, pop};
      if (!tracking && push && pick) begin
        tracking <= 1'b1;
        tracked  <= s_data;
        ahead    <= queued;
      end else if (tracking && pop) begin
        if (ahead == 0) tracking <= 1'b0;
        else ahead <= ahead - 1'b1;
      end
    end
  end

  // position of the tracked entry in storage
  wire [ADDR_W+1:0] slot_sum = {1'b0, dut.rd_ptr_reg} + {1'b0, ahead};
  wire [ADDR_W+1:0] slot = slot_sum >= DEPTH ? slot_sum - DEPTH : slot_sum;
  wire [ADDR_W+1:0] wr_sum = {1'b0, dut.rd_ptr_reg} + {1'b0, dut.count_reg};
  wire [ADDR_W+1:0] wr_expect = wr_sum >= DEPTH ? wr_sum - DEPTH : wr_sum;

  always @(posedge clk) begin
    if (initialized && rst_n) begin
      // nothing lost, duplicated or reordered
      a_data_order : assert (!tracked_out || m_data == tracked);
      a_count : assert (count == entries);
      a_bounded : assert (entries <= DEPTH);
      a_valid_out : assert (!tracking || m_valid);
      a_position : assert (!tracking || ahead < entries);
      // storage invariants that close the induction
      a_stored : assert (!tracking || dut.mem_reg[slot[ADDR_W-1:0]] == tracked);
      a_write_pointer : assert ({1'b0, dut.wr_ptr_reg} == wr_expect[ADDR_W:0]);
      a_read_pointer : assert (dut.rd_ptr_reg < DEPTH);
    end
  end

endmodule
