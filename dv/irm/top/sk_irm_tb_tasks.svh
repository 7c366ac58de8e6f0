// memory map of the tests
localparam bit [51:0] TABLE_AT = 52'h0_0021_0040_0000;
localparam bit [51:0] CMD_AT = 52'h0_0022_0000_0000;
localparam bit [51:0] LOG_AT = 52'h0_0023_0000_0000;
localparam bit [51:0] DESC_AT = 52'h0_0024_0000_0000;
localparam bit [51:0] CW_AT = 52'h0_0025_0000_0000;

localparam bit [31:0] REMAP_DEST = 32'h1000_0000;
localparam bit [31:0] OWN_DEST = 32'h3000_0055;

int cmd_entries;
int cmd_tail;
int log_entries;
int cw_count;
int covered[$];
bit [31:0] ctrl_value;

task automatic wait_cycles(int n);
  repeat (n) @(posedge clk);
endtask

task automatic apply_reset(int cycles = 10);
  rst_n <= 1'b0;
  repeat (cycles) @(posedge clk);
  board_reset();
  rst_n <= 1'b1;
  @(posedge clk);
endtask

task automatic reg_write(bit [11:0] address, bit [31:0] data, bit [3:0] strobe = 4'hF);
  harness.apb.write(address, data, strobe);
endtask

task automatic reg_read(bit [11:0] address, output bit [31:0] data);
  harness.apb.read(address, data);
endtask

task automatic reg_expect(bit [11:0] address, bit [31:0] mask, bit [31:0] value, string what);
  bit [31:0] data;
  harness.apb.read(address, data);
  if ((data & mask) != value)
    fail($sformatf("%s: register %h reads %h, expected %h under mask %h", what, address, data,
                   value, mask));
endtask

task automatic set_ctrl(bit [31:0] value);
  ctrl_value = value;
  reg_write(REG_CTRL, value);
  compat_pass = value[CTRL_COMPAT_PASS];
  own_enable = value[CTRL_MSG_EN];
endtask

task automatic set_table(int size, bit [51:0] base = TABLE_AT);
  table_moved(base, size);
  reg_write(REG_TABLE_BASE_LO, base[31:0]);
  reg_write(REG_TABLE_BASE_HI, 32'(base[51:32]));
  reg_write(REG_TABLE_SIZE, size);
endtask

// Software writes the new table, then its base and size. Handles beyond a
// smaller table keep the line at their place in the new one as a value that
// interrupts in flight may meet.
task automatic move_table(bit [51:0] base, int size, bit [127:0] values[int]);
  int old_size;
  int beyond[$];
  old_size = table_size;
  foreach (values[h]) write_line(base + 52'(16 * h), values[h]);
  table_moved(base, size);
  foreach (values[h]) set_entry(h, values[h]);
  foreach (versions[h]) if (h >= (1 << (size + 1)) && !values.exists(h)) beyond.push_back(h);
  foreach (beyond[i]) begin
    range_cut[beyond[i]] = cycle;
    set_entry(beyond[i], read_line(base + 52'(16 * beyond[i])));
  end
  reg_write(REG_TABLE_BASE_LO, base[31:0]);
  reg_write(REG_TABLE_BASE_HI, 32'(base[51:32]));
  if (size != old_size) reg_write(REG_TABLE_SIZE, size);
endtask

task automatic set_msg_vector(bit [31:0] data, bit [3:0] strobe = 4'hF);
  own_vector = 10'(rw_written(REG_MSG_VECTOR, 32'(own_vector), data, strobe));
  reg_write(REG_MSG_VECTOR, data, strobe);
endtask

// containment is off unless a test turns it on
task automatic setup(int size = 7, int cmd_log = 0, int log_log = 0,
                     bit [31:0] ctrl = 32'h3);
  set_ctrl(32'h0);
  set_table(size);
  cmd_entries = 256 << cmd_log;
  cmd_tail = 0;
  log_entries = 256 << log_log;
  reg_write(REG_CMD_BASE_LO, CMD_AT[31:0]);
  reg_write(REG_CMD_BASE_HI, 32'(CMD_AT[51:32]));
  reg_write(REG_CMD_SIZE, cmd_log);
  reg_write(REG_CMD_HEAD, 0);
  reg_write(REG_CMD_TAIL, 0);
  reg_write(REG_LOG_BASE_LO, LOG_AT[31:0]);
  reg_write(REG_LOG_BASE_HI, 32'(LOG_AT[51:32]));
  reg_write(REG_LOG_SIZE, log_log);
  reg_write(REG_LOG_HEAD, 0);
  reg_write(REG_LOG_TAIL, 0);
  reg_write(REG_CONTAIN_CTRL, 32'h0040_0000);
  reg_write(REG_IRQ_ENABLE, 32'h1F);
  own_dest = OWN_DEST;
  reg_write(REG_MSG_DEST, own_dest);
  set_msg_vector(32'h0A5);
  set_ctrl(ctrl);
endtask

// interrupts
function automatic void send(bit [15:0] rid, bit [31:0] addr, bit [31:0] data);
  msi_pending.push_back('{0, rid, addr, data});
endfunction

function automatic void send_handle(bit [15:0] rid, int handle);
  send(rid, msi_remap_addr(16'(handle), 1'b0, 12'($urandom)), $urandom);
endfunction

task automatic wait_sent(int timeout = 200000);
  longint start;
  start = cycle;
  while (msi_pending.size() > 0) begin
    @(posedge clk);
    if (cycle - start > timeout) begin
      fail($sformatf("%0d MSIs still not taken after %0d cycles", msi_pending.size(), timeout));
      msi_pending.delete();
    end
  end
  @(posedge clk);
endtask

function automatic bit [127:0] remap_to(int handle, bit [15:0] sid, int sq = 0, int kind = 0);
  return remap_entry(1'b1, sq, sid, 8'(handle * 7 + 32), 2'(kind), REMAP_DEST | 32'(handle));
endfunction

// command ring
function automatic void cmd_put(bit [127:0] c);
  write_line(CMD_AT + 52'(16 * cmd_tail), c);
  cmd_tail = (cmd_tail + 1) % cmd_entries;
endfunction

task automatic cmd_doorbell();
  reg_write(REG_CMD_TAIL, cmd_tail);
endtask

task automatic cmd_wait(int timeout = 50000);
  bit [31:0] head;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_CMD_HEAD, head);
    if (cycle - start > timeout) begin
      fail($sformatf("CMD_HEAD %0d has not reached CMD_TAIL %0d", head, cmd_tail));
      return;
    end
  end while (head != cmd_tail);
endtask

function automatic void inv_put(bit [127:0] c);
  foreach (versions[h]) if (inv_covers(c, 16'(h))) covered.push_back(h);
  cmd_put(c);
endfunction

function automatic int cw_put(bit store, bit interrupt);
  cwait_t w;
  w.addr = CW_AT + 52'(4 * (cw_count % 4096));
  w.data = 32'hC0DE_0000 + 32'(cw_count);
  w.handles = covered;
  w.done = 1'b0;
  w.cycle = 0;
  covered.delete();
  cw_count++;
  cwaits.push_back(w);
  cmd_put(cmd_completion_wait(store, interrupt, w.data, store ? w.addr : 52'h0));
  return cwaits.size() - 1;
endfunction

// a store is seen on the memory port; an interrupt alone is seen in IRQ_STATUS
task automatic cw_wait(int index, bit store, int timeout = 50000);
  longint start;
  bit [31:0] status;
  start = cycle;
  if (store) begin
    while (!cwaits[index].done && cycle - start < timeout) @(posedge clk);
  end else begin
    do reg_read(REG_IRQ_STATUS, status); while (!status[IRQ_CWAIT] && cycle - start < timeout);
    if (status[IRQ_CWAIT]) retire(index);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT);
  end
  if (!cwaits[index].done) fail($sformatf("completion wait %0d never completed", index));
endtask

task automatic invalidate(bit [127:0] c, bit store = 1'b1, bit interrupt = 1'b0);
  int index;
  inv_put(c);
  index = cw_put(store, interrupt);
  // CWAIT may still be set by an earlier wait, and alone it marks this one
  if (!store) reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT);
  cmd_doorbell();
  cw_wait(index, store);
  cmd_wait();
endtask

// descriptors that random entries may name
int live_descriptors[$];
int descriptor_moves;

// Every entry naming a live descriptor moves to a new one, and the old one is
// freed after the completion wait, so that any later atomic to it fails.
task automatic move_descriptor(int slot);
  int from;
  int to;
  bit [51:0] old_base;
  bit [51:0] new_base;
  from = live_descriptors[slot];
  old_base = harness.cpu.desc_base[from];
  new_base = DESC_AT + 52'(64 * harness.cpu.desc_base.size());
  to = harness.cpu.add_descriptor(new_base, 8'($urandom), harness.cpu.desc_urgent[from]);
  foreach (versions[h]) begin
    bit [127:0] e;
    e = versions[h][versions[h].size() - 1].value;
    if (e[0] && e[1] && entry_descriptor(e) == old_base) begin
      e[115:70] = new_base[51:6];
      rewrites++;
      rewrites_in_flight += int'(posting_in_flight(h));
      set_entry(h, e);
    end
  end
  live_descriptors[slot] = to;
  invalidate(cmd_invalidate_all(), 1'b1, 1'b0);
  for (int k = 0; k < 4; k++) set_error(old_base + 52'(16 * k), LINE_ERROR);
  descriptor_moves++;
endtask

// a handle below the limit with a posting in flight, waited for up to the timeout
task automatic busy_handle(int limit, int timeout, output int handle);
  longint start;
  start = cycle;
  handle = posting_handle(limit);
  while (handle < 0 && cycle - start < timeout) begin
    @(posedge clk);
    handle = posting_handle(limit);
  end
endtask

// the end of a phase: every interrupt is accounted for
task automatic drain(int quiet = 0, int timeout = 400000);
  longint start;
  int idle;
  if (quiet == 0) quiet = 2 * mem_latency_max + 200;
  start = cycle;
  wait_sent(timeout);
  idle = 0;
  while (idle < quiet) begin
    @(posedge clk);
    if (harness.mem.outstanding() > 0 || harness.m_int_valid || harness.m_axi_awvalid ||
        harness.m_axi_arvalid || harness.m_axi_wvalid || harness.msi.s_msi_valid)
      idle = 0;
    else idle++;
    if (cycle - start > timeout) begin
      fail($sformatf("block still busy %0d cycles into the drain", timeout));
      return;
    end
  end
  @(negedge clk);
endtask

// one process settles every phase, for the same reason as the bus transfers
string settle_what;
int settle_asked;
int settle_done;

task automatic reconcile(string what);
  int ticket;
  settle_what = what;
  settle_asked++;
  ticket = settle_asked;
  wait (settle_done >= ticket);
endtask

initial
  forever begin
    wait (settle_done < settle_asked);
    settle(settle_what);
    settle_done++;
  end

task automatic settle(string what);
  bit [31:0] drops;
  bit [31:0] contain_drops;
  int ids[$];
  int left;
  int can_log;
  int can_contain;
  int extra_left;
  drain();
  reg_read(REG_LOG_DROPS, drops);
  reg_read(REG_CONTAIN_DROPS, contain_drops);
  @(negedge clk);
  process_events();
  foreach (msis[id]) ids.push_back(id);
  left = early_drops;
  can_log = early_log;
  can_contain = early_contain;
  early_drops = 0;
  early_log = 0;
  early_contain = 0;
  foreach (ids[i]) begin
    int id;
    bit f;
    bit c;
    id = ids[i];
    f = can_fault(id);
    c = containable.exists(msis[id].rid);
    if (!f && !c)
      fail($sformatf("%s: interrupt rid %h addr %h data %h accepted at %0d never ended", what,
                     msis[id].rid, msis[id].addr, msis[id].data, msis[id].accepted));
    left++;
    can_log += int'(f);
    can_contain += int'(c);
  end
  extra_left = extras.size();
  begin
    int grown;
    int counted;
    grown = int'(drops) - drops_base + int'(contain_drops) - contain_drops_base;
    counted = left + extra_left + records_failed;
    if (grown != counted)
      fail($sformatf({"%s: LOG_DROPS grew by %0d and CONTAIN_DROPS by %0d, for %0d interrupts ",
                      "not otherwise ended, %0d other faults not logged and %0d failed record ",
                      "writes"}, what, int'(drops) - drops_base,
                     int'(contain_drops) - contain_drops_base, left, extra_left, records_failed));
    else if (int'(contain_drops) - contain_drops_base > can_contain ||
             int'(drops) - drops_base - extra_left - records_failed > can_log)
      fail($sformatf("%s: %0d log drops and %0d contain drops for %0d and %0d candidates", what,
                     int'(drops) - drops_base - extra_left - records_failed,
                     int'(contain_drops) - contain_drops_base, can_log, can_contain));
  end
  foreach (ids[i])
    if (msis.exists(ids[i])) begin
      if (can_fault(ids[i])) log_dropped++;
      else contain_dropped++;
      end_msi(ids[i], "dropped");
    end
  extras.delete();
  foreach (notices[i])
    if (notices[i].required)
      fail($sformatf("%s: notification to %h vector %h due at %0d never sent", what,
                     notices[i].dest, notices[i].vector, notices[i].cycle));
  notices.delete();
  if (own_exact >= 0 && own_messages != own_exact)
    fail($sformatf("%s: %0d own messages, expected %0d", what, own_messages, own_exact));
  foreach (posted_bits[w]) begin
    int d;
    d = harness.cpu.descriptor_of(w);
    if (d < 0) fail($sformatf("%s: posting to %h, which is no descriptor", what, w));
    else harness.cpu.check_bits(d, int'(w[4:3]), posted_bits[w]);
  end
  drops_base = int'(drops);
  contain_drops_base = int'(contain_drops);
  records_failed = 0;
  merges.delete();
  $display("%s: delivered %0d posted %0d merged %0d faulted %0d log drops %0d contain drops %0d",
           what, delivered, posted, merged, faulted, log_dropped, contain_dropped);
  check_bound(what);

endtask

// every interrupt ended since the last phase against the completion bound
task automatic check_bound(string what);
  int checked;
  int closest;
  longint waited;
  longint limit;
  checked = 0;
  closest = -1;
  foreach (finished[id]) begin
    longint bound;
    bound = completion_bound(finished[id].others, finished[id].commands);
    checked++;
    if (finished[id].ended - finished[id].accepted > bound)
      fail($sformatf("%s: interrupt accepted at %0d ended at %0d, after the bound of %0d cycles",
                     what, finished[id].accepted, finished[id].ended, bound));
    if (closest < 0 || (finished[id].ended - finished[id].accepted) * limit > waited * bound) begin
      closest = id;
      waited = finished[id].ended - finished[id].accepted;
      limit = bound;
    end
  end
  $display("%s: %0d interrupts checked against the completion bound with L %0d and A %0d", what,
           checked, bound_latency, bound_wait);
  $display("%s: %0d not checked, having seen a refused m_int presentation", what, bound_skipped);
  if (closest >= 0)
    $display("%s: closest to the bound %0d of %0d cycles, with %0d others and %0d commands", what,
             waited, limit, finished[closest].others, finished[closest].commands);
  $display("%s: %0d merges taken back", what, reopened);
  finished.delete();
  bound_skipped = 0;
endtask

// register pokes that tests share
task automatic log_consume();
  bit [31:0] tail;
  reg_read(REG_LOG_TAIL, tail);
  reg_write(REG_LOG_HEAD, tail);
endtask

task automatic expect_record(int index, bit [7:0] code, bit [15:0] rid, bit [15:0] handle,
                             bit [63:0] info, string what);
  record_t r;
  if (index >= records.size()) begin
    fail($sformatf("%s: no fault record %0d", what, index));
    return;
  end
  r = records[index];
  if (r.code != code || r.rid != rid || r.handle != handle || r.info != info)
    fail($sformatf("%s: record code %0d rid %h handle %h info %h, expected %0d %h %h %h", what,
                   r.code, r.rid, r.handle, r.info, code, rid, handle, info));
endtask
