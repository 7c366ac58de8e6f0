`include "sk_irm_defs.vh"

module sk_irm_cache_engine (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     alloc,
    input  wire [`IRM_HANDLE_W-1:0] alloc_handle,
    input  wire [   `IRM_SET_W-1:0] alloc_set,
    input  wire                     join_slot,
    input  wire [   `IRM_SLOTS-1:0] join_bit,
    input  wire                     take_replay,
    input  wire                     take_fill,
    input  wire                     back_slot,
    input  wire [   `IRM_SLOTS-1:0] back_bit,
    input  wire                     bouncing,
    input  wire                     held,
    input  wire                     in_cycle1,
    input  wire                     inv,
    input  wire [`IRM_HANDLE_W-1:0] inv_handle,
    input  wire [`IRM_HANDLE_W-1:0] inv_mask,
    input  wire                     read_take,
    input  wire                     beat,
    input  wire                     beat_error,
    input  wire                     beat_bad,
    input  wire [ `IRM_ENTRY_W-1:0] beat_data,
    input  wire [`IRM_HANDLE_W-1:0] beyond,
    output wire                     open,
    output wire                     want_read,
    output wire                     joinable,
    output wire                     want_fill,
    output wire                     want_replay,
    output wire                     stale,
    output wire [`IRM_HANDLE_W-1:0] handle,
    output wire [   `IRM_SET_W-1:0] set,
    output wire [   `IRM_SLOTS-1:0] mask,
    output wire [   `IRM_SLOTS-1:0] first,
    output wire [ `IRM_ENTRY_W-1:0] entry,
    output wire                     error,
    output wire                     range_fault,
    output wire                     bad
);

  localparam SLOTS = `IRM_SLOTS;
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_READ = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT = 3'd2;
  localparam [STATE_W-1:0] ST_FILL = 3'd3;
  localparam [STATE_W-1:0] ST_REPLAY = 3'd4;

  reg [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  reg stale_reg;
  reg [SLOTS-1:0] mask_reg;
  reg [SLOTS-1:0] first_reg;
  reg [SLOTS-1:0] above_reg;
  reg [`IRM_HANDLE_W-1:0] handle_reg;
  reg [`IRM_SET_W-1:0] set_reg;
  reg [`IRM_ENTRY_W-1:0] entry_reg;
  reg error_reg;
  reg range_fault_reg;
  reg bad_reg;

  wire                     inv_hit = inv && (state_reg != ST_IDLE) &&
      (((handle_reg ^ inv_handle) & inv_mask) == {`IRM_HANDLE_W{1'b0}});
  wire stale_now = stale_reg || inv_hit;
  wire keep = beat && (state_reg == ST_WAIT) && !stale_now;

  // every read, the first and each one again, is checked against the table
  // size of its own cycle. A handle beyond the table ends the read without a
  // memory access, and its replays fault as a handle out of range.
  wire in_range = !(|({1'b0, handle_reg[`IRM_HANDLE_W-1:1]} & beyond));
  wire range_end = (state_reg == ST_READ) && !in_range;

  // replays take the waiting slots round robin, the lowest above the slot
  // replayed last and then the lowest, so a slot that joins late cannot pass
  // one that waits. The next slot is kept one-hot in a register so that the
  // request arbiter never waits for a 32-bit search.
  wire [SLOTS-1:0] added = ({SLOTS{join_slot}} & join_bit) | ({SLOTS{back_slot}} & back_bit);
  wire [SLOTS-1:0] kept = mask_reg | added;
  wire [SLOTS-1:0] rest = (mask_reg & ~first_reg) | added;
  wire [SLOTS-1:0] above_next = ~((first_reg << 1) - 1'b1);
  wire [SLOTS-1:0] kept_above = kept & above_reg;
  wire [SLOTS-1:0] rest_above = rest & above_next;
  wire [SLOTS-1:0] kept_first = (|kept_above) ? kept_above & (~kept_above + 1'b1) :
      kept & (~kept + 1'b1);
  wire [SLOTS-1:0] rest_first = (|rest_above) ? rest_above & (~rest_above + 1'b1) :
      rest & (~rest + 1'b1);
  wire [SLOTS-1:0] mask_next = take_replay ? rest : kept;

  // a stale engine reads again only once none of its operations is between
  // the request and cycle 1, so that each of them meets the stale bit there
  wire filled = (state_reg == ST_FILL) || (state_reg == ST_REPLAY);
  wire quiet = !held && !in_cycle1;
  wire reread = stale_reg && filled && quiet && ((|mask_reg) || join_slot);
  wire close = (state_reg == ST_REPLAY) && !(|mask_reg) && !held && !back_slot && !join_slot &&
      !bouncing;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: begin
        if (alloc) begin
          state_next = ST_READ;
        end
      end
      ST_READ: begin
        if (read_take) begin
          state_next = ST_WAIT;
        end else if (range_end) begin
          state_next = ST_REPLAY;
        end
      end
      ST_WAIT: begin
        if (beat) begin
          state_next = stale_now ? ST_READ : beat_error ? ST_REPLAY : ST_FILL;
        end
      end
      ST_FILL: begin
        if (reread) begin
          state_next = ST_READ;
        end else if (take_fill) begin
          state_next = ST_REPLAY;
        end
      end
      ST_REPLAY: begin
        if (close) begin
          state_next = ST_IDLE;
        end else if (reread) begin
          state_next = ST_READ;
        end
      end
      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      stale_reg <= 1'b0;
      mask_reg  <= {SLOTS{1'b0}};
      first_reg <= {SLOTS{1'b0}};
      above_reg <= {SLOTS{1'b1}};
    end else begin
      state_reg <= state_next;
      mask_reg  <= mask_next;
      first_reg <= take_replay ? rest_first : kept_first;
      if (take_replay) begin
        above_reg <= above_next;
      end

      // an invalidation in the cycle of the read's issue or of its range end
      // keeps the mark, so the engine may read once more than needed
      if (close) begin
        stale_reg <= 1'b0;
      end else begin
        stale_reg <= inv_hit || (stale_reg && !read_take && !range_end);
      end
    end
  end

  always @(posedge clk) begin
    if (alloc) begin
      handle_reg <= alloc_handle;
      set_reg    <= alloc_set;
    end
    if (keep) begin
      entry_reg <= beat_data;
      error_reg <= beat_error;
      range_fault_reg <= 1'b0;
      bad_reg <= beat_bad;
    end
    if (range_end) begin
      error_reg <= 1'b1;
      range_fault_reg <= 1'b1;
    end
  end

  assign open = state_reg != ST_IDLE;
  assign want_read = (state_reg == ST_READ) && in_range;
  assign joinable = (state_reg == ST_READ) || (state_reg == ST_WAIT) || (state_reg == ST_FILL);
  assign want_fill = (state_reg == ST_FILL) && !stale_reg;
  assign want_replay = (state_reg == ST_REPLAY) && !stale_reg && (|mask_reg);
  assign stale = stale_reg;
  assign handle = handle_reg;
  assign set = set_reg;
  assign mask = mask_reg;
  assign first = first_reg;
  assign entry = entry_reg;
  assign error = error_reg;
  assign range_fault = range_fault_reg;
  assign bad = bad_reg;

endmodule
