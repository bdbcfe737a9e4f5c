#ifndef ELK_REGS_H
#define ELK_REGS_H

#include <stdint.h>

/* APB REGISTERS, BYTE OFFSETS */
#define ELK_REG_ID              0x0000u
#define ELK_REG_CTRL            0x0004u
#define ELK_REG_IRQ_STATUS      0x0008u
#define ELK_REG_IRQ_ENABLE      0x000cu
#define ELK_REG_RESUME          0x0010u
#define ELK_REG_XLATE_INV       0x0014u
#define ELK_REG_RET_IDLE        0x0018u
#define ELK_REG_CTX_STATUS      0x001cu
#define ELK_REG_CAPS(c)         (0x0020u + 4u * (uint32_t)(c))
#define ELK_REG_RET_WAKE        0x0030u
#define ELK_REG_TRAP(c)         (0x0040u + 16u * (uint32_t)(c))
#define ELK_REG_TRAP_CAUSE(c)   (ELK_REG_TRAP(c) + 0u)
#define ELK_REG_TRAP_INUM(c)    (ELK_REG_TRAP(c) + 4u)
#define ELK_REG_TRAP_INFO_LO(c) (ELK_REG_TRAP(c) + 8u)
#define ELK_REG_TRAP_INFO_HI(c) (ELK_REG_TRAP(c) + 12u)

/* Counters are 64 bits: read the low word first, it latches the high word. */
#define ELK_CNT_CYCLES          0x0100u
#define ELK_CNT_RBEATS          0x0108u
#define ELK_CNT_RBUSY           0x0110u
#define ELK_CNT_MACS            0x0118u
#define ELK_CNT_VRF_RD          0x0120u
#define ELK_CNT_WALKS           0x0128u
#define ELK_CNT_XL_STALL        0x0130u
#define ELK_CNT_TAGS_USED       0x0138u
#define ELK_CNT_COMMITS(c)      (0x0140u + 8u * (uint32_t)(c))
#define ELK_CNT_MAC_BUSY        0x0160u
#define ELK_CNT_ALU_BUSY        0x0168u
#define ELK_CNT_MAC_WAIT        0x0170u
#define ELK_CNT_ALU_WAIT        0x0178u
#define ELK_CNT_CLASS(k)        (0x0180u + 8u * (uint32_t)(k))
#define ELK_CNT_STALL_ROB       0x01c0u
#define ELK_CNT_STALL_PREG      0x01c8u
#define ELK_CNT_STALL_IQ        0x01d0u
#define ELK_CNT_KV_CONFLICT     0x01d8u
#define ELK_CNT_QSAT            0x01e0u
#define ELK_CNT_COPIES          0x01e8u

/* CLAIM REGISTERS */
#define ELK_REG_CLAIM_CTRL          0x0200u
#define ELK_REG_COUNT_BASE_LO       0x0208u
#define ELK_REG_COUNT_BASE_HI       0x020cu
#define ELK_REG_FREE_BASE_LO        0x0210u
#define ELK_REG_FREE_BASE_HI        0x0214u
#define ELK_REG_FREE_SIZE           0x0218u
#define ELK_REG_FREE_HEAD           0x021cu
#define ELK_REG_FREE_TAIL           0x0220u
#define ELK_REG_CLAIM_RESULT(c)     (0x0240u + 8u * (uint32_t)(c))
#define ELK_REG_CLAIM_RESULT_INUM(c) (ELK_REG_CLAIM_RESULT(c) + 4u)

