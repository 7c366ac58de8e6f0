// port monitors and memory timing

typedef struct {
  bit write;
  int id;
  bit [51:0] addr;
  bit [5:0] atop;
  longint issued;
  longint written;
  longint b_cycle;
  longint r_cycle;
  bit [1:0] bresp;
  bit [1:0] rresp;
  bit [127:0] wdata;
  bit [127:0] rdata;
} txn_t;

typedef struct {
  longint cycle;
  bit [15:0] rid;
  bit [31:0] addr;
  bit [31:0] data;
} taken_t;

txn_t txns[$];
int open_write[32];
int open_read[32];
int write_order[$];
bit [127:0] early_data[$];
longint early_edge[$];
taken_t taken[$];
message_t delivered_seen[$];

// handshakes, stamped with the number of their edge
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (open_write[i]) open_write[i] = -1;
    foreach (open_read[i]) open_read[i] = -1;
    write_order.delete();
    early_data.delete();
    early_edge.delete();
  end else begin
    if (harness.s_msi_valid && harness.s_msi_ready)
      taken.push_back('{cycle, harness.s_msi_rid, harness.s_msi_addr, harness.s_msi_data});
    if (harness.m_int_valid && harness.m_int_ready)
      delivered_seen.push_back('{cycle, harness.m_int_dest, harness.m_int_vector,
                                 harness.m_int_kind});

    if (harness.m_axi_arvalid && harness.m_axi_arready) begin
      txn_t t;
      t = '{1'b0, int'(harness.m_axi_arid), harness.m_axi_araddr, 6'h0, cycle, 0, 0, 0, 2'b0, 2'b0,
            '0, '0};
      txns.push_back(t);
      open_read[harness.m_axi_arid] = txns.size() - 1;
    end
    if (harness.m_axi_awvalid && harness.m_axi_awready) begin
      txn_t t;
      t = '{1'b1, int'(harness.m_axi_awid), harness.m_axi_awaddr, harness.m_axi_awatop, cycle, 0, 0,
            0, 2'b0, 2'b0, '0, '0};
      txns.push_back(t);
      open_write[harness.m_axi_awid] = txns.size() - 1;
      if (harness.m_axi_awatop == ATOP_LOAD_SET) open_read[harness.m_axi_awid] = txns.size() - 1;
      write_order.push_back(txns.size() - 1);
    end
    if (harness.m_axi_wvalid && harness.m_axi_wready) begin
      early_data.push_back(harness.m_axi_wdata);
      early_edge.push_back(cycle);
    end
    while (write_order.size() > 0 && early_data.size() > 0) begin
      int k;
      k = write_order.pop_front();
      txns[k].wdata = early_data.pop_front();
      txns[k].written = early_edge.pop_front();
    end

    if (harness.m_axi_bvalid && harness.m_axi_bready && open_write[harness.m_axi_bid] >= 0) begin
      txns[open_write[harness.m_axi_bid]].b_cycle = cycle;
      txns[open_write[harness.m_axi_bid]].bresp = harness.m_axi_bresp;
      open_write[harness.m_axi_bid] = -1;
    end
    if (harness.m_axi_rvalid && harness.m_axi_rready && open_read[harness.m_axi_rid] >= 0) begin
      txns[open_read[harness.m_axi_rid]].r_cycle = cycle;
      txns[open_read[harness.m_axi_rid]].rresp = harness.m_axi_rresp;
      txns[open_read[harness.m_axi_rid]].rdata = harness.m_axi_rdata;
      open_read[harness.m_axi_rid] = -1;
    end
  end
end

function automatic bit txn_done(txn_t t);
  if (!t.write) return t.r_cycle != 0;
  if (t.atop == ATOP_LOAD_SET) return t.b_cycle != 0 && t.r_cycle != 0;
  return t.b_cycle != 0;
endfunction

function automatic longint txn_end(txn_t t);
  return t.r_cycle > t.b_cycle ? t.r_cycle : t.b_cycle;
endfunction

function automatic bit [51:0] entry_addr(int handle);
  return table_base + 52'(16 * handle);
endfunction

function automatic bit [51:0] desc_at(int d);
  return DESC_AT + 52'(64 * d);
endfunction

function automatic bit is_fetch(txn_t t);
  return !t.write && t.id >= ID_FETCH && t.id < ID_CMD;
endfunction

function automatic int fetches_of(int handle, longint since, longint limit = 0);
  int n;
  n = 0;
  foreach (txns[i])
    if (is_fetch(txns[i]) && txns[i].addr == entry_addr(handle) && txns[i].issued >= since &&
        (limit == 0 || txns[i].issued < limit))
      n++;
  return n;
endfunction

