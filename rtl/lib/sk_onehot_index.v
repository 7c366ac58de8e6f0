module sk_onehot_index #(
    parameter N = 4,
    parameter W = 2
) (
    // position 0 adds nothing to the index, so its bit is never read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [N-1:0] onehot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [W-1:0] index
);

  // index bit b is the OR of the inputs whose position has bit b set, so a
  // zero input gives 0 and two set inputs give the OR of their positions
  genvar b;
  genvar i;
  generate
    for (b = 0; b < W; b = b + 1) begin : g_bit
      wire [N-1:0] picked;
      for (i = 0; i < N; i = i + 1) begin : g_input
        if (((i >> b) % 2) == 1) begin : g_used
          assign picked[i] = onehot[i];
        end else begin : g_unused
          assign picked[i] = 1'b0;
        end
      end
      assign index[b] = |picked;
    end
  endgenerate

endmodule
