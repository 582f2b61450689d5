/* =============================================================================
 * kh_hnf_regs.h  Kashan-HNF APB register map
 * ============================================================================= */

#ifndef KH_HNF_REGS_H
#define KH_HNF_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Offsets and access types
 * ----------------------------------------------------------------------------- */

/* An unmapped or misaligned offset completes with PSLVERR, reads 0 and writes
 * nothing. W1C bits clear when written 1 in a lane whose strobe is set. A WC
 * register clears on any write with a strobe set. */

#define KH_ID                   0x000u          /* RO */
#define KH_QOS_CTRL             0x004u          /* RW */
#define KH_SF_WAY_CTRL          0x008u          /* RW */
#define KH_SF_WAY_THR8          0x00Cu          /* RW */
#define KH_SF_WAY_THR4          0x010u          /* RW */
#define KH_AMO_BASE_LO(r)       (0x040u + 16u * (r))  /* RW */
#define KH_AMO_BASE_HI(r)       (0x044u + 16u * (r))  /* RW */
#define KH_AMO_MASK_LO(r)       (0x048u + 16u * (r))  /* RW */
#define KH_AMO_MASK_HI(r)       (0x04Cu + 16u * (r))  /* RW */
#define KH_AMO_REGIONS          4u

#define KH_OCC_STATUS           0x100u          /* RO */
#define KH_SF_STATUS            0x104u          /* RO */
#define KH_RN_RX_LINK           0x108u          /* RO */
#define KH_RN_TX_LINK           0x10Cu          /* RO */
#define KH_SN_LINK              0x110u          /* RO */
#define KH_COH_STATUS           0x114u          /* RO */
#define KH_PWR_STATUS           0x118u          /* RO */
#define KH_SF_DAMAGED           0x11Cu          /* RO */

#define KH_ERR_FIRST            0x200u          /* W1C */
#define KH_ERR_ADDR_LO          0x204u          /* RO */
#define KH_ERR_ADDR_HI          0x208u          /* RO */
#define KH_ERR_COUNT(k)         (0x240u + 4u * (k))  /* WC */
#define KH_ERR_KINDS            10u

#define KH_CNT_CTRL             0x300u          /* RW */
#define KH_CNT_CYCLES           0x304u          /* RO */
#define KH_CNT_REQ              0x308u          /* RO */
#define KH_CNT_RETRY            0x30Cu          /* RO */
#define KH_CNT_SNP              0x310u          /* RO */
#define KH_CNT_SF_CE            0x314u          /* RO */
#define KH_CNT_WAY_CHANGE       0x318u          /* RO */
#define KH_CNT_CG_TRK           0x31Cu          /* RO */
#define KH_CNT_CG_BUF           0x320u          /* RO */
#define KH_CNT_CG_PIPE          0x324u          /* RO */
#define KH_CNT_COUNTERS         9u

#define KH_IRQ_STATUS           0x400u          /* W1C */
#define KH_IRQ_ENABLE           0x404u          /* RW */

/* -----------------------------------------------------------------------------
 * Reset values
 * ----------------------------------------------------------------------------- */

#ifdef KH_CFG_REDUCED
#define KH_ID_RESET             0x480C2010u
#define KH_SF_WAY_THR8_RESET    0x06000400u
#define KH_SF_WAY_THR4_RESET    0x03000200u
#else
#define KH_ID_RESET             0x480F2040u
#define KH_SF_WAY_THR8_RESET    0x30002000u
#define KH_SF_WAY_THR4_RESET    0x18001000u
#endif
#define KH_QOS_CTRL_RESET       0x00040408u
#define KH_SF_WAY_CTRL_RESET    0x00000000u
#define KH_CNT_CTRL_RESET       0x00000001u
#define KH_IRQ_ENABLE_RESET     0x0000000Au

/* -----------------------------------------------------------------------------
 * Writable bits of the RW registers; every other bit reads 0
 * ----------------------------------------------------------------------------- */

#define KH_QOS_CTRL_WMASK       0x000F7F0Fu
#define KH_SF_WAY_CTRL_WMASK    0x00000113u
#define KH_SF_WAY_THR_WMASK     0xFFFFFFFFu
#define KH_AMO_BASE_HI_WMASK    0xC0000FFFu
#define KH_AMO_MASK_HI_WMASK    0x00000FFFu
#define KH_CNT_CTRL_WMASK       0x00000001u
#define KH_IRQ_ENABLE_WMASK     0x0000001Fu

/* -----------------------------------------------------------------------------
 * Fields
 * ----------------------------------------------------------------------------- */

#define KH_FIELD(v, shift, mask)    (((uint32_t)(v) >> (shift)) & (mask))

/* ID */
#define KH_ID_NUM_TRK_SHIFT         0
#define KH_ID_NUM_TRK_MASK          0xFFu
#define KH_ID_NUM_DBUF_SHIFT        8
#define KH_ID_NUM_DBUF_MASK         0xFFu
#define KH_ID_SF_LOG2_SHIFT         16
#define KH_ID_SF_LOG2_MASK          0xFFu
#define KH_ID_NUM_RNF_SHIFT         24
#define KH_ID_NUM_RNF_MASK          0xFu
#define KH_ID_NUM_RNI_SHIFT         28
#define KH_ID_NUM_RNI_MASK          0xFu

/* QOS_CTRL */
#define KH_QOS_HIGH_MIN_SHIFT       0
#define KH_QOS_HIGH_MIN_MASK        0xFu
#define KH_QOS_HIGH_RESERVE_SHIFT   8
#define KH_QOS_HIGH_RESERVE_MASK    0x7Fu
#define KH_QOS_LOW_PERIOD_SHIFT     16
#define KH_QOS_LOW_PERIOD_MASK      0xFu

