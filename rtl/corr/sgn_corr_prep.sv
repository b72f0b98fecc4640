// Read-ahead preparation of a slot: arm decision, due updates and NCO start.
module sgn_corr_prep
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_ra_busy,
    input  logic      [CYCLE_W-1:0] i_ra_cycle,
    input  logic      [ SLOT_W-1:0] i_ra_slot,
    input  blk_desc_t               i_ra_desc,
    // The generator state is read by the code generator.
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctx_t                    i_ctx,
    // The code fields of the configuration go to the code generator, and the
    // seq toggles are replaced by the written flags of the command RAMs.
    input  chan_cfg_t               i_cfg,
    input  rate_upd_t               i_upd,
    input  code_ofs_t               i_ofs,
    /* verilator lint_on UNUSEDSIGNAL */
    output slot_t                   o_slot
);

  localparam int DIFF_W = IDX_W + 1;
  localparam int NEAR_W = GAP_W + 2;
  localparam int MUL_P_W = MUL_A_W + MUL_B_W;
  localparam int TGT_W = IDX_W + TGT_FRAC_W;
  localparam int HALF_W = TGT_W / 2;

  // Multiplier issue cycles of the read-ahead.
  localparam int MUL_CODE_NOW = 5;
  localparam int MUL_CODE_AFTER = 6;
  localparam int MUL_CARR_NOW = 7;
  localparam int MUL_CARR_AFTER = 8;
  localparam int MUL_START = 9;
  localparam int MUL_LAT = 2;
  localparam int INIT_CYCLE = MUL_START + MUL_LAT + 1;

  function automatic logic at_cycle(input logic busy, input logic [CYCLE_W-1:0] cycle,
                                    input int target);
    return busy && (int'(cycle) == target);
  endfunction

  // ARM AND UPDATE CHECKS
  logic is_run_r;
  logic is_armed_r;
  logic signed [DIFF_W-1:0] ceil_diff_r;
  logic upd_due_r;
  logic upd_late_r;
  logic ofs_due_r;
  logic ofs_late_r;
  logic [EPOCH_W-1:0] upd_ahead;
  logic [EPOCH_W-1:0] ofs_ahead;
  logic upd_pend;
  logic ofs_pend;

  assign upd_ahead = i_ctx.epoch - i_upd.epoch;
  assign ofs_ahead = i_ctx.epoch - i_ofs.epoch;
  assign upd_pend  = (i_ctx.state == ST_RUN) && i_ctx.upd_pending;
  assign ofs_pend  = (i_ctx.state == ST_RUN) && i_ctx.ofs_pending;

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, 2)) begin
      is_run_r <= (i_ctx.state == ST_RUN);
      is_armed_r <= (i_ctx.state == ST_ARMED);
      ceil_diff_r <= $signed(
          {1'b0, i_ctx.target[TGT_W-1:TGT_FRAC_W]}
      ) + $signed(
          DIFF_W'(i_ctx.target[TGT_FRAC_W-1:0] != '0)
      ) - $signed(
          {1'b0, i_ra_desc.start_idx}
      );
      upd_late_r <= !upd_ahead[EPOCH_W-1];
      ofs_late_r <= !ofs_ahead[EPOCH_W-1];
      upd_due_r <= upd_pend && (!upd_ahead[EPOCH_W-1] || (i_ctx.epoch + 1'b1 == i_upd.epoch));
      ofs_due_r <= ofs_pend && (!ofs_ahead[EPOCH_W-1] || (i_ctx.epoch + 1'b1 == i_ofs.epoch));
    end
  end

  // START DECISION
  logic diff_neg;
  logic diff_far;
  logic [NEAR_W-1:0] diff_near;
  logic [NEAR_W-1:0] gap_end;
  logic [NEAR_W-1:0] after_gap_off;
  logic before_gap;
  logic in_gap;
  logic past_gap;
  logic start_go_r;
  logic advance_r;
  logic [OFF_W-1:0] start_off_r;
  logic late_r;
  logic [RATE_W-1:0] code_eff_now_r;
  logic [RATE_W-1:0] code_eff_after_r;
  logic signed [RATE_W-1:0] carr_after_r;
  logic [RATE_W-1:0] code_after_r;
  marker_t marker;

  assign marker = i_ra_desc.marker;
  assign diff_neg = ceil_diff_r[DIFF_W-1];
  assign diff_far = |ceil_diff_r[DIFF_W-2:NEAR_W];
  assign diff_near = ceil_diff_r[NEAR_W-1:0];
  assign gap_end = NEAR_W'(marker.off) + NEAR_W'(marker.idx_cnt);
  assign after_gap_off = diff_near - NEAR_W'(marker.idx_cnt);
  assign before_gap = !marker.valid || (diff_near < NEAR_W'(marker.off));
  assign in_gap = marker.valid && !before_gap && (diff_near < gap_end);
  assign past_gap = marker.valid && (diff_near >= gap_end);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_go_r <= 1'b0;
      advance_r  <= 1'b0;
    end else if (at_cycle(i_ra_busy, i_ra_cycle, 3)) begin
      start_go_r <= is_armed_r && !diff_neg && !diff_far &&
          ((before_gap && (diff_near < NEAR_W'(BLOCK_LEN))) ||
           (past_gap && (after_gap_off < NEAR_W'(BLOCK_LEN))));
      advance_r <= is_armed_r && (diff_neg || (!diff_far && in_gap));
    end
  end

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, 3)) begin
      start_off_r <= before_gap ? OFF_W'(diff_near) : OFF_W'(after_gap_off);
      late_r <= (upd_due_r && upd_late_r) || (ofs_due_r && ofs_late_r);
      code_eff_now_r <= i_ctx.code_rate + (i_ctx.ofs_active ? i_ctx.ofs_rate : '0);
      code_after_r <= upd_due_r ? i_upd.code_rate : i_ctx.code_rate;
      carr_after_r <= upd_due_r ? i_upd.carr_rate : i_ctx.carr_rate;
      code_eff_after_r <= (upd_due_r ? i_upd.code_rate : i_ctx.code_rate) +
          (ofs_due_r ? i_ofs.ofs_rate : '0);
    end
  end

  // GAP PLACEMENT AND CATCH-UP
  logic gap_en_r;
  logic init_gap_r;
  logic marker_en_r;
  logic [STEP_INT_W-1:0] mul_count_r;
  logic [HALF_W:0] target_lo_r;
  logic [TGT_W-1:0] target_adv_r;
  logic [IDX_W-1:0] meas_idx_r;

  always_ff @(posedge i_clk) begin
    if (at_cycle(i_ra_busy, i_ra_cycle, 4)) begin
      gap_en_r <= marker.valid && (marker.off != '0) &&
          (is_run_r || (start_go_r && (start_off_r < marker.off)));
      init_gap_r <= marker.valid && (marker.off == '0) && is_run_r;
      marker_en_r <= marker.valid && ((marker.off == '0) ? is_run_r :
          (is_run_r || (start_go_r && (start_off_r < marker.off))));
      mul_count_r <= !marker.valid ? '0 : (marker.off == '0) ? STEP_INT_W'(marker.cnt) :
          STEP_INT_W'(marker.cnt) + 1'b1;
      target_lo_r <= {1'b0, i_ctx.target[HALF_W-1:0]} + (HALF_W + 1)'(i_ctx.period[HALF_W-1:0]);
      meas_idx_r <= i_ra_desc.start_idx + IDX_W'(i_ra_desc.meas_off) +
          ((marker.valid && (i_ra_desc.meas_off >= marker.off)) ? IDX_W'(marker.idx_cnt) : '0);
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, 5)) begin
      target_adv_r <= {
        i_ctx.target[TGT_W-1:HALF_W] + HALF_W'(i_ctx.period[$bits(
            i_ctx.period
        )-1:HALF_W]) + HALF_W'(target_lo_r[HALF_W]),
        target_lo_r[HALF_W-1:0]
      };
    end
  end

  // SHARED MULTIPLIER
  // One pipelined multiplier per engine computes the four gap steps and the
  // start fraction in turn.
  logic signed [MUL_A_W-1:0] mul_a_r;
  logic signed [MUL_B_W-1:0] mul_b_r;
  // The top product bits stay unused because no operand pair fills them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [MUL_P_W-1:0] mul_p_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [STEP_W-1:0] code_gap_now_r;
  logic [STEP_W-1:0] code_gap_after_r;
  logic [STEP_W-1:0] carr_gap_now_r;
  logic [STEP_W-1:0] carr_gap_after_r;
  logic [PHASE_W-1:0] start_frac_r;
  logic [TGT_FRAC_W-1:0] start_lag;

  assign start_lag = -i_ctx.target[TGT_FRAC_W-1:0];

  always_ff @(posedge i_clk) begin
    mul_a_r <= $signed(MUL_A_W'(mul_count_r));
    mul_b_r <= '0;
    case (i_ra_busy ? int'(i_ra_cycle) : 0)
      MUL_CODE_NOW: mul_b_r <= $signed({1'b0, code_eff_now_r});
      MUL_CODE_AFTER: mul_b_r <= $signed({1'b0, code_eff_after_r});
      MUL_CARR_NOW: mul_b_r <= MUL_B_W'(i_ctx.carr_rate);
      MUL_CARR_AFTER: mul_b_r <= MUL_B_W'(carr_after_r);
      MUL_START: begin
        mul_a_r <= $signed(MUL_A_W'(start_lag));
        mul_b_r <= $signed({1'b0, i_ctx.code_rate});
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
        MUL_START + MUL_LAT: start_frac_r <= mul_p_r[TGT_FRAC_W+:PHASE_W];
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
      {init_carry_r, init_frac_r} <= {1'b0, i_ctx.code_frac} +
          {1'b0, init_gap_r ? code_gap_now_r[PHASE_W-1:0] : '0};
      init_int_pre_r <= init_gap_r ? code_gap_now_r[STEP_W-1:PHASE_W] : '0;
      {init_carr_carry_r, init_phase_r} <= {1'b0, i_ctx.carr_phase} +
          {1'b0, init_gap_r ? carr_gap_now_r[PHASE_W-1:0] : '0};
      init_carr_hi_r <= init_gap_r ? CYC_W'(signed'(carr_gap_now_r[STEP_W-1:PHASE_W])) : '0;
      lim_now_r <= LIM_W'(i_cfg.len_m1) - LIM_W'(code_gap_now_r[STEP_W-1:PHASE_W]);
      lim_after_r <= LIM_W'(i_cfg.len_m1) - LIM_W'(code_gap_after_r[STEP_W-1:PHASE_W]);
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, INIT_CYCLE + 1)) begin
      init_int_r <= init_int_pre_r + STEP_INT_W'(init_carry_r);
    end
    if (at_cycle(i_ra_busy, i_ra_cycle, INIT_CYCLE + 2)) begin
      init_ge_len_r    <= $signed({2'b00, i_ctx.chip}) > lim_init;
      init_ge_len_m1_r <= $signed({2'b00, i_ctx.chip}) >= lim_init;
    end
  end

  // SLOT ASSEMBLY

  always_comb begin
    o_slot = '{
        slot: i_ra_slot,
        tag: i_ctx.tag,
        state: start_go_r ? ST_RUN : i_ctx.state,
        band: i_cfg.band,
        len_m1: i_cfg.len_m1,
        sec_len_m1: i_cfg.sec_len_m1,
        run_before: is_run_r,
        start_en: start_go_r,
        start_off: start_off_r,
        code_frac: init_frac_r,
        chip: i_ctx.chip,
        carry: i_ctx.carry,
        step_int: init_int_r,
        ge_len: init_ge_len_r,
        ge_len_m1: init_ge_len_m1_r,
        epoch: advance_r ? i_ctx.epoch + 1'b1 : i_ctx.epoch,
        sec_idx:
        !
        advance_r
        ?
        i_ctx.sec_idx
        : (
        i_ctx.sec_idx == i_cfg.sec_len_m1
        ) ?
        '0
        :
        i_ctx.sec_idx
        + 1'b1,
        carr_phase: init_phase_r,
        carr_carry: init_carr_carry_r,
        carr_hi: init_carr_hi_r,
        carr_cyc: i_ctx.carr_cyc,
        carr_now: i_ctx.carr_rate,
        carr_after: carr_after_r,
        code_now: i_ctx.code_rate,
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
        meas_idx: meas_idx_r,
        at_start: i_ctx.at_start,
        first: i_ctx.first,
        late: late_r,
        ofs_now: i_ctx.ofs_active,
        ofs_rate_now: i_ctx.ofs_rate,
        ofs_after: ofs_due_r,
        ofs_rate_after: ofs_due_r ? i_ofs.ofs_rate : i_ctx.ofs_rate,
        upd_pending_now: i_ctx.upd_pending,
        upd_pending_after: i_ctx.upd_pending && !upd_due_r,
        ofs_pending_now: i_ctx.ofs_pending,
        ofs_pending_after: i_ctx.ofs_pending && !ofs_due_r,
        fl_blank: i_ctx.fl_blank,
        fl_gap: i_ctx.fl_gap,
        fl_tl: i_ctx.fl_tl,
        flag_cnt: i_ctx.flag_cnt,
        acc: i_ctx.acc,
        target: advance_r ? target_adv_r : i_ctx.target,
        period: i_ctx.period
    };

    // A start replaces the NCO values with chip 0 of the arm epoch.
    if (start_go_r) begin
      o_slot.code_frac  = start_frac_r;
      o_slot.chip       = '0;
      o_slot.carry      = 1'b0;
      o_slot.step_int   = '0;
      o_slot.ge_len     = 1'b0;
      o_slot.ge_len_m1  = 1'b0;
      o_slot.carr_phase = '0;
      o_slot.carr_carry = 1'b0;
      o_slot.carr_hi    = '0;
      o_slot.carr_cyc   = '0;
      o_slot.at_start   = 1'b1;
      o_slot.first      = 1'b1;
      o_slot.fl_blank   = 1'b0;
      o_slot.fl_gap     = 1'b0;
      o_slot.fl_tl      = 1'b0;
      o_slot.flag_cnt   = '0;
      o_slot.acc        = '0;
    end
  end


  // ASSERTIONS
`ifndef SYNTHESIS
  property p_start_in_block;
    @(posedge i_clk) disable iff (!i_rst_n) at_cycle(
        i_ra_busy, i_ra_cycle, SLOT_LOAD_CYCLE
    ) && start_go_r |-> is_armed_r;
  endproperty
  property p_start_or_advance;
    @(posedge i_clk) disable iff (!i_rst_n) at_cycle(
        i_ra_busy, i_ra_cycle, SLOT_LOAD_CYCLE
    ) |-> !(start_go_r && advance_r);
  endproperty
  a_start_in_block :
  assert property (p_start_in_block);
  a_start_or_advance :
  assert property (p_start_or_advance)
  else $error("sgn_corr_prep channel both starts and advances its target");
`endif

endmodule
