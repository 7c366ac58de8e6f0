`include "sk_defs.vh"

module sk_req_order_sva (
    input wire clk,
    input wire rst_n,

    input wire                  s_req_valid,
    input wire                  s_req_ready,
    input wire [ `SK_TAG_W-1:0] s_req_tag,
    input wire [ `SK_RID_W-1:0] s_req_rid,
    input wire                  s_req_write,
    input wire [`SK_KIND_W-1:0] s_req_kind,
    input wire                  m_rsp_valid,
    input wire                  m_rsp_ready,
    input wire [ `SK_TAG_W-1:0] m_rsp_tag,
    input wire                  m_rsp_status,
    input wire                  s_rel_valid,
    input wire                  s_rel_ready,
    input wire [ `SK_TAG_W-1:0] s_rel_tag,
    input wire                  fn_valid,
    input wire                  fn_ready,
    input wire                  fn_dma,
    input wire                  fn_done,

    input wire                  alloc_valid,
    input wire [`SK_SLOT_W-1:0] alloc_slot,
    input wire                  pop_valid,
    input wire [`SK_SLOT_W-1:0] pop_slot,
    input wire [ `SK_SLOTS-1:0] free_vec
);

  localparam TAGS = 1 << `SK_TAG_W;
  localparam KEY_W = `SK_RID_W + 1;
  localparam STREAMS = 1 << KEY_W;

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  wire accept = s_req_valid && s_req_ready;
  wire respond = m_rsp_valid && m_rsp_ready;
  wire posted = s_req_write && s_req_kind != `SK_KIND_ATS;
  wire dma_kind = s_req_kind == `SK_KIND_UNTRANSLATED || s_req_kind == `SK_KIND_TRANSLATED;
  wire [KEY_W-1:0] accept_key = {s_req_rid, posted};

  // the root complex's view of every tag
  bit inflight[TAGS];
  bit awaiting[TAGS];
  bit tag_dma[TAGS];
  bit [KEY_W-1:0] tag_key[TAGS];
  int unsigned tag_index[TAGS];
  int unsigned stream_accepted[STREAMS];
  int unsigned stream_answered[STREAMS];
  int inflight_count;

  wire released = s_rel_valid && s_rel_ready && awaiting[s_rel_tag];
  wire needs_release = respond && m_rsp_status == `SK_RSP_OK && tag_dma[m_rsp_tag];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) begin
        if (inflight[t]) stream_answered[tag_key[t]] = stream_accepted[tag_key[t]];
        inflight[t] = 1'b0;
        awaiting[t] = 1'b0;
      end
      inflight_count = 0;
    end else begin
      if (respond && inflight[m_rsp_tag]) begin
        inflight[m_rsp_tag] = 1'b0;
        awaiting[m_rsp_tag] = needs_release;
        stream_answered[tag_key[m_rsp_tag]] = stream_answered[tag_key[m_rsp_tag]] + 1;
        inflight_count = inflight_count - 1;
      end
      if (released) awaiting[s_rel_tag] = 1'b0;
      if (accept) begin
        inflight[s_req_tag] = 1'b1;
        tag_dma[s_req_tag] = dma_kind;
        tag_key[s_req_tag] = accept_key;
        tag_index[s_req_tag] = stream_accepted[accept_key];
        stream_accepted[accept_key] = stream_accepted[accept_key] + 1;
        inflight_count = inflight_count + 1;
      end
    end
  end

  // slots as the port handshakes fill and empty them
  bit                 slot_busy  [`SK_SLOTS];
  bit [`SK_TAG_W-1:0] slot_tag   [`SK_SLOTS];
  int                 busy_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < `SK_SLOTS; k++) slot_busy[k] = 1'b0;
      busy_count = 0;
    end else begin
      if (pop_valid && slot_busy[pop_slot]) begin
        slot_busy[pop_slot] = 1'b0;
        busy_count = busy_count - 1;
      end
      if (alloc_valid) begin
        if (!slot_busy[alloc_slot]) busy_count = busy_count + 1;
        slot_busy[alloc_slot] = 1'b1;
        slot_tag[alloc_slot]  = s_req_tag;
      end
    end
  end

  // tags that the fence in progress must wait for
  wire fence_go = fn_valid && fn_ready;
  bit fence_dma;
  bit covered[TAGS];
  int covered_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < TAGS; t++) covered[t] = 1'b0;
      covered_count = 0;
      fence_dma = 1'b0;
    end else if (fence_go) begin
      covered_count = 0;
      for (int t = 0; t < TAGS; t++) begin
        covered[t] = (inflight[t] && !(respond && m_rsp_tag == t)) ||
            (fn_dma && awaiting[t] && !(released && s_rel_tag == t)) ||
            (fn_dma && needs_release && m_rsp_tag == t) || (accept && s_req_tag == t);
        if (covered[t]) covered_count = covered_count + 1;
      end
      fence_dma = fn_dma;
    end else begin
      if (respond && covered[m_rsp_tag] && !(fence_dma && needs_release)) begin
        covered[m_rsp_tag] = 1'b0;
        covered_count = covered_count - 1;
      end
      if (released && covered[s_rel_tag]) begin
        covered[s_rel_tag] = 1'b0;
        covered_count = covered_count - 1;
      end
    end
  end

  // responses of one stream leave in acceptance order
  a_stream_order :
  assert property (respond |-> tag_index[m_rsp_tag] == stream_answered[tag_key[m_rsp_tag]]);

  // one response for each accepted tag, none for a tag that is not outstanding
  a_rsp_outstanding :
  assert property (respond |-> inflight[m_rsp_tag]);
  a_rsp_slot :
  assert property (pop_valid |-> slot_busy[pop_slot] && slot_tag[pop_slot] == m_rsp_tag);

  // a request takes a free slot, and every held slot holds one outstanding tag
  a_alloc_free :
  assert property (alloc_valid |-> free_vec[alloc_slot] && !slot_busy[alloc_slot]);
  a_slots_held :
  assert property (busy_count == inflight_count);

  genvar k;
  for (k = 0; k < `SK_SLOTS; k = k + 1) begin : g_slot
    a_busy_not_free :
    assert property (slot_busy[k] |-> !free_vec[k]);
    // a slot whose response has left is free again once its event has gone,
    // and events leave oldest first, one a cycle
    a_slot_returns :
    assert property (!slot_busy[k] && !free_vec[k] |-> ##[1:`SK_SLOTS+1] (free_vec[k] || slot_busy[k]));
  end

  // a fence completes only after every tag that it covers
  a_fence_drained :
  assert property (fn_done |-> covered_count == 0);

  c_fence_dma :
  cover property (fn_done && fence_dma && $past(covered_count) != 0);
  c_stream_wait :
  cover property (respond && tag_index[m_rsp_tag] != 0);

endmodule

bind sk_req sk_req_order_sva u_order_sva (.*);
