`ifndef SK_ATC_DEFS_VH
`define SK_ATC_DEFS_VH

// port widths
`define ATC_TAG_W 8
`define ATC_TAGS 256
`define ATC_FUNC_W 6
`define ATC_FUNCS 64
`define ATC_PASID_W 20
`define ATC_ADDR_W 64
`define ATC_PAGE_W 52
`define ATC_PAGE_SHIFT 12
`define ATC_PA_W 52
`define ATC_PA_PAGE_W 40
`define ATC_LEN_W 13
`define ATC_LEN_MAX 13'd4096
`define ATC_XTAG_W 10
`define ATC_SIZE_W 6
`define ATC_STATUS_W 3
`define ATC_CPL_RSVD_W 4
`define ATC_ITAG_W 5
`define ATC_ITAGS 32
`define ATC_PRG_INDEX_W 9
`define ATC_PRG_CODE_W 4

// sizes, a proof may set smaller ones as a pair
`ifndef ATC_SLOTS
`define ATC_SLOT_W 6
`define ATC_SLOTS 64
`endif
`ifndef ATC_XSLOTS
`define ATC_XSLOT_W 5
`define ATC_XSLOTS 32
`endif
`ifndef ATC_GROUPS
`define ATC_GROUP_W 5
`define ATC_GROUPS 32
`endif
`define ATC_XGEN_W 5
`define ATC_GGEN_W 4
`define ATC_INVQ_W 5
`define ATC_INVQS 32
`define ATC_FAULT_W 4
`define ATC_FAULTS 16

// translation tag and group index: slot number low, generation high
`define ATC_XTAG_SLOT_HI 4
`define ATC_XTAG_SLOT_LO 0
`define ATC_XTAG_GEN_HI 9
`define ATC_XTAG_GEN_LO 5
`define ATC_PRG_GROUP_HI 4
`define ATC_PRG_GROUP_LO 0
`define ATC_PRG_GEN_HI 8
`define ATC_PRG_GEN_LO 5

// cache: 256 sets of four ways in way RAMs, 32 large-page entries in flops
`define ATC_SET_W 8
`define ATC_SETS 256
`define ATC_WAYS 4
`define ATC_WAY_W 2
`define ATC_LARGE_W 5
`define ATC_LARGES 32

// translation sizes, log2 of bytes
`define ATC_SIZE_MIN 6'd12
`define ATC_SIZE_MAX 6'd52
`define ATC_INV_SIZE_ALL 6'd63

// translation completion status
`define ATC_STATUS_SUCCESS 3'd0
`define ATC_STATUS_UR 3'd1
`define ATC_STATUS_CA 3'd4
`define ATC_STATUS_CT 3'd7

// page group response codes, any other value acts as failure
`define ATC_PRG_SUCCESS 4'd0
`define ATC_PRG_INVALID 4'd1
`define ATC_PRG_FAILURE 4'd15

// fault codes, 1 to 10 are request faults seen on m_abort
`define ATC_CODE_W 4
`define ATC_CODE_XLATE_UR 4'd1
`define ATC_CODE_XLATE_CA 4'd2
`define ATC_CODE_XLATE_CT 4'd3
`define ATC_CODE_XLATE_MALFORMED 4'd4
`define ATC_CODE_XLATE_TIMEOUT 4'd5
`define ATC_CODE_PERMISSION 4'd6
`define ATC_CODE_PRQ_INVALID 4'd7
`define ATC_CODE_PRQ_FAILURE 4'd8
`define ATC_CODE_PRQ_TIMEOUT 4'd9
`define ATC_CODE_PRI_STOPPED 4'd10
`define ATC_CODE_CPL_UNEXPECTED 4'd11
`define ATC_CODE_PRG_UNEXPECTED 4'd12

// fault record, 128 bits read as four words
`define ATC_REC_W 128
`define ATC_REC_CODE_HI 7
`define ATC_REC_CODE_LO 0
`define ATC_REC_REPEAT_HI 15
`define ATC_REC_REPEAT_LO 8
`define ATC_REC_FUNC_HI 21
`define ATC_REC_FUNC_LO 16
`define ATC_REC_PASID_VALID 22
`define ATC_REC_WRITE 23
`define ATC_REC_PRIV 24
`define ATC_REC_EXEC 25
`define ATC_REC_VALID 31
`define ATC_REC_PASID_HI 51
`define ATC_REC_PASID_LO 32
`define ATC_REC_TAG_HI 73
`define ATC_REC_TAG_LO 64
`define ATC_REC_PAGE_HI 127
`define ATC_REC_PAGE_LO 76
`define ATC_REPEAT_W 8
`define ATC_REPEAT_MAX 8'd255

// timeouts fire within this many cycles after the programmed count
`define ATC_TIMEOUT_SLACK 64

// a function's internal operations enter once in this many cycles while
// others wait
`define ATC_FAIR_INTERVAL 16

// lookup pipeline operations
`define ATC_OP_W 3
`define ATC_OP_LOOKUP 3'd0
`define ATC_OP_RELOOKUP 3'd1
`define ATC_OP_REPLAY 3'd2
`define ATC_OP_FILL 3'd3
`define ATC_OP_SCAN 3'd4

// apb
`define ATC_APB_ADDR_W 12
`define ATC_APB_DATA_W 32

// registers
`define ATC_REG_VERSION 12'h000
`define ATC_REG_STATUS 12'h004
`define ATC_REG_IRQ_ENABLE 12'h008
`define ATC_REG_FAULT_DROPS 12'h00C
`define ATC_REG_SLOT_LIMIT 12'h010
`define ATC_REG_XLATE_CAP 12'h014
`define ATC_REG_XLATE_TIMEOUT 12'h018
`define ATC_REG_PRQ_TIMEOUT 12'h01C
`define ATC_REG_FAULT_REC0 12'h020
`define ATC_REG_FAULT_REC1 12'h024
`define ATC_REG_FAULT_REC2 12'h028
`define ATC_REG_FAULT_REC3 12'h02C
`define ATC_REG_FAULT_POP 12'h030
`define ATC_REG_PRI_STOPPED_LO 12'h040
`define ATC_REG_PRI_STOPPED_HI 12'h044
`define ATC_REG_FUNC_CFG 12'h400

`define ATC_VERSION_VALUE 32'h0001_0000

`define ATC_STATUS_OVERFLOW 0
`define ATC_STATUS_FAULT_PENDING 1
`define ATC_STATUS_INV_BUSY 2
`define ATC_STATUS_FAULT_COUNT_HI 12
`define ATC_STATUS_FAULT_COUNT_LO 8

`define ATC_IRQ_W 2
`define ATC_IRQ_FAULT 0
`define ATC_IRQ_OVERFLOW 1

`define ATC_SLOT_LIMIT_W 7
`define ATC_SLOT_LIMIT_RESET 7'd16
`define ATC_XLATE_CAP_W 6
`define ATC_XLATE_CAP_RESET 6'd8
`define ATC_TIMEOUT_W 32
`define ATC_XLATE_TIMEOUT_RESET 32'h0001_0000
`define ATC_PRQ_TIMEOUT_RESET 32'h0040_0000

`define ATC_FUNC_ATS_EN 0
`define ATC_FUNC_PRI_EN 1
`define ATC_FUNC_PRQ_ALLOC_HI 13
`define ATC_FUNC_PRQ_ALLOC_LO 8
`define ATC_FUNC_PRI_STOPPED 16
`define ATC_FUNC_FLUSH_BUSY 17
`define ATC_PRQ_ALLOC_W 6

`endif
