// merging of repeated events in the event queue

localparam bit [63:0] MERGE_PAGE = 64'h10_0000_0000;

function automatic event_t merge_record(bit [3:0] kind, bit [7:0] reason, bit [15:0] rid,
                                        bit pasid_valid, bit [19:0] pasid, bit write, int count,
                                        bit [63:0] addr);
  event_t e;
  e.kind = kind;
  e.reason = reason;
  e.rid = rid;
  e.pasid_valid = pasid_valid;
  e.pasid = pasid;
  e.write = write;
  e.count = 8'(count);
  e.addr = addr;
  return e;
endfunction

function automatic bit same_event(event_t a, event_t b);
  return a.kind == b.kind && a.reason == b.reason && a.rid == b.rid &&
      a.pasid_valid == b.pasid_valid && a.pasid == b.pasid && a.write == b.write &&
      a.count == b.count && a.addr == b.addr;
endfunction

// records from an index of ring_events on, against an expected list
task automatic expect_records(string what, int from, event_t expected[$]);
  if (ring_events.size() - from != expected.size())
    fail($sformatf("%s: %0d records, %0d expected", what, ring_events.size() - from,
                   expected.size()));
  foreach (expected[i]) begin
    if (from + i >= ring_events.size()) break;
    if (!same_event(ring_events[from+i], expected[i]))
      fail($sformatf("%s: record %0d is %s, expected %s", what, i, event_text(ring_events[from+i]),
                     event_text(expected[i])));
  end
endtask

// occurrences and records since two marks, through the model's matching rule
task automatic expect_merge_rule(string what, int occurrence_from, int record_from,
                                 int dropped_expected, output int merged);
  event_t occurrences[$];
  event_t records[$];
  string problem;
  int dropped;
  for (int i = occurrence_from; i < sys_events.size(); i++) occurrences.push_back(sys_events[i]);
  for (int i = record_from; i < ring_events.size(); i++) records.push_back(ring_events[i]);
  problem = merge_match(occurrences, records, dropped, merged);
  if (problem != "") fail($sformatf("%s: %s", what, problem));
  else if (dropped != dropped_expected)
    fail($sformatf("%s: %0d occurrences without a record, DROP_COUNT says %0d", what, dropped,
                   dropped_expected));
  $display("%s: %0d occurrences, %0d records, %0d merged, %0d dropped", what, occurrences.size(),
           records.size(), merged, dropped);
endtask

