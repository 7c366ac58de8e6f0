// fault containment and fault isolation

function automatic bit [31:0] contain_last_of(bit [15:0] rid);
  return {1'b1, 15'h0, rid};
endfunction

// stage 2 of depth 4 with 4 KiB pages at 0x20_0000_0000
task automatic build_s2_domain(int id, int pages);
  build_group(id, `SK_MODE_S2, 0);
  groups[id].s2_depth = 4;
  for (int n = 0; n < pages; n++) begin
    bit [63:0] va;
    va = 64'h20_0000_0000 + 64'(n) * 64'h1000;
    void'(map_page(0, 0, 0, groups[id].s2_root, 4, va, random_pa(), 1, 1, 1, 0));
    targets[id].push_back({1'b0, 20'h0, va});
  end
endtask

// events of one requester in the ring from an index on, all with one reason
task automatic expect_reasons(bit [15:0] rid, int from, bit [7:0] reason, string what);
  int seen;
  seen = 0;
  for (int i = from; i < ring_events.size(); i++)
    if (ring_events[i].rid == rid && ring_events[i].kind == `SK_EVT_IO_PAGE_FAULT) begin
      seen++;
      if (ring_events[i].reason != reason)
        fail($sformatf("%s: %s, expected reason %02h", what, event_text(ring_events[i]), reason));
    end
  if (seen == 0) fail($sformatf("%s: no page-fault event of rid %h", what, rid));
endtask