#define ELK_QOS_BASE            0x0400u
#define ELK_QOS_WEIGHT(k)       (ELK_QOS_BASE + 0x000u + 4u * (uint32_t)(k))
#define ELK_QOS_QUOTA(k)        (ELK_QOS_BASE + 0x020u + 4u * (uint32_t)(k))
#define ELK_QOS_CREDIT(k)       (ELK_QOS_BASE + 0x040u + 4u * (uint32_t)(k))
#define ELK_QOS_HP_LIMIT        (ELK_QOS_BASE + 0x060u)
#define ELK_QOS_MODE            (ELK_QOS_BASE + 0x064u)
#define ELK_QOS_HIGH_TBL(e)     (ELK_QOS_BASE + 0x100u + 4u * (uint32_t)(e))
#define ELK_QOS_LOW_TBL(e)      (ELK_QOS_BASE + 0x200u + 4u * (uint32_t)(e))

#define ELK_QOS_MODE_WFQ        0u
#define ELK_QOS_MODE_TABLE      1u
#define ELK_QOS_WEIGHT_MASK     0x000000ffu
#define ELK_QOS_QUOTA_MASK      0x000000ffu
#define ELK_QOS_CREDIT_MASK     0x0000ffffu
#define ELK_QOS_HP_UNLIMITED    255u
#define ELK_QOS_TBL_CLASS_MASK  0x00000007u
#define ELK_QOS_TBL_WEIGHT_SHIFT 8u
#define ELK_QOS_TBL_WEIGHT_MASK 0x0000ff00u
#define ELK_QOS_TBL_ENTRY(cls, weight) \
    ((((uint32_t)(cls)) & ELK_QOS_TBL_CLASS_MASK) | \
     ((((uint32_t)(weight)) << ELK_QOS_TBL_WEIGHT_SHIFT) & ELK_QOS_TBL_WEIGHT_MASK))

/* REGISTER FIELDS */
#define ELK_ID_MAGIC_SHIFT      8u
#define ELK_ID_MAGIC_MASK       0xffffff00u
#define ELK_ID_MAGIC            0x454c4bu
#define ELK_ID_CTX_SHIFT        4u
#define ELK_ID_CTX_MASK         0x000000f0u
#define ELK_ID_BUILD_MASK       0x0000000fu
#define ELK_ID_BUILD_LARGE      0u
#define ELK_ID_BUILD_SMALL      1u

#define ELK_CTRL_CNT_CLEAR      0x00000001u

#define ELK_XLATE_INV_SEQ_MASK  0x000000ffu

#define ELK_CLAIM_CTRL_HOLD     0x00000001u
#define ELK_CLAIM_CTRL_BUSY     0x00000002u
#define ELK_BASE_LO_MASK        0xffffffc0u
#define ELK_BASE_HI_MASK        0x000000ffu
#define ELK_FREE_IDX_MASK       0x00ffffffu
#define ELK_CLAIM_FRAME_MASK    0x0fffffffu
#define ELK_CLAIM_COPIED        0x40000000u
#define ELK_CLAIM_VALID         0x80000000u

#define ELK_CTX_STATUS_SHIFT(c)       (8u * (uint32_t)(c))
#define ELK_CTX_STATUS_TRAPPED        0x01u
#define ELK_CTX_STATUS_CMDQ_EMPTY     0x02u
#define ELK_CTX_STATUS_NO_UNCOMMITTED 0x04u

#define ELK_CAPS_ROB_SHIFT      0u
#define ELK_CAPS_ROB_MASK       0x000000ffu
#define ELK_CAPS_IQ_SHIFT       8u
#define ELK_CAPS_IQ_MASK        0x0000ff00u
#define ELK_CAPS_PREG_SHIFT     16u
#define ELK_CAPS_PREG_MASK      0x00ff0000u
#define ELK_CAPS_STORE_SHIFT    24u
#define ELK_CAPS_STORE_MASK     0xff000000u

#define ELK_TRAP_CAUSE_MASK     0x00000007u
#define ELK_TRAP_IMPRECISE      0x00000100u
#define ELK_TRAP_VALID          0x80000000u
#define ELK_TRAP_INFO_HI_MASK   0x000000ffu

