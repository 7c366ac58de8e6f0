`include "sk_defs.vh"

module sk_req_epoch #(
    parameter EPOCH_W = 2
) (
    input wire clk,
    input wire rst_n,

    input  wire               alloc_valid,
    output wire [EPOCH_W-1:0] cur_epoch,

    input wire                 pop_valid,
    input wire [  EPOCH_W-1:0] pop_epoch,
    input wire [`SK_TAG_W-1:0] pop_tag,
    input wire                 pop_release,

    input  wire                 s_rel_valid,
    output wire                 s_rel_ready,
    input  wire [`SK_TAG_W-1:0] s_rel_tag,

    input  wire fn_valid,
    output wire fn_ready,
    input  wire fn_dma,
    output wire fn_done
);

  localparam EPOCHS = 1 << EPOCH_W;
  localparam TAGS = 1 << `SK_TAG_W;
  localparam FLIGHT_W = `SK_SLOT_W + 1;
  localparam HELD_W = `SK_TAG_W + 1;

  reg [EPOCH_W-1:0] cur_reg;
  reg [FLIGHT_W-1:0] flight_reg[0:EPOCHS-1];
  reg [HELD_W-1:0] held_reg[0:EPOCHS-1];
  reg [TAGS-1:0] tag_out_reg;
  reg [EPOCH_W-1:0] tag_epoch_reg[0:TAGS-1];
  reg fence_reg;
  reg fence_dma_reg;
  reg done_reg;
  reg rel_ready_reg;

  // response and release are registered before they reach the counters
  reg pop_valid_reg;
  reg [EPOCH_W-1:0] pop_epoch_reg;
  reg [`SK_TAG_W-1:0] pop_tag_reg;
  reg pop_release_reg;
  reg rel_valid_reg;
  reg [`SK_TAG_W-1:0] rel_tag_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pop_valid_reg <= 1'b0;
      rel_valid_reg <= 1'b0;
      rel_ready_reg <= 1'b0;
    end else begin
      pop_valid_reg <= pop_valid;
      rel_valid_reg <= s_rel_valid && s_rel_ready;
      rel_ready_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    pop_epoch_reg   <= pop_epoch;
    pop_tag_reg     <= pop_tag;
    pop_release_reg <= pop_release;
    rel_tag_reg     <= s_rel_tag;
  end

  // releases of tags that are not outstanding are dropped
  wire rel_hit = rel_valid_reg && tag_out_reg[rel_tag_reg];
  wire [EPOCH_W-1:0] rel_epoch = tag_epoch_reg[rel_tag_reg];
  wire hold = pop_valid_reg && pop_release_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag_out_reg <= {TAGS{1'b0}};
    end else begin
      if (rel_hit) begin
        tag_out_reg[rel_tag_reg] <= 1'b0;
      end
      if (hold) begin
        tag_out_reg[pop_tag_reg] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (hold) begin
      tag_epoch_reg[pop_tag_reg] <= pop_epoch_reg;
    end
  end

  // counters per epoch
  wire [EPOCH_W-1:0] next_epoch = cur_reg + 1'b1;
  wire fence_go = fn_valid && fn_ready;
  reg [EPOCHS-1:0] flight_drained;
  reg [EPOCHS-1:0] held_drained;

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (e = 0; e < EPOCHS; e = e + 1) begin
        flight_reg[e] <= {FLIGHT_W{1'b0}};
        held_reg[e]   <= {HELD_W{1'b0}};
      end
    end else begin
      for (e = 0; e < EPOCHS; e = e + 1) begin
        flight_reg[e] <= flight_reg[e] +
            {{(FLIGHT_W - 1) {1'b0}}, alloc_valid && cur_reg == e[EPOCH_W-1:0]} -
            {{(FLIGHT_W - 1) {1'b0}}, pop_valid_reg && pop_epoch_reg == e[EPOCH_W-1:0]};
        held_reg[e] <= held_reg[e] +
            {{(HELD_W - 1) {1'b0}}, hold && pop_epoch_reg == e[EPOCH_W-1:0]} -
            {{(HELD_W - 1) {1'b0}}, rel_hit && rel_epoch == e[EPOCH_W-1:0]};
      end
    end
  end

  always @(*) begin
    for (e = 0; e < EPOCHS; e = e + 1) begin
      flight_drained[e] = flight_reg[e] == {FLIGHT_W{1'b0}} || cur_reg == e[EPOCH_W-1:0];
      held_drained[e]   = held_reg[e] == {HELD_W{1'b0}} || cur_reg == e[EPOCH_W-1:0];
    end
  end

  // fences: the epoch advances at acceptance and the fence completes once
  // every older epoch has drained
  wire next_clear = flight_reg[next_epoch] == {FLIGHT_W{1'b0}} &&
      held_reg[next_epoch] == {HELD_W{1'b0}};
  wire drained = (&flight_drained) && (!fence_dma_reg || (&held_drained));

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_reg       <= {EPOCH_W{1'b0}};
      fence_reg     <= 1'b0;
      fence_dma_reg <= 1'b0;
      done_reg      <= 1'b0;
    end else begin
      done_reg <= fence_reg && drained;
      if (fence_go) begin
        cur_reg       <= next_epoch;
        fence_reg     <= 1'b1;
        fence_dma_reg <= fn_dma;
      end else if (fence_reg && drained) begin
        fence_reg <= 1'b0;
      end
    end
  end

  assign cur_epoch = cur_reg;
  assign fn_ready = !fence_reg && !done_reg && next_clear && rst_n;
  assign fn_done = done_reg && rst_n;
  assign s_rel_ready = rel_ready_reg;

endmodule
