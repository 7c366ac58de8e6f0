// an ATS device that never answers beside one that does

localparam int SILENT_TIMEOUT = 200;
localparam int SILENT_SLACK = 64;
localparam bit [15:0] SILENT_RID = 16'h0021;
localparam bit [15:0] ANSWER_RID = 16'h0022;

typedef enum int {
  SILENT_INVALIDATE,
  ANSWER_INVALIDATE,
  SILENT_WAIT
} silent_kind_t;

typedef struct {
  silent_kind_t kind;
  longint posted;
  bit [51:0] store;
} silent_command_t;

silent_command_t silent_commands[$];
bit silent_answering;

always @(posedge clk)
  if (rst_n && silent_answering && m_atsi_valid && m_atsi_ready && m_atsi_rid == ANSWER_RID)
    complete_ats(ANSWER_RID, int'(m_atsi_itag), cycle + urange(8, 30));

function automatic longint silent_completion(atsi_seen_t a);
  foreach (atsc_seen[i])
    if (atsc_seen[i].cycle > a.cycle && atsc_seen[i].rid == a.rid && atsc_seen[i].itag == a.itag)
      return atsc_seen[i].cycle;
  return -1;
endfunction

// an ITag is busy from its handshake until its completion, or for a timed-out
// invalidation until four periods after the timeout
function automatic longint silent_busy_until(atsi_seen_t a);
  if (a.rid == SILENT_RID) return a.cycle + 5 * SILENT_TIMEOUT - 3;
  return silent_completion(a);
endfunction

task automatic silent_check(int first_atsi);
  int invalidation;
  int previous;
  int round_robin_skips;
  int most_busy;

  // invalidations in command order, each against the command before it
  invalidation = first_atsi;
  previous = -1;
  foreach (silent_commands[c]) begin
    longint ready;
    if (silent_commands[c].kind == SILENT_WAIT) begin
      int store;
      longint last_due;
      store = find_write(13, silent_commands[c].posted, silent_commands[c].store);
      if (store < 0) begin
        fail($sformatf("completion wait %0d: no store", c));
        previous = c;
        continue;
      end

      // timeouts count as complete, and only then
      last_due = 0;
      for (int i = first_atsi; i < invalidation; i++) begin
        longint due;
        if (atsi_seen[i].rid == SILENT_RID) begin
          due = atsi_seen[i].cycle + SILENT_TIMEOUT;
          if (axi_writes[store].aw_cycle < due)
            fail($sformatf("completion wait %0d stored at %0d, before ITag %0d timed out at %0d",
                           c, axi_writes[store].aw_cycle, atsi_seen[i].itag, due));
          due += 2;
        end else due = silent_completion(atsi_seen[i]);
        if (due > last_due) last_due = due;
      end
      if (axi_writes[store].aw_cycle > last_due + SILENT_SLACK &&
          axi_writes[store].aw_cycle > silent_commands[c].posted + SILENT_SLACK)
        fail($sformatf("completion wait %0d stored at cycle %0d, its invalidations done by %0d",
                       c, axi_writes[store].aw_cycle, last_due));
      previous = c;
      continue;
    end

    if (invalidation >= atsi_seen.size()) begin
      fail($sformatf("command %0d: no ATS invalidation presented", c));
      break;
    end
    if (atsi_seen[invalidation].rid !=
        (silent_commands[c].kind == SILENT_INVALIDATE ? SILENT_RID : ANSWER_RID))
      fail($sformatf("ATS invalidation %0d for RID %h out of command order", invalidation,
                     atsi_seen[invalidation].rid));

    // the answering device waits at most one timeout period from its start
    ready = silent_commands[c].posted;
    if (previous >= 0) begin
      longint done;
      if (silent_commands[previous].kind == SILENT_WAIT) begin
        int store;
        store = find_write(13, silent_commands[previous].posted, silent_commands[previous].store);
        done = (store >= 0) ? axi_writes[store].b_cycle : ready;
      end else done = atsi_seen[invalidation-1].first_valid;
      if (done > ready) ready = done;
    end
    if (silent_commands[c].kind == ANSWER_INVALIDATE) begin
      $display("FIGURE ats_silent_device ITag %0d of RID %h out %0d cycles after it could start",
               atsi_seen[invalidation].itag, ANSWER_RID, atsi_seen[invalidation].cycle - ready);
      if (atsi_seen[invalidation].cycle > ready + SILENT_TIMEOUT + SILENT_SLACK)
        fail($sformatf("invalidation of RID %h at %0d, %0d cycles after it could start at %0d",
                       ANSWER_RID, atsi_seen[invalidation].cycle,
                       atsi_seen[invalidation].cycle - ready, ready));
      if (silent_completion(atsi_seen[invalidation]) < 0)
        fail($sformatf("invalidation of RID %h with ITag %0d never completed", ANSWER_RID,
                       atsi_seen[invalidation].itag));
    end
    previous = c;
    invalidation++;
  end
  if (invalidation != atsi_seen.size())
    fail($sformatf("%0d ATS invalidations presented, %0d commands", atsi_seen.size() - first_atsi,
                   invalidation - first_atsi));

  // ITags: never in use twice, round robin past busy ones, eight outstanding
  round_robin_skips = 0;
  most_busy = 0;
  for (int i = first_atsi + 1; i < atsi_seen.size(); i++) begin
    int outstanding;
    int expected;
    int busy_itags;
    busy_itags = 0;
    for (int k = first_atsi; k < i; k++)
      if (silent_busy_until(atsi_seen[k]) >= atsi_seen[i].first_valid) busy_itags++;
    if (busy_itags > most_busy) most_busy = busy_itags;
    for (int k = first_atsi; k < i; k++)
      if (atsi_seen[k].itag == atsi_seen[i].itag &&
          silent_busy_until(atsi_seen[k]) >= atsi_seen[i].first_valid)
        fail($sformatf("ITag %0d presented at cycle %0d while busy until %0d from cycle %0d",
                       atsi_seen[i].itag, atsi_seen[i].cycle, silent_busy_until(atsi_seen[k]),
                       atsi_seen[k].cycle));
    expected = (atsi_seen[i-1].itag + 1) % 32;
    while (expected != atsi_seen[i].itag) begin
      bit busy;
      busy = 1'b0;
      for (int k = first_atsi; k < i; k++)
        if (atsi_seen[k].itag == expected &&
            silent_busy_until(atsi_seen[k]) >= atsi_seen[i].first_valid - SILENT_SLACK)
          busy = 1'b1;
      if (!busy) begin
        fail($sformatf("ITag %0d at cycle %0d skipped free ITag %0d", atsi_seen[i].itag,
                       atsi_seen[i].cycle, expected));
        break;
      end
      round_robin_skips++;
      expected = (expected + 1) % 32;
    end
    outstanding = 0;
    for (int k = first_atsi; k < i; k++) begin
      longint ends;
      ends = (atsi_seen[k].rid == SILENT_RID) ? atsi_seen[k].cycle + SILENT_TIMEOUT :
          silent_completion(atsi_seen[k]);
      if (ends > atsi_seen[i].cycle) outstanding++;
    end
    if (outstanding >= 8)
      fail($sformatf("ATS invalidation at cycle %0d with %0d outstanding", atsi_seen[i].cycle,
                     outstanding));
  end
  $display("FIGURE ats_silent_device %0d invalidations, %0d busy ITags skipped, at most %0d busy",
           atsi_seen.size() - first_atsi, round_robin_skips, most_busy);
endtask

task automatic test_ats_silent_device();
  int silent_counts[12] = '{2, 8, 1, 3, 4, 8, 1, 4, 8, 1, 2, 3};
  int answer_counts[12] = '{1, 2, 12, 1, 30, 14, 1, 2, 28, 1, 1, 6};
  int first_atsi;
  int silent_index;
  int answer_index;
  sys_start(64, 8, 10);
  set_watchdog(200000);
  reg_write(`SK_REG_ATS_TIMEOUT, SILENT_TIMEOUT);
  mem_latency_min = 20;
  mem_latency_max = 40;
  atsc_never_percent = 100;
  silent_answering = 1'b1;

  // the first invalidation after reset waits one period, so it is left out
  cmd_one(cmd_inv_iotlb(ANSWER_RID, 0, 0, 0, 64'h5000_0000, 12));
  fence(32'h5100, FLAG_BASE);
  first_atsi = atsi_seen.size();

  // the two devices' commands shuffled, a completion wait after the last one of
  // the answering device, and in some rounds a run of its commands long
  // enough for the ITags to wrap onto quarantined ones
  silent_index = 0;
  answer_index = 0;
  foreach (silent_counts[round]) begin
    bit [127:0] batch[$];
    silent_kind_t kinds[$];
    bit [51:0] store;
    int silent_left;
    int answer_left;
    silent_left = silent_counts[round];
    answer_left = answer_counts[round];
    while (silent_left + answer_left > 0) begin
      bit silent;
      silent = answer_left == 1 ? silent_left > 0 :
          silent_left > 0 && int'($urandom % (silent_left + answer_left)) < silent_left;
      if (silent) begin
        int n;
        n = silent_counts[round] - silent_left;
        batch.push_back(cmd_inv_iotlb(SILENT_RID, n % 2, 20'(n + 3), n == 5,
                                      64'h5100_0000 + 64'(silent_index) * 64'h1000, 12));
        kinds.push_back(SILENT_INVALIDATE);
        silent_index++;
        silent_left--;
      end else begin
        batch.push_back(cmd_inv_iotlb(ANSWER_RID, answer_left % 2, 20'h7, 0,
                                      64'h5200_0000 + 64'(answer_index) * 64'h1000, 12));
        kinds.push_back(ANSWER_INVALIDATE);
        answer_index++;
        answer_left--;
      end
    end
    store = FLAG_BASE + 52'(4 + 4 * round);
    batch.push_back(cmd_completion_wait(1'b1, 1'b0, 32'h5200 + round, store));
    kinds.push_back(SILENT_WAIT);
    cmd_post(batch);
    foreach (kinds[k]) silent_commands.push_back('{kinds[k], cycle, store});
    wait_completions();
  end

  // one timeout event per invalidation of the silent device
  for (int i = first_atsi; i < atsi_seen.size(); i++)
    if (atsi_seen[i].rid == SILENT_RID) sys_events.push_back(timeout_event(atsi_seen[i]));
  silent_check(first_atsi);
  silent_answering = 1'b0;
  mem_latency_min = 50;
  mem_latency_max = 300;
  sys_finish();
endtask
