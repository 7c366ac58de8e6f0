`include "sk_irm_defs.vh"

// fetch engines
module sk_irm_cover_fetch (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                c3_miss,
    input logic                                join_open,
    input logic [            `IRM_FETCHES-1:0] same,
    input logic [`IRM_FETCHES*`IRM_SLOTS-1:0] mask,
    input logic                                c1_bounce,
    input logic                                c1_kill
);

  localparam int FETCHES = `IRM_FETCHES;
  localparam int SLOTS = `IRM_SLOTS;

  covergroup cg_fetch_join with function sample (bit [1:0] kind);
    cp_fetch_join: coverpoint kind {
      bins joined = {2'd1};
      bins third_slot = {2'd2};
    }
  endgroup

  covergroup cg_replay_bounce with function sample (bit [1:0] kind);
    cp_replay_bounce: coverpoint kind {
      bins slot_back = {2'd1};
      bins killed = {2'd2};
    }
  endgroup

  cg_fetch_join u_fetch_join = new;
  cg_replay_bounce u_replay_bounce = new;

  // slots already waiting on the fetch that a miss joins
  int waiting;
  always_comb begin
    waiting = 0;
    for (int f = 0; f < FETCHES; f++) begin
      if (same[f]) waiting = $countones(mask[f*SLOTS+:SLOTS]);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (c3_miss && join_open) begin
        u_fetch_join.sample(2'd1);
        if (waiting >= 2) u_fetch_join.sample(2'd2);
      end
      if (c1_bounce) u_replay_bounce.sample(c1_kill ? 2'd2 : 2'd1);
    end
  end

endmodule

// one fetch engine
module sk_irm_cover_fetch_engine (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] state_reg,
    input logic       beat,
    input logic       stale_now,
    input logic       reread
);

  localparam logic [2:0] ST_WAIT = 3'd2;
  localparam logic [2:0] ST_FILL = 3'd3;
  localparam logic [2:0] ST_REPLAY = 3'd4;

  covergroup cg_stale_reread with function sample (bit [1:0] kind);
    cp_stale_reread: coverpoint kind {
      bins beat_discarded = {2'd1};
      bins after_fill = {2'd2};
      bins after_replay = {2'd3};
    }
  endgroup

  cg_stale_reread u_stale_reread = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (state_reg == ST_WAIT && beat && stale_now) u_stale_reread.sample(2'd1);
      if (reread && state_reg == ST_FILL) u_stale_reread.sample(2'd2);
      if (reread && state_reg == ST_REPLAY) u_stale_reread.sample(2'd3);
    end
  end

endmodule

// tags and way choice
module sk_irm_cover_tags (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   fill,
    input logic                   fill_bad,
    input logic                   fill_cached,
    input logic                   hit,
    input logic [`IRM_WAYS-1:0] empty,
    input logic [`IRM_WAYS-1:0] faulting
);

  covergroup cg_faulting_fill with function sample (bit [1:0] kind);
    cp_faulting_fill: coverpoint kind {
      bins invalid_way = {2'd1};
      bins faulting_way = {2'd2};
      bins refused = {2'd3};
    }
  endgroup

  cg_faulting_fill u_faulting_fill = new;

  always @(posedge clk) begin
    if (rst_n && fill && fill_bad && !hit) begin
      if (|empty) u_faulting_fill.sample(2'd1);
      else if (|faulting) u_faulting_fill.sample(2'd2);
      else if (!fill_cached) u_faulting_fill.sample(2'd3);
    end
  end

endmodule

// pipeline entry
module sk_irm_cover_msi (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   p4_valid,
    input logic [`IRM_RES_W-1:0] p4_result,
    input logic                   relook_go
);

  covergroup cg_park with function sample (bit [1:0] kind);
    cp_park: coverpoint kind {
      bins parked = {2'd1};
      bins looked_up_again = {2'd2};
    }
  endgroup

  cg_park u_park = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (p4_valid && p4_result == `IRM_RES_PARK) u_park.sample(2'd1);
      if (relook_go) u_park.sample(2'd2);
    end
  end

endmodule

// containment table
module sk_irm_cover_contain (
    input logic clk,
    input logic rst_n,
    input logic contain_now,
    input logic drop,
    input logic release_contained
);

  covergroup cg_containment with function sample (bit [1:0] kind);
    cp_containment: coverpoint kind {
      bins contained = {2'd1};
      bins dropped = {2'd2};
      bins released = {2'd3};
    }
  endgroup

  cg_containment u_containment = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (contain_now) u_containment.sample(2'd1);
      if (drop) u_containment.sample(2'd2);
      if (release_contained) u_containment.sample(2'd3);
    end
  end

endmodule

// posting unit and the interrupt port
module sk_irm_cover_post (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `IRM_PBUFS-1:0] buffer_match,
    input logic [`IRM_ENGINES-1:0] eng_merge,
    input logic [`IRM_ENGINES-1:0] aw_engine_vec,
    input logic [             2:0] port_req,
    input logic [             2:0] port_grant,
    input logic                    port_done
);

  covergroup cg_post_merge with function sample (bit [1:0] kind);
    cp_post_merge: coverpoint kind {
      bins waiting = {2'd1};
      bins engine_before_issue = {2'd2};
      bins engine_on_address = {2'd3};
    }
  endgroup

  covergroup cg_int_arbiter with function sample (bit [1:0] source);
    cp_int_arbiter: coverpoint source {
      bins delivery = {2'd0};
      bins notification = {2'd1};
      bins own = {2'd2};
    }
  endgroup

  cg_post_merge u_post_merge = new;
  cg_int_arbiter u_int_arbiter = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (|buffer_match) u_post_merge.sample(2'd1);
      if (|(eng_merge & ~aw_engine_vec)) u_post_merge.sample(2'd2);
      if (|(eng_merge & aw_engine_vec)) u_post_merge.sample(2'd3);

      if (port_done && |(port_req & ~port_grant)) begin
        for (int p = 0; p < 3; p++) if (port_grant[p]) u_int_arbiter.sample(2'(p));
      end
    end
  end

endmodule

// posting buffer
module sk_irm_cover_post_buffer (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `IRM_PBUFS-1:0] valid_reg,
    input logic [  `IRM_PBUFS-1:0] blocked,
    input logic [  `IRM_PBUFS-1:0] match,
    input logic [`IRM_ENGINES-1:0] eng_idle
);

  covergroup cg_word_busy with function sample (bit [1:0] kind);
    cp_word_busy: coverpoint kind {
      bins waited = {2'd1};
      bins merged_while_waiting = {2'd2};
    }
  endgroup

  cg_word_busy u_word_busy = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (|(valid_reg & blocked) && |eng_idle) u_word_busy.sample(2'd1);
      if (|(match & blocked)) u_word_busy.sample(2'd2);
    end
  end

endmodule

// one posting engine
module sk_irm_cover_post_engine (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state_reg,
    input logic       urgent_reg,
    input logic       r_hit,
    input logic       r_error,
    input logic       r_on,
    input logic       r_sn,
    input logic       store_fail,
    input logic       load_end,
    input logic       load_error
);

  localparam logic [3:0] LOAD_WAIT = 4'd6;

  covergroup cg_notify with function sample (bit [2:0] kind);
    cp_notify: coverpoint kind {
      bins on_sn_clear = {3'd1};
      bins urgent_sn_on_clear = {3'd2};
      bins urgent_sn_on_set = {3'd3};
      bins suppressed_on = {3'd4};
      bins suppressed_sn = {3'd5};
    }
  endgroup

  covergroup cg_desc_access with function sample (bit [1:0] kind);
    cp_desc_access: coverpoint kind {
      bins store = {2'd1};
      bins load = {2'd2};
    }
  endgroup

  cg_notify u_notify = new;
  cg_desc_access u_desc_access = new;

  // decision on the old control word
  logic [2:0] decision;
  always_comb begin
    if (!r_on && !r_sn) decision = 3'd1;
    else if (urgent_reg && r_sn) decision = r_on ? 3'd3 : 3'd2;
    else if (!r_sn) decision = 3'd4;
    else decision = 3'd5;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (state_reg == LOAD_WAIT && r_hit && !r_error) u_notify.sample(decision);
      if (store_fail) u_desc_access.sample(2'd1);
      if (load_end && load_error) u_desc_access.sample(2'd2);
    end
  end

endmodule

// completion-wait drain
module sk_irm_cover_cmd (
    input logic       clk,
    input logic       rst_n,
    input logic [3:0] state_reg,
    input logic       epoch,
    input logic       old_epoch_reg,
    input logic [1:0] cache_busy,
    input logic [1:0] post_busy
);

  localparam logic [3:0] S_DRAIN = 4'd7;

  covergroup cg_drain_wait with function sample (bit [1:0] kind);
    cp_drain_wait: coverpoint kind {
      bins pipeline = {2'd1};
      bins posting = {2'd2};
    }
  endgroup

  cg_drain_wait u_drain_wait = new;

  always @(posedge clk) begin
    if (rst_n && state_reg == S_DRAIN && epoch != old_epoch_reg) begin
      if (cache_busy[old_epoch_reg]) u_drain_wait.sample(2'd1);
      if (post_busy[old_epoch_reg]) u_drain_wait.sample(2'd2);
    end
  end

endmodule

// fault log
module sk_irm_cover_log (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  enter,
    input logic                  cfg_log_en,
    input logic                  newest_open,
    input logic [          39:0] enter_key,
    input logic [          39:0] newest_key_reg,
    input logic [           7:0] newest_repeat_reg,
    input logic                  merge,
    input logic                  issue,
    input logic [`IRM_REC_W-1:0] record,
    input logic                  take_full,
    input logic                  enter_lost,
    input logic                  enter_off,
    input logic                  take_off,
    input logic                  resp_error
);

  covergroup cg_log_merge with function sample (bit [1:0] kind);
    cp_log_merge: coverpoint kind {
      bins merged = {2'd1};
      bins written_repeat = {2'd2};
      bins saturated = {2'd3};
    }
  endgroup

  covergroup cg_log_drop with function sample (bit [1:0] kind);
    cp_log_drop: coverpoint kind {
      bins ring_full = {2'd0};
      bins queue_full = {2'd1};
      bins log_off = {2'd2};
      bins write_error = {2'd3};
    }
  endgroup

  cg_log_merge u_log_merge = new;
  cg_log_drop u_log_drop = new;

  wire full_repeat = enter && cfg_log_en && newest_open && enter_key == newest_key_reg &&
      newest_repeat_reg == `IRM_REPEAT_MAX;

  always @(posedge clk) begin
    if (rst_n) begin
      if (merge) u_log_merge.sample(2'd1);
      if (issue && record[`IRM_REC_REPEAT_HI:`IRM_REC_REPEAT_LO] != 0) u_log_merge.sample(2'd2);
      if (full_repeat) u_log_merge.sample(2'd3);

      if (take_full) u_log_drop.sample(2'd0);
      if (enter_lost) u_log_drop.sample(2'd1);
      if (enter_off || take_off) u_log_drop.sample(2'd2);
      if (resp_error) u_log_drop.sample(2'd3);
    end
  end

endmodule

// memory port
module sk_irm_cover_axi (
    input logic clk,
    input logic rst_n,
    input logic m_axi_rvalid,
    input logic r_expected,
    input logic m_axi_bvalid,
    input logic b_expected
);

  covergroup cg_axi_unexpected with function sample (bit [1:0] kind);
    cp_axi_unexpected: coverpoint kind {
      bins read = {2'd1};
      bins write = {2'd2};
    }
  endgroup

  cg_axi_unexpected u_axi_unexpected = new;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_rvalid && !r_expected) u_axi_unexpected.sample(2'd1);
      if (m_axi_bvalid && !b_expected) u_axi_unexpected.sample(2'd2);
    end
  end

endmodule

bind sk_irm_cache_fetch sk_irm_cover_fetch u_cover_fetch (.*);
bind sk_irm_cache_engine sk_irm_cover_fetch_engine u_cover_fetch_engine (.*);
bind sk_irm_cache_tags sk_irm_cover_tags u_cover_tags (.*);
bind sk_irm_msi sk_irm_cover_msi u_cover_msi (.*);
bind sk_irm_msi_contain sk_irm_cover_contain u_cover_contain (.*);
bind sk_irm_post sk_irm_cover_post u_cover_post (
    .clk          (clk),
    .rst_n        (rst_n),
    .buffer_match (u_buffer.match),
    .eng_merge    (eng_merge),
    .aw_engine_vec(aw_engine_vec),
    .port_req     (port_req),
    .port_grant   (port_grant),
    .port_done    (port_done)
);
bind sk_irm_post_buffer sk_irm_cover_post_buffer u_cover_post_buffer (.*);
bind sk_irm_post_engine sk_irm_cover_post_engine u_cover_post_engine (.*);
bind sk_irm_cmd sk_irm_cover_cmd u_cover_cmd (.*);
bind sk_irm_log sk_irm_cover_log u_cover_log (.*);
bind sk_irm_csr_axi sk_irm_cover_axi u_cover_axi (.*);
