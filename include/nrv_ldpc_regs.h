/* Narva-LDPC register map and memory structures */

#ifndef NRV_LDPC_REGS_H
#define NRV_LDPC_REGS_H

#include <stdint.h>

/* Global registers (byte offsets) */
#define NRV_REG_ID              0x000u
#define NRV_REG_VERSION         0x004u
#define NRV_REG_CAPS            0x008u
#define NRV_REG_IRQ_STATUS      0x010u
#define NRV_REG_IRQ_ENABLE      0x014u
#define NRV_REG_DEC_STATUS      0x018u
#define NRV_REG_DEC_CTRL        0x01Cu
#define NRV_REG_STAT_JOBS       0x020u
#define NRV_REG_STAT_CBS        0x024u
#define NRV_REG_STAT_CB_FAIL    0x028u
#define NRV_REG_STAT_ITERS      0x02Cu
#define NRV_REG_STAT_ERRORS     0x030u
#define NRV_REG_STAT_SKIPPED    0x034u
#define NRV_REG_STAT_LEFT_OUT   0x038u

/* Offset adjustment tables: entry r of a graph in word r / 8, 4 signed bits each */
#define NRV_REG_OFFSET_BG1(word) (0x300u + 4u * (word))
#define NRV_REG_OFFSET_BG2(word) (0x320u + 4u * (word))
#define NRV_OFFSET_WORDS        6
#define NRV_OFFSET_BG1_ROWS     46
#define NRV_OFFSET_BG2_ROWS     42
#define NRV_OFFSET_ENTRY_SHIFT(row) (4u * ((row) % 8u))
#define NRV_OFFSET_ENTRY_MASK   0xFu
#define NRV_DEC_STATUS_IDLE     (1u << 0)

/* DEC_CTRL fields, written under the offset tables' rule */
#define NRV_DEC_CTRL_CORR_BG1   (1u << 0)
#define NRV_DEC_CTRL_CORR_BG2   (1u << 1)
#define NRV_DEC_CTRL_CORR(bg)   (1u << ((bg) - 1u))
#define NRV_DEC_CTRL_MASK       0x00000003u
#define NRV_DEC_CTRL_RESET      0x00000003u

#define NRV_ID_VALUE            0x4E52564Cu
#define NRV_VERSION_VALUE       0x00010300u

/* CAPS fields */
#define NRV_CAPS_LANES_SHIFT    0
#define NRV_CAPS_LANES_MASK     0x000001FFu
#define NRV_CAPS_ENCODER        (1u << 16)
#define NRV_CAPS_INLINE         (1u << 17)
#define NRV_CAPS_RINGS_SHIFT    24
#define NRV_CAPS_RINGS_MASK     0x0F000000u

/* IRQ_STATUS and IRQ_ENABLE fields */
#define NRV_IRQ_CPL(ring)       (1u << (ring))
#define NRV_IRQ_CPL_MASK        0x000000FFu
#define NRV_IRQ_ERR(ring)       (1u << (8 + (ring)))
#define NRV_IRQ_ERR_MASK        0x0000FF00u
#define NRV_IRQ_CMD_DROP        (1u << 16)

/* Ring registers */
#define NRV_RINGS               8
#define NRV_REG_RING_BASE       0x100u
#define NRV_REG_RING_STRIDE     0x040u
#define NRV_REG_RING(ring, reg) (NRV_REG_RING_BASE + NRV_REG_RING_STRIDE * (ring) + (reg))

#define NRV_RING_DESC_LO        0x00u
#define NRV_RING_DESC_HI        0x04u
#define NRV_RING_SIZE           0x08u
#define NRV_RING_HEAD           0x0Cu
#define NRV_RING_TAIL           0x10u
#define NRV_RING_CPL_LO         0x14u
#define NRV_RING_CPL_HI         0x18u
#define NRV_RING_CPL_HEAD       0x1Cu
#define NRV_RING_CPL_TAIL       0x20u
#define NRV_RING_CTRL           0x24u
#define NRV_RING_STATUS         0x28u
#define NRV_RING_ERR_SLOT       0x2Cu
#define NRV_RING_ERR_INFO       0x30u

