`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_wcache #(
    parameter TAG_W = 84
) (
    input wire clk,
    input wire rst_n,

    input  wire                    probe_en,
    input  wire [`SK_WC_IDX_W-1:0] probe_idx,
    input  wire [       TAG_W-1:0] probe_tag,
    output wire                    probe_hit,
    output wire [   `SK_PPN_W-1:0] probe_ppn,
    output wire                    probe_r,
    output wire                    probe_w,

    input wire                    fill_en,
    input wire [`SK_WC_IDX_W-1:0] fill_idx,
    input wire [       TAG_W-1:0] fill_tag,
    input wire [   `SK_DOM_W-1:0] fill_domain,
    input wire                    fill_stage,
    input wire [   `SK_PPN_W-1:0] fill_ppn,
    input wire                    fill_r,
    input wire                    fill_w,

    input  wire                 hold,
    input  wire                 clear_req,
    input  wire [`SK_DOM_W-1:0] clear_domain,
    input  wire                 clear_stage2,
    output wire                 clear_ack
);

  localparam RAM_W = 128;
  localparam PPN_LO = TAG_W;
  localparam PPN_HI = TAG_W + `SK_PPN_W - 1;
  localparam R_BIT = PPN_HI + 1;
  localparam W_BIT = PPN_HI + 2;
  localparam PAD_W = RAM_W - W_BIT - 1;

  // owner copy of each entry for the clear, domain above stage
  localparam OWNER_W = `SK_DOM_W + 1;
  localparam GROUP = `SK_WC_CLEAR_GROUP;
  localparam GROUPS = `SK_WC_ENTRIES / GROUP;

  reg  [        `SK_WC_ENTRIES-1:0] valid_reg;
  reg  [        `SK_WC_ENTRIES-1:0] valid_next;
  reg  [OWNER_W*`SK_WC_ENTRIES-1:0] owner_reg;
  reg  [          `SK_WC_IDX_W-1:0] probe_idx_reg;

  // one pending fill, dropped by a newer one or an invalidation
  reg                               pend_valid_reg;
  reg  [          `SK_WC_IDX_W-1:0] pend_idx_reg;
  reg  [                 RAM_W-1:0] pend_data_reg;
  reg  [               OWNER_W-1:0] pend_owner_reg;

  // clear sequence, one group of entries a cycle
  reg                               clr_run_reg;
  reg  [                GROUPS-1:0] clr_group_reg;
  reg  [             `SK_DOM_W-1:0] clr_domain_reg;
  reg                               clr_stage2_reg;

  wire                              write_now = pend_valid_reg && !probe_en && !hold;
  wire                              ram_en = probe_en || write_now;
  wire [          `SK_WC_IDX_W-1:0] ram_addr = probe_en ? probe_idx : pend_idx_reg;
  wire [                 RAM_W-1:0] ram_rdata;

  sk_ram_sp #(
      .DEPTH (`SK_WC_ENTRIES),
      .WIDTH (RAM_W),
      .ADDR_W(`SK_WC_IDX_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (write_now),
      .addr (ram_addr),
      .wdata(pend_data_reg),
      .rdata(ram_rdata)
  );

  // compare of the current group
  reg     [  GROUP-1:0] clr_match;
  reg     [OWNER_W-1:0] clr_owner;
  integer               g;
  integer               k;

  always @(*) begin
    for (k = 0; k < GROUP; k = k + 1) begin
      clr_owner = {OWNER_W{1'b0}};
      for (g = 0; g < GROUPS; g = g + 1) begin
        clr_owner = clr_owner |
            ({OWNER_W{clr_group_reg[g]}} & owner_reg[(g*GROUP+k)*OWNER_W+:OWNER_W]);
      end
      clr_match[k] = (clr_owner[OWNER_W-1:1] == clr_domain_reg) &&
          (clr_stage2_reg || (clr_owner[0] == `SK_PTW_S1));
    end
  end

  always @(*) begin
    valid_next = valid_reg;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (k = 0; k < GROUP; k = k + 1) begin
        if (clr_run_reg && clr_group_reg[g] && clr_match[k]) begin
          valid_next[g*GROUP+k] = 1'b0;
        end
      end
    end
    if (write_now) begin
      valid_next[pend_idx_reg] = 1'b1;
    end
  end

  wire clr_last = clr_run_reg && clr_group_reg[GROUPS-1];
  wire clr_start = clear_req && !clr_run_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {`SK_WC_ENTRIES{1'b0}};
      pend_valid_reg <= 1'b0;
      clr_run_reg <= 1'b0;
      clr_group_reg <= {GROUPS{1'b0}};
    end else begin
      valid_reg <= valid_next;

      if (hold) begin
        pend_valid_reg <= 1'b0;
      end else if (fill_en) begin
        pend_valid_reg <= 1'b1;
      end else if (write_now) begin
        pend_valid_reg <= 1'b0;
      end

      if (clr_start) begin
        clr_run_reg <= 1'b1;
      end else if (clr_last) begin
        clr_run_reg <= 1'b0;
      end
      if (clr_start) begin
        clr_group_reg <= {{(GROUPS - 1) {1'b0}}, 1'b1};
      end else if (clr_run_reg) begin
        clr_group_reg <= {clr_group_reg[GROUPS-2:0], 1'b0};
      end
    end
  end

  always @(posedge clk) begin
    if (probe_en) begin
      probe_idx_reg <= probe_idx;
    end
    if (fill_en) begin
      pend_idx_reg   <= fill_idx;
      pend_data_reg  <= {{PAD_W{1'b0}}, fill_w, fill_r, fill_ppn, fill_tag};
      pend_owner_reg <= {fill_domain, fill_stage};
    end
    if (write_now) begin
      owner_reg[pend_idx_reg*OWNER_W+:OWNER_W] <= pend_owner_reg;
    end
    if (clr_start) begin
      clr_domain_reg <= clear_domain;
      clr_stage2_reg <= clear_stage2;
    end
  end

  assign clear_ack = clr_last;

  assign probe_hit = valid_reg[probe_idx_reg] && (ram_rdata[TAG_W-1:0] == probe_tag);
  assign probe_ppn = ram_rdata[PPN_HI:PPN_LO];
  assign probe_r   = ram_rdata[R_BIT];
  assign probe_w   = ram_rdata[W_BIT];

endmodule
