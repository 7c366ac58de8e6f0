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
  // cycle. the walkers they name are kept decoded, so that the owner and
  // same-owner selects below start from registers
  reg pend_valid_reg;
  reg [W-1:0] pend_here_reg;
  reg [`SK_RID_W-1:0] pend_rid_reg;
  reg start_valid_reg;
  reg [W-1:0] start_here_reg;
  reg [`SK_RID_W-1:0] start_rid_reg;

  // which walkers share an owner, kept beside the owners
  reg [W-1:0] same_reg[0:W-1];

  // capped marks, kept as registers for the cycle ahead
  reg [W-1:0] capped_walker_reg;
  reg [W-1:0] near_walker_reg;
  reg [N-1:0] capped_reg;

  // the owners that last cycle's start and reservation bring, compared with
  // the owners of this cycle and with each other
  reg [W-1:0] start_same_old;
  reg [W-1:0] pend_same_old;
  wire start_same_pend = start_rid_reg == pend_rid_reg;
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      start_same_old[w] = start_rid_reg == owner_reg[w];
      pend_same_old[w]  = pend_rid_reg == owner_reg[w];
    end
  end

  // owners of the next cycle, a start taking precedence over a reservation
  wire [W-1:0] pend_only = pend_here_reg & ~start_here_reg;
  wire [W-1:0] kept = ~(pend_here_reg | start_here_reg);
  reg [`SK_RID_W-1:0] owner_next[0:W-1];
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      if (start_here_reg[w]) begin
        owner_next[w] = start_rid_reg;
      end else if (pend_here_reg[w]) begin
        owner_next[w] = pend_rid_reg;
      end else begin
        owner_next[w] = owner_reg[w];
      end
    end
  end

  // same-owner pairs of the next cycle, selected from the compares above
  // rather than formed by comparing the selected owners
  reg [W-1:0] same_next[0:W-1];
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      for (v = 0; v < W; v = v + 1) begin
        if (w == v) begin
          same_next[w][v] = 1'b1;
        end else if (kept[w] && kept[v]) begin
          same_next[w][v] = same_reg[w][v];
        end else if (start_here_reg[w] && kept[v]) begin
          same_next[w][v] = start_same_old[v];
        end else if (pend_only[w] && kept[v]) begin
          same_next[w][v] = pend_same_old[v];
        end else if (kept[w] && start_here_reg[v]) begin
          same_next[w][v] = start_same_old[w];
        end else if (kept[w] && pend_only[v]) begin
          same_next[w][v] = pend_same_old[w];
        end else begin
          // one walker takes the start and the other the reservation
          same_next[w][v] = start_same_pend;
        end
      end
    end
  end

  // walkers held in the next cycle. a walker counts through its first free
  // cycle, because sk_ptw reports it a cycle late. one reserved or started in
  // this cycle has no owner here yet and is left out, which is safe because
  // the next cycle reserves nothing and starts nothing it could count against
  wire [W-1:0] held_next = walker_held;

  reg [`SK_WALKER_W:0] owned_next[0:W-1];
  reg [W-1:0] capped_walker_next;
  reg [W-1:0] near_walker_next;
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      owned_next[w] = {(`SK_WALKER_W + 1) {1'b0}};
      for (v = 0; v < W; v = v + 1) begin
        owned_next[w] = owned_next[w] + {{`SK_WALKER_W{1'b0}}, held_next[v] && same_next[w][v]};
      end
      capped_walker_next[w] = held_next[w] && owned_next[w] >= LIMIT;
      near_walker_next[w]   = held_next[w] && owned_next[w] >= LIMIT - 1;
    end
  end

  // match rows of the next cycle, the allocated slot's row taken last
  wire alloc_same_start = alloc_rid == start_rid_reg;
  wire alloc_same_pend = alloc_rid == pend_rid_reg;
  reg [W-1:0] alloc_match;
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      if (start_here_reg[w]) begin
        alloc_match[w] = alloc_same_start;
      end else if (pend_here_reg[w]) begin
        alloc_match[w] = alloc_same_pend;
      end else begin
        alloc_match[w] = alloc_rid == owner_reg[w];
      end
    end
  end

  reg [N-1:0] pend_match;
  reg [N-1:0] start_match;
  reg [W-1:0] match_next  [0:N-1];
  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      pend_match[s]  = slot_rid[s*`SK_RID_W+:`SK_RID_W] == pend_rid_reg;
      start_match[s] = slot_rid[s*`SK_RID_W+:`SK_RID_W] == start_rid_reg;
      if (alloc_valid && alloc_slot == s[`SK_SLOT_W-1:0]) begin
        match_next[s] = alloc_match;
      end else begin
        match_next[s] = (match_reg[s] & kept) | (pend_only & {W{pend_match[s]}}) |
            (start_here_reg & {W{start_match[s]}});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= {`SK_RID_W{1'b0}};
        same_reg[w]  <= {W{1'b1}};
      end
      for (s = 0; s < N; s = s + 1) begin
        match_reg[s] <= {W{1'b0}};
      end
      capped_walker_reg <= {W{1'b0}};
      near_walker_reg <= {W{1'b0}};
      capped_reg <= {N{1'b0}};
    end else begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= owner_next[w];
        same_reg[w]  <= same_next[w];
      end
      for (s = 0; s < N; s = s + 1) begin
        match_reg[s]  <= match_next[s];
        capped_reg[s] <= |(match_next[s] & capped_walker_next);
      end
      capped_walker_reg <= capped_walker_next;
      near_walker_reg   <= near_walker_next;
    end
  end

  // a capped slot is eligible only while every waiting slot is of its rid,
  // and two capped rids waiting leave no slot eligible
  wire [N-1:0] capped_wait = wait_vec & capped_reg;
  wire [N-1:0] open = wait_vec & ~capped_reg;

  // with no more than eight walkers, at most two rids are capped at once and
  // then they hold every walker between them, so the owner of walker 0 tells
  // the two apart. the slots of a single capped rid agree on that column,
  // because the match rows of waiting slots follow the owners exactly
  reg  [N-1:0] owns_first;
  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      owns_first[s] = match_reg[s][0];
    end
  end

  wire two_capped = (|(capped_wait & owns_first)) && (|(capped_wait & ~owns_first));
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
      pend_here_reg   <= {W{1'b0}};
      start_valid_reg <= 1'b0;
      start_here_reg  <= {W{1'b0}};
    end else begin
      pend_valid_reg  <= wf_valid;
      pend_here_reg   <= {{(W - 1) {1'b0}}, wf_valid} << wf_walker;
      start_valid_reg <= start_valid;
      start_here_reg  <= {{(W - 1) {1'b0}}, start_valid} << start_walker;
    end
  end

  always @(posedge clk) begin
    pend_rid_reg  <= sel_rid;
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
