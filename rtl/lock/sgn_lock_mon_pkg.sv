// Channel state, widths and per-report schedule of the lock monitor.
package sgn_lock_mon_pkg;
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_tlp_pkg::*;

  // POSITIONS
  // A position is a value below 2^17 minus the length times the quotient,
  // and the quotient comes from a multiply by ceil(2^24 / length), exact for
  // lengths up to 128. The table is indexed by the length minus one.
  localparam int BIN_W = BIT_LEN_W;
  localparam int HIST_BINS = (1 << BIN_W) - 1;  // B up to 31
  localparam int DIV_W = SEC_W + 1;  // lengths 1..128
  localparam int RECIP_SHIFT = 24;
  localparam int RECIP_W = RECIP_SHIFT + 1;
  localparam int POS_IN_W = EPOCH_W + 1;
  localparam int QUOT_W = POS_IN_W;

  typedef logic [RECIP_W-1:0] recip_table_t[SEC_LEN];

  function automatic recip_table_t recip_table();
    recip_table_t table_value;
    for (int index = 0; index < SEC_LEN; index++) begin
      table_value[index] = RECIP_W'(((1 << RECIP_SHIFT) + index) / (index + 1));
    end
    return table_value;
  endfunction

  // NWPR WIDTHS
  // ANB, AND and AWB saturate at 52 bits signed. The interval sums cannot
  // overflow with M up to 31.
  localparam int NW_W_W = PWR_W + NW_M_W;  // sW
  localparam int NW_SQ1_W = 2 * (NW_SUM_W - 1);  // sI^2
  localparam int NB_W = NW_ACC_W;  // ANB, AND, AWB
  localparam int ND_W = NW_ACC_W;
  localparam int WB_W = NW_ACC_W;
  localparam int NW_ADD_W = NW_ACC_W + 2;  // a sum before saturation
  localparam int MWB_W = WB_W + NW_M_W;  // M * AWB
  localparam int EST_W = MWB_W + 1;  // A and B', signed
  localparam int LEN_BITS_W = 7;  // a bit length of up to 64
  localparam int LG_W = 18;  // log2 ratio in 2^-10, signed
  localparam int CN0_SUM_W = 16;  // scaled log plus bias before the clamp

  // The noise floor stays below 2^40 and is stored in that width.
  localparam int NF_STATE_W = PWR_W + NF_FRAC;

  // Wide operands split at this bit for the 28-bit multiplier.
  localparam int CHUNK_W = MUL_W - 1;
  localparam int FLOOR_CHUNK_W = NF_W / 2;

  // STATE RAM
  // The histogram serves a data channel until sync and the NWPR sums only
  // after it, so the two share one field of the RAM word.
  typedef struct packed {
    logic [HIST_BINS-1:0][HIST_CNT_W-1:0] hist;
    logic [BIN_W-1:0] max_bin;
    logic [HIST_CNT_W-1:0] max_cnt;
    logic [HIST_CNT_W-1:0] runner;
  } hist_state_t;

  typedef struct packed {
    logic ok;
    logic signed [NW_SUM_W-1:0] si;
    logic signed [NW_SUM_W-1:0] sq;
    logic [NW_W_W-1:0] sw;
    logic [NB_W-1:0] anb;
    logic signed [ND_W-1:0] andf;
    logic [WB_W-1:0] awb;
    logic [NW_K_W-1:0] cnt;
  } nwpr_state_t;

  typedef struct packed {
    logic [SP_W_W-1:0] cnt;
    logic [SP_W_W-1:0] hits;
    logic [WIN_SUM_W-1:0] ve;
    logic [WIN_SUM_W-1:0] vl;
  } side_win_t;

  // e0 counts the NWPR intervals of a pilot from its first report after
  // sync. off_end is the last epoch of an offset hold-off and the epoch a
  // held edge waits for. edge_epoch is the secondary edge of a pilot, read
  // only while it is held.
  typedef struct packed {
    logic [EPOCH_W-1:0] e0;
    logic [EPOCH_W-1:0] prev_epoch;
    logic [BIN_W-1:0] pos;
    logic [SEC_W-1:0] true_idx;  // t of a pilot with sync
    // outage and hold-off
    logic hold;
    logic [HOLD_W-1:0] hold_cnt;
    logic lost;
    logic [OUT_N_W-1:0] low_cnt;
    logic [OUT_W_W-1:0] win_cnt;
    logic [WIN_SUM_W-1:0] wp;
    logic [WIN_SUM_W-1:0] wve;
    logic [WIN_SUM_W-1:0] wvl;
    // noise floor
    logic [NF_STATE_W-1:0] nf;
    logic [NF_CNT_W-1:0] nc;
    // sync
    logic sign;  // previous report's I < 0
    logic sign_valid;
    logic sync;
    logic [BIN_W-1:0] edge_bin;
    logic nw_run;  // sync was found at an earlier report
    logic nw_start;  // a pilot's next report restarts e0
    // code offsets and held edges
    logic off_hold;
    logic [EPOCH_W-1:0] off_end;
    logic edge_held;
    logic [EPOCH_W-1:0] edge_epoch;
    side_win_t sp;
    // last, so that the RAM word can overlay them
    hist_state_t bs;
    nwpr_state_t nw;
  } lock_state_t;

  localparam int HIST_STATE_W = $bits(hist_state_t);
  localparam int NWPR_STATE_W = $bits(nwpr_state_t);
  localparam int OVERLAY_W = (NWPR_STATE_W > HIST_STATE_W) ? NWPR_STATE_W : HIST_STATE_W;
  localparam int COMMON_W = $bits(lock_state_t) - HIST_STATE_W - NWPR_STATE_W;
  localparam int STATE_WORD_W = COMMON_W + OVERLAY_W;

  function automatic logic [STATE_WORD_W-1:0] pack_state(input lock_state_t state);
    logic [COMMON_W-1:0] common;
    common = state[$bits(lock_state_t)-1-:COMMON_W];
    return {common, state.sync ? OVERLAY_W'(state.nw) : OVERLAY_W'(state.bs)};
  endfunction

  function automatic lock_state_t unpack_state(input logic [STATE_WORD_W-1:0] word);
    lock_state_t state;
    state = {word[STATE_WORD_W-1-:COMMON_W], HIST_STATE_W'(0), NWPR_STATE_W'(0)};
    if (state.sync) begin
      state.nw = word[NWPR_STATE_W-1:0];
    end else begin
      state.bs = word[HIST_STATE_W-1:0];
    end
    return state;
  endfunction

  // REPORT QUEUE
  // The fields of a loop report that the monitor uses.
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    logic first;
    logic skip;
    logic signed [ACC_W-1:0] prompt_i;
    logic signed [ACC_W-1:0] prompt_q;
    logic [PWR_W-1:0] pwr_ve;
    logic [PWR_W-1:0] pwr_p;
    logic [PWR_W-1:0] pwr_vl;
    logic [PWR_W-1:0] pwr_n;
    logic closed;
    logic signed [ANG_W-1:0] phase_err;
    loop_mode_e mode;
  } rep_entry_t;

  // Settings of a channel that the monitor itself uses.
  typedef struct packed {
    logic boc;
    logic xc_weak;
    logic pilot;
    logic [LPROF_W-1:0] profile;
    logic [BIT_LEN_W-1:0] bit_len;  // B, 0 written as 1
  } mon_cfg_t;

  // Changes a report makes to its register-array entry at its end.
  typedef struct packed {
    logic reinit;
    logic hold_end;  // sets code lock
    logic loss;  // clears code lock, phase lock and C/N0 valid
    logic est;  // sets C/N0, C/N0 valid unless lost, and phase lock
    logic [CN0_W-1:0] cn0;
    logic lost;
    logic pli;
    logic sync;
    logic slip;
  } entry_upd_t;

  // Last clean report of a channel as the peek RAM keeps it.
  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    logic sync;
    logic [SEC_W-1:0] phase;
    logic [SEC_W-1:0] period_m1;
  } peek_word_t;

  // MULTIPLIER TAGS
  localparam mul_tag_t MT_BIT_POS = 5'd1;  // position values times reciprocals
  localparam mul_tag_t MT_TRUE_IDX = 5'd2;
  localparam mul_tag_t MT_FLOOR_LO = 5'd3;  // out_th times nf
  localparam mul_tag_t MT_FLOOR_HI = 5'd4;
  localparam mul_tag_t MT_NB_I = 5'd5;  // sI^2
  localparam mul_tag_t MT_NB_Q = 5'd6;  // sQ^2
  localparam mul_tag_t MT_WB_LO = 5'd7;  // M times AWB
  localparam mul_tag_t MT_WB_HI = 5'd8;
  localparam mul_tag_t MT_PLI_LO = 5'd9;  // pli_th times ANB
  localparam mul_tag_t MT_PLI_HI = 5'd10;
  localparam mul_tag_t MT_CN0 = 5'd11;  // lg times 12330

  // SCHEDULE
  // A report is fetched from the queue in the cycle before STEP_TAKE. Step
  // STEP_LOAD sees the state RAM data, and the arithmetic runs from
  // STEP_RUN. Every product is issued and captured at a fixed step, and a
  // step names the cycle whose result is registered at its end.
  localparam int LSTEP_W = 6;
  localparam int STEP_TAKE = 1;  // queue data registered
  localparam int STEP_READ = 2;  // state RAM read, settings copied
  localparam int STEP_LOAD = 3;  // reinitialization merged
  localparam int STEP_RUN = 4;

  // outage, side peak, noise floor
  localparam int STEP_WIN = STEP_RUN;
  localparam int STEP_WIN_END = STEP_RUN + 1;
  localparam int STEP_FLOOR = STEP_RUN + 2;
  localparam int STEP_FLOOR_MUL = STEP_FLOOR + 1;  // two issues
  localparam int STEP_FLOOR_LO = STEP_FLOOR_MUL + MUL_LAT;
  localparam int STEP_FLOOR_HI = STEP_FLOOR_LO + 1;
  localparam int STEP_FLOOR_SUM = STEP_FLOOR_HI + 1;
  localparam int STEP_LOW = STEP_FLOOR_SUM + 1;
  localparam int STEP_LOSS = STEP_LOW + 1;

  // positions, histogram, NWPR sums
  localparam int STEP_POS_MUL = STEP_RUN;  // two issues
  localparam int STEP_QUOT = STEP_POS_MUL + MUL_LAT;
  localparam int STEP_QUOT_B = STEP_QUOT + 1;
  localparam int STEP_BIT_POS = STEP_QUOT_B + 1;
  localparam int STEP_TRUE_IDX = STEP_BIT_POS + 1;
  localparam int STEP_BIN = STEP_BIT_POS + 1;
  localparam int STEP_HIST = STEP_BIN + 1;
  localparam int STEP_EDGE = STEP_HIST + 1;

  // sub-units
  localparam int STEP_SEC_START = STEP_RUN;
  localparam int STEP_XC_START = STEP_HIST + 1;

  // NWPR accumulators
  localparam int STEP_SQ_MUL = STEP_HIST + 1;  // two issues
  localparam int STEP_WB_ADD = STEP_HIST + 1;
  localparam int STEP_WB_MUL = STEP_WB_ADD + 2;  // two issues
  localparam int STEP_SQ_I = STEP_SQ_MUL + MUL_LAT;  // ANB + sI^2 presented
  localparam int STEP_SQ_Q = STEP_SQ_I + 1;
  localparam int STEP_NB_ADD = STEP_SQ_I + 2;  // sQ^2 added
  localparam int STEP_WB_LO = STEP_WB_MUL + MUL_LAT;
  localparam int STEP_WB_HI = STEP_WB_LO + 1;
  localparam int STEP_SUMS = STEP_NB_ADD + 3;  // ANB, AND, AWB, M * AWB held

  // estimate
  localparam int STEP_PLI_MUL = STEP_SUMS;  // two issues
  localparam int STEP_PLI_LO = STEP_PLI_MUL + MUL_LAT;
  localparam int STEP_PLI_SUM = STEP_PLI_LO + 1;
  localparam int STEP_PLI = STEP_PLI_SUM + 1;
  localparam int STEP_EST = STEP_SUMS + 2;  // A and B'
  localparam int STEP_SHIFT = STEP_EST + 1;
  localparam int STEP_NORM = STEP_SHIFT + 1;
  localparam int STEP_Z_IN = STEP_NORM + 1;
  localparam int STEP_Z_OUT = STEP_Z_IN + CORDIC_LAT;
  localparam int STEP_LOG = STEP_Z_OUT + 1;
  localparam int STEP_CN0_MUL = STEP_LOG + 1;
  localparam int STEP_CN0 = STEP_CN0_MUL + MUL_LAT;

  // end of the report
  localparam int STEP_END = STEP_CN0 + 1;  // write back, waits for the sub-units
  localparam int STEP_PUSH_LOSS = STEP_END - 2;
  localparam int STEP_PUSH_SIDE = STEP_END - 1;

endpackage
