// cycle races of the lookup pipeline and the walkers

// cycle of the first walker read of a line since a cycle, -1 if none
function automatic longint first_table_read(longint since, bit [51:0] address);
  longint found;
  found = -1;
  for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= since; i--) begin
    if (mem_log[i].write || mem_log[i].id > 7) continue;
    if (mem_log[i].addr[51:6] != address[51:6]) continue;
    if (address[5:4] < mem_log[i].addr[5:4] ||
        address[5:4] > mem_log[i].addr[5:4] + mem_log[i].len - 1)
      continue;
    found = mem_log[i].cycle;
  end
  return found;
endfunction

// A cycle in which s_req_ready is low cannot be an offset, so one gap in the
// range is allowed.
function automatic void require_offsets(int covered[int], int low, int high, string what);
  string text;
  int missing;
  text = "";
  missing = 0;
  foreach (covered[offset]) text = {text, $sformatf(" %0d", offset)};
  $display("%s: offsets%s", what, text);
  for (int offset = low; offset <= high; offset++) if (!covered.exists(offset)) missing++;
  if (missing > 1) fail($sformatf("%s: %0d offsets from %0d to %0d missing", what, missing, low, high));
endfunction

// one walk and one translation for a page, whatever the second miss got
function automatic void check_single_walk(int first, int other, bit [51:0] leaf, string what);
  int reads;
  reads = table_reads_since(records[first].accept, leaf);
  if (reads != 1)
    fail($sformatf("%s: the leaf of request %0d was read %0d times", what, first, reads));
  if (records[other].status || records[first].status ||
      records[other].addr[51:12] != records[first].addr[51:12])
    fail($sformatf("%s: requests %0d and %0d got %h and %h", what, first, other,
                   records[first].addr, records[other].addr));
endfunction

// a second miss of a page at each cycle around its walker's closing cycle

