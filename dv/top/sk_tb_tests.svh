// reference model against hand-worked tables

function automatic void expect_walk(string what, walk_t t, bit fault, bit [7:0] reason,
                                    bit [51:0] pa, int size, bit r, bit w, int reads);
  if (t.fault != fault || (fault && t.reason != reason) ||
      (!fault && (t.pa != pa || t.size != size || t.r != r || t.w != w)) ||
      table_lines.size() != reads)
    fail($sformatf("model %s: fault %0d reason %02h pa %h size %0d r %0d w %0d reads %0d", what,
                   t.fault, t.reason, t.pa, t.size, t.r, t.w, table_lines.size()));
endfunction

task automatic test_ref_selftest();
  walk_t t;
  pred_t p;
  dte_t d;
  reset_image();

  // stage 2, depth 4, va 12_3456_7abc: indexes 0, 72, 418, 359
  write64(52'h10000, make_pte(1, 1, 1, 3, 52'h11000));
  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000));
  write64(52'h12d10, make_pte(1, 1, 1, 1, 52'h13000));
  write64(52'h13b38, make_pte(1, 1, 1, 0, 52'habcde000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("4k", t, 0, 0, 52'habcdeabc, 12, 1, 0, 4);

  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h1_0012_3456_7abc, 0, 0);
  expect_walk("high bits", t, 1, 8'h15, 0, 0, 0, 0, 0);

  write64(52'h12d10, make_pte(1, 1, 1, 0, 52'h4020_0000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("2m", t, 0, 0, 52'h4036_7abc, 21, 1, 0, 3);

  write64(52'h12d10, make_pte(1, 1, 1, 0, 52'h4020_1000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("2m misaligned", t, 1, 8'h12, 0, 0, 0, 0, 3);

  write64(52'h12d10, make_pte(1, 1, 1, 1, 52'h13000));
  write64(52'h11240, make_pte(1, 1, 0, 3, 52'h12000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("next level equal", t, 1, 8'h13, 0, 0, 0, 0, 2);

  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000) | 64'h20);
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("reserved", t, 1, 8'h12, 0, 0, 0, 0, 2);
  write64(52'h11240, make_pte(1, 1, 0, 2, 52'h12000));

  // skip from level 4 to level 2: va 3456_7abc has a zero level-3 index
  write64(52'h10000, make_pte(1, 1, 1, 2, 52'h12000));
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h3456_7abc, 0, 0);
  expect_walk("skip", t, 0, 0, 52'habcdeabc, 12, 1, 1, 3);
  table_lines.delete();
  t = walk_stage(1, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("skipped bits", t, 1, 8'h14, 0, 0, 0, 0, 1);
  table_lines.delete();
  t = walk_stage(0, 0, 52'h10000, 4, 64'h12_3456_7abc, 0, 0);
  expect_walk("skipped bits stage 1", t, 1, 8'h04, 0, 0, 0, 0, 1);

  // leaf at level 5
  write64(52'h20000, make_pte(1, 1, 1, 0, 52'h0));
  table_lines.delete();
  t = walk_stage(0, 0, 52'h20000, 5, 64'h0, 0, 0);
  expect_walk("leaf level 5", t, 1, 8'h06, 0, 0, 0, 0, 1);
  table_lines.delete();
  t = walk_stage(0, 0, 52'h20000, 5, 64'h1_0000_0000_0000, 0, 0);
  expect_walk("not present", t, 1, 8'h01, 0, 0, 0, 0, 1);

  // nested: stage 2 depth 3 at 30000, stage 1 depth 2 at guest 1000
  write64(52'h30000, make_pte(1, 1, 1, 2, 52'h31000));
  write64(52'h31000, make_pte(1, 1, 1, 1, 52'h32000));
  write64(52'h32008, make_pte(1, 1, 1, 0, 52'h20000));
  write64(52'h32010, make_pte(1, 1, 0, 0, 52'h21000));
  write64(52'h30008, make_pte(1, 1, 1, 0, 52'h8000_0000));
  write64(52'h20008, make_pte(1, 1, 1, 1, 52'h2000));
  write64(52'h21018, make_pte(1, 1, 1, 0, 52'h4000_5000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("nested", t, 0, 0, 52'h8000_5abc, 12, 1, 1, 9);

  write64(52'h21018, make_pte(1, 1, 1, 0, 52'h4020_0000));
  write64(52'h20008, make_pte(1, 1, 1, 0, 52'h4000_0000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("nested 2m in 1g", t, 0, 0, 52'h8000_3abc, 21, 1, 1, 5);

  write64(52'h20008, make_pte(1, 1, 1, 1, 52'h2000));
  write64(52'h32010, make_pte(1, 0, 1, 0, 52'h21000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("table not readable", t, 1, 8'h17, 0, 0, 0, 0, 7);

  write64(52'h32010, make_pte(0, 1, 1, 0, 52'h21000));
  table_lines.delete();
  t = walk_nested(52'h1000, 2, 64'h20_3abc, 52'h30000, 3);
  expect_walk("stage 2 not present", t, 1, 8'h11, 0, 0, 0, 0, 7);

  // request level: device entry, checks and access
  dt_base = 52'h100000;
  dt_size = 16;
  translate_enable = 1;
  write64(52'h32010, make_pte(1, 1, 0, 0, 52'h21000));
  write64(52'h21018, make_pte(1, 1, 0, 0, 52'h4000_5000));
  mem[52'h40000 >> 4] = make_pasid_entry(1, 2, 52'h1000);
  d = '{default: 0};
  d.valid = 1;
  d.mode = `SK_MODE_NESTED;
  d.r = 1;
  d.w = 1;
  d.s2_root = 52'h30000;
  d.s2_depth = 3;
  d.pt_ptr = 52'h40000;
  d.pt_size = 2;
  write_dte(3, d);
  p = predict(3, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (p.abort || p.addr != 52'h8000_5abc || !p.read_ok || p.write_ok || p.table_reads != 9 ||
      p.context_reads != 2)
    fail($sformatf("model nested read: abort %0d addr %h r %0d w %0d reads %0d/%0d", p.abort,
                   p.addr, p.read_ok, p.write_ok, p.table_reads, p.context_reads));
  p = predict(3, 0, 0, 64'h20_3abc, 16, 1, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_PF_ACCESS) fail("model nested write to a read-only page");
  d.ats = 1;
  write_dte(5, d);
  p = predict(5, 0, 0, 64'h20_3abc, 16, 1, `SK_KIND_ATS);
  if (p.abort || p.reason != 0 || !p.read_ok || p.write_ok || p.addr != 52'h8000_5000)
    fail($sformatf("model ats answer: abort %0d reason %02h r %0d w %0d addr %h", p.abort, p.reason, p.read_ok, p.write_ok, p.addr));
  p = predict(3, 1, 5, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.event_type != `SK_EVT_INVALID_DEVICE_REQUEST || p.reason != `SK_IDR_PASID_RANGE)
    fail("model pasid range");
  p = predict(3, 0, 0, 64'h20_3ff8, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_IDR_LENGTH) fail("model length");
  p = predict(3, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_TRANSLATED);
  if (!p.abort || p.reason != `SK_IDR_TRANSLATED_NO_ATS) fail("model translated without ats");
  p = predict(17, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.reason != `SK_IDE_RID_RANGE || p.context_reads != 0) fail("model rid range");
  p = predict(4, 0, 0, 64'h20_3abc, 16, 0, `SK_KIND_UNTRANSLATED);
  if (!p.abort || p.event_type != `SK_EVT_INVALID_DEVICE_ENTRY || p.reason != `SK_IDE_NOT_VALID)
    fail("model invalid device entry");
  reset_image();
endtask

// pass-through and blocked devices

task automatic test_smoke_pass_through();
  dte_t d;
  start_block(64);
  for (int r = 0; r < 8; r++) begin
    d = '{default: 0};
    d.valid = 1;
    d.mode = (r == 7) ? `SK_MODE_BLOCKED : `SK_MODE_PASS;
    d.r = (r != 3);
    d.w = (r != 2);
    d.domain = r + 1;
    write_device(r, d);
  end
  for (int n = 0; n < 200; n++) begin
    bit [63:0] va;
    int r;
    r = $urandom % 9;
    va = {$urandom, $urandom};
    va[63:52] = chance(90) ? 12'h0 : 12'($urandom);
    rc.send(r == 8 ? 70 : r, 0, 0, va, 1 + $urandom % (4096 - va[11:0]), $urandom % 2,
            $urandom % 2 ? `SK_KIND_UNTRANSLATED : `SK_KIND_ATS);
    if (chance(20)) rc.wait_responses();
  end
  rc.wait_idle();
  wait_cycles(200);
  drain_events();
  check_events();
endtask

// one stage-2 device with a hand-checked walk, then random pages

task automatic test_smoke_s2_walk();
  dte_t d;
  start_block(16);
  rc.serial_checks = 1;
  build_group(0, `SK_MODE_S2, 8);
  write_device(1, group_dte(0, 1, 1, 0));
  for (int i = 0; i < targets[0].size(); i++) begin
    rc.send(1, 0, 0, targets[0][i].va & ~64'hf, 16, 0, `SK_KIND_UNTRANSLATED);
    rc.wait_responses();
    rc.send(1, 0, 0, targets[0][i].va & ~64'hf, 16, 1, `SK_KIND_UNTRANSLATED);
    rc.wait_responses();
  end
  rc.send(1, 0, 0, 64'h7f_0000_0000, 4, 0, `SK_KIND_UNTRANSLATED);
  rc.wait_idle();
  wait_cycles(200);
  drain_events();
  check_events();
endtask

task automatic run_test(string name);
  case (name)
    "ref_selftest": test_ref_selftest();
    "smoke_pass_through": test_smoke_pass_through();
    "smoke_s2_walk": test_smoke_s2_walk();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
