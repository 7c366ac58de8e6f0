#ifndef SK_IOMMU_REGS_H
#define SK_IOMMU_REGS_H

#include <stdint.h>

/* register offsets */
#define SK_REG_ID             0x000u
#define SK_REG_VERSION        0x004u
#define SK_REG_CTRL           0x008u
#define SK_REG_STATUS         0x00Cu
#define SK_REG_IRQ_STATUS     0x010u
#define SK_REG_IRQ_ENABLE     0x014u
#define SK_REG_DT_BASE_LO     0x020u
#define SK_REG_DT_BASE_HI     0x024u
#define SK_REG_DT_SIZE        0x028u
#define SK_REG_CMD_BASE_LO    0x030u
#define SK_REG_CMD_BASE_HI    0x034u
#define SK_REG_CMD_SIZE       0x038u
#define SK_REG_CMD_HEAD       0x03Cu
#define SK_REG_CMD_TAIL       0x040u
#define SK_REG_EVT_BASE_LO    0x050u
#define SK_REG_EVT_BASE_HI    0x054u
#define SK_REG_EVT_SIZE       0x058u
#define SK_REG_EVT_HEAD       0x05Cu
#define SK_REG_EVT_TAIL       0x060u
#define SK_REG_DROP_COUNT     0x064u
#define SK_REG_CW_STATUS      0x070u
#define SK_REG_ATS_TIMEOUT    0x074u
#define SK_REG_CONTAIN_THRESH 0x078u
#define SK_REG_CONTAIN_LAST   0x07Cu
#define SK_REG_MSI_ADDR_LO    0x080u
#define SK_REG_MSI_ADDR_HI    0x084u
#define SK_REG_MSI_DATA       0x088u

/* identification */
#define SK_ID_VALUE      0x534B494Fu
#define SK_VERSION_VALUE 0x00010000u

/* CTRL */
#define SK_CTRL_TE     (1u << 0)
#define SK_CTRL_CMD_EN (1u << 1)
#define SK_CTRL_EVT_EN (1u << 2)
#define SK_CTRL_MSI_EN (1u << 3)

/* STATUS */
#define SK_STATUS_CMD_HALTED   (1u << 0)
#define SK_STATUS_EVT_OVERFLOW (1u << 1)
#define SK_STATUS_EVT_ERROR    (1u << 2)
#define SK_STATUS_CMD_BUSY     (1u << 3)
#define SK_STATUS_AXI_UNEXPECTED (1u << 4)

/* IRQ_STATUS and IRQ_ENABLE */
#define SK_IRQ_EVENT    (1u << 0)
#define SK_IRQ_OVERFLOW (1u << 1)
#define SK_IRQ_CWAIT    (1u << 2)
#define SK_IRQ_HALTED   (1u << 3)
#define SK_IRQ_ALL      0xFu

/* base registers hold address bits 31:12 in LO and 51:32 in HI */
#define SK_BASE_LO_MASK 0xFFFFF000u
#define SK_BASE_HI_MASK 0x000FFFFFu
#define SK_BASE_LO(addr) ((uint32_t)(addr) & SK_BASE_LO_MASK)
#define SK_BASE_HI(addr) ((uint32_t)((uint64_t)(addr) >> 32) & SK_BASE_HI_MASK)

/* DT_SIZE */
#define SK_DT_SIZE_MASK 0x0001FFFFu
#define SK_DT_SIZE_MAX  65536u

/* ring sizes as log2 of 16-byte entries */
#define SK_RING_SIZE_MASK 0x1Fu
#define SK_RING_LOG_MIN   4u
#define SK_RING_LOG_MAX   15u
#define SK_RING_ENTRY     16u
#define SK_RING_BYTES(log2_entries) (SK_RING_ENTRY << (log2_entries))

/* head and tail byte offsets */
#define SK_RING_OFF_MASK 0x0007FFF0u

/* CONTAIN_THRESH and CONTAIN_LAST */
#define SK_CONTAIN_THRESH_MASK 0xFFu
#define SK_CONTAIN_THRESH_RESET 16u
#define SK_CONTAIN_LAST_RID_MASK 0xFFFFu
#define SK_CONTAIN_LAST_VALID    (1u << 31)

/* ATS_TIMEOUT */
#define SK_ATS_TIMEOUT_RESET 0x00010000u

/* MSI address holds bits 31:2 in LO and 51:32 in HI */
#define SK_MSI_ADDR_LO_MASK 0xFFFFFFFCu
#define SK_MSI_ADDR_HI_MASK 0x000FFFFFu

