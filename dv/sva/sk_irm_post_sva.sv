`include "sk_irm_defs.vh"

module sk_irm_post_sva (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     dq_valid,
    input logic                                     pb_valid,
    input logic [             `IRM_WORD_ADDR_W-1:0] pb_word,
    input logic                                     post_space,
    input logic [                              1:0] post_busy,
    input logic                                     own_valid,
    input logic                                     own_ready,
    input logic [                  `IRM_DEST_W-1:0] own_dest,
    input logic [                `IRM_VECTOR_W-1:0] own_vector,
    input logic [                  `IRM_KIND_W-1:0] own_kind,
    input logic                                     eng_aw_valid,
    input logic                                     eng_aw_ready,
    input logic [                `IRM_ENGINE_W-1:0] eng_aw_engine,
    input logic [                    `IRM_PA_W-1:0] eng_aw_addr,
    input logic [                  `IRM_ATOP_W-1:0] eng_aw_atop,
    input logic [                             63:0] eng_aw_operand,
    input logic                                     m_int_valid,
    input logic                                     m_int_ready,
    input logic [                  `IRM_DEST_W-1:0] m_int_dest,
    input logic [                `IRM_VECTOR_W-1:0] m_int_vector,
    input logic [                  `IRM_KIND_W-1:0] m_int_kind,
    input logic                                     dq_ready,
    input logic                                     dq_head_valid,
    input logic                                     dq_head_epoch,
    input logic                                     dq_pop,
    input logic [                      `IRM_DQ_W:0] dq_count,
    input logic [                      `IRM_DQ_W:0] dq_epoch0_count_reg,
    input logic [                      `IRM_DQ_W:0] dq_epoch1_count_reg,
    input logic                                     notify_head_valid,
    input logic                                     notify_pop,
    input logic [                              2:0] notify_count,
    input logic [                 `IRM_ENGINES-1:0] notify_req,
    input logic [                 `IRM_ENGINES-1:0] notify_grant,
    input logic [                 `IRM_ENGINES-1:0] fault_req,
    input logic [                 `IRM_ENGINES-1:0] fault_grant,
    input logic [                 `IRM_ENGINES-1:0] eng_idle,
    input logic [                 `IRM_ENGINES-1:0] eng_merge,
    input logic [                 `IRM_ENGINES-1:0] eng_live,
    input logic [                 `IRM_ENGINES-1:0] eng_epoch,
    input logic [`IRM_ENGINES*`IRM_WORD_ADDR_W-1:0] eng_word,
    input logic [                 `IRM_ENGINES-1:0] issue_req,
    input logic [                 `IRM_ENGINES-1:0] issue_grant,
    input logic [                              1:0] buf_busy,
    input logic [                    `IRM_PBUF_W:0] buf_count_next,
    input logic                                     port_lock_reg,
    input logic [                              2:0] port_lock_grant_reg,
    input logic [                              2:0] port_req,
    input logic [                              2:0] port_grant
);

  localparam int Engines = `IRM_ENGINES;
  localparam int WordW = `IRM_WORD_ADDR_W;

  // atomic address channel: the operand may only gain bits from merges
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && !eng_aw_ready |=> eng_aw_valid && $stable(
      {eng_aw_engine, eng_aw_addr, eng_aw_atop}
  ));
  a_aw_operand_grows :
  assert property (@(posedge clk) disable iff (!rst_n) eng_aw_valid && !eng_aw_ready |=> ($past(
      eng_aw_operand
  ) & ~eng_aw_operand) == 64'd0);
  a_aw_store_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && eng_aw_atop == `IRM_ATOP_STORE_SET |->
      eng_aw_addr[5:0] < 6'd32 && eng_aw_addr[2:0] == 3'd0 && eng_aw_operand != 64'd0);
  a_aw_load_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && eng_aw_atop == `IRM_ATOP_LOAD_SET |->
      eng_aw_addr[5:0] == `IRM_DESC_CTRL_OFFSET && eng_aw_operand == 64'd1);
  a_aw_atop :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid |-> eng_aw_atop == `IRM_ATOP_STORE_SET || eng_aw_atop == `IRM_ATOP_LOAD_SET);
  a_issue_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_grant));
  a_issue_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (issue_grant & ~issue_req) == '0);

  // interrupt port
  a_int_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_int_valid && !m_int_ready |=> m_int_valid && $stable(
      {m_int_dest, m_int_vector, m_int_kind}
  ));
  a_int_kind :
  assert property (@(posedge clk) disable iff (!rst_n) m_int_valid |-> m_int_kind != `IRM_KIND_RSVD);
  a_own_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      own_valid && !own_ready |=> own_valid && $stable(
      {own_dest, own_vector, own_kind}
  ));
  a_port_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      port_grant
  ) && (port_grant & ~port_req) == 3'd0);
  a_port_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_lock_reg |-> port_grant == port_lock_grant_reg);

  // queues: results are never refused, so room must be there
  a_dq_room :
  assert property (@(posedge clk) disable iff (!rst_n) dq_valid |-> dq_ready);
  a_dq_pop :
  assert property (@(posedge clk) disable iff (!rst_n) dq_pop |-> dq_head_valid);
  a_dq_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      dq_count <= `IRM_DQS && dq_epoch0_count_reg + dq_epoch1_count_reg == dq_count);
  a_notify_pop :
  assert property (@(posedge clk) disable iff (!rst_n) notify_pop |-> notify_head_valid);
  a_notify_push :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      notify_grant
  ) && (notify_grant & ~notify_req) == '0);
  a_notify_count :
  assert property (@(posedge clk) disable iff (!rst_n) notify_count <= 3'd4);
  a_fault_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      fault_grant
  ) && (|fault_req == |fault_grant));

  // a pending word lies in the first 32 bytes of its descriptor
  a_pb_pending_word :
  assert property (@(posedge clk) disable iff (!rst_n) pb_valid |-> !pb_word[2]);

  // post_space promises room for six more of each
  a_space_dq :
  assert property (@(posedge clk) disable iff (!rst_n) post_space |-> dq_count <= `IRM_DQS - 6);
  a_space_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && post_space |-> $past(
      buf_count_next
  ) <= `IRM_PBUFS - 6);

  // postings
  a_merge_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(eng_merge));
  a_merge_valid :
  assert property (@(posedge clk) disable iff (!rst_n) eng_merge != '0 |-> pb_valid);

  genvar i, j;
  generate
    for (i = 0; i < Engines; i = i + 1) begin : g_word
      for (j = i + 1; j < Engines; j = j + 1) begin : g_other
        a_word_once :
        assert property (@(posedge clk) disable iff (!rst_n)
            !eng_idle[i] && !eng_idle[j] |-> eng_word[i*WordW+:WordW] != eng_word[j*WordW+:WordW]);
      end
    end
  endgenerate

  // busy bits match what the unit holds
  a_busy0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_busy[0] == (dq_epoch0_count_reg != 0 || buf_busy[0] || (eng_live & ~eng_epoch) != '0));
  a_busy1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_busy[1] == (dq_epoch1_count_reg != 0 || buf_busy[1] || (eng_live & eng_epoch) != '0));
  a_busy_head :
  assert property (@(posedge clk) disable iff (!rst_n) dq_head_valid |-> post_busy[dq_head_epoch]);

  c_port_locked :
  cover property (@(posedge clk) disable iff (!rst_n) port_lock_reg && port_req == 3'b111);
  c_two_faults :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(fault_req));
  c_merge_waiting_store :
  cover property (@(posedge clk) disable iff (!rst_n)
      eng_aw_valid && !eng_aw_ready ##1 eng_aw_valid && !$stable(
      eng_aw_operand
  ));

endmodule

module sk_irm_post_buffer_sva (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             pb_valid,
    input logic                             pb_epoch,
    input logic                             eng_merge,
    input logic [         `IRM_ENGINES-1:0] eng_idle,
    input logic [           `IRM_PBUFS-1:0] valid_reg,
    input logic [           `IRM_PBUFS-1:0] epoch_reg,
    input logic [     `IRM_WORD_ADDR_W-1:0] word_reg   [`IRM_PBUFS],
    input logic [           `IRM_PBUFS-1:0] match,
    input logic [           `IRM_PBUFS-1:0] eligible,
    input logic [           `IRM_PBUFS-1:0] take_vec,
    input logic [         `IRM_ENGINES-1:0] take_engine,
    input logic [           `IRM_PBUFS-1:0] alloc_vec,
    input logic                             alloc,
    input logic [`IRM_PBUFS*`IRM_PBUFS-1:0] same,
    input logic [            `IRM_PBUF_W:0] count_reg
);

  localparam int Entries = `IRM_PBUFS;

  a_match_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      match
  ) && !(match != '0 && eng_merge));
  a_alloc_room :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> valid_reg != '1 && $onehot(
      alloc_vec
  ));
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) count_reg == $countones(valid_reg));
  a_take_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      take_vec
  ) && $onehot0(
      take_engine
  ) && ((take_vec != '0) == (take_engine != '0)));
  a_take_eligible :
  assert property (@(posedge clk) disable iff (!rst_n) (take_vec & ~eligible) == '0);
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) (take_engine & ~eng_idle) == '0);
  a_take_ready :
  assert property (@(posedge clk) disable iff (!rst_n) eligible != '0 && eng_idle != '0 |-> take_vec != '0);

  genvar i, j;
  generate
    for (i = 0; i < Entries; i = i + 1) begin : g_entry
      for (j = i + 1; j < Entries; j = j + 1) begin : g_other
        a_one_per_epoch :
        assert property (@(posedge clk) disable iff (!rst_n)
            valid_reg[i] && valid_reg[j] && epoch_reg[i] == epoch_reg[j] |-> word_reg[i] != word_reg[j]);
        a_same_word :
        assert property (@(posedge clk) disable iff (!rst_n)
            valid_reg[i] && valid_reg[j] |-> same[i*Entries+j] == (word_reg[i] == word_reg[j]));
      end
    end
  endgenerate

  c_merge_in_buffer :
  cover property (@(posedge clk) disable iff (!rst_n) match != '0);
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) count_reg >= 5'd10);
  c_two_epochs :
  cover property (@(posedge clk) disable iff (!rst_n) pb_valid && alloc && (valid_reg & ~eligible) != '0);

endmodule

module sk_irm_post_engine_sva (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] state_reg,
    input logic        take,
    input logic        merge,
    input logic        issue_grant,
    input logic        issue_done,
    input logic        b_hit,
    input logic        r_hit,
    input logic        read_done_reg,
    input logic        write_done_reg,
    input logic        notify_grant,
    input logic        fault_grant,
    input logic        urgent_reg,
    input logic [63:0] mask_reg
);

  localparam logic [3:0] Idle = 4'd0;
  localparam logic [3:0] StoreReq = 4'd1;
  localparam logic [3:0] StoreAw = 4'd2;
  localparam logic [3:0] StoreWait = 4'd3;
  localparam logic [3:0] LoadReq = 4'd4;
  localparam logic [3:0] LoadAw = 4'd5;
  localparam logic [3:0] LoadWait = 4'd6;
  localparam logic [3:0] Notify = 4'd7;
  localparam logic [3:0] Fault = 4'd8;

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg <= Fault);
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> state_reg == Idle);
  a_merge_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      merge |-> state_reg == StoreReq || (state_reg == StoreAw && !issue_done));
  a_grant_request :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_grant |-> state_reg == StoreReq || state_reg == LoadReq);
  a_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue_done |-> state_reg == StoreAw || state_reg == LoadAw);
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_hit |-> state_reg == StoreWait || (state_reg == LoadWait && !write_done_reg));
  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_hit |-> state_reg == LoadWait && !read_done_reg);
  a_notify_grant :
  assert property (@(posedge clk) disable iff (!rst_n) notify_grant |-> state_reg == Notify);
  a_fault_grant :
  assert property (@(posedge clk) disable iff (!rst_n) fault_grant |-> state_reg == Fault);

  // a posting only gains vectors, and its urgent bit is fixed once the store is out
  a_mask_grows :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg != Idle && !take |=> (($past(
      mask_reg
  ) & ~mask_reg) == 64'd0));
  a_urgent_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_reg == StoreWait || state_reg == LoadReq || state_reg == LoadAw || state_reg == LoadWait
      |=> $stable(
      urgent_reg
  ));

  c_read_first :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == LoadWait && r_hit && !b_hit && !write_done_reg);
  c_write_first :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == LoadWait && b_hit && !r_hit && !read_done_reg);
  c_both :
  cover property (@(posedge clk) disable iff (!rst_n) state_reg == LoadWait && b_hit && r_hit);

endmodule

bind sk_irm_post sk_irm_post_sva u_sk_irm_post_sva (.*);
bind sk_irm_post_buffer sk_irm_post_buffer_sva u_sk_irm_post_buffer_sva (.*);
bind sk_irm_post_engine sk_irm_post_engine_sva u_sk_irm_post_engine_sva (.*);
