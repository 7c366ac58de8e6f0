`include "sk_irm_defs.vh"

module sk_irm_cache_fetch (
    input  wire                         clk,
    input  wire                         rst_n,
    input  wire                         c1_fill,
    input  wire                         c1_replay,
    input  wire                         c1_kill,
    input  wire [     `IRM_FETCH_W-1:0] c1_fetch,
    input  wire [      `IRM_SLOT_W-1:0] c1_slot,
    input  wire                         c1_inv,
    input  wire [    `IRM_HANDLE_W-1:0] c1_inv_handle,
    input  wire [    `IRM_HANDLE_W-1:0] c1_inv_mask,
    output wire                         c1_stale,
    output wire [    `IRM_HANDLE_W-1:0] c1_handle,
    output wire [       `IRM_SET_W-1:0] c1_set,
    output wire                         c1_bad,
    input  wire [     `IRM_FETCH_W-1:0] c2_fetch,
    output wire [     `IRM_ENTRY_W-1:0] c2_entry,
    input  wire                         c3_miss,
    input  wire [      `IRM_SLOT_W-1:0] c3_slot,
    input  wire [    `IRM_HANDLE_W-1:0] c3_handle,
    input  wire [       `IRM_SET_W-1:0] c3_set,
    input  wire [     `IRM_FETCH_W-1:0] c3_fetch,
    input  wire                         c3_alloc_ok,
    output wire                         c3_wait,
    output wire [     `IRM_ENTRY_W-1:0] c3_entry,
    output wire                         c3_error,
    output wire                         c3_range,
    output wire                         req_valid,
    input  wire                         req_ready,
    output wire [        `IRM_OP_W-1:0] req_op,
    output wire [     `IRM_FETCH_W-1:0] req_fetch,
    output wire [      `IRM_SLOT_W-1:0] req_slot,
    output wire                         fetch_free,
    output wire                         fetch_ar_valid,
    input  wire                         fetch_ar_ready,
    output wire [     `IRM_FETCH_W-1:0] fetch_ar_engine,
    output wire [        `IRM_PA_W-1:0] fetch_ar_addr,
    input  wire                         fetch_r_valid,
    input  wire [     `IRM_FETCH_W-1:0] fetch_r_engine,
    input  wire [  `IRM_AXI_DATA_W-1:0] fetch_r_data,
    input  wire                         fetch_r_error,
    input  wire [                 39:0] cfg_table_base,
    input  wire [`IRM_TABLE_SIZE_W-1:0] cfg_table_size
);

  localparam FETCHES = `IRM_FETCHES;
  localparam FETCH_W = `IRM_FETCH_W;
  localparam SLOTS = `IRM_SLOTS;
  localparam SLOT_W = `IRM_SLOT_W;
  localparam HANDLE_W = `IRM_HANDLE_W;
  localparam SET_W = `IRM_SET_W;
  localparam ENTRY_W = `IRM_ENTRY_W;
  localparam PA_W = `IRM_PA_W;
  localparam BASE_W = 40;
  localparam PAGE_SHIFT = 12;
  localparam ENTRY_SHIFT = 4;
  localparam PAGE_HANDLE_W = PAGE_SHIFT - ENTRY_SHIFT;
  localparam UPPER_HANDLE_W = HANDLE_W - PAGE_HANDLE_W;
  localparam BASE_HIGH_W = BASE_W - UPPER_HANDLE_W;

  // engine outputs
  wire [FETCHES-1:0] open;
  wire [FETCHES-1:0] want_read;
  wire [FETCHES-1:0] joinable;
  wire [FETCHES-1:0] want_fill;
  wire [FETCHES-1:0] want_replay;
  wire [FETCHES-1:0] stale;
  wire [FETCHES-1:0] error;
  wire [FETCHES-1:0] range_fault;
  wire [FETCHES-1:0] bad;
  wire [FETCHES*HANDLE_W-1:0] handle;
  wire [FETCHES*SET_W-1:0] set;
  // waiting masks are read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [FETCHES*SLOTS-1:0] mask;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [FETCHES*SLOTS-1:0] first;
  wire [FETCHES*ENTRY_W-1:0] entry;

  // request register
  reg req_valid_reg;
  reg [`IRM_OP_W-1:0] req_op_reg;
  reg [FETCH_W-1:0] req_fetch_reg;
  reg [SLOT_W-1:0] req_slot_reg;

  // read address register
  reg ar_valid_reg;
  reg [FETCH_W-1:0] ar_engine_reg;
  reg [PA_W-1:0] ar_addr_reg;

  // handles at or above 2^(size+1) are beyond the table
  wire [HANDLE_W-1:0] beyond = {HANDLE_W{1'b1}} << cfg_table_size;

  // a miss joins the fetch of its handle, else takes a free engine, else
  // parks. While the slot unit holds engines for parked slots, only its
  // re-lookup may take an engine or join a fetch that is already replaying,
  // so that new misses cannot keep the request register busy.
  wire [FETCHES-1:0] same;
  wire [FETCHES-1:0] join_hit = same & (joinable | {FETCHES{c3_alloc_ok}});
  wire [FETCHES-1:0] idle = ~open;
  wire [FETCHES-1:0] idle_first = idle & (~idle + 1'b1);
  wire join_open = |join_hit;
  wire take_idle = c3_miss && !(|same) && c3_alloc_ok && (|idle);
  wire [FETCHES-1:0] alloc = {FETCHES{take_idle}} & idle_first;
  wire [FETCHES-1:0] join_slot = ({FETCHES{c3_miss}} & join_hit) | alloc;
  wire [SLOTS-1:0] c3_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << c3_slot;

  assign c3_wait = (c3_miss && join_open) || take_idle;
  assign fetch_free = |idle;

  // fills ahead of replays, round robin within each
  wire               req_load_slot = !req_valid_reg || req_ready;
  wire [FETCHES-1:0] req_want = (|want_fill) ? want_fill : want_replay;
  wire [FETCHES-1:0] req_grant;
  wire               req_load = req_load_slot && (|req_want);

  sk_rr_arb #(
      .N(FETCHES)
  ) u_req_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (req_want),
      .advance(req_load),
      .grant  (req_grant)
  );

  reg [SLOTS-1:0] take_bit;
  integer k;

  always @(*) begin
    take_bit = {SLOTS{1'b0}};
    for (k = 0; k < FETCHES; k = k + 1) begin
      take_bit = take_bit | ({SLOTS{req_grant[k]}} & first[k*SLOTS+:SLOTS]);
    end
  end

  wire [FETCH_W-1:0] req_index;
  wire [ SLOT_W-1:0] take_index;

  sk_onehot_index #(
      .N(FETCHES),
      .W(FETCH_W)
  ) u_req_index (
      .onehot(req_grant),
      .index (req_index)
  );

  sk_onehot_index #(
      .N(SLOTS),
      .W(SLOT_W)
  ) u_take_index (
      .onehot(take_bit),
      .index (take_index)
  );

  wire               req_is_fill = |want_fill;
  wire [FETCHES-1:0] take_fill = {FETCHES{req_load && req_is_fill}} & req_grant;
  wire [FETCHES-1:0] take_replay = {FETCHES{req_load && !req_is_fill}} & req_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid_reg <= 1'b0;
    end else if (req_load_slot) begin
      req_valid_reg <= |req_want;
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_op_reg    <= req_is_fill ? `IRM_OP_FILL : `IRM_OP_REPLAY;
      req_fetch_reg <= req_index;
      req_slot_reg  <= take_index;
    end
  end

  // read address
  wire ar_load_slot = !ar_valid_reg || fetch_ar_ready;
  wire [FETCHES-1:0] ar_grant;
  wire ar_load = ar_load_slot && (|want_read);
  wire [FETCH_W-1:0] ar_index;
  reg [HANDLE_W-1:0] ar_handle;
  integer j;

  always @(*) begin
    ar_handle = {HANDLE_W{1'b0}};
    for (j = 0; j < FETCHES; j = j + 1) begin
      ar_handle = ar_handle | ({HANDLE_W{ar_grant[j]}} & handle[j*HANDLE_W+:HANDLE_W]);
    end
  end

  // the entry address is formed from the table base of the issue cycle, for
  // the first read and every read again alike. The handle's upper bits add
  // into the low base bits, and their carry picks the base above them or its
  // increment.
  wire [UPPER_HANDLE_W:0] ar_page = {1'b0, cfg_table_base[UPPER_HANDLE_W-1:0]} +
      {1'b0, ar_handle[HANDLE_W-1:PAGE_HANDLE_W]};
  wire [BASE_HIGH_W-1:0] base_high = cfg_table_base[BASE_W-1:UPPER_HANDLE_W];
  wire [BASE_HIGH_W-1:0] base_high_next = base_high + 1'b1;
  wire [PA_W-1:0] ar_addr = {
    ar_page[UPPER_HANDLE_W] ? base_high_next : base_high,
    ar_page[UPPER_HANDLE_W-1:0],
    ar_handle[PAGE_HANDLE_W-1:0],
    {ENTRY_SHIFT{1'b0}}
  };

  sk_rr_arb #(
      .N(FETCHES)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (want_read),
      .advance(ar_load),
      .grant  (ar_grant)
  );

  sk_onehot_index #(
      .N(FETCHES),
      .W(FETCH_W)
  ) u_ar_index (
      .onehot(ar_grant),
      .index (ar_index)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
    end else if (ar_load_slot) begin
      ar_valid_reg <= |want_read;
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_engine_reg <= ar_index;
      ar_addr_reg   <= ar_addr;
    end
  end

  // read beat
  wire beat_present;
  wire beat_reserved;

  sk_irm_cache_check u_beat_check (
      .entry   (fetch_r_data),
      .present (beat_present),
      .reserved(beat_reserved)
  );

  wire               beat_bad = !beat_present || beat_reserved;

  // a replay that meets its engine stale in cycle 1 puts its slot back
  wire               c1_op = c1_fill || c1_replay;
  wire               c1_bounce = c1_replay && c1_stale;
  wire [  SLOTS-1:0] c1_bit = {{(SLOTS - 1) {1'b0}}, 1'b1} << c1_slot;

  // the slot goes back in cycle 2, after the containment compare, and its
  // engine stays open through cycle 1 whether or not the replay is killed
  reg                back_valid_reg;
  reg  [FETCH_W-1:0] back_fetch_reg;
  reg  [  SLOTS-1:0] back_bit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      back_valid_reg <= 1'b0;
    end else begin
      back_valid_reg <= c1_bounce && !c1_kill;
    end
  end

  always @(posedge clk) begin
    if (c1_bounce) begin
      back_fetch_reg <= c1_fetch;
      back_bit_reg   <= c1_bit;
    end
  end

  genvar f;
  generate
    for (f = 0; f < FETCHES; f = f + 1) begin : g_engine
      wire [FETCH_W-1:0] index = f;

      assign same[f] = open[f] && (handle[f*HANDLE_W+:HANDLE_W] == c3_handle);

      sk_irm_cache_engine u_engine (
          .clk         (clk),
          .rst_n       (rst_n),
          .alloc       (alloc[f]),
          .alloc_handle(c3_handle),
          .alloc_set   (c3_set),
          .join_slot   (join_slot[f]),
          .join_bit    (c3_bit),
          .take_replay (take_replay[f]),
          .take_fill   (take_fill[f]),
          .back_slot   (back_valid_reg && (back_fetch_reg == index)),
          .back_bit    (back_bit_reg),
          .bouncing    (c1_bounce && (c1_fetch == index)),
          .held        (req_valid_reg && (req_fetch_reg == index)),
          .in_cycle1   (c1_op && (c1_fetch == index)),
          .inv         (c1_inv),
          .inv_handle  (c1_inv_handle),
          .inv_mask    (c1_inv_mask),
          .read_take   (ar_load && ar_grant[f]),
          .beat        (fetch_r_valid && (fetch_r_engine == index)),
          .beat_error  (fetch_r_error),
          .beat_bad    (beat_bad),
          .beat_data   (fetch_r_data),
          .beyond      (beyond),
          .open        (open[f]),
          .want_read   (want_read[f]),
          .joinable    (joinable[f]),
          .want_fill   (want_fill[f]),
          .want_replay (want_replay[f]),
          .stale       (stale[f]),
          .handle      (handle[f*HANDLE_W+:HANDLE_W]),
          .set         (set[f*SET_W+:SET_W]),
          .mask        (mask[f*SLOTS+:SLOTS]),
          .first       (first[f*SLOTS+:SLOTS]),
          .entry       (entry[f*ENTRY_W+:ENTRY_W]),
          .error       (error[f]),
          .range_fault (range_fault[f]),
          .bad         (bad[f])
      );
    end
  endgenerate

  // engine fields by stage. A replay reads its engine's entry in cycle 3, which
  // is safe because the engine takes no new beat until at least two cycles
  // after its last replay has passed cycle 1.
  assign c1_stale = stale[c1_fetch];
  assign c1_handle = handle[c1_fetch*HANDLE_W+:HANDLE_W];
  assign c1_set = set[c1_fetch*SET_W+:SET_W];
  assign c1_bad = bad[c1_fetch];
  assign c2_entry = entry[c2_fetch*ENTRY_W+:ENTRY_W];
  assign c3_entry = entry[c3_fetch*ENTRY_W+:ENTRY_W];
  assign c3_error = error[c3_fetch];
  assign c3_range = range_fault[c3_fetch];

  assign req_valid = req_valid_reg;
  assign req_op = req_op_reg;
  assign req_fetch = req_fetch_reg;
  assign req_slot = req_slot_reg;
  assign fetch_ar_valid = ar_valid_reg;
  assign fetch_ar_engine = ar_engine_reg;
  assign fetch_ar_addr = ar_addr_reg;

endmodule
