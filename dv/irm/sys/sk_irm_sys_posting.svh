// postings

localparam bit [15:0] POST_RID = 16'h0900;

function automatic bit [127:0] post_to(int d, bit [7:0] vector, bit urgent = 1'b0);
  return posted_entry(1'b1, 0, POST_RID, vector, urgent, harness.cpu.desc_base[d]);
endfunction

task automatic post_setup(int latency);
  mem_stall_percent = 0;
  int_stall_percent = 0;
  msi_gap_percent = 0;
  bring_up();
  timing_default(latency, latency);
endtask

// cache warm-up
task automatic warm(int handles[$], string what);
  foreach (handles[i]) send_handle(POST_RID, handles[i]);
  reconcile(what);
endtask

function automatic int last_load(int d, longint since);
  int found;
  found = -1;
  foreach (txns[i])
    if (txns[i].write && txns[i].atop == ATOP_LOAD_SET && txns[i].issued >= since &&
        txns[i].addr == harness.cpu.desc_base[d] + 52'd32)
      found = i;
  return found;
endfunction

function automatic int first_load(int d, longint since);
  foreach (txns[i])
    if (txns[i].write && txns[i].atop == ATOP_LOAD_SET && txns[i].issued >= since &&
        txns[i].addr == harness.cpu.desc_base[d] + 52'd32)
      return i;
  return -1;
endfunction

function automatic int first_store(int d, longint since);
  foreach (txns[i])
    if (txns[i].write && txns[i].atop == ATOP_STORE_SET && txns[i].issued >= since &&
        txns[i].addr[51:6] == harness.cpu.desc_base[d][51:6])
      return i;
  return -1;
endfunction

function automatic bit [63:0] pending(int d, int w);
  return read64(harness.cpu.desc_base[d] + 52'(8 * w));
endfunction

function automatic bit [63:0] control(int d);
  return read64(harness.cpu.desc_base[d] + 52'd32);
endfunction

task automatic check_pending(int d, bit [7:0] vector, string what);
  if (!pending(d, int'(vector[7:6]))[vector[5:0]])
    fail($sformatf("%s: vector %0d not pending in descriptor %0d", what, vector, d));
endtask

// two words of one descriptor, the first AtomicLoad 300 cycles late
task automatic test_post_words_slow_load();
  int d;
  int handles[$];
  post_setup(50);
  harness.cpu.consume_enable = 1'b0;
  d = new_descriptor(8'h51, 0);
  set_entry(1, post_to(d, 8'd5));
  set_entry(2, post_to(d, 8'd70));
  set_entry(3, post_to(d, 8'd200));
  handles = '{1, 2, 3};
  warm(handles, "warm");
  harness.cpu.consume(d);

  for (int round = 0; round < 6; round++) begin
    longint start;
    int slow;
    int first;
    int second;
    start = cycle;
    first = 1 + round % 3;
    second = 1 + (round + 1 + round / 3) % 3;
    timing_rule(1'b1, 0, 15, 300, 1, ATOP_LOAD_SET);
    send_handle(POST_RID, first);
    if (round >= 3) wait_cycles(urange(1, 40));
    send_handle(POST_RID, second);
    reconcile($sformatf("slow load round %0d", round));
    timing_clear();
    check_equal($sformatf("round %0d notifications", round), notifications_since(start), 1);
    slow = -1;
    foreach (txns[i])
      if (txns[i].write && txns[i].atop == ATOP_LOAD_SET && txns[i].issued >= start &&
          txns[i].r_cycle - txns[i].issued >= 300)
        slow = i;
    if (slow < 0) fail($sformatf("round %0d: no AtomicLoad was 300 cycles late", round));
    else if (atomics_to(harness.cpu.desc_base[d], start, ATOP_LOAD_SET) != 2)
      fail($sformatf("round %0d: %0d AtomicLoads", round,
                     atomics_to(harness.cpu.desc_base[d], start, ATOP_LOAD_SET)));
    check_pending(d, entry_outcome(read_line(entry_addr(first)), POST_RID).vector, "slow load");
    check_pending(d, entry_outcome(read_line(entry_addr(second)), POST_RID).vector, "slow load");
    harness.cpu.consume(d);
    if (control(d)[0]) fail("ON still set after consumption");
  end
  harness.cpu.consume_enable = 1'b1;
  reconcile("slow load end");
endtask

// failed AtomicLoad, then a posting to the other word
task automatic test_post_load_error_other_word();
  int modes[$];
  int d;
  int handles[$];
  post_setup(50);
  harness.cpu.consume_enable = 1'b0;
  modes = '{LINE_ERROR, LINE_ERROR_R, LINE_ERROR_B, LINE_DECERR};
  d = new_descriptor(8'h52, 0);
  set_entry(1, post_to(d, 8'd9));
  set_entry(2, post_to(d, 8'd77));
  handles = '{1, 2};
  warm(handles, "warm");
  harness.cpu.consume(d);

  foreach (modes[m])
    for (int overlap = 0; overlap < 2; overlap++) begin
      longint start;
      int faults;
      bit [63:0] control_before;
      string what;
      what = $sformatf("load error mode %0d overlap %0d", modes[m], overlap);
      control_before = control(d);
      start = cycle;
      faults = faults_logged(CODE_DESC_ACCESS);
      set_error(harness.cpu.desc_base[d] + 32, modes[m]);
      if (overlap == 0) begin
        send_handle(POST_RID, 1);
        reconcile(what);
        if (control(d) != control_before)
          fail($sformatf("%s: control word %h changed by a failed AtomicLoad", what, control(d)));
        set_error(harness.cpu.desc_base[d] + 32, LINE_OK);
        send_handle(POST_RID, 2);
      end else begin
        // the error is gone before the second load lands
        timing_rule(1'b1, 0, 15, 40, 1, ATOP_LOAD_SET);
        timing_rule(1'b1, 0, 15, 200, 1, ATOP_LOAD_SET);
        send_handle(POST_RID, 1);
        send_handle(POST_RID, 2);
        while (first_load(d, start) < 0 || !txn_done(txns[first_load(d, start)])) @(negedge clk);
        set_error(harness.cpu.desc_base[d] + 32, LINE_OK);
      end
      reconcile(what);
      timing_clear();
      check_equal({what, ": DESC_ACCESS faults"}, faults_logged(CODE_DESC_ACCESS) - faults, 1);
      check_equal($sformatf("%s: notifications", what), notifications_since(start), 1);
      check_pending(d, 8'd9, what);
      check_pending(d, 8'd77, what);
      if (records.size() > 0 && records[records.size() - 1].code == CODE_DESC_ACCESS &&
          records[records.size() - 1].info != 64'(harness.cpu.desc_base[d] + 32))
        fail($sformatf("%s: DESC_ACCESS record info %h", what, records[records.size() - 1].info));
      harness.cpu.consume(d);
    end
  harness.cpu.consume_enable = 1'b1;
  reconcile("load errors end");
endtask

// error on the pending word's AtomicStore
task automatic test_atomic_error_pending();
  int modes[$];
  int d;
  int handles[$];
  post_setup(50);
  harness.cpu.consume_enable = 1'b0;
  modes = '{LINE_ERROR, LINE_ERROR_B, LINE_DECERR, LINE_ERROR_R};
  d = new_descriptor(8'h53, 0);
  set_entry(1, post_to(d, 8'd3));
  set_entry(2, post_to(d, 8'd4));
  set_entry(3, post_to(d, 8'd5));
  set_entry(4, post_to(d, 8'd150));
  handles = '{1, 2, 3, 4};
  warm(handles, "warm");
  harness.cpu.consume(d);

  foreach (modes[m]) begin
    longint start;
    int faults;
    int from;
    bit fails;
    string what;
    what = $sformatf("store error mode %0d", modes[m]);
    fails = modes[m] != LINE_ERROR_R;
    start = cycle;
    faults = faults_logged(CODE_DESC_ACCESS);
    from = records.size();
    set_error(harness.cpu.desc_base[d], modes[m]);
    send_handle(POST_RID, 1);
    reconcile(what);
    check_equal({what, ": DESC_ACCESS faults"}, faults_logged(CODE_DESC_ACCESS) - faults,
                int'(fails));
    check_equal({what, ": AtomicLoads"}, atomics_to(harness.cpu.desc_base[d], start, ATOP_LOAD_SET),
                int'(!fails));
    check_equal({what, ": notifications"}, notifications_since(start), int'(!fails));
    if (fails) begin
      if (pending(d, 0) != 0) fail($sformatf("%s: pending word %h after a failed store", what,
                                             pending(d, 0)));
      expect_record(from, CODE_DESC_ACCESS, POST_RID, 16'd1, 64'(harness.cpu.desc_base[d]), what);
    end

    // follower with two merges
    start = cycle;
    faults = faults_logged(CODE_DESC_ACCESS);
    mem_hold_writes = 1;
    send_handle(POST_RID, 1);
    do @(posedge clk);
    while (!(harness.m_axi_awvalid && harness.m_axi_awatop == ATOP_STORE_SET));
    send_handle(POST_RID, 2);
    send_handle(POST_RID, 3);
    send_handle(POST_RID, 2);
    wait_sent();
    wait_cycles(20);
    mem_hold_writes = 0;
    reconcile({what, " with merges"});
    check_equal({what, " with merges: AtomicStores"}, stores_to(harness.cpu.desc_base[d], start),
                2);
    check_equal({what, " with merges: DESC_ACCESS faults"},
                faults_logged(CODE_DESC_ACCESS) - faults, fails ? 2 : 0);
    check_equal({what, " with merges: AtomicLoads"}, atomics_to(harness.cpu.desc_base[d], start,
                                                                ATOP_LOAD_SET), fails ? 0 : 2);
    set_error(harness.cpu.desc_base[d], LINE_OK);
    harness.cpu.consume(d);

    // other line of the descriptor
    start = cycle;
    set_error(harness.cpu.desc_base[d], modes[m]);
    send_handle(POST_RID, 4);
    reconcile({what, ", other line"});
    check_equal({what, ", other line: notifications"}, notifications_since(start), 1);
    set_error(harness.cpu.desc_base[d], LINE_OK);
    harness.cpu.consume(d);
  end
  harness.cpu.consume_enable = 1'b1;
  reconcile("store errors end");
endtask

// error on the control word's AtomicLoad
task automatic test_atomic_error_control();
  int modes[$];
  int d;
  int handles[$];
  post_setup(50);
  harness.cpu.consume_enable = 1'b0;
  modes = '{LINE_ERROR, LINE_ERROR_R, LINE_ERROR_B, LINE_DECERR};
  d = new_descriptor(8'h54, 1);
  set_entry(1, post_to(d, 8'd12, 1'b1));
  set_entry(2, post_to(d, 8'd13, 1'b1));
  handles = '{1, 2};
  warm(handles, "warm");
  harness.cpu.consume(d);

  foreach (modes[m])
    for (int sn = 0; sn < 2; sn++) begin
      longint start;
      int faults;
      int from;
      bit [63:0] control_before;
      string what;
      what = $sformatf("load error mode %0d sn %0d", modes[m], sn);
      if (sn == 1) harness.cpu.set_sn(d, 1'b1);
      control_before = control(d);
      start = cycle;
      faults = faults_logged(CODE_DESC_ACCESS);
      from = records.size();
      set_error(harness.cpu.desc_base[d] + 32, modes[m]);
      send_handle(POST_RID, 1);
      reconcile(what);
      check_equal({what, ": DESC_ACCESS faults"}, faults_logged(CODE_DESC_ACCESS) - faults, 1);
      check_equal({what, ": notifications"}, notifications_since(start), 0);
      expect_record(from, CODE_DESC_ACCESS, POST_RID, 16'd1, 64'(harness.cpu.desc_base[d] + 32),
                    what);
      if (control(d) != control_before)
        fail($sformatf("%s: control word %h, was %h", what, control(d), control_before));
      check_pending(d, 8'd12, what);

      // next posting
      set_error(harness.cpu.desc_base[d] + 32, LINE_OK);
      start = cycle;
      send_handle(POST_RID, 2);
      reconcile({what, ", next posting"});
      check_equal({what, ", next posting: notifications"}, notifications_since(start), 1);
      check_pending(d, 8'd12, what);
      check_pending(d, 8'd13, what);
      if (sn == 1) harness.cpu.set_sn(d, 1'b0);
      harness.cpu.consume(d);
    end
  harness.cpu.consume_enable = 1'b1;
  reconcile("control errors end");
endtask

// M3: urgent postings under SN
task automatic hold_first_store(int handle);
  mem_hold_writes = 1;
  send_handle(POST_RID, handle);
  do @(posedge clk); while (!(harness.m_axi_awvalid && harness.m_axi_awatop == ATOP_STORE_SET));
endtask

task automatic test_urgent_under_sn();
  int d;
  int handles[$];
  longint start;
  int count;
  post_setup(50);
  harness.cpu.consume_enable = 1'b0;
  d = new_descriptor(8'h55, -1, 1'b1);
  set_entry(1, post_to(d, 8'd9));
  set_entry(2, post_to(d, 8'd10, 1'b1));
  set_entry(3, post_to(d, 8'd80));
  set_entry(4, post_to(d, 8'd81, 1'b1));
  set_entry(5, post_to(d, 8'd11));
  handles = '{1, 2, 3, 4, 5};
  warm(handles, "warm under SN");
  harness.cpu.set_sn(d, 1'b0);
  harness.cpu.consume(d);
  harness.cpu.set_sn(d, 1'b1);
  start = cycle;

  // non-urgent, then urgent
  send_handle(POST_RID, 1);
  reconcile("non-urgent under SN");
  check_equal("non-urgent under SN: notifications", notifications_since(start), 0);
  if (!control(d)[0]) fail("ON not set by a posting under SN");
  send_handle(POST_RID, 2);
  reconcile("urgent under SN after a non-urgent");
  check_equal("urgent under SN: notifications", notifications_since(start), 1);
  send_handle(POST_RID, 2);
  reconcile("second urgent under SN");
  check_equal("second urgent under SN: notifications", notifications_since(start), 2);

  // urgent merge into a non-urgent follower
  count = notifications_since(start);
  hold_first_store(1);
  send_handle(POST_RID, 5);
  send_handle(POST_RID, 2);
  wait_sent();
  wait_cycles(20);
  mem_hold_writes = 0;
  reconcile("urgent merged into a non-urgent follower");
  check_equal("urgent merged: notifications", notifications_since(start) - count, 1);
  begin
    int k;
    k = -1;
    foreach (txns[i])
      if (txns[i].write && txns[i].atop == ATOP_STORE_SET &&
          txns[i].addr == harness.cpu.desc_base[d])
        k = i;
    if (k < 0 || txns[k].wdata[63:0] != ((64'h1 << 10) | (64'h1 << 11)))
      fail($sformatf("follower operand %h, expected vectors 10 and 11",
                     k < 0 ? 64'h0 : txns[k].wdata[63:0]));
  end

  // non-urgent merge into an urgent follower
  count = notifications_since(start);
  hold_first_store(3);
  send_handle(POST_RID, 4);
  send_handle(POST_RID, 3);
  wait_sent();
  wait_cycles(20);
  mem_hold_writes = 0;
  reconcile("non-urgent merged into an urgent follower");
  check_equal("urgent follower: notifications", notifications_since(start) - count, 1);

  // ON set, SN clear
  harness.cpu.set_sn(d, 1'b0);
  if (harness.cpu.late_finds == 0) fail("ON not found set after SN was cleared");
  harness.cpu.consume(d);
  send_handle(POST_RID, 1);
  reconcile("ON set by a posting");
  count = notifications_since(start);
  send_handle(POST_RID, 2);
  send_handle(POST_RID, 4);
  reconcile("urgent with ON set and SN clear");
  check_equal("urgent with ON set and SN clear: notifications", notifications_since(start) - count,
              0);
  harness.cpu.consume(d);
  harness.cpu.consume_enable = 1'b1;
  reconcile("urgent end");
endtask

int sweep_runs;

// Software changes the control word by compare-and-swap at a swept point of a
// posting, from before its AtomicStore to after its notification.
task automatic control_sweep(bit migrate);
  int plain;
  int urgent;
  int handles[$];
  post_setup(60);
  harness.cpu.consume_delay_max = 20;
  plain = new_descriptor(8'h56, 0);
  urgent = new_descriptor(8'h57, 1);
  set_entry(1, post_to(plain, 8'd20));
  set_entry(2, post_to(urgent, 8'd21, 1'b1));
  handles = '{1, 2};
  warm(handles, "warm");
  timing_rule(1'b1, 0, 15, 120, -1, ATOP_LOAD_SET);

  for (int offset = -4; offset <= 240; offset += 4)
    for (int kind = 0; kind < (migrate ? 2 : 4); kind++) begin
      int d;
      int h;
      int load;
      int store;
      bit sn_first;
      bit hold;
      longint start;
      bit [63:0] old;
      int expected;
      string what;
      d = kind % 2 == 0 ? plain : urgent;
      h = kind % 2 == 0 ? 1 : 2;
      sn_first = !migrate && kind >= 2;
      hold = (offset / 4) % 3 == 2;
      what = $sformatf("%s offset %0d kind %0d", migrate ? "migration" : "SN change", offset, kind);
      if (control(d)[1] != sn_first) harness.cpu.set_sn(d, sn_first);
      harness.cpu.consume(d);
      start = cycle;
      if (hold) int_stall_percent = 100;
      if (offset < 0) begin
        if (migrate) harness.cpu.migrate(d);
        else harness.cpu.set_sn(d, !sn_first);
      end
      send_handle(POST_RID, h);
      do begin
        @(posedge clk);
        store = first_store(d, start);
      end while (store < 0 && cycle - start < 2000);
      if (store < 0) begin
        fail({what, ": no AtomicStore"});
        continue;
      end
      if (offset >= 0) begin
        wait_until(txns[store].issued + offset);
        if (migrate) harness.cpu.migrate(d);
        else harness.cpu.set_sn(d, !sn_first);
      end
      wait_until(txns[store].issued + 330);
      int_stall_percent = 0;
      reconcile(what);

      // notification rule on the returned word
      load = last_load(d, start);
      if (load < 0 || !txn_done(txns[load])) begin
        fail({what, ": AtomicLoad missing"});
        continue;
      end
      old = txns[load].rdata[63:0];
      expected = int'(notify(old, kind % 2 == 1));
      check_equal({what, ": notifications"}, notifications_since(start), expected);
      if (expected == 1 && messages_to(old[63:32], start) != 1)
        fail($sformatf("%s: notification not sent to NDST %h of the returned control word %h", what,
                       old[63:32], old));

      // nothing left pending
      if (control(d)[1]) begin
        if (!control(d)[0] && (pending(d, 0) | pending(d, 1) | pending(d, 2) | pending(d, 3)) != 0)
          fail({what, ": bits pending under SN with ON clear"});
        harness.cpu.set_sn(d, 1'b0);
      end
      wait_cycles(harness.cpu.consume_delay_max + 4);
      for (int w = 0; w < 4; w++)
        if (pending(d, w) != 0)
          fail($sformatf("%s: word %0d still pending %h after software's turn", what, w,
                         pending(d, w)));
      sweep_runs++;
    end
  reconcile("sweep end");
  $display("%0d postings swept, %0d late finds by software, %0d notifications", sweep_runs,
           harness.cpu.late_finds, harness.cpu.notifications);
endtask

task automatic test_migration_between_atomics();
  control_sweep(1'b1);
endtask

task automatic test_sn_change_between_atomics();
  control_sweep(1'b0);
endtask

// completion wait behind slow postings
task automatic test_completion_wait_slow_postings();
  int descriptors[$];
  int handles[$];
  post_setup(50);
  reg_write(REG_IRQ_ENABLE, 32'h1 << IRQ_CWAIT);
  for (int k = 0; k < 6; k++) descriptors.push_back(new_descriptor(8'h60 + 8'(k), k % 2));
  for (int h = 0; h < 24; h++) begin
    int d;
    d = descriptors[h % 6];
    set_entry(h, post_to(d, 8'((h * 37) % 256), d % 2 == 1));
    handles.push_back(h);
  end
  for (int h = 24; h < 28; h++) set_entry(h, remap_to(h, POST_RID));
  warm(handles, "warm");
  timing_rule(1'b1, 0, 15, 300);
  timing_rule(1'b0, ID_CMD, ID_CMD, 4);

  for (int round = 0; round < 6; round++) begin
    bit store;
    bit interrupt;
    int index;
    longint start;
    longint rung;
    longint last_end;
    longint seen;
    longint raised;
    string what;
    store = round % 3 != 1;
    interrupt = round % 3 != 0;
    what = $sformatf("slow postings round %0d", round);
    warm(handles, {what, " warm"});
    start = cycle;
    // At most 12 words, so that a full buffer never holds an interrupt before its
    // lookup and every posting is formed before the doorbell.
    begin
      bit [51:0] words[$];
      int chosen[$];
      for (int h = round % 4; h < 28 && chosen.size() < 14; h += 1 + (round + h) % 3) begin
        bit [127:0] e;
        e = read_line(entry_addr(h));
        if (e[1] && words.size() < 12 &&
            !(entry_descriptor(e) + 52'(8 * e[39:38]) inside {words})) begin
          words.push_back(entry_descriptor(e) + 52'(8 * e[39:38]));
          chosen.push_back(h);
        end else if (!e[1]) chosen.push_back(h);
      end
      for (int i = 0; i < 40; i++) send_handle(POST_RID, chosen[i % chosen.size()]);
    end
    wait_sent();
    wait_cycles(20);
    if (round % 2 == 0) inv_put(cmd_invalidate_all());
    else inv_put(cmd_invalidate_entries(2, 16'd100));
    index = cw_put(store, interrupt);
    rung = cycle;
    cmd_doorbell();
    raised = 0;
    while ((store && !cwaits[index].done) || (interrupt && raised == 0)) begin
      @(posedge clk);
      if (harness.irq && raised == 0) raised = cycle;
      if (cycle - rung > 20000) begin
        fail({what, ": completion wait not seen"});
        break;
      end
    end
    if (interrupt && raised != 0) retire(index);
    reconcile(what);
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_CWAIT);
    last_end = 0;
    foreach (txns[i])
      if (txns[i].write && txns[i].id < 16 && txns[i].issued >= start) begin
        if (!txn_done(txns[i]))
          fail($sformatf("%s: atomic at %h never answered", what, txns[i].addr));
        else if (txn_end(txns[i]) > last_end) last_end = txn_end(txns[i]);
      end
    seen = store ? store_seen(cwaits[index].addr, start) : 0;
    if (store && seen <= last_end)
      fail($sformatf("%s: completion store at %0d, last posting response at %0d", what, seen,
                     last_end));
    if (interrupt && raised != 0 && raised <= last_end)
      fail($sformatf("%s: irq raised at %0d, last posting response at %0d", what, raised,
                     last_end));
    if (store && interrupt && raised != 0 && raised <= seen)
      fail($sformatf("%s: irq raised at %0d before the completion store at %0d", what, raised,
                     seen));
    $display("%s: last posting response at %0d, store seen at %0d, irq at %0d (rung at %0d)", what,
             last_end, seen, raised, rung);
  end
endtask
