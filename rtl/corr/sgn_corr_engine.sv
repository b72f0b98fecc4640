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

  // COMMAND RAMS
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

  // ENTRY VALID BITS
  // RAM contents are unknown after reset, so every entry has a written flag.
  logic [CH_PER_ENGINE-1:0] ctx_valid_r;
  logic [CH_PER_ENGINE-1:0] lost_r;

  // CONTEXT RAM
  ctx_t ctx_q;
  ctx_t wb_r;
  logic [CH_AW-1:0] wb_slot_r;
  logic wb_pend_r;
  logic ctx_we;

  assign ctx_we = wb_pend_r && !i_ra_start;

  sgn_ram_sp #(
      .DEPTH(CH_PER_ENGINE),
      .WIDTH($bits(ctx_t))
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_en   ((i_ra_start || ctx_we) && i_rst_n),
      .i_we   (ctx_we),
      .i_addr (ctx_we ? wb_slot_r : i_ra_slot),
      .i_wdata(wb_r),
      .o_rdata(ctx_q)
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

  assign ra_decode = ra_busy_r && (ra_cycle_r == CYCLE_W'(1));
  assign ra_load   = ra_busy_r && (ra_cycle_r == CYCLE_W'(SLOT_LOAD_CYCLE));


  // VALID BITS AND LOST FLAGS
  logic dec_active;
  logic dec_reinit;
  logic lost_set;
  logic lost_clear;
  logic [CH_AW-1:0] lost_slot;

  assign dec_active = gen_valid[ra_slot_r] && cfg_valid[ra_slot_r];
  assign dec_reinit = dec_active && (!ctx_valid_r[ra_slot_r] || (ctx_q.tag != gen_q.tag));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_valid_r <= '0;
    end else if (ctx_we) begin
      ctx_valid_r[wb_slot_r] <= 1'b1;
    end
  end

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

  // DECODE
  chan_state_e dec_state_r;
  logic dec_reinit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dec_state_r  <= ST_IDLE;
      dec_reinit_r <= 1'b0;
    end else if (ra_decode) begin
      dec_reinit_r <= dec_reinit;
      if (!dec_active) begin
        dec_state_r <= ST_IDLE;
      end else if (dec_reinit) begin
        dec_state_r <= (gen_q.run && arm_valid[ra_slot_r]) ? ST_ARMED : ST_IDLE;
      end else begin
        dec_state_r <= ctx_q.state;
      end
    end
  end

  // EFFECTIVE CONTEXT
  // A new tag restarts the channel from the generation and arm groups, and
  // any update or offset pending at that read-ahead is taken as consumed.
  ctx_t ectx;

  always_comb begin
    ectx = ctx_q;
    if (dec_reinit_r) begin
      ectx             = '0;
      ectx.tag         = gen_q.tag;
      ectx.at_start    = 1'b1;
      ectx.first       = 1'b1;
      ectx.epoch       = arm_q.epoch;
      ectx.sec_idx     = arm_q.sec_idx;
      ectx.carr_rate   = arm_q.carr_rate;
      ectx.code_rate   = arm_q.code_rate;
      ectx.ofs_active  = (arm_q.code_ofs != '0);
      ectx.ofs_rate    = arm_q.code_ofs;
      ectx.upd_pending = upd_new;
      ectx.ofs_pending = ofs_new;
      ectx.target      = arm_q.target;
      ectx.period      = arm_q.period;
      ectx.gen         = ctx_q.gen;
    end else begin
      ectx.upd_pending = ctx_q.upd_pending || upd_new;
      ectx.ofs_pending = ctx_q.ofs_pending || ofs_new;
    end
    ectx.state = dec_state_r;
  end

  // SLOT PREPARATION
  slot_t slot_nxt;
  slot_t slot_r;

  sgn_corr_prep u_prep (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_ra_busy (ra_busy_r),
      .i_ra_cycle(ra_cycle_r),
      .i_ra_slot (ra_slot_r),
      .i_ra_desc (i_ra_desc),
      .i_ctx     (ectx),
      .i_cfg     (cfg_q),
      .i_upd     (upd_q),
      .i_ofs     (ofs_q),
      .o_slot    (slot_nxt)
  );

  always_ff @(posedge i_clk) begin
    if (ra_load) begin
      slot_r <= slot_nxt;
    end
  end

  // SLOT POSITION
  logic pos_valid_r;
  logic [OFF_W-1:0] pos_r;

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

  // NCO STAGE
  logic nco_begin;
  smp_bundle_t bundle;
  logic [REL_W-1:0] nco_rel;
  logic [7:0] nco_frac_hi;
  nco_final_t nco_final;
  snap_nco_t snap_nco;

  sgn_corr_nco u_nco (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load     (ra_load),
      .i_next     (slot_nxt),
      .i_slot     (slot_r),
      .i_pos_valid(pos_valid_r),
      .i_pos      (pos_r),
      .i_smp      (i_smp),
      .o_begin    (nco_begin),
      .o_bundle   (bundle),
      .o_rel      (nco_rel),
      .o_frac_hi  (nco_frac_hi),
      .o_final    (nco_final),
      .o_snap     (snap_nco)
  );

  // CODE GENERATOR
  gen_state_t slot_gen;
  logic [NUM_TAPS-1:0] rep_on;
  logic [NUM_TAPS-1:0] rep_neg;

  sgn_code_gen u_code_gen (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_eng_id    (i_eng_id),
      .i_ra_busy   (ra_busy_r),
      .i_ra_cycle  (ra_cycle_r),
      .i_cfg       (cfg_q),
      .i_fresh     (dec_state_r == ST_ARMED),
      .i_gen       (ectx.gen),
      .i_base_chip ((dec_state_r == ST_ARMED) ? '0 : ectx.chip),
      .i_sec_idx   (ectx.sec_idx),
      .i_mask_first((dec_state_r == ST_ARMED) || ectx.at_start),
      .o_code_addr (o_code_addr),
      .i_code_rdata(i_code_rdata),
      .i_begin     (nco_begin),
      .i_run       (bundle.run),
      .i_rel       (nco_rel),
      .i_frac_hi   (nco_frac_hi),
      .o_slot_gen  (slot_gen),
      .o_rep_on    (rep_on),
      .o_rep_neg   (rep_neg)
  );

  // ACCUMULATORS
  logic acc_dump_valid;
  logic [SLOT_W-1:0] acc_dump_slot;
  dump_t acc_dump;
  logic acc_final_valid;
  acc_pair_t [NUM_TAPS-1:0] acc_final;
  logic fin_blank;
  logic fin_gap;
  logic fin_tl;
  logic [FLAG_CNT_W-1:0] fin_flag_cnt;
  logic acc_snap_valid;
  logic [FLAG_CNT_W-1:0] snap_flag_cnt;

  sgn_corr_accum u_accum (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_eng_id       (i_eng_id),
      .i_bundle       (bundle),
      .i_slot         (slot_r),
      .i_lost         (lost_r),
      .i_rep_on       (rep_on),
      .i_rep_neg      (rep_neg),
      .o_dump_valid   (acc_dump_valid),
      .o_dump_slot    (acc_dump_slot),
      .o_dump         (acc_dump),
      .o_final_valid  (acc_final_valid),
      .o_acc          (acc_final),
      .o_fl_blank     (fin_blank),
      .o_fl_gap       (fin_gap),
      .o_fl_tl        (fin_tl),
      .o_flag_cnt     (fin_flag_cnt),
      .o_snap_valid   (acc_snap_valid),
      .o_snap_flag_cnt(snap_flag_cnt)
  );

  // DUMP FIFO
  logic fifo_empty;
  logic fifo_full;

  assign lost_set   = acc_dump_valid && fifo_full;
  assign lost_clear = acc_dump_valid && !fifo_full;
  assign lost_slot  = CH_AW'(acc_dump_slot);

  sgn_fifo #(
      .DEPTH(ENG_DUMP_DEPTH),
      .WIDTH($bits(dump_t))
  ) u_dump_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (acc_dump_valid && !fifo_full),
      .i_data (acc_dump),
      .i_pop  (i_dump_pop),
      .o_data (o_dump),
      .o_empty(fifo_empty),
      .o_full (fifo_full),
      // The engine needs only the empty and full flags.
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_dump_valid = !fifo_empty;

  always_comb begin
    o_lost     = acc_dump;
    o_lost.acc = '0;
  end

  assign o_lost_valid = acc_dump_valid && fifo_full;

  // WRITE-BACK
  // The context is assembled in three steps as the last sample of the slot
  // leaves each stage, and written in a cycle without a read-ahead read.
  logic final_take;
  logic final_take_d_r;
  logic [CYC_W:0] cyc_fix_r;

  // rates after the dump of the slot, kept past the slot register reload
  logic signed [RATE_W-1:0] after_carr_rate_r;
  logic [RATE_W-1:0] after_code_rate_r;
  logic after_ofs_active_r;
  logic signed [RATE_W-1:0] after_ofs_rate_r;
  logic after_upd_pending_r;
  logic after_ofs_pending_r;

  assign final_take = pos_valid_r && (pos_r == '1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      final_take_d_r <= 1'b0;
      wb_pend_r      <= 1'b0;
    end else begin
      final_take_d_r <= final_take;
      if (acc_final_valid) begin
        wb_pend_r <= 1'b1;
      end else if (ctx_we) begin
        wb_pend_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (final_take) begin
      wb_slot_r           <= CH_AW'(slot_r.slot);
      wb_r.state          <= slot_r.state;
      wb_r.tag            <= slot_r.tag;
      wb_r.target         <= slot_r.target;
      wb_r.period         <= slot_r.period;
      wb_r.epoch          <= slot_r.epoch;
      wb_r.sec_idx        <= slot_r.sec_idx;
      wb_r.code_frac      <= slot_r.code_frac;
      wb_r.chip           <= slot_r.chip;
      wb_r.carry          <= slot_r.carry;
      wb_r.carr_phase     <= slot_r.carr_phase;
      wb_r.carr_cyc       <= slot_r.carr_cyc;
      wb_r.at_start       <= slot_r.at_start;
      wb_r.first          <= slot_r.first;
      wb_r.carr_rate      <= slot_r.carr_now;
      wb_r.code_rate      <= slot_r.code_now;
      wb_r.ofs_active     <= slot_r.ofs_now;
      wb_r.ofs_rate       <= slot_r.ofs_rate_now;
      wb_r.upd_pending    <= slot_r.upd_pending_now;
      wb_r.ofs_pending    <= slot_r.ofs_pending_now;
      wb_r.gen            <= slot_gen;
      cyc_fix_r           <= '0;
      after_carr_rate_r   <= slot_r.carr_after;
      after_code_rate_r   <= slot_r.code_after;
      after_ofs_active_r  <= slot_r.ofs_after;
      after_ofs_rate_r    <= slot_r.ofs_rate_after;
      after_upd_pending_r <= slot_r.upd_pending_after;
      after_ofs_pending_r <= slot_r.ofs_pending_after;
    end
    if (final_take_d_r && nco_final.running) begin
      wb_r.state      <= ST_RUN;
      wb_r.code_frac  <= nco_final.code_frac;
      wb_r.chip       <= nco_final.chip;
      wb_r.carry      <= nco_final.carry;
      wb_r.epoch      <= nco_final.epoch;
      wb_r.sec_idx    <= nco_final.sec_idx;
      wb_r.carr_phase <= nco_final.carr_phase;
      wb_r.carr_cyc   <= nco_final.carr_cyc;
      cyc_fix_r       <= {nco_final.carr_carry, nco_final.carr_hi};
      wb_r.at_start   <= wb_r.at_start && (nco_final.rel == REL_W'(1));
      wb_r.gen.lead   <= REL_W'(WIN_USED) - nco_final.rel;
      if (nco_final.dumped) begin
        wb_r.first       <= 1'b0;
        wb_r.carr_rate   <= after_carr_rate_r;
        wb_r.code_rate   <= after_code_rate_r;
        wb_r.ofs_active  <= after_ofs_active_r;
        wb_r.ofs_rate    <= after_ofs_rate_r;
        wb_r.upd_pending <= after_upd_pending_r;
        wb_r.ofs_pending <= after_ofs_pending_r;
      end
    end
    if (acc_final_valid) begin
      wb_r.carr_cyc <= wb_r.carr_cyc + cyc_fix_r[CYC_W-1:0] + CYC_W'(cyc_fix_r[CYC_W]);
      wb_r.acc      <= acc_final;
      wb_r.fl_blank <= fin_blank;
      wb_r.fl_gap   <= fin_gap;
      wb_r.fl_tl    <= fin_tl;
      wb_r.flag_cnt <= fin_flag_cnt;
    end
  end

  // SNAPSHOT
  logic [SLOT_W-1:0] snap_slot_r;
  logic [ TAG_W-1:0] snap_tag_r;
  logic [ IDX_W-1:0] snap_idx_r;

  always_ff @(posedge i_clk) begin
    if (pos_valid_r && slot_r.meas_en && (pos_r == slot_r.meas_off)) begin
      snap_slot_r <= slot_r.slot;
      snap_tag_r  <= slot_r.tag;
      snap_idx_r  <= slot_r.meas_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_valid <= 1'b0;
    end else begin
      o_snap_valid <= acc_snap_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (acc_snap_valid) begin
      o_snap <= '{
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
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ctx_port;
    @(posedge i_clk) disable iff (!i_rst_n) !(i_ra_start && ctx_we);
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
    @(posedge i_clk) disable iff (!i_rst_n) o_dump_valid && !i_dump_pop |=> o_dump_valid && $stable(
        o_dump
    );
  endproperty
  property p_wb_before_next;
    @(posedge i_clk) disable iff (!i_rst_n) acc_final_valid |-> !wb_pend_r;
  endproperty

  a_ctx_port :
  assert property (p_ctx_port)
  else $error("sgn_corr_engine context read and write in one cycle");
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
  a_wb_before_next :
  assert property (p_wb_before_next)
  else $error("sgn_corr_engine context write-back overrun");
`endif

endmodule
