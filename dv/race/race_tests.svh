// random nested images checked against the model

int rid_group[int];
bit [15:0] rid_list[$];

// Nested domains whose data pages each get their own level-4 entry at stage
// 2, so that skipped levels and large leaves of one page never block another.
function automatic void build_nested(int id, int pages, int pasids);
  group_t g;
  int slot;
  g.mode = `SK_MODE_NESTED;
  g.domain = 16'(id + 1);
  g.s2_root = alloc_frame();
  g.s2_depth = chance(70) ? 5 : 6;
  g.pt_size = 0;
  while ((1 << g.pt_size) < pasids) g.pt_size++;
  g.pt_ptr = alloc_frame();
  g.pasids = pasids;
  groups[id] = g;
  slot = 1;
  for (int pasid = 0; pasid < pasids; pasid++) begin
    bit [51:0] root;
    int depth;
    bit [51:0] address;
    depth = random_depth();
    root = alloc_table(1'b1, g.s2_root, g.s2_depth);
    address = g.pt_ptr + 52'(pasid * 16);
    mem[address[51:4]] = make_pasid_entry(1'b1, depth, root);
    for (int n = 0; n < pages; n++) begin
      bit [63:0] va;
      bit [63:0] gpa;
      int s1_leaf;
      va = random_va(depth);
      s1_leaf = random_leaf_level(depth);
      gpa = random_va(3) & 64'h7f_ffff_f000;
      gpa[51:39] = 13'(slot);
      slot++;
      if (map_page(1'b1, g.s2_root, g.s2_depth, root, depth, va, gpa[51:0], s1_leaf, pick(97),
                   pick(85), 30)) begin
        walk_t s1;
        targets[id].push_back({(pasid != 0) || pick(50), 20'(pasid), va});
        s1 = walk_stage(1'b0, 1'b1, root, depth, va, g.s2_root, g.s2_depth);
        void'(map_page(1'b0, 52'h0, 0, g.s2_root, g.s2_depth, {12'h0, s1.pa}, random_pa(),
                       random_leaf_level(4), pick(97), pick(90), 30));
      end
    end
  end
endfunction

// one bad leaf at either stage, so that a fault hits a single page
function automatic void corrupt_leaf(int id);
  target_t t;
  group_t g;
  bit [127:0] entry;
  bit [51:0] address;
  bit [63:0] e;
  int stage1_reads;
  g = groups[id];
  t = targets[id][$urandom%targets[id].size()];
  entry = read_line(g.pt_ptr + {t.pasid, 4'h0});
  walk_entries.delete();
  void'(walk_stage(1'b0, 1'b1, {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000},
                   entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO], t.va, g.s2_root, g.s2_depth));
  stage1_reads = walk_entries.size();
  collect_path(id, t);
  if (path_entries.size() == 0) return;
  address = chance(50) ? path_entries[stage1_reads-1] : path_entries[path_entries.size()-1];
  e = read64(address);
  case ($urandom % 4)
    0: e[`SK_PTE_P] = 1'b0;
    1: e[3+$urandom%6] = 1'b1;
    2: e[`SK_PTE_NL_HI:`SK_PTE_NL_LO] = 3'd7;
    default: e[`SK_PTE_R] = 1'b0;
  endcase
  write64(address, e);
endfunction

task automatic add_requesters(int group, int count, ref bit [15:0] next_rid);
  repeat (count) begin
    write_dte(next_rid, group_dte(group, chance(95), chance(85), chance(85)));
    rid_group[next_rid] = group;
    rid_list.push_back(next_rid);
    next_rid++;
  end
endtask

task automatic random_target_request(bit [15:0] rid, int group, int copies = 1);
  target_t t;
  bit [63:0] va;
  int kind;
  int choice;
  int len;
  if (targets[group].size() > 0 && chance(92)) begin
    t = targets[group][$urandom%targets[group].size()];
  end else begin
    t = '{0, 0, random_va(1 + $urandom % 6)};
    if (groups[group].mode != `SK_MODE_S2) t.pasid_valid = chance(50);
  end
  va = t.va;
  va[11:0] = ($urandom % 4096) & ~12'h7;
  len = 1 + $urandom % (4096 - va[11:0]);
  if (chance(70) && len > 64) len = 64;
  choice = $urandom % 100;
  if (choice < 74) kind = `SK_KIND_UNTRANSLATED;
  else if (choice < 96) kind = `SK_KIND_ATS;
  else begin
    kind = `SK_KIND_TRANSLATED;
    va = {12'h0, random_pa()};
  end
  for (int n = 0; n < copies; n++) begin
    bit [15:0] who;
    who = rid;
    if (n > 0) begin
      // another requester of the same domain, so the walk can be joined
      foreach (rid_list[i]) if (rid_group[rid_list[i]] == group && chance(50)) who = rid_list[i];
    end
    send(who, t.pasid_valid, t.pasid, va, len, $urandom % 2, kind);
  end
endtask

function automatic void nested_figures(int group, ref int differ, ref int total);
  group_t g;
  g = groups[group];
  for (int i = 0; i < targets[group].size(); i++) begin
    bit [127:0] entry;
    bit [51:0] root;
    walk_t s1;
    walk_t s2;
    entry = read_line(g.pt_ptr + {targets[group][i].pasid, 4'h0});
    root = {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000};
    s1 = walk_stage(1'b0, 1'b1, root, entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO],
                    targets[group][i].va, g.s2_root, g.s2_depth);
    if (s1.fault || s1.hw_error) continue;
    s2 = walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, {12'h0, s1.pa}, 52'h0, 0);
    if (s2.fault || s2.hw_error) continue;
    total++;
    if (s1.size != s2.size) differ++;
  end
endfunction

task automatic test_nested_random_tables();
  bit [15:0] next_rid;
  int differ;
  int total;
  start_block(64);
  rid_group.delete();
  rid_list.delete();
  for (int g = 0; g < 4; g++) build_nested(g, 10, 1 + $urandom % 3);
  build_group(4, `SK_MODE_S1, 8, 2);
  build_group(5, `SK_MODE_S2, 8);
  for (int g = 0; g < 4; g++) corrupt_leaf(g);
  next_rid = 1;
  for (int g = 0; g < 6; g++) add_requesters(g, 1 + $urandom % 3, next_rid);
  differ = 0;
  total  = 0;
  for (int g = 0; g < 4; g++) nested_figures(g, differ, total);
  $display("FIGURE nested_targets %0d with stage sizes that differ %0d", total, differ);

  for (int n = 0; n < 1200; n++) begin
    bit [15:0] rid;
    rid = rid_list[$urandom%rid_list.size()];
    random_target_request(rid, rid_group[rid], chance(25) ? 2 + $urandom % 2 : 1);
    if (n % 48 == 47) wait_responses();
  end
  finish_test();
endtask

// a response held at the port and a late release across a completion wait

task automatic test_completion_wait_release_order();
  bit [51:0] root;
  bit [63:0] pages[$];
  int first;
  int stores;
  start_block(16);
  rc.check_enable = 0;
  root = alloc_frame();
  for (int n = 0; n < 8; n++) begin
    pages.push_back(64'h12_0000_0000 + 64'(n) * 64'h1000);
    if (n < 5) map4k(root, 3, pages[n], random_pa());
  end
  write_dte(2, stage2_dte(5, root, 3));
  write_dte(3, stage2_dte(5, root, 3));
  read_page(2, 0, 0, pages[0]);
  read_page(3, 0, 0, pages[0]);
  wait_idle();

  for (int round = 0; round < 3; round++) begin
    longint held;
    longint opened;

    // round 0 holds misses, round 1 hits, round 2 both behind a second wait
    if (round == 1) begin
      read_page(2, 0, 0, pages[1]);
      send(2, 0, 0, pages[2], 16, 1, `SK_KIND_UNTRANSLATED);
      wait_idle();
    end
    first = next_serial();
    rsp_hold <= 1'b1;
    send(2, 0, 0, pages[1] + 64'h40, 64, 1, `SK_KIND_UNTRANSLATED);
    send(3, 0, 0, pages[2] + 64'h80, 32, 0, `SK_KIND_UNTRANSLATED);
    send(3, 0, 0, pages[3], 8, 0, `SK_KIND_ATS);
    send(2, 0, 0, pages[4], 0, 1, `SK_KIND_UNTRANSLATED);
    wait_accepted(first + 3);
    while (!m_rsp_valid) @(posedge clk);
    wait_cycles(300);

    begin_change();
    map4k(root, 3, pages[5+round], random_pa());
    write64(leaf_entry(root, 3, pages[1]), make_pte(1, 1, 1, 0, random_pa()));
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(5, 1, 0, 0, 0, pages[1], 12));
      if (round == 2) commands.push_back(cmd_wait());
      cmd_then_wait(commands);
    end
    stores = waits.size();

    // nothing may store while the responses are held
    wait_cycles(2500);
    if (waits[stores-1].done) fail("completion wait stored while its responses were held");
    release_hold <= 1'b1;
    rsp_hold <= 1'b0;
    wait_responses();
    held = cycle;

    // nor while their releases are held
    wait_cycles(1500 + 500 * round);
    if (waits[stores-1].done) fail("completion wait stored before the releases");
    opened = cycle;
    release_hold <= 1'b0;
    wait_completions();
    for (int s = first; s < first + 4; s++)
      if (records[s].needs_release && records[s].released < opened)
        fail($sformatf("request %0d released at %0d while releases were held", s,
                       records[s].released));
    for (int s = first; s < first + 4; s++)
      if (records[s].needs_release && records[s].released >= waits[stores-1].store_cycle)
        fail($sformatf("completion-wait store at %0d before the release of request %0d at %0d",
                       waits[stores-1].store_cycle, s, records[s].released));
    $display("round %0d: responses out by %0d, releases from %0d, store at %0d", round, held,
             opened, waits[stores-1].store_cycle);

    // the changed page is new from here on
    read_page(2, 0, 0, pages[1]);
    read_page(3, 0, 0, pages[1]);
    wait_idle();
  end
  finish_test();
endtask

// an invalidation placed around the last read of a walk and its fill

task automatic test_invalidate_during_walk();
  bit [51:0] root;
  int old_count;
  int new_count;
  int offsets;
  start_block(16);
  rc.check_enable = 0;
  root = alloc_frame();
  map4k(root, 4, 64'h1_0000_0000, random_pa());
  write_dte(1, stage2_dte(3, root, 4));
  write_dte(2, stage2_dte(3, root, 4));
  read_page(1, 0, 0, 64'h1_0000_0000);
  read_page(2, 0, 0, 64'h1_0000_0000);
  wait_idle();

  old_count = 0;
  new_count = 0;
  offsets = 0;
  for (int offset = -70; offset <= 20; offset += 2) begin
    bit [63:0] va;
    bit [51:0] leaf;
    bit [51:0] old_pa;
    int serial;
    longint issued;
    longint data_due;
    int ar;
    va = 64'h2_0000_0000 + 64'(offsets) * 64'h20_0000 + 64'($urandom % 512) * 64'h1000;
    old_pa = random_pa();
    map4k(root, 4, va, old_pa);
    leaf = leaf_entry(root, 4, va);
    offsets++;

    mem_latency_min = 150;
    mem_latency_max = 150;
    serial = next_serial();
    issued = cycle;
    read_page(1, 0, 0, va);
    ar = -1;
    while (ar < 0) begin
      @(posedge clk);
      for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= issued; i--)
      if (!mem_log[i].write && mem_log[i].id < 8 && mem_log[i].addr[51:4] == leaf[51:4]) ar = i;
      if (cycle - issued > 5000) $fatal(1, "no read of the leaf of %h", va);
    end
    data_due = mem_log[ar].cycle + 150;
    mem_latency_min = 3;
    mem_latency_max = 3;
    while (cycle < data_due + offset) @(posedge clk);

    // the table changes as the command is posted
    begin_change();
    write64(leaf, make_pte(1, 1, 1, 0, random_pa()));
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(3, 1, 0, 0, 0, va, 12));
      cmd_then_wait(commands);
    end
    if (offset > 0) read_page(2, 0, 0, va);
    wait_completions();
    wait_answered(serial);
    if (records[serial].addr[51:12] == old_pa[51:12]) old_count++;
    else new_count++;

    // after the wait only the new page, from a hit or a new walk
    read_page(1, 0, 0, va);
    read_page(2, 0, 0, va + 64'h100);
    wait_idle();
    mem_latency_min = 50;
    mem_latency_max = 300;
  end
  $display("FIGURE invalidate_during_walk old %0d new %0d", old_count, new_count);
  finish_test();
endtask

// one table read error shared by three joined requests

task automatic test_axi_error_joined_walk();
  bit [51:0] root;
  bit [63:0] pages[$];
  int joined_reads;
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 24; n++) begin
    pages.push_back(64'h40_0000_0000 + 64'(n) * 64'h40_0000 + 64'($urandom % 512) * 64'h1000);
    map4k(root, 4, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(4, root, 4, 1, 1, 1));
  write_dte(2, stage2_dte(4, root, 4, 1, 0, 1));
  write_dte(3, stage2_dte(4, root, 4, 1, 1, 0));
  for (int r = 1; r <= 3; r++) read_page(r, 0, 0, pages[23]);
  wait_idle();

  joined_reads = 0;
  for (int round = 0; round < 4; round++) begin
    bit [51:0] bad;
    bit [63:0] va;
    longint start;
    int depth_level;
    va = pages[round];
    // the leaf and the pointer to it are read by every walk of a new page
    depth_level = (round % 2) ? 2 : 1;
    bad = entry_at(root, 4, va, depth_level);
    error_line[bad[51:4]] = 1'b1;
    mem_latency_min = 200;
    mem_latency_max = 200;
    start = cycle;
    send(1, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
    send(2, 0, 0, va + 64'h10, 8, 1, `SK_KIND_UNTRANSLATED);
    if (round == 3) send(1, 0, 0, va, 8, 0, `SK_KIND_ATS);
    else send(3, 0, 0, va + 64'h20, 16, 1, `SK_KIND_UNTRANSLATED);
    wait_responses(20000);
    joined_reads += reads_since(start, 0, 7, bad);
    error_line.delete();
    mem_latency_min = 50;
    mem_latency_max = 300;

    // the walkers are free again: more misses than walkers, then the same page
    for (int n = 4 + round * 4; n < 4 + round * 4 + 4; n++)
      for (int r = 1; r <= 3; r++) send(r, 0, 0, pages[n], 8, 0, `SK_KIND_UNTRANSLATED);
    for (int r = 1; r <= 3; r++) send(r, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
    wait_responses(20000);
  end
  $display("FIGURE axi_error_reads_of_failing_line %0d for 12 requests", joined_reads);
  finish_test();
endtask

task automatic run_test(string name);
  case (name)
    "nested_random_tables": test_nested_random_tables();
    "completion_wait_release_order": test_completion_wait_release_order();
    "invalidate_during_walk": test_invalidate_during_walk();
    "axi_error_joined_walk": test_axi_error_joined_walk();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
