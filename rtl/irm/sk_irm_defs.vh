`ifndef SK_IRM_DEFS_VH
`define SK_IRM_DEFS_VH

// port widths
`define IRM_RID_W 16
`define IRM_HANDLE_W 16
`define IRM_MSI_ADDR_W 32
`define IRM_MSI_DATA_W 32
`define IRM_DEST_W 32
`define IRM_VECTOR_W 8
`define IRM_KIND_W 2
`define IRM_PA_W 52

// delivery kind on m_int and in remapped entries
`define IRM_KIND_FIXED 2'd0
`define IRM_KIND_LOWEST 2'd1
`define IRM_KIND_NMI 2'd2
`define IRM_KIND_RSVD 2'd3

// sizes, a proof may set smaller ones as a pair
`ifndef IRM_SLOTS
`define IRM_SLOT_W 5
`define IRM_SLOTS 32
`endif
`define IRM_FETCH_W 3
`define IRM_FETCHES 8
`define IRM_ENGINE_W 4
`define IRM_ENGINES 16
`define IRM_PBUF_W 4
`define IRM_PBUFS 16
`define IRM_DQ_W 3
`define IRM_DQS 8
`define IRM_FQ_W 3
`define IRM_FQS 8
`define IRM_CONTAIN_W 5
`define IRM_CONTAINS 32

// entry cache: 64 sets of four ways, entries in one 256 x 128 RAM
`define IRM_SET_W 6
`define IRM_WAYS 4
`define IRM_WAY_W 2
`define IRM_CACHE_ADDR_W 8

// axi
`define IRM_AXI_ID_W 5
`define IRM_AXI_ADDR_W 52
`define IRM_AXI_DATA_W 128
`define IRM_AXI_STRB_W 16
`define IRM_AXI_RESP_OKAY 2'b00
`define IRM_AXI_RESP_EXOKAY 2'b01
`define IRM_AXI_RESP_SLVERR 2'b10
`define IRM_AXI_RESP_DECERR 2'b11
`define IRM_ATOP_W 6
`define IRM_ATOP_NONE 6'b000000
`define IRM_ATOP_STORE_SET 6'b010011
`define IRM_ATOP_LOAD_SET 6'b100011

// axi id map: posting engines 0-15, entry fetches 16-23, command read 24,
// completion store 25, log write 26
`define IRM_AXI_ID_ENGINE_BASE 5'd0
`define IRM_AXI_ID_FETCH_BASE 5'd16
`define IRM_AXI_ID_CMD_RD 5'd24
`define IRM_AXI_ID_CMD_WR 5'd25
`define IRM_AXI_ID_LOG_WR 5'd26

// apb
`define IRM_APB_ADDR_W 12
`define IRM_APB_DATA_W 32

// msi address
`define IRM_MSI_ALIGN_HI 1
`define IRM_MSI_ALIGN_LO 0
`define IRM_MSI_REMAP 2
`define IRM_MSI_SHV 3
`define IRM_MSI_HANDLE_HI 19
`define IRM_MSI_HANDLE_LO 4
`define IRM_MSI_COMPAT_DEST_HI 19
`define IRM_MSI_COMPAT_DEST_LO 12
// msi data, compatibility format
`define IRM_COMPAT_VECTOR_HI 7
`define IRM_COMPAT_VECTOR_LO 0
`define IRM_COMPAT_KIND_HI 10
`define IRM_COMPAT_KIND_LO 8
`define IRM_COMPAT_KIND_FIXED 3'd0
`define IRM_COMPAT_KIND_LOWEST 3'd1
`define IRM_COMPAT_KIND_NMI 3'd4

