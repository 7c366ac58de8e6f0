`timescale 1ns / 1ps
module sk_irm_tb_mem (
    input logic clk,
    input logic rst_n,

    input  logic [  4:0] awid,
    input  logic [ 51:0] awaddr,
    input  logic [  7:0] awlen,
    input  logic [  2:0] awsize,
    input  logic [  1:0] awburst,
    input  logic [  5:0] awatop,
    input  logic         awvalid,
    output logic         awready,
    input  logic [127:0] wdata,
    input  logic [ 15:0] wstrb,
    input  logic         wlast,
    input  logic         wvalid,
    output logic         wready,
    output logic [  4:0] bid,
    output logic [  1:0] bresp,
    output logic         bvalid,
    input  logic         bready,
    input  logic [  4:0] arid,
    input  logic [ 51:0] araddr,
    input  logic [  7:0] arlen,
    input  logic [  2:0] arsize,
    input  logic [  1:0] arburst,
    input  logic         arvalid,
    output logic         arready,
    output logic [  4:0] rid,
    output logic [127:0] rdata,
    output logic [  1:0] rresp,
    output logic         rlast,
    output logic         rvalid,
    input  logic         rready
);
  import sk_irm_tb_pkg::*;
  import sk_irm_ref_pkg::*;

  typedef struct {
    int id;
    bit [51:0] addr;
    bit [2:0] size;
    bit [5:0] atop;
    longint cycle;
  } address_t;

  typedef struct {
    int id;
    bit [51:0] addr;
    bit [63:0] operand;
    bit load;
    longint due;
  } atomic_t;

  typedef struct {
    int id;
    bit [51:0] addr;
    bit [1:0] resp;
    bit [127:0] data;
    longint due;
    bit stray;
  } response_t;

  typedef enum int {
    ENGINE_IDLE,
    ENGINE_STORE,
    ENGINE_STORED,
    ENGINE_LOAD
  } engine_state_t;

  address_t write_address[$];
  bit [127:0] write_data[$];
  bit [15:0] write_strb[$];
  bit write_last[$];
  atomic_t atomics[$];
  response_t b_queue[$];
  response_t r_queue[$];
  response_t b_current;
  response_t r_current;

  bit write_busy[32];
  bit read_busy[32];
  bit [51:0] busy_addr[32];
  bit [63:0] load_old[32];
  bit [63:0] operand_of[32];
  bit load_error[32];
  int load_left[32];
  engine_state_t engine_state[16];
  bit [51:0] engine_word[16];
  bit word_busy[bit [51:0]];

  // stray responses asked for by a test; an ID is used only while idle in that direction
  typedef struct {
    bit write;
    int id;
    bit [1:0] resp;
  } stray_t;

  stray_t strays[$];
  int strays_sent;

  function automatic void send_stray(bit write, int id, bit [1:0] resp = RESP_OKAY);
    strays.push_back('{write, id, resp});
  endfunction

  // entry reads whose data a test holds back until it releases the line
  bit read_held[bit [47:0]];

  function automatic void hold_read(bit [51:0] address);
    read_held[address[51:4]] = 1'b1;
  endfunction

  function automatic void release_read(bit [51:0] address);
    read_held.delete(address[51:4]);
  endfunction

  function automatic bit held(response_t r);
    return !r.stray && r.id >= ID_FETCH && r.id < ID_CMD && read_held.exists(r.addr[51:4]);
  endfunction

  function automatic int outstanding();
    int n;
    n = 0;
    for (int i = 0; i < 32; i++) n += int'(write_busy[i]) + int'(read_busy[i]);
    return n;
  endfunction

  function automatic bit word_outstanding(bit [51:0] descriptor);
    for (int i = 0; i < 16; i++)
      if ((write_busy[i] || read_busy[i]) && busy_addr[i][51:6] == descriptor[51:6]) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void note(axi_kind_t kind, int id, bit [51:0] addr, bit [127:0] data,
                               bit [63:0] old, bit error);
    axi_events.push_back('{cycle, kind, id, addr, data, old, error});
  endfunction

  function automatic bit [1:0] error_resp(int mode, bit read);
    if (mode == LINE_DECERR) return RESP_DECERR;
    if (mode == LINE_ERROR || (read && mode == LINE_ERROR_R) || (!read && mode == LINE_ERROR_B))
      return RESP_SLVERR;
    return chance(10) ? RESP_EXOKAY : RESP_OKAY;
  endfunction

  function automatic bit resp_error(bit [1:0] resp);
    return resp == RESP_SLVERR || resp == RESP_DECERR;
  endfunction

  // payload of a channel must hold while valid waits for ready
  logic aw_wait;
  logic w_wait;
  logic ar_wait;
  logic [4:0] aw_id_held;
  logic [51:0] aw_addr_held;
  logic [5:0] aw_atop_held;
  logic [2:0] aw_size_held;
  logic [127:0] w_data_held;
  logic [15:0] w_strb_held;
  logic [4:0] ar_id_held;
  logic [51:0] ar_addr_held;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait <= 1'b0;
      w_wait  <= 1'b0;
      ar_wait <= 1'b0;
    end else begin
      if (aw_wait && (awid != aw_id_held || awaddr != aw_addr_held || awatop != aw_atop_held ||
                      awsize != aw_size_held || !awvalid))
        fail("axi aw payload changed or valid dropped before awready");
      if (w_wait && (wdata != w_data_held || wstrb != w_strb_held || !wvalid))
        fail("axi w payload changed or valid dropped before wready");
      if (ar_wait && (arid != ar_id_held || araddr != ar_addr_held || !arvalid))
        fail("axi ar payload changed or valid dropped before arready");
      aw_wait <= awvalid && !awready;
      w_wait <= wvalid && !wready;
      ar_wait <= arvalid && !arready;
      aw_id_held <= awid;
      aw_addr_held <= awaddr;
      aw_atop_held <= awatop;
      aw_size_held <= awsize;
      w_data_held <= wdata;
      w_strb_held <= wstrb;
      ar_id_held <= arid;
      ar_addr_held <= araddr;
    end
  end

  // reads and writes of the block checked against the transaction table
  function automatic void check_read(int id, bit [51:0] addr, int len, int size, int burst);
    if (len != 0 || burst != 1) fail($sformatf("axi read id %0d len %0d burst %0d", id, len, burst));
    if (!(id >= ID_FETCH && id <= ID_CMD)) fail($sformatf("axi read on id %0d", id));
    if (size != 4 || addr[3:0] != 0) fail($sformatf("axi read id %0d size %0d at %h", id, size, addr));
    if (write_busy[id] || read_busy[id])
      fail($sformatf("axi read on id %0d with a transaction outstanding", id));
  endfunction

  function automatic void check_write(int id, bit [51:0] addr, int len, int size, int burst,
                                      bit [5:0] atop);
    if (len != 0 || burst != 1)
      fail($sformatf("axi write id %0d len %0d burst %0d", id, len, burst));
    if (write_busy[id] || read_busy[id])
      fail($sformatf("axi write on id %0d with a transaction outstanding", id));
    if (id < 16) begin
      if (atop != ATOP_STORE_SET && atop != ATOP_LOAD_SET)
        fail($sformatf("axi id %0d atop %h", id, atop));
      if (size != 3 || addr[2:0] != 0) fail($sformatf("atomic id %0d size %0d at %h", id, size, addr));
      if (atop == ATOP_STORE_SET && addr[5:0] >= 32)
        fail($sformatf("AtomicStore at %h is not a pending word", addr));
      if (atop == ATOP_LOAD_SET && addr[5:0] != 32)
        fail($sformatf("AtomicLoad at %h is not a control word", addr));
    end else begin
      if (atop != 0) fail($sformatf("axi id %0d atop %h", id, atop));
      if (id == ID_CWAIT) begin
        if (size != 2 || addr[1:0] != 0) fail($sformatf("completion store size %0d at %h", size, addr));
      end else if (id == ID_LOG) begin
        if (size != 4 || addr[3:0] != 0) fail($sformatf("log write size %0d at %h", size, addr));
      end else fail($sformatf("axi write on id %0d", id));
    end
  endfunction

  // a posting is a store then a load on the engine's ID, one posting per word at a time
  function automatic void engine_issue(int id, bit [51:0] addr, bit load);
    if (!load) begin
      if (engine_state[id] != ENGINE_IDLE)
        fail($sformatf("engine %0d starts a posting at %h before its last one ended", id, addr));
      if (word_busy.exists(addr))
        fail($sformatf("two postings of word %h overlap", addr));
      word_busy[addr] = 1'b1;
      engine_state[id] = ENGINE_STORE;
      engine_word[id] = addr;
    end else begin
      if (engine_state[id] != ENGINE_STORED)
        fail($sformatf("engine %0d AtomicLoad at %h without a finished AtomicStore", id, addr));
      else if (addr != {engine_word[id][51:6], 6'd32})
        fail($sformatf("engine %0d AtomicLoad at %h for a store at %h", id, addr, engine_word[id]));
      engine_state[id] = ENGINE_LOAD;
    end
  endfunction

  function automatic void engine_end(int id, bit load, bit error);
    if (!load && !error) begin
      engine_state[id] = ENGINE_STORED;
      return;
    end
    word_busy.delete(engine_word[id]);
    engine_state[id] = ENGINE_IDLE;
  endfunction

  function automatic void complete_write(address_t a, bit [127:0] data, bit [15:0] strb, bit last);
    int mode;
    bit [127:0] line;
    bit [15:0] want;
    mode = error_mode(a.addr);
    if (!last) fail($sformatf("axi wlast low on id %0d", a.id));
    if (a.id < 16) begin
      atomic_t t;
      bit [63:0] operand;
      want = 16'hFF << a.addr[3:0];
      if (strb != want) fail($sformatf("atomic id %0d at %h wstrb %h", a.id, a.addr, strb));
      operand = data[a.addr[3]*64+:64];
      if (a.atop == ATOP_LOAD_SET && operand != 64'h1)
        fail($sformatf("AtomicLoad operand %h", operand));
      if (a.atop == ATOP_STORE_SET && operand == 0) fail("AtomicStore with an empty operand");
      t = '{a.id, a.addr, operand, a.atop == ATOP_LOAD_SET, cycle + urange(
          mem_latency_min, mem_latency_max)};
      atomics.push_back(t);
      note(t.load ? AXI_LOAD_ISSUE : AXI_STORE_ISSUE, a.id, a.addr, 128'(operand), 0, 1'b0);
      engine_issue(a.id, a.addr, t.load);
      return;
    end
    if (a.id == ID_CWAIT) begin
      want = 16'hF << a.addr[3:0];
      if (strb != want) fail($sformatf("completion store at %h wstrb %h", a.addr, strb));
      if (data[31:0] != data[63:32] || data[31:0] != data[95:64] || data[31:0] != data[127:96])
        fail($sformatf("completion store data %h not repeated in every lane", data));
    end else if (strb != 16'hFFFF) fail($sformatf("log write at %h wstrb %h", a.addr, strb));
    if (mode == LINE_OK || mode == LINE_ERROR_R) begin
      line = read_line(a.addr);
      for (int i = 0; i < 16; i++) if (strb[i]) line[i*8+:8] = data[i*8+:8];
      write_line(a.addr, line);
    end
    note(a.id == ID_CWAIT ? AXI_CW_STORE : AXI_LOG_WRITE, a.id, a.addr,
         a.id == ID_CWAIT ? 128'(data[31:0]) : data, 0, mode != LINE_OK && mode != LINE_ERROR_R);
    b_queue.push_back('{a.id, a.addr, error_resp(mode, 1'b0), '0,
                        cycle + urange(mem_latency_min, mem_latency_max), 1'b0});
  endfunction

  function automatic void perform_atomic(atomic_t t);
    int mode;
    bit [63:0] old;
    bit [1:0] b;
    bit [1:0] r;
    bit [127:0] data;
    mode = error_mode(t.addr);
    b = error_resp(mode, 1'b0);
    r = error_resp(mode, 1'b1);
    old = read64(t.addr);
    if (!resp_error(b) && !(t.load && resp_error(r))) write64(t.addr, old | t.operand);
    load_old[t.id] = old;
    operand_of[t.id] = t.operand;
    load_error[t.id] = resp_error(b) || (t.load && resp_error(r));
    load_left[t.id] = t.load ? 2 : 1;
    b_queue.push_back('{t.id, t.addr, b, '0, cycle + urange(0, 4), 1'b0});
    if (t.load) begin
      data = {$urandom, $urandom, $urandom, $urandom};
      data[t.addr[3]*64+:64] = old;
      r_queue.push_back('{t.id, t.addr, r, data, cycle + urange(0, 4), 1'b0});
    end
  endfunction

  function automatic void response_done(int id, bit read, bit [1:0] resp, bit [127:0] data);
    if (read) read_busy[id] = 1'b0;
    else write_busy[id] = 1'b0;
    if (id < 16) begin
      load_left[id]--;
      if (load_left[id] == 0) begin
        bit load;
        load = engine_state[id] == ENGINE_LOAD;
        note(load ? AXI_LOAD_DONE : AXI_STORE_DONE, id, busy_addr[id], 128'(operand_of[id]),
             load_old[id], load_error[id]);
        engine_end(id, load, load_error[id]);
      end
    end else if (read) begin
      note(id == ID_CMD ? AXI_CMD_READ : AXI_FETCH, id, busy_addr[id], data, 0, resp_error(resp));
    end
  endfunction

  function automatic int pick(ref response_t queue[$]);
    int best;
    best = -1;
    foreach (queue[i])
      if (queue[i].due <= cycle && !held(queue[i]) && (best < 0 || queue[i].due < queue[best].due))
        best = i;
    return best;
  endfunction

  logic aw_shown;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      rvalid <= 1'b0;
      rlast <= 1'b0;
      aw_shown <= 1'b0;
      write_address.delete();
      write_data.delete();
      write_strb.delete();
      write_last.delete();
      atomics.delete();
      b_queue.delete();
      r_queue.delete();
      strays.delete();
      read_held.delete();
      word_busy.delete();
      for (int i = 0; i < 32; i++) begin
        write_busy[i] = 1'b0;
        read_busy[i]  = 1'b0;
      end
      for (int i = 0; i < 16; i++) engine_state[i] = ENGINE_IDLE;
    end else begin
      if (!rready || !bready) fail("axi rready or bready low outside reset");

      // responses taken by the block
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        if (!b_current.stray) response_done(b_current.id, 1'b0, b_current.resp, '0);
      end
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        if (!r_current.stray) response_done(r_current.id, 1'b1, r_current.resp, r_current.data);
      end

      // atomic presented on aw, for the completion-wait checks
      if (awvalid && !aw_shown && awatop != 0)
        note(AXI_ATOMIC_PRESENTED, awid, awaddr, '0, 0, 1'b0);
      aw_shown <= awvalid && !awready;

      // requests
      if (arvalid && arready) begin
        check_read(arid, araddr, arlen, arsize, arburst);
        read_busy[arid] = 1'b1;
        busy_addr[arid] = araddr;
        r_queue.push_back('{int'(arid), araddr, 2'b00, '0,
                            cycle + urange(mem_latency_min, mem_latency_max) +
                            (arid < ID_CMD && chance(fetch_hold_percent) ?
                             urange(1, fetch_hold_max) : 0), 1'b0});
      end
      if (awvalid && awready) begin
        check_write(awid, awaddr, awlen, awsize, awburst, awatop);
        write_busy[awid] = 1'b1;
        if (awatop == ATOP_LOAD_SET) read_busy[awid] = 1'b1;
        busy_addr[awid] = awaddr;
        write_address.push_back('{int'(awid), awaddr, awsize, awatop, cycle});
      end
      if (wvalid && wready) begin
        write_data.push_back(wdata);
        write_strb.push_back(wstrb);
        write_last.push_back(wlast);
      end
      while (write_address.size() > 0 && write_data.size() > 0)
        complete_write(write_address.pop_front(), write_data.pop_front(), write_strb.pop_front(),
                       write_last.pop_front());

      // atomics take effect in memory when due
      for (int i = 0; i < atomics.size(); i++)
        if (atomics[i].due <= cycle) begin
          perform_atomic(atomics[i]);
          atomics.delete(i);
          i--;
        end

      // write responses, oldest due first whatever the ID
      if (!bvalid || bready) begin
        int k;
        k = chance(mem_stall_percent) ? -1 : pick(b_queue);
        if (k >= 0) begin
          b_current = b_queue[k];
          b_queue.delete(k);
          bid <= 5'(b_current.id);
          bresp <= b_current.resp;
          bvalid <= 1'b1;
        end else if (strays.size() > 0 && strays[0].write && !write_busy[strays[0].id]) begin
          b_current = '{strays[0].id, 52'h0, strays[0].resp, '0, 0, 1'b1};
          bid <= 5'(strays[0].id);
          bresp <= strays[0].resp;
          bvalid <= 1'b1;
          void'(strays.pop_front());
          strays_sent++;
        end
      end

      // read data
      if (!rvalid || rready) begin
        int k;
        k = chance(mem_stall_percent) ? -1 : pick(r_queue);
        if (k >= 0) begin
          r_current = r_queue[k];
          r_queue.delete(k);
          if (r_current.id >= 16) begin
            int mode;
            mode = error_mode(r_current.addr);
            r_current.resp = error_resp(mode, 1'b1);
            r_current.data = resp_error(r_current.resp) ? {$urandom, $urandom, $urandom, $urandom} :
                read_line(r_current.addr);
          end
          rid <= 5'(r_current.id);
          rresp <= r_current.resp;
          rdata <= r_current.data;
          rlast <= 1'b1;
          rvalid <= 1'b1;
        end else if (strays.size() > 0 && !strays[0].write && !read_busy[strays[0].id]) begin
          r_current = '{strays[0].id, 52'h0, strays[0].resp, '0, 0, 1'b1};
          rid <= 5'(strays[0].id);
          rresp <= strays[0].resp;
          rdata <= {$urandom, $urandom, $urandom, $urandom};
          rlast <= 1'b1;
          rvalid <= 1'b1;
          void'(strays.pop_front());
          strays_sent++;
        end
      end

      awready <= mem_hold_writes == 0 && !chance(mem_stall_percent);
      wready  <= mem_hold_writes == 0 && !chance(mem_stall_percent);
      arready <= !chance(mem_stall_percent);
    end
  end

endmodule
