`timescale 1ns / 1ps
module sk_irm_tb_cpu (
    input logic clk,
    input logic rst_n
);
  import sk_irm_tb_pkg::*;
  import sk_irm_ref_pkg::*;

  // descriptors, one generation of NDST and NV per migration
  bit [51:0] desc_base[$];
  int desc_urgent[$];
  int desc_of[bit [51:0]];
  int ndst_owner[bit [31:0]];
  bit [7:0] ndst_vector[bit [31:0]];
  int generation[$];

  bit [63:0] handled[int][4];
  longint consume_due[int];
  int consumed;
  int notifications;
  int sn_changes;
  int migrations;
  int late_finds;

  // activity, in chances per thousand cycles
  int sn_per_mille = 0;
  int migrate_per_mille = 0;
  int consume_delay_max = 100;
  bit consume_enable = 1'b1;

  function automatic bit [31:0] make_ndst(int d, int gen);
    return 32'h2000_0000 | (32'(d) << 8) | 32'(gen & 8'hFF);
  endfunction

  function automatic bit [51:0] control_addr(int d);
    return desc_base[d] + 52'd32;
  endfunction

  function automatic void clear();
    desc_base.delete();
    desc_urgent.delete();
    desc_of.delete();
    ndst_owner.delete();
    ndst_vector.delete();
    generation.delete();
    handled.delete();
    consume_due.delete();
  endfunction

  // urgent is 1 or 0 when every entry naming the descriptor agrees, else -1
  function automatic int add_descriptor(bit [51:0] base, bit [7:0] nv, int urgent, bit sn = 1'b0);
    int d;
    bit [31:0] ndst;
    d = desc_base.size();
    desc_base.push_back(base);
    desc_urgent.push_back(urgent);
    desc_of[base[51:6]] = d;
    generation.push_back(0);
    ndst = make_ndst(d, 0);
    ndst_owner[ndst] = d;
    ndst_vector[ndst] = nv;
    for (int w = 0; w < 4; w++) begin
      write64(base + 52'(8 * w), 0);
      handled[d][w] = 0;
    end
    write64(base + 52'd32, control_word(1'b0, sn, nv, ndst));
    return d;
  endfunction

  function automatic int descriptor_of(bit [51:0] addr);
    if (desc_of.exists(addr[51:6])) return desc_of[addr[51:6]];
    return -1;
  endfunction

  // clear ON, then take every pending word
  function automatic void consume(int d);
    void'(cpu_and(control_addr(d), ~64'h1));
    for (int w = 0; w < 4; w++) handled[d][w] |= cpu_exchange(desc_base[d] + 52'(8 * w), 0);
    consumed++;
  endfunction

  function automatic void schedule(int d, int delay);
    if (!consume_enable) return;
    if (!consume_due.exists(d) || consume_due[d] > cycle + delay) consume_due[d] = cycle + delay;
  endfunction

  // a notification to an NDST and NV this model handed out; 0 when it is none of them
  function automatic bit notified(bit [31:0] dest, bit [7:0] vector);
    if (!ndst_owner.exists(dest)) return 1'b0;
    if (ndst_vector[dest] != vector)
      fail($sformatf("notification to %h with vector %h, NV was %h", dest, vector,
                     ndst_vector[dest]));
    notifications++;
    schedule(ndst_owner[dest], urange(0, consume_delay_max));
    return 1'b1;
  endfunction

  function automatic void set_sn(int d, bit value);
    bit [63:0] old;
    do old = read64(control_addr(d)); while (!cpu_compare_swap(
        control_addr(d), old, value ? old | 64'h2 : old & ~64'h2, old
    ));
    sn_changes++;
    if (!value && old[1] && read64(control_addr(d)) % 2 == 1) begin
      late_finds++;
      schedule(d, 0);
    end
  endfunction

  function automatic void migrate(int d);
    bit [63:0] old;
    bit [63:0] value;
    bit [31:0] ndst;
    bit [7:0] nv;
    generation[d]++;
    ndst = make_ndst(d, generation[d]);
    nv = 8'($urandom);
    ndst_owner[ndst] = d;
    ndst_vector[ndst] = nv;
    do begin
      old = read64(control_addr(d));
      value = old;
      value[63:32] = ndst;
      value[15:8] = nv;
    end while (!cpu_compare_swap(
        control_addr(d), old, value, old
    ));
    migrations++;
    if (read64(control_addr(d)) % 2 == 1) begin
      late_finds++;
      schedule(d, 0);
    end else
      for (int w = 0; w < 4; w++)
        if (read64(desc_base[d] + 52'(8 * w)) != 0) begin
          late_finds++;
          schedule(d, 0);
        end
  endfunction

  // every bit the block set is handled or still pending
  function automatic void check_bits(int d, int w, bit [63:0] posted);
    bit [63:0] left;
    left = read64(desc_base[d] + 52'(8 * w));
    if ((posted & ~(handled[d][w] | left)) != 0)
      fail($sformatf("descriptor %0d word %0d: posted bits %h neither handled (%h) nor pending (%h)",
                     d, w, posted, handled[d][w], left));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) consume_due.delete();
    else begin
      int due[$];
      due.delete();
      foreach (consume_due[d]) if (consume_due[d] <= cycle) due.push_back(d);
      foreach (due[i]) begin
        consume(due[i]);
        consume_due.delete(due[i]);
      end
      if (desc_base.size() > 0 && int'($urandom % 1000) < sn_per_mille) begin
        int d;
        d = int'($urandom % desc_base.size());
        set_sn(d, read64(control_addr(d)) % 4 < 2);
      end
      if (desc_base.size() > 0 && int'($urandom % 1000) < migrate_per_mille)
        migrate(int'($urandom % desc_base.size()));
    end
  end

endmodule
