// reset and register set-up

int cmd_entries;
int cmd_tail;
int evt_entries;
int evt_head;
bit [31:0] ctrl_value;
event_t ring_events[$];
int cw_expected;

task automatic apply_reset(int cycles = 10);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

// Call in the time step that drives rst_n high. Cycle 1 is the first in which
// rst_n is high, and each cycle is sampled at the edge that ends it.
task automatic expect_req_ready_second_cycle();
  longint start;
  start = cycle;
  do @(posedge clk); while (!s_req_ready && cycle - start < 10);
  if (cycle - start != 2)
    fail($sformatf("s_req_ready first high in cycle %0d after reset, expected cycle 2",
                   cycle - start));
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
    fail($sformatf(
         "%s: register %h reads %h, expected %h under mask %h", what, address, data, value, mask));
endtask

task automatic set_ctrl(bit [31:0] value);
  ctrl_value = value;
  reg_write(`SK_REG_CTRL, value);
  translate_enable = value[`SK_CTRL_TE];
endtask

task automatic setup_device_table(int size);
  dt_base = DT_BASE;
  dt_size = size;
  reg_write(`SK_REG_DT_BASE_LO, DT_BASE[31:0]);
  reg_write(`SK_REG_DT_BASE_HI, 32'(DT_BASE[51:32]));
  reg_write(`SK_REG_DT_SIZE, size);
endtask

task automatic setup_rings(int cmd_log = 8, int evt_log = 8);
  cmd_entries = 1 << cmd_log;
  evt_entries = 1 << evt_log;
  cmd_tail = 0;
  evt_head = 0;
  reg_write(`SK_REG_CMD_BASE_LO, CMD_BASE[31:0]);
  reg_write(`SK_REG_CMD_BASE_HI, 32'(CMD_BASE[51:32]));
  reg_write(`SK_REG_CMD_SIZE, cmd_log);
  reg_write(`SK_REG_CMD_HEAD, 0);
  reg_write(`SK_REG_CMD_TAIL, 0);
  reg_write(`SK_REG_EVT_BASE_LO, EVT_BASE[31:0]);
  reg_write(`SK_REG_EVT_BASE_HI, 32'(EVT_BASE[51:32]));
  reg_write(`SK_REG_EVT_SIZE, evt_log);
  reg_write(`SK_REG_EVT_HEAD, 0);
  reg_write(`SK_REG_EVT_TAIL, 0);
endtask

// the usual start of a test: reset, tables, rings, translation on
task automatic start_block(int dt_entries, int cmd_log = 8, int evt_log = 8);
  apply_reset();
  setup_device_table(dt_entries);
  setup_rings(cmd_log, evt_log);
  set_ctrl((1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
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
  c[`SK_CMD_ALL_PASID] = all_pasid;
  c[`SK_CMD_ALL_ADDR] = all_addr;
  c[`SK_CMD_DOM_HI:`SK_CMD_DOM_LO] = domain;
  if (!all_pasid) c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO] = pasid;
  if (!all_addr) begin
    c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = size;
    c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO] = address[63:12];
  end
  return c;
endfunction

function automatic bit [127:0] cmd_inv_iotlb(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid,
                                             bit all_addr, bit [63:0] address, int size);
  bit [127:0] c;
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_INV_IOTLB;
  c[`SK_CMD_PASID_V] = pasid_valid;
  c[`SK_CMD_ALL_ADDR] = all_addr;
  c[`SK_CMD_RID_HI:`SK_CMD_RID_LO] = rid;
  if (pasid_valid) c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO] = pasid;
  if (!all_addr) begin
    c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = size;
    c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO] = address[63:12];
  end
  return c;
endfunction

function automatic bit [127:0] cmd_completion_wait(bit store, bit interrupt, bit [31:0] data,
                                                   bit [51:0] address);
  bit [127:0] c;
  c = '0;
  c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_COMPLETION_WAIT;
  c[`SK_CMD_CW_STORE] = store;
  c[`SK_CMD_CW_IRQ] = interrupt;
  c[`SK_CMD_CW_DATA_HI:`SK_CMD_CW_DATA_LO] = data;
  if (store) c[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO] = address[51:2];
  return c;
endfunction

// writes the commands to the ring, then moves the tail once
task automatic cmd_post(bit [127:0] commands[$]);
  foreach (commands[i]) begin
    bit [51:0] address;
    address = CMD_BASE + 52'(cmd_tail * 16);
    mem[address[51:4]] = commands[i];
    cmd_tail = (cmd_tail + 1) % cmd_entries;
    if (commands[i][3:0] == `SK_OPC_COMPLETION_WAIT) cw_expected++;
  end
  reg_write(`SK_REG_CMD_TAIL, cmd_tail * 16);
endtask

task automatic cmd_one(bit [127:0] command);
  bit [127:0] commands[$];
  commands.push_back(command);
  cmd_post(commands);
endtask

// polls the completion-wait count until every posted wait has finished
task automatic wait_completions(int limit = 100000);
  bit [31:0] count;
  int waited;
  waited = 0;
  do begin
    reg_read(`SK_REG_CW_STATUS, count);
    waited += 8;
    if (waited > limit) begin
      fail($sformatf("completion waits: %0d of %0d done after %0d cycles", count, cw_expected, limit
           ));
      return;
    end
    if (count < cw_expected) wait_cycles(20);
  end while (count < cw_expected);
endtask

task automatic wait_cmd_idle(int limit = 100000);
  bit [31:0] head;
  int waited;
  waited = 0;
  do begin
    reg_read(`SK_REG_CMD_HEAD, head);
    if (head != cmd_tail * 16) wait_cycles(20);
    waited += 28;
    if (waited > limit) begin
      fail($sformatf("command ring: head %h, tail %h after %0d cycles", head, cmd_tail * 16, limit
           ));
      return;
    end
  end while (head != cmd_tail * 16);
endtask

// event ring reader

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

// reads the ring until no record has arrived for a while
task automatic settle_events(int quiet = 3000);
  int idle;
  idle = 0;
  while (idle < quiet) begin
    int records;
    records = ring_events.size();
    drain_events();
    if (ring_events.size() == records) idle += 500;
    else idle = 0;
    wait_cycles(500);
  end
endtask

// Compares the ring with the events the model expects. Merging folds
// occurrences of one key into a single record, so counts are summed per key.
task automatic check_events(int dropped = 0);
  int expected[bit [127:0]];
  int seen[bit [127:0]];
  int expected_total;
  int seen_total;
  expected_total = 0;
  seen_total = 0;
  foreach (harness.rc.expected_events[i]) begin
    expected[merge_key(harness.rc.expected_events[i])]++;
    expected_total++;
  end
  foreach (ring_events[i]) begin
    bit [127:0] key;
    bit match;
    key = merge_key(ring_events[i]);
    if (!expected.exists(key)) begin
      fail($sformatf("unexpected event: %s", event_text(ring_events[i])));
      continue;
    end
    match = 1'b0;
    foreach (harness.rc.expected_events[j])
    if (merge_key(
            harness.rc.expected_events[j]
        ) == key && harness.rc.expected_events[j].reason == ring_events[i].reason &&
            harness.rc.expected_events[j].write == ring_events[i].write &&
            harness.rc.expected_events[j].addr == ring_events[i].addr)
      match = 1'b1;
    if (!match)
      fail($sformatf("event fields differ from every occurrence: %s", event_text(ring_events[i])));
    if (ring_events[i].count == 0) fail($sformatf("event count 0: %s", event_text(ring_events[i])));
    seen[key] += ring_events[i].count;
    seen_total += ring_events[i].count;
  end
  if (dropped == 0) begin
    foreach (expected[key]) begin
      if (!seen.exists(key) || seen[key] != expected[key])
        fail($sformatf(
             "event key %h: %0d occurrences expected, %0d in the ring",
             key,
             expected[key],
             seen.exists(
                 key
             ) ? seen[key] : 0
             ));
    end
  end else if (seen_total + dropped != expected_total) begin
    fail(
        $sformatf(
        "events: %0d in the ring and %0d dropped, %0d expected", seen_total, dropped, expected_total
        ));
  end
  $display("events: %0d expected occurrences, %0d records in the ring", expected_total,
           ring_events.size());
endtask

// device entries

task automatic write_device(bit [15:0] rid, dte_t d);
  write_dte(rid, d);
endtask
