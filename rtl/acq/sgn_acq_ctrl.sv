// Job control of the acquisition engine: job choice, ring freeze and release, arm and result record.
module sgn_acq_ctrl
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SETTINGS
    // The resampler rate and shift are the resampler's own.
    /* verilator lint_off UNUSEDSIGNAL */
    input acq_cfg_t             i_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic     [AID_W-1:0] i_aid_l1,

    // JOBS
    input logic                         i_push,
    input acq_job_t                     i_push_job,
    input chan_gen_t [NUM_CHANNELS-1:0] i_ch_state,
    input logic                         i_req_valid,
    input acq_req_t                     i_req,
    input logic                         i_clear_valid,
    input logic      [        CH_W-1:0] i_clear_ch,

    // CAPTURE RING
    output logic                 o_freeze,
    output logic                 o_release,
    input  logic                 i_frozen,
    input  logic [CAP_CNT_W-1:0] i_unbroken,
    input  logic [CAP_NUM_W-1:0] i_cap_num,
    input  logic [   CAP_AW-1:0] i_wptr,
    input  logic [    IDX_W-1:0] i_newest_idx,
    input  logic [         31:0] i_newest_phase,
    input  logic                 i_time_lost,     // a time-lost word, aligned with the ring

    // SEARCH
    output logic                   o_start,
    output acq_job_t               o_job,
    output logic      [CAP_AW-1:0] o_base,
    output logic      [      31:0] o_rs_period,
    output logic      [FFT_AW-1:0] o_win_start,
    output logic      [  FFT_AW:0] o_win_len,
    input  logic                   i_busy,
    input  logic                   i_done,
    input  acq_peak_t              i_result,

    // ARM
    output logic     o_arm_valid,
    output seq_cmd_t o_arm,
    input  logic     i_arm_ready,

    // RECORD
    output logic     o_rec_valid,
    output acq_rec_t o_rec,
    input  logic     i_rec_pop,
    output acq_rec_t o_last_rec,

    // STATUS
    output acq_status_t o_status,
    output logic        o_done_pulse,
    output logic        o_full_pulse
);

  // SIZES
  localparam int WORD_W = 32;
  // The job time leaves its pipeline two cycles after the counter value it
  // uses and is presented one cycle later, so this counter runs three ahead
  // of the stamp counter.
  localparam int TIME_LEAD = 3;
  localparam logic [JOB_TIME_W-1:0] TIME_MAX = '1;
  localparam int N_SMALL = 2 ** FFT_LOG2_SMALL;

  typedef enum logic [3:0] {
    S_IDLE,
    S_FETCH,
    S_PREP,
    S_DECIDE,
    S_RELEASE,
    S_WAIT,
    S_FREEZE,
    S_LATCH,
    S_START,
    S_RUN,
    S_ARM,
    S_SEND,
    S_REC
  } state_e;

  function automatic logic [TAG_W-1:0] chan_tag(input chan_gen_t [NUM_CHANNELS-1:0] gen,
                                                input logic [CH_W-1:0] ch);
    chan_tag = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_tag = gen[c].tag;
      end
    end
  endfunction

  function automatic logic [STAMP_W-1:0] count_up(input logic [STAMP_W-1:0] value);
    return {value[STAMP_W-1] ^ (&value[WORD_W-1:0]), value[WORD_W-1:0] + 1'b1};
  endfunction

  // TIME BASE
  // Stamps are 33 bits, so a difference is exact below 2^33 cycles. Every
  // entry counts the 2^31-cycle boundaries passed since its stamp, and three
  // of them mean more than 2^32 cycles.
  logic [STAMP_W-1:0] cycle_r;
  logic [STAMP_W-1:0] lead_r;
  logic wrap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
      lead_r  <= STAMP_W'(TIME_LEAD);
      wrap_r  <= 1'b0;
    end else begin
      cycle_r <= count_up(cycle_r);
      lead_r  <= count_up(lead_r);
      wrap_r  <= &cycle_r[WORD_W-2:0];
    end
  end

  // JOB QUEUE AND REQUESTS
  logic q_avail;
  logic q_waiting;
  logic take;
  logic q_job_valid;
  logic q_job_drop;
  acq_job_t q_job;
  logic [STAMP_W-1:0] q_job_stamp;
  logic [WRAP_W-1:0] q_job_wraps;
  logic [$clog2(JOB_Q_DEPTH+1)-1:0] queued;
  logic [31:0] push_drop;
  logic [NUM_CHANNELS-1:0] req_map;

  sgn_acq_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_stamp      (cycle_r),
      .i_wrap       (wrap_r),
      .i_push       (i_push),
      .i_push_job   (i_push_job),
      .o_full_pulse (o_full_pulse),
      .o_push_drop  (push_drop),
      .i_req_valid  (i_req_valid),
      .i_req        (i_req),
      .i_clear_valid(i_clear_valid),
      .i_clear_ch   (i_clear_ch),
      .i_ch_state   (i_ch_state),
      .o_avail      (q_avail),
      .o_waiting    (q_waiting),
      .i_take       (take),
      .o_job_valid  (q_job_valid),
      .o_job_drop   (q_job_drop),
      .o_job        (q_job),
      .o_job_stamp  (q_job_stamp),
      .o_job_wraps  (q_job_wraps),
      .o_queued     (queued),
      .o_req_map    (req_map)
  );

  // JOB SEQUENCE
  state_e state_r;
  state_e state_nxt;
  logic enough;
  logic run_end;
  logic arm_start;
  logic arm_done;
  logic stale_now;
  logic send_arm;
  logic out_free;
  logic load_rec;
  logic done_seen_r;
  logic released_r;
  logic waited_r;
  logic reused_r;
  logic stale_r;
  logic armed_r;
  logic lost_flag_r;
  logic lost_watch;
  logic lost_now;
  logic lost_r;

  acq_job_t job_r;
  logic [STAMP_W-1:0] stamp_r;
  logic [WRAP_W-1:0] wraps_r;
  logic [CAP_CNT_W-1:0] len_r;
  logic [FFT_AW-1:0] ws_r;
  logic [FFT_AW:0] wl_r;

  assign take = (state_r == S_IDLE) && i_cfg.enable && q_avail;
  assign enough = i_unbroken >= len_r;
  assign run_end = (done_seen_r || i_done) && !i_busy;
  assign arm_start = (state_r == S_RUN) && run_end;
  assign stale_now = job_r.arm_en && ((int'(job_r.ch) >= NUM_CHANNELS) || (chan_tag(
      i_ch_state, job_r.ch
  ) != job_r.tag));
  assign send_arm = job_r.arm_en && i_result.detected && !stale_now && !lost_now;
  assign out_free = !o_rec_valid || i_rec_pop;
  assign load_rec = (state_r == S_REC) && out_free;

  // A reuse job that finds the ring frozen with enough samples runs on them
  // at once, and every other job finding it frozen releases it. The ring
  // then records until it holds L unbroken samples and is frozen. The count
  // is checked again once frozen, so a time-lost in the freeze cycle sends
  // the job back to wait.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      S_IDLE: if (take) state_nxt = S_FETCH;
      S_FETCH: state_nxt = q_job_valid ? S_PREP : S_IDLE;
      S_PREP: state_nxt = S_DECIDE;
      S_DECIDE: begin
        if (i_frozen) begin
          state_nxt = (job_r.reuse && enough) ? S_LATCH : S_RELEASE;
        end else begin
          state_nxt = enough ? S_FREEZE : S_WAIT;
        end
      end
      S_RELEASE: state_nxt = S_WAIT;
      S_WAIT: begin
        if (i_frozen) begin
          state_nxt = released_r ? S_WAIT : S_RELEASE;
        end else if (enough) begin
          state_nxt = S_FREEZE;
        end
      end
      S_FREEZE: state_nxt = S_LATCH;
      S_LATCH: state_nxt = (i_frozen && enough) ? S_START : S_WAIT;
      S_START: state_nxt = S_RUN;
      S_RUN: if (run_end) state_nxt = S_ARM;
      S_ARM: begin
        if (arm_done) begin
          state_nxt = send_arm ? S_SEND : S_REC;
        end
      end
      S_SEND: if (i_arm_ready) state_nxt = S_REC;
      S_REC: if (out_free) state_nxt = S_IDLE;
      default: state_nxt = S_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= S_IDLE;
      done_seen_r <= 1'b0;
      released_r  <= 1'b0;
      waited_r    <= 1'b0;
      reused_r    <= 1'b0;
      stale_r     <= 1'b0;
      armed_r     <= 1'b0;
      lost_flag_r <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      released_r <= (state_r == S_RELEASE);
      if (state_r == S_START) begin
        done_seen_r <= 1'b0;
      end else if ((state_r == S_RUN) && i_done) begin
        done_seen_r <= 1'b1;
      end
      if (state_r == S_PREP) begin
        waited_r    <= 1'b0;
        reused_r    <= 1'b0;
        stale_r     <= 1'b0;
        armed_r     <= 1'b0;
        lost_flag_r <= 1'b0;
      end
      if ((state_nxt == S_RELEASE) || (state_nxt == S_WAIT)) begin
        waited_r <= 1'b1;
        reused_r <= 1'b0;
      end
      if ((state_r == S_DECIDE) && (state_nxt == S_LATCH)) begin
        reused_r <= 1'b1;
      end
      // TIME_LOST marks an arm withheld, so a job with no arm to send
      // leaves it clear.
      if ((state_r == S_ARM) && arm_done) begin
        stale_r     <= stale_now;
        lost_flag_r <= job_r.arm_en && i_result.detected && !stale_now && lost_now;
      end
      if ((state_r == S_SEND) && i_arm_ready) begin
        armed_r <= 1'b1;
      end
    end
  end

  // TIME-LOST WATCH
  // From the freeze to the arm decision a time-lost word means the sample
  // index no longer gives the time of the data. The watch restarts whenever
  // the job goes back to wait. It ends when the arm is presented, because
  // the arbiter port allows no withdrawal.
  assign lost_watch = (state_r == S_FREEZE) || (state_r == S_LATCH) || (state_r == S_START) ||
      (state_r == S_RUN) || (state_r == S_ARM);
  assign lost_now = lost_r || (i_time_lost && lost_watch);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_r <= 1'b0;
    end else if ((state_r == S_PREP) || (state_r == S_DECIDE) || (state_r == S_WAIT)) begin
      lost_r <= 1'b0;
    end else if (lost_watch && i_time_lost) begin
      lost_r <= 1'b1;
    end
  end

  // JOB REGISTERS
  // The wrap count goes on counting while the job runs.
  always_ff @(posedge i_clk) begin
    if ((state_r == S_FETCH) && q_job_valid) begin
      job_r   <= q_job;
      stamp_r <= q_job_stamp;
      wraps_r <= (wrap_r && (q_job_wraps != '1)) ? q_job_wraps + 1'b1 : q_job_wraps;
    end else if (wrap_r && (wraps_r != '1)) begin
      wraps_r <= wraps_r + 1'b1;
    end
  end

  // L and the effective window [ws, ws + wl) of the job's N.
  logic [  FFT_AW:0] n_len;
  logic [FFT_AW-1:0] ws;
  logic [  FFT_AW:0] rest;

  always_comb begin
    n_len = job_r.size_16k ? (FFT_AW + 1)'(FFT_N_MAX) : (FFT_AW + 1)'(N_SMALL);
    ws = job_r.size_16k ? job_r.win_start : FFT_AW'(job_r.win_start[FFT_LOG2_SMALL-1:0]);
    rest = n_len - (FFT_AW + 1)'(ws);
  end

  always_ff @(posedge i_clk) begin
    if (state_r == S_PREP) begin
      len_r <= job_r.size_16k ? CAP_CNT_W'({job_r.k, FFT_LOG2_MAX'(0)}) :
          CAP_CNT_W'({job_r.k, FFT_LOG2_SMALL'(0)});
      ws_r <= ws;
      wl_r <= ((job_r.win_len == '0) || (job_r.win_len > rest)) ? rest : job_r.win_len;
    end
  end

  // DATA OF THE JOB
  // Taken from the frozen ring, and the settings with them, so the arm
  // matches the data even if the host rewrites the registers meanwhile.
  logic [CAP_AW-1:0] base_r;
  logic [IDX_W-1:0] n_last_r;
  logic [31:0] rho_last_r;
  logic [CAP_NUM_W-1:0] cap_num_r;
  logic [31:0] rs_period_r;
  logic [RATE_W-1:0] if_rate_r;
  logic [AID_W-1:0] aid_r;

  always_ff @(posedge i_clk) begin
    if (state_r == S_LATCH) begin
      base_r      <= i_wptr - len_r[CAP_AW-1:0];
      n_last_r    <= i_newest_idx;
      rho_last_r  <= i_newest_phase;
      cap_num_r   <= i_cap_num;
      rs_period_r <= i_cfg.rs_period;
      if_rate_r   <= i_cfg.if_rate;
      aid_r       <= i_aid_l1;
    end
  end

  // ARM ARITHMETIC
  logic signed [RATE_W-1:0] doppler;
  logic [IDX_W+TGT_FRAC_W-1:0] target;
  logic [PERIOD_W-1:0] period;
  logic signed [RATE_W-1:0] carr_rate;
  logic [RATE_W-1:0] code_rate;

  sgn_acq_arm u_arm (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_start    (arm_start),
      .i_job      (job_r),
      .i_peak     (i_result),
      .i_len      (len_r),
      .i_n_last   (n_last_r),
      .i_rho_last (rho_last_r),
      .i_rs_period(rs_period_r),
      .i_if_rate  (if_rate_r),
      .i_aid      (aid_r),
      .o_done     (arm_done),
      .o_doppler  (doppler),
      .o_target   (target),
      .o_period   (period),
      .o_carr_rate(carr_rate),
      .o_code_rate(code_rate)
  );

  // ARM COMMAND
  always_comb begin
    o_arm = '0;
    o_arm.op = CMD_ARM;
    o_arm.ch = job_r.ch;
    o_arm.tag = job_r.tag;
    o_arm.arm.target = target;
    o_arm.arm.period = period;
    o_arm.arm.epoch = job_r.epoch;
    o_arm.arm.sec_idx = job_r.sec_idx;
    o_arm.arm.carr_rate = carr_rate;
    o_arm.arm.code_rate = code_rate;
  end

  assign o_arm_valid = (state_r == S_SEND);

  // JOB TIME
  // Push or request to presentation, saturating.
  logic [WORD_W:0] time_diff_r;
  logic time_top_r;
  logic time_sat_r;
  logic [JOB_TIME_W-1:0] time_r;

  always_ff @(posedge i_clk) begin
    time_diff_r <= {1'b0, lead_r[WORD_W-1:0]} - {1'b0, stamp_r[WORD_W-1:0]};
    time_top_r <= lead_r[WORD_W] ^ stamp_r[WORD_W];
    time_sat_r <= (wraps_r == '1);
    time_r      <= (time_sat_r || (time_top_r ^ time_diff_r[WORD_W])) ? TIME_MAX :
        time_diff_r[WORD_W-1:0];
  end

  // RESULT RECORD
  acq_rec_t rec;
  logic [7:0] flags;

  always_comb begin
    flags = '0;
    flags[ACQ_FLAG_DETECTED] = i_result.detected;
    flags[ACQ_FLAG_ARMED] = armed_r;
    flags[ACQ_FLAG_REUSE_REQ] = job_r.reuse;
    flags[ACQ_FLAG_REUSED] = reused_r;
    flags[ACQ_FLAG_NARROW] = job_r.narrow;
    flags[ACQ_FLAG_STALE] = stale_r;
    flags[ACQ_FLAG_WAITED] = waited_r;
    flags[ACQ_FLAG_TIME_LOST] = lost_flag_r;

    rec = '0;
    rec.hdr.rtype = REC_ACQ;
    rec.hdr.len_units = 8'(ACQ_REC_UNITS);
    rec.hdr.ch = job_r.arm_en ? 8'(job_r.ch) : REC_NO_CHANNEL;
    rec.hdr.tag = job_r.arm_en ? job_r.tag : '0;
    rec.hdr.info = {flags, job_r.id};
    rec.body[1] = {cap_num_r, i_result.second, i_result.peak};
    rec.body[2] = {3'b0, job_r.size_16k, i_result.bin, i_result.noise_cnt, i_result.noise_sum};
    rec.body[3] = {time_r, 11'b0, job_r.k, 2'b0, i_result.lag};
    rec.body[4] = AXI_DW'(n_last_r);
    rec.body[5] = {doppler, rho_last_r};
    rec.body[6] = target;
    rec.body[7] = AXI_DW'(period);
  end

  // A record waits here until the writer pops it, and the next job's record
  // waits in S_REC meanwhile.
  logic rec_valid_r;
  acq_rec_t rec_r;
  acq_rec_t last_rec_r;
  logic done_pulse_r;
  logic release_end_r;
  logic release_drop;
  logic release_drop_r;
  logic [31:0] jobs_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_valid_r   <= 1'b0;
      last_rec_r    <= '0;
      done_pulse_r  <= 1'b0;
      release_end_r <= 1'b0;
      release_drop_r <= 1'b0;
      jobs_done_r   <= '0;
    end else begin
      done_pulse_r   <= load_rec;
      // The ring stays frozen for a job that waits at the end of this one.
      release_end_r  <= load_rec && !q_waiting;
      release_drop_r <= release_drop;
      if (load_rec) begin
        rec_valid_r <= 1'b1;
        last_rec_r  <= rec;
        jobs_done_r <= jobs_done_r + 1'b1;
      end else if (i_rec_pop) begin
        rec_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_rec) begin
      rec_r <= rec;
    end
  end

  // OUTPUTS
  assign o_freeze = (state_r == S_FREEZE);
  // A stale request dropped with nothing else waiting must not leave the
  // ring frozen, or a much later job would run on old samples. The release
  // follows the drop by a cycle, because the drop decision ends a long path
  // through the request table and the tag compare.
  assign release_drop = (state_r == S_FETCH) && !q_job_valid && !q_waiting && i_frozen;
  assign o_release = (state_r == S_RELEASE) || release_end_r || release_drop_r;
  assign o_start = (state_r == S_START);
  assign o_job = job_r;
  assign o_base = base_r;
  assign o_rs_period = rs_period_r;
  assign o_win_start = ws_r;
  assign o_win_len = wl_r;
  assign o_rec_valid = rec_valid_r;
  assign o_rec = rec_r;
  assign o_last_rec = last_rec_r;
  assign o_done_pulse = done_pulse_r;

  assign o_status = '{
          queued: queued,
          busy: !((state_r == S_IDLE) || (state_r == S_FETCH)),
          frozen: i_frozen,
          cap_num: i_cap_num,
          unbroken: i_unbroken,
          push_drop: push_drop,
          jobs_done: jobs_done_r,
          req_map: req_map
      };

  // ASSERTIONS
`ifndef SYNTHESIS
  a_rec_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rec_valid && !i_rec_pop |=> o_rec_valid && $stable(
      o_rec
  ))
  else $error("sgn_acq_ctrl record changed before it was popped");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rec_pop |-> o_rec_valid)
  else $error("sgn_acq_ctrl pop without a record");

  a_arm_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arm_valid && !i_arm_ready |=> o_arm_valid && $stable(
      o_arm
  ))
  else $error("sgn_acq_ctrl arm command changed while waiting");

  a_arm_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arm_valid |-> int'(o_arm.ch) < NUM_CHANNELS)
  else $error("sgn_acq_ctrl arm for a channel out of range");

  a_ring_pulses :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_freeze && o_release))
  else $error("sgn_acq_ctrl freeze and release in one cycle");

  a_freeze_recording :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_freeze |-> !i_frozen)
  else $error("sgn_acq_ctrl freeze of a frozen ring");

  // A time-lost in the latch cycle clears the count just as the job starts.
  a_start_data :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> i_frozen && (enough || lost_r))
  else $error("sgn_acq_ctrl job started without L frozen samples");

  // The job froze the ring itself, and a time-lost seen from its start on.
  logic check_froze_r;
  logic check_lost_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (state_r == S_PREP)) begin
      check_froze_r <= 1'b0;
      check_lost_r  <= 1'b0;
    end else begin
      if (o_freeze) begin
        check_froze_r <= 1'b1;
      end
      if (i_time_lost && (o_start || (state_r == S_RUN) || (state_r == S_ARM))) begin
        check_lost_r <= 1'b1;
      end
    end
  end

  a_reuse_only :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start && !check_froze_r |-> job_r.reuse)
  else $error("sgn_acq_ctrl job without reuse started on a ring it did not freeze");

  a_reused_flag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_start |-> reused_r == !check_froze_r)
  else $error("sgn_acq_ctrl REUSED flag disagrees with the freeze");

  a_no_arm_after_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_arm_valid
  ) |-> !check_lost_r && !lost_r)
  else $error("sgn_acq_ctrl arm presented after a time-lost in the job's window");

  a_lost_not_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_rec |-> !(flags[ACQ_FLAG_TIME_LOST] && flags[ACQ_FLAG_ARMED]))
  else $error("sgn_acq_ctrl record both armed and time-lost");

  a_done_running :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_done |-> state_r == S_RUN)
  else $error("sgn_acq_ctrl peak result outside a running job");

  a_fetch_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == S_FETCH |-> q_job_valid || q_job_drop)
  else $error("sgn_acq_ctrl fetch without a job or a drop");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start |-> (o_win_len != '0) && ((FFT_AW + 1)'(o_win_start) + o_win_len <= n_len))
  else $error("sgn_acq_ctrl window outside the frame");
`endif

endmodule
