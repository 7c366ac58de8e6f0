`include "sk_irm_defs.vh"

module sk_irm_msi_sva (
    input logic clk,
    input logic rst_n,

    input logic                       s_msi_valid,
    input logic                       s_msi_ready,
    input logic [     `IRM_RID_W-1:0] s_msi_rid,
    input logic [`IRM_MSI_ADDR_W-1:0] s_msi_addr,
    input logic [`IRM_MSI_DATA_W-1:0] s_msi_data,

    input logic                     p1_valid,
    input logic [    `IRM_OP_W-1:0] p1_op,
    input logic [  `IRM_SLOT_W-1:0] p1_slot,
    input logic [ `IRM_FETCH_W-1:0] p1_fetch,
    input logic [`IRM_HANDLE_W-1:0] p1_handle,
    input logic [   `IRM_SET_W-1:0] p1_set,
    input logic [  `IRM_CODE_W-1:0] p1_code,
    input logic                     p1_kill,
    input logic                     p1_epoch,

    input logic                    req_valid,
    input logic                    req_ready,
    input logic [   `IRM_OP_W-1:0] req_op,
    input logic [`IRM_FETCH_W-1:0] req_fetch,
    input logic [ `IRM_SLOT_W-1:0] req_slot,
    input logic                    fetch_free,
    input logic                    post_space,

    input logic                     cop_valid,
    input logic                     cop_ready,
    input logic [    `IRM_OP_W-1:0] cop_op,
    input logic [`IRM_HANDLE_W-1:0] cop_handle,
    input logic [              4:0] cop_count,

    input logic                  rel_valid,
    input logic                  rel_ready,
    input logic [`IRM_RID_W-1:0] rel_rid,

    input logic       epoch,
    input logic [1:0] msi_busy,
    input logic       xf_valid,
    input logic       ev_contain,

    input logic                   ready_next,
    input logic                   msi_go,
    input logic                   cop_go,
    input logic                   req_go,
    input logic                   relook_go,
    input logic [`IRM_SLOT_W-1:0] take_slot
);

  // outputs in reset; the top level gates the port with rst_n, here ready
  // follows its register, which is clear from the second cycle of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !s_msi_ready && !p1_valid && !xf_valid);

  // the port
  a_msi_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msi_valid && !s_msi_ready |=> s_msi_valid && $stable(
      {s_msi_rid, s_msi_addr, s_msi_data}
  ));
  // ready is the register loaded in the cycle before, so it never follows
  // s_msi_valid of its own cycle
  a_msi_ready_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> s_msi_ready == $past(
      ready_next
  ));
  a_msi_ready_space :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && s_msi_ready |-> $past(
      post_space
  ));
  a_msi_ready_owns :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_msi_ready |-> !cop_ready && !req_ready && !relook_go);

  // internal requests
  a_cop_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid && !cop_ready |=> cop_valid && $stable(
      {cop_op, cop_handle, cop_count}
  ));
  a_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_op, req_fetch, req_slot}
  ));
  a_rel_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_valid && !rel_ready |=> rel_valid && $stable(
      rel_rid
  ));
  a_cop_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      cop_valid |-> cop_op == `IRM_OP_INV || cop_op == `IRM_OP_FLIP);
  a_req_op :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid |-> req_op == `IRM_OP_FILL || req_op == `IRM_OP_REPLAY);
  a_cop_grant :
  assert property (@(posedge clk) disable iff (!rst_n) cop_ready |-> cop_valid && !s_msi_ready);
  a_req_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_ready |-> req_valid && !s_msi_ready && !cop_valid);
  a_replay_space :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_ready && req_op == `IRM_OP_REPLAY |-> post_space);
  a_relook_grant :
  assert property (@(posedge clk) disable iff (!rst_n)
      relook_go |-> fetch_free && post_space && !cop_valid && !req_valid);
  a_rel_ready :
  assert property (@(posedge clk) disable iff (!rst_n) rel_ready);
  a_one_entry :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {msi_go, cop_go, req_go, relook_go}
  ));

  // stage 1 follows the grant
  a_p1_valid :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> p1_valid == $past(
      msi_go || cop_go || req_go || relook_go
  ));
  a_p1_port :
  assert property (@(posedge clk) disable iff (!rst_n) msi_go |=> p1_slot == $past(
      take_slot
  ) && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS || p1_op == `IRM_OP_FAULT));
  a_p1_req :
  assert property (@(posedge clk) disable iff (!rst_n) req_go |=> p1_op == $past(
      req_op
  ) && p1_fetch == $past(
      req_fetch
  ));
  a_p1_replay :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_go && req_op == `IRM_OP_REPLAY |=> p1_slot == $past(
      req_slot
  ));
  a_p1_relook :
  assert property (@(posedge clk) disable iff (!rst_n) relook_go |=> p1_op == `IRM_OP_LOOKUP);
  a_p1_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && p1_op == `IRM_OP_FAULT |-> p1_code == `IRM_CODE_INVALID_MSI ||
      p1_code == `IRM_CODE_COMPAT_BLOCKED || p1_code == `IRM_CODE_HANDLE_RANGE);

  // set index of the architecture, handle bits 5:0 XORed with the column of
  // every higher handle bit that is set
  localparam logic [`IRM_SET_W-1:0] SET_COLUMN[10] = '{
      6'd13,
      6'd35,
      6'd59,
      6'd56,
      6'd36,
      6'd15,
      6'd26,
      6'd33,
      6'd23,
      6'd61
  };

  function automatic logic [`IRM_SET_W-1:0] expected_set(input logic [`IRM_HANDLE_W-1:0] h);
    logic [`IRM_SET_W-1:0] s = h[`IRM_SET_W-1:0];
    for (int i = 0; i < 10; i++) if (h[`IRM_SET_W+i]) s ^= SET_COLUMN[i];
    return s;
  endfunction

  a_p1_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_REPLAY) |->
      p1_set == expected_set(
      p1_handle
  ));

  // containment drop and epoch
  a_kill_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_kill |-> p1_valid && (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS ||
      p1_op == `IRM_OP_FAULT || p1_op == `IRM_OP_REPLAY));
  a_epoch_only_flip :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && epoch != $past(
      epoch
  ) |-> $past(
      p1_valid && p1_op == `IRM_OP_FLIP
  ));
  a_epoch_flips :
  assert property (@(posedge clk) disable iff (!rst_n)
      p1_valid && p1_op == `IRM_OP_FLIP |=> epoch != $past(
      epoch
  ));
  a_p1_epoch :
  assert property (@(posedge clk) disable iff (!rst_n) p1_epoch == epoch);
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      msi_busy[!epoch] == 1'b0 && msi_busy[epoch] == (p1_valid && !p1_kill &&
      (p1_op == `IRM_OP_LOOKUP || p1_op == `IRM_OP_PASS || p1_op == `IRM_OP_REPLAY)));
  a_contain_event :
  assert property (@(posedge clk) disable iff (!rst_n) xf_valid == ev_contain);

  c_port_after_inner :
  cover property (@(posedge clk) disable iff (!rst_n) $past(req_go) && msi_go);
  c_kill_replay :
  cover property (@(posedge clk) disable iff (!rst_n) p1_kill && p1_op == `IRM_OP_REPLAY);
  c_relook :
  cover property (@(posedge clk) disable iff (!rst_n) relook_go);

endmodule

module sk_irm_msi_slots_sva (
    input logic clk,
    input logic rst_n,

    input logic                   take_valid,
    input logic [`IRM_SLOT_W-1:0] take_slot,
    input logic                   take_space,
    input logic                   replay_valid,
    input logic [`IRM_SLOT_W-1:0] replay_slot,
    input logic                   relook_valid,
    input logic                   relook_any,
    input logic [`IRM_SLOT_W-1:0] relook_slot,
    input logic                   kill_valid,
    input logic [`IRM_SLOT_W-1:0] kill_slot,
    input logic                   p4_valid,
    input logic [ `IRM_RES_W-1:0] p4_result,
    input logic [`IRM_SLOT_W-1:0] p4_slot,

    input logic [`IRM_SLOTS-1:0] free_reg,
    input logic [`IRM_SLOTS-1:0] wait_reg,
    input logic [`IRM_SLOTS-1:0] parked_reg
);

  wire [`IRM_SLOTS-1:0] busy = ~(free_reg | wait_reg | parked_reg);
  wire p4_slot_result = p4_valid && p4_result != `IRM_RES_DROP;

  // each slot is in one state
  a_states_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_reg & wait_reg) == '0 && (free_reg & parked_reg) == '0 && (wait_reg & parked_reg) == '0);

  // a slot is given only from its own state
  a_take_free :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |-> free_reg[take_slot]);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      take_space
  ) |-> free_reg[take_slot]);
  a_take_once :
  assert property (@(posedge clk) disable iff (!rst_n) take_valid |=> busy[$past(take_slot)]);
  a_take_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid && take_space |=> take_slot != $past(
      take_slot
  ));
  a_replay_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) replay_valid |-> wait_reg[replay_slot]);
  a_relook_parked :
  assert property (@(posedge clk) disable iff (!rst_n)
      relook_valid |-> relook_any && parked_reg[relook_slot]);

  // results and drops only for slots in the pipeline
  a_kill_busy :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |-> busy[kill_slot]);
  a_result_busy :
  assert property (@(posedge clk) disable iff (!rst_n) p4_slot_result |-> busy[p4_slot]);
  a_result_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      p4_valid |-> p4_result == `IRM_RES_REMAP || p4_result == `IRM_RES_POST ||
      p4_result == `IRM_RES_FAULT || p4_result == `IRM_RES_MISS || p4_result == `IRM_RES_PARK ||
      p4_result == `IRM_RES_DROP);
  a_kill_frees :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid |=> free_reg[$past(kill_slot)]);
  a_result_state :
  assert property (@(posedge clk) disable iff (!rst_n) p4_slot_result |=> (free_reg[$past(
      p4_slot
  )] && $past(
      p4_result
  ) != `IRM_RES_MISS && $past(
      p4_result
  ) != `IRM_RES_PARK) || (wait_reg[$past(
      p4_slot
  )] && $past(
      p4_result
  ) == `IRM_RES_MISS) || (parked_reg[$past(
      p4_slot
  )] && $past(
      p4_result
  ) == `IRM_RES_PARK));
  a_kill_result_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      kill_valid && p4_slot_result |-> kill_slot != p4_slot);

  c_all_taken :
  cover property (@(posedge clk) disable iff (!rst_n) free_reg == '0);
  c_wait_and_park :
  cover property (@(posedge clk) disable iff (!rst_n) wait_reg != '0 && parked_reg != '0);

endmodule

module sk_irm_msi_contain_sva (
    input logic clk,
    input logic rst_n,

    input logic                        check_hit,
    input logic                        drop,
    input logic [`IRM_THRESHOLD_W-1:0] threshold_reg,
    input logic                        cfg_contain_drops_clear,
    input logic                        xf_valid,
    input logic [      `IRM_RID_W-1:0] xf_rid,
    input logic [                31:0] st_contain_status,
    input logic [                31:0] st_contain_drops,

    input logic [   `IRM_CONTAINS-1:0] valid_reg,
    input logic [   `IRM_CONTAINS-1:0] contained_reg,
    input logic [      `IRM_RID_W-1:0] rid_reg      [0:`IRM_CONTAINS-1],
    input logic [`IRM_THRESHOLD_W-1:0] count_reg    [0:`IRM_CONTAINS-1],
    input logic [   `IRM_CONTAINS-1:0] rel_match,
    input logic [   `IRM_CONTAINS-1:0] bump,
    input logic [   `IRM_CONTAINS-1:0] take,
    input logic                        count_event,
    input logic                        contain_now,
    input logic                        full
);

  localparam N = `IRM_CONTAINS;

  a_contained_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (contained_reg & ~valid_reg) == '0);
  a_drop_contained :
  assert property (@(posedge clk) disable iff (!rst_n) drop |-> check_hit);
  a_contain_counted :
  assert property (@(posedge clk) disable iff (!rst_n) contain_now |-> count_event);
  a_update_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(bump | take));
  a_full_table :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> valid_reg == '1 && take == '0);
  a_total :
  assert property (@(posedge clk) disable iff (!rst_n) st_contain_status[29:24] == $countones(
      contained_reg
  ));
  a_status_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_contain_status[23:17] == '0 && st_contain_status[31:30] == '0);
  a_xf_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_valid |-> st_contain_status[16] && st_contain_status[15:0] == xf_rid);
  a_drops_grow :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      cfg_contain_drops_clear
  ) |-> st_contain_drops >= $past(
      st_contain_drops
  ));

  genvar i, j;
  generate
    for (i = 0; i < N; i = i + 1) begin : g_entry
      wire [`IRM_RID_W-1:0] rid = rid_reg[i];
      wire [`IRM_THRESHOLD_W-1:0] count = count_reg[i];

      // a counting entry stays under the threshold it counts against
      a_count_below :
      assert property (@(posedge clk) disable iff (!rst_n)
          valid_reg[i] && !contained_reg[i] |-> count != '0 && count < threshold_reg);
      a_contained_stays :
      assert property (@(posedge clk) disable iff (!rst_n)
          contained_reg[i] && !rel_match[i] |=> contained_reg[i]);
      // one simulator takes a wrong past value of an array element, so the
      // rid of the cycle before is kept in a flop of the checker
      logic [`IRM_RID_W-1:0] rid_before;
      always @(posedge clk) rid_before <= rid;
      a_contained_rid :
      assert property (@(posedge clk) disable iff (!rst_n) contained_reg[i] |=> rid == rid_before);
      a_release_frees :
      assert property (@(posedge clk) disable iff (!rst_n) rel_match[i] |=> !valid_reg[i]);
      for (j = i + 1; j < N; j = j + 1) begin : g_other
        a_rid_unique :
        assert property (@(posedge clk) disable iff (!rst_n)
            valid_reg[i] && valid_reg[j] |-> rid != g_entry[j].rid);
      end
    end
  endgenerate

  c_contained :
  cover property (@(posedge clk) disable iff (!rst_n) contain_now);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) full);
  c_release :
  cover property (@(posedge clk) disable iff (!rst_n) rel_match != '0);

endmodule

bind sk_irm_msi sk_irm_msi_sva u_sk_irm_msi_sva (.*);
bind sk_irm_msi_slots sk_irm_msi_slots_sva u_sk_irm_msi_slots_sva (.*);
bind sk_irm_msi_contain sk_irm_msi_contain_sva u_sk_irm_msi_contain_sva (.*);
