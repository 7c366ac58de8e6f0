// scoreboard of every accepted MSI against the entry values it may use

localparam int NO_ENTRY = -1;

typedef struct {
  bit [127:0] value;
  longint written;
  longint retired;
} version_t;

typedef struct {
  longint accepted;
  bit [15:0] rid;
  bit [31:0] addr;
  bit [31:0] data;
  decode_t decode;
  bit hang_reported;
  int ahead;
} track_t;

typedef struct {
  longint cycle;
  bit [31:0] dest;
  bit [7:0] vector;
  bit required;
} notice_t;

typedef struct {
  bit [7:0] code;
  bit [15:0] rid;
  int handle;
  bit [63:0] info;
} extra_t;

typedef struct {
  bit [51:0] word;
  bit [63:0] operand;
  int urgent;
  bit [15:0] rid;
  bit [15:0] handle;
  longint issued;
  int members[$];
} posting_t;

typedef struct {
  bit [51:0] addr;
  bit [31:0] data;
  int handles[$];
  bit done;
  longint cycle;
} cwait_t;

// programmed state the model needs
bit [51:0] table_base;
int table_size;

// Tables programmed since reset, newest last. A table is retired once the
// completion wait behind its move has completed, and reach covers the size of
// the table before it for interrupts that crossed a shrink.
typedef struct {
  bit [51:0] base;
  int size;
  int reach;
  longint retired;
} table_t;

table_t tables[$];
longint range_cut[int];
bit compat_pass;
bit [31:0] own_dest;
bit [9:0] own_vector;
bit own_enable;
int own_messages;
int own_exact = -1;
// Interrupts that see a refused m_int presentation have no bound in the
// specification, and are held to this one.
int hang_bound = 5 * (300 + 40) + 500;

// completion bound, with L and A measured at the memory port over the run
int bound_latency;
int bound_wait;
longint int_refused = -1;
longint port_start[32];
int port_left[32];
int channel_wait[3];
longint accepted_at[$];
longint cmd_reads[$];

typedef struct {
  longint accepted;
  longint ended;
  int others;
  int commands;
} finish_t;

finish_t finished[int];
int bound_skipped;

// entry reads and m_int handshakes as seen at the ports
typedef struct {
  longint cycle;
  bit [51:0] addr;
} fetch_issue_t;

fetch_issue_t fetch_log[$];
longint fetch_issued[int][$];
int late_reads;
message_t int_log[$];
message_t own_seen[$];

function automatic longint completion_bound(int others, int commands);
  longint l;
  longint r;
  l = bound_latency;
  r = bound_wait + 2;
  return 7 * l + 200 * r + 200 + others * ((11 * l + 23) / 24 + 14 * r + 32) +
      commands * (2 * l + 16 * r + 30);
endfunction

// interrupts accepted after this one and before the cycle
function automatic int accepted_after(int id, longint limit);
  int low;
  int high;
  low = id + 1;
  high = accepted_at.size();
  while (low < high) begin
    int middle;
    middle = (low + high) / 2;
    if (accepted_at[middle] < limit) low = middle + 1;
    else high = middle;
  end
  return low - id - 1;
endfunction

// commands read in the interval, and one more for a command in progress at its start
function automatic int commands_during(longint from, longint limit);
  int n;
  n = 0;
  for (int i = cmd_reads.size() - 1; i >= 0; i--)
    if (cmd_reads[i] <= from) return n + 1;
    else if (cmd_reads[i] < limit) n++;
  return n;
endfunction

function automatic longint allowed(int id, track_t m, longint now);
  if (int_refused >= m.accepted) return hang_bound;
  return completion_bound(m.ahead + accepted_after(id, now), commands_during(m.accepted, now));
endfunction

function automatic bit past_bound(int id, track_t m, longint now);
  return now - m.accepted > allowed(id, m, now);
endfunction

// the end of an interrupt, checked against the bound at the end of the phase
function automatic void finish(int id, track_t m, longint ended);
  if (int_refused >= m.accepted) begin
    bound_skipped++;
    return;
  end
  finished[id] = '{m.accepted, ended, m.ahead + accepted_after(id, ended),
                   commands_during(m.accepted, ended)};
endfunction

