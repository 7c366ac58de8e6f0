module sk_rr_arb_formal #(
    parameter N = 5
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [N-1:0] grant;

  sk_rr_arb #(
      .N(N)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req),
      .advance(advance),
      .grant  (grant)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // grants taken by others while a requester kept asking
  logic [3:0] passed_over[N];
  wire taken = advance && (|grant);

  // the mask keeps the requesters at and above boundary
  logic [3:0] boundary;
  always @(*) begin
    boundary = '0;
    for (int k = 0; k < N; k++) boundary = boundary + {3'b000, !dut.mask_reg[k]};
  end

  genvar i;
  for (i = 0; i < N; i = i + 1) begin : g_requester
    always @(posedge clk) begin
      if (!rst_n || !req[i] || (taken && grant[i])) begin
        passed_over[i] <= '0;
      end else if (taken) begin
        passed_over[i] <= passed_over[i] + 1'b1;
      end
    end

    always @(posedge clk) begin
      if (initialized && rst_n) begin
        // served within N grants
        a_bounded_wait : assert (passed_over[i] < N);
        // grants still possible before the requester, which close the induction
        a_wait_masked : assert (passed_over[i] == 0 || !dut.mask_reg[i] ||
                                passed_over[i] + i <= N - 1 + boundary);
        a_wait_unmasked : assert (passed_over[i] == 0 || dut.mask_reg[i] ||
                                  passed_over[i] + i + 1 <= boundary);
      end
    end
  end

  always @(*) begin
    if (initialized && rst_n) begin
      a_onehot : assert ((grant & (grant - 1'b1)) == '0);
      a_granted_asked : assert ((grant & ~req) == '0);
      a_no_idle : assert ((req == '0) == (grant == '0));
      a_mask_shape : assert ((~dut.mask_reg & (~dut.mask_reg + 1'b1)) == '0);
    end
  end

endmodule
