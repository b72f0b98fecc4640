// Strong-channel bit histories and the cross-correlation test of weak channels.
module sgn_lock_xcorr
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SETTINGS AND CHANNEL STATE
    input xc_cfg_t i_cfg,
    input logic [1:0][XC_ENTRIES-1:0] i_clear,  // restart the history of a band's entry
    // Only C/N0 and its valid bit are read from the register array.
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_entry_t [NUM_CHANNELS-1:0] i_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic signed [NUM_CHANNELS-1:0][RATE_W-1:0] i_rate,

    // BIT EVENT, held from i_start until o_done
    input logic      i_start,
    input lock_bit_t i_bit,

    // RESULT, held from o_done until the next i_start
    output logic            o_done,
    output logic            o_hit,
    output logic [CH_W-1:0] o_strong
);

  // SIZES
  localparam int NUM_HIST = 2 * XC_ENTRIES;
  localparam int WORD_W = 32;
  localparam int HALF_W = 16;
  localparam int END_HI_W = IDX_W - WORD_W;
  localparam int DD_W = IDX_W + 1;  // strong minus weak bit end
  localparam int NEAR_W = 36;  // twice that difference, wherever a bit can match
  localparam int REM_W = 36;  // D - q x XC_MOD, wherever the test depends on it
  localparam int PROD_TOP_W = 2 * WORD_W - REM_W;
  localparam int FOLD_W = REM_W + 2;
  localparam int CNT_SUM_W = XC_CNT_W + 1;
  localparam int WINDOW_SUM_W = XC_WIN_W + 1;
  localparam int CN0_SUM_W = CN0_W + 1;
  localparam int NUM_MUL = 2;
  localparam int LANE_STAGES = 13;  // stage D to stage P
  localparam int LANE_REM = 8;  // stage L, where the second product is ready
  localparam int LANE_LAST = LANE_STAGES - 1;
  localparam logic [XC_IDX_W-1:0] LAST_ENTRY = XC_IDX_W'(XC_ENTRIES - 1);
  localparam logic [XC_CNT_W-1:0] HIST_FULL = XC_CNT_W'(XC_HIST);
  // Start to done: issue, stages A to D, the lane stages, update, write-back.
  localparam int DONE_LAT = XC_ENTRIES + 3 + LANE_STAGES + 2;

  typedef struct packed {
    logic [XC_WIN_W-1:0] win;
    logic [XC_CNT_W-1:0] agree;
    logic [XC_CNT_W-1:0] n;
  } pair_t;

  typedef struct packed {
    logic valid;
    logic sign;
    logic [IDX_W-1:0] idx;
  } weak_bit_t;

  // Previous bit and pair counts of one weak channel, under the tag they
  // were taken with.
  typedef struct packed {
    logic [TAG_W-1:0] tag;
    weak_bit_t prev;
    pair_t [XC_ENTRIES-1:0] pairs;
  } pair_word_t;

  localparam int PAIR_WORD_W = $bits(pair_word_t);

  // A table entry on its way through the test.
  typedef struct packed {
    logic valid;
    logic [XC_IDX_W-1:0] idx;
    logic [CH_W-1:0] ch;
    logic base_ok;  // entry, channel, held bit and C/N0
    logic bit_ok;  // strong bit k found, held and valid
    logic same;  // signs equal
    logic abs_ok;  // |D| <= XC_TOL
    logic signed [RATE_W-1:0] diff;  // D
  } lane_t;

  // HELPERS
  function automatic logic signed [RATE_W-1:0] rate_of(
      input logic signed [NUM_CHANNELS-1:0][RATE_W-1:0] rates, input logic [CH_W-1:0] ch);
    rate_of = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        rate_of = signed'(rates[c]);
      end
    end
  endfunction

  function automatic logic [CN0_W-1:0] cn0_of(input lock_entry_t [NUM_CHANNELS-1:0] lock,
                                              input logic [CH_W-1:0] ch);
    cn0_of = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if ((int'(ch) == c) && lock[c].cn0_valid) begin
        cn0_of = lock[c].cn0;
      end
    end
  endfunction

  // SEQUENCE
  logic weak_due;
  logic busy_r;
  logic capture_r;  // pair word read data in this cycle
  logic issue_r;
  logic [XC_IDX_W-1:0] issue_idx_r;
  logic write_r;  // pair word write-back
  logic done_r;
  logic update_last;

  assign weak_due = i_bit.xc_weak && (int'(i_bit.ch) < NUM_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      capture_r   <= 1'b0;
      issue_r     <= 1'b0;
      issue_idx_r <= '0;
      write_r     <= 1'b0;
      done_r      <= 1'b0;
    end else begin
      capture_r <= i_start && weak_due;
      write_r   <= update_last;
      done_r    <= (i_start && !weak_due) || write_r;
      if (i_start) begin
        busy_r      <= weak_due;
        issue_r     <= weak_due;
        issue_idx_r <= '0;
      end else begin
        if (write_r) begin
          busy_r <= 1'b0;
        end
        if (issue_r) begin
          issue_idx_r <= issue_idx_r + 1'b1;
          if (issue_idx_r == LAST_ENTRY) begin
            issue_r <= 1'b0;
          end
        end
      end
    end
  end

  // EVENT SETTINGS
  // The table entries and every other setting are taken at the start, so a
  // register write during the event applies from the next one.
  xc_cfg_t cfg_r;
  logic signed [RATE_W-1:0] rate_weak_r;
  logic [CN0_W-1:0] cn0_weak_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      cfg_r <= i_cfg;
      rate_weak_r <= rate_of(i_rate, i_bit.ch);
      cn0_weak_r <= cn0_of(i_lock, i_bit.ch);
    end
  end

  logic [XC_CNT_W:0] len_eff_r;
  logic [XC_WIN_W-1:0] win_eff_r;
  logic mod_zero_r;
  logic signed [NEAR_W-1:0] bit_neg_half_r;  // -h, h, 3h and 5h, the bounds of 2d
  logic signed [NEAR_W-1:0] bit_one_r;
  logic signed [NEAR_W-1:0] bit_three_r;
  logic signed [NEAR_W-1:0] bit_five_r;
  logic signed [FOLD_W-1:0] tol_r;
  logic signed [FOLD_W-1:0] mod_r;
  logic signed [FOLD_W-1:0] mod_tol_r;  // XC_MOD - XC_TOL
  logic [CN0_SUM_W-1:0] cn0_need_r;  // weak C/N0 plus XC_GAP
  logic test_r;  // the previous weak bit is held and valid
  logic [IDX_W-1:0] weak_end_r;
  logic weak_sign_r;
  logic [NEAR_W-1:0] bit_h;

  assign bit_h = NEAR_W'(cfg_r.bit_samples);

  always_ff @(posedge i_clk) begin
    if ((cfg_r.len == '0) || (cfg_r.len > HIST_FULL)) begin
      len_eff_r <= (XC_CNT_W + 1)'(XC_HIST);
    end else begin
      len_eff_r <= (XC_CNT_W + 1)'(cfg_r.len);
    end
    win_eff_r <= (cfg_r.windows == '0) ? XC_WIN_W'(1) : cfg_r.windows;
    mod_zero_r <= (cfg_r.modulus == '0);
    bit_neg_half_r <= -signed'(bit_h);
    bit_one_r <= signed'(bit_h);
    bit_three_r <= signed'(bit_h + (bit_h << 1));
    bit_five_r <= signed'(bit_h + (bit_h << 2));
    tol_r <= signed'(FOLD_W'(cfg_r.tol));
    mod_r <= signed'(FOLD_W'(cfg_r.modulus));
    mod_tol_r <= signed'(FOLD_W'(cfg_r.modulus)) - signed'(FOLD_W'(cfg_r.tol));
    cn0_need_r <= CN0_SUM_W'(cn0_weak_r) + CN0_SUM_W'(cfg_r.gap);
  end

  // STRONG HISTORIES
  // Entry e is band e / 8, table entry e % 8. Only the count and the tag are
  // reset; bits above the count are never read.
  logic [XC_CNT_W-1:0] hist_count_r[NUM_HIST];
  logic [TAG_W-1:0] hist_tag_r[NUM_HIST];
  logic [XC_HIST-1:0] hist_sign_r[NUM_HIST];
  logic [XC_HIST-1:0] hist_valid_r[NUM_HIST];
  logic [IDX_W-1:0] hist_end_r[NUM_HIST];
  logic [NUM_HIST-1:0] clear_req;
  logic [NUM_HIST-1:0] clear_pend_r;
  logic [NUM_HIST-1:0] clear_now;
  logic [NUM_HIST-1:0] shift_now;
  logic clear_defer;

  assign clear_req   = i_clear;

  // A clear that arrives during a weak test is held until the event has
  // written its pair word, so the test sees the histories as they were at its
  // start. Otherwise a clear wins over a shift in the same cycle.
  assign clear_defer = (i_start && weak_due) || (busy_r && !write_r);
  assign clear_now   = clear_defer ? '0 : (clear_req | clear_pend_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_pend_r <= '0;
    end else begin
      clear_pend_r <= clear_defer ? (clear_pend_r | clear_req) : '0;
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_HIST; e++) begin
      shift_now[e] = i_start && (i_bit.band == band_e'(e / XC_ENTRIES)) &&
          i_cfg.entries[e/XC_ENTRIES][e%XC_ENTRIES].valid &&
          (i_cfg.entries[e/XC_ENTRIES][e%XC_ENTRIES].ch == i_bit.ch);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_HIST; e++) begin
      if (!i_rst_n) begin
        hist_count_r[e] <= '0;
        hist_tag_r[e]   <= '0;
      end else if (clear_now[e]) begin
        hist_count_r[e] <= '0;
      end else if (shift_now[e]) begin
        hist_tag_r[e] <= i_bit.tag;
        if (hist_tag_r[e] != i_bit.tag) begin
          hist_count_r[e] <= XC_CNT_W'(1);
        end else if (hist_count_r[e] < HIST_FULL) begin
          hist_count_r[e] <= hist_count_r[e] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < NUM_HIST; e++) begin
      if (shift_now[e]) begin
        hist_sign_r[e]  <= {hist_sign_r[e][XC_HIST-2:0], i_bit.sign};
        hist_valid_r[e] <= {hist_valid_r[e][XC_HIST-2:0], i_bit.valid};
        hist_end_r[e]   <= i_bit.idx;
      end
    end
  end

  // STAGE A: ENTRY SELECT
  xc_entry_t entry;
  logic [$clog2(NUM_HIST)-1:0] hist_sel;
  logic a_valid_r;
  logic [XC_IDX_W-1:0] a_idx_r;
  logic [CH_W-1:0] a_ch_r;
  logic a_entry_ok_r;
  logic signed [RATE_W-1:0] a_rate_r;
  logic [CN0_W-1:0] a_cn0_r;
  logic [IDX_W-1:0] a_end_r;
  logic [2:0] a_held_r;  // bits 0 to 2 held and valid
  logic [2:0] a_sign_r;

  assign entry = cfg_r.entries[i_bit.band][issue_idx_r];
  assign hist_sel = {i_bit.band, issue_idx_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      a_valid_r <= 1'b0;
    end else begin
      a_valid_r <= issue_r;
    end
  end

  always_ff @(posedge i_clk) begin
    a_idx_r <= issue_idx_r;
    a_ch_r <= entry.ch;
    a_entry_ok_r <= entry.valid && (entry.ch != i_bit.ch) && (hist_count_r[hist_sel] != '0);
    a_rate_r <= rate_of(i_rate, entry.ch);
    a_cn0_r <= cn0_of(i_lock, entry.ch);
    a_end_r <= hist_end_r[hist_sel];
    for (int k = 0; k < 3; k++) begin
      a_held_r[k] <= (hist_count_r[hist_sel] > XC_CNT_W'(k)) && hist_valid_r[hist_sel][k];
    end
    a_sign_r <= hist_sign_r[hist_sel][2:0];
  end

  // STAGE B: DOPPLER DIFFERENCE, C/N0, LOW WORD OF THE BIT END DIFFERENCE
  logic b_valid_r;
  logic [XC_IDX_W-1:0] b_idx_r;
  logic [CH_W-1:0] b_ch_r;
  logic b_base_ok_r;
  logic signed [RATE_W-1:0] b_diff_r;
  logic [WORD_W:0] b_dd_lo_r;  // with the borrow on top
  logic [END_HI_W-1:0] b_end_hi_r;
  logic [2:0] b_held_r;
  logic [2:0] b_sign_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      b_valid_r <= 1'b0;
    end else begin
      b_valid_r <= a_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    b_idx_r <= a_idx_r;
    b_ch_r <= a_ch_r;
    b_base_ok_r <= a_entry_ok_r && (CN0_SUM_W'(a_cn0_r) >= cn0_need_r);
    b_diff_r <= rate_weak_r - a_rate_r;
    b_dd_lo_r <= {1'b0, a_end_r[WORD_W-1:0]} - {1'b0, weak_end_r[WORD_W-1:0]};
    b_end_hi_r <= a_end_r[IDX_W-1:WORD_W];
    b_held_r <= a_held_r;
    b_sign_r <= a_sign_r;
  end

  // STAGE C: HIGH WORD OF THE BIT END DIFFERENCE, |D|
  // A difference d outside -2^34 .. 2^34 matches no bit, because 5h < 2^35.
  logic signed [END_HI_W:0] dd_hi;
  logic [DD_W-1:0] dd;
  logic c_valid_r;
  logic [XC_IDX_W-1:0] c_idx_r;
  logic [CH_W-1:0] c_ch_r;
  logic c_base_ok_r;
  logic signed [RATE_W-1:0] c_diff_r;
  logic c_near_r;
  logic signed [NEAR_W-1:0] c_dd2_r;  // 2d
  logic [RATE_W-1:0] c_abs_r;
  logic [2:0] c_held_r;
  logic [2:0] c_sign_r;

  assign dd_hi = signed'({1'b0, b_end_hi_r}) - signed'({1'b0, weak_end_r[IDX_W-1:WORD_W]}) -
      signed'((END_HI_W + 1)'(b_dd_lo_r[WORD_W]));
  assign dd = {dd_hi, b_dd_lo_r[WORD_W-1:0]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      c_valid_r <= 1'b0;
    end else begin
      c_valid_r <= b_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    c_idx_r <= b_idx_r;
    c_ch_r <= b_ch_r;
    c_base_ok_r <= b_base_ok_r;
    c_diff_r <= b_diff_r;
    c_near_r <= (dd[DD_W-1:NEAR_W-2] == '0) || (dd[DD_W-1:NEAR_W-2] == '1);
    c_dd2_r <= signed'({dd[NEAR_W-2:0], 1'b0});
    c_abs_r <= b_diff_r[RATE_W-1] ? RATE_W'(-b_diff_r) : RATE_W'(b_diff_r);
    c_held_r <= b_held_r;
    c_sign_r <= b_sign_r;
  end

  // STAGE D: BIT MATCH
  // |d - k h| < h / 2 is (2k - 1) h < 2d < (2k + 1) h, so at most one k
  // matches.
  logic [2:0] bit_match;
  lane_t lane_d;
  lane_t lane_r[LANE_STAGES];

  always_comb begin
    bit_match[0] = c_near_r && (c_dd2_r > bit_neg_half_r) && (c_dd2_r < bit_one_r);
    bit_match[1] = c_near_r && (c_dd2_r > bit_one_r) && (c_dd2_r < bit_three_r);
    bit_match[2] = c_near_r && (c_dd2_r > bit_three_r) && (c_dd2_r < bit_five_r);
    lane_d.valid = c_valid_r;
    lane_d.idx = c_idx_r;
    lane_d.ch = c_ch_r;
    lane_d.base_ok = c_base_ok_r;
    lane_d.bit_ok = (bit_match & c_held_r) != '0;
    lane_d.same = ((bit_match & ~(c_sign_r ^{3{weak_sign_r}})) != '0);
    lane_d.abs_ok = (c_abs_r <= cfg_r.tol);
    lane_d.diff = c_diff_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int s = 0; s < LANE_STAGES; s++) begin
        lane_r[s].valid <= 1'b0;
      end
    end else begin
      lane_r[0].valid <= lane_d.valid;
      for (int s = 1; s < LANE_STAGES; s++) begin
        lane_r[s].valid <= lane_r[s-1].valid;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    lane_r[0].idx <= lane_d.idx;
    lane_r[0].ch <= lane_d.ch;
    lane_r[0].base_ok <= lane_d.base_ok;
    lane_r[0].bit_ok <= lane_d.bit_ok;
    lane_r[0].same <= lane_d.same;
    lane_r[0].abs_ok <= lane_d.abs_ok;
    lane_r[0].diff <= lane_d.diff;
    for (int s = 1; s < LANE_STAGES; s++) begin
      lane_r[s].idx <= lane_r[s-1].idx;
      lane_r[s].ch <= lane_r[s-1].ch;
      lane_r[s].base_ok <= lane_r[s-1].base_ok;
      lane_r[s].bit_ok <= lane_r[s-1].bit_ok;
      lane_r[s].same <= lane_r[s-1].same;
      lane_r[s].abs_ok <= lane_r[s-1].abs_ok;
      lane_r[s].diff <= lane_r[s-1].diff;
    end
  end

  // MULTIPLIERS
  // Signed 32 x unsigned 32 bits from four registered 16 x 16 partials, one
  // add per stage; a negative multiplicand takes b off the high word at the
  // end. Product 0 is D x XC_INV, from stage B to stage G, whose high word is
  // q. Product 1 is q x XC_MOD, from stage G to stage L.
  logic [NUM_MUL-1:0][WORD_W-1:0] mul_a;
  logic [NUM_MUL-1:0][WORD_W-1:0] mul_b;
  // Only the high word of product 0 is used.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_MUL-1:0][WORD_W-1:0] prod_lo_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [NUM_MUL-1:0][WORD_W-1:0] prod_hi_r;

  assign mul_a[0] = b_diff_r;
  assign mul_b[0] = cfg_r.inverse;
  assign mul_a[1] = prod_hi_r[0];
  assign mul_b[1] = cfg_r.modulus;

  for (genvar m = 0; m < NUM_MUL; m++) begin : g_mul
    logic [WORD_W-1:0] ll_r;
    logic [WORD_W-1:0] lh_r;
    logic [WORD_W-1:0] hl_r;
    logic [WORD_W-1:0] hh_r;
    logic [3:0] neg_r;
    logic [WORD_W:0] mid_r;
    logic [WORD_W-1:0] mid_ll_r;
    logic [WORD_W-1:0] mid_hh_r;
    logic [WORD_W:0] lo_r;
    logic [HALF_W:0] lo_mid_hi_r;
    logic [WORD_W-1:0] lo_hh_r;
    logic [WORD_W-1:0] sum_lo_r;
    logic [WORD_W-1:0] sum_hi_r;

    always_ff @(posedge i_clk) begin
      ll_r <= mul_a[m][HALF_W-1:0] * mul_b[m][HALF_W-1:0];
      lh_r <= mul_a[m][HALF_W-1:0] * mul_b[m][WORD_W-1:HALF_W];
      hl_r <= mul_a[m][WORD_W-1:HALF_W] * mul_b[m][HALF_W-1:0];
      hh_r <= mul_a[m][WORD_W-1:HALF_W] * mul_b[m][WORD_W-1:HALF_W];
      neg_r <= {neg_r[2:0], mul_a[m][WORD_W-1]};

      mid_r <= {1'b0, lh_r} + {1'b0, hl_r};
      mid_ll_r <= ll_r;
      mid_hh_r <= hh_r;

      lo_r <= {1'b0, mid_ll_r} + {1'b0, mid_r[HALF_W-1:0], HALF_W'(0)};
      lo_mid_hi_r <= mid_r[WORD_W:HALF_W];
      lo_hh_r <= mid_hh_r;

      sum_lo_r <= lo_r[WORD_W-1:0];
      sum_hi_r <= lo_hh_r + WORD_W'(lo_mid_hi_r) + WORD_W'(lo_r[WORD_W]);

      prod_lo_r[m] <= sum_lo_r;
      prod_hi_r[m] <= sum_hi_r - (neg_r[3] ? mul_b[m] : '0);
    end
  end

  // STAGES M TO P: MODULAR DOPPLER DISTANCE
  // r = D - q x XC_MOD is kept to 36 bits with a flag for the values that
  // fit. Outside that range the test passes whatever XC_TOL is, because a
  // large r folds to an r' above XC_MOD, so XC_MOD - r' is negative, and a
  // very negative r folds to a negative r'. Only an XC_INV other than
  // 2^32 / XC_MOD gets there.
  logic [2*WORD_W-1:0] prod_full;
  logic signed [REM_W-1:0] diff_ext;
  logic [REM_W:0] rem_sum;
  logic signed [REM_W-1:0] m_rem_r;
  logic m_borrow_r;
  logic [PROD_TOP_W-1:0] m_top_r;
  logic [PROD_TOP_W-1:0] fit_top;
  logic n_fit_r;
  logic signed [FOLD_W-1:0] n_rem_r;
  logic signed [FOLD_W-1:0] n_plus_r;
  logic signed [FOLD_W-1:0] n_minus_r;
  logic o_fit_r;
  logic signed [FOLD_W-1:0] o_fold_r;
  logic p_mod_ok_r;

  assign prod_full = {prod_hi_r[1], prod_lo_r[1]};
  assign diff_ext = {{(REM_W - RATE_W) {lane_r[LANE_REM].diff[RATE_W-1]}}, lane_r[LANE_REM].diff};
  assign rem_sum = {1'b0, diff_ext} - {1'b0, prod_full[REM_W-1:0]};

  // r fits in 36 bits when the top product bits equal the sign bit of the
  // low 36 result bits, less the borrow and the sign bit of D.
  assign fit_top = PROD_TOP_W'(m_rem_r[REM_W-1]) - PROD_TOP_W'(m_borrow_r) -
      PROD_TOP_W'(lane_r[LANE_REM+1].diff[RATE_W-1]);

  always_ff @(posedge i_clk) begin
    m_rem_r <= signed'(rem_sum[REM_W-1:0]);
    m_borrow_r <= rem_sum[REM_W];
    m_top_r <= prod_full[2*WORD_W-1:REM_W];

    n_fit_r <= (m_top_r == fit_top);
    n_rem_r <= FOLD_W'(m_rem_r);
    n_plus_r <= FOLD_W'(m_rem_r) + mod_r;
    n_minus_r <= FOLD_W'(m_rem_r) - mod_r;

    o_fit_r <= n_fit_r;
    if (n_rem_r < 0) begin
      o_fold_r <= n_plus_r;
    end else if (n_minus_r >= 0) begin
      o_fold_r <= n_minus_r;
    end else begin
      o_fold_r <= n_rem_r;
    end

    p_mod_ok_r <= !o_fit_r || (o_fold_r <= tol_r) || (o_fold_r >= mod_tol_r);
  end

  // PAIR COUNTS
  // One word per weak channel in a one-port RAM, read at the start of each
  // of its bit events and written back after the last entry with the new bit
  // as the previous one. A word is taken as zero until its first write and
  // when its tag is not the event's tag, so a reinitialized channel has no
  // previous bit and counts from zero. A bit event with xc_weak clear leaves
  // the word alone. The RAM enables are held off in reset, when the sequence
  // flops are not yet defined.

  // D is not needed after stage M.
  /* verilator lint_off UNUSEDSIGNAL */
  lane_t lane_q;
  /* verilator lint_on UNUSEDSIGNAL */
  pair_word_t ram_rdata;
  pair_word_t word_r;
  logic [NUM_CHANNELS-1:0] word_written_r;
  logic ram_en;
  logic ram_we;
  logic word_ok;
  logic doppler_ok;
  logic advance;
  logic window_end;
  logic window_ok;
  logic pair_hit;
  pair_t pair;
  pair_t pair_nxt;
  logic [CNT_SUM_W-1:0] n_sum;
  logic [CNT_SUM_W-1:0] agree_sum;
  logic [WINDOW_SUM_W-1:0] win_sum;
  logic hit_r;
  logic [CH_W-1:0] strong_r;

  assign lane_q = lane_r[LANE_LAST];
  assign ram_en = i_rst_n && ((i_start && weak_due) || write_r);
  assign ram_we = i_rst_n && write_r;
  assign word_ok = word_written_r[i_bit.ch] && (ram_rdata.tag == i_bit.tag);
  assign update_last = lane_q.valid && (lane_q.idx == LAST_ENTRY);

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(PAIR_WORD_W)
  ) u_pair_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (i_bit.ch),
      .i_wdata(word_r),
      .o_rdata(ram_rdata)
  );

  always_comb begin
    doppler_ok = mod_zero_r ? lane_q.abs_ok : p_mod_ok_r;
    advance = lane_q.base_ok && doppler_ok && lane_q.bit_ok;
    pair = word_r.pairs[lane_q.idx];
    n_sum = CNT_SUM_W'(pair.n) + 1'b1;
    agree_sum = CNT_SUM_W'(pair.agree) + CNT_SUM_W'(lane_q.same);
    win_sum = WINDOW_SUM_W'(pair.win) + 1'b1;
    window_end = (n_sum >= CNT_SUM_W'(len_eff_r));
    window_ok = (agree_sum >= CNT_SUM_W'(cfg_r.hi)) || (agree_sum <= CNT_SUM_W'(cfg_r.lo));
    pair_nxt = '0;
    pair_hit = 1'b0;
    if (advance) begin
      if (!window_end) begin
        pair_nxt.n = XC_CNT_W'(n_sum);
        pair_nxt.agree = XC_CNT_W'(agree_sum);
        pair_nxt.win = pair.win;
      end else if (window_ok) begin
        pair_nxt.win = XC_WIN_W'(win_sum);
        pair_hit = (win_sum >= WINDOW_SUM_W'(win_eff_r));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture_r) begin
      test_r <= word_ok && ram_rdata.prev.valid;
      weak_end_r <= ram_rdata.prev.idx;
      weak_sign_r <= ram_rdata.prev.sign;
    end
  end

  // The first hit clears the whole word and ends the test; the entries after
  // it are left at zero.
  always_ff @(posedge i_clk) begin
    if (capture_r) begin
      word_r.pairs <= word_ok ? ram_rdata.pairs : '0;
      word_r.tag <= i_bit.tag;
      word_r.prev.valid <= i_bit.valid;
      word_r.prev.sign <= i_bit.sign;
      word_r.prev.idx <= i_bit.idx;
    end else if (lane_q.valid && test_r && !hit_r) begin
      if (pair_hit) begin
        word_r.pairs <= '0;
      end else begin
        word_r.pairs[lane_q.idx] <= pair_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_written_r <= '0;
      hit_r <= 1'b0;
      strong_r <= '0;
    end else begin
      if (write_r) begin
        word_written_r[i_bit.ch] <= 1'b1;
      end
      if (i_start) begin
        hit_r <= 1'b0;
        strong_r <= '0;
      end else if (lane_q.valid && test_r && !hit_r && pair_hit) begin
        hit_r <= 1'b1;
        strong_r <= lane_q.ch;
      end
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_hit = hit_r;
  assign o_strong = strong_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !busy_r)
  else $error("sgn_lock_xcorr start while an event is processed");

  a_done_plain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && !weak_due |=> o_done)
  else $error("sgn_lock_xcorr event without a weak test not done in one cycle");

  a_done_weak :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start && weak_due |-> ##DONE_LAT o_done)
  else $error("sgn_lock_xcorr weak test not done on schedule");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !busy_r && $past(
      i_start || write_r
  ))
  else $error("sgn_lock_xcorr done without its event");

  a_bit_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> $stable(i_bit))
  else $error("sgn_lock_xcorr bit event changed before done");

  a_lane_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lane_q.valid && (lane_q.idx != '0) |->
      $past(
      lane_q.valid
  ) && ($past(
      lane_q.idx
  ) == lane_q.idx - 1'b1))
  else $error("sgn_lock_xcorr table entries out of order");

  a_lane_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (issue_r || lane_q.valid) |-> busy_r)
  else $error("sgn_lock_xcorr entry in flight outside an event");

  a_weak_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |->
      int'(i_bit.ch) < NUM_CHANNELS)
  else $error("sgn_lock_xcorr bit event of a channel above the last");
`endif

endmodule