function automatic void port_done(int id);
  port_left[id]--;
  if (port_left[id] == 0 && cycle - port_start[id] > bound_latency)
    bound_latency = int'(cycle - port_start[id]);
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    foreach (port_left[i]) port_left[i] = 0;
    foreach (channel_wait[i]) channel_wait[i] = 0;
    fetch_issued.delete();
  end else begin
    if (harness.m_int_valid && harness.m_int_ready)
      int_log.push_back('{cycle, harness.m_int_dest, harness.m_int_vector, harness.m_int_kind});
    if (harness.m_axi_arvalid && harness.m_axi_arready && harness.m_axi_arid >= ID_FETCH &&
        harness.m_axi_arid < ID_CMD) begin
      fetch_log.push_back('{cycle, harness.m_axi_araddr});
      fetch_issued[int'(harness.m_axi_arid)].push_back(cycle);
    end
    if (harness.m_int_valid && !harness.m_int_ready) int_refused = cycle;
    channel_wait[0] = harness.m_axi_awvalid && !harness.m_axi_awready ? channel_wait[0] + 1 : 0;
    channel_wait[1] = harness.m_axi_wvalid && !harness.m_axi_wready ? channel_wait[1] + 1 : 0;
    channel_wait[2] = harness.m_axi_arvalid && !harness.m_axi_arready ? channel_wait[2] + 1 : 0;
    foreach (channel_wait[i]) if (channel_wait[i] > bound_wait) bound_wait = channel_wait[i];
    if (harness.m_axi_bvalid && harness.m_axi_bready && port_left[harness.m_axi_bid] > 0)
      port_done(int'(harness.m_axi_bid));
    if (harness.m_axi_rvalid && harness.m_axi_rready && port_left[harness.m_axi_rid] > 0)
      port_done(int'(harness.m_axi_rid));
    if (harness.m_axi_arvalid && harness.m_axi_arready) begin
      port_start[harness.m_axi_arid] = cycle;
      port_left[harness.m_axi_arid] = 1;
      if (harness.m_axi_arid == ID_CMD) cmd_reads.push_back(cycle);
    end
    if (harness.m_axi_awvalid && harness.m_axi_awready) begin
      port_start[harness.m_axi_awid] = cycle;
      port_left[harness.m_axi_awid] = harness.m_axi_awatop == ATOP_LOAD_SET ? 2 : 1;
    end
  end
end

// entry values and interrupts in flight
version_t versions[int][$];
track_t msis[int];
track_t merges[int];
int bucket[int][$];
int next_msi;
int msg_handles[bit [41:0]][$];
int post_handles[bit [51:0]][$];
bit fetch_error[int];
bit fetch_ok[int];
int fetch_count[int];
bit containable[bit [15:0]];

// ends of interrupts
int delivered;
int posted;
int merged;
int reopened;
int faulted;
int contain_dropped;
int log_dropped;
int lost_by_reset;
longint latency_sum;
int latency_count;
int latency_max;

// entry changes of the random tests
int rewrites;
int rewrites_in_flight;
int rewrites_kept;

// postings, notifications and faults beyond the interrupts
posting_t postings[16];
track_t in_posting[int];
notice_t notices[$];
extra_t extras[$];
bit [63:0] posted_bits[bit [51:0]];
bit [63:0] store_operands[bit [51:0]][$];
int postings_done;
int postings_failed;
bit forbidden[bit [45:0]];
cwait_t cwaits[$];

// fault records seen on the memory port
record_t records[$];
int records_written;
int records_failed;
int faults_in_records;
int drops_base;
int contain_drops_base;

// interrupts lately ended by a message, kept so that a fault record naming one of
// them can swap it with a waiting interrupt that could have sent the same message
typedef struct {
  track_t track;
  message_t message;
} delivery_t;

delivery_t by_message[int];

function automatic int by_message_oldest();
  int first;
  void'(by_message.first(first));
  return first;
endfunction

// +trace=HANDLE prints what happens to one handle
int trace_handle = -2;

function automatic void trace(int handle, string what);
  if (handle == trace_handle) $display("%0d: handle %0d: %s", cycle, handle, what);
endfunction

function automatic bit [41:0] msg_key(bit [31:0] dest, bit [7:0] vector, bit [1:0] kind);
  return {dest, vector, kind};
endfunction

function automatic bit listed(int list[$], int value);
  foreach (list[i]) if (list[i] == value) return 1'b1;
  return 1'b0;
endfunction

// a new value of an entry, written to memory at once
function automatic void set_entry(int handle, bit [127:0] value);
  version_t v;
  bit [41:0] key;
  bit [51:0] word;
  // the value in memory before the first one written here counts once it may be
  // cached or in use
  if (!versions.exists(handle) && (fetch_count.exists(handle) ||
                                   (bucket.exists(handle) && bucket[handle].size() > 0)))
    versions[handle].push_back('{read_line(
      table_base + 52'(16 * handle)), 0, 0});
  write_line(table_base + 52'(16 * handle), value);
  v = '{value, cycle, 0};
  versions[handle].push_back(v);
  trace(handle, $sformatf("value %h", value));
  key = msg_key(value[95:64], value[39:32], value[41:40]);
  if (value[0] && !value[1] && !(msg_handles.exists(key) && listed(msg_handles[key], handle)))
    msg_handles[key].push_back(handle);
  word = entry_descriptor(value) + 52'(8 * value[39:38]);
  if (value[0] && value[1]) begin
    if (!(post_handles.exists(word) && listed(post_handles[word], handle)))
      post_handles[word].push_back(handle);
    forbidden.delete(word[51:6]);
  end
endfunction

function automatic bit version_usable(version_t v, longint accepted, longint now, bit delivery);
  if (v.retired == 0) return 1'b1;
  return delivery ? v.retired >= now : v.retired > accepted;
endfunction

// an entry whose every read so far failed gives only TABLE_READ while its line fails
function automatic bit never_read(int handle);
  int mode;
  mode = error_mode(table_base + 52'(16 * handle));
  return fetch_error.exists(handle) && !fetch_ok.exists(handle) &&
      (mode == LINE_ERROR || mode == LINE_ERROR_R || mode == LINE_DECERR);
endfunction

function automatic void outcomes_of_track(track_t m, longint now, bit delivery,
                                          output outcome_t list[$]);
  list.delete();
  if (!m.decode.needs_entry) begin
    list.push_back(m.decode.early);
    return;
  end
  if (never_read(int'(m.decode.handle))) begin
    list.push_back(fault_outcome(CODE_TABLE_READ));
    return;
  end
  if (versions.exists(int'(m.decode.handle))) begin
    version_t known[$];
    known = versions[int'(m.decode.handle)];
    foreach (known[i])
      if (version_usable(known[i], m.accepted, now, delivery))
        list.push_back(entry_outcome(known[i].value, m.rid));
  end else list.push_back(entry_outcome(read_line(table_base + 52'(16 * m.decode.handle)), m.rid));
  if (fetch_error.exists(int'(m.decode.handle))) list.push_back(fault_outcome(CODE_TABLE_READ));
  // the interface leaves open how a read beyond a shrunk table ends
  if (range_cut.exists(int'(m.decode.handle)) && m.accepted < range_cut[int'(m.decode.handle)])
    list.push_back(fault_outcome(CODE_HANDLE_RANGE));
endfunction

function automatic void outcomes_of(int id, longint now, bit delivery, output outcome_t list[$]);
  outcomes_of_track(msis[id], now, delivery, list);
endfunction

// A posted interrupt whose fault is dropped looks like one merged into a posting
// of its word. Random traffic therefore keeps every interrupt either able to post
// or able to fault, never both, across the entry values it may use.
function automatic bit mixed_fate(outcome_t list[$]);
  bit post;
  bit fault;
  post = 1'b0;
  fault = 1'b0;
  foreach (list[j]) begin
    post |= list[j].kind == OUT_POST;
    fault |= list[j].kind == OUT_FAULT;
  end
  return post && fault;
endfunction

function automatic bit fate_clear(track_t m, bit [127:0] value, bit with_value);
  outcome_t list[$];
  outcomes_of_track(m, cycle, 1'b0, list);
  if (with_value && !never_read(int'(m.decode.handle)))
    list.push_back(entry_outcome(value, m.rid));
  return !mixed_fate(list);
endfunction

function automatic track_t track_now(int handle, bit [15:0] rid);
  track_t m;
  m.accepted = cycle;
  m.rid = rid;
  m.decode.needs_entry = 1'b1;
  m.decode.handle = 17'(handle);
  return m;
endfunction

// a device may send to the handle
function automatic bit sender_clear(int handle, bit [15:0] rid);
  return fate_clear(track_now(handle, rid), '0, 1'b0);
endfunction

// a posted interrupt on the handle is open or taken as merged
function automatic bit posting_in_flight(int handle);
  outcome_t list[$];
  if (bucket.exists(handle))
    foreach (bucket[handle][i]) begin
      outcomes_of(bucket[handle][i], cycle, 1'b0, list);
      foreach (list[j]) if (list[j].kind == OUT_POST) return 1'b1;
    end
  foreach (merges[id]) if (key_of(merges[id]) == handle) return 1'b1;
  return 1'b0;
endfunction

// a handle below the limit with a posted interrupt in flight, or -1
function automatic int posting_handle(int limit);
  int found[$];
  foreach (bucket[h]) if (h >= 0 && h < limit && posting_in_flight(h)) found.push_back(h);
  foreach (merges[id])
    if (key_of(merges[id]) >= 0 && key_of(merges[id]) < limit)
      found.push_back(key_of(merges[id]));
  if (found.size() == 0) return -1;
  return found[$urandom % found.size()];
endfunction

// the entry may take the value with the interrupts sent, queued and merged on it
function automatic bit rewrite_clear(int handle, bit [127:0] value);
  msi_t queued[$];
  queued = {msi_pending, msi_accepted};
  if (bucket.exists(handle))
    foreach (bucket[handle][i])
      if (!fate_clear(msis[bucket[handle][i]], value, 1'b1)) return 1'b0;
  foreach (merges[id])
    if (key_of(merges[id]) == handle && !fate_clear(merges[id], value, 1'b1))
      return 1'b0;
  foreach (queued[i]) begin
    decode_t d;
    d = msi_decode(queued[i].addr, queued[i].data, compat_pass, table_size);
    if (d.needs_entry && int'(d.handle) == handle &&
        !fate_clear(track_now(handle, queued[i].rid), value, 1'b1))
      return 1'b0;
  end
  return 1'b1;
endfunction

function automatic int key_of(track_t m);
  return m.decode.needs_entry ? int'(m.decode.handle) : NO_ENTRY;
endfunction

function automatic void end_msi(int id, string how);
  int key;
  key = key_of(msis[id]);
  trace(key, $sformatf("interrupt %0d rid %h ends: %s", id, msis[id].rid, how));
  for (int i = 0; i < bucket[key].size(); i++)
    if (bucket[key][i] == id) begin
      bucket[key].delete(i);
      break;
    end
  msis.delete(id);
endfunction

function automatic void accept_msi(msi_t a);
  track_t m;
  m.accepted = a.cycle;
  m.rid = a.rid;
  m.addr = a.addr;
  m.data = a.data;
  m.decode = msi_decode(a.addr, a.data, compat_pass, table_size);
  m.hang_reported = 1'b0;
  m.ahead = msis.size() + in_posting.size();
  foreach (merges[id]) if (!in_posting.exists(id)) m.ahead++;
  accepted_at.push_back(a.cycle);
  msis[next_msi] = m;
  trace(key_of(m), $sformatf("interrupt %0d rid %h addr %h data %h accepted", next_msi, m.rid,
                             m.addr, m.data));
  bucket[key_of(m)].push_back(next_msi);
  next_msi++;
endfunction

// among the interrupts an outcome fits, those with no other outcome go first, then
// the oldest; an interrupt past the hang bound can only have faulted by then
function automatic bit preferred(int id, bit only, int best, bit best_only);
  if (best < 0) return 1'b1;
  if (only != best_only) return only;
  return id < best;
endfunction

// set while looking for an outcome that came after its interrupt's bound
bit unbounded;

function automatic bit too_old(int id, longint now);
  return !unbounded && past_bound(id, msis[id], now);
endfunction

function automatic string late(int id, longint now);
  if (id < 0) return "";
  return $sformatf({", which fits rid %h addr %h data %h accepted at %0d, past its bound of ",
                    "%0d cycles"}, msis[id].rid, msis[id].addr, msis[id].data, msis[id].accepted,
                   allowed(id, msis[id], now));
endfunction

// the interrupt a message belongs to; skip is left out
function automatic int find_message(message_t g, int skip, output bit stale);
  int best;
  bit best_only;
  int keys[$];
  outcome_t list[$];
  keys.push_back(NO_ENTRY);
  if (msg_handles.exists(msg_key(g.dest, g.vector, g.kind)))
    keys = {keys, msg_handles[msg_key(g.dest, g.vector, g.kind)]};
  best = -1;
  best_only = 1'b0;
  stale = 1'b0;
  foreach (keys[k])
    if (bucket.exists(keys[k])) begin
      int ids[$];
      ids = bucket[keys[k]];
      foreach (ids[i]) begin
        int id;
        bit fits;
        bit only;
        id = ids[i];
        if (id == skip || msis[id].accepted >= g.cycle || too_old(id, g.cycle)) continue;
        outcomes_of(id, g.cycle, 1'b1, list);
        fits = 1'b0;
        foreach (list[j])
          if (list[j].kind == OUT_MESSAGE && list[j].dest == g.dest &&
              list[j].vector == g.vector && list[j].mkind == g.kind)
            fits = 1'b1;
        outcomes_of(id, 0, 1'b0, list);
        only = 1'b1;
        foreach (list[j])
          if (!(list[j].kind == OUT_MESSAGE && list[j].dest == g.dest &&
                list[j].vector == g.vector && list[j].mkind == g.kind))
            only = 1'b0;
        if (fits && preferred(id, only, best, best_only)) begin
          best = id;
          best_only = only;
        end
        if (!fits) begin
          outcomes_of(id, 0, 1'b0, list);
          foreach (list[j])
            if (list[j].kind == OUT_MESSAGE && list[j].dest == g.dest &&
                list[j].vector == g.vector && list[j].mkind == g.kind)
              stale = 1'b1;
        end
      end
    end
  return best;
endfunction

function automatic int reopen_for_message(message_t g);
  int best;
  outcome_t list[$];
  best = -1;
  foreach (merges[id])
    if (merges[id].accepted < g.cycle && !past_bound(id, merges[id], g.cycle)) begin
      outcomes_of_track(merges[id], g.cycle, 1'b1, list);
      foreach (list[j])
        if (list[j].kind == OUT_MESSAGE && list[j].dest == g.dest && list[j].vector == g.vector &&
            list[j].mkind == g.kind &&
            (best < 0 || merges[id].accepted > merges[best].accepted))
          best = id;
    end
  if (best < 0) return -1;
  return reopen(best, "a message");
endfunction

// remapped and passed-through messages
function automatic void match_message(message_t g);
  int best;
  bit stale;
  if (own_enable && g.dest == own_dest) begin
    own_messages++;
    own_seen.push_back(g);
    trace(NO_ENTRY, $sformatf("own message vector %h kind %0d", g.vector, g.kind));
    if (g.vector != own_vector[7:0] || g.kind != own_vector[9:8])
      fail($sformatf("own message vector %h kind %0d, MSG_VECTOR %h", g.vector, g.kind, own_vector));
    return;
  end
  if (harness.cpu.notified(g.dest, g.vector)) begin
    if (g.kind != 0) fail($sformatf("notification to %h with kind %0d", g.dest, g.kind));
    foreach (notices[i])
      if (notices[i].dest == g.dest && notices[i].vector == g.vector) begin
        notices.delete(i);
        return;
      end
    fail($sformatf("notification to %h vector %h that no posting asked for", g.dest, g.vector));
    return;
  end
  best = find_message(g, -1, stale);
  if (best < 0 && reopen_for_message(g) >= 0) best = find_message(g, -1, stale);
  if (best < 0) begin
    if (stale)
      fail($sformatf("message dest %h vector %h kind %0d from an entry value invalidated before it",
                     g.dest, g.vector, g.kind));
    else begin
      unbounded = 1'b1;
      best = find_message(g, -1, stale);
      unbounded = 1'b0;
      fail($sformatf("message dest %h vector %h kind %0d that no interrupt asked for%s", g.dest,
                     g.vector, g.kind, late(best, g.cycle)));
    end
    return;
  end
  begin
    int latency;
    latency = int'(g.cycle - msis[best].accepted);
    latency_sum += latency;
    latency_count++;
    if (latency > latency_max) latency_max = latency;
  end
  delivered++;
  finish(best, msis[best], g.cycle);
  by_message[best] = '{msis[best], g};
  if (by_message.size() > 512) by_message.delete(by_message_oldest());
  end_msi(best, $sformatf("message %h %h %0d", g.dest, g.vector, g.kind));
endfunction

// postings, matched to the oldest interrupt of each vector in the operand
function automatic bit posts_to(track_t m, bit [51:0] word, int vector, longint now);
  outcome_t list[$];
  outcomes_of_track(m, now, 1'b0, list);
  foreach (list[j])
    if (list[j].kind == OUT_POST && list[j].word == word && list[j].vector == vector) return 1'b1;
  return 1'b0;
endfunction

function automatic bit only_posts_to(track_t m, bit [51:0] word, int vector, longint now);
  outcome_t list[$];
  outcomes_of_track(m, now, 1'b0, list);
  foreach (list[j])
    if (!(list[j].kind == OUT_POST && list[j].word == word && list[j].vector == vector))
      return 1'b0;
  return 1'b1;
endfunction

// An interrupt taken as merged goes back to the open ones when a later outcome
// needs it, because it may still have been in the pipeline when the store issued.
function automatic int reopen(int id, string why);
  in_posting.delete(id);
  msis[id] = merges[id];
  bucket[key_of(msis[id])].push_back(id);
  merges.delete(id);
  merged--;
  reopened++;
  trace(key_of(msis[id]), $sformatf("interrupt %0d reopened for %s", id, why));
  return id;
endfunction

function automatic int reopen_for_post(bit [51:0] word, int vector, longint now);
  int best;
  best = -1;
  foreach (merges[id])
    if (merges[id].accepted < now && !past_bound(id, merges[id], now) &&
        posts_to(merges[id], word, vector, now) &&
        (best < 0 || merges[id].accepted > merges[best].accepted))
      best = id;
  if (best < 0) return -1;
  return reopen(best, $sformatf("a posting at %h", word));
endfunction

// open interrupts the vector of a posting may belong to
function automatic void post_candidates(bit [51:0] word, int vector, longint now,
                                        output int ids[$]);
  ids.delete();
  if (!post_handles.exists(word)) return;
  foreach (post_handles[word][k])
    if (bucket.exists(post_handles[word][k])) begin
      int list[$];
      list = bucket[post_handles[word][k]];
      foreach (list[i])
        if (msis[list[i]].accepted < now && !too_old(list[i], now) &&
            posts_to(msis[list[i]], word, vector, now))
          ids.push_back(list[i]);
    end
endfunction

function automatic void posting_issued(axi_event_t e);
  posting_t p;
  bit [63:0] operand;
  operand = e.data[63:0];
  if (forbidden.exists(e.addr[51:6]))
    fail($sformatf("AtomicStore at %h after a completion wait retired every entry naming it",
                   e.addr));
  p.word = e.addr;
  p.operand = operand;
  p.urgent = -1;
  p.rid = 16'h0;
  p.handle = 16'h0;
  p.issued = e.cycle;
  p.members.delete();
  store_operands[e.addr].push_back(operand);
  for (int b = 0; b < 64; b++) begin
    int vector;
    int best;
    bit best_only;
    int ids[$];
    if (!operand[b]) continue;
    vector = int'(e.addr[4:3]) * 64 + b;
    best = -1;
    best_only = 1'b0;
    post_candidates(e.addr, vector, e.cycle, ids);
    foreach (ids[i]) begin
      bit only;
      only = only_posts_to(msis[ids[i]], e.addr, vector, e.cycle);
      if (preferred(ids[i], only, best, best_only)) begin
        best = ids[i];
        best_only = only;
      end
    end
    if (best < 0) best = reopen_for_post(e.addr, vector, e.cycle);
    if (best < 0) begin
      int past[$];
      unbounded = 1'b1;
      post_candidates(e.addr, vector, e.cycle, past);
      unbounded = 1'b0;
      fail($sformatf("AtomicStore at %h sets vector %0d that no interrupt waits for%s", e.addr,
                     vector, late(past.size() > 0 ? past[0] : -1, e.cycle)));
      continue;
    end
    p.rid = msis[best].rid;
    p.handle = msis[best].decode.handle[15:0];
    posted++;
    p.members.push_back(best);
    in_posting[best] = msis[best];
    end_msi(best, $sformatf("posting at %h", e.addr));

    // every other waiting interrupt of the vector is merged into this posting
    foreach (ids[i])
      if (ids[i] != best) begin
        merges[ids[i]] = msis[ids[i]];
        p.members.push_back(ids[i]);
        in_posting[ids[i]] = msis[ids[i]];
        merged++;
        end_msi(ids[i], $sformatf("merged at %h", e.addr));
      end
  end
  begin
    int d;
    d = harness.cpu.descriptor_of(e.addr);
    if (d >= 0 && harness.cpu.desc_urgent[d] >= 0) p.urgent = harness.cpu.desc_urgent[d];
    else p.urgent = -1;
  end
  postings[e.id] = p;
endfunction

// a posting ends its interrupts and those merged into it
function automatic void posting_ended(int engine, longint ended);
  foreach (postings[engine].members[i]) begin
    int id;
    id = postings[engine].members[i];
    if (!in_posting.exists(id)) continue;
    finish(id, in_posting[id], ended);
    in_posting.delete(id);
  end
  postings[engine].members.delete();
endfunction

function automatic void posting_failed(int id, bit [51:0] addr);
  postings_failed++;
  extras.push_back('{CODE_DESC_ACCESS, postings[id].rid, int'(postings[id].handle), 64'(addr)});
endfunction

function automatic void posting_loaded(axi_event_t e);
  bit [63:0] old;
  posting_t p;
  p = postings[e.id];
  posting_ended(e.id, e.cycle);
  if (e.error) begin
    posting_failed(e.id, e.addr);
    return;
  end
  postings_done++;
  old = e.old;
  if (p.urgent < 0) begin
    if (notify(old, 1'b0) || notify(old, 1'b1)) notices.push_back('{e.cycle, old[63:32], old[15:8],
                                                                     notify(old, 1'b0) == notify(
                                                                         old, 1'b1)});
  end else if (notify(old, p.urgent[0])) notices.push_back('{e.cycle, old[63:32], old[15:8], 1'b1});
endfunction

// completion waits retire the values they cover
function automatic void retire(int index);
  bit [45:0] descriptors[$];
  if (cwaits[index].done) return;
  cwaits[index].done = 1'b1;
  cwaits[index].cycle = cycle;
  foreach (cwaits[index].handles[k]) begin
    int h;
    h = cwaits[index].handles[k];
    if (!versions.exists(h)) continue;
    for (int i = 0; i < versions[h].size() - 1; i++)
      if (versions[h][i].retired == 0) begin
        versions[h][i].retired = cycle;
        trace(h, $sformatf("value %h retired", versions[h][i].value));
        if (versions[h][i].value[0] && versions[h][i].value[1])
          descriptors.push_back(entry_descriptor(versions[h][i].value) >> 6);
      end
  end
  foreach (descriptors[i]) begin
    bit named;
    named = 1'b0;
    foreach (versions[h]) begin
      version_t known[$];
      known = versions[h];
      foreach (known[j])
        if (known[j].retired == 0 && known[j].value[1] &&
            entry_descriptor(known[j].value) >> 6 == descriptors[i])
          named = 1'b1;
    end
    if (!named) begin
      forbidden[descriptors[i]] = 1'b1;
      if (harness.mem.word_outstanding({descriptors[i], 6'b0}))
        fail($sformatf("atomic to descriptor %h outstanding when a completion wait retired it",
                       {descriptors[i], 6'b0}));
    end
  end
endfunction

function automatic void completion_store(axi_event_t e);
  foreach (cwaits[i])
    if (!cwaits[i].done && cwaits[i].addr == e.addr && cwaits[i].data == e.data[31:0]) begin
      retire(i);
      return;
    end
  // a store that failed is made again once the halted ring restarts
  foreach (cwaits[i]) if (cwaits[i].addr == e.addr && cwaits[i].data == e.data[31:0]) return;
  fail($sformatf("completion store of %h at %h that no command asked for", e.data[31:0], e.addr));
endfunction

// fault records
function automatic bit fault_possible(int id, bit [7:0] code, longint now, output bit only);
  outcome_t list[$];
  bit fits;
  outcomes_of(id, now, 1'b0, list);
  fits = 1'b0;
  only = 1'b1;
  foreach (list[j])
    if (list[j].kind == OUT_FAULT && list[j].code == code) fits = 1'b1;
    else only = 1'b0;
  return fits;
endfunction

function automatic int find_fault(record_t r, bit with_info, longint now);
  int keys[$];
  int best;
  bit best_only;
  keys.push_back(NO_ENTRY);
  keys.push_back(int'(r.handle));
  best = -1;
  best_only = 1'b0;
  foreach (keys[k])
    if (bucket.exists(keys[k])) begin
      int ids[$];
      ids = bucket[keys[k]];
      foreach (ids[i]) begin
        int id;
        bit only;
        track_t m;
        id = ids[i];
        m = msis[id];
        if (m.rid != r.rid || (int_refused < m.accepted && too_old(id, now))) continue;
        if ((record_handle_expected(r.code) ? m.decode.handle[15:0] : 16'h0) != r.handle) continue;
        if (with_info && r.info != msi_info(m.addr, m.data)) continue;
        if (fault_possible(id, r.code, now, only) && preferred(id, only, best, best_only)) begin
          best = id;
          best_only = only;
        end
      end
    end
  return best;
endfunction

function automatic int reopen_for_fault(record_t r, longint now);
  int best;
  best = -1;
  foreach (merges[id]) begin
    track_t m;
    bit only;
    m = merges[id];
    if (m.rid != r.rid || m.accepted >= now || past_bound(id, m, now) ||
        (record_handle_expected(r.code) ? m.decode.handle[15:0] : 16'h0) != r.handle)
      continue;
    msis[id] = m;
    if (fault_possible(id, r.code, now, only) &&
        (best < 0 || m.accepted > merges[best].accepted))
      best = id;
    msis.delete(id);
  end
  if (best < 0) return -1;
  return reopen(best, $sformatf("a fault %0d", r.code));
endfunction

function automatic int swap_for_fault(record_t r, longint now);
  int ids[$];
  foreach (by_message[id]) begin
    track_t m;
    m = by_message[id].track;
    if (m.rid == r.rid && msi_info(m.addr, m.data) == r.info &&
        (record_handle_expected(r.code) ? m.decode.handle[15:0] : 16'h0) == r.handle)
      ids.push_back(id);
  end
  foreach (ids[i]) begin
    int id;
    int other;
    bit only;
    bit stale;
    id = ids[i];
    msis[id] = by_message[id].track;
    bucket[key_of(msis[id])].push_back(id);
    if (fault_possible(id, r.code, now, only)) begin
      other = find_message(by_message[id].message, id, stale);
      if (other >= 0) begin
        trace(key_of(msis[id]), $sformatf("interrupt %0d takes the message of %0d", other, id));
        by_message[other] = '{msis[other], by_message[id].message};
        finish(other, msis[other], by_message[id].message.cycle);
        by_message.delete(id);
        end_msi(other, "message, swapped");
        return id;
      end
    end
    msis.delete(id);
    void'(bucket[key_of(by_message[id].track)].pop_back());
  end
  return -1;
endfunction

function automatic void record_written(axi_event_t e);
  record_t r;
  int count;
  r = decode_record(e.data);
  records.push_back(r);
  if (e.error) records_failed++;
  else records_written++;
  if (r.zero != 0) fail($sformatf("fault record bits 63:48 are %h", r.zero));
  count = int'(r.repeats) + 1;
  if (interrupt_code(r.code)) begin
    for (int n = 0; n < count; n++) begin
      int id;
      id = n == 0 ? find_fault(r, 1'b1, e.cycle) : -1;
      if (id < 0) id = find_fault(r, 1'b0, e.cycle);
      if (id < 0 && reopen_for_fault(r, e.cycle) >= 0) id = find_fault(r, 1'b0, e.cycle);
      if (id < 0 && n == 0) id = swap_for_fault(r, e.cycle);
      if (id < 0) begin
        unbounded = 1'b1;
        id = find_fault(r, 1'b0, e.cycle);
        unbounded = 1'b0;
        fail($sformatf({"fault record code %0d rid %h handle %h info %h repeat %0d: only %0d ",
                        "faults%s"}, r.code, r.rid, r.handle, r.info, r.repeats, n,
                       late(id, e.cycle)));
        break;
      end
      faulted++;
      finish(id, msis[id], e.cycle);
      end_msi(id, $sformatf("fault %0d", r.code));
    end
    faults_in_records += count;
    return;
  end
  for (int n = 0; n < count; n++) begin
    int found;
    found = -1;
    foreach (extras[i])
      if (found < 0 && extras[i].code == r.code && extras[i].rid == r.rid &&
          (extras[i].handle < 0 || extras[i].handle == r.handle) &&
          (n > 0 || extras[i].info == r.info))
        found = i;
    if (found < 0 && r.code == CODE_DESC_ACCESS)
      foreach (extras[i])
        if (found < 0 && extras[i].code == r.code && extras[i].info == r.info) found = i;
    if (found < 0) begin
      fail($sformatf("fault record code %0d rid %h handle %h info %h that nothing asked for",
                     r.code, r.rid, r.handle, r.info));
      break;
    end
    extras.delete(found);
  end
endfunction

// a new table, written to the registers by the caller
function automatic void table_moved(bit [51:0] base, int size);
  int reach;
  reach = size;
  if (tables.size() > 0 && tables[$].size > reach) reach = tables[$].size;
  table_base = base;
  table_size = size;
  tables.push_back('{base, size, reach, 0});
endfunction

function automatic void retire_tables();
  for (int i = 0; i < tables.size() - 1; i++) if (tables[i].retired == 0) tables[i].retired = cycle;
endfunction

function automatic void fetch_seen(axi_event_t e);
  int h;
  int found;
  longint issued;
  issued = e.cycle;
  if (fetch_issued.exists(e.id) && fetch_issued[e.id].size() > 0)
    issued = fetch_issued[e.id].pop_front();
  found = -1;
  for (int i = tables.size() - 1; i >= 0 && found < 0; i--)
    if (e.addr >= tables[i].base && e.addr < tables[i].base + (52'd16 << (tables[i].reach + 1)))
      found = i;
  if (found < 0) begin
    fail($sformatf("entry fetch at %h outside the table", e.addr));
    return;
  end
  if (tables[found].retired != 0 && e.cycle > tables[found].retired) late_reads++;
  if (tables[found].retired != 0 && issued > tables[found].retired)
    fail($sformatf("entry fetch at %h issued at %0d from the table at %h, retired at %0d", e.addr,
                   issued, tables[found].base, tables[found].retired));
  h = int'((e.addr - tables[found].base) >> 4);
  if (fetch_count.exists(h)) fetch_count[h]++;
  else fetch_count[h] = 1;
  if (e.error) fetch_error[h] = 1'b1;
  else fetch_ok[h] = 1'b1;
  trace(h, $sformatf("fetch %s %h", e.error ? "error" : "read", e.data));
endfunction

function automatic void process_events();
  while (msi_accepted.size() > 0) accept_msi(msi_accepted.pop_front());
  while (axi_events.size() > 0) begin
    axi_event_t e;
    e = axi_events.pop_front();
    case (e.kind)
      AXI_FETCH: fetch_seen(e);
      AXI_CW_STORE: completion_store(e);
      AXI_LOG_WRITE: record_written(e);
      AXI_STORE_ISSUE: posting_issued(e);
      AXI_STORE_DONE: begin
        if (e.error) begin
          posting_ended(e.id, e.cycle);
          posting_failed(e.id, e.addr);
        end else begin
          if (!posted_bits.exists(e.addr)) posted_bits[e.addr] = 0;
          posted_bits[e.addr] |= e.data[63:0];
        end
      end
      AXI_LOAD_DONE: posting_loaded(e);
      AXI_ATOMIC_PRESENTED:
      if (forbidden.exists(e.addr[51:6]))
        fail($sformatf("atomic presented at %h after a completion wait retired every entry naming it",
                       e.addr));
      default: ;
    endcase
  end
  while (messages.size() > 0) match_message(messages.pop_front());
endfunction

function automatic bit can_fault(int id);
  outcome_t list[$];
  outcomes_of(id, cycle, 1'b0, list);
  foreach (list[j]) if (list[j].kind == OUT_FAULT) return 1'b1;
  return 1'b0;
endfunction

// An interrupt held to the completion bound that is past it and could have
// faulted or been contained was dropped. It leaves the open ones so that it no
// longer counts against the bounds of later interrupts.
int early_drops;
int early_log;
int early_contain;

function automatic void hang_check();
  int ids[$];
  foreach (merges[id]) if (past_bound(id, merges[id], cycle)) ids.push_back(id);
  foreach (ids[i]) merges.delete(ids[i]);
  ids.delete();
  foreach (msis[id])
    if (too_old(id, cycle) && int_refused < msis[id].accepted &&
        (can_fault(id) || containable.exists(msis[id].rid)))
      ids.push_back(id);
  foreach (ids[i]) begin
    early_drops++;
    early_log += int'(can_fault(ids[i]));
    early_contain += int'(containable.exists(msis[ids[i]].rid));
    if (can_fault(ids[i])) log_dropped++;
    else contain_dropped++;
    end_msi(ids[i], "dropped");
  end
  foreach (msis[id])
    if (too_old(id, cycle) && !can_fault(id) && !containable.exists(msis[id].rid) &&
        !msis[id].hang_reported) begin
      msis[id].hang_reported = 1'b1;
      fail($sformatf({"interrupt rid %h addr %h data %h not ended %0d cycles after it was ",
                      "accepted, bound %0d"}, msis[id].rid, msis[id].addr, msis[id].data,
                     cycle - msis[id].accepted, allowed(id, msis[id], cycle)));
    end
endfunction

always @(negedge clk) begin
  process_events();
  if (cycle % 64 == 0) hang_check();
end

// reset loses every interrupt and posting in flight
function automatic void board_reset();
  lost_by_reset += msis.size();
  msis.delete();
  bucket.delete();
  notices.delete();
  extras.delete();
  foreach (cwaits[i]) cwaits[i].done = 1'b1;
  posted_bits.delete();
  msi_accepted.delete();
  axi_events.delete();
  messages.delete();
  versions.delete();
  msg_handles.delete();
  post_handles.delete();
  fetch_error.delete();
  fetch_ok.delete();
  merges.delete();
  in_posting.delete();
  early_drops = 0;
  early_log = 0;
  early_contain = 0;
  foreach (postings[i]) postings[i].members.delete();
  containable.delete();
  forbidden.delete();
  compat_pass = 1'b0;
  table_base = '0;
  table_size = 0;
  tables.delete();
  tables.push_back('{52'h0, 0, 0, 0});
  range_cut.delete();
  fetch_issued.delete();
  own_enable = 1'b0;
  own_vector = '0;
  drops_base = 0;
  contain_drops_base = 0;
endfunction
