// entry RAM with a free read word, in place of sk_ram_sp.v. Both copies take
// the same word, ram_word of the miter, so two reads in one cycle return the
// same data. The miter asserts that the copies write alike and read the same
// line whenever both read, so the real contents would stay equal as well.
module sk_ram_sp #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 128,
    parameter ADDR_W = 8
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

  // read data holds until the next enable, as the macros and the model do
  always @(posedge clk) begin
    if (en) begin
      rdata <= mutant34_miter.ram_word[WIDTH-1:0];
    end
  end

endmodule
