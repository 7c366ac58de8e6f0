`include "sk_defs.vh"
`include "ptw/sk_ptw_defs.vh"

module sk_ptw_contain (
    input wire clk,
    input wire rst_n,

    input  wire                 rd_en,
    input  wire [`SK_RID_W-1:0] rd_rid,
    output wire                 rd_stolen,
    output wire                 rd_contained,

    input wire                 ev_a_valid,
    input wire [`SK_RID_W-1:0] ev_a_rid,
    input wire                 ev_a_inc,
    input wire                 ev_a_dec,

    input wire                     ev_b_valid,
    input wire [    `SK_RID_W-1:0] ev_b_rid,
    input wire [`SK_PTW_OWN_W-1:0] ev_b_slots,
    input wire                     ev_b_fault,
    input wire                     ev_b_ok,

    input  wire                 clr_req,
    input  wire [`SK_RID_W-1:0] clr_rid,
    output wire                 clr_ack,

    input wire [`SK_REASON_W-1:0] cfg_thresh,

    output wire                 cut_valid,
    output wire [`SK_RID_W-1:0] cut_rid,
    output wire                 st_valid,
    output wire [`SK_RID_W-1:0] st_rid
);

  localparam ENTRIES = 64;
  localparam ENTRY_W = 6;
  localparam COUNT_W = 8;
  localparam ROWS = 256;
  localparam ROW_W = 8;
  localparam BITS = 128;
  localparam BIT_W = 7;
  localparam AGE_W = 4;
  localparam [AGE_W-1:0] AGE_FORCE = 4'd15;
  localparam [`SK_PTW_OWN_W-1:0] PEND_MIN = 7'd8;
  localparam [`SK_PTW_OWN_W-1:0] PEND_MAX = 7'd127;
  localparam [COUNT_W-1:0] FAULT_MAX = 8'd255;

  // bit array: bank from rid[15], row from rid[14:7], bit from rid[6:0]
  reg sweep_reg;
  reg [ROW_W-1:0] sweep_row_reg;

  reg op_valid_reg;
  reg op_read_reg;
  reg op_set_reg;
  reg [`SK_RID_W-1:0] op_rid_reg;

  reg pw_valid_reg;
  reg pw_bank_reg;
  reg [ROW_W-1:0] pw_row_reg;
  reg [BITS-1:0] pw_data_reg;

  reg [AGE_W-1:0] age_reg;

  wire force_op = (age_reg == AGE_FORCE);
  wire pw_go = !sweep_reg && pw_valid_reg && (force_op || !rd_en);
  wire op_go = !sweep_reg && !pw_valid_reg && op_valid_reg && !op_read_reg && (force_op || !rd_en);
  wire rd_go = !sweep_reg && rd_en && !pw_go && !op_go;

  wire port_bank = op_go ? op_rid_reg[`SK_RID_W-1] : rd_rid[`SK_RID_W-1];
  wire [ROW_W-1:0] port_row = op_go ? op_rid_reg[`SK_RID_W-2:BIT_W] : rd_rid[`SK_RID_W-2:BIT_W];

  wire [1:0] bank_en;
  wire [1:0] bank_we;
  wire [ROW_W-1:0] bank_addr;
  wire [BITS-1:0] bank_wdata;
  wire [BITS-1:0] bank_rdata0;
  wire [BITS-1:0] bank_rdata1;

  assign bank_en[0] = sweep_reg || (pw_go && !pw_bank_reg) || ((op_go || rd_go) && !port_bank);
  assign bank_en[1] = sweep_reg || (pw_go && pw_bank_reg) || ((op_go || rd_go) && port_bank);
  assign bank_we = {2{sweep_reg || pw_go}};
  assign bank_addr = sweep_reg ? sweep_row_reg : (pw_go ? pw_row_reg : port_row);
  assign bank_wdata = sweep_reg ? {BITS{1'b0}} : pw_data_reg;

  sk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (BITS),
      .ADDR_W(ROW_W)
  ) u_bank0 (
      .clk  (clk),
      .en   (bank_en[0]),
      .we   (bank_we[0]),
      .addr (bank_addr),
      .wdata(bank_wdata),
      .rdata(bank_rdata0)
  );

  sk_ram_sp #(
      .DEPTH (ROWS),
      .WIDTH (BITS),
      .ADDR_W(ROW_W)
  ) u_bank1 (
      .clk  (clk),
      .en   (bank_en[1]),
      .we   (bank_we[1]),
      .addr (bank_addr),
      .wdata(bank_wdata),
      .rdata(bank_rdata1)
  );

  // read of the request in flight
  reg rd_valid_reg;
  reg rd_zero_reg;
  reg [`SK_RID_W-1:0] rd_rid_reg;

  // bit select decoded a cycle early, to keep the ram output path short
  localparam GROUPS = BITS / 8;
  reg [GROUPS-1:0] rd_group_reg;
  reg [       7:0] rd_member_reg;

  function pick_bit;
    input [BITS-1:0] row;
    input [GROUPS-1:0] group;
    input [7:0] member;
    integer k;
    reg [GROUPS-1:0] hits;
    begin
      for (k = 0; k < GROUPS; k = k + 1) begin
        hits[k] = |(row[k*8+:8] & member);
      end
      pick_bit = |(hits & group);
    end
  endfunction

  wire ram_bit = rd_rid_reg[`SK_RID_W-1] ? pick_bit(
      bank_rdata1, rd_group_reg, rd_member_reg
  ) : pick_bit(
      bank_rdata0, rd_group_reg, rd_member_reg
  );
  wire pw_bit = pick_bit(pw_data_reg, rd_group_reg, rd_member_reg);
  wire op_hit = op_valid_reg && (op_rid_reg == rd_rid_reg);
  wire pw_hit = pw_valid_reg && (pw_bank_reg == rd_rid_reg[`SK_RID_W-1]) &&
      (pw_row_reg == rd_rid_reg[`SK_RID_W-2:BIT_W]);

  assign rd_stolen = rd_en && !sweep_reg && !rd_go;
  assign rd_contained = rd_valid_reg && (op_hit ? op_set_reg :
      pw_hit ? pw_bit : (!rd_zero_reg && ram_bit));

  // op row, read one cycle before
  wire [BITS-1:0] op_row = op_rid_reg[`SK_RID_W-1] ? bank_rdata1 : bank_rdata0;
  reg  [BITS-1:0] op_new_row;
  always @(*) begin
    op_new_row = op_row;
    op_new_row[op_rid_reg[BIT_W-1:0]] = op_set_reg;
  end

  // counter table
  reg [ENTRIES-1:0] ent_valid_reg;
  reg [ENTRIES-1:0] ent_flag_reg;
  reg [`SK_RID_W-1:0] ent_rid_reg[0:ENTRIES-1];
  reg [`SK_PTW_OWN_W-1:0] ent_pend_reg[0:ENTRIES-1];
  reg [COUNT_W-1:0] ent_fault_reg[0:ENTRIES-1];
  reg [ENTRY_W-1:0] victim_reg;

  reg a_valid_reg;
  reg [`SK_RID_W-1:0] a_rid_reg;
  reg a_inc_reg;
  reg a_dec_reg;
  reg b_valid_reg;
  reg [`SK_RID_W-1:0] b_rid_reg;
  reg [`SK_PTW_OWN_W-1:0] b_slots_reg;
  reg b_fault_reg;
  reg b_ok_reg;

  reg [ENTRIES-1:0] hit_a_reg;
  reg [ENTRIES-1:0] hit_b_reg;
  reg [ENTRIES-1:0] cand_reg;
  reg [ENTRIES-1:0] hit_clr;
  reg [ENTRIES-1:0] cand;
  reg [ENTRIES-1:0] alloc_now;
  reg [ENTRIES-1:0] hit_a_in;
  reg [ENTRIES-1:0] hit_b_in;
  integer i;

  wire [ENTRIES-1:0] hit_a = hit_a_reg & {ENTRIES{a_valid_reg}};
  wire [ENTRIES-1:0] hit_b = hit_b_reg & {ENTRIES{b_valid_reg}};
  wire new_a = a_valid_reg && a_inc_reg && !(|hit_a);
  wire same_ab = b_valid_reg && (a_rid_reg == b_rid_reg);
  wire new_b = b_valid_reg && b_fault_reg && !(|hit_b) && !(new_a && same_ab);
  wire [ENTRY_W-1:0] victim_a = victim_reg;
  wire [ENTRY_W-1:0] victim_b = victim_reg + {{(ENTRY_W - 1) {1'b0}}, new_a};

  // events are matched a cycle ahead, against the table as this cycle leaves it
  always @(*) begin
    for (i = 0; i < ENTRIES; i = i + 1) begin
      alloc_now[i] = (new_a && (victim_a == i[ENTRY_W-1:0])) ||
          (new_b && (victim_b == i[ENTRY_W-1:0]));
      hit_a_in[i] = alloc_now[i] ?
          ((new_a && (victim_a == i[ENTRY_W-1:0])) ? (a_rid_reg == ev_a_rid) : (b_rid_reg == ev_a_rid)) :
          (ent_valid_reg[i] && (ent_rid_reg[i] == ev_a_rid));
      hit_b_in[i] = alloc_now[i] ?
          ((new_a && (victim_a == i[ENTRY_W-1:0])) ? (a_rid_reg == ev_b_rid) : (b_rid_reg == ev_b_rid)) :
          (ent_valid_reg[i] && (ent_rid_reg[i] == ev_b_rid));
      hit_clr[i] = ent_valid_reg[i] && (ent_rid_reg[i] == clr_rid);
      cand[i] = ent_valid_reg[i] && !ent_flag_reg[i] && (cfg_thresh != {`SK_REASON_W{1'b0}}) &&
          (ent_fault_reg[i] >= cfg_thresh) && (ent_pend_reg[i] >= PEND_MIN);
    end
  end

  // lowest candidate, from the registered comparison
  reg [ENTRY_W-1:0] cand_idx;
  always @(*) begin
    cand_idx = {ENTRY_W{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (cand_reg[i]) begin
        cand_idx = i[ENTRY_W-1:0];
      end
    end
  end

  wire op_free = !op_valid_reg;
  wire take_clr = clr_req && op_free;
  wire take_set = (|cand_reg) && op_free && !clr_req;

  function [`SK_PTW_OWN_W-1:0] pend_next;
    input [`SK_PTW_OWN_W-1:0] pend;
    input inc;
    input dec;
    input [`SK_PTW_OWN_W-1:0] slots;
    reg [`SK_PTW_OWN_W:0] up;
    reg [`SK_PTW_OWN_W:0] down;
    reg [`SK_PTW_OWN_W:0] diff;
    begin
      up   = {1'b0, pend} + {{`SK_PTW_OWN_W{1'b0}}, inc};
      down = {1'b0, slots} + {{`SK_PTW_OWN_W{1'b0}}, dec};
      diff = up - down;
      if (up <= down) begin
        pend_next = {`SK_PTW_OWN_W{1'b0}};
      end else if (diff[`SK_PTW_OWN_W]) begin
        pend_next = PEND_MAX;
      end else begin
        pend_next = diff[`SK_PTW_OWN_W-1:0];
      end
    end
  endfunction

  function [COUNT_W-1:0] fault_next;
    input [COUNT_W-1:0] count;
    input hit;
    input fault;
    input ok;
    begin
      if (hit && fault) begin
        fault_next = (count == FAULT_MAX) ? count : count + 1'b1;
      end else if (hit && ok) begin
        fault_next = {COUNT_W{1'b0}};
      end else begin
        fault_next = count;
      end
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      a_valid_reg <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      a_valid_reg <= ev_a_valid;
      b_valid_reg <= ev_b_valid;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cand_reg <= {ENTRIES{1'b0}};
    end else begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        cand_reg[i] <= cand[i] && !alloc_now[i] && !(take_clr && hit_clr[i]) &&
            !(take_set && (cand_idx == i[ENTRY_W-1:0]));
      end
    end
  end

  always @(posedge clk) begin
    hit_a_reg <= hit_a_in;
    hit_b_reg <= hit_b_in;
    a_rid_reg <= ev_a_rid;
    a_inc_reg <= ev_a_inc;
    a_dec_reg <= ev_a_dec;
    b_rid_reg <= ev_b_rid;
    b_slots_reg <= ev_b_slots;
    b_fault_reg <= ev_b_fault;
    b_ok_reg <= ev_b_ok;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_reg <= {ENTRIES{1'b0}};
      ent_flag_reg <= {ENTRIES{1'b0}};
      victim_reg <= {ENTRY_W{1'b0}};
    end else begin
      victim_reg <= victim_reg + {{(ENTRY_W - 1) {1'b0}}, new_a} + {{(ENTRY_W - 1) {1'b0}}, new_b};
      for (i = 0; i < ENTRIES; i = i + 1) begin
        if (new_a && (victim_a == i[ENTRY_W-1:0])) begin
          ent_valid_reg[i] <= 1'b1;
          ent_flag_reg[i] <= 1'b0;
          ent_rid_reg[i] <= a_rid_reg;
          ent_pend_reg[i] <= pend_next(
              {`SK_PTW_OWN_W{1'b0}},
              a_inc_reg,
              a_dec_reg,
              same_ab ? b_slots_reg : {`SK_PTW_OWN_W{1'b0}}
          );
          ent_fault_reg[i] <= fault_next({COUNT_W{1'b0}}, same_ab, b_fault_reg, b_ok_reg);
        end else if (new_b && (victim_b == i[ENTRY_W-1:0])) begin
          ent_valid_reg[i] <= 1'b1;
          ent_flag_reg[i]  <= 1'b0;
          ent_rid_reg[i]   <= b_rid_reg;
          ent_pend_reg[i]  <= {`SK_PTW_OWN_W{1'b0}};
          ent_fault_reg[i] <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end else begin
          ent_pend_reg[i] <= pend_next(
              ent_pend_reg[i],
              hit_a[i] && a_inc_reg,
              hit_a[i] && a_dec_reg,
              hit_b[i] ? b_slots_reg : {`SK_PTW_OWN_W{1'b0}}
          );
          if (take_clr && hit_clr[i]) begin
            ent_fault_reg[i] <= {COUNT_W{1'b0}};
            ent_flag_reg[i]  <= 1'b0;
          end else begin
            ent_fault_reg[i] <= fault_next(ent_fault_reg[i], hit_b[i], b_fault_reg, b_ok_reg);
            if (take_set && (cand_idx == i[ENTRY_W-1:0])) begin
              ent_flag_reg[i] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // bit array port
  reg                 cut_valid_reg;
  reg [`SK_RID_W-1:0] cut_rid_reg;
  reg                 st_valid_reg;
  reg [`SK_RID_W-1:0] st_rid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sweep_reg <= 1'b1;
      sweep_row_reg <= {ROW_W{1'b0}};
      op_valid_reg <= 1'b0;
      op_read_reg <= 1'b0;
      pw_valid_reg <= 1'b0;
      age_reg <= {AGE_W{1'b0}};
      rd_valid_reg <= 1'b0;
      cut_valid_reg <= 1'b0;
      st_valid_reg <= 1'b0;
      st_rid_reg <= {`SK_RID_W{1'b0}};
    end else begin
      if (sweep_reg) begin
        sweep_row_reg <= sweep_row_reg + 1'b1;
        if (sweep_row_reg == {ROW_W{1'b1}}) begin
          sweep_reg <= 1'b0;
        end
      end

      if (op_go) begin
        op_read_reg <= 1'b1;
      end else if (op_read_reg) begin
        op_read_reg  <= 1'b0;
        op_valid_reg <= 1'b0;
      end else if (take_clr || take_set) begin
        op_valid_reg <= 1'b1;
      end

      if (op_read_reg) begin
        pw_valid_reg <= 1'b1;
      end else if (pw_go) begin
        pw_valid_reg <= 1'b0;
      end

      // a waiting write or read takes the port from requests after a while
      if ((pw_valid_reg && !pw_go) || (op_valid_reg && !op_read_reg && !op_go && !pw_valid_reg)) begin
        if (!sweep_reg && !force_op) begin
          age_reg <= age_reg + 1'b1;
        end
      end else begin
        age_reg <= {AGE_W{1'b0}};
      end

      rd_valid_reg  <= rd_en;
      cut_valid_reg <= take_set;
      if (take_set) begin
        st_valid_reg <= 1'b1;
        st_rid_reg   <= ent_rid_reg[cand_idx];
      end
    end
  end

  always @(posedge clk) begin
    rd_rid_reg <= rd_rid;
    rd_group_reg <= {{(GROUPS - 1) {1'b0}}, 1'b1} << rd_rid[BIT_W-1:3];
    rd_member_reg <= 8'd1 << rd_rid[2:0];
    rd_zero_reg <= sweep_reg || !rd_go;
    if (take_clr) begin
      op_set_reg <= 1'b0;
      op_rid_reg <= clr_rid;
    end else if (take_set) begin
      op_set_reg <= 1'b1;
      op_rid_reg <= ent_rid_reg[cand_idx];
    end
    if (op_read_reg) begin
      pw_bank_reg <= op_rid_reg[`SK_RID_W-1];
      pw_row_reg  <= op_rid_reg[`SK_RID_W-2:BIT_W];
      pw_data_reg <= op_new_row;
    end
    if (take_set) begin
      cut_rid_reg <= ent_rid_reg[cand_idx];
    end
  end

  assign clr_ack = take_clr;
  assign cut_valid = cut_valid_reg;
  assign cut_rid = cut_rid_reg;
  assign st_valid = st_valid_reg;
  assign st_rid = st_rid_reg;

endmodule