// table entry, 128 bits
`define IRM_ENTRY_W 128
`define IRM_ENTRY_P 0
`define IRM_ENTRY_MODE 1
`define IRM_ENTRY_SQ_HI 3
`define IRM_ENTRY_SQ_LO 2
`define IRM_ENTRY_SID_HI 31
`define IRM_ENTRY_SID_LO 16
`define IRM_ENTRY_VECTOR_HI 39
`define IRM_ENTRY_VECTOR_LO 32
`define IRM_ENTRY_KIND_HI 41
`define IRM_ENTRY_KIND_LO 40
`define IRM_ENTRY_URGENT 40
`define IRM_ENTRY_DEST_HI 95
`define IRM_ENTRY_DEST_LO 64
`define IRM_ENTRY_PDA_HI 115
`define IRM_ENTRY_PDA_LO 70
// bits that must be zero in a present entry, by mode
`define IRM_ENTRY_RSVD_REMAP 128'hFFFFFFFF_00000000_FFFFFC00_0000FFF0
`define IRM_ENTRY_RSVD_POST 128'hFFF00000_0000003F_FFFFFE00_0000FFF0

`define IRM_MODE_REMAP 1'b0
`define IRM_MODE_POST 1'b1
`define IRM_SQ_EXACT 2'd0
`define IRM_SQ_FUNCTION 2'd1
`define IRM_SQ_BUS 2'd2
`define IRM_SQ_RSVD 2'd3

// posted-interrupt descriptor, 64 bytes
`define IRM_PDA_W 46
`define IRM_WORD_ADDR_W 49
`define IRM_DESC_CTRL_OFFSET 6'd32
`define IRM_DESC_ON 0
`define IRM_DESC_SN 1
`define IRM_DESC_NV_HI 15
`define IRM_DESC_NV_LO 8
`define IRM_DESC_NDST_HI 63
`define IRM_DESC_NDST_LO 32

// commands, 16 bytes
`define IRM_CMD_W 128
`define IRM_OPC_W 4
`define IRM_OPC_INV_ENTRIES 4'd1
`define IRM_OPC_INV_ALL 4'd2
`define IRM_OPC_RELEASE_DEVICE 4'd3
`define IRM_OPC_COMPLETION_WAIT 4'd4
`define IRM_CMD_OPC_HI 3
`define IRM_CMD_OPC_LO 0
`define IRM_CMD_CW_STORE 4
`define IRM_CMD_CW_IRQ 5
`define IRM_CMD_COUNT_HI 12
`define IRM_CMD_COUNT_LO 8
`define IRM_CMD_HANDLE_HI 31
`define IRM_CMD_HANDLE_LO 16
`define IRM_CMD_RID_HI 31
`define IRM_CMD_RID_LO 16
`define IRM_CMD_DATA_HI 63
`define IRM_CMD_DATA_LO 32
`define IRM_CMD_ADDR_HI 115
`define IRM_CMD_ADDR_LO 64
// bits that must be zero, by opcode
`define IRM_CMD_RSVD_INV_ENTRIES 128'hFFFFFFFF_FFFFFFFF_FFFFFFFF_0000E0F0
`define IRM_CMD_RSVD_INV_ALL 128'hFFFFFFFF_FFFFFFFF_FFFFFFFF_FFFFFFF0
`define IRM_CMD_RSVD_RELEASE 128'hFFFFFFFF_FFFFFFFF_FFFFFFFF_0000FFF0
`define IRM_CMD_RSVD_CW 128'hFFF00000_00000003_00000000_FFFFFFC0
`define IRM_INV_COUNT_MAX 5'd16

