/* ----------------------------------------------------------------------------
 * header_check.c : register header against the specification and package
 * ---------------------------------------------------------------------------- */

#include <stdio.h>
#include <stdint.h>
#include "ksc_regs.h"

/* ============================================================================
 * Offsets and fields from the register tables of the specification
 * ============================================================================ */

_Static_assert(KSC_REG_ID == 0x000u, "ID");
_Static_assert(KSC_REG_CTRL == 0x008u, "CTRL");
_Static_assert(KSC_REG_IRQ_STATUS == 0x010u, "IRQ_STATUS");
_Static_assert(KSC_REG_ERR_STATUS == 0x018u, "ERR_STATUS");
_Static_assert(KSC_REG_PROD_OVF == 0x034u, "PROD_OVF");
_Static_assert(KSC_REG_RES_BASE_LO == 0x040u, "RES_BASE_LO");
_Static_assert(KSC_REG_COAL_TIMER == 0x058u, "COAL_TIMER");
_Static_assert(KSC_REG_RING(0, KSC_RING_BASE_LO) == 0x100u, "ring 0 base");
_Static_assert(KSC_REG_RING(7, KSC_RING_CONS) == 0x1F0u, "ring 7 consumer");
_Static_assert(KSC_REG_RING(3, KSC_RING_PROD) == 0x16Cu, "ring 3 producer");
_Static_assert(KSC_REG_COMMIT == 0x214u, "COMMIT");
_Static_assert(KSC_REG_CTX_STATUS == 0x218u, "CTX_STATUS");
_Static_assert(KSC_REG_REGION(7) == 0x25Cu, "REGION[7]");
_Static_assert(KSC_REG_DEADLINE(0) == 0x260u, "DEADLINE[0]");
_Static_assert(KSC_REG_RNTI(15) == 0x2BCu, "RNTI[15]");
_Static_assert(KSC_REG_CNT(KSC_CNT_DROPPED) == 0x31Cu, "CNT_DROPPED");
_Static_assert(KSC_REG_GATE_AL_LO(0) == 0x2C0u, "GATE_AL[0] LO");
_Static_assert(KSC_REG_GATE_AL_HI(4) == 0x2E4u, "GATE_AL[4] HI");
_Static_assert(KSC_ID_VALUE == 0x4B534C12u, "ID value");
_Static_assert(((KSC_ID_VALUE & KSC_ID_BLOCK_MASK) >> KSC_ID_BLOCK_SHIFT) == KSC_ID_BLOCK, "ID block");
_Static_assert(((KSC_ID_VALUE & KSC_ID_MAJOR_MASK) >> KSC_ID_MAJOR_SHIFT) == 1u, "ID major release");
_Static_assert(((KSC_ID_VALUE & KSC_ID_MINOR_MASK) >> KSC_ID_MINOR_SHIFT) == 2u, "ID minor release");
_Static_assert(KSC_ID_BLOCK == 0x4B534Cu && KSC_ID_MAJOR == 1u && KSC_ID_MINOR == 2u, "ID fields");
_Static_assert(KSC_IRQ_ERROR == 0x8u, "IRQ ERROR bit");
_Static_assert(KSC_ERR_DESC_INVALID == 0x80u, "ERR DESC_INVALID bit");
_Static_assert(KSC_ERR_SIZE_IGNORED == 0x100u, "ERR SIZE_IGNORED bit");
_Static_assert(KSC_REGION(1, 512) == 0x02000001u, "REGION fields");
_Static_assert(KSC_RES_UNSUPPORTED == 0x0Fu, "UNSUPPORTED code");
_Static_assert(KSC_DESC_RNTI_MASK_WORD * 32u + KSC_DESC_RNTI_MASK_SHIFT == 80u, "RNTI_MASK bits 95:80");
_Static_assert(KSC_DESC_LMAX_WORD * 32u + KSC_DESC_LMAX_SHIFT == 108u, "LMAX bits 109:108");
_Static_assert(KSC_REC_PHASE_WORD * 32u + KSC_REC_PHASE_SHIFT == 63u, "PHASE bit 63");
_Static_assert(KSC_DESC_LIST_WORD * 32u + KSC_DESC_LIST_SHIFT == 46u && KSC_DESC_LIST_MASK == 0x3u, "LIST bits 47:46");
_Static_assert(KSC_REC_LIST_WORD * 32u + KSC_REC_LIST_SHIFT == 60u && KSC_REC_LIST_MASK == 0x3u, "record LIST bits 61:60");
_Static_assert(KSC_LIST_8 == 0u && KSC_LIST_16 == 1u, "LIST values");
_Static_assert(KSC_REC_PAYLOAD_HI_WORD * 32u + KSC_REC_PAYLOAD_HI_SHIFT == 112u, "PAYLOAD_HI bits 123:112");
_Static_assert(KSC_REC_PAYLOAD_WORD * 32u == 128u, "PAYLOAD from bit 128");
_Static_assert(KSC_REC_BYTES == 32u && KSC_DESC_BYTES == 16u, "sizes");
_Static_assert(KSC_REG_PAY_BASE_LO == 0x05Cu && KSC_REG_PAY_BASE_HI == 0x060u, "PAY_BASE");
_Static_assert(KSC_PAY_BASE_LO_MASK == 0xFFFFFF00u, "PAY_BASE 256-byte aligned");
_Static_assert(KSC_DESC_UCI_A_WORD * 32u + KSC_DESC_UCI_A_SHIFT == 48u && KSC_DESC_UCI_A_MASK == 0x7FFu, "UCI_A bits 58:48");
_Static_assert(KSC_DESC_UCI_ROW_WORD * 32u + KSC_DESC_UCI_ROW_SHIFT == 64u && KSC_DESC_UCI_ROW_MASK == 0xFFFu, "ROW bits 75:64");
_Static_assert(KSC_DESC_UCI_E_WORD * 32u + KSC_DESC_UCI_E_SHIFT == 80u && KSC_DESC_UCI_E_MASK == 0x7FFFu, "E_UCI bits 94:80");
_Static_assert(KSC_REC_A_HI_WORD * 32u + KSC_REC_A_HI_SHIFT == 124u, "A_HI bits 126:124");
_Static_assert(KSC_RES_UCI_FOUND == 0x10u && KSC_RES_UCI_CRC_FAIL == 0x11u && KSC_RES_PAY_ERROR == 0x12u, "UCI codes");
_Static_assert(KSC_PAY_SLOT(0x100000000ull, 17u, 4u) == 0x100000100ull, "slot of p = 17 in a ring of 16");

