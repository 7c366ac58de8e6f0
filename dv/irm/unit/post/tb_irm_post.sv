`include "sk_irm_defs.vh"

module tb_irm_post;

  timeunit 1ns; timeprecision 1ps;

  localparam int Engines = 16;
  localparam int Descs = 8;
  localparam int Words = 4;
  localparam int ErrorLimit = 10;
  localparam longint CycleLimit = 4_000_000;
  localparam int DrainLimit = 20000;
  localparam int FaultDelay = 24;

  // posting states
  localparam int Open = 0;
  localparam int Storing = 1;
  localparam int Stored = 2;
  localparam int Loading = 3;

  // cache results
  localparam int OpNone = 0;
  localparam int OpMessage = 1;
  localparam int OpPost = 2;

  // error modes of an address
  localparam int ErrNone = 0;
  localparam int ErrRead = 1;
  localparam int ErrWrite = 2;
  localparam int ErrBoth = 3;
  localparam int ErrRandom = 4;

  // destination ranges tell the three sources apart on m_int
  localparam logic [3:0] DestMessage = 4'h1;
  localparam logic [3:0] DestOwn = 4'h2;
  localparam logic [3:0] DestNotify = 4'h3;

  typedef struct {
    longint word;
    logic [63:0] mask;
    bit urgent;
    bit epoch;
    logic [15:0] rid;
    logic [15:0] handle;
    int state;
    int engine;
    longint formed;
    bit urgent_merged;
    bit read_done;
    bit write_done;
    bit load_error;
    bit notify;
    logic [31:0] dest;
    logic [7:0] vector;
  } posting_t;

  typedef struct {
    int kind;
    logic [31:0] dest;
    logic [7:0] vector;
    logic [1:0] mkind;
    bit epoch;
    longint word;
    logic [5:0] bitn;
    bit urgent;
    logic [15:0] rid;
    logic [15:0] handle;
  } op_t;

  typedef struct {
    int engine;
    bit load;
    longint addr;
    logic [63:0] operand;
    longint exec_at;
    bit r_error;
    bit b_error;
  } atomic_t;

  typedef struct {
    int engine;
    longint due;
    bit error;
    logic [63:0] data;
  } resp_t;

  typedef struct {
    logic [31:0] dest;
    logic [7:0] vector;
    logic [1:0] kind;
    bit epoch;
  } msg_t;

  typedef struct {
    logic [15:0] rid;
    logic [15:0] handle;
    logic [51:0] addr;
    longint due;
  } fault_t;

  typedef struct {
    int action;
    int step;
    logic [63:0] snap;
  } cpu_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cyc = 0;
  int errors = 0;
  int checks = 0;
  int seed = 1;

  always #1.25 clk = ~clk;

  // unit ports
  logic dq_valid = 1'b0;
  logic [31:0] dq_dest = '0;
  logic [7:0] dq_vector = '0;
  logic [1:0] dq_kind = '0;
  logic dq_epoch = 1'b0;
  logic pb_valid = 1'b0;
  logic [48:0] pb_word = '0;
  logic [5:0] pb_bit = '0;
  logic pb_urgent = 1'b0;
  logic pb_epoch = 1'b0;
  logic [15:0] pb_rid = '0;
  logic [15:0] pb_handle = '0;
  logic post_space;
  logic [1:0] post_busy;
  logic own_valid = 1'b0;
  logic own_ready;
  logic [31:0] own_dest = '0;
  logic [7:0] own_vector = '0;
  logic [1:0] own_kind = '0;
  logic df_valid;
  logic [15:0] df_rid;
  logic [15:0] df_handle;
  logic [51:0] df_addr;
  logic eng_aw_valid;
  logic eng_aw_ready = 1'b0;
  logic [3:0] eng_aw_engine;
  logic [51:0] eng_aw_addr;
  logic [5:0] eng_aw_atop;
  logic [63:0] eng_aw_operand;
  logic eng_r_valid = 1'b0;
  logic [3:0] eng_r_engine = '0;
  logic [127:0] eng_r_data = '0;
  logic eng_r_error = 1'b0;
  logic eng_b_valid = 1'b0;
  logic [3:0] eng_b_engine = '0;
  logic eng_b_error = 1'b0;
  logic m_int_valid;
  logic m_int_ready = 1'b0;
  logic [31:0] m_int_dest;
  logic [7:0] m_int_vector;
  logic [1:0] m_int_kind;

  sk_irm_post dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .dq_valid      (dq_valid),
      .dq_dest       (dq_dest),
      .dq_vector     (dq_vector),
      .dq_kind       (dq_kind),
      .dq_epoch      (dq_epoch),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_bit        (pb_bit),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .post_space    (post_space),
      .post_busy     (post_busy),
      .own_valid     (own_valid),
      .own_ready     (own_ready),
      .own_dest      (own_dest),
      .own_vector    (own_vector),
      .own_kind      (own_kind),
      .df_valid      (df_valid),
      .df_rid        (df_rid),
      .df_handle     (df_handle),
      .df_addr       (df_addr),
      .eng_aw_valid  (eng_aw_valid),
      .eng_aw_ready  (eng_aw_ready),
      .eng_aw_engine (eng_aw_engine),
      .eng_aw_addr   (eng_aw_addr),
      .eng_aw_atop   (eng_aw_atop),
      .eng_aw_operand(eng_aw_operand),
      .eng_r_valid   (eng_r_valid),
      .eng_r_engine  (eng_r_engine),
      .eng_r_data    (eng_r_data),
      .eng_r_error   (eng_r_error),
      .eng_b_valid   (eng_b_valid),
      .eng_b_engine  (eng_b_engine),
      .eng_b_error   (eng_b_error),
      .m_int_valid   (m_int_valid),
      .m_int_ready   (m_int_ready),
      .m_int_dest    (m_int_dest),
      .m_int_vector  (m_int_vector),
      .m_int_kind    (m_int_kind)
  );

  // stimulus knobs, in percent unless named otherwise
  bit stimulus_on = 1'b0;
  int result_rate = 60;
  int post_share = 50;
  int own_rate = 5;
  int urgent_rate = 20;
  int desc_pool = Descs;
  int vector_pool = 256;
  int flip_rate = 2;
  int aw_ready_rate = 80;
  int int_ready_rate = 80;
  int lat_short = 30;
  int long_rate = 10;
  int second_max = 12;
  int error_rate = 30;
  int cpu_rate = 3;
  int reset_len = 0;
  bit inject_after_reset = 1'b0;
  bit hold_all = 1'b0;
  bit [Engines-1:0] hold_r = '0;
  bit [Engines-1:0] hold_b = '0;
  bit storm_watch = 1'b0;

  // descriptors and memory
  logic [45:0] pda[Descs];
  logic [63:0] mem[longint];
  int err_mode[longint];
  logic [63:0] want[longint];
  logic [63:0] got[longint];
  cpu_t cpu[Descs];
  bit cpu_epoch = 1'b0;

  // reference model
  posting_t posts[int];
  int next_id = 0;
  int open_id[logic [49:0]];
  int prog_id[longint];
  int eng_post[Engines];
  bit eng_freed[Engines];
  msg_t dq_model[$];
  msg_t own_model[$];
  int note_exp[logic [39:0]];
  int note_count = 0;
  fault_t fault_exp[$];
  atomic_t atomics[$];
  resp_t r_q[$];
  resp_t b_q[$];
  longint store_log[$];
  op_t pipe[5];
  op_t inject_q[$];
  bit cur_epoch = 1'b0;
  int msg_seq = 0;
  int own_seq = 0;
  bit own_done = 1'b0;

  // cycle-5 presentation and round robin
  bit present_check = 1'b0;
  msg_t present_msg;
  int dq_passed = 0;
  int own_passed = 0;

  // outputs offered and not taken in the cycle before
  bit int_waiting = 1'b0;
  logic [41:0] int_offered;
  bit aw_waiting = 1'b0;
  logic [61:0] aw_offered;
  logic [63:0] aw_operand_offered;

  // statistics
  int n_msgs = 0;
  int n_pbs = 0;
  int n_merges = 0;
  int n_postings = 0;
  int n_stores = 0;
  int n_loads = 0;
  int n_notes = 0;
  int n_faults = 0;
  int n_urgent_merged_sn = 0;
  int n_urgent_sn = 0;
  int n_read_first = 0;
  int n_write_first = 0;
  int n_same_cycle_end = 0;
  int n_both_faults = 0;
  int n_present = 0;
  int n_own = 0;
  int n_resets = 0;
  int n_space_low = 0;
  int n_cas_fail = 0;
  int ended_now = 0;
  int faulted_now = 0;

  function automatic void fail(string msg);
    errors++;
    $display("ERROR tb_irm_post cycle %0d: %s", cyc, msg);
    if (errors >= ErrorLimit) $fatal(1, "tb_irm_post: too many errors");
  endfunction

  function automatic bit chance(int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  function automatic longint word_of(int d, int k);
    return (longint'(pda[d]) << 3) | longint'(k);
  endfunction

  function automatic longint ctrl_addr(longint word);
    return ((word >> 3) << 6) | 64'd32;
  endfunction

  function automatic logic [63:0] mem_read(longint addr);
    if (mem.exists(addr)) return mem[addr];
    return 64'd0;
  endfunction

  function automatic logic [49:0] open_key(bit epoch, longint word);
    return {epoch, word[48:0]};
  endfunction

  // the notification rule of the specification
  function automatic bit notify_rule(logic [63:0] old, bit urgent);
    bit on = old[0];
    bit sn = old[1];
    return (!on && !sn) || (urgent && sn);
  endfunction

  function automatic op_t no_op();
    op_t op;
    op.kind = OpNone;
    op.dest = '0;
    op.vector = '0;
    op.mkind = '0;
    op.epoch = 1'b0;
    op.word = 0;
    op.bitn = '0;
    op.urgent = 1'b0;
    op.rid = '0;
    op.handle = '0;
    return op;
  endfunction

  function automatic op_t post_op(int d, int vector, bit urgent);
    op_t op = no_op();
    op.kind = OpPost;
    op.word = word_of(d, vector / 64);
    op.bitn = 6'(vector % 64);
    op.urgent = urgent;
    op.rid = 16'($urandom());
    op.handle = 16'($urandom());
    return op;
  endfunction

  function automatic op_t random_op();
    op_t op = no_op();
    if (chance(post_share)) begin
      op = post_op($urandom_range(0, desc_pool - 1), $urandom_range(0, vector_pool - 1),
                   chance(urgent_rate));
    end else begin
      op.kind = OpMessage;
      op.dest = {DestMessage, 28'(msg_seq)};
      msg_seq++;
      op.vector = 8'($urandom());
      op.mkind  = 2'($urandom_range(0, 2));
    end
    return op;
  endfunction

  // model state
  function automatic int unissued_count();
    int n = 0;
    foreach (posts[id]) if (posts[id].state == Open) n++;
    return n;
  endfunction

  function automatic int blocked_count();
    int n = 0;
    foreach (posts[id]) begin
      if (posts[id].state == Open && prog_id.exists(posts[id].word)) n++;
    end
    return n;
  endfunction

  function automatic bit [1:0] busy_model();
    bit [1:0] busy = 2'b00;
    foreach (dq_model[i]) busy[dq_model[i].epoch] = 1'b1;
    foreach (posts[id]) busy[posts[id].epoch] = 1'b1;
    return busy;
  endfunction

  function automatic int live_count();
    return posts.size();
  endfunction

  // an ended posting leaves the model, its engine keeps the id until it stores again
  function automatic void end_posting(int id, bit error, logic [51:0] addr);
    prog_id.delete(posts[id].word);
    ended_now++;
    if (error) begin
      fault_exp.push_back('{posts[id].rid, posts[id].handle, addr, cyc + FaultDelay});
      faulted_now++;
    end else if (posts[id].notify) begin
      note_exp[{posts[id].dest, posts[id].vector}]++;
      note_count++;
    end
    eng_freed[posts[id].engine] = 1'b1;
    posts.delete(id);
  endfunction

  function automatic void reset_model();
    posts.delete();
    open_id.delete();
    prog_id.delete();
    dq_model.delete();
    own_model.delete();
    note_exp.delete();
    note_count = 0;
    fault_exp.delete();
    atomics.delete();
    r_q.delete();
    b_q.delete();
    inject_q.delete();
    for (int e = 0; e < Engines; e++) begin
      eng_post[e]  = -1;
      eng_freed[e] = 1'b1;
    end
    for (int s = 0; s < 5; s++) pipe[s] = no_op();
    present_check = 1'b0;
    int_waiting = 1'b0;
    aw_waiting = 1'b0;
    dq_passed = 0;
    own_passed = 0;
    own_done = 1'b0;
  endfunction

  // transfers of one edge, in the order the unit takes them
  task automatic monitor();
    bit [1:0] busy_exp;
    int unissued;
    int blocked;

    // state as it stood during the cycle
    busy_exp = busy_model();
    checks++;
    if (post_busy !== busy_exp) begin
      fail($sformatf("post_busy %b, model %b", post_busy, busy_exp));
    end
    unissued = unissued_count();
    blocked  = blocked_count();
    if (dq_model.size() <= 2 && unissued <= 10 && post_space !== 1'b1) begin
      fail($sformatf(
           "post_space low with %0d messages and %0d unissued postings", dq_model.size(), unissued
           ));
    end
    if ((dq_model.size() > 2 || blocked > 10) && post_space !== 1'b0) begin
      fail($sformatf(
           "post_space high with %0d messages and %0d blocked postings", dq_model.size(), blocked));
    end
    if (!post_space) n_space_low++;
    if ((dq_model.size() != 0 || own_valid) && m_int_valid !== 1'b1) begin
      fail("m_int_valid low with a message waiting");
    end
    if (storm_watch) begin
      if (dut.u_buffer.count_reg > 1) fail("storm holds more than one buffer entry");
      if ($countones(~dut.eng_idle) > 1) fail("storm holds more than one engine");
    end

    // message presented in the cycle after its push
    if (present_check) begin
      present_check = 1'b0;
      if (!own_valid) begin
        checks++;
        n_present++;
        if (!(m_int_valid && m_int_dest == present_msg.dest && m_int_vector == present_msg.vector)) begin
          fail("remapped message not presented in cycle 5");
        end
      end
    end

    // valid held with its payload until the transfer
    if (int_waiting && !(m_int_valid && {m_int_dest, m_int_vector, m_int_kind} == int_offered)) begin
      fail("m_int message withdrawn or changed before its transfer");
    end
    if (aw_waiting && !(eng_aw_valid && {eng_aw_engine, eng_aw_addr, eng_aw_atop} == aw_offered &&
                        (aw_operand_offered & ~eng_aw_operand) == 64'd0)) begin
      fail("atomic withdrawn or changed before its transfer");
    end
    int_waiting = m_int_valid && !m_int_ready;
    int_offered = {m_int_dest, m_int_vector, m_int_kind};
    aw_waiting = eng_aw_valid && !eng_aw_ready;
    aw_offered = {eng_aw_engine, eng_aw_addr, eng_aw_atop};
    aw_operand_offered = eng_aw_operand;

    // atomic issue
    if (eng_aw_valid && eng_aw_ready) monitor_aw();

    // responses
    ended_now   = 0;
    faulted_now = 0;
    if (eng_b_valid) monitor_b();
    if (eng_r_valid) monitor_r();
    close_loads();
    if (ended_now > 1) n_same_cycle_end++;
    if (faulted_now > 1) n_both_faults++;

    if (m_int_valid && m_int_ready) monitor_int();

    // posting from cycle 4
    if (pb_valid) monitor_pb();

    // delivery queue push
    if (dq_valid) begin
      bit was_idle = !m_int_valid || m_int_ready;
      dq_model.push_back('{dq_dest, dq_vector, dq_kind, dq_epoch});
      n_msgs++;
      if (dq_model.size() == 1 && was_idle && note_count == 0) begin
        present_check = 1'b1;
        present_msg   = dq_model[0];
      end
    end

    // faults
    if (df_valid) begin
      int found = -1;
      foreach (fault_exp[i]) begin
        if (found < 0 && fault_exp[i].rid == df_rid && fault_exp[i].handle == df_handle &&
            fault_exp[i].addr == df_addr) begin
          found = i;
        end
      end
      checks++;
      n_faults++;
      if (found < 0) begin
        fail($sformatf("unexpected DESC_ACCESS rid %h handle %h addr %h", df_rid, df_handle, df_addr
             ));
      end else begin
        fault_exp.delete(found);
      end
    end
    foreach (fault_exp[i]) begin
      if (fault_exp[i].due < cyc) begin
        fail($sformatf("DESC_ACCESS for addr %h late", fault_exp[i].addr));
        fault_exp.delete(i);
        break;
      end
    end
  endtask

  task automatic monitor_aw();
    int e = int'(eng_aw_engine);
    longint word;
    checks++;
    if (eng_aw_atop == `IRM_ATOP_STORE_SET) begin
      int id = -1;
      n_stores++;
      word = longint'(eng_aw_addr >> 3);
      if (eng_post[e] >= 0 && !eng_freed[e]) begin
        fail($sformatf("engine %0d stores while its posting is still open", e));
      end
      if (eng_aw_addr[2:0] != 3'd0) fail("store address not word aligned");
      if (prog_id.exists(word)) begin
        fail($sformatf("store on word %h overlaps the posting in progress", word));
      end
      foreach (open_id[key]) begin
        if (key[48:0] == word[48:0]) begin
          if (id < 0 || posts[open_id[key]].formed < posts[id].formed) id = open_id[key];
        end
      end
      if (id < 0) begin
        fail($sformatf("store on word %h without a posting", word));
        return;
      end
      if (eng_aw_operand !== posts[id].mask) begin
        fail($sformatf("store operand %h, posting holds %h", eng_aw_operand, posts[id].mask));
      end
      open_id.delete(open_key(posts[id].epoch, word));
      prog_id[word] = id;
      posts[id].state = Storing;
      posts[id].engine = e;
      eng_post[e] = id;
      eng_freed[e] = 1'b0;
      store_log.push_back(word);
      atomics.push_back(make_atomic(e, 1'b0, longint'(eng_aw_addr), eng_aw_operand));
    end else if (eng_aw_atop == `IRM_ATOP_LOAD_SET) begin
      int id = eng_post[e];
      n_loads++;
      if (id < 0 || eng_freed[e] || posts[id].state != Stored) begin
        fail($sformatf("engine %0d loads without a stored posting", e));
        return;
      end
      if (longint'(eng_aw_addr) != ctrl_addr(posts[id].word)) begin
        fail($sformatf("load address %h, control word at %h", eng_aw_addr, ctrl_addr(posts[id].word)
             ));
      end
      if (eng_aw_operand !== 64'd1) fail("load operand is not ON");
      posts[id].state = Loading;
      posts[id].read_done = 1'b0;
      posts[id].write_done = 1'b0;
      posts[id].load_error = 1'b0;
      atomics.push_back(make_atomic(e, 1'b1, longint'(eng_aw_addr), eng_aw_operand));
    end else begin
      fail($sformatf("atop %h", eng_aw_atop));
    end
  endtask

  function automatic atomic_t make_atomic(int e, bit load, longint addr, logic [63:0] operand);
    atomic_t a;
    int mode = err_mode.exists(addr) ? err_mode[addr] : ErrNone;
    int lat = chance(long_rate) ? $urandom_range(100, 300) : $urandom_range(1, lat_short);
    a.engine = e;
    a.load = load;
    a.addr = addr;
    a.operand = operand;
    a.exec_at = cyc + lat;
    if (mode == ErrRandom) begin
      mode = chance(error_rate) ? $urandom_range(ErrRead, ErrBoth) : ErrNone;
    end
    a.r_error = load && (mode == ErrRead || mode == ErrBoth);
    a.b_error = (mode == ErrWrite || mode == ErrBoth) || (!load && mode == ErrRead);
    return a;
  endfunction

  task automatic monitor_b();
    int e = int'(eng_b_engine);
    int id = eng_post[e];
    checks++;
    if (id < 0 || eng_freed[e]) begin
      fail($sformatf("write response for idle engine %0d", e));
      return;
    end
    if (posts[id].state == Storing) begin
      if (eng_b_error) begin
        end_posting(id, 1'b1, 52'(posts[id].word << 3));
      end else begin
        posts[id].state = Stored;
      end
    end else if (posts[id].state == Loading && !posts[id].write_done) begin
      posts[id].write_done = 1'b1;
      posts[id].load_error |= eng_b_error;
      if (!posts[id].read_done) n_write_first++;
    end else begin
      fail($sformatf("write response for engine %0d in state %0d", e, posts[id].state));
    end
  endtask

  task automatic monitor_r();
    int e = int'(eng_r_engine);
    int id = eng_post[e];
    checks++;
    if (id < 0 || eng_freed[e] || posts[id].state != Loading || posts[id].read_done) begin
      fail($sformatf("read beat for engine %0d without a load", e));
      return;
    end
    posts[id].read_done = 1'b1;
    posts[id].load_error |= eng_r_error;
    if (!posts[id].write_done) n_read_first++;
    posts[id].notify = notify_rule(eng_r_data[63:0], posts[id].urgent);
    posts[id].dest   = eng_r_data[63:32];
    posts[id].vector = eng_r_data[15:8];
    if (eng_r_data[1] && posts[id].urgent) begin
      n_urgent_sn++;
      if (posts[id].urgent_merged) n_urgent_merged_sn++;
    end
  endtask

  // a load ends with both responses, whichever channel came last
  task automatic close_loads();
    for (int e = 0; e < Engines; e++) begin
      int id = eng_post[e];
      if (id >= 0 && !eng_freed[e] && posts[id].state == Loading && posts[id].read_done &&
          posts[id].write_done) begin
        end_posting(id, posts[id].load_error, 52'(ctrl_addr(posts[id].word)));
      end
    end
  endtask

  task automatic monitor_pb();
    logic [49:0] key = open_key(pb_epoch, longint'(pb_word));
    logic [63:0] bitmask = 64'd1 << pb_bit;
    n_pbs++;
    if (open_id.exists(key)) begin
      int id = open_id[key];
      if (pb_urgent && !posts[id].urgent) posts[id].urgent_merged = 1'b1;
      posts[id].mask |= bitmask;
      posts[id].urgent |= pb_urgent;
      n_merges++;
    end else begin
      posting_t p;
      p.word = longint'(pb_word);
      p.mask = bitmask;
      p.urgent = pb_urgent;
      p.epoch = pb_epoch;
      p.rid = pb_rid;
      p.handle = pb_handle;
      p.state = Open;
      p.engine = -1;
      p.formed = next_id;
      p.urgent_merged = 1'b0;
      p.read_done = 1'b0;
      p.write_done = 1'b0;
      p.load_error = 1'b0;
      p.notify = 1'b0;
      p.dest = '0;
      p.vector = '0;
      posts[next_id] = p;
      open_id[key] = next_id;
      next_id++;
      n_postings++;
    end
  endtask

  task automatic monitor_int();
    logic [39:0] key = {m_int_dest, m_int_vector};
    checks++;
    if (m_int_dest[31:28] == DestMessage) begin
      if (dq_model.size() == 0) begin
        fail($sformatf("message %h not pushed", m_int_dest));
        return;
      end
      if (m_int_dest != dq_model[0].dest || m_int_vector != dq_model[0].vector ||
          m_int_kind != dq_model[0].kind) begin
        fail($sformatf("message %h out of order, expected %h", m_int_dest, dq_model[0].dest));
      end
      void'(dq_model.pop_front());
      dq_passed = 0;
      if (own_valid) own_passed++;
    end else if (m_int_dest[31:28] == DestOwn) begin
      if (own_model.size() == 0 || m_int_dest != own_model[0].dest ||
          m_int_vector != own_model[0].vector || m_int_kind != own_model[0].kind) begin
        fail($sformatf("own message %h not as sent", m_int_dest));
      end else begin
        void'(own_model.pop_front());
      end
      own_done   = 1'b1;
      own_passed = 0;
      n_own++;
      if (dq_model.size() != 0) dq_passed++;
    end else begin
      if (m_int_kind != `IRM_KIND_FIXED) fail("notification not of kind fixed");
      if (!note_exp.exists(key) || note_exp[key] == 0) begin
        fail($sformatf("unexpected notification dest %h vector %h", m_int_dest, m_int_vector));
      end else begin
        note_exp[key]--;
        note_count--;
      end
      n_notes++;
      if (dq_model.size() != 0) dq_passed++;
      if (own_valid) own_passed++;
    end
    if (dq_passed > 2) fail("delivery queue passed over by the round robin");
    if (own_passed > 2) fail("own message passed over by the round robin");
  endtask

  // memory, software, cache, own message and sinks
  function automatic void exec_atomics(longint now);
    for (int i = 0; i < atomics.size(); i++) begin
      atomic_t a = atomics[i];
      if (a.exec_at <= now) begin
        logic [63:0] old = mem_read(a.addr);
        if (!a.r_error && !a.b_error) begin
          mem[a.addr] = old | a.operand;
          if (!a.load) begin
            want[a.addr>>3] = (want.exists(a.addr >> 3) ? want[a.addr>>3] : 64'd0) | a.operand;
          end
        end
        if (a.load) begin
          int second = $urandom_range(0, second_max);
          bit read_first = chance(50);
          r_q.push_back('{a.engine, read_first ? now : now + second, a.r_error, old});
          b_q.push_back('{a.engine, read_first ? now + second : now, a.b_error, 64'd0});
        end else begin
          b_q.push_back('{a.engine, now, a.b_error, 64'd0});
        end
        atomics.delete(i);
        i--;
      end
    end
  endfunction

  function automatic int pick_response(ref resp_t q[$], input longint now,
                                       input bit [Engines-1:0] hold);
    int picks[$];
    foreach (q[i]) begin
      if (q[i].due <= now && !hold_all && !hold[q[i].engine]) picks.push_back(i);
    end
    if (picks.size() == 0) return -1;
    return picks[$urandom_range(0, picks.size()-1)];
  endfunction

  function automatic void drive_responses(longint now);
    int ri = pick_response(r_q, now, hold_r);
    int bi = pick_response(b_q, now, hold_b);
    eng_r_valid  = 1'b0;
    eng_r_engine = 4'($urandom());
    eng_r_data   = {$urandom(), $urandom(), $urandom(), $urandom()};
    eng_r_error  = 1'($urandom());
    eng_b_valid  = 1'b0;
    eng_b_engine = 4'($urandom());
    eng_b_error  = 1'($urandom());
    if (ri >= 0) begin
      eng_r_valid = 1'b1;
      eng_r_engine = 4'(r_q[ri].engine);
      eng_r_data[63:0] = r_q[ri].data;
      eng_r_error = r_q[ri].error;
      r_q.delete(ri);
    end
    if (bi >= 0) begin
      eng_b_valid  = 1'b1;
      eng_b_engine = 4'(b_q[bi].engine);
      eng_b_error  = b_q[bi].error;
      b_q.delete(bi);
    end
  endfunction

  // software: clear ON then exchange the pending words, and change SN, NV and
  // NDST with compare-and-swap
  function automatic void cpu_step(int d);
    longint ctrl = (longint'(pda[d]) << 6) | 64'd32;
    logic [63:0] now_ctrl = mem_read(ctrl);
    case (cpu[d].action)
      1: begin
        if (cpu[d].step == 0) begin
          mem[ctrl] = now_ctrl & ~64'd1;
        end else begin
          longint addr = (longint'(pda[d]) << 6) | longint'((cpu[d].step - 1) * 8);
          logic [63:0] bits = mem_read(addr);
          mem[addr] = 64'd0;
          got[addr>>3] = (got.exists(addr >> 3) ? got[addr>>3] : 64'd0) | bits;
        end
        cpu[d].step++;
        if (cpu[d].step > Words) cpu[d].action = 0;
      end
      2, 3: begin
        if (cpu[d].step == 0) begin
          cpu[d].snap = now_ctrl;
          cpu[d].step = 1;
        end else if (now_ctrl != cpu[d].snap) begin
          n_cas_fail++;
          cpu[d].step = 0;
        end else begin
          logic [63:0] next = now_ctrl;
          if (cpu[d].action == 2) begin
            next[1] = !now_ctrl[1];
          end else begin
            next[15:8]  = 8'($urandom());
            next[63:32] = {DestNotify, 20'(d), 8'($urandom())};
          end
          mem[ctrl]   = next;
          cpu[d].step = 0;
          // a cleared SN, or a move, means looking at ON on behalf of the vCPU
          if ((cpu[d].action == 2 && now_ctrl[1]) || cpu[d].action == 3) begin
            cpu[d].action = mem_read(ctrl) & 64'd1 ? 1 : 0;
          end else begin
            cpu[d].action = 0;
          end
        end
      end
      default: cpu[d].action = 0;
    endcase
  endfunction

  function automatic void drive_cpu();
    if (chance(cpu_rate)) begin
      int d = $urandom_range(0, Descs - 1);
      if (cpu[d].action == 0) begin
        cpu[d].action = $urandom_range(1, 3);
        cpu[d].step   = 0;
      end
    end
    for (int d = 0; d < Descs; d++) begin
      if (cpu[d].action != 0 && chance(50)) cpu_step(d);
    end
  endfunction

  // lookup pipeline from cycle 0 to cycle 4, entered under post_space
  function automatic void drive_cache();
    op_t op;
    for (int s = 4; s > 0; s--) pipe[s] = pipe[s-1];
    pipe[0] = no_op();
    if (post_space) begin
      if (inject_q.size() != 0) begin
        pipe[0] = inject_q.pop_front();
      end else if (stimulus_on && chance(result_rate)) begin
        pipe[0] = random_op();
      end
    end
    if (stimulus_on && chance(flip_rate)) cur_epoch = !cur_epoch;
    pipe[0].epoch = cur_epoch;
    op = pipe[4];
    dq_valid = (op.kind == OpMessage);
    dq_dest = op.kind == OpMessage ? op.dest : 32'($urandom());
    dq_vector = op.vector;
    dq_kind = op.mkind;
    dq_epoch = op.epoch;
    pb_valid = (op.kind == OpPost);
    pb_word = op.kind == OpPost ? 49'(op.word) : {17'($urandom()), $urandom()};
    pb_bit = op.bitn;
    pb_urgent = op.urgent;
    pb_epoch = op.epoch;
    pb_rid = op.rid;
    pb_handle = op.handle;
  endfunction

  function automatic void drive_own();
    if (own_valid && !own_done) return;
    own_done  = 1'b0;
    own_valid = 1'b0;
    if (stimulus_on && chance(own_rate)) begin
      msg_t m;
      m.dest = {DestOwn, 28'(own_seq)};
      own_seq++;
      m.vector = 8'($urandom());
      m.kind   = 2'($urandom_range(0, 2));
      m.epoch  = 1'b0;
      own_model.push_back(m);
      own_valid  = 1'b1;
      own_dest   = m.dest;
      own_vector = m.vector;
      own_kind   = m.kind;
    end
  endfunction

  function automatic void drive_idle();
    op_t op = no_op();
    for (int s = 0; s < 5; s++) pipe[s] = op;
    dq_valid = 1'b0;
    pb_valid = 1'b0;
    own_valid = 1'b0;
    eng_r_valid = 1'b0;
    eng_b_valid = 1'b0;
    eng_aw_ready = 1'b0;
    m_int_ready = 1'b0;
  endfunction

  // cycle process
  int reset_left = 4;
  bit was_reset = 1'b1;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    for (int d = 0; d < Descs; d++) begin
      pda[d] = {14'($urandom()), $urandom()} ^ 46'(d);
      cpu[d] = '{0, 0, 64'd0};
    end
    reset_model();
    drive_idle();
    forever begin
      @(posedge clk);
      cyc++;
      if (cyc > CycleLimit) $fatal(1, "tb_irm_post: watchdog");
      if (rst_n) begin
        monitor();
      end else begin
        reset_model();
      end
      @(negedge clk);
      if (reset_len > 0) begin
        reset_left = reset_len;
        reset_len  = 0;
        n_resets++;
      end
      if (reset_left > 0) begin
        reset_left--;
        rst_n = 1'b0;
        was_reset = 1'b1;
        drive_idle();
        drive_cpu();
        continue;
      end
      rst_n = 1'b1;
      drive_cpu();
      exec_atomics(cyc + 1);
      drive_responses(cyc + 1);
      eng_aw_ready = chance(aw_ready_rate);
      m_int_ready  = chance(int_ready_rate);
      drive_own();
      drive_cache();
      if (was_reset && inject_after_reset) begin
        automatic op_t op = post_op(0, $urandom_range(0, 255), 1'b0);
        pb_valid  = 1'b1;
        pb_word   = 49'(op.word);
        pb_bit    = op.bitn;
        pb_urgent = 1'b0;
        pb_epoch  = cur_epoch;
        pb_rid    = op.rid;
        pb_handle = op.handle;
        dq_valid  = 1'b0;
        inject_after_reset = 1'b0;
      end
      was_reset = 1'b0;
    end
  end

  // the test sequence acts just after the monitor of each edge
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
    #0.1;
  endtask

  function automatic bit drained();
    return live_count() == 0 && note_count == 0 && fault_exp.size() == 0 && dq_model.size() == 0 &&
        own_model.size() == 0 && atomics.size() == 0 && r_q.size() == 0 && b_q.size() == 0 &&
        inject_q.size() == 0 && post_busy == 2'b00 && !own_valid;
  endfunction

  task automatic quiesce();
    int waited = 0;
    stimulus_on = 1'b0;
    hold_all = 1'b0;
    hold_r = '0;
    hold_b = '0;
    while (!drained() || !pipe_empty()) begin
      wait_cycles(1);
      waited++;
      if (waited > DrainLimit) begin
        fail($sformatf(
             "no drain: %0d postings, %0d notifications, %0d faults, %0d messages",
             live_count(),
             note_count,
             fault_exp.size(),
             dq_model.size()
             ));
        $fatal(1, "tb_irm_post: hang");
      end
    end
    wait_cycles(10);
    posts.delete();
  endtask

  function automatic bit pipe_empty();
    for (int s = 0; s < 5; s++) if (pipe[s].kind != OpNone) return 1'b0;
    return 1'b1;
  endfunction

  task automatic set_ctrl(int d, bit on, bit sn);
    longint ctrl = (longint'(pda[d]) << 6) | 64'd32;
    mem[ctrl] = {DestNotify, 20'(d), 8'(d), 16'h0, 8'(8'h40 + d), 6'd0, sn, on};
  endtask

  task automatic post_now(int d, int vector, bit urgent);
    inject_q.push_back(post_op(d, vector, urgent));
  endtask

  task automatic wait_inject();
    while (inject_q.size() != 0 || !pipe_empty()) wait_cycles(1);
    wait_cycles(1);
  endtask

  task automatic expect_notes(int start, int want_notes, string what);
    checks++;
    if (n_notes - start != want_notes) begin
      fail($sformatf("%s: %0d notifications, expected %0d", what, n_notes - start, want_notes));
    end
  endtask

  // one posting on a quiet descriptor with a given control word
  task automatic rule_case(int d, bit on, bit sn, bit urgent, int want_notes);
    int start = n_notes;
    set_ctrl(d, on, sn);
    post_now(d, $urandom_range(0, 255), urgent);
    quiesce();
    expect_notes(start, want_notes, $sformatf("ON %0d SN %0d urgent %0d", on, sn, urgent));
  endtask

  task automatic test_messages();
    int start = n_present;
    aw_ready_rate = 100;
    int_ready_rate = 100;
    post_share = 0;
    own_rate = 0;
    result_rate = 30;
    stimulus_on = 1'b1;
    wait_cycles(400);
    quiesce();
    checks++;
    if (n_present - start < 20) fail("too few messages checked for cycle-5 presentation");
    post_share = 50;
    own_rate = 5;
    result_rate = 60;
  endtask

  task automatic test_rule();
    cpu_rate = 0;
    int_ready_rate = 100;
    rule_case(0, 1'b0, 1'b0, 1'b0, 1);
    rule_case(0, 1'b1, 1'b0, 1'b0, 0);
    rule_case(0, 1'b0, 1'b1, 1'b0, 0);
    rule_case(0, 1'b1, 1'b1, 1'b0, 0);
    rule_case(1, 1'b0, 1'b0, 1'b1, 1);
    rule_case(1, 1'b1, 1'b0, 1'b1, 0);
    rule_case(1, 1'b0, 1'b1, 1'b1, 1);
    rule_case(1, 1'b1, 1'b1, 1'b1, 1);
  endtask

  // a non-urgent posting under SN, then an urgent one merged into it
  task automatic test_urgent_merge();
    int start = n_notes;
    int merged = n_urgent_merged_sn;
    set_ctrl(2, 1'b1, 1'b1);
    aw_ready_rate = 0;
    post_now(2, 5, 1'b0);
    wait_inject();
    wait_cycles(3);
    post_now(2, 9, 1'b1);
    wait_inject();
    aw_ready_rate = 100;
    quiesce();
    expect_notes(start, 1, "urgent merged under SN");
    checks++;
    if (n_urgent_merged_sn != merged + 1) fail("urgent merge not seen by the model");
    // urgent then non-urgent with ON set and SN clear sends nothing
    start = n_notes;
    set_ctrl(2, 1'b1, 1'b0);
    aw_ready_rate = 0;
    post_now(2, 5, 1'b1);
    post_now(2, 6, 1'b0);
    wait_inject();
    aw_ready_rate = 100;
    quiesce();
    expect_notes(start, 0, "urgent with SN clear and ON set");
  endtask

  task automatic test_errors();
    int start = n_faults;
    int notes = n_notes;
    longint pend = word_of(3, 1) << 3;
    longint ctrl = (longint'(pda[3]) << 6) | 64'd32;
    int stores = n_stores;
    int loads = n_loads;
    set_ctrl(3, 1'b0, 1'b0);
    // a store error, and no load after it
    err_mode[pend] = ErrWrite;
    post_now(3, 64 + 7, 1'b0);
    quiesce();
    checks++;
    if (n_faults != start + 1 || n_loads != loads || n_stores != stores + 1) begin
      fail("store error did not end the posting with one fault");
    end
    err_mode.delete(pend);
    // load errors on the read beat, the write response, or both
    for (int mode = ErrRead; mode <= ErrBoth; mode++) begin
      start = n_faults;
      set_ctrl(3, 1'b0, 1'b0);
      err_mode[ctrl] = mode;
      post_now(3, 3, 1'b0);
      quiesce();
      checks++;
      if (n_faults != start + 1) fail($sformatf("load error mode %0d gave no fault", mode));
    end
    err_mode.delete(ctrl);
    expect_notes(notes, 0, "error postings");
  endtask

  // two engines that fail their loads in one cycle, on the two channels
  task automatic test_two_faults();
    longint ctrl_a = (longint'(pda[4]) << 6) | 64'd32;
    longint ctrl_b = (longint'(pda[5]) << 6) | 64'd32;
    int start = n_both_faults;
    int faults = n_faults;
    int ea;
    int eb;
    err_mode[ctrl_a] = ErrWrite;
    err_mode[ctrl_b] = ErrRead;
    lat_short = 1;
    long_rate = 0;
    second_max = 0;
    hold_r = '1;
    hold_b = '1;
    post_now(4, 1, 1'b0);
    post_now(5, 1, 1'b0);
    wait_inject();
    // let the stores through, then hold both loads
    while (!(posts.size() == 2 && posts[next_id-1].engine >= 0 && posts[next_id-2].engine >= 0)) begin
      wait_cycles(1);
    end
    ea = posts[next_id-2].engine;
    eb = posts[next_id-1].engine;
    hold_b[ea] = 1'b0;
    hold_b[eb] = 1'b0;
    while (!(posts[next_id-2].state == Loading && posts[next_id-1].state == Loading)) begin
      hold_b[ea] = posts[next_id-2].state == Loading;
      hold_b[eb] = posts[next_id-1].state == Loading;
      wait_cycles(1);
    end
    hold_b[ea] = 1'b1;
    hold_b[eb] = 1'b1;
    wait_cycles(20);
    // read beat of A and write response of B first, then the two errors together
    hold_r[ea] = 1'b0;
    hold_b[eb] = 1'b0;
    wait_cycles(1);
    hold_r[ea] = 1'b1;
    hold_b[eb] = 1'b1;
    wait_cycles(5);
    hold_b[ea] = 1'b0;
    hold_r[eb] = 1'b0;
    quiesce();
    checks++;
    $display("two faults: engines %0d %0d, both %0d -> %0d, faults %0d -> %0d", ea, eb, start,
             n_both_faults, faults, n_faults);
    if (n_both_faults != start + 1 || n_faults != faults + 2) begin
      fail("two faults in one cycle not both reported");
    end
    err_mode.delete(ctrl_a);
    err_mode.delete(ctrl_b);
    lat_short  = 30;
    long_rate  = 10;
    second_max = 12;
  endtask

  // with every engine held, each freed engine takes the oldest eligible
  // posting, and entry indices are scrambled so that age and index differ
  task automatic test_oldest();
    longint order[$];
    lat_short = 5;
    long_rate = 0;
    hold_all  = 1'b1;
    for (int d = 0; d < Descs; d++) set_ctrl(d, 1'b1, 1'b0);
    // sixteen words into the sixteen engines
    for (int i = 0; i < Engines; i++) post_now(i % Descs, (i / Descs) * 64, 1'b0);
    wait_inject();
    while (n_stores_live() < Engines) wait_cycles(1);
    store_log.delete();
    // a follower of a held word, a new word, another follower, another word
    post_one(1, 1);
    post_one(0, 2 * 64);
    post_one(2, 1);
    post_one(1, 2 * 64);
    release_engine(engine_of(word_of(1, 0)));
    // the follower left the lowest entry, and the youngest posting takes it
    post_one(2, 2 * 64);
    wait_cycles(20);
    release_engine(engine_of(word_of(3, 0)));
    release_engine(engine_of(word_of(4, 0)));
    release_engine(engine_of(word_of(2, 0)));
    order = '{word_of(1, 0), word_of(0, 2), word_of(1, 2), word_of(2, 0), word_of(2, 2)};
    hold_all = 1'b0;
    quiesce();
    checks++;
    if (store_log.size() != order.size()) begin
      fail($sformatf("%0d stores after the releases, expected %0d", store_log.size(), order.size()
           ));
    end else begin
      foreach (order[i]) begin
        if (store_log[i] != order[i]) begin
          fail($sformatf("take %0d on word %h, oldest eligible is %h", i, store_log[i], order[i]));
        end
      end
    end
    lat_short = 30;
    long_rate = 10;
  endtask

  task automatic post_one(int d, int vector);
    post_now(d, vector, 1'b0);
    wait_inject();
    wait_cycles(2);
  endtask

  function automatic int engine_of(longint word);
    for (int e = 0; e < Engines; e++) begin
      if (!eng_freed[e] && posts[eng_post[e]].word == word) return e;
    end
    fail($sformatf("no engine holds word %h", word));
    return 0;
  endfunction

  function automatic int n_stores_live();
    int n = 0;
    foreach (posts[id]) if (posts[id].state == Storing) n++;
    return n;
  endfunction

  // let one engine finish its posting while the others stay held
  task automatic release_engine(int e);
    int id = eng_post[e];
    int stores = store_log.size();
    hold_all = 1'b0;
    hold_r = '1;
    hold_b = '1;
    hold_r[e] = 1'b0;
    hold_b[e] = 1'b0;
    while (posts.exists(id)) wait_cycles(1);
    while (store_log.size() == stores) wait_cycles(1);
    hold_all = 1'b1;
    hold_r   = '0;
    hold_b   = '0;
    wait_cycles(5);
  endtask

  // one vector every cycle holds one engine and one waiting posting
  task automatic test_storm();
    int low = n_space_low;
    int stores = n_stores;
    int pbs = n_pbs;
    flip_rate = 0;
    aw_ready_rate = 100;
    set_ctrl(6, 1'b0, 1'b0);
    storm_watch = 1'b1;
    lat_short   = 100;
    long_rate   = 0;
    for (int i = 0; i < 3000; i++) post_now(6, 77, i % 50 == 0);
    wait_inject();
    quiesce();
    storm_watch = 1'b0;
    checks++;
    if (n_space_low != low) fail("post_space dropped during a storm on one vector");
    checks++;
    if (n_stores - stores > (n_pbs - pbs) / 20) begin
      fail($sformatf("storm of %0d interrupts took %0d postings", n_pbs - pbs, n_stores - stores));
    end
    flip_rate = 2;
    lat_short = 30;
    long_rate = 10;
  endtask

  // sixteen held words and their followers fill the buffer
  task automatic test_full();
    int low = n_space_low;
    hold_all  = 1'b1;
    flip_rate = 0;
    for (int i = 0; i < 2 * Engines; i++)
      post_now((i % Engines) % Descs, ((i % Engines) / Descs) * 64 + i / Engines, 1'b0);
    wait_cycles(100);
    checks++;
    if (n_space_low == low || post_space) fail("post_space stays high with the buffer full");
    hold_all = 1'b0;
    quiesce();
    flip_rate = 2;
  endtask

  task automatic random_phase(int cycles, string name);
    $display("tb_irm_post: phase %s", name);
    stimulus_on = 1'b1;
    wait_cycles(cycles);
    quiesce();
  endtask

  task automatic final_drain();
    for (int d = 0; d < Descs; d++) begin
      cpu[d].action = 1;
      cpu[d].step   = 0;
      while (cpu[d].action != 0) cpu_step(d);
    end
    foreach (want[w]) begin
      logic [63:0] seen = got.exists(w) ? got[w] : 64'd0;
      checks++;
      if (seen != want[w])
        fail($sformatf("word %h: posted %h, software found %h", w, want[w], seen));
    end
    foreach (got[w]) begin
      if (!want.exists(w) && got[w] != 64'd0) fail($sformatf("word %h: bits never posted", w));
    end
  endtask

  initial begin
    wait (rst_n);
    wait_cycles(5);

    $display("tb_irm_post: directed");
    $display("tb_irm_post: test_messages at cycle %0d", cyc);
    test_messages();
    $display("tb_irm_post: test_rule at cycle %0d", cyc);
    test_rule();
    $display("tb_irm_post: test_urgent_merge at cycle %0d", cyc);
    test_urgent_merge();
    $display("tb_irm_post: test_errors at cycle %0d", cyc);
    test_errors();
    $display("tb_irm_post: test_two_faults at cycle %0d", cyc);
    test_two_faults();
    $display("tb_irm_post: test_oldest at cycle %0d", cyc);
    test_oldest();
    $display("tb_irm_post: test_storm at cycle %0d", cyc);
    test_storm();
    $display("tb_irm_post: test_full at cycle %0d", cyc);
    test_full();

    // random traffic, with software on the descriptors
    for (int d = 0; d < Descs; d++) begin
      set_ctrl(d, 1'b0, 1'b0);
      for (int k = 0; k < Words; k++) begin
        if (chance(25)) err_mode[word_of(d, k)<<3] = ErrRandom;
      end
      if (chance(40)) err_mode[(longint'(pda[d])<<6)|64'd32] = ErrRandom;
    end
    cpu_rate = 3;
    aw_ready_rate = 70;
    int_ready_rate = 70;
    random_phase(20000, "mixed");

    vector_pool = 8;
    desc_pool   = 3;
    urgent_rate = 30;
    random_phase(10000, "merges");

    vector_pool = 256;
    desc_pool   = Descs;
    long_rate   = 60;
    result_rate = 90;
    random_phase(20000, "slow memory");

    long_rate = 10;
    int_ready_rate = 15;
    own_rate = 20;
    random_phase(10000, "port backpressure");

    // reset in mid-traffic, and a posting in the first cycle after it
    int_ready_rate = 70;
    own_rate = 5;
    stimulus_on = 1'b1;
    for (int r = 0; r < 3; r++) begin
      wait_cycles(1500 + 500 * r);
      inject_after_reset = 1'b1;
      reset_len = 1 + 2 * r;
      wait_cycles(10);
    end
    random_phase(5000, "after reset");

    final_drain();

    $display(
        "tb_irm_post: %0d messages, %0d own, %0d interrupts posted into %0d postings (%0d merges)",
        n_msgs, n_own, n_pbs, n_postings, n_merges);
    $display(
        "tb_irm_post: %0d stores, %0d loads, %0d notifications, %0d faults, %0d resets, %0d failed swaps",
        n_stores, n_loads, n_notes, n_faults, n_resets, n_cas_fail);
    $display(
        "tb_irm_post: read first %0d, write first %0d, urgent under SN %0d (merged %0d), two ends in a cycle %0d",
        n_read_first, n_write_first, n_urgent_sn, n_urgent_merged_sn, n_same_cycle_end);
    if (n_read_first == 0 || n_write_first == 0 || n_urgent_merged_sn == 0 || n_same_cycle_end == 0 ||
        n_both_faults == 0 || n_resets == 0) begin
      fail("a corner was never reached");
    end
    $display("tb_irm_post: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED post");
      $display("1 passed, 0 failed");
      $finish;
    end else begin
      $display("0 passed, 1 failed");
      $fatal(1, "tb_irm_post: failed");
    end
  end

endmodule
