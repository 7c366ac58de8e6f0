// error responses on event record writes

// index of the first event write at an address from a cycle on, -1 if none
function automatic int record_attempt(bit [51:0] address, longint from_cycle, bit [1:0] resp);
  foreach (axi_writes[i])
    if (axi_writes[i].id == 14 && axi_writes[i].addr == address &&
        axi_writes[i].aw_cycle >= from_cycle && axi_writes[i].b_cycle >= 0 &&
        axi_writes[i].resp == resp)
      return i;
  return -1;
endfunction

// event writes whose address was taken in a window
function automatic int record_writes_between(longint from_cycle, longint to_cycle);
  return count_writes(14, from_cycle, to_cycle);
endfunction

task automatic wait_attempt(bit [51:0] address, longint from_cycle, bit [1:0] resp, string what,
                            output int index);
  int waited;
  waited = 0;
  index = record_attempt(address, from_cycle, resp);
  while (index < 0 && waited < 5000) begin
    wait_cycles(10);
    waited += 10;
    index = record_attempt(address, from_cycle, resp);
  end
  if (index < 0) fail($sformatf("%s: no event write at %h", what, address));
endtask

// records in ring order, request events only, and the command events on their own
task automatic expect_request_records(string what, int from, event_t expected[$],
                                      event_t commands[$]);
  event_t requests[$];
  int found;
  for (int i = from; i < ring_events.size(); i++) begin
    if (ring_events[i].kind == `SK_EVT_ILLEGAL_COMMAND) begin
      found = 0;
      foreach (commands[j]) if (same_event(commands[j], ring_events[i])) found = 1;
      if (!found) fail($sformatf("%s: unexpected %s", what, event_text(ring_events[i])));
    end else requests.push_back(ring_events[i]);
  end
  found = 0;
  for (int i = from; i < ring_events.size(); i++)
    if (ring_events[i].kind == `SK_EVT_ILLEGAL_COMMAND) found++;
  if (found != commands.size())
    fail($sformatf("%s: %0d command records, %0d expected", what, found, commands.size()));
  if (requests.size() != expected.size())
    fail($sformatf("%s: %0d request records, %0d expected", what, requests.size(),
                   expected.size()));
  foreach (expected[i])
    if (i < requests.size() && !same_event(requests[i], expected[i]))
      fail($sformatf("%s: record %0d is %s, expected %s", what, i, event_text(requests[i]),
                     event_text(expected[i])));
endtask

