// Code, secondary and noise chip generator with per-tap replica selection.
module sgn_code_gen
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic      [   ENG_W-1:0]              i_eng_id,
    input  logic                                  i_ra_busy,
    input  logic      [ CYCLE_W-1:0]              i_ra_cycle,
    // The band is used by the NCO stage only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  chan_cfg_t                             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                  i_fresh,
    input  logic      [   CTX_W-1:0]              i_word,
    input  logic      [   REL_W-1:0]              i_lead,
    input  logic      [  CHIP_W-1:0]              i_base_chip,
    input  logic      [   SEC_W-1:0]              i_sec_idx,
    input  logic                                  i_sec_set,
    input  logic      [   SEC_W-1:0]              i_sec_set_idx,
    input  logic                                  i_mask_first,
    output logic      [         1:0][CODE_AW-1:0] o_code_addr,
    input  logic      [ CODE_DW-1:0]              i_code_rdata,
    input  logic                                  i_begin,
    input  logic                                  i_run,
    input  logic      [   REL_W-1:0]              i_rel,
    input  logic      [         7:0]              i_frac_hi,
    output ctx_gen_t                              o_gen,
    output logic      [   CTX_W-1:0]              o_code_hist,
    output logic      [   CTX_W-1:0]              o_noise_hist,
    output logic      [NUM_TAPS-1:0]              o_rep_on,
    output logic      [NUM_TAPS-1:0]              o_rep_neg
);

  localparam int SPC_SUM_W = 11;
  localparam int KB_W = 7;
  localparam int NUM_CODE_TAPS = NUM_TAPS - 1;

  localparam int HIST_W = WIN_W - HIST_OFS;

  logic                            gen_load;
  logic                            code_load;
  logic                            noise_load;
  logic                            loading;
  logic                            place;
  logic                            step;
  logic                            word0_take;
  logic                            word1_take;
  // spare bits
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_gen_t                        word_gen;
  /* verilator lint_on UNUSEDSIGNAL */

  // stepper
  // Only the history bits from HIST_OFS up are ever selected, and bits only
  // move down, so the lower ones are neither kept nor stored.
  logic        [       LFSR_W-1:0] lfsr1_r;
  logic        [       LFSR_W-1:0] lfsr2_r;
  logic        [       CHIP_W-1:0] gen_chip_r;
  logic        [      NOISE_W-1:0] noise_r;
  logic        [       HIST_W-1:0] code_hist_r;
  logic        [       HIST_W-1:0] noise_hist_r;
  logic        [        REL_W-1:0] steps_r;
  logic        [       LFSR_W-1:0] mask1;
  logic        [       LFSR_W-1:0] mask2;
  logic        [       CHIP_W-1:0] next_chip;
  logic                            reload1;
  logic                            reload2;
  logic                            chip_out;

  // memory code and secondary code of the next slot
  logic        [       CHIP_W-1:0] first_idx;
  logic        [       CHIP_W+1:0] boundary;
  logic        [        SEC_W-1:0] sec_prev_idx;
  logic        [        SEC_W-1:0] sec_next_idx;
  logic        [        SEC_W-1:0] sec_before_idx;
  logic        [        SEC_W-1:0] sec_after_idx;
  logic                            sec_set_here;
  logic        [        SEC_W-1:0] sec_set_prev_idx;
  logic        [        SEC_W-1:0] cross_before_idx;
  logic        [        SEC_W-1:0] cross_after_idx;
  logic        [              5:0] shift_r;
  logic        [      CODE_DW-1:0] word0_r;
  logic        [     WIN_USED-1:0] mem_win_r;
  logic        [         KB_W-1:0] kb_nxt_r;
  logic                            sec_before_nxt_r;
  logic                            sec_after_nxt_r;
  logic                            cross_before_nxt_r;
  logic                            cross_after_nxt_r;
  logic                            mask_nxt_r;
  code_src_e                       src_nxt_r;
  logic                            boc_nxt_r;
  logic        [        SPC_W-1:0] narrow_nxt_r;
  logic        [        SPC_W-1:0] wide_nxt_r;

  // slot in progress
  logic                            begin_d_r;
  logic                            boc_cur_r;
  logic        [        SPC_W-1:0] narrow_cur_r;
  logic        [        SPC_W-1:0] wide_cur_r;
  code_src_e                       src_cur_r;
  logic        [         KB_W-1:0] kb_cur_r;
  logic                            sec_before_cur_r;
  logic                            sec_after_cur_r;
  logic                            cross_before_cur_r;
  logic                            cross_after_cur_r;
  logic                            mask_cur_r;
  logic        [     WIN_USED-1:0] mem_win_cur_r;
  logic        [       HIST_W-1:0] slot_code_hist_r;
  logic        [       HIST_W-1:0] slot_noise_hist_r;

  // tap pipeline
  logic signed [    SPC_SUM_W-1:0] tap_ofs            [NUM_CODE_TAPS];
  logic signed [    SPC_SUM_W-1:0] tap_sum            [NUM_CODE_TAPS];
  logic        [        REL_W-1:0] tap_pos            [NUM_CODE_TAPS];
  logic        [        REL_W-1:0] tap_pos_r          [NUM_CODE_TAPS];
  logic        [NUM_CODE_TAPS-1:0] tap_boc_r;
  logic        [        REL_W-1:0] prompt_pos_r;
  logic                            run_r;
  logic        [NUM_CODE_TAPS-1:0] chip_bit;
  logic        [NUM_CODE_TAPS-1:0] chip_on;
  logic                            prompt_crossed;
  logic                            noise_bit;

  // READ-AHEAD SCHEDULE
  // The generator, code history and noise history words arrive one per
  // cycle, and the stepper runs once all three are in.
  assign gen_load = i_ra_busy && (int'(i_ra_cycle) == RD_GEN);
  assign code_load = i_ra_busy && (int'(i_ra_cycle) == RD_CODE_HIST);
  assign noise_load = i_ra_busy && (int'(i_ra_cycle) == RD_NOISE_HIST);
  assign loading = gen_load || code_load || noise_load;
  assign place = i_ra_busy && (int'(i_ra_cycle) == PLACE_CYCLE);
  assign step = (steps_r != '0) && !loading;
  assign word0_take = i_ra_busy && (int'(i_ra_cycle) == CODE_RD_CYCLE0 + 2 * int'(i_eng_id) + 1);
  assign word1_take = i_ra_busy && (int'(i_ra_cycle) == CODE_RD_CYCLE0 + 2 * int'(i_eng_id) + 2);
  assign word_gen = ctx_gen_t'(i_word);

  // LFSR STEP
  assign mask1 = lfsr_stage_mask(i_cfg.lfsr1.stages_m1);
  assign mask2 = lfsr_stage_mask(i_cfg.lfsr2.stages_m1);
  assign next_chip = (gen_chip_r == i_cfg.len_m1) ? '0 : gen_chip_r + 1'b1;
  assign reload1 = (next_chip == '0) ||
      (i_cfg.lfsr1.reload_en && (next_chip == i_cfg.lfsr1.reload_idx));
  assign reload2 = (next_chip == '0) ||
      (i_cfg.lfsr2.reload_en && (next_chip == i_cfg.lfsr2.reload_idx));
  assign chip_out = lfsr1_r[i_cfg.lfsr1.stages_m1] ^ lfsr2_r[i_cfg.lfsr2.stages_m1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else if (noise_load) begin
      steps_r <= i_fresh ? REL_W'(GEN_LEAD) : REL_W'(GEN_LEAD) - i_lead;
    end else if (step) begin
      steps_r <= steps_r - 1'b1;
    end
  end

  // The generator walks up to GEN_LEAD chips during the read-ahead, one chip
  // per cycle, so the slot only selects from the history window.
  always_ff @(posedge i_clk) begin
    if (gen_load) begin
      if (i_fresh) begin
        lfsr1_r    <= i_cfg.lfsr1.init & mask1;
        lfsr2_r    <= i_cfg.lfsr2.init & mask2;
        gen_chip_r <= '0;
        noise_r    <= '1;
      end else begin
        lfsr1_r    <= word_gen.lfsr1;
        lfsr2_r    <= word_gen.lfsr2;
        gen_chip_r <= word_gen.chip;
        noise_r    <= word_gen.noise;
      end
    end else if (step) begin
      noise_r <= {noise_r[NOISE_W-2:0], noise_r[NOISE_W-1] ^ noise_r[NOISE_W-2]};
      gen_chip_r <= next_chip;
      lfsr1_r <= reload1 ? (i_cfg.lfsr1.init & mask1) : lfsr_step(lfsr1_r, i_cfg.lfsr1.taps, mask1);
      lfsr2_r <= reload2 ? (i_cfg.lfsr2.init & mask2) : lfsr_step(lfsr2_r, i_cfg.lfsr2.taps, mask2);
    end
    if (code_load) begin
      code_hist_r <= i_fresh ? '0 : i_word[WIN_W-1:HIST_OFS];
    end else if (step) begin
      code_hist_r <= {chip_out, code_hist_r[HIST_W-1:1]};
    end
    if (noise_load) begin
      noise_hist_r <= i_fresh ? '0 : i_word[WIN_W-1:HIST_OFS];
    end else if (step) begin
      noise_hist_r <= {noise_r[NOISE_W-1], noise_hist_r[HIST_W-1:1]};
    end
  end

  // The stepper holds the generator of the slot until the next read-ahead
  // loads it, and the context write takes it from here.
  assign o_gen = '{
          spare: '0,
          lfsr1: lfsr1_r,
          lfsr2: lfsr2_r,
          chip: gen_chip_r,
          noise: noise_r
      };
  assign o_code_hist = {code_hist_r, HIST_OFS'(0)};
  assign o_noise_hist = {noise_hist_r, HIST_OFS'(0)};

  // WINDOW PLACEMENT
  // Position 0 of the window is one chip before the base chip, which is the
  // last prompt chip of the previous slot.
  assign first_idx = (i_base_chip == '0) ? i_cfg.len_m1 : i_base_chip - 1'b1;
  assign boundary = (CHIP_W + 2)'(i_cfg.len_m1) + 1'b1 - (CHIP_W + 2)'(first_idx);
  assign sec_prev_idx = (i_sec_idx == '0) ? i_cfg.sec_len_m1 : i_sec_idx - 1'b1;
  assign sec_next_idx = (i_sec_idx == i_cfg.sec_len_m1) ? '0 : i_sec_idx + 1'b1;

  // The window starts in the previous period when the base chip is chip 0.
  assign sec_before_idx = (i_base_chip == '0) ? sec_prev_idx : i_sec_idx;
  assign sec_after_idx = (i_base_chip == '0) ? i_sec_idx : sec_next_idx;

  // Once the prompt has crossed the boundary, a tap on either side takes the
  // prompt's new index or the one before it. An offset that sets the index
  // at this boundary changes both. A window starting at chip 0 holds no
  // boundary ahead of the prompt.
  assign sec_set_here = i_sec_set && (i_base_chip != '0);
  assign sec_set_prev_idx = (i_sec_set_idx == '0) ? i_cfg.sec_len_m1 : i_sec_set_idx - 1'b1;
  assign cross_before_idx = sec_set_here ? sec_set_prev_idx : sec_before_idx;
  assign cross_after_idx = sec_set_here ? i_sec_set_idx : sec_after_idx;

  always_ff @(posedge i_clk) begin
    if (place) begin
      o_code_addr[0]     <= i_cfg.mem_base + CODE_AW'(first_idx[CHIP_W-1:6]);
      o_code_addr[1]     <= i_cfg.mem_base + CODE_AW'(first_idx[CHIP_W-1:6]) + 1'b1;
      shift_r            <= first_idx[5:0];
      kb_nxt_r           <= (boundary > (CHIP_W + 2)'(WIN_W)) ? KB_W'(WIN_W) : KB_W'(boundary);
      sec_before_nxt_r   <= i_cfg.sec_code[sec_before_idx];
      sec_after_nxt_r    <= i_cfg.sec_code[sec_after_idx];
      cross_before_nxt_r <= i_cfg.sec_code[cross_before_idx];
      cross_after_nxt_r  <= i_cfg.sec_code[cross_after_idx];
      mask_nxt_r         <= i_mask_first;
      src_nxt_r          <= i_cfg.src;
      boc_nxt_r          <= i_cfg.boc;
      narrow_nxt_r       <= i_cfg.half_narrow;
      wide_nxt_r         <= i_cfg.half_wide;
    end
  end

  // MEMORY CODE WORDS
  // The second word arrives one cycle after the first and is aligned with it
  // on arrival.
  always_ff @(posedge i_clk) begin
    if (word0_take) begin
      word0_r <= i_code_rdata;
    end
    if (word1_take) begin
      mem_win_r <= WIN_USED'({i_code_rdata, word0_r} >> shift_r);
    end
  end

  // SLOT HANDOVER
  // Spacing switches with the first sample at the offset stage, the window one
  // cycle later at the select stage.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      begin_d_r <= 1'b0;
    end else begin
      begin_d_r <= i_begin;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_begin) begin
      boc_cur_r    <= boc_nxt_r;
      narrow_cur_r <= narrow_nxt_r;
      wide_cur_r   <= wide_nxt_r;
    end
    if (begin_d_r) begin
      src_cur_r          <= src_nxt_r;
      kb_cur_r           <= kb_nxt_r;
      sec_before_cur_r   <= sec_before_nxt_r;
      sec_after_cur_r    <= sec_after_nxt_r;
      cross_before_cur_r <= cross_before_nxt_r;
      cross_after_cur_r  <= cross_after_nxt_r;
      mask_cur_r         <= mask_nxt_r;
      mem_win_cur_r      <= mem_win_r;
      slot_code_hist_r   <= code_hist_r;
      slot_noise_hist_r  <= noise_hist_r;
    end
  end

  // TAP OFFSETS
  assign tap_ofs[TAP_VE] = SPC_SUM_W'(wide_cur_r);
  assign tap_ofs[TAP_E]  = SPC_SUM_W'(narrow_cur_r);
  assign tap_ofs[TAP_P]  = '0;
  assign tap_ofs[TAP_L]  = -SPC_SUM_W'(narrow_cur_r);
  assign tap_ofs[TAP_VL] = -SPC_SUM_W'(wide_cur_r);

  for (genvar tap = 0; tap < NUM_CODE_TAPS; tap++) begin : g_tap_pos
    assign tap_sum[tap] = SPC_SUM_W'(i_frac_hi) + tap_ofs[tap];
    assign tap_pos[tap] = i_rel + REL_W'(tap_sum[tap] >>> 8);
  end

  always_ff @(posedge i_clk) begin
    for (int tap = 0; tap < NUM_CODE_TAPS; tap++) begin
      tap_pos_r[tap] <= tap_pos[tap];
      tap_boc_r[tap] <= boc_cur_r && tap_sum[tap][7];
    end
    prompt_pos_r <= i_rel;
    run_r        <= i_run;
  end

  // REPLICA SELECT
  assign prompt_crossed = KB_W'(prompt_pos_r) >= kb_cur_r;

  for (genvar tap = 0; tap < NUM_CODE_TAPS; tap++) begin : g_tap_sel
    logic raw_bit;
    logic tap_after;
    logic sec_bit;
    assign raw_bit = (src_cur_r == SRC_MEM) ? mem_win_cur_r[tap_pos_r[tap]] :
        slot_code_hist_r[int'(tap_pos_r[tap])];
    assign tap_after = KB_W'(tap_pos_r[tap]) >= kb_cur_r;
    always_comb begin
      if (prompt_crossed) begin
        sec_bit = tap_after ? cross_after_cur_r : cross_before_cur_r;
      end else begin
        sec_bit = tap_after ? sec_after_cur_r : sec_before_cur_r;
      end
    end
    assign chip_bit[tap] = raw_bit ^ sec_bit ^ tap_boc_r[tap];
    assign chip_on[tap]  = !(mask_cur_r && (tap_pos_r[tap] == '0));
  end

  assign noise_bit = slot_noise_hist_r[int'(prompt_pos_r)];

  always_ff @(posedge i_clk) begin
    o_rep_on  <= {chip_on[TAP_P], chip_on};
    o_rep_neg <= {chip_bit[TAP_P] ^ noise_bit, chip_bit};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_lead_range;
    @(posedge i_clk) disable iff (!i_rst_n) noise_load && !i_fresh |-> int'(i_lead) <= GEN_LEAD;
  endproperty
  property p_steps_done;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_ra_busy && (int'(i_ra_cycle) == WIN_CYCLE) |-> steps_r == '0;
  endproperty
  property p_window_range;
    @(posedge i_clk) disable iff (!i_rst_n) run_r |-> int'(prompt_pos_r) < WIN_USED - 1;
  endproperty
  a_lead_range :
  assert property (p_lead_range)
  else $error("sgn_code_gen generator lead out of range");
  a_steps_done :
  assert property (p_steps_done)
  else $error("sgn_code_gen stepper not finished before the slot");
  a_window_range :
  assert property (p_window_range)
  else $error("sgn_code_gen prompt beyond the chip window");

  // The secondary bits after the crossing hold for the rest of the slot.
  logic slot_first_r;

  always_ff @(posedge i_clk) begin
    slot_first_r <= begin_d_r;
  end

  property p_crossed_holds;
    @(posedge i_clk) disable iff (!i_rst_n)
        run_r && prompt_crossed |=> slot_first_r || !run_r || prompt_crossed;
  endproperty
  a_crossed_holds :
  assert property (p_crossed_holds)
  else $error("sgn_code_gen prompt went back across the epoch boundary");
`endif

endmodule
