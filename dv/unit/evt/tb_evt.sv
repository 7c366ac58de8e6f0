`include "sk_defs.vh"

module tb_evt;

  timeunit 1ns; timeprecision 1ps;

  localparam int Depth = 8;
  localparam int Hist = 8;

  typedef struct {
    logic valid;
    logic [3:0] etype;
    logic [7:0] reason;
    logic [15:0] rid;
    logic pasid_valid;
    logic [19:0] pasid;
    logic write;
    logic [63:0] addr;
  } event_t;

  typedef struct {
    event_t ev;
    int count;
    bit halting;
  } entry_t;

  // what the ports showed in one cycle
  typedef struct {
    event_t ev0;
    event_t ev1;
    logic halt_irq;
    logic cw_irq;
    logic en;
    logic [18:0] head;
    logic [3:0] irq_clr;
    logic [3:0] irq_en;
    logic msi_en;
    logic ovf_clr;
    logic err_clr;
    logic drop_clr;
    logic aw_valid;
    logic aw_ready;
    logic [3:0] aw_id;
    logic [51:0] aw_addr;
    logic [127:0] aw_data;
    logic [15:0] aw_strb;
    logic mb_valid;
    logic [3:0] mb_id;
    logic [1:0] mb_resp;
    logic irq;
    logic [18:0] tail;
    logic [31:0] drop_count;
    logic overflow;
    logic error;
    logic [3:0] irq_status;
  } cycle_t;

  typedef struct {
    longint due;
    logic [3:0] id;
    logic [1:0] resp;
  } bresp_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  localparam int ErrorLimit = 10;
  int checks = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // no reset cycle is sampled before the first edge, whose outputs hold the start state
  logic rst_q = 1'b1;
  always @(posedge clk) rst_q <= rst_n;

  // unit ports
  event_t in0;
  event_t in1;
  logic cw_irq = 1'b0;
  logic halt_irq = 1'b0;
  logic m_aw_valid;
  logic m_aw_ready = 1'b0;
  logic [`SK_AXI_ID_W-1:0] m_aw_id;
  logic [`SK_AXI_ADDR_W-1:0] m_aw_addr;
  logic [`SK_AXI_DATA_W-1:0] m_aw_data;
  logic [`SK_AXI_STRB_W-1:0] m_aw_strb;
  logic mb_valid = 1'b0;
  logic [`SK_AXI_ID_W-1:0] mb_id = '0;
  logic [1:0] mb_resp = '0;
  logic cfg_evt_en = 1'b0;
  logic [`SK_PPN_W-1:0] cfg_evt_base = 40'h55000;
  logic [`SK_RING_LOG_W-1:0] cfg_evt_log = 5'd4;
  logic [`SK_RING_OFF_W-1:0] cfg_evt_head = '0;
  logic cfg_evt_tail_wr = 1'b0;
  logic [`SK_RING_OFF_W-1:0] cfg_evt_tail = '0;
  logic cfg_msi_en = 1'b0;
  logic [`SK_PA_W-1:0] cfg_msi_addr = 52'hFEE0_0004;
  logic [31:0] cfg_msi_data = 32'h0000_4021;
  logic [`SK_IRQ_W-1:0] cfg_irq_en = '0;
  logic [`SK_IRQ_W-1:0] cfg_irq_clr = '0;
  logic cfg_ovf_clr = 1'b0;
  logic cfg_err_clr = 1'b0;
  logic cfg_drop_clr = 1'b0;
  logic [`SK_RING_OFF_W-1:0] st_evt_tail;
  logic [`SK_IRQ_W-1:0] st_irq_status;
  logic st_evt_overflow;
  logic st_evt_error;
  logic [31:0] st_drop_count;
  logic irq;

  sk_evt dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ev0_valid      (in0.valid),
      .ev0_type       (in0.etype),
      .ev0_reason     (in0.reason),
      .ev0_rid        (in0.rid),
      .ev0_pasid_valid(in0.pasid_valid),
      .ev0_pasid      (in0.pasid),
      .ev0_write      (in0.write),
      .ev0_addr       (in0.addr),
      .ev1_valid      (in1.valid),
      .ev1_type       (in1.etype),
      .ev1_reason     (in1.reason),
      .ev1_rid        (in1.rid),
      .ev1_pasid_valid(in1.pasid_valid),
      .ev1_pasid      (in1.pasid),
      .ev1_write      (in1.write),
      .ev1_addr       (in1.addr),
      .cw_irq         (cw_irq),
      .halt_irq       (halt_irq),
      .m_aw_valid     (m_aw_valid),
      .m_aw_ready     (m_aw_ready),
      .m_aw_id        (m_aw_id),
      .m_aw_addr      (m_aw_addr),
      .m_aw_data      (m_aw_data),
      .m_aw_strb      (m_aw_strb),
      .mb_valid       (mb_valid),
      .mb_id          (mb_id),
      .mb_resp        (mb_resp),
      .cfg_evt_en     (cfg_evt_en),
      .cfg_evt_base   (cfg_evt_base),
      .cfg_evt_log    (cfg_evt_log),
      .cfg_evt_head   (cfg_evt_head),
      .cfg_evt_tail_wr(cfg_evt_tail_wr),
      .cfg_evt_tail   (cfg_evt_tail),
      .cfg_msi_en     (cfg_msi_en),
      .cfg_msi_addr   (cfg_msi_addr),
      .cfg_msi_data   (cfg_msi_data),
      .cfg_irq_en     (cfg_irq_en),
      .cfg_irq_clr    (cfg_irq_clr),
      .cfg_ovf_clr    (cfg_ovf_clr),
      .cfg_err_clr    (cfg_err_clr),
      .cfg_drop_clr   (cfg_drop_clr),
      .st_evt_tail    (st_evt_tail),
      .st_irq_status  (st_irq_status),
      .st_evt_overflow(st_evt_overflow),
      .st_evt_error   (st_evt_error),
      .st_drop_count  (st_drop_count),
      .irq            (irq)
  );

  // stimulus knobs
  int rate0 = 30;
  int rate1 = 20;
  int pool_keys = 4;
  int lat_min = 2;
  int lat_max = 30;
  int aw_stall = 20;
  int noise = 10;
  int cw_rate = 1;
  int halt_rate = 1;
  int clr_rate = 2;
  bit stimulus_on = 1'b0;
  bit consumer_on = 1'b1;
  int consume_rate = 30;
  int error_rate = 0;

  // memory
  logic [127:0] mem[longint];
  bit err_line[longint];
  bresp_t resp_q[$];

  // reference model
  cycle_t hist[Hist];
  entry_t queue_m[$];
  int issued_m = 0;
  int flight_m = 0;
  int tail_m = 0;
  int write_tail_m = 0;
  bit error_m = 1'b0;
  bit rewind_m = 1'b0;
  bit overflow_m = 1'b0;
  longint drops_m = 0;
  int drops_stage = 0;
  int drops_prev = 0;
  logic [3:0] status_m = '0;
  logic [3:0] pending_m = '0;
  bit model_on = 1'b0;

  // statistics
  int offered = 0;
  int records = 0;
  int merged = 0;
  int dropped = 0;
  int msis = 0;
  int rewinds = 0;
  int max_count = 0;

  // halted message ordering
  bit halt_watch = 1'b0;
  bit halt_written = 1'b0;

  // directed stimulus, taken by the drivers at the next falling edge
  event_t inject0;
  event_t inject1;
  bit inject_halt = 1'b0;
  bit inject_cw = 1'b0;
  logic [3:0] inject_clr = '0;

  task automatic fail(input string msg);
    errors++;
    $error("t=%0t cycle %0d: %s", $time, cycle, msg);
    if (errors >= ErrorLimit) $fatal(1, "tb_evt: stopped after %0d errors", errors);
  endtask

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic int ring_mask();
    return (1 << cfg_evt_log) - 1;
  endfunction

  function automatic bit same_key(input event_t a, input event_t b);
    return a.etype == b.etype && a.rid == b.rid && a.pasid_valid == b.pasid_valid &&
        a.pasid == b.pasid && a.addr[63:12] == b.addr[63:12];
  endfunction

  function automatic logic [127:0] record_of(input entry_t e);
    logic [127:0] r = '0;
    r[`SK_EVT_TYPE_HI:`SK_EVT_TYPE_LO] = e.ev.etype;
    r[`SK_EVT_REASON_HI:`SK_EVT_REASON_LO] = e.ev.reason;
    r[`SK_EVT_RID_HI:`SK_EVT_RID_LO] = e.ev.rid;
    r[`SK_EVT_PASID_HI:`SK_EVT_PASID_LO] = e.ev.pasid;
    r[`SK_EVT_PASID_V] = e.ev.pasid_valid;
    r[`SK_EVT_WRITE] = e.ev.write;
    r[`SK_EVT_COUNT_HI:`SK_EVT_COUNT_LO] = 8'(e.count);
    r[`SK_EVT_ADDR_HI:`SK_EVT_ADDR_LO] = e.ev.addr;
    return r;
  endfunction

  // fields drawn apart, so that events differ in one field at a time
  function automatic event_t random_event();
    event_t e;
    int spread = pool_keys > 1 ? 1 : 0;
    e.valid = 1'b1;
    e.etype = chance(80) ? `SK_EVT_IO_PAGE_FAULT : 4'($urandom_range(1, 8));
    e.rid = 16'(16'h0100 + $urandom_range(0, spread));
    e.pasid_valid = 1'($urandom_range(0, spread));
    e.pasid = 20'($urandom_range(0, spread)) << $urandom_range(0, 19);
    e.addr = {
      40'h0000_00AB_C0 + 40'($urandom_range(0, spread)) << $urandom_range(0, 39), 12'($urandom())
    };
    e.reason = 8'($urandom());
    e.write = 1'($urandom());
    if (pool_keys == 1) begin
      e.etype = `SK_EVT_IO_PAGE_FAULT;
      e.pasid = '0;
      e.addr[63:12] = 52'h0AB_C0;
    end else if (chance(5)) begin
      e.addr = {$urandom(), $urandom()};
    end
    return e;
  endfunction

  function automatic event_t no_event();
    event_t e;
    e = '{default: '0};
    return e;
  endfunction

  // decide one incoming event against the queue, as the unit must
  task automatic model_event(input event_t e, input bit en, input bit ring_full, input bit halting);
    if (!e.valid || !en) return;
    offered++;
    if (queue_m.size() > issued_m && same_key(queue_m[queue_m.size()-1].ev, e)) begin
      entry_t last = queue_m[queue_m.size()-1];
      if (last.count < 255) last.count++;
      last.halting |= halting;
      queue_m[queue_m.size()-1] = last;
      merged++;
    end else if (queue_m.size() < Depth && !ring_full) begin
      entry_t n;
      n.ev = e;
      n.count = 1;
      n.halting = halting;
      queue_m.push_back(n);
    end else begin
      drops_stage++;
      dropped++;
      if (halting) halt_watch = 1'b0;
    end
  endtask

  // one cycle of the unit, run a cycle late so the write issued in it is known
  task automatic model_step(input longint k);
    cycle_t now = hist[k%Hist];
    cycle_t earlier = hist[(k+Hist-1)%Hist];
    cycle_t after = hist[(k+1)%Hist];
    int pops = 0;
    logic [3:0] set = '0;
    logic [3:0] kept;
    logic [3:0] rise;
    bit ring_full;
    bit fail_now = 1'b0;

    // irq wire from the state at the start of the cycle
    checks++;
    if (after.irq !== (!now.msi_en && |(status_m & now.irq_en)))
      fail($sformatf("irq %b, want %b", after.irq, !now.msi_en && |(status_m & now.irq_en)));

    // write loaded into the port register in this cycle
    if (after.aw_valid && (!now.aw_valid || now.aw_ready)) begin
      if (after.aw_id == `SK_AXI_ID_EVT_WR) begin
        checks++;
        if (issued_m >= queue_m.size()) begin
          fail("event write with nothing queued");
        end else begin
          logic [127:0] want = record_of(queue_m[issued_m]);
          logic [ 51:0] want_addr = {cfg_evt_base, 12'd0} + 52'(write_tail_m * 16);
          if (after.aw_data !== want)
            fail($sformatf("event record %h, want %h", after.aw_data, want));
          if (after.aw_addr !== want_addr)
            fail($sformatf("event address %h, want %h", after.aw_addr, want_addr));
          if (after.aw_strb !== '1) fail("event write without every strobe");
          if (error_m || rewind_m) fail("event write while logging is stopped");
          if (((write_tail_m + 1) & ring_mask()) == (earlier.head >> 4) ||
              ((write_tail_m + 1) & ring_mask()) == (now.head >> 4))
            fail("event write into a full ring");
          if (queue_m[issued_m].count > max_count) max_count = queue_m[issued_m].count;
          issued_m++;
          write_tail_m = (write_tail_m + 1) & ring_mask();
          flight_m++;
        end
      end else begin
        checks++;
        if (after.aw_id != `SK_AXI_ID_MSI_WR) fail($sformatf("write with id %0d", after.aw_id));
        if (after.aw_addr !== cfg_msi_addr) fail("message address");
        if (after.aw_strb !== 16'hF << (4 * cfg_msi_addr[3:2])) fail("message strobes");
        if (after.aw_data[32*cfg_msi_addr[3:2]+:32] !== cfg_msi_data) fail("message data");
        if (pending_m == 0) fail("message with no cause pending");
        else pending_m = pending_m & (pending_m - 4'd1);
        // the message may go early only while logging is stopped
        if (halt_watch && !halt_written && cfg_irq_en == (4'd1 << `SK_IRQ_HALTED) &&
            !error_m && !rewind_m)
          fail("halted message before the halting event was written");
        msis++;
      end
    end

    // incoming events, source 0 first
    ring_full   = ((tail_m + 1) & ring_mask()) == (earlier.head >> 4);
    drops_prev  = drops_stage;
    drops_stage = 0;
    model_event(earlier.ev0, now.en, ring_full, 1'b0);
    model_event(earlier.ev1, now.en, ring_full, earlier.halt_irq);

    // write responses
    if (now.mb_valid && now.mb_id == `SK_AXI_ID_EVT_WR) begin
      flight_m--;
      if (!rewind_m) begin
        if (now.mb_resp[1]) begin
          fail_now = 1'b1;
        end else begin
          entry_t e = queue_m.pop_front();
          if (e.halting) halt_written = 1'b1;
          issued_m--;
          tail_m = (tail_m + 1) & ring_mask();
          pops++;
          records++;
        end
      end else if (flight_m == 0) begin
        issued_m = 0;
        write_tail_m = tail_m;
        rewind_m = 1'b0;
        rewinds++;
      end
    end else if (rewind_m && flight_m == 0) begin
      issued_m = 0;
      write_tail_m = tail_m;
      rewind_m = 1'b0;
      rewinds++;
    end
    if (fail_now) begin
      error_m  = 1'b1;
      rewind_m = 1'b1;
    end else if (now.err_clr) begin
      error_m = 1'b0;
    end

    // drop counter and overflow see the drops of the cycle before
    if (now.drop_clr) drops_m = 0;
    drops_m += drops_prev;
    if (drops_m > 32'hFFFF_FFFF) drops_m = 32'hFFFF_FFFF;
    if (drops_prev != 0) overflow_m = 1'b1;
    else if (now.ovf_clr) overflow_m = 1'b0;

    // interrupt causes
    set[`SK_IRQ_EVENT] = (pops != 0);
    set[`SK_IRQ_OVERFLOW] = (drops_prev != 0);
    set[`SK_IRQ_CWAIT] = now.cw_irq;
    set[`SK_IRQ_HALTED] = earlier.halt_irq;
    kept = status_m & ~now.irq_clr;
    rise = set & ~kept & now.irq_en;
    status_m = kept | set;
    if (!now.msi_en) pending_m = '0;
    else pending_m |= rise;

    // registers after the cycle
    checks++;
    if (after.tail !== 19'(tail_m * 16))
      fail($sformatf("tail %h, want %h", after.tail, tail_m * 16));
    if (after.drop_count !== 32'(drops_m))
      fail($sformatf("drop count %0d, want %0d", after.drop_count, drops_m));
    if (after.overflow !== overflow_m) fail("overflow status");
    if (after.error !== error_m) fail("error status");
    if (after.irq_status !== status_m)
      fail($sformatf("interrupt status %b, want %b", after.irq_status, status_m));
  endtask

  task automatic model_reset();
    queue_m.delete();
    issued_m = 0;
    flight_m = 0;
    tail_m = 0;
    write_tail_m = 0;
    error_m = 1'b0;
    rewind_m = 1'b0;
    overflow_m = 1'b0;
    drops_m = 0;
    drops_stage = 0;
    drops_prev = 0;
    status_m = '0;
    pending_m = '0;
    resp_q.delete();
  endtask

  // sample every port just before the edge, then step the model
  always @(posedge clk) begin
    cycle_t c;
    c.ev0 = in0;
    c.ev1 = in1;
    c.halt_irq = halt_irq;
    c.cw_irq = cw_irq;
    c.en = cfg_evt_en;
    c.head = cfg_evt_head;
    c.irq_clr = cfg_irq_clr;
    c.irq_en = cfg_irq_en;
    c.msi_en = cfg_msi_en;
    c.ovf_clr = cfg_ovf_clr;
    c.err_clr = cfg_err_clr;
    c.drop_clr = cfg_drop_clr;
    c.aw_valid = m_aw_valid;
    c.aw_ready = m_aw_ready;
    c.aw_id = m_aw_id;
    c.aw_addr = m_aw_addr;
    c.aw_data = m_aw_data;
    c.aw_strb = m_aw_strb;
    c.mb_valid = mb_valid;
    c.mb_id = mb_id;
    c.mb_resp = mb_resp;
    c.irq = irq;
    c.tail = st_evt_tail;
    c.drop_count = st_drop_count;
    c.overflow = st_evt_overflow;
    c.error = st_evt_error;
    c.irq_status = st_irq_status;
    hist[cycle%Hist] = c;
    if (!rst_n) begin
      checks++;
      if (m_aw_valid) fail("write in reset");
      // irq is gated at the top level, here it is clear from the second cycle
      if (!rst_q && irq) fail("interrupt in the second cycle of reset");
    end else if (model_on) begin
      model_step(cycle - 1);
    end

    // memory
    if (rst_n && m_aw_valid && m_aw_ready) begin
      automatic longint line = m_aw_addr >> 4;
      automatic bit bad = err_line.exists(line) && m_aw_id == `SK_AXI_ID_EVT_WR;
      if (!bad) begin
        if (!mem.exists(line)) mem[line] = '0;
        for (int b = 0; b < 16; b++) if (m_aw_strb[b]) mem[line][8*b+:8] = m_aw_data[8*b+:8];
      end
      resp_q.push_back('{cycle + $urandom_range(lat_min, lat_max), m_aw_id,
                       bad ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_OKAY});
    end
  end

  // memory responses and stimulus, driven after each falling edge
  always @(negedge clk) begin
    mb_valid = 1'b0;
    in0 = no_event();
    in1 = no_event();
    cw_irq = 1'b0;
    halt_irq = 1'b0;
    if (rst_n) begin
      m_aw_ready = !chance(aw_stall);
      if (resp_q.size() != 0 && resp_q[0].due <= cycle) begin
        automatic bresp_t b = resp_q.pop_front();
        mb_valid = 1'b1;
        mb_id = b.id;
        mb_resp = b.resp;
      end else if (chance(noise)) begin
        mb_valid = 1'b1;
        mb_id = chance(50) ? `SK_AXI_ID_CMD_WR : 4'($urandom_range(0, 12));
        mb_resp = 2'($urandom());
      end
      if (stimulus_on) begin
        if (chance(rate0)) in0 = random_event();
        if (chance(rate1)) in1 = chance(50) && in0.valid ? in0 : random_event();
        if (chance(cw_rate)) cw_irq = 1'b1;
        if (chance(halt_rate)) begin
          halt_irq = 1'b1;
          in1 = random_event();
          in1.etype = `SK_EVT_ILLEGAL_COMMAND;
        end
      end
      if (inject0.valid) in0 = inject0;
      if (inject1.valid) in1 = inject1;
      halt_irq |= inject_halt;
      cw_irq |= inject_cw;
      inject0.valid = 1'b0;
      inject1.valid = 1'b0;
      inject_halt = 1'b0;
      inject_cw = 1'b0;
    end else begin
      m_aw_ready = 1'b0;
    end
  end

  // software: reads the ring behind the tail, clears status now and then
  always @(negedge clk) begin
    cfg_irq_clr  = '0;
    cfg_ovf_clr  = 1'b0;
    cfg_drop_clr = 1'b0;
    cfg_err_clr  = 1'b0;
    cfg_irq_clr  = inject_clr;
    inject_clr   = '0;
    if (rst_n && st_evt_error && chance(5)) begin
      err_line.delete();
      cfg_err_clr = 1'b1;
    end
    if (rst_n && stimulus_on && chance(error_rate))
      err_line[(({cfg_evt_base, 12'd0})>>4)+$urandom_range(0, (1<<cfg_evt_log)-1)] = 1'b1;
    if (rst_n && stimulus_on) begin
      if (consumer_on && cfg_evt_head != st_evt_tail && chance(consume_rate)) begin
        automatic longint line = ({cfg_evt_base, 12'd0} + cfg_evt_head) >> 4;
        checks++;
        if (!mem.exists(line)) fail($sformatf("ring entry at %h not written", cfg_evt_head));
        mem.delete(line);
        cfg_evt_head = 19'((cfg_evt_head + 16) & (16 * (1 << cfg_evt_log) - 1));
      end
      if (chance(clr_rate)) cfg_irq_clr = 4'($urandom());
      if (chance(clr_rate)) cfg_ovf_clr = 1'b1;
      if (chance(clr_rate / 2 + 1) && chance(20)) cfg_drop_clr = 1'b1;
    end
  end

  task automatic apply_reset(input int cycles, input bit keep_config = 1'b0);
    @(negedge clk);
    rst_n = 1'b0;
    model_on = 1'b0;
    if (!keep_config) begin
      cfg_evt_en = 1'b0;
      cfg_msi_en = 1'b0;
      cfg_irq_en = '0;
    end
    cfg_evt_head = '0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    model_reset();
    model_on = 1'b1;
  endtask

  task automatic ring_config(input int log2, input logic [18:0] start);
    @(negedge clk);
    cfg_evt_en = 1'b0;
    cfg_evt_log = 5'(log2);
    cfg_evt_base = 40'h55000 + 40'($urandom_range(0, 255));
    cfg_evt_head = start;
    cfg_evt_tail = start;
    cfg_evt_tail_wr = 1'b1;
    @(negedge clk);
    cfg_evt_tail_wr = 1'b0;
    tail_m = start >> 4;
    write_tail_m = start >> 4;
    @(negedge clk);
    cfg_evt_en = 1'b1;
  endtask

  task automatic quiesce();
    stimulus_on = 1'b0;
    consumer_on = 1'b1;
    while (queue_m.size() != 0 || flight_m != 0 || pending_m != 0 || resp_q.size() != 0) begin
      @(negedge clk);
      if (cfg_evt_head != st_evt_tail) begin
        cfg_evt_head = 19'((cfg_evt_head + 16) & (16 * (1 << cfg_evt_log) - 1));
      end
    end
    repeat (20) @(negedge clk);
  endtask

  task automatic run(input int cycles);
    stimulus_on = 1'b1;
    repeat (cycles) @(negedge clk);
    quiesce();
  endtask

  initial begin
    in0 = no_event();
    in1 = no_event();
    inject0 = no_event();
    inject1 = no_event();
    apply_reset(5);
    ring_config(4, 19'h0);

    // wire interrupts, light traffic with merges
    cfg_irq_en = 4'hF;
    run(3000);

    // bursts from both sources into a ring that fills up
    rate0 = 70;
    rate1 = 60;
    consume_rate = 5;
    run(3000);

    // a consumer that stops, completion waits while the ring is full
    consumer_on = 1'b0;
    stimulus_on = 1'b1;
    cw_rate = 0;
    repeat (400) @(negedge clk);
    clr_rate   = 0;
    inject_clr = 4'hF;
    repeat (4) @(negedge clk);
    checks++;
    if (!st_evt_overflow) fail("no overflow with the consumer stopped");
    inject_cw = 1'b1;
    repeat (4) @(negedge clk);
    checks++;
    if (!st_irq_status[`SK_IRQ_CWAIT] || !irq) fail("completion interrupt lost with the ring full");
    cw_rate  = 1;
    clr_rate = 2;
    run(500);

    // messages instead of the wire, with error responses on some ring slots
    cfg_msi_en = 1'b1;
    rate0 = 30;
    rate1 = 30;
    consume_rate = 40;
    ring_config(5, 19'h1F0);
    error_rate = 1;
    run(4000);
    error_rate = 0;

    // halted message behind a queue of slow writes
    cfg_irq_en = 4'd1 << `SK_IRQ_HALTED;
    lat_min = 50;
    lat_max = 300;
    halt_rate = 0;
    cw_rate = 0;
    rate1 = 0;
    stimulus_on = 1'b1;
    repeat (200) @(negedge clk);
    stimulus_on = 1'b0;
    inject_clr  = 4'hF;
    repeat (2) @(negedge clk);
    err_line.delete();
    while (queue_m.size() > Depth - 3 || st_evt_error) @(negedge clk);
    halt_watch = 1'b1;
    halt_written = 1'b0;
    inject1 = random_event();
    inject1.etype = `SK_EVT_ILLEGAL_COMMAND;
    inject1.addr = 64'h1000_0000;
    inject_halt = 1'b1;
    quiesce();
    checks++;
    if (msis == 0 || !halt_written) fail("halted message or halting event missing");
    halt_watch = 1'b0;

    // saturating count with the port held
    lat_min = 2;
    lat_max = 30;
    cfg_irq_en = 4'hF;
    cfg_msi_en = 1'b0;
    ring_config(4, 19'h080);
    aw_stall = 100;
    pool_keys = 1;
    rate0 = 100;
    rate1 = 100;
    halt_rate = 0;
    cw_rate = 0;
    stimulus_on = 1'b1;
    repeat (300) @(negedge clk);
    aw_stall = 20;
    run(200);
    checks++;
    if (max_count != 255) fail($sformatf("largest merged count %0d, want 255", max_count));

    // events dropped without counting while disabled, then a tail load
    pool_keys = 4;
    rate0 = 40;
    rate1 = 40;
    halt_rate = 1;
    cw_rate = 1;
    stimulus_on = 1'b1;
    repeat (200) @(negedge clk);
    cfg_evt_en = 1'b0;
    repeat (200) @(negedge clk);
    cfg_evt_en = 1'b1;
    quiesce();
    ring_config(6, 19'h3C0);
    run(3000);

    // reset in mid-traffic and an event in the first cycle after it
    stimulus_on = 1'b1;
    repeat (500) @(negedge clk);
    stimulus_on = 1'b0;
    apply_reset(2, 1'b1);
    inject0 = random_event();
    run(2000);

    $display(
        "tb_evt: %0d events offered, %0d records, %0d merged, %0d dropped, %0d messages, %0d rewinds, largest count %0d",
        offered, records, merged, dropped, msis, rewinds, max_count);
    $display("tb_evt: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_evt: timeout");
  end

endmodule
