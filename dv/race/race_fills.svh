// bursts of misses that back up the fill channel, with invalidations under them

localparam int BACKLOG_BURST = 120;
localparam int BACKLOG_ROUNDS = 36;
localparam int BACKLOG_PAGES = 1600;
localparam bit [51:0] BACKLOG_GPA = 52'h80_0000_0000;

typedef struct {
  int group;
  bit [51:0] s1_root;
  int s1_depth;
  bit [15:0] rids[4];
  bit [63:0] va_base;
  int next_page;
} backlog_domain_t;

backlog_domain_t backlog[3];

// Every domain maps BACKLOG_PAGES pages of 4 KiB in a row, so a burst of new
// pages misses in the TLBs while its walks mostly read one leaf line behind
// the walk cache. The guest pages of the nested domain follow BACKLOG_GPA in
// the same order.
function automatic void backlog_build(int index, int mode, bit [15:0] first_rid);
  backlog_domain_t b;
  group_t g;
  bit nested;
  nested = (mode == `SK_MODE_NESTED);
  g = '{default: 0};
  g.mode = mode;
  g.domain = 16'(40 + index);
  g.pasids = 1;
  if (mode != `SK_MODE_S1) begin
    g.s2_root  = alloc_frame();
    g.s2_depth = nested ? 4 : 3;
  end
  b.group = 8 + index;
  b.va_base = 64'h10_0000_0000 + 64'(index) * 64'h2_0000_0000;
  b.s1_depth = 0;
  b.next_page = 0;

  if (mode == `SK_MODE_S2) begin
    for (int n = 0; n < BACKLOG_PAGES; n++)
      map4k(g.s2_root, g.s2_depth, b.va_base + 64'(n) * 64'h1000, random_pa());
  end else begin
    b.s1_depth = nested ? 3 : 4;
    b.s1_root = alloc_table(nested, g.s2_root, g.s2_depth);
    g.pt_ptr = alloc_frame();
    mem[g.pt_ptr[51:4]] = make_pasid_entry(1'b1, b.s1_depth, b.s1_root);
    for (int n = 0; n < BACKLOG_PAGES; n++) begin
      bit [51:0] pa;
      pa = nested ? BACKLOG_GPA + 52'(n) * 52'h1000 : random_pa();
      if (nested) map4k(g.s2_root, g.s2_depth, {12'h0, pa}, random_pa());
      if (!map_page(nested, g.s2_root, g.s2_depth, b.s1_root, b.s1_depth,
                    b.va_base + 64'(n) * 64'h1000, pa, 1, 1, 1, 0))
        $fatal(1, "could not map page %0d of domain %0d", n, g.domain);
    end
  end
  groups[b.group] = g;

  for (int r = 0; r < 4; r++) begin
    b.rids[r] = first_rid + 16'(r);
    write_dte(b.rids[r], group_dte(b.group, 1, 1, 1));
  end
  backlog[index] = b;
endfunction

function automatic bit [63:0] backlog_page(int index, int page);
  return backlog[index].va_base + 64'(page) * 64'h1000;
endfunction

// mostly new pages, some again from earlier in the burst
task automatic backlog_burst(int index, ref int last_serial);
  backlog_domain_t b;
  int first_page;
  b = backlog[index];
  first_page = b.next_page;
  for (int n = 0; n < BACKLOG_BURST; n++) begin
    bit [63:0] va;
    bit [15:0] rid;
    bit pasid_valid;
    int page;
    int choice;
    int kind;
    if (b.next_page > first_page && chance(15))
      page = first_page + $urandom % (b.next_page - first_page);
    else begin
      page = b.next_page;
      b.next_page = (b.next_page + 1) % BACKLOG_PAGES;
    end
    va = backlog_page(index, page) + 64'(($urandom % 64) * 8);
    rid = b.rids[$urandom%4];
    pasid_valid = (groups[b.group].mode != `SK_MODE_S2) && chance(50);
    choice = $urandom % 100;
    kind = (choice < 85) ? `SK_KIND_UNTRANSLATED : `SK_KIND_ATS;
    last_serial = next_serial();
    send(rid, pasid_valid, 0, va, 8 * (1 + $urandom % 8), chance(30), kind);
  end
  backlog[index] = b;
