`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

// containment with free answers, in place of sk_ptw_contain.v. the miter ties
// the answers of its two copies while both copies drive the same inputs, so no
// answer is gated by its request here
module sk_ptw_contain (
    input logic clk,
    input logic rst_n,

    input  logic                 rd_en,
    input  logic [`SK_RID_W-1:0] rd_rid,
    output logic                 rd_stolen,
    output logic                 rd_contained,

    input logic                 ev_a_valid,
    input logic [`SK_RID_W-1:0] ev_a_rid,
    input logic                 ev_a_inc,
    input logic                 ev_a_dec,

    input logic                     ev_b_valid,
    input logic [    `SK_RID_W-1:0] ev_b_rid,
    input logic [`SK_PTW_OWN_W-1:0] ev_b_slots,
    input logic                     ev_b_fault,
    input logic                     ev_b_ok,

    input  logic                 clr_req,
    input  logic [`SK_RID_W-1:0] clr_rid,
    output logic                 clr_ack,

    input logic [`SK_REASON_W-1:0] cfg_thresh,

    output logic                 cut_valid,
    output logic [`SK_RID_W-1:0] cut_rid,
    output logic                 st_valid,
    output logic [`SK_RID_W-1:0] st_rid
);

  (* anyseq *)logic                 free_stolen;
  (* anyseq *)logic                 free_contained;
  (* anyseq *)logic                 free_ack;
  (* anyseq *)logic                 free_cut;
  (* anyseq *)logic [`SK_RID_W-1:0] free_cut_rid;
  (* anyseq *)logic                 free_st;
  (* anyseq *)logic [`SK_RID_W-1:0] free_st_rid;

  assign rd_stolen = free_stolen;
  assign rd_contained = free_contained;
  assign clr_ack = free_ack;
  assign cut_valid = free_cut;
  assign cut_rid = free_cut_rid;
  assign st_valid = free_st;
  assign st_rid = free_st_rid;

endmodule
