`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_walk_sva (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 wr_valid,
    input logic                                 wr_stale,
    input logic                                 inv_valid,
    input logic                                 wa_valid,
    input logic [               `SK_WACK_W-1:0] wa_kind,
    input logic [             `SK_WALKER_W-1:0] wa_walker,
    input logic                                 dl_valid,
    input logic [             `SK_WALKER_W-1:0] dl_walker,
    input logic                                 fl_valid,
    input logic                                 fl_ready,
    input logic [             `SK_WALKER_W-1:0] fl_walker,
    input logic                                 pc_req_valid,
    input logic                                 pc_req_ready,
    input logic [             `SK_WALKER_W-1:0] pc_req_walker,
    input logic                                 pc_upd_valid,
    input logic                                 m_ar_valid,
    input logic                                 m_ar_ready,
    input logic [             `SK_AXI_ID_W-1:0] m_ar_id,
    input logic [                `SK_PTW_N-1:0] w_free,
    input logic [                `SK_PTW_N-1:0] w_rsv,
    input logic [                `SK_PTW_N-1:0] w_joinable,
    input logic [                `SK_PTW_N-1:0] w_stale,
    input logic [                `SK_PTW_N-1:0] eng_pick,
    input logic [                `SK_PTW_N-1:0] wb_en,
    input logic [      `SK_PTW_N*`SK_DOM_W-1:0] w_domain,
    input logic [    `SK_PTW_N*`SK_PASID_W-1:0] w_pasid,
    input logic [      `SK_PTW_N*`SK_VPN_W-1:0] w_vpn,
    input logic [     `SK_PTW_N*`SK_MODE_W-1:0] w_mode,
    input logic [       `SK_PTW_N*`SK_PG_W-1:0] w_pg,
    input logic [    `SK_PTW_N*`SK_DEPTH_W-1:0] w_s1_depth,
    input logic [    `SK_PTW_N*`SK_DEPTH_W-1:0] w_s2_depth,
    input logic [`SK_PTW_N*`SK_PTW_READS_W-1:0] w_reads,
    input logic [               `SK_WACK_W-1:0] ask_kind,
    input logic [             `SK_WALKER_W-1:0] ask_walker,
    input logic                                 pend_join,
    input logic                                 commit_start,
    input logic                                 alloc_cut,
    input logic                                 r6_valid_reg,
    input logic [             `SK_WALKER_W-1:0] r6_walker_reg,
    input logic                                 r6_rsv_reg,
    input logic [             `SK_WALKER_W-1:0] r6_rsv_walker_reg,
    input logic                                 wr_rsv_release,
    input logic [             `SK_WALKER_W-1:0] wr_rsv_walker,
    input logic [                `SK_PTW_N-1:0] alloc_en,
    input logic [                `SK_PTW_N-1:0] release_en,
    input logic                                 r6_stale_reg,
    input logic [                `SK_DOM_W-1:0] r6_domain_reg,
    input logic [              `SK_PASID_W-1:0] r6_pasid_reg,
    input logic [                `SK_VPN_W-1:0] r6_vpn_reg,
    input logic                                 ar_valid_reg,
    input logic [             `SK_WALKER_W-1:0] ar_walker_reg
);

  localparam int N = `SK_PTW_N;

  localparam logic [3:0] FREE = 4'd0;
  localparam logic [3:0] RSV = 4'd1;
  localparam logic [3:0] CTX_REQ = 4'd2;
  localparam logic [3:0] CTX_WAIT = 4'd3;
  localparam logic [3:0] STEP = 4'd4;
  localparam logic [3:0] ENGINE = 4'd5;
  localparam logic [3:0] READ_REQ = 4'd6;
  localparam logic [3:0] READ_WAIT = 4'd7;
  localparam logic [3:0] DONE = 4'd8;
  localparam logic [3:0] HOLD = 4'd9;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // walks owed a delivery and the stale mark of each walk
  logic [N-1:0] owed;
  logic [N-1:0] shadow_stale;
  logic         ask_stale_reg;
  logic [N-1:0] upd_walker_reg;

  wire  [N-1:0] started = (wa_valid && wa_kind == `SK_WACK_START) ? N'(1) << wa_walker : '0;
  wire  [N-1:0] delivered = dl_valid ? N'(1) << dl_walker : '0;
  wire  [N-1:0] busy = ~w_free & ~w_rsv;
  wire  [N-1:0] rd_give = (m_ar_valid && m_ar_ready) ? N'(1) << m_ar_id : '0;
  wire  [N-1:0] pc_give = (pc_req_valid && pc_req_ready) ? N'(1) << pc_req_walker : '0;
  wire  [N-1:0] fill_give = (fl_valid && fl_ready) ? N'(1) << fl_walker : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      owed <= '0;
      shadow_stale <= '0;
      ask_stale_reg <= 1'b0;
      upd_walker_reg <= '0;
    end else begin
      owed <= (owed & ~delivered) | started;
      for (int w = 0; w < N; w++) begin
        if (started[w]) begin
          shadow_stale[w] <= ask_stale_reg || inv_valid;
        end else if (busy[w] && inv_valid) begin
          shadow_stale[w] <= 1'b1;
        end
      end
      ask_stale_reg  <= wr_stale || inv_valid;
      upd_walker_reg <= wb_en;
    end
  end

  // a reserved walker is started or freed by the answer of its replay,
  // whatever the answer, and is never left reserved for long
  localparam int RSV_MAX = 512;

  a_rsv_release_held :
  assert property (wr_rsv_release |-> w_rsv[wr_rsv_walker]);
  a_rsv_answer_ends :
  assert property (r6_valid_reg && r6_rsv_reg |->
                   alloc_en[r6_rsv_walker_reg] || release_en[r6_rsv_walker_reg]);

  generate
    for (genvar g = 0; g < N; g++) begin : g_rsv_time
      logic [9:0] rsv_cycles;
      always @(posedge clk) begin
        if (!rst_n || !w_rsv[g]) begin
          rsv_cycles <= '0;
        end else if (rsv_cycles != 10'h3ff) begin
          rsv_cycles <= rsv_cycles + 10'd1;
        end
      end
      a_rsv_bounded :
      assert property (rsv_cycles < 10'(RSV_MAX));
    end
  endgenerate

  // joins
  a_join_open :
  assert property (wr_valid && ask_kind == `SK_WACK_JOIN |->
                   w_joinable[ask_walker] || (pend_join && ask_walker == r6_walker_reg));
  a_join_lands :
  assert property (wa_valid && wa_kind == `SK_WACK_JOIN |->
                   owed[wa_walker] && !delivered[wa_walker]);

  // delivery
  a_answer :
  assert property (wr_valid |=> wa_valid);
  a_answer_only :
  assert property (!wr_valid |=> !wa_valid);
  a_no_invented :
  assert property (dl_valid |-> owed[dl_walker]);
  a_start_clean :
  assert property ((started & owed) == '0);

  // stale walkers take no joins and fill nothing
  a_stale_join :
  assert property (wr_valid && ask_kind == `SK_WACK_JOIN && busy[ask_walker] |->
                   !shadow_stale[ask_walker]);
  a_stale_fl :
  assert property ((fill_give & shadow_stale) == '0);
  a_stale_upd :
  assert property (pc_upd_valid |-> (upd_walker_reg & shadow_stale) == '0);

  genvar g, h;
  generate
    for (g = 0; g < N; g = g + 1) begin : g_walk_check
      wire [3:0] state = g_walker[g].u_walker.state_reg;
      wire walking = (state != FREE) && (state != RSV) && (state != HOLD);
      wire [`SK_DOM_W-1:0] domain = w_domain[g*`SK_DOM_W+:`SK_DOM_W];
      wire [`SK_PASID_W-1:0] pasid = w_pasid[g*`SK_PASID_W+:`SK_PASID_W];
      wire [`SK_VPN_W-1:0] vpn = w_vpn[g*`SK_VPN_W+:`SK_VPN_W];
      wire [`SK_MODE_W-1:0] mode = w_mode[g*`SK_MODE_W+:`SK_MODE_W];
      wire [`SK_PG_W-1:0] pg = w_pg[g*`SK_PG_W+:`SK_PG_W];
      wire [`SK_PTW_READS_W-1:0] reads = w_reads[g*`SK_PTW_READS_W+:`SK_PTW_READS_W];
      wire ar_here = ar_valid_reg && (ar_walker_reg == g);

      // one owner per walk key, counting a walker that starts in this cycle
      a_pending_key :
      assert property (!(commit_start && !r6_stale_reg && !inv_valid && !alloc_cut &&
                         w_joinable[g] && domain == r6_domain_reg && pasid == r6_pasid_reg &&
                         vpn == r6_vpn_reg));
      for (h = g + 1; h < N; h = h + 1) begin : g_other
        a_one_owner :
        assert property (!(w_joinable[g] && w_joinable[h] &&
                           domain == w_domain[h*`SK_DOM_W+:`SK_DOM_W] &&
                           pasid == w_pasid[h*`SK_PASID_W+:`SK_PASID_W] &&
                           vpn == w_vpn[h*`SK_VPN_W+:`SK_VPN_W]));
      end

      a_owed :
      assert property (owed[g] == (walking || delivered[g]));

      a_stale_mark :
      assert property (busy[g] |-> shadow_stale[g] == w_stale[g]);
      a_stale_wc :
      assert property (wb_en[g] && u_engine.u_wcache.fill_en |-> !shadow_stale[g] && !inv_valid);

      // reads, context requests and engine steps of the walk on the ports
      logic [6:0] port_reads;
      logic [1:0] port_ctx;
      logic [7:0] steps;

      always @(posedge clk) begin
        if (!rst_n || started[g]) begin
          port_reads <= '0;
          port_ctx <= '0;
          steps <= '0;
        end else begin
          port_reads <= port_reads + 7'(rd_give[g]);
          port_ctx <= port_ctx + 2'(pc_give[g]);
          steps <= steps + 8'(eng_pick[g]);
        end
      end

      a_port_reads :
      assert property (port_reads <= 7'd48);
      a_port_ctx :
      assert property (port_ctx <= 2'd1);
      a_reads :
      assert property (reads <= `SK_PTW_READS_MAX);
      a_reads_port :
      assert property (walking |-> {1'b0, reads} == port_reads + 7'(ar_here));

      // reads and steps still possible, by the fall of levels in each stage
      wire stage_s2 = pg[`SK_PG_STAGE] == `SK_PTW_S2;
      wire [`SK_PTW_JOB_W-1:0] job = pg[`SK_PG_JOB_HI:`SK_PG_JOB_LO];
      wire decode = pg[`SK_PG_STEP] == `SK_PTW_STEP_DECODE;
      wire [7:0] level = {5'd0, pg[`SK_PG_LEVEL_HI:`SK_PG_LEVEL_LO]};
      wire [7:0] s1_level = {5'd0, pg[`SK_PG_S1_LEVEL_HI:`SK_PG_S1_LEVEL_LO]};
      wire s1_base_v = pg[`SK_PG_S1_BASE_V];
      wire [7:0] d1 = {5'd0, w_s1_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W]};
      wire [7:0] d2 = {5'd0, w_s2_depth[g*`SK_DEPTH_W+:`SK_DEPTH_W]};
      wire nested = mode == `SK_MODE_NESTED;
      wire stepping = (state == STEP) || (state == ENGINE);
      wire reading = (state == READ_REQ) || (state == READ_WAIT);
      wire probing = stepping && !decode;
      wire [7:0] depth = stage_s2 ? d2 : d1;
      wire [7:0] stage_left = (state == READ_REQ) ? level :
          ((state == READ_WAIT) || decode) ? level - 8'd1 : depth;
      wire [7:0] s1_later = (!nested || !stage_s2 || job == `SK_PTW_JOB_FINAL) ? 8'd0 : s1_level;
      wire [7:0] s2_later = !nested ? 8'd0 :
          !stage_s2 ? (probing ? d1 + (s1_base_v ? 8'd0 : 8'd1) : level) :
          (job == `SK_PTW_JOB_FINAL) ? 8'd0 : s1_level;
      wire [7:0] left = (state == CTX_REQ || state == CTX_WAIT) ? (nested ? 8'd6 + 8'd7 * d2 : 8'd6) :
          (stepping || reading) ? stage_left + s1_later + s2_later * d2 : 8'd0;
      wire [7:0] s2_probes = (d2 > 8'd1) ? d2 - 8'd1 : 8'd1;
      wire [7:0] probes_now = !probing ? 8'd0 : (depth > level) ? depth - level : 8'd1;
      wire [7:0] decodes_now = probing ? depth : level;
      wire [7:0] steps_all = decodes_now + probes_now + s1_later + s2_later * (d2 + s2_probes);
      wire [7:0] steps_left = (state == CTX_REQ || state == CTX_WAIT) ?
          (nested ? 8'd11 + 8'd7 * (d2 + s2_probes) : 8'd11) :
          (state == ENGINE) ? steps_all - 8'd1 : (stepping || reading) ? steps_all : 8'd0;

      a_left :
      assert property (walking |-> {3'd0, reads} + {1'b0, left} <= 9'd48);
      a_steps :
      assert property (walking |-> {1'b0, steps} + {1'b0, steps_left} <= 9'd88);

      // cycles in the states that wait only on other walkers
      logic [3:0] state_last;
      logic [4:0] dwell;
      wire  [4:0] dwell_now = (state == state_last) ? dwell : 5'd0;

      always @(posedge clk) begin
        if (!rst_n) begin
          state_last <= FREE;
          dwell <= '0;
        end else begin
          state_last <= state;
          dwell <= (state == state_last && dwell != 5'd31) ? dwell + 5'd1 : 5'd1;
        end
      end

      a_dwell_step :
      assert property (state == STEP |-> dwell_now <= 5'(N - 1));
      a_dwell_engine :
      assert property (state == ENGINE |-> dwell_now <= 5'd1);
      a_dwell_done :
      assert property (state == DONE |-> dwell_now <= 5'(N - 1));
    end
  endgenerate

  c_join_pending :
  cover property (wr_valid && ask_kind == `SK_WACK_JOIN && pend_join);
  c_stale_fill_dropped :
  cover property (fl_valid && !fl_ready && inv_valid);

endmodule

bind sk_ptw sk_ptw_walk_sva u_walk_sva (.*);