task automatic test_miss_in_close_cycle();
  bit [51:0] root;
  bit [63:0] pages[$];
  int latency;
  int serial;
  int covered[int];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 40; n++) begin
    pages.push_back(64'h2_0000_0000 + 64'(n) * 64'h20_0000 + 64'($urandom % 512) * 64'h1000);
    map4k(root, 3, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(7, root, 3));
  write_dte(2, stage2_dte(7, root, 3));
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

  for (int delay = latency - 18; delay <= latency + 4; delay++) begin
    int first;
    int other;
    bit [63:0] va;
    va = pages[2+delay-(latency-18)];
    first = next_serial();
    read_page(1, 0, 0, va);
    wait_accepted(first);
    while (cycle < records[first].accept + delay - 2) @(posedge clk);
    other = next_serial();
    send(2 - delay % 2, 0, 0, va + 64'h80, 8, delay % 3 == 0, `SK_KIND_UNTRANSLATED);
    wait_answered(other);
    wait_answered(first);
    covered[int'(records[other].accept - records[first].response)]++;
    check_single_walk(first, other, leaf_entry(root, 3, va), "miss at the close");
    wait_idle();
  end
  require_offsets(covered, -14, 0, "miss_in_close_cycle");
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// Each walk reads one level-1 entry. Entries at odd indices are not present,
// so a walk of an odd page ends in a fault.
function automatic bit [51:0] flat_table(int domains, bit [15:0] first_domain);
  bit [51:0] root;
  root = alloc_frame();
  for (int n = 0; n < 512; n++)
    write64(root + 52'(n * 8), make_pte(n % 2 == 0, 1, 1, 0, random_pa()));
  for (int r = 0; r < domains; r++) write_dte(r, stage2_dte(first_domain + 16'(r), root, 1));
  return root;
endfunction

// a walker that frees in the cycle an older miss is answered WAIT

task automatic walker_free_case(int step, int delay, bit stale, output longint free_cycle,
                                output int older, output int newer);
  int holder;
  bit [63:0] va;

  // seven long walks, then a short one that frees first
  va = 64'(2 * step + 2) * 64'h1000;
  mem_latency_min = 400;
  mem_latency_max = 400;
  for (int r = 0; r < 7; r++) read_page(r, 0, 0, va);
  wait_cycles(30);
  mem_latency_min = 40;
  mem_latency_max = 40;
  if (stale) begin
    bit [127:0] commands[$];
    commands.push_back(cmd_inv_pages(16'(50 + 7), 1, 0, 0, 1, 64'h0, 12));
    cmd_post(commands);
  end
  holder = next_serial();
  read_page(7, 0, 0, stale ? va : va + 64'h1000);
  wait_accepted(holder);

  while (cycle < records[holder].accept + delay) @(posedge clk);
  older = next_serial();
  read_page(8, 0, 0, va);
  read_page(9, 0, 0, va + 64'h2040);
  newer = older + 1;
  wait_responses(20000);
  free_cycle = records[holder].response;
endtask

task automatic test_walker_free_at_wait();
  bit [51:0] root;
  int step;
  int latency;
  int covered[2][int];
  start_block(16);
  root = flat_table(10, 50);
  for (int r = 0; r < 10; r++) read_page(r, 0, 0, 64'h0);
  wait_idle();
  step = 0;

  for (int stale = 0; stale < 2; stale++) begin
    longint freed;
    int older;
    int newer;
    walker_free_case(step++, 200, stale, freed, older, newer);
    latency = int'(freed - records[older-1].accept);
    wait_idle();
    for (int delay = latency - 16; delay <= latency + 2; delay++) begin
      longint older_read;
      longint newer_read;
      walker_free_case(step++, delay, stale, freed, older, newer);
      older_read = first_table_read(records[older].accept,
                                    root + 52'(va_index(records[older].va, 1) * 8));
      newer_read = first_table_read(records[newer].accept,
                                    root + 52'(va_index(records[newer].va, 1) * 8));
      covered[stale][int'(records[older].accept - freed)]++;
      if (older_read < 0 || newer_read < 0)
        fail($sformatf("walker_free_at_wait: no table read for request %0d or %0d", older, newer));
      else if (newer_read <= older_read)
        fail($sformatf(
             "walker_free_at_wait %s offset %0d: newer miss read at %0d, older at %0d",
             stale ? "stale" : "fault",
             int'(records[older].accept - freed),
             newer_read,
             older_read
             ));
      wait_idle();
    end
    require_offsets(covered[stale], -10, 0, stale ? "stale walker" : "faulted walker");
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// a miss just ahead of its page's fill, with the fill held back by other fills and replays

task automatic fill_burst(int region, int probe_delay, output int walked, output int probe);
  bit [63:0] base;
  base = 64'h5_0000_0000 + 64'(region) * 64'h20_0000;
  read_page(1, 0, 0, base);
  wait_responses();

  // eight walks, the last of them on the probed page, and six misses that wait
  walked = next_serial() + 7;
  for (int k = 1; k <= 14; k++) read_page(1 + k % 2, 0, 0, base + 64'(k) * 64'h8000);
  wait_accepted(walked);
  probe = -1;
  if (probe_delay >= 0) begin
    while (cycle < records[walked].accept + probe_delay) @(posedge clk);
    probe = next_serial();
    send(2, 0, 0, base + 64'(8) * 64'h8000 + 64'h100, 8, 0, `SK_KIND_UNTRANSLATED);
  end
  wait_responses();
endtask

task automatic test_miss_behind_fill();
  bit [51:0] root;
  int latency;
  int walked;
  int probe;
  int covered[int];
  start_block(16);
  root = alloc_frame();
  for (int region = 0; region < 40; region++)
    for (int k = 0; k <= 14; k++)
      map4k(root, 4, 64'h5_0000_0000 + 64'(region) * 64'h20_0000 + 64'(k) * 64'h8000,
            random_pa());
  write_dte(1, stage2_dte(12, root, 4));
  write_dte(2, stage2_dte(12, root, 4));
  mem_latency_min = 60;
  mem_latency_max = 60;
  fill_burst(0, -1, walked, probe);
  latency = int'(records[walked].response - records[walked].accept);
  wait_idle();

  for (int delay = latency - 6; delay <= latency + 24; delay++) begin
    bit [63:0] va;
    fill_burst(1 + delay - (latency - 6), delay, walked, probe);
    va = records[walked].va;
    covered[int'(records[probe].accept - records[walked].response)]++;
    check_single_walk(walked, probe, leaf_entry(root, 4, va), "miss behind the fill");
    wait_idle();
  end
  require_offsets(covered, -4, 20, "miss_behind_fill");
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// a micro-TLB hit on the next victim as a fill or an IOTLB-hit copy rewrites it

int utlb_page;

// 32 fills in a row, so the first of them is the next victim
task automatic utlb_rotate(output bit [63:0] victim);
  victim = 64'(utlb_page) * 64'h1000;
  for (int n = 0; n < 32; n++) begin
    read_page(1, 0, 0, 64'(utlb_page) * 64'h1000);
    utlb_page++;
    wait_responses();
  end
endtask

task automatic test_micro_tlb_rewrite_under_hit();
  bit [51:0] root;
  bit [63:0] victim;
  bit [63:0] copied;
  int latency;
  int serial;
  int covered_fill[int];
  int covered_copy[int];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 1600; n++) map4k(root, 2, 64'(n) * 64'h1000, random_pa());
  write_dte(1, stage2_dte(11, root, 2));
  mem_latency_min = 20;
  mem_latency_max = 20;
  utlb_page = 0;
  utlb_rotate(victim);
  serial = next_serial();
  read_page(1, 0, 0, 64'(utlb_page++) * 64'h1000);
  wait_answered(serial);
  latency = int'(records[serial].response - records[serial].accept);
  wait_idle();

  // a walk's fill of a new page
  for (int delay = latency - 12; delay <= latency + 6; delay++) begin
    int fill;
    int hit;
    utlb_rotate(victim);
    fill = next_serial();
    read_page(1, 0, 0, 64'(utlb_page++) * 64'h1000);
    wait_accepted(fill);
    while (cycle < records[fill].accept + delay) @(posedge clk);
    hit = next_serial();
    send(1, 0, 0, victim + 64'h20, 8, delay % 2, `SK_KIND_UNTRANSLATED);
    wait_answered(hit);
    wait_responses();
    covered_fill[int'(records[hit].accept - records[fill].response)]++;
  end

  // a copy from an IOTLB hit on a page that has left the micro-TLB
  for (int gap = -3; gap <= 8; gap++) begin
    int copy;
    int hit;
    copied = 64'(utlb_page - 40) * 64'h1000;
    utlb_rotate(victim);
    copy = next_serial() + (gap < 0 ? 1 : 0);
    hit = next_serial() + (gap < 0 ? 0 : 1);
    if (gap < 0) send(1, 0, 0, victim + 64'h20, 8, 0, `SK_KIND_UNTRANSLATED);
    else read_page(1, 0, 0, copied + 64'h10);
    wait_cycles(gap < 0 ? -gap : gap);
    if (gap < 0) read_page(1, 0, 0, copied + 64'h10);
    else send(1, 0, 0, victim + 64'h20, 8, 1, `SK_KIND_UNTRANSLATED);
    wait_responses();
    covered_copy[int'(records[hit].accept - records[copy].accept)]++;
  end
  require_offsets(covered_fill, -8, 4, "micro-TLB rewrite by a fill");
  require_offsets(covered_copy, 1, 6, "micro-TLB rewrite by a copy");
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask
