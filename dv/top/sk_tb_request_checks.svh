// request checks on fetched and cached device entries

typedef struct {
  string name;
  int mode;
  bit ats;
  bit device_rw;
  int pt_size;
  int kind;
  bit write;
  bit pasid_valid;
  bit [19:0] pasid;
  int offset;
  int len;
  bit high_bits;
  bit [3:0] event_type;
  bit [7:0] reason;
} check_case_t;

check_case_t check_cases[$];

// pt_size -1 keeps the group's size; reason 0 marks a request that passes every check
function automatic void add_check(string name, int mode, bit ats, int kind, bit write,
                                  bit pasid_valid, bit [19:0] pasid, int offset, int len,
                                  bit [7:0] reason, int pt_size = -1, bit high_bits = 0,
                                  bit device_rw = 1,
                                  bit [3:0] event_type = `SK_EVT_INVALID_DEVICE_REQUEST);
  check_case_t c;
  c.name = name;
  c.mode = mode;
  c.ats = ats;
  c.device_rw = device_rw;
  c.pt_size = pt_size;
  c.kind = kind;
  c.write = write;
  c.pasid_valid = pasid_valid;
  c.pasid = pasid;
  c.offset = offset;
  c.len = len;
  c.high_bits = high_bits;
  c.event_type = (reason == 0) ? 4'd0 : event_type;
  c.reason = reason;
  check_cases.push_back(c);
endfunction

function automatic void build_check_cases();
  int U = `SK_KIND_UNTRANSLATED;
  int T = `SK_KIND_TRANSLATED;
  int A = `SK_KIND_ATS;
  int K = `SK_KIND_RSVD;
  bit [7:0] KIND = `SK_IDR_KIND;
  bit [7:0] TNA = `SK_IDR_TRANSLATED_NO_ATS;
  bit [7:0] ANA = `SK_IDR_ATS_NO_ATS;
  bit [7:0] LEN = `SK_IDR_LENGTH;
  bit [7:0] NS1 = `SK_IDR_PASID_NO_S1;
  bit [7:0] RNG = `SK_IDR_PASID_RANGE;
  check_cases.delete();

  // one check at a time, and ahead of the blocked, access and high-bit steps
  add_check("kind read", 2, 1, K, 0, 0, 0, 0, 8, KIND);
  add_check("kind write", 2, 0, K, 1, 0, 0, 0, 8, KIND);
  add_check("kind blocked", 0, 1, K, 0, 0, 0, 0, 8, KIND);
  add_check("kind pass-through high bits", 1, 0, K, 1, 0, 0, 0, 8, KIND, -1, 1);
  add_check("kind stage 1", 3, 1, K, 0, 0, 0, 0, 8, KIND);
  add_check("translated no ats", 2, 0, T, 0, 0, 0, 0, 8, TNA);
  add_check("translated no ats blocked", 0, 0, T, 1, 0, 0, 0, 8, TNA);
  add_check("translated no ats pass-through", 1, 0, T, 0, 0, 0, 0, 8, TNA);
  add_check("translated no ats nested", 4, 0, T, 1, 0, 0, 0, 8, TNA);
  add_check("ats no ats stage 1", 3, 0, A, 0, 0, 0, 0, 8, ANA);
  add_check("ats no ats blocked", 0, 0, A, 0, 0, 0, 0, 8, ANA);
  add_check("ats no ats high bits", 1, 0, A, 1, 0, 0, 0, 8, ANA, -1, 1);
  add_check("ats no ats nested", 4, 0, A, 0, 0, 0, 0, 8, ANA);
  add_check("length 0", 2, 1, U, 0, 0, 0, 0, 0, LEN);
  add_check("length 4097", 2, 1, U, 1, 0, 0, 0, 4097, LEN);
  add_check("length 8191", 2, 1, U, 0, 0, 0, 0, 8191, LEN);
  add_check("length across 4 KiB", 2, 1, U, 1, 0, 0, 'hfff, 2, LEN);
  add_check("length 801 at 800", 2, 1, U, 0, 0, 0, 'h800, 'h801, LEN);
  add_check("length blocked", 0, 1, U, 0, 0, 0, 0, 0, LEN);
  add_check("length pass-through high bits", 1, 1, U, 1, 0, 0, 'hff0, 'h20, LEN, -1, 1);
  add_check("length translated without permission", 2, 1, T, 0, 0, 0, 0, 0, LEN, -1, 0, 0);
  add_check("length ats blocked", 0, 1, A, 0, 0, 0, 0, 4097, LEN);
  add_check("length ats stage 1", 3, 1, A, 0, 1, 1, 0, 0, LEN);
  add_check("length nested", 4, 1, U, 1, 0, 0, 0, 'h1001, LEN);
  add_check("pasid 0 blocked", 0, 1, U, 0, 1, 0, 0, 8, NS1);
  add_check("pasid pass-through", 1, 1, U, 1, 1, 5, 0, 8, NS1);
  add_check("pasid stage 2", 2, 1, U, 0, 1, 1, 0, 8, NS1);
  add_check("pasid translated pass-through", 1, 1, T, 0, 1, 2, 0, 8, NS1);
  add_check("pasid ats stage 2", 2, 1, A, 0, 1, 3, 0, 8, NS1);
  add_check("pasid 4 of 4", 3, 1, U, 0, 1, 4, 0, 8, RNG, 2);
  add_check("pasid fffff of 4", 3, 1, U, 1, 1, 20'hfffff, 0, 8, RNG, 2);
  add_check("pasid 2 of 2 nested", 4, 1, U, 0, 1, 2, 0, 8, RNG, 1);
  add_check("pasid 1 of 1", 3, 1, U, 1, 1, 1, 0, 8, RNG, 0);
  add_check("pasid range translated", 3, 1, T, 0, 1, 4, 0, 8, RNG, 2);
  add_check("pasid range ats nested", 4, 1, A, 0, 1, 7, 0, 8, RNG, 1);

  // requests on the edge of each check pass it
  add_check("length 4096", 2, 1, U, 0, 0, 0, 0, 4096, 0);
  add_check("length to the page end", 1, 1, U, 1, 0, 0, 'h800, 'h800, 0);
  add_check("pasid 0 of 1", 3, 1, U, 0, 1, 0, 0, 8, 0, 0);
  add_check("pasid fffff of 2^20", 3, 1, U, 0, 1, 20'hfffff, 0, 8, 0, 20);
  add_check("pasid 3 of 4", 3, 1, U, 1, 1, 3, 0, 8, 0, 2);

  // two or more failing checks: the highest priority decides
  add_check("kind and length", 2, 1, K, 0, 0, 0, 0, 0, KIND);
  add_check("kind and pasid without stage 1", 1, 1, K, 1, 1, 1, 0, 8, KIND);
  add_check("kind and pasid range", 3, 1, K, 0, 1, 9, 0, 8, KIND, 2);
  add_check("translated no ats and length", 2, 0, T, 0, 0, 0, 0, 0, TNA);
  add_check("translated no ats and pasid without stage 1", 1, 0, T, 1, 1, 1, 0, 8, TNA);
  add_check("translated no ats and pasid range", 3, 0, T, 0, 1, 4, 0, 8, TNA, 2);
  add_check("ats no ats and length", 2, 0, A, 0, 0, 0, 0, 4097, ANA);
  add_check("ats no ats and pasid without stage 1", 0, 0, A, 0, 1, 0, 0, 8, ANA);
  add_check("ats no ats and pasid range", 4, 0, A, 1, 1, 3, 0, 8, ANA, 1);
  add_check("length and pasid without stage 1", 2, 1, U, 0, 1, 1, 0, 0, LEN);
  add_check("length and pasid range", 3, 1, U, 1, 1, 8, 'hffc, 8, LEN, 2);
  add_check("pasid without stage 1 and pasid range", 2, 1, U, 0, 1, 1, 0, 8, NS1, 0);
  add_check("kind, length and pasid without stage 1", 1, 0, K, 0, 1, 1, 0, 0, KIND);
  add_check("translated no ats, length and pasid range", 3, 0, T, 1, 1, 99, 0, 0, TNA, 2);
  add_check("ats no ats, length, no stage 1 and range", 2, 0, A, 0, 1, 2, 0, 0, ANA, 0);
  add_check("length, no stage 1 and range", 2, 1, U, 1, 1, 1, 0, 8191, LEN, 0);

  // an illegal entry is reported before any request check
  add_check("illegal mode and kind", 6, 1, K, 0, 1, 1, 0, 0, `SK_IDE_RESERVED, -1, 0, 1,
            `SK_EVT_INVALID_DEVICE_ENTRY);
endfunction

task automatic test_request_checks_cached_and_fetched();
  bit [15:0] rid;
  int cached_hits;
  bit [31:0] dropped;

  mem_latency_min = 20;
  mem_latency_max = 80;
  start_block(512, 8, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  harness.rc.serial_checks = 1;
  build_group(0, `SK_MODE_S2, 2);
  build_group(1, `SK_MODE_S1, 2, 4);
  build_group(2, `SK_MODE_NESTED, 2, 2);
  build_check_cases();
  rid = 1;
  cached_hits = 0;

  foreach (check_cases[i]) begin
    check_case_t c;
    dte_t d;
    target_t t;
    bit [63:0] va;
    pred_t p;
    c = check_cases[i];

    // a fresh requester and domain for each case, so its first request fetches the entry
    case (c.mode)
      `SK_MODE_S2: d = group_dte(0, c.device_rw, c.device_rw, c.ats);
      `SK_MODE_S1: d = group_dte(1, c.device_rw, c.device_rw, c.ats);
      `SK_MODE_NESTED: d = group_dte(2, c.device_rw, c.device_rw, c.ats);
      default: begin
        d = '{default: 0};
        d.valid = 1;
        d.mode = c.mode;
        d.r = c.device_rw;
        d.w = c.device_rw;
        d.ats = c.ats;
      end
    endcase
    d.domain = 16'(16'h300 + rid);
    if (c.pt_size >= 0) d.pt_size = c.pt_size;
    write_device(rid, d);
    case (c.mode)
      `SK_MODE_S2: t = targets[0][0];
      `SK_MODE_S1: t = targets[1][0];
      `SK_MODE_NESTED: t = targets[2][0];
      default: t = '{1'b0, 20'h0, 64'h0000_0042_1000_0000};
    endcase
    va = {t.va[63:12], 12'(c.offset)};
    if (c.high_bits) va[63:52] = 12'h5a5;

    p = predict(rid, c.pasid_valid, c.pasid, va, c.len, c.write, c.kind);
    if (c.reason != 0 && (!p.abort || p.event_type != c.event_type || p.reason != c.reason))
      fail($sformatf("%s: model gives abort %0d event %0d reason %02h, case %0d/%02h", c.name,
                     p.abort, p.event_type, p.reason, c.event_type, c.reason));
    if (c.reason == 0 && p.event_type == `SK_EVT_INVALID_DEVICE_REQUEST)
      fail($sformatf("%s: model fails a request check (reason %02h)", c.name, p.reason));

    for (int pass = 0; pass < 2; pass++) begin
      int mark;
      int entry_reads;
      int pasid_reads;
      int walk_reads;
      mark = mem_log.size();
      harness.rc.send(rid, c.pasid_valid, c.pasid, va, c.len, c.write, c.kind);
      harness.rc.wait_responses();
      wait_cycles(30);
      entry_reads = log_reads_since(mark, 8, 11, 2);
      pasid_reads = log_reads_since(mark, 8, 11, 1);
      walk_reads  = log_reads_since(mark, 0, 7);
      if (c.reason == 0) continue;
      if (pasid_reads != 0 || walk_reads != 0)
        fail($sformatf("%s, %s entry: %0d PASID-entry and %0d table reads after a failed check",
                       c.name, pass ? "cached" : "fetched", pasid_reads, walk_reads));
      if (pass == 0 && entry_reads == 0)
        fail($sformatf("%s: no device-entry read for a requester never seen", c.name));
      if (pass == 1 && entry_reads == 0) cached_hits++;
    end
    rid++;
  end

  // the second pass only counts when the entry was really served from the cache
  $display("request checks: %0d cases, %0d second requests without a device-entry read",
           check_cases.size(), cached_hits);
  if (cached_hits == 0) fail("no failed check was ever made on a cached device entry");

  harness.rc.wait_idle();
  settle_events();
  reg_read(`SK_REG_DROP_COUNT, dropped);
  if (dropped != 0)
    fail($sformatf("%0d events dropped, so the events cannot be compared", dropped));
  check_events(dropped);
endtask
