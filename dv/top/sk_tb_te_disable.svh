// CTRL.TE cleared and set, on an idle block and under traffic

typedef struct {
  bit [15:0] rid;
  bit pasid_valid;
  bit [19:0] pasid;
  bit [63:0] va;
  bit write;
  int kind;
  pred_t pred;
  longint accepted;
  longint answered;
  bit status;
  bit [51:0] addr;
  int size;
  bit read_ok;
  bit write_ok;
} te_answer_t;

typedef struct {
  longint cycle;
  bit value;
} te_write_t;

te_answer_t te_answers[$];
te_write_t te_writes[$];
bit te_running;
bit te_traffic_on;
bit [15:0] te_rids[$];
int te_rid_group[int];

task automatic te_monitor();
  while (te_running) begin
    @(posedge clk);
    if (rst_n && m_rsp_valid && m_rsp_ready) begin
      te_answer_t a;
      int tag;
      tag = m_rsp_tag;
      a.rid = harness.rc.slot[tag].rid;
      a.pasid_valid = harness.rc.slot[tag].pasid_valid;
      a.pasid = harness.rc.slot[tag].pasid;
      a.va = harness.rc.slot[tag].va;
      a.write = harness.rc.slot[tag].write;
      a.kind = harness.rc.slot[tag].kind;
      a.pred = harness.rc.slot[tag].pred;
      a.accepted = harness.rc.slot[tag].issue_cycle;
      a.answered = cycle;
      a.status = m_rsp_status;
      a.addr = m_rsp_addr;
      a.size = m_rsp_size;
      a.read_ok = m_rsp_read_ok;
      a.write_ok = m_rsp_write_ok;
      te_answers.push_back(a);
    end
  end
endtask

