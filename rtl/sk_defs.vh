`ifndef SK_DEFS_VH
`define SK_DEFS_VH

// port widths
`define SK_TAG_W 10
`define SK_RID_W 16
`define SK_PASID_W 20
`define SK_VA_W 64
`define SK_PA_W 52
`define SK_LEN_W 13
`define SK_DOM_W 16
`define SK_ITAG_W 5
`define SK_SIZE_W 6
`define SK_VPN_W 52
`define SK_PPN_W 40
// a proof may set smaller sizes, always as a pair
`ifndef SK_SLOTS
`define SK_SLOT_W 6
`define SK_SLOTS 64
`endif
`ifndef SK_WALKERS
`define SK_WALKER_W 3
`define SK_WALKERS 8
`endif
`define SK_CBUF_W 2
`define SK_CBUFS 4

// axi
`define SK_AXI_ID_W 4
`define SK_AXI_ADDR_W 52
`define SK_AXI_DATA_W 128
`define SK_AXI_STRB_W 16
`define SK_AXI_RESP_OKAY 2'b00
`define SK_AXI_RESP_EXOKAY 2'b01
`define SK_AXI_RESP_SLVERR 2'b10
`define SK_AXI_RESP_DECERR 2'b11

// axi id map: walkers 0-7, context fetch 8-11, command fetch 12,
// completion-wait store 13, event write 14, msi write 15
`define SK_AXI_ID_PTW_BASE 4'd0
`define SK_AXI_ID_CTX_BASE 4'd8
`define SK_AXI_ID_CMD_RD 4'd12
`define SK_AXI_ID_CMD_WR 4'd13
`define SK_AXI_ID_EVT_WR 4'd14
`define SK_AXI_ID_MSI_WR 4'd15

// apb
`define SK_APB_ADDR_W 12
`define SK_APB_DATA_W 32

// request kind
`define SK_KIND_W 2
`define SK_KIND_UNTRANSLATED 2'd0
`define SK_KIND_TRANSLATED 2'd1
`define SK_KIND_ATS 2'd2
`define SK_KIND_RSVD 2'd3

// response status
`define SK_RSP_OK 1'b0
`define SK_RSP_ABORT 1'b1

// page sizes as log2 of bytes
`define SK_PAGE_4K 6'd12
`define SK_PAGE_2M 6'd21
`define SK_PAGE_1G 6'd30
`define SK_PAGE_512G 6'd39

// device entry, 256 bits
`define SK_DTE_W 256
`define SK_DTE_V 0
`define SK_DTE_MODE_LO 1
`define SK_DTE_MODE_HI 3
`define SK_DTE_R 4
`define SK_DTE_W_BIT 5
`define SK_DTE_ATS 6
`define SK_DTE_DOM_LO 16
`define SK_DTE_DOM_HI 31
`define SK_DTE_S2_DEPTH_LO 32
`define SK_DTE_S2_DEPTH_HI 34
`define SK_DTE_PT_SIZE_LO 40
`define SK_DTE_PT_SIZE_HI 44
`define SK_DTE_S2_ROOT_LO 76
`define SK_DTE_S2_ROOT_HI 115
`define SK_DTE_PT_PTR_LO 140
`define SK_DTE_PT_PTR_HI 179
// bits that must be zero in a valid entry
`define SK_DTE_RSVD_MASK {64'hFFFF_FFFF_FFFF_FFFF, 64'hFFF0_0000_0000_0FFF, 64'hFFF0_0000_0000_0FFF, 64'hFFFF_E0F8_0000_FF80}

`define SK_MODE_W 3
`define SK_MODE_BLOCKED 3'd0
`define SK_MODE_PASS 3'd1
`define SK_MODE_S2 3'd2
`define SK_MODE_S1 3'd3
`define SK_MODE_NESTED 3'd4

`define SK_DEPTH_W 3
`define SK_PT_SIZE_W 5
`define SK_PT_SIZE_MAX 5'd20

// pasid-table entry, 128 bits
`define SK_PTE_ENTRY_W 128
`define SK_PASID_V 0
`define SK_PASID_DEPTH_LO 1
`define SK_PASID_DEPTH_HI 3
`define SK_PASID_ROOT_LO 12
`define SK_PASID_ROOT_HI 51
`define SK_PASID_RSVD_MASK {64'hFFFF_FFFF_FFFF_FFFF, 64'hFFF0_0000_0000_0FF0}

