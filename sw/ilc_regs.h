#ifndef ILC_REGS_H
#define ILC_REGS_H

#include <stdint.h>

/* GLOBAL REGISTERS */
#define ILC_ID                    0x0000u
#define ILC_IRQ_STATUS            0x0004u
#define ILC_IRQ_MASK              0x0008u
#define ILC_ERR_STATUS            0x000Cu
#define ILC_DIE_TIMEOUT           0x0010u
#define ILC_DIE_RCV_CAP           0x0014u
#define ILC_CHASE_SHARE           0x0018u
#define ILC_MBX_TIMEOUT           0x001Cu
#define ILC_CHAN_RESET            0x0020u
#define ILC_UCODE_ENTRY           0x0024u
#define ILC_CHAN_STATUS           0x0028u
#define ILC_XOR_SHARE             0x002Cu
#define ILC_XOR_GROUP_BASE        0x0030u
#define ILC_XOR_GROUP(k)          (ILC_XOR_GROUP_BASE + 4u * (uint32_t)(k))
#define ILC_XOR_STATUS            0x0040u
#define ILC_RSV_CAP               0x0044u

#define ILC_ID_VALUE              0x494C4301u

#define ILC_NUM_QUEUES            8u
#define ILC_NUM_CHANNELS          4u
#define ILC_DIES_PER_CHANNEL      8u
#define ILC_NUM_PTYPES            4u
#define ILC_RETRY_ROWS            16u
#define ILC_UCODE_DEPTH           128u
#define ILC_NUM_MBX               4u
#define ILC_NUM_XOR_GROUPS        4u

/* IRQ_STATUS and IRQ_MASK */
#define ILC_IRQ_CPL_SHIFT         0u
#define ILC_IRQ_CPL_MASK          0x000000FFu
#define ILC_IRQ_ERR_SHIFT         8u
#define ILC_IRQ_ERR_MASK          0x0000FF00u
#define ILC_IRQ_MBX_SHIFT         16u
#define ILC_IRQ_MBX_MASK          0x000F0000u
#define ILC_IRQ_ALL_MASK          0x000FFFFFu
#define ILC_IRQ_CPL(q)            (1u << (ILC_IRQ_CPL_SHIFT + (q)))
#define ILC_IRQ_ERR(q)            (1u << (ILC_IRQ_ERR_SHIFT + (q)))
#define ILC_IRQ_MBX(m)            (1u << (ILC_IRQ_MBX_SHIFT + (m)))

/* ERR_STATUS */
#define ILC_ERR_FETCH_SHIFT       0u
#define ILC_ERR_FETCH_MASK        0x000000FFu
#define ILC_ERR_CPL_SHIFT         8u
#define ILC_ERR_CPL_MASK          0x0000FF00u
#define ILC_ERR_MBX_CAP           (1u << 16)
#define ILC_ERR_FETCH(q)          (1u << (ILC_ERR_FETCH_SHIFT + (q)))
#define ILC_ERR_CPL(q)            (1u << (ILC_ERR_CPL_SHIFT + (q)))

/* Reset values and fields of the other global registers */
#define ILC_DIE_TIMEOUT_RESET     0x000FFFFFu
#define ILC_DIE_RCV_CAP_MASK      0x0000001Fu
#define ILC_DIE_RCV_CAP_RESET     8u
#define ILC_RSV_CAP_MASK          0x0000000Fu
#define ILC_RSV_CAP_RESET         8u
#define ILC_RSV_CAP_MIN           1u
#define ILC_RSV_CAP_MAX           11u
#define ILC_CHASE_SHARE_MASK      0x0000001Fu
#define ILC_CHASE_SHARE_RESET     4u
#define ILC_CHASE_SHARE_MAX       16u
#define ILC_MBX_TIMEOUT_RESET     0x00100000u
#define ILC_CHAN_RESET_MASK       0x0000000Fu
#define ILC_CHAN_RESET_BIT(c)     (1u << (c))