task automatic test_fault_containment();
  bit [31:0] value;
  bit [63:0] fault_base;
  target_t hit_page;
  int mark;
  int reads;
  int bursts;
  sys_start(128, 8, 12);
  set_watchdog(400000);
  build_s2_domain(0, 8);
  build_s2_domain(1, 4);
  write_device(10, group_dte(0, 1, 1, 1));
  write_device(11, group_dte(0, 1, 1, 1));
  write_device(13, group_dte(1, 1, 1, 1));
  for (int r = 20; r < 100; r++) write_device(r, plain_dte(`SK_MODE_PASS, 1, 1, 0, 16'(200 + r)));
  // root entry 5 is not present
  fault_base = 64'h5 << 39;
  hit_page   = targets[0][0];

  // serial faults never hold eight waiting walks, so the requester stays free
  reg_write(`SK_REG_CONTAIN_THRESH, 4);
  for (int n = 0; n < 12; n++)
    single(10, 0, 0, fault_base + 64'(n) * 64'h1000 + 64'h1_0000_0000 * n, 8, n % 2,
           `SK_KIND_UNTRANSLATED);
  expect_reg(`SK_REG_CONTAIN_LAST, 32'hffff_ffff, 32'h0, "CONTAIN_LAST after serial faults");
  settle_events();
  expect_reasons(10, 0, `SK_PF_NOT_PRESENT | `SK_PF_STAGE2, "serial faults");

  // bursts with more than eight waiting contain it; the other requester still translates
  single(10, 0, 0, hit_page.va, 8, 0, `SK_KIND_UNTRANSLATED);
  strict_pages[page_key(10, hit_page.va)] = 1'b1;
  containable[10] = 1'b1;
  bursts = 0;
  do begin
    for (int n = 0; n < 48; n++) begin
      harness.rc.send(10, 0, 0, fault_base + 64'(bursts * 64 + n) * 64'h20_0000, 8, n % 2,
                      `SK_KIND_UNTRANSLATED);
      if (n % 6 == 0) begin
        target_t t;
        t = targets[0][1+$urandom%(targets[0].size()-1)];
        harness.rc.send(10, 0, 0, t.va, 8, 0, `SK_KIND_UNTRANSLATED);
        harness.rc.send(11, 0, 0, t.va, 8, $urandom % 2, `SK_KIND_UNTRANSLATED);
      end
    end
    harness.rc.wait_responses();
    reg_value(`SK_REG_CONTAIN_LAST, value);
    bursts++;
  end while (value != contain_last_of(
      10
  ) && bursts < 8);
  if (value != contain_last_of(10))
    fail($sformatf("CONTAIN_LAST %h after %0d bursts of faults", value, bursts));
  $display("contained after %0d bursts", bursts);

  // contained: misses fault without a walk, hits and translated requests are served
  settle_events();
  mark  = ring_events.size();
  reads = table_reads;
  for (int n = 0; n < 10; n++)
    single(10, 0, 0, fault_base + 64'h7_0000_0000 + 64'(n) * 64'h1000, 8, 0, `SK_KIND_UNTRANSLATED);
  if (table_reads != reads)
    fail($sformatf("%0d table reads for a contained requester", table_reads - reads));
  single(10, 0, 0, hit_page.va + 64'h40, 8, 0, `SK_KIND_UNTRANSLATED);
  single(10, 0, 0, {12'h0, random_pa()} & ~64'hfff, 64, 1, `SK_KIND_TRANSLATED);
  for (int k = 0; k < targets[0].size(); k++)
    single(11, 0, 0, targets[0][k].va, 8, 0, `SK_KIND_UNTRANSLATED);
  settle_events();
  expect_reasons(10, mark, `SK_PF_CONTAINED, "contained requester");

  // containment survives device-cache replacement
  for (int r = 20; r < 100; r++)
    harness.rc.send(r, 0, 0, 64'h1000 * r, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  mark  = ring_events.size();
  reads = table_reads;
  single(10, 0, 0, fault_base + 64'h8_0000_0000, 8, 0, `SK_KIND_UNTRANSLATED);
  if (table_reads != reads) fail("contained requester walked after device-cache replacement");
  settle_events();
  expect_reasons(10, mark, `SK_PF_CONTAINED, "contained after replacement");

  // invalidate device entry ends it
  cmd_one(cmd_inv_device(10));
  fence(32'h11);
  containable.delete();
  strict_pages.delete();
  mark = ring_events.size();
  single(10, 0, 0, fault_base + 64'h9_0000_0000, 8, 0, `SK_KIND_UNTRANSLATED);
  for (int k = 0; k < targets[0].size(); k++)
    single(10, 0, 0, targets[0][k].va, 8, 1, `SK_KIND_UNTRANSLATED);
  settle_events();
  expect_reasons(10, mark, `SK_PF_NOT_PRESENT | `SK_PF_STAGE2, "after invalidate device entry");
  expect_reg(`SK_REG_CONTAIN_LAST, 32'hffff_ffff, contain_last_of(10), "CONTAIN_LAST kept");

  // threshold 0 never contains
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  for (int burst = 0; burst < 4; burst++) begin
    for (int n = 0; n < 48; n++)
    harness.rc.send(13, 0, 0, fault_base + 64'(burst * 64 + n) * 64'h20_0000 + 64'h1000, 8, 0,
                    `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
  end
  expect_reg(`SK_REG_CONTAIN_LAST, 32'hffff_ffff, contain_last_of(10), "CONTAIN_LAST, threshold 0");
  sys_finish();
endtask

// 64 requesters of hits and one whose every request faults

bit [63:0] hit_pages[$];
bit [63:0] fault_pages[$];
bit [19:0] fault_pasid;
bit fault_pasid_valid;

task automatic build_hit_domains(int count, int first_rid);
  build_group(0, `SK_MODE_S2, 0);
  groups[0].s2_depth = 4;
  hit_pages.delete();
  for (int n = 0; n < 4; n++) begin
    bit [63:0] va;
    va = 64'h20_0000_0000 + 64'(n) * 64'h1000;
    void'(map_page(0, 0, 0, groups[0].s2_root, 4, va, random_pa(), 1, 1, 1, 0));
    hit_pages.push_back(va);
  end
  // one domain per requester over shared tables
  for (int r = 0; r < count; r++) begin
    dte_t d;
    d = group_dte(0, 1, 1, 0);
    d.domain = 16'(100 + r);
    write_device(first_rid + r, d);
  end
endtask

// one read: an empty stage-2 root
task automatic build_one_read(bit [15:0] rid);
  dte_t d;
  d = plain_dte(`SK_MODE_S2, 1, 1, 0, 16'h0ff1);
  d.s2_root = alloc_frame();
  d.s2_depth = 4;
  write_device(rid, d);
  fault_pasid_valid = 1'b0;
  fault_pasid = 0;
  for (int n = 0; n < 1024; n++) fault_pages.push_back(64'(n) << 30);
endtask

// two reads: a stage-1 directory entry whose table has no stage-2 mapping
task automatic build_two_read(bit [15:0] rid);
  dte_t d;
  bit [51:0] s2_table;
  bit [51:0] s1_root_frame;
  bit [51:0] pasid_table;
  s2_table = alloc_frame();
  s1_root_frame = alloc_frame();
  pasid_table = alloc_frame();
  // stage 2 of depth 1 maps only the stage-1 root, guest page 511
  write64(s2_table + 52'(511 * 8), make_pte(1, 1, 1, 0, s1_root_frame));
  for (int k = 0; k < 511; k++)
    write64(s1_root_frame + 52'(k * 8), make_pte(1, 1, 1, 1, 52'(k + 1) << 12));
  mem[pasid_table[51:4]] = make_pasid_entry(1'b1, 2, 52'h1ff000);
  d = plain_dte(`SK_MODE_NESTED, 1, 1, 0, 16'h0ff2);
  d.s2_root = s2_table;
  d.s2_depth = 1;
  d.pt_ptr = pasid_table;
  d.pt_size = 0;
  write_device(rid, d);
  fault_pasid_valid = 1'b0;
  fault_pasid = 0;
  for (int k = 0; k < 510; k++) fault_pages.push_back((64'(k) << 21) | 64'h5000);
endtask

// 48 reads: depth 6 at both stages, guest tables scattered, the last stage-2 leaf missing
task automatic build_hostile(bit [15:0] rid, int pages);
  group_t g;
  bit [51:0] s1_root;
  g.mode = `SK_MODE_NESTED;
  g.domain = 16'h0ff3;
  g.s2_root = alloc_frame();
  g.s2_depth = 6;
  g.pt_ptr = alloc_frame();
  g.pt_size = 0;
  g.pasids = 1;
  groups[90] = g;
  next_gpa = 52'h0100_0000_0000;
  s1_root = alloc_table(1, g.s2_root, 6);
  mem[g.pt_ptr[51:4]] = make_pasid_entry(1'b1, 6, s1_root);
  for (int n = 0; n < pages; n++) begin
    bit [63:0] va;
    bit [51:0] gpa;
    va = {7'(n), 57'(0)} | (64'($urandom) << 12);
    va[56:48] = $urandom;
    gpa = {4'($urandom), 36'($urandom), 12'h000} & ~52'h1fff;
    next_gpa = {4'($urandom % 16), 36'($urandom), 12'h000};
    if (map_page(1, g.s2_root, 6, s1_root, 6, va, gpa | 52'h1000, 1, 1, 1, 0)) begin
      // the neighbour page builds the stage-2 path down to level 1
      void'(map_page(0, 0, 0, g.s2_root, 6, {12'h0, gpa}, random_pa(), 1, 1, 1, 0));
      fault_pages.push_back(va & ~64'hfff);
    end
  end
  write_device(rid, group_dte(90, 1, 1, 0));
  fault_pasid_valid = 1'b0;
  fault_pasid = 0;
endtask

// requests in round-robin order; returns the hit responses counted in the window
task automatic isolation_run(int requesters, bit with_fault, int window, int lead,
                             output longint hits, output longint hits_second_half,
                             output longint contained_at);
  int fault_index;
  longint start;
  longint at_start;
  longint half;
  int total;
  bit [31:0] value;
  fault_index = 0;
  total = (window + lead + 2000) * 105 / 100;
  for (int n = 0; n < total; n++) begin
    int slot;
    slot = n % (requesters + with_fault);
    if (slot == requesters) begin
      harness.rc.send(requesters, fault_pasid_valid, fault_pasid,
                      fault_pages[fault_index%fault_pages.size()] | 64'h100, 64, fault_index % 2,
                      `SK_KIND_UNTRANSLATED);
      fault_index++;
    end else
      harness.rc.send(slot, 0, 0, hit_pages[$urandom%hit_pages.size()] + 64'($urandom % 64) * 64,
                      64, $urandom % 2, `SK_KIND_UNTRANSLATED);
  end

  wait_cycles(lead);
  start = cycle;
  at_start = 0;
  for (int r = 0; r < requesters; r++)
    at_start += responses_by_rid.exists(r) ? responses_by_rid[r] : 0;
  contained_at = -1;
  half = 0;
  while (cycle < start + window) begin
    wait_cycles(250);
    if (cycle - start >= window / 2 && half == 0) begin
      for (int r = 0; r < requesters; r++)
      half += responses_by_rid.exists(r) ? responses_by_rid[r] : 0;
      if (half == 0) half = 1;
    end
    if (with_fault && contained_at < 0) begin
      reg_value(`SK_REG_CONTAIN_LAST, value);
      if (value[31]) contained_at = cycle - start;
    end
  end
  hits = 0;
  for (int r = 0; r < requesters; r++) hits += responses_by_rid.exists(r) ? responses_by_rid[r] : 0;
  hits_second_half = hits - half;
  hits = hits - at_start;
  harness.rc.keep_presented();
  harness.rc.wait_idle(400000);
endtask

task automatic test_fault_isolation(int variant);
  string name;
  int window;
  int lead;
  longint base_hits;
  longint base_half;
  longint fault_hits;
  longint fault_half;
  longint contained_at;
  longint unused;
  real loss;
  real loss_half;
  bit [31:0] value;
  int mark;
  bit [31:0] dropped;
  name   = variant == 0 ? "one_read" : (variant == 1 ? "two_read" : "hostile");
  window = 30000;
  lead   = 500;
  set_watchdog(600000);
  sys_start(128, 8, 4);
  mem_latency_min   = 50;
  mem_latency_max   = 300;
  release_delay_max = 300;
  build_hit_domains(64, 0);
  case (variant)
    0: build_one_read(64);
    1: build_two_read(64);
    default: build_hostile(64, 160);
  endcase
  containable[64] = 1'b1;

  // the event ring is full before the faults start
  set_ctrl(1 << `SK_CTRL_TE | 1 << `SK_CTRL_CMD_EN);
  reg_write(`SK_REG_EVT_TAIL, 32'h0);
  reg_write(`SK_REG_EVT_HEAD, 32'h10);
  set_ctrl(1 << `SK_CTRL_TE | 1 << `SK_CTRL_CMD_EN | 1 << `SK_CTRL_EVT_EN);

  // warm caches
  for (int r = 0; r < 64; r++)
    foreach (hit_pages[k]) harness.rc.send(r, 0, 0, hit_pages[k], 64, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();

  isolation_run(64, 1'b0, window, lead, base_hits, base_half, unused);
  isolation_run(64, 1'b1, window, lead, fault_hits, fault_half, contained_at);
  loss = 100.0 * (1.0 - real'(fault_hits) / real'(base_hits));
  loss_half = 100.0 * (1.0 - real'(fault_half) / real'(base_half));
  $display("FIGURE fault_isolation_%s %0.1f limit 10 window %0d cycles", name, loss, window);
  if (loss > 10.0)
    fail($sformatf("fault_isolation_%s: %0.1f%% of the other requesters' hits lost, above 10%%",
                   name, loss));
  $display("fault_isolation_%s: hits per cycle %0.3f alone, %0.3f with the faulting requester",
           name, real'(base_hits) / window, real'(fault_hits) / window);
  $display(
      "fault_isolation_%s: contained %0d cycles into the window, loss %0.1f%% over its second half",
      name, contained_at, loss_half);

  // Containment needs eight waiting walks, which slow walks always build up. With
  // short walks it may not happen, and then the walk's own reason is expected.
  reg_value(`SK_REG_CONTAIN_LAST, value);
  if (value[31] && value != contain_last_of(64))
    fail($sformatf("CONTAIN_LAST %h after the fault storm", value));
  if (!value[31] && variant == 2) fail("hostile requester never contained");
  $display("fault_isolation_%s: CONTAIN_LAST %h", name, value);
  reg_write(`SK_REG_EVT_HEAD, 32'h0);
  evt_head = 0;
  settle_events();
  mark = ring_events.size();
  for (int n = 0; n < 6; n++)
    single(64, fault_pasid_valid, fault_pasid, fault_pages[n] | 64'h200, 8, 0,
           `SK_KIND_UNTRANSLATED);
  settle_events();
  if (value[31]) expect_reasons(64, mark, `SK_PF_CONTAINED, "contained requester");
  reg_value(`SK_REG_DROP_COUNT, dropped);
  sys_check_events(dropped);
endtask
