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
  localparam int MUL_A_W = 17;
  localparam int MUL_B_W = 33;

  // READ-AHEAD SCHEDULE
  localparam int PREP_CYCLE = 3;
  localparam int WIN_CYCLE = 61;
  localparam int SLOT_LOAD_CYCLE = 63;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_ARMED = 2'd1,
    ST_RUN   = 2'd2
  } chan_state_e;

  // Code generator position, kept GEN_LEAD chips ahead of the window base.
  typedef struct packed {
    logic [LFSR_W-1:0]  lfsr1;
    logic [LFSR_W-1:0]  lfsr2;
    logic [CHIP_W-1:0]  chip;
    logic [NOISE_W-1:0] noise;
    logic [WIN_W-1:0]   code_hist;
    logic [WIN_W-1:0]   noise_hist;
    logic [REL_W-1:0]   lead;
  } gen_state_t;

  // Channel context. The code NCO is held one step behind: chip and carry
  // belong to the last sample processed and code_frac to the next one.
  typedef struct packed {
    chan_state_e                        state;
    logic [TAG_W-1:0]                   tag;
    logic                               at_start;     // prompt still in the start chip
    logic                               first;
    logic                               fl_blank;
    logic                               fl_gap;
    logic                               fl_tl;
    logic [FLAG_CNT_W-1:0]              flag_cnt;
    logic [PHASE_W-1:0]                 code_frac;
    logic [CHIP_W-1:0]                  chip;
    logic                               carry;
    logic [EPOCH_W-1:0]                 epoch;
    logic [SEC_W-1:0]                   sec_idx;
    logic [CYC_W-1:0]                   carr_cyc;
    logic [PHASE_W-1:0]                 carr_phase;
    logic signed [RATE_W-1:0]           carr_rate;
    logic [RATE_W-1:0]                  code_rate;
    logic                               ofs_active;
    logic signed [RATE_W-1:0]           ofs_rate;
    logic                               upd_pending;
    logic                               ofs_pending;
    logic [IDX_W+TGT_FRAC_W-1:0]        target;
    logic [PERIOD_INT_W+TGT_FRAC_W-1:0] period;
    gen_state_t                         gen;
    acc_pair_t [NUM_TAPS-1:0]           acc;
  } ctx_t;

  // Everything a slot needs once its read-ahead is over.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0] tag;
    chan_state_e state;  // state at the end of the slot unless running
    band_e band;
    logic [LEN_W-1:0] len_m1;
    logic [SEC_W-1:0] sec_len_m1;
    logic run_before;
    logic start_en;
    logic [OFF_W-1:0] start_off;
    // NCO start values, lagged form
    logic [PHASE_W-1:0] code_frac;
    logic [CHIP_W-1:0] chip;
    logic carry;
    logic [STEP_INT_W-1:0] step_int;
    logic ge_len;
    logic ge_len_m1;
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0] sec_idx;
    logic [PHASE_W-1:0] carr_phase;
    logic carr_carry;
    logic [CYC_W-1:0] carr_hi;
    logic [CYC_W-1:0] carr_cyc;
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
    logic [IDX_W-1:0] meas_idx;
    // epoch state
    logic at_start;
    logic first;
    logic late;
    logic ofs_now;
    logic signed [RATE_W-1:0] ofs_rate_now;
    logic ofs_after;
    logic signed [RATE_W-1:0] ofs_rate_after;
    logic upd_pending_now;
    logic upd_pending_after;
    logic ofs_pending_now;
    logic ofs_pending_after;
    logic fl_blank;
    logic fl_gap;
    logic fl_tl;
    logic [FLAG_CNT_W-1:0] flag_cnt;
    acc_pair_t [NUM_TAPS-1:0] acc;
    // carried to the write-back
    logic [IDX_W+TGT_FRAC_W-1:0] target;
    logic [PERIOD_INT_W+TGT_FRAC_W-1:0] period;
  } slot_t;

  // One sample on its way from the NCO stage to the accumulators.
  typedef struct packed {
    logic                    valid;
    logic                    run;
    logic                    first;
    logic                    last;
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

  // Final NCO state of a slot, taken at its last sample.
  typedef struct packed {
    logic               running;
    logic               dumped;
    logic [PHASE_W-1:0] code_frac;
    logic [CHIP_W-1:0]  chip;
    logic               carry;
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0]   sec_idx;
    logic [PHASE_W-1:0] carr_phase;
    logic [CYC_W-1:0]   carr_cyc;
    logic [CYC_W-1:0]   carr_hi;
    logic               carr_carry;
    logic [REL_W-1:0]   rel;
  } nco_final_t;

endpackage
