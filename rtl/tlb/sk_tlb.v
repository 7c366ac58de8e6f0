`include "sk_defs.vh"

module sk_tlb (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [    `SK_OP_W-1:0] p1_op,
    input  wire                    p1_pasid_valid,
    input  wire [ `SK_PASID_W-1:0] p1_pasid,
    /* verilator lint_off UNUSEDSIGNAL */
    // the byte offset within a 4 KiB page plays no part in a lookup
    input  wire [    `SK_VA_W-1:0] p1_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    mnt_valid,
    output wire                    mnt_scan,
    input  wire                    c2_hit,
    input  wire                    c2_stale,
    input  wire [    `SK_ST_W-1:0] c2_status,
    input  wire [   `SK_DOM_W-1:0] c2_domain,
    input  wire [  `SK_MODE_W-1:0] c2_mode,
    output wire                    t3_hit,
    output wire [   `SK_PPN_W-1:0] t3_ppn,
    output wire [  `SK_SIZE_W-1:0] t3_size,
    output wire                    t3_r,
    output wire                    t3_w,
    output wire                    t5_hit,
    output wire [   `SK_PPN_W-1:0] t5_ppn,
    output wire [  `SK_SIZE_W-1:0] t5_size,
    output wire                    t5_r,
    output wire                    t5_w,
    input  wire                    fl_valid,
    output wire                    fl_ready,
    input  wire [`SK_WALKER_W-1:0] fl_walker,
    input  wire [   `SK_DOM_W-1:0] fl_domain,
    input  wire [ `SK_PASID_W-1:0] fl_pasid,
    input  wire                    fl_s1,
    input  wire                    fl_s2,
    input  wire [   `SK_VPN_W-1:0] fl_vpn,
    input  wire [  `SK_SIZE_W-1:0] fl_size,
    input  wire [   `SK_PPN_W-1:0] fl_ppn,
    input  wire                    fl_r,
    input  wire                    fl_w,
    output wire                    fp_valid,
    output wire [`SK_WALKER_W-1:0] fp_walker,
    input  wire                    inv_valid,
    input  wire [   `SK_INV_W-1:0] inv_type,
    input  wire [   `SK_DOM_W-1:0] inv_domain,
    input  wire [ `SK_PASID_W-1:0] inv_pasid,
    input  wire                    inv_all_pasid,
    input  wire                    inv_stage2,
    input  wire                    inv_all_addr,
    input  wire [   `SK_VPN_W-1:0] inv_vpn,
    input  wire [  `SK_SIZE_W-1:0] inv_size,
    output wire                    inv_done
);

  localparam SET_W = 8;
  localparam KIND_W = 2;
  localparam LARGE_SHIFT = `SK_PAGE_2M - `SK_PAGE_4K;
  localparam SPAN_W = `SK_PAGE_512G - `SK_PAGE_4K;
  localparam integer PAGE_BASE = {26'd0, `SK_PAGE_4K};
  // tag kind {s1, s2}
  localparam KIND_S2_ONLY = 2'b01;
  localparam KIND_S1_ONLY = 2'b10;
  localparam KIND_NESTED = 2'b11;

  // ones where a page of this size takes its frame bits from the entry
  function [SPAN_W-1:0] span_mask;
    input [`SK_SIZE_W-1:0] size;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < SPAN_W; bit_index = bit_index + 1) begin
        span_mask[bit_index] = (bit_index + PAGE_BASE) >= size;
      end
    end
  endfunction

  wire                    scan_pending;
  wire                    scan_last;
  wire [       SET_W-1:0] scan_set_small;
  wire [       SET_W-1:0] scan_set_large;
  wire                    micro_clear;
  wire [   `SK_DOM_W-1:0] range_domain;
  wire [ `SK_PASID_W-1:0] range_pasid;
  wire                    range_all_pasid;
  wire                    range_stage2;
  wire                    range_all_addr;
  wire [   `SK_VPN_W-1:0] range_vpn;
  wire [   `SK_VPN_W-1:0] range_mask;

  // fill holding register
  reg                     hold_valid_reg;
  reg                     hold_stale_reg;
  reg  [`SK_WALKER_W-1:0] hold_walker_reg;
  reg  [   `SK_DOM_W-1:0] hold_domain_reg;
  reg  [ `SK_PASID_W-1:0] hold_pasid_reg;
  reg  [      KIND_W-1:0] hold_kind_reg;
  reg  [   `SK_VPN_W-1:0] hold_vpn_reg;
  reg  [  `SK_SIZE_W-1:0] hold_size_reg;
  reg  [   `SK_PPN_W-1:0] hold_ppn_reg;
  reg                     hold_r_reg;
  reg                     hold_w_reg;

  // pipeline stages 2 to 5
  reg [`SK_OP_W-1:0] op2_reg, op3_reg, op4_reg, op5_reg;
  reg stale2_reg, stale3_reg, stale4_reg, stale5_reg;
  reg lookup_ok3_reg, lookup_ok4_reg;
  reg micro_hit4_reg, micro_hit5_reg;
  reg [`SK_VPN_W-1:0] vpn2_reg, vpn3_reg, vpn4_reg, vpn5_reg;
  reg [`SK_PASID_W-1:0] pasid2_reg, pasid3_reg, pasid4_reg, pasid5_reg;
  reg [`SK_DOM_W-1:0] domain2_reg, domain3_reg, domain4_reg, domain5_reg;
  reg [KIND_W-1:0] kind2_reg, kind3_reg, kind4_reg, kind5_reg;
  reg [SET_W-1:0] set_small2_reg, set_large2_reg;
  reg [`SK_SIZE_W-1:0] size2_reg, size3_reg, size4_reg, size5_reg;
  reg [`SK_PPN_W-1:0] ppn2_reg, ppn3_reg, ppn4_reg, ppn5_reg;
  reg r2_reg, r3_reg, r4_reg, r5_reg;
  reg w2_reg, w3_reg, w4_reg, w5_reg;
  reg [`SK_WALKER_W-1:0] walker2_reg, walker3_reg, walker4_reg;

  reg fp_valid_reg;
  reg [`SK_WALKER_W-1:0] fp_walker_reg;

  // maintenance requests and grants
  wire fill_grant = (p1_op == `SK_OP_FILL) && hold_valid_reg;
  wire scan_grant = (p1_op == `SK_OP_SCAN) && scan_pending;
  wire fill_request = hold_valid_reg && !hold_stale_reg && !inv_valid && !fill_grant;
  wire scan_request = scan_pending && !(scan_grant && scan_last);
  wire fill_in_4 = op4_reg == `SK_OP_FILL;

  // a stale fill that waits leaves at once, unless fp is taken by a fill in cycle 4
  wire hold_drop = hold_valid_reg && !fill_grant && (hold_stale_reg || inv_valid) && !fill_in_4;
  wire fill_accept = fl_valid && fl_ready;

  // the request falls in the grant cycle itself, so the arbiter never grants it twice
  assign mnt_valid = fill_request || scan_request;
  assign mnt_scan  = scan_request && !fill_request;
  assign fl_ready  = rst_n && !hold_valid_reg;
  assign fp_valid  = fp_valid_reg;
  assign fp_walker = fp_walker_reg;

  wire [`SK_SIZE_W-1:0] fill_size = (fl_size < `SK_PAGE_4K) ? `SK_PAGE_4K :
      (fl_size > `SK_PAGE_512G) ? `SK_PAGE_512G : fl_size;

  always @(posedge clk) begin
    if (!rst_n) begin
      hold_valid_reg <= 1'b0;
      hold_stale_reg <= 1'b0;
    end else if (fill_accept) begin
      hold_valid_reg <= 1'b1;
      hold_stale_reg <= inv_valid;
    end else if (fill_grant || hold_drop) begin
      hold_valid_reg <= 1'b0;
      hold_stale_reg <= 1'b0;
    end else if (inv_valid) begin
      hold_stale_reg <= hold_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fill_accept) begin
      hold_walker_reg <= fl_walker;
      hold_domain_reg <= fl_domain;
      hold_pasid_reg  <= fl_pasid;
      hold_kind_reg   <= {fl_s1, fl_s2};
      hold_vpn_reg    <= fl_vpn;
      hold_size_reg   <= fill_size;
      hold_ppn_reg    <= fl_ppn;
      hold_r_reg      <= fl_r;
      hold_w_reg      <= fl_w;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fp_valid_reg <= 1'b0;
    end else begin
      fp_valid_reg <= hold_drop || fill_in_4;
    end
  end

  always @(posedge clk) begin
    fp_walker_reg <= hold_drop ? hold_walker_reg : walker4_reg;
  end

  // cycle 1
  `include "tlb/sk_tlb_hash.vh"

  wire [SPAN_W-1:0] hold_span = span_mask(hold_size_reg);
  wire [`SK_PPN_W-1:0] hold_frame = {
    hold_ppn_reg[`SK_PPN_W-1:SPAN_W],
    (hold_ppn_reg[SPAN_W-1:0] & hold_span) | (hold_vpn_reg[SPAN_W-1:0] & ~hold_span)
  };
  wire hold_large = hold_size_reg >= `SK_PAGE_2M;
  wire [SET_W-1:0] hold_set_small = hold_vpn_reg[SET_W-1:0] ^ domain_spread(hold_domain_reg);
  wire [SET_W-1:0] hold_set_large = hold_vpn_reg[LARGE_SHIFT+:SET_W] ^ domain_spread(
      hold_domain_reg
  );
  wire p1_lookup = p1_op == `SK_OP_LOOKUP;
  wire [`SK_PASID_W-1:0] p1_key_pasid = p1_pasid_valid ? p1_pasid : {`SK_PASID_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      op2_reg    <= `SK_OP_NONE;
      stale2_reg <= 1'b0;
    end else begin
      op2_reg <= p1_lookup ? `SK_OP_LOOKUP : fill_grant ? `SK_OP_FILL :
          scan_grant ? `SK_OP_SCAN : `SK_OP_NONE;
      stale2_reg <= inv_valid;
    end
  end

  always @(posedge clk) begin
    vpn2_reg       <= fill_grant ? hold_vpn_reg : p1_addr[`SK_VA_W-1:`SK_PAGE_4K];
    pasid2_reg     <= fill_grant ? hold_pasid_reg : p1_key_pasid;
    domain2_reg    <= hold_domain_reg;
    kind2_reg      <= hold_kind_reg;
    set_small2_reg <= fill_grant ? hold_set_small : scan_set_small;
    set_large2_reg <= fill_grant ? hold_set_large : scan_set_large;
    size2_reg      <= hold_size_reg;
    ppn2_reg       <= hold_frame;
    r2_reg         <= hold_r_reg;
    w2_reg         <= hold_w_reg;
    walker2_reg    <= hold_walker_reg;
  end

  // cycle 2
  wire lookup2 = op2_reg == `SK_OP_LOOKUP;
  reg [KIND_W-1:0] mode_kind;
  reg translating;

  always @(*) begin
    mode_kind   = KIND_NESTED;
    translating = 1'b1;
    case (c2_mode)
      `SK_MODE_S2: mode_kind = KIND_S2_ONLY;
      `SK_MODE_S1: mode_kind = KIND_S1_ONLY;
      `SK_MODE_NESTED: mode_kind = KIND_NESTED;
      default: translating = 1'b0;
    endcase
  end

  wire lookup_ok2 = lookup2 && c2_hit && (c2_status == `SK_ST_OK) && translating;
  wire [`SK_DOM_W-1:0] domain2 = lookup2 ? c2_domain : domain2_reg;
  wire [KIND_W-1:0] kind2 = lookup2 ? mode_kind : kind2_reg;
  wire [SET_W-1:0] read_set_small = lookup2 ? (vpn2_reg[SET_W-1:0] ^ domain_spread(
      c2_domain
  )) : set_small2_reg;
  wire [SET_W-1:0] read_set_large = lookup2 ? (vpn2_reg[LARGE_SHIFT+:SET_W] ^ domain_spread(
      c2_domain
  )) : set_large2_reg;
  wire read_enable = lookup2 || (op2_reg == `SK_OP_SCAN);
  wire write_enable = (op2_reg == `SK_OP_FILL) && !stale2_reg && !inv_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      op3_reg        <= `SK_OP_NONE;
      op4_reg        <= `SK_OP_NONE;
      op5_reg        <= `SK_OP_NONE;
      stale3_reg     <= 1'b0;
      stale4_reg     <= 1'b0;
      stale5_reg     <= 1'b0;
      lookup_ok3_reg <= 1'b0;
      lookup_ok4_reg <= 1'b0;
      micro_hit4_reg <= 1'b0;
      micro_hit5_reg <= 1'b0;
    end else begin
      op3_reg        <= op2_reg;
      op4_reg        <= op3_reg;
      op5_reg        <= op4_reg;
      stale3_reg     <= stale2_reg || inv_valid || (lookup2 && c2_stale);
      stale4_reg     <= stale3_reg || inv_valid;
      stale5_reg     <= stale4_reg || inv_valid;
      lookup_ok3_reg <= lookup_ok2;
      lookup_ok4_reg <= lookup_ok3_reg;
      micro_hit4_reg <= t3_hit;
      micro_hit5_reg <= micro_hit4_reg;
    end
  end

  always @(posedge clk) begin
    vpn3_reg    <= vpn2_reg;
    vpn4_reg    <= vpn3_reg;
    vpn5_reg    <= vpn4_reg;
    pasid3_reg  <= pasid2_reg;
    pasid4_reg  <= pasid3_reg;
    pasid5_reg  <= pasid4_reg;
    domain3_reg <= domain2;
    domain4_reg <= domain3_reg;
    domain5_reg <= domain4_reg;
    kind3_reg   <= kind2;
    kind4_reg   <= kind3_reg;
    kind5_reg   <= kind4_reg;
    size3_reg   <= size2_reg;
    size4_reg   <= size3_reg;
    size5_reg   <= size4_reg;
    ppn3_reg    <= ppn2_reg;
    ppn4_reg    <= ppn3_reg;
    ppn5_reg    <= ppn4_reg;
    r3_reg      <= r2_reg;
    r4_reg      <= r3_reg;
    r5_reg      <= r4_reg;
    w3_reg      <= w2_reg;
    w4_reg      <= w3_reg;
    w5_reg      <= w4_reg;
    walker3_reg <= walker2_reg;
    walker4_reg <= walker3_reg;
  end

  // cycle 5: micro-tlb write from a fill with its true size, or from an iotlb hit
  wire fill_write = (op5_reg == `SK_OP_FILL) && !stale5_reg && !inv_valid;
  wire copy_write = (op5_reg == `SK_OP_LOOKUP) && t5_hit && !micro_hit5_reg && !stale5_reg
      && !inv_valid;
  wire [`SK_SIZE_W-1:0] micro_write_size = fill_write ? size5_reg : t5_size;
  wire [SPAN_W-1:0] micro_write_mask = span_mask(micro_write_size);

  sk_tlb_micro #(
      .KIND_W(KIND_W),
      .SPAN_W(SPAN_W)
  ) u_micro (
      .clk            (clk),
      .rst_n          (rst_n),
      .look_vpn       (p1_addr[`SK_VA_W-1:`SK_PAGE_4K]),
      .look_pasid     (p1_key_pasid),
      .look_enable    (lookup_ok2),
      .look_domain    (c2_domain),
      .look_kind      (mode_kind),
      .select_vpn     (vpn3_reg[SPAN_W-1:0]),
      .hit            (t3_hit),
      .hit_ppn        (t3_ppn),
      .hit_size       (t3_size),
      .hit_r          (t3_r),
      .hit_w          (t3_w),
      .write_valid    (fill_write || copy_write),
      .write_vpn      (vpn5_reg),
      .write_size     (micro_write_size),
      .write_mask     (micro_write_mask),
      .write_pasid    (pasid5_reg),
      .write_domain   (domain5_reg),
      .write_kind     (kind5_reg),
      .write_ppn      (fill_write ? ppn5_reg : t5_ppn),
      .write_r        (fill_write ? r5_reg : t5_r),
      .write_w        (fill_write ? w5_reg : t5_w),
      .clear_valid    (micro_clear),
      .clear_domain   (range_domain),
      .clear_pasid    (range_pasid),
      .clear_all_pasid(range_all_pasid),
      .clear_stage2   (range_stage2),
      .clear_all_addr (range_all_addr),
      .clear_vpn      (range_vpn),
      .clear_mask     (range_mask)
  );

  sk_tlb_iotlb #(
      .SET_W (SET_W),
      .KIND_W(KIND_W)
  ) u_iotlb (
      .clk           (clk),
      .rst_n         (rst_n),
      .fill_start    (fill_grant),
      .fill_large    (hold_large),
      .fill_set      (hold_large ? hold_set_large : hold_set_small),
      .read_enable   (read_enable),
      .read_set_small(read_set_small),
      .read_set_large(read_set_large),
      .write_enable  (write_enable),
      .write_domain  (domain2_reg),
      .write_pasid   (pasid2_reg),
      .write_kind    (kind2_reg),
      .write_vpn_high(vpn2_reg[`SK_VPN_W-1:SET_W]),
      .write_ppn     (ppn2_reg),
      .write_r       (r2_reg),
      .write_w       (w2_reg),
      .fill_keep     (fill_in_4 && !stale4_reg && !inv_valid),
      .look_enable   ((op4_reg == `SK_OP_LOOKUP) && lookup_ok4_reg),
      .look_domain   (domain4_reg),
      .look_pasid    (pasid4_reg),
      .look_kind     (kind4_reg),
      .look_vpn      (vpn4_reg),
      .scan_enable   (op4_reg == `SK_OP_SCAN),
      .scan_domain   (range_domain),
      .scan_pasid    (range_pasid),
      .scan_all_pasid(range_all_pasid),
      .scan_stage2   (range_stage2),
      .scan_all_addr (range_all_addr),
      .scan_vpn      (range_vpn),
      .scan_mask     (range_mask),
      .hit           (t5_hit),
      .hit_ppn       (t5_ppn),
      .hit_size      (t5_size),
      .hit_r         (t5_r),
      .hit_w         (t5_w)
  );

  sk_tlb_inv #(
      .SET_W(SET_W)
  ) u_inv (
      .clk            (clk),
      .rst_n          (rst_n),
      .inv_valid      (inv_valid),
      .inv_type       (inv_type),
      .inv_domain     (inv_domain),
      .inv_spread     (domain_spread(inv_domain)),
      .inv_pasid      (inv_pasid),
      .inv_all_pasid  (inv_all_pasid),
      .inv_stage2     (inv_stage2),
      .inv_all_addr   (inv_all_addr),
      .inv_vpn        (inv_vpn),
      .inv_size       (inv_size),
      .inv_done       (inv_done),
      .scan_grant     (scan_grant),
      .scan_pending   (scan_pending),
      .scan_last      (scan_last),
      .scan_set_small (scan_set_small),
      .scan_set_large (scan_set_large),
      .micro_clear    (micro_clear),
      .range_domain   (range_domain),
      .range_pasid    (range_pasid),
      .range_all_pasid(range_all_pasid),
      .range_stage2   (range_stage2),
      .range_all_addr (range_all_addr),
      .range_vpn      (range_vpn),
      .range_mask     (range_mask)
  );

endmodule
