`include "sk_defs.vh"

module sk_ctx_dev (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [     `SK_OP_W-1:0] p1_op,
    input  wire                     p1_cbuf_valid,
    input  wire [    `SK_RID_W-1:0] p1_rid,
    input  wire [     `SK_ST_W-1:0] rp_status,
    input  wire [ `SK_REASON_W-1:0] rp_reason,
    input  wire [    `SK_DOM_W-1:0] rp_domain,
    input  wire [   `SK_MODE_W-1:0] rp_mode,
    input  wire                     rp_r,
    input  wire                     rp_w,
    input  wire                     rp_ats,
    input  wire [`SK_PT_SIZE_W-1:0] rp_pt_size,
    input  wire [    `SK_PPN_W-1:0] rp_s2_root,
    input  wire [  `SK_DEPTH_W-1:0] rp_s2_depth,
    input  wire [    `SK_PPN_W-1:0] rp_pt_ptr,
    input  wire                     rp_stale,
    output wire                     c2_hit,
    output wire                     c2_stale,
    output wire [     `SK_ST_W-1:0] c2_status,
    output wire [ `SK_REASON_W-1:0] c2_reason,
    output reg  [    `SK_DOM_W-1:0] c2_domain,
    output reg  [   `SK_MODE_W-1:0] c2_mode,
    output reg                      c2_r,
    output reg                      c2_w,
    output reg                      c2_ats,
    output reg  [`SK_PT_SIZE_W-1:0] c2_pt_size,
    output wire [    `SK_PPN_W-1:0] c3_s2_root,
    output wire [  `SK_DEPTH_W-1:0] c3_s2_depth,
    output wire [    `SK_PPN_W-1:0] c3_pt_ptr,
    input  wire                     fill_valid,
    output wire                     fill_taken,
    input  wire [    `SK_RID_W-1:0] fill_rid,
    input  wire [    `SK_DOM_W-1:0] fill_domain,
    input  wire [   `SK_MODE_W-1:0] fill_mode,
    input  wire                     fill_r,
    input  wire                     fill_w,
    input  wire                     fill_ats,
    input  wire [`SK_PT_SIZE_W-1:0] fill_pt_size,
    input  wire [    `SK_PPN_W-1:0] fill_s2_root,
    input  wire [  `SK_DEPTH_W-1:0] fill_s2_depth,
    input  wire [    `SK_PPN_W-1:0] fill_pt_ptr,
    input  wire                     inv_valid,
    input  wire                     inv_clear,
    input  wire [    `SK_RID_W-1:0] inv_rid
);

  localparam ENTRIES = 64;
  localparam INDEX_W = 6;
  localparam RAM_W = 256;
  localparam COLD_W = 2 * `SK_PPN_W + `SK_DEPTH_W;
  localparam ROOT_LO = 0;
  localparam DEPTH_LO = ROOT_LO + `SK_PPN_W;
  localparam PTR_LO = DEPTH_LO + `SK_DEPTH_W;

  // tags and hot fields
  reg [ENTRIES-1:0] valid_reg;
  reg [`SK_RID_W-1:0] rid_reg[0:ENTRIES-1];
  reg [`SK_DOM_W-1:0] domain_reg[0:ENTRIES-1];
  reg [`SK_MODE_W-1:0] mode_reg[0:ENTRIES-1];
  reg [ENTRIES-1:0] r_reg;
  reg [ENTRIES-1:0] w_reg;
  reg [ENTRIES-1:0] ats_reg;
  reg [`SK_PT_SIZE_W-1:0] pt_size_reg[0:ENTRIES-1];
  reg [INDEX_W-1:0] victim_reg;

  // cycle 2 registers
  reg [ENTRIES-1:0] hit_vec_reg;
  reg p2_hit_reg;
  reg p2_ram_read_reg;
  reg p2_from_buf_reg;
  reg p2_stale_reg;
  reg [`SK_ST_W-1:0] p2_status_reg;
  reg [`SK_REASON_W-1:0] p2_reason_reg;
  reg [`SK_DOM_W-1:0] p2_domain_reg;
  reg [`SK_MODE_W-1:0] p2_mode_reg;
  reg p2_r_reg;
  reg p2_w_reg;
  reg p2_ats_reg;
  reg [`SK_PT_SIZE_W-1:0] p2_pt_size_reg;
  reg [COLD_W-1:0] p2_cold_reg;

  // cycle 3 registers
  reg p3_from_buf_reg;
  reg [COLD_W-1:0] p3_cold_reg;

  // cycle 1 tag compare
  wire lookup = (p1_op == `SK_OP_LOOKUP);
  wire probe = lookup && !p1_cbuf_valid;
  wire replay = lookup && p1_cbuf_valid;
  wire [ENTRIES-1:0] victim_onehot = {{(ENTRIES - 1) {1'b0}}, 1'b1} << victim_reg;
  reg [ENTRIES-1:0] match;
  integer i;

  // a fill overwrites its victim at the end of this cycle, so a probe must not
  // hit the victim now: cycle 2 would read the new hot fields
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      match[i] = valid_reg[i] && (rid_reg[i] == p1_rid) && !(fill_taken && victim_onehot[i]);
    end
  end

  // fills wait for a cycle in which cycle 2 does not read the ram
  assign fill_taken = rst_n && fill_valid && !p2_ram_read_reg && !inv_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      hit_vec_reg     <= {ENTRIES{1'b0}};
      p2_hit_reg      <= 1'b0;
      p2_ram_read_reg <= 1'b0;
      p2_from_buf_reg <= 1'b0;
      p3_from_buf_reg <= 1'b0;
    end else begin
      hit_vec_reg     <= probe ? match : {ENTRIES{1'b0}};
      p2_hit_reg      <= lookup && (p1_cbuf_valid || (|match));
      p2_ram_read_reg <= probe && (|match);
      p2_from_buf_reg <= replay;
      p3_from_buf_reg <= p2_from_buf_reg;
    end
  end

  // replay fields from the fetch buffer, zero unless this is a replay
  always @(posedge clk) begin
    p2_stale_reg   <= replay && rp_stale;
    p2_status_reg  <= replay ? rp_status : `SK_ST_OK;
    p2_reason_reg  <= replay ? rp_reason : {`SK_REASON_W{1'b0}};
    p2_domain_reg  <= replay ? rp_domain : {`SK_DOM_W{1'b0}};
    p2_mode_reg    <= replay ? rp_mode : `SK_MODE_BLOCKED;
    p2_r_reg       <= replay && rp_r;
    p2_w_reg       <= replay && rp_w;
    p2_ats_reg     <= replay && rp_ats;
    p2_pt_size_reg <= replay ? rp_pt_size : {`SK_PT_SIZE_W{1'b0}};
    p2_cold_reg    <= {rp_pt_ptr, rp_s2_depth, rp_s2_root};
    p3_cold_reg    <= p2_cold_reg;
  end

  // cycle 2 hot-field select
  always @(*) begin
    c2_domain  = p2_domain_reg;
    c2_mode    = p2_mode_reg;
    c2_r       = p2_r_reg;
    c2_w       = p2_w_reg;
    c2_ats     = p2_ats_reg;
    c2_pt_size = p2_pt_size_reg;
    for (i = 0; i < ENTRIES; i = i + 1) begin
      c2_domain  = c2_domain | ({`SK_DOM_W{hit_vec_reg[i]}} & domain_reg[i]);
      c2_mode    = c2_mode | ({`SK_MODE_W{hit_vec_reg[i]}} & mode_reg[i]);
      c2_r       = c2_r | (hit_vec_reg[i] & r_reg[i]);
      c2_w       = c2_w | (hit_vec_reg[i] & w_reg[i]);
      c2_ats     = c2_ats | (hit_vec_reg[i] & ats_reg[i]);
      c2_pt_size = c2_pt_size | ({`SK_PT_SIZE_W{hit_vec_reg[i]}} & pt_size_reg[i]);
    end
  end

  assign c2_hit    = p2_hit_reg;
  assign c2_stale  = p2_stale_reg;
  assign c2_status = p2_status_reg;
  assign c2_reason = p2_reason_reg;

  // cold-field ram, read in cycle 2 on a hit, written by fills
  reg [INDEX_W-1:0] hit_index;

  always @(*) begin
    hit_index = {INDEX_W{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      hit_index = hit_index | ({INDEX_W{hit_vec_reg[i]}} & i[INDEX_W-1:0]);
    end
  end

  wire [ COLD_W-1:0] fill_cold = {fill_pt_ptr, fill_s2_depth, fill_s2_root};
  // the ram is wider than the cold fields, upper bits are padding
  /* verilator lint_off UNUSEDSIGNAL */
  wire [  RAM_W-1:0] ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  RAM_W-1:0] ram_wdata = {{(RAM_W - COLD_W) {1'b0}}, fill_cold};
  wire [INDEX_W-1:0] ram_addr = fill_taken ? victim_reg : hit_index;

  sk_ram_sp #(
      .DEPTH (ENTRIES),
      .WIDTH (RAM_W),
      .ADDR_W(INDEX_W)
  ) u_cold (
      .clk  (clk),
      .en   (p2_ram_read_reg || fill_taken),
      .we   (fill_taken),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  wire [COLD_W-1:0] c3_cold = p3_from_buf_reg ? p3_cold_reg : ram_rdata[COLD_W-1:0];

  assign c3_s2_root  = c3_cold[ROOT_LO+:`SK_PPN_W];
  assign c3_s2_depth = c3_cold[DEPTH_LO+:`SK_DEPTH_W];
  assign c3_pt_ptr   = c3_cold[PTR_LO+:`SK_PPN_W];

  // fill and invalidation
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      victim_reg <= {INDEX_W{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (inv_clear && (rid_reg[i] == inv_rid)) begin
          valid_reg[i] <= 1'b0;
        end
      end
      if (fill_taken) begin
        valid_reg[victim_reg] <= 1'b1;
        victim_reg <= victim_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (fill_taken) begin
      rid_reg[victim_reg]     <= fill_rid;
      domain_reg[victim_reg]  <= fill_domain;
      mode_reg[victim_reg]    <= fill_mode;
      r_reg[victim_reg]       <= fill_r;
      w_reg[victim_reg]       <= fill_w;
      ats_reg[victim_reg]     <= fill_ats;
      pt_size_reg[victim_reg] <= fill_pt_size;
    end
  end

endmodule
