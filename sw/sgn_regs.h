#ifndef SGN_REGS_H
#define SGN_REGS_H

#include <stdint.h>

/* REGISTER OFFSETS */
#define SGN_REG_ID              0x0000u
#define SGN_REG_VERSION         0x0004u
#define SGN_REG_STATUS          0x000Cu
#define SGN_REG_SAMPLE_INDEX_LO 0x0010u
#define SGN_REG_SAMPLE_INDEX_HI 0x0014u
#define SGN_REG_GAP_COUNT       0x0018u
#define SGN_REG_GAP_SAMPLES     0x001Cu
#define SGN_REG_DUMP_LOST       0x0020u
#define SGN_REG_STALL_LIMIT     0x0024u
#define SGN_REG_EVENT_DROP      0x0028u
#define SGN_REG_IRQ_STATUS      0x0100u
#define SGN_REG_IRQ_ENABLE      0x0104u
#define SGN_REG_DC_CTRL         0x0200u
#define SGN_REG_BLANK_CTRL      0x0204u
#define SGN_REG_AGC_CTRL        0x0208u
#define SGN_REG_AGC_SEQ         0x020Cu
#define SGN_REG_AGC_L1_BIN0     0x0210u
#define SGN_REG_AGC_L1_BIN1     0x0214u
#define SGN_REG_AGC_L1_BIN2     0x0218u
#define SGN_REG_AGC_L1_BIN3     0x021Cu
#define SGN_REG_AGC_L1_SAT      0x0220u
#define SGN_REG_AGC_L1_BLANK    0x0224u
#define SGN_REG_AGC_L1_POWER    0x0228u
#define SGN_REG_AGC_L5_BIN0     0x0230u
#define SGN_REG_AGC_L5_BIN1     0x0234u
#define SGN_REG_AGC_L5_BIN2     0x0238u
#define SGN_REG_AGC_L5_BIN3     0x023Cu
#define SGN_REG_AGC_L5_SAT      0x0240u
#define SGN_REG_AGC_L5_BLANK    0x0244u
#define SGN_REG_AGC_L5_POWER    0x0248u
#define SGN_REG_CMD             0x0400u
#define SGN_REG_CMD_STATUS      0x0404u
#define SGN_REG_CODE_CTRL       0x0410u
#define SGN_REG_CODE_LEN        0x0414u
#define SGN_REG_LFSR1_POLY      0x0418u
#define SGN_REG_LFSR1_CTRL      0x041Cu
#define SGN_REG_LFSR2_POLY      0x0420u
#define SGN_REG_LFSR2_CTRL      0x0424u
#define SGN_REG_SPACING         0x0428u
#define SGN_REG_SEC_CODE0       0x0430u
#define SGN_REG_SEC_CODE1       0x0434u
#define SGN_REG_SEC_CODE2       0x0438u
#define SGN_REG_SEC_CODE3       0x043Cu
#define SGN_REG_ARM_TARGET_FRAC 0x0440u
#define SGN_REG_ARM_TARGET_LO   0x0444u
#define SGN_REG_ARM_TARGET_HI   0x0448u
#define SGN_REG_ARM_PERIOD_FRAC 0x044Cu
#define SGN_REG_ARM_PERIOD_INT  0x0450u
#define SGN_REG_ARM_EPOCH       0x0454u
#define SGN_REG_ARM_CARR_RATE   0x0458u
#define SGN_REG_ARM_CODE_RATE   0x045Cu
#define SGN_REG_ARM_CODE_OFS    0x0460u
#define SGN_REG_UPD_CARR_RATE   0x0470u
#define SGN_REG_UPD_CODE_RATE   0x0474u
#define SGN_REG_UPD_EPOCH       0x0478u
#define SGN_REG_OFS_RATE        0x0480u
#define SGN_REG_OFS_EPOCH       0x0484u
#define SGN_REG_LOOP_CTRL       0x0490u
#define SGN_REG_LOOP_EDGE       0x0494u
#define SGN_REG_CH_STATE        0x0500u
#define SGN_REG_PROF_K1         0x0600u
#define SGN_REG_PROF_K2         0x0604u
#define SGN_REG_PROF_K3         0x0608u
#define SGN_REG_PROF_KF         0x060Cu
#define SGN_REG_PROF_KFA        0x0610u
#define SGN_REG_PROF_KD1        0x0614u
#define SGN_REG_PROF_KD2        0x0618u
#define SGN_REG_PROF_FREQ_TH    0x061Cu
#define SGN_REG_PROF_PHASE_TH   0x0620u
#define SGN_REG_PROF_CMD        0x0624u
#define SGN_REG_TLP_AID_L1      0x0628u
#define SGN_REG_TLP_AID_L5      0x062Cu
#define SGN_REG_CODE_ADDR       0x0800u
#define SGN_REG_CODE_DATA_LO    0x0804u
#define SGN_REG_CODE_DATA_HI    0x0808u
#define SGN_REG_DMA_CTRL        0x0900u
#define SGN_REG_DMA_STATUS      0x0904u
#define SGN_REG_RING_BASE_LO    0x0908u
#define SGN_REG_RING_BASE_HI    0x090Cu
#define SGN_REG_RING_SIZE_LOG2  0x0910u
#define SGN_REG_RD_PTR          0x0914u
#define SGN_REG_WR_PTR          0x0918u
#define SGN_REG_REC_DROP        0x091Cu
#define SGN_REG_CORR_EN_LO      0x0920u
#define SGN_REG_CORR_EN_HI      0x0924u
#define SGN_REG_MEAS_CTRL       0x0A00u
#define SGN_REG_MEAS_PERIOD     0x0A04u
#define SGN_REG_MEAS_INDEX_LO   0x0A08u
#define SGN_REG_MEAS_INDEX_HI   0x0A0Cu
#define SGN_REG_MEAS_CMD        0x0A10u
#define SGN_REG_MEAS_STATUS     0x0A14u
#define SGN_REG_MEAS_OVERRUN    0x0A18u
#define SGN_REG_ACQ_CTRL        0x0C00u
#define SGN_REG_ACQ_IF          0x0C04u
#define SGN_REG_ACQ_RS_RATE     0x0C08u
#define SGN_REG_ACQ_RS_PERIOD   0x0C0Cu
#define SGN_REG_ACQ_STATUS      0x0C10u
#define SGN_REG_ACQ_UNBROKEN    0x0C14u
#define SGN_REG_ACQ_PUSH_DROP   0x0C18u
#define SGN_REG_ACQ_JOBS_DONE   0x0C1Cu
#define SGN_REG_ACQ_REQ_LO      0x0C20u
#define SGN_REG_ACQ_REQ_HI      0x0C24u
#define SGN_REG_JOB_CODE        0x0C40u
#define SGN_REG_JOB_LFSR1_A     0x0C44u
#define SGN_REG_JOB_LFSR1_B     0x0C48u
#define SGN_REG_JOB_LFSR2_A     0x0C4Cu
#define SGN_REG_JOB_LFSR2_B     0x0C50u
#define SGN_REG_JOB_CODE_RATE   0x0C54u
#define SGN_REG_JOB_SHAPE       0x0C58u
#define SGN_REG_JOB_SCALE       0x0C5Cu
#define SGN_REG_JOB_CENTER      0x0C60u
#define SGN_REG_JOB_STEP        0x0C64u
#define SGN_REG_JOB_WINDOW      0x0C68u
#define SGN_REG_JOB_THRESH      0x0C6Cu
#define SGN_REG_JOB_ARM         0x0C70u
#define SGN_REG_JOB_CODE_RATE0  0x0C74u
#define SGN_REG_JOB_PERIOD0_LO  0x0C78u
#define SGN_REG_JOB_PERIOD0_HI  0x0C7Cu
#define SGN_REG_JOB_PER_AID     0x0C80u
#define SGN_REG_JOB_PUSH        0x0C84u
#define SGN_REG_ACQ_RESULT0     0x0CC0u
#define SGN_REG_REC_CTRL        0x0E00u
#define SGN_REG_LOCK_STALL      0x0E04u
#define SGN_REG_LOCK_DROP       0x0E08u
#define SGN_REG_REC_EVENT_DROP  0x0E0Cu
#define SGN_REG_LOCK_CFG        0x0E10u
#define SGN_REG_LOCK_CODE_OFS   0x0E14u
#define SGN_REG_LPROF_CN0       0x0E20u
#define SGN_REG_LPROF_OUT       0x0E24u
#define SGN_REG_LPROF_HOLD      0x0E28u
#define SGN_REG_LPROF_SLIP      0x0E2Cu
#define SGN_REG_LPROF_SP        0x0E30u
#define SGN_REG_LPROF_SLEW      0x0E34u
#define SGN_REG_LPROF_CMD       0x0E38u
#define SGN_REG_XC_CTRL         0x0E40u
#define SGN_REG_XC_GAP          0x0E44u
#define SGN_REG_XC_TOL          0x0E48u
#define SGN_REG_XC_MOD          0x0E4Cu
#define SGN_REG_XC_INV          0x0E50u
#define SGN_REG_XC_BIT          0x0E54u
#define SGN_REG_XC_TABLE_L1_A   0x0E58u
#define SGN_REG_XC_TABLE_L1_B   0x0E5Cu
#define SGN_REG_XC_TABLE_L5_A   0x0E60u
#define SGN_REG_XC_TABLE_L5_B   0x0E64u
#define SGN_REG_REC_L5_IF           0x0E80u
#define SGN_REG_REC_L5_CODE_RATE0   0x0E84u
#define SGN_REG_REC_L5_PERIOD0_LO   0x0E88u
#define SGN_REG_REC_L5_PERIOD0_HI   0x0E8Cu
#define SGN_REG_REC_L5_PER_AID      0x0E90u
#define SGN_REG_TMPL_SHAPE          0x0EA0u
#define SGN_REG_TMPL_WARM           0x0EA4u
#define SGN_REG_TMPL_SCALE          0x0EA8u
#define SGN_REG_TMPL_STEP           0x0EACu
#define SGN_REG_TMPL_THRESH         0x0EB0u
#define SGN_REG_TMPL_CODE_RATE      0x0EB4u
#define SGN_REG_TMPL_CODE_RATE0     0x0EB8u
#define SGN_REG_TMPL_PERIOD0_LO     0x0EBCu
#define SGN_REG_TMPL_PERIOD0_HI     0x0EC0u
#define SGN_REG_TMPL_PER_AID        0x0EC4u
#define SGN_REG_TMPL_CMD            0x0EC8u
#define SGN_REG_REC_REQ_LO          0x0ED0u
#define SGN_REG_REC_REQ_HI          0x0ED4u
#define SGN_REG_REC_WAIT_LO         0x0ED8u
#define SGN_REG_REC_WAIT_HI         0x0EDCu
#define SGN_REG_LOCK_STATE          0x0F00u

