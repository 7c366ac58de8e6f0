// registers and interrupts

typedef struct {
  bit [11:0] offset;
  string name;
  bit [31:0] reset;
  bit [31:0] mask;
  bit writable;
} register_t;

register_t register_map[$];

function automatic void build_register_map();
  register_map = '{
      '{12'h000, "ID", `SK_ID_VALUE, 32'h0, 1'b0},
      '{12'h004, "VERSION", `SK_VERSION_VALUE, 32'h0, 1'b0},
      '{12'h008, "CTRL", 32'h0, 32'hf, 1'b1},
      '{12'h00c, "STATUS", 32'h0, 32'h0, 1'b0},
      '{12'h010, "IRQ_STATUS", 32'h0, 32'h0, 1'b0},
      '{12'h014, "IRQ_ENABLE", 32'h0, 32'hf, 1'b1},
      '{12'h020, "DT_BASE_LO", 32'h0, 32'hffff_f000, 1'b1},
      '{12'h024, "DT_BASE_HI", 32'h0, 32'h000f_ffff, 1'b1},
      '{12'h028, "DT_SIZE", 32'h0, 32'h0001_ffff, 1'b1},
      '{12'h030, "CMD_BASE_LO", 32'h0, 32'hffff_f000, 1'b1},
      '{12'h034, "CMD_BASE_HI", 32'h0, 32'h000f_ffff, 1'b1},
      '{12'h038, "CMD_SIZE", 32'h4, 32'h1f, 1'b1},
      '{12'h03c, "CMD_HEAD", 32'h0, 32'h0007_fff0, 1'b1},
      '{12'h040, "CMD_TAIL", 32'h0, 32'h0007_fff0, 1'b1},
      '{12'h050, "EVT_BASE_LO", 32'h0, 32'hffff_f000, 1'b1},
      '{12'h054, "EVT_BASE_HI", 32'h0, 32'h000f_ffff, 1'b1},
      '{12'h058, "EVT_SIZE", 32'h4, 32'h1f, 1'b1},
      '{12'h05c, "EVT_HEAD", 32'h0, 32'h0007_fff0, 1'b1},
      '{12'h060, "EVT_TAIL", 32'h0, 32'h0007_fff0, 1'b1},
      '{12'h064, "DROP_COUNT", 32'h0, 32'h0, 1'b0},
      '{12'h070, "CW_STATUS", 32'h0, 32'h0, 1'b0},
      '{12'h074, "ATS_TIMEOUT", 32'h0001_0000, 32'hffff_ffff, 1'b1},
      '{12'h078, "CONTAIN_THRESH", 32'h10, 32'hff, 1'b1},
      '{12'h07c, "CONTAIN_LAST", 32'h0, 32'h0, 1'b0},
      '{12'h080, "MSI_ADDR_LO", 32'h0, 32'hffff_fffc, 1'b1},
      '{12'h084, "MSI_ADDR_HI", 32'h0, 32'h000f_ffff, 1'b1},
      '{12'h088, "MSI_DATA", 32'h0, 32'hffff_ffff, 1'b1}
  };
endfunction

function automatic bit [31:0] strobe_mask(bit [3:0] strobe);
  bit [31:0] m;
  for (int i = 0; i < 4; i++) m[i*8+:8] = strobe[i] ? 8'hff : 8'h00;
  return m;
endfunction

