// read beats and write responses on AXI IDs with nothing outstanding

typedef struct {
  bit [31:0] status;
  bit [31:0] irq_status;
  bit [31:0] event_tail;
  bit [31:0] command_head;
  bit [31:0] waits_done;
  bit [31:0] dropped;
} unexpected_state_t;

int unexpected_page;
bit unexpected_busy;

task automatic unexpected_state(output unexpected_state_t s);
  reg_value(`SK_REG_STATUS, s.status);
  reg_value(`SK_REG_IRQ_STATUS, s.irq_status);
  reg_value(`SK_REG_EVT_TAIL, s.event_tail);
  reg_value(`SK_REG_CMD_HEAD, s.command_head);
  reg_value(`SK_REG_CW_STATUS, s.waits_done);
  reg_value(`SK_REG_DROP_COUNT, s.dropped);
endtask

// the memory model waits until the ID is idle on its channel
task automatic unexpected_send(bit write, int id, bit [1:0] resp);
  int sent;
  int waited;
  sent = harness.memory.strays_sent;
  harness.memory.send_stray(write, id, resp);
  waited = 0;
  while (harness.memory.strays_sent == sent && waited < 20000) begin
    @(posedge clk);
    waited++;
  end
  if (harness.memory.strays_sent == sent)
    fail($sformatf(
         "%s on ID %0d not sent within 20000 cycles", write ? "write response" : "read beat", id));
  unexpected_busy = harness.rc.outstanding > 0;
  wait_cycles(20);
endtask

task automatic unexpected_status(bit set, string what);
  bit [31:0] status;
  reg_value(`SK_REG_STATUS, status);
  if (status[`SK_STATUS_AXI_UNEXPECTED] != set)
    fail($sformatf("%s: STATUS %h, AXI_UNEXPECTED expected %0d", what, status, set));
endtask

