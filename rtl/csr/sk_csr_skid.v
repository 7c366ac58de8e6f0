module sk_csr_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready_next,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data
);

  reg              out_valid_reg;
  reg  [WIDTH-1:0] out_data_reg;
  reg              hold_valid_reg;
  reg  [WIDTH-1:0] hold_data_reg;

  // the output register drains the hold register before taking new input;
  // s_valid may be high only while s_ready_next of the cycle before was high
  wire             out_free = !out_valid_reg || m_ready;
  wire             push = s_valid && !hold_valid_reg;

  assign s_ready_next = out_free || !(hold_valid_reg || push);
  assign m_valid      = out_valid_reg;
  assign m_data       = out_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg  <= 1'b0;
      hold_valid_reg <= 1'b0;
    end else if (out_free) begin
      out_valid_reg  <= hold_valid_reg || push;
      hold_valid_reg <= 1'b0;
    end else if (push) begin
      hold_valid_reg <= 1'b1;
    end
  end

  // payload
  always @(posedge clk) begin
    if (out_free && hold_valid_reg) begin
      out_data_reg <= hold_data_reg;
    end else if (out_free && push) begin
      out_data_reg <= s_data;
    end
    if (!out_free && push) begin
      hold_data_reg <= s_data;
    end
  end

endmodule
