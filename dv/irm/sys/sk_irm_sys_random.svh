// mixed traffic

localparam int MIXED_HANDLES = 300;
localparam int MIXED_GOOD_HANDLE = 310;

function automatic bit [127:0] mixed_entry(int h, bit [15:0] rids[$]);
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

// A faulting entry is sent to by any device, so that no single well-behaved
// device reaches the containment threshold.
function automatic bit [15:0] sender_of(int h, bit [15:0] rids[$]);
  bit [127:0] e;
  if (!versions.exists(h) || chance(12)) return rids[$urandom % rids.size()];
  e = versions[h][versions[h].size() - 1].value;
  if (entry_outcome(e, e[31:16]).kind == OUT_FAULT) return rids[$urandom % rids.size()];
  return e[31:16] ^ 16'(e[3:2] == 1 ? $urandom % 8 : 0);
endfunction

// a few draws for a value that keeps the entry's interrupts in flight clear
function automatic void mixed_rewrite(int h, bit [15:0] rids[$]);
  for (int tries = 0; tries < 8; tries++) begin
    bit [127:0] value;
    value = mixed_entry(h, rids);
    if (rewrite_clear(h, value)) begin
      rewrites++;
      rewrites_in_flight += int'(posting_in_flight(h));
      set_entry(h, value);
      return;
    end
  end
  rewrites_kept++;
endfunction

task automatic remove_contained_extra();
  foreach (extras[i])
    if (extras[i].code == CODE_CONTAINED && extras[i].rid == ATTACK_RID) begin
      extras.delete(i);
      return;
    end
endtask

task automatic test_random();
  bit [15:0] rids[$];
  int descriptors;
  bit stop;
  int contained_times;
  int released_times;
  int errors_made;
  mem_stall_percent = 15;
  int_stall_percent = 25;
  msi_gap_percent = 20;
  hang_bound = 8000;
  bring_up(11);
  descriptors = 10;
  while (rids.size() < 20) begin
    bit [15:0] r;
    r = 16'h2000 + 16'($urandom % 4096);
    if (!(r inside {rids}) && r != ATTACK_RID) rids.push_back(r);
  end
  live_descriptors.delete();
  for (int d = 0; d < descriptors; d++)
    live_descriptors.push_back(new_descriptor(8'($urandom), d % 3 == 0));
  harness.cpu.sn_per_mille = 2;
  harness.cpu.migrate_per_mille = 1;
  for (int h = 0; h < MIXED_HANDLES; h++) set_entry(h, mixed_entry(h, rids));
  set_entry(MIXED_GOOD_HANDLE, remap_to(MIXED_GOOD_HANDLE, ATTACK_RID));
  set_error(table_base + 16 * 7, LINE_ERROR);
  set_error(table_base + 16 * 8, LINE_DECERR);
  reg_write(REG_CONTAIN_CTRL, (32'd4096 << 8) | 32'd60);
  containable[ATTACK_RID] = 1'b1;
  next_bad = 2000;
  stop = 1'b0;

  fork
    // devices
    begin
      for (int i = 0; i < 3000; i++) begin
        int h;
        bit [15:0] rid;
        h = int'($urandom % (MIXED_HANDLES + 8));
        rid = sender_of(h, rids);
        if (!sender_clear(h, rid)) rid = sender_of(h, rids);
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

    // software
    begin
      while (!stop) begin
        int h;
        int c;
        wait_cycles(urange(200, 2500));
        if (stop) break;
        if (chance(15)) begin
          move_descriptor(int'($urandom % live_descriptors.size()));
          continue;
        end
        c = urange(0, 3);
        h = int'($urandom % MIXED_HANDLES);
        if (chance(60)) begin
          int busy;
          busy_handle(MIXED_HANDLES, 400, busy);
          if (busy >= 0) h = busy;
        end
        h = h & ~((1 << c) - 1);
        for (int k = 0; k < (1 << c); k++) mixed_rewrite(h + k, rids);
        if (chance(25)) cmd_put(cmd_release_device(rids[$urandom % rids.size()]));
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
      end
    end

    // fault log, sometimes left full
    begin
      while (!stop) begin
        wait_cycles(urange(300, 4000));
        if (!chance(30)) log_consume();
      end
    end

    // Attacker, released by this process alone so that each containment is
    // expected with its record.
    begin
      while (!stop) begin
        bit [31:0] status;
        bit free;
        wait_cycles(urange(2000, 6000));
        if (stop) break;
        reg_read(REG_CONTAIN_STATUS, status);
        if (status[29:24] != 0 && chance(60)) begin
          cmd_put(cmd_release_device(ATTACK_RID));
          cmd_doorbell();
          cmd_wait();
          released_times++;
          reg_read(REG_CONTAIN_STATUS, status);
        end
        free = status[29:24] == 0;
        if (free) extras.push_back('{CODE_CONTAINED, ATTACK_RID, -1, 64'h0});
        for (int i = 0; i < 64; i++) begin
          attacker_msi(ATTACK_CYCLING);
          if (chance(20)) send_handle(ATTACK_RID, MIXED_GOOD_HANDLE);
        end
        wait_sent();
        wait_cycles(2500);
        if (free) begin
          reg_read(REG_CONTAIN_STATUS, status);
          if (status[29:24] != 0 && status[15:0] != ATTACK_RID)
            fail($sformatf("requester %h contained in mixed traffic", status[15:0]));
          if (status[29:24] != 0) contained_times++;
          else remove_contained_extra();
        end
      end
    end

    // descriptor errors, m_int pressure
    begin
      while (!stop) begin
        int d;
        int line;
        wait_cycles(urange(1000, 4000));
        d = live_descriptors[$urandom % live_descriptors.size()];
        line = urange(0, 2);
        set_error(harness.cpu.desc_base[d] + 52'(16 * line),
                  chance(50) ? LINE_ERROR : LINE_ERROR_B);
        errors_made++;
        int_stall_percent = chance(50) ? 0 : urange(1, 60);
        wait_cycles(urange(100, 600));
        if (d inside {live_descriptors})
          set_error(harness.cpu.desc_base[d] + 52'(16 * line), LINE_OK);
      end
    end
  join
  int_stall_percent = 25;
  harness.cpu.sn_per_mille = 0;
  harness.cpu.migrate_per_mille = 0;
  reconcile("random");
  $display("random: contained %0d times, released %0d times, %0d descriptor errors",
           contained_times, released_times, errors_made);
  $display("random: %0d entries rewritten, %0d with postings in flight, %0d kept",
           rewrites, rewrites_in_flight, rewrites_kept);
  $display("random: %0d descriptors moved", descriptor_moves);
  $display("random: cpu consumed %0d, notifications %0d, SN changes %0d, migrations %0d",
           harness.cpu.consumed, harness.cpu.notifications, harness.cpu.sn_changes,
           harness.cpu.migrations);
endtask
