#ifndef SK_IRM_REGS_H
#define SK_IRM_REGS_H

#include <stdint.h>

/* register offsets */
#define SK_IRM_REG_VERSION        0x000u
#define SK_IRM_REG_CTRL           0x004u
#define SK_IRM_REG_STATUS         0x008u
#define SK_IRM_REG_IRQ_STATUS     0x00Cu
#define SK_IRM_REG_IRQ_ENABLE     0x010u
#define SK_IRM_REG_MSG_DEST       0x014u
#define SK_IRM_REG_MSG_VECTOR     0x018u
#define SK_IRM_REG_TABLE_BASE_LO  0x020u
#define SK_IRM_REG_TABLE_BASE_HI  0x024u
#define SK_IRM_REG_TABLE_SIZE     0x028u
#define SK_IRM_REG_CMD_BASE_LO    0x030u
#define SK_IRM_REG_CMD_BASE_HI    0x034u
#define SK_IRM_REG_CMD_SIZE       0x038u
#define SK_IRM_REG_CMD_HEAD       0x03Cu
#define SK_IRM_REG_CMD_TAIL       0x040u
#define SK_IRM_REG_LOG_BASE_LO    0x050u
#define SK_IRM_REG_LOG_BASE_HI    0x054u
#define SK_IRM_REG_LOG_SIZE       0x058u
#define SK_IRM_REG_LOG_HEAD       0x05Cu
#define SK_IRM_REG_LOG_TAIL       0x060u
#define SK_IRM_REG_LOG_DROPS      0x064u
#define SK_IRM_REG_CONTAIN_CTRL   0x070u
#define SK_IRM_REG_CONTAIN_STATUS 0x074u
#define SK_IRM_REG_CONTAIN_DROPS  0x078u

#define SK_IRM_VERSION_VALUE 0x00010000u

/* CTRL */
#define SK_IRM_CTRL_CMD_EN      (1u << 0)
#define SK_IRM_CTRL_LOG_EN      (1u << 1)
#define SK_IRM_CTRL_COMPAT_PASS (1u << 2)
#define SK_IRM_CTRL_MSG_EN      (1u << 3)

/* STATUS */
#define SK_IRM_STATUS_CMD_HALTED     (1u << 0)
#define SK_IRM_STATUS_LOG_OVERFLOW   (1u << 1)
#define SK_IRM_STATUS_LOG_ERROR      (1u << 2)
#define SK_IRM_STATUS_AXI_UNEXPECTED (1u << 3)
#define SK_IRM_STATUS_CONTAIN_FULL   (1u << 4)
#define SK_IRM_STATUS_CMD_BUSY       (1u << 5)

/* IRQ_STATUS and IRQ_ENABLE */
#define SK_IRM_IRQ_FAULT    (1u << 0)
#define SK_IRM_IRQ_OVERFLOW (1u << 1)
#define SK_IRM_IRQ_CWAIT    (1u << 2)
#define SK_IRM_IRQ_HALTED   (1u << 3)
#define SK_IRM_IRQ_CONTAIN  (1u << 4)
#define SK_IRM_IRQ_ALL      0x1Fu

/* MSG_VECTOR */
#define SK_IRM_MSG_VECTOR(v)    ((uint32_t)(v) & 0xFFu)
#define SK_IRM_MSG_KIND(k)      (((uint32_t)(k) & 0x3u) << 8)

/* base registers hold address bits 31:12 in LO and 51:32 in HI */
#define SK_IRM_BASE_LO_MASK 0xFFFFF000u
#define SK_IRM_BASE_HI_MASK 0x000FFFFFu
#define SK_IRM_INDEX_MASK   0x00007FFFu

/* CONTAIN_CTRL and CONTAIN_STATUS */
#define SK_IRM_CONTAIN_THRESHOLD(t) ((uint32_t)(t) & 0xFFu)
#define SK_IRM_CONTAIN_WINDOW(w)    (((uint32_t)(w) & 0xFFFFFFu) << 8)
#define SK_IRM_CONTAIN_LAST_RID(s)  ((s) & 0xFFFFu)
#define SK_IRM_CONTAIN_LAST_VALID   (1u << 16)
#define SK_IRM_CONTAIN_COUNT(s)     (((s) >> 24) & 0x3Fu)

/* delivery kinds */
#define SK_IRM_KIND_FIXED  0u
#define SK_IRM_KIND_LOWEST 1u
#define SK_IRM_KIND_NMI    2u

