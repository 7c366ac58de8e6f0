module sk_csr_burst #(
    parameter LEN_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             issue,
    input  wire [LEN_W-1:0] len,
    input  wire             beat,
    input  wire             last,
    output wire             open,
    output wire             last_due
);

  // the id carries at most one burst, so its beats left fit in the length field
  reg             open_reg;
  reg [LEN_W-1:0] left_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      open_reg <= 1'b0;
      left_reg <= {LEN_W{1'b0}};
    end else if (issue) begin
      open_reg <= 1'b1;
      left_reg <= len;
    end else if (beat && open_reg) begin
      open_reg <= !last && (left_reg != {LEN_W{1'b0}});
      left_reg <= left_reg - 1'b1;
    end
  end

  assign open     = open_reg;
  assign last_due = (left_reg == {LEN_W{1'b0}});

endmodule