// page-table entry, 64 bits, the same at both stages and all levels
`define SK_PTE_W 64
`define SK_PTE_P 0
`define SK_PTE_R 1
`define SK_PTE_W_BIT 2
`define SK_PTE_NL_LO 9
`define SK_PTE_NL_HI 11
`define SK_PTE_ADDR_LO 12
`define SK_PTE_ADDR_HI 51
`define SK_PTE_RSVD_MASK 64'hFFF0_0000_0000_01F8
`define SK_LEVEL_W 3
`define SK_LEVEL_MAX 3'd6
`define SK_LEAF_LEVEL_MAX 3'd4

// commands, 16 bytes
`define SK_CMD_W 128
`define SK_CMD_OP_LO 0
`define SK_CMD_OP_HI 3
`define SK_OPC_W 4
`define SK_OPC_INV_DEVICE 4'd1
`define SK_OPC_INV_PAGES 4'd2
`define SK_OPC_INV_IOTLB 4'd3
`define SK_OPC_COMPLETION_WAIT 4'd4
// invalidate device entry
`define SK_CMD_RID_LO 16
`define SK_CMD_RID_HI 31
// invalidate pages
`define SK_CMD_STAGE2 4
`define SK_CMD_ALL_PASID 5
`define SK_CMD_ALL_ADDR 6
`define SK_CMD_PASID_V 7
`define SK_CMD_DOM_LO 16
`define SK_CMD_DOM_HI 31
`define SK_CMD_PASID_LO 32
`define SK_CMD_PASID_HI 51
`define SK_CMD_SIZE_LO 64
`define SK_CMD_SIZE_HI 69
`define SK_CMD_ADDR_LO 76
`define SK_CMD_ADDR_HI 127
// completion wait
`define SK_CMD_CW_STORE 4
`define SK_CMD_CW_IRQ 5
`define SK_CMD_CW_DATA_LO 32
`define SK_CMD_CW_DATA_HI 63
`define SK_CMD_CW_ADDR_LO 66
`define SK_CMD_CW_ADDR_HI 115

// invalidation bus
`define SK_INV_W 2
`define SK_INV_NONE 2'd0
`define SK_INV_DEVICE 2'd1
`define SK_INV_PAGES 2'd2

// events, 16 bytes
`define SK_EVT_W 128
`define SK_EVT_TYPE_W 4
`define SK_EVT_INVALID_DEVICE_ENTRY 4'd1
`define SK_EVT_IO_PAGE_FAULT 4'd2
`define SK_EVT_DEV_TABLE_HW_ERROR 4'd3
`define SK_EVT_PAGE_TABLE_HW_ERROR 4'd4
`define SK_EVT_INVALID_DEVICE_REQUEST 4'd5
`define SK_EVT_COMMAND_HW_ERROR 4'd6
`define SK_EVT_ILLEGAL_COMMAND 4'd7
`define SK_EVT_IOTLB_INV_TIMEOUT 4'd8
`define SK_EVT_TYPE_LO 0
`define SK_EVT_TYPE_HI 3
`define SK_EVT_REASON_LO 8
`define SK_EVT_REASON_HI 15
`define SK_EVT_RID_LO 16
`define SK_EVT_RID_HI 31
`define SK_EVT_PASID_LO 32
`define SK_EVT_PASID_HI 51
`define SK_EVT_PASID_V 52
`define SK_EVT_WRITE 53
`define SK_EVT_COUNT_LO 56
`define SK_EVT_COUNT_HI 63
`define SK_EVT_ADDR_LO 64
`define SK_EVT_ADDR_HI 127
`define SK_EVT_COUNT_W 8

// reason codes
`define SK_REASON_W 8
// page faults, bit 4 set when stage 2 found the fault
`define SK_PF_STAGE2 8'h10
`define SK_PF_NOT_PRESENT 8'h01
`define SK_PF_RESERVED 8'h02
`define SK_PF_NEXT_LEVEL 8'h03
`define SK_PF_SKIPPED_BITS 8'h04
`define SK_PF_HIGH_BITS 8'h05
`define SK_PF_LEAF_LEVEL 8'h06
`define SK_PF_TABLE_NOT_READABLE 8'h07
`define SK_PF_ACCESS 8'h08
`define SK_PF_CONTAINED 8'h09
`define SK_PF_BLOCKED 8'h0A
// invalid device entry
`define SK_IDE_NOT_VALID 8'h01
`define SK_IDE_RESERVED 8'h02
`define SK_IDE_RID_RANGE 8'h03
`define SK_IDE_PASID_NOT_VALID 8'h04
`define SK_IDE_PASID_RESERVED 8'h05
// invalid device request
`define SK_IDR_TRANSLATED_NO_ATS 8'h01
`define SK_IDR_ATS_NO_ATS 8'h02
`define SK_IDR_LENGTH 8'h03
`define SK_IDR_PASID_NO_S1 8'h04
`define SK_IDR_PASID_RANGE 8'h05
`define SK_IDR_KIND 8'h06
// hardware errors carry the axi response code
`define SK_HW_SLVERR 8'h02
`define SK_HW_DECERR 8'h03
// illegal command
`define SK_ILC_OPCODE 8'h01
`define SK_ILC_RESERVED 8'h02
`define SK_ILC_RANGE 8'h03
// command hardware error
`define SK_CHE_FETCH 8'h01
`define SK_CHE_STORE 8'h02

// result status inside the block
`define SK_ST_W 3
`define SK_ST_OK 3'd0
`define SK_ST_PAGE_FAULT 3'd1
`define SK_ST_PT_HW_ERROR 3'd2
`define SK_ST_INVALID_DTE 3'd3
`define SK_ST_DT_HW_ERROR 3'd4
`define SK_ST_REWAIT 3'd5