/* UCODE_ENTRY */
#define ILC_ENTRY_READ_SHIFT      0u
#define ILC_ENTRY_DOUT_SHIFT      8u
#define ILC_ENTRY_SETOFS_SHIFT    16u
#define ILC_ENTRY_RESET_SHIFT     24u
#define ILC_ENTRY_FIELD_MASK      0x7Fu
#define ILC_UCODE_ENTRY_VALUE(read, dout, setofs, reset)                  \
  ((((uint32_t)(read) & ILC_ENTRY_FIELD_MASK) << ILC_ENTRY_READ_SHIFT) |  \
   (((uint32_t)(dout) & ILC_ENTRY_FIELD_MASK) << ILC_ENTRY_DOUT_SHIFT) |  \
   (((uint32_t)(setofs) & ILC_ENTRY_FIELD_MASK) << ILC_ENTRY_SETOFS_SHIFT) | \
   (((uint32_t)(reset) & ILC_ENTRY_FIELD_MASK) << ILC_ENTRY_RESET_SHIFT))

/* CHAN_STATUS */
#define ILC_CHAN_STATUS_BUSY_SHIFT 0u
#define ILC_CHAN_STATUS_BUSY_MASK  0x0000000Fu
#define ILC_CHAN_STATUS_RST_SHIFT  8u
#define ILC_CHAN_STATUS_RST_MASK   0x00000F00u

/* XOR_SHARE, XOR_GROUP and XOR_STATUS */
#define ILC_XOR_SHARE_MASK        0x0000001Fu
#define ILC_XOR_SHARE_RESET       1u
#define ILC_XOR_SHARE_MAX         16u
#define ILC_XOR_GROUP_DIE(c, d)   (1u << (8u * (uint32_t)(c) + (uint32_t)(d)))

#define ILC_XOR_STATUS_BUSY       (1u << 0)
#define ILC_XOR_STATUS_QUEUE_SHIFT 1u
#define ILC_XOR_STATUS_QUEUE_MASK 0x0000000Eu
#define ILC_XOR_STATUS_DIE_SHIFT  4u
#define ILC_XOR_STATUS_DIE_MASK   0x000001F0u
#define ILC_XOR_STATUS_NUM_SHIFT  12u
#define ILC_XOR_STATUS_NUM_MASK   0x0000F000u
#define ILC_XOR_STATUS_LAST_SHIFT 16u
#define ILC_XOR_STATUS_LAST_MASK  0x000F0000u

#define ILC_XOR_LAST_NONE         0u
#define ILC_XOR_LAST_REBUILT      1u
#define ILC_XOR_LAST_CHECK        2u
#define ILC_XOR_LAST_MEMBER_DECODE 3u
#define ILC_XOR_LAST_MEMBER_TIMEOUT 4u
#define ILC_XOR_LAST_MEMBER_RESET 5u
#define ILC_XOR_LAST_DISCARD      6u
#define ILC_XOR_LAST_SHARE_OFF    7u
#define ILC_XOR_LAST_NO_GROUP     8u

/* QUEUE REGISTERS */
#define ILC_QUEUE_BASE            0x0100u
#define ILC_QUEUE_STRIDE          0x0040u
#define ILC_QUEUE_REG(q, ofs)     (ILC_QUEUE_BASE + ILC_QUEUE_STRIDE * (uint32_t)(q) + (ofs))

#define ILC_SQ_BASE               0x00u
#define ILC_SQ_SIZE               0x04u
#define ILC_SQ_TAIL               0x08u
#define ILC_SQ_HEAD               0x0Cu
#define ILC_CQ_BASE               0x10u
#define ILC_CQ_SIZE               0x14u
#define ILC_CQ_HEAD               0x18u
#define ILC_CQ_TAIL               0x1Cu
#define ILC_Q_CTRL                0x20u
#define ILC_Q_STATE               0x24u
#define ILC_WEIGHT                0x28u
#define ILC_OUT_LIMIT             0x2Cu
#define ILC_SHARED_CAP            0x30u
#define ILC_SOFT_CAP              0x34u
#define ILC_MBX_CAP               0x38u
#define ILC_XOR_COUNT             0x3Cu

