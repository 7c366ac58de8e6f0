`include "sk_defs.vh"

module req_tlb_bfm (
    input wire clk,
    input wire rst_n,

    input wire [   `SK_OP_W-1:0] p1_op,
    input wire [  `SK_RID_W-1:0] p1_rid,
    input wire                   p1_pasid_valid,
    input wire [`SK_PASID_W-1:0] p1_pasid,
    input wire [   `SK_VA_W-1:0] p1_addr,
    input wire [ `SK_KIND_W-1:0] p1_kind,
    input wire                   c2_hit,

    output logic mnt_valid,
    output logic mnt_scan,

    output logic                  t3_hit,
    output logic [ `SK_PPN_W-1:0] t3_ppn,
    output logic [`SK_SIZE_W-1:0] t3_size,
    output logic                  t3_r,
    output logic                  t3_w,
    output logic                  t5_hit,
    output logic [ `SK_PPN_W-1:0] t5_ppn,
    output logic [`SK_SIZE_W-1:0] t5_size,
    output logic                  t5_r,
    output logic                  t5_w
);

  import req_tb_pkg::*;

  typedef struct {
    bit valid;
    int rid;
    bit pasid_valid;
    logic [`SK_PASID_W-1:0] pasid;
    logic [`SK_VA_W-1:0] addr;
    logic [`SK_KIND_W-1:0] kind;
    int where;
    map_t m;
  } op_t;

  // 0 random, 1 micro-tlb, 2 iotlb, 3 miss, 4 either tlb
  int force_where = 0;
  // one page that always misses
  logic [`SK_VA_W-1:0] miss_page = '1;
  int mnt_percent = 3;
  op_t st[2:5];
  int mnt_wait;
  int grants;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 2; i <= 5; i++) st[i].valid <= 0;
      mnt_valid <= 0;
      mnt_scan  <= 0;
      mnt_wait  <= 0;
    end else begin
      op_t n;
      n.valid = p1_op == `SK_OP_LOOKUP;
      n.rid = p1_rid;
      n.pasid_valid = p1_pasid_valid;
      n.pasid = p1_pasid;
      n.addr = p1_addr;
      n.kind = p1_kind;
      n.where = 3;
      st[2] <= n;

      // residency is chosen once the device entry is known
      begin
        op_t  c;
        dte_t d;
        c = st[2];
        d = dte_table[c.rid];
        c.where = 3;
        if (c.valid && c2_hit && translating(
                d.mode
            ) && (c.kind == `SK_KIND_UNTRANSLATED || c.kind == `SK_KIND_ATS)) begin
          c.m = translate(d.domain, c.pasid_valid ? c.pasid : '0, c.addr);
          if (c.m.status == `SK_ST_OK) begin
            if (force_where == 0) c.where = 1 + ($urandom % 3);
            else if (force_where == 4) c.where = 1 + ($urandom % 2);
            else c.where = force_where;
          end
          if (c.addr[`SK_VA_W-1:12] == miss_page[`SK_VA_W-1:12]) c.where = 3;
        end
        st[3] <= c;
        if (c.valid && $test$plusargs("trace"))
          $display(
              "tlb c2 hit %0d mode %0d kind %0d status %0d where %0d force %0d",
              c2_hit,
              d.mode,
              c.kind,
              c.m.status,
              c.where,
              force_where
          );
      end
      st[4] <= st[3];
      st[5] <= st[4];

      // maintenance: the grant is p1_op, the next operation follows a cycle later
      if (p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN) begin
        grants++;
        mnt_wait <= 0;
        if (($urandom % 100) < 30) begin
          mnt_valid <= 1;
          mnt_scan  <= $urandom % 2;
        end else begin
          mnt_valid <= 0;
        end
      end else if (!mnt_valid && ($urandom % 100) < mnt_percent) begin
        mnt_valid <= 1;
        mnt_scan  <= $urandom % 2;
      end else if (mnt_valid) begin
        mnt_wait <= mnt_wait + 1;
        if (mnt_wait > 3) $error("tlb: maintenance waited %0d cycles", mnt_wait);
      end
    end
  end

  // p1_op of cycle t shows a grant of the request made in cycle t-1
  logic mnt_valid_q;
  logic mnt_scan_q;
  logic granted_q;
  always @(posedge clk) begin
    if (!rst_n) begin
      mnt_valid_q <= 0;
      granted_q   <= 0;
    end else begin
      mnt_valid_q <= mnt_valid;
      mnt_scan_q  <= mnt_scan;
      granted_q   <= p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN;
      if (p1_op == `SK_OP_FILL || p1_op == `SK_OP_SCAN) begin
        if (!mnt_valid_q || granted_q) $error("tlb: grant without a waiting operation");
        else if ((p1_op == `SK_OP_SCAN) != mnt_scan_q) $error("tlb: grant of the wrong kind");
      end
    end
  end

  always_comb begin
    t3_hit = st[3].valid && st[3].where == 1;
    t3_ppn = st[3].m.ppn;
    t3_size = st[3].m.size;
    t3_r = st[3].m.r;
    t3_w = st[3].m.w;
    t5_hit = st[5].valid && (st[5].where == 1 || st[5].where == 2);
    t5_r = st[5].m.r;
    t5_w = st[5].m.w;
    // iotlb keeps pages above 2 MiB as the covering 2 MiB splinter
    if (st[5].m.size > `SK_PAGE_2M) begin
      t5_size = `SK_PAGE_2M;
      t5_ppn  = st[5].m.ppn | (st[5].addr[`SK_PA_W-1:12] & ((40'd1 << (st[5].m.size - 12)) - 1) &
                               ~40'h1ff);
    end else begin
      t5_size = st[5].m.size;
      t5_ppn  = st[5].m.ppn;
    end
  end

endmodule
