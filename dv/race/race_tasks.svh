// reset and register set-up

int cmd_entries;
int cmd_tail;
int evt_entries;
int evt_head;
int store_serial;
int waits_posted;
event_t ring_events[$];

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic reg_write(bit [11:0] address, bit [31:0] data);
  apb.write(address, data);
endtask

task automatic reg_read(bit [11:0] address, output bit [31:0] data);
  apb.read(address, data);
endtask

task automatic reg_expect(bit [11:0] address, bit [31:0] mask, bit [31:0] value, string what);
  bit [31:0] data;
  apb.read(address, data);
  if ((data & mask) != value)
    fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, address, data,
                   value, mask));
endtask

task automatic start_block(int dt_entries, int cmd_log = 8, int evt_log = 15);
  rst_n <= 1'b0;
  repeat (10) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
  board_reset();
  store_serial = 0;
  waits_posted = 0;
  ring_events.delete();

  dt_base = DT_BASE;
  dt_size = dt_entries;
  reg_write(`SK_REG_DT_BASE_LO, DT_BASE[31:0]);
  reg_write(`SK_REG_DT_BASE_HI, 32'(DT_BASE[51:32]));
  reg_write(`SK_REG_DT_SIZE, dt_entries);

  cmd_entries = 1 << cmd_log;
  evt_entries = 1 << evt_log;
  cmd_tail = 0;
  evt_head = 0;
  reg_write(`SK_REG_CMD_BASE_LO, CMD_BASE[31:0]);
  reg_write(`SK_REG_CMD_BASE_HI, 32'(CMD_BASE[51:32]));
  reg_write(`SK_REG_CMD_SIZE, cmd_log);
  reg_write(`SK_REG_EVT_BASE_LO, EVT_BASE[31:0]);
  reg_write(`SK_REG_EVT_BASE_HI, 32'(EVT_BASE[51:32]));
  reg_write(`SK_REG_EVT_SIZE, evt_log);

  // containment would turn deliberate faults into CONTAINED answers
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  reg_write(`SK_REG_CTRL, (1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
  translate_enable = 1'b1;
endtask

// commands

function automatic bit [127:0] cmd_inv_device(bit [15:0] rid);
  bit [127:0] c;
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_INV_DEVICE;
  c[`SK_CMD_RID_HI:`SK_CMD_RID_LO] = rid;
  return c;
endfunction

function automatic bit [127:0] cmd_inv_pages(bit [15:0] domain, bit stage2, bit all_pasid,
                                             bit [19:0] pasid, bit all_addr, bit [63:0] address,
                                             int size);
  bit [127:0] c;
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_INV_PAGES;
  c[`SK_CMD_STAGE2] = stage2;
  c[`SK_CMD_ALL_PASID] = all_pasid && !stage2;
  c[`SK_CMD_ALL_ADDR] = all_addr;
  c[`SK_CMD_DOM_HI:`SK_CMD_DOM_LO] = domain;
  if (!all_pasid && !stage2) c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO] = pasid;
  if (!all_addr) begin
    c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = size;
    c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO] = address[63:12];
  end
  return c;
endfunction

function automatic bit [127:0] cmd_inv_iotlb(bit [15:0] rid, bit all_addr, bit [63:0] address,
                                             int size);
  bit [127:0] c;
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_INV_IOTLB;
  c[`SK_CMD_ALL_ADDR] = all_addr;
  c[`SK_CMD_RID_HI:`SK_CMD_RID_LO] = rid;
  if (!all_addr) begin
    c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = size;
    c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO] = address[63:12];
  end
  return c;
endfunction

// every completion wait stores to its own flag word, which names it on the bus
function automatic bit [127:0] cmd_wait();
  bit [127:0] c;
  bit [51:0] address;
  address = FLAG_BASE + 52'(store_serial * 4);
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_COMPLETION_WAIT;
  c[`SK_CMD_CW_STORE] = 1'b1;
  c[`SK_CMD_CW_DATA_HI:`SK_CMD_CW_DATA_LO] = 32'hc0de_0000 + store_serial;
  c[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO] = address[51:2];
  store_serial++;
  return c;
endfunction

// writes the commands to the ring and moves the tail once
task automatic cmd_post(bit [127:0] commands[$]);
  foreach (commands[i]) begin
    bit [51:0] address;
    address = CMD_BASE + 52'(cmd_tail * 16);
    mem[address[51:4]] = commands[i];
    cmd_tail = (cmd_tail + 1) % cmd_entries;
    if (commands[i][3:0] == `SK_OPC_COMPLETION_WAIT) begin
      wait_t w;
      w.address = {commands[i][`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO], 2'b00};
      w.cover_gen = gen_count;
      w.posted = cycle;
      w.store_cycle = -1;
      w.done = 1'b0;
      waits.push_back(w);
      waits_posted++;
    end
  end
  reg_write(`SK_REG_CMD_TAIL, cmd_tail * 16);
endtask

// an invalidation list followed by a completion wait
task automatic cmd_then_wait(bit [127:0] commands[$]);
  commands.push_back(cmd_wait());
  cmd_post(commands);
endtask

task automatic wait_completions(int limit = 200000);
  bit [31:0] count;
  longint start;
  start = cycle;
  forever begin
    reg_read(`SK_REG_CW_STATUS, count);
    if (count == waits_posted) break;
    if (cycle - start > limit) begin
      $fatal(1, "completion waits: %0d of %0d done after %0d cycles", count, waits_posted, limit);
    end
    wait_cycles(16);
  end
  foreach (waits[i])
  if (!waits[i].done) fail($sformatf("completion wait %0d finished without its store", i));
endtask

task automatic wait_responses(int limit = 200000);
  harness.rc.wait_responses(limit);
endtask

task automatic wait_idle(int limit = 200000);
  harness.rc.wait_idle(limit);
endtask

task automatic send(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va, int len,
                    bit write, int kind);
  harness.rc.send(rid, pasid_valid, pasid, va, len, write, kind);
endtask

task automatic read_page(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va);
  harness.rc.send(rid, pasid_valid, pasid, va, 8, 1'b0, `SK_KIND_UNTRANSLATED);
endtask

// the serial number that the next request accepted will get
function automatic int next_serial();
  return records.size() + harness.rc.pending.size();
endfunction

task automatic wait_accepted(int serial, int limit = 100000);
  longint start;
  start = cycle;
  while (records.size() <= serial) begin
    if (cycle - start > limit) $fatal(1, "request %0d not accepted after %0d cycles", serial, limit);
    @(posedge clk);
  end
endtask

task automatic wait_answered(int serial, int limit = 100000);
  longint start;
  wait_accepted(serial, limit);
  start = cycle;
  while (!records[serial].answered) begin
    if (cycle - start > limit) $fatal(1, "request %0d not answered after %0d cycles", serial, limit);
    @(posedge clk);
  end
endtask

// every request of the list answered, with status 0
task automatic expect_answered_ok(int serials[$], string what);
  foreach (serials[i])
    if (!records[serials[i]].answered || records[serials[i]].status)
      fail($sformatf(
           "%s: request %0d answered %0d status %0d",
           what,
           serials[i],
           records[serials[i]].answered,
           records[serials[i]].status
           ));
endtask

// reads of walker or context ids after a cycle, optionally of one line
function automatic int reads_since(longint since, int id_low, int id_high, bit [51:0] address = '1);
  int count;
  count = 0;
  for (int i = mem_log.size() - 1; i >= 0 && mem_log[i].cycle >= since; i--) begin
    if (mem_log[i].write || mem_log[i].id < id_low || mem_log[i].id > id_high) continue;
    if (address != '1 && mem_log[i].addr[51:6] != address[51:6]) continue;
    if (address != '1 && (address[5:4] < mem_log[i].addr[5:4] ||
                          address[5:4] > mem_log[i].addr[5:4] + mem_log[i].len - 1))
      continue;
    count++;
  end
  return count;
endfunction

function automatic int table_reads_since(longint since, bit [51:0] address = '1);
  return reads_since(since, 0, 7, address);
endfunction

// event ring

task automatic drain_events();
  bit [31:0] tail;
  reg_read(`SK_REG_EVT_TAIL, tail);
  while (evt_head * 16 != tail) begin
    bit [51:0] address;
    address = EVT_BASE + 52'(evt_head * 16);
    ring_events.push_back(decode_event(read_line(address)));
    evt_head = (evt_head + 1) % evt_entries;
  end
  reg_write(`SK_REG_EVT_HEAD, evt_head * 16);
endtask

task automatic settle_events(int quiet = 2000);
  int idle;
  idle = 0;
  while (idle < quiet) begin
    int count;
    count = ring_events.size();
    drain_events();
    if (ring_events.size() == count) idle += 500;
    else idle = 0;
    wait_cycles(500);
  end
endtask

function automatic bit [127:0] event_key(event_t v);
  return {v.kind, v.rid, v.pasid_valid, v.pasid, v.addr[63:12]};
endfunction

// Each expected occurrence lists the events it may log. Records merge by key,
// so counts are compared per key between what must and what may appear.
task automatic check_events();
  int required[bit [127:0]];
  int possible[bit [127:0]];
  int seen[bit [127:0]];
  bit [31:0] dropped;
  reg_read(`SK_REG_DROP_COUNT, dropped);
  foreach (expected[i]) begin
    bit [127:0] keys[$];
    foreach (expected[i].options[j]) begin
      bit [127:0] key;
      bit known;
      key = event_key(expected[i].options[j]);
      known = 1'b0;
      foreach (keys[k]) if (keys[k] == key) known = 1'b1;
      if (!known) keys.push_back(key);
    end
    foreach (keys[k]) possible[keys[k]]++;
    if (keys.size() == 1 && !expected[i].optional) required[keys[0]]++;
  end
  foreach (ring_events[i]) begin
    bit [127:0] key;
    bit match;
    key = event_key(ring_events[i]);
    match = 1'b0;
    foreach (expected[j])
    foreach (expected[j].options[k])
    if (event_key(
            expected[j].options[k]
        ) == key && expected[j].options[k].reason == ring_events[i].reason &&
        expected[j].options[k].write == ring_events[i].write &&
        expected[j].options[k].addr == ring_events[i].addr)
      match = 1'b1;
    if (!match) fail($sformatf("event not expected: %s", event_text(ring_events[i])));
    if (ring_events[i].count == 0) fail($sformatf("event count 0: %s", event_text(ring_events[i])));
    seen[key] += ring_events[i].count;
  end
  foreach (seen[key])
  if (!possible.exists(key) || seen[key] > possible[key])
    fail($sformatf("event key %h: %0d occurrences in the ring, at most %0d expected", key,
                   seen[key], possible.exists(key) ? possible[key] : 0));
  if (dropped == 0)
    foreach (required[key])
    if (!seen.exists(key) || seen[key] < required[key])
      fail($sformatf("event key %h: %0d occurrences expected, %0d in the ring", key, required[key],
                     seen.exists(key) ? seen[key] : 0));
  $display("events: %0d expected occurrences, %0d records, %0d dropped", expected.size(),
           ring_events.size(), dropped);
endtask

// end of every test: all answered and released, waits done, events checked
task automatic finish_test();
  bit [127:0] commands[$];
  cmd_then_wait(commands);
  wait_idle();
  wait_completions();
  foreach (book_busy[i]) if (book_busy[i]) fail($sformatf("tag %0d never answered", i));
  settle_events();
  check_events();
  $display("requests %0d, old mappings seen %0d, completion waits %0d", records.size(),
           stale_responses, waits_posted);
endtask

// device entries and tables

function automatic dte_t stage2_dte(bit [15:0] domain, bit [51:0] root, int depth, bit r = 1,
                                    bit w = 1, bit ats = 1);
  dte_t d;
  d = '{default: 0};
  d.valid = 1'b1;
  d.mode = `SK_MODE_S2;
  d.r = r;
  d.w = w;
  d.ats = ats;
  d.domain = domain;
  d.s2_root = root;
  d.s2_depth = depth;
  return d;
endfunction

function automatic void map4k(bit [51:0] root, int depth, bit [63:0] va, bit [51:0] pa, bit r = 1,
                              bit w = 1);
  if (!map_page(1'b0, 52'h0, 0, root, depth, va, pa, 1, r, w, 0))
    $fatal(1, "could not map %h under root %h", va, root);
endfunction

// address of the entry that a stage-2 walk of va reads at a level
function automatic bit [51:0] entry_at(bit [51:0] root, int depth, bit [63:0] va, int level);
  walk_entries.delete();
  void'(walk_stage(1'b1, 1'b0, root, depth, va, 52'h0, 0));
  if (depth - level >= walk_entries.size()) return '1;
  return walk_entries[depth-level];
endfunction

function automatic bit [51:0] leaf_entry(bit [51:0] root, int depth, bit [63:0] va);
  walk_entries.delete();
  void'(walk_stage(1'b1, 1'b0, root, depth, va, 52'h0, 0));
  return walk_entries[walk_entries.size()-1];
endfunction
