/* ----------------------------------------------------------------------------
 * ksc_regs.h : Kouvola-SCL registers, descriptor and record layout
 * ---------------------------------------------------------------------------- */

#ifndef KSC_REGS_H
#define KSC_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets (bytes from the APB base)
 * ============================================================================ */

#define KSC_REG_ID              0x000u
#define KSC_REG_BUILD           0x004u
#define KSC_REG_CTRL            0x008u
#define KSC_REG_STATUS          0x00Cu
#define KSC_REG_IRQ_STATUS      0x010u
#define KSC_REG_IRQ_ENABLE      0x014u
#define KSC_REG_ERR_STATUS      0x018u
#define KSC_REG_ERR_ADDR_LO     0x01Cu
#define KSC_REG_ERR_ADDR_HI     0x020u
#define KSC_REG_CARRIER_CAP     0x024u
#define KSC_REG_ABORT           0x028u
#define KSC_REG_SLOT_DONE       0x02Cu
#define KSC_REG_ABORT_DONE      0x030u
#define KSC_REG_PROD_OVF        0x034u

#define KSC_REG_RES_BASE_LO     0x040u
#define KSC_REG_RES_BASE_HI     0x044u
#define KSC_REG_RES_SIZE        0x048u
#define KSC_REG_RES_PROD        0x04Cu
#define KSC_REG_RES_CONS        0x050u
#define KSC_REG_COAL_COUNT      0x054u
#define KSC_REG_COAL_TIMER      0x058u
#define KSC_REG_PAY_BASE_LO     0x05Cu
#define KSC_REG_PAY_BASE_HI     0x060u

/* descriptor ring c, c = 0 .. 7 */
#define KSC_REG_RING_BASE       0x100u
#define KSC_REG_RING_STRIDE     0x020u
#define KSC_RING_BASE_LO        0x000u
#define KSC_RING_BASE_HI        0x004u
#define KSC_RING_SIZE           0x008u
#define KSC_RING_PROD           0x00Cu
#define KSC_RING_CONS           0x010u
#define KSC_REG_RING(c, reg)    (KSC_REG_RING_BASE + KSC_REG_RING_STRIDE * (uint32_t)(c) + (reg))

/* shadow slot set */
#define KSC_REG_SLOT_NUM        0x200u
#define KSC_REG_SLOT_CTRL       0x204u
#define KSC_REG_COMMIT          0x214u
#define KSC_REG_CTX_STATUS      0x218u
#define KSC_REG_REGION_BASE     0x240u
#define KSC_REG_DEADLINE_BASE   0x260u
#define KSC_REG_RNTI_BASE       0x280u
#define KSC_REG_REGION(c)       (KSC_REG_REGION_BASE + 4u * (uint32_t)(c))
#define KSC_REG_DEADLINE(c)     (KSC_REG_DEADLINE_BASE + 4u * (uint32_t)(c))
#define KSC_REG_RNTI(i)         (KSC_REG_RNTI_BASE + 4u * (uint32_t)(i))

/* gate settings of AL = 2^a, a = 0 .. 4, bits 31:0 in LO and 63:32 in HI */
#define KSC_REG_GATE_AL_BASE    0x2C0u
#define KSC_REG_GATE_AL_STRIDE  0x008u
#define KSC_GATE_AL_NUM         5u
#define KSC_REG_GATE_AL_LO(a)   (KSC_REG_GATE_AL_BASE + KSC_REG_GATE_AL_STRIDE * (uint32_t)(a))
#define KSC_REG_GATE_AL_HI(a)   (KSC_REG_GATE_AL_LO(a) + 4u)

/* counters */
#define KSC_REG_CNT_BASE        0x300u
#define KSC_REG_CNT(n)          (KSC_REG_CNT_BASE + 4u * (uint32_t)(n))
#define KSC_CNT_DESC            0u
#define KSC_CNT_DECODE          1u
#define KSC_CNT_RECORD          2u
#define KSC_CNT_DCI             3u
#define KSC_CNT_EARLY           4u
#define KSC_CNT_GATE            5u
#define KSC_CNT_ERRCODE         6u
#define KSC_CNT_DROPPED         7u
#define KSC_NUM_CNT             8u