task automatic test_event_write_error();
  bit [63:0] page;
  bit [31:0] tail;
  bit [31:0] value;
  bit [51:0] failed_address;
  longint mark;
  longint resumed;
  int failed;
  int retry;
  int index;
  int from;
  event_t expected[$];
  event_t commands[$];
  bit [3:0] PF;

  sys_start(64, 8, 6);
  set_watchdog(400000);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  PF = `SK_EVT_IO_PAGE_FAULT;
  page = MERGE_PAGE;
  write_device(10, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 16'd10));
  write_device(14, plain_dte(`SK_MODE_BLOCKED, 1, 1, 1, 16'd14));
  reg_write(`SK_REG_IRQ_ENABLE, 32'hf);
  blocked_fault(10, page + 64'h40_0000, 0);
  blocked_fault(14, page + 64'h40_0000, 0);

  // SLVERR on the next record: writing stops with it queued and the tail in place
  stop_writing(tail);
  failed_address = EVT_BASE + 52'(tail);
  mark = cycle;
  blocked_fault(10, page + 64'h40, 0);
  expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, 0, 1, page + 64'h40));
  wait_status(1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR, "EVT_ERROR after SLVERR");
  wait_attempt(failed_address, mark, `SK_AXI_RESP_SLVERR, "failed record", failed);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, tail, "tail at the failed record");
  expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 0, "no cause for a failed record");
  expect_irq(0, "failed record write");
  if (failed >= 0 && !same_event(decode_event(axi_writes[failed].data), expected[0]))
    fail($sformatf("failed write carried %s", event_text(decode_event(axi_writes[failed].data))));

  // while stopped, events queue up to eight records, a repeat of the youngest merges,
  // and the rest are dropped
  for (int k = 1; k < 8; k++) begin
    blocked_fault(10, page + 64'(k) * 64'h1000, k % 2);
    expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 10, 0, 0, k % 2, (k == 7) ? 2 : 1,
                                    page + 64'(k) * 64'h1000));
  end
  blocked_fault(10, page + 64'h7010, 0);
  for (int k = 8; k < 11; k++) blocked_fault(10, page + 64'(k) * 64'h1000, 0);
  blocked_fault(10, page + 64'ha020, 1);
  expect_drops(4, "events beyond the queue while writing is stopped");
  expect_reg(`SK_REG_STATUS, 32'h7, (1 << `SK_STATUS_EVT_OVERFLOW) | (1 << `SK_STATUS_EVT_ERROR),
             "overflow and error while stopped");
  expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 1 << `SK_IRQ_OVERFLOW, "overflow cause while stopped");
  expect_irq(1, "overflow cause while stopped");
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, tail, "tail while stopped");

  // No delay is given between the error response and the stop. Writes whose
  // address is taken more than four cycles after it count as written after
  // the stop.
  if (failed >= 0 && record_writes_between(axi_writes[failed].b_cycle + 5, cycle) != 0)
    fail($sformatf("%0d event writes after the error response",
                   record_writes_between(axi_writes[failed].b_cycle + 5, cycle)));

  // a resume that meets the error again retries the same record and stops again
  mark = cycle;
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR);
  wait_attempt(failed_address, mark, `SK_AXI_RESP_SLVERR, "retried record", retry);
  wait_status(1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR, "EVT_ERROR after the retry");
  if (failed >= 0 && retry >= 0 && axi_writes[retry].data != axi_writes[failed].data)
    fail("retried record differs from the failed one");
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, tail, "tail after a failed retry");

  // the error gone, writing resumes with the failed record and the tail moves on
  from = ring_events.size();
  error_line.delete();
  resumed = cycle;
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR);
  settle_events();
  expect_reg(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR, 0, "EVT_ERROR cleared");
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, (tail + 8 * 16) % (64 * 16),
             "tail after eight records");
  expect_reg(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_EVENT, 1 << `SK_IRQ_EVENT, "event-written cause");
  expect_reg(`SK_REG_DROP_COUNT, 32'hffff_ffff, 4, "drop count after the resume");
  index = -1;
  foreach (axi_writes[i])
    if (index < 0 && axi_writes[i].id == 14 && axi_writes[i].aw_cycle >= resumed) index = i;
  if (index < 0 || axi_writes[index].addr != failed_address)
    fail("first event write after the resume is not the failed record");
  commands.delete();
  expect_request_records("after the resume", from, expected, commands);

  // MSI on and a slow memory, with records in flight when the second one fails
  reg_write(`SK_REG_MSI_ADDR_LO, MSI_BASE[31:0]);
  reg_write(`SK_REG_MSI_ADDR_HI, 32'(MSI_BASE[51:32]));
  reg_write(`SK_REG_MSI_DATA, 32'h5eed_0e77);
  settle_events();
  reg_value(`SK_REG_EVT_TAIL, tail);
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_OVERFLOW);
  reg_write(`SK_REG_DROP_COUNT, 0);
  set_ctrl(ctrl_value | (1 << `SK_CTRL_MSI_EN));
  mem_latency_min = 150;
  mem_latency_max = 300;
  failed_address = EVT_BASE + 52'((tail + 16) % (64 * 16));
  error_line[failed_address[51:4]] = 1'b1;
  from = ring_events.size();
  expected.delete();
  mark = cycle;
  for (int k = 0; k < 3; k++) begin
    harness.rc.send(14, 0, 0, page + 64'(k) * 64'h1000, 8, 0, `SK_KIND_UNTRANSLATED);
    expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 14, 0, 0, 0, 1, page + 64'(k) * 64'h1000));
  end
  harness.rc.wait_responses();
  wait_status(1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR,
              "EVT_ERROR on the second record");
  wait_cycles(700);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, (tail + 16) % (64 * 16),
             "tail past the first record only");
  expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 1 << `SK_IRQ_EVENT,
             "event-written cause of the first record");
  index = record_write(EVT_BASE + 52'(tail), mark);
  if (msi_count(mark) != 1) fail($sformatf("%0d MSIs for the first record", msi_count(mark)));
  else if (index < 0) fail("first record write not seen");
  else if (axi_writes[find_write(15, mark)].aw_cycle <= axi_writes[index].b_cycle)
    fail("MSI of the first record ahead of its write response");

  // the ring halts while writing is stopped: the halt MSI does not wait for its record
  begin
    bit [127:0] bad;
    int offset;
    bad = cmd_inv_device(3);
    bad[100] = 1'b1;
    offset = cmd_tail * 16;
    mark = cycle;
    cmd_one(bad);
    wait_status(1 << `SK_STATUS_CMD_HALTED, 1 << `SK_STATUS_CMD_HALTED, "ring halted");
    wait_cycles(700);
    commands.delete();
    commands.push_back(command_event(`SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RESERVED, offset));
    expect_reg(`SK_REG_IRQ_STATUS, 32'h8, 32'h8, "ring-halted cause");
    expect_reg(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR, 1 << `SK_STATUS_EVT_ERROR,
               "writing still stopped");
    if (msi_count(mark) != 1)
      fail($sformatf("%0d MSIs for the halt while writing is stopped", msi_count(mark)));
    mem[(CMD_BASE+52'(offset))>>4] = cmd_inv_device(3);
    reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_CMD_HALTED);
    wait_cmd_idle();
  end

  // five more fill the queue of eight, the sixth is dropped and sends the overflow MSI
  mark = cycle;
  for (int k = 3; k < 9; k++) begin
    blocked_fault(14, page + 64'(k) * 64'h1000, 1);
    if (k < 8)
      expected.push_back(merge_record(PF, `SK_PF_BLOCKED, 14, 0, 0, 1, 1,
                                      page + 64'(k) * 64'h1000));
  end
  expect_drops(1, "ninth record while stopped");
  wait_cycles(500);
  if (msi_count(mark) != 1) fail($sformatf("%0d MSIs for the overflow", msi_count(mark)));
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, (tail + 16) % (64 * 16), "tail still stopped");

  failed = record_attempt(failed_address, 0, `SK_AXI_RESP_SLVERR);
  if (failed < 0) fail("no error response seen on the second record");
  else if (record_writes_between(axi_writes[failed].b_cycle + 5, cycle) != 0)
    fail($sformatf("%0d event writes after the error response on the second record",
                   record_writes_between(axi_writes[failed].b_cycle + 5, cycle)));

  // resume: with the event-written cause cleared, one MSI after the first record written
  reg_write(`SK_REG_IRQ_STATUS, 1 << `SK_IRQ_EVENT);
  error_line.delete();
  resumed = cycle;
  reg_write(`SK_REG_STATUS, 1 << `SK_STATUS_EVT_ERROR);
  settle_events();
  wait_cycles(500);
  index = record_attempt(failed_address, resumed, `SK_AXI_RESP_OKAY);
  if (index < 0) fail("failed record not written after the resume");
  else begin
    if (msi_count(resumed) != 1)
      fail($sformatf("%0d MSIs after the resume", msi_count(resumed)));
    else if (axi_writes[find_write(15, resumed)].aw_cycle <= axi_writes[index].b_cycle)
      fail("event-written MSI ahead of the write response of the resumed record");
  end
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, (tail + 9 * 16) % (64 * 16),
             "tail after the resume");
  expect_request_records("with MSI", from, expected, commands);
  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_MSI_EN));
  reg_value(`SK_REG_DROP_COUNT, value);
  if (value != 1) fail($sformatf("DROP_COUNT %0d at the end, 1 expected", value));
endtask
