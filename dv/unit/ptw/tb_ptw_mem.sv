`include "sk_defs.vh"

module tb_ptw_mem (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         ar_valid,
    output logic         ar_ready,
    input  logic [  3:0] ar_id,
    input  logic [ 51:0] ar_addr,
    input  logic [  1:0] ar_len,
    output logic         r_valid,
    output logic [  3:0] r_id,
    output logic [127:0] r_data,
    output logic [  1:0] r_resp,
    output logic         r_last
);
  import tb_ptw_pkg::*;

  typedef struct {
    logic [3:0]  id;
    logic [51:0] addr;
    longint      due;
  } read_t;

  int     lat_min = 2;
  int     lat_max = 30;
  int     ready_pct = 80;
  int     noise_pct = 5;
  longint cycle = 0;
  read_t  pending        [ $];
  bit     busy_id        [16];

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      pending.delete();
      for (int i = 0; i < 16; i++) busy_id[i] = 0;
      ar_ready <= 1'b0;
      r_valid  <= 1'b0;
    end else begin
      if (ar_valid && ar_ready) begin
        read_t rd;
        if (ar_len != 2'd0) $error("table read with %0d beats", ar_len + 1);
        if (ar_addr[3:0] != 4'h0) $error("table read address %h not 16-byte aligned", ar_addr);
        if (busy_id[ar_id]) $error("second table read outstanding on id %0d", ar_id);
        busy_id[ar_id] = 1;
        rd.id = ar_id;
        rd.addr = ar_addr;
        rd.due = cycle + lat_min + ($urandom % (lat_max - lat_min + 1));
        pending.push_back(rd);
      end
      ar_ready <= ($urandom % 100) < ready_pct;

      begin
        int pick;
        pick = -1;
        for (int i = 0; i < pending.size(); i++) begin
          if (pending[i].due <= cycle && (pick < 0 || ($urandom % 2) == 0)) pick = i;
        end
        if (pick >= 0) begin
          longint unsigned key;
          key = longint'(pending[pick].addr) >> 3;
          r_valid <= 1'b1;
          r_id <= pending[pick].id;
          r_data <= {mem.exists(key + 1) ? mem[key+1] : 64'h0, mem.exists(key) ? mem[key] : 64'h0};
          r_resp <= slverr.exists(key >> 1) ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_OKAY;
          r_last <= 1'b1;
          busy_id[pending[pick].id] = 0;
          pending.delete(pick);
        end else if (($urandom % 100) < noise_pct) begin
          // beats of other sources on the shared bus
          r_valid <= 1'b1;
          r_id <= 4'(8 + ($urandom % 8));
          r_data <= {$urandom, $urandom, $urandom, $urandom};
          r_resp <= 2'($urandom);
          r_last <= 1'b1;
        end else begin
          r_valid <= 1'b0;
        end
      end
    end
  end

  function automatic bit idle();
    return pending.size() == 0;
  endfunction

endmodule