#define ELK_TRAP_ILLEGAL        1u
#define ELK_TRAP_BT_FAULT       2u
#define ELK_TRAP_BOUNDS         3u
#define ELK_TRAP_RING           4u
#define ELK_TRAP_BUS            5u
#define ELK_TRAP_NO_FRAME       6u
#define ELK_TRAP_COUNT          7u

/* BLOCK-TABLE ENTRY */
#define ELK_BT_FRAME_MASK       0x000000000fffffffull
#define ELK_BT_VALID            0x0000000080000000ull
#define ELK_BT_K_SCALE_SHIFT    32u
#define ELK_BT_V_SCALE_SHIFT    48u

static inline uint64_t elk_bt_entry(uint32_t frame, uint16_t k_scale, uint16_t v_scale)
{
    return ((uint64_t)frame & ELK_BT_FRAME_MASK) | ELK_BT_VALID |
           ((uint64_t)k_scale << ELK_BT_K_SCALE_SHIFT) |
           ((uint64_t)v_scale << ELK_BT_V_SCALE_SHIFT);
}

/* OPCODES */
#define ELK_OP_CFG_VL    0x01u
#define ELK_OP_CFG_SEQ   0x02u
#define ELK_OP_CFG_GEOM  0x03u
#define ELK_OP_CFG_RBASE 0x04u
#define ELK_OP_CFG_RSIZE 0x05u
#define ELK_OP_CFG_QOS   0x06u
#define ELK_OP_GATHER    0x08u
#define ELK_OP_SGATHER   0x09u
#define ELK_OP_LOAD      0x0au
#define ELK_OP_SCATTER   0x0cu
#define ELK_OP_FENCE     0x0du
#define ELK_OP_QSCATTER  0x0eu
#define ELK_OP_CLAIM     0x0fu
#define ELK_OP_QLOAD     0x10u
#define ELK_OP_QK        0x11u
#define ELK_OP_PV        0x12u
#define ELK_OP_RESCALE   0x13u
#define ELK_OP_ACCRD     0x14u
#define ELK_OP_ACCCLR    0x15u
#define ELK_OP_VADD      0x20u
#define ELK_OP_VMUL      0x21u
#define ELK_OP_VMAX      0x22u
#define ELK_OP_VADDR     0x24u
#define ELK_OP_VMULR     0x25u
#define ELK_OP_VMAXR     0x26u
#define ELK_OP_VADDI     0x28u
#define ELK_OP_VMULI     0x29u
#define ELK_OP_VMAXI     0x2au
#define ELK_OP_EXP2      0x2cu
#define ELK_OP_RECIP     0x2du
#define ELK_OP_CEIL      0x2eu
#define ELK_OP_VMOV      0x2fu
#define ELK_OP_RMAX      0x30u
#define ELK_OP_RSUM      0x31u
#define ELK_OP_CVTFB     0x32u
#define ELK_OP_CVTBF     0x33u
#define ELK_OP_EXP2B     0x34u
#define ELK_OP_RSUMB     0x35u

#define ELK_FMT_BF16     0u
#define ELK_FMT_FP8      1u
#define ELK_FMT_INT8     2u

#define ELK_KV_K         0u
#define ELK_KV_V         1u

/* INSTRUCTION FIELDS */
#define ELK_F_OP_SHIFT    58u
#define ELK_F_VD_SHIFT    53u
#define ELK_F_VS1_SHIFT   48u
#define ELK_F_VS2_SHIFT   43u
#define ELK_F_VS3_SHIFT   38u
#define ELK_F_NREG_SHIFT  36u
#define ELK_F_OP_MASK     0x3full
#define ELK_F_REG_MASK    0x1full
#define ELK_F_NREG_MASK   0x3ull

