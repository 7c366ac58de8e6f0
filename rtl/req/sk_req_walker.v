`include "sk_defs.vh"

module sk_req_walker (
    input wire clk,
    input wire rst_n,

    input wire                  alloc_valid,
    input wire [`SK_SLOT_W-1:0] alloc_slot,
    input wire [ `SK_RID_W-1:0] alloc_rid,

    input wire [`SK_SLOTS*`SK_RID_W-1:0] slot_rid,
    input wire [          `SK_SLOTS-1:0] wait_vec,
    input wire [`SK_SLOTS*`SK_SLOTS-1:0] older,

    input wire [ `SK_WALKERS-1:0] walker_held,
    input wire                    wf_valid,
    input wire [`SK_WALKER_W-1:0] wf_walker,
    input wire                    start_valid,
    input wire [`SK_WALKER_W-1:0] start_walker,
    input wire [   `SK_RID_W-1:0] start_rid,

    input  wire [`SK_RID_W-1:0] new_rid,
    output wire                 new_start_ok,
    output wire                 new_start_ok_extra,

    output wire                 ww_any,
    output wire [`SK_SLOTS-1:0] wf_grant
);

  localparam N = `SK_SLOTS;
  localparam W = `SK_WALKERS;
  localparam LIMIT = 4;

  integer s;
  integer w;
  integer v;

  // walker owners, and per slot the walkers its rid owns
  reg [`SK_RID_W-1:0] owner_reg[0:W-1];
  reg [W-1:0] match_reg[0:N-1];

  // reservation and start of last cycle, whose owners are written in this
  // cycle
  reg pend_valid_reg;
  reg [`SK_WALKER_W-1:0] pend_walker_reg;
  reg [`SK_RID_W-1:0] pend_rid_reg;
  reg start_valid_reg;
  reg [`SK_WALKER_W-1:0] start_walker_reg;
  reg [`SK_RID_W-1:0] start_rid_reg;

  // capped marks, kept as registers for the cycle ahead
  reg [W-1:0] capped_walker_reg;
  reg [W-1:0] near_walker_reg;
  reg [N-1:0] capped_reg;
  reg [N-1:0] first_reg;

  // owners of the next cycle
  reg [W-1:0] pend_here;
  reg [W-1:0] start_here;
  reg [`SK_RID_W-1:0] owner_next[0:W-1];
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      pend_here[w]  = pend_valid_reg && pend_walker_reg == w[`SK_WALKER_W-1:0];
      start_here[w] = start_valid_reg && start_walker_reg == w[`SK_WALKER_W-1:0];
      if (start_here[w]) begin
        owner_next[w] = start_rid_reg;
      end else if (pend_here[w]) begin
        owner_next[w] = pend_rid_reg;
      end else begin
        owner_next[w] = owner_reg[w];
      end
    end
  end

  // walkers held in the next cycle. a walker counts through its first free
  // cycle, because sk_ptw reports it a cycle late. one reserved or started in
  // this cycle has no owner here yet and is left out, which is safe because
  // the next cycle reserves nothing and starts nothing it could count against
  wire [W-1:0] held_next = walker_held;

  reg [W-1:0] same_next[0:W-1];
  reg [`SK_WALKER_W:0] owned_next[0:W-1];
  reg [W-1:0] capped_walker_next;
  reg [W-1:0] near_walker_next;
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      owned_next[w] = {(`SK_WALKER_W + 1) {1'b0}};
      for (v = 0; v < W; v = v + 1) begin
        same_next[w][v] = owner_next[w] == owner_next[v];
        owned_next[w]   = owned_next[w] + {{`SK_WALKER_W{1'b0}}, held_next[v] && same_next[w][v]};
      end
      capped_walker_next[w] = held_next[w] && owned_next[w] >= LIMIT;
      near_walker_next[w]   = held_next[w] && owned_next[w] >= LIMIT - 1;
    end
  end

  // the first capped walker names one capped rid, and with at most two
  // capped rids the other marks are the second
  reg [W-1:0] first_walker_next;
  reg first_found;
  always @(*) begin
    first_walker_next = {W{1'b0}};
    first_found = 1'b0;
    for (w = 0; w < W; w = w + 1) begin
      if (capped_walker_next[w] && !first_found) begin
        first_found = 1'b1;
        first_walker_next = same_next[w] & capped_walker_next;
      end
    end
  end

  // match rows of the next cycle, the allocated slot's row taken last
  reg [N-1:0] pend_match;
  reg [N-1:0] start_match;
  reg [W-1:0] match_next  [0:N-1];
  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      pend_match[s]  = slot_rid[s*`SK_RID_W+:`SK_RID_W] == pend_rid_reg;
      start_match[s] = slot_rid[s*`SK_RID_W+:`SK_RID_W] == start_rid_reg;
      if (alloc_valid && alloc_slot == s[`SK_SLOT_W-1:0]) begin
        for (w = 0; w < W; w = w + 1) begin
          match_next[s][w] = alloc_rid == owner_next[w];
        end
      end else begin
        match_next[s] = (match_reg[s] & ~pend_here & ~start_here) |
            (pend_here & {W{pend_match[s]}}) | (start_here & {W{start_match[s]}});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= {`SK_RID_W{1'b0}};
      end
      for (s = 0; s < N; s = s + 1) begin
        match_reg[s] <= {W{1'b0}};
      end
      capped_walker_reg <= {W{1'b0}};
      near_walker_reg <= {W{1'b0}};
      capped_reg <= {N{1'b0}};
      first_reg <= {N{1'b0}};
    end else begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= owner_next[w];
      end
      for (s = 0; s < N; s = s + 1) begin
        match_reg[s]  <= match_next[s];
        capped_reg[s] <= |(match_next[s] & capped_walker_next);
        first_reg[s]  <= |(match_next[s] & first_walker_next);
      end
      capped_walker_reg <= capped_walker_next;
      near_walker_reg   <= near_walker_next;
    end
  end

  // a capped slot is eligible only while every waiting slot is of its rid,
  // and two capped rids waiting leave no slot eligible
  wire [N-1:0] capped_wait = wait_vec & capped_reg;
  wire [N-1:0] open = wait_vec & ~capped_reg;
  wire two_capped = (|(capped_wait & first_reg)) && (|(capped_wait & ~first_reg));
  wire any_wait = |wait_vec;
  wire any_open = |open;
  wire [N-1:0] cand = any_open ? open : (two_capped ? {N{1'b0}} : wait_vec);
  wire [N-1:0] sel;

  // the flag is formed from the ors, not from the selected vector, to keep
  // the path to sk_ptw short
  /* verilator lint_off UNUSEDSIGNAL */
  wire cand_any;
  /* verilator lint_on UNUSEDSIGNAL */

  sk_req_oldest u_oldest (
      .cand (cand),
      .older(older),
      .sel  (sel),
      .any  (cand_any)
  );

  assign ww_any   = any_open || (any_wait && !two_capped);

  assign wf_grant = sel & {N{wf_valid}};

  wire [`SK_RID_W-1:0] sel_rid;

  sk_req_mux #(
      .WIDTH(`SK_RID_W)
  ) u_sel_rid (
      .sel (sel),
      .data(slot_rid),
      .out (sel_rid)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg  <= 1'b0;
      start_valid_reg <= 1'b0;
    end else begin
      pend_valid_reg  <= wf_valid;
      start_valid_reg <= start_valid;
    end
  end

  always @(posedge clk) begin
    pend_walker_reg <= wf_walker;
    pend_rid_reg <= sel_rid;
    start_walker_reg <= start_walker;
    start_rid_reg <= start_rid;
  end

  // a new miss may start a walker, also with one more walker of its rid
  // counted for a start being answered. nothing starts in the cycle after a
  // reservation, nor for the rid of last cycle's start, whose owners are not
  // counted yet
  reg new_capped;
  reg new_near;
  always @(*) begin
    new_capped = 1'b0;
    new_near   = 1'b0;
    for (w = 0; w < W; w = w + 1) begin
      new_capped = new_capped | (capped_walker_reg[w] && owner_reg[w] == new_rid);
      new_near   = new_near | (near_walker_reg[w] && owner_reg[w] == new_rid);
    end
  end

  wire start_blocked = pend_valid_reg || (start_valid_reg && start_rid_reg == new_rid);

  wire none_eligible = !any_open && (two_capped || !any_wait);

  assign new_start_ok = none_eligible && !start_blocked && !(new_capped && any_wait);
  assign new_start_ok_extra = none_eligible && !start_blocked && !(new_near && any_wait);

endmodule
