// Tests of the lock harness, included in tb_lock_loop.

// TARGETS
localparam real LOSS_TARGET_MS = 40.0;
localparam int FALSE_PER_EPOCHS = 100000;
localparam int FALSE_MIN_EPOCHS = 400000;
localparam real BOC_TARGET_MS = 100.0;
localparam real BOC_TARGET_FRACTION = 0.95;

// OUTAGE AND FALSE-LOSS RUNS
localparam int OUTAGE_TRIALS = 2;  // outages per channel
localparam int OUTAGE_SPAN = 150;  // rounds an outage lasts without a loss
localparam int FALSE_ROUNDS = 7000;

// BOC RUN
localparam int BOC_CHANNELS = 50;
localparam int BOC_TRIALS = 4;  // per channel
localparam int BOC_ROUNDS = 300;  // rounds of one trial
localparam int BOC_SETTLED = 20;  // dumps that must stay on the main peak
localparam real MAIN_PEAK = 0.25;  // chips of code error on the main peak

int trace_ch = plusarg_int("trace", -1);
int trial_count[NUM_CHANNELS];
int next_outage[NUM_CHANNELS];
logic in_outage[NUM_CHANNELS];
real outage_start[NUM_CHANNELS];
int outage_round[NUM_CHANNELS];
logic declared[NUM_CHANNELS];
int declared_round[NUM_CHANNELS];
real latencies[$];
int false_losses;
int missed;
int postponed;
longint tested_epochs;
logic rearm_due[NUM_CHANNELS];

// BOC trials
logic [TAG_W-1:0] trial_tag[NUM_CHANNELS];
logic trial_tag_due[NUM_CHANNELS];
real trial_start[NUM_CHANNELS];
int trial_end[NUM_CHANNELS];
real trial_error[NUM_CHANNELS][$];
real trial_mid[NUM_CHANNELS][$];
int trial_actions[NUM_CHANNELS];
real boc_times[$];
int boc_success;
int boc_trials;
int boc_extra_actions;

// RECOVERY FLOWS
int plan[NUM_CHANNELS][$];  // outage window per arm, clean channels
int loss_count[NUM_CHANNELS];  // expected LOSS report, dumps after the arm
dump_t loss_dumps[NUM_CHANNELS][$];  // the dumps whose reports must raise LOSS
int true_epoch_of[NUM_CHANNELS][logic [EPOCH_W-1:0]];
int f5_state;
int f5_cycle;
int f14_state;
int f14_cycle;
int f13_state;
int f13_cycle;
logic [31:0] f13_drop_before;
int f13_pulses_before;
int f13_events_before;
int f4_rearm_cycle;
int f10_first_cycle;
logic [TAG_W-1:0] f10_first_tag;
int rep_cycle_of[logic [EPOCH_W-1:0]];  // report cycles of the secondary-sync channel
logic [1:0] seen_src;  // code flag values of the compared requests, bit per value
logic [1:0] seen_boc;
logic [1:0] seen_reload1;
logic [1:0] seen_reload2;
logic seen_mem_base;  // a compared request with a non-zero memory base

// Flow channels of the recovery test.
localparam int F1_CH = 0;
localparam int F2_CH = 1;
localparam int F3_CH = 2;
localparam int F4_CH = 3;
localparam int F5_A = 4;
localparam int F5_B = 5;
localparam int F6_CH = 6;
localparam int F7_ADV = 10;
localparam int F7_RET = 11;
localparam int F8_CH = 12;
localparam int FE_CH = 13;
localparam int F9_C = 21;
localparam int F9_P = 20;
localparam int F10_C = 22;
localparam int F10_P = 23;
localparam int F11_C = 24;
localparam int F11_P = 25;
localparam int F12_C = 26;
localparam int F12_P = 27;
localparam int F13_C = 28;
localparam int F13_P = 29;
localparam int F14_FIRST = 30;
localparam int F14_ARM = 34;
localparam int FD_C = 35;
localparam int FD_P = 36;
localparam int FP_C = 37;
localparam int FQ_FIRST = 40;
localparam int FQ_COUNT = 12;
localparam int F9_ROUND = 1400;
localparam int F10_ROUND = 500;
localparam int F10_AGAIN = 700;
localparam int FP_ROUND = 1100;
localparam int F12_ROUND = 300;
localparam int F13_ROUND = 1450;
localparam int FQ_ROUND = 1500;
localparam int RECOVERY_ROUNDS = 1650;

function automatic real uniform(input real low, input real high);
  return low + (high - low) * real'($urandom) / PHASE_ONE;
endfunction

