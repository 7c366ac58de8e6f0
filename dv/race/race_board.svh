// request book and the invalidation scoreboard

typedef struct {
  bit [15:0] rid;
  bit pasid_valid;
  bit [19:0] pasid;
  bit [63:0] va;
  int len;
  bit write;
  int kind;
  int serial;
  int first_gen;
} entry_t;

typedef struct {
  int tag;
  bit [15:0] rid;
  bit [63:0] va;
  int kind;
  bit write;
  longint accept;
  longint response;
  longint released;
  bit answered;
  bit status;
  bit [51:0] addr;
  int size;
  bit read_ok;
  bit write_ok;
  int stale_gen;
  bit needs_release;
} record_t;

typedef struct {
  bit [47:0] line;
  bit [127:0] old_value;
  bit existed;
} line_change_t;

typedef struct {
  bit [51:0] address;
  int cover_gen;
  longint posted;
  longint store_cycle;
  bit done;
} wait_t;

typedef struct {
  event_t options[$];
  bit optional;
} expect_t;

typedef struct {
  longint cycle;
  int id;
  bit [1:0] resp;
  bit last;
} beat_t;

entry_t book[1024];
bit book_busy[1024];
int release_serial[1024];
record_t records[$];

bit [127:0] change_base[bit [47:0]];
line_change_t gen_lines[int][$];
int gen_count;
int dead_below;

wait_t waits[$];
bit contain_allowed[bit [15:0]];
bit te_racing;
expect_t expected[$];
beat_t beats[$];
int stale_responses;

function automatic void board_reset();
  foreach (book_busy[i]) begin
    book_busy[i] = 1'b0;
    release_serial[i] = -1;
  end
  records.delete();
  change_base.delete();
  gen_lines.delete();
  gen_count = 0;
  dead_below = 0;
  waits.delete();
  contain_allowed.delete();
  te_racing = 1'b0;
  expected.delete();
  beats.delete();
  stale_responses = 0;
endfunction

// table changes, one generation per begin and end

function automatic void begin_change();
  change_base = mem;
endfunction

function automatic void end_change();
  line_change_t changes[$];
  foreach (mem[line]) begin
    if (!change_base.exists(line)) changes.push_back('{line, 128'h0, 1'b0});
    else if (change_base[line] != mem[line]) changes.push_back('{line, change_base[line], 1'b1});
  end
  foreach (change_base[line])
  if (!mem.exists(line)) changes.push_back('{line, change_base[line], 1'b1});
  gen_lines[gen_count] = changes;
  gen_count++;
  change_base.delete();
endfunction

typedef struct {
  bit [127:0] low;
  bit [127:0] high;
  bit low_present;
  bit high_present;
  int gen;
} entry_image_t;

