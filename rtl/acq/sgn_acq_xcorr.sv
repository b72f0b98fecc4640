// Cross-correlation around the FFT: Doppler wipe-off, code spectrum, product, reorder banks and power.
module sgn_acq_xcorr
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_start,
    // Only the search fields of the job are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  acq_job_t                  i_job,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [         31:0] i_rs_period,
    input  logic      [   CAP_AW-1:0] i_base,
    output logic                      o_busy,
    output logic                      o_cap_rd,
    output logic      [   CAP_AW-1:0] o_cap_addr,
    input  acq_smp_t                  i_cap_smp,
    output logic                      o_code_start,
    input  logic                      i_code_valid,
    input  logic                      i_code_neg,
    output logic                      o_code_ready,
    output logic                      o_fft_clear,
    output logic                      o_fft_large,
    output logic                      o_fft_valid,
    output fft_word_t                 o_fft_data,
    input  logic                      i_fft_valid,
    input  fft_word_t                 i_fft_data,
    input  logic                      i_fft_first,
    input  logic                      i_fft_last,
    output logic                      o_pw_valid,
    output logic      [   FFT_AW-1:0] o_pw_lag,
    output logic      [ACQ_ACC_W-1:0] o_pw_value,
    output logic                      o_pw_first,
    output logic                      o_pw_final,
    output logic      [    BIN_W-1:0] o_pw_bin,
    input  logic                      i_scan_busy
);

  localparam int RING_ST = 1 + CAP_RD_LAT;  // ring sample arrives
  localparam int SMP_ST = RING_ST + 1;
  localparam int WIPE_ST = SMP_ST + 1;
  localparam int WIPE_PROD_W = ACQ_SMP_W + TRIG_W;
  localparam int WIPE_W = WIPE_PROD_W + 1;
  localparam int BIN_OFF_W = BIN_W + 2;
  localparam int HALF_W = 16;
  localparam int HI_W = 24;  // product bits 55:32 of the bin rate
  localparam int SUM_DROP = HI_W - HALF_W;
  localparam int XPROD_W = 2 * FFT_DW;
  localparam int XSUM_W = XPROD_W + 1;
  localparam int RATE_SUM_W = XSUM_W + 1 - SUM_DROP;
  localparam int POWER_W = 2 * FFT_DW;
  localparam int FRAME_FIFO_DEPTH = 4;
  localparam logic signed [FFT_DW-1:0] CODE_POS = FFT_DW'(CODE_AMP);
  localparam logic signed [FFT_DW-1:0] Y_MAX = FFT_DW'(2 ** (FFT_DW - 1) - 1);

  function automatic logic [FFT_AW-1:0] bitrev(input logic [FFT_AW-1:0] position,
                                               input logic size_16k);
    logic [FFT_AW-1:0] rev;
    for (int b = 0; b < FFT_AW; b++) begin
      rev[b] = position[FFT_AW-1-b];
    end
    return size_16k ? rev : (rev >> (FFT_AW - FFT_LOG2_SMALL));
  endfunction

  // JOB START
  // The FFT size changes together with the clear, one cycle after the start.
  logic code_start_r;
  logic clear_r;
  logic large_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_start_r <= 1'b0;
      clear_r <= 1'b0;
      large_r <= 1'b0;
    end else begin
      code_start_r <= i_start;
      clear_r <= i_start;
      if (i_start) begin
        large_r <= i_job.size_16k;
      end
    end
  end

  assign o_code_start = code_start_r;
  assign o_fft_clear  = clear_r;
  assign o_fft_large  = large_r;

  // SCHEDULE
  logic                    issue;
  acq_frame_t              frame;
  logic       [FFT_AW-1:0] pos;
  logic                    push;
  logic                    frame_out;
  logic       [       1:0] bank_done;
  logic                    bin_sent;

  sgn_acq_sched u_sched (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (i_start),
      .i_large     (i_job.size_16k),
      .i_k         (i_job.k),
      .i_nbins     (i_job.nbins),
      .o_busy      (o_busy),
      .i_code_valid(i_code_valid),
      .o_code_ready(o_code_ready),
      .o_issue     (issue),
      .o_frame     (frame),
      .o_pos       (pos),
      .o_push      (push),
      .i_frame_out (frame_out),
      .i_bank_done (bank_done),
      .i_bin_sent  (bin_sent),
      .i_scan_busy (i_scan_busy)
  );

  // BIN RATE
  // w_b = (f_b * ACQ_RS_PERIOD) >>> 24 from four 16x16 partial products. The
  // pipeline runs freely behind the bin offset register, and its result is
  // taken a frame or more after the offset changes.
  logic                         fwd_issue;
  logic                         bin_begin;
  logic        [       BIN_W:0] rate_bin;
  logic signed [ BIN_OFF_W-1:0] rate_off_r;
  logic signed [ BIN_OFF_W-1:0] rate_off_nxt;
  logic signed [    RATE_W-1:0] off_step_r;
  logic        [    RATE_W-1:0] freq_r;
  logic        [    HALF_W-1:0] part_ll_r;
  logic        [   XPROD_W-1:0] part_lh_r;
  logic        [   XPROD_W-1:0] part_hl_r;
  logic        [      HI_W-1:0] part_hh_r;
  logic                         freq_neg_r;
  logic        [    XSUM_W-1:0] rate_mid_r;
  logic        [    HALF_W-1:0] rate_low_r;
  logic        [      HI_W-1:0] rate_hi_r;
  logic        [RATE_SUM_W-1:0] rate_sum_r;
  logic        [      HI_W-1:0] rate_hi2_r;
  logic        [    RATE_W-1:0] rate_next_r;

  assign fwd_issue = issue && (frame.kind == FRAME_FWD);
  assign bin_begin = fwd_issue && frame.bin_first && (pos == '0);
  assign rate_bin = i_start ? '0 : frame.bin + 1'b1;
  assign rate_off_nxt = BIN_OFF_W'(rate_bin) - BIN_OFF_W'(i_job.nbins >> 1);

  always_ff @(posedge i_clk) begin
    if (i_start || bin_begin) begin
      rate_off_r <= rate_off_nxt;
    end
    off_step_r <= RATE_W'(rate_off_r * i_job.step);
    freq_r <= i_job.center + off_step_r;
    part_ll_r <= HALF_W'((XPROD_W'(freq_r[HALF_W-1:0]) * i_rs_period[HALF_W-1:0]) >> HALF_W);
    part_lh_r <= freq_r[HALF_W-1:0] * i_rs_period[RATE_W-1:HALF_W];
    part_hl_r <= freq_r[RATE_W-1:HALF_W] * i_rs_period[HALF_W-1:0];
    part_hh_r <= HI_W'(XPROD_W'(freq_r[RATE_W-1:HALF_W]) * i_rs_period[RATE_W-1:HALF_W]);
    freq_neg_r <= freq_r[RATE_W-1];
    rate_mid_r <= XSUM_W'(part_lh_r) + XSUM_W'(part_hl_r);
    rate_low_r <= part_ll_r;
    // A negative f_b, read as unsigned, is too large by 2^32.
    rate_hi_r <= part_hh_r - (freq_neg_r ? i_rs_period[HI_W-1:0] : '0);
    rate_sum_r <= RATE_SUM_W'(((XSUM_W + 1)'(rate_mid_r) + (XSUM_W + 1)'(rate_low_r)) >> SUM_DROP);
    rate_hi2_r <= rate_hi_r;
    rate_next_r <= {
      HI_W'(rate_sum_r[RATE_SUM_W-1:SUM_DROP]) + rate_hi2_r, rate_sum_r[SUM_DROP-1:0]
    };
  end

  // BIN NCO
  logic [RATE_W-1:0] rate_r;
  logic [RATE_W-1:0] psi_r;
  logic [TRIG_W-1:0] carr;

  assign carr = bin_begin ? '0 : psi_r[RATE_W-1:RATE_W-TRIG_W];

  always_ff @(posedge i_clk) begin
    if (bin_begin) begin
      rate_r <= rate_next_r;
      psi_r  <= rate_next_r;
    end else if (fwd_issue) begin
      psi_r <= psi_r + rate_r;
    end
  end

  // INPUT PIPELINE
  // Every source reaches the FFT input at the same stage, so frames of
  // different kinds follow each other without a gap or an overlap.
  typedef struct packed {
    logic              valid;
    acq_frame_e        kind;
    logic              bank;
    logic              neg;
    logic [TRIG_W-1:0] carr;
  } in_tag_t;

  in_tag_t                       tag_r       [1:WIPE_ST];
  logic                          cap_rd_r;
  logic        [     CAP_AW-1:0] cap_addr_r;
  logic        [     CAP_AW-1:0] cap_off;
  fft_word_t                     bank_word_r [2:WIPE_ST];
  acq_smp_t                      smp_r;
  logic signed [WIPE_PROD_W-1:0] wipe_ic_r;
  logic signed [WIPE_PROD_W-1:0] wipe_qs_r;
  logic signed [WIPE_PROD_W-1:0] wipe_qc_r;
  logic signed [WIPE_PROD_W-1:0] wipe_is_r;
  logic                          fft_valid_r;
  fft_word_t                     fft_data_r;
  fft_word_t   [            1:0] bank_rdata;

  // Frame k of N samples starts k x N after d_0.
  assign cap_off = i_job.size_16k ? {frame.k[1:0], pos} : {frame.k, pos[FFT_LOG2_SMALL-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cap_rd_r <= 1'b0;
      for (int s = 1; s <= WIPE_ST; s++) begin
        tag_r[s] <= '0;
      end
      fft_valid_r <= 1'b0;
    end else begin
      cap_rd_r <= fwd_issue;
      tag_r[1] <= '{valid: issue, kind: frame.kind, bank: frame.bank, neg: i_code_neg, carr: carr};
      for (int s = 2; s <= WIPE_ST; s++) begin
        tag_r[s] <= tag_r[s-1];
      end
      fft_valid_r <= tag_r[WIPE_ST].valid;
    end
  end

  always_ff @(posedge i_clk) begin
    cap_addr_r <= i_base + cap_off;
    bank_word_r[2] <= bank_rdata[tag_r[1].bank];
    for (int s = 3; s <= WIPE_ST; s++) begin
      bank_word_r[s] <= bank_word_r[s-1];
    end
    smp_r <= i_cap_smp;
    wipe_ic_r <= smp_r.i * carr_cos(tag_r[SMP_ST].carr);
    wipe_qs_r <= smp_r.q * carr_sin(tag_r[SMP_ST].carr);
    wipe_qc_r <= smp_r.q * carr_cos(tag_r[SMP_ST].carr);
    wipe_is_r <= smp_r.i * carr_sin(tag_r[SMP_ST].carr);
  end

  // FFT INPUT
  always_ff @(posedge i_clk) begin
    case (tag_r[WIPE_ST].kind)
      FRAME_CODE: begin
        fft_data_r.re <= tag_r[WIPE_ST].neg ? -CODE_POS : CODE_POS;
        fft_data_r.im <= '0;
      end
      FRAME_FWD: begin
        fft_data_r.re <= FFT_DW'(WIPE_W'(wipe_ic_r) + WIPE_W'(wipe_qs_r));
        fft_data_r.im <= FFT_DW'(WIPE_W'(wipe_qc_r) - WIPE_W'(wipe_is_r));
      end
      FRAME_INV: begin
        fft_data_r.re <= bank_word_r[WIPE_ST].re;
        fft_data_r.im <= -bank_word_r[WIPE_ST].im;
      end
      default: begin
        fft_data_r <= '0;
      end
    endcase
  end

  assign o_cap_rd    = cap_rd_r;
  assign o_cap_addr  = cap_addr_r;
  assign o_fft_valid = fft_valid_r;
  assign o_fft_data  = fft_data_r;

  // FRAME DESCRIPTORS
  // A descriptor is queued as its frame starts and taken at its position 0
  // on the FFT output. The FFT output cannot stall, so every stage below
  // moves on every valid sample.
  acq_frame_t                                  head;
  logic                                        fifo_empty;
  logic                                        fifo_full;
  logic       [$clog2(FRAME_FIFO_DEPTH+1)-1:0] fifo_count;
  acq_frame_t                                  out_frame;
  acq_frame_t                                  out_frame_r;
  logic       [                    FFT_AW-1:0] out_pos;
  logic       [                    FFT_AW-1:0] out_pos_r;
  logic       [                    FFT_AW-1:0] pos_last;

  assign frame_out = i_fft_valid && i_fft_first;
  assign pos_last  = large_r ? FFT_AW'(FFT_N_MAX - 1) : FFT_AW'(2 ** FFT_LOG2_SMALL - 1);

  sgn_fifo #(
      .DEPTH(FRAME_FIFO_DEPTH),
      .WIDTH($bits(acq_frame_t))
  ) u_frames (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (push),
      .i_data (frame),
      .i_pop  (frame_out),
      .o_data (head),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      .o_count(fifo_count)
  );

  assign out_frame = i_fft_first ? head : out_frame_r;
  assign out_pos   = i_fft_first ? '0 : out_pos_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_frame_r <= '0;
      out_pos_r   <= '0;
    end else if (i_fft_valid) begin
      out_frame_r <= out_frame;
      out_pos_r   <= out_pos + 1'b1;
    end
  end

  // OUTPUT STAGE
  logic                    out_valid_r;
  acq_frame_t              out_frame1_r;
  logic       [FFT_AW-1:0] out_pos1_r;
  logic                    out_last1_r;
  fft_word_t               out_data1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= i_fft_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    out_frame1_r <= out_frame;
    out_pos1_r   <= out_pos;
    out_last1_r  <= (out_pos == pos_last);
    out_data1_r  <= i_fft_data;
  end

  // CODE SPECTRUM
  // The code frame writes S at its output position, and a forward frame
  // reads S at the same position one cycle ahead of its product.
  logic      spec_en;
  logic      spec_we;
  fft_word_t spec_rdata;

  assign spec_en = out_valid_r &&
      ((out_frame1_r.kind == FRAME_CODE) || (out_frame1_r.kind == FRAME_FWD));
  assign spec_we = (out_frame1_r.kind == FRAME_CODE);

  sgn_ram_sp #(
      .DEPTH(FFT_N_MAX),
      .WIDTH($bits(fft_word_t))
  ) u_spec (
      .i_clk  (i_clk),
      .i_en   (spec_en),
      .i_we   (spec_we),
      .i_addr (out_pos1_r),
      .i_wdata(out_data1_r),
      .o_rdata(spec_rdata)
  );

  // PRODUCT
  localparam int PROD_ST = 7;  // bank write stage

  logic        [  PROD_ST:2] prod_valid_r;
  logic        [  PROD_ST:2] prod_bank_r;
  logic        [  PROD_ST:2] prod_last_r;
  logic        [ FFT_AW-1:0] prod_pos_r      [2:PROD_ST-1];
  fft_word_t                 x2_r;
  fft_word_t                 x3_r;
  fft_word_t                 s3_r;
  logic signed [XPROD_W-1:0] mul_rr_r;
  logic signed [XPROD_W-1:0] mul_ii_r;
  logic signed [XPROD_W-1:0] mul_ir_r;
  logic signed [XPROD_W-1:0] mul_ri_r;
  logic signed [ XSUM_W-1:0] prod_re_r;
  logic signed [ XSUM_W-1:0] prod_im_r;
  logic signed [ XSUM_W-1:0] prod_re_round_r;
  logic signed [ XSUM_W-1:0] prod_im_round_r;
  logic signed [ XSUM_W-1:0] round_r;
  fft_word_t                 y_r;
  logic        [ FFT_AW-1:0] y_addr_r;

  function automatic logic signed [FFT_DW-1:0] clamp_y(input logic signed [XSUM_W-1:0] value,
                                                       input logic [PROD_SHIFT_W-1:0] shift);
    logic signed [XSUM_W-1:0] shifted;
    shifted = value >>> shift;
    if (shifted > XSUM_W'(Y_MAX)) begin
      return Y_MAX;
    end
    if (shifted < -XSUM_W'(Y_MAX)) begin
      return -Y_MAX;
    end
    return FFT_DW'(shifted);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prod_valid_r <= '0;
    end else begin
      prod_valid_r <= {prod_valid_r[PROD_ST-1:2], out_valid_r && (out_frame1_r.kind == FRAME_FWD)};
    end
  end

  always_ff @(posedge i_clk) begin
    prod_bank_r   <= {prod_bank_r[PROD_ST-1:2], out_frame1_r.bank};
    prod_last_r   <= {prod_last_r[PROD_ST-1:2], out_last1_r};
    prod_pos_r[2] <= out_pos1_r;
    for (int s = 3; s < PROD_ST; s++) begin
      prod_pos_r[s] <= prod_pos_r[s-1];
    end
    x2_r <= out_data1_r;
    x3_r <= x2_r;
    s3_r <= spec_rdata;
    mul_rr_r <= x3_r.re * s3_r.re;
    mul_ii_r <= x3_r.im * s3_r.im;
    mul_ir_r <= x3_r.im * s3_r.re;
    mul_ri_r <= x3_r.re * s3_r.im;
    prod_re_r <= XSUM_W'(mul_rr_r) + XSUM_W'(mul_ii_r);
    prod_im_r <= XSUM_W'(mul_ir_r) - XSUM_W'(mul_ri_r);
    round_r <= (i_job.prod_shift == '0) ? '0 : XSUM_W'(1) << (i_job.prod_shift - 1'b1);
    prod_re_round_r <= prod_re_r + round_r;
    prod_im_round_r <= prod_im_r + round_r;
    y_r.re <= clamp_y(prod_re_round_r, i_job.prod_shift);
    y_r.im <= clamp_y(prod_im_round_r, i_job.prod_shift);
    y_addr_r <= bitrev(prod_pos_r[PROD_ST-1], large_r);
  end

  // REORDER BANKS
  // Bank j%2 takes the products of forward frame j at bit-reversed addresses
  // and is read in natural order by inverse frame j. The schedule never
  // reads and writes one bank in the same cycle.
  logic [1:0] bank_rd;
  logic [1:0] bank_wr;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_rd[b]   = issue && (frame.kind == FRAME_INV) && (frame.bank == 1'(b));
    assign bank_wr[b]   = prod_valid_r[PROD_ST] && (prod_bank_r[PROD_ST] == 1'(b));
    assign bank_done[b] = bank_wr[b] && prod_last_r[PROD_ST];

    sgn_ram_sp #(
        .DEPTH(FFT_N_MAX),
        .WIDTH($bits(fft_word_t))
    ) u_bank (
        .i_clk  (i_clk),
        .i_en   (bank_rd[b] || bank_wr[b]),
        .i_we   (bank_wr[b]),
        .i_addr (bank_wr[b] ? y_addr_r : pos),
        .i_wdata(y_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // POWER
  logic        [          4:2] pw_valid_r;
  acq_frame_t                  pw_frame_r  [2:3];
  logic        [   FFT_AW-1:0] pw_pos_r    [2:3];
  logic        [          3:3] pw_last_r;
  logic signed [  POWER_W-1:0] square_re_r;
  logic signed [  POWER_W-1:0] square_im_r;
  logic        [  POWER_W-1:0] pw_sum_r;
  logic        [  POWER_W-1:0] pw_shifted;
  logic                        pw_end_r;
  logic        [   FFT_AW-1:0] pw_lag_r;
  logic        [ACQ_ACC_W-1:0] pw_value_r;
  logic                        pw_first_r;
  logic                        pw_final_r;
  logic        [    BIN_W-1:0] pw_bin_r;

  assign pw_shifted = pw_sum_r >> i_job.pwr_shift;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pw_valid_r <= '0;
    end else begin
      pw_valid_r <= {pw_valid_r[3], pw_valid_r[2], out_valid_r && (out_frame1_r.kind == FRAME_INV)};
    end
  end

  always_ff @(posedge i_clk) begin
    pw_frame_r[2] <= out_frame1_r;
    pw_frame_r[3] <= pw_frame_r[2];
    pw_pos_r[2] <= out_pos1_r;
    pw_pos_r[3] <= pw_pos_r[2];
    pw_last_r[3] <= (pw_pos_r[2] == pos_last);
    square_re_r <= out_data1_r.re * out_data1_r.re;
    square_im_r <= out_data1_r.im * out_data1_r.im;
    pw_sum_r <= square_re_r + square_im_r;
    pw_lag_r <= bitrev(pw_pos_r[3], large_r);
    pw_value_r <= (pw_shifted > POWER_W'(ACQ_ACC_MAX)) ? ACQ_ACC_MAX : ACQ_ACC_W'(pw_shifted);
    pw_first_r <= pw_frame_r[3].bin_first;
    pw_final_r <= pw_frame_r[3].bin_last;
    pw_bin_r <= pw_frame_r[3].bin;
    pw_end_r <= pw_last_r[3];
  end

  assign o_pw_valid = pw_valid_r[4];
  assign o_pw_lag   = pw_lag_r;
  assign o_pw_value = pw_value_r;
  assign o_pw_first = pw_first_r;
  assign o_pw_final = pw_final_r;
  assign o_pw_bin   = pw_bin_r;
  assign bin_sent   = pw_valid_r[4] && pw_final_r && pw_end_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_frame_fifo_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full)
  else $error("sgn_acq_xcorr frame descriptor queue overflow");

  a_frame_fifo_underflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_out |-> !fifo_empty)
  else $error("sgn_acq_xcorr FFT frame with no descriptor");

  a_frames_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(fifo_count) <= 2)
  else $error("sgn_acq_xcorr more than two frames between FFT input and output");

  a_fft_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_fft_valid |-> (i_fft_last == (out_pos == pos_last)))
  else $error("sgn_acq_xcorr FFT last flag off the frame length");

  a_bank_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (bank_rd & bank_wr) == '0)
  else $error("sgn_acq_xcorr reorder bank read and written in one cycle");

  a_bank_pair :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(bank_rd[0] && bank_rd[1]) && !(bank_wr[0] && bank_wr[1]))
  else $error("sgn_acq_xcorr both reorder banks used the same way at once");

  a_fwd_within_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fwd_issue |-> (int'(frame.k) < int'(i_job.k)) && (pos <= pos_last))
  else $error("sgn_acq_xcorr forward frame beyond the job's data");

  a_output_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fft_valid |-> o_busy)
  else $error("sgn_acq_xcorr FFT output while no job runs");
`endif

endmodule
