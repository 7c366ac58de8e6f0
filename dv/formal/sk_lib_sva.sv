module sk_fifo_sva #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 4,
    parameter ADDR_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_valid,
    input logic             s_ready,
    input logic [WIDTH-1:0] s_data,
    input logic             m_valid,
    input logic             m_ready,
    input logic [WIDTH-1:0] m_data,
    input logic [ ADDR_W:0] count,
    input logic [WIDTH-1:0] mem_reg    [DEPTH],
    input logic [ADDR_W-1:0] wr_ptr_reg,
    input logic [ADDR_W-1:0] rd_ptr_reg,
    input logic [ ADDR_W:0] count_reg
);

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  // one pushed entry, picked at random, is followed to the output
  logic             tracking;
  logic [ADDR_W:0]  ahead;
  logic [WIDTH-1:0] tracked;
  logic [ADDR_W:0]  entries;
  bit               pick;

  wire [ADDR_W:0] queued = entries - {{ADDR_W{1'b0}}, pop};

  always @(posedge clk) begin
    pick <= $urandom_range(3) == 0;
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

  wire [ADDR_W+1:0] slot_sum = {1'b0, rd_ptr_reg} + {1'b0, ahead};
  wire [ADDR_W+1:0] slot = slot_sum >= DEPTH ? slot_sum - DEPTH : slot_sum;
  wire [ADDR_W+1:0] wr_sum = {1'b0, rd_ptr_reg} + {1'b0, count_reg};
  wire [ADDR_W+1:0] wr_expect = wr_sum >= DEPTH ? wr_sum - DEPTH : wr_sum;

  a_data_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking && pop && ahead == 0 |-> m_data == tracked);
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count == entries);
  a_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) entries <= DEPTH);
  a_valid_out :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> m_valid);
  a_position :
  assert property (@(posedge clk) disable iff (!rst_n) tracking |-> ahead < entries);
  a_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      tracking |-> mem_reg[slot[ADDR_W-1:0]] == tracked);
  a_write_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) {1'b0, wr_ptr_reg} == wr_expect[ADDR_W:0]);
  a_read_pointer :
  assert property (@(posedge clk) disable iff (!rst_n) rd_ptr_reg < DEPTH);

  c_tracked_out :
  cover property (@(posedge clk) disable iff (!rst_n) tracking && pop && ahead == DEPTH - 1);

endmodule

module sk_rr_arb_sva #(
    parameter N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance,
    input logic [N-1:0] grant,
    input logic [N-1:0] mask_reg
);

  logic [3:0] passed_over[N];
  logic [3:0] boundary;
  wire taken = advance && (|grant);

  always_comb begin
    boundary = '0;
    for (int k = 0; k < N; k++) boundary = boundary + {3'b000, !mask_reg[k]};
  end

  always @(posedge clk) begin
    for (int k = 0; k < N; k++) begin
      if (!rst_n || !req[k] || (taken && grant[k])) passed_over[k] <= '0;
      else if (taken) passed_over[k] <= passed_over[k] + 1'b1;
    end
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant));
  a_granted_asked :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0);
  a_no_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (req == '0) == (grant == '0));
  a_mask_shape :
  assert property (@(posedge clk) disable iff (!rst_n) (~mask_reg & (~mask_reg + 1'b1)) == '0);

  genvar i;
  for (i = 0; i < N; i = i + 1) begin : g_requester
    a_bounded_wait :
    assert property (@(posedge clk) disable iff (!rst_n) passed_over[i] < N);
    a_wait_masked :
    assert property (@(posedge clk) disable iff (!rst_n)
        passed_over[i] != 0 && mask_reg[i] |-> passed_over[i] + i <= N - 1 + boundary);
    a_wait_unmasked :
    assert property (@(posedge clk) disable iff (!rst_n)
        passed_over[i] != 0 && !mask_reg[i] |-> passed_over[i] + i + 1 <= boundary);
    c_longest_wait :
    cover property (@(posedge clk) disable iff (!rst_n) passed_over[i] == N - 1);
  end

endmodule

bind sk_fifo sk_fifo_sva #(
    .WIDTH (WIDTH),
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_sva (
    .*
);

bind sk_rr_arb sk_rr_arb_sva #(
    .N(N)
) u_rr_arb_sva (
    .*
);
