`include "sk_defs.vh"

module sk_tlb_iotlb #(
    parameter SET_W = 8,
    parameter KIND_W = 2,
    parameter TAG_VPN_W = `SK_VPN_W - SET_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   fill_start,
    input  wire                   fill_large,
    input  wire [      SET_W-1:0] fill_set,
    input  wire                   read_enable,
    input  wire [      SET_W-1:0] read_set_small,
    input  wire [      SET_W-1:0] read_set_large,
    input  wire                   write_enable,
    input  wire [  `SK_DOM_W-1:0] write_domain,
    input  wire [`SK_PASID_W-1:0] write_pasid,
    input  wire [     KIND_W-1:0] write_kind,
    input  wire [  TAG_VPN_W-1:0] write_vpn_high,
    input  wire [  `SK_PPN_W-1:0] write_ppn,
    input  wire                   write_r,
    input  wire                   write_w,
    input  wire                   fill_keep,
    input  wire                   look_enable,
    input  wire [  `SK_DOM_W-1:0] look_domain,
    input  wire [`SK_PASID_W-1:0] look_pasid,
    input  wire [     KIND_W-1:0] look_kind,
    input  wire [  `SK_VPN_W-1:0] look_vpn,
    input  wire                   scan_enable,
    input  wire [  `SK_DOM_W-1:0] scan_domain,
    input  wire [`SK_PASID_W-1:0] scan_pasid,
    input  wire                   scan_all_pasid,
    input  wire                   scan_stage2,
    input  wire                   scan_all_addr,
    input  wire [  `SK_VPN_W-1:0] scan_vpn,
    input  wire [  `SK_VPN_W-1:0] scan_mask,
    output wire                   hit,
    output wire [  `SK_PPN_W-1:0] hit_ppn,
    output wire [ `SK_SIZE_W-1:0] hit_size,
    output wire                   hit_r,
    output wire                   hit_w
);

  localparam SETS = 1 << SET_W;
  localparam WAYS = 4;
  localparam WAY_W = 2;
  localparam WORD_W = 128;
  localparam SMALL_SHIFT = SET_W;
  localparam LARGE_SHIFT = SET_W + `SK_PAGE_2M - `SK_PAGE_4K;
  localparam LARGE_LOW_W = `SK_PAGE_2M - `SK_PAGE_4K;
  localparam KIND_S2_ONLY = 2'b01;
  localparam KIND_NESTED = 2'b11;

  // ram word
  localparam DOM_LO = 0;
  localparam PASID_LO = DOM_LO + `SK_DOM_W;
  localparam KIND_LO = PASID_LO + `SK_PASID_W;
  localparam VPN_LO = KIND_LO + KIND_W;
  localparam PPN_LO = VPN_LO + TAG_VPN_W;
  localparam R_BIT = PPN_LO + `SK_PPN_W;
  localparam W_BIT = R_BIT + 1;
  localparam USED_W = W_BIT + 1;

  integer set_index;

  // valid bits and round-robin pointers, small pages then large pages
  reg [WAYS-1:0] valid_small_reg[0:SETS-1];
  reg [WAYS-1:0] valid_large_reg[0:SETS-1];
  reg [WAY_W-1:0] turn_small_reg[0:SETS-1];
  reg [WAY_W-1:0] turn_large_reg[0:SETS-1];

  // fills in cycles 2 to 4
  reg fill2_reg, fill3_reg, fill4_reg;
  reg large2_reg, large3_reg, large4_reg;
  reg [SET_W-1:0] set2_reg, set3_reg, set4_reg;
  reg [WAY_W-1:0] way2_reg, way3_reg, way4_reg;
  reg wrote3_reg, wrote4_reg;

  // lookups and scan steps in cycles 3 and 4
  reg read3_reg;
  reg [SET_W-1:0] set_small3_reg, set_small4_reg;
  reg [SET_W-1:0] set_large3_reg, set_large4_reg;

  `include "tlb/sk_tlb_hash.vh"

  // victim: first free way, else the set's turn
  wire [WAYS-1:0] row = fill_large ? valid_large_reg[fill_set] : valid_small_reg[fill_set];
  wire [WAY_W-1:0] turn = fill_large ? turn_large_reg[fill_set] : turn_small_reg[fill_set];
  wire [WAYS-1:0] pending2 = (fill2_reg && (large2_reg == fill_large) && (set2_reg == fill_set)) ?
      ({{(WAYS - 1) {1'b0}}, 1'b1} << way2_reg) : {WAYS{1'b0}};
  wire [WAYS-1:0] pending3 = (fill3_reg && (large3_reg == fill_large) && (set3_reg == fill_set)) ?
      ({{(WAYS - 1) {1'b0}}, 1'b1} << way3_reg) : {WAYS{1'b0}};
  wire [WAYS-1:0] pending4 = (fill4_reg && (large4_reg == fill_large) && (set4_reg == fill_set)) ?
      ({{(WAYS - 1) {1'b0}}, 1'b1} << way4_reg) : {WAYS{1'b0}};
  wire [WAYS-1:0] taken = row | pending2 | pending3 | pending4;
  wire set_full = &taken;
  reg [WAY_W-1:0] victim;

  always @(*) begin
    victim = turn;
    if (!taken[3]) victim = 2'd3;
    if (!taken[2]) victim = 2'd2;
    if (!taken[1]) victim = 2'd1;
    if (!taken[0]) victim = 2'd0;
  end

  // fill stages
  always @(posedge clk) begin
    if (!rst_n) begin
      fill2_reg  <= 1'b0;
      fill3_reg  <= 1'b0;
      fill4_reg  <= 1'b0;
      wrote3_reg <= 1'b0;
      wrote4_reg <= 1'b0;
      read3_reg  <= 1'b0;
    end else begin
      fill2_reg  <= fill_start;
      fill3_reg  <= fill2_reg;
      fill4_reg  <= fill3_reg;
      wrote3_reg <= fill2_reg && write_enable;
      wrote4_reg <= wrote3_reg;
      read3_reg  <= read_enable;
    end
  end

  always @(posedge clk) begin
    large2_reg     <= fill_large;
    set2_reg       <= fill_set;
    way2_reg       <= victim;
    large3_reg     <= large2_reg;
    set3_reg       <= set2_reg;
    way3_reg       <= way2_reg;
    large4_reg     <= large3_reg;
    set4_reg       <= set3_reg;
    way4_reg       <= way3_reg;
    set_small3_reg <= read_set_small;
    set_large3_reg <= read_set_large;
    set_small4_reg <= set_small3_reg;
    set_large4_reg <= set_large3_reg;
  end

  // ram words
  wire [TAG_VPN_W-1:0] write_tag_vpn = large2_reg ?
      {{(LARGE_SHIFT - SMALL_SHIFT) {1'b0}}, write_vpn_high[TAG_VPN_W-1:LARGE_SHIFT-SMALL_SHIFT]} :
      write_vpn_high;
  wire [WORD_W-1:0] write_word = {
    {(WORD_W - USED_W) {1'b0}},
    write_w,
    write_r,
    write_ppn,
    write_tag_vpn,
    write_kind,
    write_pasid,
    write_domain
  };

  wire [`SK_VPN_W-1:0] large_scan_mask = scan_mask & {{(`SK_VPN_W - LARGE_LOW_W) {1'b1}},
                                                       {LARGE_LOW_W{1'b0}}};
  wire [TAG_VPN_W-1:0] look_small_vpn = look_vpn[`SK_VPN_W-1:SMALL_SHIFT];
  wire [TAG_VPN_W-1:0] look_large_vpn = {
    {(LARGE_SHIFT - SMALL_SHIFT) {1'b0}}, look_vpn[`SK_VPN_W-1:LARGE_SHIFT]
  };
  wire [WAYS-1:0] row_small = valid_small_reg[set_small4_reg];
  wire [WAYS-1:0] row_large = valid_large_reg[set_large4_reg];
  wire [WAYS-1:0] hit_small;
  wire [WAYS-1:0] hit_large;
  wire [WAYS-1:0] clear_small;
  wire [WAYS-1:0] clear_large;
  wire [`SK_PPN_W-1:0] ppn_small[0:WAYS-1];
  wire [`SK_PPN_W-1:0] ppn_large[0:WAYS-1];
  wire [WAYS-1:0] r_small;
  wire [WAYS-1:0] r_large;
  wire [WAYS-1:0] w_small;
  wire [WAYS-1:0] w_large;

  genvar way;
  generate
    for (way = 0; way < WAYS; way = way + 1) begin : g_way
      wire small_we = write_enable && !large2_reg && (way2_reg == way);
      wire large_we = write_enable && large2_reg && (way2_reg == way);
      /* verilator lint_off UNUSEDSIGNAL */
      // pad bits above the entry are written as zero and never read
      wire [WORD_W-1:0] small_rdata;
      wire [WORD_W-1:0] large_rdata;
      /* verilator lint_on UNUSEDSIGNAL */
      reg [USED_W-1:0] small_reg;
      reg [USED_W-1:0] large_reg;

      sk_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (WORD_W),
          .ADDR_W(SET_W)
      ) u_small (
          .clk  (clk),
          .en   (read_enable || small_we),
          .we   (small_we),
          .addr (read_set_small),
          .wdata(write_word),
          .rdata(small_rdata)
      );

      sk_ram_sp #(
          .DEPTH (SETS),
          .WIDTH (WORD_W),
          .ADDR_W(SET_W)
      ) u_large (
          .clk  (clk),
          .en   (read_enable || large_we),
          .we   (large_we),
          .addr (read_set_large),
          .wdata(write_word),
          .rdata(large_rdata)
      );

      // cycle 3: ram read
      always @(posedge clk) begin
        if (read3_reg) begin
          small_reg <= small_rdata[USED_W-1:0];
          large_reg <= large_rdata[USED_W-1:0];
        end
      end

      // cycle 4: tag compare
      wire [`SK_DOM_W-1:0] small_domain = small_reg[DOM_LO+:`SK_DOM_W];
      wire [`SK_PASID_W-1:0] small_pasid = small_reg[PASID_LO+:`SK_PASID_W];
      wire [KIND_W-1:0] small_kind = small_reg[KIND_LO+:KIND_W];
      wire [TAG_VPN_W-1:0] small_tag_vpn = small_reg[VPN_LO+:TAG_VPN_W];
      wire [`SK_DOM_W-1:0] large_domain = large_reg[DOM_LO+:`SK_DOM_W];
      wire [`SK_PASID_W-1:0] large_pasid = large_reg[PASID_LO+:`SK_PASID_W];
      wire [KIND_W-1:0] large_kind = large_reg[KIND_LO+:KIND_W];
      wire [TAG_VPN_W-1:0] large_tag_vpn = large_reg[VPN_LO+:TAG_VPN_W];

      // full vpn of each entry, with the set bits recovered through the domain hash
      wire [`SK_VPN_W-1:0] small_vpn = {
        small_tag_vpn, set_small4_reg ^ domain_spread(small_domain)
      };
      wire [`SK_VPN_W-1:0] large_vpn = {
        large_tag_vpn[TAG_VPN_W-(LARGE_SHIFT-SMALL_SHIFT)-1:0],
        set_large4_reg ^ domain_spread(large_domain),
        {LARGE_LOW_W{1'b0}}
      };

      assign hit_small[way] = look_enable && row_small[way] && (small_domain == look_domain)
          && (small_pasid == look_pasid) && (small_kind == look_kind)
          && (small_tag_vpn == look_small_vpn);
      assign hit_large[way] = look_enable && row_large[way] && (large_domain == look_domain)
          && (large_pasid == look_pasid) && (large_kind == look_kind)
          && (large_tag_vpn == look_large_vpn);
      // invalidation rule
      wire small_overlap = scan_all_addr || (((small_vpn ^ scan_vpn) & scan_mask) == 0);
      wire large_overlap = scan_all_addr || (((large_vpn ^ scan_vpn) & large_scan_mask) == 0);
      wire small_rule = scan_stage2 ?
          ((small_kind == KIND_NESTED) || ((small_kind == KIND_S2_ONLY) && small_overlap)) :
          (small_kind[KIND_W-1] && small_overlap && (scan_all_pasid || (small_pasid == scan_pasid)));
      wire large_rule = scan_stage2 ?
          ((large_kind == KIND_NESTED) || ((large_kind == KIND_S2_ONLY) && large_overlap)) :
          (large_kind[KIND_W-1] && large_overlap && (scan_all_pasid || (large_pasid == scan_pasid)));

      assign clear_small[way] = scan_enable && row_small[way] && (small_domain == scan_domain)
          && small_rule;
      assign clear_large[way] = scan_enable && row_large[way] && (large_domain == scan_domain)
          && large_rule;

      assign ppn_small[way] = small_reg[PPN_LO+:`SK_PPN_W];
      assign ppn_large[way] = large_reg[PPN_LO+:`SK_PPN_W];
      assign r_small[way] = small_reg[R_BIT];
      assign r_large[way] = large_reg[R_BIT];
      assign w_small[way] = small_reg[W_BIT];
      assign w_large[way] = large_reg[W_BIT];
    end
  endgenerate

  // small pages win over large ones, lower ways first
  wire [2*WAYS-1:0] hits = {hit_large, hit_small};
  wire [2*WAYS-1:0] first_hit = hits & (~hits + 1'b1);
  reg [`SK_PPN_W-1:0] select_ppn;
  reg select_r;
  reg select_w;
  integer w;

  always @(*) begin
    select_ppn = {`SK_PPN_W{1'b0}};
    select_r   = 1'b0;
    select_w   = 1'b0;
    for (w = 0; w < WAYS; w = w + 1) begin
      select_ppn = select_ppn | ({`SK_PPN_W{first_hit[w]}} & ppn_small[w])
          | ({`SK_PPN_W{first_hit[WAYS+w]}} & ppn_large[w]);
      select_r = select_r | (first_hit[w] & r_small[w]) | (first_hit[WAYS+w] & r_large[w]);
      select_w = select_w | (first_hit[w] & w_small[w]) | (first_hit[WAYS+w] & w_large[w]);
    end
  end

  // cycle 5 result
  reg hit5_reg;
  reg large5_reg;
  reg [`SK_PPN_W-1:0] ppn5_reg;
  reg r5_reg;
  reg w5_reg;
  reg [LARGE_LOW_W-1:0] low5_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit5_reg <= 1'b0;
    end else begin
      hit5_reg <= |hits;
    end
  end

  always @(posedge clk) begin
    large5_reg <= ~|hit_small;
    ppn5_reg   <= select_ppn;
    r5_reg     <= select_r;
    w5_reg     <= select_w;
    low5_reg   <= look_vpn[LARGE_LOW_W-1:0];
  end

  assign hit = hit5_reg;
  assign hit_ppn = large5_reg ? {ppn5_reg[`SK_PPN_W-1:LARGE_LOW_W], low5_reg} : ppn5_reg;
  assign hit_size = large5_reg ? `SK_PAGE_2M : `SK_PAGE_4K;
  assign hit_r = r5_reg;
  assign hit_w = w5_reg;

  // valid bits change at the end of cycle 4 only, the stage at which lookups read them
  always @(posedge clk) begin
    if (!rst_n) begin
      for (set_index = 0; set_index < SETS; set_index = set_index + 1) begin
        valid_small_reg[set_index] <= {WAYS{1'b0}};
        valid_large_reg[set_index] <= {WAYS{1'b0}};
        turn_small_reg[set_index]  <= {WAY_W{1'b0}};
        turn_large_reg[set_index]  <= {WAY_W{1'b0}};
      end
    end else begin
      if (scan_enable) begin
        valid_small_reg[set_small4_reg] <= row_small & ~clear_small;
        valid_large_reg[set_large4_reg] <= row_large & ~clear_large;
      end
      // a fill dropped after its ram write leaves the way empty
      if (fill4_reg && wrote4_reg) begin
        if (large4_reg) begin
          valid_large_reg[set4_reg][way4_reg] <= fill_keep;
        end else begin
          valid_small_reg[set4_reg][way4_reg] <= fill_keep;
        end
      end
      if (fill_start && set_full) begin
        if (fill_large) begin
          turn_large_reg[fill_set] <= turn + 1'b1;
        end else begin
          turn_small_reg[fill_set] <= turn + 1'b1;
        end
      end
    end
  end

endmodule