/* device entry, 256 bits as four 64-bit words */
#define SK_DTE_BYTES 32u
#define SK_DTE_V           (UINT64_C(1) << 0)
#define SK_DTE_MODE_SHIFT  1
#define SK_DTE_MODE_MASK   (UINT64_C(0x7) << SK_DTE_MODE_SHIFT)
#define SK_DTE_R           (UINT64_C(1) << 4)
#define SK_DTE_W           (UINT64_C(1) << 5)
#define SK_DTE_ATS         (UINT64_C(1) << 6)
#define SK_DTE_DOMAIN_SHIFT 16
#define SK_DTE_DOMAIN_MASK (UINT64_C(0xFFFF) << SK_DTE_DOMAIN_SHIFT)
#define SK_DTE_S2_DEPTH_SHIFT 32
#define SK_DTE_S2_DEPTH_MASK (UINT64_C(0x7) << SK_DTE_S2_DEPTH_SHIFT)
#define SK_DTE_PT_SIZE_SHIFT 40
#define SK_DTE_PT_SIZE_MASK (UINT64_C(0x1F) << SK_DTE_PT_SIZE_SHIFT)
#define SK_DTE_PT_SIZE_MAX 20u
/* word 1 holds the stage-2 root and word 2 the PASID table, both as address bits 51:12 */
#define SK_DTE_ADDR_MASK   UINT64_C(0x000FFFFFFFFFF000)
#define SK_DTE_RSVD0_MASK  UINT64_C(0xFFFFE0F80000FF80)
#define SK_DTE_RSVD1_MASK  UINT64_C(0xFFF0000000000FFF)
#define SK_DTE_RSVD2_MASK  UINT64_C(0xFFF0000000000FFF)
#define SK_DTE_RSVD3_MASK  UINT64_C(0xFFFFFFFFFFFFFFFF)

#define SK_MODE_BLOCKED 0u
#define SK_MODE_PASS    1u
#define SK_MODE_S2      2u
#define SK_MODE_S1      3u
#define SK_MODE_NESTED  4u

/* PASID-table entry, 128 bits as two 64-bit words */
#define SK_PASID_ENTRY_BYTES 16u
#define SK_PASID_V             (UINT64_C(1) << 0)
#define SK_PASID_DEPTH_SHIFT   1
#define SK_PASID_DEPTH_MASK    (UINT64_C(0x7) << SK_PASID_DEPTH_SHIFT)
#define SK_PASID_ROOT_MASK     UINT64_C(0x000FFFFFFFFFF000)
#define SK_PASID_RSVD0_MASK    UINT64_C(0xFFF0000000000FF0)
#define SK_PASID_RSVD1_MASK    UINT64_C(0xFFFFFFFFFFFFFFFF)

/* page-table entry, both stages and every level */
#define SK_PTE_P          (UINT64_C(1) << 0)
#define SK_PTE_R          (UINT64_C(1) << 1)
#define SK_PTE_W          (UINT64_C(1) << 2)
#define SK_PTE_NL_SHIFT   9
#define SK_PTE_NL_MASK    (UINT64_C(0x7) << SK_PTE_NL_SHIFT)
#define SK_PTE_ADDR_MASK  UINT64_C(0x000FFFFFFFFFF000)
#define SK_PTE_RSVD_MASK  UINT64_C(0xFFF00000000001F8)
#define SK_LEVEL_MAX      6u
#define SK_LEAF_LEVEL_MAX 4u
#define SK_LEVEL_SHIFT(level) (12u + 9u * ((level) - 1u))

/* page sizes as log2 of bytes */
#define SK_PAGE_4K   12u
#define SK_PAGE_2M   21u
#define SK_PAGE_1G   30u
#define SK_PAGE_512G 39u

/* commands, 16 bytes as two 64-bit words */
#define SK_CMD_BYTES 16u
#define SK_CMD_OPCODE_MASK UINT64_C(0xF)
#define SK_OPC_INV_DEVICE      1u
#define SK_OPC_INV_PAGES       2u
#define SK_OPC_INV_IOTLB       3u
#define SK_OPC_COMPLETION_WAIT 4u

/* word 0 */
#define SK_CMD_STAGE2      (UINT64_C(1) << 4)
#define SK_CMD_ALL_PASID   (UINT64_C(1) << 5)
#define SK_CMD_ALL_ADDR    (UINT64_C(1) << 6)
#define SK_CMD_PASID_V     (UINT64_C(1) << 7)
#define SK_CMD_RID_SHIFT   16
#define SK_CMD_RID_MASK    (UINT64_C(0xFFFF) << SK_CMD_RID_SHIFT)
#define SK_CMD_DOMAIN_SHIFT 16
#define SK_CMD_DOMAIN_MASK (UINT64_C(0xFFFF) << SK_CMD_DOMAIN_SHIFT)
#define SK_CMD_PASID_SHIFT 32
#define SK_CMD_PASID_MASK  (UINT64_C(0xFFFFF) << SK_CMD_PASID_SHIFT)

