`include "sk_defs.vh"

module sk_tlb_inv #(
    parameter SET_W = 8
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   inv_valid,
    input  wire [  `SK_INV_W-1:0] inv_type,
    input  wire [  `SK_DOM_W-1:0] inv_domain,
    input  wire [      SET_W-1:0] inv_spread,
    input  wire [`SK_PASID_W-1:0] inv_pasid,
    input  wire                   inv_all_pasid,
    input  wire                   inv_stage2,
    input  wire                   inv_all_addr,
    input  wire [  `SK_VPN_W-1:0] inv_vpn,
    input  wire [ `SK_SIZE_W-1:0] inv_size,
    output wire                   inv_done,
    input  wire                   scan_grant,
    output wire                   scan_pending,
    output wire                   scan_last,
    output wire [      SET_W-1:0] scan_set_small,
    output wire [      SET_W-1:0] scan_set_large,
    output wire                   micro_clear,
    output wire [  `SK_DOM_W-1:0] range_domain,
    output wire [`SK_PASID_W-1:0] range_pasid,
    output wire                   range_all_pasid,
    output wire                   range_stage2,
    output wire                   range_all_addr,
    output wire [  `SK_VPN_W-1:0] range_vpn,
    output wire [  `SK_VPN_W-1:0] range_mask
);

  localparam STATE_W = 2;
  localparam STATE_IDLE = 2'd0;
  localparam STATE_SCAN = 2'd1;
  localparam STATE_DRAIN = 2'd2;
  localparam STATE_HOLD = 2'd3;
  localparam integer PAGE_BASE = {26'd0, `SK_PAGE_4K};
  localparam integer LARGE_SHIFT = {26'd0, `SK_PAGE_2M - `SK_PAGE_4K};
  // the last scan step clears its valid bits at the end of cycle 4, and done follows in cycle 5
  localparam DRAIN_CYCLES = 3;

  reg [STATE_W-1:0] state_reg;
  reg [SET_W-1:0] step_reg;
  reg clear_reg;
  reg done_reg;
  reg [DRAIN_CYCLES-1:0] drain_reg;

  reg [`SK_DOM_W-1:0] domain_reg;
  reg [SET_W-1:0] spread_reg;
  reg [`SK_PASID_W-1:0] pasid_reg;
  reg all_pasid_reg;
  reg stage2_reg;
  reg all_addr_reg;
  reg [`SK_VPN_W-1:0] vpn_reg;
  reg [`SK_VPN_W-1:0] mask_reg;
  reg [SET_W-1:0] span_small_reg;
  reg [SET_W-1:0] span_large_reg;

  // ones where the range compares its vpn
  function [`SK_VPN_W-1:0] range_bits;
    input [`SK_SIZE_W-1:0] size;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < `SK_VPN_W; bit_index = bit_index + 1) begin
        range_bits[bit_index] = (bit_index + PAGE_BASE) >= size;
      end
    end
  endfunction

  // low set bits that the range spans in an array of pages of 2^shift 4 KiB pages
  function [SET_W-1:0] set_span;
    input [`SK_SIZE_W-1:0] size;
    input integer shift;
    integer bit_index;
    begin
      for (bit_index = 0; bit_index < SET_W; bit_index = bit_index + 1) begin
        set_span[bit_index] = (bit_index + shift + PAGE_BASE) < size;
      end
    end
  endfunction

  wire whole = inv_all_addr || inv_stage2;
  wire start = (state_reg == STATE_IDLE) && inv_valid;
  wire pages = inv_type == `SK_INV_PAGES;

  assign scan_pending = state_reg == STATE_SCAN;
  assign scan_last = (step_reg & span_small_reg) == span_small_reg;
  assign scan_set_small = (((vpn_reg[SET_W-1:0] ^ spread_reg) & ~span_small_reg)
                           | (step_reg & span_small_reg));
  assign scan_set_large = (((vpn_reg[LARGE_SHIFT+:SET_W] ^ spread_reg)
                            & ~span_large_reg) | (step_reg & span_large_reg));

  // stage-2 invalidations clear nested entries at any address, so they scan every set
  always @(posedge clk) begin
    if (start) begin
      domain_reg     <= inv_domain;
      spread_reg     <= inv_spread;
      pasid_reg      <= inv_pasid;
      all_pasid_reg  <= inv_all_pasid;
      stage2_reg     <= inv_stage2;
      all_addr_reg   <= inv_all_addr;
      vpn_reg        <= inv_vpn;
      mask_reg       <= range_bits(inv_size);
      span_small_reg <= whole ? {SET_W{1'b1}} : set_span(inv_size, 0);
      span_large_reg <= whole ? {SET_W{1'b1}} : set_span(inv_size, LARGE_SHIFT);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= STATE_IDLE;
      step_reg  <= {SET_W{1'b0}};
      clear_reg <= 1'b0;
      done_reg  <= 1'b0;
      drain_reg <= {DRAIN_CYCLES{1'b0}};
    end else begin
      clear_reg <= start && pages;
      done_reg  <= (start && !pages) || drain_reg[DRAIN_CYCLES-1];
      drain_reg <= {drain_reg[DRAIN_CYCLES-2:0], scan_grant && scan_last && scan_pending};
      case (state_reg)
        STATE_IDLE: begin
          step_reg <= {SET_W{1'b0}};
          if (inv_valid) begin
            state_reg <= pages ? STATE_SCAN : STATE_HOLD;
          end
        end
        STATE_SCAN: begin
          if (scan_grant) begin
            step_reg <= step_reg + 1'b1;
            if (scan_last) begin
              state_reg <= STATE_DRAIN;
            end
          end
        end
        STATE_DRAIN: begin
          if (drain_reg[DRAIN_CYCLES-1]) begin
            state_reg <= STATE_HOLD;
          end
        end
        default: begin
          if (!inv_valid) begin
            state_reg <= STATE_IDLE;
          end
        end
      endcase
    end
  end

  assign inv_done        = done_reg;
  assign micro_clear     = clear_reg;
  assign range_domain    = domain_reg;
  assign range_pasid     = pasid_reg;
  assign range_all_pasid = all_pasid_reg;
  assign range_stage2    = stage2_reg;
  assign range_all_addr  = all_addr_reg;
  assign range_vpn       = vpn_reg;
  assign range_mask      = mask_reg;

endmodule
