`include "sk_defs.vh"

module sk_req_age (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire                           alloc_valid,
    input  wire [         `SK_SLOT_W-1:0] alloc_slot,
    output wire [`SK_SLOTS*`SK_SLOTS-1:0] older
);

  // older[i*SLOTS+j] is set when slot i was allocated before slot j. only the
  // upper triangle is stored, packed row by row, and the lower one is its
  // complement
  localparam N = `SK_SLOTS;
  localparam PAIRS = N * (N - 1) / 2;

  wire [PAIRS-1:0] first;

  genvar i, j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_row
      for (j = 0; j < N; j = j + 1) begin : g_col
        localparam UPPER = i * N - i * (i + 1) / 2 + j - i - 1;
        localparam LOWER = j * N - j * (j + 1) / 2 + i - j - 1;
        if (i < j) begin : g_upper
          reg first_reg;
          always @(posedge clk) begin
            if (!rst_n) begin
              first_reg <= 1'b0;
            end else if (alloc_valid && alloc_slot == j) begin
              first_reg <= 1'b1;
            end else if (alloc_valid && alloc_slot == i) begin
              first_reg <= 1'b0;
            end
          end
          assign first[UPPER] = first_reg;
          assign older[i*N+j] = first_reg;
        end else if (i > j) begin : g_lower
          assign older[i*N+j] = !first[LOWER];
        end else begin : g_diag
          assign older[i*N+j] = 1'b0;
        end
      end
    end
  endgenerate

endmodule
