module sk_csr_open #(
    parameter CAP = 1
) (
    input  wire clk,
    input  wire rst_n,
    input  wire issue,
    input  wire retire,
    output wire open
);

  localparam CNT_W = (CAP > 1) ? $clog2(CAP + 1) : 1;

  reg [CNT_W-1:0] count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else if (issue && !retire) begin
      count_reg <= count_reg + 1'b1;
    end else if (retire && !issue) begin
      count_reg <= count_reg - 1'b1;
    end
  end

  assign open = (count_reg != {CNT_W{1'b0}});

endmodule
