// walk rules, ATS timeouts, epochs, walker limits and reset

// levels of a chain as hex digits from the root, the last digit the leaf
function automatic void chain_levels(int code, ref int levels[$]);
  levels.delete();
  for (int shift = 28; shift >= 0; shift -= 4)
  if (code[shift+:4] != 0 || levels.size() > 0) levels.push_back(code[shift+:4]);
endfunction

function automatic bit [63:0] chain_va(int depth, int levels[$], bit skipped_bad);
  bit [63:0] va;
  int bad;
  va = '0;
  for (int level = 1; level <= depth; level++)
  va |= 64'((level == 6) ? 1 + $urandom % 127 : 1 + $urandom % 511) << level_shift(level);
  va[11:0] = ($urandom % 512) * 8;
  bad = 0;
  for (int i = 0; i + 1 < levels.size(); i++)
  for (int level = levels[i] - 1; level > levels[i+1]; level--) begin
    va &= ~(64'h1ff << level_shift(level));
    bad = level;
  end
  if (skipped_bad && bad > 0) va |= 64'h1 << level_shift(bad);
  return va;
endfunction

// writes the chain for va from root, through stage 2 for a nested stage 1
function automatic void build_chain(bit nested, bit [51:0] s2_root, int s2_depth, bit [51:0] root,
                                    bit [63:0] va, int levels[$], bit [51:0] pa);
  bit [51:0] base;
  base = root;
  foreach (levels[i]) begin
    bit [51:0] address;
    address = entry_spa(nested, s2_root, s2_depth, base, va_index(va, levels[i]));
    if (i == levels.size() - 1) begin
      write64(address, make_pte(1, 1, 1, 0, pa));
    end else begin
      bit [51:0] next;
      next = alloc_table(nested, s2_root, s2_depth);
      write64(address, make_pte(1, 1, 1, levels[i+1], next));
      base = next;
    end
  end
endfunction

function automatic bit [51:0] leaf_pa(int levels[$], bit misaligned);
  bit [51:0] pa;
  pa = random_pa() & ~((52'h1 << level_shift(levels[levels.size()-1])) - 1);
  if (misaligned) pa[12] = 1'b1;
  return pa;
endfunction

task automatic rule_requests(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va);
  send(rid, pasid_valid, pasid, va, 8, 0, `SK_KIND_UNTRANSLATED);
  send(rid, pasid_valid, pasid, va + 64'h10, 8, 1, `SK_KIND_UNTRANSLATED);
  send(rid, pasid_valid, pasid, va, 8, 0, `SK_KIND_ATS);
endtask

task automatic test_level_skip_early_exit();
  // depth, chain, bad skipped bits, misaligned leaf, high bits
  int cases[11][5] = '{
      '{6, 'h6, 0, 0, 0},
      '{6, 'h65, 0, 0, 0},
      '{5, 'h5, 0, 0, 0},
      '{5, 'h54, 0, 0, 0},
      '{6, 'h641, 0, 0, 0},
      '{6, 'h641, 1, 0, 0},
      '{4, 'h42, 1, 0, 0},
      '{3, 'h32, 0, 1, 0},
      '{3, 'h31, 0, 0, 1},
      '{4, 'h43, 0, 0, 0},
      '{2, 'h21, 0, 0, 0}
  };
  dte_t d;
  bit [51:0] pasid_table;
  bit [51:0] s2_root;
  start_block(32);
  pasid_table = alloc_frame();
  s2_root = alloc_frame();

  // stage 1 alone on RID 1, stage 2 alone on RIDs 8 and up, nested stage 1 on RID 2
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_S1;
  d.r = 1;
  d.w = 1;
  d.ats = 1;
  d.domain = 21;
  d.pt_size = 4;
  d.pt_ptr = pasid_table;
  write_dte(1, d);
  d.mode = `SK_MODE_NESTED;
  d.domain = 22;
  d.pt_ptr = alloc_frame();
  d.s2_root = s2_root;
  d.s2_depth = 5;
  write_dte(2, d);

  foreach (cases[c]) begin
    int levels[$];
    bit [63:0] va;
    bit [51:0] pa;
    bit [51:0] root;
    bit [51:0] address;
    chain_levels(cases[c][1], levels);
    va = chain_va(cases[c][0], levels, cases[c][2]);
    pa = leaf_pa(levels, cases[c][3]);

    root = alloc_frame();
    address = pasid_table + 52'(c * 16);
    mem[address[51:4]] = make_pasid_entry(1, cases[c][0], root);
    build_chain(0, 0, 0, root, va, levels, pa);
    write_dte(16'(8 + c), stage2_dte(16'(40 + c), root, cases[c][0]));

    // nested stage 1 leaves in a guest region of their own
    pa[51:48] = 4'(1 + c);
    root = alloc_table(1, s2_root, 5);
    address = d.pt_ptr + 52'(c * 16);
    mem[address[51:4]] = make_pasid_entry(1, cases[c][0], root);
    build_chain(1, s2_root, 5, root, va, levels, pa);
    begin
      walk_t s1;
      s1 = walk_stage(0, 1, root, cases[c][0], va, s2_root, 5);
      if (!s1.fault && !s1.hw_error) map4k(s2_root, 5, {12'h0, s1.pa}, random_pa());
    end

    if (cases[c][4]) va[50] = 1'b1;
    rule_requests(1, c != 0 || chance(50), 20'(c), va);
    rule_requests(16'(8 + c), 0, 0, va);
    rule_requests(2, 1, 20'(c), va);
    wait_responses();
  end

  // stage 2 of a nested walk: a leaf at level 5, and a skip over nonzero bits
  for (int c = 0; c < 2; c++) begin
    int levels[$];
    bit [63:0] va;
    bit [51:0] gpa;
    bit [51:0] root;
    bit [51:0] address;
    chain_levels('h41, levels);
    va = chain_va(4, levels, 0);
    gpa = random_pa();
    gpa[51:48] = 4'(12 + c);
    root = alloc_table(1, s2_root, 5);
    address = d.pt_ptr + 52'((12 + c) * 16);
    mem[address[51:4]] = make_pasid_entry(1, 4, root);
    build_chain(1, s2_root, 5, root, va, levels, gpa);
    chain_levels(c == 0 ? 'h5 : 'h531, levels);
    build_chain(0, 0, 0, s2_root, {12'h0, gpa}, levels, random_pa() & ~52'hff_ffff_ffff_ff);
    rule_requests(2, 1, 20'(12 + c), va);
    wait_responses();
  end

  finish_test();
endtask

// ATS completions around the timeout

bit [15:0] atsc_rid_seen[$];
longint atsc_cycle_seen[$];

always @(posedge clk)
  if (rst_n && s_atsc_valid && s_atsc_ready) begin
    atsc_rid_seen.push_back(s_atsc_rid);
    atsc_cycle_seen.push_back(cycle);
  end

task automatic ats_timeout_sweep(int settings[2]);
  start_block(16);
  write_dte(3, stage2_dte(9, alloc_frame(), 3));
  foreach (settings[s]) begin
    int timeout;
    timeout = settings[s] == 0 ? 1 : settings[s];
    reg_write(`SK_REG_ATS_TIMEOUT, settings[s]);
    for (int delay = timeout - 4; delay <= timeout + 5; delay++) begin
      for (int n = 0; n < 3; n++) begin
        bit [127:0] commands[$];
        int first;
        int seen;
        longint offset;
        bit [63:0] address;
        expect_t x;
        event_t v;
        if (delay < 0) continue;
        address = 64'h7000_0000 + 64'(s * 64 + (delay - timeout + 4) * 4 + n) * 64'h1000;
        atsc_delay_min = delay;
        atsc_delay_max = delay;
        first = harness.rc.atsi_log.size();
        seen = atsc_cycle_seen.size();
        commands.push_back(cmd_inv_iotlb(3, 0, address, 12));
        cmd_then_wait(commands);
        wait_completions();
        while (atsc_cycle_seen.size() == seen) @(posedge clk);
        offset = atsc_cycle_seen[seen] - harness.rc.atsi_log[first].cycle;

        // exactly one outcome inside the window, the fixed one outside it
        v = '{default: 0};
        v.kind = `SK_EVT_IOTLB_INV_TIMEOUT;
        v.rid = 3;
        v.count = 1;
        v.addr = harness.rc.atsi_log[first].addr;
        x.options.delete();
        if (offset > timeout) begin
          x.options.push_back(v);
          x.optional = offset <= timeout + 2;
          expected.push_back(x);
        end
        $display("completion %0d cycles after the invalidation, timeout %0d", offset, timeout);
        wait_cycles(20);
      end
    end
  end
  atsc_delay_min = 20;
  atsc_delay_max = 200;
  finish_test();
endtask

task automatic test_ats_completion_at_timeout();
  ats_timeout_sweep('{120, 2});
endtask

// ATS_TIMEOUT 0 acts as 1
task automatic test_ats_completion_zero_timeout();
  ats_timeout_sweep('{0, 1});
endtask

// fences in a row with every release held

task automatic test_fence_epoch_full();
  bit [51:0] root;
  bit [63:0] pages[$];
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 12; n++) begin
    pages.push_back(64'h6_0000_0000 + 64'(n) * 64'h1000);
    map4k(root, 3, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(15, root, 3));
  reg_write(`SK_REG_ATS_TIMEOUT, 2000);
  foreach (pages[n]) read_page(1, 0, 0, pages[n]);
  wait_idle();
  mem_latency_min = 10;
  mem_latency_max = 10;

  for (int round = 0; round < 3; round++) begin
    int first_atsi;
    int stores;
    bit [127:0] commands[$];
    first_atsi = harness.rc.atsi_log.size();
    release_hold <= 1'b1;

    // every epoch gets a write that is not released
    for (int n = 0; n < 6; n++) begin
      send(1, 0, 0, pages[(n+round)%12] + 64'h80, 16, 1, `SK_KIND_UNTRANSLATED);
      send(1, 0, 0, pages[(n+round+1)%12], 8, 0, `SK_KIND_UNTRANSLATED);
      wait_responses();
      commands.delete();
      commands.push_back(cmd_inv_iotlb(1, 0, pages[n], 12));
      if (round == 2 && n == 3) commands.push_back(cmd_wait());
      cmd_post(commands);
      wait_cycles(40 + 10 * round);
    end
    commands.delete();
    cmd_then_wait(commands);
    stores = waits.size();
    wait_cycles(3000);
    foreach (waits[i])
    if (waits[i].done && i >= stores - (round == 2 ? 2 : 1))
      fail($sformatf("completion wait %0d stored with every release held", i));
    $display("FIGURE fence_epoch_full round %0d: %0d of 6 ats invalidations out while held", round,
             harness.rc.atsi_log.size() - first_atsi);
    release_hold <= 1'b0;
    wait_completions();
    if (harness.rc.atsi_log.size() - first_atsi != 6)
      fail($sformatf(
           "%0d ats invalidations presented, 6 expected", harness.rc.atsi_log.size() - first_atsi));
    wait_idle();
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// four walkers of one RID with misses of other RIDs waiting

task automatic test_walker_rid_limit();
  bit [51:0] root;
  int step;
  start_block(16);
  root = flat_table(8, 60);
  for (int r = 0; r < 8; r++) read_page(r, 0, 0, 64'h0);
  wait_idle();
  step = 1;

  // one RID alone with more misses than four
  mem_latency_min = 200;
  mem_latency_max = 200;
  for (int round = 0; round < 3; round++) begin
    for (int n = 0; n < 6 + round; n++) read_page(1, 0, 0, 64'(2 * step++) * 64'h1000);
    wait_responses();
  end

  // RID 1 holds four, a short walk frees while RID 1 and RID 6 both wait
  for (int round = 0; round < 6; round++) begin
    int held;
    int other;
    longint held_read;
    longint other_read;
    mem_latency_min = 300;
    mem_latency_max = 300;
    for (int n = 0; n < 4; n++) read_page(1, 0, 0, 64'(2 * step++) * 64'h1000);
    for (int r = 2; r <= 4; r++) read_page(r, 0, 0, 64'(2 * step) * 64'h1000);
    step++;
    wait_cycles(30);
    mem_latency_min = 50;
    mem_latency_max = 50;
    read_page(5, 0, 0, 64'(2 * step + 4 + round % 2) * 64'h1000);
    wait_cycles(round * 3);
    held = next_serial();
    read_page(1, 0, 0, 64'(2 * step) * 64'h1000);
    other = next_serial();
    read_page(6, 0, 0, 64'(2 * step + 2) * 64'h1000);
    step += 3;
    wait_responses();
    held_read =
        first_table_read(records[held].accept, root + 52'(va_index(records[held].va, 1) * 8));
    other_read =
        first_table_read(records[other].accept, root + 52'(va_index(records[other].va, 1) * 8));
    if (other_read < 0 || held_read < 0 || other_read > held_read)
      fail($sformatf(
           "round %0d: the fifth miss of RID 1 read at %0d, the miss of RID 6 at %0d",
           round,
           held_read,
           other_read
           ));
    wait_idle();
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// two RIDs alone, each with more misses than four, so that both hold four
// walkers and a walker in its first free cycle is counted for both

task automatic test_walker_two_rids_capped();
  int serials[$];
  int step;
  start_block(16);
  void'(flat_table(8, 60));
  for (int r = 0; r < 8; r++) read_page(r, 0, 0, 64'h0);
  wait_idle();
  step = 1;

  for (int round = 0; round < 4; round++) begin
    mem_latency_min = 100 + 50 * round;
    mem_latency_max = 400;
    serials.delete();
    for (int n = 0; n < 6 + round % 2; n++)
      for (int r = 1; r <= 2; r++) begin
        serials.push_back(next_serial());
        read_page(16'(r), 0, 0, 64'(2 * step++) * 64'h1000);
      end
    wait_responses();
    expect_answered_ok(serials, $sformatf("round %0d", round));
    wait_idle();
  end
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// reserved walkers whose replays are answered CONTAINED or aborted with
// translation off, then traffic of other RIDs that needs every walker

task automatic walker_rsv_other_traffic(int first_rid, int step);
  int serials[$];
  for (int r = first_rid; r < 8; r++)
    for (int n = 0; n < 4; n++) begin
      serials.push_back(next_serial());
      read_page(16'(r), 0, 0, 64'(2 * (step + 4 * r + n)) * 64'h1000);
    end
  wait_responses();
  expect_answered_ok(serials, "another RID after the reserved replays");
endtask

task automatic test_walker_reserved_release();
  bit [51:0] root;
  bit [31:0] last;
  int contained_rsv;
  int released_rsv;
  bit te_off;
  bit watch;
  start_block(16);
  harness.rc.check_enable = 0;
  root = flat_table(8, 60);
  for (int r = 0; r < 8; r++) read_page(r, 0, 0, 64'h0);
  wait_idle();

  watch = 1'b1;
  te_off = 1'b0;
  contained_rsv = 0;
  released_rsv = 0;
  fork
    while (watch) begin
      @(posedge clk);
      if (harness.dut.u_ptw.r6_valid_reg && harness.dut.u_ptw.r6_rsv_reg &&
          harness.dut.u_ptw.wa_kind == `SK_WACK_CONTAINED)
        contained_rsv++;
      if (te_off && harness.dut.u_ptw.wr_rsv_release) released_rsv++;
    end
  join_none

  // RID 1 faults on every miss with more misses waiting than walkers
  reg_write(`SK_REG_CONTAIN_THRESH, 2);
  contain_allowed[1] = 1'b1;
  mem_latency_min = 300;
  mem_latency_max = 300;
  for (int n = 0; n < 24; n++) read_page(1, 0, 0, 64'(2 * n + 1) * 64'h1000);
  wait_responses();
  reg_read(`SK_REG_CONTAIN_LAST, last);
  if (last != {1'b1, 15'h0, 16'd1}) fail($sformatf("CONTAIN_LAST %h after the fault storm", last));
  if (contained_rsv == 0) fail("no replay holding a reservation was answered CONTAINED");
  mem_latency_min = 50;
  mem_latency_max = 50;
  walker_rsv_other_traffic(2, 20);
  wait_idle();
  reg_write(`SK_REG_CONTAIN_THRESH, 0);

  // RID 3 waits behind eight walks of RID 2, and translation goes off as
  // the walkers free
  mem_latency_min = 400;
  mem_latency_max = 400;
  for (int n = 0; n < 8; n++) read_page(2, 0, 0, 64'(2 * (100 + n)) * 64'h1000);
  wait_cycles(20);
  for (int n = 0; n < 8; n++) read_page(3, 0, 0, 64'(2 * (120 + n)) * 64'h1000);
  while (!harness.dut.u_ptw.wf_valid) @(posedge clk);
  te_racing = 1'b1;
  reg_write(`SK_REG_CTRL, (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
  te_off = 1'b1;
  wait_responses();
  te_off = 1'b0;
  reg_write(`SK_REG_CTRL, (1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
  te_racing = 1'b0;
  if (released_rsv == 0) fail("no replay holding a reservation was aborted with translation off");
  mem_latency_min = 50;
  mem_latency_max = 50;
  walker_rsv_other_traffic(4, 200);
  wait_idle();
  wait_cycles(100);
  if (harness.dut.u_ptw.w_rsv != '0)
    fail($sformatf("walkers %b still reserved", harness.dut.u_ptw.w_rsv));
  watch = 1'b0;
  $display("FIGURE walker_reserved_release contained %0d, released with translation off %0d",
           contained_rsv, released_rsv);
  mem_latency_min = 50;
  mem_latency_max = 300;
  finish_test();
endtask

// reset with a command in flight, then the block again from its reset state

task automatic test_reset_during_command();
  bit [51:0] root;
  bit [63:0] pages[$];
  int delays[8] = '{4, 40, 150, 215, 230, 260, 330, 480};
  start_block(16);
  root = alloc_frame();
  for (int n = 0; n < 24; n++) begin
    pages.push_back(64'h9_0000_0000 + 64'(n) * 64'h20_0000);
    map4k(root, 4, pages[n], random_pa());
  end
  write_dte(1, stage2_dte(17, root, 4));
  read_page(1, 0, 0, pages[0]);
  wait_idle();

  foreach (delays[i]) begin
    bit [127:0] commands[$];
    bit [ 31:0] value;
    mem_latency_min = 200;
    mem_latency_max = 200;
    commands.push_back(cmd_inv_pages(17, 1, 0, 0, 0, pages[0], 12));
    commands.push_back(cmd_inv_iotlb(1, 0, pages[0], 12));
    cmd_then_wait(commands);
    if (i % 2) read_page(1, 0, 0, pages[1+i]);
    wait_cycles(delays[i]);
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    wait_cycles(2);
    reg_expect(`SK_REG_CTRL, 32'hffff_ffff, 0, "control after reset");
    reg_expect(`SK_REG_CMD_HEAD, 32'hffff_ffff, 0, "command head after reset");
    reg_expect(`SK_REG_CMD_TAIL, 32'hffff_ffff, 0, "command tail after reset");
    reg_expect(`SK_REG_CW_STATUS, 32'hffff_ffff, 0, "completion waits after reset");
    reg_expect(`SK_REG_EVT_TAIL, 32'hffff_ffff, 0, "event tail after reset");

    // the block from scratch: the old wait must never store from here on
    mem_latency_min = 50;
    mem_latency_max = 300;
    start_block(16);
    read_page(1, 0, 0, pages[0]);
    read_page(1, 0, 0, pages[12+i]);
    commands.delete();
    commands.push_back(cmd_inv_pages(17, 1, 0, 0, 0, pages[12+i], 12));
    cmd_then_wait(commands);
    wait_completions();
    reg_read(`SK_REG_CW_STATUS, value);
    if (value != 1) fail($sformatf("CW_STATUS %0d after one completion wait since reset", value));
    wait_idle();
  end
  finish_test();
endtask