#define ILC_RING_BASE_MASK        0xFFFFFFE0u
#define ILC_RING_SIZE_MASK        0x000007FFu
#define ILC_RING_SIZE_MIN         2u
#define ILC_RING_SIZE_MAX         1024u
#define ILC_RING_SIZE_RESET       2u
#define ILC_RING_INDEX_MASK       0x000003FFu

#define ILC_Q_CTRL_ENABLE         (1u << 0)
#define ILC_Q_CTRL_ABORT          (1u << 1)

#define ILC_Q_STATE_MASK          0x00000003u
#define ILC_Q_STATE_DISABLED      0u
#define ILC_Q_STATE_ACTIVE        1u
#define ILC_Q_STATE_ABORTING      2u
#define ILC_Q_STATE_HALTED        3u

#define ILC_WEIGHT_MASK           0x000000FFu
#define ILC_WEIGHT_RESET          1u
#define ILC_OUT_LIMIT_MASK        0x0000007Fu
#define ILC_OUT_LIMIT_RESET       8u
#define ILC_SHARED_CAP_MASK       0x0000003Fu
#define ILC_SHARED_CAP_RESET      12u
#define ILC_SOFT_CAP_MASK         0x00000007u
#define ILC_SOFT_CAP_RESET        1u
#define ILC_MBX_CAP_MASK          0x00000007u
#define ILC_MBX_CAP_SUM_MAX       4u
#define ILC_XOR_COUNT_OK_SHIFT    0u
#define ILC_XOR_COUNT_OK_MASK     0x0000FFFFu
#define ILC_XOR_COUNT_FAIL_SHIFT  16u
#define ILC_XOR_COUNT_FAIL_MASK   0xFFFF0000u

/* MODE TABLE */
#define ILC_MODE_BASE             0x0400u
#define ILC_MODE_REG(q, p)        (ILC_MODE_BASE + 0x10u * (uint32_t)(q) + 4u * (uint32_t)(p))

#define ILC_MODE_SECT_1K          (1u << 0)
#define ILC_MODE_TSEL_SHIFT       1u
#define ILC_MODE_TSEL_MASK        0x0000000Eu
#define ILC_MODE_KIND_SHIFT       4u
#define ILC_MODE_KIND_MASK        0x00000030u
#define ILC_MODE_SOFT5            (1u << 6)
#define ILC_MODE_CHASE_L_SHIFT    7u
#define ILC_MODE_CHASE_L_MASK     0x00000380u
#define ILC_MODE_RETRIES_SHIFT    10u
#define ILC_MODE_RETRIES_MASK     0x00003C00u
#define ILC_MODE_SOFT_BASE_SHIFT  14u
#define ILC_MODE_SOFT_BASE_MASK   0x0003C000u
#define ILC_MODE_MBX_EN           (1u << 18)
#define ILC_MODE_XOR_EN           (1u << 19)

#define ILC_TSEL_8                0u
#define ILC_TSEL_16               1u
#define ILC_TSEL_24               2u
#define ILC_TSEL_40               3u
#define ILC_TSEL_60               4u
#define ILC_TSEL_72               5u

#define ILC_KIND_NORMAL           0u
#define ILC_KIND_SCRUB            1u
#define ILC_KIND_META             2u

/* RETRY TABLE */
#define ILC_RETRY_BASE            0x0600u
#define ILC_RETRY_REG(p, r)       (ILC_RETRY_BASE + 0x40u * (uint32_t)(p) + 4u * (uint32_t)(r))
#define ILC_RETRY_OFS_SHIFT(i)    (8u * (i))
#define ILC_RETRY_OFS_MASK(i)     (0xFFu << ILC_RETRY_OFS_SHIFT(i))