#define SGN_NUM_CHANNELS 60u
#define SGN_CH_STATE(ch) (SGN_REG_CH_STATE + 4u * (uint32_t)(ch))
#define SGN_ACQ_RESULT_REGS 16u
#define SGN_ACQ_RESULT(i) (SGN_REG_ACQ_RESULT0 + 4u * (uint32_t)(i))
#define SGN_LOCK_STATE(ch) (SGN_REG_LOCK_STATE + 4u * (uint32_t)(ch))

/* IDENTIFICATION */
#define SGN_ID_VALUE      0x53474E31u
#define SGN_VERSION_VALUE 0x00010000u

/* STATUS */
#define SGN_STATUS_TIME_LOST (1u << 0)
#define SGN_STATUS_STALLED   (1u << 1)
#define SGN_STATUS_EVENT_DROP (1u << 2)

/* EVENT LOSS COUNTS */
#define SGN_EVENT_DROP_SEQUENCER(v) ((uint32_t)(v) & 0xFFu)
#define SGN_EVENT_DROP_DUMP_LOST(v) (((uint32_t)(v) >> 8) & 0xFFu)

/* INTERRUPT BITS */
#define SGN_IRQ_REC       (1u << 0)
#define SGN_IRQ_DMA_ERR   (1u << 1)
#define SGN_IRQ_REC_DROP  (1u << 2)
#define SGN_IRQ_GAP       (1u << 3)
#define SGN_IRQ_TIME_LOST (1u << 4)
#define SGN_IRQ_DUMP_LOST (1u << 5)
#define SGN_IRQ_STALL     (1u << 6)
#define SGN_IRQ_AGC       (1u << 7)
#define SGN_IRQ_ACQ_DONE  (1u << 8)
#define SGN_IRQ_ACQ_FULL  (1u << 9)
#define SGN_IRQ_LOSS      (1u << 10)
#define SGN_IRQ_RECOVERY  (1u << 11)

