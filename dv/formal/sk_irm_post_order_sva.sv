`include "sk_irm_defs.vh"

module sk_irm_post_order_sva (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        pb_valid,
    input logic [`IRM_WORD_ADDR_W-1:0] pb_word,
    input logic [                63:0] pb_mask,
    input logic                        eng_aw_valid,
    input logic                        eng_aw_ready,
    input logic [   `IRM_ENGINE_W-1:0] eng_aw_engine,
    input logic [     `IRM_ATOP_W-1:0] eng_aw_atop,
    input logic [                63:0] eng_aw_operand,
    input logic                        eng_r_valid,
    input logic [   `IRM_ENGINE_W-1:0] eng_r_engine,
    input logic                        eng_b_valid,
    input logic [   `IRM_ENGINE_W-1:0] eng_b_engine,
    input logic [    `IRM_ENGINES-1:0] eng_merge
);

  localparam ENGINES = `IRM_ENGINES;
  localparam ENTRIES = `IRM_PBUFS;
  localparam WORD_W = `IRM_WORD_ADDR_W;
  localparam WORDS_W = 2;
  localparam [3:0] IDLE = 4'd0;
  localparam [3:0] STORE_REQ = 4'd1;
  localparam [3:0] STORE_AW = 4'd2;
  localparam [3:0] LOAD_AW = 4'd5;
  localparam [3:0] FAULT = 4'd8;

  // engine and buffer state
  logic [       3:0] state[ENGINES];
  logic [WORD_W-1:0] word [ENGINES];
  logic [      63:0] mask [ENGINES];
  logic [ENGINES-1:0] epoch;
  logic [ENGINES-1:0] busy;
  logic [ENGINES-1:0] open;
  for (genvar e = 0; e < ENGINES; e++) begin : g_state
    assign state[e] = g_engine[e].u_engine.state_reg;
    assign word[e] = g_engine[e].u_engine.word_reg;
    assign mask[e] = g_engine[e].u_engine.mask_reg;
    assign epoch[e] = g_engine[e].u_engine.epoch_reg;
    assign busy[e] = state[e] != IDLE;
    assign open[e] = state[e] == STORE_REQ || state[e] == STORE_AW;
  end

  wire [ENTRIES-1:0] entry_valid = u_buffer.valid_reg;
  wire [ENTRIES-1:0] entry_epoch = u_buffer.epoch_reg;

  // memory: a response only for an atomic in flight, by engine
  wire aw_taken = eng_aw_valid && eng_aw_ready;
  wire aw_load = eng_aw_atop == `IRM_ATOP_LOAD_SET;
  logic [ENGINES-1:0] b_due;
  logic [ENGINES-1:0] r_due;
  always @(posedge clk) begin
    if (!rst_n) begin
      b_due <= '0;
      r_due <= '0;
    end else begin
      for (int e = 0; e < ENGINES; e++) begin
        if (aw_taken && eng_aw_engine == e) b_due[e] <= 1'b1;
        else if (eng_b_valid && eng_b_engine == e) b_due[e] <= 1'b0;
        if (aw_taken && aw_load && eng_aw_engine == e) r_due[e] <= 1'b1;
        else if (eng_r_valid && eng_r_engine == e) r_due[e] <= 1'b0;
      end
    end
  end

  m_b_due :
  assume property (@(posedge clk) disable iff (!rst_n) eng_b_valid |-> b_due[eng_b_engine]);
  m_r_due :
  assume property (@(posedge clk) disable iff (!rst_n) eng_r_valid |-> r_due[eng_r_engine]);
  m_room :
  assume property (@(posedge clk) disable iff (!rst_n)
      pb_valid |-> u_buffer.count_reg != ENTRIES);
  m_words :
  assume property (@(posedge clk) disable iff (!rst_n)
      pb_valid |-> pb_word[WORD_W-1:WORDS_W] == '0);

  // a posting merges into one posting or takes one entry
  wire [2:0] places = 3'(|eng_merge) + 3'(|u_buffer.match) + 3'(u_buffer.alloc);
  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) pb_valid |-> places == 3'd1);

  // the address stage belongs to the one engine that asked for it, and its
  // store carries every bit merged so far
  a_aw_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid |-> state[eng_aw_engine] == (aw_load ? LOAD_AW : STORE_AW));
  a_store_operand :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && eng_aw_atop == `IRM_ATOP_STORE_SET |-> eng_aw_operand == mask[eng_aw_engine]);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_check
    a_merge_open :
    assert property (@(posedge clk) disable iff (!rst_n)
        eng_merge[e] |-> state[e] == STORE_REQ ||
        (state[e] == STORE_AW && !(aw_taken && eng_aw_engine == e)));
    a_aw_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        state[e] == STORE_AW || state[e] == LOAD_AW |-> eng_aw_valid && eng_aw_engine == e);
    a_state_range :
    assert property (@(posedge clk) disable iff (!rst_n) state[e] <= FAULT);
    a_engine_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        busy[e] |-> word[e][WORD_W-1:WORDS_W] == '0);

    for (genvar f = e + 1; f < ENGINES; f++) begin : g_other
      // one posting of a word in the engines at a time
      a_word_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          busy[e] && busy[f] |-> word[e] != word[f]);
      a_open_once :
      assert property (@(posedge clk) disable iff (!rst_n)
          open[e] && open[f] |-> word[e] != word[f] || epoch[e] != epoch[f]);
    end

    for (genvar k = 0; k < ENTRIES; k++) begin : g_entry
      a_wait_holder :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[k] && busy[e] && word[e] == u_buffer.word_reg[k] |->
          u_buffer.wait_reg[k][e]);
      a_open_alone :
      assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[k] && open[e] && word[e] == u_buffer.word_reg[k] |->
          epoch[e] != entry_epoch[k]);
    end
  end

  // an engine takes exactly one entry
  wire [ENTRIES-1:0] take_vec = u_buffer.take_vec;
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) u_buffer.take |-> $onehot(take_vec));

  for (genvar i = 0; i < ENTRIES; i++) begin : g_entry_check
    a_entry_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid[i] |-> u_buffer.word_reg[i][WORD_W-1:WORDS_W] == '0);

    for (genvar j = 0; j < ENTRIES; j++) begin : g_younger
      if (i != j) begin : g_age
        // the age pairs form an order
        logic ordered;
        always @(*) begin
          ordered = 1'b1;
          for (int k = 0; k < ENTRIES; k++) begin
            if (k != i && k != j && entry_valid[k] && u_buffer.elder[j*ENTRIES+k] &&
                !u_buffer.elder[i*ENTRIES+k]) begin
              ordered = 1'b0;
            end
          end
        end
        a_age_order :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_valid[i] && entry_valid[j] && u_buffer.elder[i*ENTRIES+j] |-> ordered);
      end
      if (i < j) begin : g_pair
        localparam PAIR = i * ENTRIES - i * (i + 1) / 2 + j - i - 1;
        a_same_pair :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_valid[i] && entry_valid[j] |->
            u_buffer.same_pairs[PAIR] == (u_buffer.word_reg[i] == u_buffer.word_reg[j]));
        a_entry_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            entry_valid[i] && entry_valid[j] && u_buffer.word_reg[i] == u_buffer.word_reg[j] |->
            entry_epoch[i] != entry_epoch[j]);
      end
    end
  end

  c_merge_waiting_store :
  cover property (@(posedge clk) disable iff (!rst_n) |(eng_merge) && eng_aw_valid && !aw_load);
  c_entry_waits :
  cover property (@(posedge clk) disable iff (!rst_n) |(entry_valid & ~u_buffer.eligible));

endmodule

bind sk_irm_post sk_irm_post_order_sva u_order_sva (.*);