// fault codes and records
`define IRM_CODE_W 8
`define IRM_CODE_INVALID_MSI 8'd1
`define IRM_CODE_COMPAT_BLOCKED 8'd2
`define IRM_CODE_HANDLE_RANGE 8'd3
`define IRM_CODE_NOT_PRESENT 8'd4
`define IRM_CODE_RESERVED 8'd5
`define IRM_CODE_SOURCE 8'd6
`define IRM_CODE_TABLE_READ 8'd7
`define IRM_CODE_DESC_ACCESS 8'd8
`define IRM_CODE_CONTAINED 8'd9
`define IRM_CODE_ILLEGAL_CMD 8'd10
`define IRM_CODE_CMD_READ 8'd11
`define IRM_CODE_CMD_WRITE 8'd12
`define IRM_REC_W 128
`define IRM_REC_CODE_HI 7
`define IRM_REC_CODE_LO 0
`define IRM_REC_REPEAT_HI 15
`define IRM_REC_REPEAT_LO 8
`define IRM_REC_RID_HI 31
`define IRM_REC_RID_LO 16
`define IRM_REC_HANDLE_HI 47
`define IRM_REC_HANDLE_LO 32
`define IRM_REC_INFO_HI 127
`define IRM_REC_INFO_LO 64
`define IRM_REPEAT_MAX 8'd255

// lookup pipeline operations
`define IRM_OP_W 3
`define IRM_OP_LOOKUP 3'd0
`define IRM_OP_REPLAY 3'd1
`define IRM_OP_FILL 3'd2
`define IRM_OP_INV 3'd3
`define IRM_OP_FLIP 3'd4
`define IRM_OP_PASS 3'd5
`define IRM_OP_FAULT 3'd6

// results at cycle 4
`define IRM_RES_W 3
`define IRM_RES_REMAP 3'd0
`define IRM_RES_POST 3'd1
`define IRM_RES_FAULT 3'd2
`define IRM_RES_MISS 3'd3
`define IRM_RES_PARK 3'd4
`define IRM_RES_DROP 3'd5

// registers
`define IRM_REG_VERSION 12'h000
`define IRM_REG_CTRL 12'h004
`define IRM_REG_STATUS 12'h008
`define IRM_REG_IRQ_STATUS 12'h00C
`define IRM_REG_IRQ_ENABLE 12'h010
`define IRM_REG_MSG_DEST 12'h014
`define IRM_REG_MSG_VECTOR 12'h018
`define IRM_REG_TABLE_BASE_LO 12'h020
`define IRM_REG_TABLE_BASE_HI 12'h024
`define IRM_REG_TABLE_SIZE 12'h028
`define IRM_REG_CMD_BASE_LO 12'h030
`define IRM_REG_CMD_BASE_HI 12'h034
`define IRM_REG_CMD_SIZE 12'h038
`define IRM_REG_CMD_HEAD 12'h03C
`define IRM_REG_CMD_TAIL 12'h040
`define IRM_REG_LOG_BASE_LO 12'h050
`define IRM_REG_LOG_BASE_HI 12'h054
`define IRM_REG_LOG_SIZE 12'h058
`define IRM_REG_LOG_HEAD 12'h05C
`define IRM_REG_LOG_TAIL 12'h060
`define IRM_REG_LOG_DROPS 12'h064
`define IRM_REG_CONTAIN_CTRL 12'h070
`define IRM_REG_CONTAIN_STATUS 12'h074
`define IRM_REG_CONTAIN_DROPS 12'h078

`define IRM_VERSION_VALUE 32'h0001_0000

`define IRM_CTRL_CMD_EN 0
`define IRM_CTRL_LOG_EN 1
`define IRM_CTRL_COMPAT_PASS 2
`define IRM_CTRL_MSG_EN 3

`define IRM_STATUS_CMD_HALTED 0
`define IRM_STATUS_LOG_OVERFLOW 1
`define IRM_STATUS_LOG_ERROR 2
`define IRM_STATUS_AXI_UNEXPECTED 3
`define IRM_STATUS_CONTAIN_FULL 4
`define IRM_STATUS_CMD_BUSY 5

`define IRM_IRQ_W 5
`define IRM_IRQ_FAULT 0
`define IRM_IRQ_OVERFLOW 1
`define IRM_IRQ_CWAIT 2
`define IRM_IRQ_HALTED 3
`define IRM_IRQ_CONTAIN 4

`define IRM_TABLE_SIZE_W 4
`define IRM_RING_SIZE_W 3
`define IRM_RING_INDEX_W 15
`define IRM_THRESHOLD_W 8
`define IRM_WINDOW_W 24
`define IRM_CONTAIN_THRESHOLD_RESET 8'd16
`define IRM_CONTAIN_WINDOW_RESET 24'd16384

`endif
