/* Miskolc-SF register map */

#ifndef MSF_REGS_H
#define MSF_REGS_H

#include <stdint.h>

/* Register offsets from the APB base */
#define MSF_ID                0x0000u
#define MSF_VERSION           0x0004u
#define MSF_BUILD             0x0008u
#define MSF_STATUS            0x000Cu
#define MSF_CTRL              0x0010u
#define MSF_CREDIT_CAP        0x0014u
#define MSF_IDLE_LIMIT        0x0018u
#define MSF_IDLE_RET_TIME     0x001Cu
#define MSF_CREDIT_HOLD_TIME  0x0020u
#define MSF_THRESH_SHIFT      0x0024u
#define MSF_RESYNC_INTERVAL   0x0028u
#define MSF_ALLOC_WEIGHT      0x002Cu
#define MSF_CREDIT_WEIGHT     0x0030u
#define MSF_CREDIT_SHARE      0x0038u
#define MSF_PORT_EN_IN_LO     0x0040u
#define MSF_PORT_EN_IN_HI     0x0044u
#define MSF_PORT_EN_OUT_LO    0x0048u
#define MSF_PORT_EN_OUT_HI    0x004Cu
#define MSF_INT_STATUS        0x0080u
#define MSF_INT_ENABLE        0x0084u
#define MSF_INT_TEST          0x0088u
#define MSF_ERR_FIRST         0x0090u
#define MSF_ERR_COUNT         0x0094u
#define MSF_ERR_CLEAR         0x0098u
#define MSF_STAT_BASE         0x1000u
#define MSF_STAT_LAST         0x2FFCu

/* Fixed values */
#define MSF_ID_VALUE          0x4D534643u
#define MSF_VERSION_VALUE     0x00010000u

/* BUILD fields */
#define MSF_BUILD_N(v)        ((uint32_t)(v) & 0xFFu)
#define MSF_BUILD_K(v)        (((uint32_t)(v) >> 8) & 0xFFu)
#define MSF_BUILD_M(v)        (((uint32_t)(v) >> 16) & 0xFFu)

/* CTRL fields */
#define MSF_CTRL_ENABLE       (1u << 0)

/* Field masks and limits */
#define MSF_CREDIT_CAP_MASK        0xFFu
#define MSF_CREDIT_CAP_MIN         1u
#define MSF_CREDIT_CAP_MAX         128u
#define MSF_IDLE_LIMIT_MASK        0x7Fu
#define MSF_IDLE_RET_TIME_MASK     0xFFFFu
#define MSF_CREDIT_HOLD_TIME_MASK  0xFFFFu
#define MSF_THRESH_SHIFT_MASK      0xFu
#define MSF_RESYNC_INTERVAL_MASK   0xFFu
#define MSF_CREDIT_SHARE_MASK      0xFFu
#define MSF_CREDIT_SHARE_RESET     8u   /* 0 turns the source share off */

/* Class weights for classes 1 to 3 in ALLOC_WEIGHT and CREDIT_WEIGHT */
#define MSF_WEIGHT(cls, w)    (((uint32_t)(w) & 0xFFu) << (8u * ((uint32_t)(cls) - 1u)))
#define MSF_WEIGHT_GET(v, cls) (((uint32_t)(v) >> (8u * ((uint32_t)(cls) - 1u))) & 0xFFu)

/* STATUS fields */
#define MSF_STATUS_INIT_DONE  (1u << 0)

/* Interrupt bits of INT_STATUS, INT_ENABLE and INT_TEST */
#define MSF_INT_ECC_UNCORR    (1u << 0)
#define MSF_INT_HDR_DROP      (1u << 1)
#define MSF_INT_Q_MISMATCH    (1u << 2)
#define MSF_INT_PLANE_ERR     (1u << 3)
#define MSF_INT_SEQ_GAP       (1u << 4)
#define MSF_INT_SEQ_REPEAT    (1u << 5)
#define MSF_INT_FATAL         (1u << 6)
#define MSF_INT_RX_DROP       (1u << 7)
#define MSF_INT_CONG_DROP     (1u << 8)
#define MSF_INT_ALL           0x1FFu

/* ERR_FIRST fields */
#define MSF_ERR_FIRST_VALID(v) ((uint32_t)(v) & 1u)
#define MSF_ERR_FIRST_EVENT(v) (((uint32_t)(v) >> 8) & 0x1Fu)
#define MSF_ERR_FIRST_INDEX(v) (((uint32_t)(v) >> 16) & 0x3Fu)

/* ERR_CLEAR fields */
#define MSF_ERR_CLEAR_ALL     (1u << 0)

/* Statistics event numbers */
#define MSF_EV_RX_CELL        0u
#define MSF_EV_BAD_DST        1u
#define MSF_EV_BAD_CLS        2u
#define MSF_EV_MALFORMED      3u
#define MSF_EV_THR_DROP       4u
#define MSF_EV_FULL_DROP      5u
#define MSF_EV_HDR_DROP       6u
#define MSF_EV_Q_MISMATCH     7u
#define MSF_EV_ECC_CORR       8u
#define MSF_EV_ECC_UNCORR     9u
#define MSF_EV_VOID_SENT      10u
#define MSF_EV_PLANE_ERR      11u
#define MSF_EV_FATAL          12u
#define MSF_EV_TX_CELL        16u
#define MSF_EV_SEQ_GAP        17u
#define MSF_EV_SEQ_REPEAT     18u
#define MSF_EV_ERR_MARKED     19u
#define MSF_EV_EG_HDR_DROP    20u
#define MSF_EV_OM_PLANE_ERR   21u
#define MSF_EV_OM_FATAL       22u
#define MSF_EV_CP_ECC_CORR    24u
#define MSF_EV_CP_ECC_UNCORR  25u
#define MSF_EV_CP_HDR_DROP    26u
#define MSF_EV_OM_ECC_CORR    27u
#define MSF_EV_OM_ECC_UNCORR  28u
#define MSF_EV_OM_HDR_DROP    29u
#define MSF_EV_OM_VOID        30u
#define MSF_EV_OM_Q_MISMATCH  31u
#define MSF_NUM_EVENTS        32u
#define MSF_NUM_INDICES       64u

/* Address of STAT[index][event] */
#define MSF_STAT(index, event) \
  (MSF_STAT_BASE + (((uint32_t)(index) * MSF_NUM_EVENTS + (uint32_t)(event)) << 2))

#endif /* MSF_REGS_H */
