// Shared parameters and types of the Seine-GNSS baseband.
package sgn_pkg;

  // SIZES
  // SGN_LAYOUT_ENGINES builds fewer engines and channels for the reduced-size
  // unit layouts. The product and every test use the full ten.
`ifdef SGN_LAYOUT_ENGINES
  localparam int NUM_ENGINES = `SGN_LAYOUT_ENGINES;
`else
  localparam int NUM_ENGINES = 10;
`endif
  localparam int CH_PER_ENGINE = 6;
  localparam int NUM_CHANNELS = NUM_ENGINES * CH_PER_ENGINE;
  localparam int CH_W = 6;
  localparam int ENG_W = 4;
  localparam int SLOT_W = 3;
  localparam int BLOCK_LEN = 64;
  localparam int OFF_W = 6;
  localparam int NUM_BLOCK_BUFS = 3;

  // SAMPLES
  localparam int FE_W = 4;  // raw two's complement, -8..7
  localparam int SMP_W = 5;  // conditioned, -15..15
  localparam int IDX_W = 48;
  localparam int DROP_W = 8;
  localparam int GAP_W = 16;  // full-width gap count inside the block sequencer
  localparam int EVENT_DROP_W = 8;  // saturating count of each kind of lost event
  localparam int CDC_DEPTH = 16;
  localparam int CDC_AW = 4;
  localparam int DC_FRAC_W = 16;
  localparam int BLANK_DELAY = 16;
  localparam int AGC_BINS = 4;

  // CHANNEL STATE
  localparam int TAG_W = 8;
  localparam int EPOCH_W = 16;
  localparam int CHIP_W = 14;
  localparam int LEN_W = 14;  // code length minus one
  localparam int PHASE_W = 32;
  localparam int RATE_W = 32;
  localparam int CYC_W = 32;
  localparam int ACC_W = 28;
  localparam int LFSR_W = 16;
  localparam int LFSR_STG_W = 4;
  localparam int SEC_LEN = 128;
  localparam int SEC_W = 7;
  localparam int SPC_W = 9;  // half spacings in 1/256 chip, at most 256
  localparam int FLAG_CNT_W = 16;
  localparam int NOISE_W = 15;
  localparam int TGT_FRAC_W = 16;
  localparam int PERIOD_INT_W = 24;
  localparam int NUM_TAPS = 6;

  // Code rate ceiling in 2^-32 chip per sample (0.17 chip per sample). The
  // gap advance and the memory-code prefetch are sized for it.
  localparam logic [RATE_W-1:0] CODE_RATE_MAX = 32'h2B85_1EB8;

  // CODE RAM
  localparam int CODE_DEPTH = 2048;
  localparam int CODE_AW = 11;
  localparam int CODE_DW = 64;
  // Read-ahead cycle at which engine e issues its first code RAM read; its
  // second read follows one cycle later and data returns one cycle after each.
  localparam int CODE_RD_CYCLE0 = 8;

  // DUMP PATH
  localparam int ENG_DUMP_DEPTH = 2;
  localparam int DUMP_Q_DEPTH = 64;

  // HOST AND DMA
  localparam int AXIL_AW = 16;
  localparam int AXIL_DW = 32;
  localparam int AXI_AW = 40;
  localparam int AXI_DW = 64;
  localparam int AXI_IDW = 4;
  localparam int AXI_MAX_OUTSTANDING = 4;
  localparam int REC_UNIT_BYTES = 32;
  localparam int REC_UNIT_BEATS = REC_UNIT_BYTES / (AXI_DW / 8);

  // RAW SAMPLE AND FIFO ENTRY
  typedef struct packed {
    logic signed [FE_W-1:0] l1_i;
    logic signed [FE_W-1:0] l1_q;
    logic signed [FE_W-1:0] l5_i;
    logic signed [FE_W-1:0] l5_q;
  } fe_sample_t;

  typedef struct packed {
    logic restart;  // first entry written after a sample-domain reset
    logic [DROP_W-1:0] drop_cnt;  // saturating count of samples dropped just before this one
    fe_sample_t smp;
  } fe_entry_t;

  // CONDITIONED SAMPLE
  typedef struct packed {
    logic signed [SMP_W-1:0] i;
    logic signed [SMP_W-1:0] q;
    logic blank;
  } band_smp_t;

  typedef struct packed {
    band_smp_t l1;
    band_smp_t l5;
  } cond_smp_t;

  typedef enum logic [7:0] {
    TL_NONE = 8'h00,
    TL_SATURATED = 8'h01,
    TL_RESTART = 8'h02,
    TL_STALL = 8'h03,
    TL_OVERRANGE = 8'h04
  } time_lost_cause_e;

  // Gap information that travels with the first sample after a gap.
  typedef struct packed {
    logic gap;  // one or more sample periods precede this sample unseen
    logic time_lost;  // the length of the gap is unknown
    time_lost_cause_e cause;
    logic [GAP_W-1:0] cnt;  // sample periods in the gap
  } gap_info_t;

  typedef struct packed {
    gap_info_t gap;
    cond_smp_t smp;
  } cond_word_t;

  // BLOCK DESCRIPTOR
  typedef struct packed {
    logic valid;
    logic [OFF_W-1:0] off;  // block offset of the first sample after the gap
    logic [DROP_W-1:0] cnt;  // sample periods the channels advance, 0 under time-lost
    logic [GAP_W-1:0] idx_cnt;  // sample periods the index advances, saturating
  } marker_t;

  typedef struct packed {
    logic [IDX_W-1:0] start_idx;  // sample index of block offset 0
    marker_t marker;
    logic time_lost;  // the marker gap has unknown length: no advance
    logic meas_valid;  // the measurement epoch sample lies in this block
    logic [OFF_W-1:0] meas_off;
  } blk_desc_t;

  // CHANNEL COMMANDS
  typedef enum logic [2:0] {
    CMD_NOP = 3'd0,
    CMD_ASSIGN = 3'd1,
    CMD_ARM = 3'd2,
    CMD_RATE = 3'd3,
    CMD_OFFSET = 3'd4,
    CMD_STOP = 3'd5,
    CMD_LOOP = 3'd6,
    CMD_LOCK = 3'd7
  } cmd_op_e;

  typedef struct packed {
    logic [LFSR_W-1:0] taps;
    logic [LFSR_W-1:0] init;
    logic [LFSR_STG_W-1:0] stages_m1;
    logic reload_en;
    logic [CHIP_W-1:0] reload_idx;
  } lfsr_cfg_t;

  typedef enum logic {
    SRC_LFSR = 1'b0,
    SRC_MEM  = 1'b1
  } code_src_e;

  typedef enum logic {
    BAND_L1 = 1'b0,
    BAND_L5 = 1'b1
  } band_e;

  // Written by ASSIGN.
  typedef struct packed {
    code_src_e src;
    logic boc;
    band_e band;
    logic [LEN_W-1:0] len_m1;
    logic [CODE_AW-1:0] mem_base;
    lfsr_cfg_t lfsr1;
    lfsr_cfg_t lfsr2;
    logic [SEC_W-1:0] sec_len_m1;
    logic [SEC_LEN-1:0] sec_code;
    logic [SPC_W-1:0] half_narrow;  // d/2
    logic [SPC_W-1:0] half_wide;  // D/2
  } chan_cfg_t;

  // Written by ARM.
  typedef struct packed {
    logic [IDX_W+TGT_FRAC_W-1:0] target;  // sample index of a prompt epoch, 48.16
    logic [PERIOD_INT_W+TGT_FRAC_W-1:0] period;  // code period in samples, 24.16
    logic [EPOCH_W-1:0] epoch;  // epoch count of the epoch that starts at the target
    logic [SEC_W-1:0] sec_idx;  // secondary-code index of that epoch
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
    logic signed [RATE_W-1:0] code_ofs;  // code-rate offset held for the first epoch
  } chan_arm_t;

  // Written by RATE.
  typedef struct packed {
    logic seq;  // toggles on every write
    logic [EPOCH_W-1:0] epoch;
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
  } rate_upd_t;

  // Written by OFFSET.
  typedef struct packed {
    logic seq;  // toggles on every write
    logic [EPOCH_W-1:0] epoch;
    logic signed [RATE_W-1:0] ofs_rate;
    logic sec_set;  // the epoch takes sec_idx as its secondary index
    logic [SEC_W-1:0] sec_idx;
  } code_ofs_t;

  // Written by ASSIGN, ARM and STOP.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic run;  // armed or running
  } chan_gen_t;

  // ARBITER PORTS
  typedef struct packed {
    cmd_op_e op;
    logic [CH_W-1:0] ch;
    chan_cfg_t cfg;
    chan_arm_t arm;
    rate_upd_t upd;  // seq ignored, the arbiter keeps it
    code_ofs_t ofs;  // seq ignored, the arbiter keeps it
  } host_cmd_t;

  typedef struct packed {
    cmd_op_e op;  // ARM, OFFSET or STOP
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;  // tag the request belongs to
    chan_arm_t arm;
    code_ofs_t ofs;
  } seq_cmd_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    rate_upd_t upd;  // seq ignored
  } tlp_cmd_t;

  // Command RAM write towards one engine.
  typedef enum logic [2:0] {
    CRAM_NONE = 3'd0,
    CRAM_CFG  = 3'd1,
    CRAM_ARM  = 3'd2,
    CRAM_UPD  = 3'd3,
    CRAM_OFS  = 3'd4,
    CRAM_GEN  = 3'd5
  } cram_sel_e;

  typedef struct packed {
    logic [CH_PER_ENGINE-1:0] gen_we;
    logic [CH_PER_ENGINE-1:0] cfg_we;
    logic [CH_PER_ENGINE-1:0] arm_we;
    logic [CH_PER_ENGINE-1:0] upd_we;
    logic [CH_PER_ENGINE-1:0] ofs_we;
  } cram_we_t;

  // DUMPS
  typedef struct packed {
    logic dump_lost;  // an earlier dump of this channel was dropped
    logic first;  // first dump after a start
    logic slewed;  // a one-epoch code offset was active in this epoch
    logic time_lost;
    logic gap;  // dropped sample periods inside the epoch
    logic blank;  // blanked samples inside the epoch
    logic late;  // a rate update or offset applied one epoch late at this dump
  } dump_flags_t;

  typedef enum int unsigned {
    TAP_VE = 0,
    TAP_E  = 1,
    TAP_P  = 2,
    TAP_L  = 3,
    TAP_VL = 4,
    TAP_N  = 5
  } tap_e;

  typedef struct packed {
    logic signed [ACC_W-1:0] i;
    logic signed [ACC_W-1:0] q;
  } acc_pair_t;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;  // epoch count of the epoch that ends here
    logic [IDX_W-1:0] idx;  // sample index of the dump sample
    logic [FLAG_CNT_W-1:0] flag_cnt;
    dump_flags_t flags;
    acc_pair_t [NUM_TAPS-1:0] acc;  // indexed by tap_e
  } dump_t;

  // MEASUREMENT SNAPSHOT
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic running;
    logic [IDX_W-1:0] idx;
    logic [EPOCH_W-1:0] epoch;
    logic [CHIP_W-1:0] chip;
    logic [PHASE_W-1:0] code_frac;
    logic [CYC_W-1:0] carr_cyc;
    logic [PHASE_W-1:0] carr_phase;
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
    logic [FLAG_CNT_W-1:0] flag_cnt;
  } snap_t;

  // LOOP PROCESSOR
  localparam int NUM_PROFILES = 8;
  localparam int PROF_W = 3;
  localparam int COH_MAX = 20;
  localparam int COH_W = 5;
  localparam int COEF_MANT_W = 16;
  localparam int COEF_SHIFT_W = 5;
  localparam int ANG_W = 16;  // 2^-16 cycle
  localparam int RATIO_W = 17;  // 2^-15
  localparam int AID_W = 26;
  localparam int LOOP_STATE_W = 56;  // 2^-48 cycle or chip per sample
  localparam int PWR_W = 32;
  localparam logic [AID_W-1:0] AID_L1_RESET = 26'h02A_8E4C;  // 2^32 / 1540
  localparam logic [AID_W-1:0] AID_L5_RESET = 26'h239_E0D6;  // 2^32 / 115

  typedef struct packed {
    logic [COEF_SHIFT_W-1:0] shift;
    logic [COEF_MANT_W-1:0]  mant;
  } loop_coef_t;

  typedef struct packed {
    loop_coef_t k1;  // PLL proportional
    loop_coef_t k2;  // PLL integral
    loop_coef_t k3;  // PLL double integral, zero for second order
    loop_coef_t kf;  // FLL alone
    loop_coef_t kfa;  // FLL assist
    loop_coef_t kd1;  // DLL proportional
    loop_coef_t kd2;  // DLL integral, zero for first order
    logic [15:0] f_th;
    logic [15:0] f_drop;
    logic [15:0] p_th;
    logic [7:0] lock_cnt;
    logic [3:0] smooth;
  } loop_prof_t;

  // Written by LOOP.
  typedef struct packed {
    logic enable;
    logic pilot;
    logic edge_valid;
    logic [PROF_W-1:0] profile;
    logic [COH_W-1:0] coh_len;  // 1..20
    logic [EPOCH_W-1:0] edge_epoch;
  } loop_cfg_t;

  typedef enum logic [1:0] {
    LOOP_FLL = 2'd0,
    LOOP_FLL_PLL = 2'd1,
    LOOP_PLL = 2'd2
  } loop_mode_e;

  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    dump_flags_t flags;
    acc_pair_t prompt;
    logic [NUM_TAPS-1:0][PWR_W-1:0] pwr;  // indexed by tap_e
    logic closed;  // an interval closed with discriminators at this dump
    logic signed [ANG_W-1:0] phase_err;
    logic signed [ANG_W-1:0] freq_err;
    logic signed [RATIO_W-1:0] code_err;
    loop_mode_e mode;
  } loop_rep_t;

  // Entry of the register array that the measurement latch copies.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    logic cn0_valid;
    logic [7:0] cn0;  // 0.25 dB-Hz
    logic [7:0] flags;  // indexed by the LF_ positions
  } lock_entry_t;

  localparam int LF_LOOP = 0;  // loop enabled
  localparam int LF_MODE = 1;  // two bits, loop_mode_e
  localparam int LF_CODE = 3;  // code lock, no outage since the hold-off ended
  localparam int LF_PHASE = 4;  // phase lock indicator above threshold
  localparam int LF_SYNC = 5;  // bit or secondary sync
  localparam int LF_SLIP = 6;  // two bits, suspected half-cycle slips, wrapping

  // MEASUREMENTS
  localparam int MEAS_PERIOD_MIN = 384;
  localparam int MEAS_SET_W = 16;

  typedef struct packed {
    logic periodic;
    logic [31:0] period;
  } meas_cfg_t;

  typedef struct packed {
    logic oneshot_pending;
    logic periodic_armed;
    logic [MEAS_SET_W-1:0] set_num;
    logic [15:0] overrun;
  } meas_status_t;

  // EVENTS
  typedef enum logic [7:0] {
    EV_GAP = 8'h01,
    EV_TIME_LOST = 8'h02,
    EV_DUMP_LOST = 8'h03,
    EV_STALL = 8'h04,
    EV_LOSS = 8'h05,
    EV_FALSE_LOCK = 8'h06,
    EV_RECENTER = 8'h07,
    EV_REQUEUE = 8'h08,
    EV_REACQUIRED = 8'h09,
    EV_DROP = 8'h0A,
    EV_PARTNER_START = 8'h0B,
    EV_SEC_SYNC = 8'h0C
  } event_code_e;

  typedef struct packed {
    event_code_e code;
    logic [CH_W-1:0] ch;
    logic ch_valid;
    logic [TAG_W-1:0] tag;
    logic [IDX_W-1:0] idx;
    logic [31:0] arg;
  } event_t;

  // CONFIGURATION AND STATUS BUNDLES
  typedef struct packed {
    logic dc_en_l1;
    logic dc_en_l5;
    logic [3:0] dc_k_l1;  // 1..15
    logic [3:0] dc_k_l5;  // 1..15
    logic blank_en_l1;
    logic blank_en_l5;
    logic [4:0] blank_r;  // 1..16
    logic [7:0] blank_h;
    logic [4:0] agc_log2;  // 4..24
    logic [15:0] stall_limit;
  } fe_cfg_t;

  typedef struct packed {
    logic [AGC_BINS-1:0][31:0] bin_cnt;  // "bins" is a reserved word
    logic [31:0] sat;
    logic [31:0] blank;
    logic [31:0] power;
  } agc_band_t;

  typedef struct packed {
    agc_band_t l1;
    agc_band_t l5;
  } agc_stats_t;

  typedef struct packed {
    logic enable;
    logic event_en;
    logic [AXI_AW-1:0] base;  // 32-byte aligned
    logic [4:0] size_log2;  // 6..30
    logic [31:0] rd_ptr;
    logic [NUM_CHANNELS-1:0] corr_en;
  } dma_cfg_t;

  typedef struct packed {
    logic error;
    logic idle;
    logic [1:0] last_resp;
    logic [31:0] wr_ptr;
    logic [31:0] rec_drop;
  } dma_status_t;

  // Interrupt status bit positions.
  localparam int IRQ_REC = 0;
  localparam int IRQ_DMA_ERR = 1;
  localparam int IRQ_REC_DROP = 2;
  localparam int IRQ_GAP = 3;
  localparam int IRQ_TIME_LOST = 4;
  localparam int IRQ_DUMP_LOST = 5;
  localparam int IRQ_STALL = 6;
  localparam int IRQ_AGC = 7;
  localparam int IRQ_ACQ_DONE = 8;
  localparam int IRQ_ACQ_FULL = 9;
  localparam int IRQ_LOSS = 10;
  localparam int IRQ_RECOVERY = 11;
  localparam int IRQ_W = 12;

  // RECORDS
  typedef enum logic [7:0] {
    REC_CORR = 8'h01,
    REC_MEAS_HDR = 8'h02,
    REC_MEAS_CH = 8'h03,
    REC_ACQ = 8'h04,
    REC_STATUS = 8'h05,
    REC_EVENT = 8'h10
  } rec_type_e;

  localparam logic [7:0] REC_NO_CHANNEL = 8'hFF;
  localparam int CORR_REC_UNITS = 2;
  localparam int EVENT_REC_UNITS = 1;
  localparam int MEAS_HDR_REC_UNITS = 1;
  localparam int MEAS_CH_REC_UNITS = 2;

  typedef struct packed {
    logic [15:0] info;  // type-specific
    logic [15:0] seq;
    logic [7:0] tag;
    logic [7:0] ch;
    logic [7:0] len_units;  // record length in 32-byte units
    rec_type_e rtype;
  } rec_hdr_t;

  // A measurement record as the latch hands it over. The writer fills in the
  // sequence number.
  typedef struct packed {
    rec_hdr_t hdr;
    logic [MEAS_CH_REC_UNITS*REC_UNIT_BEATS-1:1][AXI_DW-1:0] body;  // words 1 and up
  } meas_rec_t;

  // CARRIER TABLE
  // round(7 * cos) and round(7 * sin) at the centres of sixteen sectors, used
  // by every carrier wipe-off.
  localparam int TRIG_W = 4;

  function automatic logic signed [TRIG_W-1:0] carr_cos(input logic [3:0] idx);
    case (idx)
      4'd0, 4'd15: return 4'sd7;
      4'd1, 4'd14: return 4'sd6;
      4'd2, 4'd13: return 4'sd4;
      4'd3, 4'd12: return 4'sd1;
      4'd4, 4'd11: return -4'sd1;
      4'd5, 4'd10: return -4'sd4;
      4'd6, 4'd9:  return -4'sd6;
      default:     return -4'sd7;
    endcase
  endfunction

  function automatic logic signed [TRIG_W-1:0] carr_sin(input logic [3:0] idx);
    return carr_cos(idx - 4'd4);
  endfunction

  // LFSR STEP
  function automatic logic [LFSR_W-1:0] lfsr_stage_mask(input logic [LFSR_STG_W-1:0] stages_m1);
    logic [LFSR_W:0] ones;
    ones = (LFSR_W + 1)'(2) << stages_m1;
    return LFSR_W'(ones - 1'b1);
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_step(
      input logic [LFSR_W-1:0] state, input logic [LFSR_W-1:0] taps, input logic [LFSR_W-1:0] mask);
    return ((state << 1) | LFSR_W'(^(state & taps))) & mask;
  endfunction

  // RAM WRAPPERS
  // Arrays above this size map to memory macros, smaller ones to flops.
  localparam int RAM_FLOP_MAX_BITS = 4096;

  function automatic int ram_macro_count(input int depth, input int width, input int macro_depth,
                                         input int macro_width);
    return ((depth + macro_depth - 1) / macro_depth) * ((width + macro_width - 1) / macro_width);
  endfunction

  // A macro shape is better when it needs fewer instances, or as few with
  // less capacity.
  function automatic logic ram_shape_better(input int depth, input int width, input int depth_a,
                                            input int width_a, input int depth_b,
                                            input int width_b);
    int count_a;
    int count_b;
    count_a = ram_macro_count(depth, width, depth_a, width_a);
    count_b = ram_macro_count(depth, width, depth_b, width_b);
    return (count_a < count_b) ||
        ((count_a == count_b) && (count_a * depth_a * width_a < count_b * depth_b * width_b));
  endfunction

  // AXI RESPONSES
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;

endpackage
