// reference model against hand-worked tables

function automatic void expect_walk(string what, walk_t t, bit fault, bit [7:0] reason,
                                    bit [51:0] pa, int size, bit r, bit w, int reads);
  if (t.fault != fault || (fault && t.reason != reason) ||
      (!fault && (t.pa != pa || t.size != size || t.r != r || t.w != w)) ||
      table_lines.size() != reads)
    fail($sformatf(
         "model %s: fault %0d reason %02h pa %h size %0d r %0d w %0d reads %0d",
         what,
         t.fault,
         t.reason,
         t.pa,
         t.size,
         t.r,
         t.w,
         table_lines.size()
         ));
endfunction

task automatic test_ref_selftest();
  walk_t t;
  pred_t p;
  dte_t  d;
  reset_image();

  // stage 2, depth 4, va 12_3456_7abc: indexes 0, 72, 418, 359
  write64(52'h10000, make_pte(1, 1, 1, 3, 52'h11000));
  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000));
  write64(52'h12d10, make_pte(1, 1, 1, 1, 52'h13000));
  write64(52'h13b38, make_pte(1, 1, 1, 0, 52'habcde000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("4k", t, 0, 0, 52'habcdeabc, 12, 1, 0, 4);

  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h1_0012_3456_7abc, 0, 0);
  expect_walk("high bits", t, 1, 8'h15, 0, 0, 0, 0, 0);

  write64(52'h12d10, make_pte(1, 1, 1, 0, 52'h4020_0000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("2m", t, 0, 0, 52'h4036_7abc, 21, 1, 0, 3);

  write64(52'h12d10, make_pte(1, 1, 1, 0, 52'h4020_1000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("2m misaligned", t, 1, 8'h12, 0, 0, 0, 0, 3);

  write64(52'h12d10, make_pte(1, 1, 1, 1, 52'h13000));
  write64(52'h11240, make_pte(1, 1, 0, 3, 52'h12000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("next level equal", t, 1, 8'h13, 0, 0, 0, 0, 2);

  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000) | 64'h20);
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("reserved", t, 1, 8'h12, 0, 0, 0, 0, 2);
  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000));

  // skip from level 4 to level 2: va 3456_7abc has a zero level-3 index
  write64(52'h10000, make_pte(1, 1, 1, 2, 52'h12000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h3456_7abc, 0, 0);
  expect_walk("skip", t, 0, 0, 52'habcdeabc, 12, 1, 1, 3);
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("skipped bits", t, 1, 8'h14, 0, 0, 0, 0, 1);
  table_lines.delete();
  t = walk_stage(0, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("skipped bits stage 1", t, 1, 8'h04, 0, 0, 0, 0, 1);

  // leaf at level 5
  write64(52'h20000, make_pte(1, 1, 1, 0, 52'h0));
  table_lines.delete();
  t = walk_stage(0, 0, 52'h20000, 5, 64'h0, 0, 0);
  expect_walk("leaf level 5", t, 1, 8'h06, 0, 0, 0, 0, 1);
  table_lines.delete();
  t = walk_stage(0, 0, 52'h20000, 5, 64'h1_0000_0000_0000, 0, 0);
  expect_walk("not present", t, 1, 8'h01, 0, 0, 0, 0, 1);

  // nested: stage 2 depth 3 at 30000, stage 1 depth 2 at guest 1000
  write64(52'h30000, make_pte(1, 1, 1, 2, 52'h31000));
  write64(52'h31000, make_pte(1, 1, 1, 1, 52'h32000));
  write64(52'h32008, make_pte(1, 1, 1, 0, 52'h20000));
  write64(52'h32010, make_pte(1, 1, 0, 0, 52'h21000));
  write64(52'h30008, make_pte(1, 1, 1, 0, 52'h8000_0000));
  write64(52'h20008, make_pte(1, 1, 1, 1, 52'h2000));
  write64(52'h21018, make_pte(1, 1, 1, 0, 52'h4000_5000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("nested", t, 0, 0, 52'h8000_5abc, 12, 1, 1, 9);

  write64(52'h21018, make_pte(1, 1, 1, 0, 52'h4020_0000));
  write64(52'h20008, make_pte(1, 1, 1, 0, 52'h4000_0000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("nested 2m in 1g", t, 0, 0, 52'h8000_3abc, 21, 1, 1, 5);

  write64(52'h20008, make_pte(1, 1, 1, 1, 52'h2000));
  write64(52'h32010, make_pte(1, 0, 1, 0, 52'h21000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("table not readable", t, 1, 8'h17, 0, 0, 0, 0, 7);

  write64(52'h32010, make_pte(0, 1, 1, 0, 52'h21000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("stage 2 not present", t, 1, 8'h11, 0, 0, 0, 0, 7);

  // request level: device entry, checks and access
  dt_base = 52'h100000;
  dt_size = 16;
  translate_enable = 1;
  write64(52'h32010, make_pte(1, 1, 0, 0, 52'h21000));
  write64(52'h21018, make_pte(1, 1, 0, 0, 52'h4000_5000));
  mem[52'h40000>>4] = make_pasid_entry(1, 2, 52'h1000);
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_NESTED;
  d.r = 1;
  d.w = 1;
  d.s2_root = 52'h30000;
  d.s2_depth = 3;
  d.pt_ptr = 52'h40000;
  d.pt_size = 2;
  write_dte(3, d);
  p = predict(3, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (p.abort || p.addr != 52'h8000_5abc || !p.read_ok || p.write_ok || p.table_reads != 9 ||
      p.context_reads != 2)
    fail($sformatf(
         "model nested read: abort %0d addr %h r %0d w %0d reads %0d/%0d",
         p.abort,
         p.addr,
         p.read_ok,
         p.write_ok,
         p.table_reads,
         p.context_reads
         ));
  p = predict(3, 0, 0, 64'h20_3abc, 16, 1, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_PF_ACCESS) fail("model nested write to a read-only page");
  d.ats = 1;
  write_dte(5, d);
  p = predict(5, 0, 0, 64'h20_3abc, 16, 1, `SK_KIND_ATS);
  if (p.abort || p.reason != 0 || !p.read_ok || p.write_ok || p.addr != 52'h8000_5000)
    fail($sformatf(
         "model ats answer: abort %0d reason %02h r %0d w %0d addr %h",
         p.abort,
         p.reason,
         p.read_ok,
         p.write_ok,
         p.addr
         ));
  p = predict(3, 1, 5, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.event_type != `SK_EVT_INVALID_DEVICE_REQUEST || p.reason != `SK_IDR_PASID_RANGE)
    fail("model pasid range");
  p = predict(3, 0, 0, 64'h20_3ff8, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_IDR_LENGTH) fail("model length");
  p = predict(3, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_TRANSLATED);
  if (!p.abort || p.reason != `SK_IDR_TRANSLATED_NO_ATS) fail("model translated without ats");
  p = predict(17, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_IDE_RID_RANGE || p.context_reads != 0) fail("model rid range");
  p = predict(4, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.event_type != `SK_EVT_INVALID_DEVICE_ENTRY || p.reason != `SK_IDE_NOT_VALID)
    fail("model invalid device entry");
  reset_image();
endtask

// pass-through and blocked devices

task automatic test_smoke_pass_through();
  dte_t d;
  start_block(64);
  for (int r = 0; r < 8; r++) begin
    d = '{default: 0};
    d.valid = 1;
    d.mode = (r == 7) ? `SK_MODE_BLOCKED : `SK_MODE_PASS;
    d.r = (r != 3);
    d.w = (r != 2);
    d.domain = r + 1;
    write_device(r, d);
  end
  for (int n = 0; n < 200; n++) begin
    bit [63:0] va;
    int r;
    r = $urandom % 9;
    va = {$urandom, $urandom};
    va[63:52] = chance(90) ? 12'h0 : 12'($urandom);
    harness.rc.send(r == 8 ? 70 : r, 0, 0, va, 1 + $urandom % (4096 - va[11:0]), $urandom % 2,
                    $urandom % 2 ? `SK_KIND_UNTRANSLATED : `SK_KIND_ATS);
    if (chance(20)) harness.rc.wait_responses();
  end
  finish_traffic();
endtask

// one stage-2 device with a hand-checked walk, then random pages

task automatic test_smoke_s2_walk();
  dte_t d;
  start_block(16);
  harness.rc.serial_checks = 1;
  build_group(0, `SK_MODE_S2, 8);
  write_device(1, group_dte(0, 1, 1, 0));
  for (int i = 0; i < targets[0].size(); i++) begin
    harness.rc.send(1, 0, 0, targets[0][i].va & ~64'hf, 16, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    harness.rc.send(1, 0, 0, targets[0][i].va & ~64'hf, 16, 1, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
  end
  harness.rc.send(1, 0, 0, 64'h7f_0000_0000, 4, 0, `SK_KIND_UNTRANSLATED);
  finish_traffic();
endtask

// random traffic over random tables

int rid_group[int];
bit [15:0] rid_list[$];
bit [15:0] special_rids[$];
int rid_depth[int];

function automatic int mode_of(int selection);
  if (selection >= 0) return selection;
  case ($urandom % 3)
    0: return `SK_MODE_S2;
    1: return `SK_MODE_S1;
    default: return `SK_MODE_NESTED;
  endcase
endfunction

// domains with one to four requesters each, plus devices that fault at once
task automatic random_setup(int mode, int group_count, int rid_count, int pages, int pasids,
                            int corruptions);
  int rid;
  rid_group.delete();
  rid_list.delete();
  special_rids.delete();
  for (int g = 0; g < group_count; g++) build_group(g, mode_of(mode), pages, pasids);
  repeat (corruptions) corrupt_one($urandom % group_count);

  rid = 3;
  for (int n = 0; n < rid_count; n++) begin
    int g;
    g = n % group_count;
    write_device(rid, group_dte(g, chance(95), chance(90), chance(70)));
    rid_group[rid] = g;
    rid_list.push_back(rid);
    if (harness.rc.debug)
      $display("rid %h group %0d mode %0d domain %0d", rid, g, groups[g].mode, groups[g].domain);
    rid += 1 + $urandom % 5;
  end

  for (int n = 0; n < 5; n++) begin
    dte_t d;
    d = group_dte(0, 1, 1, 1);
    case (n)
      0: d.valid = 0;
      1: d.mode = 5 + $urandom % 3;
      2: d.reserved = 1;
      3: d.mode = `SK_MODE_BLOCKED;
      default: d.mode = `SK_MODE_PASS;
    endcase
    write_device(rid, d);
    rid_group[rid] = 0;
    special_rids.push_back(rid);
    rid++;
  end
  setup_device_table(rid);
  special_rids.push_back(rid + 2);
  rid_group[rid+2] = 0;
endtask

task automatic random_request();
  bit [15:0] rid;
  int g;
  target_t t;
  bit [63:0] va;
  bit pasid_valid;
  bit [19:0] pasid;
  int offset;
  int len;
  int kind;
  int choice;

  if (chance(4)) rid = special_rids[$urandom%special_rids.size()];
  else rid = rid_list[$urandom%rid_list.size()];
  g = rid_group[rid];

  if (targets[g].size() > 0 && chance(85)) begin
    t = targets[g][$urandom%targets[g].size()];
    va = t.va;
    pasid_valid = t.pasid_valid;
    pasid = t.pasid;
  end else begin
    va = random_va(1 + $urandom % 6);
    pasid_valid = chance(30);
    pasid = $urandom % 4;
  end
  if (chance(3)) begin
    pasid_valid = 1;
    pasid = $urandom;
  end

  choice = $urandom % 100;
  if (choice < 72) kind = `SK_KIND_UNTRANSLATED;
  else if (choice < 86) kind = `SK_KIND_ATS;
  else if (choice < 98) kind = `SK_KIND_TRANSLATED;
  else kind = `SK_KIND_RSVD;
  if (kind == `SK_KIND_TRANSLATED) begin
    va = {12'h0, random_pa()};
    if (chance(5)) va[63:52] = $urandom;
  end

  offset = chance(50) ? ($urandom % 4096) & ~63 : $urandom % 4096;
  len = 1 + $urandom % (chance(80) ? 64 : 4096);
  if (offset + len > 4096 && !chance(10)) len = 4096 - offset;
  if (chance(1)) len = 0;
  va[11:0] = offset;
  harness.rc.send(rid, pasid_valid, pasid, va, len, $urandom % 2, kind);
endtask

task automatic finish_traffic();
  bit [31:0] dropped;
  harness.rc.wait_idle();
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  check_events(dropped);
  $display("requests %0d, aborts %0d, walk read checks %0d, dropped events %0d", harness.rc.issued,
           harness.rc.aborts, harness.rc.walk_checks, dropped);
  if (harness.rc.debug)
    foreach (harness.rc.outcomes[k])
      $display("  outcome type %0d reason %02h: %0d", k[11:8], k[7:0], harness.rc.outcomes[k]);
endtask

task automatic random_traffic(int mode, int requests, int burst = 64);
  start_block(16, 8, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  random_setup(mode, 6, 24, 12, (mode == `SK_MODE_S2) ? 1 : 3, (mode == `SK_MODE_NESTED) ? 2 : 3);
  for (int n = 0; n < requests; n++) begin
    random_request();
    if (n % burst == burst - 1) harness.rc.wait_responses();
  end
  finish_traffic();
endtask

task automatic test_random_s2();
  random_traffic(`SK_MODE_S2, 2000);
endtask

task automatic test_random_s1();
  random_traffic(`SK_MODE_S1, 2000);
endtask

task automatic test_random_nested();
  random_traffic(`SK_MODE_NESTED, 1500);
endtask

// hit latency on an idle block

task automatic test_hit_latency();
  bit [63:0] pages[$];
  int utlb;
  int iotlb;
  int direct;
  dte_t d;
  start_block(16);
  build_group(0, `SK_MODE_S2, 0);
  groups[0].s2_depth = 4;
  for (int n = 0; n < 40; n++) begin
    bit [63:0] va;
    va = 64'h10_0000_0000 + 64'(n) * 64'h1000;
    void'(map_page(0, 0, 0, groups[0].s2_root, groups[0].s2_depth, va, random_pa(), 1, 1, 1, 0));
    pages.push_back(va);
  end
  write_device(2, group_dte(0, 1, 1, 0));
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_PASS;
  d.r = 1;
  d.w = 1;
  d.domain = 9;
  write_device(5, d);

  utlb   = 0;
  iotlb  = 0;
  direct = 0;
  for (int round = 0; round < 4; round++) begin
    // fill, then a micro-TLB hit
    harness.rc.send(2, 0, 0, pages[round] + 64'h40, 8, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    wait_cycles(20);
    harness.rc.send(2, 0, 0, pages[round] + 64'h80, 8, 1, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    if (harness.rc.last_latency > utlb) utlb = harness.rc.last_latency;

    // 33 other fills push the page out of the micro-TLB
    for (int n = 4; n < 37; n++) begin
      harness.rc.send(2, 0, 0, pages[n], 8, 0, `SK_KIND_UNTRANSLATED);
      harness.rc.wait_responses();
    end
    wait_cycles(20);
    harness.rc.send(2, 0, 0, pages[round] + 64'hc0, 8, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    if (harness.rc.last_latency > iotlb) iotlb = harness.rc.last_latency;

    harness.rc.send(5, 0, 0, pages[round], 8, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    wait_cycles(20);
    harness.rc.send(5, 0, 0, pages[round], 8, 1, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    if (harness.rc.last_latency > direct) direct = harness.rc.last_latency;
  end
  harness.rc.wait_idle();
  $display("FIGURE hit_latency_utlb %0d limit 4", utlb);
  $display("FIGURE hit_latency_iotlb %0d limit 7", iotlb);
  $display("FIGURE latency_no_lookup %0d limit 6", direct);
  if (utlb > 4) fail($sformatf("micro-TLB hit latency %0d above 4", utlb));
  if (iotlb > 7) fail($sformatf("IOTLB hit latency %0d above 7", iotlb));
  if (direct > 6) fail($sformatf("pass-through latency %0d above 6", direct));
  finish_traffic();
endtask

// 64 requesters, all hits, response port always ready

task automatic test_throughput_all_hit();
  bit [63:0] pages[$];
  longint start;
  int counted;
  longint latency_sum;
  int latency_count;
  real rate;
  start_block(64);
  build_group(0, `SK_MODE_S2, 0);
  groups[0].s2_depth = 4;
  for (int n = 0; n < 4; n++) begin
    bit [63:0] va;
    va = 64'h20_0000_0000 + 64'(n) * 64'h1000;
    void'(map_page(0, 0, 0, groups[0].s2_root, groups[0].s2_depth, va, random_pa(), 1, 1, 1, 0));
    pages.push_back(va);
  end
  // one domain per requester over shared tables, all at the same addresses
  for (int r = 0; r < 64; r++) begin
    dte_t d;
    d = group_dte(0, 1, 1, 0);
    d.domain = 16'(100 + r);
    write_device(r, d);
  end
  for (int r = 0; r < 64; r++)
    foreach (pages[n]) harness.rc.send(r, 0, 0, pages[n], 64, n % 2, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();

  rsp_stall_percent = 0;
  req_gap_percent   = 0;
  release_delay_max = 300;
  for (int n = 0; n < 14000; n++)
    harness.rc.send(n % 64, 0, 0, pages[$urandom%pages.size()] + 64'($urandom % 64) * 64, 64,
                    $urandom % 2, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  start = cycle;
  counted = harness.rc.responses;
  latency_sum = harness.rc.latency_sum;
  latency_count = harness.rc.latency_count;
  wait_cycles(10000);
  counted = harness.rc.responses - counted;
  rate = real'(counted) / 10000.0;
  $display("FIGURE throughput_all_hit %0.3f limit 0.95", rate);
  $display(
      "FIGURE loaded_latency_mean %0.2f",
      real'(harness.rc.latency_sum - latency_sum) / real'(harness.rc.latency_count - latency_count + (harness.rc.latency_count == latency_count)));
  if (rate < 0.95) fail($sformatf("throughput %0.3f responses per cycle, below 0.95", rate));
  finish_traffic();
endtask

// command ring wrapping, with traffic running

task automatic test_cmd_ring_wrap();
  int stores;
  int last_store;
  bit [127:0] batch[$];
  bit [63:0] expected_atsi[$];
  start_block(16, 4, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  random_setup(`SK_MODE_S2, 4, 12, 10, 1, 0);
  stores = 0;
  for (int round = 0; round < 12; round++) begin
    bit [31:0] head;
    int free_entries;
    batch.delete();
    repeat (3 + $urandom % 8) begin
      case ($urandom % 4)
        0: batch.push_back(cmd_inv_device(rid_list[$urandom%rid_list.size()]));
        1:
        batch.push_back(cmd_inv_pages(
                        1 + $urandom % 4,
                        $urandom % 2,
                        $urandom % 2,
                        $urandom % 4,
                        chance(
                            30
                        ),
                        64'h0,
                        12 + $urandom % 30
                        ));
        2: begin
          bit [15:0] rid;
          rid = rid_list[$urandom%rid_list.size()];
          batch.push_back(cmd_inv_iotlb(rid, 0, 0, 0, 64'h40_0000, 22));
          expected_atsi.push_back({rid, 48'h40_0000});
        end
        default: begin
          batch.push_back(cmd_completion_wait(
                          1, 0, 32'hc0de_0000 + stores, FLAG_BASE + 52'(stores * 4)));
          stores++;
        end
      endcase
    end
    // room in a ring of 16 holds 15 commands
    do begin
      reg_read(`SK_REG_CMD_HEAD, head);
      free_entries = (int'(head) / 16 - cmd_tail - 1 + cmd_entries) % cmd_entries;
      if (free_entries < batch.size()) wait_cycles(50);
    end while (free_entries < batch.size());
    cmd_post(batch);
    repeat (20) random_request();
  end
  cmd_one(cmd_completion_wait(1, 1, 32'hd0e0_0000, FLAG_BASE + 52'h800));
  wait_completions();
  wait_cmd_idle();

  for (int k = 0; k < stores; k++)
    if (read32(FLAG_BASE + 52'(k * 4)) != 32'hc0de_0000 + k)
      fail($sformatf("completion-wait store %0d missing", k));

  // stores leave in command order, four bytes each
  last_store = -1;
  foreach (mem_log[i]) begin
    if (mem_log[i].write && mem_log[i].id == 13) begin
      bit [31:0] data;
      data = mem_log[i].data[mem_log[i].addr[3:2]*32+:32];
      if (mem_log[i].strb != 16'hf << (4 * mem_log[i].addr[3:2]))
        fail($sformatf("completion-wait store strobes %h", mem_log[i].strb));
      if (data[31:16] == 16'hc0de) begin
        if (int'(data[15:0]) != last_store + 1)
          fail($sformatf("completion-wait store %0d after store %0d", data[15:0], last_store));
        last_store = data[15:0];
      end
    end
  end
  if (harness.rc.atsi_log.size() != expected_atsi.size())
    fail($sformatf(
         "%0d ats invalidations, expected %0d", harness.rc.atsi_log.size(), expected_atsi.size()));
  foreach (harness.rc.atsi_log[i]) begin
    if (i < expected_atsi.size() && (harness.rc.atsi_log[i].rid != expected_atsi[i][63:48] ||
                                     harness.rc.atsi_log[i].addr != 64'h40_0000 || harness.rc.atsi_log[i].size != 22))
      fail($sformatf(
           "ats invalidation %0d: rid %h addr %h size %0d",
           i,
           harness.rc.atsi_log[i].rid,
           harness.rc.atsi_log[i].addr,
           harness.rc.atsi_log[i].size
           ));
  end
  reg_expect(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_CWAIT, 1 << `SK_IRQ_CWAIT, "completion-wait cause");
  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED, 0, "ring not halted");
  finish_traffic();
endtask

// illegal commands and command errors halt the ring until restarted

task automatic halt_case(bit [127:0] bad, bit [3:0] kind, bit [7:0] reason, bit error_line_case,
                         int serial);
  bit [127:0] batch[$];
  int bad_offset;
  bit [51:0] bad_address;
  event_t e;
  bit [31:0] value;

  batch.push_back(cmd_completion_wait(1, 0, 32'h1000 + serial, FLAG_BASE + 52'(serial * 16)));
  bad_offset  = ((cmd_tail + 1) % cmd_entries) * 16;
  bad_address = CMD_BASE + 52'(bad_offset);
  batch.push_back(bad);
  batch.push_back(cmd_completion_wait(1, 0, 32'h2000 + serial, FLAG_BASE + 52'(serial * 16 + 4)));
  if (error_line_case && kind == `SK_EVT_COMMAND_HW_ERROR && reason == `SK_CHE_FETCH)
    error_line[bad_address[51:4]] = 1;
  cmd_post(batch);
  wait_cycles(2000);

  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED, 1 << `SK_STATUS_CMD_HALTED, "halted");
  reg_expect(`SK_REG_CMD_HEAD, 32'hffff_ffff, bad_offset, "head at the failing command");
  reg_expect(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_HALTED, 1 << `SK_IRQ_HALTED, "halted cause");
  if (!irq) fail("irq low with the ring-halted cause pending and enabled");
  value = read32(FLAG_BASE + 52'(serial * 16));
  if (value != 32'h1000 + serial)
    fail("completion wait ahead of the failing command did not store");

  e = '{default: 0};
  e.kind = kind;
  e.reason = reason;
  e.count = 1;
  e.addr = bad_offset;
  harness.rc.expected_events.push_back(e);

  // mend the ring and restart
  error_line.delete();
  mem[bad_address[51:4]] =
      cmd_completion_wait(1, 0, 32'h3000 + serial, FLAG_BASE + 52'(serial * 16 + 8));
  if (bad[3:0] != `SK_OPC_COMPLETION_WAIT) cw_expected++;
  reg_write(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_HALTED);
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED);
  wait_completions();
  wait_cmd_idle();
  value = read32(FLAG_BASE + 52'(serial * 16 + 4));
  if (value != 32'h2000 + serial) fail("completion wait after the restart did not store");
  value = read32(FLAG_BASE + 52'(serial * 16 + 8));
  if (value != 32'h3000 + serial) fail("mended command did not run");
endtask

task automatic test_illegal_command_halt();
  bit [127:0] c;
  start_block(16, 4, 10);
  reg_write(`SK_REG_IRQ_ENABLE, 4'hf);
  cw_expected = 0;

  c = '0;
  c[3:0] = 4'd0;
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_OPCODE, 0, 0);
  c[3:0] = 4'd5 + $urandom % 11;
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_OPCODE, 0, 1);
  c = cmd_inv_device(7);
  c[8+$urandom%8] = 1;
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RESERVED, 0, 2);
  c = cmd_inv_pages(3, 0, 0, 5, 0, 64'h1000, 21);
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RANGE, 0, 3);
  c = cmd_inv_iotlb(4, 0, 0, 0, 64'h0, 11);
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RANGE, 0, 4);
  c = cmd_completion_wait(1, 0, 32'h55, FLAG_BASE + 52'h100);
  c[64] = 1;
  halt_case(c, `SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RESERVED, 0, 5);
  c = cmd_completion_wait(1, 0, 32'h66, FLAG_BASE + 52'h200);
  halt_case(c, `SK_EVT_COMMAND_HW_ERROR, `SK_CHE_FETCH, 1, 6);

  // a failed store halts at the completion wait, which runs again on restart
  begin
    bit [127:0] batch[$];
    int offset;
    event_t e;
    error_line[(FLAG_BASE+52'h700)>>4] = 1;
    offset = cmd_tail * 16;
    batch.push_back(cmd_completion_wait(1, 1, 32'h77, FLAG_BASE + 52'h700));
    cmd_post(batch);
    wait_cycles(2000);
    reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED, 1 << `SK_STATUS_CMD_HALTED,
               "halted on a store error");
    reg_expect(`SK_REG_CMD_HEAD, 32'hffff_ffff, offset, "head at the completion wait");
    reg_expect(`SK_REG_CW_STATUS, 32'hffff_ffff, cw_expected - 1, "no completion on a store error");
    e = '{default: 0};
    e.kind = `SK_EVT_COMMAND_HW_ERROR;
    e.reason = `SK_CHE_STORE;
    e.count = 1;
    e.addr = offset;
    harness.rc.expected_events.push_back(e);
    error_line.delete();
    reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED);
    wait_completions();
    if (read32(FLAG_BASE + 52'h700) != 32'h77) fail("store did not run after the restart");
  end
  settle_events();
  check_events();
endtask

// event ring wrap, then overflow with a completion-wait interrupt due

task automatic fault_burst(int count, int base);
  for (int n = 0; n < count; n++)
    harness.rc.send(1, 0, 0, 64'h1_0000_0000 + 64'(base + n) * 64'h1000, 8, n % 2,
                    `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
endtask

task automatic test_event_ring_wrap_overflow();
  dte_t d;
  bit [31:0] dropped;
  bit [31:0] value;
  start_block(16, 8, 4);
  reg_write(`SK_REG_IRQ_ENABLE, 4'hf);
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_BLOCKED;
  d.domain = 1;
  write_device(1, d);

  for (int round = 0; round < 6; round++) begin
    fault_burst(6, round * 6);
    wait_cycles(3000);
    drain_events();
  end
  reg_expect(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_EVENT, 1 << `SK_IRQ_EVENT, "event-written cause");
  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 0, "no overflow yet");
  check_events();

  // fill the ring in paced bursts, then overflow it
  harness.rc.expected_events.delete();
  ring_events.delete();
  for (int burst = 0; burst < 3; burst++) begin
    fault_burst(6, 1000 + burst * 6);
    wait_cycles(3000);
  end
  reg_read(`SK_REG_EVT_TAIL, value);
  if (value != ((evt_head + 15) % 16) * 16)
    fail($sformatf("full ring has tail %h, expected %h", value, ((evt_head + 15) % 16) * 16));
  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 0, "no overflow with three queued");
  fault_burst(20, 2000);
  wait_cycles(500);
  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 1 << `SK_STATUS_EVT_OVERFLOW,
             "overflow status");
  reg_expect(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_OVERFLOW, 1 << `SK_IRQ_OVERFLOW, "overflow cause");
  reg_expect(`SK_REG_DROP_COUNT, 32'hffff_ffff, 20, "every event dropped while the ring is full");

  // completion-wait interrupt with the ring full
  reg_write(`SK_REG_IRQ_STATUS, 4'hf);
  cmd_one(cmd_completion_wait(0, 1, 0, 0));
  wait_completions();
  reg_expect(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_CWAIT, 1 << `SK_IRQ_CWAIT,
             "completion-wait cause with the ring full");

  reg_read(`SK_REG_DROP_COUNT, dropped);
  if (dropped == 0) fail("no dropped events with a full ring");
  settle_events();
  check_events(dropped);

  reg_write(`SK_REG_IRQ_STATUS, 4'hf);
  reg_expect(`SK_REG_IRQ_STATUS, 4'hf, 0, "causes cleared");
  reg_write(`SK_REG_DROP_COUNT, 0);
  reg_expect(`SK_REG_DROP_COUNT, 32'hffff_ffff, 0, "drop count cleared");
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW);
  reg_expect(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 0, "overflow cleared");
endtask

// a table read error shared by three joined walks, and context read errors

task automatic test_axi_error_table_read();
  target_t t;
  bit [51:0] line;
  start_block(32);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  build_group(0, `SK_MODE_S2, 6);
  build_group(1, `SK_MODE_S1, 4, 2);
  build_group(2, `SK_MODE_NESTED, 4, 1);
  for (int r = 0; r < 3; r++) write_device(r, group_dte(0, 1, r != 1, 1));
  write_device(4, group_dte(1, 1, 1, 1));
  write_device(5, group_dte(2, 1, 1, 1));
  write_device(6, group_dte(0, 1, 1, 0));

  // error on the leaf table line of one page, three requesters at once
  t = targets[0][0];
  collect_path(0, t);
  line = path_entries[path_entries.size()-1];
  error_line[line[51:4]] = 1;
  for (int r = 0; r < 3; r++) harness.rc.send(r, 0, 0, t.va, 8, r == 2, `SK_KIND_UNTRANSLATED);
  harness.rc.send(0, 0, 0, t.va, 8, 0, `SK_KIND_ATS);
  harness.rc.wait_responses();

  // device-entry and pasid-entry read errors
  error_line[(DT_BASE+52'(6*32+16))>>4] = 1;
  harness.rc.send(6, 0, 0, t.va, 8, 0, `SK_KIND_UNTRANSLATED);
  error_line[(groups[1].pt_ptr+52'h10)>>4] = 1;
  harness.rc.send(4, 1, 1, targets[1][$].va, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();

  // stage-2 table read error inside a nested walk
  collect_path(2, targets[2][0]);
  line = path_entries[0];
  error_line[line[51:4]] = 1;
  harness.rc.send(5, targets[2][0].pasid_valid, targets[2][0].pasid, targets[2][0].va, 8, 0,
                  `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();

  // errors are not cached
  error_line.delete();
  for (int r = 0; r < 3; r++) harness.rc.send(r, 0, 0, t.va, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.send(6, 0, 0, t.va, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.send(4, 1, 1, targets[1][$].va, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.send(5, targets[2][0].pasid_valid, targets[2][0].pasid, targets[2][0].va, 8, 0,
                  `SK_KIND_UNTRANSLATED);
  finish_traffic();
endtask

// malformed directories: next level not lower, loops, and the longest nested walk

task automatic test_pde_next_level_not_lower();
  bit [51:0] root;
  int case_count;
  start_block(32);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  harness.rc.serial_checks = 1;
  case_count = 0;

  // one stage-2 domain per case, depth 4, with a bad next level at some level
  for (int level = 4; level >= 2; level--) begin
    for (int variant = 0; variant < 4; variant++) begin
      int g;
      bit [63:0] va;
      bit [51:0] address;
      bit [63:0] e;
      g = case_count;
      build_group(g, `SK_MODE_S2, 0);
      groups[g].s2_depth = 4;
      va = 64'h12_3456_7000 + 64'(variant) * 64'h1000;
      void'(map_page(0, 0, 0, groups[g].s2_root, 4, va, random_pa(), 1, 1, 1, 0));
      collect_path(g, '{0, 0, va});
      address = path_entries[4-level];
      e = read64(address);
      case (variant)
        0: e[11:9] = level;
        1: e[11:9] = (level < 6) ? level + 1 : 7;
        2: e[11:9] = 7;
        default: e[51:12] = groups[g].s2_root[51:12];
      endcase
      write64(address, e);
      write_device(case_count, group_dte(g, 1, 1, 1));
      harness.rc.send(case_count, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
      harness.rc.wait_responses();
      harness.rc.send(case_count, 0, 0, va, 8, 1, `SK_KIND_ATS);
      harness.rc.wait_responses();
      case_count++;
    end
  end

  // stage-1 entry whose next level equals its own, under a nested walk
  begin
    int g;
    g = case_count;
    build_group(g, `SK_MODE_NESTED, 3, 1);
    write_device(case_count, group_dte(g, 1, 1, 1));
    for (int i = 0; i < targets[g].size(); i++) begin
      bit [51:0] address;
      bit [63:0] e;
      collect_path(g, targets[g][i]);
      address = path_entries[path_entries.size()/2];
      e = read64(address);
      if (e[11:9] != 0) e[11:9] = 6;
      write64(address, e);
    end
    for (int i = 0; i < targets[g].size(); i++) begin
      harness.rc.send(case_count, targets[g][i].pasid_valid, targets[g][i].pasid, targets[g][i].va,
                      8, 0, `SK_KIND_UNTRANSLATED);
      harness.rc.wait_responses();
    end
    case_count++;
  end

  // the longest walk: depth 6 at both stages, no skips, 4 KiB leaves
  begin
    group_t g;
    bit [51:0] s1_root;
    bit [63:0] va;
    bit [51:0] gpa;
    int id;
    id = case_count;
    g.mode = `SK_MODE_NESTED;
    g.domain = 16'(id + 1);
    g.s2_root = alloc_frame();
    g.s2_depth = 6;
    g.pt_ptr = alloc_frame();
    g.pt_size = 0;
    g.pasids = 1;
    groups[id] = g;
    s1_root = alloc_table(1, g.s2_root, 6);
    mem[g.pt_ptr[51:4]] = make_pasid_entry(1, 6, s1_root);
    va = 64'h0246_8ace_1357_9000;
    gpa = 52'h8_1234_5000;
    void'(map_page(1, g.s2_root, 6, s1_root, 6, va, gpa, 1, 1, 1, 0));
    void'(map_page(0, 0, 0, g.s2_root, 6, {12'h0, gpa}, random_pa(), 1, 1, 1, 0));
    write_device(id, group_dte(id, 1, 1, 0));
    harness.rc.send(id, 0, 0, va, 8, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
    if (harness.rc.last_pred.table_reads != 48)
      fail($sformatf("longest walk has %0d reads in the model", harness.rc.last_pred.table_reads));
  end
  finish_traffic();
endtask

// random traffic with backpressure everywhere and late or lost ats completions

task automatic test_backpressure_all_ports();
  mem_stall_percent = 30;
  rsp_stall_percent = 40;
  req_gap_percent = 30;
  atsi_stall_percent = 50;
  atsc_never_percent = 25;
  atsc_delay_min = 10;
  atsc_delay_max = 400;
  start_block(16, 6, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  reg_write(`SK_REG_ATS_TIMEOUT, 1500);
  harness.rc.expect_timeouts = 1;
  random_setup(-1, 6, 20, 10, 2, 3);
  for (int n = 0; n < 900; n++) begin
    random_request();
    if (n % 60 == 59) begin
      bit [127:0] batch[$];
      bit [ 15:0] rid;
      rid = rid_list[$urandom%rid_list.size()];
      batch.push_back(cmd_inv_iotlb(rid, chance(50), $urandom % 4, chance(30), 64'h0080_0000, 23));
      batch.push_back(cmd_inv_pages(1 + $urandom % 6, 1, 0, 0, 1, 0, 0));
      batch.push_back(cmd_completion_wait(1, 1, 32'(n), FLAG_BASE + 52'h40));
      cmd_post(batch);
      harness.rc.wait_responses();
    end
  end
  wait_completions(400000);
  finish_traffic();
endtask

// reset in the middle of traffic, with a request held across it

task automatic test_reset_mid_traffic();
  bit [31:0] value;
  bit [31:0] data;
  bit error;
  start_block(16, 6, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  random_setup(-1, 4, 12, 8, 2, 2);
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 200; n++) random_request();
    cmd_one(cmd_inv_iotlb(rid_list[0], 0, 0, 1, 0, 0));
    wait_cycles(300 + $urandom % 1500);

    // reset with requests, walks, commands and events in flight
    harness.rc.keep_presented();
    translate_enable = 0;
    rst_n <= 1'b0;
    wait_cycles(1 + $urandom % 8);
    harness.rc.expected_events.delete();
    ring_events.delete();
    cmd_tail = 0;
    evt_head = 0;
    cw_expected = 0;

    // an access whose setup phase is the first cycle after reset sees reset values
    rst_n <= 1'b1;
    fork
      expect_req_ready_second_cycle();
      begin
        apb.transfer(0, `SK_REG_ID, 0, data, error);
        if (error || data != `SK_ID_VALUE) fail($sformatf("ID after reset reads %h", data));
        apb.transfer(0, `SK_REG_CTRL, 0, data, error);
        if (data != 0) fail($sformatf("CTRL after reset reads %h", data));
      end
    join
    harness.rc.wait_responses();
    wait_cycles(8);
    setup_device_table(dt_size);
    setup_rings(6, 15);
    set_ctrl((1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
    reg_write(`SK_REG_CONTAIN_THRESH, 0);
  end
  for (int n = 0; n < 300; n++) random_request();
  cmd_one(cmd_completion_wait(1, 0, 32'h1234, FLAG_BASE));
  wait_completions();
  finish_traffic();
endtask

task automatic run_test(string name);
  case (name)
    "ref_selftest": test_ref_selftest();
    "smoke_pass_through": test_smoke_pass_through();
    "smoke_s2_walk": test_smoke_s2_walk();
    "random_s2": test_random_s2();
    "random_s1": test_random_s1();
    "random_nested": test_random_nested();
    "hit_latency": test_hit_latency();
    "throughput_all_hit": test_throughput_all_hit();
    "cmd_ring_wrap": test_cmd_ring_wrap();
    "illegal_command_halt": test_illegal_command_halt();
    "event_ring_wrap_overflow": test_event_ring_wrap_overflow();
    "axi_error_table_read": test_axi_error_table_read();
    "pde_next_level_not_lower": test_pde_next_level_not_lower();
    "backpressure_all_ports": test_backpressure_all_ports();
    "reset_mid_traffic": test_reset_mid_traffic();
    "device_entry_checks": test_device_entry_checks();
    "request_checks_cached_and_fetched": test_request_checks_cached_and_fetched();
    "translation_disable": test_translation_disable();
    "stream_order_random": test_stream_order_random();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