endtask

// one leaf of a recent page moved, made read-only or made not present
function automatic void backlog_edit(bit [51:0] address, bit [51:0] new_frame);
  bit [63:0] e;
  e = read64(address);
  case ($urandom % 6)
    0: e[`SK_PTE_P] = !e[`SK_PTE_P];
    1: e[`SK_PTE_W_BIT] = !e[`SK_PTE_W_BIT];
    default: e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = new_frame[51:12];
  endcase
  write64(address, e);
endfunction

// The change and its invalidation: a 4 KiB page, a wider range or the whole
// domain, and in some rounds a device entry of the domain on its own.
task automatic backlog_change(int index, ref bit [127:0] commands[$]);
  backlog_domain_t b;
  group_t g;
  bit [63:0] va;
  bit [63:0] range_base;
  bit stage2;
  int page;
  int size;
  int choice;
  b = backlog[index];
  g = groups[b.group];
  page = (b.next_page - 1 - $urandom % BACKLOG_BURST + BACKLOG_PAGES) % BACKLOG_PAGES;
  va = backlog_page(index, page);

  begin_change();
  if (g.mode == `SK_MODE_S2) begin
    stage2 = 1'b1;
    range_base = va;
    backlog_edit(leaf_entry(g.s2_root, g.s2_depth, va), random_pa());
  end else begin
    walk_t s1;
    bit nested;
    nested = (g.mode == `SK_MODE_NESTED);
    walk_entries.delete();
    s1 = walk_stage(1'b0, nested, b.s1_root, b.s1_depth, va, g.s2_root, g.s2_depth);
    stage2 = nested && chance(50);
    if (stage2) begin
      range_base = {12'h0, s1.pa};
      backlog_edit(leaf_entry(g.s2_root, g.s2_depth, range_base), random_pa());
    end else begin
      range_base = va;

      // a nested leaf moves only to another guest page that stage 2 maps
      backlog_edit(walk_entries[walk_entries.size()-1],
                   nested ? BACKLOG_GPA + 52'($urandom % BACKLOG_PAGES) * 52'h1000 : random_pa());
    end
  end
  end_change();

  choice = $urandom % 100;
  if (choice < 50) size = 12;
  else if (choice < 70) size = 21;
  else if (choice < 85) size = 30;
  else size = 0;
  range_base &= ~64'hfff;
  if (size == 0) commands.push_back(cmd_inv_pages(g.domain, stage2, chance(50), 0, 1, 0, 0));
  else
    commands.push_back(cmd_inv_pages(g.domain, stage2, chance(30), 0, 0,
                                     range_base & ~((64'h1 << size) - 1), size));

  if (chance(30)) begin
    bit [15:0] rid;
    rid = b.rids[$urandom%4];
    begin_change();
    write_dte(rid, group_dte(b.group, 1, chance(70), chance(80)));
    end_change();
    commands.push_back(cmd_inv_device(rid));
  end
endtask

task automatic test_fill_backlog_invalidate();
  int order[$];
  start_block(64);
  harness.rc.check_enable = 0;
  backlog_build(0, `SK_MODE_S1, 16'h10);
  backlog_build(1, `SK_MODE_S2, 16'h20);
  backlog_build(2, `SK_MODE_NESTED, 16'h30);

  mem_latency_min = 2;
  mem_latency_max = 12;
  for (int round = 0; round < BACKLOG_ROUNDS; round++) begin
    bit [127:0] commands[$];
    int index;
    int last;
    if (order.size() == 0) begin
      order = '{0, 1, 2};
      order.shuffle();
    end
    index = order.pop_front();
    backlog_burst(index, last);
    wait_accepted(last);
    wait_cycles($urandom % 61);
    backlog_change(index, commands);
    cmd_then_wait(commands);
    if (chance(25)) wait_completions();
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
  $display("FIGURE fill_backlog_invalidate cycles %0d, requests %0d, old mappings seen %0d", cycle,
           records.size(), stale_responses);
endtask
