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

  for (int n = 0; n < 1000; n++) begin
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
  harness.rc.check_enable = 0;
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
  harness.rc.check_enable = 0;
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

  // the same around the read of a table pointer, which the walk cache may keep
  offsets = 0;
  for (int offset = -60; offset <= 24; offset += 3) begin
    bit [63:0] va;
    bit [51:0] pointer;
    bit [51:0] table_new;
    int serial;
    longint issued;
    longint data_due;
    int ar;
    va = 64'h3_0000_0000 + 64'(offsets) * 64'h20_0000 + 64'($urandom % 256) * 64'h1000;
    map4k(root, 4, va, random_pa());
    map4k(root, 4, va + 64'h1000, random_pa());
    pointer = entry_at(root, 4, va, 2);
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
      if (!mem_log[i].write && mem_log[i].id < 8 && mem_log[i].addr[51:4] == pointer[51:4])
        ar = i;
      if (cycle - issued > 5000) $fatal(1, "no read of the table pointer of %h", va);
    end
    data_due = mem_log[ar].cycle + 150;
    mem_latency_min = 3;
    mem_latency_max = 3;
    while (cycle < data_due + offset) @(posedge clk);

    // the pointer moves to a new table with other pages
    begin_change();
    table_new = alloc_frame();
    for (int k = 0; k < 512; k++) begin
      bit [63:0] old_entry;
      old_entry = read64(entry_at(root, 4, va, 1) - 52'(va_index(va, 1) * 8) + 52'(k * 8));
      if (old_entry[`SK_PTE_P])
        write64(table_new + 52'(k * 8), make_pte(1, 1, 1, 0, random_pa()));
    end
    write64(pointer, make_pte(1, 1, 1, 1, table_new));
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(3, 1, 0, 0, 0, va & ~64'h1f_ffff, 21));
      cmd_then_wait(commands);
    end
    wait_completions();
    wait_answered(serial);

    // another page under the moved pointer, which no TLB holds
    read_page(2, 0, 0, va + 64'h1000);
    read_page(1, 0, 0, va);
    wait_idle();
    mem_latency_min = 50;
    mem_latency_max = 300;
  end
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

  // the final stage-2 read of a nested walk
  build_nested(5, 4, 1);
  for (int r = 7; r <= 9; r++) write_dte(r, group_dte(5, 1, r != 8, 1));
  for (int i = 0; i < targets[5].size(); i++) begin
    target_t t;
    bit [51:0] bad;
    t = targets[5][i];
    collect_path(5, t);
    bad = path_entries[path_entries.size()-1];
    error_line[bad[51:4]] = 1'b1;
    mem_latency_min = 120;
    mem_latency_max = 120;
    for (int r = 7; r <= 9; r++) send(r, t.pasid_valid, t.pasid, t.va, 8, r == 8, `SK_KIND_UNTRANSLATED);
    wait_responses(40000);
    error_line.delete();
    for (int r = 7; r <= 9; r++) send(r, t.pasid_valid, t.pasid, t.va, 8, 0, `SK_KIND_UNTRANSLATED);
    wait_responses(40000);
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  $display("FIGURE axi_error_reads_of_failing_line %0d for 12 requests", joined_reads);
  finish_test();
endtask

// misses at every cycle offset around a walk's delivery

task automatic test_join_at_delivery();
  bit [51:0] root;
  bit [63:0] pages[$];
  int latency;
  int covered[int];
  int second_walks;
  int serial;
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 48; n++) begin
    pages.push_back(64'h1_0000_0000 + 64'(n) * 64'h20_0000 + 64'($urandom % 512) * 64'h1000);
    map4k(root, 3, pages[n], random_pa(), 1, n % 3 != 0);
  end
  write_dte(1, stage2_dte(6, root, 3, 1, 1, 1));
  write_dte(2, stage2_dte(6, root, 3, 1, 0, 1));
  read_page(1, 0, 0, pages[0]);
  read_page(2, 0, 0, pages[0]);
  wait_idle();

  mem_latency_min = 80;
  mem_latency_max = 80;
  serial = next_serial();
  read_page(1, 0, 0, pages[1]);
  wait_answered(serial);
  latency = int'(records[serial].response - records[serial].accept);
  wait_idle();

  second_walks = 0;
  for (int delay = latency - 14; delay <= latency + 14; delay++) begin
    int first;
    int other;
    bit [63:0] va;
    va = pages[2+delay-(latency-14)];
    first = next_serial();
    read_page(1, 0, 0, va);
    wait_accepted(first);
    while (cycle < records[first].accept + delay - 2) @(posedge clk);
    other = next_serial();
    case ((delay + latency) % 4)
      0: send(2, 0, 0, va + 64'h40, 8, 0, `SK_KIND_UNTRANSLATED);
      1: send(1, 0, 0, va + 64'h80, 16, 1, `SK_KIND_UNTRANSLATED);
      2: send(2, 0, 0, va, 8, 0, `SK_KIND_ATS);
      default: send(2, 0, 0, va + 64'hc0, 4, 1, `SK_KIND_UNTRANSLATED);
    endcase
    wait_answered(other);
    wait_answered(first);
    covered[int'(records[other].accept - records[first].response)]++;
    if (table_reads_since(records[first].accept, leaf_entry(root, 3, va)) > 1) second_walks++;
    wait_idle();
  end
  for (int offset = -3; offset <= 8; offset++)
    if (!covered.exists(offset))
      fail($sformatf("no miss accepted %0d cycles from the first response", offset));
  $display("FIGURE join_at_delivery_second_walks %0d of 29", second_walks);
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// joined requests on a read-only page each run their own access check

task automatic test_joined_read_write_read_only();
  bit [51:0] root;
  bit [63:0] pages[$];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 16; n++) begin
    pages.push_back(64'h8_0000_0000 + 64'(n) * 64'h20_0000);
    map4k(root, 3, pages[n], random_pa(), 1, 0);
  end
  write_dte(1, stage2_dte(2, root, 3, 1, 1, 1));
  write_dte(2, stage2_dte(2, root, 3, 1, 1, 1));
  read_page(1, 0, 0, pages[15]);
  read_page(2, 0, 0, pages[15]);
  wait_idle();
  mem_latency_min = 100;
  mem_latency_max = 100;

  for (int round = 0; round < 14; round++) begin
    bit [63:0] va;
    va = pages[round];
    case (round % 7)
      0: begin
        send(1, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
        send(1, 0, 0, va + 64'h10, 8, 1, `SK_KIND_UNTRANSLATED);
      end
      1: begin
        send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
        send(1, 0, 0, va + 64'h10, 8, 0, `SK_KIND_UNTRANSLATED);
      end
      2: begin
        send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
        send(2, 0, 0, va, 8, 1, `SK_KIND_ATS);
      end
      3: begin
        send(2, 0, 0, va, 8, 0, `SK_KIND_ATS);
        send(1, 0, 0, va + 64'h20, 8, 1, `SK_KIND_UNTRANSLATED);
      end
      4: begin
        send(1, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
        send(2, 0, 0, va + 64'h30, 8, 1, `SK_KIND_UNTRANSLATED);
        send(1, 0, 0, va, 8, 1, `SK_KIND_ATS);
        send(2, 0, 0, va + 64'h40, 64, 1, `SK_KIND_UNTRANSLATED);
      end
      5: begin
        send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
        wait_cycles(20 + round);
        send(2, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
      end
      default: begin
        send(2, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
        wait_cycles(60);
        send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
        send(1, 0, 0, va, 8, 1, `SK_KIND_ATS);
      end
    endcase
    wait_responses(20000);
    if (round == 6) begin
      mem_latency_min = 30;
      mem_latency_max = 30;
    end
  end

  // the same pages again as hits
  for (int round = 0; round < 7; round++) begin
    send(1, 0, 0, pages[round], 8, 1, `SK_KIND_UNTRANSLATED);
    send(2, 0, 0, pages[round], 8, 0, `SK_KIND_UNTRANSLATED);
    send(1, 0, 0, pages[round], 8, 1, `SK_KIND_ATS);
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// two requesters of one domain with different device permissions

task automatic test_shared_domain_permissions();
  bit [51:0] root;
  bit [63:0] pages[$];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 12; n++) begin
    pages.push_back(64'h3_0000_0000 + 64'(n) * 64'h20_0000);
    map4k(root, 3, pages[n], random_pa(), 1, n != 11);
  end
  write_dte(1, stage2_dte(8, root, 3, 1, 0, 1));
  write_dte(2, stage2_dte(8, root, 3, 1, 1, 1));
  write_dte(3, stage2_dte(8, root, 3, 0, 1, 0));
  for (int r = 1; r <= 3; r++) send(r, 0, 0, pages[10], 8, r == 3, `SK_KIND_UNTRANSLATED);
  wait_idle();
  mem_latency_min = 120;
  mem_latency_max = 120;

  // joining one walk, read-only requester first and then last
  for (int round = 0; round < 6; round++) begin
    bit [63:0] va;
    va = pages[round];
    if (round % 2 == 0) begin
      send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
      send(2, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
      send(3, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
      send(1, 0, 0, va, 8, 0, `SK_KIND_ATS);
    end else begin
      send(2, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
      send(3, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
      send(1, 0, 0, va, 8, 1, `SK_KIND_UNTRANSLATED);
      send(2, 0, 0, va, 8, 1, `SK_KIND_ATS);
    end
    if (round >= 4) send(1, 0, 0, va + 64'h100, 8, 0, `SK_KIND_UNTRANSLATED);
    wait_responses(20000);
    wait_cycles(600);
  end

  // the cached pages, in both orders
  for (int round = 0; round < 6; round++) begin
    send(round % 2 ? 2 : 1, 0, 0, pages[round], 8, 1, `SK_KIND_UNTRANSLATED);
    send(round % 2 ? 1 : 2, 0, 0, pages[round], 8, 1, `SK_KIND_UNTRANSLATED);
    send(3, 0, 0, pages[round], 8, 0, `SK_KIND_UNTRANSLATED);
    send(3, 0, 0, pages[round], 8, 1, `SK_KIND_UNTRANSLATED);
    send(round % 2 ? 1 : 2, 0, 0, pages[round], 8, 0, `SK_KIND_ATS);
    send(1, 0, 0, pages[round], 8, 1, `SK_KIND_TRANSLATED);
    send(2, 0, 0, pages[round], 8, 1, `SK_KIND_TRANSLATED);
    wait_responses();
    wait_cycles(600);
  end

  // a read-only page under a read-write requester
  send(2, 0, 0, pages[11], 8, 1, `SK_KIND_UNTRANSLATED);
  send(1, 0, 0, pages[11], 8, 0, `SK_KIND_UNTRANSLATED);
  send(3, 0, 0, pages[11], 8, 1, `SK_KIND_UNTRANSLATED);
  send(2, 0, 0, pages[11], 8, 0, `SK_KIND_ATS);
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// a steady stream of misses with every walker busy

task automatic test_walker_starvation();
  bit [51:0] root;
  int latency;
  longint worst;
  int worst_serial;
  int first;
  int bound;
  start_block(64);
  root = alloc_frame();
  for (int n = 0; n < 512; n++) write64(root + 52'(n * 8), make_pte(1, 1, 1, 0, random_pa()));
  for (int r = 0; r < 16; r++) write_dte(r, stage2_dte(16'(40 + r), root, 1));
  for (int r = 0; r < 16; r++) read_page(r, 0, 0, 64'h0);
  wait_idle();

  // one read per walk, so a walker frees every latency plus a few cycles
  latency = 100;
  mem_latency_min = latency;
  mem_latency_max = latency;
  first = next_serial();
  for (int n = 0; n < 1200; n++)
    send(n % 16, 0, 0, 64'(1 + (n / 16) % 511) * 64'h1000 + 64'h40, 8, (n / 7) % 2,
         `SK_KIND_UNTRANSLATED);
  wait_responses(400000);

  worst = 0;
  worst_serial = first;
  for (int s = first; s < records.size(); s++)
    if (records[s].response - records[s].accept > worst) begin
      worst = records[s].response - records[s].accept;
      worst_serial = s;
    end
  // 64 slots on 8 walkers, oldest first: nine walk times with margin
  bound = 12 * (latency + 25);
  $display("FIGURE walker_starvation_max_wait %0d bound %0d (request %0d)", worst, bound,
           worst_serial);
  if (worst > bound) fail($sformatf("request %0d waited %0d cycles, above %0d", worst_serial,
                                    worst, bound));
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// sixty-four domains at one I/O virtual address

task automatic test_throughput_shared_iova();
  bit [63:0] va;
  longint start;
  int counted;
  real rate;
  start_block(64);
  va = 64'h0123_4000;
  for (int r = 0; r < 64; r++) begin
    bit [51:0] root;
    root = alloc_frame();
    map4k(root, 2, va, random_pa());
    map4k(root, 2, va + 64'h1000, random_pa());
    write_dte(r, stage2_dte(16'(100 + r * 7), root, 2));
  end
  for (int r = 0; r < 64; r++) read_page(r, 0, 0, va);
  wait_idle();
  for (int r = 0; r < 64; r++) read_page(r, 0, 0, va + 64'h10);
  wait_idle();

  mem_latency_min = 50;
  mem_latency_max = 300;
  for (int n = 0; n < 13000; n++)
    send(n % 64, 0, 0, va + 64'($urandom % 64) * 64, 64, $urandom % 2, `SK_KIND_UNTRANSLATED);
  wait_cycles(1500);
  start = cycle;
  counted = harness.rc.responses;
  wait_cycles(10000);
  rate = real'(harness.rc.responses - counted) / 10000.0;
  $display("FIGURE throughput_shared_iova %0.3f limit 0.95", rate);
  if (rate < 0.95) fail($sformatf("throughput %0.3f responses per cycle, below 0.95", rate));
  finish_test();
endtask

// a stage-2 invalidation with the stage-1 root cached in PASID contexts

task automatic test_stage2_invalidate_pasid_context();
  group_t g;
  target_t picked[$];
  int pasid;
  start_block(16);
  harness.rc.check_enable = 0;
  build_nested(0, 8, 4);
  g = groups[0];
  write_dte(1, group_dte(0, 1, 1, 1));
  write_dte(2, group_dte(0, 1, 1, 1));
  pasid = 3;
  while (pasid > 0) begin
    foreach (targets[0][i]) if (targets[0][i].pasid == pasid) picked.push_back(targets[0][i]);
    if (picked.size() > 0) break;
    pasid--;
  end
  foreach (picked[i]) read_page(1, picked[i].pasid_valid, picked[i].pasid, picked[i].va);
  foreach (targets[0][i])
    read_page(2, targets[0][i].pasid_valid, targets[0][i].pasid, targets[0][i].va);
  wait_idle();

  for (int round = 0; round < 3; round++) begin
    bit [127:0] entry;
    bit [51:0] guest_root;
    bit [51:0] old_frame;
    bit [51:0] new_frame;
    bit [51:0] leaf;
    bit [63:0] e;
    longint done;
    int stray;
    entry = read_line(g.pt_ptr + 52'(pasid * 16));
    guest_root = {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000};
    leaf = leaf_entry(g.s2_root, g.s2_depth, {12'h0, guest_root});
    e = read64(leaf);
    old_frame = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000};

    // the host moves the guest's root table and reuses the old page
    begin_change();
    new_frame = alloc_frame();
    for (int k = 0; k < 256; k++) begin
      bit [51:0] from;
      from = old_frame + 52'(k * 16);
      mem[(new_frame+52'(k*16))>>4] = read_line(from);
      mem[from[51:4]] = '0;
    end
    e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = new_frame[51:12];
    write64(leaf, e);
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(g.domain, 1, 0, 0, 0, {12'h0, guest_root}, 12));
      cmd_then_wait(commands);
    end
    wait_completions();
    done = cycle;

    if (round == 2) mem_latency_max = 60;
    foreach (picked[i]) read_page(1, picked[i].pasid_valid, picked[i].pasid, picked[i].va);
    foreach (picked[i]) read_page(2, picked[i].pasid_valid, picked[i].pasid, picked[i].va);
    wait_idle();
    stray = 0;
    for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= done; i--)
      if (!mem_log[i].write && mem_log[i].id < 8 && mem_log[i].addr[51:12] == old_frame[51:12])
        stray++;
    if (stray > 0)
      fail($sformatf("%0d walk reads from the old root page %h after the completion wait", stray,
                     old_frame));
    if (table_reads_since(done, new_frame) == 0 && picked.size() > 0)
      $display("note: no walk read the moved root at %h in round %0d", new_frame, round);
  end
  mem_latency_max = 300;
  finish_test();
endtask

// a 2 MiB splinter of a 1 GiB page that survives a 4 KiB invalidation

task automatic splinter_case(bit [15:0] rid, bit [15:0] domain, int depth, bit [63:0] base_va,
                             bit [51:0] base_pa, bit [63:0] other_va);
  bit [51:0] root;
  int leaf_level;
  int big;
  int serial;
  bit [51:0] top;
  root = alloc_frame();
  leaf_level = depth;
  big = 12 + 9 * (depth - 1);
  top = root + 52'(va_index(base_va, depth) * 8);
  write64(top, make_pte(1, 1, 1, 0, base_pa));
  for (int n = 0; n < 80; n++) map4k(root, depth, other_va + 64'(n) * 64'h1000, random_pa());
  write_dte(rid, stage2_dte(domain, root, depth, 1, 1, 1));

  // Two walks leave two splinters. Forty fills in a row after each walk
  // replace every micro-TLB entry, so the second walk misses both TLBs.
  for (int k = 0; k < 2; k++) begin
    read_page(rid, 0, 0, base_va + 64'(k) * 64'h20_0000 + 64'h10);
    send(rid, 0, 0, base_va + 64'(k) * 64'h20_0000, 8, 0, `SK_KIND_ATS);
    wait_idle();
    for (int n = 0; n < 40; n++) begin
      read_page(rid, 0, 0, other_va + 64'(k * 40 + n) * 64'h1000);
      wait_responses();
    end
  end

  // answers from the splinters alone
  for (int k = 0; k < 3; k++) begin
    bit [63:0] va;
    va = base_va + 64'(k) * 64'h20_0000 + 64'h300;
    serial = next_serial();
    send(rid, 0, 0, va, 8, 0, `SK_KIND_ATS);
    wait_answered(serial);
    if (records[serial].size > 21 &&
        table_reads_since(records[serial].accept, root + 52'(va_index(base_va, depth) * 8)) == 0)
      fail($sformatf("ATS answer of size %0d for %h without a walk, from a 2 MiB splinter",
                     records[serial].size, va));
  end
  read_page(rid, 0, 0, base_va + 64'h20_0040);
  wait_idle();

  // smaller pages replace the large one, and only the first 4 KiB changes
  begin_change();
  begin
    bit [51:0] middle;
    bit [51:0] bottom;
    middle = alloc_frame();
    bottom = alloc_frame();
    for (int i = 0; i < 512; i++) begin
      bit [51:0] pa;
      pa = base_pa + (52'(i) << (big - 9));
      if (i == 0) write64(middle, make_pte(1, 1, 1, depth - 2, bottom));
      else write64(middle + 52'(i * 8), make_pte(1, 1, 1, 0, pa));
    end
    if (depth == 3) begin
      for (int j = 0; j < 512; j++)
        write64(bottom + 52'(j * 8), make_pte(1, 1, 1, 0, j == 0 ? random_pa() :
                                              base_pa + 52'(j) * 52'h1000));
    end else begin
      // below a 512 GiB page: 1 GiB leaves, then a table of 2 MiB leaves, then 4 KiB
      bit [51:0] lowest;
      lowest = alloc_frame();
      for (int j = 0; j < 512; j++)
        if (j == 0) write64(bottom, make_pte(1, 1, 1, 1, lowest));
        else write64(bottom + 52'(j * 8), make_pte(1, 1, 1, 0, base_pa + 52'(j) * 52'h20_0000));
      for (int j = 0; j < 512; j++)
        write64(lowest + 52'(j * 8), make_pte(1, 1, 1, 0, j == 0 ? random_pa() :
                                              base_pa + 52'(j) * 52'h1000));
    end
    write64(top, make_pte(1, 1, 1, depth - 1, middle));
  end
  end_change();
  begin
    bit [127:0] commands[$];
    commands.push_back(cmd_inv_pages(domain, 1, 0, 0, 0, base_va, 12));
    cmd_then_wait(commands);
  end
  wait_completions();

  // the surviving splinter may fill the micro-TLB, but only as 2 MiB
  read_page(rid, 0, 0, base_va + 64'h20_0080);
  read_page(rid, 0, 0, base_va + 64'h20_00c0);
  wait_idle();
  read_page(rid, 0, 0, base_va + 64'h10);
  send(rid, 0, 0, base_va + 64'h40, 8, 1, `SK_KIND_UNTRANSLATED);
  send(rid, 0, 0, base_va, 8, 0, `SK_KIND_ATS);
  send(rid, 0, 0, base_va + 64'h20_0000, 8, 0, `SK_KIND_ATS);
  read_page(rid, 0, 0, base_va + 64'h1000);
  wait_idle();
endtask

task automatic test_splinter_invalidate();
  start_block(16);
  harness.rc.check_enable = 0;
  splinter_case(1, 9, 3, 64'h0, 52'h40_0000_0000, 64'h40_0000_0000);
  splinter_case(2, 10, 4, 64'h80_0000_0000, 52'h80_0000_0000, 64'h1_0000_0000);
  finish_test();
endtask

// a miss that waits for a walker across a device-entry change

task automatic test_waiting_miss_invalidate();
  bit [51:0] old_root;
  bit [51:0] new_root;
  bit [51:0] busy_root;
  bit [63:0] x_va;
  bit [63:0] y_va;
  longint start;
  longint posted;
  int waiting;
  int fetches;
  int walkers_seen;
  start_block(64);
  harness.rc.check_enable = 0;
  x_va = 64'h5_0000_0000;
  y_va = 64'h5_0040_0000;
  old_root = alloc_frame();
  new_root = alloc_frame();
  map4k(old_root, 3, x_va, random_pa());
  map4k(new_root, 3, x_va, random_pa());
  for (int round = 0; round < 2; round++) begin
    map4k(old_root, 3, y_va + 64'(round) * 64'h20_0000, random_pa());
    map4k(new_root, 3, y_va + 64'(round) * 64'h20_0000, random_pa());
  end
  write_dte(5, stage2_dte(7, old_root, 3));
  write_dte(6, stage2_dte(7, old_root, 3));

  // blockers: deep walks of other domains
  busy_root = alloc_frame();
  for (int n = 0; n < 9; n++)
    for (int k = 0; k < 2; k++)
      map4k(busy_root, 6, 64'h0100_0000_0000 * 64'(n + 1) + 64'h7_0000_0000 + 64'(k) * 64'h1000,
            random_pa());
  for (int r = 20; r < 28; r++) write_dte(r, stage2_dte(16'(30 + r), busy_root, 6));
  read_page(5, 0, 0, x_va);
  read_page(6, 0, 0, x_va);
  for (int r = 20; r < 28; r++) read_page(r, 0, 0, 64'h0100_0000_0000 * 9 + 64'h7_0000_0000);
  wait_idle();

  for (int round = 0; round < 2; round++) begin
    mem_latency_min = 1500;
    mem_latency_max = 1500;
    start = cycle;
    for (int r = 20; r < 28; r++)
      read_page(r, 0, 0, 64'h0100_0000_0000 * 64'(r - 19) + 64'h7_0000_0000 + 64'(round) * 64'h1000);
    walkers_seen = 0;
    while (walkers_seen < 8) begin
      bit seen[8];
      @(posedge clk);
      walkers_seen = 0;
      for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= start; i--)
        if (!mem_log[i].write && mem_log[i].id < 8) seen[mem_log[i].id] = 1'b1;
      foreach (seen[i]) walkers_seen += seen[i];
      if (cycle - start > 3000) $fatal(1, "the blockers did not take every walker");
    end
    mem_latency_min = 8;
    mem_latency_max = 8;

    // the miss waits with the old entry's fields
    y_va = 64'h5_0040_0000 + 64'(round) * 64'h20_0000;
    waiting = next_serial();
    read_page(5, 0, 0, y_va + 64'h10);
    wait_cycles(40);
    send(6, 0, 0, y_va + 64'h20, 8, 1, `SK_KIND_UNTRANSLATED);
    wait_cycles(40);

    begin_change();
    write_dte(5, stage2_dte(7, round ? old_root : new_root, 3));
    write_dte(6, stage2_dte(7, round ? old_root : new_root, 3));
    end_change();
    posted = cycle;
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_device(5));
      commands.push_back(cmd_inv_device(6));
      commands.push_back(cmd_inv_pages(7, 1, 0, 0, 1, 0, 0));
      cmd_then_wait(commands);
    end
    wait_cycles(400);
    send(5, 0, 0, y_va + 64'h30, 8, 0, `SK_KIND_UNTRANSLATED);
    wait_completions();

    if (records[waiting].response < posted + 400)
      fail($sformatf("the miss did not wait: answered at %0d, commands posted at %0d",
                     records[waiting].response, posted));
    fetches = reads_since(posted, 8, 11, DT_BASE + 52'(5 * 32));
    if (fetches == 0)
      fail("the waiting miss did not re-read its device entry after the invalidation");

    // it got its walker after the change, so it walks from the new root
    begin
      bit [51:0] stale_root;
      stale_root = round ? new_root : old_root;
      walk_entries.delete();
      void'(walk_stage(1'b1, 1'b0, stale_root, 3, y_va, 52'h0, 0));
      foreach (walk_entries[k])
        if (table_reads_since(posted, walk_entries[k]) > 0)
          fail($sformatf("walk read %h of the old root's tables after the invalidation",
                         walk_entries[k]));
    end

    // nothing from the old root is cached
    read_page(5, 0, 0, y_va + 64'h40);
    read_page(6, 0, 0, y_va + 64'h50);
    read_page(5, 0, 0, x_va + 64'h60);
    wait_idle();
    mem_latency_min = 50;
    mem_latency_max = 300;
  end
  finish_test();
endtask

// a request without a PASID uses PASID-table entry 0

task automatic test_pasid_zero_without_pasid();
  bit [51:0] table_ptr;
  bit [51:0] roots[2];
  bit [63:0] pages[$];
  start_block(16);
  harness.rc.check_enable = 0;

  // stage 1 only, two PASIDs with different pages at the same addresses
  table_ptr = alloc_frame();
  for (int p = 0; p < 2; p++) begin
    roots[p] = alloc_frame();
    mem[(table_ptr+52'(p*16))>>4] = make_pasid_entry(1, 3, roots[p]);
  end
  for (int n = 0; n < 6; n++) begin
    pages.push_back(64'h6_0000_0000 + 64'(n) * 64'h20_0000);
    for (int p = 0; p < 2; p++)
      void'(map_page(1'b0, 52'h0, 0, roots[p], 3, pages[n], random_pa(), 1, 1, 1, 0));
  end
  begin
    dte_t d;
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_S1;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = 11;
    d.pt_ptr = table_ptr;
    d.pt_size = 1;
    write_dte(1, d);
    write_dte(2, d);
  end
  build_nested(1, 6, 2);
  write_dte(3, group_dte(1, 1, 1, 1));

  for (int n = 0; n < 3; n++) begin
    longint start;
    read_page(1, 0, 0, pages[n]);
    wait_idle();
    start = cycle;
    read_page(1, 1, 0, pages[n] + 64'h40);
    read_page(2, 1, 0, pages[n] + 64'h80);
    send(2, 0, 0, pages[n], 8, 0, `SK_KIND_ATS);
    wait_idle();
    if (table_reads_since(start) > 0)
      fail($sformatf("PASID 0 walked again for %h after the same page without a PASID", pages[n]));
    read_page(1, 1, 1, pages[n]);
    wait_idle();
  end

  // joins of both forms on a new page
  mem_latency_min = 150;
  mem_latency_max = 150;
  read_page(1, 0, 0, pages[3]);
  read_page(2, 1, 0, pages[3] + 64'h10);
  read_page(1, 1, 1, pages[3] + 64'h20);
  wait_idle();
  read_page(2, 1, 0, pages[4]);
  read_page(1, 0, 0, pages[4] + 64'h10);
  wait_idle();
  mem_latency_min = 50;
  mem_latency_max = 300;

  // an invalidation of PASID 0 covers requests without a PASID
  for (int n = 0; n < 4; n++) begin
    begin_change();
    write64(leaf_entry(roots[0], 3, pages[n]), make_pte(1, 1, n != 2, 0, random_pa()));
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(11, 0, 0, 0, 0, pages[n], 12));
      cmd_then_wait(commands);
    end
    wait_completions();
    read_page(1, 0, 0, pages[n] + 64'h100);
    send(2, 1, 0, pages[n] + 64'h200, 8, 1, `SK_KIND_UNTRANSLATED);
    send(1, 0, 0, pages[n], 8, 1, `SK_KIND_ATS);
    read_page(2, 1, 1, pages[n]);
    wait_idle();
  end

  // the nested device, and faults logged without a PASID
  foreach (targets[1][i]) begin
    read_page(3, 0, 0, targets[1][i].va);
    read_page(3, 1, 0, targets[1][i].va);
    read_page(3, targets[1][i].pasid_valid, targets[1][i].pasid, targets[1][i].va);
  end
  read_page(1, 0, 0, 64'h7_0000_0000);
  read_page(3, 0, 0, 64'h7_0000_0000);
  finish_test();
endtask

// a translated write sent before the device completes an ATS invalidation

task automatic test_ats_write_before_completion();
  bit [51:0] root;
  bit [63:0] pages[$];
  start_block(16);
  harness.rc.check_enable = 0;
  reg_write(`SK_REG_ATS_TIMEOUT, 20000);
  root = alloc_frame();
  for (int n = 0; n < 4; n++) begin
    pages.push_back(64'h9_0000_0000 + 64'(n) * 64'h1000);
    map4k(root, 3, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(12, root, 3, 1, 1, 1));
  atsc_delay_min = 1500;
  atsc_delay_max = 1500;

  for (int round = 0; round < 3; round++) begin
    int answer;
    int write;
    int atsi;
    int stores;
    longint presented;
    answer = next_serial();
    send(1, 0, 0, pages[round], 8, 1, `SK_KIND_ATS);
    wait_idle();

    begin_change();
    write64(leaf_entry(root, 3, pages[round]), make_pte(1, 1, 1, 0, random_pa()));
    end_change();
    atsi = harness.rc.atsi_log.size();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(12, 1, 0, 0, 0, pages[round], 12));
      commands.push_back(cmd_inv_iotlb(1, 0, pages[round], 12));
      cmd_then_wait(commands);
    end
    stores = waits.size();
    while (harness.rc.atsi_log.size() == atsi) @(posedge clk);
    presented = cycle;

    // the device writes through its old translation before it completes
    wait_cycles(100 + round * 300);
    write = next_serial();
    release_hold <= 1'b1;
    send(1, 0, 0, {12'h0, records[answer].addr} + 64'h80, 64, 1, `SK_KIND_TRANSLATED);
    wait_answered(write);
    while (cycle < presented + 1500 + 800) @(posedge clk);
    if (waits[stores-1].done) fail("completion wait stored before the translated write's release");
    release_hold <= 1'b0;
    wait_completions();
    if (records[write].released < 0 || records[write].released >= waits[stores-1].store_cycle)
      fail($sformatf("completion-wait store at %0d, translated write released at %0d",
                     waits[stores-1].store_cycle, records[write].released));
    read_page(1, 0, 0, pages[round]);
    wait_idle();
  end
  finish_test();
endtask

// random table changes with invalidations and completion waits under traffic

task automatic random_change(int group, ref bit [127:0] commands[$]);
  group_t g;
  target_t t;
  bit [51:0] address;
  bit [63:0] e;
  bit stage1;
  bit [63:0] range_base;
  int size;
  g = groups[group];
  if (targets[group].size() == 0) return;
  t = targets[group][$urandom%targets[group].size()];
  collect_path(group, t);
  if (path_entries.size() == 0) return;

  if (g.mode == `SK_MODE_S2) begin
    walk_t w;
    w = walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, t.va, 52'h0, 0);
    if (w.fault || w.hw_error) return;
    stage1 = 1'b0;
    size = w.size;
    range_base = t.va;
    address = path_entries[path_entries.size()-1];
  end else begin
    bit [127:0] entry;
    walk_t s1;
    walk_t s2;
    bit nested;
    nested = (g.mode == `SK_MODE_NESTED);
    entry = read_line(g.pt_ptr + {t.pasid, 4'h0});
    walk_entries.delete();
    s1 = walk_stage(1'b0, nested, {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000},
                    entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO], t.va, g.s2_root, g.s2_depth);
    if (s1.fault || s1.hw_error) return;
    stage1 = !nested || chance(50);
    if (stage1) begin
      size = s1.size;
      range_base = t.va;
      address = walk_entries[walk_entries.size()-1];
    end else begin
      s2 = walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, {12'h0, s1.pa}, 52'h0, 0);
      if (s2.fault || s2.hw_error) return;
      size = s2.size;
      range_base = {12'h0, s1.pa};
      address = path_entries[path_entries.size()-1];
    end
  end

  e = read64(address);
  case ($urandom % 4)
    0: e[`SK_PTE_P] = !e[`SK_PTE_P];
    1: e[`SK_PTE_W_BIT] = !e[`SK_PTE_W_BIT];
    default: begin
      bit [51:0] pa;
      pa = random_pa() & ~((52'h1 << size) - 1);
      e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = pa[51:12];
    end
  endcase
  write64(address, e);

  range_base &= ~((64'h1 << size) - 1);
  if (chance(20))
    commands.push_back(cmd_inv_pages(g.domain, !stage1, chance(30), t.pasid, 1, 0, 0));
  else commands.push_back(cmd_inv_pages(g.domain, !stage1, chance(30), t.pasid, 0, range_base,
                                        size));
endtask

task automatic test_invalidate_random_race();
  bit [15:0] next_rid;
  start_block(64);
  harness.rc.check_enable = 0;
  rid_group.delete();
  rid_list.delete();
  build_nested(0, 8, 2);
  build_nested(1, 8, 1);
  build_group(2, `SK_MODE_S1, 8, 2);
  build_group(3, `SK_MODE_S2, 10);
  next_rid = 1;
  for (int g = 0; g < 4; g++) add_requesters(g, 2, next_rid);

  rsp_stall_percent = 15;
  mem_stall_percent = 10;
  for (int round = 0; round < 30; round++) begin
    bit [127:0] commands[$];
    repeat (10 + $urandom % 30) begin
      bit [15:0] rid;
      rid = rid_list[$urandom%rid_list.size()];
      random_target_request(rid, rid_group[rid], chance(20) ? 2 : 1);
    end
    wait_cycles($urandom % 400);
    begin_change();
    repeat (1 + $urandom % 2) random_change($urandom % 4, commands);
    end_change();

    // device permissions change alone, so only the device entry is invalidated
    // the entry is a change of its own because a request can pair the cached
    // old entry with a table that it walks after the change
    if (chance(30)) begin
      bit [15:0] rid;
      dte_t d;
      rid = rid_list[$urandom%rid_list.size()];
      d = group_dte(rid_group[rid], chance(80), chance(70), chance(80));
      begin_change();
      write_dte(rid, d);
      end_change();
      commands.push_back(cmd_inv_device(rid));
    end
    cmd_then_wait(commands);
    if (chance(40)) wait_completions();
    if (round % 8 == 7) wait_responses();
  end
  rsp_stall_percent = 0;
  mem_stall_percent = 0;
  finish_test();
endtask

// the reach of each invalidate-pages form

task automatic scope_case(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va,
                          bit [127:0] command, bit [51:0] entry, int size);
  bit [63:0] e;
  read_page(rid, pasid_valid, pasid, va);
  send(rid, pasid_valid, pasid, va, 8, 0, `SK_KIND_ATS);
  wait_idle();
  begin_change();
  e = read64(entry);
  e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = random_pa() >> 12;
  e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] &= ~((40'h1 << (size - 12)) - 1);
  write64(entry, e);
  end_change();
  begin
    bit [127:0] commands[$];
    commands.push_back(command);
    cmd_then_wait(commands);
  end
  wait_completions();
  read_page(rid, pasid_valid, pasid, va);
  send(rid, pasid_valid, pasid, va + 64'h10, 8, 1, `SK_KIND_UNTRANSLATED);
  send(rid, pasid_valid, pasid, va, 8, 0, `SK_KIND_ATS);
  wait_idle();
endtask

task automatic test_invalidate_pages_scope();
  bit [51:0] root;
  bit [51:0] table_ptr;
  bit [51:0] s1_roots[2];
  group_t g;
  start_block(16);
  harness.rc.check_enable = 0;

  // stage 2 only: a 2 MiB page under a 4 KiB range, a 4 KiB page under 1 GiB
  root = alloc_frame();
  void'(map_page(1'b0, 52'h0, 0, root, 4, 64'h7_0020_0000, random_pa(), 2, 1, 1, 0));
  map4k(root, 4, 64'h7_4000_3000, random_pa());
  map4k(root, 4, 64'h7_8000_5000, random_pa());
  map4k(root, 4, 64'h7_c000_7000, random_pa());
  write_dte(1, stage2_dte(21, root, 4));
  scope_case(1, 0, 0, 64'h7_0021_2340, cmd_inv_pages(21, 1, 0, 0, 0, 64'h7_0021_2000, 12),
             leaf_entry(root, 4, 64'h7_0020_0000), 21);
  scope_case(1, 0, 0, 64'h7_4000_3120, cmd_inv_pages(21, 1, 0, 0, 0, 64'h7_4000_0000, 30),
             leaf_entry(root, 4, 64'h7_4000_3000), 12);
  scope_case(1, 0, 0, 64'h7_8000_5000, cmd_inv_pages(21, 1, 0, 0, 0, 64'h0, 63),
             leaf_entry(root, 4, 64'h7_8000_5000), 12);
  scope_case(1, 0, 0, 64'h7_c000_7008, cmd_inv_pages(21, 1, 0, 0, 1, 64'h0, 0),
             leaf_entry(root, 4, 64'h7_c000_7000), 12);

  // stage 1 only: one PASID, then all PASIDs
  table_ptr = alloc_frame();
  for (int p = 0; p < 2; p++) begin
    s1_roots[p] = alloc_frame();
    mem[(table_ptr+52'(p*16))>>4] = make_pasid_entry(1, 3, s1_roots[p]);
    for (int n = 0; n < 3; n++)
      void'(map_page(1'b0, 52'h0, 0, s1_roots[p], 3, 64'h2_0000_0000 + 64'(n) * 64'h20_0000,
                     random_pa(), 1, 1, 1, 0));
  end
  begin
    dte_t d;
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_S1;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = 22;
    d.pt_ptr = table_ptr;
    d.pt_size = 1;
    write_dte(2, d);
  end
  read_page(2, 1, 0, 64'h2_0000_0000);
  scope_case(2, 1, 1, 64'h2_0000_0040, cmd_inv_pages(22, 0, 0, 1, 0, 64'h2_0000_0000, 12),
             leaf_entry(s1_roots[1], 3, 64'h2_0000_0000), 12);
  scope_case(2, 1, 0, 64'h2_0020_0040, cmd_inv_pages(22, 0, 1, 0, 0, 64'h2_0000_0000, 22),
             leaf_entry(s1_roots[0], 3, 64'h2_0020_0000), 12);
  scope_case(2, 0, 0, 64'h2_0040_0040, cmd_inv_pages(22, 0, 0, 0, 0, 64'h2_0040_0000, 21),
             leaf_entry(s1_roots[0], 3, 64'h2_0040_0000), 12);

  // nested: a stage-2 range clears every nested entry of the domain
  build_nested(3, 6, 2);
  g = groups[3];
  write_dte(3, group_dte(3, 1, 1, 1));
  for (int i = 0; i < targets[3].size() && i < 4; i++) begin
    target_t t;
    bit [127:0] entry;
    walk_t s1;
    walk_t s2;
    bit [51:0] leaf;
    t = targets[3][i];
    entry = read_line(g.pt_ptr + {t.pasid, 4'h0});
    walk_entries.delete();
    s1 = walk_stage(1'b0, 1'b1, {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000},
                    entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO], t.va, g.s2_root, g.s2_depth);
    if (s1.fault) continue;
    if (i % 2 == 0) begin
      leaf = walk_entries[walk_entries.size()-1];
      scope_case(3, t.pasid_valid, t.pasid, t.va, cmd_inv_pages(g.domain, 0, 0, t.pasid, 0,
                 t.va & ~((64'h1 << s1.size) - 1), s1.size), leaf, s1.size);
    end else begin
      s2 = walk_stage(1'b1, 1'b0, g.s2_root, g.s2_depth, {12'h0, s1.pa}, 52'h0, 0);
      if (s2.fault) continue;
      leaf = leaf_entry(g.s2_root, g.s2_depth, {12'h0, s1.pa});
      scope_case(3, t.pasid_valid, t.pasid, t.va, cmd_inv_pages(g.domain, 1, 0, 0, 0,
                 {12'h0, s1.pa} & ~64'hfff, 12), leaf, s2.size);
    end
  end

  // nested: a stage-1 table moved by the host, found through the walk cache
  for (int i = 0; i < targets[3].size() && i < 3; i++) begin
    target_t t;
    bit [127:0] entry;
    bit [51:0] table_gpa;
    bit [51:0] leaf;
    bit [51:0] old_frame;
    bit [51:0] new_frame;
    bit [63:0] e;
    t = targets[3][i];
    collect_path(3, t);
    entry = read_line(g.pt_ptr + {t.pasid, 4'h0});
    if (entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO] < 2) continue;
    read_page(3, t.pasid_valid, t.pasid, t.va);
    wait_idle();

    // the table below the root, as a guest physical page
    walk_entries.delete();
    void'(walk_stage(1'b0, 1'b1, {entry[`SK_PASID_ROOT_HI:`SK_PASID_ROOT_LO], 12'h000},
                     entry[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO], t.va, g.s2_root, g.s2_depth));
    e = read64(walk_entries[g.s2_depth]);
    if (e[`SK_PTE_NL_HI:`SK_PTE_NL_LO] == 0) continue;
    table_gpa = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000};
    leaf = leaf_entry(g.s2_root, g.s2_depth, {12'h0, table_gpa});
    e = read64(leaf);
    old_frame = {e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO], 12'h000};
    begin_change();
    new_frame = alloc_frame();
    for (int k = 0; k < 256; k++) begin
      bit [51:0] from;
      from = old_frame + 52'(k * 16);
      mem[(new_frame+52'(k*16))>>4] = read_line(from);
      mem[from[51:4]] = '0;
    end
    e[`SK_PTE_ADDR_HI:`SK_PTE_ADDR_LO] = new_frame[51:12];
    write64(leaf, e);
    end_change();
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_pages(g.domain, 1, 0, 0, 0, {12'h0, table_gpa}, 12));
      cmd_then_wait(commands);
    end
    wait_completions();
    foreach (targets[3][j]) read_page(3, targets[3][j].pasid_valid, targets[3][j].pasid,
                                      targets[3][j].va);
    wait_idle();
  end
  finish_test();
endtask

// device-entry changes, some with the fetch of the old entry in flight

task automatic device_change(bit [15:0] rid, dte_t now, bit [15:0] old_domain, bit old_stage1,
                             bit in_flight, bit [63:0] va, bit pasid_valid);
  bit [127:0] commands[$];
  int first;
  if (in_flight) begin
    bit [127:0] flush[$];
    flush.push_back(cmd_inv_device(rid));
    cmd_then_wait(flush);
    wait_completions();
    mem_latency_min = 500;
    mem_latency_max = 500;
  end
  first = next_serial();
  read_page(rid, pasid_valid, 0, va);
  send(rid, pasid_valid, 0, va + 64'h40, 8, 1, `SK_KIND_UNTRANSLATED);
  if (in_flight) begin
    wait_accepted(first);
    wait_cycles(30);
    mem_latency_min = 4;
    mem_latency_max = 4;
  end else begin
    wait_idle();
  end

  begin_change();
  write_dte(rid, now);
  end_change();
  commands.push_back(cmd_inv_device(rid));
  commands.push_back(cmd_inv_pages(old_domain, !old_stage1, 1, 0, 1, 0, 0));
  cmd_then_wait(commands);
  if (in_flight) send(rid, pasid_valid, 0, va + 64'h80, 8, 0, `SK_KIND_UNTRANSLATED);
  wait_completions();
  read_page(rid, pasid_valid, 0, va);
  send(rid, pasid_valid, 0, va + 64'h40, 8, 1, `SK_KIND_UNTRANSLATED);
  send(rid, pasid_valid, 0, va, 8, 0, `SK_KIND_ATS);
  wait_idle();
  mem_latency_min = 50;
  mem_latency_max = 300;
endtask

task automatic test_invalidate_device_entry();
  bit [51:0] roots[2];
  bit [51:0] tables[2];
  bit [63:0] va;
  dte_t d;
  start_block(16);
  harness.rc.check_enable = 0;
  va = 64'h3_0000_1000;
  for (int k = 0; k < 2; k++) begin
    roots[k] = alloc_frame();
    map4k(roots[k], 3, va, random_pa(), 1, k == 0);
    tables[k] = alloc_frame();
    mem[tables[k][51:4]] = make_pasid_entry(1, 3, roots[k]);
  end

  // each pass has domains of its own, since a domain implies one set of roots
  for (int in_flight = 0; in_flight < 2; in_flight++) begin
    bit [15:0] rid;
    bit [15:0] domain;
    rid = 16'(4 + in_flight);
    domain = 16'(31 + 10 * in_flight);
    d = stage2_dte(domain, roots[0], 3);
    write_dte(rid, d);
    read_page(rid, 0, 0, va);
    wait_idle();

    // permissions, root, mode, then the PASID table
    d.w = 0;
    device_change(rid, d, domain, 0, in_flight, va, 0);
    d.s2_root = roots[1];
    d.domain = domain + 1;
    device_change(rid, d, domain, 0, in_flight, va, 0);
    d.mode = `SK_MODE_PASS;
    device_change(rid, d, domain + 1, 0, in_flight, va, 0);
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_S1;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = domain + 2;
    d.pt_ptr = tables[0];
    device_change(rid, d, domain + 1, 0, in_flight, va, 1);
    d.pt_ptr = tables[1];
    device_change(rid, d, domain + 2, 1, in_flight, va, 1);
    d.valid = 0;
    device_change(rid, d, domain + 2, 1, in_flight, va, 1);
    d.valid = 1;
    device_change(rid, d, domain + 2, 1, in_flight, va, 0);
  end
  finish_test();
endtask

// The low half of DT_BASE is held until DT_BASE_HI is written, so the
// device-entry reads in between stay in the old table. The entries at the old
// high half and the new low half map to other pages, which a mixed base would
// show in the responses.
localparam bit [51:0] HALVES_DT = 52'h1_0020_0000;
localparam bit [51:0] MIXED_DT = {DT_BASE[51:32], HALVES_DT[31:0]};
localparam bit [63:0] HALVES_VA = 64'h6_0000_3000;

task automatic expect_dte_reads(bit [51:0] base, bit [15:0] rids[$], longint since, string what);
  int reads[bit [15:0]];
  for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= since; i--) begin
    bit found;
    if (mem_log[i].write || mem_log[i].id < `SK_AXI_ID_CTX_BASE ||
        mem_log[i].id >= `SK_AXI_ID_CMD_RD)
      continue;
    found = 1'b0;
    foreach (rids[r])
      if (mem_log[i].addr == base + {rids[r], 5'b0}) begin
        reads[rids[r]]++;
        found = 1'b1;
      end
    if (!found)
      fail($sformatf("%s: device-entry read at %h in cycle %0d, expected the table at %h", what,
                     mem_log[i].addr, mem_log[i].cycle, base));
  end
  foreach (rids[r])
    if (!reads.exists(rids[r]))
      fail($sformatf("%s: no read of the entry of RID %h at %h", what, rids[r],
                     base + {rids[r], 5'b0}));
endtask

task automatic expect_pages(bit [51:0] pages[bit [15:0]], int first, string what);
  for (int i = first; i < records.size(); i++)
    if (!records[i].answered || records[i].status ||
        records[i].addr[51:12] != pages[records[i].rid][51:12])
      fail($sformatf("%s: request %0d of RID %h answered status %0d addr %h, expected page %h",
                     what, i, records[i].rid, records[i].status, records[i].addr,
                     pages[records[i].rid]));
endtask

task automatic dte_halves_pass(bit [15:0] rids[$]);
  foreach (rids[r]) begin
    read_page(rids[r], 0, 0, HALVES_VA);
    send(rids[r], 0, 0, HALVES_VA + 64'h40, 8, 1, `SK_KIND_UNTRANSLATED);
  end
  wait_idle();
endtask

task automatic test_dt_base_halves();
  bit [15:0] rids[$];
  bit [51:0] old_pages[bit [15:0]];
  bit [51:0] new_pages[bit [15:0]];
  bit [127:0] commands[$];
  longint held;
  longint moved;
  int first;
  start_block(64);
  harness.rc.check_enable = 0;
  for (int r = 3; r < 7; r++) rids.push_back(16'(r));

  // old, new and mixed tables, each with roots of its own
  foreach (rids[r]) begin
    bit [51:0] roots[3];
    bit [15:0] rid;
    rid = rids[r];
    foreach (roots[k]) roots[k] = alloc_frame();
    old_pages[rid] = random_pa();
    new_pages[rid] = random_pa();
    map4k(roots[0], 3, HALVES_VA, old_pages[rid]);
    map4k(roots[1], 3, HALVES_VA, new_pages[rid]);
    map4k(roots[2], 3, HALVES_VA, random_pa());
    dt_base = MIXED_DT;
    write_dte(rid, stage2_dte(16'h300 + rid, roots[2], 3));
    dt_base = HALVES_DT;
    write_dte(rid, stage2_dte(16'h200 + rid, roots[1], 3));
    dt_base = DT_BASE;
    write_dte(rid, stage2_dte(16'h100 + rid, roots[0], 3));
  end
  dte_halves_pass(rids);

  // low half only
  held = cycle;
  reg_write(`SK_REG_DT_BASE_LO, HALVES_DT[31:0]);
  reg_expect(`SK_REG_DT_BASE_LO, 32'hFFFF_F000, HALVES_DT[31:0], "DT_BASE_LO held");
  foreach (rids[r]) commands.push_back(cmd_inv_device(rids[r]));
  cmd_then_wait(commands);
  wait_completions();
  first = next_serial();
  dte_halves_pass(rids);
  expect_dte_reads(DT_BASE, rids, held, "low half held");
  expect_pages(old_pages, first, "low half held");

  // high half completes the move
  moved = cycle;
  reg_write(`SK_REG_DT_BASE_HI, 32'(HALVES_DT[51:32]));
  dt_base = HALVES_DT;
  cmd_then_wait(commands);
  wait_completions();
  first = next_serial();
  dte_halves_pass(rids);
  expect_dte_reads(HALVES_DT, rids, moved, "both halves written");
  expect_pages(new_pages, first, "both halves written");
  finish_test();
endtask

// releases around the start of a completion wait's fence

task automatic test_fence_release_race();
  bit [51:0] root;
  bit [63:0] pages[$];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 8; n++) begin
    pages.push_back(64'h2_0000_0000 + 64'(n) * 64'h1000);
    map4k(root, 3, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(14, root, 3));
  foreach (pages[n]) read_page(1, 0, 0, pages[n]);
  wait_idle();
  mem_latency_min = 10;
  mem_latency_max = 10;
  release_delay_max = 1;

  // one held release, let go at every cycle from the tail write on
  for (int delay = 0; delay < 64; delay++) begin
    int write;
    longint posted;
    write = next_serial();
    release_hold <= 1'b1;
    send(1, 0, 0, pages[delay%8] + 64'h40, 64, 1, `SK_KIND_UNTRANSLATED);
    wait_answered(write);
    wait_cycles(4);
    posted = cycle;
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_wait());
      cmd_post(commands);
    end
    if (delay % 3 == 0) send(1, 0, 0, pages[(delay+1)%8], 8, 1, `SK_KIND_UNTRANSLATED);
    while (cycle < posted + delay) @(posedge clk);
    release_hold <= 1'b0;
    wait_completions();
    wait_idle();
  end

  // more waits queued than there are epochs, each behind held releases
  release_hold <= 1'b1;
  for (int n = 0; n < 6; n++) begin
    bit [127:0] commands[$];
    send(1, 0, 0, pages[n], 16, 1, `SK_KIND_UNTRANSLATED);
    send(1, 0, 0, pages[n] + 64'h100, 16, 0, `SK_KIND_UNTRANSLATED);
    wait_responses();
    commands.push_back(cmd_wait());
    cmd_post(commands);
    wait_cycles(50);
  end
  wait_cycles(1000);
  foreach (waits[i]) if (!waits[i].done && i < waits.size() - 6) fail("an earlier wait has not stored");
  for (int i = waits.size() - 6; i < waits.size(); i++)
    if (waits[i].done) fail($sformatf("completion wait %0d stored with every release held", i));
  release_hold <= 1'b0;
  wait_completions();
  release_delay_max = 300;
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// nested table rules at both stages

function automatic bit [51:0] guest_table(bit [51:0] s2_root, bit r, bit w, bit present);
  bit [51:0] gpa;
  gpa = next_gpa;
  next_gpa += 52'h1000;
  if (present)
    void'(map_page(1'b0, 52'h0, 0, s2_root, 4, {12'h0, gpa}, alloc_frame(), 1, r, w, 0));
  return gpa;
endfunction

function automatic void guest_write(bit [51:0] s2_root, bit [51:0] table_gpa, int index,
                                    bit [63:0] entry);
  write64(entry_spa(1'b1, s2_root, 4, table_gpa, index), entry);
endfunction

task automatic test_nested_table_rules();
  bit [51:0] s2_root;
  bit [51:0] table_ptr;
  bit [63:0] vas[8];
  start_block(16);
  s2_root = alloc_frame();
  table_ptr = alloc_frame();
  begin
    dte_t d;
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_NESTED;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = 50;
    d.s2_root = s2_root;
    d.s2_depth = 4;
    d.pt_ptr = table_ptr;
    d.pt_size = 3;
    write_dte(1, d);
    d.w = 0;
    write_dte(2, d);
  end

  // one PASID per case: unreadable root, write-only table mapping, missing
  // table, then stage sizes 2M/4K, 1G/2M, 4K/1G, 1G/1G and a PDE without R
  for (int k = 0; k < 8; k++) begin
    bit [51:0] root;
    bit [51:0] middle;
    bit [51:0] bottom;
    bit [51:0] gpa;
    int s1_leaf;
    int s2_leaf;
    walk_t s1;
    vas[k] = 64'(k) * 64'h4000_0000 + 64'(k + 1) * 64'h20_0000 + 64'h3000 + 64'(k * 16);
    root = guest_table(s2_root, k != 0, 1, 1);
    middle = guest_table(s2_root, 1, k != 1, 1);
    bottom = guest_table(s2_root, 1, 1, k != 2);
    mem[(table_ptr+52'(k*16))>>4] = make_pasid_entry(1, 3, root);
    gpa = 52'(k + 1) << 39;
    s1_leaf = (k == 4 || k == 6) ? 3 : (k == 3) ? 2 : 1;
    s2_leaf = (k == 4) ? 2 : (k == 5 || k == 6) ? 3 : 1;
    if (s1_leaf == 3) guest_write(s2_root, root, k, make_pte(1, 1, 1, 0, gpa));
    else guest_write(s2_root, root, k, make_pte(1, k != 7, 1, 2, middle));
    if (s1_leaf == 2) guest_write(s2_root, middle, k + 1, make_pte(1, 1, 1, 0, gpa));
    else if (s1_leaf == 1) guest_write(s2_root, middle, k + 1, make_pte(1, 1, 1, 1, bottom));
    if (s1_leaf == 1 && k != 2) guest_write(s2_root, bottom, 3, make_pte(1, 1, k != 7, 0, gpa));
    s1 = walk_stage(1'b0, 1'b1, root, 3, vas[k], s2_root, 4);
    if (!s1.fault)
      void'(map_page(1'b0, 52'h0, 0, s2_root, 4, {12'h0, s1.pa}, random_pa(), s2_leaf, 1, k != 1,
                     0));
  end

  for (int pass = 0; pass < 2; pass++)
    for (int k = 0; k < 8; k++) begin
      bit [63:0] va;
      va = vas[k] + (pass ? 64'h0 : 64'h40);
      for (int r = 1; r <= 2; r++) begin
        send(r, 1, k, va, 8, 0, `SK_KIND_UNTRANSLATED);
        send(r, 1, k, va + 64'h8, 8, 1, `SK_KIND_UNTRANSLATED);
        send(r, 1, k, va, 8, 0, `SK_KIND_ATS);
      end
      if (k >= 4 && k <= 6) send(1, 1, k, va + 64'h1_0000, 8, 0, `SK_KIND_ATS);
      wait_responses();
      wait_cycles(300);
    end
  finish_test();
endtask

// containment of a RID whose walk another RID has joined

task automatic test_containment_joined_walk();
  bit [51:0] root;
  bit [63:0] pages[$];
  bit [31:0] last;
  int contained;
  int ended;
  int walked;
  start_block(16);
  harness.rc.check_enable = 0;
  reg_write(`SK_REG_CONTAIN_THRESH, 2);
  ended = 0;
  root = alloc_frame();
  for (int n = 0; n < 16; n++) begin
    pages.push_back(64'h1_0000_0000 + 64'(n) * 64'h20_0000 + 64'h5000);
    map4k(root, 4, pages[n], random_pa());
  end
  for (int r = 1; r <= 6; r++) begin
    write_dte(r, stage2_dte(60, root, 4));
    read_page(r, 0, 0, pages[15]);
  end
  wait_idle();

  // CONTAIN_LAST names the last RID contained, so each round has its own pair
  contained = 0;
  for (int round = 0; round < 3; round++) begin
    bit [15:0] faulty;
    bit [15:0] other;
    int probe;
    faulty = 16'(1 + 2 * round);
    other = faulty + 1;
    contain_allowed[faulty] = 1'b1;
    mem_latency_min = 150;
    mem_latency_max = 150;

    // a valid page walked for one RID and joined by the other, then a fault storm
    walked = next_serial();
    read_page(faulty, 0, 0, pages[round]);
    read_page(other, 0, 0, pages[round] + 64'h10);
    send(other, 0, 0, pages[round] + 64'h20, 8, 1, `SK_KIND_UNTRANSLATED);
    for (int n = 0; n < 20; n++)
      read_page(faulty, 0, 0, 64'h80_0000_0000 + 64'(round * 32 + n) * 64'h1000);
    wait_responses(40000);
    mem_latency_min = 50;
    mem_latency_max = 300;

    reg_read(`SK_REG_CONTAIN_LAST, last);
    if (records[walked].status) ended++;
    if (last == {1'b1, 15'h0, faulty}) begin
      contained++;

      // a miss of the contained RID is answered without a walk, hits as usual
      probe = next_serial();
      read_page(faulty, 0, 0, pages[4+round]);
      wait_answered(probe);
      if (!records[probe].status || table_reads_since(records[probe].accept) > 0)
        fail($sformatf("a miss of contained RID %0d at %h: status %0d, %0d table reads", faulty,
                       pages[4+round], records[probe].status,
                       table_reads_since(records[probe].accept)));
      probe = next_serial();
      read_page(faulty, 0, 0, pages[round] + 64'h30);
      wait_answered(probe);
      if (records[probe].status) fail("a TLB hit of a contained RID was not served");
      read_page(other, 0, 0, pages[8+round]);
      wait_idle();
    end

    // invalidate device entry ends containment
    begin
      bit [127:0] commands[$];
      commands.push_back(cmd_inv_device(faulty));
      cmd_then_wait(commands);
    end
    wait_completions();
    contain_allowed.delete(faulty);
    read_page(faulty, 0, 0, pages[4+round] + 64'h40);
    read_page(faulty, 0, 0, pages[12+round]);
    wait_idle();
  end
  $display("FIGURE containment_joined_walk contained in %0d of 3 rounds, joined walk ended in %0d",
           contained, ended);
  finish_test();
endtask

// an entry change placed around the return of its context fetch

task automatic fetch_race(bit [15:0] rid, bit [15:0] domain, bit pasid_mode, bit [51:0] roots[2],
                          bit [51:0] table_ptr, bit [63:0] va, int offset, int serial_in);
  bit [51:0] line;
  bit [127:0] commands[$];
  bit [127:0] flush[$];
  longint issued;
  longint data_due;
  int ar;
  int old_index;
  old_index = serial_in % 2;

  mem_latency_min = 3;
  mem_latency_max = 3;
  flush.push_back(cmd_inv_device(rid));
  cmd_then_wait(flush);
  wait_completions();

  line = pasid_mode ? table_ptr : DT_BASE + 52'(rid * 32);
  mem_latency_min = 150;
  mem_latency_max = 150;
  issued = cycle;
  read_page(rid, 0, 0, va);
  ar = -1;
  while (ar < 0) begin
    @(posedge clk);
    for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= issued; i--)
    if (!mem_log[i].write && mem_log[i].id >= 8 && mem_log[i].id < 12 &&
        mem_log[i].addr[51:4] == line[51:4])
      ar = i;
    if (cycle - issued > 5000) $fatal(1, "no context read of %h", line);
  end
  data_due = mem_log[ar].cycle + 150;
  mem_latency_min = 3;
  mem_latency_max = 3;
  while (cycle < data_due + offset) @(posedge clk);

  begin_change();
  if (pasid_mode) mem[table_ptr[51:4]] = make_pasid_entry(1, 3, roots[1-old_index]);
  else write_dte(rid, stage2_dte(domain, roots[1-old_index], 3));
  end_change();
  commands.push_back(cmd_inv_device(rid));
  commands.push_back(cmd_inv_pages(domain, !pasid_mode, 0, 0, 1, 0, 0));
  cmd_then_wait(commands);
  wait_completions();
  wait_idle();

  // only the new root from here on, also for a page the first request did not touch
  read_page(rid, 0, 0, va);
  read_page(rid, 0, 0, va + 64'h1000);
  wait_idle();
  mem_latency_min = 50;
  mem_latency_max = 300;
endtask

task automatic test_invalidate_during_fetch();
  bit [51:0] s2_roots[2];
  bit [51:0] s1_roots[2];
  bit [51:0] table_ptr;
  int serial;
  start_block(16);
  harness.rc.check_enable = 0;
  for (int k = 0; k < 2; k++) begin
    s2_roots[k] = alloc_frame();
    s1_roots[k] = alloc_frame();
  end
  for (int n = 0; n < 40; n++)
    for (int k = 0; k < 2; k++) begin
      bit [63:0] va;
      va = 64'h4_0000_0000 + 64'(n) * 64'h20_0000;
      map4k(s2_roots[k], 3, va, random_pa());
      map4k(s2_roots[k], 3, va + 64'h1000, random_pa());
      void'(map_page(1'b0, 52'h0, 0, s1_roots[k], 3, va, random_pa(), 1, 1, 1, 0));
      void'(map_page(1'b0, 52'h0, 0, s1_roots[k], 3, va + 64'h1000, random_pa(), 1, 1, 1, 0));
    end
  table_ptr = alloc_frame();
  mem[table_ptr[51:4]] = make_pasid_entry(1, 3, s1_roots[0]);
  write_dte(3, stage2_dte(70, s2_roots[0], 3));
  begin
    dte_t d;
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_S1;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = 71;
    d.pt_ptr = table_ptr;
    write_dte(4, d);
  end

  serial = 0;
  for (int offset = -16; offset <= 24; offset += 2) begin
    fetch_race(3, 70, 0, s2_roots, table_ptr, 64'h4_0000_0000 + 64'(serial) * 64'h20_0000, offset,
               serial);
    fetch_race(4, 71, 1, s1_roots, table_ptr, 64'h4_0000_0000 + 64'(serial) * 64'h20_0000, offset,
               serial);
    serial++;
  end
  finish_test();
endtask

// invalidations around the stage-1 leaf and the last stage-2 read of nested walks

task automatic test_invalidate_during_nested_walk();
  bit [51:0] s2_root;
  bit [51:0] table_ptr;
  bit [51:0] root;
  bit [51:0] middle;
  int index;
  int old_count;
  start_block(16);
  harness.rc.check_enable = 0;
  s2_root = alloc_frame();
  table_ptr = alloc_frame();
  root = guest_table(s2_root, 1, 1, 1);
  middle = guest_table(s2_root, 1, 1, 1);
  guest_write(s2_root, root, 0, make_pte(1, 1, 1, 2, middle));
  mem[table_ptr[51:4]] = make_pasid_entry(1, 3, root);
  begin
    dte_t d;
    d = '{default: 0};
    d.valid = 1;
    d.mode = `SK_MODE_NESTED;
    d.r = 1;
    d.w = 1;
    d.ats = 1;
    d.domain = 80;
    d.s2_root = s2_root;
    d.s2_depth = 4;
    d.pt_ptr = table_ptr;
    write_dte(1, d);
    write_dte(2, d);
  end

  index = 0;
  old_count = 0;
  for (int stage = 1; stage <= 2; stage++)
    for (int offset = -50; offset <= 22; offset += 3) begin
      bit [51:0] bottom;
      bit [63:0] va;
      bit [63:0] gpa;
      bit [51:0] watched;
      bit [51:0] first_pa;
      longint issued;
      longint data_due;
      int ar;
      int serial;
      bit [127:0] commands[$];
      bottom = guest_table(s2_root, 1, 1, 1);
      index++;
      guest_write(s2_root, middle, index, make_pte(1, 1, 1, 1, bottom));
      va = 64'(index) * 64'h20_0000 + 64'h5000;
      gpa = 64'(index) << 39;
      for (int k = 0; k < 2; k++) begin
        guest_write(s2_root, bottom, 5 + k, make_pte(1, 1, 1, 0, gpa[51:0] + 52'(k * 4096)));
        map4k(s2_root, 4, gpa + 64'(k) * 64'h1000, random_pa());
      end
      watched = (stage == 1) ? entry_spa(1'b1, s2_root, 4, bottom, 5) : leaf_entry(s2_root, 4, gpa);

      mem_latency_min = 150;
      mem_latency_max = 150;
      serial = next_serial();
      issued = cycle;
      read_page(1, 0, 0, va);
      ar = -1;
      while (ar < 0) begin
        @(posedge clk);
        for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= issued; i--)
        if (!mem_log[i].write && mem_log[i].id < 8 && mem_log[i].addr[51:4] == watched[51:4])
          ar = i;
        if (cycle - issued > 20000) $fatal(1, "no read of %h for %h", watched, va);
      end
      data_due = mem_log[ar].cycle + 150;
      mem_latency_min = 3;
      mem_latency_max = 3;
      while (cycle < data_due + offset) @(posedge clk);

      // stage 1 moves the page to another guest page, stage 2 to another host page
      begin_change();
      if (stage == 1) begin
        bit [63:0] moved;
        moved = gpa + 64'h10_0000;
        map4k(s2_root, 4, moved, random_pa());
        guest_write(s2_root, bottom, 5, make_pte(1, 1, 1, 0, moved[51:0]));
        commands.push_back(cmd_inv_pages(80, 0, 0, 0, 0, va, 12));
      end else begin
        write64(watched, make_pte(1, 1, 1, 0, random_pa()));
        commands.push_back(cmd_inv_pages(80, 1, 0, 0, 0, gpa, 12));
      end
      end_change();
      cmd_then_wait(commands);
      if (offset > 0) read_page(2, 0, 0, va + 64'h100);
      wait_completions();
      wait_idle();
      if (records[serial].stale_gen >= 0) old_count++;

      read_page(1, 0, 0, va);
      read_page(2, 0, 0, va + 64'h1000);
      wait_idle();
      mem_latency_min = 50;
      mem_latency_max = 300;
    end
  $display("FIGURE invalidate_during_nested_walk old %0d of %0d", old_count, index);
  finish_test();
endtask

task automatic run_test(string name);
  case (name)
    "nested_random_tables": test_nested_random_tables();
    "completion_wait_release_order": test_completion_wait_release_order();
    "invalidate_during_walk": test_invalidate_during_walk();
    "axi_error_joined_walk": test_axi_error_joined_walk();
    "join_at_delivery": test_join_at_delivery();
    "joined_read_write_read_only": test_joined_read_write_read_only();
    "shared_domain_permissions": test_shared_domain_permissions();
    "walker_starvation": test_walker_starvation();
    "throughput_shared_iova": test_throughput_shared_iova();
    "stage2_invalidate_pasid_context": test_stage2_invalidate_pasid_context();
    "splinter_invalidate": test_splinter_invalidate();
    "waiting_miss_invalidate": test_waiting_miss_invalidate();
    "pasid_zero_without_pasid": test_pasid_zero_without_pasid();
    "ats_write_before_completion": test_ats_write_before_completion();
    "invalidate_random_race": test_invalidate_random_race();
    "invalidate_pages_scope": test_invalidate_pages_scope();
    "invalidate_device_entry": test_invalidate_device_entry();
    "dt_base_halves": test_dt_base_halves();
    "fence_release_race": test_fence_release_race();
    "invalidate_during_nested_walk": test_invalidate_during_nested_walk();
    "invalidate_during_fetch": test_invalidate_during_fetch();
    "nested_table_rules": test_nested_table_rules();
    "containment_joined_walk": test_containment_joined_walk();
    "miss_in_close_cycle": test_miss_in_close_cycle();
    "walker_free_at_wait": test_walker_free_at_wait();
    "miss_behind_fill": test_miss_behind_fill();
    "micro_tlb_rewrite_under_hit": test_micro_tlb_rewrite_under_hit();
    "level_skip_early_exit": test_level_skip_early_exit();
    "ats_completion_at_timeout": test_ats_completion_at_timeout();
    "ats_completion_zero_timeout": test_ats_completion_zero_timeout();
    "fence_epoch_full": test_fence_epoch_full();
    "walker_rid_limit": test_walker_rid_limit();
    "walker_two_rids_capped": test_walker_two_rids_capped();
    "walker_reserved_release": test_walker_reserved_release();
    "reset_during_command": test_reset_during_command();
    "walker_contention_random": test_walker_contention_random();
    "fill_backlog_invalidate": test_fill_backlog_invalidate();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
