// Per-report update of a channel's lock state, before the C/N0 estimate.
module sgn_lock_track
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_tlp_pkg::*;
  import sgn_lock_mon_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_busy,
    input  logic        [     LSTEP_W-1:0] i_step,
    // The report's tag and index, the cross-correlation and profile
    // settings, the estimate's profile fields and the slew are used
    // elsewhere.
    /* verilator lint_off UNUSEDSIGNAL */
    input  rep_entry_t                     i_rep,
    input  mon_cfg_t                       i_cfg,
    input  lock_prof_t                     i_prof,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_reinit,
    input  logic                           i_stall_lost,
    input  logic        [STATE_WORD_W-1:0] i_ram_word,
    input  logic        [       DIV_W-1:0] i_sec_len,
    output logic                           o_mul_valid,
    output mul_tag_t                       o_mul_tag,
    output logic signed [       MUL_W-1:0] o_mul_a,
    output logic signed [       MUL_W-1:0] o_mul_b,
    input  logic                           i_mul_valid,
    input  mul_tag_t                       i_mul_tag,
    // No product here reaches the top bits.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic signed [      PROD_W-1:0] i_mul_product,
    /* verilator lint_on UNUSEDSIGNAL */
    output lock_state_t                    o_state,
    output sec_in_t                        o_sec_in,
    output logic                           o_edge_due,
    output side_win_t                      o_side_win,
    output logic        [       SEC_W-1:0] o_phase,
    output logic                           o_hold_end,
    output logic                           o_loss,
    output logic                           o_side_peak,
    output logic                           o_side_advance,
    output logic                           o_slip,
    output logic                           o_bit_found,
    output logic        [     EPOCH_W-1:0] o_edge_epoch,
    output logic                           o_bit_event,
    output logic                           o_bit_valid,
    output logic                           o_bit_sign,
    output logic                           o_est,
    output logic        [        NB_W-1:0] o_nb,
    output logic signed [        ND_W-1:0] o_nd,
    output logic        [        WB_W-1:0] o_wb,
    output logic        [       MWB_W-1:0] o_mwb
);

  localparam recip_table_t RECIP = recip_table();
  localparam int HIST_MAX = (1 << HIST_CNT_W) - 1;
  localparam int NC_MAX = (1 << NF_CNT_W) - 1;
  localparam int HOLD_MAX = (1 << HOLD_W) - 1;
  localparam int LOW_MAX = (1 << OUT_N_W) - 1;
  localparam int FLOOR_PROD_W = OUT_TH_W + FLOOR_CHUNK_W;
  localparam int FLOOR_TOP_W = FLOOR_PROD_W + 1;
  localparam int FLOOR_SPLIT = FLOOR_CHUNK_W;
  localparam int WIN_SHIFT = 12;  // window sum against out_th * nf in 2^-4
  localparam int OFS_AHEAD = 2;  // an offset applies at the report's epoch + 2
  localparam int WB_LO_PROD_W = CHUNK_W + NW_M_W;

  logic [EPOCH_W-1:0] epoch;
  logic skip;
  logic pll;
  logic negative;  // I < 0
  logic data;
  logic [BIT_LEN_W-1:0] bit_len;

  assign epoch = i_rep.epoch;
  assign skip = i_rep.skip;
  assign pll = (i_rep.mode == LOOP_PLL);
  assign negative = i_rep.prompt_i[ACC_W-1];
  assign data = !i_cfg.pilot;
  assign bit_len = i_cfg.bit_len;

  // PROFILE FIELDS
  // Fields written as 0 are taken as 1.
  logic [OUT_W_W-1:0] out_w;
  logic [OUT_N_W-1:0] out_n;
  logic [ HOLD_W-1:0] hold_max;
  logic [ SP_W_W-1:0] sp_w;
  logic [ SP_W_W-1:0] sp_n;
  logic [ NW_M_W-1:0] nw_m;
  logic [ NW_K_W-1:0] nw_k;
  logic [ NW_M_W-1:0] interval;  // M

  assign out_w = (i_prof.out_w == '0) ? OUT_W_W'(1) : i_prof.out_w;
  assign out_n = (i_prof.out_n == '0) ? OUT_N_W'(1) : i_prof.out_n;
  assign hold_max = (i_prof.hold_max == '0) ? HOLD_W'(1) : i_prof.hold_max;
  assign sp_w = (i_prof.sp_w == '0) ? SP_W_W'(1) : i_prof.sp_w;
  assign sp_n = (i_prof.sp_n == '0) ? SP_W_W'(1) : i_prof.sp_n;
  assign nw_m = (i_prof.nw_m == '0) ? NW_M_W'(1) : i_prof.nw_m;
  assign nw_k = (i_prof.nw_k == '0) ? NW_K_W'(1) : i_prof.nw_k;
  assign interval = data ? NW_M_W'(bit_len) : nw_m;

  // REINITIALIZATION
  // A stall loss is applied before a reinitialization or a first dump, which
  // both clear it again. The first report after an offset's hold-off
  // restarts the side-peak window.
  lock_state_t stored;
  lock_state_t loaded;
  logic [EPOCH_W-1:0] delta;
  logic [EPOCH_W-1:0] since_e0;
  logic [EPOCH_W-1:0] off_diff;
  logic held;
  logic released;
  logic edge_due;

  assign stored = unpack_state(i_ram_word);
  assign delta = epoch - loaded.prev_epoch;
  assign since_e0 = epoch - loaded.e0;
  assign off_diff = epoch - loaded.off_end;
  assign held = loaded.off_hold && (off_diff[EPOCH_W-1] || (off_diff == '0));
  assign released = loaded.off_hold && !held;
  assign edge_due = loaded.edge_held && !off_diff[EPOCH_W-1];

  always_comb begin
    loaded = stored;
    loaded.lost = stored.lost || i_stall_lost;
    if (i_reinit) begin
      loaded = '0;
      loaded.e0 = epoch;
      loaded.prev_epoch = epoch - 1'b1;
      loaded.hold = 1'b1;
    end
    if (i_rep.first) begin
      loaded.hold = 1'b1;
      loaded.hold_cnt = '0;
      loaded.wp = '0;
      loaded.wve = '0;
      loaded.wvl = '0;
      loaded.low_cnt = '0;
      loaded.lost = 1'b0;
    end
    if (loaded.nw_start) begin
      loaded.nw_start = 1'b0;
      loaded.e0 = epoch;
    end
  end

  logic cont_r;
  logic [POS_IN_W-1:0] pos_in_r;  // pos + delta, or the pilot's epochs since e0
  logic [POS_IN_W-1:0] true_in_r;  // t + delta
  logic edge_due_r;
  logic held_r;
  side_win_t side_win_r;  // the window before this report counts into it
  sec_in_t sec_in_r;
  logic load_cont;

  assign load_cont = (delta == EPOCH_W'(1));

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_LOAD)) begin
      cont_r <= load_cont;
      if (i_reinit) begin
        pos_in_r <= '0;
      end else if (!data) begin
        pos_in_r <= POS_IN_W'(since_e0);
      end else begin
        pos_in_r <= POS_IN_W'(loaded.pos) + POS_IN_W'(delta);
      end
      true_in_r <= POS_IN_W'(loaded.true_idx) + POS_IN_W'(delta);
      edge_due_r <= edge_due;
      held_r <= held;
      side_win_r <= released ? '0 : loaded.sp;
      sec_in_r.ch <= i_rep.ch;
      sec_in_r.reinit <= i_reinit;
      sec_in_r.epoch <= epoch;
      sec_in_r.prev_epoch <= loaded.prev_epoch;
      sec_in_r.sign <= negative;
      sec_in_r.ok <= pll && load_cont && !skip;
      sec_in_r.hold <= held;
    end
  end

  assign o_sec_in   = sec_in_r;
  assign o_side_win = side_win_r;
  assign o_edge_due = edge_due_r;

  // MULTIPLIER ISSUE
  logic [SEC_W-1:0] interval_index;
  logic [SEC_W-1:0] sec_len_index;

  assign interval_index = SEC_W'(interval) - 1'b1;
  assign sec_len_index  = SEC_W'(i_sec_len - 1'b1);

  logic [WB_W-1:0] wb_sat;  // AWB of a closing interval

  always_comb begin
    o_mul_valid = i_busy;
    o_mul_tag = MT_NONE;
    o_mul_a = '0;
    o_mul_b = '0;
    case (int'(i_step))
      STEP_POS_MUL: begin
        o_mul_tag = MT_BIT_POS;
        o_mul_a   = MUL_W'(pos_in_r);
        o_mul_b   = MUL_W'(RECIP[interval_index]);
      end
      STEP_POS_MUL + 1: begin
        o_mul_tag = MT_TRUE_IDX;
        o_mul_a   = MUL_W'(true_in_r);
        o_mul_b   = MUL_W'(RECIP[sec_len_index]);
      end
      STEP_FLOOR_MUL: begin
        o_mul_tag = MT_FLOOR_LO;
        o_mul_a   = MUL_W'(i_prof.out_th);
        o_mul_b   = MUL_W'(o_state.nf[FLOOR_CHUNK_W-1:0]);
      end
      STEP_FLOOR_MUL + 1: begin
        o_mul_tag = MT_FLOOR_HI;
        o_mul_a   = MUL_W'(i_prof.out_th);
        o_mul_b   = MUL_W'(o_state.nf[NF_STATE_W-1:FLOOR_CHUNK_W]);
      end
      STEP_SQ_MUL: begin
        o_mul_tag = MT_NB_I;
        o_mul_a   = MUL_W'(o_state.nw.si);
        o_mul_b   = MUL_W'(o_state.nw.si);
      end
      STEP_SQ_MUL + 1: begin
        o_mul_tag = MT_NB_Q;
        o_mul_a   = MUL_W'(o_state.nw.sq);
        o_mul_b   = MUL_W'(o_state.nw.sq);
      end
      STEP_WB_MUL: begin
        o_mul_tag = MT_WB_LO;
        o_mul_a   = MUL_W'(interval);
        o_mul_b   = MUL_W'(wb_sat[CHUNK_W-1:0]);
      end
      STEP_WB_MUL + 1: begin
        o_mul_tag = MT_WB_HI;
        o_mul_a   = MUL_W'(interval);
        o_mul_b   = MUL_W'(wb_sat[WB_W-1:CHUNK_W]);
      end
      default: o_mul_valid = 1'b0;
    endcase
  end

  // OUTAGE WINDOWS AND NOISE FLOOR
  // The window sums are copied before they restart, for the low-window test
  // that follows the noise-floor product.
  logic [OUT_W_W-1:0] win_next;
  logic [HOLD_W-1:0] hold_next;
  logic win_end_r;
  logic hold_end_r;
  logic test_r;
  logic [WIN_SUM_W-1:0] wp_win_r;
  logic signed [NF_W:0] nf_diff_r;
  logic [3:0] nf_shift_r;
  logic signed [NF_W:0] nf_step_r;
  logic signed [NF_W:0] nf_sum;
  logic [LEN_BITS_W-1:0] nc_len;
  logic hold_done;

  assign win_next = o_state.win_cnt + 1'b1;
  assign hold_next = (int'(o_state.hold_cnt) == HOLD_MAX) ? o_state.hold_cnt : o_state.hold_cnt + 1'b1;
  assign nc_len = bit_length(64'(o_state.nc));
  assign nf_sum = signed'((NF_W + 1)'(o_state.nf)) + nf_step_r;
  assign hold_done = ((o_state.wp > o_state.wve) && (o_state.wp > o_state.wvl)) || (hold_next >= hold_max);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_WIN)) begin
      win_end_r  <= (win_next >= out_w);
      nf_diff_r  <= signed'({3'b000, i_rep.pwr_n, NF_FRAC'(0)}) - signed'((NF_W + 1)'(o_state.nf));
      nf_shift_r <= (nc_len > LEN_BITS_W'(i_prof.nf_k)) ? i_prof.nf_k : nc_len[3:0];
    end
    if (i_busy && (int'(i_step) == STEP_WIN_END)) begin
      nf_step_r <= nf_diff_r >>> nf_shift_r;
      wp_win_r <= o_state.wp;
      hold_end_r <= win_end_r && !o_state.lost && o_state.hold && hold_done;
      test_r <= win_end_r && !o_state.lost && !o_state.hold;
    end
  end

  assign o_hold_end = hold_end_r;

  // LOW WINDOW
  // (wp << 12) < out_th * nf, with the product in two halves of nf. The
  // comparison splits at the same bit.
  logic [FLOOR_PROD_W-1:0] floor_lo_r;
  logic [FLOOR_PROD_W-1:0] floor_hi_r;
  logic [FLOOR_TOP_W-1:0] floor_top_r;
  logic [FLOOR_SPLIT-1:0] floor_bottom_r;
  logic [WIN_SUM_W+WIN_SHIFT-1:0] win_scaled;
  logic [WIN_SUM_W+WIN_SHIFT-FLOOR_SPLIT-1:0] win_top;
  logic [FLOOR_SPLIT-1:0] win_bottom;
  logic low_r;
  logic loss_r;
  logic [OUT_N_W-1:0] low_next;

  assign win_scaled = {wp_win_r, WIN_SHIFT'(0)};
  assign win_top = win_scaled[WIN_SUM_W+WIN_SHIFT-1:FLOOR_SPLIT];
  assign win_bottom = win_scaled[FLOOR_SPLIT-1:0];
  assign low_next = !low_r ? '0 : (int'(o_state.low_cnt) == LOW_MAX) ? o_state.low_cnt :
      o_state.low_cnt + 1'b1;

  always_ff @(posedge i_clk) begin
    if (i_mul_valid && (i_mul_tag == MT_FLOOR_LO)) begin
      floor_lo_r <= FLOOR_PROD_W'(i_mul_product);
    end
    if (i_mul_valid && (i_mul_tag == MT_FLOOR_HI)) begin
      floor_hi_r <= FLOOR_PROD_W'(i_mul_product);
    end
    if (i_busy && (int'(i_step) == STEP_FLOOR_SUM)) begin
      floor_top_r <= FLOOR_TOP_W'(floor_hi_r) + FLOOR_TOP_W'(floor_lo_r[FLOOR_PROD_W-1:FLOOR_SPLIT]);
      floor_bottom_r <= floor_lo_r[FLOOR_SPLIT-1:0];
    end
    if (i_busy && (int'(i_step) == STEP_LOW)) begin
      low_r <= (FLOOR_TOP_W'(win_top) < floor_top_r) ||
          ((FLOOR_TOP_W'(win_top) == floor_top_r) && (win_bottom < floor_bottom_r));
    end
    if (i_busy && (int'(i_step) == STEP_LOSS)) begin
      loss_r <= test_r && (low_next >= out_n);
    end
  end

  assign o_loss = loss_r;

  // SIDE PEAK AND SLIPS
  logic side_hit;
  logic [SP_W_W-1:0] side_next;
  logic side_end_r;
  logic side_peak_r;
  logic side_advance_r;
  logic slip_r;
  logic [ANG_W:0] phase_mag;

  assign side_hit = (i_rep.pwr_ve > i_rep.pwr_p) || (i_rep.pwr_vl > i_rep.pwr_p);
  assign side_next = o_state.sp.cnt + 1'b1;
  assign phase_mag = i_rep.phase_err[ANG_W-1] ? -(ANG_W + 1)'(i_rep.phase_err) :
      (ANG_W + 1)'(i_rep.phase_err);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_WIN)) begin
      side_end_r <= i_cfg.boc && !skip && !held_r && (side_next >= sp_w);
      slip_r <= i_rep.closed && pll && (phase_mag > (ANG_W + 1)'(i_prof.slip_th));
    end
    if (i_busy && (int'(i_step) == STEP_WIN_END)) begin
      side_peak_r <= side_end_r && (o_state.sp.hits >= sp_n);
      side_advance_r <= (o_state.sp.ve > o_state.sp.vl);
    end
  end

  assign o_side_peak = side_peak_r;
  assign o_side_advance = side_advance_r;
  assign o_slip = slip_r;

  // POSITIONS
  // A remainder is the value minus the length times floor(value * ceil(2^24
  // / length) / 2^24). The first gives the bit position of a data channel or
  // the interval place of a pilot, the second a pilot's true index t.
  logic [QUOT_W-1:0] quot_r;
  logic [QUOT_W-1:0] quot_len_r;
  logic [QUOT_W-1:0] true_quot_r;
  logic [QUOT_W-1:0] true_quot_len_r;
  logic [BIN_W-1:0] pos_r;
  logic [SEC_W-1:0] true_idx_r;
  logic [NW_M_W-1:0] place_r;
  logic [HIST_CNT_W-1:0] bin_next_r;
  logic trans_r;  // a sign change between continuous PLL reports

  always_ff @(posedge i_clk) begin
    if (i_mul_valid && (i_mul_tag == MT_BIT_POS)) begin
      quot_r <= i_mul_product[RECIP_SHIFT+:QUOT_W];
    end
    if (i_mul_valid && (i_mul_tag == MT_TRUE_IDX)) begin
      true_quot_r <= i_mul_product[RECIP_SHIFT+:QUOT_W];
    end
    if (i_busy && (int'(i_step) == STEP_QUOT_B)) begin
      quot_len_r <= QUOT_W'(quot_r * interval);
    end
    if (i_busy && (int'(i_step) == STEP_BIT_POS)) begin
      pos_r <= BIN_W'(pos_in_r - quot_len_r);
      true_quot_len_r <= QUOT_W'(true_quot_r * i_sec_len);
    end
    if (i_busy && (int'(i_step) == STEP_TRUE_IDX)) begin
      true_idx_r <= SEC_W'(true_in_r - true_quot_len_r);
    end
    if (i_busy && (int'(i_step) == STEP_BIN)) begin
      bin_next_r <= o_state.bs.hist[(int'(pos_r)<HIST_BINS)?pos_r : '0] + 1'b1;
      if (!data) begin
        place_r <= NW_M_W'(pos_r);
      end else if (pos_r >= o_state.edge_bin) begin
        place_r <= NW_M_W'(pos_r - o_state.edge_bin);
      end else begin
        place_r <= NW_M_W'(pos_r + bit_len - o_state.edge_bin);
      end
    end
    if (i_busy && (int'(i_step) == STEP_WIN)) begin
      trans_r <= pll && cont_r && !skip && o_state.sign_valid && (negative != o_state.sign);
    end
  end

  // BIT SYNC
  // The maximum bin, its count and the runner-up follow each increment.
  logic candidate;
  logic sync_one;  // B = 1 syncs at the first PLL report
  logic [BIN_W-1:0] max_bin;
  logic [HIST_CNT_W-1:0] max_cnt;
  logic [HIST_CNT_W-1:0] runner;
  logic found_hist;
  logic bit_found_r;
  logic [EPOCH_W-1:0] edge_epoch_r;

  assign candidate = data && (bit_len >= BIT_LEN_W'(2)) && !o_state.sync && trans_r;
  assign sync_one  = data && (bit_len == BIT_LEN_W'(1)) && !o_state.sync && pll;

  always_comb begin
    max_bin = o_state.bs.max_bin;
    max_cnt = o_state.bs.max_cnt;
    runner  = o_state.bs.runner;
    if (pos_r == o_state.bs.max_bin) begin
      max_cnt = bin_next_r;
    end else if (bin_next_r > o_state.bs.max_cnt) begin
      max_bin = pos_r;
      max_cnt = bin_next_r;
      runner  = o_state.bs.max_cnt;
    end else if (bin_next_r > o_state.bs.runner) begin
      runner = bin_next_r;
    end
  end

  assign found_hist = (max_cnt >= i_prof.bs_min) && ((max_cnt - runner) >= i_prof.bs_gap);

  // The phase of the report's epoch is its place in the bit, counted from
  // the edge bin found by now, or the pilot's true index. The edge is the
  // report's epoch less its phase, the first epoch of its bit or secondary
  // period.
  logic [SEC_W-1:0] phase_r;

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_HIST)) begin
      bit_found_r <= (candidate && found_hist) || sync_one;
    end
    if (i_busy && (int'(i_step) == STEP_EDGE + 1)) begin
      edge_epoch_r <= epoch - EPOCH_W'(phase_r);
    end
    if (i_busy && (int'(i_step) == STEP_EDGE)) begin
      if (!o_state.sync) begin
        phase_r <= '0;
      end else if (!data) begin
        phase_r <= true_idx_r;
      end else if (pos_r >= o_state.edge_bin) begin
        phase_r <= SEC_W'(pos_r - o_state.edge_bin);
      end else begin
        phase_r <= SEC_W'(pos_r) + SEC_W'(bit_len) - SEC_W'(o_state.edge_bin);
      end
    end
  end

  assign o_phase = phase_r;

  assign o_bit_found = bit_found_r;
  assign o_edge_epoch = edge_epoch_r;

  // NWPR INTERVAL SUMS
  // They run once sync was found at an earlier report. A bit end of a data
  // channel is a bit event whether or not its interval is ok.
  logic place_zero;
  logic ok_next;
  logic bit_end;
  logic signed [NW_SUM_W-1:0] si_next;
  logic signed [NW_SUM_W-1:0] sq_next;
  logic [NW_W_W-1:0] sw_next;
  logic acc_r;
  logic est_r;
  logic bit_event_r;
  logic bit_valid_r;
  logic bit_sign_r;
  logic [NW_K_W:0] nw_cnt_next;

  assign place_zero = (place_r == '0);
  assign nw_cnt_next = (NW_K_W + 1)'(o_state.nw.cnt) + 1'b1;
  assign ok_next = (place_zero || o_state.nw.ok) && !skip && (place_zero || cont_r);
  assign bit_end = (place_r == interval - 1'b1);
  assign si_next = (place_zero ? '0 : o_state.nw.si) + NW_SUM_W'(i_rep.prompt_i >>> NW_SHIFT);
  assign sq_next = (place_zero ? '0 : o_state.nw.sq) + NW_SUM_W'(i_rep.prompt_q >>> NW_SHIFT);
  assign sw_next = (place_zero ? '0 : o_state.nw.sw) + NW_W_W'(i_rep.pwr_p);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_HIST)) begin
      acc_r <= o_state.nw_run && bit_end && ok_next;
      est_r <= o_state.nw_run && bit_end && ok_next && (nw_cnt_next >= (NW_K_W + 1)'(nw_k));
      bit_event_r <= o_state.nw_run && data && bit_end;
      bit_valid_r <= ok_next && pll;
      bit_sign_r <= si_next[NW_SUM_W-1];
    end
  end

  assign o_est = est_r;
  assign o_bit_event = bit_event_r;
  assign o_bit_valid = bit_valid_r;
  assign o_bit_sign = bit_sign_r;

  // NWPR ACCUMULATORS
  // ANB and AND take the two squares one after the other and AWB the
  // interval's wideband sum, each saturated once at the end to 52 bits
  // signed. M * AWB is built from two products.
  localparam logic [NB_W-1:0] ACC_MAX = {1'b0, {(NB_W - 1) {1'b1}}};
  localparam logic signed [ND_W-1:0] DIFF_MAX = {1'b0, {(ND_W - 1) {1'b1}}};
  localparam logic signed [ND_W-1:0] DIFF_MIN = {1'b1, {(ND_W - 1) {1'b0}}};
  localparam int MWB_TOP_W = MWB_W - CHUNK_W;

  logic [NW_ADD_W-1:0] wb_sum;
  logic [NW_ADD_W-1:0] square_i;
  logic [NW_ADD_W-1:0] square_q_r;
  logic [NW_ADD_W-1:0] nb_first;
  logic [NW_ADD_W-1:0] nb_sum;
  logic [NW_ADD_W-1:0] nd_first;
  logic signed [NW_ADD_W-1:0] nd_sum;
  logic [WB_LO_PROD_W-1:0] wb_lo_r;
  logic [WB_W-1:0] wb_new_r;
  logic [NB_W-1:0] nb_new_r;
  logic signed [ND_W-1:0] nd_new_r;
  logic [MWB_W-1:0] mwb_r;
  logic [MWB_TOP_W-1:0] mwb_top;

  assign square_i = NW_ADD_W'(i_mul_product[NW_SQ1_W-1:0]);

  sgn_lock_add #(
      .WIDTH(NW_ADD_W)
  ) u_wb_add (
      .i_clk(i_clk),
      .i_sub(1'b0),
      .i_a  (NW_ADD_W'(o_state.nw.awb)),
      .i_b  (NW_ADD_W'(o_state.nw.sw)),
      .o_sum(wb_sum)
  );

  sgn_lock_add #(
      .WIDTH(NW_ADD_W)
  ) u_nb_first (
      .i_clk(i_clk),
      .i_sub(1'b0),
      .i_a  (NW_ADD_W'(o_state.nw.anb)),
      .i_b  (square_i),
      .o_sum(nb_first)
  );

  sgn_lock_add #(
      .WIDTH(NW_ADD_W)
  ) u_nb_second (
      .i_clk(i_clk),
      .i_sub(1'b0),
      .i_a  (nb_first),
      .i_b  (square_q_r),
      .o_sum(nb_sum)
  );

  sgn_lock_add #(
      .WIDTH(NW_ADD_W)
  ) u_nd_first (
      .i_clk(i_clk),
      .i_sub(1'b0),
      .i_a  (NW_ADD_W'(o_state.nw.andf)),
      .i_b  (square_i),
      .o_sum(nd_first)
  );

  sgn_lock_add #(
      .WIDTH(NW_ADD_W)
  ) u_nd_second (
      .i_clk(i_clk),
      .i_sub(1'b1),
      .i_a  (nd_first),
      .i_b  (square_q_r),
      .o_sum(nd_sum)
  );

  assign wb_sat  = (wb_sum[NW_ADD_W-1:WB_W-1] != '0) ? ACC_MAX : wb_sum[WB_W-1:0];
  assign mwb_top = MWB_TOP_W'(i_mul_product) + MWB_TOP_W'(wb_lo_r[WB_LO_PROD_W-1:CHUNK_W]);

  always_ff @(posedge i_clk) begin
    if (i_busy && (int'(i_step) == STEP_WB_MUL)) begin
      wb_new_r <= wb_sat;
    end
    if (i_mul_valid && (i_mul_tag == MT_NB_Q)) begin
      square_q_r <= NW_ADD_W'(i_mul_product[NW_SQ1_W-1:0]);
    end
    if (i_mul_valid && (i_mul_tag == MT_WB_LO)) begin
      wb_lo_r <= WB_LO_PROD_W'(i_mul_product);
    end
    if (i_mul_valid && (i_mul_tag == MT_WB_HI)) begin
      mwb_r <= {mwb_top, wb_lo_r[CHUNK_W-1:0]};
    end
    if (i_busy && (int'(i_step) == STEP_SUMS - 1)) begin
      nb_new_r <= (nb_sum[NW_ADD_W-1:NB_W-1] != '0) ? ACC_MAX : nb_sum[NB_W-1:0];
      if (nd_sum > NW_ADD_W'(DIFF_MAX)) begin
        nd_new_r <= DIFF_MAX;
      end else if (nd_sum < NW_ADD_W'(DIFF_MIN)) begin
        nd_new_r <= DIFF_MIN;
      end else begin
        nd_new_r <= ND_W'(nd_sum);
      end
    end
  end

  assign o_nb  = nb_new_r;
  assign o_nd  = nd_new_r;
  assign o_wb  = wb_new_r;
  assign o_mwb = mwb_r;

  // STATE WRITES
  // Each step writes the fields it has just computed, or those registered
  // one step before.
  always_ff @(posedge i_clk) begin
    if (i_busy) begin
      if (int'(i_step) == STEP_LOAD) begin
        o_state <= loaded;
        o_state.prev_epoch <= epoch;
        if (released) begin
          o_state.off_hold <= 1'b0;
          o_state.sp <= '0;
        end
        if (edge_due) begin
          o_state.edge_held <= 1'b0;
        end
      end
      if (int'(i_step) == STEP_WIN) begin
        o_state.wp <= o_state.wp + WIN_SUM_W'(i_rep.pwr_p);
        o_state.wve <= o_state.wve + WIN_SUM_W'(i_rep.pwr_ve);
        o_state.wvl <= o_state.wvl + WIN_SUM_W'(i_rep.pwr_vl);
        o_state.win_cnt <= win_next;
        o_state.nc <= (int'(o_state.nc) == NC_MAX) ? o_state.nc : o_state.nc + 1'b1;
        o_state.sign <= negative;
        o_state.sign_valid <= pll && !skip;
        if (i_cfg.boc && !skip && !held_r) begin
          o_state.sp.cnt  <= side_next;
          o_state.sp.hits <= o_state.sp.hits + SP_W_W'(side_hit);
          o_state.sp.ve   <= o_state.sp.ve + WIN_SUM_W'(i_rep.pwr_ve);
          o_state.sp.vl   <= o_state.sp.vl + WIN_SUM_W'(i_rep.pwr_vl);
        end
      end
      if (int'(i_step) == STEP_WIN_END) begin
        if (win_end_r) begin
          o_state.wp <= '0;
          o_state.wve <= '0;
          o_state.wvl <= '0;
          o_state.win_cnt <= '0;
          if (!o_state.lost && o_state.hold) begin
            o_state.hold_cnt <= hold_next;
            o_state.hold <= !hold_done;
          end
        end
        if (side_end_r) begin
          o_state.sp <= '0;
        end
        if (side_end_r && (o_state.sp.hits >= sp_n)) begin
          o_state.off_hold <= 1'b1;
          o_state.off_end  <= epoch + EPOCH_W'(OFS_AHEAD);
        end
      end
      if (int'(i_step) == STEP_BIT_POS + 1) begin
        if (data) begin
          o_state.pos <= pos_r;
        end
      end
      if (int'(i_step) == STEP_TRUE_IDX + 1) begin
        o_state.true_idx <= true_idx_r;
      end
      if (int'(i_step) == STEP_FLOOR) begin
        o_state.nf <= NF_STATE_W'(nf_sum);
      end
      if (int'(i_step) == STEP_LOSS) begin
        if (test_r) begin
          o_state.low_cnt <= low_next;
          o_state.lost <= (low_next >= out_n);
        end
      end
      if (int'(i_step) == STEP_HIST) begin
        if (candidate) begin
          o_state.bs.hist[pos_r] <= bin_next_r;
          o_state.bs.max_bin <= max_bin;
          o_state.bs.max_cnt <= max_cnt;
          o_state.bs.runner <= runner;
          if (found_hist) begin
            o_state.sync <= 1'b1;
            o_state.edge_bin <= max_bin;
          end else if (int'(max_cnt) == HIST_MAX) begin
            o_state.bs.hist <= '0;
            o_state.bs.max_bin <= '0;
            o_state.bs.max_cnt <= '0;
            o_state.bs.runner <= '0;
          end
        end else if (sync_one) begin
          o_state.sync <= 1'b1;
          o_state.edge_bin <= '0;
        end
        if (o_state.nw_run) begin
          o_state.nw.ok <= ok_next;
          o_state.nw.si <= si_next;
          o_state.nw.sq <= sq_next;
          o_state.nw.sw <= sw_next;
        end
      end
      if (int'(i_step) == STEP_SUMS) begin
        if (acc_r && est_r) begin
          o_state.nw.anb  <= '0;
          o_state.nw.andf <= '0;
          o_state.nw.awb  <= '0;
          o_state.nw.cnt  <= '0;
        end else if (acc_r) begin
          o_state.nw.anb  <= nb_new_r;
          o_state.nw.andf <= nd_new_r;
          o_state.nw.awb  <= wb_new_r;
          o_state.nw.cnt  <= o_state.nw.cnt + 1'b1;
        end
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_quot_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_QUOT |->
      i_mul_valid && i_mul_tag == MT_BIT_POS)
  else $error("sgn_lock_track quotient not at its step");

  a_floor_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_FLOOR_HI |->
      i_mul_valid && i_mul_tag == MT_FLOOR_HI)
  else $error("sgn_lock_track noise-floor product not at its step");

  a_square_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_SQ_I |->
      i_mul_valid && i_mul_tag == MT_NB_I)
  else $error("sgn_lock_track square not at its step");

  a_square_q_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_SQ_Q |->
      i_mul_valid && i_mul_tag == MT_NB_Q)
  else $error("sgn_lock_track second square not at its step");

  a_wb_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_WB_HI |->
      i_mul_valid && i_mul_tag == MT_WB_HI)
  else $error("sgn_lock_track M * AWB not at its step");

  a_bit_len :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) >= STEP_LOAD |->
      bit_len != '0)
  else $error("sgn_lock_track bit length of zero");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_BIN |->
      NW_M_W'(pos_r) < interval)
  else $error("sgn_lock_track position %0d not below the interval", pos_r);

  // The maximum bin holds the largest count, so no increment passes 63.
  a_hist_max :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_HIST &&
      candidate |-> o_state.bs.hist[pos_r] <= o_state.bs.max_cnt && o_state.bs.runner <= o_state.bs.max_cnt)
  else $error("sgn_lock_track histogram bin above the maximum count");

  a_nf_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_busy && int'(i_step) == STEP_FLOOR |->
      nf_sum[NF_W:NF_STATE_W] == '0)
  else $error("sgn_lock_track noise floor outside the tap power range");
`endif

endmodule