/* SF_WAY_CTRL */
#define KH_SF_WAYS_SHIFT            0
#define KH_SF_WAYS_MASK             0x3u
#define KH_SF_WAYS_16               0u
#define KH_SF_WAYS_8                1u
#define KH_SF_WAYS_4                2u
#define KH_SF_WAY_AUTO              (1u << 4)
#define KH_SF_WAY_OFF_SELECT        (1u << 8)

/* SF_WAY_THR8 and SF_WAY_THR4 */
#define KH_SF_THR_LOW_SHIFT         0
#define KH_SF_THR_HIGH_SHIFT        16
#define KH_SF_THR_MASK              0xFFFFu

/* AMO_BASE_HI, AMO_MASK_HI; the LO registers hold address bits [31:12] */
#define KH_AMO_LO_MASK              0xFFFFF000u
#define KH_AMO_HI_ADDR_MASK         0x00000FFFu
#define KH_AMO_FAR                  (1u << 30)
#define KH_AMO_ENABLE               (1u << 31)

/* OCC_STATUS */
#define KH_OCC_TRK_USED_SHIFT       0
#define KH_OCC_TRK_USED_MASK        0xFFu
#define KH_OCC_VB_USED_SHIFT        8
#define KH_OCC_VB_USED_MASK         0x1Fu
#define KH_OCC_DBUF_USED_SHIFT      16
#define KH_OCC_DBUF_USED_MASK       0x3Fu

/* SF_STATUS */
#define KH_SF_OCCUPANCY_SHIFT       0
#define KH_SF_OCCUPANCY_MASK        0xFFFFu
#define KH_SF_STATUS_WAYS_SHIFT     16
#define KH_SF_STATUS_WAYS_MASK      0x3u
#define KH_SF_WAY_BUSY              (1u << 18)
#define KH_SF_READY                 (1u << 19)
#define KH_SF_SWEEP_BUSY            (1u << 20)

/* RN_RX_LINK, RN_TX_LINK: port n at bits [2n+1:2n] */
#define KH_RN_LINK_SHIFT(n)         (2u * (n))
#define KH_LINK_MASK                0x3u
#define KH_LINK_STOP                0u
#define KH_LINK_ACTIVATE            1u
#define KH_LINK_RUN                 2u
#define KH_LINK_DEACTIVATE          3u

/* SN_LINK */
#define KH_SN_RX_LINK_SHIFT(k)      (2u * (k))
#define KH_SN_TX_LINK_SHIFT(k)      (4u + 2u * (k))

/* COH_STATUS */
#define KH_COH_SYSCOACK_SHIFT       0
#define KH_COH_DISCONNECTING_SHIFT  8
#define KH_COH_SNP_PENDING_SHIFT    16
#define KH_COH_RNF_MASK             0xFFu

/* PWR_STATUS */
#define KH_PWR_MACRO_SHIFT(m)       (2u * (m))
#define KH_PWR_MACRO_MASK           0x3u
#define KH_PWR_MACRO_ON             0u
#define KH_PWR_MACRO_RETENTION      1u
#define KH_PWR_MACRO_OFF            2u
#define KH_PWR_QSTATE_SHIFT         8
#define KH_PWR_QSTATE_MASK          0x3u
#define KH_QSTATE_RUNNING           0u
#define KH_QSTATE_CHANGING          1u
#define KH_QSTATE_QUIESCED          2u
#define KH_QSTATE_DENIED            3u

/* SF_DAMAGED: bank b at bits [4b+3:4b] */
#define KH_SF_DAMAGED_USED_SHIFT(b) (4u * (b))
#define KH_SF_DAMAGED_USED_MASK     0x7u
#define KH_SF_DAMAGED_BANK(b)       (1u << (4u * (b) + 3u))

/* ERR_FIRST, ERR_ADDR_HI; ERR_COUNT saturates at 0xFFFFFFFF */
#define KH_ERR_KIND_SHIFT           0
#define KH_ERR_KIND_MASK            0xFu
#define KH_ERR_PORT_SHIFT           4
#define KH_ERR_PORT_MASK            0x1Fu
#define KH_ERR_VALID                (1u << 31)
#define KH_ERR_ADDR_HI_MASK         0x00000FFFu

/* Error kinds */
#define KH_ERR_SF_CORRECTED         0u
#define KH_ERR_SF_UNCORRECTED       1u
#define KH_ERR_NO_CREDIT            2u
#define KH_ERR_SRC_ID               3u
#define KH_ERR_BAD_REQ              4u
#define KH_ERR_NO_PCRD              5u
#define KH_ERR_NO_COMP_ACK          6u
#define KH_ERR_STRAY_RSP            7u
#define KH_ERR_STRAY_DAT            8u
#define KH_ERR_SN_RESP              9u

/* CNT_CTRL */
#define KH_CNT_ENABLE               (1u << 0)
#define KH_CNT_CLEAR                (1u << 1)   /* write only, reads 0 */

/* IRQ_STATUS and IRQ_ENABLE */
#define KH_IRQ_MASK                 0x1Fu
#define KH_IRQ_SF_CORR              (1u << 0)
#define KH_IRQ_SF_UNCORR            (1u << 1)
#define KH_IRQ_PROTOCOL             (1u << 2)
#define KH_IRQ_SN_RESP_ERR          (1u << 3)
#define KH_IRQ_WAY_DONE             (1u << 4)

#endif
