// invalidation races

localparam bit [15:0] RACE_RID = 16'h0700;
localparam bit [15:0] OTHER_RID = 16'h0710;

typedef struct {
  int handle;
  int count;
  int second;
  int others;
  bit others_first;
  bit all;
  bit change_at_response;
  bit [127:0] old_value;
  bit [127:0] new_value;
  bit [127:0] second_old;
  bit [127:0] second_new;
  int old_desc;
  int second_desc;
  int offset;
} race_t;

int race_latency = 60;
int race_runs;
int race_early;
int race_late;
int race_after_wait;
int race_refetched;
longint race_lag_min = 1_000_000;
longint race_lag_max = -1_000_000;

task automatic race_setup(int latency);
  mem_stall_percent = 0;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  race_latency = latency;
  bring_up(13);
  timing_default(latency, latency);
  harness.cpu.consume_delay_max = 20;
endtask

function automatic bit [51:0] word_of(bit [127:0] e);
  return entry_descriptor(e) + 52'(8 * e[39:38]);
endfunction

function automatic int uses_of(bit [127:0] e, longint since);
  if (!e[0]) return 0;
  return e[1] ? stores_to(word_of(e), since) : messages_to(e[95:64], since);
endfunction

task automatic wait_fetch(int handle, longint start, output int fetch);
  do begin
    fetch = first_fetch(handle, start);
    if (fetch < 0) @(posedge clk);
  end while (fetch < 0 && cycle - start < 3000);
endtask

// An invalidation that is done before the fetch data reaches the block must mark
// the fetch stale, so its interrupts read the entry again and never use the old value.
task automatic check_stale(string what, int handle, bit [127:0] old_value, int fetch,
                           longint moved_at, longint start);
  int uses;
  int reads;
  uses = uses_of(old_value, start);
  reads = fetches_of(handle, start);
  if (moved_at >= txns[fetch].r_cycle) return;
  if (uses != 0)
    fail($sformatf("%s: invalidation done by %0d, data of handle %0d at %0d, old value used %0d",
                   what, moved_at, handle, txns[fetch].r_cycle, uses));
  if (reads < 2)
    fail($sformatf("%s: invalidation done by %0d, data of handle %0d at %0d, entry read once", what,
                   moved_at, handle, txns[fetch].r_cycle));
endtask