/* ============================================================================
 * Dimensions and reset values
 * ============================================================================ */

#define KSC_NUM_CARRIERS        8u
#define KSC_NUM_CTX             2u
#define KSC_NUM_RNTI            16u
#define KSC_RING_LOG_MAX        12u
#define KSC_CARRIER_CAP_MAX     8u

#define KSC_ID_VALUE            0x4B534C12u
#define KSC_CARRIER_CAP_RESET   8u
#define KSC_COAL_COUNT_RESET    1u
#define KSC_SLOT_CTRL_RESET     3u

/* ============================================================================
 * Register fields
 * ============================================================================ */

/* ID: block identifier, major and minor release */
#define KSC_ID_BLOCK_SHIFT          8u
#define KSC_ID_BLOCK_MASK           0xFFFFFF00u
#define KSC_ID_MAJOR_SHIFT          4u
#define KSC_ID_MAJOR_MASK           0x000000F0u
#define KSC_ID_MINOR_SHIFT          0u
#define KSC_ID_MINOR_MASK           0x0000000Fu
#define KSC_ID_BLOCK                0x4B534Cu
#define KSC_ID_MAJOR                1u
#define KSC_ID_MINOR                2u

/* BUILD */
#define KSC_BUILD_NUM_CORES_SHIFT   0u
#define KSC_BUILD_NUM_CORES_MASK    0x00000003u
#define KSC_BUILD_PBCH_EN           (1u << 4)
#define KSC_BUILD_GATE_EN           (1u << 5)

/* CTRL */
#define KSC_CTRL_ENABLE             (1u << 0)

/* STATUS */
#define KSC_STATUS_IDLE             (1u << 0)
#define KSC_STATUS_RES_FULL         (1u << 1)
#define KSC_STATUS_CTX_OPEN_SHIFT   2u
#define KSC_STATUS_CTX_OPEN_MASK    0x0000000Cu
#define KSC_STATUS_ABORT_PEND_SHIFT 8u
#define KSC_STATUS_ABORT_PEND_MASK  0x0000FF00u

/* IRQ_STATUS and IRQ_ENABLE */
#define KSC_IRQ_RESULT              (1u << 0)
#define KSC_IRQ_SLOT_DONE           (1u << 1)
#define KSC_IRQ_ABORT_DONE          (1u << 2)
#define KSC_IRQ_ERROR               (1u << 3)

/* ERR_STATUS */
#define KSC_ERR_REC_WRITE           (1u << 0)
#define KSC_ERR_COMMIT_REJECT       (1u << 1)
#define KSC_ERR_PROD_OVERFLOW       (1u << 2)
#define KSC_ERR_STREAM_DROP         (1u << 3)
#define KSC_ERR_STREAM_OVERRUN      (1u << 4)
#define KSC_ERR_STREAM_TRUNC        (1u << 5)
#define KSC_ERR_DESC_BUS            (1u << 6)
#define KSC_ERR_DESC_INVALID        (1u << 7)
#define KSC_ERR_SIZE_IGNORED        (1u << 8)

/* ERR_ADDR_HI */
#define KSC_ERR_ADDR_HI_MASK        0x000000FFu

/* CARRIER_CAP */
#define KSC_CARRIER_CAP_MASK        0x0000000Fu

/* RES_BASE_LO and RING_BASE_LO: the low address bits are zero */
#define KSC_RES_BASE_LO_MASK        0xFFFFFFE0u
#define KSC_RING_BASE_LO_MASK       0xFFFFFFF0u
#define KSC_PAY_BASE_LO_MASK        0xFFFFFF00u
#define KSC_BASE_HI_MASK            0x000000FFu

/* RES_SIZE and RING_SIZE: log2 of the entries, 0 disables */
#define KSC_SIZE_MASK               0x0000000Fu