/* SAMPLE INTERFACE FIELDS */
#define SGN_DC_CTRL_L1_EN       (1u << 0)
#define SGN_DC_CTRL_L5_EN       (1u << 1)
#define SGN_DC_CTRL_L1_K(k)     (((uint32_t)(k) & 0xFu) << 4)
#define SGN_DC_CTRL_L5_K(k)     (((uint32_t)(k) & 0xFu) << 8)
#define SGN_BLANK_CTRL_L1_EN    (1u << 0)
#define SGN_BLANK_CTRL_L5_EN    (1u << 1)
#define SGN_BLANK_CTRL_RUN(r)   (((uint32_t)(r) & 0x1Fu) << 4)
#define SGN_BLANK_CTRL_HOLD(h)  (((uint32_t)(h) & 0xFFu) << 16)
#define SGN_AGC_CTRL_LOG2(w)    ((uint32_t)(w) & 0x1Fu)

/* CHANNEL COMMANDS */
#define SGN_CMD_NOP    0u
#define SGN_CMD_ASSIGN 1u
#define SGN_CMD_ARM    2u
#define SGN_CMD_RATE   3u
#define SGN_CMD_OFFSET 4u
#define SGN_CMD_STOP   5u
#define SGN_CMD_LOOP   6u
#define SGN_CMD_LOCK   7u
#define SGN_CMD(op, ch)        ((((uint32_t)(op) & 0x7u) << 8) | ((uint32_t)(ch) & 0x3Fu))
#define SGN_CMD_STATUS_BUSY    (1u << 0)

