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
    input wire [   `SK_PPN_W-1:0] fill_ppn,
    input wire                    fill_r,
    input wire                    fill_w,

    input wire clear
);

  localparam RAM_W = 128;
  localparam PPN_LO = TAG_W;
  localparam PPN_HI = TAG_W + `SK_PPN_W - 1;
  localparam R_BIT = PPN_HI + 1;
  localparam W_BIT = PPN_HI + 2;
  localparam PAD_W = RAM_W - W_BIT - 1;

  reg  [`SK_WC_ENTRIES-1:0] valid_reg;
  reg  [  `SK_WC_IDX_W-1:0] probe_idx_reg;

  // one pending fill, dropped by a newer one or an invalidation
  reg                       pend_valid_reg;
  reg  [  `SK_WC_IDX_W-1:0] pend_idx_reg;
  reg  [         RAM_W-1:0] pend_data_reg;

  wire                      write_now = pend_valid_reg && !probe_en && !clear;
  wire                      ram_en = probe_en || write_now;
  wire [  `SK_WC_IDX_W-1:0] ram_addr = probe_en ? probe_idx : pend_idx_reg;
  wire [         RAM_W-1:0] ram_rdata;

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

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg <= {`SK_WC_ENTRIES{1'b0}};
      pend_valid_reg <= 1'b0;
    end else begin
      if (clear) begin
        valid_reg <= {`SK_WC_ENTRIES{1'b0}};
      end else if (write_now) begin
        valid_reg[pend_idx_reg] <= 1'b1;
      end

      if (clear) begin
        pend_valid_reg <= 1'b0;
      end else if (fill_en) begin
        pend_valid_reg <= 1'b1;
      end else if (write_now) begin
        pend_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (probe_en) begin
      probe_idx_reg <= probe_idx;
    end
    if (fill_en) begin
      pend_idx_reg  <= fill_idx;
      pend_data_reg <= {{PAD_W{1'b0}}, fill_w, fill_r, fill_ppn, fill_tag};
    end
  end

  assign probe_hit = valid_reg[probe_idx_reg] && (ram_rdata[TAG_W-1:0] == probe_tag);
  assign probe_ppn = ram_rdata[PPN_HI:PPN_LO];
  assign probe_r   = ram_rdata[R_BIT];
  assign probe_w   = ram_rdata[W_BIT];

endmodule
