// reset in mid-traffic, and every port in the first cycle after it

bit [15:0] reset_rids[$];
int reset_rid_group[int];

task automatic reset_traffic(int count);
  repeat (count) begin
    bit [15:0] r;
    int g;
    int kind;
    target_t t;
    r = reset_rids[$urandom%reset_rids.size()];
    g = reset_rid_group[r];
    t = targets[g][$urandom%targets[g].size()];
    kind = chance(70) ? `SK_KIND_UNTRANSLATED : (chance(50) ? `SK_KIND_ATS : `SK_KIND_TRANSLATED);
    if (kind == `SK_KIND_TRANSLATED)
      harness.rc.send(r, 0, 0, {12'h0, random_pa()} & ~64'hfff, 64, 1, kind);
    else if (chance(10)) harness.rc.send(r, 0, 0, random_va(4), 8, $urandom % 2, kind);
    else harness.rc.send(r, t.pasid_valid, t.pasid, t.va, 16, $urandom % 2, kind);
  end
endtask

task automatic reset_commands(int round);
  bit [127:0] batch[$];
  batch.push_back(cmd_inv_iotlb(reset_rids[0], 0, 0, 1, 0, 0));
  batch.push_back(cmd_inv_pages(groups[0].domain, 1, 0, 0, 1, 0, 0));
  batch.push_back(cmd_inv_device(reset_rids[1]));
  batch.push_back(cmd_completion_wait(1, 1, 32'h100 + round, FLAG_BASE + 52'(round * 4)));
  cmd_post(batch);
endtask

// release of a tag owned before the reset, ready only from the second cycle
task automatic release_in_first_cycle(int tag, output longint taken);
  longint start;
  start = cycle;
  own_rel_tag   <= tag;
  own_rel_valid <= 1'b1;
  do @(posedge clk); while (!s_rel_ready && cycle - start < 10);
  taken = cycle - start;
  own_rel_valid <= 1'b0;
endtask

task automatic completion_in_first_cycle(bit [15:0] rid, int itag, output longint taken);
  longint start;
  start = cycle;
  own_atsc_rid   <= rid;
  own_atsc_itag  <= itag;
  own_atsc_valid <= 1'b1;
  do @(posedge clk); while (!s_atsc_ready && cycle - start < 10);
  taken = cycle - start;
  own_atsc_valid <= 1'b0;
endtask

task automatic apb_in_first_cycle(output longint taken, output bit [31:0] data, output bit error);
  longint start;
  start = cycle;
  apb_access(1'b0, `SK_REG_ATS_TIMEOUT, 0, 0, data, error);
  taken = cycle - start;
endtask

task automatic test_reset_mid_traffic();
  int old_tag;
  int old_itag;
  longint rel_taken;
  longint atsc_taken;
  longint apb_taken;
  bit [31:0] data;
  bit error;
  set_watchdog(300000);
  sys_start(32, 6, 10);
  reg_write(`SK_REG_CONTAIN_THRESH, 0);
  reg_write(`SK_REG_ATS_TIMEOUT, 400);
  build_group(0, `SK_MODE_S2, 10);
  build_group(1, `SK_MODE_NESTED, 6, 2);
  corrupt_one(0);
  for (int r = 1; r <= 8; r++) begin
    write_device(r, group_dte(r % 2, chance(90), chance(80), 1));
    reset_rids.push_back(r);
    reset_rid_group[r] = r % 2;
  end
  atsc_never_percent = 30;

  for (int round = 0; round < 4; round++) begin
    bit [31:0] ats_timeout;
    // traffic, commands, events and ats invalidations in flight
    reset_traffic(150);
    reset_commands(round);
    if (round == 1) atsi_stall_percent = 100;
    wait_cycles(200 + $urandom % 900);
    if (round == 0) rsp_stall_percent = 100;
    if (round == 2) mem_stall_percent = 60;
    wait_cycles(20 + $urandom % 200);
    harness.rc.keep_presented();
    old_tag  = harness.rc.releases.size() > 0 ? harness.rc.releases[0].tag : 17;
    old_itag = atsi_seen.size() > 0 ? atsi_seen[$].itag : 3;

    // an apb access abandoned by the reset
    if (round == 3) begin
      apb.psel <= 1'b1;
      apb.penable <= 1'b0;
      apb.pwrite <= 1'b1;
      apb.paddr <= `SK_REG_MSI_DATA;
      apb.pwdata <= 32'h1234_5678;
      apb.pstrb <= 4'hf;
      @(posedge clk);
    end
    translate_enable = 1'b0;
    rst_n <= 1'b0;
    apb.psel <= 1'b0;
    apb.penable <= 1'b0;
    wait_cycles(1 + $urandom % 8);
    rsp_stall_percent  = 0;
    atsi_stall_percent = 0;
    mem_stall_percent  = 0;
    axi_quiet_expected = 1'b1;

    // every port in the first cycle after the reset
    rst_n <= 1'b1;
    fork
      release_in_first_cycle(old_tag, rel_taken);
      completion_in_first_cycle(reset_rids[0], old_itag, atsc_taken);
      apb_in_first_cycle(apb_taken, data, error);
      expect_req_ready_second_cycle();
    join
    if (rel_taken != 2)
      fail($sformatf("release in the first cycle after reset taken after %0d cycles", rel_taken));
    if (atsc_taken != 2)
      fail($sformatf("completion in the first cycle after reset taken after %0d cycles", atsc_taken
           ));
    if (apb_taken != 2 || error || data != 32'h0001_0000)
      fail($sformatf(
           "apb access in the first cycle after reset: %0d cycles, error %0d, data %h",
           apb_taken,
           error,
           data
           ));

    harness.rc.wait_responses();
    wait_cycles(50);
    reg_value(`SK_REG_CTRL, data);
    if (data != 0) fail($sformatf("CTRL after reset reads %h", data));
    reg_value(`SK_REG_IRQ_STATUS, data);
    if (data != 0) fail($sformatf("IRQ_STATUS after reset reads %h", data));
    reg_value(`SK_REG_CMD_HEAD, data);
    if (data != 0) fail($sformatf("CMD_HEAD after reset reads %h", data));
    reg_value(`SK_REG_MSI_DATA, data);
    if (data != 0) fail($sformatf("MSI_DATA after reset reads %h", data));
    reg_value(`SK_REG_ATS_TIMEOUT, ats_timeout);
    if (ats_timeout != 32'h0001_0000)
      fail($sformatf("ATS_TIMEOUT after reset reads %h", ats_timeout));
    if (irq) fail("irq high after reset");
    axi_quiet_expected = 1'b0;

    restart_after_reset(32, 6, 10);
    reg_write(`SK_REG_CONTAIN_THRESH, 0);
    reg_write(`SK_REG_ATS_TIMEOUT, 400);
    harness.rc.expect_timeouts = 1'b0;
  end

  // after the last reset: traffic, a late release and a completion wait over it
  atsc_never_percent = 0;
  reset_traffic(300);
  cmd_one(cmd_completion_wait(1, 0, 32'h1234, FLAG_BASE + 52'h40));
  wait_completions();
  sys_finish();
endtask
