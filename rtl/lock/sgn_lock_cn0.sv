// C/N0 estimate and phase-lock test from the NWPR accumulators of one report.
module sgn_lock_cn0
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_tlp_pkg::*;
  import sgn_lock_mon_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_busy,
    input  logic        [LSTEP_W-1:0] i_step,
    // Only the bias and the phase-lock threshold are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_prof_t                i_prof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      i_zero,         // a data channel with B = 1
    input  logic        [   NB_W-1:0] i_nb,
    input  logic signed [   ND_W-1:0] i_nd,
    input  logic        [   WB_W-1:0] i_wb,
    input  logic        [  MWB_W-1:0] i_mwb,
    output logic                      o_mul_valid,
    output mul_tag_t                  o_mul_tag,
    output logic signed [  MUL_W-1:0] o_mul_a,
    output logic signed [  MUL_W-1:0] o_mul_b,
    input  logic                      i_mul_valid,
    input  mul_tag_t                  i_mul_tag,
    input  logic signed [ PROD_W-1:0] i_mul_product,
    output logic        [  CN0_W-1:0] o_cn0,
    output logic                      o_pli
);

  localparam int EXP_W = 8;  // la - lb, signed
  localparam int RATIO_MAG_W = RATIO_W - 1;
  localparam int PLI_PROD_W = PLI_TH_W + CHUNK_W;
  localparam int PLI_TOP_W = NB_W + PLI_TH_W - CHUNK_W + 1;
  localparam int ND_SHIFT_W = ND_W + PLI_TH_W;
  localparam int ND_TOP_W = ND_SHIFT_W - CHUNK_W;
  localparam int CN0_MAX = (1 << CN0_W) - 1;
  localparam int LOG_ONE = 1 << LOG_FRAC;

  // A AND B'
  // A = ANB - AWB and B' = M * AWB - ANB, both positive for an estimate.
  logic [EST_W-1:0] a_sum;
  logic [EST_W-1:0] b_sum;

  sgn_lock_add #(
      .WIDTH(EST_W)
  ) u_a_add (
      .i_clk(i_clk),
      .i_sub(1'b1),
      .i_a  (EST_W'(i_nb)),
      .i_b  (EST_W'(i_wb)),
      .o_sum(a_sum)
  );

  sgn_lock_add #(
      .WIDTH(EST_W)
  ) u_b_add (
      .i_clk(i_clk),
      .i_sub(1'b1),
      .i_a  (EST_W'(i_mwb)),
      .i_b  (EST_W'(i_nb)),
      .o_sum(b_sum)
  );

  // NORMALIZATION
  // The longer operand drops |e| bits so both have one bit length, and both
  // then keep at most 18 bits. The two shifts of each operand add up.
  logic [EST_W-1:0] a_r;
  logic [EST_W-1:0] b_r;
  logic a_pos_r;
  logic b_pos_r;
  logic [LEN_BITS_W-1:0] a_len_r;
  logic [LEN_BITS_W-1:0] b_len_r;
  logic [LEN_BITS_W-1:0] short_len;
  logic [LEN_BITS_W-1:0] trim;
  logic [LEN_BITS_W-1:0] a_shift_r;
  logic [LEN_BITS_W-1:0] b_shift_r;
  logic signed [EXP_W-1:0] exp_r;
  logic [CN0_RATIO_BITS-1:0] a_norm_r;
  logic [CN0_RATIO_BITS-1:0] b_norm_r;

  assign short_len = (a_len_r < b_len_r) ? a_len_r : b_len_r;
  assign trim = (int'(short_len) > CN0_RATIO_BITS) ? short_len - LEN_BITS_W'(CN0_RATIO_BITS) : '0;

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_EST)) begin
      a_r <= a_sum;
      b_r <= b_sum;
      a_pos_r <= !a_sum[EST_W-1] && (a_sum != '0);
      b_pos_r <= !b_sum[EST_W-1] && (b_sum != '0);
      a_len_r <= bit_length(64'(a_sum));
      b_len_r <= bit_length(64'(b_sum));
    end
    if (i_busy && (int'(i_step) == STEP_SHIFT)) begin
      a_shift_r <= a_len_r - short_len + trim;
      b_shift_r <= b_len_r - short_len + trim;
      exp_r <= EXP_W'(a_len_r) - EXP_W'(b_len_r);
    end
    if (i_busy && (int'(i_step) == STEP_NORM)) begin
      a_norm_r <= CN0_RATIO_BITS'(a_r >> a_shift_r);
      b_norm_r <= CN0_RATIO_BITS'(b_r >> b_shift_r);
    end
  end

  // LINEAR RATIO
  // Only an estimate with both terms positive needs the ratio. Operands of
  // one bit length give a quotient between one half and two.
  logic ratio_due;
  logic ratio_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CORDIC_TAG_W-1:0] ratio_tag;
  logic signed [ANG_W-1:0] ratio_angle;
  logic [CORDIC_MAG_W-1:0] ratio_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [RATIO_W-1:0] ratio;
  // The ratio is positive, so its sign bit is not used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RATIO_W-1:0] ratio_r;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ratio_due = i_busy && (int'(i_step) == STEP_Z_IN) && a_pos_r && b_pos_r;

  sgn_cordic #(
      .RATIO_LIMIT(2)
  ) u_cordic (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (ratio_due),
      .i_linear(1'b1),
      .i_tag   (CT_RATIO),
      .i_x     (CORDIC_IN_W'(b_norm_r)),
      .i_y     (CORDIC_IN_W'(a_norm_r)),
      .o_valid (ratio_valid),
      .o_tag   (ratio_tag),
      .o_angle (ratio_angle),
      .o_mag   (ratio_mag),
      .o_ratio (ratio)
  );

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_Z_OUT)) begin
      ratio_r <= ratio;
    end
  end

  // LOGARITHM
  // lg = 1024 * (e + b - 16) + LOG2[i], with b the bit length of z and i the
  // six bits below its leading one.
  logic [LEN_BITS_W-1:0] z_len;
  // Only the six bits below the leading one are used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RATIO_MAG_W-1:0] z_top;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LEN_BITS_W-1:0] z_len_r;
  logic [LOG_FRAC-1:0] log_r;
  logic signed [LG_W-1:0] log_int;
  logic signed [LG_W-1:0] lg;

  assign z_len = bit_length(64'(ratio_r[RATIO_MAG_W-1:0]));
  assign z_top = ratio_r[RATIO_MAG_W-1:0] << (LEN_BITS_W'(RATIO_MAG_W) - z_len);
  assign log_int = LG_W'(exp_r) + LG_W'(z_len_r) - LG_W'(RATIO_MAG_W);
  assign lg = (log_int <<< LOG_FRAC) + LG_W'(log_r);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_LOG)) begin
      z_len_r <= z_len;
      log_r   <= log2_table(z_top[RATIO_MAG_W-2-:LOG_TAB_BITS]);
    end
  end

  // MULTIPLIER ISSUE
  always_comb begin
    o_mul_valid = i_busy;
    o_mul_tag = MT_NONE;
    o_mul_a = MUL_W'(i_prof.pli_th);
    o_mul_b = '0;
    case (int'(i_step))
      STEP_PLI_MUL: begin
        o_mul_tag = MT_PLI_LO;
        o_mul_b   = MUL_W'(i_nb[CHUNK_W-1:0]);
      end
      STEP_PLI_MUL + 1: begin
        o_mul_tag = MT_PLI_HI;
        o_mul_b   = MUL_W'(i_nb[NB_W-1:CHUNK_W]);
      end
      STEP_CN0_MUL: begin
        o_mul_tag = MT_CN0;
        o_mul_a   = MUL_W'(lg);
        o_mul_b   = MUL_W'(CN0_SCALE);
      end
      default: o_mul_valid = 1'b0;
    endcase
  end

  // PHASE LOCK
  // (AND << 8) > pli_th * ANB, with the product in two chunks of ANB and the
  // comparison split at the chunk boundary.
  logic [PLI_PROD_W-1:0] pli_lo_r;
  logic [PLI_TOP_W-1:0] pli_top_r;
  logic [CHUNK_W-1:0] pli_bottom_r;
  logic [ND_SHIFT_W-1:0] nd_scaled;
  logic [ND_TOP_W-1:0] nd_top;
  logic [CHUNK_W-1:0] nd_bottom;
  logic pli_r;

  assign nd_scaled = {i_nd, PLI_TH_W'(0)};
  assign nd_top = nd_scaled[ND_SHIFT_W-1:CHUNK_W];
  assign nd_bottom = nd_scaled[CHUNK_W-1:0];

  always_ff @(posedge i_clk) begin
    if (i_mul_valid && (i_mul_tag == MT_PLI_LO)) begin
      pli_lo_r <= PLI_PROD_W'(i_mul_product);
    end
    if (i_mul_valid && (i_mul_tag == MT_PLI_HI)) begin
      pli_top_r <= PLI_TOP_W'(pli_lo_r[PLI_PROD_W-1:CHUNK_W]) + PLI_TOP_W'(i_mul_product);
      pli_bottom_r <= pli_lo_r[CHUNK_W-1:0];
    end
    if (i_busy && (int'(i_step) == STEP_PLI)) begin
      pli_r <= !i_nd[ND_W-1] && ((PLI_TOP_W'(nd_top) > pli_top_r) ||
          ((PLI_TOP_W'(nd_top) == pli_top_r) && (nd_bottom > pli_bottom_r)));
    end
  end

  assign o_pli = pli_r;

  // SCALE AND CLAMP
  logic signed [CN0_SUM_W-1:0] cn0_sum;
  logic [CN0_W-1:0] cn0_r;

  assign cn0_sum = CN0_SUM_W'(i_mul_product >>> CN0_SCALE_SHIFT) + CN0_SUM_W'(i_prof.cn0_bias);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_CN0)) begin
      if (!a_pos_r || i_zero) begin
        cn0_r <= '0;
      end else if (!b_pos_r) begin
        cn0_r <= CN0_W'(CN0_MAX);
      end else if (cn0_sum < 0) begin
        cn0_r <= '0;
      end else if (cn0_sum > CN0_SUM_W'(CN0_MAX)) begin
        cn0_r <= CN0_W'(CN0_MAX);
      end else begin
        cn0_r <= CN0_W'(cn0_sum);
      end
    end
  end

  assign o_cn0 = cn0_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_ratio_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_Z_OUT |->
      ratio_valid == (a_pos_r && b_pos_r))
  else $error("sgn_lock_cn0 ratio not at its step");

  // Operands of one bit length give z between 2^14 and 2^16.
  a_ratio_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_valid |->
      ratio > (RATIO_W'(1) <<< (RATIO_MAG_W - 3)) && !ratio[RATIO_W-1])
  else $error("sgn_lock_cn0 ratio %0d outside the normalized range", ratio);

  a_norm_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ratio_due |-> bit_length(
      64'(a_norm_r)
  ) == bit_length(
      64'(b_norm_r)
  ) && a_norm_r != '0)
  else $error("sgn_lock_cn0 ratio operands of different bit lengths");

  a_cn0_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_CN0 |->
      i_mul_valid && i_mul_tag == MT_CN0)
  else $error("sgn_lock_cn0 scaled logarithm not at its step");

  a_pli_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_PLI_SUM |->
      i_mul_valid && i_mul_tag == MT_PLI_HI)
  else $error("sgn_lock_cn0 phase-lock product not at its step");

  a_log_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_CN0_MUL |->
      int'(log_r) < LOG_ONE)
  else $error("sgn_lock_cn0 logarithm fraction out of range");
`endif

endmodule