#define SGN_CODE_CTRL_SRC_MEM        (1u << 0)
#define SGN_CODE_CTRL_BOC            (1u << 1)
#define SGN_CODE_CTRL_BAND_L5        (1u << 2)
#define SGN_CODE_CTRL_SEC_LEN_M1(n)  (((uint32_t)(n) & 0x7Fu) << 16)
#define SGN_CODE_LEN_LEN_M1(n)       ((uint32_t)(n) & 0x3FFFu)
#define SGN_CODE_LEN_MEM_BASE(a)     (((uint32_t)(a) & 0x7FFu) << 16)
#define SGN_LFSR_POLY(taps, init)    (((uint32_t)(init) << 16) | ((uint32_t)(taps) & 0xFFFFu))
#define SGN_LFSR_CTRL_STAGES_M1(n)   ((uint32_t)(n) & 0xFu)
#define SGN_LFSR_CTRL_RELOAD_IDX(i)  (((uint32_t)(i) & 0x3FFFu) << 16)
#define SGN_LFSR_CTRL_RELOAD_EN      (1u << 31)
#define SGN_SPACING(narrow, wide)    ((((uint32_t)(wide) & 0x1FFu) << 16) | ((uint32_t)(narrow) & 0x1FFu))
#define SGN_ARM_EPOCH(epoch, sec)    ((((uint32_t)(sec) & 0x7Fu) << 16) | ((uint32_t)(epoch) & 0xFFFFu))

#define SGN_CH_STATE_TAG(v) ((uint32_t)(v) & 0xFFu)
#define SGN_CH_STATE_RUN    (1u << 8)

/* LOOP PROCESSOR FIELDS */
#define SGN_NUM_PROFILES 8u
#define SGN_LOOP_CTRL_ENABLE      (1u << 0)
#define SGN_LOOP_CTRL_PILOT       (1u << 1)
#define SGN_LOOP_CTRL_EDGE_VALID  (1u << 2)
#define SGN_LOOP_CTRL_PROFILE(p)  (((uint32_t)(p) & 0x7u) << 4)
#define SGN_LOOP_CTRL_COH_LEN(n)  (((uint32_t)(n) & 0x1Fu) << 8)
#define SGN_LOOP_EDGE(epoch)      ((uint32_t)(epoch) & 0xFFFFu)
#define SGN_PROF_COEF(mant, shift) \
  ((((uint32_t)(shift) & 0x1Fu) << 16) | ((uint32_t)(mant) & 0xFFFFu))
#define SGN_PROF_FREQ_TH(f_th, f_drop) \
  ((((uint32_t)(f_drop) & 0xFFFFu) << 16) | ((uint32_t)(f_th) & 0xFFFFu))
#define SGN_PROF_PHASE_TH(p_th, lock_cnt, smooth) \
  ((((uint32_t)(smooth) & 0xFu) << 24) | (((uint32_t)(lock_cnt) & 0xFFu) << 16) | \
   ((uint32_t)(p_th) & 0xFFFFu))
#define SGN_PROF_CMD(p)           ((uint32_t)(p) & 0x7u)
#define SGN_TLP_AID_L1_RESET      0x02A8E4Cu
#define SGN_TLP_AID_L5_RESET      0x239E0D6u

/* MEASUREMENT FIELDS */
#define SGN_MEAS_PERIOD_MIN              384u
#define SGN_MEAS_CTRL_PERIODIC           (1u << 0)
#define SGN_MEAS_CMD_LOAD                (1u << 0)
#define SGN_MEAS_CMD_ONESHOT             (1u << 1)
#define SGN_MEAS_STATUS_ONESHOT_PENDING  (1u << 0)
#define SGN_MEAS_STATUS_PERIODIC_ARMED   (1u << 1)
#define SGN_MEAS_STATUS_SET(v)           (((uint32_t)(v) >> 16) & 0xFFFFu)

/* ACQUISITION FIELDS */
#define SGN_ACQ_CTRL_RESET            0x00000500u
#define SGN_ACQ_RS_RATE_RESET         0x11155667u
#define SGN_ACQ_RS_PERIOD_RESET       0x0EFC4000u
#define SGN_ACQ_CTRL_ENABLE           (1u << 0)
#define SGN_ACQ_CTRL_RS_SHIFT(s)      (((uint32_t)(s) & 0xFu) << 8)
#define SGN_ACQ_STATUS_QUEUED(v)      ((uint32_t)(v) & 0xFu)
#define SGN_ACQ_STATUS_BUSY           (1u << 4)
#define SGN_ACQ_STATUS_FROZEN         (1u << 5)
#define SGN_ACQ_STATUS_FULL           (1u << 6)
#define SGN_ACQ_STATUS_CAP_NUM(v)     (((uint32_t)(v) >> 16) & 0xFFFFu)
#define SGN_ACQ_UNBROKEN_COUNT(v)     ((uint32_t)(v) & 0x1FFFFu)

