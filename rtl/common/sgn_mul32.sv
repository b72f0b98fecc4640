// Pipelined 32 x 32 product from four registered 16 x 16 partials.
module sgn_mul32 #(
    parameter int WORD_W = 32
) (
    input  logic              i_clk,
    input  logic [WORD_W-1:0] i_a,
    input  logic [WORD_W-1:0] i_b,
    input  logic              i_neg,  // i_a is the low word of a negative value
    output logic [WORD_W-1:0] o_lo,
    output logic [WORD_W-1:0] o_hi
);

  // The product appears six cycles after its operands. The partials are
  // summed one add per stage, and a negative multiplicand takes b off the
  // high word at the end, which gives the signed product's high word.
  localparam int HALF_W = WORD_W / 2;

  logic [WORD_W-1:0] m0_a_r;
  logic [WORD_W-1:0] m0_b_r;
  logic m0_neg_r;
  logic [WORD_W-1:0] m1_ll_r;
  logic [WORD_W-1:0] m1_lh_r;
  logic [WORD_W-1:0] m1_hl_r;
  logic [WORD_W-1:0] m1_hh_r;
  logic [WORD_W-1:0] m1_b_r;
  logic m1_neg_r;
  logic [WORD_W:0] m2_mid_r;
  logic [WORD_W-1:0] m2_ll_r;
  logic [WORD_W-1:0] m2_hh_r;
  logic [WORD_W-1:0] m2_b_r;
  logic m2_neg_r;
  logic [WORD_W:0] m3_lo_r;
  logic [HALF_W:0] m3_mid_hi_r;
  logic [WORD_W-1:0] m3_hh_r;
  logic [WORD_W-1:0] m3_b_r;
  logic m3_neg_r;
  logic [WORD_W-1:0] m4_lo_r;
  logic [WORD_W-1:0] m4_hi_r;
  logic [WORD_W-1:0] m4_b_r;
  logic m4_neg_r;
  logic [WORD_W-1:0] prod_lo_r;
  logic [WORD_W-1:0] prod_hi_r;

  always_ff @(posedge i_clk) begin
    m0_a_r <= i_a;
    m0_b_r <= i_b;
    m0_neg_r <= i_neg;

    m1_ll_r <= m0_a_r[HALF_W-1:0] * m0_b_r[HALF_W-1:0];
    m1_lh_r <= m0_a_r[HALF_W-1:0] * m0_b_r[WORD_W-1:HALF_W];
    m1_hl_r <= m0_a_r[WORD_W-1:HALF_W] * m0_b_r[HALF_W-1:0];
    m1_hh_r <= m0_a_r[WORD_W-1:HALF_W] * m0_b_r[WORD_W-1:HALF_W];
    m1_b_r <= m0_b_r;
    m1_neg_r <= m0_neg_r;

    m2_mid_r <= {1'b0, m1_lh_r} + {1'b0, m1_hl_r};
    m2_ll_r <= m1_ll_r;
    m2_hh_r <= m1_hh_r;
    m2_b_r <= m1_b_r;
    m2_neg_r <= m1_neg_r;

    m3_lo_r <= {1'b0, m2_ll_r} + {1'b0, m2_mid_r[HALF_W-1:0], HALF_W'(0)};
    m3_mid_hi_r <= m2_mid_r[WORD_W:HALF_W];
    m3_hh_r <= m2_hh_r;
    m3_b_r <= m2_b_r;
    m3_neg_r <= m2_neg_r;

    m4_lo_r <= m3_lo_r[WORD_W-1:0];
    m4_hi_r <= m3_hh_r + WORD_W'(m3_mid_hi_r) + WORD_W'(m3_lo_r[WORD_W]);
    m4_b_r <= m3_b_r;
    m4_neg_r <= m3_neg_r;

    prod_lo_r <= m4_lo_r;
    prod_hi_r <= m4_hi_r - (m4_neg_r ? m4_b_r : '0);
  end

  assign o_lo = prod_lo_r;
  assign o_hi = prod_hi_r;

  // ASSERTIONS
  if (WORD_W % 2 != 0) begin : g_width
    $error("sgn_mul32 needs an even word width");
  end

endmodule
