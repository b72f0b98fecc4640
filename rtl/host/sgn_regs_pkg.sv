// Register map, field positions and decode helpers of the host register block.
package sgn_regs_pkg;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;

  // ADDRESS MAP
  localparam logic [AXIL_AW-1:0] ADDR_ID = 16'h0000;
  localparam logic [AXIL_AW-1:0] ADDR_VERSION = 16'h0004;
  localparam logic [AXIL_AW-1:0] ADDR_STATUS = 16'h000C;
  localparam logic [AXIL_AW-1:0] ADDR_SAMPLE_INDEX_LO = 16'h0010;
  localparam logic [AXIL_AW-1:0] ADDR_SAMPLE_INDEX_HI = 16'h0014;
  localparam logic [AXIL_AW-1:0] ADDR_GAP_COUNT = 16'h0018;
  localparam logic [AXIL_AW-1:0] ADDR_GAP_SAMPLES = 16'h001C;
  localparam logic [AXIL_AW-1:0] ADDR_DUMP_LOST = 16'h0020;
  localparam logic [AXIL_AW-1:0] ADDR_STALL_LIMIT = 16'h0024;
  localparam logic [AXIL_AW-1:0] ADDR_EVENT_DROP = 16'h0028;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_STATUS = 16'h0100;
  localparam logic [AXIL_AW-1:0] ADDR_IRQ_ENABLE = 16'h0104;
  localparam logic [AXIL_AW-1:0] ADDR_DC_CTRL = 16'h0200;
  localparam logic [AXIL_AW-1:0] ADDR_BLANK_CTRL = 16'h0204;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_CTRL = 16'h0208;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_SEQ = 16'h020C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN0 = 16'h0210;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN1 = 16'h0214;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN2 = 16'h0218;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BIN3 = 16'h021C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_SAT = 16'h0220;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_BLANK = 16'h0224;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L1_POWER = 16'h0228;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN0 = 16'h0230;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN1 = 16'h0234;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN2 = 16'h0238;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BIN3 = 16'h023C;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_SAT = 16'h0240;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_BLANK = 16'h0244;
  localparam logic [AXIL_AW-1:0] ADDR_AGC_L5_POWER = 16'h0248;
  localparam logic [AXIL_AW-1:0] ADDR_CMD = 16'h0400;
  localparam logic [AXIL_AW-1:0] ADDR_CMD_STATUS = 16'h0404;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_CTRL = 16'h0410;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_LEN = 16'h0414;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR1_POLY = 16'h0418;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR1_CTRL = 16'h041C;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR2_POLY = 16'h0420;
  localparam logic [AXIL_AW-1:0] ADDR_LFSR2_CTRL = 16'h0424;
  localparam logic [AXIL_AW-1:0] ADDR_SPACING = 16'h0428;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE0 = 16'h0430;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE1 = 16'h0434;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE2 = 16'h0438;
  localparam logic [AXIL_AW-1:0] ADDR_SEC_CODE3 = 16'h043C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_FRAC = 16'h0440;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_LO = 16'h0444;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_TARGET_HI = 16'h0448;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_PERIOD_FRAC = 16'h044C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_PERIOD_INT = 16'h0450;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_EPOCH = 16'h0454;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CARR_RATE = 16'h0458;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CODE_RATE = 16'h045C;
  localparam logic [AXIL_AW-1:0] ADDR_ARM_CODE_OFS = 16'h0460;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_CARR_RATE = 16'h0470;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_CODE_RATE = 16'h0474;
  localparam logic [AXIL_AW-1:0] ADDR_UPD_EPOCH = 16'h0478;
  localparam logic [AXIL_AW-1:0] ADDR_OFS_RATE = 16'h0480;
  localparam logic [AXIL_AW-1:0] ADDR_OFS_EPOCH = 16'h0484;
  localparam logic [AXIL_AW-1:0] ADDR_LOOP_CTRL = 16'h0490;
  localparam logic [AXIL_AW-1:0] ADDR_LOOP_EDGE = 16'h0494;
  localparam logic [AXIL_AW-1:0] ADDR_CH_STATE = 16'h0500;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_K1 = 16'h0600;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_K2 = 16'h0604;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_K3 = 16'h0608;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_KF = 16'h060C;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_KFA = 16'h0610;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_KD1 = 16'h0614;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_KD2 = 16'h0618;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_FREQ_TH = 16'h061C;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_PHASE_TH = 16'h0620;
  localparam logic [AXIL_AW-1:0] ADDR_PROF_CMD = 16'h0624;
  localparam logic [AXIL_AW-1:0] ADDR_TLP_AID_L1 = 16'h0628;
  localparam logic [AXIL_AW-1:0] ADDR_TLP_AID_L5 = 16'h062C;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_ADDR = 16'h0800;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_DATA_LO = 16'h0804;
  localparam logic [AXIL_AW-1:0] ADDR_CODE_DATA_HI = 16'h0808;
  localparam logic [AXIL_AW-1:0] ADDR_DMA_CTRL = 16'h0900;
  localparam logic [AXIL_AW-1:0] ADDR_DMA_STATUS = 16'h0904;
  localparam logic [AXIL_AW-1:0] ADDR_RING_BASE_LO = 16'h0908;
  localparam logic [AXIL_AW-1:0] ADDR_RING_BASE_HI = 16'h090C;
  localparam logic [AXIL_AW-1:0] ADDR_RING_SIZE_LOG2 = 16'h0910;
  localparam logic [AXIL_AW-1:0] ADDR_RD_PTR = 16'h0914;
  localparam logic [AXIL_AW-1:0] ADDR_WR_PTR = 16'h0918;
  localparam logic [AXIL_AW-1:0] ADDR_REC_DROP = 16'h091C;
  localparam logic [AXIL_AW-1:0] ADDR_CORR_EN_LO = 16'h0920;
  localparam logic [AXIL_AW-1:0] ADDR_CORR_EN_HI = 16'h0924;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_CTRL = 16'h0A00;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_PERIOD = 16'h0A04;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_INDEX_LO = 16'h0A08;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_INDEX_HI = 16'h0A0C;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_CMD = 16'h0A10;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_STATUS = 16'h0A14;
  localparam logic [AXIL_AW-1:0] ADDR_MEAS_OVERRUN = 16'h0A18;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_CTRL = 16'h0C00;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_IF = 16'h0C04;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_RS_RATE = 16'h0C08;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_RS_PERIOD = 16'h0C0C;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_STATUS = 16'h0C10;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_UNBROKEN = 16'h0C14;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_PUSH_DROP = 16'h0C18;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_JOBS_DONE = 16'h0C1C;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_REQ_LO = 16'h0C20;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_REQ_HI = 16'h0C24;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_CODE = 16'h0C40;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LFSR1_A = 16'h0C44;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LFSR1_B = 16'h0C48;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LFSR2_A = 16'h0C4C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_LFSR2_B = 16'h0C50;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_CODE_RATE = 16'h0C54;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_SHAPE = 16'h0C58;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_SCALE = 16'h0C5C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_CENTER = 16'h0C60;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_STEP = 16'h0C64;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_WINDOW = 16'h0C68;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_THRESH = 16'h0C6C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_ARM = 16'h0C70;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_CODE_RATE0 = 16'h0C74;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PERIOD0_LO = 16'h0C78;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PERIOD0_HI = 16'h0C7C;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PER_AID = 16'h0C80;
  localparam logic [AXIL_AW-1:0] ADDR_JOB_PUSH = 16'h0C84;
  localparam logic [AXIL_AW-1:0] ADDR_ACQ_RESULT0 = 16'h0CC0;
  localparam logic [AXIL_AW-1:0] ADDR_REC_CTRL = 16'h0E00;
  localparam logic [AXIL_AW-1:0] ADDR_LOCK_STALL = 16'h0E04;
  localparam logic [AXIL_AW-1:0] ADDR_LOCK_DROP = 16'h0E08;
  localparam logic [AXIL_AW-1:0] ADDR_REC_EVENT_DROP = 16'h0E0C;
  localparam logic [AXIL_AW-1:0] ADDR_LOCK_CFG = 16'h0E10;
  localparam logic [AXIL_AW-1:0] ADDR_LOCK_CODE_OFS = 16'h0E14;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_CN0 = 16'h0E20;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_OUT = 16'h0E24;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_HOLD = 16'h0E28;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_SLIP = 16'h0E2C;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_SP = 16'h0E30;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_SLEW = 16'h0E34;
  localparam logic [AXIL_AW-1:0] ADDR_LPROF_CMD = 16'h0E38;
  localparam logic [AXIL_AW-1:0] ADDR_XC_CTRL = 16'h0E40;
  localparam logic [AXIL_AW-1:0] ADDR_XC_GAP = 16'h0E44;
  localparam logic [AXIL_AW-1:0] ADDR_XC_TOL = 16'h0E48;
  localparam logic [AXIL_AW-1:0] ADDR_XC_MOD = 16'h0E4C;
  localparam logic [AXIL_AW-1:0] ADDR_XC_INV = 16'h0E50;
  localparam logic [AXIL_AW-1:0] ADDR_XC_BIT = 16'h0E54;
  localparam logic [AXIL_AW-1:0] ADDR_XC_TABLE_L1_A = 16'h0E58;
  localparam logic [AXIL_AW-1:0] ADDR_XC_TABLE_L1_B = 16'h0E5C;
  localparam logic [AXIL_AW-1:0] ADDR_XC_TABLE_L5_A = 16'h0E60;
  localparam logic [AXIL_AW-1:0] ADDR_XC_TABLE_L5_B = 16'h0E64;
  localparam logic [AXIL_AW-1:0] ADDR_REC_L5_IF = 16'h0E80;
  localparam logic [AXIL_AW-1:0] ADDR_REC_L5_CODE_RATE0 = 16'h0E84;
  localparam logic [AXIL_AW-1:0] ADDR_REC_L5_PERIOD0_LO = 16'h0E88;
  localparam logic [AXIL_AW-1:0] ADDR_REC_L5_PERIOD0_HI = 16'h0E8C;
  localparam logic [AXIL_AW-1:0] ADDR_REC_L5_PER_AID = 16'h0E90;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_SHAPE = 16'h0EA0;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_WARM = 16'h0EA4;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_SCALE = 16'h0EA8;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_STEP = 16'h0EAC;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_THRESH = 16'h0EB0;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_CODE_RATE = 16'h0EB4;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_CODE_RATE0 = 16'h0EB8;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_PERIOD0_LO = 16'h0EBC;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_PERIOD0_HI = 16'h0EC0;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_PER_AID = 16'h0EC4;
  localparam logic [AXIL_AW-1:0] ADDR_TMPL_CMD = 16'h0EC8;
  localparam logic [AXIL_AW-1:0] ADDR_REC_REQ_LO = 16'h0ED0;
  localparam logic [AXIL_AW-1:0] ADDR_REC_REQ_HI = 16'h0ED4;
  localparam logic [AXIL_AW-1:0] ADDR_REC_WAIT_LO = 16'h0ED8;
  localparam logic [AXIL_AW-1:0] ADDR_REC_WAIT_HI = 16'h0EDC;
  localparam logic [AXIL_AW-1:0] ADDR_LOCK_STATE = 16'h0F00;

  localparam logic [AXIL_AW-1:0] WORD_ADDR_MASK = 16'hFFFC;
  localparam logic [AXIL_DW-1:0] ID_VALUE = 32'h5347_4E31;
  localparam logic [AXIL_DW-1:0] VERSION_VALUE = 32'h0001_0000;

  // Channel state words sit at ADDR_CH_STATE + 4 * channel.
  localparam logic [AXIL_AW-1:0] CH_STATE_END = ADDR_CH_STATE + AXIL_AW'(4 * NUM_CHANNELS);

  // ACQ_RESULT0 to ACQ_RESULT15 hold the eight words of the last acquisition
  // record, low half first.
  localparam int ACQ_RESULT_REGS = 2 * ACQ_REC_UNITS * REC_UNIT_BEATS;
  localparam int ACQ_RESULT_IDX_W = $clog2(ACQ_RESULT_REGS);
  localparam logic [AXIL_AW-1:0] ACQ_RESULT_END = ADDR_ACQ_RESULT0 + AXIL_AW'(4 * ACQ_RESULT_REGS);

  // Register-array entries of the lock monitor sit at ADDR_LOCK_STATE + 4 * channel.
  localparam logic [AXIL_AW-1:0] LOCK_STATE_END = ADDR_LOCK_STATE + AXIL_AW'(4 * NUM_CHANNELS);

  // PLAIN READ-WRITE REGISTERS
  localparam int RW_STALL_LIMIT = 0;
  localparam int RW_CODE_CTRL = 1;
  localparam int RW_CODE_LEN = 2;
  localparam int RW_LFSR1_POLY = 3;
  localparam int RW_LFSR1_CTRL = 4;
  localparam int RW_LFSR2_POLY = 5;
  localparam int RW_LFSR2_CTRL = 6;
  localparam int RW_SPACING = 7;
  localparam int RW_SEC_CODE0 = 8;
  localparam int RW_ARM_TARGET_FRAC = 12;
  localparam int RW_ARM_TARGET_LO = 13;
  localparam int RW_ARM_TARGET_HI = 14;
  localparam int RW_ARM_PERIOD_FRAC = 15;
  localparam int RW_ARM_PERIOD_INT = 16;
  localparam int RW_ARM_EPOCH = 17;
  localparam int RW_ARM_CARR_RATE = 18;
  localparam int RW_ARM_CODE_RATE = 19;
  localparam int RW_ARM_CODE_OFS = 20;
  localparam int RW_UPD_CARR_RATE = 21;
  localparam int RW_UPD_CODE_RATE = 22;
  localparam int RW_UPD_EPOCH = 23;
  localparam int RW_OFS_RATE = 24;
  localparam int RW_OFS_EPOCH = 25;
  localparam int RW_CODE_DATA_LO = 26;
  localparam int RW_DMA_CTRL = 27;
  localparam int RW_RING_BASE_LO = 28;
  localparam int RW_RING_BASE_HI = 29;
  localparam int RW_RD_PTR = 30;
  localparam int RW_CORR_EN_LO = 31;
  localparam int RW_CORR_EN_HI = 32;
  localparam int RW_LOOP_EDGE = 33;
  localparam int RW_PROF_K1 = 34;  // K1, K2, K3, KF, KFA, KD1, KD2 in turn
  localparam int RW_PROF_FREQ_TH = 41;
  localparam int RW_PROF_PHASE_TH = 42;
  localparam int RW_TLP_AID_L1 = 43;
  localparam int RW_TLP_AID_L5 = 44;
  localparam int RW_MEAS_CTRL = 45;
  localparam int RW_MEAS_PERIOD = 46;
  localparam int RW_MEAS_INDEX_LO = 47;
  localparam int RW_MEAS_INDEX_HI = 48;
  localparam int RW_ACQ_CTRL = 49;
  localparam int RW_ACQ_IF = 50;
  localparam int RW_ACQ_RS_RATE = 51;
  localparam int RW_ACQ_RS_PERIOD = 52;
  localparam int RW_JOB_CODE = 53;
  localparam int RW_JOB_LFSR1_A = 54;
  localparam int RW_JOB_LFSR1_B = 55;
  localparam int RW_JOB_LFSR2_A = 56;
  localparam int RW_JOB_LFSR2_B = 57;
  localparam int RW_JOB_CODE_RATE = 58;
  localparam int RW_JOB_SHAPE = 59;
  localparam int RW_JOB_SCALE = 60;
  localparam int RW_JOB_CENTER = 61;
  localparam int RW_JOB_STEP = 62;
  localparam int RW_JOB_WINDOW = 63;
  localparam int RW_JOB_THRESH = 64;
  localparam int RW_JOB_ARM = 65;
  localparam int RW_JOB_CODE_RATE0 = 66;
  localparam int RW_JOB_PERIOD0_LO = 67;
  localparam int RW_JOB_PERIOD0_HI = 68;
  localparam int RW_JOB_PER_AID = 69;
  localparam int NUM_RW = 70;

  localparam logic [AXIL_AW-1:0] RW_ADDR[NUM_RW] = '{
      ADDR_STALL_LIMIT,
      ADDR_CODE_CTRL,
      ADDR_CODE_LEN,
      ADDR_LFSR1_POLY,
      ADDR_LFSR1_CTRL,
      ADDR_LFSR2_POLY,
      ADDR_LFSR2_CTRL,
      ADDR_SPACING,
      ADDR_SEC_CODE0,
      ADDR_SEC_CODE1,
      ADDR_SEC_CODE2,
      ADDR_SEC_CODE3,
      ADDR_ARM_TARGET_FRAC,
      ADDR_ARM_TARGET_LO,
      ADDR_ARM_TARGET_HI,
      ADDR_ARM_PERIOD_FRAC,
      ADDR_ARM_PERIOD_INT,
      ADDR_ARM_EPOCH,
      ADDR_ARM_CARR_RATE,
      ADDR_ARM_CODE_RATE,
      ADDR_ARM_CODE_OFS,
      ADDR_UPD_CARR_RATE,
      ADDR_UPD_CODE_RATE,
      ADDR_UPD_EPOCH,
      ADDR_OFS_RATE,
      ADDR_OFS_EPOCH,
      ADDR_CODE_DATA_LO,
      ADDR_DMA_CTRL,
      ADDR_RING_BASE_LO,
      ADDR_RING_BASE_HI,
      ADDR_RD_PTR,
      ADDR_CORR_EN_LO,
      ADDR_CORR_EN_HI,
      ADDR_LOOP_EDGE,
      ADDR_PROF_K1,
      ADDR_PROF_K2,
      ADDR_PROF_K3,
      ADDR_PROF_KF,
      ADDR_PROF_KFA,
      ADDR_PROF_KD1,
      ADDR_PROF_KD2,
      ADDR_PROF_FREQ_TH,
      ADDR_PROF_PHASE_TH,
      ADDR_TLP_AID_L1,
      ADDR_TLP_AID_L5,
      ADDR_MEAS_CTRL,
      ADDR_MEAS_PERIOD,
      ADDR_MEAS_INDEX_LO,
      ADDR_MEAS_INDEX_HI,
      ADDR_ACQ_CTRL,
      ADDR_ACQ_IF,
      ADDR_ACQ_RS_RATE,
      ADDR_ACQ_RS_PERIOD,
      ADDR_JOB_CODE,
      ADDR_JOB_LFSR1_A,
      ADDR_JOB_LFSR1_B,
      ADDR_JOB_LFSR2_A,
      ADDR_JOB_LFSR2_B,
      ADDR_JOB_CODE_RATE,
      ADDR_JOB_SHAPE,
      ADDR_JOB_SCALE,
      ADDR_JOB_CENTER,
      ADDR_JOB_STEP,
      ADDR_JOB_WINDOW,
      ADDR_JOB_THRESH,
      ADDR_JOB_ARM,
      ADDR_JOB_CODE_RATE0,
      ADDR_JOB_PERIOD0_LO,
      ADDR_JOB_PERIOD0_HI,
      ADDR_JOB_PER_AID
  };

  // Writable bits, the others read as zero
  localparam logic [AXIL_DW-1:0] RW_MASK[NUM_RW] = '{
      32'h0000_FFFF,
      32'h007F_0007,
      32'h07FF_3FFF,
      32'hFFFF_FFFF,
      32'hBFFF_000F,
      32'hFFFF_FFFF,
      32'hBFFF_000F,
      32'h01FF_01FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_FFFF,
      32'h00FF_FFFF,
      32'h007F_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'hFFFF_FFFF,
      32'h0000_0003,
      32'hFFFF_FFE0,
      32'h0000_00FF,
      32'hFFFF_FFE0,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF,
      32'h0000_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'h001F_FFFF,
      32'hFFFF_FFFF,
      32'h0FFF_FFFF,
      32'h03FF_FFFF,
      32'h03FF_FFFF,
      32'h0000_0001,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_FFFF,
      32'h0000_0F01,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h07FF_FFFF,
      32'hFFFF_FFFF,
      32'h003F_FF1F,
      32'hFFFF_FFFF,
      32'h003F_FF1F,
      32'hFFFF_FFFF,
      32'h1F7F_7FFF,
      32'h0000_1F0F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h7FFF_3FFF,
      32'hFFFF_FFFF,
      32'hFFFF_3FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF
  };

  localparam logic [AXIL_DW-1:0] STALL_LIMIT_RESET = 32'd64;
  localparam logic [AXIL_DW-1:0] MEAS_PERIOD_RESET = 32'd6_138_000;
  localparam logic [AXIL_DW-1:0] ACQ_CTRL_RESET = 32'h0000_0500;  // RS_SHIFT 5

  function automatic logic [AXIL_DW-1:0] rw_reset(input int reg_idx);
    case (reg_idx)
      RW_STALL_LIMIT: return STALL_LIMIT_RESET;
      RW_TLP_AID_L1: return AXIL_DW'(AID_L1_RESET);
      RW_TLP_AID_L5: return AXIL_DW'(AID_L5_RESET);
      RW_MEAS_PERIOD: return MEAS_PERIOD_RESET;
      RW_ACQ_CTRL: return ACQ_CTRL_RESET;
      RW_ACQ_RS_RATE: return RS_RATE_RESET;
      RW_ACQ_RS_PERIOD: return RS_PERIOD_RESET;
      default: return '0;
    endcase
  endfunction

  // LOCK AND RECOVERY READ-WRITE REGISTERS
  localparam int LOCK_RW_REC_CTRL = 0;
  localparam int LOCK_RW_LOCK_STALL = 1;
  localparam int LOCK_RW_LOCK_CFG = 2;
  localparam int LOCK_RW_LOCK_CODE_OFS = 3;
  localparam int LOCK_RW_LPROF_CN0 = 4;
  localparam int LOCK_RW_LPROF_OUT = 5;
  localparam int LOCK_RW_LPROF_HOLD = 6;
  localparam int LOCK_RW_LPROF_SLIP = 7;
  localparam int LOCK_RW_LPROF_SP = 8;
  localparam int LOCK_RW_LPROF_SLEW = 9;
  localparam int LOCK_RW_XC_CTRL = 10;
  localparam int LOCK_RW_XC_GAP = 11;
  localparam int LOCK_RW_XC_TOL = 12;
  localparam int LOCK_RW_XC_MOD = 13;
  localparam int LOCK_RW_XC_INV = 14;
  localparam int LOCK_RW_XC_BIT = 15;
  localparam int LOCK_RW_XC_TABLE = 16;  // L1_A, L1_B, L5_A, L5_B in turn
  localparam int LOCK_RW_REC_L5_IF = 20;
  localparam int LOCK_RW_REC_L5_CODE_RATE0 = 21;
  localparam int LOCK_RW_REC_L5_PERIOD0_LO = 22;
  localparam int LOCK_RW_REC_L5_PERIOD0_HI = 23;
  localparam int LOCK_RW_REC_L5_PER_AID = 24;
  localparam int LOCK_RW_TMPL_SHAPE = 25;
  localparam int LOCK_RW_TMPL_WARM = 26;
  localparam int LOCK_RW_TMPL_SCALE = 27;
  localparam int LOCK_RW_TMPL_STEP = 28;
  localparam int LOCK_RW_TMPL_THRESH = 29;
  localparam int LOCK_RW_TMPL_CODE_RATE = 30;
  localparam int LOCK_RW_TMPL_CODE_RATE0 = 31;
  localparam int LOCK_RW_TMPL_PERIOD0_LO = 32;
  localparam int LOCK_RW_TMPL_PERIOD0_HI = 33;
  localparam int LOCK_RW_TMPL_PER_AID = 34;
  localparam int NUM_LOCK_RW = 35;

  localparam logic [AXIL_AW-1:0] LOCK_RW_ADDR[NUM_LOCK_RW] = '{
      ADDR_REC_CTRL,
      ADDR_LOCK_STALL,
      ADDR_LOCK_CFG,
      ADDR_LOCK_CODE_OFS,
      ADDR_LPROF_CN0,
      ADDR_LPROF_OUT,
      ADDR_LPROF_HOLD,
      ADDR_LPROF_SLIP,
      ADDR_LPROF_SP,
      ADDR_LPROF_SLEW,
      ADDR_XC_CTRL,
      ADDR_XC_GAP,
      ADDR_XC_TOL,
      ADDR_XC_MOD,
      ADDR_XC_INV,
      ADDR_XC_BIT,
      ADDR_XC_TABLE_L1_A,
      ADDR_XC_TABLE_L1_B,
      ADDR_XC_TABLE_L5_A,
      ADDR_XC_TABLE_L5_B,
      ADDR_REC_L5_IF,
      ADDR_REC_L5_CODE_RATE0,
      ADDR_REC_L5_PERIOD0_LO,
      ADDR_REC_L5_PERIOD0_HI,
      ADDR_REC_L5_PER_AID,
      ADDR_TMPL_SHAPE,
      ADDR_TMPL_WARM,
      ADDR_TMPL_SCALE,
      ADDR_TMPL_STEP,
      ADDR_TMPL_THRESH,
      ADDR_TMPL_CODE_RATE,
      ADDR_TMPL_CODE_RATE0,
      ADDR_TMPL_PERIOD0_LO,
      ADDR_TMPL_PERIOD0_HI,
      ADDR_TMPL_PER_AID
  };

  localparam logic [AXIL_DW-1:0] LOCK_RW_MASK[NUM_LOCK_RW] = '{
      32'h0000_0FF1,
      32'hFFFF_FFFF,
      32'h077F_1FFF,
      32'hFFFF_FFFF,
      32'hFFFF_FF1F,
      32'hFFFF_FF3F,
      32'h003F_3FFF,
      32'h0000_FFFF,
      32'h0000_3F3F,
      32'hFFFF_FFFF,
      32'hFF3F_3F3F,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hBFBF_BFBF,
      32'hBFBF_BFBF,
      32'hBFBF_BFBF,
      32'hBFBF_BFBF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF,
      32'h1F7F_7EFF,
      32'h0000_007F,
      32'h0000_1F0F,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'hFFFF_FFFF,
      32'h0000_00FF,
      32'hFFFF_FFFF
  };

  // 32 bits, 28 and 4 in agreement, 24 windows
  localparam logic [AXIL_DW-1:0] XC_CTRL_RESET = 32'h1804_1C20;
  localparam logic [AXIL_DW-1:0] XC_BIT_RESET = 32'd1_227_600;  // 20 ms
  localparam logic [AXIL_DW-1:0] REC_L5_CODE_RATE0_RESET = 32'h2AAA_AAAB;  // 2^32 / 6
  localparam logic [AXIL_DW-1:0] REC_L5_PERIOD0_LO_RESET = 32'hEFC4_0000;  // 61380 samples

  function automatic logic [AXIL_DW-1:0] lock_rw_reset(input int reg_idx);
    case (reg_idx)
      LOCK_RW_XC_CTRL: return XC_CTRL_RESET;
      LOCK_RW_XC_BIT: return XC_BIT_RESET;
      LOCK_RW_REC_L5_CODE_RATE0: return REC_L5_CODE_RATE0_RESET;
      LOCK_RW_REC_L5_PERIOD0_LO: return REC_L5_PERIOD0_LO_RESET;
      default: return '0;
    endcase
  endfunction

  // STATUS BITS
  localparam int STATUS_TIME_LOST = 0;
  localparam int STATUS_STALLED = 1;
  localparam int STATUS_EVENT_DROP = 2;

  // EVENT_DROP FIELDS
  // Both counts are EVENT_DROP_W wide.
  localparam int EVENT_DROP_SEQ_LSB = 0;
  localparam int EVENT_DROP_DUMP_LSB = 8;

  // COMMAND WORDS
  localparam int CMD_OP_LSB = 8;
  localparam int MEAS_CMD_LOAD = 0;
  localparam int MEAS_CMD_ONESHOT = 1;
  localparam int JOB_PUSH_GO = 0;

  // ACQUISITION FIELDS
  // A one-bit field is named by its bit, a wider one by _LSB and _W.
  localparam int ACQ_CTRL_ENABLE = 0;
  localparam int ACQ_CTRL_RS_SHIFT_LSB = 8;
  localparam int ACQ_CTRL_RS_SHIFT_W = RS_SHIFT_W;
  localparam int ACQ_STATUS_QUEUED_LSB = 0;
  localparam int ACQ_STATUS_QUEUED_W = $clog2(JOB_Q_DEPTH + 1);
  localparam int ACQ_STATUS_BUSY = 4;
  localparam int ACQ_STATUS_FROZEN = 5;
  localparam int ACQ_STATUS_FULL = 6;
  localparam int ACQ_STATUS_CAP_NUM_LSB = 16;
  localparam int ACQ_STATUS_CAP_NUM_W = CAP_NUM_W;
  localparam int ACQ_UNBROKEN_COUNT_LSB = 0;
  localparam int ACQ_UNBROKEN_COUNT_W = CAP_CNT_W;
  localparam int JOB_CODE_SRC_MEM = 0;
  localparam int JOB_CODE_BOC = 1;
  localparam int JOB_CODE_LEN_M1_LSB = 2;
  localparam int JOB_CODE_LEN_M1_W = LEN_W;
  localparam int JOB_CODE_MEM_BASE_LSB = 16;
  localparam int JOB_CODE_MEM_BASE_W = CODE_AW;
  localparam int JOB_LFSR_A_TAPS_LSB = 0;
  localparam int JOB_LFSR_A_TAPS_W = LFSR_W;
  localparam int JOB_LFSR_A_INIT_LSB = 16;
  localparam int JOB_LFSR_A_INIT_W = LFSR_W;
  localparam int JOB_LFSR_B_STAGES_M1_LSB = 0;
  localparam int JOB_LFSR_B_STAGES_M1_W = LFSR_STG_W;
  localparam int JOB_LFSR_B_RELOAD_EN = 4;
  localparam int JOB_LFSR_B_RELOAD_IDX_LSB = 8;
  localparam int JOB_LFSR_B_RELOAD_IDX_W = CHIP_W;
  localparam int JOB_SHAPE_ID_LSB = 0;
  localparam int JOB_SHAPE_ID_W = JOB_ID_W;
  localparam int JOB_SHAPE_REUSE = 8;
  localparam int JOB_SHAPE_SIZE_16K = 9;
  localparam int JOB_SHAPE_K_LSB = 10;
  localparam int JOB_SHAPE_K_W = K_W;
  localparam int JOB_SHAPE_NBINS_LSB = 16;
  localparam int JOB_SHAPE_NBINS_W = NBINS_W;
  localparam int JOB_SHAPE_EXCL_LSB = 24;
  localparam int JOB_SHAPE_EXCL_W = EXCL_W;
  localparam int JOB_SCALE_PROD_SHIFT_LSB = 0;
  localparam int JOB_SCALE_PROD_SHIFT_W = PROD_SHIFT_W;
  localparam int JOB_SCALE_PWR_SHIFT_LSB = 8;
  localparam int JOB_SCALE_PWR_SHIFT_W = PWR_SHIFT_W;
  localparam int JOB_WINDOW_START_LSB = 0;
  localparam int JOB_WINDOW_START_W = FFT_AW;
  localparam int JOB_WINDOW_LEN_LSB = 16;
  localparam int JOB_WINDOW_LEN_W = FFT_AW + 1;
  localparam int JOB_THRESH_NOISE_LSB = 0;
  localparam int JOB_THRESH_NOISE_W = TH_W;
  localparam int JOB_THRESH_SECOND_LSB = 16;
  localparam int JOB_THRESH_SECOND_W = TH_W;
  localparam int JOB_ARM_EN = 0;
  localparam int JOB_ARM_SEC_IDX_LSB = 1;
  localparam int JOB_ARM_SEC_IDX_W = SEC_W;
  localparam int JOB_ARM_CH_LSB = 8;
  localparam int JOB_ARM_CH_W = CH_W;
  localparam int JOB_ARM_EPOCH_LSB = 16;
  localparam int JOB_ARM_EPOCH_W = EPOCH_W;

  // LOCK AND RECOVERY FIELDS
  localparam int REC_CTRL_ENABLE = 0;
  localparam int REC_CTRL_MAX_NARROW_LSB = 4;
  localparam int REC_CTRL_MAX_NARROW_W = FAIL_W;
  localparam int REC_CTRL_MAX_WARM_LSB = 8;
  localparam int REC_CTRL_MAX_WARM_W = FAIL_W;
  localparam int LOCK_CFG_REC_EN = 0;
  localparam int LOCK_CFG_BOC = 1;
  localparam int LOCK_CFG_XC_WEAK = 2;
  localparam int LOCK_CFG_PILOT = 3;
  localparam int LOCK_CFG_PROFILE_LSB = 4;
  localparam int LOCK_CFG_PROFILE_W = LPROF_W;
  localparam int LOCK_CFG_TMPL = 6;
  localparam int LOCK_CFG_START = 7;
  localparam int LOCK_CFG_BIT_LEN_LSB = 8;
  localparam int LOCK_CFG_BIT_LEN_W = BIT_LEN_W;
  localparam int LOCK_CFG_PARTNER_LSB = 16;
  localparam int LOCK_CFG_PARTNER_W = CH_W;
  localparam int LOCK_CFG_PARTNER_VALID = 22;
  localparam int LOCK_CFG_EPOCH_RATIO_LSB = 24;
  localparam int LOCK_CFG_EPOCH_RATIO_W = EPOCH_RATIO_W;
  localparam int LPROF_CN0_NW_M_LSB = 0;
  localparam int LPROF_CN0_NW_M_W = NW_M_W;
  localparam int LPROF_CN0_NW_K_LSB = 8;
  localparam int LPROF_CN0_NW_K_W = NW_K_W;
  localparam int LPROF_CN0_BIAS_LSB = 16;
  localparam int LPROF_CN0_BIAS_W = CN0_W;
  localparam int LPROF_CN0_PLI_TH_LSB = 24;
  localparam int LPROF_CN0_PLI_TH_W = PLI_TH_W;
  localparam int LPROF_OUT_W_LSB = 0;
  localparam int LPROF_OUT_W_W = OUT_W_W;
  localparam int LPROF_OUT_N_LSB = 8;
  localparam int LPROF_OUT_N_W = OUT_N_W;
  localparam int LPROF_OUT_NF_K_LSB = 12;
  localparam int LPROF_OUT_NF_K_W = NF_K_W;
  localparam int LPROF_OUT_TH_LSB = 16;
  localparam int LPROF_OUT_TH_W = OUT_TH_W;
  localparam int LPROF_HOLD_MAX_LSB = 0;
  localparam int LPROF_HOLD_MAX_W = HOLD_W;
  localparam int LPROF_HOLD_BS_MIN_LSB = 8;
  localparam int LPROF_HOLD_BS_MIN_W = HIST_CNT_W;
  localparam int LPROF_HOLD_BS_GAP_LSB = 16;
  localparam int LPROF_HOLD_BS_GAP_W = HIST_CNT_W;
  localparam int LPROF_SLIP_TH_LSB = 0;
  localparam int LPROF_SLIP_TH_W = ANG_W;
  localparam int LPROF_SP_W_LSB = 0;
  localparam int LPROF_SP_W_W = SP_W_W;
  localparam int LPROF_SP_N_LSB = 8;
  localparam int LPROF_SP_N_W = SP_W_W;
  localparam int LPROF_CMD_PROFILE_LSB = 0;
  localparam int LPROF_CMD_PROFILE_W = LPROF_W;
  localparam int XC_CTRL_LEN_LSB = 0;
  localparam int XC_CTRL_LEN_W = XC_CNT_W;
  localparam int XC_CTRL_HI_LSB = 8;
  localparam int XC_CTRL_HI_W = XC_CNT_W;
  localparam int XC_CTRL_LO_LSB = 16;
  localparam int XC_CTRL_LO_W = XC_CNT_W;
  localparam int XC_CTRL_WINDOWS_LSB = 24;
  localparam int XC_CTRL_WINDOWS_W = XC_WIN_W;
  localparam int XC_GAP_CN0_LSB = 0;
  localparam int XC_GAP_CN0_W = CN0_W;
  // Each XC_TABLE word holds four entries, entry k of the word in byte k.
  localparam int XC_WORD_ENTRIES = 4;
  localparam int XC_TABLE_CH_LSB = 0;
  localparam int XC_TABLE_CH_W = CH_W;
  localparam int XC_TABLE_VALID = 7;
  localparam int TMPL_SHAPE_ID_LSB = 0;
  localparam int TMPL_SHAPE_ID_W = JOB_ID_W;
  localparam int TMPL_SHAPE_SIZE_16K = 9;
  localparam int TMPL_SHAPE_K_LSB = 10;
  localparam int TMPL_SHAPE_K_W = K_W;
  localparam int TMPL_SHAPE_NBINS_LSB = 16;
  localparam int TMPL_SHAPE_NBINS_W = NBINS_W;
  localparam int TMPL_SHAPE_EXCL_LSB = 24;
  localparam int TMPL_SHAPE_EXCL_W = EXCL_W;
  localparam int TMPL_WARM_NBINS_LSB = 0;
  localparam int TMPL_WARM_NBINS_W = NBINS_W;
  localparam int TMPL_SCALE_PROD_SHIFT_LSB = 0;
  localparam int TMPL_SCALE_PROD_SHIFT_W = PROD_SHIFT_W;
  localparam int TMPL_SCALE_PWR_SHIFT_LSB = 8;
  localparam int TMPL_SCALE_PWR_SHIFT_W = PWR_SHIFT_W;
  localparam int TMPL_THRESH_NOISE_LSB = 0;
  localparam int TMPL_THRESH_NOISE_W = TH_W;
  localparam int TMPL_THRESH_SECOND_LSB = 16;
  localparam int TMPL_THRESH_SECOND_W = TH_W;
  localparam int TMPL_CMD_TEMPLATE_LSB = 0;
  localparam int TMPL_CMD_TEMPLATE_W = 1;
  localparam int LOCK_STATE_TAG_LSB = 0;
  localparam int LOCK_STATE_TAG_W = TAG_W;
  localparam int LOCK_STATE_CN0_VALID = 8;
  localparam int LOCK_STATE_CN0_LSB = 16;
  localparam int LOCK_STATE_CN0_W = CN0_W;
  localparam int LOCK_STATE_FLAGS_LSB = 24;
  localparam int LOCK_STATE_FLAGS_W = 8;

  // Merges a write into an old value under the byte strobes.
  function automatic logic [AXIL_DW-1:0] merge_strobes(input logic [AXIL_DW-1:0] old_value,
                                                       input logic [AXIL_DW-1:0] new_value,
                                                       input logic [AXIL_DW/8-1:0] strobes);
    logic [AXIL_DW-1:0] merged;
    for (int byte_idx = 0; byte_idx < AXIL_DW / 8; byte_idx++) begin
      merged[byte_idx*8+:8] = strobes[byte_idx] ? new_value[byte_idx*8+:8] :
          old_value[byte_idx*8+:8];
    end
    return merged;
  endfunction

  function automatic logic is_ch_state(input logic [AXIL_AW-1:0] word_addr);
    return word_addr >= ADDR_CH_STATE && word_addr < CH_STATE_END;
  endfunction

  function automatic logic is_acq_result(input logic [AXIL_AW-1:0] word_addr);
    return word_addr >= ADDR_ACQ_RESULT0 && word_addr < ACQ_RESULT_END;
  endfunction

  function automatic logic is_lock_state(input logic [AXIL_AW-1:0] word_addr);
    return word_addr >= ADDR_LOCK_STATE && word_addr < LOCK_STATE_END;
  endfunction

  // Every address that answers OKAY, read-only ones included
  function automatic logic addr_mapped(input logic [AXIL_AW-1:0] word_addr);
    logic hit;
    hit = is_ch_state(word_addr) || is_acq_result(word_addr) || is_lock_state(word_addr);
    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      hit |= (word_addr == RW_ADDR[reg_idx]);
    end
    for (int reg_idx = 0; reg_idx < NUM_LOCK_RW; reg_idx++) begin
      hit |= (word_addr == LOCK_RW_ADDR[reg_idx]);
    end
    case (word_addr)
      ADDR_ID, ADDR_VERSION, ADDR_STATUS, ADDR_SAMPLE_INDEX_LO, ADDR_SAMPLE_INDEX_HI,
          ADDR_GAP_COUNT, ADDR_GAP_SAMPLES, ADDR_DUMP_LOST, ADDR_EVENT_DROP, ADDR_IRQ_STATUS,
          ADDR_IRQ_ENABLE, ADDR_DC_CTRL, ADDR_BLANK_CTRL, ADDR_AGC_CTRL, ADDR_AGC_SEQ,
          ADDR_AGC_L1_BIN0, ADDR_AGC_L1_BIN1, ADDR_AGC_L1_BIN2, ADDR_AGC_L1_BIN3,
          ADDR_AGC_L1_SAT, ADDR_AGC_L1_BLANK, ADDR_AGC_L1_POWER, ADDR_AGC_L5_BIN0,
          ADDR_AGC_L5_BIN1, ADDR_AGC_L5_BIN2, ADDR_AGC_L5_BIN3, ADDR_AGC_L5_SAT,
          ADDR_AGC_L5_BLANK, ADDR_AGC_L5_POWER, ADDR_CMD, ADDR_CMD_STATUS, ADDR_CODE_ADDR,
          ADDR_CODE_DATA_HI, ADDR_DMA_STATUS, ADDR_RING_SIZE_LOG2, ADDR_WR_PTR, ADDR_REC_DROP,
          ADDR_LOOP_CTRL, ADDR_PROF_CMD, ADDR_MEAS_CMD, ADDR_MEAS_STATUS, ADDR_MEAS_OVERRUN,
          ADDR_ACQ_STATUS, ADDR_ACQ_UNBROKEN, ADDR_ACQ_PUSH_DROP, ADDR_ACQ_JOBS_DONE,
          ADDR_ACQ_REQ_LO, ADDR_ACQ_REQ_HI, ADDR_JOB_PUSH, ADDR_LOCK_DROP, ADDR_REC_EVENT_DROP,
          ADDR_LPROF_CMD, ADDR_TMPL_CMD, ADDR_REC_REQ_LO, ADDR_REC_REQ_HI, ADDR_REC_WAIT_LO,
          ADDR_REC_WAIT_HI:
      hit = 1'b1;
      default: ;
    endcase
    return hit;
  endfunction

endpackage