/* indices */
#define KSC_INDEX_MASK              0x0000FFFFu

/* COAL_COUNT and COAL_TIMER */
#define KSC_COAL_COUNT_MASK         0x000000FFu
#define KSC_COAL_TIMER_MASK         0x00FFFFFFu

/* SLOT_CTRL */
#define KSC_SLOT_CTRL_ET_EN         (1u << 0)
#define KSC_SLOT_CTRL_GATE_EN       (1u << 1)

/* GATE_AL[a] fields, shifts over the 64-bit pair (HI holds bits 63:32) */
#define KSC_GATE_AL_BASE_SHIFT      0u
#define KSC_GATE_AL_BASE_MASK       0xFFFFu
#define KSC_GATE_AL_SLOPE_SHIFT     16u
#define KSC_GATE_AL_SLOPE_MASK      0xFFFFu
#define KSC_GATE_AL_CURVE_SHIFT     32u
#define KSC_GATE_AL_CURVE_MASK      0xFFFFu
#define KSC_GATE_AL_ORIGIN_SHIFT    48u
#define KSC_GATE_AL_ORIGIN_MASK     0x01FFu

/* COMMIT */
#define KSC_COMMIT_GO               (1u << 0)

/* CTX_STATUS */
#define KSC_CTX_STATUS_OPEN_MASK    0x00000003u
#define KSC_CTX_STATUS_SLOT0_SHIFT  8u
#define KSC_CTX_STATUS_SLOT1_SHIFT  16u
#define KSC_CTX_STATUS_SLOT_MASK    0x000000FFu

/* REGION[c] */
#define KSC_REGION_BASE_SHIFT       0u
#define KSC_REGION_BASE_MASK        0x0000007Fu
#define KSC_REGION_SIZE_SHIFT       16u
#define KSC_REGION_SIZE_MASK        0x000003FFu
#define KSC_REGION(base4, cces)     ((((uint32_t)(base4) & KSC_REGION_BASE_MASK) << KSC_REGION_BASE_SHIFT) | \
                                     (((uint32_t)(cces) & KSC_REGION_SIZE_MASK) << KSC_REGION_SIZE_SHIFT))

/* DEADLINE[c] and RNTI[i] */
#define KSC_DEADLINE_MASK           0x00FFFFFFu
#define KSC_RNTI_VALUE_MASK         0x0000FFFFu

/* ============================================================================
 * Result codes
 * ============================================================================ */

#define KSC_RES_DCI_FOUND           0x01u
#define KSC_RES_NO_DCI              0x02u
#define KSC_RES_CRC_EARLY_STOP      0x03u
#define KSC_RES_GATE_REJECT         0x04u
#define KSC_RES_MIB_FOUND           0x05u
#define KSC_RES_MIB_CRC_FAIL        0x06u
#define KSC_RES_DEADLINE            0x08u
#define KSC_RES_UNDERRUN            0x09u
#define KSC_RES_ABORTED             0x0Au
#define KSC_RES_TRUNCATED           0x0Bu
#define KSC_RES_BUS_ERROR           0x0Cu
#define KSC_RES_BAD_DESCRIPTOR      0x0Du
#define KSC_RES_STALE_SLOT          0x0Eu
#define KSC_RES_UNSUPPORTED         0x0Fu
#define KSC_RES_UCI_FOUND           0x10u
#define KSC_RES_UCI_CRC_FAIL        0x11u
#define KSC_RES_PAY_ERROR           0x12u
#define KSC_RES_FIRST_ERROR         0x08u

/* error codes are 0x08 .. 0x0F and PAY_ERROR */
static inline int ksc_res_is_error(uint32_t code)
{
    return (code >= KSC_RES_FIRST_ERROR && code <= KSC_RES_UNSUPPORTED) || code == KSC_RES_PAY_ERROR;
}

/* ============================================================================
 * Descriptor (16 bytes, little-endian 32-bit words)
 * ============================================================================ */