/* word 1, range of invalidate pages and invalidate IOTLB pages */
#define SK_CMD_SIZE_SHIFT  0
#define SK_CMD_SIZE_MASK   UINT64_C(0x3F)
#define SK_CMD_SIZE_MIN    12u
#define SK_CMD_PAGE_SHIFT  12
#define SK_CMD_PAGE_MASK   UINT64_C(0xFFFFFFFFFFFFF000)

/* completion wait: STORE and IRQ in word 0, data in word 0, address in word 1 */
#define SK_CMD_CW_STORE      (UINT64_C(1) << 4)
#define SK_CMD_CW_IRQ        (UINT64_C(1) << 5)
#define SK_CMD_CW_DATA_SHIFT 32
#define SK_CMD_CW_DATA_MASK  (UINT64_C(0xFFFFFFFF) << SK_CMD_CW_DATA_SHIFT)
#define SK_CMD_CW_ADDR_SHIFT 0
#define SK_CMD_CW_ADDR_MASK  UINT64_C(0x000FFFFFFFFFFFFC)

/* events, 16 bytes as two 64-bit words; word 1 is the address */
#define SK_EVT_BYTES 16u
#define SK_EVT_TYPE_MASK    UINT64_C(0xF)
#define SK_EVT_REASON_SHIFT 8
#define SK_EVT_REASON_MASK  (UINT64_C(0xFF) << SK_EVT_REASON_SHIFT)
#define SK_EVT_RID_SHIFT    16
#define SK_EVT_RID_MASK     (UINT64_C(0xFFFF) << SK_EVT_RID_SHIFT)
#define SK_EVT_PASID_SHIFT  32
#define SK_EVT_PASID_MASK   (UINT64_C(0xFFFFF) << SK_EVT_PASID_SHIFT)
#define SK_EVT_PASID_V      (UINT64_C(1) << 52)
#define SK_EVT_WRITE        (UINT64_C(1) << 53)
#define SK_EVT_COUNT_SHIFT  56
#define SK_EVT_COUNT_MASK   (UINT64_C(0xFF) << SK_EVT_COUNT_SHIFT)

#define SK_EVT_INVALID_DEVICE_ENTRY   1u
#define SK_EVT_IO_PAGE_FAULT          2u
#define SK_EVT_DEV_TABLE_HW_ERROR     3u
#define SK_EVT_PAGE_TABLE_HW_ERROR    4u
#define SK_EVT_INVALID_DEVICE_REQUEST 5u
#define SK_EVT_COMMAND_HW_ERROR       6u
#define SK_EVT_ILLEGAL_COMMAND        7u
#define SK_EVT_IOTLB_INV_TIMEOUT      8u

/* I/O page fault reasons, with SK_PF_STAGE2 added for stage-2 faults */
#define SK_PF_STAGE2             0x10u
#define SK_PF_NOT_PRESENT        0x01u
#define SK_PF_RESERVED           0x02u
#define SK_PF_NEXT_LEVEL         0x03u
#define SK_PF_SKIPPED_BITS       0x04u
#define SK_PF_HIGH_BITS          0x05u
#define SK_PF_LEAF_LEVEL         0x06u
#define SK_PF_TABLE_NOT_READABLE 0x07u
#define SK_PF_ACCESS             0x08u
#define SK_PF_CONTAINED          0x09u
#define SK_PF_BLOCKED            0x0Au

/* invalid device entry reasons */
#define SK_IDE_NOT_VALID       0x01u
#define SK_IDE_RESERVED        0x02u
#define SK_IDE_RID_RANGE       0x03u
#define SK_IDE_PASID_NOT_VALID 0x04u
#define SK_IDE_PASID_RESERVED  0x05u

/* invalid device request reasons */
#define SK_IDR_TRANSLATED_NO_ATS 0x01u
#define SK_IDR_ATS_NO_ATS        0x02u
#define SK_IDR_LENGTH            0x03u
#define SK_IDR_PASID_NO_S1       0x04u
#define SK_IDR_PASID_RANGE       0x05u
#define SK_IDR_KIND              0x06u

/* hardware error reasons carry the AXI response */
#define SK_HW_SLVERR 0x02u
#define SK_HW_DECERR 0x03u

/* illegal command reasons */
#define SK_ILC_OPCODE   0x01u
#define SK_ILC_RESERVED 0x02u
#define SK_ILC_RANGE    0x03u

/* command hardware error reasons */
#define SK_CHE_FETCH 0x01u
#define SK_CHE_STORE 0x02u

#endif
