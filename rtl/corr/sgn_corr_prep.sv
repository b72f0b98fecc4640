// Read-ahead preparation of a slot: arm decision, due updates and NCO start.
module sgn_corr_prep
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_ra_busy,
    input  logic      [         CYCLE_W-1:0] i_ra_cycle,
    input  logic      [          SLOT_W-1:0] i_ra_slot,
    input  blk_desc_t                        i_ra_desc,
    input  logic                             i_active,
    input  logic                             i_reinit,
    input  logic      [           CTX_W-1:0] i_word,
    // The generator lead and the code fields of the configuration go to the
    // code generator, and the seq toggles are replaced by the written flags
    // of the command RAM.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_head_t                        i_head,
    input  chan_cfg_t                        i_cfg,
    input  rate_upd_t                        i_upd,
    input  code_ofs_t                        i_ofs,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                             o_start,
    output logic                             o_target_we,
    output logic      [IDX_W+TGT_FRAC_W-1:0] o_target,
    output nco_init_t                        o_init,
    output slot_t                            o_slot
);

  localparam int DIFF_W = IDX_W + 1;
  localparam int NEAR_W = GAP_W + 2;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int TGT_W = IDX_W + TGT_FRAC_W;
  localparam int HALF_W = TGT_W / 2;
  localparam int PERIOD_W = PERIOD_INT_W + TGT_FRAC_W;

  // Multiplier issue cycles of the read-ahead, once both rate words are in.
  localparam int MUL_CODE_NOW = RD_RATE + 1;
  localparam int MUL_CODE_AFTER = RD_RATE + 2;
  localparam int MUL_CARR_NOW = RD_RATE + 3;
  localparam int MUL_CARR_AFTER = RD_RATE + 4;
  localparam int MUL_START_LO = RD_RATE + 5;
  localparam int MUL_START_HI = RD_RATE + 6;
  localparam int MUL_LAT = 2;
  localparam int INIT_CYCLE = RD_PHASE;
  localparam int LAG_HALF_W = TGT_FRAC_W / 2;
  localparam int START_SUM_W = LAG_HALF_W + RATE_W + 1;  // half lag times rate

  function automatic logic at_cycle(input logic busy, input logic [CYCLE_W-1:0] cycle,
                                    input int target);
    return busy && (int'(cycle) == target);
  endfunction

  // CONTEXT WORDS
  // The engine has already replaced the words of a new tag.
  logic [TGT_W-1:0] word_target;
  logic [PERIOD_W-1:0] word_period;
  ctx_rate_t word_rate;
  ctx_cyc_t word_cyc;
  ctx_phase_t word_phase;
  // spare bits
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_period_t raw_period;
  /* verilator lint_on UNUSEDSIGNAL */

  assign raw_period  = ctx_period_t'(i_word);
  assign word_target = i_word;
  assign word_period = raw_period.period;
  assign word_rate   = ctx_rate_t'(i_word);
  assign word_cyc    = ctx_cyc_t'(i_word);
  assign word_phase  = ctx_phase_t'(i_word);

  // ARM AND UPDATE CHECKS
  logic is_run_r;
  logic is_armed_r;
  logic [DIFF_W-1:0] ceil_diff;
  logic diff_neg_r;
  logic diff_far_r;
  logic [NEAR_W-1:0] diff_near_r;
  logic upd_due_r;
  logic upd_late_r;
  logic ofs_due_r;
  logic ofs_late_r;
  logic [EPOCH_W-1:0] upd_ahead;
  logic [EPOCH_W-1:0] ofs_ahead;
  logic upd_pend;
  logic ofs_pend;
  logic [DIFF_W-1:0] target_ceil;

  assign upd_ahead = i_head.epoch - i_upd.epoch;
  assign ofs_ahead = i_head.epoch - i_ofs.epoch;
  assign upd_pend = (i_head.state == ST_RUN) && i_head.upd_pending;
  assign ofs_pend = (i_head.state == ST_RUN) && i_head.ofs_pending;
  assign target_ceil = {1'b0, word_target[TGT_W-1:TGT_FRAC_W]} +
      DIFF_W'(word_target[TGT_FRAC_W-1:0] != '0);
  assign ceil_diff = target_ceil - {1'b0, i_ra_desc.start_idx};

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_HEAD + 1)) begin
      is_run_r   <= (i_head.state == ST_RUN);
      is_armed_r <= (i_head.state == ST_ARMED);
      upd_late_r <= !upd_ahead[EPOCH_W-1];
      ofs_late_r <= !ofs_ahead[EPOCH_W-1];
      upd_due_r  <= upd_pend && (!upd_ahead[EPOCH_W-1] || (i_head.epoch + 1'b1 == i_upd.epoch));
      ofs_due_r  <= ofs_pend && (!ofs_ahead[EPOCH_W-1] || (i_head.epoch + 1'b1 == i_ofs.epoch));
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_TARGET)) begin
      diff_neg_r  <= ceil_diff[DIFF_W-1];
      diff_far_r  <= |ceil_diff[DIFF_W-2:NEAR_W];
      diff_near_r <= ceil_diff[NEAR_W-1:0];
    end
  end

  // START DECISION
  logic [NEAR_W-1:0] gap_end;
  logic [NEAR_W-1:0] after_gap_off;
  logic before_gap;
  logic in_gap;
  logic past_gap;
  logic start_go_r;
  logic advance_r;
  logic [OFF_W-1:0] start_off_r;
  logic late_r;
  marker_t marker;

  assign marker = i_ra_desc.marker;
  assign gap_end = NEAR_W'(marker.off) + NEAR_W'(marker.idx_cnt);
  assign after_gap_off = diff_near_r - NEAR_W'(marker.idx_cnt);
  assign before_gap = !marker.valid || (diff_near_r < NEAR_W'(marker.off));
  assign in_gap = marker.valid && !before_gap && (diff_near_r < gap_end);
  assign past_gap = marker.valid && (diff_near_r >= gap_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_go_r <= 1'b0;
      advance_r  <= 1'b0;
    end else if (at_cycle(i_ra_busy, i_ra_cycle, RD_TARGET + 1)) begin
      start_go_r <= is_armed_r && !diff_neg_r && !diff_far_r &&
          ((before_gap && (diff_near_r < NEAR_W'(BLOCK_LEN))) ||
           (past_gap && (after_gap_off < NEAR_W'(BLOCK_LEN))));
      advance_r <= is_armed_r && (diff_neg_r || (!diff_far_r && in_gap));
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_TARGET + 1)) begin
      start_off_r <= before_gap ? OFF_W'(diff_near_r) : OFF_W'(after_gap_off);
      late_r <= (upd_due_r && upd_late_r) || (ofs_due_r && ofs_late_r);
    end
  end

  // TARGET
  // The target is kept for the start fraction and for its write near the end
  // of the read-ahead, advanced by one period in place when the arm is late.
  logic [TGT_W-1:0] target_r;
  logic [HALF_W:0] target_lo_r;
  logic [PERIOD_W-HALF_W-1:0] period_hi_r;
  logic [HALF_W-1:0] target_hi_adv;

  assign target_hi_adv = target_r[TGT_W-1:HALF_W] + HALF_W'(period_hi_r) +
      HALF_W'(target_lo_r[HALF_W]);

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_TARGET)) begin
      target_r <= word_target;
    end else if (at_cycle(i_ra_busy, i_ra_cycle, RD_PERIOD + 1) && advance_r) begin
      target_r <= {target_hi_adv, target_lo_r[HALF_W-1:0]};
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_PERIOD)) begin
      target_lo_r <= {1'b0, target_r[HALF_W-1:0]} + (HALF_W + 1)'(word_period[HALF_W-1:0]);
      period_hi_r <= word_period[PERIOD_W-1:HALF_W];
    end
  end

  assign o_target_we = i_reinit || advance_r;
  assign o_target = target_r;

  // GAP PLACEMENT
  logic gap_en_r;
  logic init_gap_r;
  logic marker_en_r;
  logic [STEP_INT_W-1:0] mul_count_r;
  logic start_before_marker;

  assign start_before_marker = start_go_r && (start_off_r < marker.off);

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_TARGET + 2)) begin
      gap_en_r <= marker.valid && (marker.off != '0) && (is_run_r || start_before_marker);
      init_gap_r <= marker.valid && (marker.off == '0) && is_run_r;
      marker_en_r <= marker.valid && ((marker.off == '0) ? is_run_r :
          (is_run_r || start_before_marker));
      mul_count_r <= !marker.valid ? '0 : (marker.off == '0) ? STEP_INT_W'(marker.cnt) :
          STEP_INT_W'(marker.cnt) + 1'b1;
    end
  end

  // RATES
  logic signed [RATE_W-1:0] ofs_now_r;
  logic signed [RATE_W-1:0] carr_now_r;
  logic [RATE_W-1:0] code_now_r;
  logic [RATE_W-1:0] code_eff_now_r;
  logic [RATE_W-1:0] code_eff_after_r;
  logic signed [RATE_W-1:0] carr_after_r;
  logic [RATE_W-1:0] code_after_r;
  logic [RATE_W-1:0] code_upd;

  assign code_upd = upd_due_r ? i_upd.code_rate : word_rate.code_rate;

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_CYC)) begin
      ofs_now_r <= word_cyc.ofs_rate;
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, RD_RATE)) begin
      carr_now_r <= word_rate.carr_rate;
      code_now_r <= word_rate.code_rate;
      code_eff_now_r <= word_rate.code_rate + (i_head.ofs_active ? ofs_now_r : '0);
      code_after_r <= code_upd;
      carr_after_r <= upd_due_r ? i_upd.carr_rate : word_rate.carr_rate;
      code_eff_after_r <= code_upd + (ofs_due_r ? i_ofs.ofs_rate : '0);
    end
  end

  // SHARED MULTIPLIER
  // One pipelined multiplier per engine computes the four gap steps and the
  // start fraction in turn. The multiplier is as wide as a gap count, so the
  // 16-bit start lag goes through it in two halves.
  logic signed [MUL_A_W-1:0] mul_a_r;
  logic signed [MUL_B_W-1:0] mul_b_r;
  // The top product bits stay unused because no operand pair fills them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [MUL_P_W-1:0] mul_p_r;
  logic [START_SUM_W-1:0] start_sum;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STEP_W-1:0] code_gap_now_r;
  logic [STEP_W-1:0] code_gap_after_r;
  logic [STEP_W-1:0] carr_gap_now_r;
  logic [STEP_W-1:0] carr_gap_after_r;
  logic [PHASE_W-1:0] start_frac_r;
  logic [TGT_FRAC_W-1:0] start_lag;

  assign start_lag = -target_r[TGT_FRAC_W-1:0];

  // ((hi * 256 + lo) * rate) >> 16 is ((hi * rate) + ((lo * rate) >> 8)) >> 8,
  // and (lo * rate) >> 8 fits the fraction register until the high half
  // arrives.
  assign start_sum = START_SUM_W'(mul_p_r) + START_SUM_W'(start_frac_r);

  always_ff @(posedge i_clk) begin
    mul_a_r <= $signed(MUL_A_W'(mul_count_r));
    mul_b_r <= '0;
    case (i_ra_busy ? int'(i_ra_cycle) : 0)
      MUL_CODE_NOW: mul_b_r <= $signed({1'b0, code_eff_now_r});
      MUL_CODE_AFTER: mul_b_r <= $signed({1'b0, code_eff_after_r});
      MUL_CARR_NOW: mul_b_r <= MUL_B_W'(carr_now_r);
      MUL_CARR_AFTER: mul_b_r <= MUL_B_W'(carr_after_r);
      MUL_START_HI: begin
        mul_a_r <= $signed(MUL_A_W'(start_lag[TGT_FRAC_W-1:LAG_HALF_W]));
        mul_b_r <= $signed({1'b0, code_now_r});
      end
      MUL_START_LO: begin
        mul_a_r <= $signed(MUL_A_W'(start_lag[LAG_HALF_W-1:0]));
        mul_b_r <= $signed({1'b0, code_now_r});
      end
      default: ;
    endcase
    mul_p_r <= mul_a_r * mul_b_r;
  end

  always_ff @(posedge i_clk) begin
    if (i_ra_busy) begin
      case (int'(i_ra_cycle))
        MUL_CODE_NOW + MUL_LAT: code_gap_now_r <= STEP_W'(mul_p_r);
        MUL_CODE_AFTER + MUL_LAT: code_gap_after_r <= STEP_W'(mul_p_r);
        MUL_CARR_NOW + MUL_LAT: carr_gap_now_r <= STEP_W'(mul_p_r);
        MUL_CARR_AFTER + MUL_LAT: carr_gap_after_r <= STEP_W'(mul_p_r);
        MUL_START_LO + MUL_LAT: start_frac_r <= mul_p_r[LAG_HALF_W+:PHASE_W];
        MUL_START_HI + MUL_LAT: start_frac_r <= start_sum[LAG_HALF_W+:PHASE_W];
        default: ;
      endcase
    end
  end

  // NCO START VALUES
  // A marker at offset 0 is advanced here, before the first sample, with the
  // rates of the context.
  logic [PHASE_W-1:0] init_frac_r;
  logic init_carry_r;
  logic [STEP_INT_W-1:0] init_int_pre_r;
  logic [STEP_INT_W-1:0] init_int_r;
  logic [PHASE_W-1:0] init_phase_r;
  logic init_carr_carry_r;
  logic [CYC_W-1:0] init_carr_hi_r;
  logic signed [LIM_W-1:0] lim_now_r;
  logic signed [LIM_W-1:0] lim_after_r;
  logic signed [LIM_W-1:0] lim_init;
  logic init_ge_len_r;
  logic init_ge_len_m1_r;

  assign lim_init = LIM_W'(i_cfg.len_m1) - LIM_W'(init_int_r);

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, INIT_CYCLE)) begin
      {init_carry_r, init_frac_r} <= {1'b0, word_phase.code_frac} +
          {1'b0, init_gap_r ? code_gap_now_r[PHASE_W-1:0] : '0};
      init_int_pre_r <= init_gap_r ? code_gap_now_r[STEP_W-1:PHASE_W] : '0;
      {init_carr_carry_r, init_phase_r} <= {1'b0, word_phase.carr_phase} +
          {1'b0, init_gap_r ? carr_gap_now_r[PHASE_W-1:0] : '0};
      init_carr_hi_r <= init_gap_r ? CYC_W'(signed'(carr_gap_now_r[STEP_W-1:PHASE_W])) : '0;
      lim_now_r <= LIM_W'(i_cfg.len_m1) - LIM_W'(code_gap_now_r[STEP_W-1:PHASE_W]);
      lim_after_r <= LIM_W'(i_cfg.len_m1) - LIM_W'(code_gap_after_r[STEP_W-1:PHASE_W]);
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, INIT_CYCLE + 1)) begin
      init_int_r <= init_int_pre_r + STEP_INT_W'(init_carry_r);
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, INIT_CYCLE + 2)) begin
      init_ge_len_r    <= $signed({2'b00, i_head.chip}) > lim_init;
      init_ge_len_m1_r <= $signed({2'b00, i_head.chip}) >= lim_init;
    end
  end

  // SLOT ASSEMBLY
  // The cycle word is on the RAM output again in the load cycle. A start
  // replaces the NCO values with chip 0 of the arm epoch.
  logic [  SEC_W-1:0] sec_next;
  logic [EPOCH_W-1:0] epoch_start;
  logic [  SEC_W-1:0] sec_start;

  assign sec_next = (i_head.sec_idx == i_cfg.sec_len_m1) ? '0 : i_head.sec_idx + 1'b1;
  assign epoch_start = advance_r ? i_head.epoch + 1'b1 : i_head.epoch;
  assign sec_start = advance_r ? sec_next : i_head.sec_idx;

  always_comb begin
    o_init = '{
        run_before: is_run_r,
        code_frac: init_frac_r,
        chip: i_head.chip,
        carry: i_head.carry,
        step_int: init_int_r,
        ge_len: init_ge_len_r,
        ge_len_m1: init_ge_len_m1_r,
        epoch: epoch_start,
        sec_idx: sec_start,
        carr_phase: init_phase_r,
        carr_carry: init_carr_carry_r,
        carr_hi: init_carr_hi_r,
        carr_cyc: word_cyc.carr_cyc
    };
    if (start_go_r) begin
      o_init.code_frac  = start_frac_r;
      o_init.chip       = '0;
      o_init.carry      = 1'b0;
      o_init.step_int   = '0;
      o_init.ge_len     = 1'b0;
      o_init.ge_len_m1  = 1'b0;
      o_init.carr_phase = '0;
      o_init.carr_carry = 1'b0;
      o_init.carr_hi    = '0;
      o_init.carr_cyc   = '0;
    end
  end

  always_comb begin
    o_slot = '{
        slot: i_ra_slot,
        active: i_active,
        tag: i_head.tag,
        state: start_go_r ? ST_RUN : i_head.state,
        band: i_cfg.band,
        len_m1: i_cfg.len_m1,
        sec_len_m1: i_cfg.sec_len_m1,
        start_en: start_go_r,
        start_off: start_off_r,
        carr_now: carr_now_r,
        carr_after: carr_after_r,
        code_now: code_now_r,
        code_after: code_after_r,
        code_eff_now: code_eff_now_r,
        code_eff_after: code_eff_after_r,
        code_gap_now: code_gap_now_r,
        code_gap_after: code_gap_after_r,
        carr_gap_now: carr_gap_now_r,
        carr_gap_after: carr_gap_after_r,
        lim_now: lim_now_r,
        lim_after: lim_after_r,
        gap_en: gap_en_r,
        gap_pos: marker.off - 1'b1,
        marker_en: marker_en_r,
        marker_valid: marker.valid,
        marker_off: marker.off,
        marker_cnt: marker.cnt,
        marker_idx_cnt: marker.idx_cnt,
        time_lost: i_ra_desc.time_lost,
        start_idx: i_ra_desc.start_idx,
        meas_en: i_ra_desc.meas_valid,
        meas_off: i_ra_desc.meas_off,
        at_start: start_go_r || i_head.at_start,
        first: start_go_r || i_head.first,
        late: late_r,
        ofs_now: i_head.ofs_active,
        ofs_rate_now: ofs_now_r,
        ofs_after: ofs_due_r,
        ofs_rate_after: ofs_due_r ? i_ofs.ofs_rate : ofs_now_r,
        sec_set_after: ofs_due_r && i_ofs.sec_set,
        sec_idx_after: i_ofs.sec_idx,
        upd_pending_now: i_head.upd_pending,
        upd_pending_after: i_head.upd_pending && !upd_due_r,
        ofs_pending_now: i_head.ofs_pending,
        ofs_pending_after: i_head.ofs_pending && !ofs_due_r
    };
  end

  assign o_start = start_go_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic at_load;
  assign at_load = at_cycle(i_ra_busy, i_ra_cycle, SLOT_LOAD_CYCLE);

  property p_start_in_block;
    @(posedge i_clk) disable iff (!i_rst_n) at_load && start_go_r |-> is_armed_r;
  endproperty
  property p_start_or_advance;
    @(posedge i_clk) disable iff (!i_rst_n) at_load |-> !(start_go_r && advance_r);
  endproperty
  a_start_in_block :
  assert property (p_start_in_block);
  a_start_or_advance :
  assert property (p_start_or_advance)
  else $error("sgn_corr_prep channel both starts and advances its target");
`endif

endmodule