/* word 0 : CAND_ID
 * word 1 : [7:0] SLOT, [10:8] CARRIER, [13:12] TYPE, [15:14] LIST, [23:16] A, [26:24] AL
 * word 2 : [8:0] CCE, [31:16] RNTI_MASK
 * word 3 : [9:0] CELL_ID, [13:12] LMAX
 * UCI (TYPE 2) in place of A, AL, CCE and RNTI_MASK:
 * word 1 : [26:16] UCI_A
 * word 2 : [11:0] ROW, [30:16] E_UCI */
#define KSC_DESC_BYTES              16u
#define KSC_DESC_WORDS              4u

#define KSC_DESC_CAND_ID_WORD       0u
#define KSC_DESC_SLOT_WORD          1u
#define KSC_DESC_SLOT_SHIFT         0u
#define KSC_DESC_SLOT_MASK          0x000000FFu
#define KSC_DESC_CARRIER_WORD       1u
#define KSC_DESC_CARRIER_SHIFT      8u
#define KSC_DESC_CARRIER_MASK       0x00000007u
#define KSC_DESC_TYPE_WORD          1u
#define KSC_DESC_TYPE_SHIFT         12u
#define KSC_DESC_TYPE_MASK          0x00000003u
#define KSC_DESC_LIST_WORD          1u
#define KSC_DESC_LIST_SHIFT         14u
#define KSC_DESC_LIST_MASK          0x00000003u
#define KSC_DESC_A_WORD             1u
#define KSC_DESC_A_SHIFT            16u
#define KSC_DESC_A_MASK             0x000000FFu
#define KSC_DESC_AL_WORD            1u
#define KSC_DESC_AL_SHIFT           24u
#define KSC_DESC_AL_MASK            0x00000007u
#define KSC_DESC_CCE_WORD           2u
#define KSC_DESC_CCE_SHIFT          0u
#define KSC_DESC_CCE_MASK           0x000001FFu
#define KSC_DESC_RNTI_MASK_WORD     2u
#define KSC_DESC_RNTI_MASK_SHIFT    16u
#define KSC_DESC_RNTI_MASK_MASK     0x0000FFFFu
#define KSC_DESC_CELL_ID_WORD       3u
#define KSC_DESC_CELL_ID_SHIFT      0u
#define KSC_DESC_CELL_ID_MASK       0x000003FFu
#define KSC_DESC_LMAX_WORD          3u
#define KSC_DESC_LMAX_SHIFT         12u
#define KSC_DESC_LMAX_MASK          0x00000003u
#define KSC_DESC_UCI_A_WORD         1u
#define KSC_DESC_UCI_A_SHIFT        16u
#define KSC_DESC_UCI_A_MASK         0x000007FFu
#define KSC_DESC_UCI_ROW_WORD       2u
#define KSC_DESC_UCI_ROW_SHIFT      0u
#define KSC_DESC_UCI_ROW_MASK       0x00000FFFu
#define KSC_DESC_UCI_E_WORD         2u
#define KSC_DESC_UCI_E_SHIFT        16u
#define KSC_DESC_UCI_E_MASK         0x00007FFFu

#define KSC_DESC_TYPE_DCI           0u
#define KSC_DESC_TYPE_PBCH          1u
#define KSC_DESC_TYPE_UCI           2u
#define KSC_DESC_LMAX_4             0u
#define KSC_DESC_LMAX_8             1u
#define KSC_DESC_LMAX_64            2u
#define KSC_LIST_8                  0u
#define KSC_LIST_16                 1u

/* UCI limits */
#define KSC_UCI_A_MIN               12u
#define KSC_UCI_A_MAX               1706u
#define KSC_UCI_ER_MAX              8192u

/* ============================================================================
 * Result record (32 bytes, little-endian 32-bit words)
 * ============================================================================ */

