module sk_lowest_one #(
    parameter N = 8
) (
    input  wire [N-1:0] bits,
    output wire [N-1:0] lowest
);

  // the bits below each position are ored in log2(N) steps. the borrow chain
  // of bits & ~(bits - 1) is mapped as a ripple where synthesis sees slack
  reg [N-1:0] below;
  integer step;
  always @(*) begin
    below = bits << 1;
    for (step = 1; step < N; step = step * 2) begin
      below = below | (below << step);
    end
  end

  assign lowest = bits & ~below;

endmodule
