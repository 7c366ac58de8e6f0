`include "sk_defs.vh"

module sk_req_encode (
    input  wire [ `SK_SLOTS-1:0] onehot,
    output reg  [`SK_SLOT_W-1:0] index
);

  integer i;
  always @(*) begin
    index = {`SK_SLOT_W{1'b0}};
    for (i = 0; i < `SK_SLOTS; i = i + 1) begin
      if (onehot[i]) begin
        index = index | i[`SK_SLOT_W-1:0];
      end
    end
  end

endmodule
