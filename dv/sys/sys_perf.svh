// throughput on all-hit traffic

// round-robin hit traffic over requesters; responses per cycle in the window
task automatic hit_window(int requesters, int window, int lead, output real rate,
                          output int context_reads, output real latency);
  longint start;
  longint counted;
  longint latency_sum;
  int latency_count;
  int entries;
  int total;
  total = (window + lead + 1000) * 11 / 10;
  for (int n = 0; n < total; n++) begin
    int r;
    r = n % requesters;
    harness.rc.send(r, 0, 0, hit_pages[(n/requesters+r)%hit_pages.size()] + 64'($urandom % 64) * 64,
                    64, $urandom % 2, `SK_KIND_UNTRANSLATED);
  end
  wait_cycles(lead);
  start = cycle;
  counted = responses_seen;
  entries = device_entry_reads;
  latency_sum = harness.rc.latency_sum;
  latency_count = harness.rc.latency_count;
  wait_cycles(window);
  rate = real'(responses_seen - counted) / real'(window);
  context_reads = device_entry_reads - entries;
  latency = real'(harness.rc.latency_sum - latency_sum) /
      real'(harness.rc.latency_count - latency_count + (harness.rc.latency_count == latency_count));
  if (harness.rc.pending.size() == 0) fail("request queue ran dry inside the measurement window");
  harness.rc.keep_presented();
  harness.rc.wait_idle();
endtask

task automatic test_throughput_all_hit();
  real rate;
  real latency;
  int  misses;
  int  window;
  window = 10000;
  set_watchdog(200000);
  sys_start(128);
  release_delay_max = 300;
  build_hit_domains(65, 0);

  for (int r = 0; r < 65; r++)
    foreach (hit_pages[k]) harness.rc.send(r, 0, 0, hit_pages[k], 64, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_idle();

  hit_window(64, window, 1000, rate, misses, latency);
  $display("FIGURE throughput_all_hit_64 %0.3f limit 0.95 window %0d cycles", rate, window);
  if (rate < 0.95)
    fail($sformatf("throughput %0.3f responses per cycle from 64 requesters, below 0.95", rate));
  $display("FIGURE loaded_latency_64 %0.2f window %0d cycles", latency, window);
  $display("FIGURE device_cache_misses_64 %0d window %0d cycles", misses, window);

  // one requester more than the device cache holds
  hit_window(65, window, 1000, rate, misses, latency);
  $display("FIGURE throughput_all_hit_65 %0.3f window %0d cycles", rate, window);
  $display("FIGURE loaded_latency_65 %0.2f window %0d cycles", latency, window);
  $display("FIGURE device_cache_misses_65 %0d window %0d cycles", misses, window);
  sys_finish();
endtask

// 64 domains, each with its own tables, at the same I/O virtual addresses

task automatic shared_iova_run(int pages, string name);
  real rate;
  real latency;
  int  misses;
  int  window;
  int  reads;
  window = 10000;
  sys_start(128);
  release_delay_max = 300;
  hit_pages.delete();
  for (int n = 0; n < pages; n++) hit_pages.push_back(64'h7f_0000_0000 + 64'(n) * 64'h1000);
  for (int g = 0; g < 64; g++) begin
    build_group(g, `SK_MODE_S2, 0);
    groups[g].s2_depth = 3 + g % 2;
    foreach (hit_pages[k])
    void'(map_page(
        0, 0, 0, groups[g].s2_root, groups[g].s2_depth, hit_pages[k], random_pa(), 1, 1, 1, 0
    ));
    write_device(g, group_dte(g, 1, 1, 0));
  end
  for (int pass = 0; pass < 2; pass++) begin
    for (int r = 0; r < 64; r++)
    foreach (hit_pages[k]) harness.rc.send(r, 0, 0, hit_pages[k], 64, pass, `SK_KIND_UNTRANSLATED);
    harness.rc.wait_idle();
  end

  reads = table_reads;
  hit_window(64, window, 1000, rate, misses, latency);
  $display("FIGURE %s %0.3f limit 0.95 window %0d cycles", name, rate, window);
  if (rate < 0.95) fail($sformatf("%s: %0.3f responses per cycle, below 0.95", name, rate));
  $display("FIGURE loaded_latency_%s %0.2f window %0d cycles", name, latency, window);
  $display("%s: %0d table reads and %0d device-entry reads over the window and its drain", name,
           table_reads - reads, misses);
  sys_finish();
endtask

// one page per domain, then eight, which is still a quarter of the IOTLB
task automatic test_throughput_shared_iova();
  set_watchdog(300000);
  shared_iova_run(1, "throughput_shared_iova");
  shared_iova_run(8, "throughput_shared_iova_8_pages");
endtask
