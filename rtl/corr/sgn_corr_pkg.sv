// Types and constants private to the correlator engine.
package sgn_corr_pkg;

  import sgn_pkg::*;

  // CHIP WINDOW
  // A slot reaches at most 55 chips past the last prompt chip of the previous
  // slot (64 sample periods plus a 255-period gap at CODE_RATE_MAX), so 58
  // window positions cover VL at chip -1 through VE one chip ahead.
  localparam int WIN_W = 64;
  localparam int WIN_USED = 58;
  localparam int HIST_OFS = WIN_W - WIN_USED;
  localparam int GEN_LEAD = WIN_USED - 1;
  localparam int REL_W = 6;
  localparam int STEP_INT_W = 9;  // whole chips of a gap step
  localparam int STEP_W = STEP_INT_W + PHASE_W;
  localparam int LIM_W = 16;
  localparam int CYCLE_W = 6;
  localparam int MUL_A_W = STEP_INT_W + 1;  // gap count up to 256, signed
  localparam int MUL_B_W = 33;

  // CONTEXT RAM
  // Every channel owns CTX_WORDS words at address {slot, word}.
  localparam int CTX_W = 64;
  localparam int CTX_WORDS = 16;
  localparam int CTX_WORD_AW = 4;
  localparam int CTX_AW = SLOT_W + CTX_WORD_AW;
  localparam int CTX_DEPTH = CH_PER_ENGINE * CTX_WORDS;

  localparam int WORD_HEAD = 0;
  localparam int WORD_GEN = 1;
  localparam int WORD_CODE_HIST = 2;
  localparam int WORD_NOISE_HIST = 3;
  localparam int WORD_TARGET = 4;
  localparam int WORD_PERIOD = 5;
  localparam int WORD_RATE = 6;
  localparam int WORD_CYC = 7;
  localparam int WORD_PHASE = 8;
  localparam int WORD_ACC = 9;  // one word per tap
  localparam int WORD_FLAGS = WORD_ACC + NUM_TAPS;

  // DUMP FIFO
  localparam int DUMP_PTR_W = $clog2(ENG_DUMP_DEPTH);
  localparam int DUMP_CNT_W = $clog2(ENG_DUMP_DEPTH + 1);

  // COMMAND RAM
  // Four groups of a channel share one row, so a read-ahead reads them in one
  // cycle. Each starts on a lane boundary, so a group write enables whole
  // register-file columns. The generation group is stored in flops beside
  // the row. The row count is the slot address space.
  localparam int CMD_DEPTH = 8;
  localparam int CMD_LANE_W = 64;
  localparam int CMD_CFG_PAD = CMD_LANE_W - $bits(chan_cfg_t) % CMD_LANE_W;
  localparam int CMD_ARM_PAD = CMD_LANE_W - $bits(chan_arm_t) % CMD_LANE_W;
  localparam int CMD_OFS_PAD = CMD_LANE_W - $bits(code_ofs_t) % CMD_LANE_W;

  // READ-AHEAD SCHEDULE
  // Cycle 0 is the read-ahead pulse. A context word named RD_* is on the RAM
  // output in that cycle, so it is read one cycle earlier.
  localparam int RD_HEAD = 1;
  localparam int RD_GEN = 2;
  localparam int RD_CODE_HIST = 3;
  localparam int RD_NOISE_HIST = 4;
  localparam int RD_TARGET = 5;
  localparam int RD_PERIOD = 6;
  localparam int RD_CYC = 7;
  localparam int RD_RATE = 8;
  localparam int RD_PHASE = 16;
  localparam int RD_ACC = 20;  // taps in order
  localparam int RD_FLAGS = RD_ACC + NUM_TAPS;
  localparam int PLACE_CYCLE = 3;
  localparam int WIN_CYCLE = 62;
  localparam int WR_TARGET = 60;  // target and period in the first free cycles from here
  localparam int SLOT_LOAD_CYCLE = 63;  // cycle word again, for the NCO load

  // WRITE POSITIONS
  // Offsets into the run of a slot. The generator words of the slot are
  // written from the stepper before the next read-ahead reloads it, its rates
  // at its last sample, and the other words of the slot before it once its
  // accumulators have left.
  localparam int WR_GEN_POS = 1;  // generator, code and noise history
  localparam int WR_ACC_POS = 4;  // taps in order
  localparam int WR_FLAGS_POS = WR_ACC_POS + NUM_TAPS;
  localparam int WR_HEAD_POS = WR_FLAGS_POS + 1;
  localparam int WR_CYC_POS = WR_FLAGS_POS + 2;
  localparam int WR_PHASE_POS = WR_FLAGS_POS + 3;
  localparam int WR_RATE_POS = BLOCK_LEN - 1;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_ARMED = 2'd1,
    ST_RUN   = 2'd2
  } chan_state_e;

  // CONTEXT WORDS
  // The code NCO is held one step behind: chip and carry belong to the last
  // sample processed and code_frac to the next one.
  typedef struct packed {
    logic [4:0]         spare;
    chan_state_e        state;
    logic [TAG_W-1:0]   tag;
    logic               at_start;     // prompt still in the start chip
    logic               first;
    logic               upd_pending;
    logic               ofs_pending;
    logic               ofs_active;
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0]   sec_idx;
    logic [CHIP_W-1:0]  chip;
    logic               carry;
    logic [REL_W-1:0]   lead;         // generator chips ahead of the window base
  } ctx_head_t;

  typedef struct packed {
    logic [2:0]         spare;
    logic [LFSR_W-1:0]  lfsr1;
    logic [LFSR_W-1:0]  lfsr2;
    logic [CHIP_W-1:0]  chip;
    logic [NOISE_W-1:0] noise;
  } ctx_gen_t;

  typedef struct packed {
    logic                  blank;
    logic                  gap;
    logic                  time_lost;
    logic [FLAG_CNT_W-1:0] count;
  } acc_flags_t;

  typedef struct packed {
    logic [23:0]                        spare;
    logic [PERIOD_INT_W+TGT_FRAC_W-1:0] period;
  } ctx_period_t;

  typedef struct packed {
    logic [44:0] spare;
    acc_flags_t  flags;
  } ctx_flags_t;

  typedef struct packed {
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0]        code_rate;
  } ctx_rate_t;

  typedef struct packed {
    logic [CYC_W-1:0]         carr_cyc;
    logic signed [RATE_W-1:0] ofs_rate;
  } ctx_cyc_t;

  typedef struct packed {
    logic [PHASE_W-1:0] code_frac;
    logic [PHASE_W-1:0] carr_phase;
  } ctx_phase_t;

  typedef struct packed {
    logic [7:0] spare;
    acc_pair_t  acc;
  } ctx_acc_t;

  typedef struct packed {
    rate_upd_t              upd;
    logic [CMD_OFS_PAD-1:0] ofs_pad;
    code_ofs_t              ofs;
    logic [CMD_ARM_PAD-1:0] arm_pad;
    chan_arm_t              arm;
    logic [CMD_CFG_PAD-1:0] cfg_pad;
    chan_cfg_t              cfg;
  } cmd_row_t;

  // NCO start values of a slot, loaded at the end of its read-ahead.
  typedef struct packed {
    logic                  run_before;
    logic [PHASE_W-1:0]    code_frac;
    logic [CHIP_W-1:0]     chip;
    logic                  carry;
    logic [STEP_INT_W-1:0] step_int;
    logic                  ge_len;
    logic                  ge_len_m1;
    logic [EPOCH_W-1:0]    epoch;
    logic [SEC_W-1:0]      sec_idx;
    logic [PHASE_W-1:0]    carr_phase;
    logic                  carr_carry;
    logic [CYC_W-1:0]      carr_hi;
    logic [CYC_W-1:0]      carr_cyc;
  } nco_init_t;

  // Everything a slot needs while it runs.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic active;  // both code groups written
    logic [TAG_W-1:0] tag;
    chan_state_e state;  // state at the end of the slot unless running
    band_e band;
    logic [LEN_W-1:0] len_m1;
    logic [SEC_W-1:0] sec_len_m1;
    logic start_en;
    logic [OFF_W-1:0] start_off;
    // rates before and after the dump of this slot
    logic signed [RATE_W-1:0] carr_now;
    logic signed [RATE_W-1:0] carr_after;
    logic [RATE_W-1:0] code_now;
    logic [RATE_W-1:0] code_after;
    logic [RATE_W-1:0] code_eff_now;
    logic [RATE_W-1:0] code_eff_after;
    logic [STEP_W-1:0] code_gap_now;
    logic [STEP_W-1:0] code_gap_after;
    logic [STEP_W-1:0] carr_gap_now;
    logic [STEP_W-1:0] carr_gap_after;
    logic signed [LIM_W-1:0] lim_now;
    logic signed [LIM_W-1:0] lim_after;
    // block
    logic gap_en;  // gap step inside the slot
    logic [OFF_W-1:0] gap_pos;
    logic marker_en;  // channel ran into the marker
    logic marker_valid;
    logic [OFF_W-1:0] marker_off;
    logic [DROP_W-1:0] marker_cnt;  // channel advance
    logic [GAP_W-1:0] marker_idx_cnt;  // index advance
    logic time_lost;
    logic [IDX_W-1:0] start_idx;
    logic meas_en;
    logic [OFF_W-1:0] meas_off;
    // epoch state
    logic at_start;
    logic first;
    logic late;
    logic ofs_now;
    logic signed [RATE_W-1:0] ofs_rate_now;
    logic ofs_after;
    logic signed [RATE_W-1:0] ofs_rate_after;
    logic sec_set_after;  // the epoch after the dump takes sec_idx_after
    logic [SEC_W-1:0] sec_idx_after;
    logic upd_pending_now;
    logic upd_pending_after;
    logic ofs_pending_now;
    logic ofs_pending_after;
  } slot_t;

  // One sample on its way from the NCO stage to the accumulators.
  typedef struct packed {
    logic                    valid;
    logic                    run;
    logic                    first;
    logic [OFF_W-1:0]        off;
    logic                    dump;
    logic                    marker;
    logic                    snap;
    logic [EPOCH_W-1:0]      epoch_prev;
    logic signed [SMP_W-1:0] si;
    logic signed [SMP_W-1:0] sq;
    logic                    blank;
    logic [3:0]              carr_idx;
  } smp_bundle_t;

  // Snapshot fields known at the NCO stage.
  typedef struct packed {
    logic                     running;
    logic [EPOCH_W-1:0]       epoch;
    logic [CHIP_W-1:0]        chip;
    logic [PHASE_W-1:0]       code_frac;
    logic [CYC_W-1:0]         carr_cyc;
    logic [PHASE_W-1:0]       carr_phase;
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0]        code_rate;
  } snap_nco_t;

  // Channel state at the last sample of a slot, as it is written back. The
  // cycle count still lacks the whole cycles and the carry of that sample,
  // and the rates are written at that sample.
  typedef struct packed {
    logic [SLOT_W-1:0]        slot;
    logic                     active;
    chan_state_e              state;
    logic [TAG_W-1:0]         tag;
    logic                     at_start;
    logic                     first;
    logic [REL_W-1:0]         lead;
    logic [EPOCH_W-1:0]       epoch;
    logic [SEC_W-1:0]         sec_idx;
    logic [CHIP_W-1:0]        chip;
    logic                     carry;
    logic [PHASE_W-1:0]       code_frac;
    logic [PHASE_W-1:0]       carr_phase;
    logic [CYC_W-1:0]         carr_cyc;
    logic [STEP_INT_W-1:0]    carr_hi;
    logic                     carr_carry;
    logic                     ofs_active;
    logic signed [RATE_W-1:0] ofs_rate;
    logic                     upd_pending;
    logic                     ofs_pending;
  } slot_final_t;

endpackage