/* MICROCODE STORE */
#define ILC_UCODE_BASE            0x0800u
#define ILC_UCODE_REG(i)          (ILC_UCODE_BASE + 4u * (uint32_t)(i))

#define ILC_UOP_SHIFT             28u
#define ILC_USRC_SHIFT            24u
#define ILC_UIMM_MASK             0x0000FFFFu

#define ILC_UOP_END               0u
#define ILC_UOP_CMD               1u
#define ILC_UOP_ADDR              2u
#define ILC_UOP_DIN               3u
#define ILC_UOP_WAIT              4u
#define ILC_UOP_WAIT_RDY          5u
#define ILC_UOP_DOUT              6u

#define ILC_USRC_IMM              0u
#define ILC_USRC_COL_LO           1u
#define ILC_USRC_COL_HI           2u
#define ILC_USRC_ROW0             3u
#define ILC_USRC_ROW1             4u
#define ILC_USRC_ROW2             5u
#define ILC_USRC_OFS0             6u
#define ILC_USRC_OFS1             7u
#define ILC_USRC_OFS2             8u
#define ILC_USRC_OFS3             9u

#define ILC_UINSTR(op, src, imm)                               \
  ((((uint32_t)(op) & 0xFu) << ILC_UOP_SHIFT) |                \
   (((uint32_t)(src) & 0xFu) << ILC_USRC_SHIFT) |              \
   ((uint32_t)(imm) & ILC_UIMM_MASK))

/* MAILBOX REGISTERS */
#define ILC_MBX_BASE              0x8000u
#define ILC_MBX_STRIDE            0x2000u
#define ILC_MBX_REG(m, ofs)       (ILC_MBX_BASE + ILC_MBX_STRIDE * (uint32_t)(m) + (ofs))

#define ILC_MB_STATUS             0x000u
#define ILC_MB_SELECT             0x004u
#define ILC_MB_CMD                0x008u
#define ILC_MB_ERR                0x00Cu
#define ILC_MB_TAG                0x010u
#define ILC_MB_ADDR               0x014u
#define ILC_MB_ROW                0x018u
#define ILC_MB_LOC                0x01Cu
#define ILC_MB_SYND_BASE          0x100u
#define ILC_MB_LAMBDA_BASE        0x280u
#define ILC_MB_POS_BASE           0x400u
#define ILC_MB_REL_BASE           0x1000u
#define ILC_MB_SYND(j)            (ILC_MB_SYND_BASE + 4u * (uint32_t)(j))
#define ILC_MB_LAMBDA(j)          (ILC_MB_LAMBDA_BASE + 4u * (uint32_t)(j))
#define ILC_MB_POS(i)             (ILC_MB_POS_BASE + 4u * (uint32_t)(i))
#define ILC_MB_REL(k, j)          (ILC_MB_REL_BASE + 32u * (uint32_t)(k) + 4u * (uint32_t)(j))

#define ILC_MB_SYND_COUNT         72u
#define ILC_MB_LAMBDA_COUNT       73u
#define ILC_MB_POS_COUNT          128u
#define ILC_MB_REL_WORDS          115u
#define ILC_MB_REL_REGS           5u
#define ILC_MB_REL_WORD_BITS      80u
#define ILC_MB_REL_REG_BITS       16u

#define ILC_MB_STATUS_STATE_SHIFT 0u
#define ILC_MB_STATUS_STATE_MASK  0x00000003u
#define ILC_MB_STATUS_GEN_SHIFT   8u
#define ILC_MB_STATUS_GEN_MASK    0x0000FF00u

#define ILC_MB_STATE_FREE         0u
#define ILC_MB_STATE_FILL         1u
#define ILC_MB_STATE_READY        2u
#define ILC_MB_STATE_APPLYING     3u

#define ILC_MB_SELECT_MASK        0x000000FFu