// faults are kept few, so that the event queue drops none and every record
// is checked
function automatic bit unexpected_writable(bit [63:0] va);
  pred_t p;
  p = predict(1, 1'b0, 20'h0, va, 8, 1'b1, `SK_KIND_UNTRANSLATED);
  return !p.abort;
endfunction

// misses on fresh pages after the device entries are dropped, so every
// walker and context fetch ID is used again, then a completion wait
task automatic unexpected_traffic(int requests);
  cmd_one(cmd_inv_device(1));
  cmd_one(cmd_inv_device(2));
  fence(32'h0a00 + unexpected_page, FLAG_BASE + 52'h100);
  for (int n = 0; n < requests; n++) begin
    target_t t;
    bit write;
    t = targets[0][unexpected_page%targets[0].size()];
    unexpected_page++;
    write = n % 3 == 0 && unexpected_writable(t.va);
    harness.rc.send(write ? 1 : 1 + n % 2, 1'b0, 20'h0, t.va, 8, write, chance(20
                    ) ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED);
  end
  harness.rc.send(3, 1'b0, 20'h0, 64'h1000, 8, 1'b0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();
  fence(32'h0b00 + unexpected_page, FLAG_BASE + 52'h104);
endtask

task automatic test_axi_unexpected_response();
  // write or read, ID, response
  int quiet_cases[14][3] = '{
      '{1, 13, 0},
      '{1, 15, 0},
      '{1, 14, 2},
      '{1, 0, 0},
      '{1, 9, 0},
      '{1, 12, 3},
      '{0, 0, 0},
      '{0, 7, 2},
      '{0, 8, 0},
      '{0, 11, 3},
      '{0, 12, 0},
      '{0, 13, 0},
      '{0, 14, 1},
      '{0, 15, 0}
  };
  sys_start(16, 8, 10);
  set_watchdog(400000);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  build_group(0, `SK_MODE_S2, 160);
  write_device(1, group_dte(0, 1'b1, 1'b1, 1'b1));
  write_device(2, group_dte(0, 1'b1, 1'b0, 1'b1));
  write_device(3, plain_dte(`SK_MODE_BLOCKED, 1'b1, 1'b1, 1'b0, 16'd70));
  unexpected_page = 0;
  unexpected_traffic(8);

  // quiet block: one stray at a time, its status bit and nothing else
  foreach (quiet_cases[c]) begin
    unexpected_state_t previous;
    unexpected_state_t current;
    string what;
    what = $sformatf("%s on idle ID %0d", quiet_cases[c][0] ? "write response" : "read beat",
                     quiet_cases[c][1]);
    settle_events(1000);
    unexpected_state(previous);
    if (previous.status != 0) fail($sformatf("%s: STATUS %h before", what, previous.status));
    unexpected_send(quiet_cases[c][0], quiet_cases[c][1], 2'(quiet_cases[c][2]));
    if (c % 4 == 3) unexpected_send(quiet_cases[c][0], quiet_cases[c][1], 2'(quiet_cases[c][2]));
    unexpected_state(current);
    if (current.status != 32'(1 << `SK_STATUS_AXI_UNEXPECTED))
      fail($sformatf("%s: STATUS %h, expected only AXI_UNEXPECTED", what, current.status));
    if (current.irq_status != previous.irq_status || current.event_tail != previous.event_tail ||
        current.command_head != previous.command_head ||
        current.waits_done != previous.waits_done || current.dropped != previous.dropped || irq)
      fail({
           $sformatf(
               "%s: IRQ_STATUS %h EVT_TAIL %h CMD_HEAD %h CW_STATUS %0d DROP_COUNT %0d ",
               what,
               current.irq_status,
               current.event_tail,
               current.command_head,
               current.waits_done,
               current.dropped
           ),
           $sformatf(
               "irq %0d, before %h %h %h %0d %0d",
               irq,
               previous.irq_status,
               previous.event_tail,
               previous.command_head,
               previous.waits_done,
               previous.dropped
           )
           });

    // write one to clear, and only that
    reg_write(`SK_REG_STATUS, 32'h0);
    unexpected_status(1'b1, {what, ", after writing 0"});
    reg_write(`SK_REG_STATUS, ~32'(1 << `SK_STATUS_AXI_UNEXPECTED));
    unexpected_status(1'b1, {what, ", after writing 1 to the other bits"});
    reg_write(`SK_REG_STATUS, 32'(1 << `SK_STATUS_AXI_UNEXPECTED));
    unexpected_status(1'b0, {what, ", after writing 1"});
    unexpected_traffic(10);
  end

  // under traffic, on IDs that the traffic leaves alone: command fetch,
  // completion-wait store and MSI
  begin
    int sent;
    int busy;
    sent = harness.rc.issued;
    busy = 0;
    for (int k = 0; k < 9; k++) begin
      for (int n = 0; n < 60; n++) begin
        target_t t;
        bit write;
        t = targets[0][$urandom%targets[0].size()];
        write = chance(50) && unexpected_writable(t.va);
        harness.rc.send(write ? 1 : 1 + $urandom % 2, 1'b0, 20'h0, t.va + 64'(($urandom % 64) * 8),
                        8, write, chance(25) ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED);
      end
      harness.rc.send(3, 1'b0, 20'h0, 64'h2000, 8, 1'b1, `SK_KIND_UNTRANSLATED);
      wait_cycles(20 + $urandom % 60);
      case (k % 3)
        0: unexpected_send(1'b0, 12, 2'(k % 2 ? 0 : 2));
        1: unexpected_send(1'b1, 13, 2'b00);
        default: unexpected_send(1'b1, 15, 2'(k % 2 ? 0 : 2));
      endcase
      if (unexpected_busy) busy++;
      unexpected_status(1'b1, $sformatf("stray %0d under traffic", k));
      reg_write(`SK_REG_STATUS, 32'(1 << `SK_STATUS_AXI_UNEXPECTED));
      unexpected_status(1'b0, $sformatf("stray %0d under traffic, after writing 1", k));
    end
    harness.rc.wait_idle();
    $display("FIGURE axi_unexpected_response %0d requests, %0d of 9 strays amid requests",
             harness.rc.issued - sent, busy);
    if (busy < 6) fail($sformatf("only %0d of 9 strays came with requests in flight", busy));
  end

  // the wrong direction while the ID has a transfer outstanding the other way,
  // which must still complete: a read beat on the completion-wait store's ID,
  // then a write response on the first walker's ID
  begin
    int sent;
    sent = harness.memory.strays_sent;
    harness.memory.send_stray(1'b0, 13, 2'b00, 1'b1);
    fence(32'h0c00, FLAG_BASE + 52'h108);
    if (harness.memory.strays_sent != sent + 1)
      fail("read beat on ID 13 not sent while the completion-wait store was outstanding");
    unexpected_status(1'b1, "read beat on ID 13 amid the completion-wait store");
    reg_write(`SK_REG_STATUS, 32'(1 << `SK_STATUS_AXI_UNEXPECTED));
    sent = harness.memory.strays_sent;
    harness.memory.send_stray(1'b1, 0, 2'b00, 1'b1);
    unexpected_traffic(10);
    if (harness.memory.strays_sent != sent + 1)
      fail("write response on ID 0 not sent while a walker read was outstanding");
    unexpected_status(1'b1, "write response on ID 0 amid a walker read");
    reg_write(`SK_REG_STATUS, 32'(1 << `SK_STATUS_AXI_UNEXPECTED));
  end

  fence(32'h0d00, FLAG_BASE + 52'h10c);
  unexpected_traffic(10);
  unexpected_status(1'b0, "at the end");
  sys_finish();
endtask
