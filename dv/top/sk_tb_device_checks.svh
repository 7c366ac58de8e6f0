// device-entry checks, requester range and context read errors

// reads on an id range since a log index, of one burst length when beats is set
function automatic int log_reads_since(int from, int id_low, int id_high, int beats = 0);
  int n;
  n = 0;
  for (int i = from; i < mem_log.size(); i++)
    if (!mem_log[i].write && mem_log[i].id >= id_low && mem_log[i].id <= id_high &&
        (beats == 0 || mem_log[i].len == beats))
      n++;
  return n;
endfunction

function automatic void write_raw_dte(bit [15:0] rid, bit [255:0] e);
  bit [51:0] address;
  address = dt_base + {rid, 5'b0};
  mem[address[51:4]] = e[127:0];
  mem[address[51:4]+1] = e[255:128];
endfunction

// expected outcome classes beyond a plain event type
localparam bit [3:0] ENTRY_ACCEPTED = 4'hf;

int entry_cases;
int entry_kind_turn;

function automatic int next_kind();
  int kinds[5] = '{`SK_KIND_UNTRANSLATED, `SK_KIND_ATS, `SK_KIND_TRANSLATED, `SK_KIND_RSVD,
                   `SK_KIND_UNTRANSLATED};
  entry_kind_turn++;
  return kinds[entry_kind_turn%5];
endfunction

// One request on its own. The event the case expects is compared with the
// model first, so a model fault shows up as such and not as a design fault.
task automatic entry_case(string what, bit [15:0] rid, bit pasid_valid, bit [19:0] pasid,
                          bit [63:0] va, bit write, int kind, bit [3:0] event_type,
                          bit [7:0] reason);
  pred_t p;
  p = predict(rid, pasid_valid, pasid, va, 8, write, kind);
  if (event_type == ENTRY_ACCEPTED) begin
    if ((p.event_type == `SK_EVT_INVALID_DEVICE_ENTRY && p.reason <= `SK_IDE_RID_RANGE) ||
        p.event_type == `SK_EVT_DEV_TABLE_HW_ERROR)
      fail($sformatf("%s: model rejects a legal entry (event %0d reason %02h)", what,
                     p.event_type, p.reason));
  end else if (p.event_type != event_type || p.reason != reason || !p.abort) begin
    fail($sformatf("%s: model gives abort %0d event %0d reason %02h, case %0d/%02h", what, p.abort,
                   p.event_type, p.reason, event_type, reason));
  end
  harness.rc.send(rid, pasid_valid, pasid, va, 8, write, kind);
  harness.rc.wait_responses();
  entry_cases++;
  wait_cycles(40);
endtask

