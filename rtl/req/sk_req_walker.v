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

  // owner of each walker and, per slot, the walkers its rid owns
  reg [`SK_RID_W-1:0] owner_reg[0:W-1];
  reg [W-1:0] match_reg[0:N-1];

  // reservation of last cycle, whose owner is written this cycle
  reg pend_valid_reg;
  reg [`SK_WALKER_W-1:0] pend_walker_reg;
  reg [`SK_RID_W-1:0] pend_rid_reg;

  reg [W-1:0] pend_here;
  reg [W-1:0] start_here;
  reg [`SK_RID_W-1:0] owner_eff[0:W-1];
  reg [`SK_RID_W-1:0] owner_next[0:W-1];
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      pend_here[w]  = pend_valid_reg && pend_walker_reg == w[`SK_WALKER_W-1:0];
      start_here[w] = start_valid && start_walker == w[`SK_WALKER_W-1:0];
      owner_eff[w]  = pend_here[w] ? pend_rid_reg : owner_reg[w];
      owner_next[w] = start_here[w] ? start_rid : owner_eff[w];
    end
  end

  reg [N-1:0] pend_match;
  reg [N-1:0] start_match;
  reg [W-1:0] match_eff[0:N-1];
  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      pend_match[s]  = slot_rid[s*`SK_RID_W+:`SK_RID_W] == pend_rid_reg;
      start_match[s] = slot_rid[s*`SK_RID_W+:`SK_RID_W] == start_rid;
      match_eff[s]   = (match_reg[s] & ~pend_here) | (pend_here & {W{pend_match[s]}});
    end
  end

  // walkers held per owner
  reg [W-1:0] same_owner[0:W-1];
  reg [`SK_WALKER_W:0] owned[0:W-1];
  reg [W-1:0] capped_walker;
  reg [W-1:0] near_walker;
  always @(*) begin
    for (w = 0; w < W; w = w + 1) begin
      owned[w] = {(`SK_WALKER_W + 1) {1'b0}};
      for (v = 0; v < W; v = v + 1) begin
        same_owner[w][v] = owner_eff[w] == owner_eff[v];
        owned[w] = owned[w] + {{`SK_WALKER_W{1'b0}}, walker_held[v] && same_owner[w][v]};
      end
      capped_walker[w] = walker_held[w] && owned[w] >= LIMIT;
      near_walker[w]   = walker_held[w] && owned[w] >= LIMIT - 1;
    end
  end

  reg [N-1:0] capped;
  always @(*) begin
    for (s = 0; s < N; s = s + 1) begin
      capped[s] = |(match_eff[s] & capped_walker);
    end
  end

  // capped requesters that have a slot waiting, and whether two differ
  reg [W-1:0] capped_waiting;
  reg two_capped;
  always @(*) begin
    two_capped = 1'b0;
    for (w = 0; w < W; w = w + 1) begin
      capped_waiting[w] = 1'b0;
      for (s = 0; s < N; s = s + 1) begin
        capped_waiting[w] = capped_waiting[w] | (wait_vec[s] & match_eff[s][w]);
      end
      capped_waiting[w] = capped_waiting[w] && capped_walker[w];
    end
    for (w = 0; w < W; w = w + 1) begin
      for (v = 0; v < W; v = v + 1) begin
        if (capped_waiting[w] && capped_waiting[v] && !same_owner[w][v]) begin
          two_capped = 1'b1;
        end
      end
    end
  end

  // a capped slot is eligible only while no slot of another requester waits
  wire [N-1:0] open = wait_vec & ~capped;
  wire any_wait = |wait_vec;
  wire [N-1:0] cand = (|open) ? open : (two_capped ? {N{1'b0}} : wait_vec);
  wire [N-1:0] sel;

  sk_req_oldest u_oldest (
      .cand (cand),
      .older(older),
      .sel  (sel),
      .any  (ww_any)
  );

  assign wf_grant = sel & {N{wf_valid}};

  reg [`SK_RID_W-1:0] sel_rid;
  always @(*) begin
    sel_rid = {`SK_RID_W{1'b0}};
    for (s = 0; s < N; s = s + 1) begin
      sel_rid = sel_rid | ({`SK_RID_W{sel[s]}} & slot_rid[s*`SK_RID_W+:`SK_RID_W]);
    end
  end

  // a new miss may start a walker, also with one more walker of its rid
  // counted for a start that is being answered
  reg new_capped;
  reg new_near;
  always @(*) begin
    new_capped = 1'b0;
    new_near   = 1'b0;
    for (w = 0; w < W; w = w + 1) begin
      new_capped = new_capped | (capped_walker[w] && owner_eff[w] == new_rid);
      new_near   = new_near | (near_walker[w] && owner_eff[w] == new_rid);
    end
  end

  assign new_start_ok = !ww_any && !(new_capped && any_wait);
  assign new_start_ok_extra = !ww_any && !(new_near && any_wait);

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg <= 1'b0;
    end else begin
      pend_valid_reg <= wf_valid;
    end
  end

  always @(posedge clk) begin
    pend_walker_reg <= wf_walker;
    pend_rid_reg <= sel_rid;
  end

  // owners and matches, with the allocated slot's row taken last
  always @(posedge clk) begin
    if (!rst_n) begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= {`SK_RID_W{1'b0}};
      end
      for (s = 0; s < N; s = s + 1) begin
        match_reg[s] <= {W{1'b0}};
      end
    end else begin
      for (w = 0; w < W; w = w + 1) begin
        owner_reg[w] <= owner_next[w];
      end
      for (s = 0; s < N; s = s + 1) begin
        if (alloc_valid && alloc_slot == s[`SK_SLOT_W-1:0]) begin
          for (w = 0; w < W; w = w + 1) begin
            match_reg[s][w] <= alloc_rid == owner_next[w];
          end
        end else begin
          match_reg[s] <= (match_eff[s] & ~start_here) | (start_here & {W{start_match[s]}});
        end
      end
    end
  end

endmodule