#define ILC_MB_CMD_GEN_SHIFT      0u
#define ILC_MB_CMD_GEN_MASK       0x000000FFu
#define ILC_MB_CMD_COUNT_SHIFT    8u
#define ILC_MB_CMD_COUNT_MASK     0x0000FF00u
#define ILC_MB_CMD_APPLY          (1u << 16)
#define ILC_MB_CMD_RELEASE        (1u << 17)
#define ILC_MB_CMD_VALUE(gen, count, flags)                            \
  ((((uint32_t)(gen) << ILC_MB_CMD_GEN_SHIFT) & ILC_MB_CMD_GEN_MASK) |  \
   (((uint32_t)(count) << ILC_MB_CMD_COUNT_SHIFT) & ILC_MB_CMD_COUNT_MASK) | \
   ((uint32_t)(flags) & (ILC_MB_CMD_APPLY | ILC_MB_CMD_RELEASE)))

#define ILC_MB_ERR_CMD            (1u << 0)
#define ILC_MB_ERR_DATA           (1u << 1)
#define ILC_MB_ERR_LIST           (1u << 2)

#define ILC_MB_TAG_TAG_SHIFT      0u
#define ILC_MB_TAG_TAG_MASK       0x0000FFFFu
#define ILC_MB_TAG_QUEUE_SHIFT    24u
#define ILC_MB_TAG_QUEUE_MASK     0x07000000u

#define ILC_MB_ADDR_SECTOR_SHIFT  0u
#define ILC_MB_ADDR_SECTOR_MASK   0x0000001Fu
#define ILC_MB_ADDR_CHANNEL_SHIFT 8u
#define ILC_MB_ADDR_CHANNEL_MASK  0x00000300u
#define ILC_MB_ADDR_DIE_SHIFT     12u
#define ILC_MB_ADDR_DIE_MASK      0x00007000u
#define ILC_MB_ADDR_PTYPE_SHIFT   16u
#define ILC_MB_ADDR_PTYPE_MASK    0x00030000u

#define ILC_MB_ROW_MASK           0x00FFFFFFu

#define ILC_MB_LOC_DEGREE_SHIFT   0u
#define ILC_MB_LOC_DEGREE_MASK    0x0000007Fu
#define ILC_MB_LOC_DEGREE_BIG     127u
#define ILC_MB_LOC_OVER_T         (1u << 7)
#define ILC_MB_LOC_T_SHIFT        8u
#define ILC_MB_LOC_T_MASK         0x00007F00u
#define ILC_MB_LOC_SECT_1K        (1u << 16)
#define ILC_MB_LOC_N_SHIFT        17u
#define ILC_MB_LOC_N_MASK         0x000E0000u

#define ILC_MB_SYND_MASK          0x00003FFFu
#define ILC_MB_LAMBDA_MASK        0x00003FFFu
#define ILC_MB_POS_MASK           0x00003FFFu

/* Class of stream bit 80 k + 16 j + b, in register ILC_MB_REL(k, j) */
#define ILC_MB_REL_SHIFT(b)       (2u * (uint32_t)(b))
#define ILC_MB_REL_MASK(b)        (0x3u << ILC_MB_REL_SHIFT(b))
#define ILC_MB_REL_CLASS(value, b) (((uint32_t)(value) >> ILC_MB_REL_SHIFT(b)) & 0x3u)

/* STATUS CODES */
#define ILC_ST_OK                 0u
#define ILC_ST_UNCORRECTABLE      1u
#define ILC_ST_MBX_TIMEOUT        2u
#define ILC_ST_NAND_TIMEOUT       3u
#define ILC_ST_AXI_ERROR          4u
#define ILC_ST_CHANNEL_RESET      5u
#define ILC_ST_ABORTED            6u
#define ILC_ST_FETCH_ERROR        7u
#define ILC_ST_DESC_ERROR         8u

/* SECTOR LAYOUT */
#define ILC_META_BYTES            18u
#define ILC_SECTORS_512           32u
#define ILC_SECTORS_1K            16u
#define ILC_MAX_SECTORS           32u
#define ILC_MAX_SEGS              16u

