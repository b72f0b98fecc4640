// Acquisition engine: resampler, capture ring, FFT correlator, peak search and job control.
module sgn_acq
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // BLOCK SEQUENCER WORD TAP
    input logic                  i_word_valid,
    input logic      [IDX_W-1:0] i_word_idx,
    input band_smp_t             i_word_smp,
    input logic                  i_word_gap,
    input logic                  i_word_lost,

    // REGISTERS
    input acq_cfg_t             i_cfg,
    input logic     [AID_W-1:0] i_aid_l1,
    input logic                 i_push,
    input acq_job_t             i_push_job,

    // CHANNELS
    input chan_gen_t [NUM_CHANNELS-1:0] i_ch_state,
    input logic                         i_req_valid,
    input acq_req_t                     i_req,
    input logic                         i_clear_valid,
    input logic      [        CH_W-1:0] i_clear_ch,

    // CODE RAM
    output logic               o_cram_rd,
    output logic [CODE_AW-1:0] o_cram_addr,
    input  logic               i_cram_ready,
    input  logic               i_cram_valid,
    input  logic [CODE_DW-1:0] i_cram_data,

    // ARM
    output logic     o_arm_valid,
    output seq_cmd_t o_arm,
    input  logic     i_arm_ready,

    // RECORDS AND STATUS
    output logic        o_rec_valid,
    output acq_rec_t    o_rec,
    input  logic        i_rec_pop,
    output acq_rec_t    o_last_rec,
    output acq_status_t o_status,
    output logic        o_done_pulse,
    output logic        o_full_pulse
);

  // SIZES
  localparam int LOST_DELAY = 5;  // resampler, word in to restart out

  // RESAMPLED STREAM
  logic rs_valid;
  acq_smp_t rs_smp;
  logic [IDX_W-1:0] rs_idx;
  logic [31:0] rs_phase;
  logic rs_restart;

  // RING
  logic [LOST_DELAY-1:0] lost_pipe_r;
  logic ring_lost;
  logic freeze;
  logic release_ring;
  logic frozen;
  logic [CAP_CNT_W-1:0] unbroken;
  logic [CAP_NUM_W-1:0] cap_num;
  logic [CAP_AW-1:0] wptr;
  logic [IDX_W-1:0] newest_idx;
  logic [31:0] newest_phase;
  logic cap_rd;
  logic [CAP_AW-1:0] cap_addr;
  acq_smp_t cap_smp;

  // JOB
  logic job_start;
  acq_job_t job;
  logic [CAP_AW-1:0] job_base;
  logic [31:0] job_rs_period;
  logic [FFT_AW-1:0] win_start;
  logic [FFT_AW:0] win_len;
  logic xcorr_busy;
  logic peak_done;
  acq_peak_t peak_result;

  // REPLICA
  logic code_start;
  logic code_valid;
  logic code_neg;
  logic code_ready;

  // FFT
  logic fft_clear;
  logic fft_large;
  logic fft_in_valid;
  fft_word_t fft_in_data;
  logic fft_out_valid;
  fft_word_t fft_out_data;
  logic fft_out_first;
  logic fft_out_last;

  // POWER AND SCAN
  logic pw_valid;
  logic [FFT_AW-1:0] pw_lag;
  logic [ACQ_ACC_W-1:0] pw_value;
  logic pw_first;
  logic pw_final;
  logic [BIN_W-1:0] pw_bin;
  logic scan_valid;
  logic [FFT_AW-1:0] scan_lag;
  logic [ACQ_ACC_W-1:0] scan_value;
  logic scan_first;
  logic scan_last;
  logic [BIN_W-1:0] scan_bin;
  logic scan_busy;

  // RESAMPLER AND RING
  sgn_acq_resampler u_resampler (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_enable  (i_cfg.enable),
      .i_if_rate (i_cfg.if_rate),
      .i_rs_rate (i_cfg.rs_rate),
      .i_rs_shift(i_cfg.rs_shift),
      .i_valid   (i_word_valid),
      .i_idx     (i_word_idx),
      .i_smp     (i_word_smp),
      .i_gap     (i_word_gap),
      .o_valid   (rs_valid),
      .o_smp     (rs_smp),
      .o_idx     (rs_idx),
      .o_phase   (rs_phase),
      .o_restart (rs_restart)
  );

  // A time-lost word is delayed to meet its own restart at the ring. The
  // ring and the control then agree on which side of a freeze the gap lies,
  // and no time-lost after the newest frozen sample is seen before the freeze.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_pipe_r <= '0;
    end else begin
      lost_pipe_r <= {lost_pipe_r[LOST_DELAY-2:0], i_word_valid && i_word_lost};
    end
  end

  assign ring_lost = lost_pipe_r[LOST_DELAY-1];

  sgn_acq_capture u_capture (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_enable      (i_cfg.enable),
      .i_valid       (rs_valid),
      .i_smp         (rs_smp),
      .i_idx         (rs_idx),
      .i_phase       (rs_phase),
      .i_restart     (rs_restart),
      .i_time_lost   (ring_lost),
      .i_freeze      (freeze),
      .i_release     (release_ring),
      .o_frozen      (frozen),
      .o_unbroken    (unbroken),
      .o_cap_num     (cap_num),
      .o_wptr        (wptr),
      .o_newest_idx  (newest_idx),
      .o_newest_phase(newest_phase),
      .i_rd_en       (cap_rd),
      .i_rd_addr     (cap_addr),
      .o_rd_smp      (cap_smp)
  );

  // REPLICA
  sgn_acq_codegen u_codegen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (code_start),
      .i_code      (job.code),
      .o_valid     (code_valid),
      .o_neg       (code_neg),
      .i_ready     (code_ready),
      .o_cram_rd   (o_cram_rd),
      .o_cram_addr (o_cram_addr),
      .i_cram_ready(i_cram_ready),
      .i_cram_valid(i_cram_valid),
      .i_cram_data (i_cram_data)
  );

  // CORRELATION
  sgn_fft_r22 u_fft (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(fft_clear),
      .i_large(fft_large),
      .i_valid(fft_in_valid),
      .i_data (fft_in_data),
      .o_valid(fft_out_valid),
      .o_data (fft_out_data),
      .o_first(fft_out_first),
      .o_last (fft_out_last)
  );

  sgn_acq_xcorr u_xcorr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (job_start),
      .i_job       (job),
      .i_rs_period (job_rs_period),
      .i_base      (job_base),
      .o_busy      (xcorr_busy),
      .o_cap_rd    (cap_rd),
      .o_cap_addr  (cap_addr),
      .i_cap_smp   (cap_smp),
      .o_code_start(code_start),
      .i_code_valid(code_valid),
      .i_code_neg  (code_neg),
      .o_code_ready(code_ready),
      .o_fft_clear (fft_clear),
      .o_fft_large (fft_large),
      .o_fft_valid (fft_in_valid),
      .o_fft_data  (fft_in_data),
      .i_fft_valid (fft_out_valid),
      .i_fft_data  (fft_out_data),
      .i_fft_first (fft_out_first),
      .i_fft_last  (fft_out_last),
      .o_pw_valid  (pw_valid),
      .o_pw_lag    (pw_lag),
      .o_pw_value  (pw_value),
      .o_pw_first  (pw_first),
      .o_pw_final  (pw_final),
      .o_pw_bin    (pw_bin),
      .i_scan_busy (scan_busy)
  );

  // SEARCH
  sgn_acq_accum u_accum (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_large     (job.size_16k),
      .i_win_start (win_start),
      .i_win_len   (win_len),
      .i_valid     (pw_valid),
      .i_lag       (pw_lag),
      .i_value     (pw_value),
      .i_first     (pw_first),
      .i_final     (pw_final),
      .i_bin       (pw_bin),
      .o_scan_valid(scan_valid),
      .o_scan_lag  (scan_lag),
      .o_scan_value(scan_value),
      .o_scan_first(scan_first),
      .o_scan_last (scan_last),
      .o_scan_bin  (scan_bin),
      .o_scan_busy (scan_busy)
  );

  sgn_acq_peak u_peak (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_start (job_start),
      .i_excl      (job.excl),
      .i_th_noise  (job.th_noise),
      .i_th_second (job.th_second),
      .i_nbins     (job.nbins),
      .i_scan_valid(scan_valid),
      .i_scan_lag  (scan_lag),
      .i_scan_value(scan_value),
      .i_scan_first(scan_first),
      .i_scan_last (scan_last),
      .i_scan_bin  (scan_bin),
      .o_done      (peak_done),
      .o_result    (peak_result)
  );

  // JOB CONTROL
  sgn_acq_ctrl u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_cfg         (i_cfg),
      .i_aid_l1      (i_aid_l1),
      .i_push        (i_push),
      .i_push_job    (i_push_job),
      .i_ch_state    (i_ch_state),
      .i_req_valid   (i_req_valid),
      .i_req         (i_req),
      .i_clear_valid (i_clear_valid),
      .i_clear_ch    (i_clear_ch),
      .o_freeze      (freeze),
      .o_release     (release_ring),
      .i_frozen      (frozen),
      .i_unbroken    (unbroken),
      .i_cap_num     (cap_num),
      .i_wptr        (wptr),
      .i_newest_idx  (newest_idx),
      .i_newest_phase(newest_phase),
      .i_time_lost   (ring_lost),
      .o_start       (job_start),
      .o_job         (job),
      .o_base        (job_base),
      .o_rs_period   (job_rs_period),
      .o_win_start   (win_start),
      .o_win_len     (win_len),
      .i_busy        (xcorr_busy),
      .i_done        (peak_done),
      .i_result      (peak_result),
      .o_arm_valid   (o_arm_valid),
      .o_arm         (o_arm),
      .i_arm_ready   (i_arm_ready),
      .o_rec_valid   (o_rec_valid),
      .o_rec         (o_rec),
      .i_rec_pop     (i_rec_pop),
      .o_last_rec    (o_last_rec),
      .o_status      (o_status),
      .o_done_pulse  (o_done_pulse),
      .o_full_pulse  (o_full_pulse)
  );

  // ASSERTIONS
`ifndef SYNTHESIS
  a_job_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xcorr_busy |-> $stable(
      job
  ) && $stable(
      job_base
  ) && $stable(
      job_rs_period
  ))
  else $error("sgn_acq job changed while the correlator runs");

  a_window_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_busy |-> $stable(
      win_start
  ) && $stable(
      win_len
  ) && $stable(
      job.size_16k
  ))
  else $error("sgn_acq window changed while the accumulator works");

  a_lost_meets_restart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ring_lost && $past(
      i_cfg.enable, LOST_DELAY
  ) |-> rs_restart)
  else $error("sgn_acq time-lost not aligned with the resampler restart");

  a_ring_read_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cap_rd |-> frozen && !release_ring)
  else $error("sgn_acq ring read while it records or is released");
`endif

endmodule
