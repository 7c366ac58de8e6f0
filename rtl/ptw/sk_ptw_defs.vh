`ifndef SK_PTW_DEFS_VH
`define SK_PTW_DEFS_VH

// walker count for loops and vectors
`define SK_PTW_N `SK_WALKERS

// stage of the walk in progress
`define SK_PTW_S1 1'b0
`define SK_PTW_S2 1'b1

// what a stage-2 walk translates
`define SK_PTW_JOB_W 2
`define SK_PTW_JOB_MAIN 2'd0
`define SK_PTW_JOB_ROOT 2'd1
`define SK_PTW_JOB_TABLE 2'd2
`define SK_PTW_JOB_FINAL 2'd3

// engine step kinds
`define SK_PTW_STEP_PROBE 1'b0
`define SK_PTW_STEP_DECODE 1'b1

// state after an engine step
`define SK_PTW_NEXT_W 2
`define SK_PTW_NEXT_STEP 2'd0
`define SK_PTW_NEXT_READ 2'd1
`define SK_PTW_NEXT_DONE 2'd2

// walk progress record, written back whole by the engine
`define SK_PG_STAGE 0
`define SK_PG_JOB_LO 1
`define SK_PG_JOB_HI 2
`define SK_PG_STEP 3
`define SK_PG_LEVEL_LO 4
`define SK_PG_LEVEL_HI 6
`define SK_PG_TABLE_LO 7
`define SK_PG_TABLE_HI 46
`define SK_PG_ACC_R 47
`define SK_PG_ACC_W 48
`define SK_PG_IDX_LO 49
`define SK_PG_IDX_HI 57
`define SK_PG_GPA_LO 58
`define SK_PG_GPA_HI 97
`define SK_PG_S1_LEVEL_LO 98
`define SK_PG_S1_LEVEL_HI 100
`define SK_PG_S1_R 101
`define SK_PG_S1_W 102
`define SK_PG_S1_SIZE_LO 103
`define SK_PG_S1_SIZE_HI 108
`define SK_PG_S1_BASE_LO 109
`define SK_PG_S1_BASE_HI 148
`define SK_PG_S1_BASE_V 149
`define SK_PG_W 150

// walk result record
`define SK_RS_STATUS_LO 0
`define SK_RS_STATUS_HI 2
`define SK_RS_REASON_LO 3
`define SK_RS_REASON_HI 10
`define SK_RS_PPN_LO 11
`define SK_RS_PPN_HI 50
`define SK_RS_SIZE_LO 51
`define SK_RS_SIZE_HI 56
`define SK_RS_R 57
`define SK_RS_W 58
`define SK_RS_W_ALL 59

// table index width and the entry index inside a 4 KiB table
`define SK_PTW_IDX_W 9

// walk-cache entry count and index width
`define SK_WC_ENTRIES 256
`define SK_WC_IDX_W 8
// entries compared per cycle by a domain clear
`define SK_WC_CLEAR_GROUP 64

// per-walker read count, at most 48 table reads a walk
`define SK_PTW_READS_W 6
`define SK_PTW_READS_MAX 6'd48

// slots counted per walker for containment
`define SK_PTW_OWN_W 7

`endif
