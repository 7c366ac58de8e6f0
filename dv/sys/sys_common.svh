// set-up, register access with strobes, event checks

task automatic set_watchdog(int cycles);
  if (!$test$plusargs("watchdog=")) watchdog_cycles = cycles;
endtask

task automatic sys_start(int dt_entries, int cmd_log = 8, int evt_log = 8);
  harness.rc.check_enable = 1'b0;
  start_block(dt_entries, cmd_log, evt_log);
endtask

task automatic apb_access(bit write, bit [11:0] address, bit [31:0] data_in, bit [3:0] strobe,
                          output bit [31:0] data_out, output bit error);
  apb.transfer_strobed(write, address, data_in, strobe, data_out, error);
endtask

task automatic reg_value(bit [11:0] address, output bit [31:0] data);
  bit error;
  apb_access(1'b0, address, 32'h0, 4'h0, data, error);
  if (error) fail($sformatf("apb read %h: unexpected pslverr", address));
endtask

function automatic event_t command_event(bit [3:0] kind, bit [7:0] reason, int offset);
  event_t e;
  e = '{default: 0};
  e.kind = kind;
  e.reason = reason;
  e.count = 1;
  e.addr = 64'(offset);
  return e;
endfunction

function automatic event_t timeout_event(atsi_seen_t a);
  event_t e;
  e = '{default: 0};
  e.kind = `SK_EVT_IOTLB_INV_TIMEOUT;
  e.rid = a.rid;
  e.pasid = a.pasid_valid ? a.pasid : 20'h0;
  e.pasid_valid = a.pasid_valid;
  e.count = 1;
  e.addr = a.addr;
  return e;
endfunction

// Compares the ring with the expected events, summing merged counts per key.
// CONTAINED may stand in for a page fault of a requester that could be contained.
task automatic sys_check_events(int dropped = 0);
  int expected[bit [127:0]];
  int seen[bit [127:0]];
  int expected_total;
  int seen_total;
  expected_total = 0;
  seen_total = 0;
  contained_events = 0;
  foreach (sys_events[i]) begin
    expected[merge_key(sys_events[i])]++;
    expected_total++;
  end
  foreach (ring_events[i]) begin
    bit [127:0] key;
    bit match;
    bit contained;
    key = merge_key(ring_events[i]);
    contained = ring_events[i].kind == `SK_EVT_IO_PAGE_FAULT &&
        ring_events[i].reason == `SK_PF_CONTAINED;
    if (contained) contained_events++;
    if (!expected.exists(key)) begin
      fail($sformatf("unexpected event: %s", event_text(ring_events[i])));
      continue;
    end
    match = 1'b0;
    foreach (sys_events[j])
    if (merge_key(
            sys_events[j]
        ) == key && sys_events[j].write == ring_events[i].write &&
            sys_events[j].addr == ring_events[i].addr &&
            (sys_events[j].reason == ring_events[i].reason || (contained && was_containable.exists(
            ring_events[i].rid
        ))))
      match = 1'b1;
    if (!match)
      fail($sformatf("event fields differ from every occurrence: %s", event_text(ring_events[i])));
    if (ring_events[i].count == 0) fail($sformatf("event count 0: %s", event_text(ring_events[i])));
    seen[key] += ring_events[i].count;
    seen_total += ring_events[i].count;
  end
  if (dropped == 0) begin
    foreach (expected[key])
    if (!seen.exists(key) || seen[key] != expected[key])
      fail($sformatf(
           "event key %h: %0d occurrences expected, %0d in the ring",
           key,
           expected[key],
           seen.exists(
               key
           ) ? seen[key] : 0
           ));
    foreach (seen[key])
    if (!expected.exists(key))
      fail($sformatf("event key %h: %0d occurrences, none expected", key, seen[key]));
  end else if (seen_total + dropped != expected_total) begin
    fail(
        $sformatf(
        "events: %0d in the ring and %0d dropped, %0d expected", seen_total, dropped, expected_total
        ));
  end
  $display("events: %0d expected occurrences, %0d records in the ring, %0d dropped",
           expected_total, ring_events.size(), dropped);
endtask

task automatic sys_finish();
  bit [31:0] dropped;
  harness.rc.wait_idle();
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  sys_check_events(dropped);
  $display("requests %0d, responses %0d, aborts %0d", requests_seen, responses_seen,
           harness.rc.aborts);
endtask

// one request on its own, waiting for its response
task automatic single(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va, int len,
                      bit write, int kind);
  harness.rc.send(rid, pasid_valid, pasid, va, len, write, kind);
  harness.rc.wait_responses();
endtask

function automatic dte_t plain_dte(int mode, bit r, bit w, bit ats, bit [15:0] domain);
  dte_t d;
  d = '{default: 0};
  d.valid = 1'b1;
  d.mode = mode;
  d.r = r;
  d.w = w;
  d.ats = ats;
  d.domain = domain;
  return d;
endfunction

// completion wait with a store, waiting for the count to move
task automatic fence(bit [31:0] data = 32'h0, bit [51:0] address = FLAG_BASE);
  cmd_one(cmd_completion_wait(1'b1, 1'b0, data, address));
  wait_completions();
endtask

// index of the first write on an id at or after a cycle, -1 if none
function automatic int find_write(int id, longint from_cycle = 0, bit [51:0] address = '1);
  foreach (axi_writes[i])
  if (axi_writes[i].id == id && axi_writes[i].aw_cycle >= from_cycle &&
        (address == '1 || axi_writes[i].addr == address))
    return i;
  return -1;
endfunction

function automatic int count_writes(int id, longint from_cycle = 0, longint to_cycle = -1);
  int n;
  n = 0;
  foreach (axi_writes[i])
  if (axi_writes[i].id == id && axi_writes[i].aw_cycle >= from_cycle &&
        (to_cycle < 0 || axi_writes[i].aw_cycle < to_cycle))
    n++;
  return n;
endfunction

task automatic post_pair(bit [127:0] first, bit [127:0] second);
  bit [127:0] batch[$];
  batch.push_back(first);
  batch.push_back(second);
  cmd_post(batch);
endtask
