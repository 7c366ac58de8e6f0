`include "sk_irm_defs.vh"

module mutant57_miter (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pb_valid,
    input logic [`IRM_WORD_ADDR_W-1:0] pb_word,
    input logic [                63:0] pb_mask,
    input logic                        pb_urgent,
    input logic                        pb_epoch,
    input logic [      `IRM_RID_W-1:0] pb_rid,
    input logic [   `IRM_HANDLE_W-1:0] pb_handle,
    input logic                        eng_merge,
    input logic [    `IRM_ENGINES-1:0] eng_idle,
    input logic [    `IRM_ENGINES-1:0] eng_freeing,
    input logic [    `IRM_ENGINES-1:0] eng_holds_word
);

  localparam ENTRIES = `IRM_PBUFS;
  localparam ENGINES = `IRM_ENGINES;
  localparam WORD_BITS = 64;
  localparam PAIRS = ENTRIES * (ENTRIES - 1) / 2;

  logic [         ENGINES-1:0] gold_take_engine;
  logic [`IRM_WORD_ADDR_W-1:0] gold_take_word;
  logic [       WORD_BITS-1:0] gold_take_mask;
  logic                        gold_take_urgent;
  logic                        gold_take_epoch;
  logic [      `IRM_RID_W-1:0] gold_take_rid;
  logic [   `IRM_HANDLE_W-1:0] gold_take_handle;
  logic [                 1:0] gold_busy;
  logic [       `IRM_PBUF_W:0] gold_count_next;

  logic [         ENGINES-1:0] gate_take_engine;
  logic [`IRM_WORD_ADDR_W-1:0] gate_take_word;
  logic [       WORD_BITS-1:0] gate_take_mask;
  logic                        gate_take_urgent;
  logic                        gate_take_epoch;
  logic [      `IRM_RID_W-1:0] gate_take_rid;
  logic [   `IRM_HANDLE_W-1:0] gate_take_handle;
  logic [                 1:0] gate_busy;
  logic [       `IRM_PBUF_W:0] gate_count_next;

  sk_irm_post_buffer #(
      .WORD_BITS(WORD_BITS)
  ) gold (
      .clk           (clk),
      .rst_n         (rst_n),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_mask       (pb_mask),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .eng_merge     (eng_merge),
      .eng_idle      (eng_idle),
      .eng_freeing   (eng_freeing),
      .eng_holds_word(eng_holds_word),
      .take_engine   (gold_take_engine),
      .take_word     (gold_take_word),
      .take_mask     (gold_take_mask),
      .take_urgent   (gold_take_urgent),
      .take_epoch    (gold_take_epoch),
      .take_rid      (gold_take_rid),
      .take_handle   (gold_take_handle),
      .busy          (gold_busy),
      .count_next    (gold_count_next)
  );

  sk_irm_post_buffer_gate #(
      .WORD_BITS(WORD_BITS)
  ) gate (
      .clk           (clk),
      .rst_n         (rst_n),
      .pb_valid      (pb_valid),
      .pb_word       (pb_word),
      .pb_mask       (pb_mask),
      .pb_urgent     (pb_urgent),
      .pb_epoch      (pb_epoch),
      .pb_rid        (pb_rid),
      .pb_handle     (pb_handle),
      .eng_merge     (eng_merge),
      .eng_idle      (eng_idle),
      .eng_freeing   (eng_freeing),
      .eng_holds_word(eng_holds_word),
      .take_engine   (gate_take_engine),
      .take_word     (gate_take_word),
      .take_mask     (gate_take_mask),
      .take_urgent   (gate_take_urgent),
      .take_epoch    (gate_take_epoch),
      .take_rid      (gate_take_rid),
      .take_handle   (gate_take_handle),
      .busy          (gate_busy),
      .count_next    (gate_count_next)
  );

  logic initialized = 1'b0;
  always @(posedge clk) initialized <= 1'b1;
  always @(*) if (!initialized) assume (!rst_n);

  // outputs
  always @(*) begin
    if (initialized) begin
      a_take_engine : assert (gold_take_engine == gate_take_engine);
      a_take_word : assert (gold_take_word == gate_take_word);
      a_take_mask : assert (gold_take_mask == gate_take_mask);
      a_take_urgent : assert (gold_take_urgent == gate_take_urgent);
      a_take_epoch : assert (gold_take_epoch == gate_take_epoch);
      a_take_rid : assert (gold_take_rid == gate_take_rid);
      a_take_handle : assert (gold_take_handle == gate_take_handle);
      a_busy : assert (gold_busy == gate_busy);
      a_count_next : assert (gold_count_next == gate_count_next);
    end
  end

  // reset state
  always @(*) begin
    if (initialized) begin
      a_valid : assert (gold.valid_reg == gate.valid_reg);
      a_epoch : assert (gold.epoch_reg == gate.epoch_reg);
      a_count : assert (gold.count_reg == gate.count_reg);
      a_first_pairs : assert (gold.first_pairs == gate.first_pairs);
      a_same_pairs : assert (gold.same_pairs == gate.same_pairs);
    end
  end

  // entry fields match only while the entry is valid. The data registers have
  // no reset in either copy, so a free entry may hold different values, as
  // its urgent bit does.
  for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
    always @(*) begin
      if (initialized) begin
        a_wait : assert (gold.wait_reg[k] == gate.wait_reg[k]);
        if (gold.valid_reg[k]) begin
          a_urgent : assert (gold.urgent_reg[k] == gate.urgent_reg[k]);
          a_word : assert (gold.word_reg[k] == gate.word_reg[k]);
          a_mask : assert (gold.mask_reg[k] == gate.mask_reg[k]);
          a_rid : assert (gold.rid_reg[k] == gate.rid_reg[k]);
          a_handle : assert (gold.handle_reg[k] == gate.handle_reg[k]);
        end
      end
    end
  end

endmodule
