// Tracking loop processor, one dump at a time through a fixed schedule.
module sgn_tlp
  import sgn_pkg::*;
  import sgn_tlp_pkg::*;
  import sgn_lock_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_dq_valid,
    input  dump_t                          i_dq_dump,
    output logic                           o_dq_pop,
    output logic                           o_rec_valid,
    output dump_t                          o_rec_dump,
    input  logic                           i_rec_pop,
    input  logic        [NUM_CHANNELS-1:0] i_corr_en,
    input  logic                           i_snoop_arm,
    input  logic                           i_snoop_cfg,
    input  logic        [        CH_W-1:0] i_snoop_ch,
    input  logic signed [      RATE_W-1:0] i_snoop_carr_rate,
    input  logic        [      RATE_W-1:0] i_snoop_code_rate,
    input  band_e                          i_snoop_band,
    output logic                           o_upd_valid,
    output tlp_cmd_t                       o_upd,
    input  logic                           i_upd_ready,
    input  logic                           i_loop_we,
    input  logic        [        CH_W-1:0] i_loop_ch,
    input  loop_cfg_t                      i_loop_cfg,
    input  logic                           i_prof_we,
    input  logic        [      PROF_W-1:0] i_prof_idx,
    input  loop_prof_t                     i_prof,
    input  logic        [       AID_W-1:0] i_aid_l1,
    input  logic        [       AID_W-1:0] i_aid_l5,
    input  logic                           i_edge_valid,
    input  lock_edge_t                     i_edge,
    output logic                           o_rep_valid,
    output loop_rep_t                      o_rep,
    output lock_entry_t [NUM_CHANNELS-1:0] o_lock
);

  localparam int DUMP_CYCLES = STEP_LAST + 2;  // from one take to the earliest next
  localparam int DUMP_BUDGET = 256;
  localparam int UPD_DEPTH = 4;
  localparam int REC_DEPTH = 2;
  localparam int UPD_W = $bits(tlp_cmd_t);
  localparam int DUMP_W = $bits(dump_t);
  localparam int STATE_W = $bits(loop_state_t);
  localparam int LOCK_FLAGS_W = 8;
  localparam int UPD_EPOCH_AHEAD = 2;  // epoch e + 1 has begun at the dump of e

  // LOOP SETTINGS
  // A written coh_len of 0 is taken as 1 and one above 20 as 20, as the
  // register stores it. A LOOP command that turns a loop on asks for a
  // reinitialization and any other one for a realignment, and either request
  // waits for the channel's next dump.
  loop_cfg_t [NUM_CHANNELS-1:0] cfg_r;
  logic [NUM_CHANNELS-1:0] reinit_req_r;
  logic [NUM_CHANNELS-1:0] realign_req_r;
  loop_cfg_t loop_cfg_in;
  logic take;

  always_comb begin
    loop_cfg_in = i_loop_cfg;
    if (i_loop_cfg.coh_len == '0) begin
      loop_cfg_in.coh_len = COH_W'(1);
    end else if (int'(i_loop_cfg.coh_len) > COH_MAX) begin
      loop_cfg_in.coh_len = COH_W'(COH_MAX);
    end
  end

  logic [NUM_CHANNELS-1:0] loop_write;
  logic [NUM_CHANNELS-1:0] turn_on;
  logic [NUM_CHANNELS-1:0] taken;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      loop_write[c] = i_loop_we && (i_loop_ch == CH_W'(c));
      turn_on[c] = loop_cfg_in.enable && !cfg_r[c].enable;
      taken[c] = take && (i_dq_dump.ch == CH_W'(c));
    end
  end

  // LOCK MONITOR EDGES
  // Each channel holds its newest edge until its next dump is taken, which
  // uses it up, or a LOOP command drops it. An edge arriving in the cycle of
  // either is held for the next dump.
  logic [NUM_CHANNELS-1:0] edge_held_r;
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] edge_tag_r;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] edge_epoch_r;
  logic [NUM_CHANNELS-1:0] edge_in;
  logic [NUM_CHANNELS-1:0] edge_apply;
  logic edge_sel;
  logic [EPOCH_W-1:0] edge_epoch_sel;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      edge_in[c] = i_edge_valid && (i_edge.ch == CH_W'(c));
      edge_apply[c] = taken[c] && edge_sel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      edge_held_r <= '0;
    end else begin
      edge_held_r <= (edge_held_r & ~taken & ~loop_write) | edge_in;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (edge_in[c]) begin
        edge_tag_r[c]   <= i_edge.tag;
        edge_epoch_r[c] <= i_edge.epoch;
      end
    end
  end

  // A request written in the cycle its channel's dump is taken is kept for
  // the next dump, and so are its settings over those of an edge used then.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        cfg_r[c] <= '0;
        cfg_r[c].coh_len <= COH_W'(1);
      end
      reinit_req_r  <= '1;
      realign_req_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (loop_write[c]) begin
          cfg_r[c] <= loop_cfg_in;
        end else if (edge_apply[c]) begin
          cfg_r[c].edge_valid <= 1'b1;
          cfg_r[c].edge_epoch <= edge_epoch_sel;
        end
      end
      reinit_req_r  <= (reinit_req_r & ~taken) | (loop_write & turn_on);
      realign_req_r <= (realign_req_r & ~taken) | (loop_write & ~turn_on);
    end
  end

  // PROFILES
  loop_prof_t [NUM_PROFILES-1:0] prof_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prof_r <= '0;
    end else if (i_prof_we) begin
      prof_r[i_prof_idx] <= i_prof;
    end
  end

  // SNOOPED ARM RATES AND BAND
  logic signed [NUM_CHANNELS-1:0][RATE_W-1:0] carr_arm_r;
  logic [NUM_CHANNELS-1:0][RATE_W-1:0] code_arm_r;
  band_e [NUM_CHANNELS-1:0] band_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      carr_arm_r <= '0;
      code_arm_r <= '0;
      band_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_snoop_arm && (i_snoop_ch == CH_W'(c))) begin
          carr_arm_r[c] <= i_snoop_carr_rate;
          code_arm_r[c] <= i_snoop_code_rate;
        end
        if (i_snoop_cfg && (i_snoop_ch == CH_W'(c))) begin
          band_r[c] <= i_snoop_band;
        end
      end
    end
  end

  // CHANNEL SELECT
  // Indexed selects give balanced mux trees on the pop path. The dump queue
  // only holds channels below NUM_CHANNELS.
  loop_cfg_t cfg_sel;
  loop_cfg_t cfg_edge;
  logic reinit_sel;
  logic realign_sel;
  logic corr_sel;
  aid_ctx_t ctx_sel;

  assign cfg_sel = cfg_r[i_dq_dump.ch];
  assign edge_sel = edge_held_r[i_dq_dump.ch] && (edge_tag_r[i_dq_dump.ch] == i_dq_dump.tag);
  assign edge_epoch_sel = edge_epoch_r[i_dq_dump.ch];

  // A used edge realigns the channel at this dump with its epoch.
  always_comb begin
    cfg_edge = cfg_sel;
    if (edge_sel) begin
      cfg_edge.edge_valid = 1'b1;
      cfg_edge.edge_epoch = edge_epoch_sel;
    end
  end

  assign reinit_sel = reinit_req_r[i_dq_dump.ch];
  assign realign_sel = realign_req_r[i_dq_dump.ch];
  assign corr_sel = i_corr_en[i_dq_dump.ch];
  assign ctx_sel.carr_arm = carr_arm_r[i_dq_dump.ch];
  assign ctx_sel.code_arm = code_arm_r[i_dq_dump.ch];
  assign ctx_sel.aid = (band_r[i_dq_dump.ch] == BAND_L5) ? i_aid_l5 : i_aid_l1;

  // INTAKE
  // A dump is taken only when the update FIFO has room for its update and
  // the record FIFO for its record, so nothing is dropped later.
  logic busy_r;
  logic [STEP_W-1:0] step_r;
  logic last;
  logic upd_full;
  logic rec_full;
  dump_t dump_r;
  loop_cfg_t cfg_cur_r;
  logic reinit_cur_r;
  logic realign_cur_r;
  loop_prof_t prof_cur_r;
  aid_ctx_t ctx_cur_r;

  assign take = !busy_r && i_dq_valid && !upd_full && (!rec_full || !corr_sel);
  assign last = busy_r && (int'(step_r) == STEP_LAST);
  assign o_dq_pop = take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      step_r <= '0;
    end else if (take) begin
      busy_r <= 1'b1;
      step_r <= '0;
    end else if (last) begin
      busy_r <= 1'b0;
    end else if (busy_r) begin
      step_r <= step_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      dump_r <= i_dq_dump;
      cfg_cur_r <= cfg_edge;
      reinit_cur_r <= reinit_sel;
      realign_cur_r <= realign_sel || edge_sel;
      prof_cur_r <= prof_r[cfg_sel.profile];
      ctx_cur_r <= ctx_sel;
    end
  end

  // STATE RAM
  loop_state_t ram_rdata;
  loop_state_t state_out;

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (take || last),
      .i_we   (last),
      .i_addr (last ? dump_r.ch : i_dq_dump.ch),
      .i_wdata(state_out),
      .o_rdata(ram_rdata)
  );

  // SHARED MULTIPLIER
  logic dump_mul_valid;
  mul_tag_t dump_mul_tag;
  logic signed [MUL_W-1:0] dump_mul_a;
  logic signed [MUL_W-1:0] dump_mul_b;
  logic filter_mul_valid;
  mul_tag_t filter_mul_tag;
  logic signed [MUL_W-1:0] filter_mul_a;
  logic signed [MUL_W-1:0] filter_mul_b;
  logic mul_valid;
  mul_tag_t mul_tag;
  logic signed [PROD_W-1:0] mul_product;

  sgn_tlp_mul u_mul (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (dump_mul_valid || filter_mul_valid),
      .i_tag    (filter_mul_valid ? filter_mul_tag : dump_mul_tag),
      .i_a      (filter_mul_valid ? filter_mul_a : dump_mul_a),
      .i_b      (filter_mul_valid ? filter_mul_b : dump_mul_b),
      .o_valid  (mul_valid),
      .o_tag    (mul_tag),
      .o_product(mul_product)
  );

  // DUMP UPDATE
  loop_state_t dump_state;
  logic close;
  logic [NUM_TAPS-1:0][PWR_W-1:0] pwr;

  sgn_tlp_dump u_dump (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_busy       (busy_r),
      .i_step       (step_r),
      .i_dump       (dump_r),
      .i_cfg        (cfg_cur_r),
      .i_reinit_req (reinit_cur_r),
      .i_realign_req(realign_cur_r),
      .i_carr_arm   (ctx_cur_r.carr_arm),
      .i_ram_state  (ram_rdata),
      .o_mul_valid  (dump_mul_valid),
      .o_mul_tag    (dump_mul_tag),
      .o_mul_a      (dump_mul_a),
      .o_mul_b      (dump_mul_b),
      .i_mul_valid  (mul_valid),
      .i_mul_tag    (mul_tag),
      .i_mul_product(mul_product),
      .o_state      (dump_state),
      .o_close      (close),
      .o_pwr        (pwr)
  );

  // DISCRIMINATORS
  logic signed [  ANG_W-1:0] phase_err;
  logic signed [  ANG_W-1:0] freq_err;
  logic signed [RATIO_W-1:0] code_err;

  sgn_tlp_disc u_disc (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_busy     (busy_r),
      .i_step     (step_r),
      .i_cfg      (cfg_cur_r),
      .i_state    (dump_state),
      .o_phase_err(phase_err),
      .o_freq_err (freq_err),
      .o_code_err (code_err)
  );

  // LOOP FILTERS
  logic signed [LOOP_STATE_W-1:0] carr_w;
  logic signed [LOOP_STATE_W-1:0] carr_a;
  logic signed [LOOP_STATE_W-1:0] code_w;
  loop_mode_e mode;
  logic [SMOOTH_W-1:0] fsm;
  logic [SMOOTH_W-1:0] psm;
  logic [CNT_W-1:0] cnt;
  logic signed [RATE_W-1:0] carr_rate;
  logic [RATE_W-1:0] code_rate;

  sgn_tlp_filter u_filter (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_busy       (busy_r),
      .i_step       (step_r),
      .i_state      (dump_state),
      .i_prof       (prof_cur_r),
      .i_ctx        (ctx_cur_r),
      .i_phase_err  (phase_err),
      .i_freq_err   (freq_err),
      .i_code_err   (code_err),
      .o_mul_valid  (filter_mul_valid),
      .o_mul_tag    (filter_mul_tag),
      .o_mul_a      (filter_mul_a),
      .o_mul_b      (filter_mul_b),
      .i_mul_valid  (mul_valid),
      .i_mul_tag    (mul_tag),
      .i_mul_product(mul_product),
      .o_carr_w     (carr_w),
      .o_carr_a     (carr_a),
      .o_code_w     (code_w),
      .o_mode       (mode),
      .o_fsm        (fsm),
      .o_psm        (psm),
      .o_cnt        (cnt),
      .o_carr_rate  (carr_rate),
      .o_code_rate  (code_rate)
  );

  // WRITE BACK
  always_comb begin
    state_out = dump_state;
    if (close) begin
      state_out.carr_w = carr_w;
      state_out.carr_a = carr_a;
      state_out.code_w = code_w;
      state_out.mode = mode;
      state_out.fsm = fsm;
      state_out.psm = psm;
      state_out.cnt = cnt;
    end
  end

  // RATE UPDATES
  tlp_cmd_t upd_in;
  logic upd_push;
  logic upd_empty;

  always_comb begin
    upd_in = '0;
    upd_in.ch = dump_r.ch;
    upd_in.tag = state_out.tag;
    upd_in.upd.epoch = dump_r.epoch + EPOCH_W'(UPD_EPOCH_AHEAD);
    upd_in.upd.carr_rate = carr_rate;
    upd_in.upd.code_rate = code_rate;
  end

  assign upd_push = last && close;

  sgn_fifo #(
      .DEPTH(UPD_DEPTH),
      .WIDTH(UPD_W)
  ) u_upd_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (upd_push),
      .i_data (upd_in),
      .i_pop  (i_upd_ready && !upd_empty),
      .o_data (o_upd),
      .o_empty(upd_empty),
      .o_full (upd_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_upd_valid = !upd_empty;

  // CORRELATOR RECORDS
  logic rec_push;
  logic rec_empty;

  assign rec_push = take && corr_sel;

  sgn_fifo #(
      .DEPTH(REC_DEPTH),
      .WIDTH(DUMP_W)
  ) u_rec_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rec_push),
      .i_data (i_dq_dump),
      .i_pop  (i_rec_pop && !rec_empty),
      .o_data (o_rec_dump),
      .o_empty(rec_empty),
      .o_full (rec_full),
      /* verilator lint_off PINCONNECTEMPTY */
      .o_count()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign o_rec_valid = !rec_empty;

  // LOOP REPORT
  logic rep_valid_r;
  loop_rep_t rep_r;
  loop_rep_t rep_nxt;

  always_comb begin
    rep_nxt = '0;
    rep_nxt.ch = dump_r.ch;
    rep_nxt.tag = dump_r.tag;
    rep_nxt.epoch = dump_r.epoch;
    rep_nxt.idx = dump_r.idx;
    rep_nxt.flags = dump_r.flags;
    rep_nxt.prompt = dump_r.acc[TAP_P];
    rep_nxt.pwr = pwr;
    rep_nxt.closed = close;
    rep_nxt.phase_err = close ? phase_err : '0;
    rep_nxt.freq_err = close ? freq_err : '0;
    rep_nxt.code_err = close ? code_err : '0;
    rep_nxt.mode = state_out.mode;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rep_valid_r <= 1'b0;
    end else begin
      rep_valid_r <= last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (last) begin
      rep_r <= rep_nxt;
    end
  end

  assign o_rep_valid = rep_valid_r;
  assign o_rep = rep_r;

  // MODE ARRAY
  lock_entry_t [NUM_CHANNELS-1:0] lock_r;
  logic [LOCK_FLAGS_W-1:0] lock_flags;

  assign lock_flags = {{(LOCK_FLAGS_W - 3) {1'b0}}, state_out.mode, cfg_cur_r.enable};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= '0;
    end else if (last) begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (dump_r.ch == CH_W'(c)) begin
          lock_r[c].tag <= dump_r.tag;
          lock_r[c].cn0_valid <= 1'b0;
          lock_r[c].cn0 <= '0;
          lock_r[c].flags <= lock_flags;
        end
      end
    end
  end

  assign o_lock = lock_r;

  // SCHEDULE CHECKS
  if (DUMP_CYCLES > DUMP_BUDGET) begin : g_budget
    $error("sgn_tlp schedule of %0d cycles exceeds the %0d-cycle budget", DUMP_CYCLES, DUMP_BUDGET);
  end
  if (STEP_POS > STEP_FLL) begin : g_position
    $error("sgn_tlp interval position arrives after the FLL sums need it");
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dq_pop |-> i_dq_valid)
  else $error("sgn_tlp popped an empty dump queue");

  a_dump_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dq_pop |-> int'(i_dq_dump.ch) < NUM_CHANNELS)
  else $error("sgn_tlp dump of channel %0d", i_dq_dump.ch);

  a_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dq_pop |-> ##DUMP_CYCLES o_rep_valid)
  else $error("sgn_tlp dump not reported within its schedule");

  a_rep_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rep_valid |=> !o_rep_valid)
  else $error("sgn_tlp loop report longer than one cycle");

  a_one_mul_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(dump_mul_valid && filter_mul_valid))
  else $error("sgn_tlp two multiplier issues in one step");

  a_upd_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) upd_push |-> !upd_full)
  else $error("sgn_tlp rate update lost to a full FIFO");

  a_rec_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rec_push |-> !rec_full)
  else $error("sgn_tlp correlator record lost to a full FIFO");

  a_upd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_upd_valid && !i_upd_ready |=>
      o_upd_valid && $stable(
      o_upd
  ))
  else $error("sgn_tlp rate update changed before it was taken");

  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rec_valid && !i_rec_pop |=>
      o_rec_valid && $stable(
      o_rec_dump
  ))
  else $error("sgn_tlp record changed before its pop");

  a_rec_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_pop |-> o_rec_valid)
  else $error("sgn_tlp record popped while none is held");

  a_state_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last |-> state_out.tag == dump_r.tag)
  else $error("sgn_tlp state written back under another tag");

  a_edge_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_edge_valid |-> int'(i_edge.ch) < NUM_CHANNELS)
  else $error("sgn_tlp edge of channel %0d", i_edge.ch);

  a_edge_used_up :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && !edge_in[i_dq_dump.ch] |=> !edge_held_r[dump_r.ch])
  else $error("sgn_tlp edge still held after its channel's dump");

  a_edge_realigns :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take && edge_sel && !loop_write[i_dq_dump.ch] |=>
      realign_cur_r && cfg_cur_r.edge_valid && cfg_r[dump_r.ch].edge_valid &&
      (cfg_r[dump_r.ch].edge_epoch == cfg_cur_r.edge_epoch))
  else $error("sgn_tlp used edge did not reach the channel's settings");

  a_close_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) last && close |-> cfg_cur_r.enable)
  else $error("sgn_tlp interval closed on a disabled loop");
`endif

endmodule
