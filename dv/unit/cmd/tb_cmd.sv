`include "sk_defs.vh"

module tb_cmd;

  timeunit 1ns; timeprecision 1ps;

  localparam int Itags = 32;
  localparam int Margin = 12;
  localparam int StrayRid = 16'hF000;

  // action kinds seen at the unit's ports
  localparam int ActInv = 0;
  localparam int ActFence = 1;
  localparam int ActAtsi = 2;
  localparam int ActStore = 3;
  localparam int ActWaitDone = 4;
  localparam int ActEvent = 5;

  // completion plans of the device model
  localparam int PlanPrompt = 0;
  localparam int PlanLate = 1;
  localparam int PlanNever = 2;
  localparam int PlanWrongRid = 3;
  localparam int PlanJustLate = 4;

  typedef struct {
    int kind;
    logic [127:0] value;
    logic [127:0] mask;
  } action_t;

  typedef struct {
    logic [18:0]  offset;
    logic [127:0] cmd;
    bit           fetch_error;
  } entry_t;

  typedef struct {
    longint due;
    logic [127:0] data;
    logic [1:0] resp;
    logic last;
  } beat_t;

  typedef struct {
    longint due;
    logic [1:0] resp;
  } bresp_t;

  typedef struct {
    longint due;
    logic [15:0] rid;
    logic [4:0] itag;
  } atsc_t;

  typedef struct {
    logic [15:0] rid;
    logic pasid_valid;
    logic [19:0] pasid;
    logic [63:0] addr;
    logic [4:0] itag;
    longint sent;
    longint timeout;
    int plan;
    bit expect_timeout;
    bit timed_out;
    bit answered_late;
    bit done;
  } ats_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  int errors = 0;
  localparam int ErrorLimit = 10;
  int checks = 0;

  always #1.25 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // unit ports
  logic m_atsi_valid;
  logic m_atsi_ready = 1'b0;
  logic [`SK_RID_W-1:0] m_atsi_rid;
  logic m_atsi_pasid_valid;
  logic [`SK_PASID_W-1:0] m_atsi_pasid;
  logic [`SK_VA_W-1:0] m_atsi_addr;
  logic [`SK_SIZE_W-1:0] m_atsi_size;
  logic [`SK_ITAG_W-1:0] m_atsi_itag;
  logic s_atsc_valid = 1'b0;
  logic s_atsc_ready;
  logic [`SK_RID_W-1:0] s_atsc_rid = '0;
  logic [`SK_ITAG_W-1:0] s_atsc_itag = '0;
  logic inv_valid;
  logic [`SK_INV_W-1:0] inv_type;
  logic [`SK_RID_W-1:0] inv_rid;
  logic [`SK_DOM_W-1:0] inv_domain;
  logic [`SK_PASID_W-1:0] inv_pasid;
  logic inv_all_pasid;
  logic inv_stage2;
  logic inv_all_addr;
  logic [`SK_VPN_W-1:0] inv_vpn;
  logic [`SK_SIZE_W-1:0] inv_size;
  logic inv_done_ctx = 1'b0;
  logic inv_done_tlb = 1'b0;
  logic inv_done_ptw = 1'b0;
  logic fn_valid;
  logic fn_ready = 1'b0;
  logic fn_dma;
  logic fn_done = 1'b0;
  logic ev_valid;
  logic [`SK_EVT_TYPE_W-1:0] ev_type;
  logic [`SK_REASON_W-1:0] ev_reason;
  logic [`SK_RID_W-1:0] ev_rid;
  logic ev_pasid_valid;
  logic [`SK_PASID_W-1:0] ev_pasid;
  logic ev_write;
  logic [`SK_VA_W-1:0] ev_addr;
  logic cw_irq;
  logic halt_irq;
  logic m_ar_valid;
  logic m_ar_ready = 1'b0;
  logic [`SK_AXI_ID_W-1:0] m_ar_id;
  logic [`SK_AXI_ADDR_W-1:0] m_ar_addr;
  logic [1:0] m_ar_len;
  logic m_aw_valid;
  logic m_aw_ready = 1'b0;
  logic [`SK_AXI_ID_W-1:0] m_aw_id;
  logic [`SK_AXI_ADDR_W-1:0] m_aw_addr;
  logic [`SK_AXI_DATA_W-1:0] m_aw_data;
  logic [`SK_AXI_STRB_W-1:0] m_aw_strb;
  logic mr_valid = 1'b0;
  logic [`SK_AXI_ID_W-1:0] mr_id = '0;
  logic [`SK_AXI_DATA_W-1:0] mr_data = '0;
  logic [1:0] mr_resp = '0;
  logic mr_last = 1'b0;
  logic mb_valid = 1'b0;
  logic [`SK_AXI_ID_W-1:0] mb_id = '0;
  logic [1:0] mb_resp = '0;
  logic cfg_cmd_en = 1'b0;
  logic [`SK_PPN_W-1:0] cfg_cmd_base = '0;
  logic [`SK_RING_LOG_W-1:0] cfg_cmd_log = 5'd4;
  logic [`SK_RING_OFF_W-1:0] cfg_cmd_tail = '0;
  logic cfg_cmd_head_wr = 1'b0;
  logic [`SK_RING_OFF_W-1:0] cfg_cmd_head = '0;
  logic cfg_halt_clr = 1'b0;
  logic [31:0] cfg_ats_timeout = 32'd300;
  logic [`SK_RING_OFF_W-1:0] st_cmd_head;
  logic st_cmd_halted;
  logic st_cmd_busy;
  logic [31:0] st_cw_count;

  sk_cmd dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .m_atsi_valid      (m_atsi_valid),
      .m_atsi_ready      (m_atsi_ready),
      .m_atsi_rid        (m_atsi_rid),
      .m_atsi_pasid_valid(m_atsi_pasid_valid),
      .m_atsi_pasid      (m_atsi_pasid),
      .m_atsi_addr       (m_atsi_addr),
      .m_atsi_size       (m_atsi_size),
      .m_atsi_itag       (m_atsi_itag),
      .s_atsc_valid      (s_atsc_valid),
      .s_atsc_ready      (s_atsc_ready),
      .s_atsc_rid        (s_atsc_rid),
      .s_atsc_itag       (s_atsc_itag),
      .inv_valid         (inv_valid),
      .inv_type          (inv_type),
      .inv_rid           (inv_rid),
      .inv_domain        (inv_domain),
      .inv_pasid         (inv_pasid),
      .inv_all_pasid     (inv_all_pasid),
      .inv_stage2        (inv_stage2),
      .inv_all_addr      (inv_all_addr),
      .inv_vpn           (inv_vpn),
      .inv_size          (inv_size),
      .inv_done_ctx      (inv_done_ctx),
      .inv_done_tlb      (inv_done_tlb),
      .inv_done_ptw      (inv_done_ptw),
      .fn_valid          (fn_valid),
      .fn_ready          (fn_ready),
      .fn_dma            (fn_dma),
      .fn_done           (fn_done),
      .ev_valid          (ev_valid),
      .ev_type           (ev_type),
      .ev_reason         (ev_reason),
      .ev_rid            (ev_rid),
      .ev_pasid_valid    (ev_pasid_valid),
      .ev_pasid          (ev_pasid),
      .ev_write          (ev_write),
      .ev_addr           (ev_addr),
      .cw_irq            (cw_irq),
      .halt_irq          (halt_irq),
      .m_ar_valid        (m_ar_valid),
      .m_ar_ready        (m_ar_ready),
      .m_ar_id           (m_ar_id),
      .m_ar_addr         (m_ar_addr),
      .m_ar_len          (m_ar_len),
      .m_aw_valid        (m_aw_valid),
      .m_aw_ready        (m_aw_ready),
      .m_aw_id           (m_aw_id),
      .m_aw_addr         (m_aw_addr),
      .m_aw_data         (m_aw_data),
      .m_aw_strb         (m_aw_strb),
      .mr_valid          (mr_valid),
      .mr_id             (mr_id),
      .mr_data           (mr_data),
      .mr_resp           (mr_resp),
      .mr_last           (mr_last),
      .mb_valid          (mb_valid),
      .mb_id             (mb_id),
      .mb_resp           (mb_resp),
      .cfg_cmd_en        (cfg_cmd_en),
      .cfg_cmd_base      (cfg_cmd_base),
      .cfg_cmd_log       (cfg_cmd_log),
      .cfg_cmd_tail      (cfg_cmd_tail),
      .cfg_cmd_head_wr   (cfg_cmd_head_wr),
      .cfg_cmd_head      (cfg_cmd_head),
      .cfg_halt_clr      (cfg_halt_clr),
      .cfg_ats_timeout   (cfg_ats_timeout),
      .st_cmd_head       (st_cmd_head),
      .st_cmd_halted     (st_cmd_halted),
      .st_cmd_busy       (st_cmd_busy),
      .st_cw_count       (st_cw_count)
  );

  // model knobs
  int lat_min = 2;
  int lat_max = 40;
  int ar_stall = 30;
  int aw_stall = 30;
  int fn_stall = 30;
  int atsi_stall = 30;
  int noise = 20;
  int inv_delay_max = 12;
  int fence_delay_max = 20;

  // memory
  logic [127:0] mem[longint];
  bit err_line[longint];
  beat_t read_q[$];
  bresp_t write_q[$];
  int bursts = 0;
  int burst_len_seen[4];

  // software view of the ring
  entry_t sw_ring[$];
  int exp_index = 0;
  int exp_step = 0;
  action_t exp_q[$];
  logic [18:0] sw_tail = '0;
  int ring_entries = 16;
  bit halted_seen = 1'b0;
  int halt_index = -1;
  int executed = 0;
  logic [31:0] cw_count_model = '0;
  int cw_irqs = 0;

  // invalidation and fence models
  bit inv_open = 1'b0;
  longint inv_due[3];
  bit inv_sent[3];
  logic [114:0] inv_fields;
  bit fence_open = 1'b0;
  longint fence_due = 0;
  bit fence_dma = 1'b0;

  // device model
  ats_t ats_list[$];
  atsc_t atsc_q[$];
  bit itag_out[Itags];
  longint itag_q_start[Itags];
  longint itag_q_release[Itags];
  longint itag_q_length[Itags];
  int itag_q_owner[Itags];
  int last_itag = Itags - 1;
  bit atsi_seen_valid = 1'b0;
  longint first_fence_done = -1;
  bit first_ats_pending = 1'b0;
  int timeouts_seen = 0;
  int timeouts_expected = 0;
  int plan_next = -1;
  int silent_rid = -1;
  int watch_rid = -1;
  longint translation_fence_done = -1;
  longint watch_delay_max = 0;
  int watch_count = 0;
  int prompt_max = 0;
  int late_rate = 30;
  int just_late_count = 0;
  logic s_atsc_ready_q = 1'b0;

  // no reset cycle is sampled before the first edge, whose outputs hold the start state
  logic rst_q = 1'b1;

  always @(posedge clk) s_atsc_ready_q <= s_atsc_ready;
  always @(posedge clk) rst_q <= rst_n;

  task automatic fail(input string msg);
    errors++;
    $error("t=%0t cycle %0d: %s", $time, cycle, msg);
    if (errors >= ErrorLimit) $fatal(1, "tb_cmd: stopped after %0d errors", errors);
  endtask

  task automatic expect_eq(input string what, input logic [127:0] got, input logic [127:0] want);
    checks++;
    if (got !== want) fail($sformatf("%s: got %h, want %h", what, got, want));
  endtask

  // completion-wait stores to this megabyte answer with an error
  function automatic bit store_error(input logic [51:0] addr);
    return addr[51:20] == 32'h2;
  endfunction

  task automatic schedule_atsc(input longint due, input logic [15:0] rid, input logic [4:0] itag);
    int i = 0;
    while (i < atsc_q.size() && atsc_q[i].due <= due) i++;
    atsc_q.insert(i, '{due, rid, itag});
  endtask

  function automatic int lat();
    return $urandom_range(lat_min, lat_max);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(0, 99) < percent;
  endfunction

  // command encodings
  function automatic logic [127:0] cmd_inv_device(input logic [15:0] rid);
    logic [127:0] c = '0;
    c[`SK_CMD_OP_HI:`SK_CMD_OP_LO]   = `SK_OPC_INV_DEVICE;
    c[`SK_CMD_RID_HI:`SK_CMD_RID_LO] = rid;
    return c;
  endfunction

  function automatic logic [127:0] cmd_range(input logic [3:0] op, input logic [15:0] id,
                                             input logic [19:0] pasid, input logic all_addr,
                                             input logic [5:0] size, input logic [51:0] vpn);
    logic [127:0] c = '0;
    c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = op;
    c[`SK_CMD_DOM_HI:`SK_CMD_DOM_LO] = id;
    c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO] = pasid;
    c[`SK_CMD_ALL_ADDR] = all_addr;
    c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = size;
    c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO] = vpn;
    return c;
  endfunction

  function automatic logic [127:0] cmd_wait(input bit store, input bit irq, input logic [51:0] addr,
                                            input logic [31:0] data);
    logic [127:0] c = '0;
    c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = `SK_OPC_COMPLETION_WAIT;
    c[`SK_CMD_CW_STORE] = store;
    c[`SK_CMD_CW_IRQ] = irq;
    c[`SK_CMD_CW_DATA_HI:`SK_CMD_CW_DATA_LO] = data;
    c[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO] = addr[51:2];
    return c;
  endfunction

  // naturally aligned random range
  function automatic void random_range(output logic [5:0] size, output logic [51:0] vpn);
    size = 6'($urandom_range(12, chance(10) ? 63 : 30));
    vpn  = {$urandom(), $urandom()};
    if (size > 12) vpn = vpn & ~((52'd1 << (size - 12)) - 52'd1);
  endfunction

  function automatic logic [127:0] random_legal();
    logic [5:0] size;
    logic [51:0] vpn;
    logic [127:0] c;
    int kind = $urandom_range(0, 9);
    random_range(size, vpn);
    if (kind < 2) begin
      c = cmd_inv_device(16'($urandom_range(0, 16'hEFFF)));
    end else if (kind < 5) begin
      c = cmd_range(`SK_OPC_INV_PAGES, 16'($urandom()), 20'($urandom()), chance(15), size, vpn);
      c[`SK_CMD_STAGE2] = chance(50);
      c[`SK_CMD_ALL_PASID] = chance(30);
    end else if (kind < 8) begin
      c = cmd_range(
          `SK_OPC_INV_IOTLB,
          16'($urandom_range(
              0, 16'hEFFF
          )),
          20'($urandom()),
          chance(
              15
          ),
          size,
          vpn
      );
      c[`SK_CMD_PASID_V] = chance(50);
    end else begin
      c = cmd_wait(chance(70), chance(50), 52'h100000 + 52'($urandom_range(0, 4095) * 4),
                   $urandom());
    end
    return c;
  endfunction

  // a command with exactly one fault of a random kind
  function automatic logic [127:0] random_illegal();
    logic [127:0] c = random_legal();
    int fault = $urandom_range(0, 2);
    int opcode = c[`SK_CMD_OP_HI:`SK_CMD_OP_LO];
    if (fault == 0) begin
      c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = chance(30) ? 4'd0 : 4'($urandom_range(5, 15));
    end else if (fault == 1 || opcode == `SK_OPC_INV_DEVICE || opcode == `SK_OPC_COMPLETION_WAIT) begin
      c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] = 4'(opcode);
      while (reserved_mask(
          4'(opcode)
      ) == '0 || !(|(c & reserved_mask(
          4'(opcode)
      )))) begin
        c[$urandom_range(0, 127)] = 1'b1;
      end
    end else begin
      c[`SK_CMD_ALL_ADDR] = 1'b0;
      if (chance(50)) begin
        c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = 6'($urandom_range(0, 11));
      end else begin
        c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO] = 6'($urandom_range(13, 40));
        c[`SK_CMD_ADDR_LO] = 1'b1;
      end
    end
    return c;
  endfunction

  // bits that must be zero, from the command layout
  function automatic logic [127:0] reserved_mask(input logic [3:0] op);
    logic [127:0] used = '0;
    for (int i = `SK_CMD_OP_LO; i <= `SK_CMD_OP_HI; i++) used[i] = 1'b1;
    case (op)
      `SK_OPC_INV_DEVICE: begin
        for (int i = `SK_CMD_RID_LO; i <= `SK_CMD_RID_HI; i++) used[i] = 1'b1;
      end
      `SK_OPC_INV_PAGES, `SK_OPC_INV_IOTLB: begin
        used[`SK_CMD_ALL_ADDR] = 1'b1;
        for (int i = `SK_CMD_RID_LO; i <= `SK_CMD_RID_HI; i++) used[i] = 1'b1;
        for (int i = `SK_CMD_PASID_LO; i <= `SK_CMD_PASID_HI; i++) used[i] = 1'b1;
        for (int i = `SK_CMD_SIZE_LO; i <= `SK_CMD_SIZE_HI; i++) used[i] = 1'b1;
        for (int i = `SK_CMD_ADDR_LO; i <= `SK_CMD_ADDR_HI; i++) used[i] = 1'b1;
        if (op == `SK_OPC_INV_PAGES) begin
          used[`SK_CMD_STAGE2] = 1'b1;
          used[`SK_CMD_ALL_PASID] = 1'b1;
        end else begin
          used[`SK_CMD_PASID_V] = 1'b1;
        end
      end
      `SK_OPC_COMPLETION_WAIT: begin
        used[`SK_CMD_CW_STORE] = 1'b1;
        used[`SK_CMD_CW_IRQ]   = 1'b1;
        for (int i = `SK_CMD_CW_DATA_LO; i <= `SK_CMD_CW_DATA_HI; i++) used[i] = 1'b1;
        for (int i = `SK_CMD_CW_ADDR_LO; i <= `SK_CMD_CW_ADDR_HI; i++) used[i] = 1'b1;
      end
      default: used = '1;
    endcase
    return ~used;
  endfunction

  // reason of an illegal command, zero when legal
  function automatic logic [7:0] illegal_reason(input logic [127:0] c);
    logic [ 3:0] op = c[`SK_CMD_OP_HI:`SK_CMD_OP_LO];
    logic [ 5:0] size = c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO];
    logic [51:0] vpn = c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO];
    if (op == 0 || op > 4) return `SK_ILC_OPCODE;
    if (|(c & reserved_mask(op))) return `SK_ILC_RESERVED;
    if ((op == `SK_OPC_INV_PAGES || op == `SK_OPC_INV_IOTLB) && !c[`SK_CMD_ALL_ADDR]) begin
      if (size < 12) return `SK_ILC_RANGE;
      for (int i = 0; i < 52; i++) begin
        if (i < int'(size) - 12 && vpn[i]) return `SK_ILC_RANGE;
      end
    end
    return 8'd0;
  endfunction

  function automatic action_t act(input int kind, input logic [127:0] value,
                                  input logic [127:0] mask);
    action_t a;
    a.kind  = kind;
    a.value = value;
    a.mask  = mask;
    return a;
  endfunction

  function automatic logic [127:0] inv_pack(
      input logic [1:0] t, input logic [15:0] rid, input logic [15:0] dom, input logic [19:0] pasid,
      input logic all_pasid, input logic stage2, input logic all_addr, input logic [51:0] vpn,
      input logic [5:0] size);
    return 128'({t, rid, dom, pasid, all_pasid, stage2, all_addr, vpn, size});
  endfunction

  function automatic logic [127:0] atsi_pack(input logic [15:0] rid, input logic pv,
                                             input logic [19:0] pasid, input logic [63:0] addr,
                                             input logic [5:0] size);
    return 128'({rid, pv, pasid, addr, size});
  endfunction

  function automatic logic [127:0] event_pack(input logic [3:0] t, input logic [7:0] reason,
                                              input logic [63:0] addr);
    return 128'({t, reason, addr});
  endfunction

  // the actions one command must show, in order
  task automatic expect_command(input entry_t e);
    logic [127:0] c = e.cmd;
    logic [3:0] op = c[`SK_CMD_OP_HI:`SK_CMD_OP_LO];
    logic [7:0] reason = illegal_reason(c);
    logic [51:0] cw_addr = {c[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO], 2'b00};
    logic [5:0] size = c[`SK_CMD_SIZE_HI:`SK_CMD_SIZE_LO];
    logic [51:0] vpn = c[`SK_CMD_ADDR_HI:`SK_CMD_ADDR_LO];
    logic all_addr = c[`SK_CMD_ALL_ADDR];
    logic [127:0] mask;
    exp_q.delete();
    if (e.fetch_error) begin
      exp_q.push_back(
          act(ActEvent, event_pack(`SK_EVT_COMMAND_HW_ERROR, `SK_CHE_FETCH, 64'(e.offset)), '1));
      return;
    end
    if (reason != 0) begin
      exp_q.push_back(act(ActEvent, event_pack(`SK_EVT_ILLEGAL_COMMAND, reason, 64'(e.offset)), '1
                      ));
      return;
    end
    case (op)
      `SK_OPC_INV_DEVICE: begin
        exp_q.push_back(act(
                        ActInv,
                        inv_pack(
                            `SK_INV_DEVICE,
                            c[`SK_CMD_RID_HI:`SK_CMD_RID_LO],
                            '0,
                            '0,
                            0,
                            0,
                            0,
                            '0,
                            '0
                        ),
                        inv_pack(
                            '1, '1, '0, '0, 0, 0, 0, '0, '0)
                        ));
      end
      `SK_OPC_INV_PAGES: begin
        mask = inv_pack(
            '1,
            '0,
            '1,
            c[`SK_CMD_ALL_PASID] ? '0 : '1,
            1,
            1,
            1,
            all_addr ? '0 : '1,
            all_addr ? '0 : '1
        );
        exp_q.push_back(act(
                        ActInv,
                        inv_pack(
                            `SK_INV_PAGES,
                            '0,
                            c[`SK_CMD_DOM_HI:`SK_CMD_DOM_LO],
                            c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO],
                            c[`SK_CMD_ALL_PASID],
                            c[`SK_CMD_STAGE2],
                            all_addr,
                            vpn,
                            size
                        ),
                        mask
                        ));
      end
      `SK_OPC_INV_IOTLB: begin
        exp_q.push_back(act(ActFence, 128'(0), '1));
        exp_q.push_back(act(
                        ActAtsi,
                        atsi_pack(
                            c[`SK_CMD_RID_HI:`SK_CMD_RID_LO],
                            c[`SK_CMD_PASID_V],
                            c[`SK_CMD_PASID_HI:`SK_CMD_PASID_LO],
                            all_addr ? 64'd0 : {vpn, 12'd0},
                            all_addr ? 6'd63 : size
                        ),
                        atsi_pack(
                            '1, 1, c[`SK_CMD_PASID_V] ? '1 : '0, '1, '1)
                        ));
      end
      default: begin
        exp_q.push_back(act(ActFence, 128'(1), '1));
        if (c[`SK_CMD_CW_STORE]) begin
          exp_q.push_back(act(
                          ActStore, 128'({cw_addr, c[`SK_CMD_CW_DATA_HI:`SK_CMD_CW_DATA_LO]}), '1));
          if (store_error(cw_addr)) begin
            exp_q.push_back(
                act(ActEvent, event_pack(`SK_EVT_COMMAND_HW_ERROR, `SK_CHE_STORE, 64'(e.offset)), '1
                ));
            return;
          end
        end
        exp_q.push_back(act(ActWaitDone, 128'(c[`SK_CMD_CW_IRQ]), '1));
      end
    endcase
  endtask

  // compare one action with the next one expected
  task automatic observe(input int kind, input logic [127:0] value, input string what);
    action_t e;
    checks++;
    if (exp_index >= sw_ring.size()) begin
      fail($sformatf("%s %h with no command pending", what, value));
      return;
    end
    if (exp_q.size() == 0) expect_command(sw_ring[exp_index]);
    e = exp_q.pop_front();
    if (e.kind != kind || ((e.value ^ value) & e.mask) != '0) begin
      fail($sformatf(
           "command %0d at %h: saw %s %h, expected kind %0d value %h mask %h",
           exp_index,
           sw_ring[exp_index].offset,
           what,
           value,
           e.kind,
           e.value,
           e.mask
           ));
    end
    if (kind == ActEvent) begin
      halted_seen = 1'b1;
      halt_index  = exp_index;
      exp_q.delete();
    end else if (exp_q.size() == 0) begin
      exp_index++;
      executed++;
    end
  endtask

  // itag state as the device sees it, with a quarantine of more than four
  // timeout periods and at most an eighth of a period and 29 cycles more, of
  // the old or the new timeout after a change
  function automatic longint quarantine_max(input longint period);
    return 4 * period + period / 8 + 29;
  endfunction

  function automatic longint shortest(input longint period);
    return period < cfg_ats_timeout ? period : longint'(cfg_ats_timeout);
  endfunction

  function automatic longint longest(input longint period);
    return period > cfg_ats_timeout ? period : longint'(cfg_ats_timeout);
  endfunction

  function automatic bit itag_surely_busy(input int i);
    if (itag_out[i]) return 1'b1;
    if (itag_q_start[i] >= 0 && itag_q_release[i] < 0 &&
        cycle < itag_q_start[i] + 4 * shortest(itag_q_length[i] / 4) - Margin)
      return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit itag_maybe_busy(input int i);
    if (itag_out[i]) return 1'b1;
    if (itag_q_start[i] >= 0) begin
      if (itag_q_release[i] < 0)
        return cycle <= itag_q_start[i] + quarantine_max(longest(itag_q_length[i] / 4)) + Margin;
      return cycle <= itag_q_release[i] + Margin;
    end
    return 1'b0;
  endfunction

  task automatic check_itag(input int itag);
    int p = (last_itag + 1) % Itags;
    checks++;
    if (itag_surely_busy(itag))
      fail($sformatf(
           "itag %0d given while still in use (out %0d, quarantine from %0d for %0d, released %0d)",
           itag,
           itag_out[itag],
           itag_q_start[itag],
           itag_q_length[itag],
           itag_q_release[itag]
           ));
    while (p != itag) begin
      if (!itag_maybe_busy(p)) begin
        fail($sformatf(
             "itag %0d skipped free itag %0d (quarantine from %0d for %0d, released %0d)",
             itag,
             p,
             itag_q_start[p],
             itag_q_length[p],
             itag_q_release[p]
             ));
        break;
      end
      p = (p + 1) % Itags;
    end
    last_itag = itag;
  endtask

  task automatic models_reset();
    read_q.delete();
    write_q.delete();
    atsc_q.delete();
    inv_open   = 1'b0;
    fence_open = 1'b0;
    for (int i = 0; i < Itags; i++) begin
      itag_out[i] = 1'b0;
      itag_q_start[i] = -1;
      itag_q_release[i] = -1;
      itag_q_length[i] = 0;
      itag_q_owner[i] = -1;
    end
    foreach (ats_list[i]) begin
      if (!ats_list[i].done && ats_list[i].expect_timeout && !ats_list[i].timed_out)
        timeouts_expected--;
      ats_list[i].done = 1'b1;
    end
    last_itag = Itags - 1;
    atsi_seen_valid = 1'b0;
    cw_count_model = '0;
  endtask

  // monitors, sampled just before each rising edge
  always @(posedge clk) begin
    if (!rst_n) begin
      checks++;
      if (inv_valid || fn_valid || ev_valid || cw_irq || halt_irq || m_ar_valid || m_aw_valid)
        fail("valid or ready output high in reset");
      // the ats handshakes are gated at the top level, here from the second cycle
      if (!rst_q && (m_atsi_valid || s_atsc_ready))
        fail("ats valid or ready high in the second cycle of reset");
    end else begin
      // events, before the fence monitor so a timeout frees the device first
      if (ev_valid) begin
        if (ev_type == `SK_EVT_IOTLB_INV_TIMEOUT) begin
          automatic int found = -1;
          foreach (ats_list[i]) begin
            if (found < 0 && !ats_list[i].done && ats_list[i].expect_timeout &&
                !ats_list[i].timed_out && ats_list[i].rid == ev_rid &&
                ats_list[i].addr == ev_addr && ats_list[i].pasid_valid == ev_pasid_valid &&
                (!ev_pasid_valid || ats_list[i].pasid == ev_pasid))
              found = i;
          end
          checks++;
          timeouts_seen++;
          if (found < 0) begin
            fail($sformatf(
                 "timeout event rid %h addr %h matches no late invalidation", ev_rid, ev_addr));
          end else begin
            automatic longint age = cycle - ats_list[found].sent;
            if (age < ats_list[found].timeout || age > ats_list[found].timeout + Margin)
              fail($sformatf(
                   "timeout event %0d cycles after the request, timeout %0d",
                   age,
                   ats_list[found].timeout
                   ));
            ats_list[found].timed_out = 1'b1;
            itag_out[ats_list[found].itag] = 1'b0;
            itag_q_start[ats_list[found].itag] = cycle;
            itag_q_length[ats_list[found].itag] = 4 * longint'(cfg_ats_timeout);
            itag_q_owner[ats_list[found].itag] = found;
            itag_q_release[ats_list[found].itag] = -1;
            if (ats_list[found].answered_late) begin
              itag_q_release[ats_list[found].itag] = cycle;
              ats_list[found].done = 1'b1;
            end
          end
        end else begin
          observe(ActEvent, event_pack(ev_type, ev_reason, ev_addr), "event");
          checks++;
          if (ev_rid != '0 || ev_pasid_valid || ev_pasid != '0)
            fail("halting event with a requester or PASID");
        end
        checks++;
        if (ev_write) fail("event with the write flag");
      end
      checks++;
      if (halt_irq != (ev_valid && ev_type != `SK_EVT_IOTLB_INV_TIMEOUT))
        fail("halt interrupt not with the halting event");

      // invalidation bus
      if (inv_valid) begin
        automatic
        logic [114:0]
        f = {
          inv_type,
          inv_rid,
          inv_domain,
          inv_pasid,
          inv_all_pasid,
          inv_stage2,
          inv_all_addr,
          inv_vpn,
          inv_size
        };
        if (!inv_open) begin
          inv_open   = 1'b1;
          inv_fields = f;
          for (int k = 0; k < 3; k++) begin
            inv_due[k]  = cycle + $urandom_range(1, inv_delay_max);
            inv_sent[k] = 1'b0;
          end
          if (chance(30)) inv_due[1] = inv_due[0];
          observe(ActInv, 128'(f), "invalidation");
        end else begin
          checks++;
          if (f !== inv_fields) fail("invalidation fields changed while valid");
          if (inv_sent[0] && inv_sent[1] && inv_sent[2] &&
              cycle > inv_due[0] + 1 && cycle > inv_due[1] + 1 && cycle > inv_due[2] + 1)
            fail("invalidation held after every unit finished");
        end
      end else if (inv_open) begin
        checks++;
        if (!(inv_sent[0] && inv_sent[1] && inv_sent[2]))
          fail("invalidation dropped before every unit finished");
        inv_open = 1'b0;
      end

      // fences
      if (fn_valid && fn_ready) begin
        checks++;
        if (fence_open) fail("fence requested while one is open");
        if (fn_dma) begin
          foreach (itag_out[i]) begin
            if (itag_out[i]) fail($sformatf("dma fence with itag %0d outstanding", i));
          end
        end
        fence_open = 1'b1;
        fence_dma  = fn_dma;
        fence_due  = cycle + $urandom_range(1, fence_delay_max);
        observe(ActFence, 128'(fn_dma), "fence");
      end

      // ats invalidation requests
      if (m_atsi_valid && !atsi_seen_valid) begin
        check_itag(m_atsi_itag);
        observe(ActAtsi, atsi_pack(
                m_atsi_rid, m_atsi_pasid_valid, m_atsi_pasid, m_atsi_addr, m_atsi_size), "ats");
        if (first_ats_pending) begin
          checks++;
          if (first_fence_done < 0 || cycle - first_fence_done < cfg_ats_timeout)
            fail($sformatf(
                 "first invalidation after reset sent %0d cycles after its fence",
                 cycle - first_fence_done
                 ));
          first_ats_pending = 1'b0;
        end
        // a silent device holds a tracker for one timeout period, no longer
        if (watch_rid >= 0 && m_atsi_rid == 16'(watch_rid)) begin
          automatic longint delay = cycle - translation_fence_done;
          checks++;
          watch_count++;
          if (delay > watch_delay_max) watch_delay_max = delay;
          if (delay > longint'(cfg_ats_timeout) + Margin)
            fail($sformatf(
                 "invalidation of rid %h presented %0d cycles after its fence, timeout %0d",
                 m_atsi_rid,
                 delay,
                 cfg_ats_timeout
                 ));
        end
      end
      atsi_seen_valid = m_atsi_valid && !m_atsi_ready;
      if (m_atsi_valid && m_atsi_ready) begin
        ats_t a;
        int   plan;
        a.rid = m_atsi_rid;
        a.pasid_valid = m_atsi_pasid_valid;
        a.pasid = m_atsi_pasid;
        a.addr = m_atsi_addr;
        a.itag = m_atsi_itag;
        a.sent = cycle;
        a.timeout = cfg_ats_timeout;
        a.timed_out = 1'b0;
        a.answered_late = 1'b0;
        a.done = 1'b0;
        plan = (silent_rid >= 0 && a.rid == 16'(silent_rid)) ? PlanNever : plan_next >= 0 ?
            plan_next : (chance(100 - late_rate) ? PlanPrompt : $urandom_range(1, 3));
        a.plan = plan;
        a.expect_timeout = (plan != PlanPrompt);
        if (a.expect_timeout) timeouts_expected++;
        itag_out[a.itag] = 1'b1;
        case (plan)
          PlanPrompt:
          schedule_atsc(cycle + $urandom_range(
                        1, prompt_max > 0 ? prompt_max : cfg_ats_timeout - Margin), a.rid, a.itag);
          PlanLate:
          schedule_atsc(cycle + cfg_ats_timeout + Margin + $urandom_range(
                        1, 4 * cfg_ats_timeout - 2 * Margin), a.rid, a.itag);
          PlanJustLate: begin
            // the last handed over answers first, while the others time out
            schedule_atsc(cycle + cfg_ats_timeout + 10 - just_late_count % 8, a.rid, a.itag);
            just_late_count++;
          end
          PlanWrongRid:
          schedule_atsc(cycle + $urandom_range(1, cfg_ats_timeout - Margin), a.rid ^ 16'h0100,
                        a.itag);
          default: ;
        endcase
        ats_list.push_back(a);
      end

      // completions leaving the device
      if (s_atsc_valid && s_atsc_ready) begin
        automatic int hit = -1;
        foreach (ats_list[i]) begin
          if (hit < 0 && !ats_list[i].done && !ats_list[i].timed_out &&
              ats_list[i].rid == s_atsc_rid && ats_list[i].itag == s_atsc_itag)
            hit = i;
        end
        // past the timeout and two cycles the event may still be on its way,
        // and the completion only ends the quarantine
        if (hit >= 0 && ats_list[hit].expect_timeout &&
            cycle - ats_list[hit].sent > ats_list[hit].timeout + 2) begin
          ats_list[hit].answered_late = 1'b1;
        end else if (hit >= 0) begin
          itag_out[s_atsc_itag] = 1'b0;
          ats_list[hit].done = 1'b1;
        end else begin
          // the quarantine's own invalidation first, then older ones never answered
          automatic int owner = itag_q_owner[s_atsc_itag];
          if (owner >= 0 && !ats_list[owner].done && ats_list[owner].timed_out &&
              ats_list[owner].rid == s_atsc_rid)
            hit = owner;
          foreach (ats_list[i]) begin
            if (hit < 0 && !ats_list[i].done && ats_list[i].timed_out &&
                ats_list[i].rid == s_atsc_rid && ats_list[i].itag == s_atsc_itag)
              hit = i;
          end
          if (hit >= 0) begin
            if (itag_q_owner[s_atsc_itag] == hit && itag_q_release[s_atsc_itag] < 0)
              itag_q_release[s_atsc_itag] = cycle;
            ats_list[hit].done = 1'b1;
          end
        end
      end

      // reads
      if (m_ar_valid && m_ar_ready) begin
        automatic longint line = m_ar_addr >> 4;
        automatic longint due = cycle + lat();
        checks++;
        bursts++;
        burst_len_seen[m_ar_len]++;
        if (m_ar_id != `SK_AXI_ID_CMD_RD) fail("read with the wrong id");
        if (m_ar_addr[3:0] != 0) fail("read address not 16-byte aligned");
        if (m_ar_addr[5:4] + m_ar_len > 3) fail("burst crosses a 64-byte line");
        if (((m_ar_addr - {cfg_cmd_base, 12'd0}) >> 4) + m_ar_len >= ring_entries)
          fail($sformatf(
               "burst at %h length %0d runs past the end of the ring of %0d",
               m_ar_addr,
               m_ar_len + 1,
               ring_entries
               ));
        for (int b = 0; b <= m_ar_len; b++) begin
          read_q.push_back('{due, mem.exists(line + b) ? mem[line+b] : '0,
                           err_line.exists(line + b) ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_OKAY,
                           b == m_ar_len});
        end
      end

      // writes
      if (m_aw_valid && m_aw_ready) begin
        automatic logic [31:0] word = m_aw_data >> (32 * m_aw_addr[3:2]);
        automatic longint line = m_aw_addr >> 4;
        checks++;
        if (m_aw_id != `SK_AXI_ID_CMD_WR) fail("store with the wrong id");
        if (m_aw_strb != (16'hF << (4 * m_aw_addr[3:2])))
          fail("store strobes not on the word lane");
        if (!mem.exists(line)) mem[line] = '0;
        for (int b = 0; b < 16; b++) begin
          if (m_aw_strb[b]) mem[line][8*b+:8] = m_aw_data[8*b+:8];
        end
        write_q.push_back('{cycle + lat(),
                          store_error(m_aw_addr) ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_OKAY});
        observe(ActStore, 128'({m_aw_addr, word}), "store");
      end

      // busy while anything is under way
      checks++;
      if ((inv_valid || fn_valid || fence_open || m_aw_valid || m_ar_valid) && !st_cmd_busy)
        fail("not busy while a command runs");

      // completion count and interrupt
      checks++;
      if (st_cw_count != cw_count_model) begin
        if (st_cw_count != cw_count_model + 1) fail("completion count jumped");
        cw_count_model = st_cw_count;
        if (write_q.size() != 0) fail("completion counted before the store response");
        observe(ActWaitDone, 128'(cw_irq), "completion");
        if (cw_irq) cw_irqs++;
      end else if (cw_irq) begin
        fail("completion interrupt without a completion");
      end
    end
  end

  // model outputs, driven after each falling edge
  always @(negedge clk) begin
    mr_valid = 1'b0;
    mb_valid = 1'b0;
    inv_done_ctx = 1'b0;
    inv_done_tlb = 1'b0;
    inv_done_ptw = 1'b0;
    fn_done = 1'b0;
    if (rst_n) begin
      m_ar_ready = !chance(ar_stall);
      m_aw_ready = !chance(aw_stall);
      fn_ready = !chance(fn_stall);
      m_atsi_ready = !chance(atsi_stall);

      if (read_q.size() != 0 && read_q[0].due <= cycle) begin
        automatic beat_t b = read_q.pop_front();
        mr_valid = 1'b1;
        mr_id = `SK_AXI_ID_CMD_RD;
        mr_data = b.data;
        mr_resp = b.resp;
        mr_last = b.last;
      end else if (chance(noise)) begin
        mr_valid = 1'b1;
        mr_id = 4'($urandom_range(0, 11));
        mr_data = {4{$urandom()}};
        mr_resp = 2'($urandom());
        mr_last = 1'($urandom());
      end

      if (write_q.size() != 0 && write_q[0].due <= cycle) begin
        automatic bresp_t b = write_q.pop_front();
        mb_valid = 1'b1;
        mb_id = `SK_AXI_ID_CMD_WR;
        mb_resp = b.resp;
      end else if (chance(noise)) begin
        mb_valid = 1'b1;
        mb_id = chance(50) ? `SK_AXI_ID_EVT_WR : `SK_AXI_ID_MSI_WR;
        mb_resp = 2'($urandom());
      end

      if (inv_open) begin
        inv_done_ctx = (inv_due[0] == cycle);
        inv_done_tlb = (inv_due[1] == cycle);
        inv_done_ptw = (inv_due[2] == cycle);
        for (int k = 0; k < 3; k++) if (inv_due[k] == cycle) inv_sent[k] = 1'b1;
      end

      if (fence_open && fence_due <= cycle) begin
        fn_done = 1'b1;
        fence_open = 1'b0;
        if (!fence_dma && first_ats_pending && first_fence_done < 0) first_fence_done = cycle;
        if (!fence_dma) translation_fence_done = cycle;
      end

      // completions, held until taken, with strays of unknown requesters
      if (!(s_atsc_valid && !s_atsc_ready_q)) begin
        s_atsc_valid = 1'b0;
        if (atsc_q.size() != 0 && atsc_q[0].due <= cycle) begin
          automatic atsc_t c = atsc_q.pop_front();
          s_atsc_valid = 1'b1;
          s_atsc_rid   = c.rid;
          s_atsc_itag  = c.itag;
        end else if (chance(noise / 4)) begin
          s_atsc_valid = 1'b1;
          s_atsc_rid   = 16'($urandom_range(StrayRid, 16'hFFFF));
          s_atsc_itag  = 5'($urandom());
        end
      end
    end else begin
      m_ar_ready = 1'b0;
      m_aw_ready = 1'b0;
      fn_ready = 1'b0;
      m_atsi_ready = 1'b0;
      s_atsc_valid = 1'b0;
    end
  end

  // software
  task automatic ring_config(input int log2, input logic [18:0] start);
    @(negedge clk);
    cfg_cmd_en = 1'b0;
    cfg_cmd_base = 40'h12340 + 40'($urandom_range(0, 255));
    cfg_cmd_log = 5'(log2);
    ring_entries = 1 << log2;
    cfg_cmd_head = start;
    cfg_cmd_head_wr = 1'b1;
    cfg_cmd_tail = start;
    sw_tail = start;
    @(negedge clk);
    cfg_cmd_head_wr = 1'b0;
    @(negedge clk);
    expect_eq("head after load", 128'(st_cmd_head), 128'(start));
    cfg_cmd_en = 1'b1;
  endtask

  function automatic longint entry_line(input logic [18:0] offset);
    return ({cfg_cmd_base, 12'd0} + offset) >> 4;
  endfunction

  function automatic logic [18:0] next_offset(input logic [18:0] offset);
    return 19'((offset + 16) % (16 * ring_entries));
  endfunction

  // write a command at the software tail, waiting for room
  task automatic put(input logic [127:0] c, input bit fetch_error = 1'b0);
    entry_t e;
    while (next_offset(
        sw_tail
    ) == st_cmd_head || halted_seen) begin
      if (halted_seen) repair();
      else if (cfg_cmd_tail != sw_tail) publish();
      else @(negedge clk);
    end
    e.offset = sw_tail;
    e.cmd = c;
    e.fetch_error = fetch_error;
    mem[entry_line(sw_tail)] = c;
    if (fetch_error) err_line[entry_line(sw_tail)] = 1'b1;
    sw_ring.push_back(e);
    sw_tail = next_offset(sw_tail);
  endtask

  task automatic publish();
    @(negedge clk);
    cfg_cmd_tail = sw_tail;
  endtask

  // after a halt, replace the failing command with a legal one and restart
  task automatic repair();
    entry_t e = sw_ring[halt_index];
    logic [127:0] c;
    repeat ($urandom_range(1, 20)) @(negedge clk);
    expect_eq("halted", 128'(st_cmd_halted), 128'(1));
    expect_eq("head at failing command", 128'(st_cmd_head), 128'(e.offset));
    c = random_legal();
    err_line.delete(entry_line(e.offset));
    e.cmd = c;
    e.fetch_error = 1'b0;
    mem[entry_line(e.offset)] = c;
    sw_ring[halt_index] = e;
    halted_seen = 1'b0;
    cfg_halt_clr = 1'b1;
    @(negedge clk);
    cfg_halt_clr = 1'b0;
  endtask

  task automatic drain(input int limit = 400000);
    int waited = 0;
    while ((exp_index < sw_ring.size() || st_cmd_busy || inv_open || fence_open) && waited < limit) begin
      @(negedge clk);
      waited++;
      if (halted_seen) repair();
    end
    if (waited >= limit)
      fail($sformatf("ring did not drain: command %0d of %0d", exp_index, sw_ring.size()));
    repeat (4) @(negedge clk);
    expect_eq("head at tail", 128'(st_cmd_head), 128'(sw_tail));
    expect_eq("idle", 128'(st_cmd_busy), 128'(0));
  endtask

  task automatic run_random(input int count, input int illegal_rate, input int error_rate);
    for (int n = 0; n < count; n++) begin
      logic [127:0] c;
      bit ferr = chance(error_rate);
      if (chance(illegal_rate)) c = random_illegal();
      else c = random_legal();
      if (c[`SK_CMD_OP_HI:`SK_CMD_OP_LO] == `SK_OPC_COMPLETION_WAIT && chance(error_rate))
        c[`SK_CMD_CW_ADDR_HI:`SK_CMD_CW_ADDR_LO] = 50'h80000 + 50'($urandom_range(0, 255));
      put(c, ferr);
      if (chance(25)) publish();
      if (halted_seen) repair();
    end
    publish();
    drain();
  endtask

  task automatic apply_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cfg_cmd_en = 1'b0;
    cfg_cmd_tail = '0;
    cfg_halt_clr = 1'b0;
    cfg_cmd_head_wr = 1'b0;
    models_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    schedule_atsc(cycle, 16'h0042, 5'd0);
    sw_ring.delete();
    exp_q.delete();
    exp_index = 0;
    halted_seen = 1'b0;
    first_ats_pending = 1'b1;
    first_fence_done = -1;
  endtask

  initial begin
    models_reset();
    apply_reset(5);
    expect_eq("head after reset", 128'(st_cmd_head), 128'(0));
    expect_eq("count after reset", 128'(st_cw_count), 128'(0));
    expect_eq("halted after reset", 128'(st_cmd_halted), 128'(0));

    // every command once, on a small ring
    ring_config(4, 19'h0);
    put(cmd_inv_device(16'h0102));
    put(cmd_range(`SK_OPC_INV_PAGES, 16'h0007, 20'h12345, 1'b0, 6'd21, 52'h200));
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0203, 20'h00001, 1'b0, 6'd12, 52'h12345));
    put(cmd_wait(1'b1, 1'b1, 52'h100000, 32'hCAFE_0001));
    put(cmd_wait(1'b0, 1'b0, 52'h0, 32'h0));
    publish();
    drain();

    // illegal commands of each kind, a fetch error and a store error, each halting
    put(cmd_inv_device(16'h1));
    put(128'h5);
    put(cmd_inv_device(16'h2) | (128'd1 << 100));
    put(cmd_range(`SK_OPC_INV_PAGES, 16'h1, 20'h0, 1'b0, 6'd11, 52'h0));
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h1, 20'h0, 1'b0, 6'd14, 52'h1));
    put(cmd_inv_device(16'h3), 1'b1);
    put(cmd_wait(1'b1, 1'b1, 52'h200008, 32'h1234_5678));
    put(cmd_wait(1'b1, 1'b1, 52'h100004, 32'h1234_5679));
    publish();
    drain();
    err_line.delete();

    // random mixes with wrap, bursts and halts
    ring_config(4, 19'h0C0);
    run_random(150, 5, 3);
    ring_config(6, 19'h3F0);
    run_random(200, 3, 2);

    // devices that answer late or never, itags cycling past the quarantine
    cfg_ats_timeout = 32'd120;
    ring_config(5, 19'h0);
    for (int n = 0; n < 90; n++) begin
      logic [ 5:0] size;
      logic [51:0] vpn;
      random_range(size, vpn);
      put(cmd_range(
          `SK_OPC_INV_IOTLB, 16'($urandom_range(0, 16'h00FF)), 20'($urandom()), 1'b0, size, vpn));
      if (chance(15)) put(cmd_wait(1'b1, chance(50), 52'h100010, 32'(n)));
      if (chance(50)) publish();
    end
    publish();
    drain();

    // quick answers around a device that never answers, so that the itags
    // come round while one is quarantined
    cfg_ats_timeout = 32'd400;
    prompt_max = 6;
    late_rate = 8;
    ring_config(6, 19'h0);
    for (int n = 0; n < 120; n++) begin
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'($urandom_range(0, 16'h00FF)), 20'h0, 1'b1, 6'd12, 52'h0
          ));
      if (chance(30)) publish();
    end
    publish();
    drain();
    prompt_max = 0;
    late_rate  = 30;

    // a device that never answers beside one that answers within a few
    // cycles, after the earlier quarantines have ended
    repeat (6 * cfg_ats_timeout) @(negedge clk);
    cfg_ats_timeout = 32'd200;
    prompt_max = 4;
    silent_rid = 16'h0066;
    watch_rid = 16'h0077;
    fence_delay_max = 2;
    fn_stall = 0;
    atsi_stall = 0;
    ring_config(6, 19'h0);
    for (int n = 0; n < 12; n++) begin
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0066, 20'h0, 1'b1, 6'd12, 52'h0));
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0066, 20'h0, 1'b0, 6'd12, 52'(n)));
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0077, 20'h0, 1'b0, 6'd12, 52'(n)));
    end
    publish();
    drain();
    fence_delay_max = 20;
    fn_stall = 30;
    atsi_stall = 30;
    checks++;
    if (watch_count != 12) fail($sformatf("%0d invalidations of the answering device", watch_count));
    if (watch_delay_max < longint'(cfg_ats_timeout) / 2)
      fail("the silent device never held every tracker");
    $display("tb_cmd: answering device beside a silent one waited at most %0d cycles",
             watch_delay_max);
    silent_rid = -1;
    watch_rid  = -1;

    // every quarantine expires, so that the itags come round in order again
    repeat (5 * cfg_ats_timeout + 2 * Margin) @(negedge clk);
    for (int n = 0; n < 40; n++) begin
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0077, 20'h0, 1'b1, 6'd12, 52'h0));
    end
    publish();
    drain();

    // a late completion ends the quarantine, is dropped, and the itag
    // comes round again
    plan_next = PlanLate;
    begin
      automatic int listed = ats_list.size();
      put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0066, 20'h0, 1'b1, 6'd12, 52'h0));
      publish();
      wait (ats_list.size() > listed);
      plan_next = PlanPrompt;
      for (int n = 0; n < 80; n++) begin
        put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0077, 20'h0, 1'b1, 6'd12, 52'h0));
        if (n % 8 == 7) begin
          publish();
          repeat (40) @(negedge clk);
        end
      end
      publish();
      drain();
      checks++;
      if (!ats_list[listed].done || itag_q_release[ats_list[listed].itag] < 0)
        fail("late completion not seen");
    end
    plan_next  = -1;
    prompt_max = 0;

    // ATS_TIMEOUT lowered by one every cycle while eight invalidations are
    // handed over, so that all eight fall due together. Completions 3 to 10
    // cycles after each one's timeout must not complete it.
    repeat (5 * cfg_ats_timeout + 2 * Margin) @(negedge clk);
    plan_next = PlanJustLate;
    fence_delay_max = 2;
    fn_stall = 0;
    atsi_stall = 0;
    cfg_ats_timeout = 32'd1500;
    ring_config(6, 19'h0);
    begin
      automatic int listed = ats_list.size();
      automatic int due_seen = 0;
      for (int n = 0; n < 8; n++) begin
        put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0055, 20'h0, 1'b0, 6'd12, 52'(n)));
      end
      publish();
      while (ats_list.size() < listed + 8 && cfg_ats_timeout > 32'd100) begin
        @(negedge clk);
        cfg_ats_timeout = cfg_ats_timeout - 32'd1;
      end
      checks++;
      if (ats_list.size() < listed + 8) fail("eight invalidations not handed over in time");
      repeat (cfg_ats_timeout + 4 * Margin) begin
        @(negedge clk);
        if ($countones(dut.u_ats.due_vec) > due_seen) due_seen = $countones(dut.u_ats.due_vec);
      end
      drain();
      checks++;
      if (due_seen != 8) fail($sformatf("%0d trackers due together, 8 wanted", due_seen));
      for (int n = listed; n < listed + 8; n++) begin
        if (!ats_list[n].timed_out)
          fail($sformatf(
               "invalidation with itag %0d completed more than T + 2 cycles after it",
               ats_list[n].itag
               ));
      end
    end
    plan_next = -1;
    fence_delay_max = 20;
    fn_stall = 30;
    atsi_stall = 30;

    // reset with invalidations outstanding, then stale completions during the first wait
    ring_config(4, 19'h0);
    plan_next = PlanNever;
    for (int n = 0; n < 6; n++)
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0042, 20'h0, 1'b1, 6'd12, 52'h0));
    publish();
    repeat (200) @(negedge clk);
    apply_reset(3);
    @(negedge clk);
    expect_eq("head after reset", 128'(st_cmd_head), 128'(0));
    cfg_ats_timeout = 32'd200;
    ring_config(4, 19'h0);
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0042, 20'h0, 1'b1, 6'd12, 52'h0));
    publish();
    wait (first_fence_done >= 0);
    for (int n = 0; n < 40; n++) begin
      schedule_atsc(cycle + 4 * n, 16'h0042, 5'(n % 2));
    end
    drain();
    plan_next = -1;
    put(cmd_wait(1'b1, 1'b1, 52'h100020, 32'h600D));
    publish();
    drain();

    // the same at the reset value of ATS_TIMEOUT, with stale completions of
    // itag 0 from one eighth of the period after the fence on
    plan_next = PlanNever;
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0042, 20'h0, 1'b1, 6'd12, 52'h0));
    publish();
    repeat (100) @(negedge clk);
    apply_reset(3);
    @(negedge clk);
    cfg_ats_timeout = 32'd65536;
    ring_config(4, 19'h0);
    put(cmd_range(`SK_OPC_INV_IOTLB, 16'h0042, 20'h0, 1'b1, 6'd12, 52'h0));
    put(cmd_wait(1'b1, 1'b1, 52'h100020, 32'h600E));
    publish();
    wait (first_fence_done >= 0);
    for (int n = 0; n < 8; n++) begin
      schedule_atsc(first_fence_done + 8200 + 7000 * n, 16'h0042, 5'd0);
    end
    drain();
    plan_next = -1;

    // slow memory
    lat_min = 50;
    lat_max = 300;
    cfg_ats_timeout = 32'd400;
    ring_config(5, 19'h100);
    run_random(60, 3, 2);

    // head write with the ring disabled
    lat_min = 1;
    lat_max = 8;
    ring_config(4, 19'h0A0);
    run_random(30, 0, 0);
    @(negedge clk);
    cfg_cmd_en = 1'b0;
    cfg_cmd_head = 19'h040;
    cfg_cmd_head_wr = 1'b1;
    @(negedge clk);
    cfg_cmd_head_wr = 1'b0;
    cfg_cmd_tail = 19'h040;
    sw_tail = 19'h040;
    @(negedge clk);
    cfg_cmd_en = 1'b1;
    run_random(30, 5, 0);

    repeat (6 * cfg_ats_timeout) @(negedge clk);
    checks++;
    if (timeouts_seen != timeouts_expected)
      fail($sformatf("%0d timeouts seen, %0d expected", timeouts_seen, timeouts_expected));
    $display(
        "tb_cmd: %0d commands executed, %0d bursts (lengths 1-4: %0d %0d %0d %0d), %0d timeouts, %0d completion interrupts",
        executed, bursts, burst_len_seen[0], burst_len_seen[1], burst_len_seen[2],
        burst_len_seen[3], timeouts_seen, cw_irqs);
    $display("tb_cmd: %0d checks, %0d errors", checks, errors);
    if (errors == 0) $display("1 passed, 0 failed");
    else $display("0 passed, 1 failed");
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "tb_cmd: timeout");
  end

endmodule