// The raced interrupts wait on fetch F. The invalidation and a completion wait
// are rung in at F's expected data plus the offset, while the entry changes.
task automatic race_once(string what, race_t r);
  longint start;
  longint moved_at;
  longint completed;
  int fetch;
  int second_fetch;
  int inv_index;
  int wait_index;
  int other_handles[$];
  bit [31:0] head;

  what = $sformatf("%s offset %0d", what, r.offset);
  start = cycle;
  timing_rules.delete();
  set_entry(r.handle, r.old_value);
  if (r.second >= 0) set_entry(r.second, r.second_old);
  for (int k = 0; k < r.others; k++) begin
    other_handles.push_back(r.handle + 2 + k);
    set_entry(r.handle + 2 + k, remap_to(r.handle + 2 + k, OTHER_RID + 16'(k)));
  end
  timing_rule(1'b0, ID_CMD, ID_CMD, 1);

  // others asked first answer after F, so their replays may go ahead of F's
  if (r.others_first)
    foreach (other_handles[k]) begin
      timing_rule(1'b0, ID_FETCH, ID_CMD - 1, race_latency + 12, 1, -1, 1'b0,
                  entry_addr(other_handles[k]));
      send_handle(OTHER_RID + 16'(k), other_handles[k]);
    end
  send_repeat(RACE_RID, r.handle, r.count);
  if (r.second >= 0) send_handle(RACE_RID, r.second);
  foreach (other_handles[k])
    send_repeat(OTHER_RID + 16'(k), other_handles[k], r.others_first ? 3 : 4);

  wait_fetch(r.handle, start, fetch);
  if (fetch < 0) begin
    fail($sformatf("%s: no fetch of handle %0d", what, r.handle));
    return;
  end
  if (r.change_at_response) change_after(fetch, r.handle, r.new_value);
  second_fetch = -1;
  if (r.second >= 0) begin
    wait_fetch(r.second, start, second_fetch);
    if (r.change_at_response && second_fetch >= 0)
      change_after(second_fetch, r.second, r.second_new);
  end

  // ring
  inv_index = cmd_tail;
  inv_put(r.all ? cmd_invalidate_all() : cmd_invalidate_entries(0, 16'(r.handle)));
  wait_index = cw_put(1'b1, 1'b0);
  wait_until(txns[fetch].issued + race_latency + r.offset);
  if (!r.change_at_response) begin
    set_entry(r.handle, r.new_value);
    if (r.second >= 0) set_entry(r.second, r.second_new);
  end
  cmd_doorbell();

  // a read returns CMD_HEAD as it was two edges before the transfer ends
  moved_at = 0;
  while (moved_at == 0 && cycle - start < 20000) begin
    reg_read(REG_CMD_HEAD, head);
    if (head != 32'(inv_index)) moved_at = cycle - 2;
  end
  cw_wait(wait_index, 1'b1);
  cmd_wait();
  completed = store_seen(cwaits[wait_index].addr, start);

  // the hypervisor frees the old descriptors
  if (r.old_desc >= 0) free_descriptor(r.old_desc);
  if (r.second_desc >= 0) free_descriptor(r.second_desc);
  drain(race_latency * 2 + 100);

  check_stale(what, r.handle, r.old_value, fetch, moved_at, start);
  if (second_fetch >= 0) check_stale(what, r.second, r.second_old, second_fetch, moved_at, start);
  if (moved_at < txns[fetch].r_cycle) race_early++;
  else race_late++;
  if (fetches_of(r.handle, start) > 1) race_refetched++;
  if (r.new_value[1] && stores_to(word_of(r.new_value), completed) > 0) race_after_wait++;
  if (moved_at - txns[fetch].r_cycle < race_lag_min) race_lag_min = moved_at - txns[fetch].r_cycle;
  if (moved_at - txns[fetch].r_cycle > race_lag_max) race_lag_max = moved_at - txns[fetch].r_cycle;
  $display("%s: invalidation done %0d cycles after the fetch data, %0d reads, %0d old uses", what,
           moved_at - txns[fetch].r_cycle, fetches_of(r.handle, start),
           uses_of(r.old_value, start));

  // after the wait only the new value may be used
  send_handle(RACE_RID, r.handle);
  if (r.second >= 0) send_handle(RACE_RID, r.second);
  reconcile(what);
  if (completed == 0) fail({what, ": completion store not seen"});
  else begin
    if (r.old_desc >= 0) check_freed(harness.cpu.desc_base[r.old_desc], completed, what);
    if (r.second_desc >= 0) check_freed(harness.cpu.desc_base[r.second_desc], completed, what);
  end
  race_runs++;
endtask

function automatic race_t race_posted(int count, int new_desc, bit [7:0] vector);
  race_t r;
  int old_desc;
  old_desc = new_descriptor(8'h40 + 8'(race_runs % 64), 0);
  r.handle = 64 * (race_runs + 1);
  r.count = count;
  r.second = -1;
  r.others = 0;
  r.others_first = 1'b0;
  r.all = 1'b0;
  r.change_at_response = 1'b1;
  r.old_value = posted_entry(1'b1, 0, RACE_RID, vector, 1'b0, harness.cpu.desc_base[old_desc]);
  r.new_value = new_desc < 0 ? '0 :
      posted_entry(1'b1, 0, RACE_RID, vector + 8'd1, 1'b0, harness.cpu.desc_base[new_desc]);
  r.old_desc = old_desc;
  r.second_desc = -1;
  r.offset = 0;
  return r;
endfunction

task automatic race_summary(string what);
  $display("%s: %0d races, %0d with the invalidation done before the fetch data, %0d after", what,
           race_runs, race_early, race_late);
  $display("%s: %0d read the entry again, %0d posted the new value after the wait", what,
           race_refetched, race_after_wait);
  $display("%s: invalidation seen done from %0d to %0d cycles after the fetch data", what,
           race_lag_min, race_lag_max);
endtask

// M1: three interrupts coalesce and the fill lands; seven other fetches fill and
// replay around it while the invalidation and the wait go by
task automatic test_fill_replay_invalidate();
  race_setup(60);
  for (int pass = 0; pass < 2; pass++)
    for (int offset = -6; offset <= 44; offset += 2) begin
      race_t r;
      r = race_posted(3, new_descriptor(8'h3F, 0), 8'h21);
      r.others = 7;
      r.others_first = pass == 0;
      r.offset = offset;
      race_once("fill replay invalidate", r);
    end
  race_summary("fill replay invalidate");
  if (race_after_wait == 0) fail("no race had the raced interrupts end after the wait");
endtask

// the entry changes and is invalidated while its read is out
task automatic test_invalidation_between_read_and_fill();
  race_setup(100);
  for (int offset = -96; offset <= 4; offset += 4)
    for (int at_response = 0; at_response < 2; at_response++) begin
      race_t r;
      r = race_posted(3, new_descriptor(8'h3E, 0), 8'h30);
      r.change_at_response = at_response == 1;
      r.offset = offset;
      race_once("read and fill", r);
    end
  race_summary("read and fill");
  if (race_early == 0) fail("no race had the invalidation done while the read was out");
endtask

// C1: the invalidation meets the fill of a fetch of its handle, and the old
// value must not stay cached behind it
task automatic test_inv_race_fill();
  race_setup(60);
  for (int offset = -16; offset <= 16; offset++) begin
    race_t r;
    r = race_posted(1 + (offset & 1), new_descriptor(8'h3D, 0), 8'h50);
    if (offset % 3 == 0) r.new_value = remap_to(r.handle, RACE_RID);
    r.offset = offset;
    race_once("invalidation at the fill", r);
  end
  race_summary("invalidation at the fill");
endtask

// C2: two coalesced interrupts on a handle made not present, the invalidation
// landing as the first replay is granted
task automatic test_inv_race_replay();
  race_setup(60);
  for (int offset = -12; offset <= 24; offset++) begin
    race_t r;
    r = race_posted(2, -1, 8'h60);
    r.offset = offset;
    race_once("invalidation at the replay", r);
  end
  race_summary("invalidation at the replay");
endtask

// C3: as C2 with invalidate-all and a second waiting slot on another fetch
task automatic test_inv_race_all();
  race_setup(60);
  for (int offset = -12; offset <= 24; offset++) begin
    race_t r;
    r = race_posted(2 + (offset & 1), -1, 8'h70);
    r.all = 1'b1;
    r.second = r.handle + 1;
    r.second_desc = new_descriptor(8'h3C, 0);
    r.second_old = posted_entry(1'b1, 0, RACE_RID, 8'h71, 1'b0,
                                harness.cpu.desc_base[r.second_desc]);
    r.second_new = '0;
    r.offset = offset;
    race_once("invalidate-all at the replay", r);
  end
  race_summary("invalidate-all at the replay");
endtask

// an error on an entry read that three coalesced interrupts wait on
task automatic test_table_read_error_coalesced();
  int modes[$];
  bit [15:0] senders[$];
  modes = '{LINE_ERROR, LINE_DECERR};
  bring_up(9);
  for (int round = 0; round < 6; round++) begin
    int h;
    int fetch;
    int late;
    int faults;
    longint start;
    bit [31:0] drops_before;
    bit [31:0] drops_after;
    bit full;
    string what;
    h = 100 + round;
    full = round >= 4;
    what = $sformatf("table read error round %0d", round);
    senders = round % 2 == 0 ? '{16'h0A00, 16'h0A01, 16'h0A7F} : '{16'h0A05, 16'h0A05, 16'h0A05};
    set_entry(h, remap_to(h, 16'h0A00, 2));
    set_entry(h + 50, remap_to(h + 50, 16'h0A00, 2));
    set_error(entry_addr(h), modes[round % 2]);
    if (full) fill_log();
    reg_read(REG_LOG_DROPS, drops_before);
    faults = faults_logged(CODE_TABLE_READ, h);
    start = cycle;
    foreach (senders[i]) send_handle(senders[i], h);
    send_handle(16'h0A00, h + 50);
    reconcile(what);
    reg_read(REG_LOG_DROPS, drops_after);

    // one read for the three, unless one came after the error
    fetch = first_fetch(h, start);
    late = 0;
    foreach (taken[i])
      if (taken[i].cycle >= start && fetch >= 0 && taken[i].cycle >= txns[fetch].r_cycle &&
          taken[i].addr[19:4] == 16'(h))
        late++;
    if (late == 0) check_equal({what, ": reads of the entry"}, fetches_of(h, start), 1);
    if (full) check_equal({what, ": faults dropped"}, int'(drops_after - drops_before), 3);
    else check_equal({what, ": TABLE_READ faults"}, faults_logged(CODE_TABLE_READ, h) - faults, 3);
    check_equal({what, ": neighbour's messages"}, messages_to(REMAP_DEST | 32'(h + 50), start),
                1);

    // nothing cached: a later interrupt reads again, and fails again
    start = cycle;
    send_handle(16'h0A00, h);
    reconcile({what, ", again"});
    check_equal({what, ", again: reads"}, fetches_of(h, start), 1);

    // served once the memory answers
    set_error(entry_addr(h), LINE_OK);
    fetch_error.delete(h);
    start = cycle;
    send_handle(16'h0A00, h);
    reconcile({what, ", mended"});
    check_equal({what, ", mended: reads"}, fetches_of(h, start), 1);
    check_equal({what, ", mended: messages"}, messages_to(REMAP_DEST | 32'(h), start), 1);
    if (full) begin
      set_ctrl(ctrl_value & ~(32'h1 << CTRL_LOG_EN));
      reg_write(REG_LOG_TAIL, 0);
      set_ctrl(ctrl_value | (32'h1 << CTRL_LOG_EN));
    end
  end
endtask
