// Arm of an L5/E5a channel started from its L1/E1 partner, on one shared multiplier.
module sgn_rec_partner
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // OPERANDS, taken in the i_start cycle
    input logic                            i_start,
    input logic signed [       RATE_W-1:0] i_rate,        // partner's carrier rate
    input logic        [      EPOCH_W-1:0] i_epoch,       // partner's last clean epoch
    input logic        [        IDX_W-1:0] i_idx,         // its dump sample index
    input logic                            i_sync,        // partner has bit or secondary sync
    input logic        [        SEC_W-1:0] i_phase,       // place of that epoch in its period
    input logic        [        SEC_W-1:0] i_period_m1,   // bit or secondary length minus one
    input logic        [EPOCH_RATIO_W-1:0] i_ratio,       // 0 taken as 1
    input logic        [        SEC_W-1:0] i_sec_len_m1,
    input logic signed [       RATE_W-1:0] i_code_ofs,
    input logic signed [       RATE_W-1:0] i_acq_if,

    // SETTINGS, read when used
    // Only the L5/E5a fields of the recovery settings enter the arm.
    /* verilator lint_off UNUSEDSIGNAL */
    input rec_cfg_t             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [AID_W-1:0] i_aid_l5,

    // RESULT, held from o_done until the next i_start
    output logic      o_done,
    output chan_arm_t o_arm
);

  // SCHEDULE
  // Operands chosen in step s are registered at its end and the high word
  // of the product can be read in step s + MUL_LAT. The Doppler product
  // comes first, because the code-rate and period products need it. The
  // secondary index runs on its own remainder unit alongside.
  localparam int MUL_LAT = 6;
  localparam int STEP_W = 5;
  localparam int STEP_F5 = 1;  // (rate - ACQ_IF) x L5_SCALE
  localparam int STEP_F5_OUT = STEP_F5 + MUL_LAT;
  localparam int STEP_AID = STEP_F5_OUT + 1;  // f5 x TLP_AID_L5
  localparam int STEP_PER = STEP_F5_OUT + 2;  // f5 x REC_L5_PER_AID
  localparam int STEP_AID_OUT = STEP_AID + MUL_LAT;
  localparam int STEP_PER_OUT = STEP_PER + MUL_LAT;
  localparam int STEP_PER_HI = STEP_PER_OUT + 1;
  localparam int REM_IN_W = SEC_W + EPOCH_RATIO_W;  // k x R, below 2^10
  localparam int STEP_REM = 2;  // first remainder step
  localparam int STEP_SEC = STEP_REM + REM_IN_W;
  localparam int STEP_DONE = STEP_PER_HI + 1;

  localparam int WORD_W = 32;
  localparam int PERIOD_HI_W = PERIOD_W - WORD_W;
  localparam int SEC_LEN_W = SEC_W + 1;
  localparam int DIV_W = SEC_LEN_W + REM_IN_W - 1;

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

  // OPERAND CAPTURE
  // k = (phase_p + 1) mod L_p, with phase_p below L_p.
  logic signed [RATE_W-1:0] f1_r;
  logic [EPOCH_W-1:0] next_epoch_r;  // e_p + 1
  logic [SEC_W-1:0] k_r;
  logic sync_r;
  logic [EPOCH_RATIO_W-1:0] ratio_r;
  logic [SEC_LEN_W-1:0] sec_len_r;
  logic [IDX_W-1:0] idx_r;
  logic signed [RATE_W-1:0] code_ofs_r;
  logic [SEC_LEN_W-1:0] phase_next;
  logic [SEC_LEN_W-1:0] period_len;

  assign phase_next = SEC_LEN_W'(i_phase) + 1'b1;
  assign period_len = SEC_LEN_W'(i_period_m1) + 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      f1_r <= i_rate - i_acq_if;
      next_epoch_r <= i_epoch + 1'b1;
      k_r <= SEC_W'((phase_next >= period_len) ? phase_next - period_len : phase_next);
      sync_r <= i_sync;
      ratio_r <= (i_ratio == '0) ? EPOCH_RATIO_W'(1) : i_ratio;
      sec_len_r <= SEC_LEN_W'(i_sec_len_m1) + 1'b1;
      idx_r <= i_idx;
      code_ofs_r <= i_code_ofs;
    end
  end

  // MULTIPLIER
  // The high word of a negative multiplicand's product is the floor of the
  // signed product over 2^32.
  logic [WORD_W-1:0] mul_a;
  logic [WORD_W-1:0] mul_b;
  logic mul_neg;
  logic signed [RATE_W-1:0] f5_r;

  always_comb begin
    mul_a   = '0;
    mul_b   = '0;
    mul_neg = 1'b0;
    if (at(running_r, step_r, STEP_F5)) begin
      mul_a   = f1_r;
      mul_b   = L5_SCALE;
      mul_neg = f1_r[RATE_W-1];
    end else if (at(running_r, step_r, STEP_AID)) begin
      mul_a   = f5_r;
      mul_b   = WORD_W'(i_aid_l5);
      mul_neg = f5_r[RATE_W-1];
    end else if (at(running_r, step_r, STEP_PER)) begin
      mul_a   = f5_r;
      mul_b   = i_cfg.l5_per_aid;
      mul_neg = f5_r[RATE_W-1];
    end
  end

  logic [WORD_W-1:0] prod_hi_r;

  sgn_mul32 #(
      .WORD_W(WORD_W)
  ) u_mul (
      .i_clk(i_clk),
      .i_a  (mul_a),
      .i_b  (mul_b),
      .i_neg(mul_neg),
      // verilator lint_off PINCONNECTEMPTY
      // Only the high word of each product is used.
      .o_lo (),
      // verilator lint_on PINCONNECTEMPTY
      .o_hi (prod_hi_r)
  );

  // RATES
  logic signed [RATE_W-1:0] carr_r;
  logic [RATE_W-1:0] code_r;

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, STEP_F5_OUT)) begin
      f5_r <= prod_hi_r;
    end
    if (at(running_r, step_r, STEP_AID)) begin
      carr_r <= f5_r + i_cfg.l5_if;
    end
    if (at(running_r, step_r, STEP_AID_OUT)) begin
      code_r <= i_cfg.l5_code_rate0 + prod_hi_r;
    end
  end

  // PERIOD
  // period0 - ((f5 x per_aid) >>> 32), modulo 2^40, in two halves.
  logic [WORD_W:0] per_lo_r;
  logic per_sign_r;
  logic [PERIOD_HI_W-1:0] per_hi_r;

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, STEP_PER_OUT)) begin
      per_lo_r   <= {1'b0, i_cfg.l5_period0[WORD_W-1:0]} - {1'b0, prod_hi_r};
      per_sign_r <= prod_hi_r[WORD_W-1];
    end
    if (at(running_r, step_r, STEP_PER_HI)) begin
      per_hi_r <= i_cfg.l5_period0[PERIOD_W-1:WORD_W] - {PERIOD_HI_W{per_sign_r}} -
          PERIOD_HI_W'(per_lo_r[WORD_W]);
    end
  end

  // EPOCH AND SECONDARY INDEX
  // (k x R) mod S by restoring subtraction, one step per cycle.
  logic [EPOCH_W-1:0] epoch_r;
  logic [REM_IN_W-1:0] rem_r;
  logic [DIV_W-1:0] div_r;
  logic [DIV_W:0] rem_diff;
  logic [SEC_W-1:0] sec_r;
  logic [SEC_LEN_W-1:0] rem_low;

  assign rem_diff = {1'b0, DIV_W'(rem_r)} - {1'b0, div_r};
  assign rem_low  = SEC_LEN_W'(rem_r);

  always_ff @(posedge i_clk) begin
    if (at(running_r, step_r, 1)) begin
      epoch_r <= EPOCH_W'(next_epoch_r * ratio_r);
      rem_r   <= REM_IN_W'(k_r * ratio_r);
      div_r   <= DIV_W'(sec_len_r) << (REM_IN_W - 1);
    end else if (running_r && (int'(step_r) >= STEP_REM) && (int'(step_r) < STEP_SEC)) begin
      if (!rem_diff[DIV_W]) begin
        rem_r <= REM_IN_W'(rem_diff);
      end
      div_r <= div_r >> 1;
    end
    if (at(running_r, step_r, STEP_SEC)) begin
      sec_r <= sync_r ? SEC_W'(rem_low) : '0;
    end
  end

  // OUTPUTS
  // The target is (n_p << 16) - 2^15, the start of epoch e_p + 1 within half
  // a sample.
  always_comb begin
    o_arm = '0;
    o_arm.target = {idx_r - 1'b1, 1'b1, (TGT_FRAC_W - 1)'(0)};
    o_arm.period = {per_hi_r, per_lo_r[WORD_W-1:0]};
    o_arm.epoch = epoch_r;
    o_arm.sec_idx = sec_r;
    o_arm.carr_rate = carr_r;
    o_arm.code_rate = code_r;
    o_arm.code_ofs = code_ofs_r;
  end

  assign o_done = done_r;

  // ASSERTIONS
  if (STEP_SEC >= STEP_DONE) begin : g_schedule_check
    $error("sgn_rec_partner secondary index finishes after the done step");
  end

`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r)
  else $error("sgn_rec_partner start while running");

  a_done_after_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> ##(STEP_DONE+1) o_done)
  else $error("sgn_rec_partner result not ready on schedule");

  a_phase_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && i_sync |-> i_phase <= i_period_m1)
  else $error("sgn_rec_partner partner phase outside its period");

  a_remainder_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) at(
      running_r, step_r, STEP_SEC
  ) |-> (REM_IN_W'(rem_low) == rem_r) && (rem_low < sec_len_r))
  else $error("sgn_rec_partner secondary remainder out of range");
`endif

endmodule
