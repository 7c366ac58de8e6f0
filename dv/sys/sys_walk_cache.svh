// walk-cache entries of one domain across invalidations of another

typedef struct {
  bit [15:0] rid;
  bit [15:0] domain;
  bit [51:0] s2_root;
  bit [51:0] s1_root;
  bit [63:0] va_base;
  bit [51:0] gpa_base;
  int next_page;
} cache_domain_t;

cache_domain_t cache_domains[2];

// Nested, four levels at each stage. The pages share every table above
// level 1 at both stages, so a warm walk of a fresh page reads little.
function automatic void cache_domain_build(int index, bit [15:0] rid);
  cache_domain_t c;
  dte_t d;
  bit [51:0] pasid_table;
  c.rid = rid;
  c.domain = 16'(60 + index);
  c.s2_root = alloc_frame();
  c.s1_root = alloc_table(1'b1, c.s2_root, 4);
  c.va_base = 64'h0000_3c48_1200_0000 + 64'(index) * 64'h80_0000_0000;
  c.gpa_base = 52'h2_4680_0000;
  c.next_page = 0;
  pasid_table = alloc_frame();
  mem[pasid_table[51:4]] = make_pasid_entry(1'b1, 4, c.s1_root);
  for (int page = 0; page < 40; page++) begin
    bit [51:0] gpa;
    gpa = c.gpa_base + 52'(page) * 52'h1000;
    if (!map_page(1'b1, c.s2_root, 4, c.s1_root, 4, c.va_base + 64'(page) * 64'h1000, gpa, 1,
                  1'b1, 1'b1, 0) ||
        !map_page(1'b0, 52'h0, 0, c.s2_root, 4, {12'h0, gpa}, random_pa(), 1, 1'b1, 1'b1, 0))
      $fatal(1, "page %0d of domain %0d already mapped", page, c.domain);
  end
  d = plain_dte(`SK_MODE_NESTED, 1'b1, 1'b1, 1'b1, c.domain);
  d.s2_root = c.s2_root;
  d.s2_depth = 4;
  d.pt_ptr = pasid_table;
  d.pt_size = 0;
  write_dte(rid, d);
  cache_domains[index] = c;
endfunction

function automatic bit [63:0] cache_page_va(int index, int page);
  return cache_domains[index].va_base + 64'(page) * 64'h1000;
endfunction

function automatic bit [51:0] cache_page_gpa(int index, int page);
  return cache_domains[index].gpa_base + 52'(page) * 52'h1000;
endfunction

// one miss on the domain's next fresh page, alone in the block
task automatic cache_miss(int index, output int page, output bit [47:0] lines[$]);
  int first;
  page = cache_domains[index].next_page;
  cache_domains[index].next_page++;
  first = mem_log.size();
  single(cache_domains[index].rid, 1'b0, 20'h0, cache_page_va(index, page) + 64'h40, 8, 1'b0,
         `SK_KIND_UNTRANSLATED);
  lines.delete();
  for (int i = first; i < mem_log.size(); i++)
    if (!mem_log[i].write && mem_log[i].id < 8) lines.push_back(mem_log[i].addr[51:4]);
endtask

function automatic bit cache_reads_line(bit [47:0] lines[$], bit [51:0] address);
  foreach (lines[i]) if (lines[i] == address[51:4]) return 1'b1;
  return 1'b0;
endfunction

function automatic bit cache_reads_frame(bit [47:0] lines[$], bit [51:0] frame);
  foreach (lines[i]) if (lines[i][47:8] == frame[51:12]) return 1'b1;
  return 1'b0;
endfunction

// reads of the stage-2 walk of a page's data address
function automatic int cache_data_reads(int index, int page, bit [47:0] lines[$]);
  int count;
  walk_entries.delete();
  void'(walk_stage(1'b1, 1'b0, cache_domains[index].s2_root, 4,
                   {12'h0, cache_page_gpa(index, page)}, 52'h0, 0));
  count = 0;
  foreach (lines[i]) foreach (walk_entries[j]) if (lines[i] == walk_entries[j][51:4]) count++;
  return count;
endfunction

task automatic cache_case(int target, bit stage2, int serial);
  int other;
  int page;
  int used_page;
  int other_before;
  int target_page_before;
  bit [47:0] lines[$];
  bit [47:0] target_before[$];
  bit [51:0] s1_root_entry;
  string what;
  other = 1 - target;
  what = $sformatf("stage-%0d invalidation of domain %0d", stage2 ? 2 : 1,
                   cache_domains[target].domain);

  // warm both domains, then the counts before
  cache_miss(target, used_page, lines);
  cache_miss(other, page, lines);
  cache_miss(other, page, lines);
  other_before = lines.size();
  cache_miss(target, target_page_before, target_before);

  if (stage2)
    cmd_one(cmd_inv_pages(cache_domains[target].domain, 1'b1, 1'b0, 20'h0, 1'b0,
                          {12'h0, cache_page_gpa(target, used_page)}, 12));
  else
    cmd_one(cmd_inv_pages(cache_domains[target].domain, 1'b0, 1'b0, 20'h0, 1'b0,
                          cache_page_va(target, used_page), 12));
  fence(32'h00c0_0000 + serial, FLAG_BASE + 52'(serial * 4));

  // the other domain reads no more than before
  cache_miss(other, page, lines);
  $display("FIGURE walk_cache_domain_invalidate %s: domain %0d %0d reads before, %0d after", what,
           cache_domains[other].domain, other_before, lines.size());
  if (lines.size() > other_before)
    fail($sformatf("%s: domain %0d made %0d table reads on a fresh page, %0d before", what,
                   cache_domains[other].domain, lines.size(), other_before));

  // the invalidated domain walks again from its roots
  cache_miss(target, page, lines);
  s1_root_entry = entry_spa(1'b1, cache_domains[target].s2_root, 4, cache_domains[target].s1_root,
                            va_index(cache_page_va(target, page), 4));
  $display("FIGURE walk_cache_domain_invalidate %s: domain %0d %0d reads before, %0d after", what,
           cache_domains[target].domain, target_before.size(), lines.size());
  if (!cache_reads_line(lines, s1_root_entry))
    fail($sformatf("%s: the next walk of the domain did not read its stage-1 root entry %h", what,
                   s1_root_entry));
  if (stage2 && !cache_reads_frame(lines, cache_domains[target].s2_root))
    fail($sformatf("%s: the next walk of the domain did not read its stage-2 root table %h", what,
                   cache_domains[target].s2_root));
  if (!stage2 &&
      cache_data_reads(target, page, lines) > cache_data_reads(target, target_page_before,
                                                               target_before))
    fail($sformatf("%s: stage-2 walk of the data page made %0d reads, %0d before", what,
                   cache_data_reads(target, page, lines),
                   cache_data_reads(target, target_page_before, target_before)));
endtask

task automatic test_walk_cache_domain_invalidate();
  sys_start(16);
  set_watchdog(200000);
  cache_domain_build(0, 16'd3);
  cache_domain_build(1, 16'd5);
  for (int stage2 = 0; stage2 < 2; stage2++)
    for (int target = 0; target < 2; target++) cache_case(target, stage2, 2 * stage2 + target);
  sys_finish();
endtask
