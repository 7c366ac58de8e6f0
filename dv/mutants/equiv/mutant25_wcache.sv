`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

// walk cache with free answers, in place of sk_ptw_wcache.v. the miter ties the answers
// of its two copies while both copies drive the same inputs, so no answer is
// gated by its request here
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
    input logic [   `SK_DOM_W-1:0] fill_domain,
    input logic                    fill_stage,
    input logic [   `SK_PPN_W-1:0] fill_ppn,
    input logic                    fill_r,
    input logic                    fill_w,

    input  logic                 hold,
    input  logic                 clear_req,
    input  logic [`SK_DOM_W-1:0] clear_domain,
    input  logic                 clear_stage2,
    output logic                 clear_ack
);

  (* anyseq *)logic                 free_hit;
  (* anyseq *)logic [`SK_PPN_W-1:0] free_ppn;
  (* anyseq *)logic                 free_r;
  (* anyseq *)logic                 free_w;
  (* anyseq *)logic                 free_ack;

  assign probe_hit = free_hit;
  assign probe_ppn = free_ppn;
  assign probe_r   = free_r;
  assign probe_w   = free_w;
  assign clear_ack = free_ack;

endmodule