#define ELK_F_VL_SHIFT        0u
#define ELK_F_FMT_SHIFT       16u
#define ELK_F_SEQ_ID_SHIFT    50u
#define ELK_F_SEQ_LEN_SHIFT   34u
#define ELK_F_SEQ_BASE_MASK   0x3ffffffffull
#define ELK_F_PAGE_SHIFT      0u
#define ELK_F_HEAD_SHIFT      8u
#define ELK_F_K_OFF_SHIFT     16u
#define ELK_F_V_OFF_SHIFT     24u
#define ELK_F_RING_CFG_SHIFT  56u
#define ELK_F_RBASE_MASK      0xffffffffffull
#define ELK_F_RSIZE_SHIFT     24u
#define ELK_F_RING_PTR_MASK   0xffffffull
#define ELK_F_KV_SHIFT        31u
#define ELK_F_KV_HEAD_SHIFT   27u
#define ELK_F_NT_SHIFT        16u
#define ELK_F_T0_MASK         0xffffull
#define ELK_F_ADDR_MASK       0x3ffffffffull
#define ELK_F_RING_SHIFT      34u
#define ELK_F_ES_SHIFT        32u
#define ELK_F_QF_SHIFT        32u
#define ELK_F_QM_MASK         0xffffull
#define ELK_F_PO_SHIFT        8u
#define ELK_F_MO_SHIFT        8u
#define ELK_F_MK_SHIFT        16u
#define ELK_F_SO_MASK         0x7full

/* Frame of every word; n is the number of registers in the group, 1 to 4. */
static inline uint64_t elk_word(uint32_t op, uint32_t vd, uint32_t vs1, uint32_t vs2,
                                uint32_t vs3, uint32_t n)
{
    return (((uint64_t)op & ELK_F_OP_MASK) << ELK_F_OP_SHIFT) |
           (((uint64_t)vd & ELK_F_REG_MASK) << ELK_F_VD_SHIFT) |
           (((uint64_t)vs1 & ELK_F_REG_MASK) << ELK_F_VS1_SHIFT) |
           (((uint64_t)vs2 & ELK_F_REG_MASK) << ELK_F_VS2_SHIFT) |
           (((uint64_t)vs3 & ELK_F_REG_MASK) << ELK_F_VS3_SHIFT) |
           (((uint64_t)(n - 1u) & ELK_F_NREG_MASK) << ELK_F_NREG_SHIFT);
}

/* CONFIGURATION */
static inline uint64_t elk_cfg_vl(uint32_t vl, uint32_t fmt)
{
    return elk_word(ELK_OP_CFG_VL, 0, 0, 0, 0, 1) | ((uint64_t)(vl & 0xffffu) << ELK_F_VL_SHIFT) |
           ((uint64_t)(fmt & 3u) << ELK_F_FMT_SHIFT);
}

/* Sequence fields overlap the register fields, so the frame is left empty. */
static inline uint64_t elk_cfg_seq(uint32_t seq_id, uint32_t len, uint64_t bt_base_addr)
{
    return ((uint64_t)ELK_OP_CFG_SEQ << ELK_F_OP_SHIFT) |
           ((uint64_t)(seq_id & 0xffu) << ELK_F_SEQ_ID_SHIFT) |
           ((uint64_t)(len & 0xffffu) << ELK_F_SEQ_LEN_SHIFT) |
           ((bt_base_addr >> 6) & ELK_F_SEQ_BASE_MASK);
}

static inline uint64_t elk_cfg_geom(uint32_t page_shift, uint32_t head_shift, uint32_t k_off,
                                    uint32_t v_off)
{
    return elk_word(ELK_OP_CFG_GEOM, 0, 0, 0, 0, 1) |
           ((uint64_t)(page_shift & 0x1fu) << ELK_F_PAGE_SHIFT) |
           ((uint64_t)(head_shift & 0x1fu) << ELK_F_HEAD_SHIFT) |
           ((uint64_t)(k_off & 0xffu) << ELK_F_K_OFF_SHIFT) |
           ((uint64_t)(v_off & 0xffu) << ELK_F_V_OFF_SHIFT);
}