// a request that fits the mode of an entry
function automatic target_t mode_target(int mode);
  case (mode)
    `SK_MODE_S2: return targets[0][0];
    `SK_MODE_S1: return targets[1][0];
    `SK_MODE_NESTED: return targets[2][0];
    default: return '{1'b0, 20'h0, 64'h0000_0123_4567_8000};
  endcase
endfunction

task automatic test_device_entry_checks();
  dte_t base[5];
  bit [255:0] mask;
  bit [15:0] rid;
  int count;
  bit [31:0] value;
  bit [31:0] dropped;
  int mark;
  bit [15:0] error_rids[$];
  dte_t d;

  mem_latency_min = 20;
  mem_latency_max = 80;
  start_block(1024, 8, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  harness.rc.serial_checks = 1;
  build_group(0, `SK_MODE_S2, 3);
  build_group(1, `SK_MODE_S1, 3, 4);
  build_group(2, `SK_MODE_NESTED, 3, 2);
  for (int mode = 0; mode < 5; mode++) begin
    base[mode] = '{default: 0};
    base[mode].valid = 1;
    base[mode].mode = mode;
    base[mode].r = 1;
    base[mode].w = 1;
    base[mode].ats = 1;
    base[mode].domain = 16'(40 + mode);
  end
  base[`SK_MODE_S2] = group_dte(0, 1, 1, 1);
  base[`SK_MODE_S1] = group_dte(1, 1, 1, 1);
  base[`SK_MODE_NESTED] = group_dte(2, 1, 1, 1);
  mask = `SK_DTE_RSVD_MASK;
  rid = 1;

  // not valid, whatever else the entry holds
  for (int mode = 0; mode < 8; mode++) begin
    bit [255:0] e;
    target_t t;
    e = make_dte(base[mode%5]);
    e[`SK_DTE_V] = 1'b0;
    e[`SK_DTE_MODE_HI:`SK_DTE_MODE_LO] = 3'(mode);
    if (mode % 2) e = e | (mask & {8{$urandom}});
    write_raw_dte(rid, e);
    t = mode_target(mode % 5);
    for (int k = 0; k < 5; k++)
      entry_case($sformatf("rid %h not valid", rid), rid, t.pasid_valid, t.pasid, t.va, k % 2,
                 next_kind(), `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_NOT_VALID);
    rid++;
  end

  // each reserved bit alone, over every legal mode
  count = 0;
  for (int b = 0; b < 256; b++) begin
    bit [255:0] e;
    target_t t;
    if (!mask[b]) continue;
    e = make_dte(base[count%5]);
    e[b] = 1'b1;
    write_raw_dte(rid, e);
    t = mode_target(count % 5);
    entry_case($sformatf("rid %h reserved bit %0d", rid, b), rid, t.pasid_valid, t.pasid, t.va,
               b % 2, next_kind(), `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RESERVED);
    count++;
    rid++;
  end
  if (count != 145) fail($sformatf("%0d reserved bits in the device entry, 145 expected", count));

  // illegal modes
  for (int mode = 5; mode < 8; mode++) begin
    for (int k = 0; k < 3; k++) begin
      d = base[(mode+k)%5];
      d.mode = mode;
      write_device(rid, d);
      entry_case($sformatf("rid %h mode %0d", rid, mode), rid, 0, 0, 64'h4000, k % 2, next_kind(),
                 `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RESERVED);
      rid++;
    end
  end

  // stage-2 depth and PASID-table size, checked only in the modes that use them
  foreach (base[mode]) begin
    int depths[4] = '{0, 7, 1, 6};
    int sizes[4] = '{20, 21, 26, 31};
    target_t t;
    t = mode_target(mode);
    foreach (depths[i]) begin
      bit bad;
      // a changed depth or size needs a domain of its own
      d = base[mode];
      d.domain = 16'(16'h100 + rid);
      d.s2_depth = depths[i];
      bad = (mode == `SK_MODE_S2 || mode == `SK_MODE_NESTED) && (depths[i] == 0 || depths[i] == 7);
      write_device(rid, d);
      entry_case($sformatf("rid %h mode %0d depth %0d", rid, mode, depths[i]), rid, t.pasid_valid,
                 t.pasid, t.va, 0, `SK_KIND_UNTRANSLATED,
                 bad ? `SK_EVT_INVALID_DEVICE_ENTRY : ENTRY_ACCEPTED, `SK_IDE_RESERVED);
      rid++;
    end
    foreach (sizes[i]) begin
      bit bad;
      d = base[mode];
      d.domain = 16'(16'h100 + rid);
      d.pt_size = sizes[i];
      bad = (mode == `SK_MODE_S1 || mode == `SK_MODE_NESTED) && sizes[i] > 20;
      write_device(rid, d);
      entry_case($sformatf("rid %h mode %0d pt_size %0d", rid, mode, sizes[i]), rid, t.pasid_valid,
                 t.pasid, t.va, 1, `SK_KIND_UNTRANSLATED,
                 bad ? `SK_EVT_INVALID_DEVICE_ENTRY : ENTRY_ACCEPTED, `SK_IDE_RESERVED);
      // a PASID against an unchecked size fails a request check, not the entry check
      if (!bad)
        entry_case($sformatf("rid %h mode %0d pt_size %0d with pasid", rid, mode, sizes[i]), rid,
                   1, 20'h3, t.va, 0, `SK_KIND_UNTRANSLATED, ENTRY_ACCEPTED, 0);
      rid++;
    end
  end

  // requesters at and above DT_SIZE, with legal entries in memory where a read would land
  begin
    bit [15:0] far[5] = '{16'd1024, 16'd1025, 16'd2047, 16'h8000, 16'hffff};
    d = base[`SK_MODE_PASS];
    foreach (far[i]) begin
      write_device(far[i], d);
      mark = mem_log.size();
      entry_case($sformatf("rid %h above DT_SIZE", far[i]), far[i], 0, 0, 64'h5000, i % 2,
                 next_kind(), `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RID_RANGE);
      if (log_reads_since(mark, 0, 11) != 0)
        fail($sformatf("rid %h above DT_SIZE: %0d memory reads", far[i],
                       log_reads_since(mark, 0, 11)));
    end

    // DT_SIZE 0 leaves every requester out of range; changes are made with TE off
    write_device(0, d);
    write_device(1000, d);
    set_ctrl(ctrl_value & ~(1 << `SK_CTRL_TE));
    reg_write(`SK_REG_DT_SIZE, 0);
    dt_size = 0;
    set_ctrl(ctrl_value | (1 << `SK_CTRL_TE));
    wait_cycles(8);
    for (int i = 0; i < 2; i++) begin
      bit [15:0] r;
      r = (i == 0) ? 16'd0 : 16'd1000;
      mark = mem_log.size();
      entry_case($sformatf("rid %h with DT_SIZE 0", r), r, 0, 0, 64'h6000, 0,
                 `SK_KIND_UNTRANSLATED, `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_RID_RANGE);
      if (log_reads_since(mark, 0, 11) != 0)
        fail($sformatf("rid %h with DT_SIZE 0: memory reads", r));
    end

    // a size above 65,536 is stored as 65,536, which takes in RID ffff
    set_ctrl(ctrl_value & ~(1 << `SK_CTRL_TE));
    reg_write(`SK_REG_DT_SIZE, 32'h0003_0005);
    reg_read(`SK_REG_DT_SIZE, value);
    if (value != 32'h0001_0000) fail($sformatf("DT_SIZE reads %h after writing 30005", value));
    dt_size = 65536;
    set_ctrl(ctrl_value | (1 << `SK_CTRL_TE));
    wait_cycles(8);
    foreach (far[i])
      entry_case($sformatf("rid %h with DT_SIZE 65536", far[i]), far[i], 0, 0, 64'h7000, 0,
                 `SK_KIND_UNTRANSLATED, ENTRY_ACCEPTED, 0);
    set_ctrl(ctrl_value & ~(1 << `SK_CTRL_TE));
    reg_write(`SK_REG_DT_SIZE, 1024);
    dt_size = 1024;
    set_ctrl(ctrl_value | (1 << `SK_CTRL_TE));
    wait_cycles(8);
  end

  // device-entry read errors; the reason is the code of the first beat in error
  begin
    int first[7] = '{1, 0, 2, 0, 1, 2, 1};
    int second[7] = '{0, 1, 0, 2, 2, 1, 1};
    for (int n = 0; n < 7; n++) begin
      for (int v = 0; v < 2; v++) begin
        bit [51:0] address;
        bit [7:0] reason;
        target_t t;
        t = mode_target(n % 5);
        address = dt_base + {rid, 5'b0};
        d = base[n%5];
        d.valid = (v == 0);
        write_device(rid, d);
        if (first[n] != 0) error_line[address[51:4]] = 1;
        if (first[n] == 2) decerr_line[address[51:4]] = 1;
        if (second[n] != 0) error_line[address[51:4]+1] = 1;
        if (second[n] == 2) decerr_line[address[51:4]+1] = 1;
        reason = ((first[n] != 0) ? first[n] : second[n]) == 2 ? `SK_HW_DECERR : `SK_HW_SLVERR;
        for (int k = 0; k < 2; k++)
          entry_case($sformatf("rid %h device-entry error %0d/%0d", rid, first[n], second[n]), rid,
                     0, 0, t.va, k, k ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED,
                     `SK_EVT_DEV_TABLE_HW_ERROR, reason);
        error_rids.push_back(rid);
        rid++;
      end
    end
  end

  // PASID tables of their own, in fresh domains so no PASID context was cached
  for (int nested = 0; nested < 2; nested++) begin
    bit [51:0] table_base;
    bit [127:0] good;
    bit [127:0] pasid_mask;
    int g;
    int p;
    g = nested ? 2 : 1;
    table_base = alloc_frame(1);
    good = read_line(groups[g].pt_ptr);
    for (int k = 0; k < 256; k++) mem[table_base[51:4]+k] = good;
    d = group_dte(g, 1, 1, 1);
    d.domain = 16'(60 + nested);
    d.pt_ptr = table_base;
    d.pt_size = 8;
    write_device(rid, d);
    pasid_mask = `SK_PASID_RSVD_MASK;
    p = 1;

    // not valid, with or without other bits set
    for (int k = 0; k < 4; k++) begin
      bit [127:0] e;
      e = good;
      e[`SK_PASID_V] = 1'b0;
      if (k % 2) e = e | (pasid_mask & {4{$urandom}});
      mem[table_base[51:4]+p] = e;
      entry_case($sformatf("rid %h pasid %0d not valid", rid, p), rid, 1, 20'(p),
                 targets[g][0].va, k % 2, k < 2 ? `SK_KIND_UNTRANSLATED : `SK_KIND_ATS,
                 `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_PASID_NOT_VALID);
      p++;
    end

    // every reserved bit in stage 1, a sample of them in nested mode, and bad depths
    for (int b = 0; b < 128; b++) begin
      bit [127:0] e;
      if (!pasid_mask[b] || (nested && b % 7 != 0)) continue;
      e = good;
      e[b] = 1'b1;
      mem[table_base[51:4]+p] = e;
      entry_case($sformatf("rid %h pasid %0d reserved bit %0d", rid, p, b), rid, 1, 20'(p),
                 targets[g][0].va, b % 2, (b % 3 == 0) ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED,
                 `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_PASID_RESERVED);
      p++;
    end
    for (int depth = 0; depth < 8; depth += 7) begin
      bit [127:0] e;
      e = good;
      e[`SK_PASID_DEPTH_HI:`SK_PASID_DEPTH_LO] = 3'(depth);
      mem[table_base[51:4]+p] = e;
      entry_case($sformatf("rid %h pasid %0d depth %0d", rid, p, e[3:1]), rid, 1, 20'(p),
                 targets[g][0].va, 0, `SK_KIND_UNTRANSLATED, `SK_EVT_INVALID_DEVICE_ENTRY,
                 `SK_IDE_PASID_RESERVED);
      p++;
    end

    // read errors on the PASID entry, with a PASID and for a request without one
    for (int k = 0; k < 4; k++) begin
      bit [51:0] address;
      int pasid;
      pasid = (k == 3) ? 0 : p;
      address = table_base + 52'(pasid * 16);
      error_line[address[51:4]] = 1;
      if (k % 2) decerr_line[address[51:4]] = 1;
      entry_case($sformatf("rid %h pasid %0d read error", rid, pasid), rid, k != 3, 20'(pasid),
                 targets[g][0].va, 0, (k == 2) ? `SK_KIND_ATS : `SK_KIND_UNTRANSLATED,
                 `SK_EVT_DEV_TABLE_HW_ERROR, (k % 2) ? `SK_HW_DECERR : `SK_HW_SLVERR);
      if (k != 3) p++;
    end
    error_rids.push_back(rid);
    rid++;
  end

  // errors are not remembered: the same requests read again and translate
  error_line.delete();
  decerr_line.delete();
  foreach (error_rids[i]) begin
    target_t t;
    d = decode_dte({read_line(dt_base + {error_rids[i], 5'b0} + 16),
                    read_line(dt_base + {error_rids[i], 5'b0})});
    t = mode_target(d.mode < 5 ? d.mode : 0);
    entry_case($sformatf("rid %h after the error", error_rids[i]), error_rids[i],
               (d.mode == `SK_MODE_S1 || d.mode == `SK_MODE_NESTED) && t.pasid_valid, t.pasid,
               t.va, 0, `SK_KIND_UNTRANSLATED, d.valid ? ENTRY_ACCEPTED :
               `SK_EVT_INVALID_DEVICE_ENTRY, `SK_IDE_NOT_VALID);
  end

  harness.rc.wait_idle();
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  // every event must reach the ring for the per-event comparison
  if (dropped != 0)
    fail($sformatf("%0d events dropped, so the events cannot be compared", dropped));
  check_events(dropped);
  $display("device entry checks: %0d cases, %0d requests, %0d aborts", entry_cases, harness.rc.issued,
           harness.rc.aborts);
endtask
