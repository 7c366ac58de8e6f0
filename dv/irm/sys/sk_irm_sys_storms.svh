// hostile devices and figures

localparam bit [15:0] ATTACK_RID = 16'h0B00;
localparam bit [15:0] PEER_RID = 16'h0C00;
localparam int PEERS = 64;
localparam int BAD_BASE = 1000;
localparam int POSTED_HANDLE = 900;

typedef enum int {
  ATTACK_IDLE,
  ATTACK_NOT_PRESENT,
  ATTACK_RANGE,
  ATTACK_SOURCE,
  ATTACK_CYCLING,
  ATTACK_POSTED
} attack_t;

// peer k owns handle k; turn 0 is the attacker's
function automatic bit [15:0] peer_rid(int k);
  return PEER_RID + 16'(k << 8);
endfunction

function automatic bit is_peer_message(message_t g);
  return g.dest[31:28] == 4'h1;
endfunction

// round robin of the port
bit feeding;
int feed_period = PEERS;
attack_t feed_attack;
longint feed_turn;
int feed_peer;
int next_bad = BAD_BASE;
int attacker_sent;

function automatic void attacker_msi(attack_t kind);
  case (kind)
    ATTACK_NOT_PRESENT: send_handle(ATTACK_RID, BAD_BASE - 1);
    ATTACK_RANGE: send_handle(ATTACK_RID, (2 << table_size) + urange(0, 4000));
    ATTACK_SOURCE: send_handle(ATTACK_RID, 1);
    ATTACK_CYCLING: begin
      send_handle(ATTACK_RID, next_bad);
      next_bad = next_bad + 1 >= (2 << table_size) ? BAD_BASE : next_bad + 1;
    end
    ATTACK_POSTED: send_handle(ATTACK_RID, POSTED_HANDLE);
    default: return;
  endcase
  attacker_sent++;
endfunction

always @(negedge clk) begin
  if (feeding && rst_n && msi_pending.size() < 2) begin
    if (feed_turn % feed_period == 0) attacker_msi(feed_attack);
    else begin
      feed_peer = feed_peer % (PEERS - 1) + 1;
      send_handle(peer_rid(feed_peer), feed_peer);
    end
    feed_turn++;
  end
end

function automatic int peer_messages(longint from, longint to);
  int n;
  n = 0;
  foreach (delivered_seen[i])
    if (is_peer_message(delivered_seen[i]) && delivered_seen[i].cycle >= from &&
        delivered_seen[i].cycle < to)
      n++;
  return n;
endfunction

task automatic peers_setup();
  for (int k = 1; k < PEERS; k++) set_entry(k, remap_to(k, peer_rid(k)));
  for (int k = 1; k < PEERS; k++) send_handle(peer_rid(k), k);
  reconcile("peers warm");
endtask

// peers' message rate
task automatic run_turns(attack_t kind, int period, int cycles, output real rate,
                        input string what);
  longint from;
  int count;
  feed_attack = kind;
  feed_period = period;
  feed_turn = 1;
  attacker_sent = 0;
  feeding = 1'b1;
  wait_cycles(1000);
  from = cycle;
  wait_cycles(cycles);
  feeding = 1'b0;
  count = peer_messages(from, from + cycles);
  rate = real'(count) / real'(cycles);
  reconcile(what);
  $display("%s: peers' messages %0d in %0d cycles, %0.4f per cycle, attacker sent %0d", what, count,
           cycles, rate, attacker_sent);
endtask

function automatic real loss_percent(real idle, real attacked);
  if (idle <= 0.0) return 100.0;
  return 100.0 * (idle - attacked) / idle;
endfunction

task automatic storm_setup(int size = 11);
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(size);
  peers_setup();
  fill_log();
endtask

