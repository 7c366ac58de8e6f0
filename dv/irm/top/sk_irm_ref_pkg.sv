`timescale 1ns / 1ps
package sk_irm_ref_pkg;

  // register offsets
  localparam bit [11:0] REG_VERSION = 12'h000;
  localparam bit [11:0] REG_CTRL = 12'h004;
  localparam bit [11:0] REG_STATUS = 12'h008;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h00C;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h010;
  localparam bit [11:0] REG_MSG_DEST = 12'h014;
  localparam bit [11:0] REG_MSG_VECTOR = 12'h018;
  localparam bit [11:0] REG_TABLE_BASE_LO = 12'h020;
  localparam bit [11:0] REG_TABLE_BASE_HI = 12'h024;
  localparam bit [11:0] REG_TABLE_SIZE = 12'h028;
  localparam bit [11:0] REG_CMD_BASE_LO = 12'h030;
  localparam bit [11:0] REG_CMD_BASE_HI = 12'h034;
  localparam bit [11:0] REG_CMD_SIZE = 12'h038;
  localparam bit [11:0] REG_CMD_HEAD = 12'h03C;
  localparam bit [11:0] REG_CMD_TAIL = 12'h040;
  localparam bit [11:0] REG_LOG_BASE_LO = 12'h050;
  localparam bit [11:0] REG_LOG_BASE_HI = 12'h054;
  localparam bit [11:0] REG_LOG_SIZE = 12'h058;
  localparam bit [11:0] REG_LOG_HEAD = 12'h05C;
  localparam bit [11:0] REG_LOG_TAIL = 12'h060;
  localparam bit [11:0] REG_LOG_DROPS = 12'h064;
  localparam bit [11:0] REG_CONTAIN_CTRL = 12'h070;
  localparam bit [11:0] REG_CONTAIN_STATUS = 12'h074;
  localparam bit [11:0] REG_CONTAIN_DROPS = 12'h078;

  localparam bit [31:0] VERSION_VALUE = 32'h0001_0000;
  localparam bit [31:0] CONTAIN_CTRL_RESET = 32'h0040_0010;

  // register bits
  localparam int CTRL_CMD_EN = 0;
  localparam int CTRL_LOG_EN = 1;
  localparam int CTRL_COMPAT_PASS = 2;
  localparam int CTRL_MSG_EN = 3;
  localparam int STATUS_CMD_HALTED = 0;
  localparam int STATUS_LOG_OVERFLOW = 1;
  localparam int STATUS_LOG_ERROR = 2;
  localparam int STATUS_AXI_UNEXPECTED = 3;
  localparam int STATUS_CONTAIN_FULL = 4;
  localparam int STATUS_CMD_BUSY = 5;
  localparam int IRQ_FAULT = 0;
  localparam int IRQ_OVERFLOW = 1;
  localparam int IRQ_CWAIT = 2;
  localparam int IRQ_HALTED = 3;
  localparam int IRQ_CONTAIN = 4;

  // fault codes
  localparam bit [7:0] CODE_INVALID_MSI = 8'd1;
  localparam bit [7:0] CODE_COMPAT_BLOCKED = 8'd2;
  localparam bit [7:0] CODE_HANDLE_RANGE = 8'd3;
  localparam bit [7:0] CODE_NOT_PRESENT = 8'd4;
  localparam bit [7:0] CODE_RESERVED = 8'd5;
  localparam bit [7:0] CODE_SOURCE = 8'd6;
  localparam bit [7:0] CODE_TABLE_READ = 8'd7;
  localparam bit [7:0] CODE_DESC_ACCESS = 8'd8;
  localparam bit [7:0] CODE_CONTAINED = 8'd9;
  localparam bit [7:0] CODE_ILLEGAL_CMD = 8'd10;
  localparam bit [7:0] CODE_CMD_READ = 8'd11;
  localparam bit [7:0] CODE_CMD_WRITE = 8'd12;

  // command opcodes
  localparam bit [3:0] OPC_INV_ENTRIES = 4'd1;
  localparam bit [3:0] OPC_INV_ALL = 4'd2;
  localparam bit [3:0] OPC_RELEASE_DEVICE = 4'd3;
  localparam bit [3:0] OPC_COMPLETION_WAIT = 4'd4;

  // AXI IDs and operations
  localparam int ID_FETCH = 16;
  localparam int ID_CMD = 24;
  localparam int ID_CWAIT = 25;
  localparam int ID_LOG = 26;
  localparam bit [5:0] ATOP_STORE_SET = 6'h13;
  localparam bit [5:0] ATOP_LOAD_SET = 6'h23;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_EXOKAY = 2'b01;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // error modes of a memory line
  localparam int LINE_OK = 0;
  localparam int LINE_ERROR = 1;
  localparam int LINE_ERROR_B = 2;
  localparam int LINE_ERROR_R = 3;
  localparam int LINE_DECERR = 4;

  // memory image, one 16-byte line per key (address bits 51:4)
  bit [127:0] mem[bit [47:0]];
  int line_error[bit [47:0]];

  function automatic bit [127:0] read_line(bit [51:0] address);
    if (mem.exists(address[51:4])) return mem[address[51:4]];
    return '0;
  endfunction

  function automatic void write_line(bit [51:0] address, bit [127:0] data);
    mem[address[51:4]] = data;
  endfunction

  function automatic bit [63:0] read64(bit [51:0] address);
    bit [127:0] line;
    line = read_line(address);
    return address[3] ? line[127:64] : line[63:0];
  endfunction

  function automatic void write64(bit [51:0] address, bit [63:0] data);
    bit [127:0] line;
    line = read_line(address);
    if (address[3]) line[127:64] = data;
    else line[63:0] = data;
    write_line(address, line);
  endfunction

  function automatic bit [31:0] read32(bit [51:0] address);
    bit [127:0] line;
    line = read_line(address);
    return line[address[3:2]*32+:32];
  endfunction

  function automatic int error_mode(bit [51:0] address);
    if (line_error.exists(address[51:4])) return line_error[address[51:4]];
    return LINE_OK;
  endfunction

  function automatic void set_error(bit [51:0] address, int mode = LINE_ERROR);
    if (mode == LINE_OK) line_error.delete(address[51:4]);
    else line_error[address[51:4]] = mode;
  endfunction

  function automatic void clear_memory();
    mem.delete();
    line_error.delete();
  endfunction

  // software's atomics on descriptor words, done at once in the image
  function automatic bit [63:0] cpu_or(bit [51:0] address, bit [63:0] operand);
    bit [63:0] old;
    old = read64(address);
    write64(address, old | operand);
    return old;
  endfunction

  function automatic bit [63:0] cpu_and(bit [51:0] address, bit [63:0] operand);
    bit [63:0] old;
    old = read64(address);
    write64(address, old & operand);
    return old;
  endfunction

  function automatic bit [63:0] cpu_exchange(bit [51:0] address, bit [63:0] value);
    bit [63:0] old;
    old = read64(address);
    write64(address, value);
    return old;
  endfunction

  function automatic bit cpu_compare_swap(bit [51:0] address, bit [63:0] expected,
                                          bit [63:0] value, output bit [63:0] old);
    old = read64(address);
    if (old != expected) return 1'b0;
    write64(address, value);
    return 1'b1;
  endfunction

  // table entries
  function automatic bit [127:0] remap_entry(bit present, int sq, bit [15:0] sid, bit [7:0] vector,
                                             bit [1:0] kind, bit [31:0] dest);
    bit [127:0] e;
    e = '0;
    e[0] = present;
    e[1] = 1'b0;
    e[3:2] = 2'(sq);
    e[31:16] = sid;
    e[39:32] = vector;
    e[41:40] = kind;
    e[95:64] = dest;
    return e;
  endfunction

  function automatic bit [127:0] posted_entry(bit present, int sq, bit [15:0] sid,
                                              bit [7:0] vector, bit urgent, bit [51:0] descriptor);
    bit [127:0] e;
    e = '0;
    e[0] = present;
    e[1] = 1'b1;
    e[3:2] = 2'(sq);
    e[31:16] = sid;
    e[39:32] = vector;
    e[40] = urgent;
    e[115:70] = descriptor[51:6];
    return e;
  endfunction

  function automatic bit [127:0] reserved_mask(bit posted);
    bit [127:0] m;
    m = '0;
    m[15:4] = '1;
    m[63:42] = '1;
    if (posted) begin
      m[41] = 1'b1;
      m[69:64] = '1;
      m[127:116] = '1;
    end else m[127:96] = '1;
    return m;
  endfunction

  function automatic bit [51:0] entry_descriptor(bit [127:0] e);
    return {e[115:70], 6'b0};
  endfunction

  // MSI addresses
  function automatic bit [31:0] msi_remap_addr(bit [15:0] handle, bit shv = 1'b0,
                                               bit [11:0] window = 12'hFEE);
    return {window, handle, shv, 1'b1, 2'b00};
  endfunction

  function automatic bit [31:0] msi_compat_addr(bit [7:0] dest, bit [11:0] window = 12'hFEE);
    return {window, dest, 8'h00, 1'b0, 3'b000};
  endfunction

  function automatic bit [31:0] compat_data(bit [7:0] vector, bit [2:0] kind);
    return {21'h0, kind, vector};
  endfunction

  // outcome of one interrupt
  typedef enum int {
    OUT_MESSAGE,
    OUT_POST,
    OUT_FAULT
  } outcome_kind_t;

  typedef struct {
    outcome_kind_t kind;
    bit [31:0] dest;
    bit [7:0] vector;
    bit [1:0] mkind;
    bit [51:0] word;
    bit urgent;
    bit [7:0] code;
    bit entry_fault;
  } outcome_t;

  // the checks made before the entry, in the order of the specification
  typedef struct {
    bit needs_entry;
    bit [16:0] handle;
    outcome_t early;
  } decode_t;

  function automatic outcome_t no_outcome();
    outcome_t o;
    o.kind = OUT_FAULT;
    o.dest = '0;
    o.vector = '0;
    o.mkind = '0;
    o.word = '0;
    o.urgent = 1'b0;
    o.code = '0;
    o.entry_fault = 1'b0;
    return o;
  endfunction

  function automatic outcome_t fault_outcome(bit [7:0] code, bit entry_fault = 1'b0);
    outcome_t o;
    o = no_outcome();
    o.kind = OUT_FAULT;
    o.code = code;
    o.entry_fault = entry_fault;
    return o;
  endfunction

  function automatic decode_t msi_decode(bit [31:0] addr, bit [31:0] data, bit compat_pass,
                                         int table_size);
    decode_t d;
    d.needs_entry = 1'b0;
    d.handle = '0;
    d.early = no_outcome();
    if (addr[1:0] != 0) begin
      d.early = fault_outcome(CODE_INVALID_MSI);
      return d;
    end
    if (!addr[2]) begin
      if (!compat_pass) d.early = fault_outcome(CODE_COMPAT_BLOCKED);
      else if (data[10:8] != 0 && data[10:8] != 1 && data[10:8] != 4)
        d.early = fault_outcome(CODE_INVALID_MSI);
      else begin
        d.early.kind = OUT_MESSAGE;
        d.early.dest = {24'h0, addr[19:12]};
        d.early.vector = data[7:0];
        d.early.mkind = data[10:8] == 4 ? 2'd2 : data[9:8];
      end
      return d;
    end
    d.handle = {1'b0, addr[19:4]} + (addr[3] ? {1'b0, data[15:0]} : 17'h0);
    if (d.handle >= (17'h1 << (table_size + 1))) begin
      d.early = fault_outcome(CODE_HANDLE_RANGE);
      return d;
    end
    d.needs_entry = 1'b1;
    return d;
  endfunction

  function automatic bit source_ok(int sq, bit [15:0] rid, bit [15:0] sid);
    case (sq)
      0: return rid == sid;
      1: return rid[15:3] == sid[15:3];
      2: return rid[15:8] == sid[15:8];
      default: return 1'b0;
    endcase
  endfunction

  function automatic outcome_t entry_outcome(bit [127:0] e, bit [15:0] rid);
    outcome_t o;
    if (!e[0]) return fault_outcome(CODE_NOT_PRESENT, 1'b1);
    if ((e & reserved_mask(e[1])) != 0 || e[3:2] == 3 || (!e[1] && e[41:40] == 3))
      return fault_outcome(CODE_RESERVED, 1'b1);
    if (!source_ok(e[3:2], rid, e[31:16])) return fault_outcome(CODE_SOURCE);
    o = no_outcome();
    if (!e[1]) begin
      o.kind = OUT_MESSAGE;
      o.dest = e[95:64];
      o.vector = e[39:32];
      o.mkind = e[41:40];
    end else begin
      o.kind = OUT_POST;
      o.vector = e[39:32];
      o.urgent = e[40];
      o.word = entry_descriptor(e) + 52'(8 * e[39:38]);
    end
    return o;
  endfunction

  // notification rule on the old control word of a posting
  function automatic bit notify(bit [63:0] old_control, bit urgent);
    return (!old_control[0] && !old_control[1]) || (urgent && old_control[1]);
  endfunction

  function automatic bit [63:0] control_word(bit on, bit sn, bit [7:0] nv, bit [31:0] ndst);
    return {ndst, 16'h0, nv, 6'h0, sn, on};
  endfunction

  // fault records
  typedef struct {
    bit [7:0] code;
    bit [7:0] repeats;
    bit [15:0] rid;
    bit [15:0] handle;
    bit [63:0] info;
    bit [15:0] zero;
  } record_t;

  function automatic record_t decode_record(bit [127:0] r);
    record_t d;
    d.code = r[7:0];
    d.repeats = r[15:8];
    d.rid = r[31:16];
    d.handle = r[47:32];
    d.zero = r[63:48];
    d.info = r[127:64];
    return d;
  endfunction

  function automatic bit [127:0] encode_record(record_t d);
    return {d.info, 16'h0, d.handle, d.rid, d.repeats, d.code};
  endfunction

  function automatic bit [63:0] msi_info(bit [31:0] addr, bit [31:0] data);
    return {data, addr};
  endfunction

  function automatic bit record_handle_expected(bit [7:0] code);
    return code != CODE_INVALID_MSI && code != CODE_COMPAT_BLOCKED;
  endfunction

  function automatic bit can_merge(record_t newest, bit [7:0] code, bit [15:0] rid,
                                   bit [15:0] handle);
    return newest.code == code && newest.rid == rid && newest.handle == handle &&
        newest.repeats != 8'd255;
  endfunction

  function automatic bit interrupt_code(bit [7:0] code);
    return code >= CODE_INVALID_MSI && code <= CODE_TABLE_READ;
  endfunction

  // commands
  function automatic bit [127:0] cmd_invalidate_entries(int count_log, bit [15:0] base);
    bit [127:0] c;
    c = '0;
    c[3:0] = OPC_INV_ENTRIES;
    c[12:8] = 5'(count_log);
    c[31:16] = base;
    return c;
  endfunction

  function automatic bit [127:0] cmd_invalidate_all();
    bit [127:0] c;
    c = '0;
    c[3:0] = OPC_INV_ALL;
    return c;
  endfunction

  function automatic bit [127:0] cmd_release_device(bit [15:0] rid);
    bit [127:0] c;
    c = '0;
    c[3:0] = OPC_RELEASE_DEVICE;
    c[31:16] = rid;
    return c;
  endfunction

  function automatic bit [127:0] cmd_completion_wait(bit store, bit interrupt, bit [31:0] data = 0,
                                                     bit [51:0] address = 0);
    bit [127:0] c;
    c = '0;
    c[3:0] = OPC_COMPLETION_WAIT;
    c[4] = store;
    c[5] = interrupt;
    c[63:32] = data;
    c[115:64] = address;
    return c;
  endfunction

  function automatic bit cmd_legal(bit [127:0] c);
    bit [127:0] named;
    named = '0;
    named[3:0] = '1;
    case (c[3:0])
      OPC_INV_ENTRIES: begin
        named[12:8] = '1;
        named[31:16] = '1;
        if (c[12:8] > 16) return 1'b0;
        if ((32'(c[31:16]) & ((32'h1 << c[12:8]) - 1)) != 0) return 1'b0;
      end
      OPC_INV_ALL: ;
      OPC_RELEASE_DEVICE: named[31:16] = '1;
      OPC_COMPLETION_WAIT: begin
        named[5:4] = '1;
        named[63:32] = '1;
        named[115:64] = '1;
        if (c[65:64] != 0) return 1'b0;
      end
      default: return 1'b0;
    endcase
    return (c & ~named) == 0;
  endfunction

  function automatic bit inv_covers(bit [127:0] c, bit [15:0] handle);
    if (c[3:0] == OPC_INV_ALL) return 1'b1;
    if (c[3:0] != OPC_INV_ENTRIES) return 1'b0;
    return (32'(handle) >> c[12:8]) == (32'(c[31:16]) >> c[12:8]);
  endfunction

  // register map: reset value, writable bits and kind
  typedef enum int {
    REG_NONE,
    REG_RO,
    REG_RW,
    REG_W1C,
    REG_CLEAR
  } reg_kind_t;

  typedef struct {
    reg_kind_t kind;
    bit [31:0] reset;
    bit [31:0] mask;
  } reg_info_t;

  function automatic reg_info_t reg_info(bit [11:0] offset);
    case (offset)
      REG_VERSION: return '{REG_RO, VERSION_VALUE, 32'h0};
      REG_CTRL: return '{REG_RW, 32'h0, 32'hF};
      REG_STATUS: return '{REG_W1C, 32'h0, 32'h1E};
      REG_IRQ_STATUS: return '{REG_W1C, 32'h0, 32'h1F};
      REG_IRQ_ENABLE: return '{REG_RW, 32'h0, 32'h1F};
      REG_MSG_DEST: return '{REG_RW, 32'h0, 32'hFFFF_FFFF};
      REG_MSG_VECTOR: return '{REG_RW, 32'h0, 32'h3FF};
      REG_TABLE_BASE_LO: return '{REG_RW, 32'h0, 32'hFFFF_F000};
      REG_TABLE_BASE_HI: return '{REG_RW, 32'h0, 32'h000F_FFFF};
      REG_TABLE_SIZE: return '{REG_RW, 32'h0, 32'hF};
      REG_CMD_BASE_LO: return '{REG_RW, 32'h0, 32'hFFFF_F000};
      REG_CMD_BASE_HI: return '{REG_RW, 32'h0, 32'h000F_FFFF};
      REG_CMD_SIZE: return '{REG_RW, 32'h0, 32'h7};
      REG_CMD_HEAD: return '{REG_RW, 32'h0, 32'h7FFF};
      REG_CMD_TAIL: return '{REG_RW, 32'h0, 32'h7FFF};
      REG_LOG_BASE_LO: return '{REG_RW, 32'h0, 32'hFFFF_F000};
      REG_LOG_BASE_HI: return '{REG_RW, 32'h0, 32'h000F_FFFF};
      REG_LOG_SIZE: return '{REG_RW, 32'h0, 32'h7};
      REG_LOG_HEAD: return '{REG_RW, 32'h0, 32'h7FFF};
      REG_LOG_TAIL: return '{REG_RW, 32'h0, 32'h7FFF};
      REG_LOG_DROPS: return '{REG_CLEAR, 32'h0, 32'h0};
      REG_CONTAIN_CTRL: return '{REG_RW, CONTAIN_CTRL_RESET, 32'hFFFF_FFFF};
      REG_CONTAIN_STATUS: return '{REG_RO, 32'h0, 32'h0};
      REG_CONTAIN_DROPS: return '{REG_CLEAR, 32'h0, 32'h0};
      default: return '{REG_NONE, 32'h0, 32'h0};
    endcase
  endfunction

  // value of a read-write register after a write with byte strobes
  function automatic bit [31:0] rw_written(bit [11:0] offset, bit [31:0] old, bit [31:0] data,
                                           bit [3:0] strobe);
    bit [31:0] value;
    value = old;
    for (int b = 0; b < 4; b++) if (strobe[b]) value[8*b+:8] = data[8*b+:8];
    value &= reg_info(offset).mask;
    // kind 3 is reserved, and a write of it leaves the kind as it was
    if (offset == REG_MSG_VECTOR && value[9:8] == 2'd3) value[9:8] = old[9:8];
    return value;
  endfunction

endpackage
