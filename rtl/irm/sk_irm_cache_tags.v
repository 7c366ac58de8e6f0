`include "sk_irm_defs.vh"

module sk_irm_cache_tags (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire [   `IRM_SET_W-1:0] set,
    input  wire [`IRM_HANDLE_W-1:0] handle,
    input  wire                     fill,
    input  wire                     fill_bad,
    input  wire                     inv,
    input  wire [`IRM_HANDLE_W-1:0] inv_mask,
    output wire                     hit,
    output wire [   `IRM_WAY_W-1:0] hit_way,
    output wire                     fill_cached,
    output wire [   `IRM_WAY_W-1:0] fill_way
);

  localparam WAYS = `IRM_WAYS;
  localparam WAY_W = `IRM_WAY_W;
  localparam SET_W = `IRM_SET_W;
  localparam SETS = 1 << SET_W;
  localparam LINES = SETS * WAYS;
  localparam LINE_W = SET_W + WAY_W;
  localparam TAG_W = `IRM_HANDLE_W;

  // tags and the faulting bit are qualified by valid, so only valid is reset
  reg  [     TAG_W-1:0] tag_reg                                           [0:LINES-1];
  reg  [     LINES-1:0] bad_reg;
  reg  [     LINES-1:0] valid_reg;
  reg  [SETS*WAY_W-1:0] victim_reg;

  // set read
  wire [      WAYS-1:0] set_valid = valid_reg[{set, {WAY_W{1'b0}}}+:WAYS];
  wire [      WAYS-1:0] set_bad = bad_reg[{set, {WAY_W{1'b0}}}+:WAYS];
  wire [     WAY_W-1:0] set_victim = victim_reg[set*WAY_W+:WAY_W];
  wire [      WAYS-1:0] match;

  genvar w;
  generate
    for (w = 0; w < WAYS; w = w + 1) begin : g_way
      wire [WAY_W-1:0] way = w;
      assign match[w] = set_valid[w] && (tag_reg[{set, way}] == handle);
    end
  endgenerate

  assign hit = |match;

  sk_onehot_index #(
      .N(WAYS),
      .W(WAY_W)
  ) u_hit_index (
      .onehot(match),
      .index (hit_way)
  );

  // a fill takes the line of its handle, then an invalid way, then a faulting
  // way or, for a good entry, the round-robin victim
  wire [WAYS-1:0] empty = ~set_valid;
  wire [WAYS-1:0] faulting = set_valid & set_bad;
  wire [WAYS-1:0] empty_first = empty & (~empty + 1'b1);
  wire [WAYS-1:0] faulting_first = faulting & (~faulting + 1'b1);
  wire use_victim = !hit && !(|empty) && !fill_bad;

  wire [WAY_W-1:0] empty_way;
  wire [WAY_W-1:0] faulting_way;

  sk_onehot_index #(
      .N(WAYS),
      .W(WAY_W)
  ) u_empty_index (
      .onehot(empty_first),
      .index (empty_way)
  );

  sk_onehot_index #(
      .N(WAYS),
      .W(WAY_W)
  ) u_faulting_index (
      .onehot(faulting_first),
      .index (faulting_way)
  );

  assign fill_way = hit ? hit_way : (|empty) ? empty_way : fill_bad ? faulting_way : set_victim;
  assign fill_cached = hit || (|empty) || !fill_bad || (|faulting);

  wire fill_write = fill && fill_cached;
  wire [LINE_W-1:0] fill_line = {set, fill_way};

  // invalidation compares every tag
  wire [LINES-1:0] inv_clear;

  genvar l;
  generate
    for (l = 0; l < LINES; l = l + 1) begin : g_line
      assign inv_clear[l] = inv && (((tag_reg[l] ^ handle) & inv_mask) == {TAG_W{1'b0}});
    end
  endgenerate

  always @(posedge clk) begin
    if (fill_write) begin
      tag_reg[fill_line] <= handle;
      bad_reg[fill_line] <= fill_bad;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {LINES{1'b0}};
      victim_reg <= {(SETS * WAY_W) {1'b0}};
    end else begin
      valid_reg <= valid_reg & ~inv_clear;
      if (fill_write) begin
        valid_reg[fill_line] <= 1'b1;
      end
      if (fill && use_victim) begin
        victim_reg[set*WAY_W+:WAY_W] <= set_victim + 1'b1;
      end
    end
  end

endmodule
