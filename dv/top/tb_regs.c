/* Register map for the firmware driver, taken from the software header */
#include <stdio.h>
#include <string.h>

#include "lip_cs.h"
#include "lip_phase.h"
#include "lip_regs.h"

/* The header's geometry indices are those of the model */
_Static_assert(LIP_JOB_GEO_CHIRP_A == LIP_GEO_CHIRP_A, "CHIRP_A index");
_Static_assert(LIP_JOB_GEO_BETA == LIP_GEO_BETA, "BETA index");
_Static_assert(LIP_JOB_GEO_DC_FRAC == LIP_GEO_DC_FRAC, "DC_FRAC index");
_Static_assert(LIP_JOB_GEO_DC_AMBIG == LIP_GEO_DC_AMBIG, "DC_AMBIG index");
_Static_assert(LIP_JOB_GEO_PHASE0 == LIP_GEO_PHASE0, "PHASE0 index");
_Static_assert(LIP_JOB_GEO_PHASE1 == LIP_GEO_PHASE1, "PHASE1 index");
_Static_assert(LIP_JOB_GEO_CELL0 == LIP_GEO_CELL0, "CELL0 index");
_Static_assert(LIP_JOB_GEO_CS_EREF == LIP_GEO_CS_EREF, "CS_EREF index");
_Static_assert(LIP_JOB_GEO_CS_SREF == LIP_GEO_CS_SREF, "CS_SREF index");
_Static_assert(LIP_JOB_GEO_CS_CELLREF == LIP_GEO_CS_CELLREF, "CS_CELLREF index");
_Static_assert(LIP_JOB_GEO_CS_G == LIP_GEO_CS_G, "CS_G index");
_Static_assert(LIP_JOB_GEO_CS_W == LIP_GEO_CS_W, "CS_W index");

/* A shift of -1 marks a field that the header gives as a mask only */
struct entry {
    const char *name;
    unsigned address;
    unsigned mask;
    int shift;
};

