`include "sk_defs.vh"

module sk_req_mux #(
    parameter WIDTH = 8
) (
    input  wire [      `SK_SLOTS-1:0] sel,
    input  wire [`SK_SLOTS*WIDTH-1:0] data,
    output reg  [          WIDTH-1:0] out
);

  // and-or select, sel is one-hot or zero
  integer i;
  always @(*) begin
    out = {WIDTH{1'b0}};
    for (i = 0; i < `SK_SLOTS; i = i + 1) begin
      out = out | ({WIDTH{sel[i]}} & data[i*WIDTH+:WIDTH]);
    end
  end

endmodule
