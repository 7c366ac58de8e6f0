`timescale 1ns / 1ps
`include "sk_defs.vh"

module sk_tb_apb (
    input logic clk,

    output logic                      psel,
    output logic                      penable,
    output logic                      pwrite,
    output logic [`SK_APB_ADDR_W-1:0] paddr,
    output logic [`SK_APB_DATA_W-1:0] pwdata,
    output logic [               3:0] pstrb,
    output logic [               2:0] pprot,
    input  logic                      pready,
    input  logic [`SK_APB_DATA_W-1:0] prdata,
    input  logic                      pslverr
);
  import sk_tb_pkg::*;

  // psel follows two counters, so a transfer that starts in the step where
  // the last one ended never writes psel twice in one step. Verilator commits
  // such writes in source order rather than in the order they ran.
  int unsigned started;
  int unsigned finished;
  assign psel = started != finished;

  initial begin
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic transfer(bit write, bit [11:0] address, bit [31:0] data_in,
                          output bit [31:0] data_out, output bit error);
    int waited;
    started <= started + 1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data_in;
    pstrb <= write ? 4'hf : 4'h0;
    @(posedge clk);
    penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) $fatal(1, "apb: no pready at %h", address);
    end while (!pready);
    data_out = prdata;
    error = pslverr;
    finished <= finished + 1;
    penable <= 1'b0;
  endtask

  task automatic write(bit [11:0] address, bit [31:0] data);
    bit [31:0] unused;
    bit error;
    transfer(1'b1, address, data, unused, error);
    if (error) fail($sformatf("apb write %h: unexpected pslverr", address));
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data);
    bit error;
    transfer(1'b0, address, 32'h0, data, error);
    if (error) fail($sformatf("apb read %h: unexpected pslverr", address));
  endtask

  task automatic expect_error(bit write, bit [11:0] address);
    bit [31:0] unused;
    bit error;
    transfer(write, address, 32'h0, unused, error);
    if (!error) fail($sformatf("apb %s %h: pslverr expected", write ? "write" : "read", address));
  endtask

endmodule
