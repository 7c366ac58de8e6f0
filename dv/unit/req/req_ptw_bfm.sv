`include "sk_defs.vh"

module req_ptw_bfm (
    input wire clk,
    input wire rst_n,

    input wire                    wr_valid,
    input wire [  `SK_SLOT_W-1:0] wr_slot,
    input wire                    wr_rsv_valid,
    input wire [`SK_WALKER_W-1:0] wr_rsv_walker,
    input wire                    wr_rsv_release,
    input wire [   `SK_RID_W-1:0] wr_rid,
    input wire [   `SK_DOM_W-1:0] wr_domain,
    input wire [ `SK_PASID_W-1:0] wr_pasid,
    input wire [   `SK_VPN_W-1:0] wr_vpn,
    input wire                    wr_start_ok,
    input wire                    wr_start_ok_extra,

    output logic                    wa_valid,
    output logic [  `SK_SLOT_W-1:0] wa_slot,
    output logic [  `SK_WACK_W-1:0] wa_kind,
    output logic [`SK_WALKER_W-1:0] wa_walker,
    output logic [    `SK_ST_W-1:0] wa_status,
    output logic [`SK_REASON_W-1:0] wa_reason,
    output logic [   `SK_PPN_W-1:0] wa_ppn,
    output logic [  `SK_SIZE_W-1:0] wa_size,
    output logic                    wa_r,
    output logic                    wa_w,

    input  wire                     ww_any,
    output logic [ `SK_WALKERS-1:0] walker_held,
    output logic                    wf_valid,
    output logic [`SK_WALKER_W-1:0] wf_walker,

    output logic                    dl_valid,
    output logic [`SK_WALKER_W-1:0] dl_walker,
    output logic [    `SK_ST_W-1:0] dl_status,
    output logic [`SK_REASON_W-1:0] dl_reason,
    output logic [   `SK_PPN_W-1:0] dl_ppn,
    output logic [  `SK_SIZE_W-1:0] dl_size,
    output logic                    dl_r,
    output logic                    dl_w,
    output logic                    dl_rewait_others,
    output logic [   `SK_RID_W-1:0] dl_rid
);

  import req_tb_pkg::*;

  typedef enum int {
    W_FREE,
    W_BUSY,
    W_RESERVED
  } walker_state_t;

  typedef struct {
    walker_state_t state;
    longint done_at;
    longint reserved_at;
    int rid;
    logic [`SK_DOM_W-1:0] domain;
    logic [`SK_PASID_W-1:0] pasid;
    logic [`SK_VPN_W-1:0] vpn;
    map_t m;
    // key and result kept for a short while after delivery
    bit recent;
    longint recent_until;
  } walker_t;

  // slots and requesters waiting on each walker
  int waiting_slot[`SK_WALKERS][$];
  int waiting_rid[`SK_WALKERS][$];

  walker_t walker[`SK_WALKERS];
  int walk_max = 40;
  int walk_min = 3;
  int result_percent = 10;
  longint contain_at = 64'h7fff_ffff_ffff_ffff;
  longint contain_until = 64'h7fff_ffff_ffff_ffff;
  longint now;
  int starts;
  int joins;
  int waits;
  int results;
  int contained;
  int cut;
  int spare_releases;

  // a free walker is reserved in the cycle a slot waits, as sk_ptw does it
  logic [`SK_WALKERS-1:0] free_vec;
  logic [`SK_WALKERS-1:0] started_now;
  logic wf_last;
  always_comb begin
    wf_valid  = 1'b0;
    wf_walker = '0;
    for (int w = `SK_WALKERS - 1; w >= 0; w--) begin
      if (free_vec[w]) begin
        wf_valid  = rst_n && ww_any && !wf_last;
        wf_walker = w;
      end
    end
  end

  function automatic map_t walk_map(input logic [`SK_DOM_W-1:0] domain,
                                    input logic [`SK_PASID_W-1:0] pasid,
                                    input logic [`SK_VPN_W-1:0] vpn);
    return translate(domain, pasid, {vpn, 12'd0});
  endfunction

  function automatic bit same_key(input int w, input logic [`SK_DOM_W-1:0] domain,
                                  input logic [`SK_PASID_W-1:0] pasid,
                                  input logic [`SK_VPN_W-1:0] vpn);
    return walker[w].domain == domain && walker[w].pasid == pasid && walker[w].vpn == vpn;
  endfunction

  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      wa_valid <= 0;
      dl_valid <= 0;
      free_vec <= '1;
      walker_held <= '0;
      started_now <= '0;
      wf_last <= 0;
      for (int w = 0; w < `SK_WALKERS; w++) begin
        walker[w].state  = W_FREE;
        walker[w].recent = 0;
      end
      for (int s = 0; s < `SK_SLOTS; s++) contained_answer[s] = 0;
    end else begin
      bit rid_contained;
      bit wait_entering;
      bit start_same_rid;
      bit [`SK_WALKERS-1:0] start_mask;
      start_mask = '0;
      rid_contained = now >= contain_at && now < contain_until;
      // slots answered WAIT or sent back in this cycle wait from the next one
      wait_entering = (wa_valid && wa_kind == `SK_WACK_WAIT) || (dl_valid && dl_rewait_others);
      start_same_rid = wa_valid && wa_kind == `SK_WACK_START && started_now != '0 &&
          walker[wa_walker].rid == wr_rid;

      wf_last <= wf_valid || started_now != '0;
      if (wf_valid) begin
        if (walker[wf_walker].state != W_FREE)
          $error("ptw: reservation of walker %0d that is not free", wf_walker);
        walker[wf_walker].state = W_RESERVED;
        walker[wf_walker].reserved_at = now;
      end

      // release of a reservation
      if (wr_rsv_release) begin
        if (walker[wr_rsv_walker].state != W_RESERVED)
          $error("ptw: release of walker %0d that is not reserved", wr_rsv_walker);
        walker[wr_rsv_walker].state = W_FREE;
        spare_releases++;
      end

      // walk request in cycle 5, answered in cycle 6
      wa_valid <= wr_valid;
      wa_slot  <= wr_slot;
      if (wr_valid) begin
        int   join_w;
        int   start;
        int   recent;
        map_t m;
        join_w = -1;
        start = -1;
        recent = -1;
        contained_answer[wr_slot] = 0;
        m = walk_map(wr_domain, wr_pasid, wr_vpn);
        for (int w = 0; w < `SK_WALKERS; w++) begin
          if (walker[w].state == W_BUSY && walker[w].done_at > now + 1 && same_key(
                  w, wr_domain, wr_pasid, wr_vpn
              ))
            join_w = w;
          if (walker[w].recent && walker[w].recent_until >= now && same_key(
                  w, wr_domain, wr_pasid, wr_vpn
              ))
            recent = w;
        end
        if (wr_rsv_valid) begin
          if (walker[wr_rsv_walker].state != W_RESERVED)
            $error("ptw: walk with walker %0d that is not reserved", wr_rsv_walker);
          walker[wr_rsv_walker].state = W_FREE;
        end
        for (int w = `SK_WALKERS - 1; w >= 0; w--) if (walker[w].state == W_FREE) start = w;
        if (wr_rsv_valid && join_w < 0) start = wr_rsv_walker;
        wa_status <= m.status;
        wa_reason <= m.reason;
        wa_ppn <= m.ppn;
        wa_size <= m.size;
        wa_r <= m.r;
        wa_w <= m.w;
        if (rid_contained && wr_rid == CONTAINED_RID) begin
          wa_kind <= `SK_WACK_CONTAINED;
          contained_answer[wr_slot] = 1;
          contained++;
        end else if (join_w >= 0) begin
          wa_kind   <= `SK_WACK_JOIN;
          wa_walker <= join_w;
          waiting_slot[join_w].push_back(wr_slot);
          waiting_rid[join_w].push_back(wr_rid);
          joins++;
        end else if (recent >= 0) begin
          wa_kind <= `SK_WACK_RESULT;
          results++;
        end else if (($urandom % 100) < result_percent && !wr_rsv_valid) begin
          wa_kind <= `SK_WACK_RESULT;
          results++;
        end else if (start >= 0 && (wr_rsv_valid || (!wait_entering &&
                                    (start_same_rid ? wr_start_ok_extra : wr_start_ok)))) begin
          wa_kind   <= `SK_WACK_START;
          wa_walker <= start;
          if (!wr_rsv_valid) start_mask[start] = 1'b1;
          walker[start].state = W_BUSY;
          walker[start].done_at = now + walk_min + ($urandom % walk_max);
          walker[start].rid = wr_rid;
          walker[start].domain = wr_domain;
          walker[start].pasid = wr_pasid;
          walker[start].vpn = wr_vpn;
          walker[start].m = m;
          walker[start].recent = 0;
          waiting_slot[start] = {wr_slot};
          waiting_rid[start] = {wr_rid};
          starts++;
        end else begin
          wa_kind <= `SK_WACK_WAIT;
          waits++;
        end
      end

      // delivery, one a cycle
      dl_valid <= 0;
      dl_rewait_others <= 0;
      begin
        bit sent;
        sent = 0;
        for (int w = 0; w < `SK_WALKERS; w++) begin
          if (!sent && walker[w].state == W_BUSY && walker[w].done_at <= now) begin
            sent = 1;
            dl_valid <= 1;
            dl_walker <= w;
            dl_status <= walker[w].m.status;
            dl_reason <= walker[w].m.reason;
            dl_ppn <= walker[w].m.ppn;
            dl_size <= walker[w].m.size;
            dl_r <= walker[w].m.r;
            dl_w <= walker[w].m.w;
            dl_rid <= walker[w].rid;
            if (rid_contained && walker[w].rid == CONTAINED_RID) begin
              dl_status <= `SK_ST_PAGE_FAULT;
              dl_reason <= `SK_PF_CONTAINED;
              dl_rewait_others <= 1;
              for (int i = 0; i < waiting_slot[w].size(); i++)
              if (waiting_rid[w][i] == CONTAINED_RID) contained_answer[waiting_slot[w][i]] = 1;
              cut++;
            end else begin
              walker[w].recent = 1;
              walker[w].recent_until = now + 2;
            end
            walker[w].state = W_FREE;
          end
        end
      end

      // a walker started for a new miss counts from the cycle after its answer
      for (int w = 0; w < `SK_WALKERS; w++) begin
        free_vec[w] <= walker[w].state == W_FREE;
        walker_held[w] <= walker[w].state != W_FREE && !start_mask[w];
      end
      started_now <= start_mask;

      for (int w = 0; w < `SK_WALKERS; w++)
      if (walker[w].state == W_RESERVED && now - walker[w].reserved_at > 200)
        $error("ptw: walker %0d reserved for %0d cycles", w, now - walker[w].reserved_at);
    end
  end

endmodule