static inline uint64_t elk_cfg_rbase(uint32_t ring, uint64_t base)
{
    return ((uint64_t)ELK_OP_CFG_RBASE << ELK_F_OP_SHIFT) |
           ((uint64_t)(ring & 3u) << ELK_F_RING_CFG_SHIFT) | (base & ELK_F_RBASE_MASK);
}

static inline uint64_t elk_cfg_rsize(uint32_t ring, uint32_t size, uint32_t wptr)
{
    return ((uint64_t)ELK_OP_CFG_RSIZE << ELK_F_OP_SHIFT) |
           ((uint64_t)(ring & 3u) << ELK_F_RING_CFG_SHIFT) |
           (((uint64_t)size & ELK_F_RING_PTR_MASK) << ELK_F_RSIZE_SHIFT) |
           ((uint64_t)wptr & ELK_F_RING_PTR_MASK);
}

static inline uint64_t elk_cfg_qos(uint32_t qos_class)
{
    return elk_word(ELK_OP_CFG_QOS, 0, 0, 0, 0, 1) | (uint64_t)(qos_class & 7u);
}

/* MEMORY */
static inline uint64_t elk_gather(uint32_t vd, uint32_t n, uint32_t kv, uint32_t head,
                                  uint32_t nt, uint32_t t0)
{
    return elk_word(ELK_OP_GATHER, vd, 0, 0, 0, n) | ((uint64_t)(kv & 1u) << ELK_F_KV_SHIFT) |
           ((uint64_t)(head & 0xfu) << ELK_F_KV_HEAD_SHIFT) |
           ((uint64_t)(nt & 0xffu) << ELK_F_NT_SHIFT) | ((uint64_t)t0 & ELK_F_T0_MASK);
}

static inline uint64_t elk_sgather(uint32_t vd, uint32_t kv, uint32_t nt, uint32_t t0)
{
    return elk_word(ELK_OP_SGATHER, vd, 0, 0, 0, 1) | ((uint64_t)(kv & 1u) << ELK_F_KV_SHIFT) |
           ((uint64_t)(nt & 0xffu) << ELK_F_NT_SHIFT) | ((uint64_t)t0 & ELK_F_T0_MASK);
}

static inline uint64_t elk_load(uint32_t vd, uint32_t n, uint64_t addr)
{
    return elk_word(ELK_OP_LOAD, vd, 0, 0, 0, n) | ((addr >> 6) & ELK_F_ADDR_MASK);
}

/* es is log2 of the element size in bytes. */
static inline uint64_t elk_scatter(uint32_t vs1, uint32_t ring, uint32_t es)
{
    return elk_word(ELK_OP_SCATTER, 0, vs1, 0, 0, 1) | ((uint64_t)(ring & 3u) << ELK_F_RING_SHIFT) |
           ((uint64_t)(es & 3u) << ELK_F_ES_SHIFT);
}

/* qf is ELK_FMT_FP8 or ELK_FMT_INT8, qm the BF16 multiplier. */
static inline uint64_t elk_qscatter(uint32_t vs1, uint32_t ring, uint32_t qf, uint32_t qm)
{
    return elk_word(ELK_OP_QSCATTER, 0, vs1, 0, 0, 1) |
           ((uint64_t)(ring & 3u) << ELK_F_RING_SHIFT) | ((uint64_t)(qf & 3u) << ELK_F_QF_SHIFT) |
           ((uint64_t)qm & ELK_F_QM_MASK);
}

static inline uint64_t elk_fence(void)
{
    return elk_word(ELK_OP_FENCE, 0, 0, 0, 0, 1);
}

/* Makes the block of token t private to the context's sequence. */
static inline uint64_t elk_claim(uint32_t t)
{
    return elk_word(ELK_OP_CLAIM, 0, 0, 0, 0, 1) | ((uint64_t)t & ELK_F_T0_MASK);
}