function automatic int first_fetch(int handle, longint since);
  foreach (txns[i])
    if (is_fetch(txns[i]) && txns[i].addr == entry_addr(handle) && txns[i].issued >= since)
      return i;
  return -1;
endfunction

function automatic int atomics_to(bit [51:0] descriptor, longint since, int atop = -1);
  int n;
  n = 0;
  foreach (txns[i])
    if (txns[i].write && txns[i].id < 16 && txns[i].addr[51:6] == descriptor[51:6] &&
        txns[i].issued >= since && (atop < 0 || txns[i].atop == 6'(atop)))
      n++;
  return n;
endfunction

function automatic int stores_to(bit [51:0] word, longint since);
  int n;
  n = 0;
  foreach (txns[i])
    if (txns[i].write && txns[i].atop == ATOP_STORE_SET && txns[i].addr == word &&
        txns[i].issued >= since)
      n++;
  return n;
endfunction

// a completion store shows first at its address or its data handshake
function automatic longint store_seen(bit [51:0] address, longint since);
  foreach (txns[i])
    if (txns[i].write && txns[i].id == ID_CWAIT && txns[i].addr == address &&
        txns[i].issued >= since)
      return txns[i].written != 0 && txns[i].written < txns[i].issued ? txns[i].written :
          txns[i].issued;
  return 0;
endfunction

// freed descriptor
function automatic void check_freed(bit [51:0] descriptor, longint completed, string what);
  foreach (txns[i])
    if (txns[i].write && txns[i].id < 16 && txns[i].addr[51:6] == descriptor[51:6]) begin
      if (txns[i].issued >= completed)
        fail($sformatf("%s: atomic at %h issued at %0d, after the completion wait at %0d", what,
                       txns[i].addr, txns[i].issued, completed));
      else if (!txn_done(txns[i]) || txn_end(txns[i]) >= completed)
        fail($sformatf("%s: atomic at %h issued at %0d still open at the completion wait at %0d",
                       what, txns[i].addr, txns[i].issued, completed));
    end
endfunction

function automatic int faults_logged(bit [7:0] code, int handle = -1, int from = 0);
  int n;
  n = 0;
  for (int i = from; i < records.size(); i++)
    if (records[i].code == code && (handle < 0 || records[i].handle == 16'(handle)))
      n += int'(records[i].repeats) + 1;
  return n;
endfunction

function automatic int messages_to(bit [31:0] dest, longint since);
  int n;
  n = 0;
  foreach (delivered_seen[i])
    if (delivered_seen[i].dest == dest && delivered_seen[i].cycle >= since) n++;
  return n;
endfunction

function automatic int notifications_since(longint since);
  int n;
  n = 0;
  foreach (delivered_seen[i])
    if (delivered_seen[i].dest[31:28] == 4'h2 && delivered_seen[i].cycle >= since) n++;
  return n;
endfunction

// The memory model draws a latency from its limits when a read's address or a
// write's address and data have both arrived. The limits are set for that edge
// from the first rule that matches the transaction.
typedef struct {
  bit write;
  int id_low;
  int id_high;
  bit any_addr;
  bit [51:0] addr;
  int atop;
  int latency;
  int uses;
} timing_rule_t;

timing_rule_t timing_rules[$];
bit timing_on;
int timing_min = 50;
int timing_max = 300;
int mirror_aw_id[$];
bit [51:0] mirror_aw_addr[$];
bit [5:0] mirror_aw_atop[$];
int mirror_w;

function automatic void timing_default(int low, int high);
  timing_min = low;
  timing_max = high;
  mem_latency_min = low;
  mem_latency_max = high;
endfunction

function automatic void timing_rule(bit write, int id_low, int id_high, int latency, int uses = -1,
                                    int atop = -1, bit any_addr = 1'b1, bit [51:0] addr = 0);
  timing_rules.push_back('{write, id_low, id_high, any_addr, addr, atop, latency, uses});
  timing_on = 1'b1;
endfunction

function automatic void timing_clear();
  timing_rules.delete();
  timing_on = 1'b0;
  mem_latency_min = timing_min;
  mem_latency_max = timing_max;
endfunction

function automatic int timing_lookup(bit write, int id, bit [51:0] addr, bit [5:0] atop);
  foreach (timing_rules[i])
    if (timing_rules[i].write == write && id >= timing_rules[i].id_low &&
        id <= timing_rules[i].id_high &&
        (timing_rules[i].any_addr || timing_rules[i].addr == addr) &&
        (timing_rules[i].atop < 0 || 6'(timing_rules[i].atop) == atop) &&
        timing_rules[i].uses != 0) begin
      if (timing_rules[i].uses > 0) timing_rules[i].uses--;
      return timing_rules[i].latency;
    end
  return -1;
endfunction

// writes the model has not yet paired with their data
always @(posedge clk) begin
  if (!rst_n) begin
    mirror_aw_id.delete();
    mirror_aw_addr.delete();
    mirror_aw_atop.delete();
    mirror_w = 0;
  end else begin
    if (harness.m_axi_awvalid && harness.m_axi_awready) begin
      mirror_aw_id.push_back(int'(harness.m_axi_awid));
      mirror_aw_addr.push_back(harness.m_axi_awaddr);
      mirror_aw_atop.push_back(harness.m_axi_awatop);
    end
    if (harness.m_axi_wvalid && harness.m_axi_wready) mirror_w++;
    while (mirror_aw_id.size() > 0 && mirror_w > 0) begin
      void'(mirror_aw_id.pop_front());
      void'(mirror_aw_addr.pop_front());
      void'(mirror_aw_atop.pop_front());
      mirror_w--;
    end
  end
end

always @(negedge clk) begin
  if (timing_on && rst_n) begin
    int read_latency;
    int write_latency;
    bit next_aw;
    bit next_w;
    read_latency = -1;
    write_latency = -1;
    next_aw = harness.m_axi_awvalid && harness.m_axi_awready;
    next_w = harness.m_axi_wvalid && harness.m_axi_wready;
    if (harness.m_axi_arvalid && harness.m_axi_arready)
      read_latency = timing_lookup(1'b0, int'(harness.m_axi_arid), harness.m_axi_araddr, 6'h0);
    if (mirror_aw_id.size() + int'(next_aw) > 0 && mirror_w + int'(next_w) > 0) begin
      if (mirror_aw_id.size() > 0)
        write_latency = timing_lookup(1'b1, mirror_aw_id[0], mirror_aw_addr[0], mirror_aw_atop[0]);
      else
        write_latency = timing_lookup(1'b1, int'(harness.m_axi_awid), harness.m_axi_awaddr,
                                      harness.m_axi_awatop);
    end
    if (write_latency >= 0) begin
      mem_latency_min = write_latency;
      mem_latency_max = write_latency;
    end else if (read_latency >= 0) begin
      mem_latency_min = read_latency;
      mem_latency_max = read_latency;
    end else begin
      mem_latency_min = timing_min;
      mem_latency_max = timing_max;
    end
  end
end

task automatic bring_up(int size = 7, int cmd_log = 0, int log_log = 0, bit [31:0] ctrl = 32'h3);
  clear_memory();
  harness.cpu.clear();
  timing_clear();
  apply_reset();
  setup(size, cmd_log, log_log, ctrl);
endtask

// full ring, no record written
task automatic fill_log();
  bit [31:0] ctrl;
  ctrl = ctrl_value;
  set_ctrl(ctrl & ~(32'h1 << CTRL_LOG_EN));
  reg_write(REG_LOG_HEAD, 0);
  reg_write(REG_LOG_TAIL, log_entries - 1);
  set_ctrl(ctrl);
endtask

task automatic wait_until(longint target);
  while (cycle < target) @(posedge clk);
endtask

task automatic check_equal(string what, int seen, int expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endtask

task automatic check_at_most(string what, int seen, int bound);
  if (seen > bound) fail($sformatf("%s: %0d, at most %0d allowed", what, seen, bound));
endtask

function automatic void send_repeat(bit [15:0] rid, int handle, int count);
  for (int i = 0; i < count; i++) send_handle(rid, handle);
endfunction

function automatic int new_descriptor(bit [7:0] nv, int urgent, bit sn = 1'b0);
  return harness.cpu.add_descriptor(desc_at(harness.cpu.desc_base.size()), nv, urgent, sn);
endfunction

// a freed descriptor answers with errors
function automatic void free_descriptor(int d);
  for (int k = 0; k < 4; k++) set_error(harness.cpu.desc_base[d] + 52'(16 * k), LINE_ERROR);
endfunction

task automatic report(string name, real value, string unit);
  $display("FIGURE %s %0.4f %s", name, value, unit);
endtask

// entry changed once a chosen read has taken its data
typedef struct {
  int txn;
  int handle;
  bit [127:0] value;
} change_t;

change_t changes[$];

function automatic void change_after(int txn, int handle, bit [127:0] value);
  changes.push_back('{txn, handle, value});
endfunction

always @(negedge clk) begin
  for (int i = 0; i < changes.size(); i++)
    if (changes[i].txn < txns.size() && txns[changes[i].txn].r_cycle != 0) begin
      set_entry(changes[i].handle, changes[i].value);
      changes.delete(i);
      i--;
    end
end