#define SGN_JOB_CODE_SRC_MEM          (1u << 0)
#define SGN_JOB_CODE_BOC              (1u << 1)
#define SGN_JOB_CODE_LEN_M1(n)        (((uint32_t)(n) & 0x3FFFu) << 2)
#define SGN_JOB_CODE_MEM_BASE(a)      (((uint32_t)(a) & 0x7FFu) << 16)
#define SGN_JOB_LFSR_A_TAPS(t)        ((uint32_t)(t) & 0xFFFFu)
#define SGN_JOB_LFSR_A_INIT(i)        (((uint32_t)(i) & 0xFFFFu) << 16)
#define SGN_JOB_LFSR_B_STAGES_M1(n)   ((uint32_t)(n) & 0xFu)
#define SGN_JOB_LFSR_B_RELOAD_EN      (1u << 4)
#define SGN_JOB_LFSR_B_RELOAD_IDX(i)  (((uint32_t)(i) & 0x3FFFu) << 8)
#define SGN_JOB_SHAPE_ID(id)          ((uint32_t)(id) & 0xFFu)
#define SGN_JOB_SHAPE_REUSE           (1u << 8)
#define SGN_JOB_SHAPE_SIZE_16K        (1u << 9)
#define SGN_JOB_SHAPE_K(k)            (((uint32_t)(k) & 0x1Fu) << 10)
#define SGN_JOB_SHAPE_NBINS(n)        (((uint32_t)(n) & 0x7Fu) << 16)
#define SGN_JOB_SHAPE_EXCL(w)         (((uint32_t)(w) & 0x1Fu) << 24)
#define SGN_JOB_SCALE_PROD_SHIFT(s)   ((uint32_t)(s) & 0xFu)
#define SGN_JOB_SCALE_PWR_SHIFT(s)    (((uint32_t)(s) & 0x1Fu) << 8)
#define SGN_JOB_WINDOW_START(l)       ((uint32_t)(l) & 0x3FFFu)
#define SGN_JOB_WINDOW_LEN(n)         (((uint32_t)(n) & 0x7FFFu) << 16)
#define SGN_JOB_THRESH_NOISE(t)       ((uint32_t)(t) & 0xFFFFu)
#define SGN_JOB_THRESH_SECOND(t)      (((uint32_t)(t) & 0xFFFFu) << 16)
#define SGN_JOB_ARM_EN                (1u << 0)
#define SGN_JOB_ARM_SEC_IDX(s)        (((uint32_t)(s) & 0x7Fu) << 1)
#define SGN_JOB_ARM_CH(c)             (((uint32_t)(c) & 0x3Fu) << 8)
#define SGN_JOB_ARM_EPOCH(e)          (((uint32_t)(e) & 0xFFFFu) << 16)
#define SGN_JOB_PUSH_GO               (1u << 0)

/* LOCK MONITOR FIELDS */
#define SGN_NUM_LOCK_PROFILES 4u
#define SGN_NUM_TEMPLATES     2u
#define SGN_XC_ENTRIES        8u
#define SGN_XC_CTRL_RESET             0x18041C20u
#define SGN_XC_BIT_RESET              1227600u
#define SGN_REC_L5_CODE_RATE0_RESET   0x2AAAAAABu
#define SGN_REC_L5_PERIOD0_LO_RESET   0xEFC40000u

#define SGN_REC_CTRL_ENABLE           (1u << 0)
#define SGN_REC_CTRL_MAX_NARROW(n)    (((uint32_t)(n) & 0xFu) << 4)
#define SGN_REC_CTRL_MAX_WARM(n)      (((uint32_t)(n) & 0xFu) << 8)
#define SGN_LOCK_CFG_REC_EN           (1u << 0)
#define SGN_LOCK_CFG_BOC              (1u << 1)
#define SGN_LOCK_CFG_XC_WEAK          (1u << 2)
#define SGN_LOCK_CFG_PILOT            (1u << 3)
#define SGN_LOCK_CFG_PROFILE(p)       (((uint32_t)(p) & 0x3u) << 4)
#define SGN_LOCK_CFG_TMPL             (1u << 6)
#define SGN_LOCK_CFG_START            (1u << 7)
#define SGN_LOCK_CFG_BIT_LEN(n)       (((uint32_t)(n) & 0x1Fu) << 8)
#define SGN_LOCK_CFG_PARTNER(ch)      (((uint32_t)(ch) & 0x3Fu) << 16)
#define SGN_LOCK_CFG_PARTNER_VALID    (1u << 22)
#define SGN_LOCK_CFG_EPOCH_RATIO(r)   (((uint32_t)(r) & 0x7u) << 24)

