module sk_csr_credit #(
    parameter CAP = 4
) (
    input  wire clk,
    input  wire rst_n,
    input  wire take,
    input  wire give,
    output wire avail_next
);

  localparam CNT_W = $clog2(CAP + 1);
  localparam [CNT_W-1:0] FULL = CAP;

  reg [CNT_W-1:0] count_reg;
  reg [CNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_reg;
    if (take && !give) begin
      count_next = count_reg + 1'b1;
    end else if (give && !take) begin
      count_next = count_reg - 1'b1;
    end
  end

  assign avail_next = (count_next != FULL);

  always @(posedge clk) begin
    if (!rst_n) begin
      count_reg <= {CNT_W{1'b0}};
    end else begin
      count_reg <= count_next;
    end
  end

endmodule
