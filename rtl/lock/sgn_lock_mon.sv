// Lock monitor, one loop report at a time through a fixed schedule.
module sgn_lock_mon
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_tlp_pkg::*;
  import sgn_lock_mon_pkg::*;
(
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    input  logic                                           i_rep_valid,
    // The frequency and code errors, the blank flag and the taps E and L are
    // not used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  loop_rep_t                                      i_rep,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           i_cfg_we,
    input  logic        [        CH_W-1:0]                 i_cfg_ch,
    // Recovery, partner and template settings belong to the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_cfg_t                                      i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           i_prof_we,
    input  logic        [     LPROF_W-1:0]                 i_prof_idx,
    input  lock_prof_t                                     i_prof,
    input  xc_cfg_t                                        i_xc_cfg,
    input  logic        [             1:0][XC_ENTRIES-1:0] i_xc_clear,
    input  logic                                           i_stall,
    input  logic        [            31:0]                 i_stall_limit,
    input  logic                                           i_loop_we,
    input  logic        [        CH_W-1:0]                 i_loop_ch,
    input  logic                                           i_snoop_cfg,
    input  logic                                           i_snoop_arm,
    input  logic                                           i_snoop_upd,
    input  logic        [        CH_W-1:0]                 i_snoop_ch,
    input  band_e                                          i_snoop_band,
    input  logic        [       SEC_W-1:0]                 i_snoop_sec_len_m1,
    input  logic        [     SEC_LEN-1:0]                 i_snoop_sec_code,
    input  logic signed [      RATE_W-1:0]                 i_snoop_carr_rate,
    input  logic        [     EPOCH_W-1:0]                 i_snoop_arm_epoch,
    input  logic        [       SEC_W-1:0]                 i_snoop_arm_sec,
    input  lock_entry_t [NUM_CHANNELS-1:0]                 i_mode,
    output lock_entry_t [NUM_CHANNELS-1:0]                 o_lock,
    output logic                                           o_edge_valid,
    output lock_edge_t                                     o_edge,
    output logic                                           o_act_valid,
    output lock_act_t                                      o_act,
    input  logic                                           i_act_ready,
    output logic        [NUM_CHANNELS-1:0]                 o_stall_loss,
    input  logic                                           i_peek_valid,
    input  logic        [        CH_W-1:0]                 i_peek_ch,
    output logic                                           o_peek_ready,
    output logic                                           o_peek_valid,
    output lock_peek_t                                     o_peek,
    output logic        [ LOCK_DROP_W-1:0]                 o_drop_count
);

  localparam int REP_W = $bits(rep_entry_t);
  localparam int ACT_W = $bits(lock_act_t);
  localparam int QUEUE_AW = $clog2(REP_Q_DEPTH);
  localparam int QUEUE_CW = QUEUE_AW + 1;
  localparam int ARG_W = 16;
  localparam int OFS_AHEAD = 2;  // an offset applies at the report's epoch + 2
  localparam int REPORT_BUDGET = 80;  // cycles between reports at the fastest

  // SETTINGS
  // The bit length is stored as B, with 0 taken as 1.
  mon_cfg_t [NUM_CHANNELS-1:0] cfg_r;
  lock_prof_t [NUM_LOCK_PROFILES-1:0] prof_r;
  mon_cfg_t cfg_in;

  always_comb begin
    cfg_in.boc = i_cfg.boc;
    cfg_in.xc_weak = i_cfg.xc_weak;
    cfg_in.pilot = i_cfg.pilot;
    cfg_in.profile = i_cfg.profile;
    cfg_in.bit_len = (i_cfg.bit_len == '0) ? BIT_LEN_W'(1) : i_cfg.bit_len;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        cfg_r[c] <= '0;
        cfg_r[c].bit_len <= BIT_LEN_W'(1);
      end
      prof_r <= '0;
    end else begin
      if (i_cfg_we) begin
        cfg_r[i_cfg_ch] <= cfg_in;
      end
      if (i_prof_we) begin
        prof_r[i_prof_idx] <= i_prof;
      end
    end
  end

  // SNOOPED RATES, BANDS AND SECONDARY LENGTHS
  logic signed [NUM_CHANNELS-1:0][RATE_W-1:0] rate_r;
  band_e [NUM_CHANNELS-1:0] band_r;
  logic [NUM_CHANNELS-1:0][SEC_W-1:0] sec_len_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rate_r <= '0;
      band_r <= '0;
      sec_len_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if ((i_snoop_arm || i_snoop_upd) && (i_snoop_ch == CH_W'(c))) begin
          rate_r[c] <= i_snoop_carr_rate;
        end
        if (i_snoop_cfg && (i_snoop_ch == CH_W'(c))) begin
          band_r[c] <= i_snoop_band;
          sec_len_r[c] <= i_snoop_sec_len_m1;
        end
      end
    end
  end

  // REPORT QUEUE
  rep_entry_t rep_in;
  rep_entry_t queue_rdata;
  logic [QUEUE_AW-1:0] queue_wr_r;
  logic [QUEUE_AW-1:0] queue_rd_r;
  logic [QUEUE_CW-1:0] queue_count_r;
  logic queue_full;
  logic queue_push;
  logic rep_drop;
  logic fetch;

  always_comb begin
    rep_in.ch = i_rep.ch;
    rep_in.tag = i_rep.tag;
    rep_in.epoch = i_rep.epoch;
    rep_in.idx = i_rep.idx;
    rep_in.first = i_rep.flags.first;
    rep_in.skip = i_rep.flags.late || i_rep.flags.gap || i_rep.flags.time_lost ||
        i_rep.flags.slewed || i_rep.flags.dump_lost;
    rep_in.prompt_i = i_rep.prompt.i;
    rep_in.prompt_q = i_rep.prompt.q;
    rep_in.pwr_ve = i_rep.pwr[TAP_VE];
    rep_in.pwr_p = i_rep.pwr[TAP_P];
    rep_in.pwr_vl = i_rep.pwr[TAP_VL];
    rep_in.pwr_n = i_rep.pwr[TAP_N];
    rep_in.closed = i_rep.closed;
    rep_in.phase_err = i_rep.phase_err;
    rep_in.mode = i_rep.mode;
  end

  assign queue_full = (int'(queue_count_r) == REP_Q_DEPTH);
  assign queue_push = i_rep_valid && !queue_full;
  assign rep_drop   = i_rep_valid && queue_full;

  sgn_ram_2p #(
      .DEPTH(REP_Q_DEPTH),
      .WIDTH(REP_W)
  ) u_queue (
      .i_clk  (i_clk),
      .i_re   (fetch),
      .i_raddr(queue_rd_r),
      .o_rdata(queue_rdata),
      .i_we   (queue_push),
      .i_waddr(queue_wr_r),
      .i_wdata(rep_in),
      .i_wmask('1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_wr_r <= '0;
      queue_rd_r <= '0;
      queue_count_r <= '0;
    end else begin
      if (queue_push) begin
        queue_wr_r <= queue_wr_r + 1'b1;
      end
      if (fetch) begin
        queue_rd_r <= queue_rd_r + 1'b1;
      end
      queue_count_r <= queue_count_r + QUEUE_CW'(queue_push) - QUEUE_CW'(fetch);
    end
  end

  // SCHEDULE
  // A report is fetched when the unit is idle or in the cycle its previous
  // report ends. The last step waits for the sub-units.
  logic busy_r;
  logic [LSTEP_W-1:0] step_r;
  logic last;
  logic commit;
  logic xc_busy_r;
  logic sec_busy_r;

  assign last   = busy_r && (int'(step_r) == STEP_END);
  assign commit = last && !xc_busy_r && !sec_busy_r;
  assign fetch  = (queue_count_r != '0) && (!busy_r || commit);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (fetch) begin
      busy_r <= 1'b1;
      step_r <= LSTEP_W'(STEP_TAKE);
    end else if (commit) begin
      busy_r <= 1'b0;
    end else if (busy_r && !last) begin
      step_r <= step_r + 1'b1;
    end
  end

  logic step_take;
  logic step_read;

  assign step_take = busy_r && (int'(step_r) == STEP_TAKE);
  assign step_read = busy_r && (int'(step_r) == STEP_READ);

  // REPORT AND CHANNEL CONTEXT
  // Settings, profile, band and secondary length are copied when the state
  // is read, so a LOCK command from then on applies to the channel's next
  // report. So does a LOOP command to a channel whose entry shows sync, which
  // asks for its edge again.
  rep_entry_t rep_r;
  mon_cfg_t cfg_cur_r;
  lock_prof_t prof_cur_r;
  band_e band_cur_r;
  logic [SEC_W-1:0] sec_len_m1_r;
  logic [DIV_W-1:0] sec_len_cur_r;
  logic resend_cur_r;
  logic [NUM_CHANNELS-1:0] resend_r;
  logic reinit_r;
  logic stall_lost_cur_r;
  logic [NUM_CHANNELS-1:0] seen_r;
  logic [NUM_CHANNELS-1:0] stall_lost_r;
  lock_entry_t [NUM_CHANNELS-1:0] lock_r;
  mon_cfg_t cfg_sel;

  assign cfg_sel = cfg_r[rep_r.ch];

  always_ff @(posedge i_clk) begin
    if (step_take) begin
      rep_r <= queue_rdata;
    end
    if (step_read) begin
      cfg_cur_r <= cfg_sel;
      prof_cur_r <= prof_r[cfg_sel.profile];
      band_cur_r <= band_r[rep_r.ch];
      sec_len_m1_r <= sec_len_r[rep_r.ch];
      sec_len_cur_r <= DIV_W'(sec_len_r[rep_r.ch]) + 1'b1;
      resend_cur_r <= resend_r[rep_r.ch];
      reinit_r <= !seen_r[rep_r.ch] || (lock_r[rep_r.ch].tag != rep_r.tag);
      stall_lost_cur_r <= stall_lost_r[rep_r.ch];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resend_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_loop_we && (i_loop_ch == CH_W'(c))) begin
          resend_r[c] <= lock_r[c].flags[LF_SYNC];
        end else if (step_read && (rep_r.ch == CH_W'(c))) begin
          resend_r[c] <= 1'b0;
        end
      end
    end
  end

  // STATE RAM
  logic [STATE_WORD_W-1:0] ram_rdata;
  logic [STATE_WORD_W-1:0] ram_wdata;
  lock_state_t state_out;
  lock_state_t state_end;

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (step_read || commit),
      .i_we   (commit),
      .i_addr (rep_r.ch),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // SHARED MULTIPLIER
  logic track_mul_valid;
  mul_tag_t track_mul_tag;
  logic signed [MUL_W-1:0] track_mul_a;
  logic signed [MUL_W-1:0] track_mul_b;
  logic cn0_mul_valid;
  mul_tag_t cn0_mul_tag;
  logic signed [MUL_W-1:0] cn0_mul_a;
  logic signed [MUL_W-1:0] cn0_mul_b;
  logic mul_valid;
  mul_tag_t mul_tag;
  logic signed [PROD_W-1:0] mul_product;

  sgn_tlp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (track_mul_valid || cn0_mul_valid),
      .i_tag    (cn0_mul_valid ? cn0_mul_tag : track_mul_tag),
      .i_a      (cn0_mul_valid ? cn0_mul_a : track_mul_a),
      .i_b      (cn0_mul_valid ? cn0_mul_b : track_mul_b),
      .o_valid  (mul_valid),
      .o_tag    (mul_tag),
      .o_product(mul_product)
  );

  // CHANNEL STATE UPDATE
  sec_in_t sec_in;
  logic edge_due;
  side_win_t side_win;
  logic [SEC_W-1:0] phase;
  logic hold_end;
  logic loss;
  logic side_peak;
  logic side_advance;
  logic slip;
  logic bit_found;
  logic [EPOCH_W-1:0] period_edge_epoch;
  logic bit_event;
  logic bit_valid;
  logic bit_sign;
  logic est;
  logic [NB_W-1:0] nb;
  logic signed [ND_W-1:0] nd;
  logic [WB_W-1:0] wb;
  logic [MWB_W-1:0] mwb;

  sgn_lock_track u_track (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_busy        (busy_r),
      .i_step        (step_r),
      .i_rep         (rep_r),
      .i_cfg         (cfg_cur_r),
      .i_prof        (prof_cur_r),
      .i_reinit      (reinit_r),
      .i_stall_lost  (stall_lost_cur_r),
      .i_ram_word    (ram_rdata),
      .i_sec_len     (sec_len_cur_r),
      .o_mul_valid   (track_mul_valid),
      .o_mul_tag     (track_mul_tag),
      .o_mul_a       (track_mul_a),
      .o_mul_b       (track_mul_b),
      .i_mul_valid   (mul_valid),
      .i_mul_tag     (mul_tag),
      .i_mul_product (mul_product),
      .o_state       (state_out),
      .o_sec_in      (sec_in),
      .o_edge_due    (edge_due),
      .o_side_win    (side_win),
      .o_phase       (phase),
      .o_hold_end    (hold_end),
      .o_loss        (loss),
      .o_side_peak   (side_peak),
      .o_side_advance(side_advance),
      .o_slip        (slip),
      .o_bit_found   (bit_found),
      .o_edge_epoch  (period_edge_epoch),
      .o_bit_event   (bit_event),
      .o_bit_valid   (bit_valid),
      .o_bit_sign    (bit_sign),
      .o_est         (est),
      .o_nb          (nb),
      .o_nd          (nd),
      .o_wb          (wb),
      .o_mwb         (mwb)
  );

  // C/N0 ESTIMATE
  logic [CN0_W-1:0] cn0;
  logic pli;

  sgn_lock_cn0 u_cn0 (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_busy       (busy_r),
      .i_step       (step_r),
      .i_prof       (prof_cur_r),
      .i_zero       (!cfg_cur_r.pilot && (cfg_cur_r.bit_len == BIT_LEN_W'(1))),
      .i_nb         (nb),
      .i_nd         (nd),
      .i_wb         (wb),
      .i_mwb        (mwb),
      .o_mul_valid  (cn0_mul_valid),
      .o_mul_tag    (cn0_mul_tag),
      .o_mul_a      (cn0_mul_a),
      .o_mul_b      (cn0_mul_b),
      .i_mul_valid  (mul_valid),
      .i_mul_tag    (mul_tag),
      .i_mul_product(mul_product),
      .o_cn0        (cn0),
      .o_pli        (pli)
  );

  // SECONDARY SYNC
  // Every report of a pilot channel goes to the search, which decides
  // whether one is due.
  logic sec_start;
  logic sec_done;
  sec_res_t sec_res;
  sec_res_t sec_res_r;

  assign sec_start = busy_r && (int'(step_r) == STEP_SEC_START) && cfg_cur_r.pilot;

  sgn_lock_secsync u_secsync (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_snoop_cfg       (i_snoop_cfg),
      .i_snoop_arm       (i_snoop_arm),
      .i_snoop_ch        (i_snoop_ch),
      .i_snoop_sec_len_m1(i_snoop_sec_len_m1),
      .i_snoop_sec_code  (i_snoop_sec_code),
      .i_snoop_arm_epoch (i_snoop_arm_epoch),
      .i_snoop_arm_sec   (i_snoop_arm_sec),
      .i_start           (sec_start),
      .i_in              (sec_in),
      .o_done            (sec_done),
      .o_res             (sec_res)
  );

  // CROSS-CORRELATION
  // Every bit end of a synchronized data channel is a bit event.
  logic xc_start;
  logic xc_done;
  logic xc_hit;
  logic [CH_W-1:0] xc_strong;
  logic xc_hit_r;
  logic [CH_W-1:0] xc_strong_r;
  lock_bit_t xc_bit;

  assign xc_start = busy_r && (int'(step_r) == STEP_XC_START) && bit_event;

  always_comb begin
    xc_bit.ch = rep_r.ch;
    xc_bit.tag = rep_r.tag;
    xc_bit.band = band_cur_r;
    xc_bit.xc_weak = cfg_cur_r.xc_weak;
    xc_bit.valid = bit_valid;
    xc_bit.sign = bit_sign;
    xc_bit.idx = rep_r.idx;
  end

  sgn_lock_xcorr u_xcorr (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_cfg   (i_xc_cfg),
      .i_clear (i_xc_clear),
      .i_lock  (lock_r),
      .i_rate  (rate_r),
      .i_start (xc_start),
      .i_bit   (xc_bit),
      .o_done  (xc_done),
      .o_hit   (xc_hit),
      .o_strong(xc_strong)
  );

  // SUB-UNIT RESULTS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xc_busy_r  <= 1'b0;
      sec_busy_r <= 1'b0;
    end else begin
      if (xc_start) begin
        xc_busy_r <= 1'b1;
      end else if (xc_done) begin
        xc_busy_r <= 1'b0;
      end
      if (sec_start) begin
        sec_busy_r <= 1'b1;
      end else if (sec_done) begin
        sec_busy_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_take) begin
      xc_hit_r  <= 1'b0;
      sec_res_r <= '0;
    end else begin
      if (xc_done) begin
        xc_hit_r <= xc_hit;
        xc_strong_r <= xc_strong;
      end
      if (sec_done) begin
        sec_res_r <= sec_res;
      end
    end
  end

  // WRITE BACK
  // A secondary sync found at this report starts the pilot's NWPR intervals
  // and its true index t. With an offset the edge is held until the epoch
  // the index correction applies, offsets are held off until then, and the
  // report itself is taken back out of the side-peak window.
  logic sec_found;
  logic sec_set;
  logic [DIV_W-1:0] true_sum;
  logic [SEC_W-1:0] true_found;  // t of the report's epoch

  assign sec_found = sec_res_r.found;
  assign sec_set = sec_res_r.found && sec_res_r.set;
  assign true_sum = DIV_W'(sec_res_r.sec_idx) + sec_len_cur_r - DIV_W'(OFS_AHEAD);
  assign true_found = SEC_W'((true_sum >= sec_len_cur_r) ? true_sum - sec_len_cur_r : true_sum);

  always_comb begin
    state_end = state_out;
    if (sec_found) begin
      state_end.sync = 1'b1;
      state_end.nw_run = 1'b1;
      state_end.nw_start = 1'b1;
      state_end.true_idx = true_found;
      state_end.edge_epoch = sec_res_r.edge_epoch;
    end
    if (sec_set) begin
      state_end.off_hold = 1'b1;
      state_end.off_end = rep_r.epoch + EPOCH_W'(OFS_AHEAD);
      state_end.edge_held = 1'b1;
      state_end.sp = side_win;
    end
    if (bit_found) begin
      state_end.nw_run = 1'b1;
    end
  end

  assign ram_wdata = pack_state(state_end);

  // ACTIONS
  // Loss and a data channel's side peak leave at fixed steps before the end,
  // and the cross-correlation, secondary index or a pilot's side peak at the
  // end, so one report's actions keep the order loss, side peak,
  // cross-correlation, secondary index. A pilot's side peak waits for its
  // secondary search, because a report that raises SEC_SET counts into no
  // side-peak window, and so never raises both.
  lock_act_t act_in;
  logic act_want;
  logic act_push;
  logic act_drop;
  logic act_full;
  logic act_empty;
  logic push_loss;
  logic push_side;
  logic push_xc;
  logic push_sec;

  assign push_loss = busy_r && (int'(step_r) == STEP_PUSH_LOSS) && loss;
  assign push_side = cfg_cur_r.pilot ? commit && side_peak && !sec_set :
      busy_r && (int'(step_r) == STEP_PUSH_SIDE) && side_peak;
  assign push_xc = commit && xc_hit_r;
  assign push_sec = commit && sec_set;
  assign act_want = push_loss || push_side || push_xc || push_sec;
  assign act_push = act_want && !act_full;
  assign act_drop = act_want && act_full;

  always_comb begin
    act_in.ch = rep_r.ch;
    act_in.tag = rep_r.tag;
    act_in.epoch = rep_r.epoch;
    act_in.idx = rep_r.idx;
    if (push_loss) begin
      act_in.kind = ACT_LOSS;
      act_in.arg  = LOSS_OUTAGE;
    end else if (push_side) begin
      act_in.kind = ACT_SIDE_PEAK;
      act_in.arg  = side_advance ? DIR_ADVANCE : DIR_RETARD;
    end else if (push_xc) begin
      act_in.kind = ACT_XCORR;
      act_in.arg  = ARG_W'(xc_strong_r);
    end else begin
      act_in.kind = ACT_SEC_SET;
      act_in.arg  = ARG_W'(sec_res_r.sec_idx);
    end
  end

  sgn_fifo #(
      .DEPTH(ACT_Q_DEPTH),
      .WIDTH(ACT_W)
  ) u_act_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (act_push),
      .i_data (act_in),
      .i_pop  (i_act_ready && !act_empty),
      .o_data (o_act),
      .o_empty(act_empty),
      .o_full (act_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_act_valid = !act_empty;

  // EDGES
  // One edge at most per report: a bit sync, a secondary sync without
  // offset, a held edge whose epoch has come, or after a LOOP command the
  // first epoch of the report's bit or secondary period.
  logic edge_send;
  logic [EPOCH_W-1:0] edge_epoch;
  logic edge_valid_r;
  lock_edge_t edge_r;

  always_comb begin
    edge_send = 1'b1;
    if (bit_found) begin
      edge_epoch = period_edge_epoch;
    end else if (sec_found && !sec_set) begin
      edge_epoch = sec_res_r.edge_epoch;
    end else if (edge_due) begin
      edge_epoch = state_out.edge_epoch;
    end else begin
      edge_epoch = period_edge_epoch;
      edge_send  = resend_cur_r && state_out.sync && !state_out.edge_held;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_valid_r <= 1'b0;
    end else begin
      edge_valid_r <= commit && edge_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit) begin
      edge_r.ch <= rep_r.ch;
      edge_r.tag <= rep_r.tag;
      edge_r.epoch <= edge_epoch;
    end
  end

  assign o_edge_valid = edge_valid_r;
  assign o_edge = edge_r;

  // REGISTER ARRAY, STALL CLEAR AND PEEK
  entry_upd_t entry_upd;

  always_comb begin
    entry_upd.reinit = reinit_r;
    entry_upd.hold_end = hold_end;
    entry_upd.loss = loss;
    entry_upd.est = est;
    entry_upd.cn0 = cn0;
    entry_upd.lost = state_out.lost;
    entry_upd.pli = pli;
    entry_upd.sync = bit_found || sec_found;
    entry_upd.slip = slip;
  end

  // The peek RAM keeps the last report with skip clear.
  peek_word_t peek_wdata;

  always_comb begin
    peek_wdata.epoch = rep_r.epoch;
    peek_wdata.idx = rep_r.idx;
    peek_wdata.sync = state_end.sync;
    peek_wdata.phase = sec_found ? true_found : phase;
    peek_wdata.period_m1 = cfg_cur_r.pilot ? sec_len_m1_r : SEC_W'(cfg_cur_r.bit_len - 1'b1);
  end

  sgn_lock_array u_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_commit     (commit),
      .i_ch         (rep_r.ch),
      .i_tag        (rep_r.tag),
      .i_upd        (entry_upd),
      .i_clean      (!rep_r.skip),
      .i_peek_wdata (peek_wdata),
      .i_read       (step_read),
      .i_mode       (i_mode),
      .i_stall      (i_stall),
      .i_stall_limit(i_stall_limit),
      .i_rate       (rate_r),
      .i_peek_valid (i_peek_valid),
      .i_peek_ch    (i_peek_ch),
      .o_peek_ready (o_peek_ready),
      .o_peek_valid (o_peek_valid),
      .o_peek       (o_peek),
      .o_lock       (lock_r),
      .o_seen       (seen_r),
      .o_stall_lost (stall_lost_r),
      .o_stall_loss (o_stall_loss)
  );

  assign o_lock = lock_r;

  // DROP COUNT
  logic [LOCK_DROP_W-1:0] drop_r;
  logic [  LOCK_DROP_W:0] drop_sum;

  assign drop_sum = (LOCK_DROP_W + 1)'(drop_r) + (LOCK_DROP_W + 1)'(rep_drop) +
      (LOCK_DROP_W + 1)'(act_drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop_r <= '0;
    end else begin
      drop_r <= drop_sum[LOCK_DROP_W] ? '1 : drop_sum[LOCK_DROP_W-1:0];
    end
  end

  assign o_drop_count = drop_r;

  // SCHEDULE CHECKS
  if (STEP_END + 1 > REPORT_BUDGET) begin : g_budget
    $error(
        "sgn_lock_mon schedule of %0d cycles exceeds the %0d-cycle report spacing",
        STEP_END + 1,
        REPORT_BUDGET
    );
  end
  if (STEP_XC_START <= STEP_HIST || STEP_PUSH_LOSS <= STEP_LOSS) begin : g_order
    $error("sgn_lock_mon schedule uses a result before its step");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rep_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rep_valid |-> int'(i_rep.ch) < NUM_CHANNELS)
  else $error("sgn_lock_mon report of channel %0d", i_rep.ch);

  a_cfg_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cfg_we |-> int'(i_cfg_ch) < NUM_CHANNELS)
  else $error("sgn_lock_mon LOCK command for channel %0d", i_cfg_ch);

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(queue_count_r) <= REP_Q_DEPTH)
  else $error("sgn_lock_mon report queue count above its depth");

  a_queue_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_wr_r - queue_rd_r == QUEUE_AW'(queue_count_r))
  else $error("sgn_lock_mon report queue pointers disagree with the count");

  a_report_drop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rep_valid |-> queue_push != rep_drop)
  else $error("sgn_lock_mon report neither queued nor dropped");

  a_one_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> !busy_r || commit)
  else $error("sgn_lock_mon report fetched while another is processed");

  a_schedule :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> ##STEP_END last)
  else $error("sgn_lock_mon report did not reach its last step on schedule");

  a_one_mul_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(track_mul_valid && cn0_mul_valid))
  else $error("sgn_lock_mon two multiplier issues in one step");

  a_xc_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xc_start |-> !xc_busy_r)
  else $error("sgn_lock_mon cross-correlation started while busy");

  a_xc_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) xc_done |-> xc_busy_r && !xc_start)
  else $error("sgn_lock_mon cross-correlation done without a start");

  a_sec_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sec_start |-> !sec_busy_r)
  else $error("sgn_lock_mon secondary search started while busy");

  a_sec_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sec_done |-> sec_busy_r && !sec_start)
  else $error("sgn_lock_mon secondary search done without a start");

  a_sub_units_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(xc_busy_r && sec_busy_r))
  else $error("sgn_lock_mon both sub-units run for one report");

  a_one_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {push_loss, push_side, push_xc, push_sec}
  ))
  else $error("sgn_lock_mon two actions in one cycle");

  a_action_accounting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) act_want |-> act_push != act_drop)
  else $error("sgn_lock_mon action neither queued nor dropped");

  a_act_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_act_valid && !i_act_ready |=>
      o_act_valid && $stable(
      o_act
  ))
  else $error("sgn_lock_mon action changed before it was taken");

  a_drop_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (rep_drop || act_drop) && o_drop_count != '1 |=>
      o_drop_count != $past(
      o_drop_count
  ))
  else $error("sgn_lock_mon drop not counted");

  a_drop_cause :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rep_drop && !act_drop |=> $stable(
      o_drop_count
  ))
  else $error("sgn_lock_mon drop count moved without a drop");

  a_edge_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_edge_valid |=> !o_edge_valid)
  else $error("sgn_lock_mon edge longer than one cycle");

  a_one_sync_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> !(bit_found && sec_found))
  else $error("sgn_lock_mon bit and secondary sync at one report");

  a_held_edge_sync :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit && edge_due |-> state_out.sync)
  else $error("sgn_lock_mon held edge of a channel without sync");

  a_state_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) commit |-> seen_r[rep_r.ch] || reinit_r)
  else $error("sgn_lock_mon state of an unseen channel written without a reinitialization");
`endif

endmodule