// SETUP OF EACH TEST
task automatic run_test();
  lock_cfg_t cfg;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
    trial_count[ch] = 0;
    in_outage[ch] = 1'b0;
    declared[ch] = 1'b0;
    rearm_due[ch] = 1'b0;
    trial_actions[ch] = 0;
    trial_tag_due[ch] = 1'b0;
  end
  false_losses = 0;
  missed = 0;
  postponed = 0;
  tested_epochs = 0;
  boc_success = 0;
  boc_trials = 0;
  boc_extra_actions = 0;
  f5_state = 0;
  f14_state = 0;
  f13_state = 0;
  f4_rearm_cycle = -1;
  f10_first_cycle = -1;
  seen_src = '0;
  seen_boc = '0;
  seen_reload1 = '0;
  seen_reload2 = '0;
  seen_mem_base = 1'b0;

  if (test_name == "outage") begin
    setup_common(1'b0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg = make_lock_cfg(1'b0, 1'b0, 1'b0, LOCK_CA, 0, 20);
      start_channel(ch, "ca", 40.0, 1'b0, cfg, 1'b1, uniform(-0.05, 0.05));
      next_outage[ch] = 100 + int'($urandom % 200);
    end
    while (!outage_done() && round < 4000) run_round();
    outage_report();
  end else if (test_name == "false") begin
    setup_common(1'b0);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      cfg = make_lock_cfg(1'b0, 1'b0, 1'b0, LOCK_CA, 0, 20);
      start_channel(ch, "ca", 35.0, 1'b0, cfg, 1'b1, uniform(-0.05, 0.05));
    end
    while (round < plusarg_int("rounds", FALSE_ROUNDS)) run_round();
    false_report();
  end else if (test_name == "boc") begin
    setup_common(1'b1);
    ev_percent = 100;
    for (int ch = 0; ch < BOC_CHANNELS; ch++) begin
      cfg = make_lock_cfg(1'b1, 1'b1, 1'b1, LOCK_E1, 1, 0);
      start_channel(ch, "e1", 40.0, 1'b0, cfg, 1'b0, 0.0);
      boc_trial_start(ch);
    end
    while (boc_trials < BOC_CHANNELS * BOC_TRIALS && round < 2000) run_round();
    boc_report();
  end else if (test_name == "recovery") begin
    recovery_setup();
    while (round < RECOVERY_ROUNDS) run_round();
    recovery_check();
  end else $fatal(1, "unknown test %s", test_name);
endtask

function automatic int plusarg_int(input string name, input int fallback);
  int value;
  if ($value$plusargs({name, "=%d"}, value)) return value;
  return fallback;
endfunction

// HOOKS
function automatic void round_start_hook();
  if (test_name == "outage") outage_round_start();
  else if (test_name == "false") begin
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (rearm_due[ch]) begin
        rearm_due[ch] = 1'b0;
        rearm(ch, uniform(-0.05, 0.05));
      end
    end
  end else if (test_name == "boc") boc_round_start();
  else if (test_name == "recovery") recovery_round_start();
endfunction

function automatic void mid_round_hook();
  if (test_name == "recovery") recovery_mid_round();
endfunction

function automatic void dump_hook(input int ch, input dump_t dump);
  if (test_name == "boc" && trial_tag_due[ch] && chans[ch].count == 1) begin
    trial_tag[ch] = dump.tag;
    trial_tag_due[ch] = 1'b0;
  end
  if (test_name == "boc" && !trial_tag_due[ch] && dump.tag == trial_tag[ch]) begin
    trial_error[ch].push_back(chans[ch].code_error);
    trial_mid[ch].push_back(
        real'(dump.idx) - 0.5 * real'(E1_CODE_LEN) * MS_SAMPLES / real'(CA_CODE_LEN));
  end
  if (test_name == "recovery") recovery_dump(ch, dump);
endfunction

function automatic void report_hook(input loop_rep_t value);
  int ch;
  ch = int'(value.ch);
  if (trace_ch == ch)
    $display(
        "trace round %0d: ch %0d tag %0d epoch %0d flags %b mode %0d P %0d VE %0d VL %0d N %0d closed %0d phase %0d freq %0d code %0d | entry tag %0d flags %b cn0 %0d/%0d",
        round,
        ch,
        value.tag,
        value.epoch,
        value.flags,
        value.mode,
        value.pwr[TAP_P],
        value.pwr[TAP_VE],
        value.pwr[TAP_VL],
        value.pwr[TAP_N],
        value.closed,
        value.phase_err,
        value.freq_err,
        value.code_err,
        lock[ch].tag,
        lock[ch].flags,
        lock[ch].cn0,
        lock[ch].cn0_valid
    );
  if (test_name == "false" && lock[ch].flags[LF_CODE] && lock[ch].tag == value.tag) tested_epochs++;
  if (test_name == "recovery" && ch == F8_CH) rep_cycle_of[value.epoch] = cycle;
endfunction

function automatic void action_hook(input act_obs_t obs);
  int  ch;
  real latency;
  ch = int'(obs.act.ch);
  if (test_name == "outage" && obs.act.kind == ACT_LOSS) begin
    if (in_outage[ch] && !declared[ch] && obs.act.tag == gen[ch].tag) begin
      latency = (real'(obs.act.idx) - outage_start[ch]) / MS_SAMPLES;
      latencies.push_back(latency);
      declared[ch] = 1'b1;
      declared_round[ch] = round;
    end else begin
      false_losses++;
      $display("round %0d: LOSS of channel %0d outside an outage (epoch %0d)", round, ch,
               obs.act.epoch);
    end
  end
  if (test_name == "false" && obs.act.kind == ACT_LOSS) begin
    false_losses++;
    $display("round %0d: false LOSS of channel %0d at epoch %0d, code error %.3f chip", round, ch,
             obs.act.epoch, chans[ch].code_error);
    rearm_due[ch] = 1'b1;
  end
  if (test_name == "boc" && obs.act.kind == ACT_SIDE_PEAK && obs.act.tag == trial_tag[ch])
    trial_actions[ch]++;
endfunction

// OUTAGE LATENCY
function automatic logic outage_done();
  for (int ch = 0; ch < NUM_CHANNELS; ch++)
  if (trial_count[ch] < OUTAGE_TRIALS || in_outage[ch]) return 1'b0;
  return 1'b1;
endfunction

// An outage starts at a random sample of the channel's current epoch, once
// the channel has code lock. It lasts until the loss plus five rounds, then
// the channel is armed again.
function automatic void outage_round_start();
  real span;
  for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
    if (in_outage[ch]) begin
      if ((declared[ch] && round >= declared_round[ch] + 5) ||
          round >= outage_round[ch] + OUTAGE_SPAN) begin
        if (!declared[ch]) begin
          missed++;
          check(1'b0, $sformatf("channel %0d: no LOSS within %0d ms of the outage", ch, OUTAGE_SPAN
                ));
        end
        in_outage[ch] = 1'b0;
        chans[ch].outage_to = real'(round) * MS_SAMPLES;
        trial_count[ch]++;
        if (trial_count[ch] < OUTAGE_TRIALS) begin
          rearm(ch, uniform(-0.05, 0.05));
          next_outage[ch] = round + 100 + int'($urandom % 200);
        end
      end
    end else if (trial_count[ch] < OUTAGE_TRIALS && round >= next_outage[ch] &&
                 chans[ch].active) begin
      if (lock[ch].flags[LF_CODE] && lock[ch].tag == gen[ch].tag) begin
        span = chans[ch].next_dump_sample() - chans[ch].start;
        outage_start[ch] = chans[ch].start + uniform(0.0, 1.0) * span;
        chans[ch].outage_from = outage_start[ch];
        chans[ch].outage_to = 1.0e18;
        in_outage[ch] = 1'b1;
        outage_round[ch] = round;
        declared[ch] = 1'b0;
      end else begin
        next_outage[ch] = round + 20;
        postponed++;
      end
    end
  end
endfunction

function automatic void outage_report();
  int  histogram[9];
  real worst;
  real total;
  int  losses;
  worst = 0.0;
  total = 0.0;
  foreach (histogram[n]) histogram[n] = 0;
  foreach (latencies[n]) begin
    if (latencies[n] > worst) worst = latencies[n];
    total += latencies[n];
    if (latencies[n] < 26.0) histogram[0]++;
    else if (latencies[n] >= 40.0) histogram[8]++;
    else histogram[$rtoi((latencies[n]-26.0)/2.0)+1]++;
  end
  losses = 0;
  foreach (evs[n]) if (evs[n].ev.code == EV_LOSS) losses++;
  $display("outage: %0d outages at 40 dB-Hz, %0d declared, %0d missed, %0d LOSS outside an outage",
           NUM_CHANNELS * OUTAGE_TRIALS, latencies.size(), missed, false_losses);
  $display("outage: latency max %.2f ms, mean %.2f ms (target %.0f ms), %0d starts postponed",
           worst, (latencies.size() > 0) ? total / latencies.size() : 0.0, LOSS_TARGET_MS,
           postponed);
  $display("outage: latency histogram: below 26 ms %0d", histogram[0]);
  for (int bin = 1; bin < 8; bin++)
  $display("outage:   %0d to %0d ms: %0d", 24 + 2 * bin, 26 + 2 * bin, histogram[bin]);
  $display("outage:   40 ms and above: %0d", histogram[8]);
  check(latencies.size() == NUM_CHANNELS * OUTAGE_TRIALS, $sformatf(
        "%0d of %0d outages declared", latencies.size(), NUM_CHANNELS * OUTAGE_TRIALS));
  check(worst <= LOSS_TARGET_MS, $sformatf(
        "worst loss latency %.2f ms above %.0f ms", worst, LOSS_TARGET_MS));
  check(false_losses == 0, $sformatf("%0d LOSS actions outside an outage", false_losses));
  check(losses == latencies.size() + false_losses, $sformatf(
        "%0d EV_LOSS events for %0d LOSS actions", losses, latencies.size() + false_losses));
endfunction

// FALSE LOSS
function automatic void false_report();
  $display("false: %0d LOSS actions in %0d epochs with code lock at 35 dB-Hz (%0d reports)",
           false_losses, tested_epochs, reports);
  $display(
      "false: rate %.3f per 100,000 epochs, target below 1",
      real'(false_losses) * real'(FALSE_PER_EPOCHS) / ((tested_epochs > 0) ? real'(tested_epochs) : 1.0));
  check(tested_epochs >= FALSE_MIN_EPOCHS, $sformatf(
        "%0d epochs with code lock, at least %0d needed", tested_epochs, FALSE_MIN_EPOCHS));
  check(longint'(false_losses) * FALSE_PER_EPOCHS < tested_epochs, $sformatf(
        "%0d false LOSS actions in %0d epochs", false_losses, tested_epochs));
endfunction

// BOC SIDE PEAK
// A trial arms the channel on a side peak, 0.5 to 0.6 chip off either way.
// It is corrected at the first epoch of the final run of epochs with the
// code within a quarter chip of the main peak, which must last BOC_SETTLED
// epochs, and detected when a SIDE_PEAK action of the trial's tag came.
function automatic void boc_trial_start(input int ch);
  chan_arm_t arm;
  real offset;
  offset = uniform(0.5, 0.6) * (($urandom % 2 == 0) ? 1.0 : -1.0);
  arm = truth_arm(ch, offset, uniform(-2.0, 2.0));
  host_arbiter(H_ARM, ch, '0, arm);
  trial_tag_due[ch] = 1'b1;
  trial_start[ch] = real'(arm.target) / TARGET_ONE;
  trial_end[ch] = round + BOC_ROUNDS;
  trial_error[ch].delete();
  trial_mid[ch].delete();
  trial_actions[ch] = 0;
endfunction

function automatic void boc_trial_end(input int ch);
  int   first_good;
  real  elapsed;
  logic corrected;
  first_good = trial_error[ch].size();
  while (first_good > 0 && (trial_error[ch][first_good-1] < MAIN_PEAK &&
                            trial_error[ch][first_good-1] > -MAIN_PEAK))
  first_good--;
  corrected = trial_error[ch].size() - first_good >= BOC_SETTLED;
  elapsed   = corrected ? (trial_mid[ch][first_good] - trial_start[ch]) / MS_SAMPLES : 1.0e9;
  boc_trials++;
  if (corrected && trial_actions[ch] > 0 && elapsed <= BOC_TARGET_MS) boc_success++;
  else
    $display(
        "boc: channel %0d trial %0d: %0d actions, corrected %0d, %.1f ms",
        ch,
        trial_count[ch],
        trial_actions[ch],
        corrected,
        elapsed
    );
  if (trial_actions[ch] > 1) boc_extra_actions += trial_actions[ch] - 1;
  if (corrected) boc_times.push_back(elapsed);
  trial_count[ch]++;
endfunction

function automatic void boc_round_start();
  for (int ch = 0; ch < BOC_CHANNELS; ch++) begin
    if (trial_count[ch] < BOC_TRIALS && round == trial_end[ch]) begin
      boc_trial_end(ch);
      if (trial_count[ch] < BOC_TRIALS) boc_trial_start(ch);
    end
  end
endfunction

function automatic void boc_report();
  real worst;
  real total;
  real fraction;
  int  recenters;
  worst = 0.0;
  total = 0.0;
  foreach (boc_times[n]) begin
    if (boc_times[n] > worst) worst = boc_times[n];
    total += boc_times[n];
  end
  recenters = 0;
  foreach (evs[n]) if (evs[n].ev.code == EV_RECENTER) recenters++;
  fraction = real'(boc_success) / real'((boc_trials > 0) ? boc_trials : 1);
  $display(
      "boc: %0d of %0d trials at 40 dB-Hz detected and corrected within %.0f ms (%.1f%%, target %.0f%%)",
      boc_success, boc_trials, BOC_TARGET_MS, 100.0 * fraction, 100.0 * BOC_TARGET_FRACTION);
  $display(
      "boc: correction time max %.1f ms, mean %.1f ms over %0d corrected trials, %0d re-centers, %0d extra SIDE_PEAK actions",
      worst, (boc_times.size() > 0) ? total / boc_times.size() : 0.0, boc_times.size(), recenters,
      boc_extra_actions);
  check(boc_trials == BOC_CHANNELS * BOC_TRIALS, $sformatf(
        "%0d of %0d trials ran", boc_trials, BOC_CHANNELS * BOC_TRIALS));
  check(fraction >= BOC_TARGET_FRACTION, $sformatf("%.3f of the trials corrected in time", fraction
        ));
endfunction

// RECOVERY FLOWS
// Clean channels (no noise on the signal taps) make every detection fall on
// a known report. An outage planned for window k of an arm covers the
// reports after window k, so the hold-off ends at the first window and LOSS
// comes at the end of window k + out_n of the channel's lock profile.
function automatic void recovery_setup();
  lock_cfg_t cfg;
  setup_common(1'b1);
  ev_percent = 60;
  seq_percent = 70;

  // Requeues, results and host clears on C/A channels.
  cfg = make_lock_cfg(1'b1, 1'b0, 1'b0, LOCK_CA, 0, 20);
  foreach (plan[ch]) plan[ch].delete();
  start_channel(F1_CH, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  plan[F1_CH].push_back(5);
  outcomes[F1_CH] = '{OUT_MISS, OUT_MISS, OUT_MISS};
  start_channel(F2_CH, "cap", 45.0, 1'b1, make_lock_cfg(1'b1, 1'b0, 1'b1, LOCK_CA, 0, 0), 1'b1,
                0.03);
  plan[F2_CH] = '{6, 5};
  outcomes[F2_CH] = '{OUT_TIME_LOST, OUT_HIT, OUT_MISS, OUT_MISS, OUT_MISS};
  start_channel(F3_CH, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  plan[F3_CH].push_back(7);
  outcomes[F3_CH] = '{OUT_STALE};
  start_channel(F4_CH, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  plan[F4_CH].push_back(8);
  outcomes[F4_CH] = '{OUT_HOLD};
  start_channel(F5_A, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  start_channel(F5_B, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  plan[F5_A].push_back(10);
  plan[F5_B].push_back(10);
  start_channel(F6_CH, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  plan[F6_CH].push_back(12);

  // Side peaks on E1 and a secondary index on a pilot.
  cfg = make_lock_cfg(1'b1, 1'b1, 1'b1, LOCK_E1, 1, 0);
  start_channel(F7_ADV, "e1", 45.0, 1'b1, cfg, 1'b1, 0.55);
  start_channel(F7_RET, "e1", 45.0, 1'b1, cfg, 1'b1, -0.55);
  start_channel(F8_CH, "sec", 45.0, 1'b1, make_lock_cfg(1'b1, 1'b0, 1'b1, LOCK_CA, 0, 0), 1'b1,
                0.03);

  // Partners: data channels with bit sync, an E1 pilot, and L5 channels.
  cfg = make_lock_cfg(1'b1, 1'b0, 1'b0, LOCK_CA, 0, 20);
  start_channel(F9_P, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  start_channel(F9_C, "l5", 45.0, 1'b1, partner_cfg(F9_P, 1, 32'sh1234), 1'b0, 0.0);
  start_channel(F10_P, "ca", 45.0, 1'b1, cfg, 1'b0, 0.0);
  start_channel(F10_C, "l5", 45.0, 1'b1, partner_cfg(F10_P, 0, -32'sd77), 1'b0, 0.0);
  start_channel(F11_P, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  start_channel(F11_C, "l5", 45.0, 1'b1, partner_cfg(F11_P, 1, 32'sh0), 1'b1, 0.03);
  plan[F11_C].push_back(20);
  start_channel(F12_P, "e1", 45.0, 1'b1, make_lock_cfg(1'b1, 1'b0, 1'b1, LOCK_E1, 1, 0), 1'b1,
                0.02);
  start_channel(F12_C, "l5", 45.0, 1'b1, partner_cfg(F12_P, 4, 32'sh99), 1'b0, 0.0);
  start_channel(F13_P, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
  start_channel(F13_C, "l5p", 45.0, 1'b1, partner_cfg(F13_P, 3, -32'sh4000), 1'b0, 0.0);
  start_channel(FD_P, "ca", 45.0, 1'b1, cfg, 1'b0, 0.0);
  start_channel(FD_C, "l5", 45.0, 1'b1, partner_cfg(FD_P, 1, 32'sh0), 1'b1, 0.03);
  plan[FD_C].push_back(9);
  start_channel(FP_C, "l5p", 45.0, 1'b1, partner_cfg(F8_CH, 1, 32'sh77), 1'b0, 0.0);
  follow[FP_C] = 1'b0;
  follow[F9_C] = 1'b0;
  follow[F10_C] = 1'b0;
  follow[F12_C] = 1'b0;
  follow[F13_C] = 1'b0;

  // Acquisition arm against sequencer commands.
  cfg = make_lock_cfg(1'b1, 1'b0, 1'b0, LOCK_CA, 0, 20);
  for (int ch = F14_FIRST; ch < F14_FIRST + 4; ch++) begin
    start_channel(ch, "ca", 45.0, 1'b1, cfg, 1'b1, 0.03);
    plan[ch].push_back(25);
  end
  start_channel(F14_ARM, "cap", 45.0, 1'b1, make_lock_cfg(1'b1, 1'b0, 1'b1, LOCK_CA, 0, 0), 1'b1,
                0.03);
  plan[F14_ARM].push_back(4);
  outcomes[F14_ARM] = '{OUT_HOLD};

  // Event queue: twelve losses in one round without recovery.
  cfg = make_lock_cfg(1'b0, 1'b0, 1'b0, LOCK_CA, 0, 20);
  for (int ch = FQ_FIRST; ch < FQ_FIRST + FQ_COUNT; ch++) begin
    start_channel(ch, "ca", 45.0, 1'b1, cfg, 1'b0, 0.0);
    plan[ch].push_back(5);
  end

  // E1 requeues: a memory BOC code and the E1 template.
  start_channel(FE_CH, "e1", 45.0, 1'b1, make_lock_cfg(1'b1, 1'b0, 1'b1, LOCK_E1, 1, 0), 1'b1,
                0.02);
  plan[FE_CH].push_back(30);
  own_lfsr1(FE_CH);
endfunction

// Give the channel's queued ASSIGN a first LFSR that no other channel has,
// with its reload set, so the requests are also compared on those fields.
function automatic void own_lfsr1(input int ch);
  foreach (host_q[n]) begin
    if (host_q[n].kind != H_ASSIGN || host_q[n].ch != ch) continue;
    host_q[n].cfg.lfsr1.init = 16'h0155;
    host_q[n].cfg.lfsr1.reload_en = 1'b1;
    host_q[n].cfg.lfsr1.reload_idx = CHIP_W'(E1_CODE_LEN - 1);
  end
endfunction

function automatic lock_cfg_t partner_cfg(input int partner, input int ratio,
                                          input logic signed [RATE_W-1:0] offset);
  lock_cfg_t cfg;
  cfg = make_lock_cfg(1'b1, 1'b0, 1'b0, LOCK_CA, 0, 20);
  cfg.partner_valid = 1'b1;
  cfg.partner = CH_W'(partner);
  cfg.epoch_ratio = EPOCH_RATIO_W'(ratio);
  cfg.code_ofs = offset;
  return cfg;
endfunction

// Outages and the expected LOSS report of clean channels, and the truth of
// the secondary-sync channel.
function automatic void recovery_dump(input int ch, input dump_t dump);
  lock_channel chan;
  lock_prof_t prof;
  int window;
  int low_windows;
  chan = chans[ch];
  prof = lock_profs[lock_cfgs[ch].profile];
  window = (prof.out_w == '0) ? 1 : int'(prof.out_w);
  low_windows = (prof.out_n == '0) ? 1 : int'(prof.out_n);
  true_epoch_of[ch][dump.epoch] = chan.true_epoch - 1;
  if (plan[ch].size() > 0 && chan.count == window * plan[ch][0]) begin
    if (ch == F11_C || ch == FD_C) follow[ch] = 1'b0;
    chan.outage_from = chan.start;
    chan.outage_to   = 1.0e18;
    loss_count[ch]   = window * (plan[ch][0] + low_windows) - 1;
    void'(plan[ch].pop_front());
  end
  if (chan.outage_from >= 0.0 && chan.count == loss_count[ch] + 1) begin
    loss_dumps[ch].push_back(dump);
    // Stale request: the host re-arms the channel before this report
    // reaches the lock monitor.
    if (ch == F6_CH) rearm(F6_CH, 0.03);
    // Acquisition arm against sequencer commands: the sequencer port closes
    // before the first of the four losses.
    if (ch >= F14_FIRST && ch < F14_FIRST + 4 && f14_state == 0) begin
      seq_hold  = 1000000;
      f14_state = 1;
    end
    // Event queue: the writer stops taking events before the first of the
    // twelve losses.
    if (ch >= FQ_FIRST && ch < FQ_FIRST + FQ_COUNT && f13_state == 0) begin
      ev_hold = 1000000;
      f13_state = 1;
      f13_drop_before = ev_drop;
      f13_pulses_before = loss_pulses;
      f13_events_before = evs.size();
    end
    // Host clear racing a pending requeue: the port closes too.
    if ((ch == F5_A || ch == F5_B) && f5_state == 0) begin
      seq_hold = 1000000;
      f5_state = 1;
    end
  end
endfunction

function automatic void recovery_round_start();
  host_op_t op;
  // Host clear while the channel's narrow job runs.
  if (acq_busy && int'(acq_job.ch) == F4_CH && acq_outcome == OUT_HOLD && f4_rearm_cycle < 0 &&
      round >= acq_done_round) begin
    rearm(F4_CH, 0.03);
    f4_rearm_cycle = cycle;
    acq_release = round + 1;
  end
  // A start while the partner has no code lock under its new tag is
  // dropped, and a later one arms.
  if (round == F10_ROUND) begin
    rearm(F10_P, 0.03);
    host_lock(F10_C, lock_cfgs[F10_C], 1'b1);
    f10_first_cycle = cycle;
    f10_first_tag   = gen[F10_C].tag;
  end
  if (round == F10_AGAIN) host_lock(F10_C, lock_cfgs[F10_C], 1'b1);
  if (round == FP_ROUND) host_lock(FP_C, lock_cfgs[FP_C], 1'b1);
  if (round == F12_ROUND) host_lock(F12_C, lock_cfgs[F12_C], 1'b1);
  if (round == F9_ROUND) host_lock(F9_C, lock_cfgs[F9_C], 1'b1);
  if (round == F13_ROUND) host_lock(F13_C, lock_cfgs[F13_C], 1'b1);
  if (round == FQ_ROUND) for (int ch = FQ_FIRST; ch < FQ_FIRST + FQ_COUNT; ch++) rearm(ch, 0.03);
endfunction

function automatic int acts_of(input int first, input int count, input lock_act_e kind);
  int total;
  total = 0;
  foreach (acts[n])
  if (acts[n].act.kind == kind && int'(acts[n].act.ch) >= first &&
        int'(acts[n].act.ch) < first + count)
    total++;
  return total;
endfunction

function automatic void recovery_mid_round();
  // Host clear racing a pending requeue: once both losses are taken, the
  // host re-arms both channels, then the port opens.
  if (f5_state == 1 && acts_of(F5_A, 2, ACT_LOSS) == 2) begin
    f5_state = 2;
    f5_cycle = cycle;
  end else if (f5_state == 2 && cycle >= f5_cycle + 40) begin
    rearm(F5_A, 0.03);
    rearm(F5_B, 0.03);
    f5_state = 3;
    f5_cycle = cycle;
  end else if (f5_state == 3 && host_q.size() == 0 && cycle >= f5_cycle + 20) begin
    seq_hold = 0;
    f5_state = 4;
  end

  // Acquisition arm against sequencer commands: with the four losses taken
  // and the port closed, the held job of F14_ARM ends with an arm, then the
  // port opens.
  if (f14_state == 1 && acts_of(F14_FIRST, 4, ACT_LOSS) == 4) begin
    f14_state = 2;
    f14_cycle = cycle;
  end else if (f14_state == 2 && cycle >= f14_cycle + 40) begin
    if (acq_busy && int'(acq_job.ch) == F14_ARM) begin
      acq_outcome = OUT_HIT;
      acq_finish();
      arm_present_cycle = -1;
      f14_state = 3;
      f14_cycle = cycle;
    end else begin
      check(1'b0, "the narrow job of the arm-priority channel is not running");
      seq_hold  = 0;
      f14_state = 5;
    end
  end else if (f14_state == 3 && arm_present_cycle >= 0 && cycle >= f14_cycle + 40) begin
    seq_hold  = 0;
    f14_state = 4;
  end

  // Event queue: the writer takes events again once the twelve losses are
  // raised.
  if (f13_state == 1 && acts_of(FQ_FIRST, FQ_COUNT, ACT_LOSS) == FQ_COUNT) begin
    f13_state = 2;
    f13_cycle = cycle;
  end else if (f13_state == 2 && cycle >= f13_cycle + 100) begin
    ev_hold   = 0;
    f13_state = 3;
  end
endfunction

// Records that must not end a wait: a host job's record of the waiting
// channel and tag, and a narrow record of another tag. They go ahead of
// every result of F1_CH.
function automatic void decoy_records(input acq_req_t job);
  acq_req_t other;
  logic [7:0] flags;
  if (test_name != "recovery" || int'(job.ch) != F1_CH) return;
  flags = 8'h0;
  flags[ACQ_FLAG_DETECTED] = 1'b1;
  flags[ACQ_FLAG_ARMED] = 1'b1;
  rec_pending.push_back(make_record(job, flags));
  other = job;
  other.tag = job.tag + 8'd7;
  flags = 8'h0;
  flags[ACQ_FLAG_NARROW] = 1'b1;
  rec_pending.push_back(make_record(other, flags));
endfunction

// CHECKS OF THE RECOVERY FLOWS
typedef ev_obs_t ev_list_t[$];
typedef cmd_obs_t cmd_list_t[$];
typedef req_obs_t req_list_t[$];
typedef act_obs_t act_list_t[$];

function automatic ev_list_t events_of(input int ch);
  ev_list_t list;
  foreach (evs[n]) if (evs[n].ev.ch_valid && int'(evs[n].ev.ch) == ch) list.push_back(evs[n]);
  return list;
endfunction

function automatic cmd_list_t commands_of(input int ch);
  cmd_list_t list;
  foreach (cmds[n]) if (int'(cmds[n].cmd.ch) == ch) list.push_back(cmds[n]);
  return list;
endfunction

function automatic cmd_list_t applied_of(input int ch);
  cmd_list_t list;
  foreach (cmds[n]) if (int'(cmds[n].cmd.ch) == ch && cmds[n].applied) list.push_back(cmds[n]);
  return list;
endfunction

function automatic req_list_t requests_of(input int ch);
  req_list_t list;
  foreach (reqs[n]) if (int'(reqs[n].req.ch) == ch) list.push_back(reqs[n]);
  return list;
endfunction

function automatic act_list_t actions_of(input int ch);
  act_list_t list;
  foreach (acts[n]) if (int'(acts[n].act.ch) == ch) list.push_back(acts[n]);
  return list;
endfunction

function automatic string event_text(input event_t value);
  return
      $sformatf("%s tag %0d idx %0d arg 0x%0h", value.code.name(), value.tag, value.idx, value.arg);
endfunction

// One event against the specification: code, tag, argument, and the index
// of the report for a detection event or the sample index between the cause
// and the output otherwise.
function automatic void expect_event(input string flow, input ev_list_t list, input int n,
                                     input event_code_e code, input logic [TAG_W-1:0] tag,
                                     input logic [31:0] arg, input longint idx_low,
                                     input longint idx_exact);
  if (n >= list.size()) begin
    check(1'b0, $sformatf("%s: event %0d (%s) missing", flow, n, code.name()));
    return;
  end
  check(list[n].ev.code == code && list[n].ev.tag == tag && list[n].ev.arg == arg, $sformatf(
        "%s: event %0d is %s, expected %s tag %0d arg 0x%0h",
        flow,
        n,
        event_text(
            list[n].ev
        ),
        code.name(),
        tag,
        arg
        ));
  if (idx_exact >= 0)
    check(longint'(list[n].ev.idx) == idx_exact, $sformatf(
          "%s: %s index %0d, the report's dump sample is %0d",
          flow,
          code.name(),
          list[n].ev.idx,
          idx_exact
          ));
  else
    check(longint'(list[n].ev.idx) >= idx_low && longint'(list[n].ev.idx) <= list[n].sidx,
          $sformatf(
          "%s: %s index %0d outside %0d..%0d",
          flow,
          code.name(),
          list[n].ev.idx,
          idx_low,
          list[n].sidx
          ));
endfunction

function automatic void expect_count(input string flow, input string what, input int seen,
                                     input int expected);
  check(seen == expected, $sformatf("%s: %0d %s, expected %0d", flow, seen, what, expected));
endfunction

// The LOSS of a clean channel falls on the planned report.
function automatic lock_act_t expect_loss(input string flow, input int ch, input int nth);
  act_list_t list;
  int found;
  lock_act_t none;
  list  = actions_of(ch);
  found = 0;
  none  = '0;
  foreach (list[n]) begin
    if (list[n].act.kind != ACT_LOSS) continue;
    if (found == nth) begin
      check(list[n].act.arg == LOSS_OUTAGE, $sformatf("%s: LOSS cause %0d", flow, list[n].act.arg));
      if (nth < loss_dumps[ch].size())
        check(
            list[n].act.epoch == loss_dumps[ch][nth].epoch &&
              list[n].act.idx == loss_dumps[ch][nth].idx &&
              list[n].act.tag == loss_dumps[ch][nth].tag,
            $sformatf(
            "%s: LOSS at epoch %0d idx %0d tag %0d, the outage gives epoch %0d idx %0d tag %0d",
            flow,
            list[n].act.epoch,
            list[n].act.idx,
            list[n].act.tag,
            loss_dumps[ch][nth].epoch,
            loss_dumps[ch][nth].idx,
            loss_dumps[ch][nth].tag
            ));
      else check(1'b0, $sformatf("%s: LOSS %0d of channel %0d was not planned", flow, nth, ch));
      return list[n].act;
    end
    found++;
  end
  check(1'b0, $sformatf("%s: LOSS %0d of channel %0d missing", flow, nth, ch));
  return none;
endfunction

// The narrow job of a requeue, field by field from the template, the
// channel's ASSIGN and its last carrier rate.
function automatic void expect_request(input string flow, input req_obs_t obs, input int ch,
                                       input logic [TAG_W-1:0] tag, input int fails);
  acq_job_t job;
  rec_tmpl_t t;
  chan_cfg_t c;
  logic warm;
  job = obs.req.job;
  t = tmpls[lock_cfgs[ch].tmpl];
  c = cfgs[ch];
  warm = fails >= set_max_narrow;
  check(obs.req.ch == CH_W'(ch) && obs.req.tag == tag, $sformatf(
        "%s: request channel %0d tag %0d, expected %0d tag %0d",
        flow,
        obs.req.ch,
        obs.req.tag,
        ch,
        tag
        ));
  check(
      job.id == t.id && job.size_16k == t.size_16k && job.k == t.k &&
        job.nbins == (warm ? t.nbins_warm : t.nbins) && job.step == t.step &&
        job.excl == t.excl && job.prod_shift == t.prod_shift && job.pwr_shift == t.pwr_shift &&
        job.th_noise == t.th_noise && job.th_second == t.th_second &&
        job.code_rate0 == t.code_rate0 && job.period0 == t.period0 &&
        job.per_aid == t.per_aid && job.code.rate == t.code_rate,
      $sformatf(
      "%s: request template fields (id %0h k %0d bins %0d step %0h, %0s search)",
      flow,
      job.id,
      job.k,
      job.nbins,
      job.step,
      warm ? "warm" : "narrow"
      ));
  check(
      job.code.src == c.src && job.code.boc == c.boc && job.code.len_m1 == c.len_m1 &&
        job.code.mem_base == c.mem_base && job.code.lfsr1 == c.lfsr1 &&
        job.code.lfsr2 == c.lfsr2,
      $sformatf(
      "%s: request code src %0d boc %0d length %0d base 0x%0h LFSRs 0x%0h 0x%0h, the ASSIGN has src %0d boc %0d length %0d base 0x%0h LFSRs 0x%0h 0x%0h",
      flow,
      job.code.src,
      job.code.boc,
      job.code.len_m1,
      job.code.mem_base,
      job.code.lfsr1,
      job.code.lfsr2,
      c.src,
      c.boc,
      c.len_m1,
      c.mem_base,
      c.lfsr1,
      c.lfsr2
      ));
  seen_src[c.src] = 1'b1;
  seen_boc[c.boc] = 1'b1;
  seen_reload1[c.lfsr1.reload_en] = 1'b1;
  seen_reload2[c.lfsr2.reload_en] = 1'b1;
  if (c.mem_base != '0) seen_mem_base = 1'b1;
  check(job.center == obs.carr - acq_if, $sformatf(
        "%s: centre 0x%0h, expected rate 0x%0h - ACQ_IF 0x%0h", flow, job.center, obs.carr, acq_if
        ));
  check(!job.reuse && job.win_start == '0 && job.win_len == '0, $sformatf(
        "%s: request reuse %0d window %0d+%0d", flow, job.reuse, job.win_start, job.win_len));
  check(job.arm_en && job.ch == CH_W'(ch) && job.tag == tag && job.epoch == '0 && job.sec_idx == '0,
        $sformatf(
        "%s: request arm enable %0d channel %0d tag %0d epoch %0d secondary %0d",
        flow,
        job.arm_en,
        job.ch,
        job.tag,
        job.epoch,
        job.sec_idx
        ));
endfunction

function automatic rec_obs_t record_of(input int ch, input int nth);
  int found;
  rec_obs_t none;
  found = 0;
  foreach (recs[n]) begin
    if (int'(recs[n].rec.hdr.ch) != ch || recs[n].decoy) continue;
    if (found == nth) return recs[n];
    found++;
  end
  none.cycle = -1;
  none.sidx  = 0;
  none.rec   = '0;
  return none;
endfunction

// A requeue run: after the LOSS of tag tag, a STOP, then requests with the
// failure counts in fails, each answered by the acquisition model.
function automatic void expect_requeues(input string flow, input int ch, input lock_act_t loss,
                                        input int first_event, input int first_request,
                                        input int first_record, input int fails[$],
                                        input logic drop_at_end, input logic stop_first);
  ev_list_t events;
  req_list_t requests;
  rec_obs_t rec;
  logic [TAG_W-1:0] tag;
  longint low;
  events = events_of(ch);
  requests = requests_of(ch);
  tag = stop_first ? loss.tag + 1'b1 : loss.tag;
  low = 0;
  foreach (fails[n]) begin
    if (first_request + n >= requests.size()) begin
      check(1'b0, $sformatf("%s: request %0d missing", flow, n));
      return;
    end
    expect_request($sformatf("%s request %0d", flow, n), requests[first_request+n], ch, tag,
                   fails[n]);
    expect_event(flow, events, first_event + n, EV_REQUEUE, (n == 0 && stop_first) ? loss.tag : tag,
                 32'(fails[n]) | ((fails[n] >= set_max_narrow) ? 32'h100 : 32'h0), low, -1);
    rec = record_of(ch, first_record + n);
    if (rec.cycle >= 0) begin
      check(requests[first_request+n].cycle < rec.cycle, $sformatf(
            "%s: record %0d before its request", flow, n));
      low = rec.sidx;
    end
  end
  if (drop_at_end)
    expect_event(flow, events, first_event + fails.size(), EV_DROP, tag, DROP_FAILURES, low, -1);
endfunction

// Partner start: the ARM of channel c from the partner's last report, its
// carrier rate and its edge as seen at the peek, computed from the
// specification's formulas.
function automatic chan_arm_t partner_arm(input int c, input peek_obs_t seen);
  chan_arm_t arm;
  longint f1;
  longint f5;
  longint ratio;
  longint modulus;
  longint phase;
  logic [31:0] f1_word;
  logic [63:0] product;
  f1_word = seen.carr - set_acq_if;
  f1 = longint'(signed'(f1_word));
  f5 = (f1 * longint'({32'h0, L5_SCALE})) >>> 32;
  ratio = (lock_cfgs[c].epoch_ratio == 0) ? 1 : longint'(lock_cfgs[c].epoch_ratio);
  modulus = longint'(cfgs[c].sec_len_m1) + 1;
  arm = '0;
  arm.carr_rate = RATE_W'(f5 + longint'(signed'(set_l5_if)));
  arm.code_rate = RATE_W'(longint'(set_l5_code_rate0) +
                          ((f5 * longint'({38'h0, set_aid_l5[25:0]})) >>> 32));
  product = 64'((f5 * longint'({32'h0, set_l5_per_aid})) >>> 32);
  arm.period = (PERIOD_INT_W + TGT_FRAC_W)'(64'(set_l5_period0) - product);
  arm.target = (IDX_W + TGT_FRAC_W)'((64'(seen.idx) << 16) - 64'd32768);
  arm.epoch = EPOCH_W'((longint'(seen.epoch) + 1) * ratio);
  if (seen.sync) begin
    phase = longint'((seen.phase + 1) % seen.period);
    arm.sec_idx = SEC_W'((phase * ratio) % modulus);
  end else arm.sec_idx = '0;
  arm.code_ofs = lock_cfgs[c].code_ofs;
  return arm;
endfunction

function automatic void expect_partner(input string flow, input int c, input int p,
                                       input logic [TAG_W-1:0] tag, input int after_cycle,
                                       input logic want_sync);
  cmd_list_t list;
  ev_list_t events;
  peek_obs_t seen;
  chan_arm_t expected;
  logic found_peek;
  int arm_at;
  list   = commands_of(c);
  events = events_of(c);
  arm_at = -1;
  foreach (list[n]) begin
    if (list[n].cycle > after_cycle && list[n].cmd.op == CMD_ARM) begin
      arm_at = n;
      break;
    end
  end
  if (arm_at < 0) begin
    check(1'b0, $sformatf("%s: no ARM of channel %0d", flow, c));
    return;
  end
  found_peek = 1'b0;
  foreach (peeks[n]) begin
    if (peeks[n].ch == p && peeks[n].cycle > after_cycle && peeks[n].cycle < list[arm_at].cycle)
    begin
      seen = peeks[n];
      found_peek = 1'b1;
    end
  end
  if (!found_peek) begin
    check(1'b0, $sformatf("%s: no peek of partner %0d before the ARM", flow, p));
    return;
  end
  check(seen.sync == want_sync, $sformatf(
        "%s: partner sync %0d, the flow needs %0d", flow, seen.sync, want_sync));
  expected = partner_arm(c, seen);
  $display(
      "recovery: %s: partner %0d epoch %0d rate 0x%0h sync %0d phase %0d of %0d, ARM epoch %0d secondary %0d",
      flow, p, seen.epoch, seen.carr, seen.sync, seen.phase, seen.period, expected.epoch,
      expected.sec_idx);
  check(list[arm_at].applied && list[arm_at].cmd.tag == tag, $sformatf(
        "%s: ARM tag %0d applied %0d, expected tag %0d",
        flow,
        list[arm_at].cmd.tag,
        list[arm_at].applied,
        tag
        ));
  check(list[arm_at].cmd.arm.target == expected.target, $sformatf(
        "%s: target 0x%0h, expected 0x%0h", flow, list[arm_at].cmd.arm.target, expected.target));
  check(list[arm_at].cmd.arm.period == expected.period, $sformatf(
        "%s: period 0x%0h, expected 0x%0h", flow, list[arm_at].cmd.arm.period, expected.period));
  check(
      list[arm_at].cmd.arm.epoch == expected.epoch && list[arm_at].cmd.arm.sec_idx ==
        expected.sec_idx,
      $sformatf(
      "%s: epoch %0d secondary %0d, expected %0d and %0d (partner epoch %0d, sync %0d phase %0d)",
      flow,
      list[arm_at].cmd.arm.epoch,
      list[arm_at].cmd.arm.sec_idx,
      expected.epoch,
      expected.sec_idx,
      seen.epoch,
      seen.sync,
      seen.phase
      ));
  check(list[arm_at].cmd.arm.carr_rate == expected.carr_rate, $sformatf(
        "%s: carrier rate 0x%0h, expected 0x%0h",
        flow,
        list[arm_at].cmd.arm.carr_rate,
        expected.carr_rate
        ));
  check(list[arm_at].cmd.arm.code_rate == expected.code_rate, $sformatf(
        "%s: code rate 0x%0h, expected 0x%0h",
        flow,
        list[arm_at].cmd.arm.code_rate,
        expected.code_rate
        ));
  check(list[arm_at].cmd.arm.code_ofs == expected.code_ofs, $sformatf(
        "%s: code offset 0x%0h, expected 0x%0h",
        flow,
        list[arm_at].cmd.arm.code_ofs,
        expected.code_ofs
        ));
  foreach (events[n]) begin
    if (events[n].ev.code == EV_PARTNER_START && events[n].cycle > list[arm_at].cycle) begin
      check(
          events[n].ev.tag == tag && events[n].ev.arg == 32'(p) &&
            longint'(events[n].ev.idx) >= list[arm_at].sidx &&
            longint'(events[n].ev.idx) <= events[n].sidx,
          $sformatf(
          "%s: %s, expected EV_PARTNER_START tag %0d arg %0d",
          flow,
          event_text(
              events[n].ev
          ),
          tag,
          p
          ));
      return;
    end
  end
  check(1'b0, $sformatf("%s: no EV_PARTNER_START after the ARM", flow));
endfunction

function automatic void recovery_check();
  lock_act_t loss;
  lock_act_t loss2;
  ev_list_t events;
  cmd_list_t list;
  req_list_t requests;
  act_list_t actions;
  int fails[$];
  int index;
  logic [TAG_W-1:0] tag;
  rec_obs_t rec;
  longint low;

  // F1: three failures, the last a warm search, then the drop.
  loss   = expect_loss("requeue", F1_CH, 0);
  events = events_of(F1_CH);
  expect_event("requeue", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  list = applied_of(F1_CH);
  check(list.size() == 1 && list[0].cmd.op == CMD_STOP && list[0].cmd.tag == loss.tag, $sformatf(
        "requeue: %0d commands applied, expected one STOP of tag %0d", list.size(), loss.tag));
  requests = requests_of(F1_CH);
  if (list.size() > 0 && requests.size() > 0)
    check(requests[0].cycle > list[0].cycle, "requeue: request before the STOP was applied");
  fails = '{0, 1, 2};
  expect_requeues("requeue", F1_CH, loss, 1, 0, 0, fails, 1'b1, 1'b1);
  expect_count("requeue", "events", events.size(), 5);
  expect_count("requeue", "requests", requests.size(), 3);

  // F2: a time-lost result repeats the count, a detection re-arms through
  // the acquisition arm, and a second loss starts again from zero.
  loss = expect_loss("reacquire", F2_CH, 0);
  events = events_of(F2_CH);
  requests = requests_of(F2_CH);
  list = applied_of(F2_CH);
  expect_event("reacquire", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  fails = '{0, 0};
  expect_requeues("reacquire", F2_CH, loss, 1, 0, 0, fails, 1'b0, 1'b1);
  tag = loss.tag + 1'b1;
  rec = record_of(F2_CH, 1);
  expect_event("reacquire", events, 3, EV_REACQUIRED, tag, 32'h0, rec.sidx, -1);
  check(list.size() >= 2 && list[1].cmd.op == CMD_ARM && list[1].cmd.tag == tag && list[1].from_acq,
        "reacquire: the acquisition arm did not pass the sequencer port");
  if (list.size() >= 2 && rec.cycle >= 0)
    check(events.size() > 3 && events[3].cycle > list[1].cycle,
          "reacquire: EV_REACQUIRED before the arm was applied");
  loss2 = expect_loss("reacquire", F2_CH, 1);
  check(loss2.tag == tag + 1'b1, $sformatf(
        "reacquire: second LOSS tag %0d, expected %0d", loss2.tag, tag + 1'b1));
  expect_event("reacquire", events, 4, EV_LOSS, loss2.tag, LOSS_OUTAGE, 0, longint'(loss2.idx));
  fails = '{0, 1, 2};
  expect_requeues("reacquire", F2_CH, loss2, 5, 2, 2, fails, 1'b1, 1'b1);
  expect_count("reacquire", "events", events.size(), 9);
  expect_count("reacquire", "requests", requests.size(), 5);

  // F3: a stale result ends the wait and nothing follows.
  loss   = expect_loss("stale result", F3_CH, 0);
  events = events_of(F3_CH);
  expect_event("stale result", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  fails = '{0};
  expect_requeues("stale result", F3_CH, loss, 1, 0, 0, fails, 1'b0, 1'b1);
  expect_count("stale result", "events", events.size(), 2);
  expect_count("stale result", "requests", requests_of(F3_CH).size(), 1);
  expect_count("stale result", "records", (record_of(F3_CH, 0).cycle >= 0) ? 1 : 0, 1);

  // F4: a host ARM while the narrow job runs; its stale record ends nothing
  // and no command, request or event follows.
  loss   = expect_loss("host clear with a job", F4_CH, 0);
  events = events_of(F4_CH);
  fails  = '{0};
  expect_requeues("host clear with a job", F4_CH, loss, 1, 0, 0, fails, 1'b0, 1'b1);
  expect_count("host clear with a job", "events", events.size(), 2);
  check(f4_rearm_cycle >= 0, "host clear with a job: the job never ran");
  foreach (cmds[n])
  if (int'(cmds[n].cmd.ch) == F4_CH && cmds[n].cycle > f4_rearm_cycle)
    check(1'b0, "host clear with a job: sequencer command after the host ARM");
  rec = record_of(F4_CH, 0);
  check(rec.cycle >= 0 && rec.rec.hdr.info[8+ACQ_FLAG_STALE],
        "host clear with a job: no stale record");

  // F5: host ARMs while the requeues wait behind a closed port.
  for (int ch = F5_A; ch <= F5_B; ch++) begin
    loss   = expect_loss("host clear with a request", ch, 0);
    events = events_of(ch);
    expect_event("host clear with a request", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0,
                 longint'(loss.idx));
    expect_count($sformatf("host clear with a request, channel %0d", ch), "events", events.size(),
                 1);
    expect_count($sformatf("host clear with a request, channel %0d", ch), "applied commands",
                 applied_of(ch).size(), 0);
    expect_count($sformatf("host clear with a request, channel %0d", ch), "requests", requests_of(ch
                 ).size(), 0);
  end
  check(f5_state == 4, $sformatf("host clear with a request: flow stopped in state %0d", f5_state));

  // F6: the LOSS of a report whose tag the host has already moved on.
  loss   = expect_loss("stale request", F6_CH, 0);
  events = events_of(F6_CH);
  check(loss.tag != gen[F6_CH].tag, "stale request: the LOSS carries the channel's current tag");
  expect_event("stale request", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  expect_count("stale request", "events", events.size(), 1);
  expect_count("stale request", "sequencer commands", commands_of(F6_CH).size(), 0);
  expect_count("stale request", "requests", requests_of(F6_CH).size(), 0);

  // FE: an E1 channel fails three searches with its memory BOC code and
  // the E1 template, and is dropped.
  loss   = expect_loss("E1 requeue", FE_CH, 0);
  events = events_of(FE_CH);
  expect_event("E1 requeue", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  list = applied_of(FE_CH);
  check(list.size() == 1 && list[0].cmd.op == CMD_STOP && list[0].cmd.tag == loss.tag, $sformatf(
        "E1 requeue: %0d commands applied, expected one STOP of tag %0d", list.size(), loss.tag));
  fails = '{0, 1, 2};
  expect_requeues("E1 requeue", FE_CH, loss, 1, 0, 0, fails, 1'b1, 1'b1);
  expect_count("E1 requeue", "events", events.size(), 5);
  expect_count("E1 requeue", "requests", requests_of(FE_CH).size(), 3);

  // F7: side peaks, re-centered at epoch + 2 by one slew either way.
  for (int ch = F7_ADV; ch <= F7_RET; ch++) check_recenter(ch, (ch == F7_ADV) ? 1 : 2);

  // F8: secondary sync with an index correction.
  check_secondary(F8_CH);

  // F9 to F13: partner starts.
  expect_partner("partner with edge", F9_C, F9_P, lock_start_tag[F9_C], lock_start_cycle[F9_C],
                 1'b1);
  check_partner_drop();
  expect_partner("partner locked later", F10_C, F10_P, lock_start_tag[F10_C],
                 lock_start_cycle[F10_C], 1'b0);
  expect_partner("pilot partner with secondary sync", FP_C, F8_CH, lock_start_tag[FP_C],
                 lock_start_cycle[FP_C], 1'b1);
  check_running_drop();
  loss   = expect_loss("L5 loss", F11_C, 0);
  events = events_of(F11_C);
  expect_event("L5 loss", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  list = commands_of(F11_C);
  check(list.size() >= 1 && list[0].cmd.op == CMD_ARM, "L5 loss: first command is not the ARM");
  expect_partner("L5 loss", F11_C, F11_P, loss.tag, loss_cycle(F11_C), 1'b0);
  expect_count("L5 loss", "requests", requests_of(F11_C).size(), 0);
  expect_partner("E1 partner, ratio 4", F12_C, F12_P, lock_start_tag[F12_C],
                 lock_start_cycle[F12_C], 1'b0);
  expect_partner("partner with edge, ratio 3", F13_C, F13_P, lock_start_tag[F13_C],
                 lock_start_cycle[F13_C], 1'b1);

  // F14: the acquisition arm goes before the sequencer's own commands. The
  // four channels behind the closed port then fail three searches each.
  check_arm_priority();
  for (int ch = F14_FIRST; ch < F14_FIRST + 4; ch++) begin
    loss   = expect_loss("arm priority", ch, 0);
    events = events_of(ch);
    expect_event("arm priority", events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
    fails = '{0, 1, 2};
    expect_requeues("arm priority", ch, loss, 1, 0, 0, fails, 1'b1, 1'b1);
    expect_count("arm priority", "events", events.size(), 5);
  end
  for (int ch = FQ_FIRST; ch < FQ_FIRST + FQ_COUNT; ch++) void'(expect_loss("event queue", ch, 0));

  // F13 of the list: a full event queue drops and counts.
  check_event_queue();

  // Both values of every code flag, and a memory base, reached the requests.
  check(
      seen_src == 2'b11 && seen_boc == 2'b11 && seen_reload1 == 2'b11 && seen_reload2 == 2'b11 &&
          seen_mem_base,
      $sformatf(
      "requests compared with src %b boc %b LFSR reloads %b %b (bit per value), memory base %0d",
      seen_src,
      seen_boc,
      seen_reload1,
      seen_reload2,
      seen_mem_base
      ));

  // Every wait and request ends.
  check(wait_map == '0, $sformatf("channels still wait for a result: %h", wait_map));
  check(req_map == '0, $sformatf("requeue requests still wait: %h", req_map));
  check(loss_pulses == loss_events_total(), $sformatf(
        "%0d LOSS interrupt pulses for %0d loss and false-lock actions",
        loss_pulses,
        loss_events_total()
        ));
  check(recovery_pulses == recovery_events_total(), $sformatf(
        "%0d RECOVERY interrupt pulses, %0d reacquired, partner-start and drop events expected",
        recovery_pulses,
        recovery_events_total()
        ));
endfunction

function automatic int loss_cycle(input int ch);
  foreach (acts[n])
  if (int'(acts[n].act.ch) == ch && acts[n].act.kind == ACT_LOSS) return acts[n].cycle;
  return 0;
endfunction

function automatic int loss_events_total();
  int total;
  total = 0;
  foreach (acts[n])
  if (acts[n].act.kind == ACT_LOSS || acts[n].act.kind == ACT_SIDE_PEAK ||
                        acts[n].act.kind == ACT_XCORR)
    total++;
  return total;
endfunction

function automatic int recovery_events_total();
  int total;
  total = 0;
  foreach (evs[n]) if (evs[n].ev.code inside {EV_REACQUIRED, EV_PARTNER_START, EV_DROP}) total++;
  return total;
endfunction

function automatic void check_recenter(input int ch, input int direction);
  act_list_t actions;
  ev_list_t events;
  cmd_list_t list;
  string flow;
  logic signed [RATE_W-1:0] slew;
  flow = $sformatf("side peak %s", (direction == 1) ? "advance" : "retard");
  actions = actions_of(ch);
  events = events_of(ch);
  list = commands_of(ch);
  slew = signed'(lock_profs[LOCK_E1].slew);
  if (actions.size() == 0 || actions[0].act.kind != ACT_SIDE_PEAK) begin
    check(1'b0, $sformatf("%s: no SIDE_PEAK action", flow));
    return;
  end
  check(actions[0].act.arg == 16'(direction) && actions[0].act.epoch == first_epoch[ch] + 16'd3,
        $sformatf(
        "%s: SIDE_PEAK direction %0d at epoch %0d, expected %0d at %0d",
        flow,
        actions[0].act.arg,
        actions[0].act.epoch,
        direction,
        first_epoch[ch] + 16'd3
        ));
  expect_event(flow, events, 0, EV_FALSE_LOCK, actions[0].act.tag,
               32'(FALSE_SIDE_PEAK) | (32'(direction) << 8), 0, longint'(actions[0].act.idx));
  if (list.size() == 0) begin
    check(1'b0, $sformatf("%s: no OFFSET", flow));
    return;
  end
  check(
      list[0].applied && list[0].cmd.op == CMD_OFFSET && list[0].cmd.tag == actions[0].act.tag &&
        list[0].cmd.ofs.epoch == actions[0].act.epoch + 16'd2 &&
        list[0].cmd.ofs.ofs_rate == ((direction == 1) ? slew : -slew) && !list[0].cmd.ofs.sec_set,
      $sformatf(
      "%s: OFFSET op %0d tag %0d epoch %0d rate %0d sec_set %0d",
      flow,
      list[0].cmd.op,
      list[0].cmd.tag,
      list[0].cmd.ofs.epoch,
      list[0].cmd.ofs.ofs_rate,
      list[0].cmd.ofs.sec_set
      ));
  expect_event(flow, events, 1, EV_RECENTER, actions[0].act.tag, 32'(direction), list[0].sidx, -1);
  if (events.size() > 1)
    check(events[1].cycle > list[0].cycle, $sformatf("%s: EV_RECENTER before the OFFSET", flow));
  expect_count(flow, "events", events.size(), 2);
  expect_count(flow, "sequencer commands", list.size(), 1);
  check(chans[ch].code_error < 0.1 && chans[ch].code_error > -0.1, $sformatf(
        "%s: code error %.3f chip at the end", flow, chans[ch].code_error));
  check(chans[ch].slewed_dumps == 1, $sformatf("%s: %0d slewed dumps", flow, chans[ch].slewed_dumps
        ));
endfunction

function automatic void check_secondary(input int ch);
  act_list_t actions;
  ev_list_t events;
  cmd_list_t list;
  int true_number;
  int index;
  int size;
  logic [EPOCH_W-1:0] edge_epoch;
  logic edge_found;
  actions = actions_of(ch);
  events = events_of(ch);
  list = commands_of(ch);
  size = chans[ch].sec_len;
  if (actions.size() == 0 || actions[0].act.kind != ACT_SEC_SET) begin
    check(1'b0, "secondary index: no SEC_SET action");
    return;
  end
  if (!true_epoch_of[ch].exists(actions[0].act.epoch)) begin
    check(1'b0, "secondary index: SEC_SET for an epoch that was never dumped");
    return;
  end
  true_number = true_epoch_of[ch][actions[0].act.epoch];
  index = (true_number + 2 + chans[ch].sec_phase) % size;
  check(actions[0].act.arg == 16'(index), $sformatf(
        "secondary index: SEC_SET index %0d, the true index of epoch %0d is %0d",
        actions[0].act.arg,
        actions[0].act.epoch + 16'd2,
        index
        ));
  expect_event("secondary index", events, 0, EV_SEC_SYNC, actions[0].act.tag, 32'(index), 0,
               longint'(actions[0].act.idx));
  if (list.size() == 0) check(1'b0, "secondary index: no OFFSET");
  else
    check(
        list[0].applied && list[0].cmd.op == CMD_OFFSET && list[0].cmd.ofs.ofs_rate == 0 &&
          list[0].cmd.ofs.epoch == actions[0].act.epoch + 16'd2 && list[0].cmd.ofs.sec_set &&
          list[0].cmd.ofs.sec_idx == SEC_W'(index) && list[0].cmd.tag == actions[0].act.tag,
        $sformatf(
        "secondary index: OFFSET epoch %0d rate %0d sec_set %0d index %0d",
        list[0].cmd.ofs.epoch,
        list[0].cmd.ofs.ofs_rate,
        list[0].cmd.ofs.sec_set,
        list[0].cmd.ofs.sec_idx
        ));
  expect_count("secondary index", "events", events.size(), 1);
  expect_count("secondary index", "sequencer commands", list.size(), 1);
  edge_epoch = actions[0].act.epoch + 16'd2 + 16'((size - index) % size);
  edge_found = 1'b0;
  foreach (edges[n]) begin
    if (int'(edges[n].value.ch) == ch && edges[n].value.epoch == edge_epoch &&
        edges[n].value.tag == actions[0].act.tag) begin
      edge_found = 1'b1;
      // The edge waits for a report of epoch r.epoch + 2 or later.
      check(rep_cycle_of.exists(actions[0].act.epoch + 16'd2
            ) && edges[n].cycle >= rep_cycle_of[actions[0].act.epoch+16'd2], $sformatf(
            "secondary index: edge sent at cycle %0d, before the report of epoch %0d",
            edges[n].cycle,
            actions[0].act.epoch + 16'd2
            ));
    end
  end
  check(edge_found, $sformatf("secondary index: no edge at epoch %0d", edge_epoch));
endfunction

// The first start of F10_C finds its partner without code lock under the
// partner's new tag: EV_DROP (cause 3) and no command, because the channel
// is not running. The second start, after the partner locked, arms.
function automatic void check_partner_drop();
  cmd_list_t list;
  ev_list_t events;
  string flow;
  flow   = "partner not locked";
  list   = commands_of(F10_C);
  events = events_of(F10_C);
  check(f10_first_cycle >= 0 && code_lock_cycle[F10_P] >= 0, $sformatf(
        "%s: start at cycle %0d, partner code lock at %0d",
        flow,
        f10_first_cycle,
        code_lock_cycle[F10_P]
        ));
  if (events.size() > 0)
    check(events[0].cycle < code_lock_cycle[F10_P], $sformatf(
          "%s: first event at cycle %0d, after the partner locked at %0d",
          flow,
          events[0].cycle,
          code_lock_cycle[F10_P]
          ));
  expect_event(flow, events, 0, EV_DROP, f10_first_tag, DROP_NO_PARTNER, 0, -1);
  expect_event(flow, events, 1, EV_PARTNER_START, f10_first_tag, 32'(F10_P), 0, -1);
  expect_count(flow, "events", events.size(), 2);
  check(list.size() == 1 && list[0].cmd.op == CMD_ARM && list[0].cycle > code_lock_cycle[F10_P],
        $sformatf("%s: %0d commands, expected the one ARM of the second start", flow, list.size()));
endfunction

// A loss of a running L5 channel whose partner has never been armed: STOP
// and EV_DROP (cause 3), no ARM and no request.
function automatic void check_running_drop();
  lock_act_t loss;
  cmd_list_t list;
  ev_list_t events;
  string flow;
  flow   = "running channel, partner not locked";
  loss   = expect_loss(flow, FD_C, 0);
  events = events_of(FD_C);
  list   = commands_of(FD_C);
  expect_event(flow, events, 0, EV_LOSS, loss.tag, LOSS_OUTAGE, 0, longint'(loss.idx));
  expect_event(flow, events, 1, EV_DROP, loss.tag, DROP_NO_PARTNER, 0, -1);
  expect_count(flow, "events", events.size(), 2);
  check(
      list.size() == 1 && list[0].applied && list[0].cmd.op == CMD_STOP &&
        list[0].cmd.tag == loss.tag,
      $sformatf("%s: %0d commands, expected one STOP of tag %0d", flow, list.size(), loss.tag));
  expect_count(flow, "requests", requests_of(FD_C).size(), 0);
endfunction

// Truth of a peeked partner: the bit position of its last clean report's
// epoch (data) or the true secondary index (pilot), and the length.
function automatic void peek_truth(input int p, inout peek_obs_t obs);
  int number;
  int length;
  obs.phase  = 0;
  obs.period = 1;
  if (chans[p] == null || !true_epoch_of[p].exists(obs.epoch)) return;
  number = true_epoch_of[p][obs.epoch];
  if (lock_cfgs[p].pilot) begin
    length = int'(cfgs[p].sec_len_m1) + 1;
    obs.phase = ((number + chans[p].sec_phase) % length + length) % length;
  end else begin
    length = (lock_cfgs[p].bit_len == 0) ? 1 : int'(lock_cfgs[p].bit_len);
    obs.phase = ((number - chans[p].bit_phase) % length + length) % length;
  end
  obs.period = length;
endfunction

function automatic void check_arm_priority();
  int first;
  int arm_at;
  string waiting;
  first  = -1;
  arm_at = -1;
  check(f14_state == 4, $sformatf("arm priority: flow stopped in state %0d", f14_state));
  foreach (cmds[n]) begin
    if (cmds[n].cycle < arm_present_cycle) continue;
    if (first < 0) first = n;
    if (int'(cmds[n].cmd.ch) == F14_ARM && cmds[n].cmd.op == CMD_ARM) begin
      arm_at = n;
      break;
    end
  end
  if (arm_at < 0) begin
    check(1'b0, "arm priority: the acquisition arm was never taken");
    return;
  end
  waiting = arm_present_seq_valid ? $sformatf("%s of channel %0d", arm_present_seq_cmd.op.name(),
                                              arm_present_seq_cmd.ch) : "nothing";
  $display("recovery: arm priority: %s presented when the arm came, %0d command(s) before the arm",
           waiting, arm_at - first);
  // A command already presented when the arm came may go first, because a
  // presented command stays until it is taken.
  if (arm_present_seq_valid)
    check(arm_at - first <= 1 && (arm_at == first || cmds[first].cmd == arm_present_seq_cmd),
          $sformatf("arm priority: %0d commands went before the arm", arm_at - first));
  else
    check(arm_at == first, $sformatf(
          "arm priority: %0d commands went before the arm", arm_at - first));
  check(acts_of(F14_FIRST, 4, ACT_LOSS) == 4, "arm priority: the four losses did not come");
endfunction

// Twelve losses behind a stopped writer: the first eight events are kept,
// in the order of the actions, and four are dropped and counted.
function automatic void check_event_queue();
  int delivered[$];
  int raised[$];
  check(f13_state == 3, $sformatf("event queue: flow stopped in state %0d", f13_state));
  for (int n = f13_events_before; n < evs.size(); n++)
  if (evs[n].ev.code == EV_LOSS && int'(evs[n].ev.ch) >= FQ_FIRST &&
        int'(evs[n].ev.ch) < FQ_FIRST + FQ_COUNT)
    delivered.push_back(int'(evs[n].ev.ch));
  foreach (acts[n])
  if (acts[n].act.kind == ACT_LOSS && int'(acts[n].act.ch) >= FQ_FIRST &&
        int'(acts[n].act.ch) < FQ_FIRST + FQ_COUNT)
    raised.push_back(int'(acts[n].act.ch));
  expect_count("event queue", "losses raised", raised.size(), FQ_COUNT);
  expect_count("event queue", "EV_LOSS events delivered", delivered.size(), EV_Q_DEPTH);
  expect_count("event queue", "events dropped", int'(ev_drop - f13_drop_before),
               FQ_COUNT - EV_Q_DEPTH);
  expect_count("event queue", "LOSS interrupt pulses", loss_pulses - f13_pulses_before, FQ_COUNT);
  foreach (delivered[n])
  if (n < raised.size())
    check(delivered[n] == raised[n], $sformatf(
          "event queue: event %0d is of channel %0d, loss %0d was of channel %0d",
          n,
          delivered[n],
          n,
          raised[n]
          ));
endfunction
