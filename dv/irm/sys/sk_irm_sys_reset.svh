// reset

localparam bit [15:0] FIRST_RID = 16'h0E00;

typedef enum int {
  FIRST_NONE,
  FIRST_DOORBELL,
  FIRST_READ
} first_access_t;

// ports in the first cycle
bit reset_was_low;
bit first_psel;
bit first_msi_valid;
bit first_msi_ready;
longint released_at;

always @(posedge clk) begin
  if (!rst_n) reset_was_low = 1'b1;
  else if (reset_was_low) begin
    reset_was_low = 1'b0;
    first_psel = harness.s_apb_psel;
    first_msi_valid = harness.s_msi_valid;
    first_msi_ready = harness.s_msi_ready;
    released_at = cycle;
  end
end

// The waiting MSI names handle 1 of the two-entry table at 0 that reset leaves.
task automatic reset_begin(int cycles, bit drained, bit [15:0] rid);
  // One of the simulators fails a bound checker's |=> across a one-cycle reset,
  // so every reset here lasts two cycles or more.
  if (cycles < 2) cycles = 2;
  if (drained) begin
    feeding = 1'b0;
    wait_sent();
  end
  rst_n <= 1'b0;
  if (drained) begin
    msi_pending.delete();
    send_handle(rid, 1);
  end
  @(posedge clk);
  board_reset();
  harness.cpu.clear();
  timing_clear();
  mem_hold_writes = 0;
  if (!drained) begin
    msi_pending.delete();
    send_handle(rid, 1);
  end
  set_entry(1, remap_to(1, rid));
  repeat (cycles - 1) @(posedge clk);
endtask