/* MSI address, remappable and compatibility formats */
#define SK_IRM_MSI_REMAP        (1u << 2)
#define SK_IRM_MSI_SHV          (1u << 3)
#define SK_IRM_MSI_HANDLE(h)    (((uint32_t)(h) & 0xFFFFu) << 4)
#define SK_IRM_MSI_COMPAT_DEST(d) (((uint32_t)(d) & 0xFFu) << 12)
#define SK_IRM_COMPAT_FIXED     0u
#define SK_IRM_COMPAT_LOWEST    1u
#define SK_IRM_COMPAT_NMI       4u

/* table entry, as two 64-bit words */
typedef struct {
  uint64_t lo;
  uint64_t hi;
} sk_irm_entry_t;

#define SK_IRM_ENTRY_P          (1ull << 0)
#define SK_IRM_ENTRY_POSTED     (1ull << 1)
#define SK_IRM_ENTRY_SQ(q)      (((uint64_t)(q) & 0x3u) << 2)
#define SK_IRM_SQ_EXACT         0u
#define SK_IRM_SQ_FUNCTION      1u
#define SK_IRM_SQ_BUS           2u
#define SK_IRM_ENTRY_SID(r)     (((uint64_t)(r) & 0xFFFFu) << 16)
#define SK_IRM_ENTRY_VECTOR(v)  (((uint64_t)(v) & 0xFFu) << 32)
#define SK_IRM_ENTRY_KIND(k)    (((uint64_t)(k) & 0x3u) << 40)
#define SK_IRM_ENTRY_URGENT     (1ull << 40)
/* hi word: destination of a remapped entry, descriptor address of a posted one */
#define SK_IRM_ENTRY_DEST(d)    ((uint64_t)(uint32_t)(d))
#define SK_IRM_ENTRY_PDA(a)     ((uint64_t)(a) & 0x000FFFFFFFFFFFC0ull)

/* posted-interrupt descriptor, 64 bytes */
typedef struct {
  uint64_t pending[4];
  uint64_t control;
  uint64_t reserved[3];
} sk_irm_desc_t;

#define SK_IRM_DESC_ON         (1ull << 0)
#define SK_IRM_DESC_SN         (1ull << 1)
#define SK_IRM_DESC_NV(v)      (((uint64_t)(v) & 0xFFu) << 8)
#define SK_IRM_DESC_NDST(d)    (((uint64_t)(uint32_t)(d)) << 32)

/* commands, as two 64-bit words */
typedef struct {
  uint64_t lo;
  uint64_t hi;
} sk_irm_cmd_t;

#define SK_IRM_OPC_INV_ENTRIES     1u
#define SK_IRM_OPC_INV_ALL         2u
#define SK_IRM_OPC_RELEASE_DEVICE  3u
#define SK_IRM_OPC_COMPLETION_WAIT 4u
#define SK_IRM_CMD_COUNT(c)        (((uint64_t)(c) & 0x1Fu) << 8)
#define SK_IRM_CMD_HANDLE(h)       (((uint64_t)(h) & 0xFFFFu) << 16)
#define SK_IRM_CMD_RID(r)          (((uint64_t)(r) & 0xFFFFu) << 16)
#define SK_IRM_CMD_CW_STORE        (1ull << 4)
#define SK_IRM_CMD_CW_IRQ          (1ull << 5)
#define SK_IRM_CMD_CW_DATA(d)      (((uint64_t)(uint32_t)(d)) << 32)
/* hi word: store address of a completion wait */
#define SK_IRM_CMD_CW_ADDR(a)      ((uint64_t)(a) & 0x000FFFFFFFFFFFFCull)

/* fault records, as two 64-bit words */
typedef struct {
  uint64_t lo;
  uint64_t info;
} sk_irm_fault_t;

#define SK_IRM_FAULT_CODE(f)   ((uint32_t)((f)->lo & 0xFFu))
#define SK_IRM_FAULT_REPEAT(f) ((uint32_t)(((f)->lo >> 8) & 0xFFu))
#define SK_IRM_FAULT_RID(f)    ((uint32_t)(((f)->lo >> 16) & 0xFFFFu))
#define SK_IRM_FAULT_HANDLE(f) ((uint32_t)(((f)->lo >> 32) & 0xFFFFu))

#define SK_IRM_CODE_INVALID_MSI    1u
#define SK_IRM_CODE_COMPAT_BLOCKED 2u
#define SK_IRM_CODE_HANDLE_RANGE   3u
#define SK_IRM_CODE_NOT_PRESENT    4u
#define SK_IRM_CODE_RESERVED       5u
#define SK_IRM_CODE_SOURCE         6u
#define SK_IRM_CODE_TABLE_READ     7u
#define SK_IRM_CODE_DESC_ACCESS    8u
#define SK_IRM_CODE_CONTAINED      9u
#define SK_IRM_CODE_ILLEGAL_CMD    10u
#define SK_IRM_CODE_CMD_READ       11u
#define SK_IRM_CODE_CMD_WRITE      12u

#endif