/* word 0 : CAND_ID
 * word 1 : [15:0] SEQ, [20:16] CODE, [23:21] CARRIER, [27:24] RNTI_IDX, [29:28] LIST, [31] PHASE
 * word 2 : [15:0] RING_IDX, [23:16] SLOT, [31:24] A
 * word 3 : [15:0] METRIC, [27:16] payload bits a_128 .. a_139, [30:28] A bits 10:8 (UCI)
 * word 4 .. 7 : payload bits a_0 .. a_127, a_i in bit (i mod 32) of word 4 + i / 32 */
#define KSC_REC_BYTES               32u
#define KSC_REC_WORDS               8u

#define KSC_REC_CAND_ID_WORD        0u
#define KSC_REC_SEQ_WORD            1u
#define KSC_REC_SEQ_SHIFT           0u
#define KSC_REC_SEQ_MASK            0x0000FFFFu
#define KSC_REC_CODE_WORD           1u
#define KSC_REC_CODE_SHIFT          16u
#define KSC_REC_CODE_MASK           0x0000001Fu
#define KSC_REC_CARRIER_WORD        1u
#define KSC_REC_CARRIER_SHIFT       21u
#define KSC_REC_CARRIER_MASK        0x00000007u
#define KSC_REC_RNTI_IDX_WORD       1u
#define KSC_REC_RNTI_IDX_SHIFT      24u
#define KSC_REC_RNTI_IDX_MASK       0x0000000Fu
#define KSC_REC_LIST_WORD           1u
#define KSC_REC_LIST_SHIFT          28u
#define KSC_REC_LIST_MASK           0x00000003u
#define KSC_REC_PHASE_WORD          1u
#define KSC_REC_PHASE_SHIFT         31u
#define KSC_REC_RING_IDX_WORD       2u
#define KSC_REC_RING_IDX_SHIFT      0u
#define KSC_REC_RING_IDX_MASK       0x0000FFFFu
#define KSC_REC_SLOT_WORD           2u
#define KSC_REC_SLOT_SHIFT          16u
#define KSC_REC_SLOT_MASK           0x000000FFu
#define KSC_REC_A_WORD              2u
#define KSC_REC_A_SHIFT             24u
#define KSC_REC_A_MASK              0x000000FFu
#define KSC_REC_A_HI_WORD           3u
#define KSC_REC_A_HI_SHIFT          28u
#define KSC_REC_A_HI_MASK           0x00000007u
#define KSC_REC_METRIC_WORD         3u
#define KSC_REC_METRIC_SHIFT        0u
#define KSC_REC_METRIC_MASK         0x0000FFFFu
#define KSC_REC_PAYLOAD_HI_WORD     3u
#define KSC_REC_PAYLOAD_HI_SHIFT    16u
#define KSC_REC_PAYLOAD_HI_MASK     0x00000FFFu
#define KSC_REC_PAYLOAD_WORD        4u

/* UCI payload slot of producer index p: PAY_BASE + 256 (p mod 2^RES_SIZE), a_i in bit i */
#define KSC_PAY_SLOT_BYTES          256u
#define KSC_PAY_SLOT(base, p, size_log) \
    ((uint64_t)(base) + (uint64_t)KSC_PAY_SLOT_BYTES * ((uint32_t)(p) & ((1u << (size_log)) - 1u)))

#define KSC_FIELD(words, name)      (((words)[KSC_##name##_WORD] >> KSC_##name##_SHIFT) & KSC_##name##_MASK)

/* Entry p of a result ring of 2^size_log entries holds a new record only if
 * its SEQ equals p mod 2^16 and its PHASE is 1 - ((p >> size_log) mod 2). */
static inline int ksc_rec_is_new(const volatile uint32_t *record, uint32_t p, uint32_t size_log)
{
    uint32_t word = record[KSC_REC_SEQ_WORD];
    uint32_t seq = (word >> KSC_REC_SEQ_SHIFT) & KSC_REC_SEQ_MASK;
    uint32_t phase = (word >> KSC_REC_PHASE_SHIFT) & 1u;
    return seq == (p & KSC_REC_SEQ_MASK) && phase == (1u - ((p >> size_log) & 1u));
}

#endif
