// Parameters and types of the lock monitor and the recovery sequencer.
package sgn_lock_pkg;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;

  // CHANNEL SETTINGS
  localparam int NUM_LOCK_PROFILES = 4;
  localparam int LPROF_W = 2;
  localparam int NUM_TEMPLATES = 2;
  localparam int BIT_LEN_MAX = 20;
  localparam int BIT_LEN_W = 5;
  localparam int EPOCH_RATIO_W = 3;  // partner epoch length over own epoch length, 1..7

  // Written by LOCK.
  typedef struct packed {
    logic rec_en;  // autonomous recovery
    logic boc;  // side-peak test
    logic xc_weak;  // cross-correlation test against the strong table
    logic pilot;  // secondary sync instead of bit sync
    logic [LPROF_W-1:0] profile;
    logic tmpl;  // acquisition template of requeues
    logic [BIT_LEN_W-1:0] bit_len;  // epochs per data bit, 0 taken as 1
    logic partner_valid;
    logic [CH_W-1:0] partner;
    logic [EPOCH_RATIO_W-1:0] epoch_ratio;  // 0 taken as 1
    logic signed [RATE_W-1:0] code_ofs;  // first-epoch code-rate offset of partner arms
  } lock_cfg_t;

  // LOCK PROFILES
  localparam int NW_M_W = 5;  // pilot NWPR interval, 1..20 epochs
  localparam int NW_K_W = 8;
  localparam int CN0_W = 8;  // 0.25 dB-Hz
  localparam int PLI_TH_W = 8;  // 2^-8
  localparam int OUT_W_W = 6;
  localparam int OUT_N_W = 4;
  localparam int NF_K_W = 4;
  localparam int OUT_TH_W = 16;  // 2^-4 of the per-dump noise floor
  localparam int HOLD_W = 8;
  localparam int HIST_CNT_W = 6;  // transition bins, 0..63
  localparam int SP_W_W = 6;

  typedef struct packed {
    logic [NW_M_W-1:0] nw_m;
    logic [NW_K_W-1:0] nw_k;
    logic [CN0_W-1:0] cn0_bias;
    logic [PLI_TH_W-1:0] pli_th;
    logic [OUT_W_W-1:0] out_w;
    logic [OUT_N_W-1:0] out_n;
    logic [NF_K_W-1:0] nf_k;
    logic [OUT_TH_W-1:0] out_th;
    logic [HOLD_W-1:0] hold_max;
    logic [HIST_CNT_W-1:0] bs_min;
    logic [HIST_CNT_W-1:0] bs_gap;
    logic [ANG_W-1:0] slip_th;
    logic [SP_W_W-1:0] sp_w;
    logic [SP_W_W-1:0] sp_n;
    logic [RATE_W-1:0] slew;  // half-chip code-rate offset, 2^-32 chip per sample
  } lock_prof_t;

  // ARITHMETIC
  localparam int NF_FRAC = 8;
  localparam int NF_W = PWR_W + NF_FRAC + 2;
  localparam int NF_CNT_W = 8;
  localparam int WIN_SUM_W = PWR_W + OUT_W_W;
  localparam int NW_SHIFT = 8;  // prompt bits dropped before the NWPR sums
  localparam int NW_SUM_W = ACC_W - NW_SHIFT + BIT_LEN_W;
  localparam int NW_ACC_W = 52;
  localparam int LOG_FRAC = 10;
  localparam int LOG_TAB_BITS = 6;
  localparam int CN0_SCALE = 12330;  // 2^20 * 10 * log10(2) * 4 / 2^10
  localparam int CN0_SCALE_SHIFT = 20;
  localparam int CN0_RATIO_BITS = 18;  // larger CORDIC input kept for the ratio
  localparam int SLIP_W = 2;

  // log2(1 + (i + 0.5) / 64) in 2^-10.
  function automatic logic [LOG_FRAC-1:0] log2_table(input logic [LOG_TAB_BITS-1:0] idx);
    logic [LOG_FRAC-1:0] value;
    case (idx)
      6'd0: value = 10'd11;
      6'd1: value = 10'd34;
      6'd2: value = 10'd57;
      6'd3: value = 10'd79;
      6'd4: value = 10'd100;
      6'd5: value = 10'd122;
      6'd6: value = 10'd143;
      6'd7: value = 10'd164;
      6'd8: value = 10'd184;
      6'd9: value = 10'd204;
      6'd10: value = 10'd224;
      6'd11: value = 10'd244;
      6'd12: value = 10'd264;
      6'd13: value = 10'd283;
      6'd14: value = 10'd302;
      6'd15: value = 10'd320;
      6'd16: value = 10'd339;
      6'd17: value = 10'd357;
      6'd18: value = 10'd375;
      6'd19: value = 10'd393;
      6'd20: value = 10'd411;
      6'd21: value = 10'd428;
      6'd22: value = 10'd445;
      6'd23: value = 10'd462;
      6'd24: value = 10'd479;
      6'd25: value = 10'd495;
      6'd26: value = 10'd512;
      6'd27: value = 10'd528;
      6'd28: value = 10'd544;
      6'd29: value = 10'd560;
      6'd30: value = 10'd576;
      6'd31: value = 10'd591;
      6'd32: value = 10'd607;
      6'd33: value = 10'd622;
      6'd34: value = 10'd637;
      6'd35: value = 10'd652;
      6'd36: value = 10'd667;
      6'd37: value = 10'd681;
      6'd38: value = 10'd696;
      6'd39: value = 10'd710;
      6'd40: value = 10'd724;
      6'd41: value = 10'd738;
      6'd42: value = 10'd752;
      6'd43: value = 10'd766;
      6'd44: value = 10'd780;
      6'd45: value = 10'd793;
      6'd46: value = 10'd807;
      6'd47: value = 10'd820;
      6'd48: value = 10'd833;
      6'd49: value = 10'd846;
      6'd50: value = 10'd859;
      6'd51: value = 10'd872;
      6'd52: value = 10'd885;
      6'd53: value = 10'd898;
      6'd54: value = 10'd910;
      6'd55: value = 10'd922;
      6'd56: value = 10'd935;
      6'd57: value = 10'd947;
      6'd58: value = 10'd959;
      6'd59: value = 10'd971;
      6'd60: value = 10'd983;
      6'd61: value = 10'd995;
      6'd62: value = 10'd1007;
      default: value = 10'd1018;
    endcase
    return value;
  endfunction

  // CROSS-CORRELATION TABLE
  localparam int XC_ENTRIES = 8;
  localparam int XC_IDX_W = 3;
  localparam int XC_HIST = 32;
  localparam int XC_CNT_W = 6;  // 0..32
  localparam int XC_WIN_W = 8;

  typedef struct packed {
    logic valid;
    logic [CH_W-1:0] ch;
  } xc_entry_t;

  typedef struct packed {
    logic [XC_CNT_W-1:0] len;  // bits per window, 0 or above 32 taken as 32
    logic [XC_CNT_W-1:0] hi;  // agreement at or above: same bits
    logic [XC_CNT_W-1:0] lo;  // agreement at or below: inverted bits
    logic [XC_WIN_W-1:0] windows;  // 0 taken as 1
    logic [CN0_W-1:0] gap;  // 0.25 dB-Hz
    logic [RATE_W-1:0] tol;  // Doppler, 2^-32 cycle per sample
    logic [RATE_W-1:0] modulus;  // 0 for none
    logic [RATE_W-1:0] inverse;  // 2^32 / modulus
    logic [RATE_W-1:0] bit_samples;  // sample periods per data bit
    xc_entry_t [1:0][XC_ENTRIES-1:0] entries;  // indexed by band
  } xc_cfg_t;

  // Bit event of a data channel for the cross-correlation test.
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    band_e band;
    logic xc_weak;  // the channel's setting
    logic valid;
    logic sign;  // set for a negative bit sum
    logic [IDX_W-1:0] idx;  // bit end, dump sample index
  } lock_bit_t;

  // SECONDARY SYNC
  localparam int SEC_CNT_W = SEC_W + 1;  // 0..128

  // One pilot report for the secondary sync.
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic reinit;  // the report reinitialized the channel
    logic [EPOCH_W-1:0] epoch;
    logic [EPOCH_W-1:0] prev_epoch;  // previous epoch before this report
    logic sign;  // I < 0
    logic ok;  // PLL mode, cont and skip clear
    logic hold;  // a code offset is held off: no search at this report
  } sec_in_t;

  typedef struct packed {
    logic found;  // sync found at this report
    logic set;  // the offset is not 0, an index correction is due
    logic [SEC_W-1:0] sec_idx;  // index of epoch + 2
    logic [EPOCH_W-1:0] edge_epoch;  // epoch whose corrected index is 0
  } sec_res_t;

  // REPORT QUEUE AND ACTIONS
  localparam int REP_Q_DEPTH = 64;
  localparam int ACT_Q_DEPTH = 8;
  localparam int LOCK_DROP_W = 32;

  typedef enum logic [1:0] {
    ACT_LOSS = 2'd0,
    ACT_SIDE_PEAK = 2'd1,
    ACT_XCORR = 2'd2,
    ACT_SEC_SET = 2'd3
  } lock_act_e;

  localparam logic [15:0] LOSS_OUTAGE = 16'd1;
  localparam logic [15:0] LOSS_STALL = 16'd2;
  localparam logic [15:0] DIR_ADVANCE = 16'd1;
  localparam logic [15:0] DIR_RETARD = 16'd2;

  // An action of the lock monitor for the sequencer. arg is the loss cause,
  // the side-peak direction, the strong channel or the secondary index.
  typedef struct packed {
    lock_act_e kind;
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;  // epoch of the report that raised it
    logic [IDX_W-1:0] idx;  // dump sample index of that report
    logic [15:0] arg;
  } lock_act_t;

  // Bit or secondary edge for the loop processor and the sequencer.
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;  // an epoch that starts a bit or a secondary period
  } lock_edge_t;

  // Last clean report of a channel, read by the sequencer.
  typedef struct packed {
    logic valid;  // a report with skip clear arrived under the current tag
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    logic sync;  // bit or secondary sync
    logic [SEC_W-1:0] phase;  // bit position q or true secondary index t of that epoch
    logic [SEC_W-1:0] period_m1;  // bit length or secondary length, minus one
    logic signed [RATE_W-1:0] carr_rate;  // last commanded carrier rate
  } lock_peek_t;

  // RECOVERY
  localparam int FAIL_W = 4;
  localparam int EV_Q_DEPTH = 8;
  localparam logic [31:0] L5_SCALE = 32'hBF2B_3885;  // round(2^32 * 115 / 154)

  typedef struct packed {
    logic enable;
    logic [FAIL_W-1:0] max_narrow;
    logic [FAIL_W-1:0] max_warm;
    logic signed [RATE_W-1:0] l5_if;
    logic [RATE_W-1:0] l5_code_rate0;
    logic [PERIOD_W-1:0] l5_period0;
    logic [31:0] l5_per_aid;
  } rec_cfg_t;

  // Requeue search of one signal type.
  typedef struct packed {
    logic [JOB_ID_W-1:0] id;
    logic size_16k;
    logic [K_W-1:0] k;
    logic [NBINS_W-1:0] nbins;
    logic [NBINS_W-1:0] nbins_warm;
    logic [EXCL_W-1:0] excl;
    logic [PROD_SHIFT_W-1:0] prod_shift;
    logic [PWR_SHIFT_W-1:0] pwr_shift;
    logic signed [RATE_W-1:0] step;
    logic [TH_W-1:0] th_noise;
    logic [TH_W-1:0] th_second;
    logic [RATE_W-1:0] code_rate;  // replica, 2^-32 chip per resampled sample
    logic [RATE_W-1:0] code_rate0;
    logic [PERIOD_W-1:0] period0;
    logic [31:0] per_aid;
  } rec_tmpl_t;

  // Event arguments.
  localparam logic [7:0] FALSE_SIDE_PEAK = 8'd1;
  localparam logic [7:0] FALSE_XCORR = 8'd2;
  localparam logic [31:0] DROP_NO_PATH = 32'd1;
  localparam logic [31:0] DROP_FAILURES = 32'd2;
  localparam logic [31:0] DROP_NO_PARTNER = 32'd3;

endpackage