#define NRV_RING_BASE_LO_MASK   0xFFFFFFC0u
#define NRV_RING_SIZE_MASK      0x0000000Fu
#define NRV_RING_INDEX_MASK     0x0000FFFFu

/* CTRL fields */
#define NRV_CTRL_ENABLE         (1u << 0)
#define NRV_CTRL_TYPE_ENCODE    (1u << 1)
#define NRV_CTRL_PRIO_SHIFT     4
#define NRV_CTRL_PRIO_MASK      0x00000070u
#define NRV_CTRL_ABORT          (1u << 8)
#define NRV_CTRL_FLUSH          (1u << 9)

/* STATUS fields */
#define NRV_STATUS_STATE_MASK   0x00000003u
#define NRV_STATE_IDLE          0u
#define NRV_STATE_RUNNING       1u
#define NRV_STATE_STOPPED       2u
#define NRV_STATE_ERROR         3u
#define NRV_STATUS_BUSY         (1u << 4)
#define NRV_STATUS_CAUSE_SHIFT  8
#define NRV_STATUS_CAUSE_MASK   0x00000F00u
#define NRV_CAUSE_DESC_FETCH    1u
#define NRV_CAUSE_CPL_WRITE     2u

#define NRV_ERR_INFO_RESP_MASK  0x00000003u

/* Inline command registers */
#define NRV_REG_CMD_WORD(n)     (0x400u + 4u * (n))
#define NRV_REG_CMD_PUSH        0x440u
#define NRV_REG_CMD_STATUS      0x444u
#define NRV_CMD_STATUS_COUNT_MASK 0x0000001Fu
#define NRV_CMD_STATUS_FULL     (1u << 8)
#define NRV_REG_CMD_CTRL        0x448u
#define NRV_CMD_CTRL_ABORT      (1u << 0)
#define NRV_CMD_CTRL_FLUSH      (1u << 1)

/* Job opcodes */
#define NRV_OP_DECODE           1u
#define NRV_OP_ENCODE           2u

/* Completion status codes */
#define NRV_ST_OK               0u
#define NRV_ST_PARAM_ERR        1u
#define NRV_ST_DMA_RD_ERR       2u
#define NRV_ST_DMA_WR_ERR       3u
#define NRV_ST_ABORTED          4u
#define NRV_ST_FLUSHED          5u
#define NRV_ST_LEN_ERR          6u
#define NRV_ST_SEQ_ERR          7u

/* DMA error phases */
#define NRV_PH_NONE             0u
#define NRV_PH_SOFT_RD          2u
#define NRV_PH_HARQ_RD          3u
#define NRV_PH_HARQ_WR          4u
#define NRV_PH_TB_RD            5u
#define NRV_PH_OUT_WR           6u

/* AXI responses reported in records and ERR_INFO */
#define NRV_RESP_SLVERR         2u
#define NRV_RESP_DECERR         3u

/* Descriptor, 64 bytes, little-endian */
struct nrv_desc {
    uint32_t word0;      /* tag, opcode and flags */
    uint32_t a;          /* [19:0] TB size in bits */
    uint32_t g;          /* total coded bits */
    uint32_t word3;      /* Qm, NL, shift, offset, max_iter, iter_cap */
    uint32_t tbs_lbrm;
    uint32_t word5;      /* [4:0] skip_thr */
    uint64_t in_addr;
    uint64_t out_addr;
    uint64_t harq_addr;
    uint64_t cookie;
    uint32_t reserved14;
    uint32_t reserved15;
};

#define NRV_D0_TAG_SHIFT        0
#define NRV_D0_TAG_MASK         0x0000FFFFu
#define NRV_D0_OPCODE_SHIFT     16
#define NRV_D0_OPCODE_MASK      0x000F0000u
#define NRV_D0_BG2              (1u << 20)
#define NRV_D0_NEW_DATA         (1u << 21)
#define NRV_D0_HARQ_EN          (1u << 22)
#define NRV_D0_ET_EN            (1u << 23)
#define NRV_D0_POOL_EN          (1u << 24)
#define NRV_D0_LBRM_EN          (1u << 25)
#define NRV_D0_RV_SHIFT         26
#define NRV_D0_RV_MASK          0x0C000000u
#define NRV_D0_HARQ_FMT_SHIFT   28
#define NRV_D0_HARQ_FMT_MASK    0x30000000u