/* ============================================================================
 * Values named as in the package, compared by the check script
 * ============================================================================ */

#define LSB(name) (KSC_##name##_WORD * 32u + KSC_##name##_SHIFT)

struct named_value {
    const char *name;
    uint32_t value;
};

static const struct named_value values[] = {
    {"REG_ID", KSC_REG_ID},
    {"REG_BUILD", KSC_REG_BUILD},
    {"REG_CTRL", KSC_REG_CTRL},
    {"REG_STATUS", KSC_REG_STATUS},
    {"REG_IRQ_STATUS", KSC_REG_IRQ_STATUS},
    {"REG_IRQ_ENABLE", KSC_REG_IRQ_ENABLE},
    {"REG_ERR_STATUS", KSC_REG_ERR_STATUS},
    {"REG_ERR_ADDR_LO", KSC_REG_ERR_ADDR_LO},
    {"REG_ERR_ADDR_HI", KSC_REG_ERR_ADDR_HI},
    {"REG_CARRIER_CAP", KSC_REG_CARRIER_CAP},
    {"REG_ABORT", KSC_REG_ABORT},
    {"REG_SLOT_DONE", KSC_REG_SLOT_DONE},
    {"REG_ABORT_DONE", KSC_REG_ABORT_DONE},
    {"REG_PROD_OVF", KSC_REG_PROD_OVF},
    {"REG_RES_BASE_LO", KSC_REG_RES_BASE_LO},
    {"REG_RES_BASE_HI", KSC_REG_RES_BASE_HI},
    {"REG_RES_SIZE", KSC_REG_RES_SIZE},
    {"REG_RES_PROD", KSC_REG_RES_PROD},
    {"REG_RES_CONS", KSC_REG_RES_CONS},
    {"REG_COAL_COUNT", KSC_REG_COAL_COUNT},
    {"REG_COAL_TIMER", KSC_REG_COAL_TIMER},
    {"REG_PAY_BASE_LO", KSC_REG_PAY_BASE_LO},
    {"REG_PAY_BASE_HI", KSC_REG_PAY_BASE_HI},
    {"REG_RING_BASE", KSC_REG_RING_BASE},
    {"REG_RING_STRIDE", KSC_REG_RING_STRIDE},
    {"RING_BASE_LO", KSC_RING_BASE_LO},
    {"RING_BASE_HI", KSC_RING_BASE_HI},
    {"RING_SIZE", KSC_RING_SIZE},
    {"RING_PROD", KSC_RING_PROD},
    {"RING_CONS", KSC_RING_CONS},
    {"REG_SLOT_NUM", KSC_REG_SLOT_NUM},
    {"REG_SLOT_CTRL", KSC_REG_SLOT_CTRL},
    {"REG_COMMIT", KSC_REG_COMMIT},
    {"REG_CTX_STATUS", KSC_REG_CTX_STATUS},
    {"REG_REGION", KSC_REG_REGION_BASE},
    {"REG_DEADLINE", KSC_REG_DEADLINE_BASE},
    {"REG_RNTI", KSC_REG_RNTI_BASE},
    {"REG_CNT", KSC_REG_CNT_BASE},
    {"REG_GATE_AL", KSC_REG_GATE_AL_BASE},
    {"REG_GATE_AL_STRIDE", KSC_REG_GATE_AL_STRIDE},
    {"GATE_AL_NUM", KSC_GATE_AL_NUM},
    {"ID_BLOCK", KSC_ID_BLOCK},
    {"ID_MAJOR", KSC_ID_MAJOR},
    {"ID_MINOR", KSC_ID_MINOR},
    {"ID_BLOCK_LSB", KSC_ID_BLOCK_SHIFT},
    {"ID_MAJOR_LSB", KSC_ID_MAJOR_SHIFT},
    {"ID_MINOR_LSB", KSC_ID_MINOR_SHIFT},
    {"ID_BLOCK_W", __builtin_popcount(KSC_ID_BLOCK_MASK)},
    {"ID_RELEASE_W", __builtin_popcount(KSC_ID_MAJOR_MASK)},
    {"NUM_CARRIERS", KSC_NUM_CARRIERS},
    {"NUM_CTX", KSC_NUM_CTX},
    {"NUM_RNTI", KSC_NUM_RNTI},
    {"NUM_CNT", KSC_NUM_CNT},
    {"RING_LOG_MAX", KSC_RING_LOG_MAX},
    {"CARRIER_CAP_MAX", KSC_CARRIER_CAP_MAX},
    {"CARRIER_CAP_RESET", KSC_CARRIER_CAP_RESET},
    {"CTRL_ENABLE_BIT", __builtin_ctz(KSC_CTRL_ENABLE)},
    {"STATUS_IDLE_BIT", __builtin_ctz(KSC_STATUS_IDLE)},
    {"STATUS_RES_FULL_BIT", __builtin_ctz(KSC_STATUS_RES_FULL)},
    {"STATUS_CTX_OPEN_LSB", KSC_STATUS_CTX_OPEN_SHIFT},
    {"STATUS_ABORT_PEND_LSB", KSC_STATUS_ABORT_PEND_SHIFT},
    {"IRQ_RESULT_BIT", __builtin_ctz(KSC_IRQ_RESULT)},
    {"IRQ_SLOT_DONE_BIT", __builtin_ctz(KSC_IRQ_SLOT_DONE)},
    {"IRQ_ABORT_DONE_BIT", __builtin_ctz(KSC_IRQ_ABORT_DONE)},
    {"IRQ_ERROR_BIT", __builtin_ctz(KSC_IRQ_ERROR)},
    {"ERR_REC_WRITE", __builtin_ctz(KSC_ERR_REC_WRITE)},
    {"ERR_COMMIT_REJECT", __builtin_ctz(KSC_ERR_COMMIT_REJECT)},
    {"ERR_PROD_OVERFLOW", __builtin_ctz(KSC_ERR_PROD_OVERFLOW)},
    {"ERR_STREAM_DROP", __builtin_ctz(KSC_ERR_STREAM_DROP)},
    {"ERR_STREAM_OVERRUN", __builtin_ctz(KSC_ERR_STREAM_OVERRUN)},
    {"ERR_STREAM_TRUNC", __builtin_ctz(KSC_ERR_STREAM_TRUNC)},
    {"ERR_DESC_BUS", __builtin_ctz(KSC_ERR_DESC_BUS)},
    {"ERR_DESC_INVALID", __builtin_ctz(KSC_ERR_DESC_INVALID)},
    {"ERR_SIZE_IGNORED", __builtin_ctz(KSC_ERR_SIZE_IGNORED)},
    {"SLOT_CTRL_ET_BIT", __builtin_ctz(KSC_SLOT_CTRL_ET_EN)},
    {"SLOT_CTRL_GATE_BIT", __builtin_ctz(KSC_SLOT_CTRL_GATE_EN)},
    {"REGION_BASE_LSB", KSC_REGION_BASE_SHIFT},
    {"REGION_SIZE_LSB", KSC_REGION_SIZE_SHIFT},
    {"CNT_DESC", KSC_CNT_DESC},
    {"CNT_DECODE", KSC_CNT_DECODE},
    {"CNT_RECORD", KSC_CNT_RECORD},
    {"CNT_DCI", KSC_CNT_DCI},
    {"CNT_EARLY", KSC_CNT_EARLY},
    {"CNT_GATE", KSC_CNT_GATE},
    {"CNT_ERRCODE", KSC_CNT_ERRCODE},
    {"CNT_DROPPED", KSC_CNT_DROPPED},
    {"RES_DCI_FOUND", KSC_RES_DCI_FOUND},
    {"RES_NO_DCI", KSC_RES_NO_DCI},
    {"RES_CRC_EARLY_STOP", KSC_RES_CRC_EARLY_STOP},
    {"RES_GATE_REJECT", KSC_RES_GATE_REJECT},
    {"RES_MIB_FOUND", KSC_RES_MIB_FOUND},
    {"RES_MIB_CRC_FAIL", KSC_RES_MIB_CRC_FAIL},
    {"RES_DEADLINE", KSC_RES_DEADLINE},
    {"RES_UNDERRUN", KSC_RES_UNDERRUN},
    {"RES_ABORTED", KSC_RES_ABORTED},
    {"RES_TRUNCATED", KSC_RES_TRUNCATED},
    {"RES_BUS_ERROR", KSC_RES_BUS_ERROR},
    {"RES_BAD_DESCRIPTOR", KSC_RES_BAD_DESCRIPTOR},
    {"RES_STALE_SLOT", KSC_RES_STALE_SLOT},
    {"RES_UNSUPPORTED", KSC_RES_UNSUPPORTED},
    {"RES_UCI_FOUND", KSC_RES_UCI_FOUND},
    {"RES_UCI_CRC_FAIL", KSC_RES_UCI_CRC_FAIL},
    {"RES_PAY_ERROR", KSC_RES_PAY_ERROR},
    {"DESC_DCI", KSC_DESC_TYPE_DCI},
    {"DESC_PBCH", KSC_DESC_TYPE_PBCH},
    {"DESC_UCI", KSC_DESC_TYPE_UCI},
    {"DESC_UCI_A_LSB", LSB(DESC_UCI_A)},
    {"DESC_UCI_ROW_LSB", LSB(DESC_UCI_ROW)},
    {"DESC_UCI_E_LSB", LSB(DESC_UCI_E)},
    {"UCI_A_W", __builtin_popcount(KSC_DESC_UCI_A_MASK)},
    {"UCI_ROW_W", __builtin_popcount(KSC_DESC_UCI_ROW_MASK)},
    {"UCI_E_W", __builtin_popcount(KSC_DESC_UCI_E_MASK)},
    {"UCI_A_MIN", KSC_UCI_A_MIN},
    {"UCI_A_MAX", KSC_UCI_A_MAX},
    {"UCI_ER_MAX", KSC_UCI_ER_MAX},
    {"DESC_CAND_ID_LSB", KSC_DESC_CAND_ID_WORD * 32u},
    {"DESC_SLOT_LSB", LSB(DESC_SLOT)},
    {"DESC_CARRIER_LSB", LSB(DESC_CARRIER)},
    {"DESC_TYPE_LSB", LSB(DESC_TYPE)},
    {"DESC_A_LSB", LSB(DESC_A)},
    {"DESC_AL_LSB", LSB(DESC_AL)},
    {"DESC_CCE_LSB", LSB(DESC_CCE)},
    {"DESC_RNTI_MASK_LSB", LSB(DESC_RNTI_MASK)},
    {"DESC_CELL_ID_LSB", LSB(DESC_CELL_ID)},
    {"DESC_LMAX_LSB", LSB(DESC_LMAX)},
    {"DESC_LIST_LSB", LSB(DESC_LIST)},
    {"LIST_W", __builtin_popcount(KSC_DESC_LIST_MASK)},
    {"LIST_8", KSC_LIST_8},
    {"LIST_16", KSC_LIST_16},
    {"DESC_BYTES", KSC_DESC_BYTES},
    {"REC_CAND_ID_LSB", KSC_REC_CAND_ID_WORD * 32u},
    {"REC_SEQ_LSB", LSB(REC_SEQ)},
    {"REC_CODE_LSB", LSB(REC_CODE)},
    {"REC_CARRIER_LSB", LSB(REC_CARRIER)},
    {"REC_RNTI_IDX_LSB", LSB(REC_RNTI_IDX)},
    {"REC_LIST_LSB", LSB(REC_LIST)},
    {"REC_PHASE_BIT", LSB(REC_PHASE)},
    {"REC_RING_IDX_LSB", LSB(REC_RING_IDX)},
    {"REC_SLOT_LSB", LSB(REC_SLOT)},
    {"REC_A_LSB", LSB(REC_A)},
    {"REC_METRIC_LSB", LSB(REC_METRIC)},
    {"REC_PAYLOAD_HI_LSB", LSB(REC_PAYLOAD_HI)},
    {"REC_PAYLOAD_LO_LSB", KSC_REC_PAYLOAD_WORD * 32u},
    {"REC_BYTES", KSC_REC_BYTES},
    {"REC_UCI_A_HI_LSB", LSB(REC_A_HI)},
    {"REC_UCI_A_HI_W", __builtin_popcount(KSC_REC_A_HI_MASK)},
    {"PAY_SLOT_BYTES", KSC_PAY_SLOT_BYTES},
};

/* ============================================================================
 * Host acceptance rule
 * ============================================================================ */

static int check_acceptance(void)
{
    uint32_t record[KSC_REC_WORDS] = {0};
    int failures = 0;

    /* index 9 of an 8-entry ring is on its second lap, PHASE 0 */
    record[KSC_REC_SEQ_WORD] = 9u;
    failures += !ksc_rec_is_new(record, 9u, 3u);
    failures += ksc_rec_is_new(record, 1u, 3u);
    record[KSC_REC_SEQ_WORD] = 17u | (1u << KSC_REC_PHASE_SHIFT);
    failures += !ksc_rec_is_new(record, 17u, 3u);

    /* the entry left two laps back has the right PHASE and the wrong SEQ */
    record[KSC_REC_SEQ_WORD] = 1u | (1u << KSC_REC_PHASE_SHIFT);
    failures += ksc_rec_is_new(record, 17u, 3u);
    return failures;
}

int main(void)
{
    for (size_t i = 0; i < sizeof values / sizeof values[0]; i++) {
        printf("%s %u\n", values[i].name, (unsigned)values[i].value);
    }
    if (check_acceptance() != 0) {
        printf("acceptance rule FAILED\n");
        return 1;
    }
    return 0;
}
