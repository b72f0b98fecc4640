// Correlator engine serving six channels in 64-cycle slots.
module sgn_corr_engine
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic      [  ENG_W-1:0]              i_eng_id,
    input  logic                                 i_ra_start,
    input  logic      [ SLOT_W-1:0]              i_ra_slot,
    input  blk_desc_t                            i_ra_desc,
    input  logic                                 i_smp_valid,
    input  logic      [ SLOT_W-1:0]              i_smp_slot,
    input  logic      [  OFF_W-1:0]              i_smp_off,
    input  cond_smp_t                            i_smp,
    input  cram_we_t                             i_cram_we,
    input  chan_cfg_t                            i_cram_cfg,
    input  chan_arm_t                            i_cram_arm,
    input  rate_upd_t                            i_cram_upd,
    input  code_ofs_t                            i_cram_ofs,
    input  chan_gen_t                            i_cram_gen,
    output logic      [        1:0][CODE_AW-1:0] o_code_addr,
    input  logic      [CODE_DW-1:0]              i_code_rdata,
    output logic                                 o_dump_valid,
    output dump_t                                o_dump,
    input  logic                                 i_dump_pop,
    output logic                                 o_lost_valid,
    output dump_t                                o_lost,
    output logic                                 o_snap_valid,
    output snap_t                                o_snap
);

  localparam int CH_AW = $clog2(CH_PER_ENGINE);

  // COMMAND RAM
  chan_gen_t gen_q;
  chan_cfg_t cfg_q;
  chan_arm_t arm_q;
  rate_upd_t upd_q;
  code_ofs_t ofs_q;
  logic [CH_PER_ENGINE-1:0] gen_valid;
  logic [CH_PER_ENGINE-1:0] cfg_valid;
  logic [CH_PER_ENGINE-1:0] arm_valid;
  logic upd_new;
  logic ofs_new;

  sgn_corr_cram u_cram (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ra_start (i_ra_start),
      .i_ra_slot  (i_ra_slot),
      .i_cram_we  (i_cram_we),
      .i_cram_cfg (i_cram_cfg),
      .i_cram_arm (i_cram_arm),
      .i_cram_upd (i_cram_upd),
      .i_cram_ofs (i_cram_ofs),
      .i_cram_gen (i_cram_gen),
      .o_gen      (gen_q),
      .o_cfg      (cfg_q),
      .o_arm      (arm_q),
      .o_upd      (upd_q),
      .o_ofs      (ofs_q),
      .o_gen_valid(gen_valid),
      .o_cfg_valid(cfg_valid),
      .o_arm_valid(arm_valid),
      .o_upd_new  (upd_new),
      .o_ofs_new  (ofs_new)
  );

  // READ-AHEAD COUNTER
  logic ra_busy_r;
  logic [CYCLE_W-1:0] ra_cycle_r;
  logic [SLOT_W-1:0] ra_slot_r;
  logic ra_decode;
  logic ra_load;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_busy_r  <= 1'b0;
      ra_cycle_r <= '0;
      ra_slot_r  <= '0;
    end else if (i_ra_start) begin
      ra_busy_r  <= 1'b1;
      ra_cycle_r <= CYCLE_W'(1);
      ra_slot_r  <= i_ra_slot;
    end else if (ra_busy_r) begin
      ra_cycle_r <= ra_cycle_r + 1'b1;
      if (ra_cycle_r == '1) begin
        ra_busy_r <= 1'b0;
      end
    end
  end

  assign ra_decode = ra_busy_r && (ra_cycle_r == CYCLE_W'(RD_HEAD));
  assign ra_load   = ra_busy_r && (ra_cycle_r == CYCLE_W'(SLOT_LOAD_CYCLE));

  // CONTEXT RAM
  logic [CTX_W-1:0] ctx_word;
  logic [CTX_WORD_AW-1:0] ctx_word_idx;
  logic acc_take;
  logic [CH_PER_ENGINE-1:0] ctx_valid;
  logic prep_start;
  logic ctx_target_we;
  logic [IDX_W+TGT_FRAC_W-1:0] ctx_target;
  logic dec_reinit_r;
  logic pos_valid_r;
  logic [OFF_W-1:0] pos_r;
  slot_t slot_r;
  ctx_gen_t stepper_gen;
  logic [CTX_W-1:0] stepper_code_hist;
  logic [CTX_W-1:0] stepper_noise_hist;
  logic final_take;
  slot_final_t slot_final;
  ctx_rate_t slot_rate;
  acc_pair_t base_acc;
  acc_flags_t base_flags;

  sgn_corr_ctx u_ctx (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_ra_start  (i_ra_start),
      .i_ra_slot   (i_ra_slot),
      .i_ra_busy   (ra_busy_r),
      .i_ra_cycle  (ra_cycle_r),
      .i_ra_slot_r (ra_slot_r),
      .o_word      (ctx_word),
      .o_word_idx  (ctx_word_idx),
      .o_valid     (ctx_valid),
      .i_target_we (ctx_target_we),
      .i_target    (ctx_target),
      .i_period_we (dec_reinit_r),
      .i_period    (arm_q.period),
      .i_pos_valid (pos_valid_r),
      .i_pos       (pos_r),
      .i_run_slot  (slot_r.slot),
      .i_gen       (stepper_gen),
      .i_rate      (slot_rate),
      .i_code_hist (stepper_code_hist),
      .i_noise_hist(stepper_noise_hist),
      .i_final_take(final_take),
      .i_final     (slot_final),
      .o_acc_take  (acc_take),
      .i_acc       (base_acc),
      .i_flags     (base_flags)
  );

  // DECODE
  // The head word arrives in the cycle after the read-ahead pulse, together
  // with the command row. A context never written since reset reads as zeros,
  // so an unassigned channel steps its generator by a bounded count. A new
  // tag restarts the channel from the generation and arm groups, and any
  // update or offset pending at that read-ahead is taken as consumed.
  ctx_head_t ram_head;
  ctx_head_t new_head;
  ctx_head_t head_r;
  logic dec_active;
  logic dec_reinit;
  logic dec_active_r;
  chan_state_e dec_state;

  assign ram_head   = ctx_valid[ra_slot_r] ? ctx_head_t'(ctx_word) : '0;
  assign dec_active = gen_valid[ra_slot_r] && cfg_valid[ra_slot_r];
  assign dec_reinit = dec_active && (!ctx_valid[ra_slot_r] || (ram_head.tag != gen_q.tag));

  always_comb begin
    if (!dec_active) begin
      dec_state = ST_IDLE;
    end else if (dec_reinit) begin
      dec_state = (gen_q.run && arm_valid[ra_slot_r]) ? ST_ARMED : ST_IDLE;
    end else begin
      dec_state = ram_head.state;
    end
  end

  always_comb begin
    new_head = ram_head;
    new_head.upd_pending = ram_head.upd_pending || upd_new;
    new_head.ofs_pending = ram_head.ofs_pending || ofs_new;
    if (dec_reinit) begin
      new_head = '{
          spare: '0,
          state: ST_IDLE,
          tag: gen_q.tag,
          at_start: 1'b1,
          first: 1'b1,
          upd_pending: upd_new,
          ofs_pending: ofs_new,
          ofs_active: arm_q.code_ofs != '0,
          epoch: arm_q.epoch,
          sec_idx: arm_q.sec_idx,
          chip: '0,
          carry: 1'b0,
          lead: ram_head.lead
      };
    end
    new_head.state = dec_state;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_reinit_r <= 1'b0;
      dec_active_r <= 1'b0;
    end else if (ra_decode) begin
      dec_reinit_r <= dec_reinit;
      dec_active_r <= dec_active;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ra_decode) begin
      head_r <= new_head;
    end
  end

  // EFFECTIVE CONTEXT WORD
  // A new tag restarts the channel from the arm group and zeros, and a start
  // clears the accumulators, so both replace the RAM word here, once for
  // every consumer. The head and generator words pass as they are read.
  logic [CTX_W-1:0] arm_word;
  logic [CTX_W-1:0] eff_word;
  logic word_reinit;
  logic word_clear;

  always_comb begin
    case (int'(ctx_word_idx))
      WORD_TARGET: arm_word = arm_q.target;
      WORD_PERIOD: arm_word = ctx_period_t'{spare: '0, period: arm_q.period};
      WORD_RATE: arm_word = ctx_rate_t'{carr_rate: arm_q.carr_rate, code_rate: arm_q.code_rate};
      WORD_CYC: arm_word = ctx_cyc_t'{carr_cyc: '0, ofs_rate: arm_q.code_ofs};
      default: arm_word = '0;
    endcase
  end

  assign word_reinit = dec_reinit_r && (int'(ctx_word_idx) >= WORD_TARGET);
  assign word_clear = prep_start && (int'(ctx_word_idx) >= WORD_ACC);
  assign eff_word = word_reinit ? arm_word : (word_clear ? '0 : ctx_word);

  // LOST FLAGS
  logic [CH_PER_ENGINE-1:0] lost_r;
  logic lost_set;
  logic lost_clear;
  logic [CH_AW-1:0] lost_slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= '0;
    end else begin
      if (ra_decode && dec_reinit) begin
        lost_r[ra_slot_r] <= 1'b0;
      end
      if (lost_set || lost_clear) begin
        lost_r[lost_slot] <= lost_set;
      end
    end
  end

  // SLOT PREPARATION
  slot_t slot_nxt;
  nco_init_t nco_init;

  sgn_corr_prep u_prep (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_ra_busy  (ra_busy_r),
      .i_ra_cycle (ra_cycle_r),
      .i_ra_slot  (ra_slot_r),
      .i_ra_desc  (i_ra_desc),
      .i_active   (dec_active_r),
      .i_reinit   (dec_reinit_r),
      .i_head     (head_r),
      .i_word     (eff_word),
      .i_cfg      (cfg_q),
      .i_upd      (upd_q),
      .i_ofs      (ofs_q),
      .o_start    (prep_start),
      .o_target_we(ctx_target_we),
      .o_target   (ctx_target),
      .o_init     (nco_init),
      .o_slot     (slot_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (ra_load) begin
      slot_r <= slot_nxt;
    end
  end

  // SLOT POSITION
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pos_valid_r <= 1'b0;
      pos_r       <= '0;
    end else if (ra_load) begin
      pos_valid_r <= 1'b1;
      pos_r       <= '0;
    end else if (pos_valid_r) begin
      pos_r <= pos_r + 1'b1;
      if (pos_r == '1) begin
        pos_valid_r <= 1'b0;
      end
    end
  end

  assign final_take = pos_valid_r && (pos_r == '1);

  // NCO STAGE
  logic nco_begin;
  smp_bundle_t bundle;
  logic [REL_W-1:0] nco_rel;
  logic [7:0] nco_frac_hi;
  snap_nco_t snap_nco;

  sgn_corr_nco u_nco (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (ra_load),
      .i_next     (nco_init),
      .i_slot     (slot_r),
      .i_pos_valid(pos_valid_r),
      .i_pos      (pos_r),
      .i_smp      (i_smp),
      .o_begin    (nco_begin),
      .o_bundle   (bundle),
      .o_rel      (nco_rel),
      .o_frac_hi  (nco_frac_hi),
      .o_final    (slot_final),
      .o_rate     (slot_rate),
      .o_snap     (snap_nco)
  );

  // CODE GENERATOR
  logic [NUM_TAPS-1:0] rep_on;
  logic [NUM_TAPS-1:0] rep_neg;
  logic gen_fresh;

  assign gen_fresh = head_r.state == ST_ARMED;

  sgn_code_gen u_code_gen (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_eng_id     (i_eng_id),
      .i_ra_busy    (ra_busy_r),
      .i_ra_cycle   (ra_cycle_r),
      .i_cfg        (cfg_q),
      .i_fresh      (gen_fresh),
      .i_word       (eff_word),
      .i_lead       (head_r.lead),
      .i_base_chip  (gen_fresh ? '0 : head_r.chip),
      .i_sec_idx    (head_r.sec_idx),
      .i_sec_set    (slot_nxt.sec_set_after),
      .i_sec_set_idx(slot_nxt.sec_idx_after),
      .i_mask_first (gen_fresh || head_r.at_start),
      .o_code_addr  (o_code_addr),
      .i_code_rdata (i_code_rdata),
      .i_begin      (nco_begin),
      .i_run        (bundle.run),
      .i_rel        (nco_rel),
      .i_frac_hi    (nco_frac_hi),
      .o_gen        (stepper_gen),
      .o_code_hist  (stepper_code_hist),
      .o_noise_hist (stepper_noise_hist),
      .o_rep_on     (rep_on),
      .o_rep_neg    (rep_neg)
  );

  // ACCUMULATORS
  // The stored accumulators and flags of the slot in read-ahead are loaded
  // one word per cycle.
  logic base_load;
  logic flags_load;
  logic acc_dump_valid;
  logic [SLOT_W-1:0] acc_dump_slot;
  dump_t acc_dump;
  logic acc_snap_valid;
  logic [FLAG_CNT_W-1:0] snap_flag_cnt;

  assign base_load = ra_busy_r && (int'(ra_cycle_r) >= RD_ACC) &&
      (int'(ra_cycle_r) < RD_ACC + NUM_TAPS);
  assign flags_load = ra_busy_r && (int'(ra_cycle_r) == RD_FLAGS);

  sgn_corr_accum u_accum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eng_id       (i_eng_id),
      .i_bundle       (bundle),
      .i_slot         (slot_r),
      .i_lost         (lost_r),
      .i_rep_on       (rep_on),
      .i_rep_neg      (rep_neg),
      .i_base_load    (base_load),
      .i_flags_load   (flags_load),
      .i_word         (eff_word),
      .i_acc_take     (acc_take),
      .o_base_acc     (base_acc),
      .o_base_flags   (base_flags),
      .o_dump_valid   (acc_dump_valid),
      .o_dump_slot    (acc_dump_slot),
      .o_dump         (acc_dump),
      .o_snap_valid   (acc_snap_valid),
      .o_snap_flag_cnt(snap_flag_cnt)
  );

  // DUMP FIFO
  // A dump enters in the cycle of its sample, even into a full FIFO whose
  // head leaves in the same cycle. A dump that finds no room is reported one
  // cycle later, while both older dumps are still waiting.
  dump_t [ENG_DUMP_DEPTH-1:0] fifo_r;
  logic [DUMP_PTR_W-1:0] fifo_wr_r;
  logic [DUMP_PTR_W-1:0] fifo_rd_r;
  logic [DUMP_CNT_W-1:0] fifo_count_r;
  logic fifo_full;
  logic fifo_pop;
  logic fifo_push;

  assign fifo_full  = int'(fifo_count_r) == ENG_DUMP_DEPTH;
  assign fifo_pop   = i_dump_pop && o_dump_valid;
  assign fifo_push  = acc_dump_valid && (!fifo_full || fifo_pop);
  assign lost_set   = acc_dump_valid && !fifo_push;
  assign lost_clear = fifo_push;
  assign lost_slot  = CH_AW'(acc_dump_slot);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fifo_wr_r    <= '0;
      fifo_rd_r    <= '0;
      fifo_count_r <= '0;
    end else begin
      if (fifo_push) begin
        fifo_wr_r <= (int'(fifo_wr_r) == ENG_DUMP_DEPTH - 1) ? '0 : fifo_wr_r + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_r <= (int'(fifo_rd_r) == ENG_DUMP_DEPTH - 1) ? '0 : fifo_rd_r + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        fifo_count_r <= fifo_count_r + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        fifo_count_r <= fifo_count_r - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fifo_push) begin
      fifo_r[fifo_wr_r] <= acc_dump;
    end
  end

  assign o_dump_valid = fifo_count_r != '0;
  assign o_dump = fifo_r[fifo_rd_r];

  // LOST DUMP
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_lost_valid <= 1'b0;
    end else begin
      o_lost_valid <= lost_set;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lost_set) begin
      o_lost     <= acc_dump;
      o_lost.acc <= '0;
    end
  end

  // SNAPSHOT
  // The fields are taken where each is known and presented together with the
  // valid pulse, so no snapshot register holds them twice.
  logic [SLOT_W-1:0] snap_slot_r;
  logic [ TAG_W-1:0] snap_tag_r;
  logic [ IDX_W-1:0] snap_idx_r;
  logic [ IDX_W-1:0] meas_gap;

  assign meas_gap = (slot_r.marker_valid && (slot_r.meas_off >= slot_r.marker_off)) ?
      IDX_W'(slot_r.marker_idx_cnt) : '0;

  always_ff @(posedge i_clk) begin
    if (pos_valid_r && slot_r.meas_en && (pos_r == slot_r.meas_off)) begin
      snap_slot_r <= slot_r.slot;
      snap_tag_r  <= slot_r.tag;
      snap_idx_r  <= slot_r.start_idx + IDX_W'(slot_r.meas_off) + meas_gap;
    end
  end

  assign o_snap_valid = acc_snap_valid;

  always_comb begin
    o_snap = '{
        ch: CH_W'(i_eng_id) * CH_W'(CH_PER_ENGINE) + CH_W'(snap_slot_r),
        tag: snap_tag_r,
        running: snap_nco.running,
        idx: snap_idx_r,
        epoch: snap_nco.epoch,
        chip: snap_nco.chip,
        code_frac: snap_nco.code_frac,
        carr_cyc: snap_nco.carr_cyc,
        carr_phase: snap_nco.carr_phase,
        carr_rate: snap_nco.carr_rate,
        code_rate: snap_nco.code_rate,
        flag_cnt: snap_flag_cnt
    };
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic  dump_waits;
  logic  dump_kept;
  dump_t dump_prev_r;

  always_ff @(posedge i_clk) begin
    dump_prev_r <= o_dump;
  end

  assign dump_waits = o_dump_valid && !i_dump_pop;
  assign dump_kept  = o_dump_valid && (o_dump == dump_prev_r);

  property p_ra_slot;
    @(posedge i_clk) disable iff (!i_rst_n) ra_busy_r |-> int'(ra_slot_r) < CH_PER_ENGINE;
  endproperty
  property p_ra_spacing;
    @(posedge i_clk) disable iff (!i_rst_n) i_ra_start |-> !ra_busy_r;
  endproperty
  property p_slot_samples;
    @(posedge i_clk) disable iff (!i_rst_n)
        pos_valid_r |-> i_smp_valid && (i_smp_off == pos_r) && (i_smp_slot == slot_r.slot);
  endproperty
  property p_no_stray_samples;
    @(posedge i_clk) disable iff (!i_rst_n) i_smp_valid |-> pos_valid_r;
  endproperty
  property p_dump_pop;
    @(posedge i_clk) disable iff (!i_rst_n) i_dump_pop |-> o_dump_valid;
  endproperty
  property p_dump_held;
    @(posedge i_clk) disable iff (!i_rst_n) dump_waits |=> dump_kept;
  endproperty
  property p_base_after_write_back;
    @(posedge i_clk) disable iff (!i_rst_n)
        base_load || flags_load |-> !(pos_valid_r && int'(pos_r) <= WR_FLAGS_POS);
  endproperty
  property p_fifo_count;
    @(posedge i_clk) disable iff (!i_rst_n) int'(fifo_count_r) <= ENG_DUMP_DEPTH;
  endproperty

  a_ra_slot :
  assert property (p_ra_slot)
  else $error("sgn_corr_engine read-ahead of slot %0d", ra_slot_r);
  a_ra_spacing :
  assert property (p_ra_spacing)
  else $error("sgn_corr_engine read-ahead started inside another");
  a_slot_samples :
  assert property (p_slot_samples)
  else $error("sgn_corr_engine slot samples out of step with the read-ahead");
  a_no_stray_samples :
  assert property (p_no_stray_samples)
  else $error("sgn_corr_engine sample outside a slot");
  a_dump_pop :
  assert property (p_dump_pop)
  else $error("sgn_corr_engine dump popped while empty");
  a_dump_held :
  assert property (p_dump_held)
  else $error("sgn_corr_engine dump FIFO head changed without a pop");
  a_fifo_count :
  assert property (p_fifo_count)
  else $error("sgn_corr_engine dump FIFO count out of range");
  a_base_after_write_back :
  assert property (p_base_after_write_back)
  else $error("sgn_corr_engine accumulator base loaded before the write-back took it");
`endif

endmodule
