`include "sk_defs.vh"

module req_ctx_bfm (
    input wire clk,
    input wire rst_n,

    input wire [  `SK_OP_W-1:0] p1_op,
    input wire                  p1_cbuf_valid,
    input wire [`SK_CBUF_W-1:0] p1_cbuf,
    input wire [ `SK_RID_W-1:0] p1_rid,

    output logic                     c2_hit,
    output logic                     c2_stale,
    output logic [     `SK_ST_W-1:0] c2_status,
    output logic [ `SK_REASON_W-1:0] c2_reason,
    output logic [    `SK_DOM_W-1:0] c2_domain,
    output logic [   `SK_MODE_W-1:0] c2_mode,
    output logic                     c2_r,
    output logic                     c2_w,
    output logic                     c2_ats,
    output logic [`SK_PT_SIZE_W-1:0] c2_pt_size,
    output logic [    `SK_PPN_W-1:0] c3_s2_root,
    output logic [  `SK_DEPTH_W-1:0] c3_s2_depth,
    output logic [    `SK_PPN_W-1:0] c3_pt_ptr,

    input  wire                   cm_valid,
    input  wire  [`SK_SLOT_W-1:0] cm_slot,
    input  wire  [ `SK_RID_W-1:0] cm_rid,
    output logic                  cm_ack_valid,
    output logic [`SK_SLOT_W-1:0] cm_ack_slot,
    output logic                  cm_ack_accept,
    output logic [`SK_CBUF_W-1:0] cm_ack_buf,
    output logic                  cm_ack_done,
    output logic                  cd_valid,
    output logic [`SK_CBUF_W-1:0] cd_buf,
    input  wire                   crel_valid,
    input  wire  [`SK_CBUF_W-1:0] crel_buf,
    output logic                  cbuf_avail
);

  import req_tb_pkg::*;

  typedef enum int {
    B_FREE,
    B_FETCH,
    B_DONE
  } buf_state_t;

  buf_state_t buf_state[`SK_CBUFS];
  int buf_rid[`SK_CBUFS];
  longint buf_ready_at[`SK_CBUFS];
  int buf_accepts[`SK_CBUFS];
  int buf_replays[`SK_CBUFS];
  longint buf_last_replay[`SK_CBUFS];
  bit cached[RIDS];
  int stale_percent = 2;
  int evict_percent = 2;
  int fetch_max = 60;
  longint now;
  int misses;
  int refusals;
  int replays;

  // cycle 2 and 3 registers
  bit s2_valid;
  int s2_rid;
  bit s2_buf_valid;
  int s2_buf;
  bit s2_hit;
  bit s2_stale;
  bit s3_valid;
  int s3_rid;


  always @(posedge clk) begin
    now <= now + 1;
    if (!rst_n) begin
      s2_valid <= 0;
      s3_valid <= 0;
      cm_ack_valid <= 0;
      cd_valid <= 0;
      cbuf_avail <= 0;
      for (int b = 0; b < `SK_CBUFS; b++) begin
        buf_state[b]   = B_FREE;
        buf_accepts[b] = 0;
        buf_replays[b] = 0;
      end
      for (int r = 0; r < RIDS; r++) cached[r] = 0;
    end else begin
      // lookup in cycle 1
      s2_valid <= p1_op == `SK_OP_LOOKUP;
      s2_rid <= p1_rid;
      s2_buf_valid <= p1_cbuf_valid;
      s2_buf <= p1_cbuf;
      if (p1_op == `SK_OP_LOOKUP && p1_cbuf_valid) begin
        if (buf_state[p1_cbuf] != B_DONE || buf_rid[p1_cbuf] != p1_rid)
          $error("ctx: replay of rid %0d from buffer %0d that does not hold it", p1_rid, p1_cbuf);
        buf_replays[p1_cbuf]++;
        buf_last_replay[p1_cbuf] = now;
        replays++;
      end
      s2_hit   <= (p1_op == `SK_OP_LOOKUP) && (p1_cbuf_valid || cached[p1_rid]);
      s2_stale <= ($urandom % 100) < stale_percent;
      s3_valid <= s2_valid;
      s3_rid   <= s2_rid;

      // release of a buffer
      if (crel_valid) begin
        if (buf_state[crel_buf] != B_DONE) $error("ctx: release of buffer %0d not done", crel_buf);
        else if (buf_accepts[crel_buf] != buf_replays[crel_buf])
          $error(
              "ctx: release of buffer %0d with %0d accepted and %0d replayed",
              crel_buf,
              buf_accepts[crel_buf],
              buf_replays[crel_buf]
          );
        else if (buf_replays[crel_buf] > 0 && buf_last_replay[crel_buf] > now - 2)
          $error("ctx: release of buffer %0d before its last replay read it", crel_buf);
      end

      // miss request in cycle 5, acknowledged in cycle 6
      cm_ack_valid  <= cm_valid;
      cm_ack_slot   <= cm_slot;
      cm_ack_accept <= 0;
      cm_ack_done   <= 0;
      if (cm_valid) begin
        int pick;
        pick = -1;
        misses++;
        for (int b = 0; b < `SK_CBUFS; b++)
        if (buf_state[b] != B_FREE && buf_rid[b] == cm_rid && !(crel_valid && crel_buf == b))
          pick = b;
        if (pick >= 0) begin
          cm_ack_accept <= 1;
          cm_ack_buf <= pick;
          cm_ack_done <= buf_state[pick] == B_DONE;
          buf_accepts[pick]++;
        end else begin
          for (int b = 0; b < `SK_CBUFS; b++) if (buf_state[b] == B_FREE && pick < 0) pick = b;
          if (pick >= 0) begin
            buf_state[pick] = B_FETCH;
            buf_rid[pick] = cm_rid;
            buf_ready_at[pick] = now + 3 + ($urandom % fetch_max);
            buf_accepts[pick] = 1;
            buf_replays[pick] = 0;
            cm_ack_accept <= 1;
            cm_ack_buf <= pick;
          end else begin
            refusals++;
            cm_ack_buf <= $urandom;
          end
        end
      end

      // fetch completion, one a cycle
      cd_valid <= 0;
      begin
        bit sent;
        sent = 0;
        for (int b = 0; b < `SK_CBUFS; b++) begin
          if (!sent && buf_state[b] == B_FETCH && buf_ready_at[b] <= now) begin
            sent = 1;
            buf_state[b] = B_DONE;
            cd_valid <= 1;
            cd_buf   <= b;
            if (dte_table[buf_rid[b]].valid && !dte_table[buf_rid[b]].hw_error)
              cached[buf_rid[b]] = 1;
          end
        end
      end

      // the released buffer is free in the next cycle
      if (crel_valid) buf_state[crel_buf] = B_FREE;

      // eviction keeps device misses coming
      if (($urandom % 100) < evict_percent) cached[$urandom%RIDS] = 0;

      begin
        bit any_free;
        any_free = 0;
        for (int b = 0; b < `SK_CBUFS; b++) if (buf_state[b] == B_FREE) any_free = 1;
        cbuf_avail <= any_free;
      end
    end
  end

  dte_t s2_dte;
  assign s2_dte = dte_table[s2_rid];

  always_comb begin
    c2_hit = s2_valid && s2_hit;
    c2_stale = 0;
    c2_status = `SK_ST_OK;
    c2_reason = 0;
    c2_domain = 0;
    c2_mode = 0;
    c2_r = 0;
    c2_w = 0;
    c2_ats = 0;
    c2_pt_size = 0;
    if (c2_hit) begin
      c2_stale = s2_stale;
      c2_domain = s2_dte.domain;
      c2_mode = s2_dte.mode;
      c2_r = s2_dte.r;
      c2_w = s2_dte.w;
      c2_ats = s2_dte.ats;
      c2_pt_size = s2_dte.pt_size;
      if (!s2_dte.valid) begin
        c2_status = `SK_ST_INVALID_DTE;
        c2_reason = `SK_IDE_NOT_VALID;
      end else if (s2_dte.hw_error) begin
        c2_status = `SK_ST_DT_HW_ERROR;
        c2_reason = `SK_HW_SLVERR;
      end
    end
  end

  always_comb begin
    c3_s2_root  = {24'd0, 16'(s3_rid)} + 40'h100;
    c3_s2_depth = 3'd4;
    c3_pt_ptr   = {24'd0, 16'(s3_rid)} + 40'h200;
  end

endmodule