/* HARQ buffer formats and the bytes between the buffers of two code blocks */
#define NRV_HARQ_FMT_8          0u
#define NRV_HARQ_FMT_5          1u
#define NRV_HARQ_FMT_4          2u
#define NRV_HARQ_BITS(fmt)      ((fmt) == NRV_HARQ_FMT_5 ? 5u : (fmt) == NRV_HARQ_FMT_4 ? 4u : 8u)
#define NRV_HARQ_STRIDE(ncb, fmt) ((((uint32_t)(ncb) * NRV_HARQ_BITS(fmt) + 511u) / 512u) * 64u)

#define NRV_D1_A_MASK           0x000FFFFFu

#define NRV_D3_QM_SHIFT         0
#define NRV_D3_QM_MASK          0x0000000Fu
#define NRV_D3_NL_SHIFT         4
#define NRV_D3_NL_MASK          0x00000070u
#define NRV_D3_SHIFT_SHIFT      8
#define NRV_D3_SHIFT_MASK       0x00000700u
#define NRV_D3_OFFSET_SHIFT     12
#define NRV_D3_OFFSET_MASK      0x0000F000u
#define NRV_D3_MAX_ITER_SHIFT   16
#define NRV_D3_MAX_ITER_MASK    0x001F0000u
#define NRV_D3_ITER_CAP_SHIFT   24
#define NRV_D3_ITER_CAP_MASK    0x1F000000u

#define NRV_D5_SKIP_THR_SHIFT   0
#define NRV_D5_SKIP_THR_MASK    0x0000001Fu

/* Completion record, 64 bytes, little-endian */
struct nrv_cpl {
    uint32_t word0;      /* tag, opcode, ring, status */
    uint32_t word1;      /* tb_crc_ok, resp, phase, C, fail_count */
    uint64_t fail_map;
    uint32_t word4;      /* iter_sum, iter_min, iter_max */
    uint32_t word5;      /* [15:0] descriptor index */
    uint64_t cookie;
    uint32_t reserved[8];
};

#define NRV_R0_TAG_SHIFT        0
#define NRV_R0_TAG_MASK         0x0000FFFFu
#define NRV_R0_OPCODE_SHIFT     16
#define NRV_R0_OPCODE_MASK      0x000F0000u
#define NRV_R0_RING_SHIFT       20
#define NRV_R0_RING_MASK        0x00700000u
#define NRV_R0_STATUS_SHIFT     24
#define NRV_R0_STATUS_MASK      0xFF000000u

#define NRV_R1_TB_CRC_OK        (1u << 0)
#define NRV_R1_RESP_SHIFT       2
#define NRV_R1_RESP_MASK        0x0000000Cu
#define NRV_R1_PHASE_SHIFT      4
#define NRV_R1_PHASE_MASK       0x000000F0u
#define NRV_R1_C_SHIFT          8
#define NRV_R1_C_MASK           0x00007F00u
#define NRV_R1_FAIL_COUNT_SHIFT 16
#define NRV_R1_FAIL_COUNT_MASK  0x007F0000u

#define NRV_R4_ITER_SUM_SHIFT   0
#define NRV_R4_ITER_SUM_MASK    0x0000FFFFu
#define NRV_R4_ITER_MIN_SHIFT   16
#define NRV_R4_ITER_MIN_MASK    0x00FF0000u
#define NRV_R4_ITER_MAX_SHIFT   24
#define NRV_R4_ITER_MAX_MASK    0xFF000000u

#define NRV_R5_DESC_INDEX_MASK  0x0000FFFFu

_Static_assert(sizeof(struct nrv_desc) == 64, "descriptor must be 64 bytes");
_Static_assert(sizeof(struct nrv_cpl) == 64, "completion record must be 64 bytes");

#endif