#define SGN_LPROF_CN0_NW_M(m)         ((uint32_t)(m) & 0x1Fu)
#define SGN_LPROF_CN0_NW_K(k)         (((uint32_t)(k) & 0xFFu) << 8)
#define SGN_LPROF_CN0_BIAS(b)         (((uint32_t)(b) & 0xFFu) << 16)
#define SGN_LPROF_CN0_PLI_TH(t)       (((uint32_t)(t) & 0xFFu) << 24)
#define SGN_LPROF_OUT_W(w)            ((uint32_t)(w) & 0x3Fu)
#define SGN_LPROF_OUT_N(n)            (((uint32_t)(n) & 0xFu) << 8)
#define SGN_LPROF_OUT_NF_K(k)         (((uint32_t)(k) & 0xFu) << 12)
#define SGN_LPROF_OUT_TH(t)           (((uint32_t)(t) & 0xFFFFu) << 16)
#define SGN_LPROF_HOLD_MAX(h)         ((uint32_t)(h) & 0xFFu)
#define SGN_LPROF_HOLD_BS_MIN(n)      (((uint32_t)(n) & 0x3Fu) << 8)
#define SGN_LPROF_HOLD_BS_GAP(n)      (((uint32_t)(n) & 0x3Fu) << 16)
#define SGN_LPROF_SLIP_TH(t)          ((uint32_t)(t) & 0xFFFFu)
#define SGN_LPROF_SP_W(w)             ((uint32_t)(w) & 0x3Fu)
#define SGN_LPROF_SP_N(n)             (((uint32_t)(n) & 0x3Fu) << 8)
#define SGN_LPROF_CMD_PROFILE(p)      ((uint32_t)(p) & 0x3u)

#define SGN_XC_CTRL_LEN(n)            ((uint32_t)(n) & 0x3Fu)
#define SGN_XC_CTRL_HI(n)             (((uint32_t)(n) & 0x3Fu) << 8)
#define SGN_XC_CTRL_LO(n)             (((uint32_t)(n) & 0x3Fu) << 16)
#define SGN_XC_CTRL_WINDOWS(n)        (((uint32_t)(n) & 0xFFu) << 24)
#define SGN_XC_GAP_CN0(g)             ((uint32_t)(g) & 0xFFu)
/* One table entry per byte, entry 4k + i of a band in byte i of word k */
#define SGN_XC_TABLE_CH(ch)           ((uint32_t)(ch) & 0x3Fu)
#define SGN_XC_TABLE_VALID            (1u << 7)

#define SGN_LOCK_STATE_TAG(v)         ((uint32_t)(v) & 0xFFu)
#define SGN_LOCK_STATE_CN0_VALID      (1u << 8)
#define SGN_LOCK_STATE_CN0(v)         (((uint32_t)(v) >> 16) & 0xFFu)
#define SGN_LOCK_STATE_FLAGS(v)       (((uint32_t)(v) >> 24) & 0xFFu)
/* Lock flags, within SGN_LOCK_STATE_FLAGS */
#define SGN_LF_LOOP                   (1u << 0)
#define SGN_LF_MODE(f)                (((uint32_t)(f) >> 1) & 0x3u)
#define SGN_LF_CODE                   (1u << 3)
#define SGN_LF_PHASE                  (1u << 4)
#define SGN_LF_SYNC                   (1u << 5)
#define SGN_LF_SLIP(f)                (((uint32_t)(f) >> 6) & 0x3u)

/* RECOVERY FIELDS */
#define SGN_TMPL_SHAPE_ID(id)         ((uint32_t)(id) & 0xFFu)
#define SGN_TMPL_SHAPE_SIZE_16K       (1u << 9)
#define SGN_TMPL_SHAPE_K(k)           (((uint32_t)(k) & 0x1Fu) << 10)
#define SGN_TMPL_SHAPE_NBINS(n)       (((uint32_t)(n) & 0x7Fu) << 16)
#define SGN_TMPL_SHAPE_EXCL(w)        (((uint32_t)(w) & 0x1Fu) << 24)
#define SGN_TMPL_WARM_NBINS(n)        ((uint32_t)(n) & 0x7Fu)
#define SGN_TMPL_SCALE_PROD_SHIFT(s)  ((uint32_t)(s) & 0xFu)
#define SGN_TMPL_SCALE_PWR_SHIFT(s)   (((uint32_t)(s) & 0x1Fu) << 8)
#define SGN_TMPL_THRESH_NOISE(t)      ((uint32_t)(t) & 0xFFFFu)
#define SGN_TMPL_THRESH_SECOND(t)     (((uint32_t)(t) & 0xFFFFu) << 16)
#define SGN_TMPL_CMD_TEMPLATE(t)      ((uint32_t)(t) & 0x1u)