// the value a register holds after a strobed write, rings disabled
function automatic bit [31:0] written_value(register_t r, bit [31:0] old, bit [31:0] data,
                                            bit [3:0] strobe);
  bit [31:0] merged;
  merged = ((old & ~strobe_mask(strobe)) | (data & strobe_mask(strobe))) & r.mask;
  if (r.name == "DT_SIZE" && merged > 32'h1_0000) merged = 32'h1_0000;
  if (r.name == "CMD_SIZE" || r.name == "EVT_SIZE") begin
    if (merged < 4) merged = 4;
    if (merged > 15) merged = 15;
  end
  return merged;
endfunction

task automatic expect_reg(bit [11:0] address, bit [31:0] mask, bit [31:0] value, string what);
  bit [31:0] data;
  reg_value(address, data);
  if ((data & mask) != value)
    fail($sformatf(
         "%s: register %h reads %h, expected %h under mask %h", what, address, data, value, mask));
endtask

task automatic test_register_access();
  bit [31:0] data;
  bit [31:0] shadow[int];
  bit error;
  int dropped_total;
  harness.rc.check_enable = 1'b0;
  apply_reset();
  build_register_map();

  // reset values, read-only registers ignore writes without an error
  foreach (register_map[i]) begin
    apb_access(1'b0, register_map[i].offset, 0, 0, data, error);
    if (error) fail($sformatf("%s: pslverr on read", register_map[i].name));
    if (data != register_map[i].reset)
      fail($sformatf(
           "%s: reset value %h, expected %h", register_map[i].name, data, register_map[i].reset));
    shadow[register_map[i].offset] = register_map[i].reset;
  end
  foreach (register_map[i]) begin
    if (register_map[i].writable || register_map[i].name == "STATUS" ||
        register_map[i].name == "IRQ_STATUS" || register_map[i].name == "DROP_COUNT")
      continue;
    apb_access(1'b1, register_map[i].offset, 32'hffff_ffff, 4'hf, data, error);
    if (error)
      fail($sformatf("%s: pslverr on a write to a read-only register", register_map[i].name));
    expect_reg(register_map[i].offset, 32'hffff_ffff, register_map[i].reset, {
               register_map[i].name, " after a write"});
  end

  // read-write registers with every strobe pattern, rings and translation off; ring
  // offsets stay inside the largest ring, as software must keep them inside the ring
  reg_write(`SK_REG_CMD_SIZE, 15);
  reg_write(`SK_REG_EVT_SIZE, 15);
  shadow[`SK_REG_CMD_SIZE] = 15;
  shadow[`SK_REG_EVT_SIZE] = 15;
  for (int pass = 0; pass < 16; pass++) begin
    foreach (register_map[i]) begin
      bit [31:0] value;
      bit [ 3:0] strobe;
      if (!register_map[i].writable || register_map[i].name == "CTRL" ||
          register_map[i].name == "CMD_SIZE" || register_map[i].name == "EVT_SIZE")
        continue;
      value  = (pass == 0) ? 32'hffff_ffff : ((pass == 1) ? 32'h0 : $urandom);
      strobe = (pass < 2) ? 4'hf : 4'(pass);
      apb_access(1'b1, register_map[i].offset, value, strobe, data, error);
      if (error) fail($sformatf("%s: pslverr on write", register_map[i].name));
      shadow[register_map[i].offset] =
          written_value(register_map[i], shadow[register_map[i].offset], value, strobe);
    end
    foreach (register_map[i]) begin
      if (!register_map[i].writable || register_map[i].name == "CTRL") continue;
      expect_reg(register_map[i].offset, 32'hffff_ffff, shadow[register_map[i].offset], $sformatf(
                 "%s pass %0d", register_map[i].name, pass));
    end
  end
  foreach (register_map[i]) begin
    if (register_map[i].name != "DT_SIZE" && register_map[i].name != "CMD_SIZE" &&
        register_map[i].name != "EVT_SIZE")
      continue;
    for (int k = 0; k < 6; k++) begin
      bit [31:0] value;
      value = (register_map[i].name == "DT_SIZE") ? 32'h1_0000 - 1 + k : 32'(k * 3);
      if (register_map[i].name == "DT_SIZE" && k == 5) value = 32'h1_ffff;
      reg_write(register_map[i].offset, value);
      shadow[register_map[i].offset] = written_value(register_map[i], 0, value, 4'hf);
      expect_reg(register_map[i].offset, 32'hffff_ffff, shadow[register_map[i].offset], {
                 register_map[i].name, " limits"});
    end
  end
  reg_write(`SK_REG_CMD_SIZE, 15);
  reg_write(`SK_REG_EVT_SIZE, 15);
  shadow[`SK_REG_CMD_SIZE] = 15;
  shadow[`SK_REG_EVT_SIZE] = 15;

  // control bits, then back to zero
  apb_access(1'b1, `SK_REG_CTRL, 32'hffff_fff0, 4'hf, data, error);
  expect_reg(`SK_REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL undefined bits");
  apb_access(1'b1, `SK_REG_CTRL, 32'h8, 4'hf, data, error);
  expect_reg(`SK_REG_CTRL, 32'hffff_ffff, 32'h8, "CTRL.MSI_EN");
  apb_access(1'b1, `SK_REG_CTRL, 32'h7, 4'he, data, error);
  expect_reg(`SK_REG_CTRL, 32'hffff_ffff, 32'h8, "CTRL with byte 0 not strobed");
  apb_access(1'b1, `SK_REG_CTRL, 32'h0, 4'hf, data, error);

  // unmapped and misaligned accesses
  begin
    bit [11:0] bad[$];
    bad = '{
        12'h018,
        12'h01c,
        12'h02c,
        12'h044,
        12'h048,
        12'h04c,
        12'h068,
        12'h06c,
        12'h08c,
        12'h090,
        12'h100,
        12'h800,
        12'hffc,
        12'h009,
        12'h00e,
        12'h015,
        12'h083,
        12'h002,
        12'h05d,
        12'h07a
    };
    foreach (bad[k]) begin
      apb_access(1'b0, bad[k], 0, 0, data, error);
      if (!error) fail($sformatf("read of %h: no pslverr", bad[k]));
      if (data != 0) fail($sformatf("read of %h returns %h", bad[k], data));
      apb_access(1'b1, bad[k], 32'hffff_ffff, 4'hf, data, error);
      if (!error) fail($sformatf("write of %h: no pslverr", bad[k]));
    end
  end
  foreach (register_map[i])
    if (register_map[i].writable && register_map[i].name != "CTRL")
      expect_reg(register_map[i].offset, 32'hffff_ffff, shadow[register_map[i].offset], {
                 register_map[i].name, " after bad accesses"});
  expect_reg(`SK_REG_CTRL, 32'hffff_ffff, 32'h0, "CTRL after bad accesses");
  expect_reg(`SK_REG_IRQ_STATUS, 32'hffff_ffff, 32'h0, "IRQ_STATUS after bad accesses");

  // side effects on a running block
  sys_start(16, 4, 4);
  dropped_total = 0;
  reg_write(`SK_REG_IRQ_ENABLE, 0);
  expect_reg(`SK_REG_STATUS, 32'hffff_ffff, 32'h0, "STATUS idle");

  // event written: the tail moves, the cause is set, irq stays low while disabled
  single(20, 0, 0, 64'h1000, 8, 0, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'h10, "EVT_TAIL after one event");
  expect_reg(`SK_REG_IRQ_STATUS, 32'hffff_ffff, 32'h1, "event-written cause");
  if (irq) fail("irq high with every cause disabled");
  reg_write(`SK_REG_IRQ_STATUS, 32'h0);
  expect_reg(`SK_REG_IRQ_STATUS, 32'hffff_ffff, 32'h1, "IRQ_STATUS after writing 0");
  reg_write(`SK_REG_IRQ_STATUS, 32'h1);
  expect_reg(`SK_REG_IRQ_STATUS, 32'hffff_ffff, 32'h0, "IRQ_STATUS after writing 1");

  // EVT_TAIL, base and size are ignored while the event ring is enabled
  reg_write(`SK_REG_EVT_TAIL, 32'h80);
  reg_write(`SK_REG_EVT_SIZE, 32'h9);
  reg_write(`SK_REG_EVT_BASE_LO, 32'h0900_0000);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'h10, "EVT_TAIL written while enabled");
  expect_reg(`SK_REG_EVT_SIZE, 32'hffff_ffff, 32'h4, "EVT_SIZE written while enabled");
  expect_reg(`SK_REG_EVT_BASE_LO, 32'hffff_ffff, EVT_BASE[31:0],
             "EVT_BASE_LO written while enabled");

  // overflow: paced events fill the ring's 15 records and leave one queued, then
  // every event of a burst finds the ring full and is dropped
  for (int n = 0; n < 15; n++) begin
    harness.rc.send(20 + n % 3, 0, 0, 64'h10_0000 + 64'(n) * 64'h1000, 8, 0, `SK_KIND_UNTRANSLATED);
    if (n % 5 == 4) begin
      harness.rc.wait_responses();
      wait_cycles(2000);
    end
  end
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'hf0, "EVT_TAIL of a full ring");
  expect_reg(`SK_REG_STATUS, 32'h2, 32'h0, "STATUS.EVT_OVERFLOW with one record queued");
  for (int n = 15; n < 35; n++)
    harness.rc.send(20 + n % 3, 0, 0, 64'h10_0000 + 64'(n) * 64'h1000, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  wait_cycles(500);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'hf0, "EVT_TAIL of a full ring");
  expect_reg(`SK_REG_STATUS, 32'h2, 32'h2, "STATUS.EVT_OVERFLOW");
  expect_reg(`SK_REG_IRQ_STATUS, 32'h2, 32'h2, "overflow cause");
  reg_value(`SK_REG_DROP_COUNT, data);
  if (data != 20) fail($sformatf("DROP_COUNT %0d, expected 20", data));
  dropped_total += data;
  apb_access(1'b1, `SK_REG_DROP_COUNT, 32'h1234_5678, 4'h1, data, error);
  expect_reg(`SK_REG_DROP_COUNT, 32'hffff_ffff, 32'h0, "DROP_COUNT after a write");
  reg_write(`SK_REG_STATUS, 32'h2);
  expect_reg(`SK_REG_STATUS, 32'h2, 32'h0, "STATUS.EVT_OVERFLOW after writing 1");
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 32'h0, "IRQ_STATUS cleared");

  // event write error: the tail stops and resumes with the failed record
  drain_events();
  begin
    bit [31:0] tail;
    bit [51:0] failing;
    reg_value(`SK_REG_EVT_TAIL, tail);
    wait_cycles(1500);
    drain_events();
    reg_value(`SK_REG_EVT_TAIL, tail);
    failing = EVT_BASE + 52'(tail);
    error_line[failing[51:4]] = 1'b1;
    single(21, 0, 0, 64'h90_0000, 8, 1, `SK_KIND_UNTRANSLATED);
    single(22, 0, 0, 64'h91_0000, 8, 1, `SK_KIND_UNTRANSLATED);
    wait_cycles(1500);
    expect_reg(`SK_REG_STATUS, 32'h4, 32'h4, "STATUS.EVT_ERROR");
    expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, tail, "EVT_TAIL stopped by the error");
    error_line.delete();
    reg_write(`SK_REG_STATUS, 32'h4);
    wait_cycles(1500);
    expect_reg(`SK_REG_STATUS, 32'h4, 32'h0, "STATUS.EVT_ERROR after writing 1");
    expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, (tail + 32) % 256, "EVT_TAIL after the restart");
  end

  // illegal command: halt, head kept, head writes ignored while enabled, restart
  begin
    int offset;
    bit [127:0] bad;
    bit [51:0] address;
    reg_write(`SK_REG_IRQ_STATUS, 32'hf);
    offset = cmd_tail * 16;
    address = CMD_BASE + 52'(offset);
    bad = '0;
    bad[3:0] = 4'd9;
    cmd_one(bad);
    wait_cycles(1500);
    expect_reg(`SK_REG_STATUS, 32'hf, 32'h1, "STATUS.CMD_HALTED");
    expect_reg(`SK_REG_IRQ_STATUS, 32'h8, 32'h8, "ring-halted cause");
    expect_reg(`SK_REG_CMD_HEAD, 32'hffff_ffff, offset, "CMD_HEAD at the illegal command");
    sys_events.push_back(command_event(`SK_EVT_ILLEGAL_COMMAND, `SK_ILC_OPCODE, offset));
    reg_write(`SK_REG_CMD_HEAD, offset + 16);
    expect_reg(`SK_REG_CMD_HEAD, 32'hffff_ffff, offset, "CMD_HEAD written while enabled");
    reg_write(`SK_REG_CMD_SIZE, 8);
    expect_reg(`SK_REG_CMD_SIZE, 32'hffff_ffff, 4, "CMD_SIZE written while enabled");
    mem[address[51:4]] = cmd_completion_wait(1, 1, 32'hc0c0, FLAG_BASE);
    cw_expected++;
    reg_write(`SK_REG_STATUS, 32'h1);
    wait_completions();
    wait_cmd_idle();
    expect_reg(`SK_REG_STATUS, 32'hf, 32'h0, "STATUS after the restart");
    expect_reg(`SK_REG_CW_STATUS, 32'hffff_ffff, cw_expected, "CW_STATUS");
    expect_reg(`SK_REG_IRQ_STATUS, 32'h4, 32'h4, "completion-wait cause");
    if (read32(FLAG_BASE) != 32'hc0c0) fail("mended completion wait did not store");
  end

  // translation disable aborts without an event
  set_ctrl((1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
  wait_cycles(4);
  single(20, 0, 0, 64'h2000, 8, 0, `SK_KIND_UNTRANSLATED);
  set_ctrl((1 << `SK_CTRL_TE) | (1 << `SK_CTRL_CMD_EN) | (1 << `SK_CTRL_EVT_EN));
  wait_cycles(4);

  harness.rc.wait_idle();
  settle_events();
  reg_value(`SK_REG_DROP_COUNT, data);
  sys_check_events(dropped_total + data);
endtask

// interrupts, wire and MSI

task automatic expect_irq(bit level, string what);
  // irq follows a register change within two cycles
  wait_cycles(3);
  if (irq !== level) fail($sformatf("%s: irq %b, expected %b", what, irq, level));
endtask

function automatic int msi_count(longint from_cycle);
  return count_writes(15, from_cycle);
endfunction

function automatic void check_msi_write(int index, bit [51:0] address, bit [31:0] data);
  axi_write_t w;
  w = axi_writes[index];
  if (w.addr != address) fail($sformatf("MSI address %h, expected %h", w.addr, address));
  if (w.strb != 16'hf << (4 * address[3:2]))
    fail($sformatf("MSI strobes %h at address %h", w.strb, address));
  if (w.data != {4{data}}) fail($sformatf("MSI data %h, expected %h in every lane", w.data, data));
endfunction

// the event write that moved the tail past an offset
function automatic int record_write(bit [51:0] address, longint from_cycle);
  foreach (axi_writes[i])
  if (axi_writes[i].id == 14 && axi_writes[i].addr == address &&
        axi_writes[i].aw_cycle >= from_cycle && axi_writes[i].resp == 2'b00 &&
        axi_writes[i].b_cycle >= 0)
    return i;
  return -1;
endfunction

task automatic test_msi_interrupts();
  bit [51:0] msi_address;
  bit [31:0] msi_data;
  longint mark;
  int index;
  int record;
  bit [31:0] tail;
  sys_start(16, 6, 8);
  msi_address = MSI_BASE + 52'h8;
  msi_data = 32'ha5c3_0f01;
  reg_write(`SK_REG_MSI_ADDR_LO, msi_address[31:0]);
  reg_write(`SK_REG_MSI_ADDR_HI, 32'(msi_address[51:32]));
  reg_write(`SK_REG_MSI_DATA, msi_data);

  // wire interrupt follows status and enable
  reg_write(`SK_REG_IRQ_ENABLE, 32'hf);
  expect_irq(0, "nothing pending");
  single(30, 0, 0, 64'h5000, 8, 0, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 32'h1, "event-written cause");
  expect_irq(1, "event-written cause enabled");
  reg_write(`SK_REG_IRQ_ENABLE, 32'he);
  expect_irq(0, "event-written cause disabled");
  reg_write(`SK_REG_IRQ_ENABLE, 32'hf);
  expect_irq(1, "event-written cause enabled again");
  reg_write(`SK_REG_IRQ_STATUS, 32'h1);
  expect_irq(0, "event-written cause cleared");
  cmd_one(cmd_completion_wait(0, 1, 0, 0));
  wait_completions();
  expect_irq(1, "completion-wait cause");
  reg_write(`SK_REG_IRQ_STATUS, 32'h4);
  expect_irq(0, "completion-wait cause cleared");
  if (msi_count(0) != 0) fail("MSI written with MSI off");

  // MSI on: irq low, one write per cause that becomes set
  set_ctrl(ctrl_value | (1 << `SK_CTRL_MSI_EN));
  reg_write(`SK_REG_IRQ_ENABLE, 32'h0);
  mark = cycle;
  reg_value(`SK_REG_EVT_TAIL, tail);
  single(30, 0, 0, 64'h6000, 8, 0, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  expect_irq(0, "MSI on, cause not enabled");
  reg_write(`SK_REG_IRQ_ENABLE, 32'hf);
  expect_irq(0, "MSI on, enabled cause already set");
  wait_cycles(300);
  if (msi_count(mark) != 0) fail("MSI sent when enabling a cause that was already set");
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);

  mark = cycle;
  reg_value(`SK_REG_EVT_TAIL, tail);
  single(30, 0, 0, 64'h7000, 8, 1, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  if (irq) fail("irq high with MSI on");
  index  = find_write(15, mark);
  record = record_write(EVT_BASE + 52'(tail), mark);
  if (index < 0) fail("no MSI for the event-written cause");
  else begin
    check_msi_write(index, msi_address, msi_data);
    if (record < 0) fail("event record write not seen");
    else if (axi_writes[index].aw_cycle <= axi_writes[record].b_cycle)
      fail($sformatf(
           "MSI at cycle %0d, before the record's write response at %0d",
           axi_writes[index].aw_cycle,
           axi_writes[record].b_cycle
           ));
  end

  // a cause that is still set sends nothing more
  single(30, 0, 0, 64'h8000, 8, 1, `SK_KIND_UNTRANSLATED);
  wait_cycles(1000);
  if (msi_count(mark) != 1) fail($sformatf("%0d MSIs for one set cause", msi_count(mark)));

  // completion wait, then halt with its event: the halt MSI follows the record
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  msi_data = 32'h0bad_cafe;
  reg_write(`SK_REG_MSI_DATA, msi_data);
  mark = cycle;
  cmd_one(cmd_completion_wait(0, 1, 0, 0));
  wait_completions();
  wait_cycles(300);
  if (msi_count(mark) != 1)
    fail($sformatf("%0d MSIs for a completion-wait cause", msi_count(mark)));
  else check_msi_write(find_write(15, mark), msi_address, msi_data);

  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  mark = cycle;
  reg_value(`SK_REG_EVT_TAIL, tail);
  begin
    bit [127:0] bad;
    int offset;
    bad = cmd_inv_device(3);
    bad[100] = 1'b1;
    offset = cmd_tail * 16;
    cmd_one(bad);
    wait_cycles(1500);
    sys_events.push_back(command_event(`SK_EVT_ILLEGAL_COMMAND, `SK_ILC_RESERVED, offset));
    expect_reg(`SK_REG_IRQ_STATUS, 32'hf, 32'h9, "halt and event-written causes");
    record = record_write(EVT_BASE + 52'(tail), mark);
    if (msi_count(mark) != 2) fail($sformatf("%0d MSIs for two causes", msi_count(mark)));
    else if (record < 0) fail("record of the illegal command not written");
    else
      foreach (axi_writes[i])
      if (axi_writes[i].id == 15 && axi_writes[i].aw_cycle >= mark &&
            axi_writes[i].aw_cycle <= axi_writes[record].b_cycle)
        fail("MSI of the halt before the record of the illegal command");
    mem[(CMD_BASE+52'(offset))>>4] = cmd_inv_device(3);
    reg_write(`SK_REG_STATUS, 32'h1);
    wait_cmd_idle();
  end

  // an error response to an MSI write is ignored
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  error_line[msi_address[51:4]] = 1'b1;
  mark = cycle;
  cmd_one(cmd_completion_wait(0, 1, 0, 0));
  wait_completions();
  wait_cycles(500);
  error_line.delete();
  if (msi_count(mark) != 1) fail("MSI with an error response not seen");
  expect_reg(`SK_REG_STATUS, 32'hf, 32'h0, "STATUS after an MSI error");

  // MSI off again: the pending cause shows on irq
  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_MSI_EN));
  expect_irq(1, "MSI off with a cause pending");
  reg_write(`SK_REG_IRQ_STATUS, 32'hf);
  expect_irq(0, "MSI off, causes cleared");
  sys_finish();
endtask

// the completion-wait interrupt with the event ring full

task automatic test_cwait_interrupt_ring_full();
  longint mark;
  bit [31:0] dropped;
  sys_start(16, 6, 4);
  reg_write(`SK_REG_MSI_ADDR_LO, MSI_BASE[31:0]);
  reg_write(`SK_REG_MSI_ADDR_HI, 32'(MSI_BASE[51:32]));
  reg_write(`SK_REG_MSI_DATA, 32'h1234_abcd);

  // a full ring from the start: head one record ahead of the tail
  set_ctrl(1 << `SK_CTRL_TE | 1 << `SK_CTRL_CMD_EN);
  reg_write(`SK_REG_EVT_TAIL, 32'h0);
  reg_write(`SK_REG_EVT_HEAD, 32'h10);
  evt_head = 1;
  set_ctrl(1 << `SK_CTRL_TE | 1 << `SK_CTRL_CMD_EN | 1 << `SK_CTRL_EVT_EN);
  reg_write(`SK_REG_IRQ_ENABLE, 32'h4);

  for (int n = 0; n < 30; n++)
    harness.rc.send(25, 0, 0, 64'h1_0000 * n, 8, 0, `SK_KIND_UNTRANSLATED);
  harness.rc.wait_responses();
  wait_cycles(500);
  expect_reg(`SK_REG_STATUS, 32'h2, 32'h2, "overflow with a full ring");
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'h0, "tail of the full ring");

  // wire interrupt
  cmd_one(cmd_completion_wait(0, 1, 0, 0));
  wait_completions();
  expect_reg(`SK_REG_IRQ_STATUS, 32'h4, 32'h4, "completion-wait cause with the ring full");
  expect_irq(1, "completion-wait interrupt with the ring full");
  reg_write(`SK_REG_IRQ_STATUS, 32'h4);
  expect_irq(0, "completion-wait cause cleared");

  // MSI, with more events dropped meanwhile
  set_ctrl(ctrl_value | 1 << `SK_CTRL_MSI_EN);
  mark = cycle;
  for (int n = 30; n < 40; n++)
    harness.rc.send(25, 0, 0, 64'h1_0000 * n, 8, 1, `SK_KIND_UNTRANSLATED);
  cmd_one(cmd_completion_wait(1, 1, 32'h99, FLAG_BASE));
  wait_completions();
  wait_cycles(400);
  if (msi_count(mark) != 1)
    fail($sformatf("%0d MSIs for a completion wait with the ring full", msi_count(mark)));
  else check_msi_write(find_write(15, mark), MSI_BASE, 32'h1234_abcd);
  expect_reg(`SK_REG_EVT_TAIL, 32'hffff_ffff, 32'h0, "tail of the full ring after the wait");

  // room again: the queued records are written
  set_ctrl(ctrl_value & ~(1 << `SK_CTRL_MSI_EN));
  harness.rc.wait_idle();
  reg_write(`SK_REG_EVT_HEAD, 32'h0);
  evt_head = 0;
  settle_events();
  reg_value(`SK_REG_DROP_COUNT, dropped);
  sys_check_events(dropped);
endtask
