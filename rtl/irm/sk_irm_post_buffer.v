`include "sk_irm_defs.vh"

module sk_irm_post_buffer #(
    parameter WORD_BITS = 64
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        pb_valid,
    input  wire [`IRM_WORD_ADDR_W-1:0] pb_word,
    input  wire [       WORD_BITS-1:0] pb_mask,
    input  wire                        pb_urgent,
    input  wire                        pb_epoch,
    input  wire [      `IRM_RID_W-1:0] pb_rid,
    input  wire [   `IRM_HANDLE_W-1:0] pb_handle,
    input  wire                        eng_merge,
    input  wire [    `IRM_ENGINES-1:0] eng_idle,
    input  wire [    `IRM_ENGINES-1:0] eng_freeing,
    input  wire [    `IRM_ENGINES-1:0] eng_holds_word,
    output wire [    `IRM_ENGINES-1:0] take_engine,
    output reg  [`IRM_WORD_ADDR_W-1:0] take_word,
    output reg  [       WORD_BITS-1:0] take_mask,
    output reg                         take_urgent,
    output reg                         take_epoch,
    output reg  [      `IRM_RID_W-1:0] take_rid,
    output reg  [   `IRM_HANDLE_W-1:0] take_handle,
    output wire [                 1:0] busy,
    output wire [       `IRM_PBUF_W:0] count_next
);

  localparam ENTRIES = `IRM_PBUFS;
  localparam ENGINES = `IRM_ENGINES;
  localparam COUNT_W = `IRM_PBUF_W + 1;
  localparam PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  reg  [         ENTRIES-1:0] valid_reg;
  reg  [`IRM_WORD_ADDR_W-1:0] word_reg    [0:ENTRIES-1];
  reg  [       WORD_BITS-1:0] mask_reg    [0:ENTRIES-1];
  reg  [         ENTRIES-1:0] urgent_reg;
  reg  [         ENTRIES-1:0] epoch_reg;
  reg  [      `IRM_RID_W-1:0] rid_reg     [0:ENTRIES-1];
  reg  [   `IRM_HANDLE_W-1:0] handle_reg  [0:ENTRIES-1];
  // a bit for every engine that holds the word of the entry, which may
  // start only when all are clear
  reg  [         ENGINES-1:0] wait_reg    [0:ENTRIES-1];
  reg  [         COUNT_W-1:0] count_reg;

  // pairs of entries, upper triangle packed row by row: first_pairs is set
  // when the lower entry was allocated before the higher one, same_pairs when
  // both hold one word
  wire [           PAIRS-1:0] first_pairs;
  wire [           PAIRS-1:0] same_pairs;

  // elder[i*ENTRIES+j] is set when entry j was allocated before entry i
  wire [ ENTRIES*ENTRIES-1:0] elder;
  wire [ ENTRIES*ENTRIES-1:0] same;

  genvar i, j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_row
      for (j = 0; j < ENTRIES; j = j + 1) begin : g_col
        if (i < j) begin : g_upper
          localparam PAIR = i * ENTRIES - i * (i + 1) / 2 + j - i - 1;
          assign elder[i*ENTRIES+j] = !first_pairs[PAIR];
          assign same[i*ENTRIES+j]  = same_pairs[PAIR];
        end else if (i > j) begin : g_lower
          localparam PAIR = j * ENTRIES - j * (j + 1) / 2 + i - j - 1;
          assign elder[i*ENTRIES+j] = first_pairs[PAIR];
          assign same[i*ENTRIES+j]  = same_pairs[PAIR];
        end else begin : g_diag
          assign elder[i*ENTRIES+j] = 1'b0;
          assign same[i*ENTRIES+j]  = 1'b0;
        end
      end
    end
  endgenerate

  // compare with every entry
  wire [ENTRIES-1:0] word_equal;
  wire [ENTRIES-1:0] match;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_compare
      assign word_equal[i] = valid_reg[i] && (word_reg[i] == pb_word);
      assign match[i] = pb_valid && word_equal[i] && (epoch_reg[i] == pb_epoch);
    end
  endgenerate

  wire alloc = pb_valid && !(|match) && !eng_merge;
  wire [ENTRIES-1:0] free = ~valid_reg;
  wire [ENTRIES-1:0] free_first = free & ~(free - 1'b1);
  wire [ENTRIES-1:0] alloc_vec = free_first & {ENTRIES{alloc}};

  // oldest entry whose word no engine holds
  wire [ENTRIES-1:0] blocked;
  wire [ENTRIES-1:0] eligible;
  wire [ENTRIES-1:0] oldest;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_oldest
      assign blocked[i]  = |wait_reg[i];
      assign eligible[i] = valid_reg[i] && !blocked[i];
      assign oldest[i]   = eligible[i] && !(|(eligible & elder[i*ENTRIES+:ENTRIES]));
    end
  endgenerate

  wire [ENGINES-1:0] idle_first = eng_idle & ~(eng_idle - 1'b1);
  wire take = (|eligible) && (|eng_idle);
  wire [ENTRIES-1:0] take_vec = oldest & {ENTRIES{take}};
  assign take_engine = idle_first & {ENGINES{take}};

  // a merge in the cycle of the take goes along with it
  reg [WORD_BITS-1:0] mask_next[0:ENTRIES-1];
  reg [ENTRIES-1:0] urgent_next;
  integer n;
  always @* begin
    for (n = 0; n < ENTRIES; n = n + 1) begin
      mask_next[n]   = match[n] ? (mask_reg[n] | pb_mask) : mask_reg[n];
      urgent_next[n] = urgent_reg[n] || (match[n] && pb_urgent);
    end
  end

  always @* begin
    take_word   = {`IRM_WORD_ADDR_W{1'b0}};
    take_mask   = {WORD_BITS{1'b0}};
    take_urgent = 1'b0;
    take_epoch  = 1'b0;
    take_rid    = {`IRM_RID_W{1'b0}};
    take_handle = {`IRM_HANDLE_W{1'b0}};
    for (n = 0; n < ENTRIES; n = n + 1) begin
      take_word   = take_word | ({`IRM_WORD_ADDR_W{oldest[n]}} & word_reg[n]);
      take_mask   = take_mask | ({WORD_BITS{oldest[n]}} & mask_next[n]);
      take_urgent = take_urgent | (oldest[n] & urgent_next[n]);
      take_epoch  = take_epoch | (oldest[n] & epoch_reg[n]);
      take_rid    = take_rid | ({`IRM_RID_W{oldest[n]}} & rid_reg[n]);
      take_handle = take_handle | ({`IRM_HANDLE_W{oldest[n]}} & handle_reg[n]);
    end
  end

  // engines that will hold the word of each entry
  wire taken_equal = |(take_vec & word_equal);
  wire [ENTRIES-1:0] taken_same;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_taken
      assign taken_same[i] = |(take_vec & same[i*ENTRIES+:ENTRIES]);
    end
  endgenerate

  reg [ENGINES-1:0] wait_next[0:ENTRIES-1];
  always @* begin
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (alloc_vec[n]) begin
        wait_next[n] = eng_holds_word | (take_engine & {ENGINES{taken_equal}});
      end else begin
        wait_next[n] = (wait_reg[n] & ~eng_freeing) | (take_engine & {ENGINES{taken_same[n]}});
      end
    end
  end

  // entry control
  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg  <= {ENTRIES{1'b0}};
      urgent_reg <= {ENTRIES{1'b0}};
      epoch_reg  <= {ENTRIES{1'b0}};
      count_reg  <= {COUNT_W{1'b0}};
      for (n = 0; n < ENTRIES; n = n + 1) begin
        wait_reg[n] <= {ENGINES{1'b0}};
      end
    end else begin
      valid_reg  <= (valid_reg & ~take_vec) | alloc_vec;
      urgent_reg <= (urgent_next & ~alloc_vec) | ({ENTRIES{pb_urgent}} & alloc_vec);
      epoch_reg  <= (epoch_reg & ~alloc_vec) | ({ENTRIES{pb_epoch}} & alloc_vec);
      count_reg  <= count_next;
      for (n = 0; n < ENTRIES; n = n + 1) begin
        wait_reg[n] <= wait_next[n];
      end
    end
  end

  // entry data
  always @(posedge clk) begin
    for (n = 0; n < ENTRIES; n = n + 1) begin
      if (alloc_vec[n]) begin
        word_reg[n]   <= pb_word;
        mask_reg[n]   <= pb_mask;
        rid_reg[n]    <= pb_rid;
        handle_reg[n] <= pb_handle;
      end else if (match[n]) begin
        mask_reg[n] <= mask_next[n];
      end
    end
  end

  // age and equal words
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_pair_row
      for (j = i + 1; j < ENTRIES; j = j + 1) begin : g_pair_col
        localparam PAIR = i * ENTRIES - i * (i + 1) / 2 + j - i - 1;
        reg first_pair_reg;
        reg same_pair_reg;
        always @(posedge clk) begin
          if (!rst_n) begin
            first_pair_reg <= 1'b0;
            same_pair_reg  <= 1'b0;
          end else if (alloc_vec[j]) begin
            first_pair_reg <= 1'b1;
            same_pair_reg  <= word_equal[i];
          end else if (alloc_vec[i]) begin
            first_pair_reg <= 1'b0;
            same_pair_reg  <= word_equal[j];
          end
        end
        assign first_pairs[PAIR] = first_pair_reg;
        assign same_pairs[PAIR]  = same_pair_reg;
      end
    end
  endgenerate

  wire [COUNT_W-1:0] take_count = {{(COUNT_W - 1) {1'b0}}, take};
  wire [COUNT_W-1:0] alloc_count = {{(COUNT_W - 1) {1'b0}}, alloc};
  assign count_next = count_reg + alloc_count - take_count;

  assign busy[0] = |(valid_reg & ~epoch_reg);
  assign busy[1] = |(valid_reg & epoch_reg);

endmodule