/* DMA FIELDS */
#define SGN_DMA_CTRL_ENABLE       (1u << 0)
#define SGN_DMA_CTRL_EVENT_EN     (1u << 1)
#define SGN_DMA_STATUS_ERROR      (1u << 0)
#define SGN_DMA_STATUS_IDLE       (1u << 1)
#define SGN_DMA_STATUS_RESP(v)    (((uint32_t)(v) >> 2) & 0x3u)

/* RECORDS */
#define SGN_REC_UNIT_BYTES 32u
#define SGN_REC_CORR       0x01u
#define SGN_REC_MEAS_HDR   0x02u
#define SGN_REC_MEAS_CH    0x03u
#define SGN_REC_ACQ        0x04u
#define SGN_REC_EVENT      0x10u
#define SGN_REC_NO_CHANNEL 0xFFu
#define SGN_CORR_REC_UNITS  2u
#define SGN_EVENT_REC_UNITS 1u
#define SGN_MEAS_HDR_REC_UNITS 1u
#define SGN_MEAS_CH_REC_UNITS  2u
#define SGN_ACQ_REC_UNITS      2u

#define SGN_EV_GAP       0x01u
#define SGN_EV_TIME_LOST 0x02u
#define SGN_EV_DUMP_LOST 0x03u
#define SGN_EV_STALL     0x04u
#define SGN_EV_LOSS          0x05u
#define SGN_EV_FALSE_LOCK    0x06u
#define SGN_EV_RECENTER      0x07u
#define SGN_EV_REQUEUE       0x08u
#define SGN_EV_REACQUIRED    0x09u
#define SGN_EV_DROP          0x0Au
#define SGN_EV_PARTNER_START 0x0Bu
#define SGN_EV_SEC_SYNC      0x0Cu

/* Event arguments: loss cause, false-lock kind, direction, drop cause */
#define SGN_LOSS_OUTAGE      1u
#define SGN_LOSS_STALL       2u
#define SGN_FALSE_SIDE_PEAK  1u
#define SGN_FALSE_XCORR      2u
#define SGN_DIR_ADVANCE      1u
#define SGN_DIR_RETARD       2u
#define SGN_DROP_NO_PATH     1u
#define SGN_DROP_FAILURES    2u
#define SGN_DROP_NO_PARTNER  3u

#define SGN_TL_SATURATED 1u
#define SGN_TL_RESTART   2u
#define SGN_TL_STALL     3u
#define SGN_TL_OVERRANGE 4u

#define SGN_FLAG_LATE      (1u << 0)
#define SGN_FLAG_BLANK     (1u << 1)
#define SGN_FLAG_GAP       (1u << 2)
#define SGN_FLAG_TIME_LOST (1u << 3)
#define SGN_FLAG_SLEWED    (1u << 4)
#define SGN_FLAG_FIRST     (1u << 5)
#define SGN_FLAG_DUMP_LOST (1u << 6)

#define SGN_ACQ_FLAG_DETECTED  (1u << 0)
#define SGN_ACQ_FLAG_ARMED     (1u << 1)
#define SGN_ACQ_FLAG_REUSE_REQ (1u << 2)
#define SGN_ACQ_FLAG_REUSED    (1u << 3)
#define SGN_ACQ_FLAG_NARROW    (1u << 4)
#define SGN_ACQ_FLAG_STALE     (1u << 5)
#define SGN_ACQ_FLAG_WAITED    (1u << 6)
#define SGN_ACQ_FLAG_TIME_LOST (1u << 7)

#define SGN_TAP_VE 0u
#define SGN_TAP_E  1u
#define SGN_TAP_P  2u
#define SGN_TAP_L  3u
#define SGN_TAP_VL 4u
#define SGN_TAP_N  5u
#define SGN_NUM_TAPS 6u

/* Records are little-endian 64-bit words, so the fields are read with shifts
 * rather than C bit fields, whose layout the compiler chooses. */
#define SGN_HDR_TYPE(w)  ((uint32_t)((w) & 0xFFu))
#define SGN_HDR_UNITS(w) ((uint32_t)(((w) >> 8) & 0xFFu))
#define SGN_HDR_CH(w)    ((uint32_t)(((w) >> 16) & 0xFFu))
#define SGN_HDR_TAG(w)   ((uint32_t)(((w) >> 24) & 0xFFu))
#define SGN_HDR_SEQ(w)   ((uint32_t)(((w) >> 32) & 0xFFFFu))
#define SGN_HDR_INFO(w)  ((uint32_t)(((w) >> 48) & 0xFFFFu))

