// top-level tests

function automatic void add_entry(ref int h, input bit [127:0] value);
  set_entry(h, value);
  h++;
endfunction

function automatic int logged_faults(bit [7:0] code);
  int n;
  n = 0;
  foreach (records[i]) if (records[i].code == code) n += int'(records[i].repeats) + 1;
  return n;
endfunction

task automatic start(int size = 7, int cmd_log = 0, int log_log = 0, bit [31:0] ctrl = 32'h3);
  clear_memory();
  harness.cpu.clear();
  apply_reset();
  setup(size, cmd_log, log_log, ctrl);
endtask

function automatic bit [51:0] descriptor_at(int d);
  return DESC_AT + 52'(64 * d);
endfunction

task automatic expect_equal(string what, int seen, int expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endtask

// remapped hits and the fields of their messages
task automatic test_smoke();
  start();
  for (int h = 0; h < 8; h++) set_entry(h, remap_to(h, 16'h0100 + 16'(h), 0, h % 3));
  for (int pass = 0; pass < 2; pass++) begin
    for (int h = 0; h < 8; h++) send_handle(16'h0100 + 16'(h), h);
    drain();
  end
  reconcile("smoke");
  expect_equal("smoke messages", delivered, 16);
endtask

// s_msi handshake to m_int_valid on a hit, with nothing else in the way
task automatic test_hit_latency();
  int worst;
  int_stall_percent = 0;
  mem_stall_percent = 0;
  start();
  for (int h = 0; h < 8; h++) set_entry(h * 9, remap_to(h * 9, 16'h0200 + 16'(h)));
  for (int h = 0; h < 8; h++) send_handle(16'h0200 + 16'(h), h * 9);
  drain();
  worst = 0;
  for (int h = 0; h < 8; h++) begin
    longint handshake;
    send_handle(16'h0200 + 16'(h), h * 9);
    do @(posedge clk); while (!(harness.s_msi_valid && harness.s_msi_ready));
    handshake = cycle;
    do @(posedge clk); while (!harness.m_int_valid);
    if (int'(cycle - handshake) > worst) worst = int'(cycle - handshake);
    drain(20);
  end
  $display("FIGURE hit_latency %0d cycles", worst);
  if (worst > 5) fail($sformatf("remapped hit presented in cycle %0d, later than cycle 5", worst));
  reconcile("hit latency");
endtask

// back-to-back remapped hits from 64 devices
task automatic test_remap_throughput();
  int count;
  longint first;
  longint last;
  real rate;
  int_stall_percent = 0;
  mem_stall_percent = 0;
  start();
  for (int d = 0; d < 64; d++) set_entry(d * 3, remap_to(d * 3, 16'h0400 + 16'(d * 8)));
  for (int d = 0; d < 64; d++) send_handle(16'h0400 + 16'(d * 8), d * 3);
  drain();
  count = 64 * 40;
  for (int i = 0; i < count; i++) send_handle(16'h0400 + 16'((i % 64) * 8), (i % 64) * 3);
  begin
    int base;
    base = harness.sink.delivered;
    do @(posedge clk); while (harness.sink.delivered == base);
    first = cycle;
    while (harness.sink.delivered < base + count) @(posedge clk);
    last = cycle;
  end
  rate = real'(count - 1) / real'(last - first);
  $display("FIGURE remap_throughput %.3f per cycle", rate);
  if (rate < 0.95) fail($sformatf("remapped throughput %.3f per cycle, below 0.95", rate));
  reconcile("remap throughput");
endtask

// notification rule, SN, urgent under SN, and merging into a waiting posting
task automatic test_posted();
  int d;
  int seen;
  bit [51:0] word;
  bit [63:0] control;
  start();
  harness.cpu.consume_enable = 1'b0;
  d = harness.cpu.add_descriptor(descriptor_at(0), 8'h40, -1);
  word = descriptor_at(0);
  set_entry(10, posted_entry(1'b1, 0, 16'h0300, 8'h21, 1'b0, descriptor_at(0)));
  set_entry(11, posted_entry(1'b1, 0, 16'h0300, 8'h22, 1'b1, descriptor_at(0)));
  set_entry(12, posted_entry(1'b1, 0, 16'h0300, 8'hC5, 1'b0, descriptor_at(0)));

  // ON and SN clear: one notification
  send_handle(16'h0300, 10);
  reconcile("posted first");
  expect_equal("notifications with ON and SN clear", harness.cpu.notifications, 1);
  control = read64(word + 32);
  if (!control[0] || read64(word) != 64'h2_0000_0000)
    fail($sformatf("after one posting: control %h pending %h", control, read64(word)));

  // ON set: nothing
  send_handle(16'h0300, 12);
  reconcile("posted with ON set");
  expect_equal("notifications with ON set", harness.cpu.notifications, 1);
  if (read64(word + 24) != 64'h20) fail($sformatf("pending word 3 is %h", read64(word + 24)));

  // software consumes, sets SN: a non-urgent posting is suppressed
  harness.cpu.consume(d);
  harness.cpu.set_sn(d, 1'b1);
  send_handle(16'h0300, 10);
  reconcile("posted under SN");
  expect_equal("notifications under SN", harness.cpu.notifications, 1);
  if (read64(word + 32) % 2 != 1) fail("ON not set by a posting under SN");

  // urgent under SN with ON already set: notified
  send_handle(16'h0300, 11);
  reconcile("urgent under SN");
  expect_equal("notifications of an urgent posting under SN", harness.cpu.notifications, 2);

  // a follower collects an urgent merge while the first posting is held on aw
  mem_hold_writes = 1;
  send_handle(16'h0300, 10);
  do @(posedge clk); while (!(harness.m_axi_awvalid && harness.m_axi_awatop == ATOP_STORE_SET));
  store_operands.delete();
  send_handle(16'h0300, 10);
  send_handle(16'h0300, 11);
  wait_sent();
  wait_cycles(40);
  mem_hold_writes = 0;
  reconcile("merge");
  seen = store_operands.exists(word) ? store_operands[word].size() : 0;
  expect_equal("postings of the word after the merge", seen, 2);
  if (seen == 2 && store_operands[word][1] != 64'h6_0000_0000)
    fail($sformatf("follower posting operand %h, expected vectors 21h and 22h",
                   store_operands[word][1]));
  expect_equal("notifications after an urgent merge under SN", harness.cpu.notifications, 3);

  // SN cleared: software finds ON and handles the bits
  harness.cpu.consume_enable = 1'b1;
  harness.cpu.set_sn(d, 1'b0);
  if (harness.cpu.late_finds == 0) fail("ON not found set after clearing SN");
  wait_cycles(10);
  if (read64(word) != 0) fail($sformatf("pending word 0 is %h after consumption", read64(word)));
  reconcile("posted end");
endtask

// error responses on either atomic of a posting
task automatic test_posting_errors();
  bit [51:0] base;
  start();
  harness.cpu.consume_enable = 1'b0;
  for (int d = 0; d < 3; d++) void'(harness.cpu.add_descriptor(descriptor_at(d), 8'h50 + 8'(d), 0));
  for (int d = 0; d < 3; d++)
    set_entry(20 + d, posted_entry(1'b1, 0, 16'h0310, 8'h07, 1'b0, descriptor_at(d)));

  set_error(descriptor_at(0), LINE_ERROR);
  set_error(descriptor_at(1) + 32, LINE_ERROR_R);
  set_error(descriptor_at(2) + 32, LINE_ERROR_B);
  for (int d = 0; d < 3; d++) send_handle(16'h0310, 20 + d);
  reconcile("posting errors");
  expect_equal("DESC_ACCESS postings", postings_failed, 3);
  expect_equal("records", records_written, 3);
  expect_equal("notifications", harness.cpu.notifications, 0);
  foreach (records[i])
    if (records[i].code != CODE_DESC_ACCESS || records[i].rid != 16'h0310 ||
        records[i].handle < 20 || records[i].handle > 22)
      fail($sformatf("record %0d code %0d rid %h handle %h", i, records[i].code, records[i].rid,
                     records[i].handle));

  // the same descriptors work once the errors are gone
  for (int d = 0; d < 3; d++) begin
    base = descriptor_at(d);
    set_error(base, LINE_OK);
    set_error(base + 32, LINE_OK);
    send_handle(16'h0310, 20 + d);
  end
  reconcile("postings after errors");
  expect_equal("notifications after errors", harness.cpu.notifications, 3);
endtask

// many descriptors, memory latency fixed at 100 cycles
task automatic test_post_throughput();
  int count;
  int base;
  longint first;
  longint last;
  real rate;
  int_stall_percent = 0;
  mem_stall_percent = 0;
  mem_latency_min = 100;
  mem_latency_max = 100;
  start();
  for (int d = 0; d < 64; d++) begin
    void'(harness.cpu.add_descriptor(descriptor_at(d), 8'h60, 0));
    set_entry(d, posted_entry(1'b1, 0, 16'h0500 + 16'(d), 8'(d), 1'b0, descriptor_at(d)));
  end
  for (int d = 0; d < 64; d++) send_handle(16'h0500 + 16'(d), d);
  reconcile("post warm-up");
  count = 64 * 30;
  base = postings_done;
  first = cycle;
  for (int i = 0; i < count; i++) send_handle(16'h0500 + 16'(i % 64), i % 64);
  wait_sent();
  last = cycle;
  rate = real'(postings_done - base) / real'(last - first);
  $display("FIGURE post_throughput %.3f per cycle", rate);
  if (rate < 0.06) fail($sformatf("posted throughput %.3f per cycle, below 0.06", rate));
  reconcile("post throughput");
endtask

// subhandles, range, address bits 1:0 and the window
task automatic test_subhandle_range();
  start(3);
  for (int h = 0; h < 16; h++) set_entry(h, remap_to(h, 16'h0600));
  send(16'h0600, msi_remap_addr(5, 1'b0, 12'h123), 32'hFFFF_0009);
  send(16'h0600, msi_remap_addr(4, 1'b1), 32'hABCD_0003);
  send(16'h0600, msi_remap_addr(0, 1'b1), 32'h0000_000F);
  send(16'h0600, msi_remap_addr(10, 1'b1), 32'h0000_0006);
  send(16'h0600, msi_remap_addr(16, 1'b0), 32'h0000_0000);
  send(16'h0600, msi_remap_addr(16'hFFFF, 1'b1), 32'h0000_FFFF);
  send(16'h0600, msi_remap_addr(16'hFFF0, 1'b1), 32'h0000_0020);
  send(16'h0600, msi_remap_addr(3, 1'b0) | 32'h1, 0);
  send(16'h0600, msi_remap_addr(3, 1'b0) | 32'h2, 0);
  send(16'h0600, msi_remap_addr(20, 1'b0) | 32'h3, 0);
  reconcile("subhandle and range");
  expect_equal("messages", delivered, 3);
  expect_equal("faults", faulted, 7);
  expect_equal("fetches beyond the table", fetch_count.exists(16) ? 1 : 0, 0);
endtask

// compatibility format, blocked and passed through
task automatic test_compat();
  start(3);
  send(16'h0700, msi_compat_addr(8'h12), compat_data(8'h33, 3'd0));
  send(16'h0700, msi_compat_addr(8'h13, 12'h000), compat_data(8'h34, 3'd4));
  reconcile("compat blocked");
  expect_equal("blocked", faulted, 2);
  set_ctrl(ctrl_value | (32'h1 << CTRL_COMPAT_PASS));
  for (int k = 0; k < 8; k++)
    send(16'h0700, msi_compat_addr(8'h40 + 8'(k)), compat_data(8'h80 + 8'(k), 3'(k)) | 32'hFFFF_F800);
  send(16'h0700, msi_compat_addr(8'h55) | 32'h2, compat_data(8'h01, 3'd0));
  reconcile("compat passed");
  expect_equal("passed through", delivered, 3);
  expect_equal("faults", faulted, 8);
  if (fetch_count.size() != 0) fail("a compatibility interrupt read an entry");
endtask

// entry checks in order, missed and then hit
task automatic test_entry_checks();
  bit [127:0] e;
  int h;
  int codes[int];
  start();
  h = 0;
  e = remap_to(0, 16'h0800) | (128'h1 << 9);
  e[0] = 1'b0;
  add_entry(h, e);
  for (int b = 4; b < 128; b++)
    if (reserved_mask(1'b0)[b] && (b % 11 == 4 || b == 15 || b == 42 || b == 63 || b == 96 ||
                                   b == 127))
      add_entry(h, remap_to(h, 16'h0800) | (128'h1 << b));
  for (int b = 4; b < 128; b++)
    if (reserved_mask(1'b1)[b] && (b % 13 == 2 || b == 41 || b == 64 || b == 69 || b == 116))
      add_entry(h, posted_entry(1'b1, 0, 16'h0800, 8'h10, 1'b0, descriptor_at(0)) |
                (128'h1 << b));
  add_entry(h, remap_to(h, 16'h0800, 3));
  add_entry(h, remap_to(h, 16'h0800, 0, 3));
  add_entry(h, remap_to(h, 16'h0801, 0) | (128'h1 << 100));
  // source checks
  add_entry(h, remap_to(h, 16'h0800, 0));
  add_entry(h, remap_to(h, 16'h0801, 0));
  add_entry(h, remap_to(h, 16'h0807, 1));
  add_entry(h, remap_to(h, 16'h0808, 1));
  add_entry(h, remap_to(h, 16'h08FF, 2));
  add_entry(h, remap_to(h, 16'h0900, 2));
  add_entry(h, posted_entry(1'b1, 1, 16'h0805, 8'h11, 1'b0, descriptor_at(0)));
  add_entry(h, posted_entry(1'b1, 2, 16'h0905, 8'h12, 1'b0, descriptor_at(0)));
  void'(harness.cpu.add_descriptor(descriptor_at(0), 8'h70, 0));
  // one at a time, so that no record is dropped for a full queue
  for (int pass = 0; pass < 2; pass++)
    for (int i = 0; i < h; i++) begin
      send_handle(16'h0800, i);
      drain(100);
    end
  reconcile("entry checks");
  expect_equal("log drops", log_dropped, 0);
  foreach (records[i]) codes[int'(records[i].code)] += int'(records[i].repeats) + 1;
  foreach (codes[c]) $display("entry checks: code %0d in %0d faults", c, codes[c]);
  if (!codes.exists(CODE_NOT_PRESENT) || !codes.exists(CODE_RESERVED) || !codes.exists(CODE_SOURCE))
    fail("entry checks: a fault code is missing from the log");
  expect_equal("messages and postings", delivered + posted + merged, 2 * 4);
endtask

// an error on an entry read shared by coalesced interrupts
task automatic test_table_read_error();
  int fetches;
  start();
  set_entry(20, remap_to(20, 16'h0A00, 2));
  set_entry(21, remap_to(21, 16'h0A00));
  set_error(table_base + 16 * 20, LINE_ERROR);
  send_handle(16'h0A00, 20);
  send_handle(16'h0A01, 20);
  send_handle(16'h0A02, 20);
  send_handle(16'h0A00, 21);
  reconcile("table read error");
  expect_equal("table read faults", faulted, 3);
  expect_equal("messages", delivered, 1);
  set_error(table_base + 16 * 20, LINE_OK);
  fetch_error.delete();
  fetches = fetch_count[20];
  send_handle(16'h0A00, 20);
  reconcile("after table read error");
  expect_equal("messages after the error", delivered, 2);
  if (fetch_count[20] == fetches) fail("an entry whose read failed was cached");
endtask

// invalidate a range and everything, completion by store and by interrupt
task automatic test_invalidate();
  start();
  for (int h = 0; h < 32; h++) set_entry(h, remap_to(h, 16'h0B00));
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  reconcile("warm");

  for (int h = 8; h < 16; h++) set_entry(h, remap_entry(1'b1, 0, 16'h0B00, 8'h90 + 8'(h), 2'd1,
                                                    REMAP_DEST | 32'h100 | 32'(h)));
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  invalidate(cmd_invalidate_entries(3, 16'd8));
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  reconcile("invalidate range, store");

  for (int h = 0; h < 32; h++) set_entry(h, remap_entry(1'b1, 0, 16'h0B00, 8'hA0 + 8'(h), 2'd2,
                                                    REMAP_DEST | 32'h200 | 32'(h)));
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  invalidate(cmd_invalidate_all(), 1'b0, 1'b1);
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  reconcile("invalidate all, interrupt");

  for (int h = 0; h < 32; h++) set_entry(h, remap_to(h, 16'h0B00, 0, 1));
  invalidate(cmd_invalidate_entries(16, 16'd0), 1'b1, 1'b1);
  for (int h = 0; h < 32; h++) send_handle(16'h0B00, h);
  reconcile("invalidate the whole handle space");

  // a posted entry moved to another descriptor behind 300-cycle atomics
  mem_latency_min = 300;
  mem_latency_max = 300;
  void'(harness.cpu.add_descriptor(descriptor_at(1), 8'h71, 0));
  void'(harness.cpu.add_descriptor(descriptor_at(2), 8'h72, 0));
  for (int h = 40; h < 48; h++)
    set_entry(h, posted_entry(1'b1, 0, 16'h0B00, 8'(h), 1'b0, descriptor_at(1)));
  for (int h = 40; h < 48; h++) send_handle(16'h0B00, h);
  wait_cycles(400);
  for (int h = 40; h < 48; h++) send_handle(16'h0B00, h);
  for (int h = 40; h < 48; h++)
    set_entry(h, posted_entry(1'b1, 0, 16'h0B00, 8'(h), 1'b0, descriptor_at(2)));
  invalidate(cmd_invalidate_entries(3, 16'd40));
  for (int h = 40; h < 48; h++) send_handle(16'h0B00, h);
  reconcile("posted entries moved");
endtask

// containment of a device that faults on uncached handles, and its release
task automatic test_containment();
  bit [31:0] status;
  bit [15:0] bad;
  start();
  bad = 16'h0C00;
  set_entry(10, remap_to(10, bad));
  set_entry(11, remap_to(11, 16'h0C10));
  for (int h = 100; h < 140; h++) set_entry(h, '0);
  send_handle(bad, 10);
  reconcile("containment warm");
  reg_write(REG_CONTAIN_CTRL, 32'h0000_0004);

  for (int h = 100; h < 104; h++) begin
    if (h == 103) extras.push_back('{CODE_CONTAINED, bad, 103, 64'h0});
    send_handle(bad, h);
    drain();
  end
  reg_expect(REG_CONTAIN_STATUS, 32'h3F01_FFFF, {8'h01, 7'h0, 1'b1, bad}, "contained");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_CONTAIN, 32'h1 << IRQ_CONTAIN, "IRQ_STATUS.CONTAIN");
  reconcile("contained");

  containable[bad] = 1'b1;
  for (int i = 0; i < 5; i++) send_handle(bad, 10);
  for (int i = 0; i < 5; i++) send_handle(16'h0C10, 11);
  reconcile("contained device dropped");
  reg_expect(REG_CONTAIN_DROPS, 32'hFFFF_FFFF, 32'd5, "CONTAIN_DROPS");
  expect_equal("other device's messages", delivered, 6);

  cmd_put(cmd_release_device(bad));
  cmd_put(cmd_release_device(16'h7777));
  cmd_doorbell();
  cmd_wait();
  containable.delete();
  reg_expect(REG_CONTAIN_STATUS, 32'h3F00_0000, 32'h0, "contained count after release");
  for (int i = 0; i < 3; i++) send_handle(bad, 10);
  reconcile("released");
  expect_equal("messages after release", delivered, 9);

  // counts end with their window
  reg_write(REG_CONTAIN_CTRL, 32'h0007_D002);
  for (int h = 110; h < 113; h++) begin
    send_handle(16'h0C20, h);
    wait_cycles(2200);
  end
  reg_expect(REG_CONTAIN_STATUS, 32'h3F00_0000, 32'h0, "no containment across windows");
  reg_write(REG_CONTAIN_CTRL, 32'h0007_D002);
  extras.push_back('{CODE_CONTAINED, 16'h0C20, -1, 64'h0});
  send_handle(16'h0C20, 114);
  send_handle(16'h0C20, 115);
  reconcile("two faults in one window");
  reg_expect(REG_CONTAIN_STATUS, 32'h3F01_FFFF, {8'h01, 7'h0, 1'b1, 16'h0C20}, "second device");

  // a full table of counted requesters
  reg_write(REG_CONTAIN_CTRL, 32'h0000_0064);
  for (int r = 0; r < 33; r++) begin
    send_handle(16'h0D00 + 16'(r), 116 + r);
    wait_cycles(4);
  end
  reconcile("full containment table");
  reg_expect(REG_STATUS, 32'h1 << STATUS_CONTAIN_FULL, 32'h1 << STATUS_CONTAIN_FULL, "CONTAIN_FULL");
endtask

// records of each source, merging of repeats, write errors and a disabled log
task automatic test_fault_log();
  bit [31:0] tail;
  bit [31:0] drops;
  int count;
  start();
  set_entry(30, '0);
  set_entry(31, remap_to(31, 16'h0E00));
  send_handle(16'h0E00, 30);
  reconcile("first record");
  expect_record(0, CODE_NOT_PRESENT, 16'h0E00, 16'd30, records[0].info, "first record");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_FAULT, 32'h1 << IRQ_FAULT, "IRQ_STATUS.FAULT");
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, 32'd1, "LOG_TAIL after one record");

  // repeats merge while the log writes are held
  mem_hold_writes = 1;
  for (int i = 0; i < 600; i++) send_handle(16'h0E00, 30);
  wait_sent();
  wait_cycles(100);
  mem_hold_writes = 0;
  reconcile("merged repeats");
  count = 0;
  for (int i = 1; i < records.size(); i++) begin
    count += int'(records[i].repeats) + 1;
    $display("merged repeats: record %0d repeat %0d", i, records[i].repeats);
  end
  if (records.size() > 6) fail($sformatf("600 repeats took %0d records", records.size() - 1));
  begin
    bit full;
    full = 1'b0;
    foreach (records[i]) if (records[i].repeats == 8'd255) full = 1'b1;
    if (!full) fail("no record reached a REPEAT of 255");
  end

  // an error on a record write drops it and leaves the tail
  reg_read(REG_LOG_TAIL, tail);
  reg_read(REG_LOG_DROPS, drops);
  set_error(LOG_AT + 52'(16 * tail), LINE_ERROR);
  send_handle(16'h0E01, 30);
  reconcile("record write error");
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, tail, "LOG_TAIL after a failed write");
  reg_expect(REG_STATUS, 32'h1 << STATUS_LOG_ERROR, 32'h1 << STATUS_LOG_ERROR, "LOG_ERROR");
  reg_expect(REG_LOG_DROPS, 32'hFFFF_FFFF, drops + 1, "LOG_DROPS after a failed write");
  set_error(LOG_AT + 52'(16 * tail), LINE_OK);
  send_handle(16'h0E02, 30);
  reconcile("after the write error");
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, tail + 1, "LOG_TAIL after the next record");

  // a disabled log drops without overflow
  reg_write(REG_STATUS, 32'h1E);
  set_ctrl(ctrl_value & ~(32'h1 << CTRL_LOG_EN));
  for (int i = 0; i < 5; i++) send_handle(16'h0E03 + 16'(i % 2), 30);
  reconcile("log disabled");
  reg_expect(REG_STATUS, 32'h1 << STATUS_LOG_OVERFLOW, 32'h0, "no overflow with the log off");
  reg_write(REG_LOG_DROPS, 32'h0);
  wait_cycles(4);
  reg_expect(REG_LOG_DROPS, 32'hFFFF_FFFF, 32'h0, "LOG_DROPS cleared by a write");
  drops_base = 0;
  set_ctrl(ctrl_value | (32'h1 << CTRL_LOG_EN));
  send_handle(16'h0E00, 31);
  reconcile("log end");
endtask

// the ring fills, faults are dropped and counted, and the port keeps going
task automatic test_log_overflow();
  bit [31:0] drops;
  longint start_cycle;
  mem_latency_min = 50;
  mem_latency_max = 60;
  start();
  set_entry(40, '0);
  send_handle(16'h0F00, 40);
  reconcile("overflow warm");
  for (int i = 1; i < 290; i++) begin
    send_handle(16'h0F00 + 16'(i % 2), 40);
    wait_cycles(100);
  end
  reconcile("ring filled");
  expect_equal("records in a full ring", records_written, 255);
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, 32'd255, "LOG_TAIL of a full ring");
  reg_expect(REG_STATUS, 32'h1 << STATUS_LOG_OVERFLOW, 32'h1 << STATUS_LOG_OVERFLOW, "LOG_OVERFLOW");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_OVERFLOW, 32'h1 << IRQ_OVERFLOW, "IRQ_STATUS.OVERFLOW");
  reg_read(REG_LOG_DROPS, drops);
  expect_equal("LOG_DROPS", int'(drops), 290 - 255);

  // a burst into the full log is taken at the port rate
  start_cycle = cycle;
  for (int i = 0; i < 400; i++) send_handle(16'h0F00 + 16'(i % 2), 40);
  wait_sent();
  if (cycle - start_cycle > 1000)
    fail($sformatf("400 faults into a full log took %0d cycles at the port", cycle - start_cycle));
  reconcile("full log burst");
  expect_equal("records after the burst", records_written, 255);

  log_consume();
  for (int i = 0; i < 4; i++) send_handle(16'h0F02, 40 - i);
  reconcile("log freed");
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, 32'(259 % 256), "LOG_TAIL after wrapping");
endtask

// illegal commands halt the ring, which restarts once mended
task automatic halt_and_restart(bit [127:0] bad, int code, bit skip);
  bit [31:0] status;
  int index;
  int target;
  longint start_cycle;
  index = cmd_tail;
  extras.push_back('{8'(code), 16'h0, 0, 64'(index)});
  if (code == CODE_CMD_WRITE) begin
    void'(cw_put(1'b1, 1'b1));
    set_error(cwaits[cwaits.size() - 1].addr, LINE_ERROR);
  end else cmd_put(bad);
  target = cw_put(1'b1, 1'b0);
  cmd_doorbell();
  start_cycle = cycle;
  do reg_read(REG_STATUS, status); while (!status[STATUS_CMD_HALTED] && cycle - start_cycle < 5000);
  if (!status[STATUS_CMD_HALTED]) fail($sformatf("command %h did not halt the ring", bad));
  reg_expect(REG_CMD_HEAD, 32'hFFFF_FFFF, 32'(index), "CMD_HEAD at the halted command");
  reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_HALTED, 32'h1 << IRQ_HALTED, "IRQ_STATUS.HALTED");
  if (code == CODE_CMD_WRITE)
    reg_expect(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT, 32'h0, "no CWAIT after a failed store");
  reg_write(REG_IRQ_STATUS, 32'h1F);
  wait_cycles(urange(0, 200));
  set_ctrl(ctrl_value & ~(32'h1 << CTRL_CMD_EN));
  do reg_read(REG_STATUS, status); while (status[STATUS_CMD_BUSY]);
  reg_expect(REG_STATUS, 32'h1 << STATUS_CMD_HALTED, 32'h0, "CMD_HALTED cleared with CMD_EN");
  if (code == CODE_CMD_WRITE) set_error(cwaits[target - 1].addr, LINE_OK);
  if (skip) reg_write(REG_CMD_HEAD, (index + 1) % cmd_entries);
  else if (code == CODE_ILLEGAL_CMD) write_line(CMD_AT + 52'(16 * index), cmd_invalidate_all());
  else if (code == CODE_CMD_READ) set_error(CMD_AT + 52'(16 * index), LINE_OK);
  set_ctrl(ctrl_value | (32'h1 << CTRL_CMD_EN));
  cw_wait(target, 1'b1);
  cmd_wait();
endtask

task automatic test_illegal_command();
  bit [127:0] c;
  start();
  halt_and_restart({124'h0, 4'd0}, CODE_ILLEGAL_CMD, 1'b0);
  halt_and_restart({124'h0, 4'd5}, CODE_ILLEGAL_CMD, 1'b1);
  halt_and_restart({124'h0, 4'd15}, CODE_ILLEGAL_CMD, 1'b0);
  halt_and_restart(cmd_invalidate_entries(17, 16'd0), CODE_ILLEGAL_CMD, 1'b0);
  halt_and_restart(cmd_invalidate_entries(2, 16'd6), CODE_ILLEGAL_CMD, 1'b1);
  c = cmd_invalidate_entries(2, 16'd8);
  c[5] = 1'b1;
  halt_and_restart(c, CODE_ILLEGAL_CMD, 1'b0);
  c = cmd_invalidate_all();
  c[100] = 1'b1;
  halt_and_restart(c, CODE_ILLEGAL_CMD, 1'b1);
  c = cmd_release_device(16'h1234);
  c[7] = 1'b1;
  halt_and_restart(c, CODE_ILLEGAL_CMD, 1'b0);
  halt_and_restart(cmd_completion_wait(1'b1, 1'b0, 32'h1, CW_AT + 2), CODE_ILLEGAL_CMD, 1'b0);
  c = cmd_completion_wait(1'b0, 1'b1, 32'h0, 52'h0);
  c[120] = 1'b1;
  halt_and_restart(c, CODE_ILLEGAL_CMD, 1'b1);
  c = cmd_completion_wait(1'b0, 1'b1, 32'h0, 52'h0);
  c[6] = 1'b1;
  halt_and_restart(c, CODE_ILLEGAL_CMD, 1'b0);
  halt_and_restart('0, CODE_CMD_WRITE, 1'b0);
  reconcile("illegal commands");
  expect_equal("illegal command faults", logged_faults(CODE_ILLEGAL_CMD), 11);
  expect_equal("command write faults", logged_faults(CODE_CMD_WRITE), 1);
endtask

task automatic test_command_read_error();
  start();
  set_entry(5, remap_to(5, 16'h1000));
  cmd_put(cmd_invalidate_all());
  set_error(CMD_AT + 52'(16 * cmd_tail), LINE_ERROR);
  halt_and_restart(cmd_invalidate_all(), CODE_CMD_READ, 1'b0);
  set_error(CMD_AT + 52'(16 * cmd_tail), LINE_ERROR);
  halt_and_restart(cmd_invalidate_entries(0, 16'd5), CODE_CMD_READ, 1'b0);
  send_handle(16'h1000, 5);
  reconcile("command read error");
  expect_equal("command read faults", logged_faults(CODE_CMD_READ), 2);
endtask

// reset values, read-write bits, W1C, write-clear and bus errors
// a write here is read back a few cycles later; register_readback reads at once
task automatic poke(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
  reg_write(address, data, strobe);
  wait_cycles(4);
endtask

task automatic test_registers();
  bit [11:0] offsets[$];
  bit [31:0] data;
  reg_info_t info;
  clear_memory();
  apply_reset();
  for (int a = 0; a < 'h80; a += 4) offsets.push_back(12'(a));
  foreach (offsets[i]) begin
    info = reg_info(offsets[i]);
    if (info.kind == REG_NONE) begin
      harness.apb.expect_error(1'b0, offsets[i]);
      harness.apb.expect_error(1'b1, offsets[i]);
    end else reg_expect(offsets[i], 32'hFFFF_FFFF, info.reset, "reset value");
  end
  foreach (offsets[i]) begin
    info = reg_info(offsets[i]);
    if (info.kind == REG_NONE || offsets[i] == REG_CTRL) continue;
    poke(offsets[i], 32'hFFFF_FFFF);
    reg_read(offsets[i], data);
    case (info.kind)
      REG_RW:
      if (offsets[i] == REG_CMD_HEAD || offsets[i] == REG_CMD_TAIL || offsets[i] == REG_LOG_HEAD ||
          offsets[i] == REG_LOG_TAIL) begin
        if (data != 32'h7FFF && data != 32'hFF)
          fail($sformatf("index register %h reads %h after writing ones", offsets[i], data));
      end else if (data != rw_written(offsets[i], info.reset, 32'hFFFF_FFFF, 4'hF))
        fail($sformatf("register %h reads %h after writing ones, expected %h", offsets[i], data,
                       rw_written(offsets[i], info.reset, 32'hFFFF_FFFF, 4'hF)));
      REG_RO, REG_W1C, REG_CLEAR:
      if (data != info.reset)
        fail($sformatf("register %h reads %h after a write of ones", offsets[i], data));
      default: ;
    endcase
    if (info.kind == REG_RW) begin
      poke(offsets[i], 32'h0);
      reg_expect(offsets[i], 32'hFFFF_FFFF, 32'h0, "cleared");
    end
  end
  for (int a = 'h80; a < 'h1000; a += 'h124) harness.apb.expect_error(a[0], 12'(a));
  for (int k = 1; k < 4; k++) begin
    harness.apb.expect_error(1'b0, REG_CTRL + 12'(k));
    harness.apb.expect_error(1'b1, REG_MSG_DEST + 12'(k));
  end
  reg_expect(REG_MSG_DEST, 32'hFFFF_FFFF, 32'h0, "MSG_DEST after misaligned writes");

  // byte strobes
  poke(REG_MSG_DEST, 32'h1122_3344);
  poke(REG_MSG_DEST, 32'hAABB_CCDD, 4'b0101);
  reg_expect(REG_MSG_DEST, 32'hFFFF_FFFF, 32'h11BB_33DD, "MSG_DEST after a strobed write");
  poke(REG_CONTAIN_CTRL, 32'h1234_5678, 4'b1000);
  reg_expect(REG_CONTAIN_CTRL, 32'hFFFF_FFFF, 32'h1200_0000, "CONTAIN_CTRL after a strobed write");

  // LOG_TAIL is read-only while the log is on, CMD_HEAD while the ring is on
  poke(REG_LOG_TAIL, 32'h5);
  poke(REG_CTRL, 32'h1 << CTRL_LOG_EN);
  poke(REG_LOG_TAIL, 32'h9);
  reg_expect(REG_LOG_TAIL, 32'hFFFF_FFFF, 32'h5, "LOG_TAIL with LOG_EN set");
  poke(REG_CMD_HEAD, 32'h3);
  poke(REG_CMD_TAIL, 32'h3);
  poke(REG_CTRL, 32'h1 << CTRL_CMD_EN);
  poke(REG_CMD_HEAD, 32'h7);
  reg_expect(REG_CMD_HEAD, 32'hFFFF_FFFF, 32'h3, "CMD_HEAD with CMD_EN set");
  poke(REG_CTRL, 32'h0);
  poke(REG_CMD_HEAD, 32'h7);
  reg_expect(REG_CMD_HEAD, 32'hFFFF_FFFF, 32'h7, "CMD_HEAD with CMD_EN clear");
  reg_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h0, "CTRL");
  poke(REG_CTRL, 32'hFFFF_FFF4);
  reg_expect(REG_CTRL, 32'hFFFF_FFFF, 32'h4, "CTRL holds its four bits");
  poke(REG_CTRL, 32'h0);

  // W1C and write-clear counters, set by real events
  setup(3);
  set_ctrl(32'h2);
  set_entry(1, '0);
  send_handle(16'h1100, 1);
  send_handle(16'h1100, 16);
  reconcile("register events");
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h1, "IRQ_STATUS after a record");
  poke(REG_IRQ_STATUS, 32'h1E);
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h1, "IRQ_STATUS after writing other bits");
  poke(REG_IRQ_STATUS, 32'h1);
  reg_expect(REG_IRQ_STATUS, 32'h1F, 32'h0, "IRQ_STATUS after W1C");
  set_ctrl(32'h0);
  send_handle(16'h1100, 1);
  reconcile("register drops");
  reg_expect(REG_LOG_DROPS, 32'hFFFF_FFFF, 32'h1, "LOG_DROPS");
  poke(REG_LOG_DROPS, 32'h0);
  reg_expect(REG_LOG_DROPS, 32'hFFFF_FFFF, 32'h0, "LOG_DROPS cleared");
  drops_base = 0;
  harness.mem.send_stray(1'b1, 28);
  wait_cycles(400);
  reg_expect(REG_STATUS, 32'h3F, 32'h1 << STATUS_AXI_UNEXPECTED, "STATUS.AXI_UNEXPECTED");
  poke(REG_STATUS, 32'h1 << STATUS_AXI_UNEXPECTED);
  reg_expect(REG_STATUS, 32'h3F, 32'h0, "STATUS after W1C");
  reg_expect(REG_VERSION, 32'hFFFF_FFFF, VERSION_VALUE, "VERSION");
endtask

// a read in the transfer right after a write sees the written value
task automatic readback(bit [11:0] address, bit [31:0] data, bit [31:0] expected, string what);
  bit [31:0] back;
  harness.apb.write_read(address, data, back);
  if (back != expected)
    fail($sformatf("%s: register %h reads %h in the transfer after its write, expected %h", what,
                   address, back, expected));
endtask

task automatic test_register_readback();
  start(3, 0, 0, 32'h0);
  readback(REG_MSG_DEST, 32'h1234_5678, 32'h1234_5678, "MSG_DEST");
  readback(REG_CMD_TAIL, 32'h11, 32'h11, "CMD_TAIL");
  readback(REG_CMD_HEAD, 32'h11, 32'h11, "CMD_HEAD");
  readback(REG_LOG_HEAD, 32'h22, 32'h22, "LOG_HEAD");
  readback(REG_LOG_TAIL, 32'h22, 32'h22, "LOG_TAIL");
  readback(REG_CONTAIN_CTRL, 32'h0000_1000, 32'h0000_1000, "CONTAIN_CTRL");
  set_entry(1, '0);
  send_handle(16'h1500, 1);
  send_handle(16'h1501, 1);
  reconcile("readback drops");
  readback(REG_LOG_DROPS, 32'h0, 32'h0, "LOG_DROPS cleared");
  drops_base = 0;
  reg_write(REG_LOG_TAIL, 32'h0);
  reg_write(REG_LOG_HEAD, 32'h0);
  set_ctrl(32'h2);
  send_handle(16'h1500, 1);
  reconcile("readback record");
  readback(REG_IRQ_STATUS, 32'h1F, 32'h0, "IRQ_STATUS after W1C");
  harness.mem.send_stray(1'b1, 29);
  wait_cycles(400);
  readback(REG_STATUS, 32'h3F, 32'h0, "STATUS after W1C");
endtask

// own interrupt on the wire and as a message
task automatic test_own_interrupt();
  bit [31:0] status;
  start();
  set_entry(2, '0);
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_FAULT);
  if (harness.irq) fail("irq high with nothing pending");
  send_handle(16'h1200, 2);
  do reg_read(REG_IRQ_STATUS, status); while (!status[IRQ_FAULT]);
  wait_cycles(2);
  if (!harness.irq) fail("irq low with FAULT set and enabled");
  reg_write(REG_IRQ_ENABLE, 32'h0);
  wait_cycles(2);
  if (harness.irq) fail("irq high two cycles after its enable was cleared");
  reg_write(REG_IRQ_ENABLE, 32'h1F);
  wait_cycles(2);
  if (!harness.irq) fail("irq low two cycles after its enable was set");
  reg_write(REG_IRQ_STATUS, 32'h1F);
  wait_cycles(4);
  if (harness.irq) fail("irq high four cycles after IRQ_STATUS was cleared");
  reconcile("wire");

  // as a message, several events before it is sent make one
  own_messages = 0;
  own_exact = 1;
  set_ctrl(ctrl_value | (32'h1 << CTRL_MSG_EN));
  invalidate(cmd_invalidate_all(), 1'b0, 1'b1);
  if (harness.irq) fail("irq high with MSG_EN set");
  reconcile("own message");
  set_msg_vector(32'h2C3);
  int_stall_percent = 100;
  wait_cycles(4);
  own_messages = 0;
  begin
    int index;
    index = cw_put(1'b1, 1'b1);
    cmd_doorbell();
    cw_wait(index, 1'b1);
  end
  send_handle(16'h1201, 2);
  do reg_read(REG_IRQ_STATUS, status); while (!status[IRQ_FAULT]);
  wait_cycles(10);
  if (harness.irq) fail("irq high with MSG_EN set");
  own_exact = 1;
  int_stall_percent = 0;
  reconcile("two events, one message");
  reg_read(REG_IRQ_STATUS, status);
  if (status[4:0] != 5'b00101) fail($sformatf("IRQ_STATUS %h after CWAIT and FAULT", status));
  reg_write(REG_IRQ_STATUS, 32'h1F);
  wait_cycles(4);
  own_messages = 0;
  send_handle(16'h1202, 2);
  reconcile("third message");
endtask

// responses with no transaction outstanding are dropped and flagged
task automatic test_axi_unexpected();
  start();
  for (int h = 0; h < 16; h++) set_entry(h, remap_to(h, 16'h1300));
  harness.mem.send_stray(1'b1, 27);
  harness.mem.send_stray(1'b0, 30, RESP_SLVERR);
  harness.mem.send_stray(1'b0, ID_FETCH);
  harness.mem.send_stray(1'b1, 5);
  harness.mem.send_stray(1'b0, ID_CMD);
  wait_cycles(200);
  reg_expect(REG_STATUS, 32'h3F, 32'h1 << STATUS_AXI_UNEXPECTED, "AXI_UNEXPECTED");
  reg_write(REG_STATUS, 32'h1 << STATUS_AXI_UNEXPECTED);
  reg_expect(REG_STATUS, 32'h3F, 32'h0, "AXI_UNEXPECTED cleared");
  for (int h = 0; h < 16; h++) send_handle(16'h1300, h);
  harness.mem.send_stray(1'b0, ID_CWAIT);
  harness.mem.send_stray(1'b1, ID_FETCH + 3);
  for (int h = 0; h < 16; h++) send_handle(16'h1300, h);
  invalidate(cmd_invalidate_all());
  reconcile("unexpected responses");
  expect_equal("messages", delivered, 32);
  reg_expect(REG_STATUS, 32'h3F, 32'h1 << STATUS_AXI_UNEXPECTED, "AXI_UNEXPECTED in traffic");
endtask

// reset with traffic in flight, then an MSI and a doorbell in the first cycle after it
task automatic test_reset_mid_traffic();
  bit [15:0] contained;
  start();
  contained = 16'h1400;
  void'(harness.cpu.add_descriptor(descriptor_at(0), 8'h44, 0));
  for (int h = 0; h < 32; h++)
    set_entry(h, h % 2 ? remap_to(h, 16'h1401) :
                posted_entry(1'b1, 0, 16'h1401, 8'(h), 1'b0, descriptor_at(0)));
  for (int h = 32; h < 36; h++) set_entry(h, '0);
  reg_write(REG_CONTAIN_CTRL, 32'h0000_0002);
  extras.push_back('{CODE_CONTAINED, contained, -1, 64'h0});
  send_handle(contained, 32);
  send_handle(contained, 33);
  reconcile("contained before reset");
  reg_expect(REG_CONTAIN_STATUS, 32'h0001_FFFF, {15'h0, 1'b1, contained}, "contained");

  for (int i = 0; i < 200; i++) send_handle(16'h1401, int'($urandom % 32));
  wait_cycles(urange(100, 400));
  rst_n <= 1'b0;
  wait_cycles(urange(1, 12));
  msi_pending.delete();
  board_reset();
  clear_memory();
  harness.cpu.clear();
  set_entry(0, remap_to(0, contained));
  send_handle(contained, 0);
  delivered = 0;
  @(posedge clk);
  rst_n <= 1'b1;
  reg_write(REG_CMD_TAIL, 32'h1);
  reg_expect(REG_CMD_TAIL, 32'hFFFF_FFFF, 32'h1, "CMD_TAIL written in the first cycle");
  reg_expect(REG_CONTAIN_STATUS, 32'hFFFF_FFFF, 32'h0, "CONTAIN_STATUS after reset");
  reconcile("first cycle after reset");
  expect_equal("message after reset", delivered, 1);

  reg_write(REG_CMD_BASE_LO, CMD_AT[31:0]);
  reg_write(REG_CMD_BASE_HI, 32'(CMD_AT[51:32]));
  cmd_entries = 256;
  cmd_tail = 0;
  begin
    int index;
    index = cw_put(1'b1, 1'b0);
    set_ctrl(32'h1);
    cw_wait(index, 1'b1);
  end
  cmd_wait();
  setup();
  for (int h = 0; h < 8; h++) set_entry(h, remap_to(h, 16'h1402));
  for (int h = 0; h < 8; h++) send_handle(16'h1402, h);
  reconcile("after reset");
endtask

// mixed traffic with software at work
task automatic test_random();
  int descriptors;
  int handles;
  int devices;
  int count;
  bit [15:0] rids[$];
  bit stop;
  mem_stall_percent = 15;
  int_stall_percent = 25;
  msi_gap_percent = 30;
  hang_bound = 8000;
  start(8, 0, 1);
  descriptors = 12;
  handles = 300;
  devices = 40;
  for (int d = 0; d < devices; d++) rids.push_back(16'h2000 + 16'($urandom % 2048));
  live_descriptors.delete();
  for (int d = 0; d < descriptors; d++)
    live_descriptors.push_back(harness.cpu.add_descriptor(descriptor_at(d), 8'($urandom),
                                                          d % 3 == 0));
  harness.cpu.sn_per_mille = 2;
  harness.cpu.migrate_per_mille = 1;

  // entries: mostly good, some faulting
  for (int h = 0; h < handles; h++) set_entry(h, random_entry(h, rids));
  set_error(table_base + 16 * 7, LINE_ERROR);
  set_error(descriptor_at(descriptors - 1) + 8, LINE_ERROR);
  count = 3000;

  stop = 1'b0;
  fork
    begin
      for (int i = 0; i < count; i++) begin
        int h;
        bit [15:0] rid;
        h = int'($urandom % (handles + 8));
        rid = rids[$urandom % rids.size()];
        if (versions.exists(h) && chance(85)) rid = owner_of(versions[h][$].value, rid);
        if (!sender_clear(h, rid) && versions.exists(h))
          rid = owner_of(versions[h][$].value, rid);
        if (chance(3)) send(rid, msi_compat_addr(8'($urandom)), $urandom);
        else if (!sender_clear(h, rid)) continue;
        else if (chance(5)) send(rid, msi_remap_addr(16'(h / 2), 1'b1), 32'(h - h / 2));
        else send_handle(rid, h);
        if (chance(5)) wait_sent();
        if (i % 500 == 499) wait_cycles(urange(0, 2000));
      end
      wait_sent();
      stop = 1'b1;
    end
    begin
      while (!stop) begin
        int h;
        int c;
        wait_cycles(urange(200, 3000));
        if (stop) break;
        if (chance(15)) begin
          move_descriptor(int'($urandom % live_descriptors.size()));
          continue;
        end
        c = urange(0, 3);
        h = int'($urandom % handles);
        if (chance(60)) begin
          int busy;
          busy_handle(handles, 400, busy);
          if (busy >= 0) h = busy;
        end
        h = h & ~((1 << c) - 1);
        for (int k = 0; k < (1 << c); k++) random_rewrite(h + k, rids);
        case ($urandom % 4)
          0: invalidate(cmd_invalidate_entries(c, 16'(h)), 1'b1, 1'b0);
          1: invalidate(cmd_invalidate_all(), 1'b0, 1'b1);
          2: invalidate(cmd_invalidate_entries(c, 16'(h)), 1'b1, 1'b1);
          default: begin
            inv_put(cmd_invalidate_entries(c, 16'(h)));
            cmd_doorbell();
            wait_cycles(urange(0, 400));
            invalidate(cmd_invalidate_entries(0, 16'(h)), 1'b1, 1'b0);
          end
        endcase
        if (chance(30)) log_consume();
      end
    end
    begin
      while (!stop) begin
        wait_cycles(500);
        log_consume();
      end
    end

    // m_int back-pressure in some stretches only, since the completion bound
    // holds while m_int_ready is high
    begin
      while (!stop) begin
        wait_cycles(urange(1000, 5000));
        int_stall_percent = chance(50) ? 0 : 25;
      end
    end
  join
  int_stall_percent = 25;
  harness.cpu.sn_per_mille = 0;
  harness.cpu.migrate_per_mille = 0;
  reconcile("random");
  $display("random: %0d entries rewritten, %0d with postings in flight, %0d kept",
           rewrites, rewrites_in_flight, rewrites_kept);
  $display("random: %0d descriptors moved", descriptor_moves);
  $display("random: cpu consumed %0d, notifications %0d, SN changes %0d, migrations %0d",
           harness.cpu.consumed, harness.cpu.notifications, harness.cpu.sn_changes,
           harness.cpu.migrations);
endtask

// a few draws for a value that keeps the entry's interrupts in flight clear
function automatic void random_rewrite(int h, bit [15:0] rids[$]);
  for (int tries = 0; tries < 8; tries++) begin
    bit [127:0] value;
    value = random_entry(h, rids);
    if (rewrite_clear(h, value)) begin
      rewrites++;
      rewrites_in_flight += int'(posting_in_flight(h));
      set_entry(h, value);
      return;
    end
  end
  rewrites_kept++;
endfunction

// a requester the entry admits, any function of the device under SQ 1
function automatic bit [15:0] owner_of(bit [127:0] e, bit [15:0] other);
  if (!e[0]) return other;
  if (e[3:2] == 1) return {e[31:19], 3'($urandom)};
  return e[31:16];
endfunction

function automatic bit [127:0] random_entry(int h, bit [15:0] rids[$]);
  bit [15:0] sid;
  int pick;
  sid = rids[$urandom % rids.size()];
  pick = int'($urandom % 100);
  if (pick < 45)
    return remap_entry(1'b1, urange(0, 2), sid, 8'($urandom), 2'(urange(0, 2)),
                       REMAP_DEST | 32'(h << 8) | 32'($urandom % 256));
  if (pick < 85) begin
    int d;
    d = live_descriptors[$urandom % live_descriptors.size()];
    return posted_entry(1'b1, urange(0, 2), sid, 8'($urandom), harness.cpu.desc_urgent[d] == 1,
                        harness.cpu.desc_base[d]);
  end
  if (pick < 92) return remap_entry(1'b0, 0, sid, 8'($urandom), 2'd0, 32'($urandom));
  if (pick < 96) return remap_to(h, sid, 3);
  return remap_to(h, sid) | (128'h1 << urange(100, 127));
endfunction

// table moves
localparam bit [51:0] OLD_TABLE = 52'h0_0030_0000_0000;
localparam bit [51:0] NEW_TABLE = 52'h0_0030_0010_0000;
localparam bit [15:0] MOVE_RID = 16'h0137;
localparam int MOVE_HANDLE = 'h37;

// first entry read at either address issued at or after the cycle, or -1
function automatic int fetch_at(bit [51:0] first, bit [51:0] second, longint since);
  foreach (fetch_log[i])
    if (fetch_log[i].cycle >= since && (fetch_log[i].addr == first || fetch_log[i].addr == second))
      return i;
  return -1;
endfunction

task automatic wait_fetch_at(bit [51:0] first, bit [51:0] second, longint since, int timeout,
                             output int index);
  index = fetch_at(first, second, since);
  while (index < 0 && cycle - since < timeout) begin
    @(posedge clk);
    index = fetch_at(first, second, since);
  end
endtask

function automatic int messages_since(longint since, bit [31:0] mask, bit [31:0] dest);
  int n;
  n = 0;
  foreach (int_log[i]) if (int_log[i].cycle > since && (int_log[i].dest & mask) == dest) n++;
  return n;
endfunction

// An MSI of MOVE_HANDLE misses and its entry read is held while the table
// moves. The read returns once CMD_HEAD has passed the invalidation, so the
// fetch is stale by then and must read the new table.
task automatic held_move(int size, bit [127:0] values[int], output int wait_index,
                         output longint moved, output longint invalidated);
  longint start;
  int first;
  int inv_index;
  bit [31:0] head;
  start = cycle;
  harness.mem.hold_read(OLD_TABLE + 16 * MOVE_HANDLE);
  send_handle(MOVE_RID, MOVE_HANDLE);
  wait_fetch_at(OLD_TABLE + 16 * MOVE_HANDLE, OLD_TABLE + 16 * MOVE_HANDLE, start, 2000, first);
  if (first < 0) fail("no entry read of handle 37h in the old table");
  moved = cycle;
  move_table(NEW_TABLE, size, values);
  inv_index = cmd_tail;
  inv_put(cmd_invalidate_all());
  wait_index = cw_put(1'b1, 1'b0);
  cmd_doorbell();
  do reg_read(REG_CMD_HEAD, head); while (head == 32'(inv_index) && cycle - moved < 5000);
  invalidated = cycle;
  harness.mem.release_read(OLD_TABLE + 16 * MOVE_HANDLE);
endtask

task automatic test_table_move_stale_fetch();
  bit [127:0] values[int];
  int index;
  int reread;
  longint moved;
  longint invalidated;
  longint completed;
  mem_latency_min = 4;
  mem_latency_max = 4;
  mem_stall_percent = 0;
  int_stall_percent = 0;
  start(9);
  set_table(9, OLD_TABLE);
  for (int h = 'h30; h < 'h40; h++) begin
    set_entry(h, remap_entry(1'b1, 0, MOVE_RID, 8'(h), 2'd0, 32'h0011_1100 | 32'(h)));
    values[h] = remap_entry(1'b1, 0, MOVE_RID, 8'(h), 2'd1, 32'h0022_2200 | 32'(h));
  end
  set_entry(MOVE_HANDLE, remap_entry(1'b1, 0, MOVE_RID, 8'h37, 2'd0, 32'h0011_1111));
  values[MOVE_HANDLE] = remap_entry(1'b1, 0, MOVE_RID, 8'h37, 2'd1, 32'h0022_2222);

  // neighbours cached from the old table
  for (int h = 'h30; h < 'h40; h++) if (h != MOVE_HANDLE) send_handle(MOVE_RID, h);
  reconcile("old table");

  held_move(9, values, index, moved, invalidated);
  wait_fetch_at(OLD_TABLE + 16 * MOVE_HANDLE, NEW_TABLE + 16 * MOVE_HANDLE, invalidated, 2000,
                reread);
  if (reread < 0) fail("entry of handle 37h not read again after its stale fetch");
  else if (fetch_log[reread].addr != NEW_TABLE + 16 * MOVE_HANDLE)
    fail($sformatf("entry of handle 37h read again at %h in cycle %0d, expected %h",
                   fetch_log[reread].addr, fetch_log[reread].cycle,
                   NEW_TABLE + 16 * MOVE_HANDLE));
  cw_wait(index, 1'b1);
  cmd_wait();
  completed = cycle;
  retire_tables();

  for (int k = 0; k < 8; k++) begin
    send_handle(MOVE_RID, MOVE_HANDLE);
    send_handle(MOVE_RID, 'h30 + (k % 7));
    wait_cycles(urange(0, 20));
  end
  reconcile("new table");

  // the read was held past the invalidation, so nothing may use the old table
  foreach (int_log[i])
    if (int_log[i].cycle > moved && int_log[i].dest[31:16] == 16'h0011)
      fail($sformatf("message dest %h vector %h kind %0d in cycle %0d from the old table",
                     int_log[i].dest, int_log[i].vector, int_log[i].kind, int_log[i].cycle));
    else if (int_log[i].cycle > moved && int_log[i].dest == 32'h0022_2222 &&
             (int_log[i].vector != 8'h37 || int_log[i].kind != 2'd1))
      fail($sformatf("message dest %h vector %h kind %0d in cycle %0d, expected vector 37 kind 1",
                     int_log[i].dest, int_log[i].vector, int_log[i].kind, int_log[i].cycle));
  expect_equal("messages of handle 37h from the new table",
               messages_since(moved, 32'hFFFF_FFFF, 32'h0022_2222), 9);
  expect_equal("messages of handle 37h after the completion wait",
               messages_since(completed, 32'hFFFF_FFFF, 32'h0022_2222), 8);
endtask

// The same move with TABLE_SIZE cut to 3, which leaves the held handle 37h
// beyond the new table. The line at its place in the new table is present, so
// that a read there shows in the message.
task automatic test_table_shrink_in_flight();
  bit [127:0] values[int];
  int index;
  int reread;
  int range_faults;
  longint moved;
  longint invalidated;
  mem_latency_min = 4;
  mem_latency_max = 4;
  mem_stall_percent = 0;
  int_stall_percent = 0;
  start(9);
  set_table(9, OLD_TABLE);
  for (int h = 0; h < 16; h++) begin
    set_entry(h, remap_entry(1'b1, 0, MOVE_RID, 8'(h), 2'd0, 32'h0011_1100 | 32'(h)));
    values[h] = remap_entry(1'b1, 0, MOVE_RID, 8'(h), 2'd1, 32'h0022_2200 | 32'(h));
  end
  set_entry(MOVE_HANDLE, remap_entry(1'b1, 0, MOVE_RID, 8'h37, 2'd0, 32'h0011_1111));
  write_line(NEW_TABLE + 16 * MOVE_HANDLE,
             remap_entry(1'b1, 0, MOVE_RID, 8'h37, 2'd1, 32'h0033_3333));
  for (int h = 0; h < 16; h++) send_handle(MOVE_RID, h);
  reconcile("old table");

  held_move(3, values, index, moved, invalidated);
  wait_fetch_at(OLD_TABLE + 16 * MOVE_HANDLE, NEW_TABLE + 16 * MOVE_HANDLE, invalidated, 2000,
                reread);
  if (reread >= 0 && fetch_log[reread].addr == OLD_TABLE + 16 * MOVE_HANDLE)
    fail($sformatf("entry of handle 37h read again at %h in cycle %0d, in the old table",
                   fetch_log[reread].addr, fetch_log[reread].cycle));
  cw_wait(index, 1'b1);
  cmd_wait();
  retire_tables();

  for (int k = 0; k < 4; k++) begin
    send_handle(MOVE_RID, MOVE_HANDLE);
    send_handle(MOVE_RID, k);
  end
  reconcile("small table");

  foreach (int_log[i])
    if (int_log[i].cycle > moved && int_log[i].dest[31:16] == 16'h0011)
      fail($sformatf("message dest %h vector %h kind %0d in cycle %0d from the old table",
                     int_log[i].dest, int_log[i].vector, int_log[i].kind, int_log[i].cycle));
  range_faults = 0;
  foreach (records[i])
    if (records[i].code == CODE_HANDLE_RANGE && records[i].handle == 16'(MOVE_HANDLE))
      range_faults += int'(records[i].repeats) + 1;
  if (range_faults < 4)
    fail($sformatf("%0d HANDLE_RANGE faults of handle 37h, expected 4 after the move", range_faults));
  expect_equal("messages of handles 0 to 3 from the new table",
               messages_since(moved, 32'hFFFF_FF00, 32'h0022_2200), 4);
  $display("table shrink: interrupt in flight read again %s, %0d messages from beyond the table, %0d HANDLE_RANGE faults",
           reread < 0 ? "never" : $sformatf("at %h", fetch_log[reread].addr),
           messages_since(moved, 32'hFFFF_FFFF, 32'h0033_3333), range_faults - 4);
endtask

// Entries of the random moves carry the table's round and the handle in DEST.
// The source check of a handle is the same in every table, so an interrupt in
// flight across a move is delivered from one table or the other and never
// faults, which keeps the scoreboard's choice of interrupt for each message exact.
function automatic bit [127:0] moved_entry(int round, int h, bit [15:0] rids[$]);
  return remap_entry(1'b1, h % 3, rids[h % rids.size()], 8'($urandom), 2'(urange(0, 2)),
                     32'h5000_0000 | 32'(round << 16) | 32'(h));
endfunction

// a retired table is scribbled, so any later use of it shows in the message
function automatic void scribble_table(bit [51:0] base, int size);
  for (int h = 0; h < (1 << (size + 1)); h++) begin
    bit [127:0] e;
    e = read_line(base + 52'(16 * h));
    write_line(base + 52'(16 * h), remap_entry(1'b1, e[3:2] == 2'd3 ? 0 : int'(e[3:2]), e[31:16],
                                               e[39:32], 2'd0, 32'hBAD0_0000 | 32'(h)));
  end
endfunction

function automatic bit pending_from(int limit);
  foreach (msi_pending[i]) if (int'(msi_pending[i].addr[19:4]) >= limit) return 1'b1;
  return 1'b0;
endfunction

// rounds of table moves under remapped traffic, with entry reads held at random
task automatic test_table_move_random();
  bit [15:0] rids[$];
  longint retired_at[int];
  int rounds;
  int limit;
  int shrinks;
  bit stop;
  mem_stall_percent = 10;
  int_stall_percent = 0;
  fetch_hold_percent = 25;
  fetch_hold_max = 800;
  hang_bound = 20000;
  start(8, 0, 1);
  for (int d = 0; d < 12; d++) rids.push_back(16'h4000 + 16'(d * 256) + 16'($urandom % 256));
  set_table(8, OLD_TABLE);
  for (int h = 0; h < (1 << 9); h++) set_entry(h, moved_entry(0, h, rids));
  rounds = 8;
  limit = 1 << 9;
  shrinks = 0;
  stop = 1'b0;
  fork
    while (!stop) begin
      int h;
      while (msi_pending.size() > 8) @(posedge clk);
      h = int'($urandom % (chance(70) ? 64 : limit));
      send_handle(owner_of(versions[h][$].value, rids[$urandom % rids.size()]), h);
      if (chance(30)) wait_cycles(urange(1, 20));
    end
    begin
      for (int round = 1; round <= rounds; round++) begin
        bit [127:0] values[int];
        bit [51:0] old_base;
        int old_size;
        int size;
        int pick;
        wait_cycles(urange(300, 2500));
        old_base = table_base;
        old_size = table_size;
        size = urange(5, 9);
        if (size < old_size) shrinks++;
        if ((1 << (size + 1)) < limit) limit = 1 << (size + 1);
        while (pending_from(limit)) @(posedge clk);
        for (int h = 0; h < (1 << (size + 1)); h++) values[h] = moved_entry(round, h, rids);
        move_table(OLD_TABLE + (52'(round) << 20), size, values);
        pick = int'($urandom % 3);
        invalidate(cmd_invalidate_all(), pick != 1, pick != 0);
        retired_at[round - 1] = cycle;
        retire_tables();
        scribble_table(old_base, old_size);
        limit = 1 << (size + 1);
        log_consume();
      end
      stop = 1'b1;
    end
  join
  fetch_hold_percent = 0;
  reconcile("table moves");

  foreach (int_log[i]) begin
    int round;
    round = int'(int_log[i].dest[23:16]);
    if (int_log[i].dest[31:20] == 12'hBAD)
      fail($sformatf("message dest %h in cycle %0d from a scribbled table", int_log[i].dest,
                     int_log[i].cycle));
    else if (int_log[i].dest[31:24] == 8'h50 && retired_at.exists(round) &&
             int_log[i].cycle > retired_at[round])
      fail($sformatf("message dest %h in cycle %0d from the table of round %0d, retired at %0d",
                     int_log[i].dest, int_log[i].cycle, round, retired_at[round]));
  end
  $display("table moves: %0d rounds, %0d shrinking, %0d messages, %0d HANDLE_RANGE faults",
           rounds, shrinks, delivered, logged_faults(CODE_HANDLE_RANGE));
  $display("table moves: %0d entry reads answered after their table retired", late_reads);
endtask

// The low half of TABLE_BASE is held until TABLE_BASE_HI is written, so the
// reads in between stay in the old table. The line at the old high half and
// the new low half holds a third table that a mixed base would show.
localparam bit [51:0] HALVES_TABLE = 52'h0_0031_0010_0000;
localparam bit [51:0] MIXED_TABLE = {OLD_TABLE[51:32], HALVES_TABLE[31:0]};
localparam bit [15:0] HALVES_RID = 16'h0142;
localparam int HALVES_HANDLES = 16;

task automatic expect_fetches(bit [51:0] base, longint since, string what);
  int reads;
  reads = 0;
  foreach (fetch_log[i]) begin
    if (fetch_log[i].cycle < since) continue;
    if (fetch_log[i].addr < base || fetch_log[i].addr >= base + 16 * HALVES_HANDLES)
      fail($sformatf("%s: entry read at %h in cycle %0d, expected the table at %h", what,
                     fetch_log[i].addr, fetch_log[i].cycle, base));
    else reads++;
  end
  if (reads < HALVES_HANDLES)
    fail($sformatf("%s: %0d entry reads from the table at %h, expected at least %0d", what, reads,
                   base, HALVES_HANDLES));
endtask

task automatic expect_messages(bit [31:0] dest, longint since, string what);
  foreach (int_log[i])
    if (int_log[i].cycle > since && int_log[i].dest[31:8] != dest[31:8])
      fail($sformatf("%s: message dest %h vector %h in cycle %0d, expected dest %h", what,
                     int_log[i].dest, int_log[i].vector, int_log[i].cycle, dest));
  expect_equal({what, ": messages"}, messages_since(since, 32'hFFFF_FF00, dest), HALVES_HANDLES);
endtask

task automatic test_table_base_halves();
  bit [127:0] values[int];
  longint held;
  longint moved;
  start();
  set_table(7, OLD_TABLE);
  for (int h = 0; h < HALVES_HANDLES; h++) begin
    set_entry(h, remap_entry(1'b1, 0, HALVES_RID, 8'h40 + 8'(h), 2'd0, 32'h0011_1100 | 32'(h)));
    values[h] = remap_entry(1'b1, 0, HALVES_RID, 8'h40 + 8'(h), 2'd1, 32'h0022_2200 | 32'(h));
    write_line(HALVES_TABLE + 52'(16 * h), values[h]);
    write_line(MIXED_TABLE + 52'(16 * h),
               remap_entry(1'b1, 0, HALVES_RID, 8'h40 + 8'(h), 2'd2, 32'hBAD0_0000 | 32'(h)));
  end
  for (int h = 0; h < HALVES_HANDLES; h++) send_handle(HALVES_RID, h);
  reconcile("old table");

  // low half only
  held = cycle;
  reg_write(REG_TABLE_BASE_LO, HALVES_TABLE[31:0]);
  reg_expect(REG_TABLE_BASE_LO, 32'hFFFF_FFFF, HALVES_TABLE[31:0], "TABLE_BASE_LO held");
  reg_expect(REG_TABLE_BASE_HI, 32'hFFFF_FFFF, 32'(OLD_TABLE[51:32]), "TABLE_BASE_HI unchanged");
  invalidate(cmd_invalidate_all());
  for (int h = 0; h < HALVES_HANDLES; h++) send_handle(HALVES_RID, h);
  reconcile("low half held");
  expect_fetches(OLD_TABLE, held, "low half held");
  expect_messages(32'h0011_1100, held, "low half held");

  // high half completes the move
  table_moved(HALVES_TABLE, 7);
  foreach (values[h]) set_entry(h, values[h]);
  moved = cycle;
  reg_write(REG_TABLE_BASE_HI, 32'(HALVES_TABLE[51:32]));
  invalidate(cmd_invalidate_all());
  retire_tables();
  for (int h = 0; h < HALVES_HANDLES; h++) send_handle(HALVES_RID, h);
  reconcile("both halves written");
  expect_fetches(HALVES_TABLE, moved, "both halves written");
  expect_messages(32'h0022_2200, moved, "both halves written");
endtask

// MSG_VECTOR refuses kind 3 and keeps the kind it had
task automatic msg_vector_expect(bit [31:0] data, bit [3:0] strobe, string what);
  set_msg_vector(data, strobe);
  reg_expect(REG_MSG_VECTOR, 32'hFFFF_FFFF, 32'(own_vector), what);
endtask

task automatic own_message_expect(string what);
  int index;
  own_messages = 0;
  own_exact = 1;
  own_seen.delete();
  index = cw_put(1'b0, 1'b1);
  reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT);
  cmd_doorbell();
  cw_wait(index, 1'b0);
  cmd_wait();
  reconcile(what);
  foreach (own_seen[i])
    if (own_seen[i].vector != own_vector[7:0] || own_seen[i].kind != own_vector[9:8])
      fail($sformatf("%s: own message vector %h kind %0d, expected vector %h kind %0d", what,
                     own_seen[i].vector, own_seen[i].kind, own_vector[7:0], own_vector[9:8]));
endtask

task automatic test_own_message_kind();
  bit [31:0] back;
  start();
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CWAIT);
  set_ctrl(ctrl_value | (32'h1 << CTRL_MSG_EN));
  msg_vector_expect(32'h3A5, 4'hF, "kind 3 over kind 0");
  own_message_expect("kind 3 over kind 0");

  msg_vector_expect(32'h1A5, 4'hF, "kind 1");
  msg_vector_expect(32'h35A, 4'hF, "kind 3 over kind 1");
  own_message_expect("kind 3 over kind 1");

  // byte strobes
  msg_vector_expect(32'h300, 4'b0010, "kind 3 in byte 1 alone");
  msg_vector_expect(32'h3C3, 4'b0001, "vector byte alone");
  msg_vector_expect(32'h200, 4'b0010, "kind 2 in byte 1 alone");
  msg_vector_expect(32'hFFFF_FFFF, 4'hF, "ones");
  own_message_expect("ones over kind 2");

  // read in the transfer right after the write
  harness.apb.write_read(REG_MSG_VECTOR, 32'h3A5, back);
  own_vector = 10'(rw_written(REG_MSG_VECTOR, 32'(own_vector), 32'h3A5, 4'hF));
  if (back != 32'(own_vector))
    fail($sformatf("MSG_VECTOR reads %h in the transfer after a write of 3A5, expected %h", back,
                   own_vector));
  own_message_expect("kind 3 read back at once");
endtask

// each test runs in a process of its own, which keeps every process small
int chosen = -1;
bit test_over;

initial begin
  wait (chosen == 0);
  test_smoke();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 1);
  test_hit_latency();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 2);
  test_remap_throughput();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 3);
  test_posted();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 4);
  test_posting_errors();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 5);
  test_post_throughput();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 6);
  test_subhandle_range();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 7);
  test_compat();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 8);
  test_entry_checks();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 9);
  test_table_read_error();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 10);
  test_invalidate();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 11);
  test_containment();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 12);
  test_fault_log();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 13);
  test_log_overflow();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 14);
  test_illegal_command();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 15);
  test_command_read_error();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 16);
  test_registers();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 17);
  test_register_readback();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 18);
  test_own_interrupt();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 19);
  test_axi_unexpected();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 20);
  test_reset_mid_traffic();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 21);
  test_random();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 22);
  test_table_move_stale_fetch();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 23);
  test_table_shrink_in_flight();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 24);
  test_table_move_random();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 25);
  test_own_message_kind();
  test_over = 1'b1;
end

initial begin
  wait (chosen == 26);
  test_table_base_halves();
  test_over = 1'b1;
end

task automatic run_test(string name);
  case (name)
    "smoke": chosen = 0;
    "hit_latency": chosen = 1;
    "remap_throughput": chosen = 2;
    "posted": chosen = 3;
    "posting_errors": chosen = 4;
    "post_throughput": chosen = 5;
    "subhandle_range": chosen = 6;
    "compat": chosen = 7;
    "entry_checks": chosen = 8;
    "table_read_error": chosen = 9;
    "invalidate": chosen = 10;
    "containment": chosen = 11;
    "fault_log": chosen = 12;
    "log_overflow": chosen = 13;
    "illegal_command": chosen = 14;
    "command_read_error": chosen = 15;
    "registers": chosen = 16;
    "register_readback": chosen = 17;
    "own_interrupt": chosen = 18;
    "axi_unexpected": chosen = 19;
    "reset_mid_traffic": chosen = 20;
    "random": chosen = 21;
    "table_move_stale_fetch": chosen = 22;
    "table_shrink_in_flight": chosen = 23;
    "table_move_random": chosen = 24;
    "own_message_kind": chosen = 25;
    "table_base_halves": chosen = 26;
    default: $fatal(1, "unknown test %s", name);
  endcase
  wait (test_over);
endtask