#define REG(name) {#name, LIP_REG_##name, 0xFFFFFFFFu, -1}
#define FIELD(reg, field, prefix)                                             \
    {#reg "." #field, LIP_REG_##reg, prefix##_##field##_MASK,                 \
     prefix##_##field##_SHIFT}
#define CH_REG(n, name)                                                       \
    {"CH" #n "_" #name, LIP_REG_CH_##name(n), 0xFFFFFFFFu, -1}
#define STAT(n, name)                                                         \
    {"CH" #n "_" #name, LIP_REG_STAT_##name(n), 0xFFFFFFFFu, -1}
#define STATS(n)                                                              \
    STAT(n, PULSES_LO), STAT(n, PULSES_HI), STAT(n, SAMPLES_LO),              \
        STAT(n, SAMPLES_HI), STAT(n, GAP_EVENTS), STAT(n, GAP_PULSES),        \
        STAT(n, GAP_FIRST), STAT(n, DUPLICATES), STAT(n, RESYNCS),            \
        STAT(n, SHORT), STAT(n, LONG), STAT(n, OVERFLOWS),                    \
        STAT(n, WRITE_ERRORS), STAT(n, LAST_COUNT), STAT(n, LAST_VALID),      \
        STAT(n, SUM_I_LO), STAT(n, SUM_I_HI), STAT(n, SUM_Q_LO),              \
        STAT(n, SUM_Q_HI), STAT(n, POWER_LO), STAT(n, POWER_HI)
#define CHANNEL(n)                                                            \
    CH_REG(n, CTRL), CH_REG(n, CFG), CH_REG(n, RING_BASE_LO),                 \
        CH_REG(n, RING_BASE_HI), CH_REG(n, STATUS_BASE_LO),                   \
        CH_REG(n, STATUS_BASE_HI), CH_REG(n, GAP_LIMIT),                      \
        CH_REG(n, DUP_WINDOW), CH_REG(n, RELEASE), STATS(n)
#define GEO(i) {"JOB_GEO" #i, LIP_REG_JOB_GEO(i), 0xFFFFFFFFu, -1}

static const struct entry map[] = {
    /* Global registers and fields */
    REG(ID), REG(VERSION), REG(BUILD), REG(CTRL), REG(CMD), REG(STATUS),
    REG(SUBMIT_RESULT), REG(UPDATE_SLOT), REG(UPDATE_RESULT), REG(IRQ_STATUS),
    REG(IRQ_ENABLE),
    FIELD(BUILD, BUILD, LIP_BUILD), FIELD(BUILD, LOG2_N, LIP_BUILD),
    FIELD(CTRL, QUIESCE, LIP_CTRL), FIELD(CTRL, STEP, LIP_CTRL),
    FIELD(CMD, SUBMIT, LIP_CMD), FIELD(CMD, UPDATE, LIP_CMD),
    FIELD(CMD, RESUME, LIP_CMD), FIELD(CMD, ABORT0, LIP_CMD),
    FIELD(CMD, ABORT1, LIP_CMD),
    FIELD(STATUS, IDLE, LIP_STATUS), FIELD(STATUS, ACTIVE, LIP_STATUS),
    FIELD(STATUS, HELD, LIP_STATUS), FIELD(STATUS, QUIESCED, LIP_STATUS),
    FIELD(STATUS, QUEUE_COUNT, LIP_STATUS), FIELD(STATUS, PASS, LIP_STATUS),
    FIELD(STATUS, SLOT, LIP_STATUS), FIELD(STATUS, DONE_COUNT, LIP_STATUS),
    FIELD(SUBMIT_RESULT, DONE, LIP_SUBMIT_RESULT),
    FIELD(SUBMIT_RESULT, OK, LIP_SUBMIT_RESULT),
    FIELD(SUBMIT_RESULT, REASON, LIP_SUBMIT_RESULT),
    FIELD(SUBMIT_RESULT, SLOT, LIP_SUBMIT_RESULT),
    FIELD(UPDATE_SLOT, SLOT, LIP_UPDATE_SLOT),
    FIELD(UPDATE_RESULT, DONE, LIP_UPDATE_RESULT),
    FIELD(UPDATE_RESULT, OK, LIP_UPDATE_RESULT),
    FIELD(UPDATE_RESULT, REASON, LIP_UPDATE_RESULT),
    FIELD(IRQ_STATUS, JOB_DONE, LIP_IRQ), FIELD(IRQ_STATUS, JOB_ERROR, LIP_IRQ),
    FIELD(IRQ_STATUS, HOLD, LIP_IRQ), FIELD(IRQ_STATUS, OVERFLOW0, LIP_IRQ),
    FIELD(IRQ_STATUS, OVERFLOW1, LIP_IRQ), FIELD(IRQ_STATUS, RESYNC0, LIP_IRQ),
    FIELD(IRQ_STATUS, RESYNC1, LIP_IRQ), FIELD(IRQ_STATUS, GAP0, LIP_IRQ),
    FIELD(IRQ_STATUS, GAP1, LIP_IRQ), FIELD(IRQ_STATUS, WRERR0, LIP_IRQ),
    FIELD(IRQ_STATUS, WRERR1, LIP_IRQ), FIELD(IRQ_STATUS, QUIESCED, LIP_IRQ),
    FIELD(IRQ_STATUS, CFG_REJECT, LIP_IRQ),

    /* Channels, fields shared by both */
    CHANNEL(0), CHANNEL(1),
    {"CHn_CTRL.ENABLE", LIP_REG_CH_CTRL(0), LIP_CH_CTRL_ENABLE_MASK,
     LIP_CH_CTRL_ENABLE_SHIFT},
    {"CHn_CFG.LOG2_NR", LIP_REG_CH_CFG(0), LIP_CH_CFG_LOG2_NR_MASK,
     LIP_CH_CFG_LOG2_NR_SHIFT},
    {"CHn_CFG.LOG2_SLOTS", LIP_REG_CH_CFG(0), LIP_CH_CFG_LOG2_SLOTS_MASK,
     LIP_CH_CFG_LOG2_SLOTS_SHIFT},
    {"CHn_BASE_LO.ADDRESS", LIP_REG_CH_RING_BASE_LO(0), LIP_CH_BASE_LO_MASK,
     -1},
    {"CHn_BASE_HI.ADDRESS", LIP_REG_CH_RING_BASE_HI(0), LIP_CH_BASE_HI_MASK,
     -1},
    {"CHn_LAST_VALID.VALID", LIP_REG_STAT_LAST_VALID(0),
     LIP_STAT_LAST_VALID_MASK, LIP_STAT_LAST_VALID_SHIFT},

    /* Completion records */
    REG(DONE_TAG), REG(DONE_STATUS), REG(DONE_ERR_ADDR_LO),
    REG(DONE_ERR_ADDR_HI), REG(DONE_SLOT_BAD), REG(DONE_NONFINITE),
    REG(DONE_POP),
    FIELD(DONE_TAG, TAG, LIP_DONE_TAG), FIELD(DONE_TAG, SLOT, LIP_DONE_TAG),
    FIELD(DONE_TAG, CHANNEL, LIP_DONE_TAG), FIELD(DONE_TAG, VALID, LIP_DONE_TAG),
    FIELD(DONE_STATUS, ABORTED, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, READ_ERR, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, WRITE_ERR, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, SLOT_BAD, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, SHIFT_SAT, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, NONFINITE, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, ERR_RESP, LIP_DONE_STATUS),
    FIELD(DONE_STATUS, OUT_SAT, LIP_DONE_STATUS),
    {"DONE_ERR_ADDR_HI.ADDRESS", LIP_REG_DONE_ERR_ADDR_HI,
     LIP_DONE_ERR_ADDR_HI_MASK, -1},

    /* Staging bank */
    REG(JOB_CTRL), REG(JOB_SIZE), REG(JOB_CHIRP_LEN), REG(JOB_APERTURE),
    REG(JOB_AZ_START), REG(JOB_P0), REG(JOB_WORK_BASE_LO),
    REG(JOB_WORK_BASE_HI), REG(JOB_OUT_BASE_LO), REG(JOB_OUT_BASE_HI),
    REG(JOB_OUT_STRIDE), REG(JOB_RTABLE_BASE_LO), REG(JOB_RTABLE_BASE_HI),
    REG(JOB_ATABLE_BASE_LO), REG(JOB_ATABLE_BASE_HI), REG(JOB_DCE_BASE_LO),
    REG(JOB_DCE_BASE_HI), REG(JOB_OUT_SCALE), REG(JOB_AUX_BASE_LO),
    REG(JOB_AUX_BASE_HI),
    GEO(0), GEO(1), GEO(2), GEO(3), GEO(4), GEO(5), GEO(6), GEO(7), GEO(8),
    GEO(9), GEO(10), GEO(11), GEO(12), GEO(13), GEO(14), GEO(15), GEO(16),
    GEO(17), GEO(18), GEO(19), GEO(20), GEO(21), GEO(22), GEO(23), GEO(24),
    GEO(25), GEO(26), GEO(27), GEO(28), GEO(29), GEO(30), GEO(31),
    FIELD(JOB_CTRL, TAG, LIP_JOB_CTRL), FIELD(JOB_CTRL, CHANNEL, LIP_JOB_CTRL),
    FIELD(JOB_CTRL, MODE, LIP_JOB_CTRL), FIELD(JOB_CTRL, REPLICA, LIP_JOB_CTRL),
    FIELD(JOB_CTRL, HOLD, LIP_JOB_CTRL), FIELD(JOB_CTRL, FORMAT, LIP_JOB_CTRL),
    FIELD(JOB_CTRL, LOOKS_RG, LIP_JOB_CTRL),
    FIELD(JOB_CTRL, LOOKS_AZ, LIP_JOB_CTRL),
    FIELD(JOB_SIZE, LOG2_NR, LIP_JOB_SIZE),
    FIELD(JOB_SIZE, LOG2_NP, LIP_JOB_SIZE),
    {"JOB_CHIRP_LEN.N_C", LIP_REG_JOB_CHIRP_LEN, LIP_JOB_CHIRP_LEN_MASK, -1},
    {"JOB_APERTURE.L_SA", LIP_REG_JOB_APERTURE, LIP_JOB_APERTURE_MASK, -1},
    {"JOB_AZ_START.AZ_START", LIP_REG_JOB_AZ_START, LIP_JOB_AZ_START_MASK,
     -1},
    {"JOB_BASE_HI.ADDRESS", LIP_REG_JOB_WORK_BASE_HI, LIP_JOB_BASE_HI_MASK,
     -1},
};

/* Constants of the header, for the register map test */
#define CONSTANT(name) {#name, LIP_##name}

static const struct constant {
    const char *name;
    unsigned value;
} constants[] = {
    CONSTANT(ID_VALUE), CONSTANT(VERSION_VALUE), CONSTANT(BUILD_RD),
    CONSTANT(BUILD_CS), CONSTANT(CH_CFG_LOG2_SLOTS_MAX),
    CONSTANT(CH_GAP_LIMIT_RESET), CONSTANT(CH_DUP_WINDOW_RESET),
    CONSTANT(IRQ_ALL_MASK), CONSTANT(JOB_GEO_COUNT),
    CONSTANT(JOB_GEO_DC_AMBIG_MASK),
    CONSTANT(PASS_NONE), CONSTANT(PASS_R), CONSTANT(PASS_A), CONSTANT(PASS_W),
    CONSTANT(PASS_B), CONSTANT(PASS_C), CONSTANT(PASS_D), CONSTANT(PASS_T),
    CONSTANT(PASS_S1), CONSTANT(PASS_S2), CONSTANT(PASS_S3),
    CONSTANT(RSN_OK), CONSTANT(RSN_QUEUE_FULL), CONSTANT(RSN_BAD_SIZE),
    CONSTANT(RSN_BAD_CHIRP), CONSTANT(RSN_BAD_APERTURE), CONSTANT(RSN_BAD_ALIGN),
    CONSTANT(RSN_BAD_LOOKS), CONSTANT(RSN_MODE_ABSENT), CONSTANT(RSN_RELEASED),
    CONSTANT(RSN_NR_MISMATCH), CONSTANT(RSN_BAD_TRIM), CONSTANT(RSN_BAD_FORMAT),
    CONSTANT(RSN_NO_JOB), CONSTANT(RSN_RECORD_FULL),
    CONSTANT(MODE_RD), CONSTANT(MODE_CS), CONSTANT(FORMAT_SLC),
    CONSTANT(FORMAT_POWER_FP32), CONSTANT(FORMAT_POWER_U16),
    CONSTANT(ERR_RESP_SLVERR), CONSTANT(ERR_RESP_DECERR),
    CONSTANT(SLOT_ZERO_FILLED_MASK), CONSTANT(SLOT_PADDED_MASK),
    CONSTANT(SLOT_TRUNCATED_MASK), CONSTANT(SLOT_WRITE_ERROR_MASK),
    CONSTANT(SLOT_ZERO_FILLED_SHIFT), CONSTANT(SLOT_PADDED_SHIFT),
    CONSTANT(SLOT_TRUNCATED_SHIFT), CONSTANT(SLOT_WRITE_ERROR_SHIFT),
    CONSTANT(REG_CH_RELEASE(0)), CONSTANT(REG_CH_RELEASE(1)),
    CONSTANT(REG_CH0_CTRL), CONSTANT(REG_CH0_CFG), CONSTANT(REG_CH0_RING_BASE_LO),
    CONSTANT(REG_CH0_RING_BASE_HI), CONSTANT(REG_CH0_STATUS_BASE_LO),
    CONSTANT(REG_CH0_STATUS_BASE_HI), CONSTANT(REG_CH0_GAP_LIMIT),
    CONSTANT(REG_CH0_DUP_WINDOW), CONSTANT(REG_CH1_CTRL), CONSTANT(REG_CH1_CFG),
    CONSTANT(REG_CH1_RING_BASE_LO), CONSTANT(REG_CH1_RING_BASE_HI),
    CONSTANT(REG_CH1_STATUS_BASE_LO), CONSTANT(REG_CH1_STATUS_BASE_HI),
    CONSTANT(REG_CH1_GAP_LIMIT), CONSTANT(REG_CH1_DUP_WINDOW),
    CONSTANT(REG_CH0_RELEASE), CONSTANT(REG_CH1_RELEASE),
};

/* Value of a header constant named without its LIP_ prefix */
int tb_reg_constant(const char *name, int *value)
{
    size_t i;

    for (i = 0; i < sizeof constants / sizeof constants[0]; i++) {
        if (strcmp(constants[i].name, name))
            continue;
        *value = (int)constants[i].value;
        return 0;
    }
    fprintf(stderr, "tb_reg_constant: %s is not in the register header\n", name);
    return -1;
}

/* Header entry of a name, REGISTER or REGISTER.FIELD */
static const struct entry *map_find(const char *name)
{
    size_t i;

    for (i = 0; i < sizeof map / sizeof map[0]; i++)
        if (!strcmp(map[i].name, name))
            return &map[i];
    return NULL;
}

/* Address, lsb and width of a name, from the lowest run of ones of its mask */
int tb_reg_lookup(const char *name, int *address, int *lsb, int *width)
{
    const struct entry *found = map_find(name);
    unsigned mask;
    int low = 0, count = 0;

    if (!found) {
        fprintf(stderr, "tb_reg_lookup: %s is not in the register header\n", name);
        return -1;
    }
    mask = found->mask;
    while (!(mask & 1u) && low < 32) {
        mask >>= 1;
        low++;
    }
    while (mask & 1u) {
        mask >>= 1;
        count++;
    }
    *address = (int)found->address;
    *lsb = low;
    *width = count;
    return 0;
}

/* The whole header mask of a name, so that stray bits outside the lowest run
   of ones, which tb_reg_lookup does not see, still show */
int tb_reg_mask(const char *name, int *mask)
{
    const struct entry *found = map_find(name);

    if (!found) {
        fprintf(stderr, "tb_reg_mask: %s is not in the register header\n", name);
        return -1;
    }
    *mask = (int)found->mask;
    return 0;
}

/* The SHIFT macro of a field, which must be the lowest bit of its mask */
int tb_reg_shift(const char *name, int *shift)
{
    const struct entry *found = map_find(name);

    if (!found || found->shift < 0)
        return -1;
    *shift = found->shift;
    return 0;
}