function automatic entry_image_t entry_image(bit [15:0] rid, int gen);
  entry_image_t x;
  bit [51:0] address;
  address = dt_base + {rid, 5'b0};
  x.low_present = mem.exists(address[51:4]);
  x.high_present = mem.exists(address[51:4] + 1);
  x.low = x.low_present ? mem[address[51:4]] : 128'h0;
  x.high = x.high_present ? mem[address[51:4]+1] : 128'h0;
  x.gen = gen;
  return x;
endfunction

function automatic void put_entry_image(bit [15:0] rid, entry_image_t x);
  bit [51:0] address;
  address = dt_base + {rid, 5'b0};
  if (x.low_present) mem[address[51:4]] = x.low;
  else mem.delete(address[51:4]);
  if (x.high_present) mem[address[51:4]+1] = x.high;
  else mem.delete(address[51:4] + 1);
endfunction

function automatic bit same_entry(entry_image_t a, entry_image_t b);
  return a.low_present == b.low_present && a.high_present == b.high_present &&
      a.low == b.low && a.high == b.high;
endfunction

// the older of two images, where -1 is the newest
function automatic int older_gen(int a, int b);
  if (a < 0) return b;
  if (b < 0) return a;
  return (a < b) ? a : b;
endfunction

function automatic void revert_generation(int k, ref bit [127:0] saved[bit [47:0]],
                                          ref bit absent[bit [47:0]]);
  line_change_t changes[$];
  changes = gen_lines[k];
  foreach (changes[i]) begin
    bit [47:0] line;
    line = changes[i].line;
    if (!saved.exists(line) && !absent.exists(line)) begin
      if (mem.exists(line)) saved[line] = mem[line];
      else absent[line] = 1'b1;
    end
    if (changes[i].existed) mem[line] = changes[i].old_value;
    else mem.delete(line);
  end
endfunction

// Predicts the request on the newest image and on the image before each live
// generation, newest first. The memory is put back before returning, and no
// time passes, so the memory model never sees the older images.
//
// The device entry is cached apart from the tables, so each image is then
// predicted again with every other live version of the request's own entry.
// entry_gens gives the image that the entry came from.
function automatic void predict_images(entry_t e, ref pred_t preds[$], ref int gens[$],
                                       ref int entry_gens[$]);
  bit [127:0] saved[bit [47:0]];
  bit absent[bit [47:0]];
  entry_image_t own[$];
  entry_image_t versions[$];
  preds.delete();
  gens.delete();
  entry_gens.delete();

  for (int k = gen_count; k >= e.first_gen; k--) begin
    entry_image_t x;
    bit known;
    int gen;
    gen = (k < gen_count) ? k : -1;
    if (gen >= 0) revert_generation(k, saved, absent);
    preds.push_back(predict(e.rid, e.pasid_valid, e.pasid, e.va, e.len, e.write, e.kind));
    gens.push_back(gen);
    entry_gens.push_back(gen);
    x = entry_image(e.rid, gen);
    own.push_back(x);
    known = 1'b0;
    foreach (versions[v]) if (same_entry(versions[v], x)) known = 1'b1;
    if (!known) versions.push_back(x);
  end
  foreach (saved[line]) mem[line] = saved[line];
  foreach (absent[line]) mem.delete(line);

  // entry of one image with the tables of another
  if (versions.size() < 2) return;
  for (int k = gen_count; k >= e.first_gen; k--) begin
    int gen;
    int n;
    gen = (k < gen_count) ? k : -1;
    n = gen_count - k;
    if (gen >= 0) revert_generation(k, saved, absent);
    foreach (versions[v]) begin
      if (same_entry(versions[v], own[n])) continue;
      put_entry_image(e.rid, versions[v]);
      preds.push_back(predict(e.rid, e.pasid_valid, e.pasid, e.va, e.len, e.write, e.kind));
      gens.push_back(gen);
      entry_gens.push_back(versions[v].gen);
      put_entry_image(e.rid, own[n]);
    end
  end
  foreach (saved[line]) mem[line] = saved[line];
  foreach (absent[line]) mem.delete(line);
endfunction

function automatic bit pred_match(pred_t p);
  if (m_rsp_status != p.abort) return 1'b0;
  if (!(m_rsp_size == p.size && m_rsp_addr == p.addr) &&
      !(p.size != p.size_alt && m_rsp_size == p.size_alt && m_rsp_addr == p.addr_alt))
    return 1'b0;
  return m_rsp_read_ok == p.read_ok && m_rsp_write_ok == p.write_ok;
endfunction

function automatic string entry_text(int tag);
  entry_t e;
  e = book[tag];
  return $sformatf("request %0d tag %0d rid %h pasid %0d/%h va %h len %0d write %0d kind %0d",
                   e.serial, tag, e.rid, e.pasid_valid, e.pasid, e.va, e.len, e.write, e.kind);
endfunction

function automatic string pred_text(pred_t p);
  return $sformatf("status %0d addr %h size %0d r %0d w %0d (event %0d reason %02h)", p.abort,
                   p.addr, p.size, p.read_ok, p.write_ok, p.event_type, p.reason);
endfunction

function automatic string image_text(int gen);
  return (gen < 0) ? "now" : $sformatf("before change %0d", gen);
endfunction

function automatic void add_expected_events(entry_t e, pred_t preds[$], bit matched[$]);
  expect_t x;
  x.optional = 1'b0;
  foreach (preds[i]) begin
    if (!matched[i]) continue;
    if (!preds[i].event_valid) begin
      x.optional = 1'b1;
      continue;
    end
    begin
      event_t v;
      bit known;
      v.kind = preds[i].event_type;
      v.reason = preds[i].reason;
      v.rid = e.rid;
      v.pasid = e.pasid_valid ? e.pasid : 20'h0;
      v.pasid_valid = e.pasid_valid;
      v.write = e.write;
      v.count = 1;
      v.addr = e.va;
      known = 1'b0;
      foreach (x.options[j]) if (x.options[j] == v) known = 1'b1;
      if (!known) x.options.push_back(v);
    end
  end
  if (x.options.size() > 0) expected.push_back(x);
endfunction

function automatic void board_response(int tag);
  entry_t e;
  pred_t preds[$];
  int gens[$];
  int entry_gens[$];
  bit matched[$];
  int stale;
  int serial;

  if (!book_busy[tag]) begin
    fail($sformatf("response for tag %0d, which has no request", tag));
    return;
  end
  e = book[tag];
  serial = e.serial;
  book_busy[tag] = 1'b0;
  predict_images(e, preds, gens, entry_gens);

  // a RID that may be contained can also get the containment answer on a miss
  if (contain_allowed.exists(e.rid) &&
      (e.kind == `SK_KIND_UNTRANSLATED || e.kind == `SK_KIND_ATS)) begin
    pred_t contained;
    contained = (e.kind == `SK_KIND_ATS) ? pred_no_access(`SK_PF_CONTAINED) :
        pred_abort(`SK_EVT_IO_PAGE_FAULT, `SK_PF_CONTAINED);
    preds.push_back(contained);
    gens.push_back(-1);
    entry_gens.push_back(-1);
  end

  // a request in flight while translation is switched off may be aborted
  if (te_racing) begin
    preds.push_back(pred_abort(4'd0, 8'h00));
    gens.push_back(-1);
    entry_gens.push_back(-1);
  end

  stale = -2;
  foreach (preds[i]) begin
    matched.push_back(pred_match(preds[i]));
    if (matched[i] && stale == -2) stale = older_gen(gens[i], entry_gens[i]);
  end

  records[serial].response = cycle;
  records[serial].answered = 1'b1;
  records[serial].status = m_rsp_status;
  records[serial].addr = m_rsp_addr;
  records[serial].size = m_rsp_size;
  records[serial].read_ok = m_rsp_read_ok;
  records[serial].write_ok = m_rsp_write_ok;
  records[serial].needs_release = !m_rsp_status &&
      (e.kind == `SK_KIND_UNTRANSLATED || e.kind == `SK_KIND_TRANSLATED);
  records[serial].stale_gen = (stale >= 0) ? stale : -1;
  if (records[serial].needs_release) release_serial[tag] = serial;

  if (stale == -2) begin
    string text;
    text = $sformatf("%s: status %0d addr %h size %0d r %0d w %0d, expected %s", entry_text(tag),
                     m_rsp_status, m_rsp_addr, m_rsp_size, m_rsp_read_ok, m_rsp_write_ok,
                     pred_text(preds[0]));
    for (int i = 1; i < preds.size(); i++)
      if (entry_gens[i] == gens[i])
        text = {text, $sformatf(" or before change %0d %s", gens[i], pred_text(preds[i]))};
      else
        text = {text, $sformatf(" or tables %s with device entry %s %s", image_text(gens[i]),
                                image_text(entry_gens[i]), pred_text(preds[i]))};
    fail(text);
    return;
  end

  if (stale >= 0) begin
    stale_responses++;
    if (stale < dead_below)
      fail($sformatf(
           "%s: mapping from before change %0d, which a finished completion wait covers",
           entry_text(tag),
           stale
           ));
  end
  add_expected_events(e, preds, matched);
endfunction

// The store of a completion wait ends the old mappings that it covers. Every
// request accepted before the wait was posted must be answered by then, and a
// successful read or write released.
function automatic void board_store(bit [51:0] address);
  int w;
  w = -1;
  foreach (waits[i]) if (w < 0 && !waits[i].done && waits[i].address == address) w = i;
  if (w < 0) begin
    fail($sformatf("completion-wait store to %h that no posted wait names", address));
    return;
  end
  waits[w].done = 1'b1;
  waits[w].store_cycle = cycle;
  if (waits[w].cover_gen > dead_below) dead_below = waits[w].cover_gen;
  foreach (records[i]) begin
    if (records[i].accept >= waits[w].posted) continue;
    if (!records[i].answered)
      fail($sformatf(
           "completion-wait store at cycle %0d before the response of request %0d (tag %0d)",
           cycle,
           i,
           records[i].tag
           ));
    else if (records[i].needs_release && (records[i].released < 0 || records[i].released >= cycle))
      fail($sformatf(
           "completion-wait store at cycle %0d before the release of request %0d (tag %0d)",
           cycle,
           i,
           records[i].tag
           ));
  end
  foreach (records[i])
  if (records[i].answered && records[i].stale_gen >= 0 && records[i].stale_gen < waits[w].cover_gen &&
      records[i].needs_release && (records[i].released < 0 || records[i].released >= cycle))
    fail($sformatf(
         "completion-wait store at cycle %0d before the release of request %0d on an old mapping",
         cycle,
         i
         ));
endfunction

// port monitors
always @(posedge clk) begin
  if (rst_n) begin
    if (s_req_valid && s_req_ready) begin
      entry_t  e;
      record_t r;
      e.rid = s_req_rid;
      e.pasid_valid = s_req_pasid_valid;
      e.pasid = s_req_pasid;
      e.va = s_req_addr;
      e.len = s_req_len;
      e.write = s_req_write;
      e.kind = s_req_kind;
      e.serial = records.size();
      e.first_gen = dead_below;
      if (book_busy[s_req_tag]) fail($sformatf("tag %0d reused while the block owns it", s_req_tag));
      book[s_req_tag] = e;
      book_busy[s_req_tag] = 1'b1;
      r = '{default: 0};
      r.tag = s_req_tag;
      r.rid = s_req_rid;
      r.va = s_req_addr;
      r.kind = s_req_kind;
      r.write = s_req_write;
      r.accept = cycle;
      r.response = -1;
      r.released = -1;
      r.stale_gen = -1;
      records.push_back(r);
    end
    if (m_rsp_valid && m_rsp_ready) board_response(m_rsp_tag);
    if (s_rel_valid && s_rel_ready && release_serial[s_rel_tag] >= 0) begin
      records[release_serial[s_rel_tag]].released = cycle;
      release_serial[s_rel_tag] = -1;
    end
    if (awvalid && awready && awid == `SK_AXI_ID_CMD_WR) board_store(awaddr);
    if (rvalid && rready) beats.push_back('{cycle, int'(rid), rresp, rlast});
  end
end