/* MAC ARRAY */
static inline uint64_t elk_qload(uint32_t vs1, uint32_t n, uint32_t slice)
{
    return elk_word(ELK_OP_QLOAD, 0, vs1, 0, 0, n) | (uint64_t)(slice & 0x1fu);
}

static inline uint64_t elk_qk(uint32_t vd, uint32_t vs1, uint32_t n, uint32_t vs3, uint32_t so)
{
    return elk_word(ELK_OP_QK, vd, vs1, 0, vs3, n) | ((uint64_t)so & ELK_F_SO_MASK);
}

/* QK with scores masked by byte mo + j of vs2 */
static inline uint64_t elk_qk_mask(uint32_t vd, uint32_t vs1, uint32_t n, uint32_t vs2,
                                   uint32_t vs3, uint32_t mo, uint32_t so)
{
    return elk_word(ELK_OP_QK, vd, vs1, vs2, vs3, n) | ((uint64_t)1u << ELK_F_MK_SHIFT) |
           ((uint64_t)(mo & 0xffu) << ELK_F_MO_SHIFT) | ((uint64_t)so & ELK_F_SO_MASK);
}

static inline uint64_t elk_pv(uint32_t vs1, uint32_t n, uint32_t vs2, uint32_t vs3, uint32_t po,
                              uint32_t so)
{
    return elk_word(ELK_OP_PV, 0, vs1, vs2, vs3, n) | ((uint64_t)(po & 0xfu) << ELK_F_PO_SHIFT) |
           ((uint64_t)so & ELK_F_SO_MASK);
}

static inline uint64_t elk_rescale(uint32_t vs2)
{
    return elk_word(ELK_OP_RESCALE, 0, 0, vs2, 0, 1);
}

static inline uint64_t elk_accrd(uint32_t vd, uint32_t n, uint32_t slice)
{
    return elk_word(ELK_OP_ACCRD, vd, 0, 0, 0, n) | (uint64_t)(slice & 0x3fu);
}

static inline uint64_t elk_accclr(void)
{
    return elk_word(ELK_OP_ACCCLR, 0, 0, 0, 0, 1);
}

/* VECTOR ALU */
/* Two groups (VADD, VMUL, VMAX) or a group and a row register (VADDR, VMULR, VMAXR). */
static inline uint64_t elk_alu2(uint32_t op, uint32_t vd, uint32_t vs1, uint32_t vs2, uint32_t n)
{
    return elk_word(op, vd, vs1, vs2, 0, n);
}

/* VADDI, VMULI, VMAXI; imm is the FP32 bit pattern. */
static inline uint64_t elk_alui(uint32_t op, uint32_t vd, uint32_t vs1, uint32_t n, uint32_t imm)
{
    return elk_word(op, vd, vs1, 0, 0, n) | (uint64_t)imm;
}

/* exp2(vs1 * scale + row), scale as an FP32 bit pattern. */
static inline uint64_t elk_exp2(uint32_t vd, uint32_t vs1, uint32_t row, uint32_t n,
                                uint32_t scale)
{
    return elk_word(ELK_OP_EXP2, vd, vs1, row, 0, n) | (uint64_t)scale;
}

/* As elk_exp2, rounded to BF16 into ceil(n / 2) registers. */
static inline uint64_t elk_exp2b(uint32_t vd, uint32_t vs1, uint32_t row, uint32_t n,
                                 uint32_t scale)
{
    return elk_word(ELK_OP_EXP2B, vd, vs1, row, 0, n) | (uint64_t)scale;
}

/* RECIP, CEIL, VMOV, RMAX, RSUM, RSUMB, CVTFB, CVTBF. */
static inline uint64_t elk_alu1(uint32_t op, uint32_t vd, uint32_t vs1, uint32_t n)
{
    return elk_word(op, vd, vs1, 0, 0, n);
}

#endif
