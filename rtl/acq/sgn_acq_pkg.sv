// Parameters and types of the L1/E1 acquisition engine.
package sgn_acq_pkg;
  import sgn_pkg::*;

  // RESAMPLED SAMPLES AND CAPTURE RING
  localparam int ACQ_SMP_W = 4;  // two's complement, -7..7
  localparam int ACQ_SMP_MAX = 7;
  localparam int RS_SUM_W = 13;  // at most 16 mixed samples of magnitude 210
  localparam int RS_SHIFT_W = 4;  // requantization shift 0..12
  localparam int CAP_DEPTH = 65536;
  localparam int CAP_AW = 16;
  localparam int CAP_CNT_W = 17;  // unbroken count, saturates at CAP_DEPTH
  localparam int CAP_NUM_W = 16;
  localparam int CAP_RD_LAT = 2;  // capture read address to data, cycles

  // Reset values of the resampler: 4.096 MSa/s from 61.38 MSa/s.
  localparam logic [31:0] RS_RATE_RESET = 32'h1115_5667;  // round(2^32 * 4096 / 61380)
  localparam logic [31:0] RS_PERIOD_RESET = 32'h0EFC_4000;  // 61380 / 4096 in 2^-24 sample

  // FFT
  localparam int FFT_LOG2_MAX = 14;
  localparam int FFT_N_MAX = 2 ** FFT_LOG2_MAX;
  localparam int FFT_LOG2_SMALL = 12;
  localparam int FFT_AW = FFT_LOG2_MAX;
  localparam int FFT_STAGES = FFT_LOG2_MAX / 2;
  localparam int FFT_DW = 16;  // component width everywhere in the pipeline
  localparam int TW_W = 16;  // twiddle component, 2^14 is one
  localparam int TW_FRAC = 14;
  localparam int CODE_AMP = 127;  // replica amplitude at the FFT input

  // SEARCH
  localparam int ACQ_ACC_W = 24;
  localparam logic [ACQ_ACC_W-1:0] ACQ_ACC_MAX = '1;
  localparam int NOISE_SUM_W = 38;
  localparam int NOISE_CNT_W = 16;
  localparam int NBINS_MAX = 64;
  localparam int BIN_W = 6;
  localparam int NBINS_W = 7;  // 1..64
  localparam int K_MAX = 16;
  localparam int K_W = 5;  // 1..16
  localparam int EXCL_W = 5;  // peak exclusion half-width W, 0..31
  localparam int PROD_SHIFT_W = 4;
  localparam int PWR_SHIFT_W = 5;
  localparam int TH_W = 16;
  localparam int JOB_Q_DEPTH = 8;
  localparam int JOB_ID_W = 8;
  localparam int PERIOD_W = PERIOD_INT_W + TGT_FRAC_W;  // 24.16
  localparam int ACQ_REC_UNITS = 2;

  // JOB TIME
  localparam int JOB_TIME_W = 32;
  localparam int STAMP_W = JOB_TIME_W + 1;  // cycle stamp of a push or request
  localparam int WRAP_W = 2;  // 2^31-cycle boundaries passed since the stamp, saturating

  typedef struct packed {
    logic signed [ACQ_SMP_W-1:0] i;
    logic signed [ACQ_SMP_W-1:0] q;
  } acq_smp_t;

  typedef struct packed {
    logic signed [FFT_DW-1:0] re;
    logic signed [FFT_DW-1:0] im;
  } fft_word_t;

  // Frames of the correlation schedule. A descriptor follows each frame from
  // the FFT input to its output.
  typedef enum logic [1:0] {
    FRAME_CODE = 2'd0,
    FRAME_FWD  = 2'd1,
    FRAME_INV  = 2'd2,
    FRAME_ZERO = 2'd3
  } acq_frame_e;

  typedef struct packed {
    acq_frame_e kind;
    logic [BIN_W-1:0] bin;
    logic [K_W-2:0] k;
    logic bin_first;  // frame 0 of its bin
    logic bin_last;  // frame K-1 of its bin
    logic bank;  // reorder bank, frame number modulo 2
  } acq_frame_t;

  // Replica code of a job.
  typedef struct packed {
    code_src_e src;
    logic boc;
    logic [LEN_W-1:0] len_m1;
    logic [CODE_AW-1:0] mem_base;
    lfsr_cfg_t lfsr1;
    lfsr_cfg_t lfsr2;
    logic [RATE_W-1:0] rate;  // 2^-32 chip per resampled sample, below 2^32
  } acq_code_t;

  // One search as queued. Doppler values are carrier rates in 2^-32 cycle
  // per front-end sample, without the IF.
  typedef struct packed {
    logic [JOB_ID_W-1:0] id;
    logic narrow;  // from the sequencer's request bitmap
    logic reuse;
    logic size_16k;  // 16,384 points, else 4,096
    logic [K_W-1:0] k;
    logic [NBINS_W-1:0] nbins;
    logic signed [RATE_W-1:0] center;
    logic signed [RATE_W-1:0] step;
    logic [FFT_AW-1:0] win_start;
    logic [FFT_AW:0] win_len;  // 0 for every lag
    logic [EXCL_W-1:0] excl;
    logic [PROD_SHIFT_W-1:0] prod_shift;
    logic [PWR_SHIFT_W-1:0] pwr_shift;
    logic [TH_W-1:0] th_noise;  // 2^-4
    logic [TH_W-1:0] th_second;  // 2^-8
    logic arm_en;
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0] sec_idx;
    logic [RATE_W-1:0] code_rate0;  // 2^-32 chip per front-end sample at zero Doppler
    logic [PERIOD_W-1:0] period0;  // code period in samples at zero Doppler, 24.16
    logic [31:0] per_aid;  // period change per unit of Doppler, 2^-48 sample
    acq_code_t code;
  } acq_job_t;

  // Outcome of the peak search over all bins of a job.
  typedef struct packed {
    logic detected;
    logic [BIN_W-1:0] bin;
    logic [FFT_AW-1:0] lag;
    logic [ACQ_ACC_W-1:0] peak;
    logic [ACQ_ACC_W-1:0] second;
    logic [NOISE_SUM_W-1:0] noise_sum;
    logic [NOISE_CNT_W-1:0] noise_cnt;
  } acq_peak_t;

  // Result record flags, header bits 63:56.
  localparam int ACQ_FLAG_DETECTED = 0;
  localparam int ACQ_FLAG_ARMED = 1;  // an arm command was sent
  localparam int ACQ_FLAG_REUSE_REQ = 2;
  localparam int ACQ_FLAG_REUSED = 3;  // ran on the previous job's frozen data
  localparam int ACQ_FLAG_NARROW = 4;
  localparam int ACQ_FLAG_STALE = 5;  // the channel's tag moved on, no arm
  localparam int ACQ_FLAG_WAITED = 6;  // the ring had to record more samples first
  localparam int ACQ_FLAG_TIME_LOST = 7;  // time-lost after the freeze, no arm

  // An acquisition result record as the controller hands it over. The
  // writer fills in the sequence number.
  typedef struct packed {
    rec_hdr_t hdr;
    logic [ACQ_REC_UNITS*REC_UNIT_BEATS-1:1][AXI_DW-1:0] body;  // words 1 and up
  } acq_rec_t;

  // Narrow search request from the recovery sequencer.
  typedef struct packed {
    logic [CH_W-1:0] ch;
    logic [TAG_W-1:0] tag;
    acq_job_t job;
  } acq_req_t;

  // Settings from ACQ_CTRL and the resampler registers.
  typedef struct packed {
    logic enable;
    logic [RS_SHIFT_W-1:0] rs_shift;
    logic signed [RATE_W-1:0] if_rate;
    logic [31:0] rs_rate;
    logic [31:0] rs_period;  // 2^-24 sample
  } acq_cfg_t;

  // Status for ACQ_STATUS and the counters next to it.
  typedef struct packed {
    logic [$clog2(JOB_Q_DEPTH+1)-1:0] queued;
    logic busy;
    logic frozen;
    logic [CAP_NUM_W-1:0] cap_num;
    logic [CAP_CNT_W-1:0] unbroken;
    logic [31:0] push_drop;
    logic [31:0] jobs_done;
    logic [NUM_CHANNELS-1:0] req_map;
  } acq_status_t;

endpackage
