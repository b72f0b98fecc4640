// One radix-2^2 stage of the FFT pipeline with its twiddle rotation.
module sgn_fft_stage
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
#(
    parameter  int LOG2_L    = FFT_LOG2_MAX,         // block length of the stage
    parameter  bit BYPASS_EN = 1'b0,                 // i_large low passes samples unchanged
    localparam int LAT       = (LOG2_L > 2) ? 6 : 2
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_valid,
    input  logic      i_clear,
    input  logic      i_large,
    input  fft_word_t i_data,
    output logic      o_valid,
    output logic      o_clear,
    output logic      o_large,
    output fft_word_t o_data
);

  localparam int POS_W = LOG2_L;
  localparam int HALF_POS_W = POS_W - 1;
  localparam int QUARTER_POS_W = (POS_W > 2) ? POS_W - 2 : 1;
  localparam int T_W = FFT_DW + 1;  // BF2I results
  localparam int S_W = FFT_DW + 2;  // sums before halving or saturation
  localparam bit HAS_ROT = LOG2_L > 2;

  typedef struct packed {
    logic signed [T_W-1:0] re;
    logic signed [T_W-1:0] im;
  } wide_word_t;

  localparam int WIDE_W = $bits(wide_word_t);
  localparam int FFT_MAX = 2 ** (FFT_DW - 1) - 1;
  localparam int FFT_MIN = -(2 ** (FFT_DW - 1));

  function automatic wide_word_t extend_word(input fft_word_t value);
    return '{re: T_W'(value.re), im: T_W'(value.im)};
  endfunction

  function automatic fft_word_t narrow_word(input wide_word_t value);
    return '{re: value.re[FFT_DW-1:0], im: value.im[FFT_DW-1:0]};
  endfunction

  // Halving with a half rounded to the even neighbour.
  function automatic logic signed [T_W-1:0] halve(input logic signed [S_W-1:0] value);
    logic signed [S_W-1:0] biased;
    biased = value + S_W'({1'b0, value[1]});
    return T_W'(biased >>> 1);
  endfunction

  function automatic logic signed [FFT_DW-1:0] saturate(input logic signed [S_W-1:0] value);
    if (value > S_W'(FFT_MAX)) begin
      return FFT_DW'(FFT_MAX);
    end else if (value < S_W'(FFT_MIN)) begin
      return FFT_DW'(FFT_MIN);
    end
    return value[FFT_DW-1:0];
  endfunction

  // POSITION
  // A clear restarts the block at the sample that carries it.
  logic [POS_W-1:0] pos_r;
  logic [POS_W-1:0] pos;
  logic pass;  // stage bypassed for 4,096 points

  assign pos  = i_clear ? '0 : pos_r;
  assign pass = BYPASS_EN && !i_large;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_r <= '0;
    end else if (i_valid) begin
      pos_r <= pos + POS_W'(1);
    end else begin
      pos_r <= pos;
    end
  end

  // BF2I
  // A difference reaches -2^15 and 2^15, so the BF2I and BF2II results and
  // the delay lines carry 17 bits.
  wide_word_t bf1_delay_in;
  wide_word_t bf1_delay_out;
  wide_word_t bf1_out;
  logic signed [S_W-1:0] bf1_sum_re;
  logic signed [S_W-1:0] bf1_sum_im;
  logic signed [S_W-1:0] bf1_diff_re;
  logic signed [S_W-1:0] bf1_diff_im;

  assign bf1_sum_re  = S_W'(bf1_delay_out.re) + S_W'(i_data.re);
  assign bf1_sum_im  = S_W'(bf1_delay_out.im) + S_W'(i_data.im);
  assign bf1_diff_re = S_W'(bf1_delay_out.re) - S_W'(i_data.re);
  assign bf1_diff_im = S_W'(bf1_delay_out.im) - S_W'(i_data.im);

  always_comb begin
    if (pass) begin
      bf1_out = extend_word(i_data);
      bf1_delay_in = bf1_out;
    end else if (pos[POS_W-1]) begin
      bf1_out = '{re: halve(bf1_sum_re), im: halve(bf1_sum_im)};
      bf1_delay_in = '{re: halve(bf1_diff_re), im: halve(bf1_diff_im)};
    end else begin
      bf1_out = bf1_delay_out;
      bf1_delay_in = extend_word(i_data);
    end
  end

  sgn_fft_delay #(
      .DEPTH (2 ** HALF_POS_W),
      .WORD_W(WIDE_W)
  ) u_bf1_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid && !pass),
      .i_pos  (pos[HALF_POS_W-1:0]),
      .i_data (bf1_delay_in),
      .o_data (bf1_delay_out)
  );

  // STAGE 1 REGISTERS
  logic [LAT-1:0] valid_r;
  logic [LAT-1:0] clear_r;
  logic [LAT-1:0] large_r;
  logic [POS_W-1:0] pos1_r;
  wide_word_t bf1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      clear_r <= '0;
      large_r <= '0;
    end else begin
      valid_r <= {valid_r[LAT-2:0], i_valid};
      clear_r <= {clear_r[LAT-2:0], i_clear};
      large_r <= {large_r[LAT-2:0], i_large};
    end
  end

  always_ff @(posedge i_clk) begin
    pos1_r <= pos;
    bf1_r  <= bf1_out;
  end

  // BF2II
  // Its input position is the BF2I position with the top bit inverted, so
  // the butterfly acts in input quarters 1 and 3, and quarter 3 takes -j.
  logic pass1;
  logic bf2_active;
  logic bf2_minus_j;
  logic [QUARTER_POS_W-1:0] bf2_pos;
  wide_word_t bf2_delay_in;
  wide_word_t bf2_delay_out;
  logic signed [T_W-1:0] bf2_add_re;
  logic signed [T_W-1:0] bf2_add_im;
  logic signed [S_W-1:0] bf2_sum_re;
  logic signed [S_W-1:0] bf2_sum_im;
  logic signed [S_W-1:0] bf2_diff_re;
  logic signed [S_W-1:0] bf2_diff_im;
  fft_word_t bf2_out;

  assign pass1 = BYPASS_EN && !large_r[0];
  assign bf2_active = pos1_r[POS_W-2];
  assign bf2_minus_j = bf2_active && !pos1_r[POS_W-1];
  assign bf2_pos = (POS_W > 2) ? QUARTER_POS_W'(pos1_r) : '0;
  assign bf2_add_re = bf2_minus_j ? bf1_r.im : bf1_r.re;
  assign bf2_add_im = bf2_minus_j ? bf1_r.re : bf1_r.im;
  assign bf2_sum_re = S_W'(bf2_delay_out.re) + S_W'(bf2_add_re);
  assign bf2_sum_im = S_W'(bf2_delay_out.im) + S_W'(bf2_add_im);
  assign bf2_diff_re = S_W'(bf2_delay_out.re) - S_W'(bf2_add_re);
  assign bf2_diff_im = S_W'(bf2_delay_out.im) - S_W'(bf2_add_im);

  always_comb begin
    if (pass1) begin
      bf2_out = narrow_word(bf1_r);
      bf2_delay_in = bf1_r;
    end else if (bf2_active) begin
      bf2_out.re = saturate(bf2_sum_re);
      bf2_out.im = saturate(bf2_minus_j ? bf2_diff_im : bf2_sum_im);
      bf2_delay_in.re = T_W'(saturate(bf2_diff_re));
      bf2_delay_in.im = T_W'(saturate(bf2_minus_j ? bf2_sum_im : bf2_diff_im));
    end else begin
      bf2_out = narrow_word(bf2_delay_out);
      bf2_delay_in = bf1_r;
    end
  end

  sgn_fft_delay #(
      .DEPTH (2 ** (POS_W - 2)),
      .WORD_W(WIDE_W)
  ) u_bf2_delay (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(valid_r[0] && !pass1),
      .i_pos  (bf2_pos),
      .i_data (bf2_delay_in),
      .o_data (bf2_delay_out)
  );

  // STAGE 2 REGISTER
  fft_word_t bf2_r;

  always_ff @(posedge i_clk) begin
    bf2_r <= bf2_out;
  end

  if (HAS_ROT) begin : g_rot
    // TWIDDLE EXPONENT
    // The sample at the BF2I with position c leaves the BF2II at output
    // position c + L/4, in quarter q and at offset n, and takes exponent
    // n * (0, 2, 1, 3)[q]. The exponent is kept as a running sum.
    localparam int N_W = POS_W - 2;
    localparam int OCT_OFFSET_W = POS_W - 3;
    localparam int ADDR_W = POS_W - 2;
    localparam int MAG_W = TW_W - 1;

    logic [POS_W-1:0] exp_r;
    logic [POS_W-1:0] exp_run;
    logic [POS_W-1:0] exponent;
    logic [1:0] out_quarter;
    logic [POS_W-1:0] exp_step;
    logic quarter_end;

    assign exp_run = i_clear ? '0 : exp_r;
    assign exponent = pass ? '0 : exp_run;
    assign out_quarter = pos[POS_W-1:POS_W-2] + 2'd1;
    assign quarter_end = &pos[N_W-1:0];

    always_comb begin
      case (out_quarter)
        2'd1: exp_step = POS_W'(2);
        2'd2: exp_step = POS_W'(1);
        2'd3: exp_step = POS_W'(3);
        default: exp_step = '0;
      endcase
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        exp_r <= '0;
      end else if (i_valid) begin
        exp_r <= quarter_end ? '0 : exp_run + exp_step;
      end else begin
        exp_r <= exp_run;
      end
    end

    // OCTANT FOLD
    logic [2:0] octant;
    logic [OCT_OFFSET_W-1:0] offset;
    logic [ADDR_W-1:0] addr_r;
    logic [2:0] octant_r;
    logic [2:0] octant_rr;

    assign octant = exponent[POS_W-1:POS_W-3];
    assign offset = exponent[OCT_OFFSET_W-1:0];

    always_ff @(posedge i_clk) begin
      addr_r <= octant[0] ? ADDR_W'(2 ** OCT_OFFSET_W) - ADDR_W'(offset) : ADDR_W'(offset);
      octant_r <= octant;
      octant_rr <= octant_r;
    end

    // TABLE
    logic [MAG_W-1:0] cos_mag;
    logic [MAG_W-1:0] sin_mag;

    sgn_fft_twiddle #(
        .LOG2_L(LOG2_L)
    ) u_twiddle (
        .i_clk (i_clk),
        .i_addr(addr_r),
        .o_cos (cos_mag),
        .o_sin (sin_mag)
    );

    // OCTANT SIGNS
    logic swap;
    logic neg_cos;
    logic neg_sin;
    logic [MAG_W-1:0] cos_sel;
    logic [MAG_W-1:0] sin_sel;
    logic signed [TW_W-1:0] tw_re_r;
    logic signed [TW_W-1:0] tw_im_r;
    fft_word_t rot_in_r;

    assign swap = octant_rr[0] ^ octant_rr[1];
    assign neg_cos = octant_rr[1] ^ octant_rr[2];
    assign neg_sin = octant_rr[2];
    assign cos_sel = swap ? sin_mag : cos_mag;
    assign sin_sel = swap ? cos_mag : sin_mag;

    always_ff @(posedge i_clk) begin
      tw_re_r  <= neg_cos ? -TW_W'(cos_sel) : TW_W'(cos_sel);
      tw_im_r  <= neg_sin ? TW_W'(sin_sel) : -TW_W'(sin_sel);
      rot_in_r <= bf2_r;
    end

    // PRODUCTS
    localparam int PROD_W = FFT_DW + TW_W;

    logic signed [PROD_W-1:0] prod_rr_r;
    logic signed [PROD_W-1:0] prod_ii_r;
    logic signed [PROD_W-1:0] prod_ri_r;
    logic signed [PROD_W-1:0] prod_ir_r;

    always_ff @(posedge i_clk) begin
      prod_rr_r <= rot_in_r.re * tw_re_r;
      prod_ii_r <= rot_in_r.im * tw_im_r;
      prod_ri_r <= rot_in_r.re * tw_im_r;
      prod_ir_r <= rot_in_r.im * tw_re_r;
    end

    // SUMS
    logic signed [PROD_W-1:0] rot_re_r;
    logic signed [PROD_W-1:0] rot_im_r;

    always_ff @(posedge i_clk) begin
      rot_re_r <= prod_rr_r - prod_ii_r;
      rot_im_r <= prod_ri_r + prod_ir_r;
    end

    // ROUNDING
    localparam int ROUND_W = PROD_W - TW_FRAC;

    logic signed [ROUND_W-1:0] round_re;
    logic signed [ROUND_W-1:0] round_im;
    fft_word_t out_r;

    assign round_re = $signed(rot_re_r[PROD_W-1:TW_FRAC]) + ROUND_W'({1'b0, rot_re_r[TW_FRAC-1]});
    assign round_im = $signed(rot_im_r[PROD_W-1:TW_FRAC]) + ROUND_W'({1'b0, rot_im_r[TW_FRAC-1]});

    always_ff @(posedge i_clk) begin
      out_r.re <= saturate(S_W'(round_re));
      out_r.im <= saturate(S_W'(round_im));
    end

    assign o_data = out_r;
  end else begin : g_no_rot
    assign o_data = bf2_r;
  end

  assign o_valid = valid_r[LAT-1];
  assign o_clear = clear_r[LAT-1];
  assign o_large = large_r[LAT-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##LAT o_valid)
  else $error("sgn_fft_stage %0d sample lost in the pipeline", LOG2_L);

  // The running exponent must equal n * (0, 2, 1, 3)[q] of the next sample.
  if (HAS_ROT) begin : g_exp_check
    localparam int N_W = POS_W - 2;
    localparam int CHECK_W = POS_W + 2;

    logic [1:0] check_quarter;
    logic [CHECK_W-1:0] check_factor;
    logic [CHECK_W-1:0] check_exp;

    assign check_quarter = pos_r[POS_W-1:POS_W-2] + 2'd1;
    assign check_factor = (check_quarter == 2'd1) ? CHECK_W'(2)
        : (check_quarter == 2'd2) ? CHECK_W'(1) : (check_quarter == 2'd3) ? CHECK_W'(3) : '0;
    assign check_exp = CHECK_W'(pos_r[N_W-1:0]) * check_factor;

    a_exponent :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) CHECK_W'(g_rot.exp_r) == check_exp)
    else $error("sgn_fft_stage %0d exponent %0d at position %0d", LOG2_L, g_rot.exp_r, pos_r);
  end
`endif

endmodule