// CTRL written straight, so the model keeps translating and predicts the normal answer
task automatic te_write(bit value);
  reg_write(`SK_REG_CTRL,
            value ? (ctrl_value | 1 << `SK_CTRL_TE) : (ctrl_value & ~(1 << `SK_CTRL_TE)));
  te_writes.push_back('{cycle, value});
endtask

task automatic te_request();
  bit [15:0] rid;
  int g;
  bit [63:0] va;
  bit pasid_valid;
  bit [19:0] pasid;
  int kind;
  rid = te_rids[$urandom%te_rids.size()];
  g = te_rid_group[rid];
  pasid_valid = 0;
  pasid = 0;
  if (g >= 0 && chance(92)) begin
    target_t t;
    t = targets[g][$urandom%targets[g].size()];
    va = t.va;
    pasid_valid = t.pasid_valid;
    pasid = t.pasid;
  end else begin
    va = random_va(1 + $urandom % 4);
  end
  case ($urandom % 10)
    0, 1: kind = `SK_KIND_ATS;
    2: kind = `SK_KIND_TRANSLATED;
    default: kind = `SK_KIND_UNTRANSLATED;
  endcase
  if (kind == `SK_KIND_TRANSLATED) va = {12'h0, random_pa()};
  va[11:0] = ($urandom % 64) * 64;
  harness.rc.send(rid, pasid_valid, pasid, va, 64, $urandom % 2, kind);
endtask

task automatic te_traffic();
  while (te_traffic_on) begin
    if (harness.rc.pending.size() < 3) te_request();
    wait_cycles(urange(1, 12));
  end
endtask

// the TE values a request may see: at acceptance, either one within four cycles
// after a write, and the new one for a request still in flight at a write
function automatic void te_allowed(longint accepted, longint answered, output bit normal,
                                   output bit aborted);
  bit value;
  value = 1'b1;
  normal = 1'b0;
  aborted = 1'b0;
  foreach (te_writes[i]) begin
    if (te_writes[i].cycle <= accepted) begin
      if (accepted < te_writes[i].cycle + 4) begin
        if (value) normal = 1'b1;
        else aborted = 1'b1;
      end
      value = te_writes[i].value;
    end else if (answered >= te_writes[i].cycle) begin
      // No outcome is given for a request accepted while TE was 0 and still
      // in flight when TE is set, so either is accepted.
      if (te_writes[i].value) normal = 1'b1;
      else aborted = 1'b1;
    end
  end
  if (value) normal = 1'b1;
  else aborted = 1'b1;
endfunction

function automatic event_t te_event(te_answer_t a);
  event_t e;
  e.kind = a.pred.event_type;
  e.reason = a.pred.reason;
  e.rid = a.rid;
  e.pasid = a.pasid_valid ? a.pasid : 20'h0;
  e.pasid_valid = a.pasid_valid;
  e.write = a.write;
  e.count = 1;
  e.addr = a.va;
  return e;
endfunction

task automatic te_check(output event_t required[$], output event_t optional[$],
                        output int counts[3]);
  required.delete();
  optional.delete();
  counts = '{0, 0, 0};
  foreach (te_answers[i]) begin
    te_answer_t a;
    pred_t p;
    bit normal;
    bit aborted;
    bit is_normal;
    bit is_abort;
    a = te_answers[i];
    p = a.pred;
    te_allowed(a.accepted, a.answered, normal, aborted);
    is_normal = a.status == p.abort && a.read_ok == p.read_ok && a.write_ok == p.write_ok &&
        ((a.size == p.size && a.addr == p.addr) ||
         (p.size != p.size_alt && a.size == p.size_alt && a.addr == p.addr_alt));
    is_abort = a.status && a.addr == 0 && a.size == 12 && !a.read_ok && !a.write_ok;
    if (!((normal && is_normal) || (aborted && is_abort))) begin
      fail($sformatf({"rid %h va %h write %0d kind %0d accepted %0d answered %0d: status %0d ",
                      "addr %h size %0d r %0d w %0d, allowed normal %0d (abort %0d addr %h) ",
                      "or TE abort %0d"}, a.rid, a.va, a.write, a.kind, a.accepted, a.answered,
                     a.status, a.addr, a.size, a.read_ok, a.write_ok, normal, p.abort, p.addr,
                     aborted));
      continue;
    end
    counts[normal && aborted ? 2 : (normal ? 0 : 1)]++;
    if (normal && is_normal && p.event_valid) begin
      if (aborted && is_abort) optional.push_back(te_event(a));
      else required.push_back(te_event(a));
    end
  end
endtask

// every required event is in the ring, optional ones may be, nothing else is
task automatic te_check_events(event_t required[$], event_t optional[$], int dropped);
  int low[bit [127:0]];
  int high[bit [127:0]];
  int seen[bit [127:0]];
  int seen_total;
  int low_total;
  int high_total;
  seen_total = 0;
  low_total = required.size();
  high_total = required.size() + optional.size();
  foreach (required[i]) begin
    low[merge_key(required[i])]++;
    high[merge_key(required[i])]++;
  end
  foreach (optional[i]) high[merge_key(optional[i])]++;
  foreach (ring_events[i]) begin
    bit [127:0] key;
    bit match;
    key = merge_key(ring_events[i]);
    if (!high.exists(key)) begin
      fail($sformatf("event without a request that may log it: %s", event_text(ring_events[i])));
      continue;
    end
    match = 1'b0;
    foreach (required[j])
      if (merge_key(required[j]) == key && required[j].reason == ring_events[i].reason &&
          required[j].write == ring_events[i].write && required[j].addr == ring_events[i].addr)
        match = 1'b1;
    foreach (optional[j])
      if (merge_key(optional[j]) == key && optional[j].reason == ring_events[i].reason &&
          optional[j].write == ring_events[i].write && optional[j].addr == ring_events[i].addr)
        match = 1'b1;
    if (!match)
      fail($sformatf("event fields differ from every occurrence: %s", event_text(ring_events[i])));
    seen[key] += ring_events[i].count;
    seen_total += ring_events[i].count;
  end
  if (dropped == 0) begin
    foreach (high[key]) begin
      int n;
      n = seen.exists(key) ? seen[key] : 0;
      if (n < (low.exists(key) ? low[key] : 0) || n > high[key])
        fail($sformatf("event key %h: %0d occurrences, between %0d and %0d expected", key, n,
                       low.exists(key) ? low[key] : 0, high[key]));
    end
  end else if (seen_total + dropped < low_total || seen_total + dropped > high_total) begin
    fail($sformatf("events: %0d in the ring and %0d dropped, between %0d and %0d expected",
                   seen_total, dropped, low_total, high_total));
  end
  $display("events: %0d required, %0d optional, %0d in the ring, %0d dropped", low_total,
           optional.size(), seen_total, dropped);
endtask

task automatic test_translation_disable();
  dte_t d;
  target_t warm[$];
  int mark;
  bit [31:0] dropped;
  event_t required[$];
  event_t optional[$];
  int counts[3];

  mem_latency_min = 10;
  mem_latency_max = 60;
  start_block(64, 8, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  build_group(0, `SK_MODE_S2, 40);
  build_group(1, `SK_MODE_S1, 20, 2);
  build_group(2, `SK_MODE_NESTED, 15, 2);
  write_device(1, group_dte(0, 1, 1, 1));
  write_device(2, group_dte(0, 1, 0, 1));
  write_device(3, group_dte(1, 1, 1, 1));
  write_device(4, group_dte(2, 1, 1, 1));
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_PASS;
  d.r = 1;
  d.w = 1;
  d.ats = 1;
  d.domain = 20;
  write_device(5, d);
  d.mode = `SK_MODE_BLOCKED;
  d.domain = 21;
  write_device(6, d);
  d.valid = 0;
  write_device(7, d);
  te_rid_group.delete();
  te_rid_group[1] = 0;
  te_rid_group[2] = 0;
  te_rid_group[3] = 1;
  te_rid_group[4] = 2;
  te_rid_group[5] = -1;
  te_rid_group[6] = -1;
  te_rid_group[7] = -1;
  te_rid_group[40] = -1;
  te_rids = '{1, 1, 1, 1, 1, 2, 3, 3, 3, 4, 4, 5, 5, 5, 6, 7, 40};

  // idle block: warm a few pages, then every request aborts without an event
  for (int n = 0; n < 4; n++) warm.push_back(targets[0][n]);
  foreach (warm[n]) begin
    harness.rc.send(1, 0, 0, warm[n].va, 64, 0, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_responses();
  end
  harness.rc.send(5, 0, 0, 64'h7_0000, 64, 1, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();

  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_TE));
  wait_cycles(8);
  mark = mem_log.size();
  foreach (te_rids[i])
    for (int k = 0; k < 4; k++)
      harness.rc.send(te_rids[i], 0, 0, (k == 0) ? warm[0].va : random_va(3), 64, k % 2,
              (k == 3) ? `SK_KIND_ATS : ((k == 2) ? `SK_KIND_TRANSLATED : `SK_KIND_UNTRANSLATED));
  harness.rc.wait_idle();
  $display("memory reads while TE is 0 on an idle block: %0d", log_reads_since(mark, 0, 11));

  // caches are kept: the warm pages hit with no read at all
  set_ctrl(ctrl_value | (1 << `SK_CTRL_TE));
  wait_cycles(8);
  mark = mem_log.size();
  foreach (warm[n]) harness.rc.send(1, 0, 0, warm[n].va + 64'h40, 64, n % 2, `SK_KIND_UNTRANSLATED);
  harness.rc.send(5, 0, 0, 64'h7_0040, 64, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();
  if (log_reads_since(mark, 0, 11) != 0)
    fail($sformatf("%0d memory reads for pages cached before TE was cleared",
                   log_reads_since(mark, 0, 11)));
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  check_events(dropped);
  harness.rc.expected_events.delete();
  ring_events.delete();

  // under traffic, with stalls on the response port to keep answers in flight
  harness.rc.check_enable = 0;
  rsp_stall_percent = 30;
  te_answers.delete();
  te_writes.delete();
  te_running = 1;
  te_traffic_on = 1;
  fork
    te_monitor();
    te_traffic();
  join_none
  for (int round = 0; round < 6; round++) begin
    bit [127:0] flush[$];
    // the invalidations bring the misses back, on unchanged tables
    flush.push_back(cmd_inv_pages(1, 1, 0, 0, 1, 0, 0));
    flush.push_back(cmd_inv_pages(2, 0, 1, 0, 1, 0, 0));
    flush.push_back(cmd_inv_pages(3, 1, 0, 0, 1, 0, 0));
    cmd_post(flush);
    wait_cycles(urange(300, 1500));
    te_write(0);
    // the fourth round sets TE again within a few cycles of clearing it
    wait_cycles(round == 3 ? 1 : urange(20, 800));
    te_write(1);
  end
  wait_cycles(800);
  te_traffic_on = 0;
  harness.rc.wait_idle();
  wait_cycles(10);
  te_running = 0;
  wait_cycles(2);

  te_check(required, optional, counts);
  $display("translation disable: %0d answers, %0d normal only, %0d aborted only, %0d either",
           te_answers.size(), counts[0], counts[1], counts[2]);
  if (counts[1] == 0 || counts[2] == 0) fail("traffic never met a TE write in flight or while off");
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  te_check_events(required, optional, dropped);
endtask