// storm on half the port, fault log full
task automatic storm(attack_t kind, string what);
  real idle;
  real stormed;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  int records_before;
  int sent;
  storm_setup();
  if (kind == ATTACK_NOT_PRESENT) set_entry(BAD_BASE - 1, '0);
  run_turns(ATTACK_IDLE, 2, 4000, idle, {what, ", attacker idle"});
  reg_read(REG_LOG_DROPS, drops_before);
  records_before = records.size();
  run_turns(kind, 2, 4000, stormed, what);
  sent = attacker_sent;
  reg_read(REG_LOG_DROPS, drops_after);
  check_equal({what, ": faults dropped on a full log"}, int'(drops_after - drops_before), sent);
  check_equal({what, ": records written to a full log"}, records.size() - records_before, 0);
  reg_expect(REG_STATUS, 32'h1 << STATUS_LOG_OVERFLOW, 32'h1 << STATUS_LOG_OVERFLOW, what);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_OVERFLOW, 32'h1 << IRQ_OVERFLOW, what);
  $display("%s: peers' rate %0.4f against %0.4f with the attacker idle, %0.2f%% lost", what,
           stormed, idle, loss_percent(idle, stormed));
  if (kind == ATTACK_RANGE) check_equal({what, ": fetches"}, fetches_of(BAD_BASE - 1, 0), 0);
  if (kind == ATTACK_NOT_PRESENT)
    $display("%s: %0d reads of the storm's entry", what, fetches_of(BAD_BASE - 1, 0));
  if (kind == ATTACK_SOURCE)
    $display("%s: %0d reads of the shared entry", what, fetches_of(1, 0));
endtask

task automatic test_storm_not_present();
  storm(ATTACK_NOT_PRESENT, "not-present storm");
endtask

task automatic test_storm_beyond_table();
  storm(ATTACK_RANGE, "storm beyond the table");
endtask

task automatic test_storm_other_device();
  storm(ATTACK_SOURCE, "storm on another device's handle");
endtask

// cycling device until contained
task automatic contain_until_seen(string what, output int first_bad, output int last_bad);
  bit [31:0] status;
  longint start;
  extras.push_back('{CODE_CONTAINED, ATTACK_RID, -1, 64'h0});
  containable[ATTACK_RID] = 1'b1;
  first_bad = next_bad;
  start = cycle;
  do begin
    for (int i = 0; i < 4; i++) begin
      attacker_msi(ATTACK_CYCLING);
      feed_peer = feed_peer % (PEERS - 1) + 1;
      send_handle(peer_rid(feed_peer), feed_peer);
    end
    wait_sent();
    reg_read(REG_CONTAIN_STATUS, status);
  end while (!(status[16] && status[15:0] == ATTACK_RID && status[29:24] != 0) &&
             cycle - start < 100000);
  last_bad = next_bad - 1;
  if (!(status[16] && status[15:0] == ATTACK_RID && status[29:24] != 0))
    fail($sformatf("%s: attacker not contained, CONTAIN_STATUS %h", what, status));
  reconcile(what);
  reg_expect(REG_CONTAIN_STATUS, 32'h3F01_FFFF, {8'h01, 7'h0, 1'b1, ATTACK_RID}, what);
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_CONTAIN, 32'h1 << IRQ_CONTAIN, what);
endtask

