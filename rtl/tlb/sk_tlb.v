`include "sk_defs.vh"

module sk_tlb (
    input wire  clk,
    input wire  rst_n,
    input wire [`SK_OP_W-1:0] p1_op,
    input wire  p1_pasid_valid,
    input wire [`SK_PASID_W-1:0] p1_pasid,
    input wire [`SK_VA_W-1:0] p1_addr,
    output wire  mnt_valid,
    output wire  mnt_scan,
    input wire  c2_hit,
    input wire  c2_stale,
    input wire [`SK_ST_W-1:0] c2_status,
    input wire [`SK_DOM_W-1:0] c2_domain,
    input wire [`SK_MODE_W-1:0] c2_mode,
    output wire  t3_hit,
    output wire [`SK_PPN_W-1:0] t3_ppn,
    output wire [`SK_SIZE_W-1:0] t3_size,
    output wire  t3_r,
    output wire  t3_w,
    output wire  t5_hit,
    output wire [`SK_PPN_W-1:0] t5_ppn,
    output wire [`SK_SIZE_W-1:0] t5_size,
    output wire  t5_r,
    output wire  t5_w,
    input wire  fl_valid,
    output wire  fl_ready,
    input wire [`SK_WALKER_W-1:0] fl_walker,
    input wire [`SK_DOM_W-1:0] fl_domain,
    input wire [`SK_PASID_W-1:0] fl_pasid,
    input wire  fl_s1,
    input wire  fl_s2,
    input wire [`SK_VPN_W-1:0] fl_vpn,
    input wire [`SK_SIZE_W-1:0] fl_size,
    input wire [`SK_PPN_W-1:0] fl_ppn,
    input wire  fl_r,
    input wire  fl_w,
    output wire  fp_valid,
    output wire [`SK_WALKER_W-1:0] fp_walker,
    input wire  inv_valid,
    input wire [`SK_INV_W-1:0] inv_type,
    input wire [`SK_DOM_W-1:0] inv_domain,
    input wire [`SK_PASID_W-1:0] inv_pasid,
    input wire  inv_all_pasid,
    input wire  inv_stage2,
    input wire  inv_all_addr,
    input wire [`SK_VPN_W-1:0] inv_vpn,
    input wire [`SK_SIZE_W-1:0] inv_size,
    output wire  inv_done
);

  assign mnt_valid = 0;
  assign mnt_scan = 0;
  assign t3_hit = 0;
  assign t3_ppn = 0;
  assign t3_size = 0;
  assign t3_r = 0;
  assign t3_w = 0;
  assign t5_hit = 0;
  assign t5_ppn = 0;
  assign t5_size = 0;
  assign t5_r = 0;
  assign t5_w = 0;
  assign fl_ready = 0;
  assign fp_valid = 0;
  assign fp_walker = 0;
  assign inv_done = 0;

endmodule
