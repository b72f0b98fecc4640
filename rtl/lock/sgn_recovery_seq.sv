// Recovery sequencer: lock actions into channel commands, narrow searches and events.
module sgn_recovery_seq
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SETTINGS
    input rec_cfg_t i_cfg,
    input logic i_tmpl_we,
    input logic i_tmpl_idx,
    input rec_tmpl_t i_tmpl,
    input logic i_lock_we,
    input logic [CH_W-1:0] i_lock_ch,
    input lock_cfg_t i_lock_cfg,
    input logic i_lock_start,
    input logic i_prof_we,
    input logic [LPROF_W-1:0] i_prof_idx,
    input lock_prof_t i_prof,
    input logic signed [RATE_W-1:0] i_acq_if,
    input logic [AID_W-1:0] i_aid_l5,

    // CHANNEL STATE
    input logic                           i_host_clear,
    input logic        [        CH_W-1:0] i_host_clear_ch,
    input chan_gen_t   [NUM_CHANNELS-1:0] i_ch_state,
    input lock_entry_t [NUM_CHANNELS-1:0] i_lock,

    // LOCK MONITOR
    input  logic                          i_act_valid,
    input  lock_act_t                     i_act,
    output logic                          o_act_ready,
    input  logic       [NUM_CHANNELS-1:0] i_stall_loss,
    output logic                          o_peek_valid,
    output logic       [        CH_W-1:0] o_peek_ch,
    input  logic                          i_peek_ready,
    input  logic                          i_peek_valid,
    // The carrier rate, epoch and index of the last report are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_peek_t                    i_peek,
    /* verilator lint_on UNUSEDSIGNAL */

    // SNOOPS
    input logic                  i_snoop_cfg,
    input logic      [ CH_W-1:0] i_snoop_ch,
    input chan_cfg_t             i_snoop_chan_cfg,
    input logic                  i_acq_rec_valid,
    // Only the header of an acquisition record is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_rec_t              i_acq_rec,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  i_acq_rec_pop,
    input logic      [IDX_W-1:0] i_sample_idx,

    // ACQUISITION ENGINE
    output logic     o_req_valid,
    output acq_req_t o_req,
    input  logic     i_arm_valid,
    input  seq_cmd_t i_arm,
    output logic     o_arm_ready,

    // ARBITER
    output logic     o_seq_valid,
    output seq_cmd_t o_seq_cmd,
    input  logic     i_seq_ready,

    // EVENTS AND STATUS
    output logic                      o_ev_valid,
    output event_t                    o_ev,
    input  logic                      i_ev_ready,
    output logic                      o_loss_pulse,
    output logic                      o_recovery_pulse,
    output logic   [NUM_CHANNELS-1:0] o_req_map,
    output logic   [NUM_CHANNELS-1:0] o_wait_map,
    output logic   [            31:0] o_ev_drop
);

  typedef enum logic [2:0] {
    S_IDLE,
    S_PEEK,
    S_PEEK_WAIT,
    S_MATH,
    S_CMD,
    S_EVENT
  } state_e;

  localparam int EV_W = $bits(event_t);
  localparam int EV_CNT_W = $clog2(EV_Q_DEPTH + 1);
  localparam int LIMIT_W = FAIL_W + 1;
  localparam logic [31:0] DROP_MAX = '1;
  localparam logic [FAIL_W-1:0] FAIL_MAX = '1;
  localparam logic [EPOCH_W-1:0] EPOCH_LEAD = EPOCH_W'(2);  // first epoch a command can reach

  function automatic logic chan_bit(input logic [NUM_CHANNELS-1:0] bits, input logic [CH_W-1:0] ch);
    chan_bit = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_bit = bits[c];
      end
    end
  endfunction

  function automatic logic [TAG_W-1:0] chan_tag(input chan_gen_t [NUM_CHANNELS-1:0] gen,
                                                input logic [CH_W-1:0] ch);
    chan_tag = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_tag = gen[c].tag;
      end
    end
  endfunction

  // CHANNEL SETTINGS
  logic [NUM_CHANNELS-1:0] rec_en;
  logic [NUM_CHANNELS-1:0] tmpl_sel;
  logic [NUM_CHANNELS-1:0][LPROF_W-1:0] profile;
  logic [NUM_CHANNELS-1:0] partner_valid;
  logic [NUM_CHANNELS-1:0][CH_W-1:0] partner;
  logic [NUM_CHANNELS-1:0][EPOCH_RATIO_W-1:0] ratio;
  logic [NUM_CHANNELS-1:0][RATE_W-1:0] code_ofs;
  logic [NUM_LOCK_PROFILES-1:0][RATE_W-1:0] slew;
  logic [NUM_CHANNELS-1:0] ready;

  sgn_rec_chan u_chan (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_lock_we      (i_lock_we),
      .i_lock_ch      (i_lock_ch),
      .i_lock_cfg     (i_lock_cfg),
      .i_prof_we      (i_prof_we),
      .i_prof_idx     (i_prof_idx),
      .i_prof         (i_prof),
      .i_ch_state     (i_ch_state),
      .i_lock         (i_lock),
      .o_rec_en       (rec_en),
      .o_tmpl_sel     (tmpl_sel),
      .o_profile      (profile),
      .o_partner_valid(partner_valid),
      .o_partner      (partner),
      .o_ratio        (ratio),
      .o_code_ofs     (code_ofs),
      .o_slew         (slew),
      .o_ready        (ready)
  );

  // NARROW JOBS
  band_e [NUM_CHANNELS-1:0] band;
  logic [NUM_CHANNELS-1:0][SEC_W-1:0] sec_len_m1;
  logic code_rd;
  logic code_rd_ack;
  logic [CH_W-1:0] ch_r;
  logic [TAG_W-1:0] new_tag_r;  // tag of the narrow request
  logic req_tmpl_r;
  logic warm_r;
  logic signed [RATE_W-1:0] peek_rate_r;
  logic [EPOCH_W-1:0] peek_epoch_r;
  logic [IDX_W-1:0] peek_idx_r;
  logic peek_clean_r;  // a clean report under the tag of the peek
  logic [TAG_W-1:0] peek_tag_r;
  logic peek_sync_r;
  logic [SEC_W-1:0] peek_phase_r;
  logic [SEC_W-1:0] peek_period_m1_r;
  logic signed [RATE_W-1:0] center;
  acq_req_t job_req;

  assign center = peek_rate_r - i_acq_if;

  sgn_rec_job u_job (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_tmpl_we       (i_tmpl_we),
      .i_tmpl_idx      (i_tmpl_idx),
      .i_tmpl          (i_tmpl),
      .i_snoop_cfg     (i_snoop_cfg),
      .i_snoop_ch      (i_snoop_ch),
      .i_snoop_chan_cfg(i_snoop_chan_cfg),
      .o_band          (band),
      .o_sec_len_m1    (sec_len_m1),
      .i_rd            (code_rd),
      .i_rd_ch         (ch_r),
      .o_rd_ack        (code_rd_ack),
      .i_tag           (new_tag_r),
      .i_tmpl_sel      (req_tmpl_r),
      .i_warm          (warm_r),
      .i_center        (center),
      .i_req_ch        (ch_r),
      .o_req           (job_req)
  );

  // EVENT SLOT
  // One event is raised per cycle: a result first, then the request in
  // progress, then an action or a stall loss. Actions are held back in any
  // cycle that one of the first two could use, so the slot never depends on
  // the action port.
  state_e state_r;
  logic   res_valid_r;
  logic   slot_free;

  assign slot_free = !res_valid_r && (state_r != S_EVENT);

  // ACTION INTAKE
  logic in_valid;
  event_t in_ev;
  logic act_set;
  rec_req_t act_req;

  sgn_rec_intake u_intake (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_act_valid    (i_act_valid),
      .i_act          (i_act),
      .o_act_ready    (o_act_ready),
      .i_stall_loss   (i_stall_loss),
      .i_lock         (i_lock),
      .i_sample_idx   (i_sample_idx),
      .i_slot_free    (slot_free),
      .i_enable       (i_cfg.enable),
      .i_rec_en       (rec_en),
      .i_band         (band),
      .i_partner_valid(partner_valid),
      .o_valid        (in_valid),
      .o_ev           (in_ev),
      .o_set          (act_set),
      .o_req          (act_req)
  );

  // RESULTS
  // A narrow record taken by the writer ends the wait of its channel when
  // the tags match. The match is made one cycle later on the registered
  // header, so a host clear in between wins.
  logic rec_take;
  logic [7:0] rec_flags;
  logic [CH_W-1:0] res_ch_r;
  logic [TAG_W-1:0] res_tag_r;
  logic res_armed_r;
  logic res_stale_r;
  logic res_lost_r;
  logic [NUM_CHANNELS-1:0] wait_r;
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] wait_tag_r;
  logic res_match;
  logic res_ev_push;
  logic res_again;
  logic res_fail_inc;
  logic res_fail_clear;

  assign rec_flags = i_acq_rec.hdr.info[15:8];
  assign rec_take = i_acq_rec_valid && i_acq_rec_pop && rec_flags[ACQ_FLAG_NARROW] &&
      (int'(i_acq_rec.hdr.ch) < NUM_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_valid_r <= 1'b0;
    end else begin
      res_valid_r <= rec_take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rec_take) begin
      res_ch_r <= CH_W'(i_acq_rec.hdr.ch);
      res_tag_r <= i_acq_rec.hdr.tag;
      res_armed_r <= rec_flags[ACQ_FLAG_ARMED];
      res_stale_r <= rec_flags[ACQ_FLAG_STALE];
      res_lost_r <= rec_flags[ACQ_FLAG_TIME_LOST];
    end
  end

  logic res_waits;

  assign res_waits = chan_bit(wait_r, res_ch_r);
  assign res_match = res_valid_r && res_waits && (wait_tag_r[res_ch_r] == res_tag_r);
  assign res_ev_push = res_match && res_armed_r;
  assign res_again = res_match && !res_armed_r && !res_stale_r;
  assign res_fail_inc = res_again && !res_lost_r;
  assign res_fail_clear = res_match && res_armed_r;

  // REQUEST MAPS
  logic clear_ok;
  logic start_set;
  logic take;
  rec_req_t take_req;
  state_e state_nxt;

  assign clear_ok  = i_host_clear && (int'(i_host_clear_ch) < NUM_CHANNELS);
  assign start_set = i_lock_we && i_lock_start && i_lock_cfg.partner_valid;

  sgn_rec_req u_req (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (i_host_clear),
      .i_clear_ch (i_host_clear_ch),
      .i_act_set  (act_set),
      .i_act_req  (act_req),
      .i_start_set(start_set),
      .i_start_ch (i_lock_ch),
      .i_start_tag(chan_tag(i_ch_state, i_lock_ch)),
      .i_again_set(res_again),
      .i_again_ch (res_ch_r),
      .i_again_tag(res_tag_r),
      .i_idle     (state_r == S_IDLE),
      .o_take     (take),
      .o_take_req (take_req),
      .o_req_map  (o_req_map)
  );

  // FAILURE COUNTS
  // The count saturates, so limits that add up past its range never drop.
  logic [NUM_CHANNELS-1:0][FAIL_W-1:0] fail_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fail_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (clear_ok && (int'(i_host_clear_ch) == c)) begin
          fail_r[c] <= '0;
        end else if (res_fail_clear && (int'(res_ch_r) == c)) begin
          fail_r[c] <= '0;
        end else if (res_fail_inc && (int'(res_ch_r) == c) && (fail_r[c] != FAIL_MAX)) begin
          fail_r[c] <= fail_r[c] + 1'b1;
        end
      end
    end
  end

  // TAKE
  // A request whose tag is not the channel's any more is dropped with no
  // command and no event. The plan of the request is fixed here.
  logic take_stale;
  logic take_go;
  logic [FAIL_W-1:0] take_fail;
  logic [LIMIT_W-1:0] fail_limit;
  logic take_drop;
  logic take_warm;
  logic take_running;
  logic [RATE_W-1:0] take_slew;
  seq_cmd_t take_cmd;

  assign take_stale = (take_req.tag != chan_tag(i_ch_state, take_req.ch));
  assign take_go = take && !take_stale;

  always_comb begin
    take_fail = fail_r[take_req.ch];
    fail_limit = LIMIT_W'(i_cfg.max_narrow) + LIMIT_W'(i_cfg.max_warm);
    take_drop = take_req.no_path || (LIMIT_W'(take_fail) >= fail_limit);
    take_warm = (take_fail >= i_cfg.max_narrow);
    take_running = i_ch_state[take_req.ch].run;
    take_slew = slew[profile[take_req.ch]];

    take_cmd = '0;
    take_cmd.ch = take_req.ch;
    take_cmd.tag = take_req.tag;
    case (take_req.kind)
      KIND_INDEX: begin
        take_cmd.op = CMD_OFFSET;
        take_cmd.ofs.epoch = take_req.epoch + EPOCH_LEAD;
        take_cmd.ofs.sec_set = 1'b1;
        take_cmd.ofs.sec_idx = take_req.sec_idx;
      end
      KIND_RECENTER: begin
        take_cmd.op = CMD_OFFSET;
        take_cmd.ofs.epoch = take_req.epoch + EPOCH_LEAD;
        take_cmd.ofs.ofs_rate = take_req.retard ? -take_slew : take_slew;
      end
      KIND_REQUEUE: take_cmd.op = CMD_STOP;
      default: take_cmd.op = CMD_ARM;
    endcase
  end

  // SEQUENCE
  rec_kind_e kind_r;
  logic [TAG_W-1:0] tag_r;
  logic running_r;
  logic [CH_W-1:0] peer_r;  // partner channel
  logic send_req_r;  // the event goes with a narrow request
  seq_cmd_t cmd_r;
  event_code_e ev_code_r;
  logic [31:0] ev_arg_r;
  logic peek_got_r;
  logic peek_capture;
  logic code_done_r;
  logic peek_done;
  logic math_start;
  logic math_done;
  chan_arm_t math_arm;
  logic own_valid;
  logic own_take;
  logic own_applied;
  logic fsm_ev_slot;
  logic peer_ready;
  logic [TAG_W-1:0] peer_tag;
  logic peer_live;

  // A partner is usable when its register-array entry carries its current
  // tag with code lock and its last clean report is of that tag too.
  assign peer_ready = chan_bit(ready, peer_r);
  assign peer_tag = chan_tag(i_ch_state, peer_r);
  assign peer_live = (int'(peer_r) < NUM_CHANNELS) && peer_ready && peek_clean_r &&
      (peek_tag_r == peer_tag);

  assign own_valid = (state_r == S_CMD);
  assign fsm_ev_slot = (state_r == S_EVENT) && !res_ev_push;
  assign peek_done = (state_r == S_PEEK_WAIT) && peek_got_r &&
      ((kind_r != KIND_REQUEUE) || code_done_r);
  assign math_start = peek_done && (kind_r == KIND_PARTNER) && peer_live;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: begin
        if (take_go) begin
          case (take_req.kind)
            KIND_INDEX, KIND_RECENTER: state_nxt = S_CMD;
            KIND_REQUEUE: begin
              if (take_drop) begin
                state_nxt = take_running ? S_CMD : S_EVENT;
              end else begin
                state_nxt = S_PEEK;
              end
            end
            default: state_nxt = S_PEEK;
          endcase
        end
      end
      S_PEEK:  if (i_peek_ready) state_nxt = S_PEEK_WAIT;
      S_PEEK_WAIT: begin
        if (math_start) begin
          state_nxt = S_MATH;
        end else if (peek_done) begin
          state_nxt = running_r ? S_CMD : S_EVENT;
        end
      end
      S_MATH:  if (math_done) state_nxt = S_CMD;
      S_CMD: begin
        if (own_take) begin
          state_nxt = (own_applied && (kind_r != KIND_INDEX)) ? S_EVENT : S_IDLE;
        end
      end
      S_EVENT: if (fsm_ev_slot) state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= S_IDLE;
      peek_got_r <= 1'b0;
      code_done_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (take) begin
        peek_got_r  <= 1'b0;
        code_done_r <= 1'b0;
      end else begin
        if (peek_capture) begin
          peek_got_r <= 1'b1;
        end
        if (code_rd_ack) begin
          code_done_r <= 1'b1;
        end
      end
    end
  end

  // Request data, loaded at the take and completed on the way.
  always_ff @(posedge i_clk) begin
    if (take) begin
      kind_r <= take_req.kind;
      ch_r <= take_req.ch;
      tag_r <= take_req.tag;
      running_r <= take_running;
      peer_r <= partner[take_req.ch];
      req_tmpl_r <= tmpl_sel[take_req.ch];
      warm_r <= take_warm;
      new_tag_r <= take_running ? take_req.tag + 1'b1 : take_req.tag;
      send_req_r <= (take_req.kind == KIND_REQUEUE) && !take_drop;
      cmd_r <= take_cmd;
      case (take_req.kind)
        KIND_RECENTER: begin
          ev_code_r <= EV_RECENTER;
          ev_arg_r  <= take_req.retard ? 32'(DIR_RETARD) : 32'(DIR_ADVANCE);
        end
        KIND_REQUEUE: begin
          if (take_drop) begin
            ev_code_r <= EV_DROP;
            ev_arg_r  <= take_req.no_path ? DROP_NO_PATH : DROP_FAILURES;
          end else begin
            ev_code_r <= EV_REQUEUE;
            ev_arg_r  <= {23'b0, take_warm, 8'(take_fail)};
          end
        end
        KIND_PARTNER: begin
          ev_code_r <= EV_PARTNER_START;
          ev_arg_r  <= 32'(partner[take_req.ch]);
        end
        default: begin
          ev_code_r <= EV_SEC_SYNC;
          ev_arg_r  <= '0;
        end
      endcase
    end
    if (peek_capture) begin
      peek_rate_r <= i_peek.carr_rate;
      peek_epoch_r <= i_peek.epoch;
      peek_idx_r <= i_peek.idx;
      peek_clean_r <= i_peek.valid;
      peek_tag_r <= i_peek.tag;
      peek_sync_r <= i_peek.sync;
      peek_phase_r <= i_peek.phase;
      peek_period_m1_r <= i_peek.period_m1;
    end
    // A partner start without a usable partner stops the channel if it runs
    // and drops it.
    if (peek_done && (kind_r == KIND_PARTNER) && !peer_live) begin
      cmd_r.op  <= CMD_STOP;
      ev_code_r <= EV_DROP;
      ev_arg_r  <= DROP_NO_PARTNER;
    end
    if ((state_r == S_MATH) && math_done) begin
      cmd_r.arm <= math_arm;
    end
  end

  // PEEK AND CODE FETCH
  // The data may come in the cycle the request is taken at the earliest.
  assign o_peek_valid = (state_r == S_PEEK);
  assign o_peek_ch = (kind_r == KIND_PARTNER) ? peer_r : ch_r;
  assign peek_capture = i_peek_valid &&
      ((state_r == S_PEEK_WAIT) || ((state_r == S_PEEK) && i_peek_ready));
  assign code_rd = ((state_r == S_PEEK) || (state_r == S_PEEK_WAIT)) &&
      (kind_r == KIND_REQUEUE) && !code_done_r;

  // PARTNER ARITHMETIC
  sgn_rec_partner u_partner (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (math_start),
      .i_rate      (peek_rate_r),
      .i_epoch     (peek_epoch_r),
      .i_idx       (peek_idx_r),
      .i_sync      (peek_sync_r),
      .i_phase     (peek_phase_r),
      .i_period_m1 (peek_period_m1_r),
      .i_ratio     (ratio[ch_r]),
      .i_sec_len_m1(sec_len_m1[ch_r]),
      .i_code_ofs  (code_ofs[ch_r]),
      .i_acq_if    (i_acq_if),
      .i_cfg       (i_cfg),
      .i_aid_l5    (i_aid_l5),
      .o_done      (math_done),
      .o_arm       (math_arm)
  );

  // COMMAND PORT
  // Acquisition arms go first. A command of the sequencer that the arbiter
  // has seen but not taken is held, even against a new arm, because the
  // arbiter requires a waiting command to stay unchanged.
  logic own_hold_r;
  logic own_sel;

  assign own_sel = own_valid && (own_hold_r || !i_arm_valid);
  assign own_take = own_sel && i_seq_ready;
  assign own_applied = own_take && (chan_tag(i_ch_state, cmd_r.ch) == cmd_r.tag);

  assign o_seq_valid = i_arm_valid || own_valid;
  assign o_seq_cmd = own_sel ? cmd_r : i_arm;
  assign o_arm_ready = !own_sel && i_seq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      own_hold_r <= 1'b0;
    end else begin
      own_hold_r <= own_sel && !i_seq_ready;
    end
  end

  // NARROW REQUEST
  // Sent with EV_REQUEUE, and only while the channel still has the tag the
  // request is for, so a request the engine would drop is never waited for.
  logic req_live;
  logic fsm_push;
  logic req_send;
  logic req_valid_r;
  acq_req_t req_r;

  assign req_live = (chan_tag(
      i_ch_state, ch_r
  ) == new_tag_r) && !(clear_ok && (i_host_clear_ch == ch_r));
  assign fsm_push = fsm_ev_slot && (!send_req_r || req_live);
  assign req_send = fsm_ev_slot && send_req_r && req_live;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
    end else begin
      req_valid_r <= req_send;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_send) begin
      req_r <= job_req;
    end
  end

  assign o_req_valid = req_valid_r;
  assign o_req = req_r;

  // WAIT FOR RESULTS
  // A wait ends with its result, with a host clear, when a requeue of the
  // channel is taken, and as soon as the channel's tag moves away from the
  // tag of the request. The narrow job's own arm moves the tag by one before
  // its record comes, so an acquisition arm applied with the request's tag
  // is remembered, and the wait then holds the tag after it.
  logic [NUM_CHANNELS-1:0] wait_armed_r;
  logic arm_take;
  logic arm_applied;
  logic requeue_go;

  assign arm_take = i_arm_valid && !own_sel && i_seq_ready;
  assign arm_applied = arm_take && (chan_tag(i_ch_state, i_arm.ch) == i_arm.tag);
  assign requeue_go = take_go && (take_req.kind == KIND_REQUEUE);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= '0;
      wait_armed_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (clear_ok && (int'(i_host_clear_ch) == c)) begin
          wait_r[c] <= 1'b0;
        end else if (req_send && (int'(ch_r) == c)) begin
          wait_r[c] <= 1'b1;
        end else if (res_match && (int'(res_ch_r) == c)) begin
          wait_r[c] <= 1'b0;
        end else if (requeue_go && (int'(take_req.ch) == c)) begin
          wait_r[c] <= 1'b0;
        end else if (i_ch_state[c].tag != wait_tag_r[c] + TAG_W'(wait_armed_r[c])) begin
          wait_r[c] <= 1'b0;
        end
        if (req_send && (int'(ch_r) == c)) begin
          wait_armed_r[c] <= 1'b0;
        end else if (arm_applied && (int'(i_arm.ch) == c) && wait_r[c] &&
                     (i_arm.tag == wait_tag_r[c])) begin
          wait_armed_r[c] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (req_send && (int'(ch_r) == c)) begin
        wait_tag_r[c] <= new_tag_r;
      end
    end
  end

  assign o_wait_map = wait_r;

  // EVENTS
  logic ev_push;
  event_t ev_data;
  logic ev_full;
  logic ev_empty;
  logic [EV_CNT_W-1:0] ev_count;
  logic ev_pop;
  logic ev_lost;
  logic [31:0] ev_drop_r;
  logic loss_pulse_r;
  logic recovery_pulse_r;

  always_comb begin
    ev_push = 1'b1;
    ev_data = '0;
    ev_data.ch_valid = 1'b1;
    ev_data.idx = i_sample_idx;
    if (res_ev_push) begin
      ev_data.code = EV_REACQUIRED;
      ev_data.ch   = res_ch_r;
      ev_data.tag  = res_tag_r;
    end else if (fsm_push) begin
      ev_data.code = ev_code_r;
      ev_data.ch   = ch_r;
      ev_data.tag  = tag_r;
      ev_data.arg  = ev_arg_r;
    end else if (in_valid) begin
      ev_data = in_ev;
    end else begin
      ev_push = 1'b0;
    end
  end

  assign ev_pop  = i_ev_ready && !ev_empty;
  assign ev_lost = ev_push && ev_full;

  sgn_fifo #(
      .DEPTH(EV_Q_DEPTH),
      .WIDTH(EV_W)
  ) u_ev_q (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (ev_push && !ev_full),
      .i_data (ev_data),
      .i_pop  (ev_pop),
      .o_data (o_ev),
      .o_empty(ev_empty),
      .o_full (ev_full),
      .o_count(ev_count)
  );

  assign o_ev_valid = !ev_empty;

  // Interrupt sources fire whether or not the event found room.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_drop_r <= '0;
      loss_pulse_r <= 1'b0;
      recovery_pulse_r <= 1'b0;
    end else begin
      if (ev_lost && (ev_drop_r != DROP_MAX)) begin
        ev_drop_r <= ev_drop_r + 1'b1;
      end
      loss_pulse_r <= ev_push && (ev_data.code inside {EV_LOSS, EV_FALSE_LOCK});
      recovery_pulse_r <= ev_push &&
          (ev_data.code inside {EV_REACQUIRED, EV_PARTNER_START, EV_DROP});
    end
  end

  assign o_loss_pulse = loss_pulse_r;
  assign o_recovery_pulse = recovery_pulse_r;
  assign o_ev_drop = ev_drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [EV_CNT_W-1:0] ev_shadow_r;
  logic math_busy_r;

  // Events accepted minus events taken by the writer, kept apart from the
  // queue's own count.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ev_shadow_r <= '0;
      math_busy_r <= 1'b0;
    end else begin
      ev_shadow_r <= ev_shadow_r + EV_CNT_W'(ev_push && !ev_full) - EV_CNT_W'(ev_pop);
      if (math_start) begin
        math_busy_r <= 1'b1;
      end else if (math_done) begin
        math_busy_r <= 1'b0;
      end
    end
  end

  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {res_ev_push, fsm_push, in_valid}
  ))
  else $error("sgn_recovery_seq two events raised in one cycle");

  a_event_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ev_count == ev_shadow_r)
  else $error("sgn_recovery_seq event queue count differs from pushes minus pops");

  a_drop_only_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ev_push && (ev_drop_r != DROP_MAX) |=> (ev_drop_r != $past(
      ev_drop_r
  )) == $past(
      ev_full
  ))
  else $error("sgn_recovery_seq event drop count out of step with a full queue");

  a_one_in_flight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_peek_valid, own_valid, math_busy_r, state_r == S_EVENT}
  ))
  else $error("sgn_recovery_seq more than one step of a request in progress");

  a_take_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (state_r == S_IDLE) && !math_busy_r && !own_valid && !o_peek_valid)
  else $error("sgn_recovery_seq request taken while another is in progress");

  a_own_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_sel && !i_seq_ready |=> own_sel && (o_seq_cmd == $past(
      o_seq_cmd
  )))
  else $error("sgn_recovery_seq waiting command changed or withdrawn");

  a_arm_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_arm_valid && !own_hold_r |-> o_seq_valid && !own_sel && (o_arm_ready == i_seq_ready))
  else $error("sgn_recovery_seq acquisition arm not passed first");

  a_cmd_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_valid |-> (cmd_r.op inside {CMD_ARM, CMD_OFFSET, CMD_STOP}) &&
      (int'(cmd_r.ch) < NUM_CHANNELS))
  else $error("sgn_recovery_seq command with a bad opcode or channel");

  a_peek_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_peek_valid && !i_peek_ready |=> o_peek_valid && (o_peek_ch == $past(
      o_peek_ch
  )))
  else $error("sgn_recovery_seq peek request changed while waiting");

  a_peek_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_peek_valid |-> peek_capture && !peek_got_r)
  else $error("sgn_recovery_seq peek data with no request outstanding");

  a_req_waits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_req_valid |-> chan_bit(
      wait_r, o_req.ch
  ) && (wait_tag_r[o_req.ch] == o_req.tag))
  else $error("sgn_recovery_seq narrow request sent without its wait");

  logic [NUM_CHANNELS-1:0] wait_moved;
  logic [NUM_CHANNELS-1:0] wait_set;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      wait_moved[c] = (i_ch_state[c].tag != wait_tag_r[c] + TAG_W'(wait_armed_r[c]));
      wait_set[c]   = req_send && (int'(ch_r) == c);
    end
  end

  a_wait_follows_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wait_r & $past(
      wait_r & wait_moved & ~wait_set
  )) == '0)
  else $error("sgn_recovery_seq wait kept after its channel's tag moved on");

  a_clear_wins :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clear_ok |=> !chan_bit(
      wait_r, $past(i_host_clear_ch)
  ) && (fail_r[$past(
      i_host_clear_ch
  )] == '0))
  else $error("sgn_recovery_seq host clear left a wait or a failure count");
`endif

endmodule