// release, access in the first cycle
task automatic reset_end(first_access_t access, string what);
  bit [31:0] data;
  rst_n <= 1'b1;
  case (access)
    FIRST_DOORBELL: reg_write(REG_CMD_TAIL, 32'd2);
    FIRST_READ: reg_read(REG_VERSION, data);
    default: @(posedge clk);
  endcase
  if (access != FIRST_NONE && !first_psel)
    fail({what, ": APB setup phase not in the first cycle"});
  if (!first_msi_valid) fail({what, ": MSI not presented in the first cycle"});
  $display("%s: s_msi_ready %b in the first cycle", what, first_msi_ready);
  if (access == FIRST_READ && data != VERSION_VALUE)
    fail($sformatf("%s: VERSION read %h in the first cycle", what, data));
  if (access == FIRST_DOORBELL)
    reg_expect(REG_CMD_TAIL, 32'hFFFF_FFFF, 32'd2, {what, ": CMD_TAIL written in the first cycle"});
endtask

// nothing from before reset
task automatic after_reset_quiet(string what);
  wait_cycles(600);
  foreach (txns[i])
    if (txns[i].issued >= released_at && !(is_fetch(txns[i]) && txns[i].addr == 52'h10))
      fail($sformatf("%s: %s id %0d at %h issued at %0d after reset", what,
                     txns[i].write ? "write" : "read", txns[i].id, txns[i].addr, txns[i].issued));
  check_equal({what, ": reads of the entry, gone from the cache"}, fetches_of(1, released_at), 1);
  check_equal({what, ": messages after reset"}, messages_to(REMAP_DEST | 32'd1, released_at), 1);
  foreach (delivered_seen[i])
    if (delivered_seen[i].cycle >= released_at && delivered_seen[i].dest != (REMAP_DEST | 32'd1))
      fail($sformatf("%s: message to %h after reset", what, delivered_seen[i].dest));
  reg_expect(REG_STATUS, 32'h3F, 32'h0, {what, ": STATUS after reset"});
  reg_expect(REG_CONTAIN_STATUS, 32'hFFFF_FFFF, 32'h0, {what, ": CONTAIN_STATUS after reset"});
endtask

// ring rung in the first cycle
task automatic run_rung_ring(string what);
  int index;
  reg_write(REG_CMD_BASE_LO, CMD_AT[31:0]);
  reg_write(REG_CMD_BASE_HI, 32'(CMD_AT[51:32]));
  cmd_entries = 256;
  cmd_tail = 0;
  inv_put(cmd_invalidate_all());
  index = cw_put(1'b1, 1'b0);
  set_ctrl(32'h1);
  cw_wait(index, 1'b1);
  cmd_wait();
  reg_expect(REG_CMD_HEAD, 32'hFFFF_FFFF, 32'd2, {what, ": CMD_HEAD"});
endtask

task automatic check_reset_values(string what);
  for (int a = 0; a < 'h80; a += 4) begin
    reg_info_t info;
    info = reg_info(12'(a));
    if (info.kind != REG_NONE)
      reg_expect(12'(a), 32'hFFFF_FFFF, info.reset, $sformatf("%s: reset value", what));
  end
endtask

task automatic test_reset_alone();
  int lengths[$];
  first_access_t accesses[$];
  lengths = '{2, 2, 3, 7, 2, 16};
  accesses = '{FIRST_READ, FIRST_DOORBELL, FIRST_NONE, FIRST_DOORBELL, FIRST_DOORBELL, FIRST_READ};
  int_stall_percent = 0;
  foreach (lengths[i]) begin
    string what;
    what = $sformatf("reset alone %0d for %0d cycles", i, lengths[i]);
    clear_memory();
    reset_begin(lengths[i], 1'b1, FIRST_RID + 16'(i));
    reset_end(accesses[i], what);
    after_reset_quiet(what);
    if (accesses[i] != FIRST_DOORBELL) check_reset_values(what);
    else run_rung_ring(what);
    if (harness.irq) fail({what, ": irq high after reset"});
    reconcile(what);
  end

  // normal traffic
  setup();
  for (int h = 0; h < 8; h++) set_entry(h, remap_to(h, FIRST_RID));
  for (int h = 0; h < 16; h++) send_handle(FIRST_RID, h % 9);
  reconcile("after the resets");
endtask

// misses, postings, faults and commands
task automatic busy_traffic(int count);
  int descriptors[$];
  for (int d = 0; d < 4; d++) descriptors.push_back(new_descriptor(8'h80 + 8'(d), d % 2));
  for (int h = 0; h < 64; h++) begin
    int k;
    k = (h / 4) % 4;
    case (h % 4)
      0, 1: set_entry(h, remap_to(h, FIRST_RID));
      2: set_entry(h, posted_entry(1'b1, 0, FIRST_RID, 8'(h), k % 2 == 1,
                                   harness.cpu.desc_base[descriptors[k]]));
      default: set_entry(h, '0);
    endcase
  end
  for (int i = 0; i < count; i++) send_handle(FIRST_RID, urange(0, 70));
  for (int i = 0; i < 8; i++) begin
    inv_put(cmd_invalidate_entries(2, 16'(4 * i)));
    void'(cw_put(1'b1, 1'b1));
  end
  cmd_doorbell();
endtask

task automatic test_reset_mid_traffic_first_cycle();
  int_stall_percent = 20;
  for (int round = 0; round < 6; round++) begin
    string what;
    int length;
    bit drained;
    what = $sformatf("reset in traffic %0d", round);
    bring_up();
    timing_default(50, 300);
    busy_traffic(200);
    wait_cycles(urange(30, 600));
    if (round % 3 == 1) mem_hold_writes = 1;
    wait_cycles(urange(0, 50));
    length = urange(2, 6);
    drained = round % 2 == 1;
    reset_begin(length, drained, FIRST_RID + 16'(round));
    reset_end(round % 2 == 0 ? FIRST_DOORBELL : FIRST_READ, what);
    after_reset_quiet(what);
    if (round % 2 == 0) run_rung_ring(what);
    reconcile(what);

    // programmed again
    setup();
    busy_traffic(100);
    reconcile({what, ", traffic after reset"});
  end
endtask

// M5: contained device across reset
task automatic test_reset_contained_device();
  int first_bad;
  int last_bad;
  int_stall_percent = 0;
  for (int round = 0; round < 4; round++) begin
    string what;
    what = $sformatf("contained device reset %0d", round);
    bring_up(15);
    peers_setup();
    reg_write(REG_CONTAIN_CTRL, 32'h0000_0004);
    contain_until_seen(what, first_bad, last_bad);

    // traffic in flight
    for (int i = 0; i < 40; i++) begin
      attacker_msi(ATTACK_CYCLING);
      send_handle(peer_rid(1 + i % 20), 1 + i % 20);
    end
    wait_cycles(urange(1, 200));
    reset_begin(urange(2, 4), round % 2 == 0, ATTACK_RID);
    reset_end(round % 2 == 0 ? FIRST_READ : FIRST_DOORBELL, what);
    after_reset_quiet(what);
    reg_expect(REG_CONTAIN_DROPS, 32'hFFFF_FFFF, 32'h0, {what, ": CONTAIN_DROPS"});
    reg_expect(REG_LOG_DROPS, 32'hFFFF_FFFF, 32'h0, {what, ": LOG_DROPS"});
    reconcile(what);
  end
endtask
