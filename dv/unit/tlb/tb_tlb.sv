`timescale 1ns / 1ps
`include "sk_defs.vh"

module tb_tlb;

  // lookup expectations set by directed tests
  localparam int EXPECT_T3_HIT = 1;
  localparam int EXPECT_T5_HIT = 2;
  localparam int EXPECT_T3_MISS = 4;
  localparam int EXPECT_T5_MISS = 8;
  localparam int EXPECT_MISS = EXPECT_T3_MISS | EXPECT_T5_MISS;

  // visibility of a model entry to a lookup
  localparam int SEEN_NO = 0;
  localparam int SEEN_MAYBE = 1;
  localparam int SEEN_YES = 2;

  localparam bit [1:0] KIND_S2_ONLY = 2'd1;
  localparam bit [1:0] KIND_S1_ONLY = 2'd2;
  localparam bit [1:0] KIND_NESTED = 2'd3;
  localparam int SPLIT_SIZE = 21;
  localparam int SETS = 256;
  localparam int WALKERS = `SK_WALKERS;

  typedef struct {
    bit [`SK_DOM_W-1:0]    domain;
    bit [`SK_PASID_W-1:0]  pasid;
    bit [1:0]              kind;
    bit [`SK_VPN_W-1:0]    vpn;
    int                    size;
    bit [`SK_PPN_W-1:0]    ppn;
    bit                    r;
    bit                    w;
    bit [`SK_WALKER_W-1:0] walker;
    int                    accept_t;
    int                    grant_t;
    int                    fp_t;
    bit                    inv_seen;
    bit                    dropped;
  } fill_t;

  typedef struct {
    bit [`SK_VPN_W-1:0]   vpn;
    bit                   pasid_valid;
    bit [`SK_PASID_W-1:0] pasid;
    bit                   c2_hit;
    bit                   c2_stale;
    bit [`SK_ST_W-1:0]    c2_status;
    bit [`SK_DOM_W-1:0]   domain;
    bit [`SK_MODE_W-1:0]  mode;
    int                   expect_flags;
    int                   t3_size;
  } look_t;

  typedef struct {
    bit [`SK_INV_W-1:0]   kind;
    bit [`SK_DOM_W-1:0]   domain;
    bit [`SK_PASID_W-1:0] pasid;
    bit                   all_pasid;
    bit                   stage2;
    bit                   all_addr;
    bit [`SK_VPN_W-1:0]   vpn;
    int                   size;
    int                   start_t;
    int                   scans;
    int                   expected_scans;
    int                   last_scan_t;
    int                   done_t;
  } inv_t;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // dut
  logic [`SK_OP_W-1:0] p1_op;
  logic p1_pasid_valid;
  logic [`SK_PASID_W-1:0] p1_pasid;
  logic [`SK_VA_W-1:0] p1_addr;
  logic mnt_valid;
  logic mnt_scan;
  logic c2_hit;
  logic c2_stale;
  logic [`SK_ST_W-1:0] c2_status;
  logic [`SK_DOM_W-1:0] c2_domain;
  logic [`SK_MODE_W-1:0] c2_mode;
  logic t3_hit;
  logic [`SK_PPN_W-1:0] t3_ppn;
  logic [`SK_SIZE_W-1:0] t3_size;
  logic t3_r;
  logic t3_w;
  logic t5_hit;
  logic [`SK_PPN_W-1:0] t5_ppn;
  logic [`SK_SIZE_W-1:0] t5_size;
  logic t5_r;
  logic t5_w;
  logic fl_valid;
  logic fl_ready;
  logic [`SK_WALKER_W-1:0] fl_walker;
  logic [`SK_DOM_W-1:0] fl_domain;
  logic [`SK_PASID_W-1:0] fl_pasid;
  logic fl_s1;
  logic fl_s2;
  logic [`SK_VPN_W-1:0] fl_vpn;
  logic [`SK_SIZE_W-1:0] fl_size;
  logic [`SK_PPN_W-1:0] fl_ppn;
  logic fl_r;
  logic fl_w;
  logic fp_valid;
  logic [`SK_WALKER_W-1:0] fp_walker;
  logic inv_valid;
  logic [`SK_INV_W-1:0] inv_type;
  logic [`SK_DOM_W-1:0] inv_domain;
  logic [`SK_PASID_W-1:0] inv_pasid;
  logic inv_all_pasid;
  logic inv_stage2;
  logic inv_all_addr;
  logic [`SK_VPN_W-1:0] inv_vpn;
  logic [`SK_SIZE_W-1:0] inv_size;
  logic inv_done;

  sk_tlb dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .p1_op         (p1_op),
      .p1_pasid_valid(p1_pasid_valid),
      .p1_pasid      (p1_pasid),
      .p1_addr       (p1_addr),
      .mnt_valid     (mnt_valid),
      .mnt_scan      (mnt_scan),
      .c2_hit        (c2_hit),
      .c2_stale      (c2_stale),
      .c2_status     (c2_status),
      .c2_domain     (c2_domain),
      .c2_mode       (c2_mode),
      .t3_hit        (t3_hit),
      .t3_ppn        (t3_ppn),
      .t3_size       (t3_size),
      .t3_r          (t3_r),
      .t3_w          (t3_w),
      .t5_hit        (t5_hit),
      .t5_ppn        (t5_ppn),
      .t5_size       (t5_size),
      .t5_r          (t5_r),
      .t5_w          (t5_w),
      .fl_valid      (fl_valid),
      .fl_ready      (fl_ready),
      .fl_walker     (fl_walker),
      .fl_domain     (fl_domain),
      .fl_pasid      (fl_pasid),
      .fl_s1         (fl_s1),
      .fl_s2         (fl_s2),
      .fl_vpn        (fl_vpn),
      .fl_size       (fl_size),
      .fl_ppn        (fl_ppn),
      .fl_r          (fl_r),
      .fl_w          (fl_w),
      .fp_valid      (fp_valid),
      .fp_walker     (fp_walker),
      .inv_valid     (inv_valid),
      .inv_type      (inv_type),
      .inv_domain    (inv_domain),
      .inv_pasid     (inv_pasid),
      .inv_all_pasid (inv_all_pasid),
      .inv_stage2    (inv_stage2),
      .inv_all_addr  (inv_all_addr),
      .inv_vpn       (inv_vpn),
      .inv_size      (inv_size),
      .inv_done      (inv_done)
  );

  // model state
  fill_t fills[$];
  inv_t invs[$];
  look_t look_at[int];
  int active_inv;
  int inv_hold;
  int inv_gap;

  // stimulus from the tests
  fill_t fill_q[$];
  look_t look_q[$];
  inv_t inv_q[$];
  bit fl_busy;
  int fl_index;
  int inv_after_grant;
  int armed_grant_t;

  // knobs
  bit random_on;
  int grant_percent;
  int look_percent;
  int fill_percent;
  int inv_percent;
  int reset_at;
  int reset_left;

  // counters
  int now;
  int errors;
  localparam int ERROR_LIMIT = 10;
  int checked_t3;
  int checked_t5;
  int hits_t3;
  int hits_t5;
  int required_hits;
  int scans_seen;
  int drops_seen;
  int tests_passed;

  // pools for random traffic
  bit [`SK_DOM_W-1:0] domain_pool[6];
  bit [`SK_PASID_W-1:0] pasid_pool[4];
  bit [`SK_VPN_W-1:0] region_pool[6];

  task automatic fail(input string message);
    errors++;
    $error("cycle %0d: %s", now, message);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_tlb: stopped after %0d errors", errors);
  endtask

  function automatic bit [`SK_VPN_W-1:0] random_vpn();
    return `SK_VPN_W'({$urandom, $urandom});
  endfunction

  function automatic bit [`SK_PPN_W-1:0] random_ppn();
    return `SK_PPN_W'({$urandom, $urandom});
  endfunction

  // page geometry
  function automatic bit [`SK_VPN_W-1:0] low_mask(input int size);
    bit [`SK_VPN_W-1:0] mask = '0;
    for (int i = 0; i < `SK_VPN_W; i++) if (i + 12 < size) mask[i] = 1'b1;
    return mask;
  endfunction

  function automatic int splinter(input int size);
    return (size >= SPLIT_SIZE) ? SPLIT_SIZE : 12;
  endfunction

  function automatic bit covers(input bit [`SK_VPN_W-1:0] base, input int size,
                                input bit [`SK_VPN_W-1:0] vpn);
    return ((base ^ vpn) & ~low_mask(size)) == '0;
  endfunction

  function automatic bit [`SK_PPN_W-1:0] frame(input fill_t f, input bit [`SK_VPN_W-1:0] vpn);
    bit [`SK_VPN_W-1:0] mask = low_mask(f.size);
    bit [`SK_VPN_W-1:0] page = {{(`SK_VPN_W - `SK_PPN_W) {1'b0}}, f.ppn};
    page = (page & ~mask) | (vpn & mask);
    return page[`SK_PPN_W-1:0];
  endfunction

  function automatic int set_of(input fill_t f);
    bit [7:0] spread = {<<{f.domain[7:0]}};
    bit [7:0] small_set = f.vpn[7:0] ^ spread;
    bit [7:0] large_set = f.vpn[16:9] ^ spread;
    if (f.size >= SPLIT_SIZE) return SETS + int'(large_set);
    return int'(small_set);
  endfunction

  function automatic bit [2:0] mode_of(input bit [1:0] kind);
    case (kind)
      KIND_S2_ONLY: return `SK_MODE_S2;
      KIND_S1_ONLY: return `SK_MODE_S1;
      default: return `SK_MODE_NESTED;
    endcase
  endfunction

  function automatic bit [1:0] kind_of(input bit [2:0] mode);
    case (mode)
      `SK_MODE_S2: return KIND_S2_ONLY;
      `SK_MODE_S1: return KIND_S1_ONLY;
      `SK_MODE_NESTED: return KIND_NESTED;
      default: return 2'd0;
    endcase
  endfunction

  // invalidation rule on an entry of the given page size
  function automatic bit inv_match(input inv_t i, input fill_t f, input int size);
    bit overlap;
    bit [`SK_VPN_W-1:0] compare = ~(low_mask(size) | low_mask(i.size));
    if (i.kind != `SK_INV_PAGES || f.domain != i.domain) return 1'b0;
    overlap = i.all_addr || (((f.vpn ^ i.vpn) & compare) == '0);
    if (i.stage2) return (f.kind == KIND_NESTED) || (f.kind == KIND_S2_ONLY && overlap);
    return f.kind[1] && (i.all_pasid || f.pasid == i.pasid) && overlap;
  endfunction

  function automatic int scans_for(input inv_t i);
    int span;
    if (i.kind != `SK_INV_PAGES) return 0;
    if (i.stage2 || i.all_addr) return SETS;
    span = i.size - 12;
    if (span > 8) span = 8;
    if (span < 0) span = 0;
    return 1 << span;
  endfunction

  // how a lookup issued at t sees fill index at page size
  function automatic int seen(input int index, input int size, input int t);
    fill_t f = fills[index];
    int result;
    if (f.grant_t < 0 || f.grant_t >= t) return SEEN_NO;
    if (f.fp_t < 0) result = SEEN_MAYBE;
    else if (f.dropped) return SEEN_NO;
    else result = SEEN_YES;
    foreach (invs[k]) begin
      if (invs[k].start_t > f.grant_t && inv_match(invs[k], f, size)) begin
        if (invs[k].last_scan_t >= 0 && t > invs[k].last_scan_t) return SEEN_NO;
        if (t >= invs[k].start_t) result = SEEN_MAYBE;
      end
    end
    return result;
  endfunction

  // no later fill went to the same iotlb set before t
  function automatic bit kept(input int index, input int t);
    int set = set_of(fills[index]);
    foreach (fills[g]) begin
      if (g != index && fills[g].grant_t > fills[index].grant_t && fills[g].grant_t < t && set_of(
              fills[g]
          ) == set)
        return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit key_match(input fill_t f, input look_t l);
    bit [`SK_PASID_W-1:0] pasid = l.pasid_valid ? l.pasid : '0;
    return f.domain == l.domain && f.pasid == pasid && f.kind == kind_of(l.mode);
  endfunction

  function automatic bit lookup_ok(input look_t l);
    return l.c2_hit && l.c2_status == `SK_ST_OK && kind_of(l.mode) != 2'd0;
  endfunction

  // micro-tlb result of the lookup issued at t
  task automatic check_t3(input look_t l, input int t);
    bit found = 1'b0;
    int sizes[2];
    checked_t3++;
    if (t3_hit) hits_t3++;
    if (!lookup_ok(l)) begin
      if (t3_hit) fail("micro-tlb hit on a lookup that cannot hit");
      return;
    end
    foreach (fills[i]) begin
      if (!key_match(fills[i], l)) continue;
      sizes[0] = fills[i].size;
      sizes[1] = splinter(fills[i].size);
      foreach (sizes[s]) begin
        if (covers(
                fills[i].vpn, sizes[s], l.vpn
            ) && seen(
                i, sizes[s], t
            ) != SEEN_NO && t3_hit && int'(t3_size) == sizes[s] && t3_ppn == frame(
                fills[i], l.vpn
            ) && t3_r == fills[i].r && t3_w == fills[i].w)
          found = 1'b1;
      end
    end
    if (t3_hit && !found)
      fail($sformatf(
           "micro-tlb hit vpn %h size %0d ppn %h matches no live entry", l.vpn, t3_size, t3_ppn));
    if ((l.expect_flags & EXPECT_T3_HIT) != 0) begin
      required_hits++;
      if (!t3_hit) fail($sformatf("micro-tlb miss on vpn %h, hit expected", l.vpn));
      else if (int'(t3_size) != l.t3_size)
        fail($sformatf("micro-tlb size %0d on vpn %h, %0d expected", t3_size, l.vpn, l.t3_size));
    end
    if ((l.expect_flags & EXPECT_T3_MISS) != 0 && t3_hit)
      fail($sformatf("micro-tlb hit on vpn %h, miss expected", l.vpn));
  endtask

  // iotlb result of the lookup issued at t
  task automatic check_t5(input look_t l, input int t);
    bit found = 1'b0;
    bit must = 1'b0;
    int size;
    int view;
    checked_t5++;
    if (t5_hit) hits_t5++;
    if (!lookup_ok(l)) begin
      if (t5_hit) fail("iotlb hit on a lookup that cannot hit");
      return;
    end
    foreach (fills[i]) begin
      if (!key_match(fills[i], l)) continue;
      size = splinter(fills[i].size);
      if (!covers(fills[i].vpn, size, l.vpn)) continue;
      view = seen(i, size, t);
      if (view == SEEN_NO) continue;
      if (t5_hit && int'(t5_size) == size && t5_ppn == frame(
              fills[i], l.vpn
          ) && t5_r == fills[i].r && t5_w == fills[i].w)
        found = 1'b1;
      if (view == SEEN_YES && kept(i, t)) must = 1'b1;
    end
    if (t5_hit && !found)
      fail($sformatf(
           "iotlb hit vpn %h size %0d ppn %h matches no live entry", l.vpn, t5_size, t5_ppn));
    if (!t5_hit && must)
      fail($sformatf("iotlb miss on vpn %h domain %h, entry must be present", l.vpn, l.domain));
    if (must) required_hits++;
    if ((l.expect_flags & EXPECT_T5_HIT) != 0) begin
      required_hits++;
      if (!t5_hit) fail($sformatf("iotlb miss on vpn %h, hit expected", l.vpn));
    end
    if ((l.expect_flags & EXPECT_T5_MISS) != 0 && t5_hit)
      fail($sformatf("iotlb hit on vpn %h, miss expected", l.vpn));
  endtask

  // random traffic
  function automatic int pick_size();
    int roll = $urandom_range(0, 99);
    if (roll < 40) return 12;
    if (roll < 65) return 21;
    if (roll < 80) return 30;
    if (roll < 85) return 39;
    return $urandom_range(13, 38);
  endfunction

  function automatic fill_t random_fill();
    fill_t f;
    f.domain = domain_pool[$urandom_range(0, 5)];
    f.pasid  = pasid_pool[$urandom_range(0, 3)];
    f.kind   = 2'($urandom_range(1, 3));
    f.size   = pick_size();
    f.vpn    = region_pool[$urandom_range(0, 5)] ^ `SK_VPN_W'($urandom_range(0, 1023));
    f.ppn    = random_ppn();
    f.r      = 1'($urandom);
    f.w      = 1'($urandom);
    return f;
  endfunction

  function automatic look_t lookup_of(input fill_t f, input bit [`SK_VPN_W-1:0] vpn,
                                      input int expect_flags, input int micro_size);
    look_t l;
    l.vpn = vpn;
    l.pasid_valid = (f.pasid != 0) || 1'($urandom);
    l.pasid = l.pasid_valid ? f.pasid : `SK_PASID_W'($urandom);
    l.c2_hit = 1'b1;
    l.c2_stale = 1'b0;
    l.c2_status = `SK_ST_OK;
    l.domain = f.domain;
    l.mode = mode_of(f.kind);
    l.expect_flags = expect_flags;
    l.t3_size = micro_size;
    return l;
  endfunction

  function automatic look_t random_lookup();
    look_t l;
    fill_t f;
    if (fills.size() > 0 && $urandom_range(0, 99) < 70) begin
      f = fills[fills.size()-1-$urandom_range(0, (fills.size()>48)?47 : fills.size()-1)];
      l = lookup_of(f, f.vpn ^ (low_mask(f.size) & random_vpn()), 0, 0);
      if ($urandom_range(0, 3) == 0) l.vpn = f.vpn;
    end else begin
      l = lookup_of(random_fill(), random_fill().vpn, 0, 0);
    end
    if ($urandom_range(0, 19) == 0) l.c2_hit = 1'b0;
    if ($urandom_range(0, 19) == 0) l.c2_status = `SK_ST_INVALID_DTE;
    if ($urandom_range(0, 19) == 0) l.c2_stale = 1'b1;
    if ($urandom_range(0, 14) == 0) l.mode = 3'($urandom_range(0, 7));
    return l;
  endfunction

  function automatic inv_t random_inv();
    inv_t i;
    fill_t f = (fills.size() > 0) ? fills[$urandom_range(0, fills.size()-1)] : random_fill();
    int roll = $urandom_range(0, 99);
    i.kind = (roll < 12) ? `SK_INV_DEVICE : `SK_INV_PAGES;
    i.domain = ($urandom_range(0, 3) != 0) ? f.domain : domain_pool[$urandom_range(0, 5)];
    i.pasid = ($urandom_range(0, 3) != 0) ? f.pasid : pasid_pool[$urandom_range(0, 3)];
    i.all_pasid = $urandom_range(0, 3) == 0;
    i.stage2 = $urandom_range(0, 3) == 0;
    i.all_addr = $urandom_range(0, 9) == 0;
    roll = $urandom_range(0, 99);
    i.size = (roll < 40) ?
        12 : (roll < 60) ? 21 : (roll < 90) ? $urandom_range(12, 39) : $urandom_range(40, 63);
    i.vpn = f.vpn & ~low_mask(i.size);
    return i;
  endfunction

  // results and handshakes of the cycle that ends at this edge
  task automatic sample_cycle();
    bit found;

    // fill answers
    if (fp_valid) begin
      found = 1'b0;
      foreach (fills[i]) begin
        if (!found && fills[i].fp_t < 0 && fills[i].walker == fp_walker) begin
          found = 1'b1;
          fills[i].fp_t = now;
          fills[i].dropped = fills[i].inv_seen;
          if (fills[i].dropped) drops_seen++;
        end
      end
      if (!found) fail($sformatf("fp for walker %0d without a fill", fp_walker));
    end

    // fill handshake
    if (fl_valid && fl_ready) begin
      fill_q[fl_index].accept_t = now;
      fill_q[fl_index].grant_t = -1;
      fill_q[fl_index].fp_t = -1;
      fill_q[fl_index].inv_seen = 1'b0;
      fill_q[fl_index].dropped = 1'b0;
      fills.push_back(fill_q[fl_index]);
      fill_q.delete(fl_index);
      fl_busy = 1'b0;
    end
    if (inv_valid) begin
      foreach (fills[i]) if (fills[i].fp_t < 0) fills[i].inv_seen = 1'b1;
    end

    // operation entering in this cycle
    if (p1_op == `SK_OP_FILL) begin
      found = 1'b0;
      foreach (fills[i]) begin
        if (!found && fills[i].grant_t < 0 && fills[i].fp_t < 0 && fills[i].accept_t < now) begin
          found = 1'b1;
          fills[i].grant_t = now;
        end
      end
      if (!found) fail("fill granted with no fill waiting");
      if (inv_after_grant >= 0 && armed_grant_t < 0) armed_grant_t = now;
    end
    if (p1_op == `SK_OP_SCAN) begin
      scans_seen++;
      if (active_inv < 0) fail("scan step outside an invalidation");
      else begin
        invs[active_inv].scans++;
        if (invs[active_inv].scans == invs[active_inv].expected_scans)
          invs[active_inv].last_scan_t = now;
        if (invs[active_inv].scans > invs[active_inv].expected_scans)
          fail($sformatf(
               "scan step %0d beyond the %0d the range needs",
               invs[active_inv].scans,
               invs[active_inv].expected_scans
               ));
      end
    end

    // results
    if (look_at.exists(now - 2)) check_t3(look_at[now-2], now - 2);
    else if (t3_hit) fail("micro-tlb hit without a lookup");
    if (look_at.exists(now - 4)) begin
      check_t5(look_at[now-4], now - 4);
      look_at.delete(now - 4);
    end else if (t5_hit) fail("iotlb hit without a lookup");

    // invalidation done
    if (inv_done) begin
      if (active_inv < 0 || invs[active_inv].done_t >= 0) fail("inv_done without an invalidation");
      else begin
        invs[active_inv].done_t = now;
        if (invs[active_inv].kind == `SK_INV_PAGES) begin
          if (invs[active_inv].scans != invs[active_inv].expected_scans)
            fail($sformatf(
                 "inv_done after %0d of %0d scan steps",
                 invs[active_inv].scans,
                 invs[active_inv].expected_scans
                 ));
          else if (now < invs[active_inv].last_scan_t + 4)
            fail("inv_done before the last scan step left the pipeline");
        end else if (now > invs[active_inv].start_t + 2) begin
          fail("inv_done late for an invalidation without scan");
        end
        inv_hold = $urandom_range(0, 4);
      end
    end

    // maintenance requests
    if (mnt_valid && mnt_scan) begin
      if (active_inv < 0 || invs[active_inv].scans >= invs[active_inv].expected_scans)
        fail("scan requested with no step left");
    end
    if (mnt_valid && !mnt_scan) begin
      found = 1'b0;
      foreach (fills[i])
      if (fills[i].grant_t < 0 && fills[i].fp_t < 0 && fills[i].accept_t < now) found = 1'b1;
      if (!found) fail("fill requested with no fill waiting");
    end

  endtask

  // inputs of the next cycle, as sk_req, sk_ctx, sk_ptw and sk_cmd drive them
  task automatic drive_cycle();
    int index;
    look_t l;
    bit grant;
    bit found;

    // entry arbiter
    grant = mnt_valid && ($urandom_range(0, 99) < grant_percent);
    p1_op <= `SK_OP_NONE;
    p1_pasid_valid <= 1'($urandom);
    p1_pasid <= `SK_PASID_W'($urandom);
    p1_addr <= {$urandom, $urandom};
    if (grant) begin
      p1_op <= mnt_scan ? `SK_OP_SCAN : `SK_OP_FILL;
    end else if (look_q.size() > 0 || (random_on && $urandom_range(0, 99) < look_percent)) begin
      if (look_q.size() > 0) l = look_q.pop_front();
      else l = random_lookup();
      look_at[now+1] = l;
      p1_op <= `SK_OP_LOOKUP;
      p1_pasid_valid <= l.pasid_valid;
      p1_pasid <= l.pasid;
      p1_addr <= {l.vpn, 12'($urandom)};
    end

    // device context of the operation entering now
    if (look_at.exists(now)) begin
      c2_hit <= look_at[now].c2_hit;
      c2_stale <= look_at[now].c2_stale;
      c2_status <= look_at[now].c2_status;
      c2_domain <= look_at[now].domain;
      c2_mode <= look_at[now].mode;
    end else begin
      c2_hit <= 1'($urandom);
      c2_stale <= 1'($urandom);
      c2_status <= `SK_ST_W'($urandom);
      c2_domain <= `SK_DOM_W'($urandom);
      c2_mode <= `SK_MODE_W'($urandom);
    end

    // walker fills
    if (!fl_busy && random_on && fill_q.size() == 0 && $urandom_range(0, 99) < fill_percent)
      fill_q.push_back(random_fill());
    if (!fl_busy && fill_q.size() > 0) begin
      index = -1;
      for (int walker = 0; walker < WALKERS && index < 0; walker++) begin
        found = 1'b0;
        foreach (fills[i]) if (fills[i].fp_t < 0 && int'(fills[i].walker) == walker) found = 1'b1;
        if (!found) index = walker;
      end
      if (index >= 0) begin
        fl_index = 0;
        fill_q[0].walker = `SK_WALKER_W'(index);
        fl_busy = 1'b1;
      end
    end
    fl_valid <= fl_busy;
    if (fl_busy) begin
      fl_walker <= fill_q[fl_index].walker;
      fl_domain <= fill_q[fl_index].domain;
      fl_pasid <= fill_q[fl_index].pasid;
      fl_s1 <= fill_q[fl_index].kind[1];
      fl_s2 <= fill_q[fl_index].kind[0];
      fl_vpn <= fill_q[fl_index].vpn;
      fl_size <= `SK_SIZE_W'(fill_q[fl_index].size);
      fl_ppn <= fill_q[fl_index].ppn;
      fl_r <= fill_q[fl_index].r;
      fl_w <= fill_q[fl_index].w;
    end

    // invalidation commands
    if (active_inv >= 0 && invs[active_inv].done_t >= 0) begin
      if (inv_hold > 0) inv_hold--;
      else begin
        inv_valid <= 1'b0;
        active_inv = -1;
        inv_gap = $urandom_range(1, 3);
      end
    end else if (active_inv < 0) begin
      if (inv_gap > 0) inv_gap--;
      if (random_on && inv_q.size() == 0 && $urandom_range(0, 999) < inv_percent)
        inv_q.push_back(random_inv());
      if (inv_gap == 0 && inv_q.size() > 0
          && (inv_after_grant < 0 || (armed_grant_t >= 0 && now == armed_grant_t + inv_after_grant)))
      begin
        inv_t i = inv_q.pop_front();
        i.start_t = now + 1;
        i.scans = 0;
        i.expected_scans = scans_for(i);
        i.last_scan_t = -1;
        i.done_t = -1;
        invs.push_back(i);
        active_inv = invs.size() - 1;
        inv_after_grant = -1;
        armed_grant_t = -1;
        inv_valid <= 1'b1;
        inv_type <= i.kind;
        inv_domain <= i.domain;
        inv_pasid <= i.pasid;
        inv_all_pasid <= i.all_pasid;
        inv_stage2 <= i.stage2;
        inv_all_addr <= i.all_addr;
        inv_vpn <= i.vpn;
        inv_size <= `SK_SIZE_W'(i.size);
      end
    end
  endtask

  // queued stimulus survives a reset, anything the dut had taken does not
  task automatic clear_model();
    fills.delete();
    invs.delete();
    look_at.delete();
    active_inv = -1;
    inv_hold = 0;
    inv_gap = 0;
    fl_busy = 1'b0;
    inv_after_grant = -1;
    armed_grant_t = -1;
  endtask

  // inputs are random while the dut is in reset
  task automatic drive_reset();
    p1_op <= `SK_OP_W'($urandom);
    p1_pasid_valid <= 1'($urandom);
    p1_pasid <= `SK_PASID_W'($urandom);
    p1_addr <= {$urandom, $urandom};
    c2_hit <= 1'($urandom);
    c2_stale <= 1'($urandom);
    c2_status <= `SK_ST_W'($urandom);
    c2_domain <= `SK_DOM_W'($urandom);
    c2_mode <= `SK_MODE_W'($urandom);
    fl_valid <= 1'($urandom);
    fl_walker <= `SK_WALKER_W'($urandom);
    fl_vpn <= random_vpn();
    fl_ppn <= random_ppn();
    inv_valid <= 1'b0;
  endtask

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      if (fl_ready) fail("fl_ready in reset");
    end else begin
      sample_cycle();
    end
    if (reset_at > 0 && now >= reset_at) begin
      reset_left = 3;
      reset_at   = 0;
    end
    if (reset_left > 0) begin
      reset_left--;
      rst_n <= 1'b0;
      clear_model();
      drive_reset();
    end else begin
      rst_n <= 1'b1;
      drive_cycle();
    end
  end

  // test steps
  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic drain();
    int quiet = 0;
    int guard = 0;
    while (quiet < 8) begin
      @(posedge clk);
      guard++;
      if (guard > 20000) begin
        fail($sformatf(
             "drain timed out: fills queued %0d, lookups queued %0d, invalidations queued %0d, active %0d, presenting %0b",
             fill_q.size(),
             look_q.size(),
             inv_q.size(),
             active_inv,
             fl_busy
             ));
        return;
      end
      if (fill_q.size() == 0 && look_q.size() == 0 && inv_q.size() == 0 && active_inv < 0
          && !fl_busy && !mnt_valid && look_at.size() == 0 && !fp_valid)
        quiet++;
      else quiet = 0;
    end
    foreach (fills[i]) if (fills[i].fp_t < 0) fail("fill never answered on fp");
  endtask

  task automatic fill(input fill_t f);
    fill_q.push_back(f);
    drain();
  endtask

  task automatic look(input fill_t f, input bit [`SK_VPN_W-1:0] vpn, input int expect_flags,
                      input int micro_size = 0);
    look_q.push_back(lookup_of(f, vpn, expect_flags, micro_size));
  endtask

  task automatic invalidate(input bit stage2, input bit [`SK_DOM_W-1:0] domain,
                            input bit [`SK_PASID_W-1:0] pasid, input bit all_pasid,
                            input bit all_addr, input bit [`SK_VPN_W-1:0] vpn, input int size);
    inv_t i;
    i.kind = `SK_INV_PAGES;
    i.domain = domain;
    i.pasid = pasid;
    i.all_pasid = all_pasid;
    i.stage2 = stage2;
    i.all_addr = all_addr;
    i.vpn = vpn;
    i.size = size;
    inv_q.push_back(i);
    drain();
  endtask

  function automatic fill_t make_fill(input bit [`SK_DOM_W-1:0] domain,
                                      input bit [`SK_PASID_W-1:0] pasid, input bit [1:0] kind,
                                      input bit [`SK_VPN_W-1:0] vpn, input int size);
    fill_t f;
    f.domain = domain;
    f.pasid = pasid;
    f.kind = kind;
    f.vpn = vpn;
    f.size = size;
    f.ppn = random_ppn();
    f.r = 1'($urandom);
    f.w = 1'($urandom);
    return f;
  endfunction

  task automatic do_reset();
    reset_left = 3;
    do @(posedge clk); while (reset_left > 0 || !rst_n);
  endtask

  task automatic finish_test(input string name, input int errors_before);
    drain();
    if (errors == errors_before) begin
      tests_passed++;
      $display("test %s passed", name);
    end else begin
      $display("test %s FAILED", name);
    end
  endtask

  // hits, misses and the fields that must match
  task automatic test_basic();
    fill_t f;
    fill_t other;
    look_t l;
    int errors_at_start = errors;
    do_reset();
    for (int kind = 1; kind <= 3; kind++) begin
      f = make_fill(16'h1234 + 16'(kind), 20'h00005, 2'(kind), 52'h0_0000_4567_8000 + 52'(kind),
                    12);
      fill(f);
      look(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, 12);
      look(f, f.vpn + 1, EXPECT_MISS);
      other = f;
      other.domain = f.domain ^ 16'h0100;
      look(other, f.vpn, EXPECT_MISS);
      other = f;
      other.pasid = f.pasid + 1;
      look(other, f.vpn, EXPECT_MISS);
      other = f;
      other.kind = 2'((kind % 3) + 1);
      look(other, f.vpn, EXPECT_MISS);
      l = lookup_of(f, f.vpn, EXPECT_MISS, 0);
      l.c2_hit = 1'b0;
      look_q.push_back(l);
      l = lookup_of(f, f.vpn, EXPECT_MISS, 0);
      l.c2_status = `SK_ST_DT_HW_ERROR;
      look_q.push_back(l);
      l = lookup_of(f, f.vpn, EXPECT_MISS, 0);
      l.mode = `SK_MODE_PASS;
      look_q.push_back(l);
      l = lookup_of(f, f.vpn, EXPECT_MISS, 0);
      l.mode = `SK_MODE_BLOCKED;
      look_q.push_back(l);
      drain();
    end

    // requests without a pasid use pasid 0 whatever the bus carries
    f = make_fill(16'h0042, 20'h0, KIND_S1_ONLY, 52'h0_0000_0001_2000, 12);
    fill(f);
    l = lookup_of(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, 12);
    l.pasid_valid = 1'b0;
    l.pasid = 20'habcde;
    look_q.push_back(l);
    l.pasid_valid = 1'b1;
    l.pasid = 20'h0;
    look_q.push_back(l);
    finish_test("basic", errors_at_start);
  endtask

  // every page size, the micro-tlb keeps the true one
  task automatic test_sizes();
    fill_t f;
    bit [`SK_VPN_W-1:0] vpn;
    int errors_at_start = errors;
    do_reset();
    for (int size = 12; size <= 39; size++) begin
      f = make_fill(16'h0200 + 16'(size), 20'h7, 2'($urandom_range(1, 3)), random_vpn(), size);
      fill(f);
      look(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, size);
      vpn = f.vpn ^ (low_mask(size) & random_vpn());
      look(f, vpn, EXPECT_T3_HIT, size);
      look(f, (f.vpn | low_mask(size)) + 1, EXPECT_MISS);
      look(f, (f.vpn & ~low_mask(size)) - 1, EXPECT_MISS);
      drain();
    end
    finish_test("sizes", errors_at_start);
  endtask

  // pages of 1 GiB and more live in the iotlb as the 2 MiB splinter of the request
  task automatic test_splinter();
    fill_t f;
    fill_t filler;
    bit [`SK_VPN_W-1:0] away;
    int errors_at_start = errors;
    do_reset();
    for (int size = 30; size <= 39; size += 9) begin
      f = make_fill(16'h0777, 20'h3, KIND_NESTED, random_vpn(), size);
      away = f.vpn ^ 52'h200;
      fill(f);
      look(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, size);
      look(f, away, EXPECT_T3_HIT | EXPECT_T5_MISS, size);
      drain();

      // push the fill out of the micro-tlb, then copy the splinter back in
      for (int i = 0; i < 32; i++) begin
        filler = make_fill(16'h0900 + 16'(i), 20'h0, KIND_S2_ONLY, 52'(i) << 20, 12);
        fill_q.push_back(filler);
      end
      drain();
      look(f, f.vpn, EXPECT_T3_MISS | EXPECT_T5_HIT);
      drain();
      look(f, f.vpn ^ 52'h1, EXPECT_T3_HIT | EXPECT_T5_HIT, SPLIT_SIZE);
      look(f, away, EXPECT_MISS);
      drain();
    end
    finish_test("splinter", errors_at_start);
  endtask

  // set index = page bits xor low domain bits
  task automatic test_hash();
    fill_t f[$];
    int errors_at_start = errors;
    do_reset();
    for (int i = 0; i < 24; i++) begin
      f.push_back(make_fill(16'h5500 + 16'(i), 20'h1, KIND_S1_ONLY, 52'h0_00ab_cdef_0000, 12));
      f.push_back(make_fill(16'h5500 + 16'(i), 20'h1, KIND_S1_ONLY, 52'h0_00ab_cdef_0000, 21));
    end
    // four domains that share their low bits fill one set
    for (int i = 0; i < 4; i++)
      f.push_back(make_fill(16'h0133 + (16'(i) << 8), 20'h2, KIND_S2_ONLY, 52'h0_0000_0000_0100, 12
                  ));
    foreach (f[i]) fill_q.push_back(f[i]);
    drain();
    foreach (f[i]) look(f[i], f[i].vpn, EXPECT_T5_HIT);
    finish_test("hash", errors_at_start);
  endtask

  // invalidation by stage, pasid and range
  task automatic test_invalidate();
    bit [`SK_DOM_W-1:0] domain = 16'h0a5c;
    bit [`SK_DOM_W-1:0] twin = 16'h1a5c;
    bit [`SK_VPN_W-1:0] base = 52'h0_0012_3456_7800;
    fill_t a, b, c, nested, s2, s2_far, other, big;
    fill_t range_fills[$];
    fill_t outside[$];
    int errors_at_start = errors;
    do_reset();
    a = make_fill(domain, 20'h7, KIND_S1_ONLY, base, 12);
    b = make_fill(domain, 20'h8, KIND_S1_ONLY, base, 12);
    c = make_fill(domain, 20'h7, KIND_S1_ONLY, base + 1, 12);
    nested = make_fill(domain, 20'h7, KIND_NESTED, base + 52'h100, 12);
    s2 = make_fill(domain, 20'h0, KIND_S2_ONLY, base, 12);
    s2_far = make_fill(domain, 20'h0, KIND_S2_ONLY, base + 52'h10_0000, 21);
    other = make_fill(twin, 20'h7, KIND_S1_ONLY, base, 12);
    fill_q = '{a, b, c, nested, s2, s2_far, other};
    drain();

    // stage 1, one pasid, one page
    invalidate(1'b0, domain, 20'h7, 1'b0, 1'b0, base, 12);
    look(a, a.vpn, EXPECT_MISS);
    look(b, b.vpn, EXPECT_T5_HIT);
    look(c, c.vpn, EXPECT_T5_HIT);
    look(nested, nested.vpn, EXPECT_T5_HIT);
    look(s2, s2.vpn, EXPECT_T5_HIT);
    look(other, other.vpn, EXPECT_T5_HIT);
    drain();

    // stage 1, every pasid, two pages
    invalidate(1'b0, domain, 20'h0, 1'b1, 1'b0, base, 13);
    look(b, b.vpn, EXPECT_MISS);
    look(c, c.vpn, EXPECT_MISS);
    look(nested, nested.vpn, EXPECT_T5_HIT);
    look(s2, s2.vpn, EXPECT_T5_HIT);
    look(other, other.vpn, EXPECT_T5_HIT);
    drain();

    // stage 2 clears overlapping stage-2 entries and every nested one
    invalidate(1'b1, domain, 20'h0, 1'b0, 1'b0, base, 12);
    look(nested, nested.vpn, EXPECT_MISS);
    look(s2, s2.vpn, EXPECT_MISS);
    look(s2_far, s2_far.vpn, EXPECT_T5_HIT);
    look(other, other.vpn, EXPECT_T5_HIT);
    drain();
    invalidate(1'b1, domain, 20'h0, 1'b0, 1'b1, base, 12);
    look(s2_far, s2_far.vpn, EXPECT_MISS);
    look(other, other.vpn, EXPECT_T5_HIT);
    drain();

    // ranges over many sets of both arrays
    for (int size = 14; size <= 33; size += 3) begin
      bit [`SK_VPN_W-1:0] start = base & ~low_mask(size);
      range_fills.delete();
      outside.delete();
      for (int i = 0; i < 12; i++) begin
        range_fills.push_back(make_fill(
                              domain,
                              20'h9,
                              KIND_NESTED,
                              start | (low_mask(
                                  size
                              ) & random_vpn()),
                              ($urandom_range(
                                  0, 1) != 0) ? 12 : 21
                              ));
        outside.push_back(make_fill(
                          domain, 20'h9, KIND_NESTED, start + low_mask(size) + 1 + 52'(i), 12));
      end
      foreach (range_fills[i]) fill_q.push_back(range_fills[i]);
      foreach (outside[i]) fill_q.push_back(outside[i]);
      drain();
      invalidate(1'b0, domain, 20'h9, 1'b0, 1'b0, start, size);
      foreach (range_fills[i]) look(range_fills[i], range_fills[i].vpn, EXPECT_MISS);
      foreach (outside[i]) look(outside[i], outside[i].vpn, EXPECT_T5_HIT);
      drain();
    end

    // a range in another 2 MiB of a 1 GiB page clears the micro-tlb entry only
    big = make_fill(domain, 20'h4, KIND_S1_ONLY, base, 30);
    fill(big);
    look(big, big.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, 30);
    drain();
    invalidate(1'b0, domain, 20'h4, 1'b0, 1'b0, (base ^ 52'h200) & ~low_mask(12), 12);
    look(big, big.vpn, EXPECT_T3_MISS | EXPECT_T5_HIT);
    drain();
    invalidate(1'b0, domain, 20'h4, 1'b0, 1'b0, base & ~low_mask(12), 12);
    look(big, big.vpn, EXPECT_MISS);
    finish_test("invalidate", errors_at_start);
  endtask

  // changes reach exactly the lookups behind them
  task automatic test_order();
    fill_t f;
    fill_t keep;
    fill_t gone;
    fill_t filler;
    fill_t late;
    int errors_at_start = errors;
    do_reset();

    // lookups behind a fill in every cycle
    grant_percent = 100;
    f = make_fill(16'h0c0c, 20'h1, KIND_S2_ONLY, 52'h0_0000_00c0_0000, 12);
    fill_q.push_back(f);
    repeat (20) look(f, f.vpn, 0);
    drain();
    look(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, 12);
    drain();

    // lookups between scan steps
    keep   = make_fill(16'h0d0d, 20'h1, KIND_S1_ONLY, 52'h0_0000_00d0_0000, 12);
    gone   = make_fill(16'h0d0d, 20'h2, KIND_S1_ONLY, 52'h0_0000_00d0_0010, 12);
    fill_q = '{keep, gone};
    drain();

    // out of the micro-tlb, so lookups in the window copy from the iotlb
    for (int i = 0; i < 32; i++) begin
      filler = make_fill(16'h0d0e, 20'h1, KIND_S1_ONLY, 52'h0_0000_00d1_0000 + 52'(i), 12);
      fill_q.push_back(filler);
    end
    drain();
    grant_percent = 50;
    begin
      inv_t i;
      i.kind = `SK_INV_PAGES;
      i.domain = 16'h0d0d;
      i.pasid = 20'h2;
      i.all_pasid = 1'b0;
      i.stage2 = 1'b0;
      i.all_addr = 1'b1;
      i.vpn = '0;
      i.size = 12;
      inv_q.push_back(i);
    end
    repeat (400) begin
      look(keep, keep.vpn, 0);
      look(gone, gone.vpn, 0);
    end
    drain();
    look(gone, gone.vpn, EXPECT_MISS);
    look(keep, keep.vpn, EXPECT_T5_HIT);
    drain();
    grant_percent = 100;

    // a micro-tlb entry replaced under lookups that compared against it
    do_reset();
    f = make_fill(16'h0e0e, 20'h1, KIND_S1_ONLY, 52'h0_0000_00e0_0000, 12);
    fill(f);
    for (int i = 1; i < 32; i++) begin
      filler = make_fill(16'h0e0e, 20'h1, KIND_S1_ONLY, 52'h0_0000_00e1_0000 + 52'(i), 12);
      fill_q.push_back(filler);
    end
    drain();
    filler = make_fill(16'h0e0e, 20'h1, KIND_S1_ONLY, 52'h0_0000_00e2_0401, 12);
    fill_q.push_back(filler);
    repeat (24) look(f, f.vpn, 0);
    drain();
    look(f, f.vpn, EXPECT_T5_HIT);
    drain();

    // fills that meet an invalidation window are dropped
    for (int delay = 0; delay <= 6; delay++) begin
      do_reset();
      late = make_fill(16'h0f0f, 20'h1, KIND_NESTED, 52'h0_0000_00f0_0000 + 52'(delay), 12);
      begin
        inv_t i;
        i.kind = (delay % 2 == 0) ? `SK_INV_PAGES : `SK_INV_DEVICE;
        i.domain = 16'h7777;
        i.pasid = 20'h0;
        i.all_pasid = 1'b1;
        i.stage2 = 1'b0;
        i.all_addr = 1'b0;
        i.vpn = '0;
        i.size = 12;
        inv_after_grant = delay;
        inv_q.push_back(i);
      end
      fill_q.push_back(late);
      drain();
      look(late, late.vpn, (delay <= 2) ? EXPECT_MISS : EXPECT_T5_HIT);
      drain();
    end

    // a fill that waits for its grant across the window start
    grant_percent = 0;
    late = make_fill(16'h0f0f, 20'h2, KIND_NESTED, 52'h0_0000_00f1_0000, 12);
    fill_q.push_back(late);
    idle(4);
    begin
      inv_t i;
      i.kind = `SK_INV_PAGES;
      i.domain = 16'h7777;
      i.pasid = 20'h0;
      i.all_pasid = 1'b1;
      i.stage2 = 1'b0;
      i.all_addr = 1'b0;
      i.vpn = '0;
      i.size = 12;
      inv_q.push_back(i);
    end
    idle(6);
    grant_percent = 100;
    drain();
    look(late, late.vpn, EXPECT_MISS);
    drain();

    // stale lookups never copy into the micro-tlb
    do_reset();
    f = make_fill(16'h0b0b, 20'h1, KIND_NESTED, 52'h0_0000_00b0_0000, 12);
    fill(f);
    for (int i = 0; i < 32; i++) begin
      filler = make_fill(16'h0b0c, 20'h1, KIND_S1_ONLY, 52'h0_0000_00b1_0000 + 52'(i), 12);
      fill_q.push_back(filler);
    end
    drain();
    begin
      look_t l = lookup_of(f, f.vpn, EXPECT_T3_MISS | EXPECT_T5_HIT, 0);
      l.c2_stale = 1'b1;
      look_q.push_back(l);
      drain();
      look(f, f.vpn, EXPECT_T3_MISS | EXPECT_T5_HIT);
      drain();
      look(f, f.vpn, EXPECT_T3_HIT | EXPECT_T5_HIT, 12);
      drain();
    end
    finish_test("order", errors_at_start);
  endtask

  // random traffic with resets
  task automatic test_random(input int cycles);
    int errors_at_start = errors;
    do_reset();
    random_on = 1'b1;
    grant_percent = 70;
    look_percent = 75;
    fill_percent = 25;
    inv_percent = 2;
    reset_at = now + cycles / 2 + $urandom_range(0, 50);
    idle(cycles);
    random_on = 1'b0;
    grant_percent = 100;
    drain();
    // a fill and a lookup in the first cycle after reset
    begin
      fill_t f = random_fill();
      reset_left = 3;
      fill_q.push_back(f);
      look(f, f.vpn, EXPECT_MISS);
      drain();
      look(f, f.vpn, EXPECT_T5_HIT);
    end
    finish_test("random", errors_at_start);
  endtask

  initial begin
    int cycles;
    cycles = 30000;
    void'($value$plusargs("cycles=%d", cycles));
    now = 0;
    errors = 0;
    tests_passed = 0;
    random_on = 1'b0;
    grant_percent = 100;
    look_percent = 0;
    fill_percent = 0;
    inv_percent = 0;
    reset_at = 0;
    clear_model();
    p1_op = `SK_OP_NONE;
    fl_valid = 1'b0;
    inv_valid = 1'b0;
    domain_pool = '{16'h0001, 16'h0101, 16'h00fe, 16'h8001, 16'($urandom), 16'($urandom)};
    pasid_pool = '{20'h0, 20'h1, 20'h80001, 20'($urandom)};
    foreach (region_pool[i]) region_pool[i] = random_vpn() & ~52'h3ff;
    region_pool[0] = '0;

    test_basic();
    test_sizes();
    test_splinter();
    test_hash();
    test_invalidate();
    test_order();
    test_random(cycles);

    $display(
        "lookups %0d, micro-tlb hits %0d, iotlb hits %0d, required hits %0d, scans %0d, drops %0d",
        checked_t5, hits_t3, hits_t5, required_hits, scans_seen, drops_seen);
    $display("%0d passed, %0d failed", tests_passed, 7 - tests_passed);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "tb_tlb: timeout");
  end

endmodule
