// L1/E1 IF mix and integrate-and-dump resampler for the acquisition ring.
module sgn_acq_resampler
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_enable,
    input  logic signed [    RATE_W-1:0] i_if_rate,
    input  logic        [          31:0] i_rs_rate,
    input  logic        [RS_SHIFT_W-1:0] i_rs_shift,
    input  logic                         i_valid,
    input  logic        [     IDX_W-1:0] i_idx,
    // The blank flag needs no handling because a blanked sample is zero.
    /* verilator lint_off UNUSEDSIGNAL */
    input  band_smp_t                    i_smp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         i_gap,
    output logic                         o_valid,
    output acq_smp_t                     o_smp,
    output logic        [     IDX_W-1:0] o_idx,
    output logic        [          31:0] o_phase,
    output logic                         o_restart
);

  // SIZES
  localparam int PHASE_BITS = 32;
  localparam int SECTOR_W = 4;
  localparam int TABLE_W = 4;
  localparam int PROD_W = SMP_W + TABLE_W;
  localparam int MIX_W = PROD_W + 1;
  localparam int ROUND_W = RS_SUM_W + 4;  // holds the rounding term for every shift code

  localparam logic signed [ROUND_W-1:0] OUT_MAX = ROUND_W'(ACQ_SMP_MAX);
  localparam logic signed [ROUND_W-1:0] OUT_MIN = -ROUND_W'(ACQ_SMP_MAX);
  localparam logic signed [ACQ_SMP_W-1:0] SMP_NEG_FULL = {1'b1, {(ACQ_SMP_W - 1) {1'b0}}};

  // Sample tag that rides with every word down the pipeline.
  typedef struct packed {
    logic restart;
    logic ends;  // rho carried: this word closes a resampled sample
    logic [RS_SHIFT_W-1:0] shift;
    logic [IDX_W-1:0] idx;
    logic [PHASE_BITS-1:0] phase;
  } word_tag_t;

  // RESTART AND PHASES
  // A restart is owed after reset and for as long as the engine is disabled,
  // and is paid by the next word taken. A gap word restarts on its own.
  logic take;
  logic restart;
  logic restart_owed_r;
  logic [PHASE_BITS-1:0] theta_r;
  logic [PHASE_BITS-1:0] rho_r;
  logic [PHASE_BITS-1:0] theta_base;
  logic [PHASE_BITS-1:0] rho_base;
  logic [PHASE_BITS:0] rho_sum;

  assign take = i_valid && i_enable;
  assign restart = take && (restart_owed_r || i_gap);
  assign theta_base = restart ? '0 : theta_r;
  assign rho_base = restart ? '0 : rho_r;
  assign rho_sum = {1'b0, rho_base} + {1'b0, i_rs_rate};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restart_owed_r <= 1'b1;
      theta_r        <= '0;
      rho_r          <= '0;
    end else begin
      if (!i_enable) begin
        restart_owed_r <= 1'b1;
      end else if (take) begin
        restart_owed_r <= 1'b0;
      end
      if (take) begin
        theta_r <= theta_base + PHASE_BITS'(i_if_rate);
        rho_r   <= rho_sum[PHASE_BITS-1:0];
      end
    end
  end

  // WORD REGISTER
  logic stage1_valid_r;
  word_tag_t stage1_tag_r;
  logic [SECTOR_W-1:0] stage1_sector_r;
  logic signed [SMP_W-1:0] stage1_i_r;
  logic signed [SMP_W-1:0] stage1_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_valid_r <= 1'b0;
    end else begin
      stage1_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      stage1_tag_r.restart <= restart;
      stage1_tag_r.ends    <= rho_sum[PHASE_BITS];
      stage1_tag_r.shift   <= i_rs_shift;
      stage1_tag_r.idx     <= i_idx;
      stage1_tag_r.phase   <= rho_sum[PHASE_BITS-1:0];
      stage1_sector_r      <= theta_base[PHASE_BITS-1-:SECTOR_W];
      stage1_i_r           <= i_smp.i;
      stage1_q_r           <= i_smp.q;
    end
  end

  // MIX PRODUCTS
  logic signed [TABLE_W-1:0] cos_value;
  logic signed [TABLE_W-1:0] sin_value;
  logic stage2_valid_r;
  word_tag_t stage2_tag_r;
  logic signed [PROD_W-1:0] stage2_i_cos_r;
  logic signed [PROD_W-1:0] stage2_q_sin_r;
  logic signed [PROD_W-1:0] stage2_q_cos_r;
  logic signed [PROD_W-1:0] stage2_i_sin_r;

  assign cos_value = carr_cos(stage1_sector_r);
  assign sin_value = carr_sin(stage1_sector_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage2_valid_r <= 1'b0;
    end else begin
      stage2_valid_r <= stage1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage1_valid_r) begin
      stage2_tag_r   <= stage1_tag_r;
      stage2_i_cos_r <= PROD_W'(stage1_i_r) * PROD_W'(cos_value);
      stage2_q_sin_r <= PROD_W'(stage1_q_r) * PROD_W'(sin_value);
      stage2_q_cos_r <= PROD_W'(stage1_q_r) * PROD_W'(cos_value);
      stage2_i_sin_r <= PROD_W'(stage1_i_r) * PROD_W'(sin_value);
    end
  end

  // MIX SUMS
  logic stage3_valid_r;
  word_tag_t stage3_tag_r;
  logic signed [MIX_W-1:0] stage3_mix_i_r;
  logic signed [MIX_W-1:0] stage3_mix_q_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage3_valid_r <= 1'b0;
    end else begin
      stage3_valid_r <= stage2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage2_valid_r) begin
      stage3_tag_r   <= stage2_tag_r;
      stage3_mix_i_r <= MIX_W'(stage2_i_cos_r) + MIX_W'(stage2_q_sin_r);
      stage3_mix_q_r <= MIX_W'(stage2_q_cos_r) - MIX_W'(stage2_i_sin_r);
    end
  end

  // INTEGRATE AND DUMP
  // The running sums return to zero after the word that closes a sample, so
  // the closing total leaves with that word.
  logic signed [RS_SUM_W-1:0] sum_i_r;
  logic signed [RS_SUM_W-1:0] sum_q_r;
  logic signed [RS_SUM_W-1:0] total_i;
  logic signed [RS_SUM_W-1:0] total_q;
  logic stage4_valid_r;
  logic stage4_restart_r;
  logic [RS_SHIFT_W-1:0] stage4_shift_r;
  logic [IDX_W-1:0] stage4_idx_r;
  logic [PHASE_BITS-1:0] stage4_phase_r;
  logic signed [RS_SUM_W-1:0] stage4_sum_i_r;
  logic signed [RS_SUM_W-1:0] stage4_sum_q_r;

  assign total_i = (stage3_tag_r.restart ? '0 : sum_i_r) + RS_SUM_W'(stage3_mix_i_r);
  assign total_q = (stage3_tag_r.restart ? '0 : sum_q_r) + RS_SUM_W'(stage3_mix_q_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_i_r          <= '0;
      sum_q_r          <= '0;
      stage4_valid_r   <= 1'b0;
      stage4_restart_r <= 1'b0;
    end else begin
      if (stage3_valid_r) begin
        sum_i_r <= stage3_tag_r.ends ? '0 : total_i;
        sum_q_r <= stage3_tag_r.ends ? '0 : total_q;
      end
      stage4_valid_r   <= stage3_valid_r && stage3_tag_r.ends;
      stage4_restart_r <= stage3_valid_r && stage3_tag_r.restart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage3_valid_r && stage3_tag_r.ends) begin
      stage4_shift_r <= stage3_tag_r.shift;
      stage4_idx_r   <= stage3_tag_r.idx;
      stage4_phase_r <= stage3_tag_r.phase;
      stage4_sum_i_r <= total_i;
      stage4_sum_q_r <= total_q;
    end
  end

  // REQUANTIZER
  function automatic logic signed [ACQ_SMP_W-1:0] requantize(input logic signed [RS_SUM_W-1:0] sum,
                                                             input logic [RS_SHIFT_W-1:0] shift);
    logic signed [ROUND_W-1:0] round_term;
    logic signed [ROUND_W-1:0] scaled;
    round_term = (shift == '0) ? '0 : ROUND_W'(1) <<< (shift - 1'b1);
    scaled = (ROUND_W'(sum) + round_term) >>> shift;
    if (scaled > OUT_MAX) begin
      return ACQ_SMP_W'(OUT_MAX);
    end
    if (scaled < OUT_MIN) begin
      return ACQ_SMP_W'(OUT_MIN);
    end
    return ACQ_SMP_W'(scaled);
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid   <= 1'b0;
      o_restart <= 1'b0;
    end else begin
      o_valid   <= stage4_valid_r;
      o_restart <= stage4_restart_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage4_valid_r) begin
      o_smp.i <= requantize(stage4_sum_i_r, stage4_shift_r);
      o_smp.q <= requantize(stage4_sum_q_r, stage4_shift_r);
      o_idx   <= stage4_idx_r;
      o_phase <= stage4_phase_r;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_restart_never_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) restart |-> !rho_sum[PHASE_BITS])
  else $error("sgn_acq_resampler restart word closed a sample");

  a_restart_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_valid && o_restart))
  else $error("sgn_acq_resampler restart and sample in one cycle");

  a_output_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |->
      (o_smp.i != SMP_NEG_FULL) && (o_smp.q != SMP_NEG_FULL))
  else $error("sgn_acq_resampler sample outside -7..7");
`endif

endmodule