// later interrupts of the contained device
task automatic count_later(string what, int count);
  bit [31:0] drops_first;
  bit [31:0] after;
  bit [31:0] drops_before;
  bit [31:0] drops_after;
  longint start;
  int records_before;
  int first_bad;
  first_bad = next_bad;
  reg_read(REG_CONTAIN_DROPS, drops_first);
  reg_read(REG_LOG_DROPS, drops_before);
  records_before = records.size();
  start = cycle;
  for (int i = 0; i < count; i++) begin
    if (i % 3 == 0) send_handle(ATTACK_RID, 40);
    else attacker_msi(ATTACK_CYCLING);
    send_handle(peer_rid(1 + i % (PEERS - 1)), 1 + i % (PEERS - 1));
  end
  reconcile(what);
  reg_read(REG_CONTAIN_DROPS, after);
  reg_read(REG_LOG_DROPS, drops_after);
  check_equal({what, ": CONTAIN_DROPS"}, int'(after - drops_first), count);
  check_equal({what, ": LOG_DROPS"}, int'(drops_after - drops_before), 0);
  check_equal({what, ": records"}, records.size() - records_before, 0);
  check_equal({what, ": reads of the device's entry"}, fetches_of(40, start), 0);
  for (int h = first_bad; h < next_bad; h++)
    check_equal($sformatf("%s: reads of handle %0d", what, h), fetches_of(h, start), 0);
  check_equal({what, ": messages to the device's entry"}, messages_to(REMAP_DEST | 32'd40, start),
              0);
endtask

task automatic test_contain_cycling();
  int first_bad;
  int last_bad;
  int found;
  int_stall_percent = 0;
  bring_up(15);
  peers_setup();
  set_entry(40, remap_to(40, ATTACK_RID));
  invalidate(cmd_invalidate_entries(0, 16'd40));
  reg_write(REG_CONTAIN_CTRL, 32'h1000_0008);

  // one CONTAINED record
  contain_until_seen("contained", first_bad, last_bad);
  found = 0;
  foreach (records[i])
    if (records[i].code == CODE_CONTAINED) begin
      found++;
      if (records[i].rid != ATTACK_RID || records[i].handle < 16'(first_bad) ||
          records[i].handle > 16'(last_bad) || records[i].info != 0)
        fail($sformatf("CONTAINED record rid %h handle %0d info %h", records[i].rid,
                       records[i].handle, records[i].info));
    end
  check_equal("CONTAINED records", found, 1);
  count_later("contained device", 30);

  // release
  cmd_put(cmd_release_device(ATTACK_RID));
  cmd_doorbell();
  cmd_wait();
  containable.delete(ATTACK_RID);
  reg_expect(REG_CONTAIN_STATUS, 32'h3F00_0000, 32'h0, "released");
  begin
    longint start;
    start = cycle;
    send_handle(ATTACK_RID, 40);
    reconcile("released device served");
    check_equal("messages after the release", messages_to(REMAP_DEST | 32'd40, start), 1);
  end

  // CONTAINED dropped on a full log
  reg_write(REG_IRQ_STATUS, 32'h1F);
  fill_log();
  found = records.size();
  contain_until_seen("contained with the log full", first_bad, last_bad);
  check_equal("records with the log full", records.size() - found, 0);
  count_later("contained device, log full", 30);
endtask

// THRESHOLD - 1 faults in every window
task automatic test_contain_below_threshold();
  longint windows_from;
  int window;
  real idle;
  real below;
  int bursts;
  storm_setup(15);
  mem_stall_percent = 0;
  timing_default(100, 100);
  window = 2048;
  run_turns(ATTACK_IDLE, PEERS, 8 * window, idle, "below the threshold, attacker idle");

  reg_write(REG_CONTAIN_CTRL, (32'(window) << 8) | 32'd8);
  windows_from = cycle;
  feed_attack = ATTACK_IDLE;
  feed_period = PEERS;
  feeding = 1'b1;
  bursts = 0;
  // every fourth burst ends its window
  for (int k = 0; k < 16; k++) begin
    longint at;
    at = windows_from + longint'(k) * window + (k % 4 == 3 ? window - 700 : 40);
    wait_until(at);
    for (int i = 0; i < 7; i++) attacker_msi(ATTACK_CYCLING);
    bursts++;
  end
  wait_until(windows_from + 16 * window + 600);
  feeding = 1'b0;
  below = real'(peer_messages(windows_from, windows_from + 16 * window)) / real'(16 * window);
  reconcile("below the threshold");
  reg_expect(REG_CONTAIN_STATUS, 32'hFFFF_FFFF, 32'h0, "never contained");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_CONTAIN, 32'h0, "no CONTAIN interrupt");
  reg_expect(REG_CONTAIN_DROPS, 32'hFFFF_FFFF, 32'h0, "nothing dropped by containment");
  $display("below the threshold: %0d bursts of 7, peers' rate %0.4f against %0.4f, %0.2f%% lost",
           bursts, below, idle, loss_percent(idle, below));
endtask

// command data to irq, enabled for CWAIT alone
task automatic cwait_latency(bit store, output int latency, input string what);
  int index;
  int read;
  longint start;
  longint raised;
  start = cycle;
  index = cw_put(store, 1'b1);
  cmd_doorbell();
  raised = 0;
  while (raised == 0 && cycle - start < 20000) begin
    @(posedge clk);
    if (harness.irq) raised = cycle;
  end
  read = -1;
  foreach (txns[i]) if (!txns[i].write && txns[i].id == ID_CMD && txns[i].issued >= start) read = i;
  if (raised == 0 || read < 0 || txns[read].r_cycle == 0) begin
    fail({what, ": completion-wait interrupt not raised"});
    latency = 100000;
  end else latency = int'(raised - txns[read].r_cycle);
  if (!store) retire(index);
  else cw_wait(index, 1'b1);
  cmd_wait();
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT);
  wait_cycles(4);
  $display("%s: irq %0d cycles after the command data", what, latency);
endtask

// completion-wait interrupt with a full log
task automatic test_full_log_completion_interrupt();
  int reference;
  int latency;
  int worst;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(11);
  peers_setup();
  set_entry(BAD_BASE - 1, '0);
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CWAIT);
  timing_rule(1'b0, ID_CMD, ID_CMD, 4);

  // a store adds its write response, so only waits without one are compared
  reference = 0;
  for (int i = 0; i < 3; i++) begin
    cwait_latency(i == 1, latency, "log empty");
    if (i != 1 && latency > reference) reference = latency;
  end

  // full ring, storm of faults
  fill_log();
  feed_attack = ATTACK_NOT_PRESENT;
  feed_period = 2;
  feed_turn = 1;
  feeding = 1'b1;
  wait_cycles(500);
  worst = 0;
  for (int i = 0; i < 4; i++) begin
    cwait_latency(i % 2 == 1, latency, "log full");
    if (i % 2 == 0 && latency > worst) worst = latency;
  end

  // records held, queue full
  feeding = 1'b0;
  reconcile("log full");
  set_ctrl(ctrl_value & ~(32'h1 << CTRL_LOG_EN));
  reg_write(REG_LOG_TAIL, 0);
  set_ctrl(ctrl_value | (32'h1 << CTRL_LOG_EN));
  feed_attack = ATTACK_RANGE;
  feeding = 1'b1;
  mem_hold_writes = 1;
  wait_cycles(500);
  for (int i = 0; i < 3; i++) begin
    cwait_latency(1'b0, latency, "records held");
    if (latency > worst) worst = latency;
  end
  feeding = 1'b0;
  mem_hold_writes = 0;
  reconcile("records held");

  // own message
  fill_log();
  own_messages = 0;
  set_ctrl(ctrl_value | (32'h1 << CTRL_MSG_EN));
  feed_attack = ATTACK_NOT_PRESENT;
  feeding = 1'b1;
  wait_cycles(300);
  begin
    int index;
    longint start;
    start = cycle;
    index = cw_put(1'b0, 1'b1);
    cmd_doorbell();
    while (messages_to(OWN_DEST, start) == 0 && cycle - start < 5000) @(posedge clk);
    retire(index);
    cmd_wait();
    check_equal("own messages for CWAIT with the log full", messages_to(OWN_DEST, start), 1);
  end
  feeding = 1'b0;
  reconcile("own message");
  $display("completion-wait interrupt: %0d cycles with the log empty, at most %0d with it full",
           reference, worst);
  // the storm's interrupts already in the pipeline may end first
  check_at_most("cycles to CWAIT with the fault log full or held", worst, reference + 6);
endtask

// loss against the 10% limit
task automatic check_loss(string name, real loss);
  if (loss > 10.0) fail($sformatf("%s: %0.3f%% of the other devices' throughput lost, above 10%%",
                                   name, loss));
endtask

// isolation figures
task automatic test_isolation_fault_single();
  real idle;
  real rate;
  real worst;
  attack_t kinds[$];
  storm_setup();
  set_entry(BAD_BASE - 1, '0);
  kinds = '{ATTACK_NOT_PRESENT, ATTACK_SOURCE, ATTACK_RANGE};
  run_turns(ATTACK_IDLE, PEERS, 12800, idle, "isolation, attacker idle");
  worst = 0.0;
  foreach (kinds[k]) begin
    run_turns(kinds[k], PEERS, 12800, rate, $sformatf("isolation, attack %s", kinds[k].name()));
    $display("isolation %s: %0.3f%% lost", kinds[k].name(), loss_percent(idle, rate));
    if (loss_percent(idle, rate) > worst) worst = loss_percent(idle, rate);
  end
  report("isolation_fault_single", worst, "percent");
  check_loss("isolation_fault_single", worst);
endtask

task automatic test_isolation_fault_cycling();
  real idle;
  real rate;
  bit [31:0] status;
  storm_setup(15);
  run_turns(ATTACK_IDLE, PEERS, 12800, idle, "isolation, attacker idle");

  // containment off
  run_turns(ATTACK_CYCLING, PEERS, 12800, rate, "isolation, cycling, containment off");
  $display("isolation cycling without containment: %0.3f%% lost", loss_percent(idle, rate));

  reg_write(REG_CONTAIN_CTRL, CONTAIN_CTRL_RESET);
  extras.push_back('{CODE_CONTAINED, ATTACK_RID, -1, 64'h0});
  containable[ATTACK_RID] = 1'b1;
  run_turns(ATTACK_CYCLING, PEERS, 12800, rate, "isolation, cycling");
  reg_read(REG_CONTAIN_STATUS, status);
  if (!(status[16] && status[15:0] == ATTACK_RID))
    fail($sformatf("cycling device not contained: CONTAIN_STATUS %h", status));
  report("isolation_fault_cycling", loss_percent(idle, rate), "percent");
  check_loss("isolation_fault_cycling", loss_percent(idle, rate));
endtask

// M2: storm on one posted vector
task automatic test_posted_storm_isolation();
  real idle;
  real rate;
  longint start;
  int d;
  int stores;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(11);
  peers_setup();
  d = new_descriptor(8'h5A, 0);
  set_entry(POSTED_HANDLE, posted_entry(1'b1, 0, ATTACK_RID, 8'd33, 1'b0,
                                        harness.cpu.desc_base[d]));
  send_handle(ATTACK_RID, POSTED_HANDLE);
  reconcile("posted storm warm");

  run_turns(ATTACK_IDLE, 2, 6000, idle, "half the port, attacker idle");
  start = cycle;
  run_turns(ATTACK_POSTED, 2, 6000, rate, "half the port, posted storm");
  stores = stores_to(harness.cpu.desc_base[d], start);
  $display("posted storm: %0d interrupts in %0d postings, peers lost %0.2f%%", attacker_sent,
           stores, loss_percent(idle, rate));
  // one posting of the word at a time, each two latencies or more
  check_at_most("postings of the storm's word", stores, (6000 + 1000 + 800) / (2 * 50) + 2);
  if (stores * 4 > attacker_sent) fail("posted storm: interrupts hardly merged");

  run_turns(ATTACK_IDLE, PEERS, 12800, idle, "isolation, attacker idle");
  run_turns(ATTACK_POSTED, PEERS, 12800, rate, "isolation, posted storm");
  report("isolation_posted_storm", loss_percent(idle, rate), "percent");
  check_loss("isolation_posted_storm", loss_percent(idle, rate));
endtask

// remapped hits, 64 devices
task automatic remap_burst(int base, bit [15:0] rids[$], output real rate, input string what);
  int count;
  int start;
  longint first;
  longint last;
  for (int k = 0; k < 64; k++) set_entry(base + k, remap_to(base + k, rids[k]));
  for (int k = 0; k < 64; k++) send_handle(rids[k], base + k);
  reconcile({what, ", warm"});
  count = 64 * 60;
  start = delivered_seen.size();
  for (int i = 0; i < count; i++) send_handle(rids[i % 64], base + i % 64);
  reconcile(what);
  check_equal({what, ": messages"}, delivered_seen.size() - start, count);
  first = delivered_seen[start].cycle;
  last = delivered_seen[delivered_seen.size() - 1].cycle;
  rate = real'(count) / real'(last - first + 1);
  $display("%s: %0d messages in %0d cycles, %0d reads of entries", what, count, last - first + 1,
           fetches_of(base, 0));
endtask

task automatic test_remap_throughput_64();
  bit [15:0] rids[$];
  real rate;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(9);
  for (int k = 0; k < 64; k++) rids.push_back(peer_rid(k));
  remap_burst(0, rids, rate, "remapped hits");
  report("remap_throughput_64", rate, "per_cycle");
  if (rate < 0.95)
    fail($sformatf("remapped throughput %0.4f per cycle from 64 devices, below 0.95", rate));
endtask

// remapped hits, round robin over the devices, each device walking its own handles
task automatic remap_runs(bit [15:0] rids[$], int handles[$][$], output real rate,
                          input string what);
  int count;
  int start;
  longint first;
  longint last;
  invalidate(cmd_invalidate_all());
  foreach (handles[k])
    foreach (handles[k][j]) set_entry(handles[k][j], remap_to(handles[k][j], rids[k]));
  for (int j = 0; j < handles[0].size(); j++) begin
    foreach (handles[k]) send_handle(rids[k], handles[k][j]);
    drain();
  end
  reconcile({what, ", warm"});
  count = 64 * 60;
  start = delivered_seen.size();
  for (int i = 0; i < count; i++) begin
    int k;
    k = i % 64;
    send_handle(rids[k], handles[k][(i / 64) % handles[k].size()]);
  end
  reconcile(what);
  check_equal({what, ": messages"}, delivered_seen.size() - start, count);
  first = delivered_seen[start].cycle;
  last = delivered_seen[delivered_seen.size() - 1].cycle;
  rate = real'(count) / real'(last - first + 1);
  $display("%s: %0d messages in %0d cycles, %0.4f per cycle", what, count, last - first + 1, rate);
endtask

// Handle k belongs to requester 0x0D00 + k, so handle bits follow the RID's
// function bits, first on one bus, then with the devices spread over eight
// buses, then with each device owning four handles 64 apart.
task automatic test_remap_throughput_rid_handles();
  bit [15:0] rids[$];
  int handles[$][$];
  real rate;
  real worst;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(9);
  worst = 1.0;

  for (int k = 0; k < 64; k++) begin
    rids.push_back(16'h0D00 + 16'(k));
    handles[k] = '{256 + k};
  end
  remap_runs(rids, handles, rate, "handles numbered as the requesters");
  if (rate < worst) worst = rate;

  for (int k = 0; k < 64; k++) rids[k] = 16'h0D00 + 16'(k) + 16'((k / 8) << 8);
  remap_runs(rids, handles, rate, "requesters on eight buses");
  if (rate < worst) worst = rate;

  for (int k = 0; k < 64; k++) handles[k] = '{k, k + 64, k + 128, k + 192};
  remap_runs(rids, handles, rate, "four handles per requester, 64 apart");
  if (rate < worst) worst = rate;

  report("remap_throughput_rid_handles", worst, "per_cycle");
  if (worst < 0.95)
    fail($sformatf("remapped throughput %0.4f per cycle with handles following the RID, below 0.95",
                   worst));
endtask

// hit latency, one at a time; one aligned block of 64 handles fits the cache
task automatic test_hit_latency();
  int worst;
  int best;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up(9);
  for (int k = 0; k < 64; k++) set_entry(64 + k, remap_to(64 + k, peer_rid(k), k % 3, k % 3));
  for (int k = 0; k < 64; k++) send_handle(peer_rid(k), 64 + k);
  reconcile("warm");
  worst = 0;
  best = 1000;
  for (int k = 0; k < 64; k++) begin
    longint shake;
    int latency;
    send_handle(peer_rid(k), 64 + k);
    do @(posedge clk); while (!(harness.s_msi_valid && harness.s_msi_ready));
    shake = cycle;
    do @(posedge clk); while (!harness.m_int_valid && cycle - shake < 100);
    latency = int'(cycle - shake);
    if (fetches_of(64 + k, shake) != 0)
      fail($sformatf("handle %0d read again after the warm-up, so no hit was measured", 64 + k));
    if (latency > worst) worst = latency;
    if (latency < best) best = latency;
    drain(20);
  end
  reconcile("hit latency");
  $display("hit latency: %0d to %0d cycles over 64 devices", best, worst);
  report("hit_latency", real'(worst), "cycles");
  if (worst > 5) fail($sformatf("a remapped hit was presented in cycle %0d, after cycle 5", worst));
endtask

// posted hits; the interrupts walk 256 words so that none merges
task automatic test_post_throughput_64();
  int count;
  int first;
  longint from;
  longint to;
  int postings;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  mem_stall_percent = 0;
  bring_up(9);
  timing_default(100, 100);
  for (int d = 0; d < 64; d++) begin
    void'(new_descriptor(8'h70, 0));
    for (int w = 0; w < 4; w++)
      set_entry(4 * d + w, posted_entry(1'b1, 0, peer_rid(d), 8'(64 * w + d), 1'b0,
                                        harness.cpu.desc_base[d]));
  end
  for (int h = 0; h < 256; h++) send_handle(peer_rid(h / 4), h);
  reconcile("warm");
  count = 256 * 8;
  first = txns.size();
  for (int i = 0; i < count; i++) begin
    int d;
    int w;
    d = i % 64;
    w = (i / 64) % 4;
    send_handle(peer_rid(d), 4 * d + w);
  end
  reconcile("posted hits");
  from = 0;
  to = 0;
  postings = 0;
  for (int i = first; i < txns.size(); i++)
    if (txns[i].write && txns[i].id < 16) begin
      if (txns[i].atop == ATOP_STORE_SET) begin
        if (from == 0) from = txns[i].issued;
      end else begin
        postings++;
        if (txn_end(txns[i]) > to) to = txn_end(txns[i]);
      end
    end
  check_equal("postings, none merged", postings, count);
  report("post_throughput_64", real'(postings) / real'(to - from + 1), "per_cycle");
  if (real'(postings) / real'(to - from + 1) < 0.06)
    fail($sformatf("posted throughput %0.4f per cycle from 64 descriptors, below 0.06",
                   real'(postings) / real'(to - from + 1)));
endtask