/* DESCRIPTOR, 32 bytes */
#define ILC_DESC_BYTES            32u

#define ILC_DESC0_TAG_SHIFT       0u
#define ILC_DESC0_TAG_MASK        0x0000FFFFu
#define ILC_DESC0_CHANNEL_SHIFT   16u
#define ILC_DESC0_CHANNEL_MASK    0x00030000u
#define ILC_DESC0_DIE_SHIFT       18u
#define ILC_DESC0_DIE_MASK        0x001C0000u
#define ILC_DESC0_PTYPE_SHIFT     21u
#define ILC_DESC0_PTYPE_MASK      0x00600000u
#define ILC_DESC1_ROW_MASK        0x00FFFFFFu
#define ILC_DESC2_FIRST_SHIFT     0u
#define ILC_DESC2_FIRST_MASK      0x0000001Fu
#define ILC_DESC2_COUNT_SHIFT     8u
#define ILC_DESC2_COUNT_MASK      0x00003F00u
#define ILC_DESC2_SEGS_SHIFT      16u
#define ILC_DESC2_SEGS_MASK       0x001F0000u
#define ILC_DESC2_META_EN         (1u << 24)

struct ilc_desc {
  uint32_t dw0;        /* TAG, CHANNEL, DIE, PTYPE */
  uint32_t row;        /* ROW in [23:0] */
  uint32_t dw2;        /* FIRST, COUNT, SEGS, META_EN */
  uint32_t seg_addr;   /* 8-byte aligned */
  uint32_t meta_addr;  /* 16-byte aligned */
  uint32_t reserved[3];
};

/* Segment list entry, 8 bytes */
#define ILC_SEG_LEN_MASK          0x00FFFFFFu

struct ilc_seg {
  uint32_t addr;
  uint32_t len;        /* bytes in [23:0] */
};

/* COMPLETION ENTRY, 32 bytes */
#define ILC_CPL_BYTES             32u

#define ILC_CPL0_TAG_SHIFT        0u
#define ILC_CPL0_TAG_MASK         0x0000FFFFu
#define ILC_CPL0_STATUS_SHIFT     16u
#define ILC_CPL0_STATUS_MASK      0x000F0000u
#define ILC_CPL0_PHASE            (1u << 20)
#define ILC_CPL1_SQ_INDEX_SHIFT   0u
#define ILC_CPL1_SQ_INDEX_MASK    0x000003FFu
#define ILC_CPL1_COUNT_SHIFT      24u
#define ILC_CPL1_COUNT_MASK       0x3F000000u
#define ILC_CPL4_BITS_SHIFT       0u
#define ILC_CPL4_BITS_MASK        0x0000FFFFu
#define ILC_CPL4_MAX_BITS_SHIFT   16u
#define ILC_CPL4_MAX_BITS_MASK    0x00FF0000u

struct ilc_cpl {
  uint32_t dw0;        /* TAG, STATUS, PHASE */
  uint32_t dw1;        /* SQ_INDEX, COUNT */
  uint32_t fail;       /* bit i: sector FIRST + i not delivered */
  uint32_t meta_dbl;   /* bit i: double metadata error in sector FIRST + i */
  uint32_t bits;       /* BITS, MAX_BITS */
  uint32_t recovered;  /* bit i: sector FIRST + i needed more than hard decode */
  uint32_t rebuilt;    /* bit i: sector FIRST + i delivered by an XOR rebuild */
  uint32_t zero;
};

#ifdef __cplusplus
static_assert(sizeof(struct ilc_desc) == ILC_DESC_BYTES, "descriptor size");
static_assert(sizeof(struct ilc_cpl) == ILC_CPL_BYTES, "completion size");
#else
_Static_assert(sizeof(struct ilc_desc) == ILC_DESC_BYTES, "descriptor size");
_Static_assert(sizeof(struct ilc_cpl) == ILC_CPL_BYTES, "completion size");
#endif

#endif /* ILC_REGS_H */