#define SGN_CORR_EPOCH_LOW(w) ((uint32_t)(((w) >> 48) & 0xFFu))
#define SGN_CORR_FLAGS(w)     ((uint32_t)(((w) >> 56) & 0xFFu))
#define SGN_EVENT_CODE(w)     ((uint32_t)(((w) >> 48) & 0xFFu))

#define SGN_WORD_INDEX(w)    ((uint64_t)(w) & 0xFFFFFFFFFFFFull)
#define SGN_WORD_FLAG_CNT(w) ((uint32_t)(((w) >> 48) & 0xFFFFu))
#define SGN_ACC_I(w)         ((int32_t)(uint32_t)((w) & 0xFFFFFFFFu))
#define SGN_ACC_Q(w)         ((int32_t)(uint32_t)((w) >> 32))

struct sgn_rec_corr {
  uint64_t hdr;
  uint64_t index_flag_cnt; /* sample index 47:0, flagged count 63:48 */
  uint64_t acc[SGN_NUM_TAPS]; /* I in 31:0, Q in 63:32 */
};

/* Acquisition record, header word then words 1 to 7 */
#define SGN_ACQ_REC_JOB_ID(w)     ((uint32_t)(((w) >> 48) & 0xFFu))
#define SGN_ACQ_REC_FLAGS(w)      ((uint32_t)(((w) >> 56) & 0xFFu))
#define SGN_ACQ_REC_PEAK(w)       ((uint32_t)((w) & 0xFFFFFFu))
#define SGN_ACQ_REC_SECOND(w)     ((uint32_t)(((w) >> 24) & 0xFFFFFFu))
#define SGN_ACQ_REC_CAP_NUM(w)    ((uint32_t)(((w) >> 48) & 0xFFFFu))
#define SGN_ACQ_REC_NOISE_SUM(w)  ((uint64_t)(w) & 0x3FFFFFFFFFull)
#define SGN_ACQ_REC_NOISE_CNT(w)  ((uint32_t)(((w) >> 38) & 0xFFFFu))
#define SGN_ACQ_REC_BEST_BIN(w)   ((uint32_t)(((w) >> 54) & 0x3Fu))
#define SGN_ACQ_REC_SIZE_16K(w)   ((uint32_t)(((w) >> 60) & 0x1u))
#define SGN_ACQ_REC_LAG(w)        ((uint32_t)((w) & 0x3FFFu))
#define SGN_ACQ_REC_K(w)          ((uint32_t)(((w) >> 16) & 0x1Fu))
#define SGN_ACQ_REC_JOB_TIME(w)   ((uint32_t)((w) >> 32))
#define SGN_ACQ_REC_N_LAST(w)     ((uint64_t)(w) & 0xFFFFFFFFFFFFull)
#define SGN_ACQ_REC_RHO_LAST(w)   ((uint32_t)((w) & 0xFFFFFFFFu))
#define SGN_ACQ_REC_DOPPLER(w)    ((int32_t)(uint32_t)((w) >> 32))
#define SGN_ACQ_REC_PERIOD(w)     ((uint64_t)(w) & 0xFFFFFFFFFFull)

struct sgn_rec_acq {
  uint64_t hdr;
  uint64_t peaks;        /* peak 23:0, second peak 47:24, capture number 63:48 */
  uint64_t noise;        /* noise sum 37:0, count 53:38, best bin 59:54, N is 16,384 in 60 */
  uint64_t lag_k_time;   /* peak lag 13:0, K 20:16, job time 63:32 */
  uint64_t n_last;       /* index of the newest sample 47:0 */
  uint64_t rho_doppler;  /* rho_last 31:0, Doppler 63:32 */
  uint64_t target;       /* code epoch target, 48.16 */
  uint64_t period;       /* code period 39:0, 24.16 */
};

struct sgn_rec_event {
  uint64_t hdr;
  uint64_t index;
  uint64_t arg;
  uint64_t zero;
};

_Static_assert(sizeof(struct sgn_rec_corr) == SGN_CORR_REC_UNITS * SGN_REC_UNIT_BYTES,
               "correlator record size");
_Static_assert(sizeof(struct sgn_rec_event) == SGN_EVENT_REC_UNITS * SGN_REC_UNIT_BYTES,
               "event record size");
_Static_assert(sizeof(struct sgn_rec_acq) == SGN_ACQ_REC_UNITS * SGN_REC_UNIT_BYTES,
               "acquisition record size");

#endif
