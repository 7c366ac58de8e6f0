`timescale 1ns / 1ps
package sk_irm_tb_pkg;

  // memory model settings
  int mem_latency_min = 50;
  int mem_latency_max = 300;
  int mem_stall_percent = 10;
  int mem_hold_writes = 0;

  // entry reads held back at random for up to fetch_hold_max cycles
  int fetch_hold_percent = 0;
  int fetch_hold_max = 1000;

  // interrupt sink and msi driver settings
  int int_stall_percent = 20;
  int msi_gap_percent = 0;

  longint cycle;
  int errors;

  typedef struct {
    longint cycle;
    bit [15:0] rid;
    bit [31:0] addr;
    bit [31:0] data;
  } msi_t;

  typedef struct {
    longint cycle;
    bit [31:0] dest;
    bit [7:0] vector;
    bit [1:0] kind;
  } message_t;

  typedef enum int {
    AXI_FETCH,
    AXI_CMD_READ,
    AXI_CW_STORE,
    AXI_LOG_WRITE,
    AXI_STORE_ISSUE,
    AXI_STORE_DONE,
    AXI_LOAD_ISSUE,
    AXI_LOAD_DONE,
    AXI_ATOMIC_PRESENTED
  } axi_kind_t;

  typedef struct {
    longint cycle;
    axi_kind_t kind;
    int id;
    bit [51:0] addr;
    bit [127:0] data;
    bit [63:0] old;
    bit error;
  } axi_event_t;

  // queues filled by the models at a rising edge and emptied by the scoreboard
  msi_t msi_pending[$];
  msi_t msi_accepted[$];
  message_t messages[$];
  axi_event_t axi_events[$];

  // errors are printed rather than raised, so that a run goes on to the tenth in
  // every simulator; the test ends with $fatal when any was counted
  function automatic void fail(string message);
    errors++;
    $display("ERROR %0d: %s", cycle, message);
    if (errors >= 10) $fatal(1, "stopped at the tenth error");
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

endpackage
