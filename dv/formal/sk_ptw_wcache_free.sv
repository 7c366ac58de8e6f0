`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

// free walk cache for the walker proofs, in place of sk_ptw_wcache.v. A probe
// may hit with any table and permissions, which covers every content the RAM
// could hold.
module sk_ptw_wcache #(
    parameter TAG_W = 84
) (
    input logic clk,
    input logic rst_n,

    input  logic                    probe_en,
    input  logic [`SK_WC_IDX_W-1:0] probe_idx,
    input  logic [       TAG_W-1:0] probe_tag,
    output logic                    probe_hit,
    output logic [   `SK_PPN_W-1:0] probe_ppn,
    output logic                    probe_r,
    output logic                    probe_w,

    input logic                    fill_en,
    input logic [`SK_WC_IDX_W-1:0] fill_idx,
    input logic [       TAG_W-1:0] fill_tag,
    input logic [   `SK_PPN_W-1:0] fill_ppn,
    input logic                    fill_r,
    input logic                    fill_w,

    input logic clear
);

  (* anyseq *) logic                 free_hit;
  (* anyseq *) logic [`SK_PPN_W-1:0] free_ppn;
  (* anyseq *) logic                 free_r;
  (* anyseq *) logic                 free_w;

  assign probe_hit = free_hit;
  assign probe_ppn = free_ppn;
  assign probe_r   = free_r;
  assign probe_w   = free_w;

endmodule
