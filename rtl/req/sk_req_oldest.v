`include "sk_defs.vh"

module sk_req_oldest (
    input  wire [          `SK_SLOTS-1:0] cand,
    input  wire [`SK_SLOTS*`SK_SLOTS-1:0] older,
    output wire [          `SK_SLOTS-1:0] sel,
    output wire                           any
);

  genvar i, j;
  generate
    for (i = 0; i < `SK_SLOTS; i = i + 1) begin : g_slot
      wire [`SK_SLOTS-1:0] beats;
      for (j = 0; j < `SK_SLOTS; j = j + 1) begin : g_other
        assign beats[j] = cand[j] && older[j*`SK_SLOTS+i];
      end
      assign sel[i] = cand[i] && !(|beats);
    end
  endgenerate

  assign any = |cand;

endmodule
