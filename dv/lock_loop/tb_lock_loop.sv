// Lock harness: loop processor, lock monitor and recovery sequencer around modelled channels.
module tb_lock_loop;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
  import tlp_tb_pkg::*;
  import lock_tb_pkg::*;

  localparam int ROUND_SAMPLES = 61380;  // sample time of one round, a C/A epoch
  localparam real MS_SAMPLES = 61380.0;
  localparam int QUIET_CYCLES = 300;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int ARM_LEAD = 4096;  // samples from the round end to an arm target
  localparam int CYCLES_PER_SAMPLE = 6;
  localparam int WIDE_W = 256;
  localparam int ACQ_ROUNDS = 3;  // rounds a narrow job takes in the acquisition model
  localparam int E1_HALF_NARROW_TB = 26;  // 0.1 chip
  localparam int E1_HALF_WIDE_TB = 128;  // 0.5 chip

  // Loop and lock profile numbers of the settings file.
  localparam int LOOP_CA = 0;
  localparam int LOOP_E1 = 1;
  localparam int LOOP_PILOT = 2;
  localparam int LOCK_CA = 0;
  localparam int LOCK_E1 = 1;

  // Outcomes of a narrow job in the acquisition model.
  typedef enum int {
    OUT_MISS,
    OUT_HIT,
    OUT_STALE,
    OUT_TIME_LOST,
    OUT_HOLD
  } outcome_e;

  typedef enum int {
    H_ASSIGN,
    H_ARM,
    H_STOP,
    H_LOOP,
    H_LOCK,
    H_LPROF,
    H_PROF,
    H_TMPL
  } host_kind_e;

  typedef struct {
    host_kind_e kind;
    int ch;
    chan_cfg_t cfg;
    chan_arm_t arm;
    loop_cfg_t loop;
    lock_cfg_t lock;
    logic start;
    lock_prof_t lprof;
    loop_prof_t prof;
    rec_tmpl_t tmpl;
    int idx;
  } host_op_t;

  // Commands taken by the arbiter, applied to the channel models at the end
  // of the round, which stands for the next read-ahead.
  typedef struct {
    cmd_op_e op;
    int ch;
    logic [TAG_W-1:0] tag;
    chan_arm_t arm;
    rate_upd_t upd;
    code_ofs_t ofs;
  } model_cmd_t;

  // OBSERVATIONS
  typedef struct {
    int cycle;
    longint sidx;
    lock_act_t act;
  } act_obs_t;

  typedef struct {
    int cycle;
    longint sidx;
    event_t ev;
  } ev_obs_t;

  typedef struct {
    int cycle;
    longint sidx;
    seq_cmd_t cmd;
    logic applied;
    logic from_acq;
  } cmd_obs_t;

  typedef struct {
    int cycle;
    longint sidx;
    acq_req_t req;
    logic signed [RATE_W-1:0] carr;  // last carrier rate written for the channel
  } req_obs_t;

  typedef struct {
    int cycle;
    lock_edge_t value;
  } edge_obs_t;

  // A peek as the testbench sees it: the partner's last report with skip
  // clear, its last carrier rate, whether it has sync (an edge under its
  // tag), and the true bit position or secondary index of that report's
  // epoch with the bit or secondary length.
  typedef struct {
    int cycle;
    int ch;
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    logic signed [RATE_W-1:0] carr;
    logic sync;
    int phase;
    int period;
  } peek_obs_t;

  typedef struct {
    int cycle;
    longint sidx;
    acq_rec_t rec;
    logic decoy;
  } rec_obs_t;

  typedef struct {
    logic valid;
    logic [TAG_W-1:0] tag;
    logic [EPOCH_W-1:0] epoch;
    logic [IDX_W-1:0] idx;
    int cycle;
  } last_rep_t;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // LOOP PROCESSOR PORTS
  logic dq_valid;
  dump_t dq_dump;
  logic dq_pop;
  logic fwd_valid;
  dump_t fwd_dump;
  logic snoop_arm;
  logic snoop_cfg;
  logic snoop_upd;
  logic [CH_W-1:0] snoop_ch;
  logic signed [RATE_W-1:0] snoop_carr_rate;
  logic [RATE_W-1:0] snoop_code_rate;
  band_e snoop_band;
  logic [SEC_W-1:0] snoop_sec_len_m1;
  logic [SEC_LEN-1:0] snoop_sec_code;
  logic [EPOCH_W-1:0] snoop_arm_epoch;
  logic [SEC_W-1:0] snoop_arm_sec;
  chan_cfg_t snoop_chan_cfg;
  logic upd_valid;
  tlp_cmd_t upd;
  logic upd_ready;
  logic loop_we;
  logic [CH_W-1:0] loop_ch;
  loop_cfg_t loop_cfg;
  logic prof_we;
  logic [PROF_W-1:0] prof_idx;
  loop_prof_t prof;
  logic [AID_W-1:0] aid_l1;
  logic [AID_W-1:0] aid_l5;
  logic rep_valid;
  loop_rep_t rep;
  lock_entry_t [NUM_CHANNELS-1:0] mode;

  // LOCK MONITOR PORTS
  logic lock_we;
  logic [CH_W-1:0] lock_ch;
  lock_cfg_t lock_cfg;
  logic lock_start;
  logic lprof_we;
  logic [LPROF_W-1:0] lprof_idx;
  lock_prof_t lprof;
  xc_cfg_t xc_cfg;
  logic stall;
  logic [31:0] stall_limit;
  lock_entry_t [NUM_CHANNELS-1:0] lock;
  logic edge_valid;
  lock_edge_t edge_out;
  logic act_valid;
  lock_act_t act;
  logic act_ready;
  logic [NUM_CHANNELS-1:0] stall_loss;
  logic peek_req_valid;
  logic [CH_W-1:0] peek_req_ch;
  logic peek_req_ready;
  logic peek_valid;
  lock_peek_t peek;
  logic [LOCK_DROP_W-1:0] lock_drop;

  // SEQUENCER PORTS
  rec_cfg_t rec_cfg;
  logic tmpl_we;
  logic tmpl_idx;
  rec_tmpl_t tmpl;
  logic signed [RATE_W-1:0] acq_if;
  logic host_clear;
  logic [CH_W-1:0] host_clear_ch;
  chan_gen_t [NUM_CHANNELS-1:0] ch_state;
  logic acq_rec_valid;
  acq_rec_t acq_rec;
  logic acq_rec_pop;
  logic [IDX_W-1:0] sample_idx;
  logic req_valid;
  acq_req_t req;
  logic arm_valid;
  seq_cmd_t arm_cmd;
  logic arm_ready;
  logic seq_valid;
  seq_cmd_t seq_cmd;
  logic seq_ready;
  logic ev_valid;
  event_t ev;
  logic ev_ready;
  logic loss_pulse;
  logic recovery_pulse;
  logic [NUM_CHANNELS-1:0] req_map;
  logic [NUM_CHANNELS-1:0] wait_map;
  logic [31:0] ev_drop;

  sgn_tlp u_tlp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dq_valid       (dq_valid),
      .i_dq_dump        (dq_dump),
      .o_dq_pop         (dq_pop),
      .o_rec_valid      (fwd_valid),
      .o_rec_dump       (fwd_dump),
      .i_rec_pop        (fwd_valid),
      .i_corr_en        ('0),
      .i_snoop_arm      (snoop_arm),
      .i_snoop_cfg      (snoop_cfg),
      .i_snoop_ch       (snoop_ch),
      .i_snoop_carr_rate(snoop_carr_rate),
      .i_snoop_code_rate(snoop_code_rate),
      .i_snoop_band     (snoop_band),
      .o_upd_valid      (upd_valid),
      .o_upd            (upd),
      .i_upd_ready      (upd_ready),
      .i_loop_we        (loop_we),
      .i_loop_ch        (loop_ch),
      .i_loop_cfg       (loop_cfg),
      .i_prof_we        (prof_we),
      .i_prof_idx       (prof_idx),
      .i_prof           (prof),
      .i_aid_l1         (aid_l1),
      .i_aid_l5         (aid_l5),
      .i_edge_valid     (edge_valid),
      .i_edge           (edge_out),
      .o_rep_valid      (rep_valid),
      .o_rep            (rep),
      .o_lock           (mode)
  );

  sgn_lock_mon u_lock (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rep_valid       (rep_valid),
      .i_rep             (rep),
      .i_cfg_we          (lock_we),
      .i_cfg_ch          (lock_ch),
      .i_cfg             (lock_cfg),
      .i_prof_we         (lprof_we),
      .i_prof_idx        (lprof_idx),
      .i_prof            (lprof),
      .i_xc_cfg          (xc_cfg),
      .i_xc_clear        ('0),
      .i_stall           (stall),
      .i_stall_limit     (stall_limit),
      .i_loop_we         (loop_we),
      .i_loop_ch         (loop_ch),
      .i_snoop_cfg       (snoop_cfg),
      .i_snoop_arm       (snoop_arm),
      .i_snoop_upd       (snoop_upd),
      .i_snoop_ch        (snoop_ch),
      .i_snoop_band      (snoop_band),
      .i_snoop_sec_len_m1(snoop_sec_len_m1),
      .i_snoop_sec_code  (snoop_sec_code),
      .i_snoop_carr_rate (snoop_carr_rate),
      .i_snoop_arm_epoch (snoop_arm_epoch),
      .i_snoop_arm_sec   (snoop_arm_sec),
      .i_mode            (mode),
      .o_lock            (lock),
      .o_edge_valid      (edge_valid),
      .o_edge            (edge_out),
      .o_act_valid       (act_valid),
      .o_act             (act),
      .i_act_ready       (act_ready),
      .o_stall_loss      (stall_loss),
      .i_peek_valid      (peek_req_valid),
      .i_peek_ch         (peek_req_ch),
      .o_peek_ready      (peek_req_ready),
      .o_peek_valid      (peek_valid),
      .o_peek            (peek),
      .o_drop_count      (lock_drop)
  );

  sgn_recovery_seq u_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (rec_cfg),
      .i_tmpl_we       (tmpl_we),
      .i_tmpl_idx      (tmpl_idx),
      .i_tmpl          (tmpl),
      .i_lock_we       (lock_we),
      .i_lock_ch       (lock_ch),
      .i_lock_cfg      (lock_cfg),
      .i_lock_start    (lock_start),
      .i_prof_we       (lprof_we),
      .i_prof_idx      (lprof_idx),
      .i_prof          (lprof),
      .i_acq_if        (acq_if),
      .i_aid_l5        (aid_l5),
      .i_host_clear    (host_clear),
      .i_host_clear_ch (host_clear_ch),
      .i_ch_state      (ch_state),
      .i_lock          (lock),
      .i_act_valid     (act_valid),
      .i_act           (act),
      .o_act_ready     (act_ready),
      .i_stall_loss    (stall_loss),
      .o_peek_valid    (peek_req_valid),
      .o_peek_ch       (peek_req_ch),
      .i_peek_ready    (peek_req_ready),
      .i_peek_valid    (peek_valid),
      .i_peek          (peek),
      .i_snoop_cfg     (snoop_cfg),
      .i_snoop_ch      (snoop_ch),
      .i_snoop_chan_cfg(snoop_chan_cfg),
      .i_acq_rec_valid (acq_rec_valid),
      .i_acq_rec       (acq_rec),
      .i_acq_rec_pop   (acq_rec_pop),
      .i_sample_idx    (sample_idx),
      .o_req_valid     (req_valid),
      .o_req           (req),
      .i_arm_valid     (arm_valid),
      .i_arm           (arm_cmd),
      .o_arm_ready     (arm_ready),
      .o_seq_valid     (seq_valid),
      .o_seq_cmd       (seq_cmd),
      .i_seq_ready     (seq_ready),
      .o_ev_valid      (ev_valid),
      .o_ev            (ev),
      .i_ev_ready      (ev_ready),
      .o_loss_pulse    (loss_pulse),
      .o_recovery_pulse(recovery_pulse),
      .o_req_map       (req_map),
      .o_wait_map      (wait_map),
      .o_ev_drop       (ev_drop)
  );

  // SETTINGS
  loop_prof_t loop_profs[3];
  lock_prof_t lock_profs[2];
  rec_tmpl_t tmpls[2];
  logic [31:0] set_acq_if;
  logic [31:0] set_l5_if;
  logic [31:0] set_l5_code_rate0;
  logic [39:0] set_l5_period0;
  logic [31:0] set_l5_per_aid;
  logic [31:0] set_aid_l5;
  int set_max_narrow;
  int set_max_warm;

  // CHANNELS AND ARBITER
  lock_channel chans[NUM_CHANNELS];
  chan_gen_t gen[NUM_CHANNELS];
  chan_cfg_t cfgs[NUM_CHANNELS];
  lock_cfg_t lock_cfgs[NUM_CHANNELS];
  logic signed [RATE_W-1:0] last_carr[NUM_CHANNELS];
  logic follow[NUM_CHANNELS];  // the channel model follows the arms of the arbiter
  int epoch_offset[NUM_CHANNELS];  // channel epoch count minus true epoch
  last_rep_t last_rep[NUM_CHANNELS];
  model_cmd_t model_q[$];
  host_op_t host_q[$];
  host_op_t host_cur;
  logic host_fire;
  logic snoop_due;
  model_cmd_t snoop_cmd;
  chan_cfg_t snoop_cfg_value;
  dump_t queue[$];

  // TRAFFIC
  int cycle;
  int round;
  int round_cycle0;
  longint round_base;
  int upd_percent;
  int seq_percent;
  int ev_percent;
  int seq_hold;  // cycles the arbiter keeps the sequencer port closed, -1 until released
  int ev_hold;
  int pushed;
  int popped;
  int reports;
  int activity;
  int discarded_seq;
  int discarded_upd;
  int loss_pulses;
  int recovery_pulses;

  // OBSERVATIONS
  act_obs_t acts[$];
  ev_obs_t evs[$];
  cmd_obs_t cmds[$];
  req_obs_t reqs[$];
  edge_obs_t edges[$];
  peek_obs_t peeks[$];
  rec_obs_t recs[$];
  int code_lock_cycle[NUM_CHANNELS];  // first cycle the register array showed code lock
  logic [TAG_W-1:0] lock_start_tag[NUM_CHANNELS];
  int lock_start_cycle[NUM_CHANNELS];
  logic [EPOCH_W-1:0] first_epoch[NUM_CHANNELS];  // epoch of the first dump after the last arm

  // ACQUISITION MODEL
  logic acq_req_valid[NUM_CHANNELS];
  acq_req_t acq_req[NUM_CHANNELS];
  int acq_last;
  logic acq_busy;
  acq_req_t acq_job;
  int acq_done_round;
  outcome_e outcomes[NUM_CHANNELS][$];
  outcome_e acq_outcome;
  int acq_release;  // round from which a held job may finish, -1 for none
  acq_rec_t rec_pending[$];
  int rec_decoys;  // records at the head of rec_pending that end no wait
  int rec_wait;
  logic arm_pending;
  int arm_present_cycle;
  logic arm_present_seq_valid;
  seq_cmd_t arm_present_seq_cmd;

  // CHECKS
  int passed;
  int failed;
  int assert_failures;
  string test_name;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL cycle %0d round %0d: %s", cycle, round, what);
    end
  endfunction

  // SETTINGS FILE
  task automatic read_settings(input string path);
    int fd;
    int index;
    string line;
    string kind;
    string name;
    logic [WIDE_W-1:0] wide;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      if (kind == "loop_prof") begin
        if ($sscanf(line, "%s %d %h", kind, index, wide) != 3) $fatal(1, "bad line: %s", line);
        loop_profs[index] = loop_prof_t'(wide[$bits(loop_prof_t)-1:0]);
      end else if (kind == "lock_prof") begin
        if ($sscanf(line, "%s %d %h", kind, index, wide) != 3) $fatal(1, "bad line: %s", line);
        lock_profs[index] = lock_prof_t'(wide[$bits(lock_prof_t)-1:0]);
      end else if (kind == "tmpl") begin
        if ($sscanf(line, "%s %d %h", kind, index, wide) != 3) $fatal(1, "bad line: %s", line);
        tmpls[index] = rec_tmpl_t'(wide[$bits(rec_tmpl_t)-1:0]);
      end else if (kind == "value") begin
        if ($sscanf(line, "%s %s %h", kind, name, wide) != 3) $fatal(1, "bad line: %s", line);
        if (name == "acq_if") set_acq_if = wide[31:0];
        else if (name == "l5_if") set_l5_if = wide[31:0];
        else if (name == "l5_code_rate0") set_l5_code_rate0 = wide[31:0];
        else if (name == "l5_period0") set_l5_period0 = wide[39:0];
        else if (name == "l5_per_aid") set_l5_per_aid = wide[31:0];
        else if (name == "aid_l5") set_aid_l5 = wide[31:0];
        else if (name == "max_narrow") set_max_narrow = int'(wide[31:0]);
        else if (name == "max_warm") set_max_warm = int'(wide[31:0]);
        else $fatal(1, "unknown value %s", name);
      end else $fatal(1, "unknown settings line: %s", line);
    end
    $fclose(fd);
  endtask

  // SAMPLE TIME
  function automatic real round_end();
    return real'(round + 1) * MS_SAMPLES;
  endfunction

  // HOST
  function automatic void host_push(input host_op_t op);
    host_q.push_back(op);
  endfunction

  function automatic host_op_t host_blank(input host_kind_e kind, input int ch);
    host_op_t op;
    op.kind = kind;
    op.ch = ch;
    op.cfg = '0;
    op.arm = '0;
    op.loop = '0;
    op.lock = '0;
    op.start = 1'b0;
    op.lprof = '0;
    op.prof = '0;
    op.tmpl = '0;
    op.idx = 0;
    return op;
  endfunction

  function automatic void host_arbiter(input host_kind_e kind, input int ch, input chan_cfg_t cfg,
                                       input chan_arm_t arm);
    host_op_t op;
    op = host_blank(kind, ch);
    op.cfg = cfg;
    op.arm = arm;
    host_push(op);
  endfunction

  function automatic void host_loop(input int ch, input loop_cfg_t value);
    host_op_t op;
    op = host_blank(H_LOOP, ch);
    op.loop = value;
    host_push(op);
  endfunction

  function automatic void host_lock(input int ch, input lock_cfg_t value, input logic start);
    host_op_t op;
    op = host_blank(H_LOCK, ch);
    op.lock = value;
    op.start = start;
    host_push(op);
  endfunction

  // ARBITER
  // One command per cycle, host first, then the sequencer, then the loop
  // processor. Sequencer and loop processor commands carry a tag and are
  // discarded when it differs from the channel's tag in the cycle they are
  // taken.
  function automatic void write_arm(input int ch, input chan_arm_t arm);
    model_cmd_t item;
    gen[ch].tag = gen[ch].tag + 1'b1;
    gen[ch].run = 1'b1;
    last_carr[ch] = arm.carr_rate;
    item = '{op: CMD_ARM, ch: ch, tag: gen[ch].tag, arm: arm, upd: '0, ofs: '0};
    model_q.push_back(item);
    snoop_due = 1'b1;
    snoop_cmd = item;
  endfunction

  function automatic void apply_host(input host_op_t op);
    model_cmd_t item;
    case (op.kind)
      H_ASSIGN: begin
        cfgs[op.ch] = op.cfg;
        gen[op.ch].tag = gen[op.ch].tag + 1'b1;
        gen[op.ch].run = 1'b0;
        item = '{op: CMD_ASSIGN, ch: op.ch, tag: gen[op.ch].tag, arm: '0, upd: '0, ofs: '0};
        model_q.push_back(item);
        snoop_due = 1'b1;
        snoop_cmd = item;
        snoop_cfg_value = op.cfg;
      end
      H_ARM:   write_arm(op.ch, op.arm);
      H_STOP: begin
        gen[op.ch].tag = gen[op.ch].tag + 1'b1;
        gen[op.ch].run = 1'b0;
        item = '{op: CMD_STOP, ch: op.ch, tag: gen[op.ch].tag, arm: '0, upd: '0, ofs: '0};
        model_q.push_back(item);
      end
      default: ;
    endcase
  endfunction

  function automatic void apply_seq(input seq_cmd_t cmd);
    cmd_obs_t obs;
    model_cmd_t item;
    int ch;
    ch = int'(cmd.ch);
    obs.cycle = cycle;
    obs.sidx = longint'(sample_idx);
    obs.cmd = cmd;
    obs.from_acq = arm_pending && arm_valid && (cmd == arm_cmd);
    obs.applied = (ch < NUM_CHANNELS) && (cmd.tag == gen[ch].tag);
    cmds.push_back(obs);
    if (!obs.applied) begin
      discarded_seq++;
      return;
    end
    case (cmd.op)
      CMD_ARM: write_arm(ch, cmd.arm);
      CMD_STOP: begin
        gen[ch].tag = gen[ch].tag + 1'b1;
        gen[ch].run = 1'b0;
        item = '{op: CMD_STOP, ch: ch, tag: gen[ch].tag, arm: '0, upd: '0, ofs: '0};
        model_q.push_back(item);
      end
      CMD_OFFSET: begin
        item = '{op: CMD_OFFSET, ch: ch, tag: gen[ch].tag, arm: '0, upd: '0, ofs: cmd.ofs};
        model_q.push_back(item);
      end
      default: check(1'b0, $sformatf("sequencer command with opcode %0d", cmd.op));
    endcase
  endfunction

  function automatic void apply_upd(input tlp_cmd_t cmd);
    model_cmd_t item;
    int ch;
    ch = int'(cmd.ch);
    if (cmd.tag != gen[ch].tag) begin
      discarded_upd++;
      return;
    end
    last_carr[ch] = cmd.upd.carr_rate;
    item = '{op: CMD_RATE, ch: ch, tag: gen[ch].tag, arm: '0, upd: cmd.upd, ofs: '0};
    model_q.push_back(item);
    snoop_due = 1'b1;
    snoop_cmd = item;
  endfunction

  // The arbiter's writes reach the channel at the next read-ahead, here
  // the end of the round.
  function automatic void apply_models();
    model_cmd_t  item;
    lock_channel chan;
    while (model_q.size() > 0) begin
      item = model_q.pop_front();
      chan = chans[item.ch];
      if (chan == null) continue;
      case (item.op)
        CMD_ASSIGN, CMD_STOP: chan.stop(item.tag);
        CMD_ARM: begin
          if (follow[item.ch]) begin
            chan.arm_command(item.arm, item.tag, round_end());
            chan.outage_from = -1.0;
            chan.outage_to   = -1.0;
          end else chan.stop(item.tag);
        end
        CMD_RATE:
        if (chan.active) chan.take_update(item.upd.epoch, item.upd.carr_rate, item.upd.code_rate);
        CMD_OFFSET: if (chan.active) chan.take_offset(item.ofs);
        default: ;
      endcase
    end
  endfunction

  // ACQUISITION MODEL
  // Requests replace the waiting one of their channel and are taken round
  // robin. A job takes ACQ_ROUNDS rounds and ends with the outcome the test
  // gave the channel: an arm and an armed record, a record without
  // detection, a stale record or a time-lost record.
  function automatic acq_rec_t make_record(input acq_req_t job, input logic [7:0] flags);
    acq_rec_t rec;
    rec = '0;
    rec.hdr.rtype = REC_ACQ;
    rec.hdr.len_units = 8'(ACQ_REC_UNITS);
    rec.hdr.ch = 8'(job.ch);
    rec.hdr.tag = job.tag;
    rec.hdr.info = {flags, job.job.id};
    rec.body[1] = {16'd7, 24'd1000, 24'd90000};
    return rec;
  endfunction

  function automatic void acq_finish();
    logic [7:0] flags;
    int ch;
    int number;
    ch = int'(acq_job.ch);
    flags = 8'h0;
    flags[ACQ_FLAG_NARROW] = 1'b1;
    case (acq_outcome)
      OUT_HIT: begin
        flags[ACQ_FLAG_DETECTED] = 1'b1;
        if (gen[ch].tag != acq_job.tag) flags[ACQ_FLAG_STALE] = 1'b1;
      end
      OUT_STALE, OUT_HOLD: flags[ACQ_FLAG_STALE] = 1'b1;
      OUT_TIME_LOST: begin
        flags[ACQ_FLAG_DETECTED]  = 1'b1;
        flags[ACQ_FLAG_TIME_LOST] = 1'b1;
      end
      default: ;
    endcase
    if (acq_outcome == OUT_HIT && !flags[ACQ_FLAG_STALE]) begin
      arm_pending = 1'b1;
      arm_cmd.op = CMD_ARM;
      arm_cmd.ch = acq_job.ch;
      arm_cmd.tag = acq_job.tag;
      arm_cmd.arm = chans[ch].arm_for(round_end() + real'(ARM_LEAD), 0.03, 1.0, number);
      arm_cmd.arm.epoch = acq_job.job.epoch;
      arm_cmd.arm.sec_idx = acq_job.job.sec_idx;
      arm_cmd.ofs = '0;
      flags[ACQ_FLAG_ARMED] = 1'b1;
    end
    decoy_records(acq_job);
    rec_pending.push_back(make_record(acq_job, flags));
    rec_decoys = rec_pending.size() - 1;
    acq_busy   = 1'b0;
  endfunction

  // A job in the model ends at a round start, after ACQ_ROUNDS rounds.
  function automatic void acq_round();
    int ch;
    if (acq_busy && round >= acq_done_round &&
        (acq_outcome != OUT_HOLD || (acq_release >= 0 && round >= acq_release))) begin
      if (acq_outcome == OUT_HOLD) begin
        acq_outcome = (gen[int'(acq_job.ch)].tag == acq_job.tag) ? OUT_HIT : OUT_STALE;
        acq_release = -1;
      end
      acq_finish();
    end
    if (acq_busy || arm_pending || rec_pending.size() > 0) return;
    for (int step = 1; step <= NUM_CHANNELS; step++) begin
      ch = (acq_last + step) % NUM_CHANNELS;
      if (!acq_req_valid[ch]) continue;
      acq_req_valid[ch] = 1'b0;
      acq_last = ch;
      if (acq_req[ch].tag != gen[ch].tag) continue;
      acq_job = acq_req[ch];
      acq_busy = 1'b1;
      acq_done_round = round + ACQ_ROUNDS;
      acq_outcome = (outcomes[ch].size() > 0) ? outcomes[ch].pop_front() : OUT_MISS;
      break;
    end
  endfunction

  // DRIVERS
  // Inputs change at the falling edge, so the design and the monitor both
  // see them settled at the rising edge.
  task automatic drive_cycle();
    snoop_cfg = 1'b0;
    snoop_arm = 1'b0;
    snoop_upd = 1'b0;
    loop_we = 1'b0;
    prof_we = 1'b0;
    lock_we = 1'b0;
    lock_start = 1'b0;
    lprof_we = 1'b0;
    tmpl_we = 1'b0;
    host_clear = 1'b0;
    host_fire = 1'b0;

    // Snooped group write of the command taken in the last cycle.
    if (snoop_due) begin
      snoop_due = 1'b0;
      snoop_ch  = CH_W'(snoop_cmd.ch);
      case (snoop_cmd.op)
        CMD_ASSIGN: begin
          snoop_cfg = 1'b1;
          snoop_band = snoop_cfg_value.band;
          snoop_sec_len_m1 = snoop_cfg_value.sec_len_m1;
          snoop_sec_code = snoop_cfg_value.sec_code;
          snoop_chan_cfg = snoop_cfg_value;
        end
        CMD_ARM: begin
          snoop_arm = 1'b1;
          snoop_carr_rate = snoop_cmd.arm.carr_rate;
          snoop_code_rate = snoop_cmd.arm.code_rate;
          snoop_arm_epoch = snoop_cmd.arm.epoch;
          snoop_arm_sec = snoop_cmd.arm.sec_idx;
        end
        CMD_RATE: begin
          snoop_upd = 1'b1;
          snoop_carr_rate = snoop_cmd.upd.carr_rate;
          snoop_code_rate = snoop_cmd.upd.code_rate;
        end
        default: ;
      endcase
    end

    // Host: one register command per cycle. An ASSIGN, ARM or STOP takes the
    // arbiter in this cycle and clears the channel's requests with it.
    if (host_q.size() > 0) begin
      host_cur = host_q.pop_front();
      case (host_cur.kind)
        H_ASSIGN, H_ARM, H_STOP: begin
          host_fire = 1'b1;
          host_clear = 1'b1;
          host_clear_ch = CH_W'(host_cur.ch);
        end
        H_LOOP: begin
          loop_we  = 1'b1;
          loop_ch  = CH_W'(host_cur.ch);
          loop_cfg = host_cur.loop;
        end
        H_LOCK: begin
          if (host_cur.start) begin
            lock_start_tag[host_cur.ch]   = gen[host_cur.ch].tag;
            lock_start_cycle[host_cur.ch] = cycle;
          end
          lock_we = 1'b1;
          lock_ch = CH_W'(host_cur.ch);
          lock_cfg = host_cur.lock;
          lock_start = host_cur.start;
          lock_cfgs[host_cur.ch] = host_cur.lock;
        end
        H_LPROF: begin
          lprof_we = 1'b1;
          lprof_idx = LPROF_W'(host_cur.idx);
          lprof = host_cur.lprof;
        end
        H_PROF: begin
          prof_we = 1'b1;
          prof_idx = PROF_W'(host_cur.idx);
          prof = host_cur.prof;
        end
        H_TMPL: begin
          tmpl_we = 1'b1;
          tmpl_idx = host_cur.idx[0];
          tmpl = host_cur.tmpl;
        end
        default: ;
      endcase
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) ch_state[ch] = gen[ch];

    dq_valid = queue.size() > 0;
    if (queue.size() > 0) dq_dump = queue[0];

    seq_ready = !host_fire && seq_hold == 0 && ($urandom % 100) < seq_percent;
    upd_ready = !host_fire && !(seq_valid && seq_ready) && ($urandom % 100) < upd_percent;
    ev_ready  = ev_hold == 0 && ($urandom % 100) < ev_percent;
    if (seq_hold > 0) seq_hold--;
    if (ev_hold > 0) ev_hold--;

    // Acquisition arm, then its record, which the writer takes after a few
    // cycles.
    arm_valid = arm_pending;
    if (arm_pending && arm_present_cycle < 0) begin
      arm_present_cycle = cycle;
      arm_present_seq_valid = seq_valid;
      arm_present_seq_cmd = seq_valid ? seq_cmd : '0;
    end
    acq_rec_pop   = 1'b0;
    acq_rec_valid = !arm_pending && rec_pending.size() > 0;
    if (acq_rec_valid) begin
      acq_rec = rec_pending[0];
      if (rec_wait > 0) rec_wait--;
      else acq_rec_pop = 1'b1;
    end

    sample_idx = IDX_W'(round_base + longint'((cycle - round_cycle0) / CYCLES_PER_SAMPLE));
  endtask

  task automatic step();
    @(negedge i_clk);
    drive_cycle();
  endtask

  // MONITOR
  always @(posedge i_clk) begin
    act_obs_t act_obs;
    ev_obs_t ev_obs;
    req_obs_t req_obs;
    peek_obs_t peek_obs;
    rec_obs_t rec_obs;
    int ch;
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // ARBITER
      if (host_fire) apply_host(host_cur);
      else if (seq_valid && seq_ready) begin
        apply_seq(seq_cmd);
        activity++;
      end else if (upd_valid && upd_ready) begin
        apply_upd(upd);
        activity++;
      end

      // LOOP PROCESSOR AND LOCK MONITOR
      if (dq_valid && dq_pop) begin
        void'(queue.pop_front());
        popped++;
        activity++;
      end
      if (rep_valid) begin
        ch = int'(rep.ch);
        if (!(rep.flags.late || rep.flags.gap || rep.flags.time_lost || rep.flags.slewed ||
              rep.flags.dump_lost))
          last_rep[ch] = '{
              valid: 1'b1,
              tag: rep.tag,
              epoch: rep.epoch,
              idx: rep.idx,
              cycle: cycle
          };
        reports++;
        activity++;
        report_hook(rep);
      end
      for (int n = 0; n < NUM_CHANNELS; n++) begin
        if (code_lock_cycle[n] < 0 && lock[n].flags[LF_CODE] && lock[n].tag == gen[n].tag)
          code_lock_cycle[n] = cycle;
      end
      if (act_valid && act_ready) begin
        act_obs = '{cycle: cycle, sidx: longint'(sample_idx), act: act};
        acts.push_back(act_obs);
        activity++;
        action_hook(act_obs);
      end
      if (edge_valid) begin
        edges.push_back('{cycle: cycle, value: edge_out});
        activity++;
      end
      if (peek_req_valid && peek_req_ready) begin
        ch = int'(peek_req_ch);
        peek_obs.cycle = cycle;
        peek_obs.ch = ch;
        peek_obs.valid = last_rep[ch].valid;
        peek_obs.tag = last_rep[ch].tag;
        peek_obs.epoch = last_rep[ch].epoch;
        peek_obs.idx = last_rep[ch].idx;
        peek_obs.carr = last_carr[ch];
        peek_obs.sync = 1'b0;
        foreach (edges[n])
        if (int'(edges[n].value.ch) == ch && edges[n].value.tag == gen[ch].tag)
          peek_obs.sync = 1'b1;
        peek_truth(ch, peek_obs);
        peeks.push_back(peek_obs);
        activity++;
      end

      // SEQUENCER OUTPUTS
      if (ev_valid && ev_ready) begin
        ev_obs = '{cycle: cycle, sidx: longint'(sample_idx), ev: ev};
        evs.push_back(ev_obs);
        activity++;
      end
      if (req_valid) begin
        ch = int'(req.ch);
        req_obs = '{cycle: cycle, sidx: longint'(sample_idx), req: req, carr: last_carr[ch]};
        reqs.push_back(req_obs);
        activity++;
        if (ch < NUM_CHANNELS) begin
          acq_req_valid[ch] = 1'b1;
          acq_req[ch] = req;
        end
      end
      if (host_fire && host_cur.kind inside {H_ASSIGN, H_ARM, H_STOP})
        acq_req_valid[host_cur.ch] = 1'b0;
      if (arm_valid && arm_ready) begin
        arm_pending = 1'b0;
        activity++;
      end
      if (acq_rec_valid && acq_rec_pop) begin
        rec_obs = '{
            cycle: cycle,
            sidx: longint'(sample_idx),
            rec: acq_rec,
            decoy: rec_decoys > 0
        };
        if (rec_decoys > 0) rec_decoys--;
        recs.push_back(rec_obs);
        void'(rec_pending.pop_front());
        rec_wait = int'($urandom % 4);
        activity++;
      end
      if (loss_pulse) loss_pulses++;
      if (recovery_pulse) recovery_pulses++;
    end
  end

  // ROUNDS
  // A round is one millisecond of sample time. The dumps of every channel
  // that fall in it are offered in order of their dump sample, and the round
  // ends once every dump is reported and nothing has moved for QUIET_CYCLES.
  task automatic run_round();
    int order[$];
    real when[NUM_CHANNELS];
    int best;
    int idle;
    int progress;
    dump_t dump;
    real limit;

    round_start_hook();
    acq_round();
    while (host_q.size() > 0) step();

    limit = round_end();
    forever begin
      best = -1;
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (chans[ch] == null || !chans[ch].active) continue;
        when[ch] = chans[ch].next_dump_sample();
        if (when[ch] < limit && (best < 0 || when[ch] < when[best])) best = ch;
      end
      if (best < 0) break;
      dump = chans[best].next_dump();
      if (chans[best].count == 1) first_epoch[best] = dump.epoch;
      dump_hook(best, dump);
      queue.push_back(dump);
      pushed++;
    end

    idle = 0;
    progress = -1;
    while (!(queue.size() == 0 && reports == popped && idle >= QUIET_CYCLES && !upd_valid &&
             host_q.size() == 0)) begin
      step();
      mid_round_hook();
      if (activity != progress) begin
        progress = activity;
        idle = 0;
      end else if (++idle > WATCHDOG_CYCLES) begin
        check(
            1'b0, $sformatf(
            "round %0d stalled: %0d pushed, %0d taken, %0d reports", round, pushed, popped, reports
            ));
        finish_run();
      end
    end
    apply_models();
    round++;
    round_base   = longint'(round + 1) * ROUND_SAMPLES;
    round_cycle0 = cycle;
  endtask

  // CHANNEL SETUP
  function automatic chan_cfg_t code_cfg(input int ch, input logic e1, input band_e band,
                                         input int sec_len, input logic [SEC_LEN-1:0] sec_code,
                                         input int half_narrow, input int half_wide);
    chan_cfg_t cfg;
    cfg = '0;
    cfg.src = e1 ? SRC_MEM : SRC_LFSR;
    cfg.boc = e1;
    cfg.band = band;
    cfg.len_m1 = LEN_W'(e1 ? E1_CODE_LEN - 1 : CA_CODE_LEN - 1);
    cfg.mem_base = CODE_AW'(e1 ? 64 * (ch % 16) : 0);
    cfg.lfsr1 = '{
        taps: 16'h0204,
        init: 16'h03FF,
        stages_m1: 4'd9,
        reload_en: 1'b0,
        reload_idx: '0
    };
    cfg.lfsr2 = '{
        taps: 16'h03A6,
        init: 16'(10'h3FF ^ (ch * 37)),
        stages_m1: 4'd9,
        reload_en: 1'(ch % 2),
        reload_idx: CHIP_W'(ch * 11)
    };
    cfg.sec_len_m1 = SEC_W'(sec_len - 1);
    cfg.sec_code = sec_code;
    cfg.half_narrow = SPC_W'(half_narrow);
    cfg.half_wide = SPC_W'(half_wide);
    return cfg;
  endfunction

  function automatic lock_cfg_t make_lock_cfg(input logic rec_en, input logic boc,
                                              input logic pilot, input int profile,
                                              input int tmpl_index, input int bit_len);
    lock_cfg_t cfg;
    cfg = '0;
    cfg.rec_en = rec_en;
    cfg.boc = boc;
    cfg.pilot = pilot;
    cfg.profile = LPROF_W'(profile);
    cfg.tmpl = 1'(tmpl_index);
    cfg.bit_len = BIT_LEN_W'(bit_len);
    return cfg;
  endfunction

  // Arm of a channel on the true epoch after the round end, with the
  // channel's epoch count kept at the true epoch plus its offset.
  function automatic chan_arm_t truth_arm(input int ch, input real code_err, input real freq_err);
    chan_arm_t arm;
    int number;
    arm = chans[ch].arm_for(round_end() + real'(ARM_LEAD), code_err, freq_err, number);
    arm.epoch = EPOCH_W'(number + epoch_offset[ch]);
    if (chans[ch].sec_len > 1)
      arm.sec_idx = SEC_W'(($urandom % (chans[ch].sec_len - 1) + 1 +
                            (number + chans[ch].sec_phase)) % chans[ch].sec_len);
    return arm;
  endfunction

  // Loop settings with the coherent interval on the bit edges of a data
  // channel, or one epoch for a pilot.
  function automatic loop_cfg_t make_loop_cfg(input int ch, input int profile, input logic pilot,
                                              input int length);
    loop_cfg_t cfg;
    int edge_value;
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.pilot = pilot;
    cfg.profile = PROF_W'(profile);
    cfg.coh_len = COH_W'(length);
    if (!pilot && length > 1) begin
      cfg.edge_valid = 1'b1;
      edge_value = chans[ch].bit_phase + epoch_offset[ch];
      cfg.edge_epoch = EPOCH_W'(edge_value);
    end
    return cfg;
  endfunction

  // A channel: model, ASSIGN, LOCK, LOOP and ARM (arm_now clear leaves it
  // assigned and stopped).
  function automatic void start_channel(input int ch, input string kind, input real cn0,
                                        input logic clean, input lock_cfg_t lcfg,
                                        input logic arm_now, input real code_err);
    lock_channel chan;
    logic e1;
    logic pilot;
    int loop_profile;
    int length;
    band_e band;
    int sec_len;
    logic [SEC_LEN-1:0] sec_code;
    e1 = (kind == "e1");
    pilot = (kind != "ca" && kind != "l5");
    band = (kind == "l5" || kind == "l5p") ? BAND_L5 : BAND_L1;
    sec_len = 1;
    sec_code = '0;
    if (kind == "l5p" || kind == "sec") begin
      sec_len  = 20;
      sec_code = SEC_LEN'(20'h72B3E);
    end
    if (kind == "l5") begin
      sec_len  = 10;
      sec_code = SEC_LEN'(10'h0CA);
    end
    chan = new(
        ch,
        cn0,
        ($urandom % 8001) - 4000.0,
        (real'($urandom % 1601) - 800.0) / 1000.0,
        pilot,
        e1 ? E1_HALF_NARROW_TB : 128,
        e1 ? E1_HALF_WIDE_TB : 256,
        e1 ? E1_CODE_LEN : CA_CODE_LEN,
        e1
    );
    chan.clean = clean;
    chan.bit_phase = int'($urandom % CA_BIT_EPOCHS);
    if (kind == "sec") begin
      chan.sec_len   = sec_len;
      chan.sec_code  = sec_code;
      chan.sec_phase = int'($urandom % sec_len);
    end
    chans[ch] = chan;
    follow[ch] = 1'b1;
    epoch_offset[ch] = int'($urandom % 30000) + 100;
    loop_profile = e1 ? LOOP_E1 : (pilot ? LOOP_PILOT : LOOP_CA);
    length = pilot ? 1 : 20;
    host_arbiter(
        H_ASSIGN, ch, code_cfg(
        ch, e1, band, sec_len, sec_code, e1 ? E1_HALF_NARROW_TB : 128, e1 ? E1_HALF_WIDE_TB : 256),
        '0);
    host_lock(ch, lcfg, 1'b0);
    host_loop(ch, make_loop_cfg(ch, loop_profile, pilot, length));
    if (arm_now)
      host_arbiter(H_ARM, ch, '0, truth_arm(ch, code_err, (real'($urandom % 401) - 200.0) / 100.0));
  endfunction

  function automatic void rearm(input int ch, input real code_err);
    host_arbiter(H_ARM, ch, '0, truth_arm(ch, code_err, (real'($urandom % 401) - 200.0) / 100.0));
  endfunction

  function automatic void setup_common(input logic recovery);
    host_op_t op;
    for (int index = 0; index < 3; index++) begin
      op = host_blank(H_PROF, 0);
      op.idx = index;
      op.prof = loop_profs[index];
      host_push(op);
    end
    for (int index = 0; index < 2; index++) begin
      op = host_blank(H_LPROF, 0);
      op.idx = index;
      op.lprof = lock_profs[index];
      host_push(op);
      op = host_blank(H_TMPL, 0);
      op.idx = index;
      op.tmpl = tmpls[index];
      host_push(op);
    end
    rec_cfg = '0;
    rec_cfg.enable = recovery;
    rec_cfg.max_narrow = FAIL_W'(set_max_narrow);
    rec_cfg.max_warm = FAIL_W'(set_max_warm);
    rec_cfg.l5_if = set_l5_if;
    rec_cfg.l5_code_rate0 = set_l5_code_rate0;
    rec_cfg.l5_period0 = set_l5_period0;
    rec_cfg.l5_per_aid = set_l5_per_aid;
    acq_if = set_acq_if;
    aid_l5 = AID_W'(set_aid_l5);
  endfunction

  // HOOKS OF THE TESTS
  `include "lock_loop_tests.svh"

  task automatic finish_run();
    check(assert_failures == 0, $sformatf("%0d handshake assertions failed", assert_failures));
    $display(
        "tb: %0d rounds, %0d dumps, %0d reports, %0d sequencer and %0d loop commands discarded",
        round, pushed, reports, discarded_seq, discarded_upd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed > 0) $fatal(1, "%0d checks failed", failed);
    $finish;
  endtask

  // MAIN
  initial begin
    string settings_path;
    if (!$value$plusargs("settings=%s", settings_path)) $fatal(1, "missing +settings=");
    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "missing +test=");
    read_settings(settings_path);
    passed = 0;
    failed = 0;
    assert_failures = 0;
    round = 0;
    round_base = ROUND_SAMPLES;
    round_cycle0 = 0;
    upd_percent = 90;
    seq_percent = 80;
    ev_percent = 70;
    seq_hold = 0;
    ev_hold = 0;
    pushed = 0;
    popped = 0;
    reports = 0;
    activity = 0;
    discarded_seq = 0;
    discarded_upd = 0;
    loss_pulses = 0;
    recovery_pulses = 0;
    acq_last = NUM_CHANNELS - 1;
    acq_busy = 1'b0;
    acq_release = -1;
    arm_pending = 1'b0;
    arm_present_cycle = -1;
    rec_wait = 0;
    rec_decoys = 0;
    snoop_due = 1'b0;
    host_fire = 1'b0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      gen[ch] = '0;
      cfgs[ch] = '0;
      lock_cfgs[ch] = '0;
      last_carr[ch] = '0;
      follow[ch] = 1'b0;
      epoch_offset[ch] = 0;
      last_rep[ch] = '{valid: 1'b0, tag: '0, epoch: '0, idx: '0, cycle: 0};
      acq_req_valid[ch] = 1'b0;
      code_lock_cycle[ch] = -1;
      lock_start_tag[ch] = '0;
      lock_start_cycle[ch] = -1;
      first_epoch[ch] = '0;
    end

    dq_valid = 1'b0;
    dq_dump = '0;
    snoop_cfg = 1'b0;
    snoop_arm = 1'b0;
    snoop_upd = 1'b0;
    snoop_ch = '0;
    snoop_carr_rate = '0;
    snoop_code_rate = '0;
    snoop_band = BAND_L1;
    snoop_sec_len_m1 = '0;
    snoop_sec_code = '0;
    snoop_arm_epoch = '0;
    snoop_arm_sec = '0;
    snoop_chan_cfg = '0;
    upd_ready = 1'b1;
    loop_we = 1'b0;
    loop_ch = '0;
    loop_cfg = '0;
    prof_we = 1'b0;
    prof_idx = '0;
    prof = '0;
    aid_l1 = AID_L1_RESET;
    aid_l5 = AID_L5_RESET;
    lock_we = 1'b0;
    lock_ch = '0;
    lock_cfg = '0;
    lock_start = 1'b0;
    lprof_we = 1'b0;
    lprof_idx = '0;
    lprof = '0;
    xc_cfg = '0;
    xc_cfg.len = XC_CNT_W'(32);
    xc_cfg.hi = XC_CNT_W'(28);
    xc_cfg.lo = XC_CNT_W'(4);
    xc_cfg.windows = XC_WIN_W'(24);
    xc_cfg.bit_samples = 32'd1227600;
    stall = 1'b0;
    stall_limit = '0;
    rec_cfg = '0;
    tmpl_we = 1'b0;
    tmpl_idx = 1'b0;
    tmpl = '0;
    acq_if = '0;
    host_clear = 1'b0;
    host_clear_ch = '0;
    ch_state = '0;
    acq_rec_valid = 1'b0;
    acq_rec = '0;
    acq_rec_pop = 1'b0;
    sample_idx = '0;
    arm_valid = 1'b0;
    arm_cmd = '0;
    seq_ready = 1'b0;
    ev_ready = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (2) step();
    run_test();
    finish_run();
  end

  // ASSERTIONS
  // A presented command, event or request stays unchanged until it is taken.
  property p_seq_held;
    @(posedge i_clk) disable iff (!i_rst_n) seq_valid && !seq_ready |=> seq_valid && $stable(
        seq_cmd
    );
  endproperty

  property p_ev_held;
    @(posedge i_clk) disable iff (!i_rst_n) ev_valid && !ev_ready |=> ev_valid && $stable(
        ev
    );
  endproperty

  property p_upd_held;
    @(posedge i_clk) disable iff (!i_rst_n) upd_valid && !upd_ready |=> upd_valid && $stable(
        upd
    );
  endproperty

  a_seq_held :
  assert property (p_seq_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: sequencer command withdrawn or changed before it was taken", cycle);
  end

  a_ev_held :
  assert property (p_ev_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: event withdrawn or changed before it was taken", cycle);
  end

  a_upd_held :
  assert property (p_upd_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: rate update withdrawn or changed before it was taken", cycle);
  end

endmodule
