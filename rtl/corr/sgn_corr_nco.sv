// Carrier and code NCO stage of the correlator engine, one sample per cycle.
module sgn_corr_nco
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_load,
    input  nco_init_t               i_next,
    // Each stage reads only its own fields of the slot record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                   i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                    i_pos_valid,
    input  logic        [OFF_W-1:0] i_pos,
    input  cond_smp_t               i_smp,
    output logic                    o_begin,
    output smp_bundle_t             o_bundle,
    output logic        [REL_W-1:0] o_rel,
    output logic        [      7:0] o_frac_hi,
    output slot_final_t             o_final,
    output ctx_rate_t               o_rate,
    output snap_nco_t               o_snap
);

  // LOOP STATE
  logic        [   PHASE_W-1:0] code_frac_r;
  logic                         code_carry_r;
  logic        [STEP_INT_W-1:0] step_int_r;
  logic        [    CHIP_W-1:0] chip_r;
  logic        [     REL_W-1:0] rel_r;
  logic                         ge_len_r;
  logic                         ge_len_m1_r;
  logic        [   EPOCH_W-1:0] epoch_r;
  logic        [     SEC_W-1:0] sec_r;
  logic        [   PHASE_W-1:0] carr_phase_r;
  logic                         carr_carry_r;
  logic        [     CYC_W-1:0] carr_hi_r;
  logic        [     CYC_W-1:0] carr_cyc_r;
  logic                         dumped_r;
  logic                         running_r;

  // CURRENT SAMPLE
  logic                         run;
  logic                         dump;
  logic                         use_after;
  logic                         gap_step;
  logic        [    STEP_W-1:0] code_step;
  logic        [    STEP_W-1:0] carr_step;
  logic        [   PHASE_W-1:0] code_frac_nxt;
  logic                         code_carry_nxt;
  logic        [   PHASE_W-1:0] carr_phase_nxt;
  logic                         carr_carry_nxt;
  logic        [     CYC_W-1:0] carr_hi_nxt;
  logic        [    CHIP_W+1:0] chip_sum;
  logic        [    CHIP_W-1:0] chip;
  logic        [     REL_W-1:0] rel;
  logic        [   EPOCH_W-1:0] epoch;
  logic        [     SEC_W-1:0] sec_idx;
  logic        [     CYC_W-1:0] carr_cyc;
  logic signed [     LIM_W-1:0] lim;
  band_smp_t                    band_smp;

  // RATE SELECTION
  // The dump flag comes straight from registers, so the rate switch at a
  // dump sample adds only a mux in front of the phase adders.
  assign run = running_r || (i_slot.start_en && (i_pos == i_slot.start_off));
  assign dump = run && (ge_len_r || (ge_len_m1_r && code_carry_r));
  assign use_after = dumped_r || dump;
  assign gap_step = i_slot.gap_en && run && (i_pos == i_slot.gap_pos);

  always_comb begin
    if (gap_step) begin
      code_step = use_after ? i_slot.code_gap_after : i_slot.code_gap_now;
      carr_step = use_after ? i_slot.carr_gap_after : i_slot.carr_gap_now;
    end else begin
      code_step = {{STEP_INT_W{1'b0}}, use_after ? i_slot.code_eff_after : i_slot.code_eff_now};
      carr_step = STEP_W'(use_after ? i_slot.carr_after : i_slot.carr_now);
    end
  end

  // PHASE ADDERS
  assign {code_carry_nxt, code_frac_nxt} = {1'b0, code_frac_r} + {1'b0, code_step[PHASE_W-1:0]};
  assign {carr_carry_nxt, carr_phase_nxt} = {1'b0, carr_phase_r} + {1'b0, carr_step[PHASE_W-1:0]};
  assign carr_hi_nxt = CYC_W'(signed'(carr_step[STEP_W-1:PHASE_W]));

  // CARRY STAGE
  // Chip index, epoch and cycle count use the carries of the previous sample.
  assign chip_sum = (CHIP_W + 2)'(chip_r) + (CHIP_W + 2)'(step_int_r) + (CHIP_W + 2)'(code_carry_r);
  assign chip = dump ? CHIP_W'(chip_sum - (CHIP_W + 2)'(i_slot.len_m1) - 1'b1) : CHIP_W'(chip_sum);
  assign rel = rel_r + REL_W'(step_int_r) + REL_W'(code_carry_r);
  assign epoch = epoch_r + EPOCH_W'(dump);
  assign carr_cyc = carr_cyc_r + carr_hi_r + CYC_W'(carr_carry_r);

  // An offset with a secondary index sets it for the epoch that begins at
  // its dump instead of the increment.
  always_comb begin
    sec_idx = sec_r;
    if (dump && i_slot.sec_set_after) begin
      sec_idx = i_slot.sec_idx_after;
    end else if (dump) begin
      sec_idx = (sec_r == i_slot.sec_len_m1) ? '0 : sec_r + 1'b1;
    end
  end

  // Epoch end of the next sample, against a limit that folds in the gap step.
  always_comb begin
    lim = LIM_W'(i_slot.len_m1);
    if (gap_step) begin
      lim = use_after ? i_slot.lim_after : i_slot.lim_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      dumped_r  <= 1'b0;
    end else if (i_load) begin
      running_r <= i_next.run_before;
      dumped_r  <= 1'b0;
    end else if (i_pos_valid) begin
      running_r <= run;
      dumped_r  <= use_after;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_load) begin
      code_frac_r  <= i_next.code_frac;
      code_carry_r <= i_next.carry;
      step_int_r   <= i_next.step_int;
      chip_r       <= i_next.chip;
      rel_r        <= REL_W'(1);
      ge_len_r     <= i_next.ge_len;
      ge_len_m1_r  <= i_next.ge_len_m1;
      epoch_r      <= i_next.epoch;
      sec_r        <= i_next.sec_idx;
      carr_phase_r <= i_next.carr_phase;
      carr_carry_r <= i_next.carr_carry;
      carr_hi_r    <= i_next.carr_hi;
      carr_cyc_r   <= i_next.carr_cyc;
    end else if (i_pos_valid && run) begin
      code_frac_r  <= code_frac_nxt;
      code_carry_r <= code_carry_nxt;
      step_int_r   <= code_step[STEP_W-1:PHASE_W];
      chip_r       <= chip;
      rel_r        <= rel;
      ge_len_r     <= $signed({2'b00, chip}) > lim;
      ge_len_m1_r  <= $signed({2'b00, chip}) >= lim;
      epoch_r      <= epoch;
      sec_r        <= sec_idx;
      carr_phase_r <= carr_phase_nxt;
      carr_carry_r <= carr_carry_nxt;
      carr_hi_r    <= carr_hi_nxt;
      carr_cyc_r   <= carr_cyc;
    end
  end

  // SAMPLE BUNDLE
  assign band_smp = (i_slot.band == BAND_L5) ? i_smp.l5 : i_smp.l1;
  assign o_begin  = i_pos_valid && (i_pos == '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_bundle.valid <= 1'b0;
      o_bundle.run   <= 1'b0;
      o_bundle.first <= 1'b0;
      o_bundle.dump  <= 1'b0;
      o_bundle.snap  <= 1'b0;
    end else begin
      o_bundle.valid <= i_pos_valid;
      o_bundle.run   <= i_pos_valid && run;
      o_bundle.first <= i_pos_valid && (i_pos == '0);
      o_bundle.dump  <= i_pos_valid && dump;
      o_bundle.snap  <= i_pos_valid && i_slot.meas_en && (i_pos == i_slot.meas_off);
    end
  end

  always_ff @(posedge i_clk) begin
    o_bundle.off        <= i_pos;
    o_bundle.marker     <= i_slot.marker_en && (i_pos == i_slot.marker_off);
    o_bundle.epoch_prev <= epoch_r;
    o_bundle.si         <= band_smp.i;
    o_bundle.sq         <= band_smp.q;
    o_bundle.blank      <= band_smp.blank;
    o_bundle.carr_idx   <= carr_phase_r[PHASE_W-1-:4];
    o_rel               <= rel;
    o_frac_hi           <= code_frac_r[PHASE_W-1-:8];
  end

  // SLOT END AND SNAPSHOT
  // A channel that never ran keeps the values it was loaded with, and the
  // rates after a dump replace those before it.
  logic final_take;

  assign final_take = i_pos_valid && (i_pos == '1);
  assign o_rate = '{
          carr_rate: use_after ? i_slot.carr_after : i_slot.carr_now,
          code_rate: use_after ? i_slot.code_after : i_slot.code_now
      };

  always_ff @(posedge i_clk) begin
    if (final_take) begin
      o_final <= '{
          slot: i_slot.slot,
          active: i_slot.active,
          state: run ? ST_RUN : i_slot.state,
          tag: i_slot.tag,
          at_start: i_slot.at_start && (!run || (rel == REL_W'(1))),
          first: i_slot.first && !use_after,
          lead: run ? REL_W'(WIN_USED) - rel : '0,
          epoch: run ? epoch : epoch_r,
          sec_idx: run ? sec_idx : sec_r,
          chip: run ? chip : chip_r,
          carry: run ? code_carry_nxt : code_carry_r,
          code_frac: run ? code_frac_nxt : code_frac_r,
          carr_phase: run ? carr_phase_nxt : carr_phase_r,
          carr_cyc: run ? carr_cyc : carr_cyc_r,
          carr_hi: run ? carr_step[STEP_W-1:PHASE_W] : STEP_INT_W'(carr_hi_r),
          carr_carry: run ? carr_carry_nxt : carr_carry_r,
          ofs_active: use_after ? i_slot.ofs_after : i_slot.ofs_now,
          ofs_rate: use_after ? i_slot.ofs_rate_after : i_slot.ofs_rate_now,
          upd_pending: use_after ? i_slot.upd_pending_after : i_slot.upd_pending_now,
          ofs_pending: use_after ? i_slot.ofs_pending_after : i_slot.ofs_pending_now
      };
    end
    if (i_pos_valid && i_slot.meas_en && (i_pos == i_slot.meas_off)) begin
      o_snap <= '{
          running: run,
          epoch: epoch,
          chip: chip,
          code_frac: code_frac_r,
          carr_cyc: carr_cyc,
          carr_phase: carr_phase_r,
          carr_rate: use_after ? i_slot.carr_after : i_slot.carr_now,
          code_rate: use_after ? i_slot.code_after : i_slot.code_now
      };
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_one_dump_per_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_pos_valid && dump |-> !dumped_r;
  endproperty
  property p_normal_step;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_pos_valid && run && !gap_step |-> code_step[STEP_W-1:PHASE_W] == '0;
  endproperty
  property p_load_between_slots;
    @(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_pos_valid || (i_pos == '1);
  endproperty
  a_one_dump_per_slot :
  assert property (p_one_dump_per_slot)
  else $error("sgn_corr_nco second dump of a channel in one block");
  a_normal_step :
  assert property (p_normal_step);
  a_load_between_slots :
  assert property (p_load_between_slots)
  else $error("sgn_corr_nco slot load inside a slot");

  logic [SEC_W-1:0] sec_set_idx_r;

  always_ff @(posedge i_clk) begin
    sec_set_idx_r <= i_slot.sec_idx_after;
  end

  property p_sec_set_with_offset;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_pos_valid && i_slot.sec_set_after |-> i_slot.ofs_after;
  endproperty
  property p_sec_set_taken;
    @(posedge i_clk) disable iff (!i_rst_n)
        final_take && use_after && i_slot.sec_set_after |=> o_final.sec_idx == sec_set_idx_r;
  endproperty
  a_sec_set_with_offset :
  assert property (p_sec_set_with_offset)
  else $error("sgn_corr_nco secondary index set without a due offset");
  a_sec_set_taken :
  assert property (p_sec_set_taken)
  else $error("sgn_corr_nco secondary index of an offset lost before the write-back");
`endif

endmodule
