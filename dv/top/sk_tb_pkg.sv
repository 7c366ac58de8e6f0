`timescale 1ns / 1ps
package sk_tb_pkg;

  typedef struct {
    longint cycle;
    bit write;
    int id;
    bit [51:0] addr;
    int len;
    bit [127:0] data;
    bit [15:0] strb;
    bit error;
  } mem_access_t;

  // memory model settings
  int mem_latency_min = 50;
  int mem_latency_max = 300;
  int mem_stall_percent = 0;

  // root-complex settings
  int req_gap_percent = 0;
  int rsp_stall_percent = 0;
  int release_delay_max = 300;
  int atsc_delay_min = 20;
  int atsc_delay_max = 200;
  int atsc_never_percent = 0;
  int atsi_stall_percent = 0;

  mem_access_t mem_log[$];
  longint cycle;
  int errors;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  function automatic int urange(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom % 100) < percent;
  endfunction

endpackage
