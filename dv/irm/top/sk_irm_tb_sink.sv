`timescale 1ns / 1ps
module sk_irm_tb_sink (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        m_int_valid,
    output logic        m_int_ready,
    input  logic [31:0] m_int_dest,
    input  logic [ 7:0] m_int_vector,
    input  logic [ 1:0] m_int_kind
);
  import sk_irm_tb_pkg::*;

  logic waiting;
  logic [31:0] dest_held;
  logic [7:0] vector_held;
  logic [1:0] kind_held;
  int delivered;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_int_ready <= 1'b0;
      waiting <= 1'b0;
    end else begin
      if (waiting && (!m_int_valid || m_int_dest != dest_held || m_int_vector != vector_held ||
                      m_int_kind != kind_held))
        fail("m_int payload changed or valid dropped before the handshake");
      if (m_int_valid && m_int_kind == 2'd3) fail("m_int_kind 3 presented");
      if (m_int_valid && m_int_ready) begin
        messages.push_back('{cycle, m_int_dest, m_int_vector, m_int_kind});
        delivered++;
      end
      waiting <= m_int_valid && !m_int_ready;
      dest_held <= m_int_dest;
      vector_held <= m_int_vector;
      kind_held <= m_int_kind;
      m_int_ready <= !chance(int_stall_percent);
    end
  end

endmodule
