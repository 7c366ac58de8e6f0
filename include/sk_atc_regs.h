#ifndef SK_ATC_REGS_H
#define SK_ATC_REGS_H

#include <stdint.h>

/* register offsets */
#define SK_ATC_REG_VERSION        0x000u
#define SK_ATC_REG_STATUS         0x004u
#define SK_ATC_REG_IRQ_ENABLE     0x008u
#define SK_ATC_REG_FAULT_DROPS    0x00Cu
#define SK_ATC_REG_SLOT_LIMIT     0x010u
#define SK_ATC_REG_XLATE_CAP      0x014u
#define SK_ATC_REG_XLATE_TIMEOUT  0x018u
#define SK_ATC_REG_PRQ_TIMEOUT    0x01Cu
#define SK_ATC_REG_FAULT_REC0     0x020u
#define SK_ATC_REG_FAULT_REC1     0x024u
#define SK_ATC_REG_FAULT_REC2     0x028u
#define SK_ATC_REG_FAULT_REC3     0x02Cu
#define SK_ATC_REG_FAULT_POP      0x030u
#define SK_ATC_REG_PRI_STOPPED_LO 0x040u
#define SK_ATC_REG_PRI_STOPPED_HI 0x044u
#define SK_ATC_REG_FUNC_CFG(f)    (0x400u + 4u * ((uint32_t)(f) & 0x3Fu))

#define SK_ATC_VERSION_VALUE 0x00010000u
#define SK_ATC_FUNCS         64u

/* STATUS */
#define SK_ATC_STATUS_OVERFLOW       (1u << 0)
#define SK_ATC_STATUS_FAULT_PENDING  (1u << 1)
#define SK_ATC_STATUS_INV_BUSY       (1u << 2)
#define SK_ATC_STATUS_FAULT_COUNT(s) (((s) >> 8) & 0x1Fu)

/* IRQ_ENABLE */
#define SK_ATC_IRQ_FAULT    (1u << 0)
#define SK_ATC_IRQ_OVERFLOW (1u << 1)
#define SK_ATC_IRQ_ALL      0x3u

/* limits and timeouts, with their reset values */
#define SK_ATC_SLOT_LIMIT_MASK     0x7Fu
#define SK_ATC_SLOT_LIMIT_RESET    16u
#define SK_ATC_XLATE_CAP_MASK      0x3Fu
#define SK_ATC_XLATE_CAP_RESET     8u
#define SK_ATC_XLATE_TIMEOUT_RESET 0x00010000u
#define SK_ATC_PRQ_TIMEOUT_RESET   0x00400000u

/* FUNC_CFG */
#define SK_ATC_FUNC_ATS_EN       (1u << 0)
#define SK_ATC_FUNC_PRI_EN       (1u << 1)
#define SK_ATC_FUNC_PRQ_ALLOC(n) (((uint32_t)(n) & 0x3Fu) << 8)
#define SK_ATC_FUNC_PRQ_ALLOC_OF(c) (((c) >> 8) & 0x3Fu)
#define SK_ATC_FUNC_PRI_STOPPED  (1u << 16)
#define SK_ATC_FUNC_FLUSH_BUSY   (1u << 17)

/* fault record, as read from FAULT_REC0 to FAULT_REC3 */
typedef struct {
  uint32_t word[4];
} sk_atc_fault_t;

#define SK_ATC_FAULT_CODE(r)        ((r)->word[0] & 0xFFu)
#define SK_ATC_FAULT_REPEAT(r)      (((r)->word[0] >> 8) & 0xFFu)
#define SK_ATC_FAULT_FUNC(r)        (((r)->word[0] >> 16) & 0x3Fu)
#define SK_ATC_FAULT_PASID_VALID(r) (((r)->word[0] >> 22) & 0x1u)
#define SK_ATC_FAULT_WRITE(r)       (((r)->word[0] >> 23) & 0x1u)
#define SK_ATC_FAULT_PRIV(r)        (((r)->word[0] >> 24) & 0x1u)
#define SK_ATC_FAULT_EXEC(r)        (((r)->word[0] >> 25) & 0x1u)
#define SK_ATC_FAULT_VALID(r)       (((r)->word[0] >> 31) & 0x1u)
#define SK_ATC_FAULT_PASID(r)       ((r)->word[1] & 0xFFFFFu)
#define SK_ATC_FAULT_TAG(r)         ((r)->word[2] & 0x3FFu)
/* page address of the request, bits 63:12 of its address */
#define SK_ATC_FAULT_PAGE(r) \
  ((((uint64_t)(r)->word[3]) << 20) | ((uint64_t)((r)->word[2] >> 12)))

/* fault codes */
#define SK_ATC_CODE_XLATE_UR        1u
#define SK_ATC_CODE_XLATE_CA        2u
#define SK_ATC_CODE_XLATE_CT        3u
#define SK_ATC_CODE_XLATE_MALFORMED 4u
#define SK_ATC_CODE_XLATE_TIMEOUT   5u
#define SK_ATC_CODE_PERMISSION      6u
#define SK_ATC_CODE_PRQ_INVALID     7u
#define SK_ATC_CODE_PRQ_FAILURE     8u
#define SK_ATC_CODE_PRQ_TIMEOUT     9u
#define SK_ATC_CODE_PRI_STOPPED     10u
#define SK_ATC_CODE_CPL_UNEXPECTED  11u
#define SK_ATC_CODE_PRG_UNEXPECTED  12u

#endif
