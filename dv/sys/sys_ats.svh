// translated requests, ats answers, ats invalidations and release tracking

task automatic wait_atsi(int count, int limit = 100000);
  int waited;
  waited = 0;
  while (atsi_seen.size() < count && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (atsi_seen.size() < count) begin
    bit [31:0] head;
    bit [31:0] tail;
    bit [31:0] status;
    bit [31:0] done;
    reg_value(`SK_REG_CMD_HEAD, head);
    reg_value(`SK_REG_CMD_TAIL, tail);
    reg_value(`SK_REG_STATUS, status);
    reg_value(`SK_REG_CW_STATUS, done);
    foreach (atsi_seen[i])
    $display(
        "ats invalidation %0d: cycle %0d itag %0d addr %h",
        i,
        atsi_seen[i].cycle,
        atsi_seen[i].itag,
        atsi_seen[i].addr
    );
    foreach (atsc_seen[i])
    $display("ats completion %0d: cycle %0d itag %0d", i, atsc_seen[i].cycle, atsc_seen[i].itag);
    fail($sformatf(
         "%0d ats invalidations presented, %0d expected (CMD_HEAD %h CMD_TAIL %h STATUS %h CW_STATUS %0d m_atsi_valid %b)",
         atsi_seen.size(),
         count,
         head,
         tail,
         status,
         done,
         m_atsi_valid
         ));
  end
endtask

// the tag of the next request accepted, waiting for it
task automatic wait_accept(output int tag, input int limit = 20000);
  int accepted_before;
  int waited;
  accepted_before = requests_seen;
  waited = 0;
  while (requests_seen == accepted_before && waited < limit) begin
    @(posedge clk);
    waited++;
  end
  if (requests_seen == accepted_before) $fatal(1, "request not accepted after %0d cycles", limit);
  tag = accepted_tags[accepted_before];
endtask

// moves the release of a tag to a fixed cycle once its response has come
task automatic hold_release(int tag, longint due, int limit = 50000);
  int waited;
  bit found;
  waited = 0;
  found  = 1'b0;
  while (!found && waited < limit) begin
    foreach (harness.rc.releases[i])
    if (harness.rc.releases[i].tag == tag) begin
      harness.rc.releases[i].due = due;
      found = 1'b1;
    end
    if (!found) begin
      @(posedge clk);
      waited++;
    end
  end
  if (!found) fail($sformatf("no release scheduled for tag %0d", tag));
endtask

function automatic void complete_ats(bit [15:0] rid, int itag, longint due);
  harness.rc.completions.push_back('{rid, itag, due});
endfunction

// translated and ats requests from devices with and without ats

task automatic without_ats_case(bit [15:0] rid, int group_id, bit cached);
  bit [63:0] pa;
  bit [63:0] va;
  bit pasid_valid;
  bit [19:0] pasid;
  pa = {12'h000, random_pa()};
  pa[11:0] = 12'h100;
  va = 64'h0;
  pasid_valid = 1'b0;
  pasid = 0;
  if (group_id >= 0 && targets[group_id].size() > 0) begin
    target_t t;
    t = targets[group_id][$urandom%targets[group_id].size()];
    va = t.va & ~64'hfff;
    pasid_valid = t.pasid_valid;
    pasid = t.pasid;
  end

  for (int n = 0; n < 9; n++) begin
    if (!cached) begin
      cmd_one(cmd_inv_device(rid));
      wait_cmd_idle();
    end
    case (n)
      0: single(rid, 0, 0, pa, 64, 0, `SK_KIND_TRANSLATED);
      1: single(rid, 0, 0, pa, 64, 1, `SK_KIND_TRANSLATED);
      2: single(rid, 0, 0, pa | 64'h0ab0_0000_0000_0000, 8, 1, `SK_KIND_TRANSLATED);
      3: single(rid, pasid_valid, pasid, va, 32, 0, `SK_KIND_ATS);
      4: single(rid, pasid_valid, pasid, va, 32, 1, `SK_KIND_UNTRANSLATED);
      5: single(rid, 0, 0, pa, 0, 1, `SK_KIND_TRANSLATED);
      6: single(rid, 1, 20'h3, pa, 16, 0, `SK_KIND_TRANSLATED);
      7: single(rid, 0, 0, pa | 64'hff0, 32, 0, `SK_KIND_ATS);
      default: single(rid, 0, 0, pa, 16, 1, `SK_KIND_RSVD);
    endcase
  end

  // back to back, the later ones meeting the first one's fetch
  if (!cached) begin
    cmd_one(cmd_inv_device(rid));
    wait_cmd_idle();
  end
  harness.rc.send(rid, 0, 0, pa, 64, 1, `SK_KIND_TRANSLATED);
  harness.rc.send(rid, pasid_valid, pasid, va, 32, 0, `SK_KIND_ATS);
  harness.rc.send(rid, 0, 0, pa + 64'h40, 64, 0, `SK_KIND_TRANSLATED);
  harness.rc.send(rid, pasid_valid, pasid, va, 32, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
endtask

task automatic test_translated_without_ats();
  int rid_groups[int];
  sys_start(64);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  build_group(0, `SK_MODE_S2, 8);
  build_group(1, `SK_MODE_NESTED, 4, 4);

  write_device(1, group_dte(0, 1, 1, 0));
  write_device(2, group_dte(0, 1, 1, 1));
  write_device(3, group_dte(0, 1, 0, 1));
  write_device(4, plain_dte(`SK_MODE_PASS, 1, 1, 0, 40));
  write_device(5, plain_dte(`SK_MODE_PASS, 1, 0, 1, 41));
  write_device(6, group_dte(1, 1, 1, 0));
  write_device(7, group_dte(1, 0, 1, 1));
  write_device(8, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 42));
  write_device(9, plain_dte(`SK_MODE_BLOCKED, 1, 1, 0, 43));
  rid_groups = '{1: 0, 2: 0, 3: 0, 4: -1, 5: -1, 6: 1, 7: 1, 8: -1, 9: -1};

  foreach (rid_groups[r]) without_ats_case(r, rid_groups[r], 1'b0);
  foreach (rid_groups[r]) without_ats_case(r, rid_groups[r], 1'b1);

  // the two kinds mixed over every device
  repeat (300) begin
    int r;
    r = 1 + $urandom % 9;
    if (chance(50))
      harness.rc.send(r, 0, 0, {12'h000, random_pa()} & ~64'hfff, 64, $urandom % 2,
                      `SK_KIND_TRANSLATED);
    else if (rid_groups[r] >= 0) begin
      target_t t;
      t = targets[rid_groups[r]][$urandom%targets[rid_groups[r]].size()];
      harness.rc.send(r, t.pasid_valid, t.pasid, t.va & ~64'hfff, 64, $urandom % 2, `SK_KIND_ATS);
    end else harness.rc.send(r, 0, 0, {12'h000, random_pa()} & ~64'hfff, 64, 0, `SK_KIND_ATS);
  end
  sys_finish();
endtask

// ats answers over pages of every size, faults and permissions

task automatic test_ats_answers();
  bit [15:0] rids[$];
  int rid_group[int];
  sys_start(64, 8, 12);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  build_group(0, `SK_MODE_S2, 0);
  groups[0].s2_depth = 5;
  // one leaf at every level that can hold one
  for (int level = 1; level <= 4; level++)
    for (int n = 0; n < 3; n++) begin
      bit [63:0] va;
      va = (64'(level) << 44) | (64'(n) << level_shift(level)) | 64'h123;
      if (map_page(0, 0, 0, groups[0].s2_root, 5, va, random_pa(), level, 1, n != 1, 30))
        targets[0].push_back({1'b0, 20'h0, va});
    end
  build_group(1, `SK_MODE_S2, 10);
  build_group(2, `SK_MODE_S1, 8, 3);
  build_group(3, `SK_MODE_NESTED, 6, 2);
  corrupt_one(1);
  corrupt_one(2);
  corrupt_one(3);

  for (int g = 0; g < 4; g++) begin
    write_device(10 + 4 * g, group_dte(g, 1, 1, 1));
    write_device(11 + 4 * g, group_dte(g, 1, 0, 1));
    write_device(12 + 4 * g, group_dte(g, 0, 1, 1));
    write_device(13 + 4 * g, group_dte(g, 0, 0, 1));
    for (int k = 0; k < 4; k++) begin
      rids.push_back(10 + 4 * g + k);
      rid_group[10+4*g+k] = g;
    end
  end
  write_device(40, plain_dte(`SK_MODE_PASS, 1, 0, 1, 50));
  write_device(41, plain_dte(`SK_MODE_PASS, 0, 0, 1, 51));
  write_device(42, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 52));

  // each page alone, before and after it is cached
  foreach (rids[i]) begin
    int g;
    g = rid_group[rids[i]];
    for (int k = 0; k < targets[g].size(); k++) begin
      target_t t;
      t = targets[g][k];
      single(rids[i], t.pasid_valid, t.pasid, t.va, 8, 0, `SK_KIND_ATS);
      single(rids[i], t.pasid_valid, t.pasid, t.va + 64'h10, 8, 1, `SK_KIND_ATS);
    end
  end
  for (int n = 0; n < 12; n++) begin
    bit [63:0] va;
    va = {$urandom, $urandom};
    if (n < 8) va[63:52] = 0;
    single(40 + n % 3, 0, 0, va & ~64'hf, 16, n % 2, `SK_KIND_ATS);
  end

  // misses, hits and faults mixed
  repeat (600) begin
    bit [15:0] r;
    int g;
    r = rids[$urandom%rids.size()];
    g = rid_group[r];
    if (chance(85)) begin
      target_t t;
      t = targets[g][$urandom%targets[g].size()];
      harness.rc.send(r, t.pasid_valid, t.pasid, t.va, 8, $urandom % 2, chance(80
                      ) ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED);
    end else harness.rc.send(r, 0, 0, random_va(1 + $urandom % 4), 8, 0, `SK_KIND_ATS);
  end
  sys_finish();
endtask

// a translated write made before the device completes an ats invalidation

task automatic test_ats_write_before_completion();
  bit [63:0] pa;
  sys_start(16);
  set_watchdog(200000);
  reg_write(`SK_REG_ATS_TIMEOUT, 4000);
  atsc_never_percent = 100;
  release_delay_max  = 50;
  build_group(0, `SK_MODE_S2, 4);
  write_device(2, group_dte(0, 1, 1, 1));
  write_device(3, group_dte(0, 1, 1, 1));

  for (int round = 0; round < 4; round++) begin
    int tag;
    int first;
    int store;
    longint late;
    bit [127:0] batch[$];
    bit [31:0] count;
    atsi_seen_t a;

    pa = {12'h000, random_pa()} & ~64'hfff;
    first = atsi_seen.size();
    batch.push_back(cmd_inv_iotlb(
                    2, round[0], 20'h5, 1'b0, 64'h0000_7000_0000 + 64'(round) * 64'h20_0000, 21));
    batch.push_back(cmd_completion_wait(1'b1, 1'b0, 32'h5a00 + round, FLAG_BASE + 52'(round * 4)));
    cmd_post(batch);
    wait_atsi(first + 1);
    a = atsi_seen[first];
    if (a.rid != 2 || a.addr != 64'h0000_7000_0000 + 64'(round) * 64'h20_0000 || a.size != 21 ||
        a.pasid_valid != round[0] || (round[0] && a.pasid != 20'h5))
      fail($sformatf(
           "ats invalidation rid %h pasid %0d/%h addr %h size %0d",
           a.rid,
           a.pasid_valid,
           a.pasid,
           a.addr,
           a.size
           ));

    // the device's own translated write, then its completion
    harness.rc.send(2, 0, 0, pa | 64'h80, 64, 1, `SK_KIND_TRANSLATED);
    if (round >= 2) harness.rc.send(3, 0, 0, pa, 64, 0, `SK_KIND_TRANSLATED);
    wait_accept(tag);
    complete_ats(2, a.itag, cycle + 20 + 200 * round);
    late = cycle + 600 + 300 * round;
    hold_release(tag, late);

    wait_completions();
    store = find_write(13, accept_cycle[tag], FLAG_BASE + 52'(round * 4));
    if (store < 0) fail("completion-wait store missing");
    else begin
      if (!release_cycle.exists(tag) || axi_writes[store].aw_cycle <= release_cycle[tag])
        fail($sformatf(
             "round %0d: store at cycle %0d, release of the translated write at %0d",
             round,
             axi_writes[store].aw_cycle,
             release_cycle.exists(
                 tag
             ) ? release_cycle[tag] : -1
             ));
      if (atsc_seen.size() == 0 || axi_writes[store].aw_cycle <= atsc_seen[$].cycle)
        fail("completion-wait store before the ats completion");
    end
    reg_value(`SK_REG_CW_STATUS, count);
    if (count != cw_expected) fail($sformatf("CW_STATUS %0d, expected %0d", count, cw_expected));
    harness.rc.wait_idle();
  end
  sys_finish();
endtask

// a response held by the root complex across a completion wait, released late

// a page of group 0 that the model answers without a fault, starting the
// search at the given target, because a faulted response is never released
function automatic bit [63:0] released_target(int first, bit write);
  for (int k = 0; k < targets[0].size(); k++) begin
    bit [63:0] va;
    va = targets[0][(first+k)%targets[0].size()].va;
    if (!predict(1, 0, 0, va, 64, write, `SK_KIND_UNTRANSLATED).abort) return va;
  end
  $fatal(1, "no page of group 0 takes a %s", write ? "write" : "read");
endfunction

task automatic test_completion_wait_release_order();
  target_t t;
  sys_start(16);
  set_watchdog(200000);
  build_group(0, `SK_MODE_S2, 6);
  write_device(1, group_dte(0, 1, 1, 1));
  t = targets[0][0];
  for (int k = 0; k < targets[0].size(); k++)
    single(1, 0, 0, targets[0][k].va, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();

  for (int round = 0; round < 4; round++) begin
    int tag;
    int store;
    longint posted;
    bit [31:0] count;
    bit [31:0] status;

    // response held by m_rsp_ready, then the completion wait
    rsp_stall_percent = 100;
    wait_cycles(2);
    if (round == 3)
      harness.rc.send(1, 0, 0, {12'h000, random_pa()} & ~64'hfff, 64, 1, `SK_KIND_TRANSLATED);
    else
      harness.rc.send(1, 0, 0, released_target(round, round != 1), 64, round != 1,
                      `SK_KIND_UNTRANSLATED);
    wait_accept(tag);
    wait_cycles(30);
    cmd_one(cmd_completion_wait(
            1'b1, round == 2, 32'hbeef_0000 + round, FLAG_BASE + 52'h40 + 52'(round * 4)));
    posted = cycle;
    wait_cycles(400);
    if (find_write(13, posted) >= 0) fail("store while a response is held");
    reg_value(`SK_REG_STATUS, status);
    if (!status[`SK_STATUS_CMD_BUSY]) fail("CMD_BUSY low while a completion wait waits");

    // let the response go, with a late release
    rsp_stall_percent = 0;
    hold_release(tag, cycle + 500 + 250 * round);
    wait_cycles(300);
    if (find_write(13, posted) >= 0) fail("store before the release");
    reg_value(`SK_REG_CW_STATUS, count);
    if (count != cw_expected - 1) fail($sformatf("CW_STATUS %0d before the release", count));
    wait_completions();
    store = find_write(13, posted);
    if (store < 0) fail("completion-wait store missing");
    else if (!release_cycle.exists(tag) || axi_writes[store].aw_cycle <= release_cycle[tag])
      fail($sformatf(
           "round %0d: store at %0d, release at %0d",
           round,
           axi_writes[store].aw_cycle,
           release_cycle.exists(
               tag
           ) ? release_cycle[tag] : -1
           ));
    harness.rc.wait_idle();
  end

  // releases of tags that are not outstanding are dropped
  for (int n = 0; n < 4; n++) begin
    harness.rc.releases.push_back('{n * 37 + 5, cycle});
    wait_cycles(4);
  end
  cmd_one(cmd_completion_wait(1'b1, 1'b0, 32'h600d, FLAG_BASE + 52'h80));
  wait_completions();
  for (int k = 0; k < targets[0].size(); k++)
    harness.rc.send(1, 0, 0, targets[0][k].va, 8, k % 2, `SK_KIND_UNTRANSLATED);
  sys_finish();
endtask

// ats invalidation timeout, quarantine and the limit of eight

bit itag_outstanding[int];
longint itag_quarantine[int];

task automatic test_ats_invalidation_timeout();
  int timeout;
  int first;
  int quarantined_itag;
  longint quarantined_since;
  bit [31:0] count;
  timeout = 600;
  sys_start(16, 8, 10);
  set_watchdog(200000);
  reg_write(`SK_REG_ATS_TIMEOUT, timeout);
  atsc_never_percent = 100;

  // late but inside the timeout: completes, no event
  first = atsi_seen.size();
  post_pair(cmd_inv_iotlb(5, 0, 0, 0, 64'h1000_0000, 12), cmd_completion_wait(1, 0, 32'h1, FLAG_BASE
            ));
  wait_atsi(first + 1);
  complete_ats(5, atsi_seen[first].itag, atsi_seen[first].cycle + timeout / 2);
  wait_completions();
  begin
    int store;
    store = find_write(13, atsi_seen[first].cycle, FLAG_BASE);
    if (store < 0 || axi_writes[store].aw_cycle < atsi_seen[first].cycle + timeout / 2)
      fail("completion wait finished before the ats completion");
    if (store >= 0 && axi_writes[store].aw_cycle > atsi_seen[first].cycle + timeout)
      fail("completion wait waited past the completion");
  end

  // never answered: timeout event, counted complete
  first = atsi_seen.size();
  post_pair(cmd_inv_iotlb(6, 1, 20'h77, 0, 64'h2000_0000, 13), cmd_completion_wait(
            1, 0, 32'h2, FLAG_BASE + 4));
  wait_atsi(first + 1);
  sys_events.push_back(timeout_event(atsi_seen[first]));
  wait_completions();
  begin
    int store;
    store = find_write(13, atsi_seen[first].cycle, FLAG_BASE + 4);
    if (store < 0 || axi_writes[store].aw_cycle < atsi_seen[first].cycle + timeout)
      fail("completion wait finished before the timeout");
  end
  quarantined_itag = atsi_seen[first].itag;
  quarantined_since = atsi_seen[first].cycle;

  // ITags go round robin and skip the quarantined one
  atsc_never_percent = 0;
  atsc_delay_min = 10;
  atsc_delay_max = 40;
  first = atsi_seen.size();
  for (int n = 0; n < 34; n++)
    cmd_one(cmd_inv_iotlb(7, 0, 0, 0, 64'h3000_0000 + 64'(n) * 64'h1000, 12));
  wait_atsi(first + 34);
  for (int i = first; i < atsi_seen.size(); i++) begin
    if (atsi_seen[i].itag == quarantined_itag &&
        atsi_seen[i].cycle < quarantined_since + 5 * timeout - 2)
      fail($sformatf(
           "quarantined ITag %0d reused at cycle %0d, timed out after %0d",
           quarantined_itag,
           atsi_seen[i].cycle,
           quarantined_since
           ));
    if (i > first && atsi_seen[i].itag != (atsi_seen[i-1].itag + 1) % 32 &&
        !(atsi_seen[i].itag == (atsi_seen[i-1].itag + 2) % 32 &&
          (atsi_seen[i-1].itag + 1) % 32 == quarantined_itag))
      fail($sformatf("ITag %0d after %0d", atsi_seen[i].itag, atsi_seen[i-1].itag));
  end

  // the late completion ends the quarantine and is dropped
  atsc_never_percent = 100;
  complete_ats(6, quarantined_itag, cycle + 2);
  wait_cycles(50);
  first = atsi_seen.size();
  for (int n = 0; n < 32; n++) begin
    cmd_one(cmd_inv_iotlb(8, 0, 0, 0, 64'h4000_0000 + 64'(n) * 64'h1000, 12));
    wait_atsi(first + n + 1);
    complete_ats(8, atsi_seen[first+n].itag, cycle + 5);
  end
  begin
    bit reused;
    reused = 1'b0;
    for (int i = first; i < atsi_seen.size(); i++)
    if (atsi_seen[i].itag == quarantined_itag) reused = 1'b1;
    if (!reused)
      fail($sformatf("ITag %0d not used again after its late completion", quarantined_itag));
  end
  wait_cycles(200);

  // no more than eight outstanding
  first = atsi_seen.size();
  for (int n = 0; n < 10; n++)
    cmd_one(cmd_inv_iotlb(9, 0, 0, 0, 64'h5000_0000 + 64'(n) * 64'h1000, 12));
  wait_atsi(first + 10, 20 * timeout);
  for (int n = 0; n < 10; n++) sys_events.push_back(timeout_event(atsi_seen[first+n]));
  if (atsi_seen[first+8].cycle < atsi_seen[first].cycle + timeout)
    fail($sformatf(
         "ninth ats invalidation at cycle %0d, first at %0d, timeout %0d",
         atsi_seen[first+8].cycle,
         atsi_seen[first].cycle,
         timeout
         ));
  fence(32'h3, FLAG_BASE + 8);
  reg_value(`SK_REG_CW_STATUS, count);
  sys_finish();
endtask

// completions at the edge of the timeout

task automatic test_ats_completion_timeout_race();
  int timeout;
  int cases;
  int offsets[$];
  bit [63:0] addresses[$];
  int delays[$];
  cases = 0;
  sys_start(16, 8, 10);
  set_watchdog(250000);
  atsc_never_percent = 100;

  for (int setting = 0; setting < 2; setting++) begin
    timeout = setting == 0 ? 200 : 0;
    reg_write(`SK_REG_ATS_TIMEOUT, timeout);
    for (int d = -1; d <= 3; d++) begin
      for (int repeat_count = 0; repeat_count < 3; repeat_count++) begin
        int first;
        int effective;
        int delay;
        bit [63:0] address;
        effective = timeout == 0 ? 1 : timeout;
        delay = effective + d;
        if (delay < 1) delay = 1;
        address = 64'h6000_0000 + 64'(cases) * 64'h1000;
        first   = atsi_seen.size();
        cmd_one(cmd_inv_iotlb(11, 0, 0, 0, address, 12));
        wait_atsi(first + 1);
        // presented in the cycle after its due cycle, taken one edge later
        complete_ats(11, atsi_seen[first].itag, atsi_seen[first].cycle + delay - 1);
        wait_cycles(effective + 40);
        if (atsc_seen.size() == 0 || atsc_seen[$].itag != atsi_seen[first].itag)
          fail("completion not presented");
        else begin
          offsets.push_back(int'(atsc_seen[$].cycle - atsi_seen[first].cycle));
          addresses.push_back(address);
          delays.push_back(effective);
        end
        cases++;
        fence(32'(cases), FLAG_BASE + 12);
      end
    end
  end

  settle_events();
  foreach (offsets[i]) begin
    bit timed_out;
    timed_out = 1'b0;
    foreach (ring_events[k])
    if (ring_events[k].kind == `SK_EVT_IOTLB_INV_TIMEOUT && ring_events[k].addr == addresses[i])
      timed_out = 1'b1;
    if (offsets[i] <= delays[i] && timed_out)
      fail(
          $sformatf(
          "completion %0d cycles after the handshake, timeout %0d: timed out", offsets[i], delays[i]
          ));
    if (offsets[i] > delays[i] + 2 && !timed_out)
      fail(
          $sformatf(
          "completion %0d cycles after the handshake, timeout %0d: completed", offsets[i], delays[i]
          ));
    if (timed_out) begin
      event_t e;
      e = '{default: 0};
      e.kind = `SK_EVT_IOTLB_INV_TIMEOUT;
      e.rid = 11;
      e.count = 1;
      e.addr = addresses[i];
      sys_events.push_back(e);
    end
    $display("completion at +%0d, timeout %0d: %s", offsets[i], delays[i],
             timed_out ? "timed out" : "completed");
  end
  sys_check_events();
endtask

// reset with ats invalidations outstanding

task automatic restart_after_reset(int dt_entries, int cmd_log = 8, int evt_log = 8);
  sys_events.delete();
  ring_events.delete();
  cmd_tail = 0;
  evt_head = 0;
  cw_expected = 0;
  setup_device_table(dt_entries);
  setup_rings(cmd_log, evt_log);
  set_ctrl((1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
endtask

task automatic test_ats_reset_outstanding();
  int first;
  int old_itags[$];
  longint posted;
  int timeout;
  sys_start(16, 8, 10);
  set_watchdog(200000);
  reg_write(`SK_REG_ATS_TIMEOUT, 3000);
  atsc_never_percent = 100;

  first = atsi_seen.size();
  for (int n = 0; n < 4; n++)
    cmd_one(cmd_inv_iotlb(3, 0, 0, 0, 64'h7000_0000 + 64'(n) * 64'h1000, 12));
  wait_atsi(first + 4);
  for (int n = 0; n < 4; n++) old_itags.push_back(atsi_seen[first+n].itag);

  // a fifth one presented and held when the reset comes
  atsi_stall_percent = 100;
  cmd_one(cmd_inv_iotlb(3, 0, 0, 0, 64'h7100_0000, 12));
  wait_cycles(300);
  rst_n <= 1'b0;
  wait_cycles(6);
  rst_n <= 1'b1;
  wait_cycles(2);
  atsi_stall_percent = 0;
  restart_after_reset(16, 8, 10);

  // late completions of the old ITags while the first new invalidation waits
  timeout = 1500;
  reg_write(`SK_REG_ATS_TIMEOUT, timeout);
  foreach (old_itags[i]) complete_ats(3, old_itags[i], cycle + 20 + 300 * i);
  first = atsi_seen.size();
  post_pair(cmd_inv_iotlb(3, 0, 0, 0, 64'h7200_0000, 12), cmd_completion_wait(
            1, 0, 32'h77, FLAG_BASE));
  posted = cycle;
  wait_atsi(first + 1);
  if (atsi_seen[first].first_valid < posted + timeout)
    fail($sformatf(
         "first ats invalidation after reset presented %0d cycles after its command",
         atsi_seen[first].first_valid - posted
         ));
  if (atsi_seen[first].addr != 64'h7200_0000)
    fail($sformatf("first invalidation after reset has address %h", atsi_seen[first].addr));

  // unanswered, it must time out: no old completion may complete it
  sys_events.push_back(timeout_event(atsi_seen[first]));
  wait_completions();
  begin
    int store;
    store = find_write(13, atsi_seen[first].cycle, FLAG_BASE);
    if (store < 0 || axi_writes[store].aw_cycle < atsi_seen[first].cycle + timeout)
      fail("completion wait finished before the timeout of the first invalidation");
  end

  // later invalidations go without the wait
  atsc_never_percent = 0;
  first = atsi_seen.size();
  cmd_one(cmd_inv_iotlb(3, 0, 0, 0, 64'h7300_0000, 12));
  posted = cycle;
  wait_atsi(first + 1);
  if (atsi_seen[first].first_valid > posted + timeout / 2)
    $display(
        "second invalidation after reset presented %0d cycles after its command",
        atsi_seen[first].first_valid - posted
    );
  fence(32'h78, FLAG_BASE + 4);
  sys_finish();
endtask
