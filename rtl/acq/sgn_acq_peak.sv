// Streaming peak, second peak and noise of each bin's window, best bin and detection of a job.
module sgn_acq_peak
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_job_start,
    input  logic      [   EXCL_W-1:0] i_excl,
    input  logic      [     TH_W-1:0] i_th_noise,
    input  logic      [     TH_W-1:0] i_th_second,
    input  logic      [  NBINS_W-1:0] i_nbins,
    input  logic                      i_scan_valid,
    input  logic      [   FFT_AW-1:0] i_scan_lag,
    input  logic      [ACQ_ACC_W-1:0] i_scan_value,
    input  logic                      i_scan_first,
    input  logic                      i_scan_last,
    input  logic      [    BIN_W-1:0] i_scan_bin,
    output logic                      o_done,
    output acq_peak_t                 o_result
);

  localparam int DELAY = 2 ** EXCL_W;
  localparam int HALF_W = 16;
  localparam int PEAK_HI_W = ACQ_ACC_W - HALF_W;
  localparam int SUM_HI_W = NOISE_SUM_W - 2 * HALF_W;
  localparam int NOISE_LHS_W = ACQ_ACC_W + NOISE_CNT_W;  // peak x count
  localparam int NOISE_RHS_W = TH_W + NOISE_SUM_W;
  localparam int SECOND_RHS_W = TH_W + ACQ_ACC_W;
  localparam int CMP_W = NOISE_RHS_W;
  localparam int CMP_HALF = CMP_W / 2;

  typedef struct packed {
    logic [ACQ_ACC_W-1:0]   max;
    logic [NOISE_SUM_W-1:0] sum;
    logic [NOISE_CNT_W-1:0] cnt;
  } lag_set_t;

  function automatic lag_set_t set_add(input lag_set_t set, input logic [ACQ_ACC_W-1:0] value);
    lag_set_t grown;
    grown.max = (value > set.max) ? value : set.max;
    grown.sum = set.sum + NOISE_SUM_W'(value);
    grown.cnt = set.cnt + 1'b1;
    return grown;
  endfunction

  // DELAY LINE
  // A lag enters at depth W and leaves at depth 0 W+1 lags later, into the
  // prefix set of every lag more than W before the current one.
  logic [DELAY-1:0]                valid_r;
  logic [DELAY-1:0][ACQ_ACC_W-1:0] value_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_scan_valid) begin
      for (int d = 0; d < DELAY; d++) begin
        if (d == int'(i_excl)) begin
          valid_r[d] <= 1'b1;
        end else if ((d == DELAY - 1) || i_scan_first) begin
          valid_r[d] <= 1'b0;
        end else begin
          valid_r[d] <= valid_r[d+1];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scan_valid) begin
      for (int d = 0; d < DELAY; d++) begin
        if (d == int'(i_excl)) begin
          value_r[d] <= i_scan_value;
        end else if (d < DELAY - 1) begin
          value_r[d] <= value_r[d+1];
        end
      end
    end
  end

  // RUNNING SETS
  // With p the running peak, "before" holds the lags below p - W and
  // "after" the lags above p + W seen so far. A new peak takes the prefix
  // as its "before" set and starts an empty "after" set.
  lag_set_t                 prefix_r;
  lag_set_t                 prefix_nxt;
  lag_set_t                 before_r;
  lag_set_t                 after_r;
  logic     [ACQ_ACC_W-1:0] peak_r;
  logic     [   FFT_AW-1:0] peak_lag_r;
  logic     [   EXCL_W-1:0] excl_left_r;
  logic                     new_peak;

  always_comb begin
    prefix_nxt = prefix_r;
    if (i_scan_first) begin
      prefix_nxt = '0;
    end else if (valid_r[0]) begin
      prefix_nxt = set_add(prefix_r, value_r[0]);
    end
  end

  assign new_peak = i_scan_first || (i_scan_value > peak_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      excl_left_r <= '0;
    end else if (i_scan_valid) begin
      if (new_peak) begin
        excl_left_r <= i_excl;
      end else if (excl_left_r != '0) begin
        excl_left_r <= excl_left_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scan_valid) begin
      prefix_r <= prefix_nxt;
      if (new_peak) begin
        peak_r <= i_scan_value;
        peak_lag_r <= i_scan_lag;
        before_r <= prefix_nxt;
        after_r <= '0;
      end else if (excl_left_r == '0) begin
        after_r <= set_add(after_r, i_scan_value);
      end
    end
  end

  // BIN RESULT
  logic                  bin_end_r;
  logic      [BIN_W-1:0] bin_r;
  logic                  res_valid_r;
  acq_peak_t             res_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bin_end_r   <= 1'b0;
      res_valid_r <= 1'b0;
    end else begin
      bin_end_r   <= i_scan_valid && i_scan_last;
      res_valid_r <= bin_end_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_scan_valid && i_scan_last) begin
      bin_r <= i_scan_bin;
    end
    if (bin_end_r) begin
      res_r.detected <= 1'b0;
      res_r.bin <= bin_r;
      res_r.lag <= peak_lag_r;
      res_r.peak <= peak_r;
      res_r.second <= (before_r.max > after_r.max) ? before_r.max : after_r.max;
      res_r.noise_sum <= before_r.sum + after_r.sum;
      res_r.noise_cnt <= before_r.cnt + after_r.cnt;
    end
  end

  // BEST BIN
  // Bins arrive in order, so a strictly larger peak keeps the lowest bin on
  // ties.
  logic      best_valid_r;
  acq_peak_t best_r;
  logic      last_bin_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      best_valid_r <= 1'b0;
      last_bin_r   <= 1'b0;
    end else begin
      if (res_valid_r) begin
        best_valid_r <= 1'b1;
      end
      last_bin_r <= res_valid_r && (NBINS_W'(res_r.bin) == i_nbins - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (res_valid_r && (!best_valid_r || (res_r.peak > best_r.peak))) begin
      best_r <= res_r;
    end
  end

  // DETECTION
  // noise_sum > 0, peak x count x 16 > th_noise x noise_sum and peak x 256 >
  // th_second x second, from 16-bit partial products. The wide compares are
  // split in halves.
  logic [                 4:1] det_valid_r;
  logic [        2*HALF_W-1:0] noise_lo_r;
  logic [HALF_W+PEAK_HI_W-1:0] noise_hi_r;
  logic [        2*HALF_W-1:0] sum_p0_r;
  logic [        2*HALF_W-1:0] sum_p1_r;
  logic [ HALF_W+SUM_HI_W-1:0] sum_p2_r;
  logic [        2*HALF_W-1:0] second_lo_r;
  logic [HALF_W+PEAK_HI_W-1:0] second_hi_r;
  logic [     NOISE_LHS_W-1:0] noise_lhs_r;
  logic [          2*HALF_W:0] sum_mid_r;
  logic [          HALF_W-1:0] sum_low_r;
  logic [ HALF_W+SUM_HI_W-1:0] sum_p2b_r;
  logic [    SECOND_RHS_W-1:0] second_rhs_r;
  logic [           CMP_W-1:0] noise_left;
  logic [           CMP_W-1:0] noise_right;
  logic [           CMP_W-1:0] second_left;
  logic [           CMP_W-1:0] second_right;
  logic [           CMP_W-1:0] noise_left_r;
  logic [           CMP_W-1:0] noise_right_r;
  logic [           CMP_W-1:0] second_left_r;
  logic [           CMP_W-1:0] second_right_r;
  logic                        noise_hi_gt_r;
  logic                        noise_hi_eq_r;
  logic                        noise_lo_gt_r;
  logic                        second_hi_gt_r;
  logic                        second_hi_eq_r;
  logic                        second_lo_gt_r;
  logic                        noise_some_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      det_valid_r <= '0;
    end else begin
      det_valid_r <= {det_valid_r[3:1], last_bin_r};
    end
  end

  always_ff @(posedge i_clk) begin
    // Stage 1: partial products
    noise_lo_r <= best_r.peak[HALF_W-1:0] * best_r.noise_cnt;
    noise_hi_r <= best_r.peak[ACQ_ACC_W-1:HALF_W] * best_r.noise_cnt;
    sum_p0_r <= i_th_noise * best_r.noise_sum[HALF_W-1:0];
    sum_p1_r <= i_th_noise * best_r.noise_sum[2*HALF_W-1:HALF_W];
    sum_p2_r <= i_th_noise * best_r.noise_sum[NOISE_SUM_W-1:2*HALF_W];
    second_lo_r <= i_th_second * best_r.second[HALF_W-1:0];
    second_hi_r <= i_th_second * best_r.second[ACQ_ACC_W-1:HALF_W];
    noise_some_r <= best_r.noise_sum != '0;

    // Stage 2: first sums
    noise_lhs_r <= {
      (HALF_W + PEAK_HI_W)'(noise_hi_r + (HALF_W + PEAK_HI_W)'(noise_lo_r[2*HALF_W-1:HALF_W])),
      noise_lo_r[HALF_W-1:0]
    };
    sum_mid_r <= (2 * HALF_W + 1)'(sum_p1_r) + (2 * HALF_W + 1)'(sum_p0_r[2*HALF_W-1:HALF_W]);
    sum_low_r <= sum_p0_r[HALF_W-1:0];
    sum_p2b_r <= sum_p2_r;
    second_rhs_r <= {
      (HALF_W + PEAK_HI_W)'(second_hi_r + (HALF_W + PEAK_HI_W)'(second_lo_r[2*HALF_W-1:HALF_W])),
      second_lo_r[HALF_W-1:0]
    };

    // Stage 3: operands of the compares
    noise_left_r <= noise_left;
    noise_right_r <= noise_right;
    second_left_r <= second_left;
    second_right_r <= second_right;

    // Stage 4: compare halves
    noise_hi_gt_r <= noise_left_r[CMP_W-1:CMP_HALF] > noise_right_r[CMP_W-1:CMP_HALF];
    noise_hi_eq_r <= noise_left_r[CMP_W-1:CMP_HALF] == noise_right_r[CMP_W-1:CMP_HALF];
    noise_lo_gt_r <= noise_left_r[CMP_HALF-1:0] > noise_right_r[CMP_HALF-1:0];
    second_hi_gt_r <= second_left_r[CMP_W-1:CMP_HALF] > second_right_r[CMP_W-1:CMP_HALF];
    second_hi_eq_r <= second_left_r[CMP_W-1:CMP_HALF] == second_right_r[CMP_W-1:CMP_HALF];
    second_lo_gt_r <= second_left_r[CMP_HALF-1:0] > second_right_r[CMP_HALF-1:0];
  end

  assign noise_left = CMP_W'({noise_lhs_r, 4'b0});
  assign noise_right = {
    (SUM_HI_W + HALF_W)'(sum_mid_r[2*HALF_W:HALF_W]) + sum_p2b_r, sum_mid_r[HALF_W-1:0], sum_low_r
  };
  assign second_left = CMP_W'({best_r.peak, 8'b0});
  assign second_right = CMP_W'(second_rhs_r);

  // RESULT
  logic      done_r;
  acq_peak_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r   <= 1'b0;
      result_r <= '0;
    end else begin
      done_r <= det_valid_r[4];
      if (det_valid_r[4]) begin
        result_r <= best_r;
        result_r.detected <= noise_some_r &&
            (noise_hi_gt_r || (noise_hi_eq_r && noise_lo_gt_r)) &&
            (second_hi_gt_r || (second_hi_eq_r && second_lo_gt_r));
      end
    end
  end

  assign o_done   = done_r;
  assign o_result = result_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [FFT_AW-1:0] check_lag_r;
  logic [ BIN_W-1:0] check_bin_r;
  logic              check_bin_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_job_start) begin
      check_bin_valid_r <= 1'b0;
    end else if (i_scan_valid && i_scan_last) begin
      check_bin_valid_r <= 1'b1;
    end
    if (i_scan_valid) begin
      check_lag_r <= i_scan_lag;
    end
    if (i_scan_valid && i_scan_last) begin
      check_bin_r <= i_scan_bin;
    end
  end

  a_scan_lags_consecutive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scan_valid && !i_scan_first |-> i_scan_lag == check_lag_r + 1'b1)
  else $error("sgn_acq_peak scan lags not consecutive");

  a_bins_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scan_valid && i_scan_first && check_bin_valid_r |-> i_scan_bin > check_bin_r)
  else $error("sgn_acq_peak bins out of order");

  a_bin_in_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_scan_valid |-> NBINS_W'(i_scan_bin) < i_nbins)
  else $error("sgn_acq_peak scan of a bin beyond the job");

  a_no_scan_during_detection :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (det_valid_r != '0) || last_bin_r |-> !res_valid_r)
  else $error("sgn_acq_peak bin result during the detection of the job");
`endif

endmodule
