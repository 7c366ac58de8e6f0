`include "sk_defs.vh"

module sk_tlb_micro #(
    parameter KIND_W = 2,
    parameter SPAN_W = 27
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [  `SK_VPN_W-1:0] look_vpn,
    input  wire [`SK_PASID_W-1:0] look_pasid,
    input  wire                   look_enable,
    input  wire [  `SK_DOM_W-1:0] look_domain,
    input  wire [     KIND_W-1:0] look_kind,
    input  wire [     SPAN_W-1:0] select_vpn,
    output wire                   hit,
    output wire [  `SK_PPN_W-1:0] hit_ppn,
    output wire [ `SK_SIZE_W-1:0] hit_size,
    output wire                   hit_r,
    output wire                   hit_w,
    input  wire                   write_valid,
    input  wire [  `SK_VPN_W-1:0] write_vpn,
    input  wire [ `SK_SIZE_W-1:0] write_size,
    input  wire [     SPAN_W-1:0] write_mask,
    input  wire [`SK_PASID_W-1:0] write_pasid,
    input  wire [  `SK_DOM_W-1:0] write_domain,
    input  wire [     KIND_W-1:0] write_kind,
    input  wire [  `SK_PPN_W-1:0] write_ppn,
    input  wire                   write_r,
    input  wire                   write_w,
    input  wire                   clear_valid,
    input  wire [  `SK_DOM_W-1:0] clear_domain,
    input  wire [`SK_PASID_W-1:0] clear_pasid,
    input  wire                   clear_all_pasid,
    input  wire                   clear_stage2,
    input  wire                   clear_all_addr,
    input  wire [  `SK_VPN_W-1:0] clear_vpn,
    input  wire [  `SK_VPN_W-1:0] clear_mask
);

  localparam ENTRIES = 32;
  localparam INDEX_W = 5;
  localparam HIGH_W = `SK_VPN_W - SPAN_W;
  localparam KIND_S2_ONLY = 2'b01;
  localparam KIND_NESTED = 2'b11;

  // entries
  reg     [    ENTRIES-1:0] valid_reg;
  reg     [  `SK_VPN_W-1:0] vpn_reg    [0:ENTRIES-1];
  reg     [     SPAN_W-1:0] mask_reg   [0:ENTRIES-1];
  reg     [ `SK_SIZE_W-1:0] size_reg   [0:ENTRIES-1];
  reg     [`SK_PASID_W-1:0] pasid_reg  [0:ENTRIES-1];
  reg     [  `SK_DOM_W-1:0] domain_reg [0:ENTRIES-1];
  reg     [     KIND_W-1:0] kind_reg   [0:ENTRIES-1];
  reg     [  `SK_PPN_W-1:0] ppn_reg    [0:ENTRIES-1];
  reg     [    ENTRIES-1:0] r_reg;
  reg     [    ENTRIES-1:0] w_reg;
  reg     [    INDEX_W-1:0] victim_reg;

  reg     [    ENTRIES-1:0] match_reg;
  reg     [    ENTRIES-1:0] hit_reg;

  reg     [    ENTRIES-1:0] match_next;
  reg     [    ENTRIES-1:0] hit_next;
  reg     [    ENTRIES-1:0] clear_vec;
  wire    [    ENTRIES-1:0] write_vec;
  wire    [    ENTRIES-1:0] change_vec;

  integer                   entry;

  // cycle 1: address and pasid
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      match_next[entry] = (((look_vpn ^ vpn_reg[entry]) & {{HIGH_W{1'b1}}, mask_reg[entry]}) == 0)
          && (look_pasid == pasid_reg[entry]);
    end
  end

  // cycle 2: domain and kind
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      hit_next[entry] = look_enable && match_reg[entry] && valid_reg[entry]
          && (look_domain == domain_reg[entry]) && (look_kind == kind_reg[entry]);
    end
  end

  // invalidation match
  always @(*) begin
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      clear_vec[entry] = clear_valid && valid_reg[entry] && (clear_domain == domain_reg[entry])
          && (clear_stage2 ? ((kind_reg[entry] == KIND_NESTED)
                              || ((kind_reg[entry] == KIND_S2_ONLY)
                                  && (clear_all_addr
                                      || (((clear_vpn ^ vpn_reg[entry]) & clear_mask
                                           & {{HIGH_W{1'b1}}, mask_reg[entry]}) == 0))))
                           : (kind_reg[entry][1]
                              && (clear_all_pasid || (clear_pasid == pasid_reg[entry]))
                              && (clear_all_addr
                                  || (((clear_vpn ^ vpn_reg[entry]) & clear_mask
                                       & {{HIGH_W{1'b1}}, mask_reg[entry]}) == 0))));
    end
  end

  assign write_vec = write_valid ? ({{(ENTRIES - 1) {1'b0}}, 1'b1} << victim_reg) : {ENTRIES{1'b0}};
  assign change_vec = write_vec | clear_vec;

  // a lookup that compared against an entry rewritten or cleared since then loses that hit,
  // so it never selects data of another page and falls back on the iotlb
  always @(posedge clk) begin
    if (!rst_n) begin
      match_reg <= {ENTRIES{1'b0}};
      hit_reg   <= {ENTRIES{1'b0}};
    end else begin
      match_reg <= match_next & ~change_vec;
      hit_reg   <= hit_next & ~change_vec;
    end
  end

  // cycle 3: first hit wins
  wire [ENTRIES-1:0] first_hit;

  sk_lowest_one #(
      .N(ENTRIES)
  ) u_first_hit (
      .bits  (hit_reg),
      .lowest(first_hit)
  );

  reg [`SK_PPN_W-1:0] select_ppn;
  reg [SPAN_W-1:0] select_mask;
  reg [`SK_SIZE_W-1:0] select_size;
  reg select_r;
  reg select_w;

  always @(*) begin
    select_ppn  = {`SK_PPN_W{1'b0}};
    select_mask = {SPAN_W{1'b0}};
    select_size = {`SK_SIZE_W{1'b0}};
    select_r    = 1'b0;
    select_w    = 1'b0;
    for (entry = 0; entry < ENTRIES; entry = entry + 1) begin
      select_ppn  = select_ppn | ({`SK_PPN_W{first_hit[entry]}} & ppn_reg[entry]);
      select_mask = select_mask | ({SPAN_W{first_hit[entry]}} & mask_reg[entry]);
      select_size = select_size | ({`SK_SIZE_W{first_hit[entry]}} & size_reg[entry]);
      select_r    = select_r | (first_hit[entry] & r_reg[entry]);
      select_w    = select_w | (first_hit[entry] & w_reg[entry]);
    end
  end

  // page number of the request's own 4 KiB page
  assign hit = |hit_reg;
  assign hit_ppn = {
    select_ppn[`SK_PPN_W-1:SPAN_W],
    (select_ppn[SPAN_W-1:0] & select_mask) | (select_vpn[SPAN_W-1:0] & ~select_mask)
  };
  assign hit_size = select_size;
  assign hit_r = select_r;
  assign hit_w = select_w;

  // valid bits and victim
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else begin
      valid_reg <= (valid_reg & ~clear_vec) | write_vec;
      if (write_valid) begin
        victim_reg <= victim_reg + 1'b1;
      end
    end
  end

  // entry fields
  always @(posedge clk) begin
    if (write_valid) begin
      vpn_reg[victim_reg]    <= write_vpn;
      mask_reg[victim_reg]   <= write_mask;
      size_reg[victim_reg]   <= write_size;
      pasid_reg[victim_reg]  <= write_pasid;
      domain_reg[victim_reg] <= write_domain;
      kind_reg[victim_reg]   <= write_kind;
      ppn_reg[victim_reg]    <= write_ppn;
      r_reg[victim_reg]      <= write_r;
      w_reg[victim_reg]      <= write_w;
    end
  end

endmodule