task automatic wait_status(bit [31:0] mask, bit [31:0] value, string what, int limit = 5000);
  bit [31:0] data;
  int waited;
  waited = 0;
  forever begin
    reg_value(`SK_REG_STATUS, data);
    if ((data & mask) == value) return;
    if (waited > limit) begin
      fail($sformatf("%s: STATUS %h after %0d cycles", what, data, waited));
      return;
    end
    wait_cycles(10);
    waited += 14;
  end
endtask

// The next record write fails, which stops writing with the record queued.
// From then on no record is being written, so every merge is certain.
task automatic stop_writing(output bit [31:0] tail);
  settle_events();
  reg_value(`SK_REG_EVT_TAIL, tail);
  error_line[(EVT_BASE+52'(tail))>>4] = 1'b1;
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW);
  reg_write(`SK_REG_DROP_COUNT, 0);
endtask

task automatic resume_writing(bit [31:0] tail, output int from);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, tail, "tail while writing is stopped");
  expect_reg(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_EVENT, 0, "no event written while stopped");
  from = ring_events.size();
  error_line.delete();
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR);
  settle_events();
  expect_reg(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_EVENT, 1 << `SK_IRQ_EVENT,
             "event-written cause after writing resumes");
endtask

// event logging trails the response by a few cycles
task automatic expect_drops(int count, string what);
  wait_cycles(100);
  expect_reg(`SK_REG_DROP_COUNT, 32'hffff_ffff, count, what);
endtask

task automatic blocked_fault(bit [15:0] rid, bit [63:0] va, bit write);
  single(rid, 0, 0, va, 8, write, `SK_KIND_UNTRANSLATED);
endtask

task automatic kind_fault(bit [15:0] rid, bit pasid_valid, bit [19:0] pasid, bit [63:0] va,
                          bit write);
  single(rid, pasid_valid, pasid, va, 8, write, `SK_KIND_RSVD);
endtask

task automatic test_event_merge();
  bit [63:0] p1;
  bit [63:0] p2;
  bit [63:0] p3;
  event_t expected[$];
  int from;
  int occurrence_mark;
  int merged;
  int merged_total;
  bit [31:0] dropped;
  bit [3:0] PF;
  bit [3:0] IDR;
  bit [31:0] tail;

  sys_start(64, 8, 6);
  set_watchdog(600000);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  PF = `SK_EVT_IO_PAGE_FAULT;
  IDR = `SK_EVT_INVALID_DEVICE_REQUEST;
  p1 = MERGE_PAGE;
  p2 = MERGE_PAGE + 64'h1000;
  p3 = MERGE_PAGE + 64'h2000;
  write_device(10, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 16'd10));
  write_device(14, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 16'd14));
  write_device(13, plain_dte(`SK_MODE_PASS, 1, 1, 0, 16'd13));
  reg_write(`SK_REG_IRQ_ENABLE, 32'hf);

  // device entries cached, so every fault below is decided without a memory read
  blocked_fault(10, p3 + 64'h7000, 0);
  blocked_fault(14, p3 + 64'h7000, 0);
  kind_fault(13, 0, 0, p3 + 64'h7000, 0);

  // 300 repeats in one record, which stops counting at 255
  stop_writing(tail);
  occurrence_mark = sys_events.size();
  blocked_fault(10, p1 + 64'h40, 0);
  wait_status(1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR, "failed record write");
  for (int n = 0; n < 299; n++)
    harness.rc.send(10, 0, 0, p1 + 64'(($urandom % 512) * 8), 8, $urandom % 2, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 0, 255, p1 + 64'h40));

  // only the youngest record takes a repeat
  blocked_fault(10, p2 + 64'h10, 1);
  blocked_fault(10, p1 + 64'h80, 1);
  blocked_fault(10, p1 + 64'h88, 0);
  blocked_fault(10, p2 + 64'h20, 0);
  blocked_fault(10, p2 + 64'h30, 1);
  blocked_fault(10, p2 + 64'h40, 0);
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 1, 1, p2 + 64'h10));
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 1, 2, p1 + 64'h80));
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 0, 3, p2 + 64'h20));

  // keys that differ from the youngest record in one field each: type, RID, PASID_V, PASID
  kind_fault(10, 0, 0, p2 + 64'h50, 0);
  kind_fault(14, 0, 0, p2 + 64'h60, 1);
  kind_fault(14, 1, 0, p2 + 64'h70, 0);
  kind_fault(14, 1, 1, p2 + 64'h80, 1);
  expected.push_back(merge_record(IDR, `SK_IDR_KIND, 10, 0, 0, 0, 1, p2 + 64'h50));
  expected.push_back(merge_record(IDR, `SK_IDR_KIND, 14, 0, 0, 1, 1, p2 + 64'h60));
  expected.push_back(merge_record(IDR, `SK_IDR_KIND, 14, 1, 0, 0, 1, p2 + 64'h70));

  // the queue now holds eight records: a repeat of the youngest merges, anything else is dropped
  expect_drops(0, "no drop with eight records queued");
  kind_fault(14, 1, 1, p2 + 64'h90, 0);
  kind_fault(14, 1, 2, p2 + 64'ha0, 0);
  expect_drops(1, "drop with the queue full");
  expect_reg(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 1 << `SK_STATUS_EVT_OVERFLOW,
             "overflow with the queue full");
  expect_reg(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_OVERFLOW, 1 << `SK_IRQ_OVERFLOW, "overflow cause");
  kind_fault(14, 1, 1, p2 + 64'hb0, 1);
  blocked_fault(10, p1 + 64'hc0, 0);
  expect_drops(2, "repeat of an older record dropped");
  expected.push_back(merge_record(IDR, `SK_IDR_KIND, 14, 1, 1, 1, 3, p2 + 64'h80));
  resume_writing(tail, from);
  expect_records("writing stopped", from, expected);
  expect_merge_rule("writing stopped", occurrence_mark, from, 2, merged);

  // one key under different reasons keeps the first reason, direction and address,
  // then alternating keys
  stop_writing(tail);
  occurrence_mark = sys_events.size();
  expected.delete();
  single(13, 0, 0, p3 + 64'h100, 8, 1, `SK_KIND_RSVD);
  wait_status(1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR, "failed record write");
  single(13, 0, 0, p3 + 64'h200, 8, 0, `SK_KIND_TRANSLATED);
  single(13, 0, 0, p3 + 64'h300, 8, 0, `SK_KIND_ATS);
  single(13, 0, 0, p3 + 64'h400, 0, 1, `SK_KIND_UNTRANSLATED);
  single(13, 0, 0, p3 + 64'h500, 0, 0, `SK_KIND_ATS);
  expected.push_back(merge_record(IDR, `SK_IDR_KIND, 13, 0, 0, 1, 5, p3 + 64'h100));
  for (int n = 0; n < 6; n++) begin
    blocked_fault(10, (n % 2) ? p2 : p1, n % 2);
    expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, n % 2, (n == 5) ? 2 : 1,
                                    (n % 2) ? p2 : p1));
  end
  blocked_fault(10, p2 + 64'h8, 0);
  resume_writing(tail, from);
  expect_records("alternating keys", from, expected);
  expect_merge_rule("alternating keys", occurrence_mark, from, 0, merged);

  // A ring with room for one record. The first record takes it, the second
  // waits for room and takes every repeat, and any other event is dropped
  // although the queue has room.
  settle_events();
  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_EVT_EN));
  reg_write(`SK_REG_EVT_TAIL, 0);
  reg_write(`SK_REG_EVT_HEAD, 32'h20);
  set_ctrl(ctrl_value | (1 << `SK_CTRL_EVT_EN));
  reg_write(`SK_REG_DROP_COUNT, 0);
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW);
  mem_latency_min = 100;
  mem_latency_max = 200;
  occurrence_mark = sys_events.size();
  expected.delete();
  harness.rc.send(10, 0, 0, p1 + 64'h18, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.send(10, 0, 0, p2 + 64'h28, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  for (int n = 0; n < 300; n++)
    harness.rc.send(10, 0, 0, p2 + 64'(($urandom % 512) * 8), 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  wait_cycles(400);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'h10, "tail of the full ring");
  expect_drops(0, "repeats of a record waiting for room");
  blocked_fault(14, p2, 0);
  expect_drops(1, "new event with the ring full");
  expect_reg(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW, 1 << `SK_STATUS_EVT_OVERFLOW,
             "overflow with the ring full");
  blocked_fault(10, p2 + 64'h30, 0);
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 0, 1, p1 + 64'h18));
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 0, 255, p2 + 64'h28));
  from = ring_events.size();
  reg_write(`SK_REG_EVT_HEAD, 0);
  evt_head = 0;
  settle_events();
  expect_records("ring full", from, expected);
  expect_merge_rule("ring full", occurrence_mark, from, 1, merged);

  // a ring that drains slowly: runs of repeats, each of which may or may not merge
  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_EVT_EN));
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW);
  reg_write(`SK_REG_EVT_TAIL, 0);
  reg_write(`SK_REG_EVT_HEAD, 0);
  evt_head = 0;
  reg_write(`SK_REG_DROP_COUNT, 0);
  set_ctrl(ctrl_value | (1 << `SK_CTRL_EVT_EN));
  mem_latency_min = 150;
  mem_latency_max = 400;
  occurrence_mark = sys_events.size();
  from = ring_events.size();
  for (int burst = 0; burst < 60; burst++) begin
    int length;
    bit write;
    bit [63:0] offset;
    length = urange(1, 20);
    write = $urandom % 2;
    offset = 64'(($urandom % 256) * 16);
    case ($urandom % 4)
      0: repeat (length) harness.rc.send(10, 0, 0, p1 + offset, 8, write, `SK_KIND_UNTRANSLATED);
      1: repeat (length) harness.rc.send(10, 0, 0, p2 + offset, 8, write, `SK_KIND_UNTRANSLATED);
      2: repeat (length) harness.rc.send(14, 0, 0, p1 + offset, 8, write, `SK_KIND_RSVD);
      default: repeat (length) harness.rc.send(13, 1, 3, p1 + offset, 8, write, `SK_KIND_RSVD);
    endcase
    harness.rc.wait_responses();
    wait_cycles(urange(0, 300));
    drain_events();
  end
  settle_events();
  reg_value(`SK_REG_DROP_COUNT, dropped);
  expect_merge_rule("slow ring", occurrence_mark, from, dropped, merged_total);
  $display("event merge: %0d records merged while the ring drained slowly", merged_total);
endtask
