`include "sk_irm_defs.vh"

module sk_irm_cache_sva (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    p1_valid,
    input logic [   `IRM_OP_W-1:0] p1_op,
    input logic [ `IRM_SLOT_W-1:0] p1_slot,
    input logic [`IRM_FETCH_W-1:0] p1_fetch,
    input logic                    p1_kill,
    input logic                    req_valid,
    input logic                    req_ready,
    input logic [   `IRM_OP_W-1:0] req_op,
    input logic [`IRM_FETCH_W-1:0] req_fetch,
    input logic [ `IRM_SLOT_W-1:0] req_slot,
    input logic                    p4_valid,
    input logic [  `IRM_RES_W-1:0] p4_result,
    input logic                    p4_replay,
    input logic [ `IRM_CODE_W-1:0] p4_code,
    input logic                    p4_epoch_reg,
    input logic [             1:0] cache_busy,
    input logic                    dq_valid,
    input logic [ `IRM_KIND_W-1:0] dq_kind,
    input logic                    pb_valid,
    input logic                    pf_valid,
    input logic                    fetch_ar_valid,
    input logic                    fetch_ar_ready,
    input logic [`IRM_FETCH_W-1:0] fetch_ar_engine,
    input logic [   `IRM_PA_W-1:0] fetch_ar_addr,
    input logic                    c1_live,
    input logic                    c1_fill,
    input logic                    c1_replay,
    input logic                    c1_stale,
    input logic                    s2_ram_reg,
    input logic                    s2_write_reg
);

  // outputs in reset
  a_reset_quiet :
  assert property (@(posedge clk)
      !rst_n |=> !req_valid && !fetch_ar_valid && !p4_valid && !dq_valid && !pb_valid && !pf_valid &&
      cache_busy == 2'b00);

  // request to the entry arbiter
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_op, req_fetch, req_slot}
  ));
  a_req_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_op == `IRM_OP_FILL || req_op == `IRM_OP_REPLAY);

  // the arbiter puts a granted request in cycle 1 of the next cycle
  a_grant_enters :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_ready |=> p1_valid && p1_op == $past(
      req_op
  ) && p1_fetch == $past(
      req_fetch
  ) && (p1_op != `IRM_OP_REPLAY || p1_slot == $past(
      req_slot
  )));

  // entry read
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_ar_valid && !fetch_ar_ready |=> fetch_ar_valid && $stable(
      {fetch_ar_engine, fetch_ar_addr}
  ));
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_ar_valid |-> fetch_ar_addr[3:0] == 4'd0);

  // one result at cycle 4 for each live interrupt operation at cycle 1
  a_result_follows :
  assert property (@(posedge clk) disable iff (!rst_n) c1_live |-> ##3 p4_valid);
  a_result_only :
  assert property (@(posedge clk) disable iff (!rst_n) !c1_live |-> ##3 !p4_valid);
  a_dq_remap :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_valid == (p4_valid && p4_result == `IRM_RES_REMAP));
  a_pb_post :
  assert property (@(posedge clk) disable iff (!rst_n)
      pb_valid == (p4_valid && p4_result == `IRM_RES_POST));
  a_pf_fault :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_valid == (p4_valid && p4_result == `IRM_RES_FAULT));
  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid |-> p4_result <= `IRM_RES_PARK);
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_valid |-> (p4_result == `IRM_RES_FAULT) == (p4_code != 8'd0));
  a_kind_legal :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid |-> dq_kind != `IRM_KIND_RSVD);
  a_replay_never_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_valid && p4_replay |-> p4_result != `IRM_RES_PARK);
  a_busy_stage4 :
  assert property (@(posedge clk) disable iff (!rst_n) p4_valid |-> cache_busy[p4_epoch_reg]);

  // a stale engine's operations have no effect in cycle 1
  a_stale_replay_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      c1_replay && c1_stale && !p1_kill |-> ##3 p4_valid && p4_result == `IRM_RES_MISS);
  a_stale_fill_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) c1_fill && c1_stale |=> !s2_ram_reg);
  a_ram_write_is_fill :
  assert property (@(posedge clk) disable iff (!rst_n) s2_ram_reg && s2_write_reg |-> $past(
      c1_fill && !c1_stale
  ));

  c_stale_replay :
  cover property (@(posedge clk) disable iff (!rst_n) c1_replay && c1_stale && !p1_kill);
  c_stale_fill :
  cover property (@(posedge clk) disable iff (!rst_n) c1_fill && c1_stale);
  c_park :
  cover property (@(posedge clk) disable iff (!rst_n) p4_valid && p4_result == `IRM_RES_PARK);

endmodule

module sk_irm_cache_tags_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  fill,
    input logic                  fill_bad,
    input logic                  fill_cached,
    input logic [`IRM_WAY_W-1:0] fill_way,
    input logic                  hit,
    input logic [ `IRM_WAYS-1:0] match,
    input logic [ `IRM_WAYS-1:0] set_valid,
    input logic [ `IRM_WAYS-1:0] set_bad,
    input logic                  inv
);

  // a handle sits at most once in a set
  a_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(match));

  // replacement
  a_fill_empty_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill && !hit && !(&set_valid) |-> fill_cached && !set_valid[fill_way]);
  a_bad_fill_keeps_good :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill && fill_bad && fill_cached && !hit |-> !set_valid[fill_way] || set_bad[fill_way]);
  a_good_fill_cached :
  assert property (@(posedge clk) disable iff (!rst_n) fill && !fill_bad |-> fill_cached);
  a_fill_not_inv :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill && inv));

  c_bad_fill_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) fill && fill_bad && !fill_cached);
  c_bad_fill_on_bad :
  cover property (@(posedge clk) disable iff (!rst_n)
      fill && fill_bad && fill_cached && !hit && set_valid[fill_way]);

endmodule

module sk_irm_cache_fetch_sva (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [              `IRM_FETCHES-1:0] open,
    input logic [`IRM_FETCHES*`IRM_HANDLE_W-1:0] handle,
    input logic [   `IRM_FETCHES*`IRM_SLOTS-1:0] mask,
    input logic [              `IRM_FETCHES-1:0] same,
    input logic                                  c3_miss,
    input logic                                  c3_alloc_ok,
    input logic [              `IRM_FETCHES-1:0] alloc,
    input logic [              `IRM_FETCHES-1:0] join_slot,
    input logic [              `IRM_FETCHES-1:0] joinable,
    input logic                                  req_valid_reg,
    input logic [                 `IRM_OP_W-1:0] req_op_reg,
    input logic [               `IRM_SLOT_W-1:0] req_slot_reg,
    input logic                                  ar_load,
    input logic [              `IRM_FETCHES-1:0] ar_grant,
    input logic [                 `IRM_PA_W-1:0] fetch_ar_addr,
    input logic [                          39:0] cfg_table_base,
    input logic [         `IRM_TABLE_SIZE_W-1:0] cfg_table_size
);

  localparam int FETCHES = `IRM_FETCHES;
  localparam int SLOTS = `IRM_SLOTS;
  localparam int HANDLE_W = `IRM_HANDLE_W;

  function automatic logic handle_twice(input logic [FETCHES-1:0] open_bits,
                                        input logic [FETCHES*HANDLE_W-1:0] handles);
    for (int f = 0; f < FETCHES; f++) begin
      for (int g = f + 1; g < FETCHES; g++) begin
        if (open_bits[f] && open_bits[g] &&
            handles[f*HANDLE_W+:HANDLE_W] == handles[g*HANDLE_W+:HANDLE_W]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic slot_twice(input logic [FETCHES*SLOTS-1:0] masks);
    logic [SLOTS-1:0] seen = '0;
    for (int f = 0; f < FETCHES; f++) begin
      if ((seen & masks[f*SLOTS+:SLOTS]) != '0) begin
        return 1'b1;
      end
      seen |= masks[f*SLOTS+:SLOTS];
    end
    return 1'b0;
  endfunction

  function automatic logic [SLOTS-1:0] all_waiting(input logic [FETCHES*SLOTS-1:0] masks);
    logic [SLOTS-1:0] seen = '0;
    for (int f = 0; f < FETCHES; f++) begin
      seen |= masks[f*SLOTS+:SLOTS];
    end
    return seen;
  endfunction

  function automatic logic [HANDLE_W-1:0] granted_handle(
      input logic [FETCHES-1:0] grant, input logic [FETCHES*HANDLE_W-1:0] handles);
    logic [HANDLE_W-1:0] picked = '0;
    for (int f = 0; f < FETCHES; f++) begin
      if (grant[f]) picked |= handles[f*HANDLE_W+:HANDLE_W];
    end
    return picked;
  endfunction

  // every entry read, first or again, is at the table base of its issue cycle
  // and inside the table size of that cycle
  a_read_at_base :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |=> fetch_ar_addr == {$past(
      cfg_table_base
  ), 12'h000} + {$past(
      granted_handle(ar_grant, handle)
  ), 4'h0});
  a_read_in_table :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> (32'(granted_handle(
      ar_grant, handle
  )) >> (cfg_table_size + 1)) == 0);
  a_read_granted_once :
  assert property (@(posedge clk) disable iff (!rst_n) ar_load |-> $onehot(ar_grant));

  // one open fetch per handle, and a slot waits on one fetch at most
  a_one_fetch_per_handle :
  assert property (@(posedge clk) disable iff (!rst_n) !handle_twice(open, handle));
  a_slot_waits_once :
  assert property (@(posedge clk) disable iff (!rst_n) !slot_twice(mask));
  a_miss_joins_one :
  assert property (@(posedge clk) disable iff (!rst_n) c3_miss |-> $onehot0(same));

  // a new miss never takes an engine that a parked slot waits for, nor joins a
  // fetch that is replaying
  a_alloc_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (|alloc) |-> c3_alloc_ok);
  a_late_join_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (|(join_slot & ~joinable)) |-> c3_alloc_ok);

  // a requested replay's slot has left the mask
  a_requested_slot_left :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid_reg && req_op_reg == `IRM_OP_REPLAY |->
      (all_waiting(
      mask
  ) & (SLOTS'(1) << req_slot_reg)) == '0);

  c_all_busy :
  cover property (@(posedge clk) disable iff (!rst_n) &open);
  c_join :
  cover property (@(posedge clk) disable iff (!rst_n) c3_miss && (|same));

endmodule

module sk_irm_cache_engine_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           2:0] state_reg,
    input logic                  stale_reg,
    input logic [`IRM_SLOTS-1:0] mask_reg,
    input logic                  alloc,
    input logic                  held,
    input logic                  in_cycle1,
    input logic                  read_take,
    input logic                  range_end,
    input logic                  beat,
    input logic                  want_read,
    input logic                  want_fill,
    input logic                  want_replay,
    input logic                  take_fill,
    input logic                  take_replay,
    input logic [`IRM_SLOTS-1:0] first_reg,
    input logic [`IRM_SLOTS-1:0] above_reg,
    input logic                  join_slot,
    input logic [`IRM_SLOTS-1:0] join_bit,
    input logic                  back_slot,
    input logic [`IRM_SLOTS-1:0] back_bit
);

  localparam logic [2:0] ST_IDLE = 3'd0;
  localparam logic [2:0] ST_READ = 3'd1;
  localparam logic [2:0] ST_WAIT = 3'd2;
  localparam logic [2:0] ST_FILL = 3'd3;
  localparam logic [2:0] ST_REPLAY = 3'd4;

  wire before_fill = state_reg == ST_READ || state_reg == ST_WAIT || state_reg == ST_FILL;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg <= ST_REPLAY);
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == ST_IDLE |-> mask_reg == '0 && !stale_reg);
  a_open_has_waiter :
  assert property (@(posedge clk) disable iff (!rst_n) before_fill |-> mask_reg != '0);

  // nothing of the engine is between the request and cycle 1 until it has read
  a_quiet_until_filled :
  assert property (@(posedge clk) disable iff (!rst_n) before_fill |-> !held && !in_cycle1);

  // events meet the state they expect
  a_alloc_idle :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> state_reg == ST_IDLE);
  a_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> state_reg == ST_READ);
  a_range_no_read :
  assert property (@(posedge clk) disable iff (!rst_n) range_end |-> !want_read && !read_take);
  a_range_to_replay :
  assert property (@(posedge clk) disable iff (!rst_n) range_end |=> state_reg == ST_REPLAY);
  a_beat_expected :
  assert property (@(posedge clk) disable iff (!rst_n) beat |-> state_reg == ST_WAIT);
  a_fill_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) take_fill |-> want_fill);
  a_replay_wanted :
  assert property (@(posedge clk) disable iff (!rst_n) take_replay |-> want_replay && $onehot(
      first_reg
  ) && (first_reg & mask_reg) == first_reg);

  // the kept first slot is the lowest waiting one above the last replayed,
  // else the lowest
  function automatic logic [`IRM_SLOTS-1:0] next_slot(input logic [`IRM_SLOTS-1:0] waiting,
                                                      input logic [`IRM_SLOTS-1:0] above);
    logic [`IRM_SLOTS-1:0] upper = waiting & above;
    return upper != '0 ? upper & (~upper + 1'b1) : waiting & (~waiting + 1'b1);
  endfunction

  a_first_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) first_reg == next_slot(mask_reg, above_reg));
  a_join_new :
  assert property (@(posedge clk) disable iff (!rst_n) join_slot |-> $onehot(
      join_bit
  ) && (join_bit & mask_reg) == '0);
  a_back_new :
  assert property (@(posedge clk) disable iff (!rst_n) back_slot |-> $onehot(
      back_bit
  ) && (back_bit & mask_reg) == '0);

  c_stale_wait :
  cover property (@(posedge clk) disable iff (!rst_n) beat && stale_reg);
  c_stale_after_fill :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == ST_REPLAY && stale_reg);
  c_range_end :
  cover property (@(posedge clk) disable iff (!rst_n) range_end && $past(beat));

endmodule

bind sk_irm_cache sk_irm_cache_sva u_sk_irm_cache_sva (.*);
bind sk_irm_cache_tags sk_irm_cache_tags_sva u_sk_irm_cache_tags_sva (.*);
bind sk_irm_cache_fetch sk_irm_cache_fetch_sva u_sk_irm_cache_fetch_sva (.*);
bind sk_irm_cache_engine sk_irm_cache_engine_sva u_sk_irm_cache_engine_sva (.*);
