`timescale 1ns / 1ps
module sk_irm_tb_apb (
    input logic clk,
    input logic rst_n,

    output logic        psel,
    output logic        penable,
    output logic        pwrite,
    output logic [11:0] paddr,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);
  import sk_irm_tb_pkg::*;

  // psel follows two counters so that a transfer starting in the step where the
  // last one ended never writes psel twice in one step, which one of the
  // simulators commits in source order
  int unsigned started;
  int unsigned finished;
  assign psel = started != finished;

  int pprot_fixed = -1;

  initial begin
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  task automatic transfer(bit write, bit [11:0] address, bit [31:0] data_in, bit [3:0] strobe,
                          output bit [31:0] data_out, output bit error);
    int waited;
    started <= started + 1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= address;
    pwdata <= data_in;
    pstrb <= write ? strobe : 4'h0;
    pprot <= pprot_fixed < 0 ? 3'($urandom) : 3'(pprot_fixed);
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

  // one process runs every transfer; callers queue a request and wait for it, which
  // keeps a single copy of the transfer however many places ask for one
  typedef struct {
    bit write;
    bit [11:0] address;
    bit [31:0] data;
    bit [3:0] strobe;
    bit read_after;
  } request_t;

  request_t requests[$];
  bit [31:0] replies[int];
  bit errors_seen[int];
  int asked;
  int served;

  initial
    forever begin
      request_t r;
      bit [31:0] data;
      bit error;
      wait (asked > served);
      r = requests.pop_front();
      transfer(r.write, r.address, r.data, r.strobe, data, error);
      if (r.read_after) transfer(1'b0, r.address, 32'h0, 4'h0, data, error);
      served++;
      replies[served] = data;
      errors_seen[served] = error;
    end

  task automatic access(bit write, bit [11:0] address, bit [31:0] data_in, bit [3:0] strobe,
                        output bit [31:0] data_out, output bit error, input bit read_after = 1'b0);
    int ticket;
    requests.push_back('{write, address, data_in, strobe, read_after});
    asked++;
    ticket = asked;
    wait (served >= ticket);
    data_out = replies[ticket];
    error = errors_seen[ticket];
    replies.delete(ticket);
    errors_seen.delete(ticket);
  endtask

  task automatic write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit error;
    access(1'b1, address, data, strobe, unused, error);
    if (error) fail($sformatf("apb write %h: unexpected pslverr", address));
  endtask

  task automatic read(bit [11:0] address, output bit [31:0] data);
    bit error;
    access(1'b0, address, 32'h0, 4'h0, data, error);
    if (error) fail($sformatf("apb read %h: unexpected pslverr", address));
  endtask

  // a write and a read of the same register in the next transfer
  task automatic write_read(bit [11:0] address, bit [31:0] data, output bit [31:0] back);
    bit error;
    access(1'b1, address, data, 4'hF, back, error, 1'b1);
    if (error) fail($sformatf("apb write and read %h: unexpected pslverr", address));
  endtask

  // an access outside the map or misaligned must fail, do nothing and read as 0
  task automatic expect_error(bit write, bit [11:0] address);
    bit [31:0] data;
    bit error;
    access(write, address, 32'hFFFF_FFFF, 4'hF, data, error);
    if (!error) fail($sformatf("apb %s %h: pslverr expected", write ? "write" : "read", address));
    if (!write && data != 0) fail($sformatf("apb read %h with pslverr returned %h", address, data));
  endtask

endmodule
