`include "sk_defs.vh"

// request unit
module sk_cover_req (
    input logic                      clk,
    input logic                      rst_n,
    input logic [      `SK_OP_W-1:0] p1_op,
    input logic [    `SK_SLOT_W-1:0] p1_slot,
    input logic                      p1_cbuf_valid,
    input logic                      c2_stale,
    input logic                      mnt_valid,
    input logic                      mnt_scan,
    input logic                      alloc_valid,
    input logic [     `SK_SLOTS-1:0] replay_grant,
    input logic                      r3_valid,
    input logic                      r3_ev_valid,
    input logic [`SK_EVT_TYPE_W-1:0] r3_ev_type,
    input logic [  `SK_REASON_W-1:0] r3_ev_reason,
    input logic                      wr_valid,
    input logic [    `SK_SLOT_W-1:0] wr_slot,
    input logic [     `SK_RID_W-1:0] wr_rid,
    input logic                      wa_valid,
    input logic [    `SK_SLOT_W-1:0] wa_slot,
    input logic [    `SK_WACK_W-1:0] wa_kind,
    input logic [  `SK_WALKER_W-1:0] wa_walker,
    input logic                      dl_valid,
    input logic [  `SK_WALKER_W-1:0] dl_walker,
    input logic                      dl_rewait_others,
    input logic [     `SK_RID_W-1:0] dl_rid,
    input logic                      inv_window,
    input logic                      ev_valid,
    input logic [`SK_EVT_TYPE_W-1:0] ev_type,
    input logic [  `SK_REASON_W-1:0] ev_reason
);

  covergroup cg_scan_throttle with function sample (bit waited);
    cp_scan_throttle: coverpoint waited {bins waited = {1'b1};}
  endgroup

  covergroup cg_stale_replay with function sample (bit started);
    cp_stale_replay: coverpoint started {bins started = {1'b1};}
  endgroup

  covergroup cg_waiting_slot_window with function sample (bit whole);
    cp_waiting_slot_window: coverpoint whole {bins whole_window = {1'b1};}
  endgroup

  covergroup cg_containment with function sample (bit other);
    cp_containment: coverpoint other {bins other_rid_joined = {1'b1};}
  endgroup

  covergroup cg_check_reason with function sample (bit fetched, bit [7:0] reason);
    cp_check_reason: coverpoint {fetched, reason} {
      bins cached_translated_no_ats = {{1'b0, `SK_IDR_TRANSLATED_NO_ATS}};
      bins cached_ats_no_ats = {{1'b0, `SK_IDR_ATS_NO_ATS}};
      bins cached_length = {{1'b0, `SK_IDR_LENGTH}};
      bins cached_pasid_no_s1 = {{1'b0, `SK_IDR_PASID_NO_S1}};
      bins cached_pasid_range = {{1'b0, `SK_IDR_PASID_RANGE}};
      bins cached_kind = {{1'b0, `SK_IDR_KIND}};
      bins fetched_translated_no_ats = {{1'b1, `SK_IDR_TRANSLATED_NO_ATS}};
      bins fetched_ats_no_ats = {{1'b1, `SK_IDR_ATS_NO_ATS}};
      bins fetched_length = {{1'b1, `SK_IDR_LENGTH}};
      bins fetched_pasid_no_s1 = {{1'b1, `SK_IDR_PASID_NO_S1}};
      bins fetched_pasid_range = {{1'b1, `SK_IDR_PASID_RANGE}};
      bins fetched_kind = {{1'b1, `SK_IDR_KIND}};
    }
  endgroup

  // TABLE_NOT_READABLE always carries the stage-2 flag, and ACCESS, CONTAINED
  // and BLOCKED never do
  covergroup cg_fault_reason with function sample (bit [7:0] reason);
    cp_fault_reason: coverpoint reason {
      bins not_present = {`SK_PF_NOT_PRESENT};
      bins reserved = {`SK_PF_RESERVED};
      bins next_level = {`SK_PF_NEXT_LEVEL};
      bins skipped_bits = {`SK_PF_SKIPPED_BITS};
      bins high_bits = {`SK_PF_HIGH_BITS};
      bins leaf_level = {`SK_PF_LEAF_LEVEL};
      bins access = {`SK_PF_ACCESS};
      bins contained = {`SK_PF_CONTAINED};
      bins blocked = {`SK_PF_BLOCKED};
      bins s2_not_present = {`SK_PF_STAGE2 | `SK_PF_NOT_PRESENT};
      bins s2_reserved = {`SK_PF_STAGE2 | `SK_PF_RESERVED};
      bins s2_next_level = {`SK_PF_STAGE2 | `SK_PF_NEXT_LEVEL};
      bins s2_skipped_bits = {`SK_PF_STAGE2 | `SK_PF_SKIPPED_BITS};
      bins s2_high_bits = {`SK_PF_STAGE2 | `SK_PF_HIGH_BITS};
      bins s2_leaf_level = {`SK_PF_STAGE2 | `SK_PF_LEAF_LEVEL};
      bins s2_table_not_readable = {`SK_PF_STAGE2 | `SK_PF_TABLE_NOT_READABLE};
    }
  endgroup

  cg_scan_throttle u_scan_throttle = new;
  cg_stale_replay u_stale_replay = new;
  cg_waiting_slot_window u_waiting_slot_window = new;
  cg_containment u_containment = new;
  cg_check_reason u_check_reason = new;
  cg_fault_reason u_fault_reason = new;

  // pipeline marks
  logic cbuf2, cbuf3;
  logic stale_cbuf3, stale_cbuf4, stale_cbuf5, stale_cbuf6;
  logic window_d;

  // slot state
  logic [`SK_SLOTS-1:0] on_walker;
  logic [`SK_SLOTS-1:0] waiting;
  logic [`SK_SLOTS-1:0] saw_open;
  logic [`SK_WALKER_W-1:0] slot_walker[`SK_SLOTS];
  logic [`SK_RID_W-1:0] slot_rid[`SK_SLOTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cbuf2 <= 1'b0;
      cbuf3 <= 1'b0;
      stale_cbuf3 <= 1'b0;
      stale_cbuf4 <= 1'b0;
      stale_cbuf5 <= 1'b0;
      stale_cbuf6 <= 1'b0;
      window_d <= 1'b0;
    end else begin
      cbuf2 <= p1_op == `SK_OP_LOOKUP && p1_cbuf_valid;
      cbuf3 <= cbuf2;
      stale_cbuf3 <= cbuf2 && c2_stale;
      stale_cbuf4 <= stale_cbuf3;
      stale_cbuf5 <= stale_cbuf4;
      stale_cbuf6 <= wr_valid && stale_cbuf5;
      window_d <= inv_window;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      on_walker <= '0;
      waiting <= '0;
      saw_open <= '0;
    end else begin
      if (wr_valid) slot_rid[wr_slot] <= wr_rid;

      for (int s = 0; s < `SK_SLOTS; s++) begin
        if (p1_op == `SK_OP_LOOKUP && p1_slot == s) begin
          waiting[s]  <= 1'b0;
          saw_open[s] <= 1'b0;
        end else if (waiting[s] && inv_window && !window_d) begin
          saw_open[s] <= 1'b1;
        end
        if (dl_valid && on_walker[s] && slot_walker[s] == dl_walker) begin
          on_walker[s] <= 1'b0;
          if (dl_rewait_others && slot_rid[s] != dl_rid) waiting[s] <= 1'b1;
        end
      end

      if (wa_valid) begin
        if (wa_kind == `SK_WACK_START || wa_kind == `SK_WACK_JOIN) begin
          on_walker[wa_slot] <= 1'b1;
          slot_walker[wa_slot] <= wa_walker;
        end else if (wa_kind == `SK_WACK_WAIT) begin
          waiting[wa_slot] <= 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (mnt_valid && mnt_scan && (alloc_valid || |replay_grant)) u_scan_throttle.sample(1'b1);

      if (wa_valid && stale_cbuf6 && wa_kind == `SK_WACK_START) u_stale_replay.sample(1'b1);

      if (!inv_window && window_d) begin
        for (int s = 0; s < `SK_SLOTS; s++) begin
          if (waiting[s] && saw_open[s] && !(p1_op == `SK_OP_LOOKUP && p1_slot == s)) begin
            u_waiting_slot_window.sample(1'b1);
          end
        end
      end

      if (dl_valid && dl_rewait_others) begin
        for (int s = 0; s < `SK_SLOTS; s++) begin
          if (on_walker[s] && slot_walker[s] == dl_walker && slot_rid[s] != dl_rid) begin
            u_containment.sample(1'b1);
          end
        end
      end

      if (r3_valid && r3_ev_valid && r3_ev_type == `SK_EVT_INVALID_DEVICE_REQUEST) begin
        u_check_reason.sample(cbuf3, r3_ev_reason);
      end

      if (ev_valid && ev_type == `SK_EVT_IO_PAGE_FAULT) u_fault_reason.sample(ev_reason);
    end
  end

endmodule

// response queue
module sk_cover_rsp (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  r3_valid,
    input logic [`SK_SLOT_W-1:0] r3_slot,
    input logic                  r5_valid,
    input logic [`SK_SLOT_W-1:0] r5_slot,
    input logic [ `SK_SLOTS-1:0] pred_wait_vec,
    input logic                  space
);

  covergroup cg_park_full_queue with function sample (bit parked);
    cp_park_full_queue: coverpoint parked {bins parked = {1'b1};}
  endgroup

  cg_park_full_queue u_park_full_queue = new;

  wire ready3 = r3_valid && !pred_wait_vec[r3_slot];
  wire ready5 = r5_valid && !pred_wait_vec[r5_slot];

  always @(posedge clk) begin
    if (rst_n && !space && (ready3 || ready5)) u_park_full_queue.sample(1'b1);
  end

endmodule

// epochs and fences
module sk_cover_epoch (
    input logic clk,
    input logic rst_n,
    input logic s_rel_valid,
    input logic s_rel_ready,
    input logic fn_valid,
    input logic fn_ready,
    input logic fence_reg,
    input logic done_reg,
    input logic next_clear
);

  covergroup cg_fence_release with function sample (bit same_cycle);
    cp_fence_release: coverpoint same_cycle {bins same_cycle = {1'b1};}
  endgroup

  covergroup cg_epoch_full with function sample (bit waited);
    cp_epoch_full: coverpoint waited {bins waited = {1'b1};}
  endgroup

  cg_fence_release u_fence_release = new;
  cg_epoch_full u_epoch_full = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_rel_valid && s_rel_ready && fn_valid && fn_ready) u_fence_release.sample(1'b1);
      if (fn_valid && !fence_reg && !done_reg && !next_clear) u_epoch_full.sample(1'b1);
    end
  end

endmodule

// walkers
module sk_cover_ptw (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   wr_valid,
    input logic [ `SK_WACK_W-1:0] ask_kind,
    input logic [`SK_WALKERS-1:0] free_avail,
    input logic [`SK_WALKERS-1:0] w_stale,
    input logic                   wa_valid,
    input logic [ `SK_WACK_W-1:0] wa_kind,
    input logic [`SK_WALKER_W-1:0] wa_walker,
    input logic                   dl_valid,
    input logic [`SK_WALKER_W-1:0] dl_walker,
    input logic [   `SK_ST_W-1:0] dl_status
);

  localparam N = `SK_WALKERS;

  covergroup cg_join_offset with function sample (int offset);
    cp_join_offset: coverpoint offset {
      bins before_3 = {-3};
      bins before_2 = {-2};
      bins before_1 = {-1};
      bins at_delivery = {0};
      bins after_1 = {1};
      bins after_2 = {2};
      bins after_3 = {3};
      bins after_4 = {4};
      bins after_5 = {5};
      bins after_6 = {6};
      bins after_7 = {7};
      bins after_8 = {8};
    }
  endgroup

  covergroup cg_stale_delivery with function sample (bit dropped);
    cp_stale_delivery: coverpoint dropped {bins fill_dropped = {1'b1};}
  endgroup

  covergroup cg_walker_wait with function sample (bit all_busy);
    cp_walker_wait: coverpoint all_busy {bins all_busy = {1'b1};}
  endgroup

  cg_join_offset u_join_offset = new;
  cg_stale_delivery u_stale_delivery = new;
  cg_walker_wait u_walker_wait = new;

  // joins in the last cycles and cycles since delivery, per walker
  logic [3:0] joined[N];
  logic [3:0] since_delivery[N];
  logic delivered[N];

  wire answer_join = wa_valid && (wa_kind == `SK_WACK_JOIN || wa_kind == `SK_WACK_RESULT);
  wire answer_start = wa_valid && wa_kind == `SK_WACK_START;

  always_ff @(posedge clk) begin
    for (int w = 0; w < N; w++) begin
      if (!rst_n) begin
        joined[w] <= '0;
        since_delivery[w] <= '0;
        delivered[w] <= 1'b0;
      end else begin
        joined[w] <= {joined[w][2:0], answer_join && wa_walker == w};
        if (dl_valid && dl_walker == w) begin
          delivered[w] <= 1'b1;
          since_delivery[w] <= 4'd1;
        end else begin
          if (answer_start && wa_walker == w) delivered[w] <= 1'b0;
          if (since_delivery[w] != 4'hF) since_delivery[w] <= since_delivery[w] + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int w = 0; w < N; w++) begin
        if (dl_valid && dl_walker == w) begin
          for (int k = 0; k < 3; k++) begin
            if (joined[w][k]) u_join_offset.sample(-(k + 1));
          end
          if (answer_join && wa_walker == w) u_join_offset.sample(0);
        end else if (answer_join && wa_walker == w && delivered[w] && since_delivery[w] <= 8) begin
          u_join_offset.sample(int'(since_delivery[w]));
        end
      end

      if (dl_valid && w_stale[dl_walker] && dl_status == `SK_ST_OK) u_stale_delivery.sample(1'b1);

      if (wr_valid && ask_kind == `SK_WACK_WAIT && free_avail == '0) u_walker_wait.sample(1'b1);
    end
  end

endmodule

// context fetch engine
module sk_cover_ctx (
    input logic clk,
    input logic rst_n,
    input logic cm_merge,
    input logic cm_merge_done,
    input logic cm_ack_valid,
    input logic cm_ack_accept
);

  covergroup cg_fetch_merge with function sample (bit merged);
    cp_fetch_merge: coverpoint merged {bins in_flight = {1'b1};}
  endgroup

  covergroup cg_no_fetch_buffer with function sample (bit refused);
    cp_no_fetch_buffer: coverpoint refused {bins refused = {1'b1};}
  endgroup

  cg_fetch_merge u_fetch_merge = new;
  cg_no_fetch_buffer u_no_fetch_buffer = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cm_merge && !cm_merge_done) u_fetch_merge.sample(1'b1);
      if (cm_ack_valid && !cm_ack_accept) u_no_fetch_buffer.sample(1'b1);
    end
  end

endmodule

// tlb
module sk_cover_tlb (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fill_write,
    input logic                   copy_write,
    input logic [ `SK_SIZE_W-1:0] size5_reg,
    input logic [ `SK_SIZE_W-1:0] t5_size,
    input logic [  `SK_DOM_W-1:0] domain5_reg,
    input logic [`SK_PASID_W-1:0] pasid5_reg,
    input logic [  `SK_VPN_W-1:0] vpn5_reg
);

  localparam KEY_W = `SK_DOM_W + `SK_PASID_W + `SK_VPN_W - 9;

  covergroup cg_splinter_fill with function sample (bit copied);
    cp_splinter_fill: coverpoint copied {bins from_splinter = {1'b1};}
  endgroup

  cg_splinter_fill u_splinter_fill = new;

  // 2 MiB regions last written into the micro-tlb by a walk of a larger page
  bit large_region[bit [KEY_W-1:0]];
  wire [KEY_W-1:0] key5 = {domain5_reg, pasid5_reg, vpn5_reg[`SK_VPN_W-1:9]};

  always @(posedge clk) begin
    if (rst_n) begin
      if (fill_write) begin
        if (size5_reg >= `SK_PAGE_1G) large_region[key5] = 1'b1;
        else if (large_region.exists(key5)) large_region.delete(key5);
      end
      if (copy_write && t5_size == `SK_PAGE_2M && large_region.exists(key5)) begin
        u_splinter_fill.sample(1'b1);
      end
    end
  end

endmodule

// event queue
module sk_cover_evt (
    input logic clk,
    input logic rst_n,
    input logic m0,
    input logic m1,
    input logic d0,
    input logic d1,
    input logic issue,
    input logic ring_full
);

  covergroup cg_event_merge with function sample (bit [1:0] kind);
    cp_event_merge: coverpoint kind {
      bins merged = {2'd1};
      bins merged_at_issue = {2'd2};
    }
  endgroup

  covergroup cg_event_drop with function sample (bit [1:0] kind);
    cp_event_drop: coverpoint kind {
      bins queue_full = {2'd1};
      bins ring_full = {2'd2};
    }
  endgroup

  cg_event_merge u_event_merge = new;
  cg_event_drop u_event_drop = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m0 || m1) u_event_merge.sample(issue ? 2'd2 : 2'd1);
      if (d0 || d1) u_event_drop.sample(ring_full ? 2'd2 : 2'd1);
    end
  end

endmodule

// ats invalidation trackers
module sk_cover_ats (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic [`SK_ITAG_W-1:0] alloc_ptr_reg,
    input logic [          31:0] quar_reg,
    input logic [           1:0] state_reg    [8],
    input logic [          31:0] timer_reg    [8],
    input logic [           7:0] match_vec
);

  localparam T_WAIT = 2'd2;

  covergroup cg_itag_skip with function sample (bit skipped);
    cp_itag_skip: coverpoint skipped {bins quarantined = {1'b1};}
  endgroup

  covergroup cg_ats_race with function sample (bit same_cycle);
    cp_ats_race: coverpoint same_cycle {bins same_cycle = {1'b1};}
  endgroup

  cg_itag_skip u_itag_skip = new;
  cg_ats_race u_ats_race = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (req_valid && req_ready && quar_reg[alloc_ptr_reg]) u_itag_skip.sample(1'b1);
      for (int t = 0; t < 8; t++) begin
        if (match_vec[t] && state_reg[t] == T_WAIT && timer_reg[t] == '0) u_ats_race.sample(1'b1);
      end
    end
  end

endmodule

// block reset
module sk_cover_top (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [ `SK_AXI_ID_W-1:0] m_axi_arid,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic                     m_axi_rlast,
    input logic [ `SK_AXI_ID_W-1:0] m_axi_rid,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [ `SK_AXI_ID_W-1:0] m_axi_awid,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [ `SK_AXI_ID_W-1:0] m_axi_bid,
    input logic                     inv_valid
);

  covergroup cg_reset_in_flight with function sample (bit [2:0] what);
    cp_reset_in_flight: coverpoint what {
      bins walk = {3'd1};
      bins fetch = {3'd2};
      bins command = {3'd3};
      bins event_write = {3'd4};
    }
  endgroup

  cg_reset_in_flight u_reset_in_flight = new;

  int open_id[16];
  logic rst_d;

  always_ff @(posedge clk) begin
    rst_d <= rst_n;
    for (int id = 0; id < 16; id++) begin
      if (!rst_n) begin
        open_id[id] <= 0;
      end else begin
        open_id[id] <= open_id[id]
            + int'(m_axi_arvalid && m_axi_arready && m_axi_arid == id)
            - int'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == id)
            + int'(m_axi_awvalid && m_axi_awready && m_axi_awid == id)
            - int'(m_axi_bvalid && m_axi_bready && m_axi_bid == id);
      end
    end
  end

  function automatic bit open_range(int first, int last);
    for (int id = first; id <= last; id++) if (open_id[id] > 0) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_d && !rst_n) begin
      if (open_range(`SK_AXI_ID_PTW_BASE, `SK_AXI_ID_PTW_BASE + 7)) u_reset_in_flight.sample(3'd1);
      if (open_range(`SK_AXI_ID_CTX_BASE, `SK_AXI_ID_CTX_BASE + 3)) u_reset_in_flight.sample(3'd2);
      if (open_range(`SK_AXI_ID_CMD_RD, `SK_AXI_ID_CMD_WR) || inv_valid) u_reset_in_flight.sample(3'd3);
      if (open_range(`SK_AXI_ID_EVT_WR, `SK_AXI_ID_EVT_WR)) u_reset_in_flight.sample(3'd4);
    end
  end

endmodule

// walker reservation in sk_req
module sk_cover_walker (
    input logic                           clk,
    input logic                           rst_n,
    input logic [          `SK_SLOTS-1:0] wait_vec,
    input logic [          `SK_SLOTS-1:0] capped_reg,
    input logic [`SK_SLOTS*`SK_SLOTS-1:0] older,
    input logic                           wf_valid,
    input logic [          `SK_SLOTS-1:0] wf_grant,
    input logic                           any_wait,
    input logic                           any_open,
    input logic                           two_capped
);

  localparam N = `SK_SLOTS;

  covergroup cg_walker_wait with function sample (bit passed_over);
    cp_walker_wait: coverpoint passed_over {bins rid_limit = {1'b1};}
  endgroup

  covergroup cg_walker_two_capped with function sample (bit none_eligible);
    cp_walker_two_capped: coverpoint none_eligible {bins two_rids = {1'b1};}
  endgroup

  cg_walker_wait u_walker_wait = new;
  cg_walker_two_capped u_walker_two_capped = new;

  // a reservation that passes over an older slot whose requester is capped
  logic passed_over;
  always_comb begin
    passed_over = 1'b0;
    for (int g = 0; g < N; g++) begin
      for (int s = 0; s < N; s++) begin
        if (wf_grant[g] && wait_vec[s] && capped_reg[s] && older[s*N+g]) passed_over = 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && wf_valid && passed_over) u_walker_wait.sample(1'b1);
    if (rst_n && any_wait && !any_open && two_capped) u_walker_two_capped.sample(1'b1);
  end

endmodule

bind sk_req sk_cover_req u_cover_req (.*);
bind sk_req_rsp sk_cover_rsp u_cover_rsp (.*);
bind sk_req_epoch sk_cover_epoch u_cover_epoch (.*);
bind sk_ptw sk_cover_ptw u_cover_ptw (.*);
bind sk_req_walker sk_cover_walker u_cover_walker (.*);
bind sk_ctx_fetch sk_cover_ctx u_cover_ctx (.*);
bind sk_tlb sk_cover_tlb u_cover_tlb (.*);
bind sk_evt_queue sk_cover_evt u_cover_evt (.*);
bind sk_cmd_ats sk_cover_ats u_cover_ats (.*);
bind sk_iommu sk_cover_top u_cover_top (.*);
