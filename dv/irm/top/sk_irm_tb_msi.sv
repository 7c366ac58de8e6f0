`timescale 1ns / 1ps
module sk_irm_tb_msi (
    input  logic        clk,
    input  logic        rst_n,
    output logic        s_msi_valid,
    input  logic        s_msi_ready,
    output logic [15:0] s_msi_rid,
    output logic [31:0] s_msi_addr,
    output logic [31:0] s_msi_data
);
  import sk_irm_tb_pkg::*;

  int accepted;

  initial begin
    s_msi_valid = 1'b0;
    s_msi_rid = '0;
    s_msi_addr = '0;
    s_msi_data = '0;
  end

  // the head of msi_pending is presented until taken; in reset it follows the queue
  always @(posedge clk) begin
    bit taken;
    taken = s_msi_valid && s_msi_ready && rst_n;
    if (taken) begin
      msi_accepted.push_back('{cycle, s_msi_rid, s_msi_addr, s_msi_data});
      void'(msi_pending.pop_front());
      accepted++;
    end
    if (!s_msi_valid || taken || !rst_n) begin
      if (msi_pending.size() > 0 && (!rst_n || !chance(msi_gap_percent))) begin
        s_msi_valid <= 1'b1;
        s_msi_rid <= msi_pending[0].rid;
        s_msi_addr <= msi_pending[0].addr;
        s_msi_data <= msi_pending[0].data;
      end else s_msi_valid <= 1'b0;
    end
  end

endmodule