// walk request outcome
`define SK_WACK_W 3
`define SK_WACK_START 3'd0
`define SK_WACK_JOIN 3'd1
`define SK_WACK_WAIT 3'd2
`define SK_WACK_RESULT 3'd3
`define SK_WACK_CONTAINED 3'd4

// pipeline operations
`define SK_OP_W 2
`define SK_OP_NONE 2'd0
`define SK_OP_LOOKUP 2'd1
`define SK_OP_FILL 2'd2
`define SK_OP_SCAN 2'd3

// interrupt causes
`define SK_IRQ_W 4
`define SK_IRQ_EVENT 0
`define SK_IRQ_OVERFLOW 1
`define SK_IRQ_CWAIT 2
`define SK_IRQ_HALTED 3

// registers, byte offsets
`define SK_REG_ID 12'h000
`define SK_REG_VERSION 12'h004
`define SK_REG_CTRL 12'h008
`define SK_REG_STATUS 12'h00C
`define SK_REG_IRQ_STATUS 12'h010
`define SK_REG_IRQ_ENABLE 12'h014
`define SK_REG_DT_BASE_LO 12'h020
`define SK_REG_DT_BASE_HI 12'h024
`define SK_REG_DT_SIZE 12'h028
`define SK_REG_CMD_BASE_LO 12'h030
`define SK_REG_CMD_BASE_HI 12'h034
`define SK_REG_CMD_SIZE 12'h038
`define SK_REG_CMD_HEAD 12'h03C
`define SK_REG_CMD_TAIL 12'h040
`define SK_REG_EVT_BASE_LO 12'h050
`define SK_REG_EVT_BASE_HI 12'h054
`define SK_REG_EVT_SIZE 12'h058
`define SK_REG_EVT_HEAD 12'h05C
`define SK_REG_EVT_TAIL 12'h060
`define SK_REG_DROP_COUNT 12'h064
`define SK_REG_CW_STATUS 12'h070
`define SK_REG_ATS_TIMEOUT 12'h074
`define SK_REG_CONTAIN_THRESH 12'h078
`define SK_REG_CONTAIN_LAST 12'h07C
`define SK_REG_MSI_ADDR_LO 12'h080
`define SK_REG_MSI_ADDR_HI 12'h084
`define SK_REG_MSI_DATA 12'h088

`define SK_ID_VALUE 32'h534B_494F
`define SK_VERSION_VALUE 32'h0001_0000

// ctrl bits
`define SK_CTRL_TE 0
`define SK_CTRL_CMD_EN 1
`define SK_CTRL_EVT_EN 2
`define SK_CTRL_MSI_EN 3
// status bits
`define SK_STATUS_CMD_HALTED 0
`define SK_STATUS_EVT_OVERFLOW 1
`define SK_STATUS_EVT_ERROR 2
`define SK_STATUS_CMD_BUSY 3
`define SK_STATUS_AXI_UNEXPECTED 4

// ring sizes as log2 of entries, 16-byte entries
`define SK_RING_LOG_W 5
`define SK_RING_LOG_MIN 5'd4
`define SK_RING_LOG_MAX 5'd15
`define SK_RING_OFF_W 19

`endif
