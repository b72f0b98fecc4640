// Arm arithmetic of an acquisition result on one shared multiplier.
module sgn_acq_arm
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OPERANDS, held from i_start until o_done
    input logic                      i_start,
    // Only the Doppler, period and rate fields of the job and the bin and
    // lag of the peak enter the arm.
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_job_t                  i_job,
    input acq_peak_t                 i_peak,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [CAP_CNT_W-1:0] i_len,        // L = K x N
    input logic      [    IDX_W-1:0] i_n_last,
    input logic      [         31:0] i_rho_last,
    input logic      [         31:0] i_rs_period,
    input logic      [   RATE_W-1:0] i_if_rate,
    input logic      [    AID_W-1:0] i_aid,

    // RESULTS, held from o_done until the next i_start
    output logic                               o_done,
    output logic signed [          RATE_W-1:0] o_doppler,
    output logic        [IDX_W+TGT_FRAC_W-1:0] o_target,
    output logic        [        PERIOD_W-1:0] o_period,
    output logic signed [          RATE_W-1:0] o_carr_rate,
    output logic        [          RATE_W-1:0] o_code_rate
);

  // SCHEDULE
  // Operands chosen in step s are registered at its end, and the product can
  // be read in step s + MUL_LAT. The Doppler product comes first, because the
  // period and code-rate products need its result.
  localparam int MUL_LAT = 6;
  localparam int STEP_W = 5;
  localparam int STEP_BIN = 1;  // bin offset x step
  localparam int STEP_RHO = 2;  // rho_last x rs_period
  localparam int STEP_LAG = 3;  // (L - p) x rs_period
  localparam int STEP_DOPPLER = STEP_BIN + MUL_LAT;
  localparam int STEP_PER = STEP_DOPPLER + 1;  // Doppler x per_aid
  localparam int STEP_AID = STEP_DOPPLER + 2;  // Doppler x aid
  localparam int STEP_RHO_OUT = STEP_RHO + MUL_LAT;
  localparam int STEP_LAG_OUT = STEP_LAG + MUL_LAT;
  localparam int STEP_SUM_LO = STEP_LAG_OUT + 1;
  localparam int STEP_SUM_HI = STEP_SUM_LO + 1;
  localparam int STEP_TGT_HI = STEP_SUM_HI + 1;
  localparam int STEP_PER_OUT = STEP_PER + MUL_LAT;
  localparam int STEP_AID_OUT = STEP_AID + MUL_LAT;
  localparam int STEP_DONE = STEP_AID_OUT + 1;

  localparam int HALF_W = 16;
  localparam int WORD_W = 32;
  localparam int RHO_SHIFT = 40;
  localparam int LAG_SHIFT = 8;
  localparam int RHO_TERM_W = 2 * WORD_W - RHO_SHIFT;
  localparam int LAG_TERM_W = CAP_CNT_W + WORD_W - LAG_SHIFT;
  localparam int SUM_HI_W = LAG_TERM_W - WORD_W + 1;
  localparam int PERIOD_HI_W = PERIOD_W - WORD_W;
  localparam int IDX_HI_W = IDX_W - WORD_W;

  // SEQUENCE
  logic running_r;
  logic [STEP_W-1:0] step_r;
  logic done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      step_r    <= '0;
      done_r    <= 1'b0;
    end else begin
      done_r <= running_r && (int'(step_r) == STEP_DONE);
      if (i_start) begin
        running_r <= 1'b1;
        step_r    <= STEP_W'(1);
      end else if (running_r) begin
        if (int'(step_r) == STEP_DONE) begin
          running_r <= 1'b0;
        end
        step_r <= step_r + 1'b1;
      end
    end
  end

  function automatic logic at(input logic running, input logic [STEP_W-1:0] step, input int s);
    return running && (int'(step) == s);
  endfunction

  // OPERAND PREPARATION
  logic signed [NBINS_W:0] bin_ofs_r;
  logic [CAP_CNT_W-1:0] lag_len_r;  // L - p
  logic [WORD_W:0] inc_lo_r;  // n_last + 1, low word and carry
  logic [IDX_HI_W-1:0] inc_hi_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      bin_ofs_r <= signed'({2'b0, i_peak.bin}) - signed'({2'b0, i_job.nbins[NBINS_W-1:1]});
      lag_len_r <= i_len - CAP_CNT_W'(i_peak.lag);
      inc_lo_r  <= {1'b0, i_n_last[WORD_W-1:0]} + 1'b1;
    end
    if (at(running_r, step_r, STEP_BIN)) begin
      inc_hi_r <= i_n_last[IDX_W-1:WORD_W] + IDX_HI_W'(inc_lo_r[WORD_W]);
    end
  end

  // MULTIPLIER
  logic [WORD_W-1:0] mul_a;
  logic [WORD_W-1:0] mul_b;
  logic mul_neg;
  logic signed [RATE_W-1:0] doppler_r;

  always_comb begin
    mul_a   = '0;
    mul_b   = '0;
    mul_neg = 1'b0;
    if (at(running_r, step_r, STEP_BIN)) begin
      mul_a = WORD_W'(bin_ofs_r);
      mul_b = i_job.step;
    end else if (at(running_r, step_r, STEP_RHO)) begin
      mul_a = i_rho_last;
      mul_b = i_rs_period;
    end else if (at(running_r, step_r, STEP_LAG)) begin
      mul_a = WORD_W'(lag_len_r);
      mul_b = i_rs_period;
    end else if (at(running_r, step_r, STEP_PER)) begin
      mul_a   = doppler_r;
      mul_b   = i_job.per_aid;
      mul_neg = doppler_r[RATE_W-1];
    end else if (at(running_r, step_r, STEP_AID)) begin
      mul_a   = doppler_r;
      mul_b   = WORD_W'(i_aid);
      mul_neg = doppler_r[RATE_W-1];
    end
  end

  logic [WORD_W-1:0] prod_lo_r;
  logic [WORD_W-1:0] prod_hi_r;

  sgn_mul32 #(
      .WORD_W(WORD_W)
  ) u_mul (
      .i_clk(i_clk),
      .i_a  (mul_a),
      .i_b  (mul_b),
      .i_neg(mul_neg),
      .o_lo (prod_lo_r),
      .o_hi (prod_hi_r)
  );

  // DOPPLER AND RATES
  logic signed [RATE_W-1:0] carr_rate_r;
  logic [RATE_W-1:0] code_rate_r;

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, STEP_DOPPLER)) begin
      doppler_r <= i_job.center + signed'(prod_lo_r);
    end
    if (at(running_r, step_r, STEP_PER)) begin
      carr_rate_r <= signed'(i_if_rate) + doppler_r;
    end
    if (at(running_r, step_r, STEP_AID_OUT)) begin
      code_rate_r <= i_job.code_rate0 + prod_hi_r;
    end
  end

  // TARGET
  // ((n_last + 1) << 16) - (rho term + lag term), in 32-bit halves.
  logic [RHO_TERM_W-1:0] rho_term_r;
  logic [LAG_TERM_W-1:0] lag_term_r;
  logic [WORD_W:0] sum_lo_r;
  logic [SUM_HI_W-1:0] sum_hi_r;
  logic [WORD_W:0] tgt_lo_r;
  logic [WORD_W-1:0] tgt_hi_r;
  logic [WORD_W-1:0] base_lo;
  logic [WORD_W-1:0] base_hi;
  // The lag term takes the product bits 48:8 only.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2*WORD_W-1:0] prod;
  /* verilator lint_on UNUSEDSIGNAL */

  assign prod = {prod_hi_r, prod_lo_r};
  assign base_lo = {inc_lo_r[HALF_W-1:0], HALF_W'(0)};
  assign base_hi = {inc_hi_r, inc_lo_r[WORD_W-1:HALF_W]};

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, STEP_RHO_OUT)) begin
      rho_term_r <= prod_hi_r[WORD_W-1:RHO_SHIFT-WORD_W];
    end
    if (at(running_r, step_r, STEP_LAG_OUT)) begin
      lag_term_r <= prod[LAG_SHIFT+:LAG_TERM_W];
    end
    if (at(running_r, step_r, STEP_SUM_LO)) begin
      sum_lo_r <= {1'b0, WORD_W'(rho_term_r)} + {1'b0, lag_term_r[WORD_W-1:0]};
    end
    if (at(running_r, step_r, STEP_SUM_HI)) begin
      sum_hi_r <= SUM_HI_W'(lag_term_r[LAG_TERM_W-1:WORD_W]) + SUM_HI_W'(sum_lo_r[WORD_W]);
      tgt_lo_r <= {1'b0, base_lo} - {1'b0, sum_lo_r[WORD_W-1:0]};
    end
    if (at(running_r, step_r, STEP_TGT_HI)) begin
      tgt_hi_r <= base_hi - WORD_W'(sum_hi_r) - WORD_W'(tgt_lo_r[WORD_W]);
    end
  end

  // PERIOD
  // period0 - ((f x per_aid) >>> 32), modulo 2^40.
  logic [WORD_W:0] per_lo_r;
  logic per_sign_r;
  logic [PERIOD_HI_W-1:0] per_hi_r;

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, STEP_PER_OUT)) begin
      per_lo_r   <= {1'b0, i_job.period0[WORD_W-1:0]} - {1'b0, prod_hi_r};
      per_sign_r <= prod_hi_r[WORD_W-1];
    end
    if (at(running_r, step_r, STEP_PER_OUT + 1)) begin
      per_hi_r <= i_job.period0[PERIOD_W-1:WORD_W] - {PERIOD_HI_W{per_sign_r}} -
          PERIOD_HI_W'(per_lo_r[WORD_W]);
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_doppler = doppler_r;
  assign o_target = {tgt_hi_r, tgt_lo_r[WORD_W-1:0]};
  assign o_period = {per_hi_r, per_lo_r[WORD_W-1:0]};
  assign o_carr_rate = carr_rate_r;
  assign o_code_rate = code_rate_r;

  // ASSERTIONS
  if (STEP_PER_OUT + 1 >= STEP_DONE) begin : g_schedule_check
    $error("sgn_acq_arm period finishes after the done step");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r)
  else $error("sgn_acq_arm start while running");

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(STEP_DONE+1) o_done)
  else $error("sgn_acq_arm result not ready on schedule");

  a_lag_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (i_len > CAP_CNT_W'(i_peak.lag)))
  else $error("sgn_acq_arm peak lag outside the job's data");
`endif

endmodule
