// stream order of 64 requesters, and answers that pass older requests of other streams

typedef struct {
  int later;
  int earlier;
} so_pass_t;

bit so_running;
int so_count;
int so_open[int];
longint so_accepted[int];
longint so_first_valid[int];
bit [16:0] so_stream[int];
so_pass_t so_passes[$];

task automatic so_monitor();
  while (so_running) begin
    @(posedge clk);
    if (!rst_n) continue;
    if (m_rsp_valid && so_open.exists(m_rsp_tag) && so_first_valid[so_open[m_rsp_tag]] < 0)
      so_first_valid[so_open[m_rsp_tag]] = cycle;
    if (m_rsp_valid && m_rsp_ready && so_open.exists(m_rsp_tag)) begin
      int later;
      later = so_open[m_rsp_tag];
      so_open.delete(m_rsp_tag);
      foreach (so_open[tag])
        if (so_open[tag] < later && so_stream[so_open[tag]] != so_stream[later])
          so_passes.push_back('{later, so_open[tag]});
    end
    if (s_req_valid && s_req_ready) begin
      so_open[s_req_tag] = so_count;
      so_accepted[so_count] = cycle;
      so_first_valid[so_count] = -1;
      so_stream[so_count] = {s_req_rid, harness.rc.posted(s_req_kind, s_req_write)};
      so_count++;
    end
  end
endtask

// with the device entry cached, a translated request is answered without a lookup
task automatic so_same_rid_burst();
  foreach (rid_list[i]) begin
    bit [15:0] rid;
    dte_t d;
    int g;
    target_t t;
    rid = rid_list[i];
    g = rid_group[rid];
    d = decode_dte({read_line(dt_base + {rid, 5'b0} + 16), read_line(dt_base + {rid, 5'b0})});
    if (!d.ats || targets[g].size() == 0) continue;
    t = targets[g][$urandom%targets[g].size()];
    harness.rc.send(rid, t.pasid_valid, t.pasid, t.va, 64, 0, `SK_KIND_UNTRANSLATED);
    for (int k = 0; k < 3; k++)
      harness.rc.send(rid, 0, 0, {12'h0, random_pa()} & ~64'h3f, 64, 1, `SK_KIND_TRANSLATED);
  end
endtask

task automatic test_stream_order_random();
  int fetches;
  int other_rid;
  int same_rid;
  int passes_seen;
  bit counted[int];

  start_block(16, 8, 15);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  random_setup(-1, 8, 64, 12, 3, 3);
  rsp_stall_percent = 40;
  so_running = 1;
  so_count = 0;
  so_open.delete();
  so_passes.delete();
  fork
    so_monitor();
  join_none

  for (int n = 0; n < 4000; n++) begin
    random_request();
    while (harness.rc.pending.size() > 48) wait_cycles(4);

    // device entries and translations dropped on unchanged tables bring fetch misses and walks
    if (n % 500 == 499) begin
      bit [127:0] batch[$];
      repeat (6) batch.push_back(cmd_inv_device(rid_list[$urandom%rid_list.size()]));
      batch.push_back(cmd_inv_pages(16'(1 + $urandom % 8), 1, 0, 0, 1, 0, 0));
      batch.push_back(cmd_inv_pages(16'(1 + $urandom % 8), 0, 1, 0, 1, 0, 0));
      cmd_post(batch);
    end
    if (n % 1000 == 999) so_same_rid_burst();
  end
  so_same_rid_burst();
  harness.rc.wait_idle();
  wait_cycles(4);
  so_running = 0;
  wait_cycles(2);

  // an answer without any memory read that passed a request which waited for memory
  other_rid = 0;
  same_rid = 0;
  passes_seen = 0;
  foreach (so_passes[i]) begin
    int later;
    int earlier;
    later = so_passes[i].later;
    earlier = so_passes[i].earlier;
    if (so_first_valid[later] - so_accepted[later] >= mem_latency_min) continue;
    if (so_first_valid[earlier] - so_accepted[earlier] < mem_latency_min) continue;
    if (counted.exists(later)) continue;
    counted[later] = 1;
    passes_seen++;
    if (so_stream[later][16:1] == so_stream[earlier][16:1]) same_rid++;
    else other_rid++;
  end
  fetches = 0;
  foreach (mem_log[i]) if (!mem_log[i].write && mem_log[i].id >= 8 && mem_log[i].id < 12 &&
                           mem_log[i].len == 2) fetches++;
  $display("stream order: %0d requests, %0d answers passed an older miss of another stream",
           so_count, passes_seen);
  $display("  %0d of another requester, %0d of the own requester's other stream", other_rid,
           same_rid);
  $display("  %0d device-entry fetches for %0d requesters", fetches, rid_list.size());
  if (other_rid == 0) fail("no hit passed a miss of another requester");
  if (same_rid == 0) fail("no hit passed a miss of its own requester's other stream");
  if (fetches <= rid_list.size()) fail("no device-entry fetch miss after the first fetches");
  finish_traffic();
endtask
