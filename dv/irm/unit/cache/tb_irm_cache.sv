`include "sk_irm_defs.vh"

module tb_irm_cache;

  localparam int SLOTS = `IRM_SLOTS;
  localparam int FETCHES = `IRM_FETCHES;
  localparam int ERROR_LIMIT = 10;
  localparam int STALL_LIMIT = 20000;
  localparam int CYCLE_LIMIT = 3000000;
  localparam logic [39:0] BASE_A = 40'h00_0004_2001;
  localparam logic [39:0] BASE_B = 40'h0F_FFFF_FF00;
  localparam logic [39:0] BASE_OLD = 40'h00_0300_0000;
  localparam logic [39:0] BASE_NEW = 40'h00_0300_0100;
  localparam logic [3:0] SIZE_FULL = 4'd15;

  // fault codes of the specification
  localparam int HANDLE_RANGE = 3;
  localparam int NOT_PRESENT = 4;
  localparam int RESERVED = 5;
  localparam int SOURCE = 6;
  localparam int TABLE_READ = 7;

  // slot states of the interrupt-slot model
  localparam int SLOT_FREE = 0;
  localparam int SLOT_PIPE = 1;
  localparam int SLOT_WAIT = 2;
  localparam int SLOT_PARK = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int cyc = 0;
  int errors = 0;
  int unsigned seed = 1;

  always #1 clk = ~clk;

  // ports
  logic p1_valid;
  logic [`IRM_OP_W-1:0] p1_op;
  logic [`IRM_SLOT_W-1:0] p1_slot;
  logic [`IRM_FETCH_W-1:0] p1_fetch;
  logic [15:0] p1_rid;
  logic [15:0] p1_handle;
  logic [`IRM_SET_W-1:0] p1_set;
  logic [31:0] p1_addr;
  logic [31:0] p1_data;
  logic [7:0] p1_code;
  logic [4:0] p1_count;
  logic p1_kill;
  logic p1_epoch;
  logic alloc_ok;
  logic req_valid;
  logic req_ready;
  logic [`IRM_OP_W-1:0] req_op;
  logic [`IRM_FETCH_W-1:0] req_fetch;
  logic [`IRM_SLOT_W-1:0] req_slot;
  logic fetch_free;
  logic p4_valid;
  logic [`IRM_RES_W-1:0] p4_result;
  logic [`IRM_SLOT_W-1:0] p4_slot;
  logic p4_replay;
  logic [7:0] p4_code;
  logic [15:0] p4_rid;
  logic [15:0] p4_handle;
  logic [1:0] cache_busy;
  logic dq_valid;
  logic [31:0] dq_dest;
  logic [7:0] dq_vector;
  logic [1:0] dq_kind;
  logic dq_epoch;
  logic pb_valid;
  logic [48:0] pb_word;
  logic [5:0] pb_bit;
  logic pb_urgent;
  logic pb_epoch;
  logic [15:0] pb_rid;
  logic [15:0] pb_handle;
  logic pf_valid;
  logic [7:0] pf_code;
  logic [15:0] pf_rid;
  logic [15:0] pf_handle;
  logic [63:0] pf_info;
  logic fetch_ar_valid;
  logic fetch_ar_ready;
  logic [`IRM_FETCH_W-1:0] fetch_ar_engine;
  logic [51:0] fetch_ar_addr;
  logic fetch_r_valid;
  logic [`IRM_FETCH_W-1:0] fetch_r_engine;
  logic [127:0] fetch_r_data;
  logic fetch_r_error;
  logic [39:0] cfg_table_base;
  logic [3:0] cfg_table_size;

  sk_irm_cache u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .p1_valid       (p1_valid),
      .p1_op          (p1_op),
      .p1_slot        (p1_slot),
      .p1_fetch       (p1_fetch),
      .p1_rid         (p1_rid),
      .p1_handle      (p1_handle),
      .p1_set         (p1_set),
      .p1_addr        (p1_addr),
      .p1_data        (p1_data),
      .p1_code        (p1_code),
      .p1_count       (p1_count),
      .p1_kill        (p1_kill),
      .p1_epoch       (p1_epoch),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_op         (req_op),
      .req_fetch      (req_fetch),
      .req_slot       (req_slot),
      .fetch_free     (fetch_free),
      .alloc_ok       (alloc_ok),
      .p4_valid       (p4_valid),
      .p4_result      (p4_result),
      .p4_slot        (p4_slot),
      .p4_replay      (p4_replay),
      .p4_code        (p4_code),
      .p4_rid         (p4_rid),
      .p4_handle      (p4_handle),
      .cache_busy     (cache_busy),
      .dq_valid       (dq_valid),
      .dq_dest        (dq_dest),
      .dq_vector      (dq_vector),
      .dq_kind        (dq_kind),
      .dq_epoch       (dq_epoch),
      .pb_valid       (pb_valid),
      .pb_word        (pb_word),
      .pb_bit         (pb_bit),
      .pb_urgent      (pb_urgent),
      .pb_epoch       (pb_epoch),
      .pb_rid         (pb_rid),
      .pb_handle      (pb_handle),
      .pf_valid       (pf_valid),
      .pf_code        (pf_code),
      .pf_rid         (pf_rid),
      .pf_handle      (pf_handle),
      .pf_info        (pf_info),
      .fetch_ar_valid (fetch_ar_valid),
      .fetch_ar_ready (fetch_ar_ready),
      .fetch_ar_engine(fetch_ar_engine),
      .fetch_ar_addr  (fetch_ar_addr),
      .fetch_r_valid  (fetch_r_valid),
      .fetch_r_engine (fetch_r_engine),
      .fetch_r_data   (fetch_r_data),
      .fetch_r_error  (fetch_r_error),
      .cfg_table_base (cfg_table_base),
      .cfg_table_size (cfg_table_size)
  );

  function automatic void fail(input string msg);
    errors++;
    $error("cycle %0d: %s", cyc, msg);
    if (errors >= ERROR_LIMIT) $fatal(1, "tb_irm_cache: stopped after %0d errors", errors);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99, 0) < percent;
  endfunction

  // entries and their expected use, from the specification

  typedef struct {
    int          result;
    int          code;
    logic [31:0] dest;
    logic [7:0]  vector;
    logic [1:0]  kind;
    logic [48:0] word;
    logic [5:0]  bitpos;
    logic        urgent;
  } outcome_t;

  function automatic logic [127:0] remap_entry(input logic [15:0] sid, input int sq,
                                               input logic [7:0] vector, input int kind,
                                               input logic [31:0] dest);
    logic [127:0] e = '0;
    e[0] = 1'b1;
    e[1] = 1'b0;
    e[3:2] = sq[1:0];
    e[31:16] = sid;
    e[39:32] = vector;
    e[41:40] = kind[1:0];
    e[95:64] = dest;
    return e;
  endfunction

  function automatic logic [127:0] posted_entry(input logic [15:0] sid, input int sq,
                                                input logic [7:0] vector, input logic urgent,
                                                input logic [45:0] pda);
    logic [127:0] e = '0;
    e[0] = 1'b1;
    e[1] = 1'b1;
    e[3:2] = sq[1:0];
    e[31:16] = sid;
    e[39:32] = vector;
    e[40] = urgent;
    e[115:70] = pda;
    return e;
  endfunction

  function automatic logic [127:0] reserved_bits(input logic posted);
    logic [127:0] r = '0;
    r[15:4]  = '1;
    r[63:42] = '1;
    if (posted) begin
      r[41] = 1'b1;
      r[69:64] = '1;
      r[127:116] = '1;
    end else begin
      r[127:96] = '1;
    end
    return r;
  endfunction

  function automatic outcome_t entry_outcome(input logic [127:0] e, input logic [15:0] rid);
    outcome_t o;
    logic posted = e[1];
    logic [15:0] sid = e[31:16];
    int sq = e[3:2];
    bit source_ok;
    o = '{
        result: `IRM_RES_FAULT,
        code: 0,
        dest: '0,
        vector: '0,
        kind: '0,
        word: '0,
        bitpos: '0,
        urgent: 1'b0
    };
    case (sq)
      0: source_ok = rid == sid;
      1: source_ok = rid[15:3] == sid[15:3];
      2: source_ok = rid[15:8] == sid[15:8];
      default: source_ok = 1'b0;
    endcase
    if (!e[0]) begin
      o.code = NOT_PRESENT;
    end else if ((e & reserved_bits(
            posted
        )) != '0 || sq == 3 || (!posted && e[41:40] == 2'd3)) begin
      o.code = RESERVED;
    end else if (!source_ok) begin
      o.code = SOURCE;
    end else if (!posted) begin
      o.result = `IRM_RES_REMAP;
      o.dest   = e[95:64];
      o.vector = e[39:32];
      o.kind   = e[41:40];
    end else begin
      o.result = `IRM_RES_POST;
      o.word   = {e[115:70], 1'b0, e[39:38]};
      o.bitpos = e[37:32];
      o.urgent = e[40];
      o.vector = e[39:32];
    end
    return o;
  endfunction

  function automatic outcome_t compat_outcome(input logic [31:0] addr, input logic [31:0] data);
    outcome_t o;
    o = '{
        result: `IRM_RES_REMAP,
        code: 0,
        dest: {24'd0, addr[19:12]},
        vector: data[7:0],
        kind: 2'd0,
        word: '0,
        bitpos: '0,
        urgent: 1'b0
    };
    if (data[10:8] == 3'd1) o.kind = 2'd1;
    if (data[10:8] == 3'd4) o.kind = 2'd2;
    return o;
  endfunction

  function automatic outcome_t fault_outcome(input int code);
    outcome_t o;
    o = '{
        result: `IRM_RES_FAULT,
        code: code,
        dest: '0,
        vector: '0,
        kind: '0,
        word: '0,
        bitpos: '0,
        urgent: 1'b0
    };
    return o;
  endfunction

  // memory: the table, its history since the start, and read errors

  logic [127:0] mem[int];
  bit mem_err[int];
  bit mem_hold[int];
  typedef logic [127:0] value_q_t[$];
  typedef int cycle_q_t[$];
  value_q_t hist_value[int];
  cycle_q_t hist_cycle[int];
  int reads_of[int];
  logic [51:0] read_addr_of[int];
  logic [39:0] base_now = BASE_A;

  task automatic write_entry(input logic [15:0] h, input logic [127:0] e);
    mem[h] = e;
    hist_value[h].push_back(e);
    hist_cycle[h].push_back(cyc);
  endtask

  function automatic logic [127:0] mem_value(input logic [15:0] h);
    if (mem.exists(h)) return mem[h];
    return '0;
  endfunction

  function automatic bit mem_error(input logic [15:0] h);
    if (mem_err.exists(h)) return mem_err[h];
    return 1'b0;
  endfunction

  function automatic bit mem_held(input logic [15:0] h);
    if (mem_hold.exists(h)) return mem_hold[h];
    return 1'b0;
  endfunction

  function automatic int read_count(input logic [15:0] h);
    if (reads_of.exists(h)) return reads_of[h];
    return 0;
  endfunction

  // the table holds 2^(TABLE_SIZE+1) entries
  function automatic bit beyond_table(input logic [15:0] h);
    return (32'(h) >> (cfg_table_size + 1)) != 0;
  endfunction

  // invalidations in the order they reached cycle 1

  typedef struct {
    int          cycle;
    logic [15:0] base;
    int          count;
  } inv_t;

  inv_t inv_log[$];

  function automatic bit inv_covers(input inv_t v, input logic [15:0] h);
    if (v.count >= 16) return 1'b1;
    return (h >> v.count) == (v.base >> v.count);
  endfunction

  function automatic int last_inv_before(input logic [15:0] h, input int t);
    for (int i = inv_log.size() - 1; i >= 0; i--) begin
      if (inv_log[i].cycle < t && inv_covers(inv_log[i], h)) return inv_log[i].cycle;
    end
    return -1;
  endfunction

  function automatic bit inv_since(input logic [15:0] h, input int t);
    for (int i = inv_log.size() - 1; i >= 0 && inv_log[i].cycle >= t; i--) begin
      if (inv_covers(inv_log[i], h)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // values an interrupt at cycle 1 in cycle t may use: the one current at the
  // last invalidation of its handle before t, and every later one
  task automatic allowed_window(input logic [15:0] h, input int t, output int lo, output int hi);
    int last = last_inv_before(h, t);
    lo = 0;
    hi = -1;
    if (!hist_cycle.exists(h)) return;
    hi = hist_cycle[h].size() - 1;
    for (int k = hi; k >= 0; k--) begin
      if (hist_cycle[h][k] <= last) begin
        lo = k;
        break;
      end
    end
  endtask

  // slots and interrupts, as the slot unit keeps them

  typedef struct {
    int          id;
    int          op;
    logic [15:0] rid;
    logic [15:0] handle;
    logic [31:0] addr;
    logic [31:0] data;
    logic [7:0]  code;
    bit          kill;
  } msi_t;

  int slot_state[SLOTS];
  msi_t slot_msi[SLOTS];
  msi_t new_q[$];
  int next_id = 0;

  // per interrupt: final result, first result a hit, misses, bounces, parks
  int res_final[int];
  int res_code[int];
  logic [31:0] res_dest[int];
  bit res_hit[int];
  int res_misses[int];
  int res_bounces[int];
  int res_parks[int];
  bit res_dropped[int];
  bit res_lost[int];
  int seen_results[int];
  int done_count = 0;
  int lost_count = 0;
  int dropped_count = 0;

  // engines as seen at the memory port
  logic [15:0] eng_handle[FETCHES];
  bit eng_known[FETCHES];
  bit eng_stale[FETCHES];
  bit eng_out[FETCHES];
  logic [127:0] eng_data[FETCHES];
  bit eng_err[FETCHES];
  bit eng_range[FETCHES];
  bit eng_has[FETCHES];

  typedef struct {
    int           engine;
    logic [15:0]  handle;
    int           due;
    bit           sampled;
    logic [127:0] data;
    bit           err;
  } read_t;

  read_t reads[$];
  int lat_min = 1;
  int lat_max = 60;
  int sample_issue_pct = 50;
  int ar_ready_pct = 80;
  int r_pct = 70;

  // operation in cycle 1, chosen by the driver and checked three cycles later

  typedef struct {
    bit           valid;
    int           op;
    bit           live;
    int           slot;
    int           id;
    int           fetch;
    logic [15:0]  rid;
    logic [15:0]  handle;
    logic [31:0]  addr;
    logic [31:0]  data;
    logic [7:0]   code;
    int           count;
    logic         epoch;
    int           lo;
    int           hi;
    bit           bounce;
    logic [127:0] entry;
    bit           err;
    bit           relook;
    bit           range;
  } op_t;

  op_t cur_op;
  op_t pipe[3];
  op_t force_q[$];
  op_t grant_op;
  bit grant_pending = 1'b0;
  logic epoch = 1'b0;
  bit fetch_free_seen = 1'b0;

  // driver knobs
  int req_ready_pct = 70;
  int relookup_pct = 60;
  int kill_pct = 0;
  bit fills_only = 1'b0;
  bit inv_before_replay = 1'b0;
  logic [15:0] inv_before_replay_handle;
  int inv_before_replay_done = 0;
  bit kill_next_replay = 1'b0;
  int stat_bounce = 0;
  int stat_park = 0;
  int stat_hit = 0;
  int stat_miss = 0;
  int stat_stale_beat = 0;
  int last_progress = 0;

  function automatic op_t idle_op();
    op_t o;
    o = '{
        valid: 1'b0,
        op: 0,
        live: 1'b0,
        slot: 0,
        id: -1,
        fetch: 0,
        rid: '0,
        handle: '0,
        addr: '0,
        data: '0,
        code: '0,
        count: 0,
        epoch: 1'b0,
        lo: 0,
        hi: -1,
        bounce: 1'b0,
        entry: '0,
        err: 1'b0,
        relook: 1'b0,
        range: 1'b0
    };
    return o;
  endfunction

  function automatic int free_slot();
    int start = $urandom_range(SLOTS - 1, 0);
    for (int i = 0; i < SLOTS; i++) begin
      int s = (start + i) % SLOTS;
      if (slot_state[s] == SLOT_FREE) return s;
    end
    return -1;
  endfunction

  function automatic int parked_slot();
    int start = $urandom_range(SLOTS - 1, 0);
    for (int i = 0; i < SLOTS; i++) begin
      int s = (start + i) % SLOTS;
      if (slot_state[s] == SLOT_PARK) return s;
    end
    return -1;
  endfunction

  function automatic op_t slot_op(input int s, input int op);
    op_t o = idle_op();
    o.valid = 1'b1;
    o.op = op;
    o.slot = s;
    o.id = slot_msi[s].id;
    o.rid = slot_msi[s].rid;
    o.handle = slot_msi[s].handle;
    o.addr = slot_msi[s].addr;
    o.data = slot_msi[s].data;
    o.code = slot_msi[s].code;
    return o;
  endfunction

  // fields of an idle cycle carry noise
  task automatic drive_op(input op_t o);
    p1_valid = o.valid;
    if (o.valid) begin
      p1_op     = o.op[2:0];
      p1_slot   = 5'(o.slot);
      p1_fetch  = 3'(o.fetch);
      p1_rid    = o.rid;
      p1_handle = o.handle;
      p1_set    = o.op == `IRM_OP_LOOKUP ? set_of(o.handle) : `IRM_SET_W'($urandom());
      p1_addr   = o.addr;
      p1_data   = o.data;
      p1_code   = o.code;
      p1_count  = 5'(o.count);
      p1_kill   = !o.live;
      p1_epoch  = epoch;
    end else begin
      p1_op     = 3'($urandom());
      p1_slot   = 5'($urandom());
      p1_fetch  = 3'($urandom());
      p1_rid    = 16'($urandom());
      p1_handle = 16'($urandom());
      p1_set    = `IRM_SET_W'($urandom());
      p1_addr   = $urandom();
      p1_data   = $urandom();
      p1_code   = 8'($urandom());
      p1_count  = 5'($urandom());
      p1_kill   = 1'($urandom());
      p1_epoch  = 1'($urandom());
    end
  endtask

  // the slot unit lets a miss take an engine only when it is a re-lookup or
  // no slot is parked and no re-lookup is in the pipeline
  function automatic bit alloc_allowed(input op_t cycle1);
    bit hold = cycle1.valid && cycle1.relook;
    for (int s = 0; s < SLOTS; s++) if (slot_state[s] == SLOT_PARK) hold = 1'b1;
    for (int i = 0; i < 3; i++) if (pipe[i].valid && pipe[i].relook) hold = 1'b1;
    if (p4_valid && p4_result == `IRM_RES_PARK) hold = 1'b1;
    return (pipe[1].valid && pipe[1].relook) || !hold;
  endfunction

  // entry arbiter of the slot unit and the memory beats, driven between edges

  bit drive_seeded = 1'b0;

  always @(negedge clk) begin
    op_t o;
    int  due[$];
    int  k;
    int  p;
    int  s;
    if (!drive_seeded) begin
      void'($urandom(seed * 7 + 3));
      drive_seeded = 1'b1;
    end
    o = idle_op();
    req_ready = 1'b0;
    fetch_ar_ready = 1'b0;
    fetch_r_valid = 1'b0;
    fetch_r_engine = 3'($urandom());
    fetch_r_data = {$urandom(), $urandom(), $urandom(), $urandom()};
    fetch_r_error = 1'($urandom());
    if (rst_n) begin
      fetch_ar_ready = chance(ar_ready_pct);

      // beat of a due read, in any order between engines
      due.delete();
      foreach (reads[i]) begin
        if (reads[i].due <= cyc && !mem_held(reads[i].handle)) due.push_back(i);
      end
      if (due.size() > 0 && chance(r_pct)) begin
        k = due[$urandom_range(due.size()-1, 0)];
        fetch_r_valid = 1'b1;
        fetch_r_engine = 3'(reads[k].engine);
        fetch_r_data = reads[k].sampled ? reads[k].data : mem_value(reads[k].handle);
        fetch_r_error = reads[k].sampled ? reads[k].err : mem_error(reads[k].handle);
        reads.delete(k);
      end

      // cycle 1: a granted request, a command, a re-lookup, or a new interrupt
      p = -1;
      if (grant_pending) begin
        o = grant_op;
        grant_pending = 1'b0;
      end else if (inv_before_replay && req_valid && req_op == `IRM_OP_REPLAY &&
                   eng_known[req_fetch] && eng_handle[req_fetch] == inv_before_replay_handle) begin
        o = idle_op();
        o.valid = 1'b1;
        o.op = `IRM_OP_INV;
        o.handle = inv_before_replay_handle;
        o.count = 0;
        inv_before_replay = 1'b0;
        inv_before_replay_done++;
        req_ready = 1'b1;
      end else if (force_q.size() > 0) begin
        o = force_q.pop_front();
      end else begin
        if (fetch_free_seen && chance(relookup_pct)) p = parked_slot();
        if (p >= 0) begin
          slot_state[p] = SLOT_PIPE;
          o = slot_op(p, `IRM_OP_LOOKUP);
          o.live = !chance(kill_pct);
          o.relook = 1'b1;
        end else if (new_q.size() > 0) begin
          s = free_slot();
          if (s >= 0) begin
            slot_state[s] = SLOT_PIPE;
            slot_msi[s] = new_q.pop_front();
            o = slot_op(s, slot_msi[s].op);
            o.live = !slot_msi[s].kill;
          end
        end
      end
      if (o.valid && (o.op == `IRM_OP_FILL || o.op == `IRM_OP_INV || o.op == `IRM_OP_FLIP)) begin
        o.live = 1'b1;
      end
      if (o.valid && o.op == `IRM_OP_FILL) begin
        // the cache must take the fill's handle from its engine
        o.rid = 16'($urandom());
        o.handle = 16'($urandom());
      end
      if (!req_ready) begin
        req_ready = chance(req_ready_pct) &&
            !((fills_only || inv_before_replay) && req_op == `IRM_OP_REPLAY);
      end
    end
    if (!rst_n) o = idle_op();
    o.epoch = epoch;
    cur_op  = o;
    drive_op(o);
    alloc_ok = alloc_allowed(o);
  end

  // results at cycle 4

  function automatic bit outputs_match(input outcome_t o, input op_t op);
    if (p4_result != 3'(o.result)) return 1'b0;
    if (o.result == `IRM_RES_FAULT) begin
      return p4_code == 8'(o.code) && pf_valid && !dq_valid && !pb_valid && pf_code == 8'(o.code) &&
          pf_rid == op.rid && pf_handle == op.handle && pf_info == {op.data, op.addr};
    end
    if (p4_code != 8'd0 || pf_valid) return 1'b0;
    if (o.result == `IRM_RES_REMAP) begin
      return dq_valid && !pb_valid && dq_dest == o.dest && dq_vector == o.vector &&
          dq_kind == o.kind && dq_epoch == op.epoch;
    end
    return pb_valid && !dq_valid && pb_word == o.word && pb_bit == o.bitpos &&
        pb_urgent == o.urgent && pb_epoch == op.epoch && pb_rid == op.rid &&
        pb_handle == op.handle;
  endfunction

  function automatic string describe(input op_t op);
    return $sformatf(
        "op %0d slot %0d id %0d rid %h handle %h: got result %0d code %0d dq %0d/%h/%h/%0d pb %0d/%h/%0d/%0d pf %0d/%0d",
        op.op,
        op.slot,
        op.id,
        op.rid,
        op.handle,
        p4_result,
        p4_code,
        dq_valid,
        dq_dest,
        dq_vector,
        dq_kind,
        pb_valid,
        pb_word,
        pb_bit,
        pb_urgent,
        pf_valid,
        pf_code
    );
  endfunction

  task automatic finish_slot(input int s, input int result, input int code);
    int id = slot_msi[s].id;
    res_final[id] = result;
    res_code[id]  = code;
    res_dest[id]  = dq_dest;
    slot_state[s] = SLOT_FREE;
    done_count++;
  endtask

  task automatic check_result(input op_t op);
    outcome_t o;
    bit ok;
    int s = op.slot;
    if (!p4_valid) begin
      fail($sformatf("no result for op %0d slot %0d id %0d", op.op, op.slot, op.id));
      return;
    end
    if (p4_slot != 5'(s) || p4_rid != op.rid || p4_handle != op.handle ||
        p4_replay != (op.op == `IRM_OP_REPLAY)) begin
      fail($sformatf("result names the wrong interrupt: %s", describe(op)));
      return;
    end
    if (!seen_results.exists(op.id)) begin
      seen_results[op.id] = 0;
      res_hit[op.id] = op.op == `IRM_OP_LOOKUP && p4_result != `IRM_RES_MISS &&
          p4_result != `IRM_RES_PARK;
    end
    seen_results[op.id]++;
    case (op.op)
      `IRM_OP_PASS: begin
        o  = compat_outcome(op.addr, op.data);
        ok = outputs_match(o, op);
      end
      `IRM_OP_FAULT: begin
        o  = fault_outcome(op.code);
        ok = outputs_match(o, op);
      end
      `IRM_OP_REPLAY: begin
        if (op.bounce) begin
          ok = p4_result == `IRM_RES_MISS && !dq_valid && !pb_valid && !pf_valid && p4_code == 0;
        end else if (op.range) begin
          o  = fault_outcome(HANDLE_RANGE);
          ok = outputs_match(o, op);
        end else if (op.err) begin
          o  = fault_outcome(TABLE_READ);
          ok = outputs_match(o, op);
        end else begin
          o  = entry_outcome(op.entry, op.rid);
          ok = outputs_match(o, op);
        end
      end
      default: begin
        if (p4_result == `IRM_RES_MISS || p4_result == `IRM_RES_PARK) begin
          ok = !dq_valid && !pb_valid && !pf_valid && p4_code == 0;
        end else begin
          ok = 1'b0;
          for (int k = op.lo; k <= op.hi; k++) begin
            if (outputs_match(entry_outcome(hist_value[op.handle][k], op.rid), op)) ok = 1'b1;
          end
          if (op.hi < 0 && outputs_match(entry_outcome('0, op.rid), op)) ok = 1'b1;
          if (ok) stat_hit++;
        end
      end
    endcase
    if (!ok) begin
      fail($sformatf("unexpected result: %s", describe(op)));
    end
    if (slot_state[s] != SLOT_PIPE) begin
      fail($sformatf("result for slot %0d that is not in the pipeline", s));
    end
    case (p4_result)
      `IRM_RES_MISS: begin
        slot_state[s] = SLOT_WAIT;
        res_misses[op.id] = res_misses.exists(op.id) ? res_misses[op.id] + 1 : 1;
        if (op.op == `IRM_OP_REPLAY) begin
          res_bounces[op.id] = res_bounces.exists(op.id) ? res_bounces[op.id] + 1 : 1;
          stat_bounce++;
        end else begin
          stat_miss++;
        end
      end
      `IRM_RES_PARK: begin
        slot_state[s] = SLOT_PARK;
        res_parks[op.id] = res_parks.exists(op.id) ? res_parks[op.id] + 1 : 1;
        stat_park++;
      end
      default: finish_slot(s, p4_result, p4_code);
    endcase
  endtask

  // reference of the slot unit, the engines and the memory, updated at each edge

  bit ar_active = 1'b0;
  int ar_start = 0;

  task automatic clear_models();
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_state[s] != SLOT_FREE) begin
        res_lost[slot_msi[s].id] = 1'b1;
        lost_count++;
      end
      slot_state[s] = SLOT_FREE;
    end
    for (int f = 0; f < FETCHES; f++) begin
      eng_known[f] = 1'b0;
      eng_stale[f] = 1'b0;
      eng_out[f]   = 1'b0;
      eng_has[f]   = 1'b0;
      eng_range[f] = 1'b0;
    end
    for (int i = 0; i < 3; i++) pipe[i] = idle_op();
    reads.delete();
    grant_pending = 1'b0;
    ar_active = 1'b0;
  endtask

  always @(posedge clk) begin
    op_t op;
    op_t g;
    inv_t v;
    read_t rd;
    int f;
    int s;
    logic [51:0] offset;
    logic [15:0] h;
    bit waiter;
    logic [1:0] busy;
    if (!rst_n) begin
      clear_models();
    end else begin
      op = cur_op;

      // cycle 1 effects of commands
      if (op.valid && op.op == `IRM_OP_INV) begin
        v.cycle = cyc;
        v.base  = op.handle;
        v.count = op.count;
        inv_log.push_back(v);
        for (int f = 0; f < FETCHES; f++) begin
          if (eng_known[f] && inv_covers(v, eng_handle[f])) eng_stale[f] = 1'b1;
        end
      end
      if (op.valid && op.op == `IRM_OP_FLIP) epoch = !epoch;

      // what a replay carries is fixed when it meets its engine in cycle 1
      if (op.valid && op.op == `IRM_OP_REPLAY) begin
        op.bounce = eng_stale[op.fetch];
        op.entry  = eng_data[op.fetch];
        op.err    = eng_err[op.fetch];
        op.range  = eng_range[op.fetch] && !op.bounce;
        if (!eng_has[op.fetch] && !op.bounce && !op.range)
          fail($sformatf("replay from engine %0d with no entry", op.fetch));
      end
      if (op.valid && op.op == `IRM_OP_LOOKUP) begin
        allowed_window(op.handle, cyc, op.lo, op.hi);
      end
      if (op.valid && (op.op == `IRM_OP_LOOKUP || op.op == `IRM_OP_REPLAY ||
                       op.op == `IRM_OP_PASS || op.op == `IRM_OP_FAULT) && !op.live) begin
        // dropped by containment in cycle 1
        res_dropped[op.id]  = 1'b1;
        slot_state[op.slot] = SLOT_FREE;
        dropped_count++;
      end

      // read beats
      if (fetch_r_valid) begin
        f = fetch_r_engine;
        last_progress = cyc;
        if (!eng_out[f]) fail($sformatf("beat for engine %0d with no read", f));
        eng_out[f] = 1'b0;
        if (eng_stale[f] && beyond_table(eng_handle[f])) begin
          // the engine ends its read again without a memory access
          stat_stale_beat++;
          eng_stale[f] = 1'b0;
          eng_range[f] = 1'b1;
        end else if (eng_stale[f]) begin
          stat_stale_beat++;
        end else begin
          eng_data[f] = fetch_r_data;
          eng_err[f]  = fetch_r_error;
          eng_has[f]  = 1'b1;
        end
      end

      // read requests
      if (fetch_ar_valid && !ar_active) begin
        ar_active = 1'b1;
        ar_start  = cyc;
      end
      if (fetch_ar_valid && fetch_ar_ready) begin
        f = fetch_ar_engine;
        offset = fetch_ar_addr - {base_now, 12'h000};
        h = offset[19:4];
        waiter = 1'b0;
        ar_active = 1'b0;
        last_progress = cyc;
        if (offset[3:0] != 4'd0 || offset[51:20] != '0) begin
          fail($sformatf("read address %h is not an entry of the table", fetch_ar_addr));
        end
        if (beyond_table(h)) fail($sformatf("read of handle %h beyond the table", h));
        if (eng_out[f]) fail($sformatf("second read of engine %0d", f));
        for (int g = 0; g < FETCHES; g++) begin
          if (g != f && eng_out[g] && eng_known[g] && eng_handle[g] == h) begin
            fail($sformatf("handle %h read by engines %0d and %0d at once", h, g, f));
          end
        end
        for (int s = 0; s < SLOTS; s++) begin
          // a replay that met its stale engine waits again from cycle 1
          if (slot_state[s] != SLOT_FREE && slot_msi[s].handle == h) waiter = 1'b1;
        end
        if (!waiter) fail($sformatf("read of handle %h that no slot waits for", h));
        eng_handle[f] = h;
        eng_known[f] = 1'b1;
        eng_out[f] = 1'b1;
        eng_has[f] = 1'b0;
        eng_range[f] = 1'b0;
        eng_stale[f] = inv_since(h, ar_start - 1);
        reads_of[h] = read_count(h) + 1;
        read_addr_of[h] = fetch_ar_addr;
        rd.engine = f;
        rd.handle = h;
        rd.due = cyc + $urandom_range(lat_max, lat_min);
        rd.sampled = chance(sample_issue_pct);
        rd.data = mem_value(h);
        rd.err = mem_error(h);
        reads.push_back(rd);
      end

      // results of the operation three cycles back, and the busy bits
      begin
        busy = 2'b00;
        for (int i = 0; i < 3; i++) begin
          if (pipe[i].valid && pipe[i].live && pipe[i].op != `IRM_OP_FILL &&
              pipe[i].op != `IRM_OP_INV && pipe[i].op != `IRM_OP_FLIP) begin
            busy[pipe[i].epoch] = 1'b1;
          end
        end
        if (cache_busy != busy) fail($sformatf("cache_busy %b, expected %b", cache_busy, busy));
      end
      if (pipe[2].valid && pipe[2].live && pipe[2].op != `IRM_OP_FILL &&
          pipe[2].op != `IRM_OP_INV && pipe[2].op != `IRM_OP_FLIP) begin
        last_progress = cyc;
        check_result(pipe[2]);
      end else if (p4_valid || dq_valid || pb_valid || pf_valid) begin
        fail("result with no interrupt operation three cycles back");
      end

      // requests granted now enter cycle 1 in the next cycle
      if (req_valid && req_ready) begin
        g = idle_op();
        f = req_fetch;
        g.valid = 1'b1;
        g.live = 1'b1;
        g.fetch = f;
        if (req_op == `IRM_OP_REPLAY) begin
          s = req_slot;
          if (slot_state[s] != SLOT_WAIT) begin
            fail($sformatf("replay of slot %0d that does not wait", s));
          end else if (!eng_known[f] || slot_msi[s].handle != eng_handle[f]) begin
            fail($sformatf(
                 "replay of slot %0d (handle %h) from engine %0d (handle %h)",
                 s,
                 slot_msi[s].handle,
                 f,
                 eng_handle[f]
                 ));
          end
          slot_state[s] = SLOT_PIPE;
          g = slot_op(s, `IRM_OP_REPLAY);
          g.fetch = f;
          g.live = !chance(kill_pct) && !kill_next_replay;
          kill_next_replay = 1'b0;
        end else if (req_op == `IRM_OP_FILL) begin
          g.op = `IRM_OP_FILL;
          if (!eng_has[f] || eng_err[f]) fail($sformatf("fill from engine %0d with no entry", f));
        end else begin
          fail($sformatf("request with operation %0d", req_op));
        end
        grant_op = g;
        grant_pending = 1'b1;
      end

      pipe[2] = pipe[1];
      pipe[1] = pipe[0];
      pipe[0] = op;
      fetch_free_seen = fetch_free;
    end
    cyc <= cyc + 1;
  end

  // watchdogs

  always @(posedge clk) begin
    bit busy;
    busy = new_q.size() > 0 || force_q.size() > 0;
    for (int s = 0; s < SLOTS; s++) if (slot_state[s] != SLOT_FREE) busy = 1'b1;
    if (!busy || !rst_n) last_progress = cyc;
    if (cyc - last_progress > STALL_LIMIT)
      $fatal(1, "tb_irm_cache: no progress for %0d cycles", STALL_LIMIT);
    if (cyc > CYCLE_LIMIT) $fatal(1, "tb_irm_cache: cycle limit reached");
  end

  // test tasks

  function automatic int send(input int op, input logic [15:0] rid, input logic [15:0] handle,
                              input logic [31:0] addr, input logic [31:0] data,
                              input logic [7:0] code, input bit kill);
    msi_t m;
    m.id = next_id++;
    m.op = op;
    m.rid = rid;
    m.handle = handle;
    m.addr = addr;
    m.data = data;
    m.code = code;
    m.kill = kill;
    new_q.push_back(m);
    return m.id;
  endfunction

  function automatic logic [31:0] remap_addr(input logic [15:0] handle);
    return {12'hFEE, handle, 1'b0, 1'b1, 2'b00};
  endfunction

  function automatic int lookup(input logic [15:0] rid, input logic [15:0] handle);
    return send(`IRM_OP_LOOKUP, rid, handle, remap_addr(handle), $urandom(), 8'd0, 1'b0);
  endfunction

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_done(input int id);
    int start = cyc;
    while (!res_final.exists(
        id
    ) && !res_dropped.exists(
        id
    ) && !res_lost.exists(
        id
    )) begin
      @(posedge clk);
      if (cyc - start > STALL_LIMIT) $fatal(1, "tb_irm_cache: interrupt %0d never ended", id);
    end
  endtask

  task automatic wait_idle();
    int start = cyc;
    forever begin
      bit busy = new_q.size() > 0 || force_q.size() > 0 || grant_pending;
      for (int s = 0; s < SLOTS; s++) if (slot_state[s] != SLOT_FREE) busy = 1'b1;
      for (int i = 0; i < 3; i++) if (pipe[i].valid) busy = 1'b1;
      if (!busy && !cur_op.valid) break;
      @(posedge clk);
      if (cyc - start > STALL_LIMIT) $fatal(1, "tb_irm_cache: pipeline never drained");
    end
    wait_cycles(4);
  endtask

  task automatic wait_misses(input int id, input int n);
    int start = cyc;
    while (!res_misses.exists(
        id
    ) || res_misses[id] < n) begin
      @(posedge clk);
      if (cyc - start > STALL_LIMIT) $fatal(1, "tb_irm_cache: interrupt %0d never missed", id);
    end
  endtask

  task automatic wait_reads(input logic [15:0] h, input int n);
    int start = cyc;
    while (read_count(
        h
    ) < n) begin
      @(posedge clk);
      if (cyc - start > STALL_LIMIT) $fatal(1, "tb_irm_cache: handle %h never read", h);
    end
  endtask

  task automatic push_command(input int op, input logic [15:0] handle, input int count);
    op_t o = idle_op();
    o.valid = 1'b1;
    o.op = op;
    o.handle = handle;
    o.count = count;
    o.rid = 16'($urandom());
    force_q.push_back(o);
  endtask

  task automatic invalidate(input logic [15:0] handle, input int count);
    push_command(`IRM_OP_INV, handle, count);
    while (force_q.size() > 0) @(posedge clk);
    wait_cycles(1);
  endtask

  task automatic expect_final(input int id, input int result, input int code, input string what);
    wait_done(id);
    if (!res_final.exists(id)) begin
      fail($sformatf("%s: interrupt %0d did not end with a result", what, id));
    end else if (res_final[id] != result || res_code[id] != code) begin
      fail($sformatf(
           "%s: result %0d code %0d, expected %0d code %0d",
           what,
           res_final[id],
           res_code[id],
           result,
           code
           ));
    end
  endtask

  task automatic expect_hit(input int id, input bit hit, input string what);
    wait_done(id);
    if (!res_hit.exists(id) || res_hit[id] != hit) begin
      fail($sformatf("%s: interrupt %0d %s", what, id, hit ? "missed" : "hit"));
    end
  endtask

  // set columns of handle bits 6 to 15
  localparam logic [`IRM_SET_W-1:0] SET_COLUMN[10] = '{
      6'd13,
      6'd35,
      6'd59,
      6'd56,
      6'd36,
      6'd15,
      6'd26,
      6'd33,
      6'd23,
      6'd61
  };

  // XOR of the columns of the handle bits 6 to 15 that are set
  function automatic logic [`IRM_SET_W-1:0] upper_fold(input logic [9:0] b);
    logic [`IRM_SET_W-1:0] s = '0;
    for (int i = 0; i < 10; i++) if (b[i]) s ^= SET_COLUMN[i];
    return s;
  endfunction

  function automatic logic [`IRM_SET_W-1:0] set_of(input logic [15:0] h);
    return h[5:0] ^ upper_fold(h[15:6]);
  endfunction

  // the handle of aligned block b of 64 handles that falls in set s
  function automatic logic [15:0] handle_in_set(input logic [`IRM_SET_W-1:0] s,
                                                input logic [9:0] b);
    return {b, s ^ upper_fold(b)};
  endfunction

  function automatic logic [127:0] good_entry(input logic [15:0] rid);
    return remap_entry(rid, 0, 8'($urandom()), $urandom_range(2, 0), $urandom());
  endfunction

  // directed tests

  task automatic test_hit_miss();
    logic [15:0] rid = 16'h0100;
    logic [15:0] h = 16'h0010;
    logic [127:0] e = remap_entry(rid, 0, 8'h41, 1, 32'h0000_0007);
    logic [127:0] p = posted_entry(rid, 0, 8'hC5, 1'b1, 46'h0_1234_5678_9A);
    int id;
    write_entry(h, e);
    write_entry(h + 1, p);
    id = lookup(rid, h);
    expect_final(id, `IRM_RES_REMAP, 0, "first lookup");
    expect_hit(id, 1'b0, "first lookup");
    if (read_count(h) != 1) fail($sformatf("first lookup read %0d times", read_count(h)));
    id = lookup(rid, h);
    expect_final(id, `IRM_RES_REMAP, 0, "second lookup");
    expect_hit(id, 1'b1, "second lookup");
    if (read_count(h) != 1) fail("a hit read the table");
    id = lookup(rid, h + 1);
    expect_final(id, `IRM_RES_POST, 0, "posted miss");
    id = lookup(rid, h + 1);
    expect_final(id, `IRM_RES_POST, 0, "posted hit");
    expect_hit(id, 1'b1, "posted hit");

    // hits back to back, one result a cycle
    for (int i = 0; i < 20; i++) void'(lookup(rid, h + 16'(i % 2)));
    wait_idle();
    $display("test hit_miss done");
  endtask

  task automatic test_coalesce();
    logic [15:0] h = 16'h0222;
    logic [15:0] rids[3] = '{16'h0300, 16'h0301, 16'h03A7};
    int ids[3];
    write_entry(h, remap_entry(16'h0300, 2, 8'h77, 2, 32'hCAFE_0001));
    mem_hold[h] = 1'b1;
    for (int i = 0; i < 3; i++) ids[i] = lookup(rids[i], h);
    for (int i = 0; i < 3; i++) wait_misses(ids[i], 1);
    wait_cycles(10);
    if (read_count(h) != 1) fail($sformatf("three misses made %0d reads", read_count(h)));
    mem_hold[h] = 1'b0;
    for (int i = 0; i < 3; i++) expect_final(ids[i], `IRM_RES_REMAP, 0, "coalesced miss");
    if (read_count(h) != 1) fail("coalesced misses read again");

    // an error on the shared read faults all three and caches nothing
    h = 16'h0223;
    write_entry(h, remap_entry(16'h0300, 2, 8'h78, 0, 32'hCAFE_0002));
    mem_hold[h] = 1'b1;
    mem_err[h]  = 1'b1;
    for (int i = 0; i < 3; i++) ids[i] = lookup(rids[i], h);
    for (int i = 0; i < 3; i++) wait_misses(ids[i], 1);
    mem_hold[h] = 1'b0;
    for (int i = 0; i < 3; i++) expect_final(ids[i], `IRM_RES_FAULT, TABLE_READ, "read error");
    if (read_count(h) != 1) fail("an error read was repeated");
    mem_err[h] = 1'b0;
    ids[0] = lookup(rids[0], h);
    expect_final(ids[0], `IRM_RES_REMAP, 0, "after the error");
    expect_hit(ids[0], 1'b0, "after the error");
    wait_idle();
    $display("test coalesce done");
  endtask

  task automatic test_invalidate();
    logic [15:0] rid = 16'h0042;
    logic [15:0] base = 16'h1100;
    int id;
    int reads_before;
    for (int i = 0; i < 8; i++) write_entry(base + 16'(i), good_entry(rid));
    for (int i = 0; i < 8; i++) void'(lookup(rid, base + 16'(i)));
    wait_idle();
    for (int i = 0; i < 8; i++) begin
      id = lookup(rid, base + 16'(i));
      expect_hit(id, 1'b1, "cached before the invalidation");
    end

    // handles 0x1104 to 0x1107
    invalidate(16'h1104, 2);
    for (int i = 0; i < 8; i++) begin
      id = lookup(rid, base + 16'(i));
      expect_hit(id, i < 4, "range invalidation");
    end
    wait_idle();

    // count 16 takes every handle
    invalidate(16'h0000, 16);
    reads_before = read_count(base);
    for (int i = 0; i < 8; i++) begin
      id = lookup(rid, base + 16'(i));
      expect_hit(id, 1'b0, "invalidate all");
    end
    if (read_count(base) != reads_before + 1) fail("invalidate all: entry not read again");
    wait_idle();
    $display("test invalidate done");
  endtask

  task automatic test_stale();
    logic [15:0] rid = 16'h0510;
    logic [15:0] h = 16'h2000;
    logic [127:0] old_entry = remap_entry(rid, 0, 8'h10, 0, 32'h0000_1000);
    logic [127:0] new_entry = remap_entry(rid, 0, 8'h20, 1, 32'h0000_2000);
    int ids[3];
    int id;

    // invalidation while the read is out: the old beat is dropped
    write_entry(h, old_entry);
    sample_issue_pct = 100;
    mem_hold[h] = 1'b1;
    ids[0] = lookup(rid, h);
    wait_reads(h, 1);
    write_entry(h, new_entry);
    invalidate(h, 0);
    mem_hold[h] = 1'b0;
    wait_done(ids[0]);
    if (res_final[ids[0]] != `IRM_RES_REMAP || res_dest[ids[0]] != 32'h0000_2000) begin
      fail("stale read: the replay did not carry the new entry");
    end
    if (read_count(h) != 2) fail($sformatf("stale read: %0d reads, expected 2", read_count(h)));
    id = lookup(rid, h);
    expect_hit(id, 1'b1, "entry after the stale read");
    sample_issue_pct = 50;

    // invalidation between the fill and its replays
    h = 16'h2001;
    write_entry(h, old_entry);
    mem_hold[h] = 1'b1;
    for (int i = 0; i < 3; i++) ids[i] = lookup(rid, h);
    for (int i = 0; i < 3; i++) wait_misses(ids[i], 1);
    fills_only  = 1'b1;
    mem_hold[h] = 1'b0;
    while (!(req_valid && req_op == `IRM_OP_REPLAY)) @(posedge clk);
    wait_cycles(3);
    write_entry(h, new_entry);
    invalidate(h, 0);
    fills_only = 1'b0;
    for (int i = 0; i < 3; i++) begin
      wait_done(ids[i]);
      if (res_final[ids[i]] != `IRM_RES_REMAP || res_dest[ids[i]] != 32'h0000_2000) begin
        fail("stale fill: a replay did not carry the new entry");
      end
    end
    if (read_count(h) != 2) fail($sformatf("stale fill: %0d reads, expected 2", read_count(h)));
    begin
      int bounces = 0;
      for (int i = 0; i < 3; i++) begin
        if (res_bounces.exists(ids[i])) bounces += res_bounces[ids[i]];
        else if (res_misses[ids[i]] > 1) fail("stale fill: extra miss");
      end
      if (bounces == 0) fail("stale fill: no replay met the stale engine");
    end
    id = lookup(rid, h);
    expect_hit(id, 1'b1, "entry after the stale fill");
    wait_idle();

    // invalidation in cycle 1 one cycle ahead of a replay
    h = 16'h2002;
    write_entry(h, old_entry);
    mem_hold[h] = 1'b1;
    ids[0] = lookup(rid, h);
    wait_misses(ids[0], 1);
    inv_before_replay_handle = h;
    inv_before_replay = 1'b1;
    mem_hold[h] = 1'b0;
    wait_done(ids[0]);
    if (inv_before_replay_done != 1) fail("no invalidation ahead of the replay");
    if (!res_bounces.exists(ids[0])) fail("replay behind an invalidation used the entry");
    if (read_count(h) != 2) fail($sformatf("bounced replay: %0d reads, expected 2", read_count(h)));
    wait_idle();

    // the same, with the replay dropped by containment: the slot does not return
    h = 16'h2003;
    write_entry(h, old_entry);
    mem_hold[h] = 1'b1;
    ids[0] = lookup(rid, h);
    wait_misses(ids[0], 1);
    inv_before_replay_handle = h;
    inv_before_replay = 1'b1;
    kill_next_replay = 1'b1;
    mem_hold[h] = 1'b0;
    wait_done(ids[0]);
    if (!res_dropped.exists(ids[0])) fail("dropped replay ended otherwise");
    wait_cycles(100);
    if (read_count(h) != 1) fail("an engine with no waiting slot read again");
    wait_idle();
    $display("test stale done");
  endtask

  task automatic test_replacement();
    // six handles of one set
    logic [15:0] rid = 16'h0000;
    logic [15:0] good[4];
    logic [15:0] bad[2];
    int id;
    int reads_before;
    for (int i = 0; i < 4; i++) good[i] = handle_in_set(6'h05, 10'(16'h00C1 + i));
    for (int i = 0; i < 2; i++) bad[i] = handle_in_set(6'h05, 10'(16'h00C5 + i));
    for (int i = 0; i < 4; i++) write_entry(good[i], good_entry(rid));
    for (int i = 0; i < 2; i++) write_entry(bad[i], '0);
    invalidate(16'h0000, 16);
    for (int i = 0; i < 4; i++) void'(lookup(rid, good[i]));
    wait_idle();

    // a faulting fill finds no room among four good entries
    id = lookup(rid, bad[0]);
    expect_final(id, `IRM_RES_FAULT, NOT_PRESENT, "faulting entry");
    for (int i = 0; i < 4; i++) begin
      id = lookup(rid, good[i]);
      expect_hit(id, 1'b1, "good entry kept");
    end
    id = lookup(rid, bad[0]);
    expect_hit(id, 1'b0, "faulting entry not cached");

    // it takes an invalid way, and then only the faulting way
    invalidate(good[3], 0);
    id = lookup(rid, bad[0]);
    expect_final(id, `IRM_RES_FAULT, NOT_PRESENT, "faulting entry in a free way");
    id = lookup(rid, bad[0]);
    expect_hit(id, 1'b1, "faulting entry cached");
    reads_before = read_count(bad[1]);
    id = lookup(rid, bad[1]);
    expect_final(id, `IRM_RES_FAULT, NOT_PRESENT, "second faulting entry");
    id = lookup(rid, bad[1]);
    expect_hit(id, 1'b1, "faulting entry replaced");
    id = lookup(rid, bad[0]);
    expect_hit(id, 1'b0, "older faulting entry evicted");
    for (int i = 0; i < 3; i++) begin
      id = lookup(rid, good[i]);
      expect_hit(id, 1'b1, "good entries survive faulting fills");
    end
    wait_idle();
    $display("test replacement done");
  endtask

  // the victim pointer of a set starts at way 0 and moves to the next way
  task automatic test_victim_order();
    logic [15:0] rid = 16'h0000;
    logic [15:0] line[5];
    int id;
    int first;
    int second;
    for (int i = 0; i < 5; i++) begin
      line[i] = handle_in_set(6'h2A, 10'(16'h0100 + i));
      write_entry(line[i], good_entry(rid));
    end
    for (int i = 0; i < 4; i++) begin
      id = lookup(rid, line[i]);
      expect_hit(id, 1'b0, "victim order fill");
    end
    id = lookup(rid, line[4]);
    expect_hit(id, 1'b0, "victim order fifth line");
    id = lookup(rid, line[0]);
    expect_hit(id, 1'b0, "victim order first line evicted");
    first = lookup(rid, line[1]);
    second = lookup(rid, line[3]);
    expect_hit(first, 1'b0, "victim order second way evicted");
    expect_hit(second, 1'b1, "victim order last way kept");
    wait_idle();
    $display("test victim order done");
  endtask

  // handle k owned by rid 0x0D00 + k, four aligned runs of 64 fill all 256 lines
  task automatic test_set_spread();
    logic [15:0] base = 16'h6000;
    logic [15:0] h;
    logic [15:0] rid;
    int ids[256];
    bit seen[64];
    for (int k = 0; k < 64; k++) seen[k] = 1'b0;
    for (int k = 0; k < 64; k++) seen[set_of(base + 16'(k))] = 1'b1;
    for (int k = 0; k < 64; k++) if (!seen[k]) fail($sformatf("set %0d unused by a run of 64", k));
    for (int k = 0; k < 256; k++) begin
      h = base + 16'(k);
      rid = 16'h0D00 + 16'(k);
      write_entry(h, good_entry(rid));
    end
    invalidate(16'h0000, 16);
    for (int k = 0; k < 256; k++) begin
      ids[k] = lookup(16'h0D00 + 16'(k), base + 16'(k));
      if (k % 16 == 15) wait_idle();
    end
    wait_idle();
    for (int k = 0; k < 256; k++) begin
      ids[k] = lookup(16'h0D00 + 16'(k), base + 16'(k));
      expect_hit(ids[k], 1'b1, $sformatf("handle %0d of four runs of 64", k));
    end
    wait_idle();
    $display("test set spread done");
  endtask

  // most handles in one set, device d using the first vectors of its
  // aligned block at block_size * d
  function automatic int layout_load(input int devices, input int block_size, input int vectors);
    int load[64];
    int worst = 0;
    for (int s = 0; s < 64; s++) load[s] = 0;
    for (int d = 0; d < devices; d++) begin
      for (int v = 0; v < vectors; v++) load[set_of(16'(block_size*d+v))]++;
    end
    for (int s = 0; s < 64; s++) if (load[s] > worst) worst = load[s];
    return worst;
  endfunction

  // every layout of 2 to 64 devices with aligned blocks of 4 to 4096 handles
  // and at most 256 handles in use fits the four ways of each set
  task automatic test_layout_family();
    int layouts = 0;
    int worst = 0;
    int load;
    for (int devices = 2; devices <= 64; devices *= 2) begin
      for (int block_size = 4; block_size <= 4096; block_size *= 2) begin
        if (devices * block_size > 65536) continue;
        for (int vectors = 1; vectors <= block_size && devices * vectors <= 256; vectors++) begin
          load = layout_load(devices, block_size, vectors);
          layouts++;
          if (load > worst) worst = load;
          if (load > `IRM_WAYS) begin
            fail($sformatf(
                 "%0d devices, blocks of %0d, %0d vectors: %0d handles in one set",
                 devices,
                 block_size,
                 vectors,
                 load
                 ));
          end
        end
      end
    end
    $display("test layout family done: %0d layouts, at most %0d handles in a set", layouts, worst);
  endtask

  // each device uses its first vectors of an aligned block, and every
  // lookup of a second pass hits
  task automatic blocks_hit(input int devices, input int block_size, input int vectors);
    int total = devices * vectors;
    logic [15:0] h[$];
    logic [15:0] rid[$];
    int ids[$];
    for (int d = 0; d < devices; d++) begin
      for (int v = 0; v < vectors; v++) begin
        h.push_back(16'(block_size * d + v));
        rid.push_back(16'h0300 + 16'(d));
        write_entry(h[$], good_entry(rid[$]));
      end
    end
    invalidate(16'h0000, 16);
    for (int k = 0; k < total; k++) begin
      void'(lookup(rid[k], h[k]));
      if (k % 16 == 15) wait_idle();
    end
    wait_idle();
    for (int k = 0; k < total; k++) ids.push_back(lookup(rid[k], h[k]));
    for (int k = 0; k < total; k++) begin
      expect_hit(ids[k], 1'b1, $sformatf(
                 "%0d devices, blocks of %0d, handle %h", devices, block_size, h[k]));
    end
    wait_idle();
    invalidate(16'h0000, 16);
  endtask

  task automatic test_aligned_blocks();
    blocks_hit(8, 64, 8);
    blocks_hit(8, 4096, 8);
    blocks_hit(16, 64, 16);
    blocks_hit(16, 4096, 16);
    $display("test aligned blocks done");
  endtask

  task automatic test_park();
    logic [15:0] rid = 16'h0777;
    logic [15:0] h = 16'h4000;
    int ids[9];
    for (int i = 0; i < 9; i++) begin
      write_entry(h + 16'(i), good_entry(rid));
      mem_hold[h+16'(i)] = 1'b1;
    end
    relookup_pct = 0;
    for (int i = 0; i < 8; i++) ids[i] = lookup(rid, h + 16'(i));
    for (int i = 0; i < 8; i++) wait_misses(ids[i], 1);
    wait_cycles(4);
    if (fetch_free) fail("an engine is free with eight reads out");
    ids[8] = lookup(rid, h + 16'(8));
    while (!res_parks.exists(
        ids[8]
    )) begin
      @(posedge clk);
      if (res_misses.exists(ids[8])) begin
        fail("ninth miss did not park");
        break;
      end
    end
    relookup_pct = 60;
    mem_hold[h]  = 1'b0;
    wait_done(ids[0]);

    // one engine free with seven reads still out takes the parked slot
    for (int i = 0; i < 50 && !res_misses.exists(ids[8]); i++) @(posedge clk);
    if (!res_misses.exists(ids[8])) fail("parked slot not looked up again when an engine freed");
    for (int i = 1; i < 9; i++) mem_hold[h+16'(i)] = 1'b0;
    for (int i = 0; i < 9; i++) expect_final(ids[i], `IRM_RES_REMAP, 0, "engines busy");
    wait_idle();
    $display("test park done");
  endtask

  // while a slot is parked, a new miss parks even with an engine free
  task automatic test_park_priority();
    logic [15:0] rid = 16'h0778;
    logic [15:0] h = 16'h4100;
    int ids[14];
    for (int i = 0; i < 14; i++) begin
      write_entry(h + 16'(i), good_entry(rid));
      mem_hold[h+16'(i)] = i < 8;
    end
    relookup_pct = 0;
    for (int i = 0; i < 8; i++) ids[i] = lookup(rid, h + 16'(i));
    for (int i = 0; i < 8; i++) wait_misses(ids[i], 1);
    ids[8] = lookup(rid, h + 16'(8));
    for (int i = 0; i < 50 && !res_parks.exists(ids[8]); i++) @(posedge clk);
    if (!res_parks.exists(ids[8])) fail("ninth miss did not park");
    mem_hold[h] = 1'b0;
    wait_done(ids[0]);
    for (int i = 0; i < 50 && !fetch_free; i++) @(posedge clk);
    if (!fetch_free) fail("no engine freed");

    // newer misses must leave the free engine to the parked slot
    for (int i = 9; i < 14; i++) begin
      ids[i] = lookup(rid, h + 16'(i));
      for (int k = 0; k < 50 && !res_parks.exists(ids[i]) && !res_misses.exists(ids[i]); k++)
        @(posedge clk);
      if (!res_parks.exists(ids[i])) fail($sformatf("miss %0d took an engine from a parked slot", i));
    end
    relookup_pct = 60;
    for (int i = 1; i < 8; i++) mem_hold[h+16'(i)] = 1'b0;
    for (int i = 0; i < 14; i++) expect_final(ids[i], `IRM_RES_REMAP, 0, "park priority");
    wait_idle();
    $display("test park priority done");
  endtask

  task automatic test_checks();
    logic [15:0] sid = 16'h1234;
    logic [15:0] h = 16'h5000;
    logic [15:0] rids[6] = '{16'h1234, 16'h1235, 16'h1237, 16'h1238, 16'h12FF, 16'h1334};
    int sqs[6] = '{0, 0, 1, 1, 2, 2};
    bit pass[6] = '{1, 0, 1, 0, 1, 0};
    int id;

    // source checks of the three kinds, on the fetch and on the hit
    for (int i = 0; i < 6; i++) begin
      write_entry(h + 16'(i), remap_entry(sid, sqs[i], 8'h30 + 8'(i), 0, 32'h10 + 32'(i)));
      for (int k = 0; k < 2; k++) begin
        id = lookup(rids[i], h + 16'(i));
        expect_final(id, pass[i] ? `IRM_RES_REMAP : `IRM_RES_FAULT, pass[i] ? 0 : SOURCE, $sformatf(
                     "source check %0d", i));
      end
    end

    // reserved bits one at a time in both modes, and the reserved values
    h = 16'h5100;
    for (int i = 0; i < 24; i++) begin
      logic posted = i[0];
      logic [127:0] r = reserved_bits(posted);
      logic [127:0] e = posted ? posted_entry(
          sid, 0, 8'h99, 1'b0, 46'h3
      ) : remap_entry(
          sid, 0, 8'h99, 0, 32'h5
      );
      int b;
      do b = $urandom_range(127, 0); while (!r[b]);
      e[b] = 1'b1;
      write_entry(h + 16'(i), e);
      for (int k = 0; k < 2; k++) begin
        id = lookup(sid, h + 16'(i));
        expect_final(id, `IRM_RES_FAULT, RESERVED, $sformatf("reserved bit %0d", b));
      end
    end
    write_entry(h + 16'd30, remap_entry(sid, 3, 8'h01, 0, 32'h1));
    write_entry(h + 16'd31, remap_entry(sid, 0, 8'h01, 3, 32'h1));
    write_entry(h + 16'd32, posted_entry(sid, 0, 8'h01, 1'b1, 46'h7) | (128'd1 << 41));
    write_entry(h + 16'd33, remap_entry(sid, 3, 8'h01, 3, 32'h1) & ~128'd1);
    write_entry(h + 16'd34, remap_entry(16'h0001, 0, 8'h01, 0, 32'h1) | (128'd1 << 100));
    for (int k = 0; k < 2; k++) begin
      expect_final(lookup(sid, h + 16'd30), `IRM_RES_FAULT, RESERVED, "sq 3");
      expect_final(lookup(sid, h + 16'd31), `IRM_RES_FAULT, RESERVED, "kind 3");
      expect_final(lookup(sid, h + 16'd32), `IRM_RES_FAULT, RESERVED, "posted bit 41");
      expect_final(lookup(sid, h + 16'd33), `IRM_RES_FAULT, NOT_PRESENT, "present first");
      expect_final(lookup(sid, h + 16'd34), `IRM_RES_FAULT, RESERVED, "reserved before source");
    end
    wait_idle();
    $display("test checks done");
  endtask

  task automatic test_pass_fault_kill();
    int id;
    logic [31:0] addr;
    logic [31:0] data;
    int kinds[3] = '{0, 1, 4};
    for (int i = 0; i < 3; i++) begin
      addr = {12'hFEE, 8'h3C + 8'(i), 8'h00, 4'h0};
      data = {16'h0, 5'h0, 3'(kinds[i]), 8'h60 + 8'(i)};
      id   = send(`IRM_OP_PASS, 16'h0101, 16'h0, addr, data, 8'd0, 1'b0);
      expect_final(id, `IRM_RES_REMAP, 0, "pass-through");
    end
    for (int c = 1; c <= 3; c++) begin
      id = send(`IRM_OP_FAULT, 16'h0202, c == 3 ? 16'hFFFF : 16'h0, $urandom(), $urandom(), 8'(c),
                1'b0);
      expect_final(id, `IRM_RES_FAULT, c, "decode fault");
    end

    // containment drops in cycle 1 leave no result
    id = send(`IRM_OP_PASS, 16'h0101, 16'h0, 32'hFEE0_0000, 32'h0, 8'd0, 1'b1);
    wait_done(id);
    if (!res_dropped.exists(id)) fail("killed pass-through ended");
    write_entry(16'h6000, good_entry(16'h0303));
    id = send(`IRM_OP_LOOKUP, 16'h0303, 16'h6000, remap_addr(16'h6000), 32'h0, 8'd0, 1'b1);
    wait_done(id);
    if (!res_dropped.exists(id)) fail("killed lookup ended");

    // replays dropped in cycle 1 while their engine runs on
    kill_pct = 50;
    for (int i = 0; i < 40; i++) void'(lookup(16'h0303, 16'h6000 + 16'(i % 5)));
    wait_idle();
    kill_pct = 0;

    // epochs follow the flips
    for (int i = 0; i < 6; i++) begin
      push_command(`IRM_OP_FLIP, 16'h0, 0);
      void'(lookup(16'h0303, 16'h6000));
      void'(send(`IRM_OP_PASS, 16'h0101, 16'h0, 32'hFEE1_2000, 32'h55, 8'd0, 1'b0));
      wait_cycles(2);
    end
    wait_idle();
    $display("test pass_fault_kill done");
  endtask

  task automatic test_base();
    logic [15:0] rid = 16'h0999;
    int id;
    cfg_table_base = BASE_B;
    base_now = BASE_B;
    invalidate(16'h0, 16);
    write_entry(16'hFFFF, good_entry(rid));
    id = lookup(rid, 16'hFFFF);
    expect_final(id, `IRM_RES_REMAP, 0, "top of the table near the top of memory");
    wait_idle();
    cfg_table_base = BASE_A;
    base_now = BASE_A;
    invalidate(16'h0, 16);
    $display("test base done");
  endtask

  task automatic expect_read_at(input logic [15:0] h, input logic [39:0] base, input string what);
    logic [51:0] want = {base, 12'h000} + {32'h0, h, 4'h0};
    if (!read_addr_of.exists(h) || read_addr_of[h] != want) begin
      fail($sformatf("%s: handle %h last read at %h, expected %h", what, h,
                     read_addr_of.exists(h) ? read_addr_of[h] : '0, want));
    end
  endtask

  task automatic move_table(input logic [39:0] base);
    cfg_table_base = base;
    base_now = base;
  endtask

  // the table moves while a read is out, and the invalidation that follows
  // makes the engine read again at the new base
  task automatic test_base_change();
    logic [15:0] rid = 16'h0137;
    logic [15:0] h = 16'h0037;
    logic [127:0] old_entry = remap_entry(rid, 0, 8'h37, 0, 32'h0011_1111);
    logic [127:0] new_entry = remap_entry(rid, 0, 8'h37, 1, 32'h0022_2222);
    int ids[3];
    int id;
    move_table(BASE_OLD);
    invalidate(16'h0, 16);

    // stale beat, read again from the wait
    write_entry(h, old_entry);
    sample_issue_pct = 100;
    mem_hold[h] = 1'b1;
    ids[0] = lookup(rid, h);
    wait_reads(h, 1);
    expect_read_at(h, BASE_OLD, "first read");
    move_table(BASE_NEW);
    write_entry(h, new_entry);
    invalidate(16'h0, 16);
    mem_hold[h] = 1'b0;
    expect_final(ids[0], `IRM_RES_REMAP, 0, "stale beat after a table move");
    if (res_dest[ids[0]] != 32'h0022_2222) fail("stale beat after a table move: old entry used");
    if (read_count(h) != 2) fail($sformatf("table move: %0d reads, expected 2", read_count(h)));
    expect_read_at(h, BASE_NEW, "read after the table move");
    id = lookup(rid, h);
    expect_final(id, `IRM_RES_REMAP, 0, "lookup after the table move");
    expect_hit(id, 1'b1, "lookup after the table move");
    if (res_dest[id] != 32'h0022_2222) fail("lookup after the table move: old entry cached");
    sample_issue_pct = 50;
    wait_idle();

    // stale fill, read again from the replays
    h = 16'h0038;
    move_table(BASE_OLD);
    invalidate(16'h0, 16);
    write_entry(h, old_entry);
    mem_hold[h] = 1'b1;
    for (int i = 0; i < 3; i++) ids[i] = lookup(rid, h);
    for (int i = 0; i < 3; i++) wait_misses(ids[i], 1);
    fills_only  = 1'b1;
    mem_hold[h] = 1'b0;
    while (!(req_valid && req_op == `IRM_OP_REPLAY)) @(posedge clk);
    wait_cycles(3);
    move_table(BASE_NEW);
    write_entry(h, new_entry);
    invalidate(16'h0, 16);
    fills_only = 1'b0;
    for (int i = 0; i < 3; i++) begin
      expect_final(ids[i], `IRM_RES_REMAP, 0, "stale fill after a table move");
      if (res_dest[ids[i]] != 32'h0022_2222) fail("stale fill after a table move: old entry used");
    end
    if (read_count(h) != 2) fail($sformatf("stale fill: %0d reads, expected 2", read_count(h)));
    expect_read_at(h, BASE_NEW, "read again after the stale fill");
    wait_idle();
    move_table(BASE_A);
    invalidate(16'h0, 16);
    $display("test base_change done");
  endtask

  // the table shrinks while a read is out: the engine does not read beyond the
  // new size, and its waiting interrupts fault as out of range
  task automatic test_size_change();
    logic [15:0] rid = 16'h0137;
    logic [15:0] h = 16'h0237;
    int ids[3];
    int id;
    cfg_table_size = 4'd9;
    write_entry(h, remap_entry(rid, 0, 8'h37, 0, 32'h0011_1111));
    mem_hold[h] = 1'b1;
    for (int i = 0; i < 3; i++) ids[i] = lookup(rid, h);
    for (int i = 0; i < 3; i++) wait_misses(ids[i], 1);
    if (read_count(h) != 1) fail($sformatf("size change: %0d reads, expected 1", read_count(h)));
    cfg_table_size = 4'd8;
    invalidate(16'h0, 16);
    mem_hold[h] = 1'b0;
    for (int i = 0; i < 3; i++) expect_final(ids[i], `IRM_RES_FAULT, HANDLE_RANGE, "table shrunk");
    if (read_count(h) != 1) fail("size change: a handle beyond the table was read");

    // in range again, the next miss reads the entry
    cfg_table_size = 4'd9;
    invalidate(16'h0, 16);
    id = lookup(rid, h);
    expect_final(id, `IRM_RES_REMAP, 0, "table grown again");
    expect_hit(id, 1'b0, "table grown again");
    if (read_count(h) != 2) fail("size change: entry not read after the table grew");
    wait_idle();
    cfg_table_size = SIZE_FULL;
    invalidate(16'h0, 16);
    $display("test size_change done");
  endtask

  // random traffic over a small set of handles and requesters

  logic [15:0] pool_handle[48];
  logic [15:0] pool_rid[8];

  function automatic logic [127:0] random_entry();
    int pick = $urandom_range(99, 0);
    logic [15:0] sid = pool_rid[$urandom_range(7, 0)];
    int sq = $urandom_range(2, 0);
    logic [127:0] e;
    if (pick < 55) e = remap_entry(sid, sq, 8'($urandom()), $urandom_range(2, 0), $urandom());
    else if (pick < 85)
      e = posted_entry(sid, sq, 8'($urandom()), 1'($urandom()), {$urandom(), 14'($urandom())});
    else if (pick < 92) e = {$urandom(), $urandom(), $urandom(), $urandom()} & ~128'd1;
    else begin
      e = remap_entry(sid, sq, 8'($urandom()), $urandom_range(2, 0), $urandom());
      e = e | (reserved_bits(1'b0) & {$urandom(), $urandom(), $urandom(), $urandom()});
      if (chance(30)) e[3:2] = 2'd3;
    end
    return e;
  endfunction

  function automatic logic [31:0] compat_data();
    logic [31:0] d = $urandom();
    int pick = $urandom_range(2, 0);
    d[10:8] = pick == 0 ? 3'd0 : pick == 1 ? 3'd1 : 3'd4;
    return d;
  endfunction

  // reset moves away from the rising edge, where the checker samples it
  task automatic enter_reset();
    @(negedge clk);
    rst_n = 1'b0;
  endtask

  task automatic leave_reset();
    @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  task automatic random_reset();
    enter_reset();
    wait_cycles($urandom_range(2, 0));
    leave_reset();
  endtask

  task automatic test_random(input int count);
    int sent = 0;
    int resets = 2;
    int next_reset = $urandom_range(count - 1, count / 4);
    pool_rid = '{16'h0000, 16'h0001, 16'h0008, 16'h0107, 16'h0700, 16'h1FFF, 16'h8421, 16'hFFF8};
    for (int i = 0; i < 48; i++) begin
      if (i < 24) pool_handle[i] = 16'(64 * (i % 8) + (i < 8 ? 3 : i < 16 ? 9 : 17));
      else pool_handle[i] = 16'($urandom());
      write_entry(pool_handle[i], random_entry());
    end
    req_ready_pct = $urandom_range(100, 30);
    ar_ready_pct = $urandom_range(100, 40);
    r_pct = $urandom_range(90, 30);
    kill_pct = 2;
    while (sent < count) begin
      @(negedge clk);
      if (new_q.size() < 4 && chance(60)) begin
        int pick = $urandom_range(99, 0);
        logic [15:0] rid = pool_rid[$urandom_range(7, 0)];
        bit kill = chance(3);
        if (pick < 86) begin
          logic [15:0] h = pool_handle[$urandom_range(47, 0)];
          void'(send(`IRM_OP_LOOKUP, rid, h, remap_addr(h), $urandom(), 8'd0, kill));
        end else if (pick < 93) begin
          void'(send(`IRM_OP_PASS, rid, 16'h0, $urandom() & 32'hFFFF_FFF8, compat_data(), 8'd0,
                     kill));
        end else begin
          void'(send(
              `IRM_OP_FAULT,
              rid,
              16'($urandom()),
              $urandom(),
              $urandom(),
              8'($urandom_range(
                  3, 1
              )),
              kill
          ));
        end
        sent++;
      end
      if (chance(1)) begin
        int i = $urandom_range(47, 0);
        if (chance(50)) write_entry(pool_handle[i], random_entry());
        if (chance(20)) mem_err[pool_handle[i]] = !mem_error(pool_handle[i]);
        if (chance(80)) begin
          int c = chance(10) ? 16 : $urandom_range(4, 0);
          push_command(`IRM_OP_INV, pool_handle[i] & ~16'((1 << c) - 1), c);
        end
      end
      if (chance(1)) push_command(`IRM_OP_FLIP, 16'h0, 0);
      if (chance(1)) req_ready_pct = $urandom_range(100, 20);
      if (resets > 0 && sent >= next_reset) begin
        random_reset();
        resets--;
        next_reset = $urandom_range(count - 1, sent);
      end
    end
    wait_idle();
    kill_pct = 0;
    $display("test random done: %0d hits, %0d misses, %0d parks, %0d bounces, %0d stale beats",
             stat_hit, stat_miss, stat_park, stat_bounce, stat_stale_beat);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_table_base = BASE_A;
    cfg_table_size = SIZE_FULL;
    for (int s = 0; s < SLOTS; s++) slot_state[s] = SLOT_FREE;
    for (int f = 0; f < FETCHES; f++) begin
      eng_known[f] = 1'b0;
      eng_stale[f] = 1'b0;
      eng_out[f]   = 1'b0;
      eng_has[f]   = 1'b0;
      eng_err[f]   = 1'b0;
      eng_range[f] = 1'b0;
      eng_data[f]  = '0;
    end
    for (int i = 0; i < 3; i++) pipe[i] = idle_op();
    cur_op = idle_op();
    rst_n  = 1'b0;

    // an interrupt in the first cycle after reset
    write_entry(16'h0001, remap_entry(16'h0001, 0, 8'h11, 0, 32'h1));
    void'(lookup(16'h0001, 16'h0001));
    wait_cycles(3);
    leave_reset();

    test_victim_order();
    test_hit_miss();
    test_coalesce();
    test_invalidate();
    test_stale();
    test_replacement();
    test_set_spread();
    test_layout_family();
    test_aligned_blocks();
    test_park();
    test_park_priority();
    test_checks();
    test_pass_fault_kill();
    test_base();
    test_base_change();
    test_size_change();
    test_random(3000);

    // reset with reads and replays in flight, then traffic again
    for (int i = 0; i < 20; i++) void'(lookup(pool_rid[i%8], pool_handle[i]));
    wait_cycles(12);
    enter_reset();
    wait_cycles(2);
    void'(lookup(pool_rid[0], pool_handle[0]));
    leave_reset();
    wait_idle();
    test_random(1000);

    if (errors == 0) begin
      $display("%0d interrupts ended, %0d dropped, %0d lost in resets", done_count, dropped_count,
               lost_count);
      $display("TEST PASSED cache");
    end else begin
      $fatal(1, "tb_irm_cache: %0d errors", errors);
    end
    $finish;
  end

endmodule
