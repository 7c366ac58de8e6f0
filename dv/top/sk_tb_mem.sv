`timescale 1ns / 1ps
`include "sk_defs.vh"

module sk_tb_mem (
    input logic clk,
    input logic rst_n,

    input  logic [  `SK_AXI_ID_W-1:0] awid,
    input  logic [`SK_AXI_ADDR_W-1:0] awaddr,
    input  logic [               7:0] awlen,
    input  logic [               2:0] awsize,
    input  logic [               1:0] awburst,
    input  logic                      awvalid,
    output logic                      awready,
    input  logic [`SK_AXI_DATA_W-1:0] wdata,
    input  logic [`SK_AXI_STRB_W-1:0] wstrb,
    input  logic                      wlast,
    input  logic                      wvalid,
    output logic                      wready,
    output logic [  `SK_AXI_ID_W-1:0] bid,
    output logic [               1:0] bresp,
    output logic                      bvalid,
    input  logic                      bready,
    input  logic [  `SK_AXI_ID_W-1:0] arid,
    input  logic [`SK_AXI_ADDR_W-1:0] araddr,
    input  logic [               7:0] arlen,
    input  logic [               2:0] arsize,
    input  logic [               1:0] arburst,
    input  logic                      arvalid,
    output logic                      arready,
    output logic [  `SK_AXI_ID_W-1:0] rid,
    output logic [`SK_AXI_DATA_W-1:0] rdata,
    output logic [               1:0] rresp,
    output logic                      rlast,
    output logic                      rvalid,
    input  logic                      rready
);
  import sk_tb_pkg::*;

  typedef struct {
    int id;
    bit [51:0] addr;
    int len;
    longint due;
    bit error;
  } burst_t;

  burst_t read_queue[16][$];
  burst_t write_address[$];
  burst_t response_queue[16][$];
  bit [127:0] write_data[$];
  bit [15:0] write_strb[$];
  bit write_last[$];

  bit read_busy;
  burst_t read_burst;
  int read_beat;
  int read_id_rr;
  int response_id_rr;
  bit [1:0] burst_resp;

  // responses on IDs with nothing outstanding in their direction, sent only when a
  // test asks, and with amid set only while the ID has a transfer outstanding the
  // other way
  typedef struct {
    bit write;
    int id;
    bit [1:0] resp;
    bit amid;
  } stray_t;

  stray_t strays[$];
  bit stray_write;
  bit stray_read;
  int strays_sent;

  function automatic void send_stray(bit write, int id, bit [1:0] resp, bit amid = 1'b0);
    strays.push_back('{write, id, resp, amid});
  endfunction

  function automatic bit write_idle(int id);
    if (response_queue[id].size() > 0 || (awvalid && awid == id)) return 1'b0;
    foreach (write_address[i]) if (write_address[i].id == id) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit read_idle(int id);
    return read_queue[id].size() == 0 && !(read_busy && read_burst.id == id) &&
        !(arvalid && arid == id);
  endfunction

  function automatic longint due_time();
    return cycle + longint'(urange(mem_latency_min, mem_latency_max));
  endfunction

  // protocol checks on the master
  int address_count;
  int data_count;
  bit out_of_reset;

  always @(posedge clk) begin
    out_of_reset <= rst_n;
    if (!rst_n) begin
      address_count = 0;
      data_count = 0;
    end else begin
      if (arvalid && arready) begin
        if (arlen > 3) fail($sformatf("axi read burst of %0d beats", arlen + 1));
        if (arsize != 3'd4 || arburst != 2'b01)
          fail($sformatf("axi read size %0d burst %0d", arsize, arburst));
        if (araddr[3:0] != 0) fail($sformatf("axi read address %h not beat aligned", araddr));
        if (araddr[5:4] + arlen > 3) fail($sformatf("axi read at %h crosses 64 bytes", araddr));
      end
      if (wvalid && data_count >= address_count)
        fail("axi write data presented before its address was accepted");
      if (awvalid && awready) begin
        if (awlen != 0) fail($sformatf("axi write burst of %0d beats", awlen + 1));
        if (awsize != 3'd4 || awburst != 2'b01)
          fail($sformatf("axi write size %0d burst %0d", awsize, awburst));
        address_count++;
      end
      if (wvalid && wready) data_count++;
      if (out_of_reset && (!rready || !bready)) fail("axi rready or bready low outside reset");
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      bvalid  <= 1'b0;
      rlast   <= 1'b0;
      stray_write <= 1'b0;
      stray_read <= 1'b0;
      strays.delete();
      read_busy = 1'b0;
      foreach (read_queue[i]) read_queue[i].delete();
      foreach (response_queue[i]) response_queue[i].delete();
      write_address.delete();
      write_data.delete();
      write_strb.delete();
      write_last.delete();
    end else begin
      // address and data acceptance
      if (arvalid && arready) begin
        burst_t b;
        b.id = arid;
        b.addr = araddr;
        b.len = arlen + 1;
        b.due = due_time();
        b.error = 1'b0;
        read_queue[arid].push_back(b);
        mem_log.push_back('{cycle, 1'b0, int'(arid), araddr, int'(arlen) + 1, '0, '0,
                          sk_ref_pkg::line_error(araddr)});
      end
      if (awvalid && awready) begin
        burst_t b;
        b.id = awid;
        b.addr = awaddr;
        b.len = awlen + 1;
        b.due = 0;
        b.error = 1'b0;
        write_address.push_back(b);
      end
      if (wvalid && wready) begin
        write_data.push_back(wdata);
        write_strb.push_back(wstrb);
        write_last.push_back(wlast);
      end
      arready <= !chance(mem_stall_percent);
      awready <= !chance(mem_stall_percent);
      wready  <= !chance(mem_stall_percent);

      // writes complete once address and every beat are in
      if (write_address.size() > 0 && write_data.size() >= write_address[0].len) begin
        burst_t b;
        bit error;
        b = write_address.pop_front();
        error = 1'b0;
        for (int beat = 0; beat < b.len; beat++) begin
          bit [127:0] line;
          bit [127:0] data;
          bit [15:0] strb;
          bit last;
          bit [51:0] address;
          address = b.addr + 52'(beat * 16);
          data = write_data.pop_front();
          strb = write_strb.pop_front();
          last = write_last.pop_front();
          if (last != (beat == b.len - 1))
            fail($sformatf("axi wlast wrong on beat %0d of id %0d", beat, b.id));
          if (sk_ref_pkg::line_error(address)) error = 1'b1;
          else begin
            line = sk_ref_pkg::read_line(address);
            for (int i = 0; i < 16; i++) if (strb[i]) line[i*8+:8] = data[i*8+:8];
            sk_ref_pkg::mem[address[51:4]] = line;
          end
          mem_log.push_back('{cycle, 1'b1, b.id, address, b.len, data, strb, error});
        end
        b.due   = due_time();
        b.error = error;
        response_queue[b.id].push_back(b);
      end

      // write responses, in order per id
      if (bvalid && bready) begin
        bvalid <= 1'b0;
        stray_write <= 1'b0;
      end
      if (!bvalid || bready) begin
        bit sent;
        sent = 1'b0;
        if (!chance(mem_stall_percent)) begin
          for (int k = 0; k < 16 && !sent; k++) begin
            int id;
            id = (response_id_rr + k) % 16;
            if (response_queue[id].size() > 0 && response_queue[id][0].due <= cycle) begin
              burst_t b;
              b = response_queue[id].pop_front();
              bid <= 4'(id);
              bresp <= b.error ? `SK_AXI_RESP_SLVERR : `SK_AXI_RESP_OKAY;
              bvalid <= 1'b1;
              sent = 1'b1;
              response_id_rr = id + 1;
            end
          end
        end
        if (!sent && strays.size() > 0 && strays[0].write && write_idle(strays[0].id) &&
            (!strays[0].amid || !read_idle(strays[0].id))) begin
          bid <= 4'(strays[0].id);
          bresp <= strays[0].resp;
          bvalid <= 1'b1;
          stray_write <= 1'b1;
          void'(strays.pop_front());
          strays_sent++;
        end
      end

      // read data, one burst at a time, bursts of different ids in any order
      if (rvalid && rready) begin
        rvalid <= 1'b0;
        stray_read <= 1'b0;
        if (!stray_read) begin
          read_beat++;
          if (read_beat == read_burst.len) read_busy = 1'b0;
        end
      end
      if (!rvalid || rready) begin
        if (!read_busy) begin
          for (int k = 0; k < 16 && !read_busy; k++) begin
            int id;
            id = (read_id_rr + k) % 16;
            if (read_queue[id].size() > 0 && read_queue[id][0].due <= cycle) begin
              read_burst = read_queue[id].pop_front();
              read_busy  = 1'b1;
              read_beat  = 0;
              read_id_rr = id + 1;
            end
          end
        end
        if (read_busy && !chance(mem_stall_percent)) begin
          bit [51:0] address;
          address = read_burst.addr + 52'(read_beat * 16);
          rid <= 4'(read_burst.id);
          rdata <= sk_ref_pkg::read_line(address);
          rresp <= sk_ref_pkg::line_resp(address);
          rlast <= (read_beat == read_burst.len - 1);
          rvalid <= 1'b1;
        end else if (!read_busy && strays.size() > 0 && !strays[0].write &&
                     read_idle(strays[0].id) && (!strays[0].amid || !write_idle(strays[0].id)))
        begin
          rid <= 4'(strays[0].id);
          rdata <= {$urandom, $urandom, $urandom, $urandom};
          rresp <= strays[0].resp;
          rlast <= 1'b1;
          rvalid <= 1'b1;
          stray_read <= 1'b1;
          void'(strays.pop_front());
          strays_sent++;
        end
      end
    end
  end

endmodule
