// Loop processor testbench: closed-loop channels around sgn_tlp, logged for the bit-exact model.
module tb_tlp;
  import sgn_pkg::*;
  import tlp_tb_pkg::*;

  localparam int WIDE_W = 256;
  localparam int BURST_BUDGET = 256 * NUM_CHANNELS;  // 15,360 cycles for 60 dumps
  localparam int WATCHDOG_CYCLES = 200000;
  localparam real EPOCH_SAMPLES = 61380.0;

  // Action kinds of the case file.
  localparam int ACT_ARM = 0;
  localparam int ACT_BAND = 1;
  localparam int ACT_LOOP = 2;
  localparam int ACT_PROF = 3;
  localparam int ACT_AID = 4;
  localparam int ACT_CORR_EN = 5;
  localparam int ACT_FLAG = 6;
  localparam int ACT_DROP = 7;
  localparam int ACT_RETAG = 8;
  localparam int ACT_STOP = 9;
  localparam int ACT_UPD_HOLD = 10;
  localparam int ACT_REC_HOLD = 11;
  localparam int ACT_BURST = 12;
  localparam int ACT_LOCK = 13;
  localparam int ACT_RAW = 14;
  localparam int ACT_EDGE = 15;

  typedef struct {
    int round;
    int kind;
    int ch;
    int value_a;
    int value_b;
    int value_c;
    int value_d;
    logic [WIDE_W-1:0] wide;
  } action_t;

  typedef struct {
    int ch;
    loop_cfg_t cfg;
    int delay;
  } mid_loop_t;

  typedef struct {
    sgn_lock_pkg::lock_edge_t edge_in;
    int delay;
  } mid_edge_t;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // DUT PORTS
  logic dq_valid;
  dump_t dq_dump;
  logic dq_pop;
  logic rec_valid;
  dump_t rec_dump;
  logic rec_pop;
  logic [NUM_CHANNELS-1:0] corr_en;
  logic snoop_arm;
  logic snoop_cfg;
  logic [CH_W-1:0] snoop_ch;
  logic signed [RATE_W-1:0] snoop_carr_rate;
  logic [RATE_W-1:0] snoop_code_rate;
  band_e snoop_band;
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
  lock_entry_t [NUM_CHANNELS-1:0] lock;
  logic edge_valid;
  sgn_lock_pkg::lock_edge_t edge_in;

  sgn_tlp dut (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dq_valid       (dq_valid),
      .i_dq_dump        (dq_dump),
      .o_dq_pop         (dq_pop),
      .o_rec_valid      (rec_valid),
      .o_rec_dump       (rec_dump),
      .i_rec_pop        (rec_pop),
      .i_corr_en        (corr_en),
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
      .i_edge           (edge_in),
      .o_rep_valid      (rep_valid),
      .o_rep            (rep),
      .o_lock           (lock)
  );

  // CASE
  string case_name;
  int num_rounds;
  int upd_percent;
  int rec_percent;
  int lock_every;
  tlp_channel chans[NUM_CHANNELS];
  action_t actions[$];

  // ROUND STATE
  dump_t queue[$];
  tlp_cmd_t round_updates[$];
  mid_loop_t mid_loops[$];
  mid_edge_t mid_edges[$];
  int cycle;
  int pushed;
  int popped;
  int reports;
  int closed;
  int updates;
  int forwards;
  int expected_forwards;
  int pop_cycle[NUM_CHANNELS];
  int last_output_cycle;
  int first_valid_cycle;
  int upd_hold;
  int rec_hold;
  logic rec_popped_last;
  logic hold_queue;
  logic [AID_W-1:0] logged_aid_l1;
  logic [AID_W-1:0] logged_aid_l5;
  logic [NUM_CHANNELS-1:0] logged_corr_en;

  // CHECKS AND LOG
  int passed;
  int failed;
  int log_fd;
  int burst_rounds;
  int burst_worst;
  int assert_failures;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // CASE FILE
  task automatic read_case(input string path);
    int fd;
    int count;
    int round;
    string line;
    string kind;
    string name;
    int values[8];
    logic [WIDE_W-1:0] wide;
    action_t action;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    num_rounds  = 0;
    upd_percent = 100;
    rec_percent = 100;
    lock_every  = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      count = $sscanf(line, "%s", kind);
      if (count != 1) continue;
      if (kind == "case") begin
        void'($sscanf(line, "%s %s", kind, case_name));
      end else if (kind == "rounds") begin
        void'($sscanf(line, "%s %d", kind, num_rounds));
      end else if (kind == "option") begin
        if ($sscanf(line, "%s %s %d", kind, name, values[0]) != 3)
          $fatal(1, "bad option line: %s", line);
        if (name == "upd_percent") upd_percent = values[0];
        else if (name == "rec_percent") rec_percent = values[0];
        else if (name == "lock_every") lock_every = values[0];
        else $fatal(1, "unknown option %s", name);
      end else if (kind == "chan") begin
        if ($sscanf(
                line,
                "%s %d %d %d %d %d %d %d %d",
                kind,
                values[0],
                values[1],
                values[2],
                values[3],
                values[4],
                values[5],
                values[6],
                values[7]
            ) != 9)
          $fatal(1, "bad chan line: %s", line);
        chans[values[0]] = new(
            values[0],
            real'(values[1]) / 1000.0,
            real'(values[2]) / 1000.0,
            real'(values[3]) / 1000.0,
            values[6] != 0,
            values[7],
            values[4],
            values[5]
        );
      end else if (kind == "act") begin
        count = $sscanf(line, "%s %d %s", kind, round, name);
        if (count != 3) $fatal(1, "bad action line: %s", line);
        action = '{
            round: round,
            kind: -1,
            ch: 0,
            value_a: 0,
            value_b: 0,
            value_c: 0,
            value_d: 0,
            wide: '0
        };
        if (name == "arm") begin
          action.kind = ACT_ARM;
          if ($sscanf(
                  line,
                  "%s %d %s %d %d %d %d %d",
                  kind,
                  round,
                  name,
                  action.ch,
                  action.value_a,
                  action.value_b,
                  action.value_c,
                  action.value_d
              ) != 8)
            $fatal(1, "bad arm line: %s", line);
        end else if (name == "band") begin
          action.kind = ACT_BAND;
          void'($sscanf(line, "%s %d %s %d %d", kind, round, name, action.ch, action.value_a));
        end else if (name == "loop") begin
          action.kind = ACT_LOOP;
          if ($sscanf(
                  line, "%s %d %s %d %h %d", kind, round, name, action.ch, wide, action.value_a
              ) != 6)
            $fatal(1, "bad loop line: %s", line);
          action.wide = wide;
        end else if (name == "prof") begin
          action.kind = ACT_PROF;
          if ($sscanf(line, "%s %d %s %d %h", kind, round, name, action.ch, wide) != 5)
            $fatal(1, "bad prof line: %s", line);
          action.wide = wide;
        end else if (name == "aid") begin
          action.kind = ACT_AID;
          void'($sscanf(line, "%s %d %s %h %h", kind, round, name, action.value_a, action.value_b));
        end else if (name == "corr_en") begin
          action.kind = ACT_CORR_EN;
          if ($sscanf(line, "%s %d %s %h", kind, round, name, wide) != 4)
            $fatal(1, "bad corr_en line: %s", line);
          action.wide = wide;
        end else if (name == "flag") begin
          action.kind = ACT_FLAG;
          void'($sscanf(line, "%s %d %s %d %d", kind, round, name, action.ch, action.value_a));
        end else if (name == "drop") begin
          action.kind = ACT_DROP;
          void'($sscanf(line, "%s %d %s %d", kind, round, name, action.ch));
        end else if (name == "retag") begin
          action.kind = ACT_RETAG;
          void'($sscanf(line, "%s %d %s %d %d", kind, round, name, action.ch, action.value_a));
        end else if (name == "stop") begin
          action.kind = ACT_STOP;
          void'($sscanf(line, "%s %d %s %d", kind, round, name, action.ch));
        end else if (name == "upd_hold") begin
          action.kind = ACT_UPD_HOLD;
          void'($sscanf(line, "%s %d %s %d", kind, round, name, action.value_a));
        end else if (name == "rec_hold") begin
          action.kind = ACT_REC_HOLD;
          void'($sscanf(line, "%s %d %s %d", kind, round, name, action.value_a));
        end else if (name == "burst") begin
          action.kind = ACT_BURST;
        end else if (name == "lock") begin
          action.kind = ACT_LOCK;
        end else if (name == "raw") begin
          action.kind = ACT_RAW;
          void'($sscanf(line, "%s %d %s %d", kind, round, name, action.ch));
        end else if (name == "edge") begin
          action.kind = ACT_EDGE;
          if ($sscanf(
                  line,
                  "%s %d %s %d %d %d %d",
                  kind,
                  round,
                  name,
                  action.ch,
                  action.value_a,
                  action.value_b,
                  action.value_c
              ) != 7)
            $fatal(1, "bad edge line: %s", line);
        end else begin
          $fatal(1, "unknown action %s", name);
        end
        actions.push_back(action);
      end else if (kind != "expect") begin
        $fatal(1, "unknown case line: %s", line);
      end
    end
    $fclose(fd);
    if (num_rounds <= 0) $fatal(1, "case %s has no rounds", path);
  endtask

  // DRIVERS
  // Inputs change at the falling edge, so the design and the monitor below
  // both see them settled at the rising edge.
  task automatic idle_inputs();
    snoop_arm = 1'b0;
    snoop_cfg = 1'b0;
    loop_we = 1'b0;
    prof_we = 1'b0;
    edge_valid = 1'b0;
  endtask

  task automatic drive_cycle();
    logic ready_roll;
    idle_inputs();
    hold_queue = 1'b0;

    // Mid-dump LOOP commands, one per cycle, with the queue held so that no
    // dump is taken in the same cycle.
    foreach (mid_loops[n]) begin
      if (pop_cycle[mid_loops[n].ch] >= 0 &&
          cycle >= pop_cycle[mid_loops[n].ch] + mid_loops[n].delay) begin
        loop_we = 1'b1;
        loop_ch = CH_W'(mid_loops[n].ch);
        loop_cfg = mid_loops[n].cfg;
        hold_queue = 1'b1;
        mid_loops.delete(n);
        break;
      end
    end

    // Mid-dump edges, the same way, in a cycle with no LOOP command.
    if (!loop_we) begin
      foreach (mid_edges[n]) begin
        if (pop_cycle[mid_edges[n].edge_in.ch] >= 0 &&
            cycle >= pop_cycle[mid_edges[n].edge_in.ch] + mid_edges[n].delay) begin
          edge_valid = 1'b1;
          edge_in = mid_edges[n].edge_in;
          hold_queue = 1'b1;
          mid_edges.delete(n);
          break;
        end
      end
    end

    dq_valid = queue.size() > 0 && !hold_queue;
    if (queue.size() > 0) dq_dump = queue[0];
    else dq_dump = dump_t'({14{$urandom}});
    if (dq_valid && first_valid_cycle < 0) first_valid_cycle = cycle;

    ready_roll = ($urandom % 100) < upd_percent;
    upd_ready  = upd_hold == 0 && ready_roll;
    if (upd_hold > 0) upd_hold--;

    // The record writer takes at most one dump every other cycle.
    rec_pop = rec_hold == 0 && rec_valid && !rec_popped_last && ($urandom % 100) < rec_percent;
    if (rec_hold > 0) rec_hold--;
  endtask

  task automatic step();
    @(negedge i_clk);
    drive_cycle();
  endtask

  task automatic idle_step();
    @(negedge i_clk);
    idle_inputs();
    dq_valid  = 1'b0;
    upd_ready = 1'b1;
    rec_pop   = rec_valid && !rec_popped_last;
  endtask

  // MONITOR
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (dq_valid && dq_pop) begin
        $fwrite(log_fd, "P %0d %0h\n", cycle, dq_dump);
        void'(queue.pop_front());
        popped++;
        pop_cycle[dq_dump.ch] = cycle;
        if (corr_en[dq_dump.ch]) expected_forwards++;
      end
      if (rep_valid) begin
        $fwrite(log_fd, "R %0d %0h\n", cycle, rep);
        reports++;
        if (rep.closed) closed++;
        last_output_cycle = cycle;
      end
      if (upd_valid && upd_ready) begin
        $fwrite(log_fd, "U %0d %0h\n", cycle, upd);
        round_updates.push_back(upd);
        updates++;
        last_output_cycle = cycle;
      end
      if (rec_valid && rec_pop) begin
        $fwrite(log_fd, "W %0d %0h\n", cycle, rec_dump);
        forwards++;
        last_output_cycle = cycle;
      end
      rec_popped_last <= rec_valid && rec_pop;
      if (loop_we) $fwrite(log_fd, "L %0d %0d %0h\n", cycle, loop_ch, loop_cfg);
      if (prof_we) $fwrite(log_fd, "F %0d %0d %0h\n", cycle, prof_idx, prof);
      if (edge_valid) $fwrite(log_fd, "D %0d %0h\n", cycle, edge_in);
      if (snoop_arm)
        $fwrite(log_fd, "A %0d %0d %0h %0h\n", cycle, snoop_ch, snoop_carr_rate, snoop_code_rate);
      if (snoop_cfg) $fwrite(log_fd, "C %0d %0d %0d\n", cycle, snoop_ch, snoop_band);
      if (aid_l1 != logged_aid_l1 || aid_l5 != logged_aid_l5) begin
        $fwrite(log_fd, "G %0d %0h %0h\n", cycle, aid_l1, aid_l5);
        logged_aid_l1 = aid_l1;
        logged_aid_l5 = aid_l5;
      end
      if (corr_en != logged_corr_en) begin
        $fwrite(log_fd, "E %0d %0h\n", cycle, corr_en);
        logged_corr_en = corr_en;
      end
    end
  end

  // ACTIONS BETWEEN ROUNDS
  task automatic run_idle_action(input action_t action);
    tlp_channel chan;
    real at_sample;
    idle_step();
    case (action.kind)
      ACT_ARM: begin
        chan = chans[action.ch];
        if (chan == null) $fatal(1, "arm of channel %0d without a chan line", action.ch);
        at_sample = chan.active ? chan.start : real'(action.round) * EPOCH_SAMPLES;
        chan.arm(at_sample, TAG_W'(action.value_a), real'(action.value_b) / 1e6,
                 real'(action.value_c) / 1000.0, EPOCH_W'(action.value_d));
        snoop_arm = 1'b1;
        snoop_ch = CH_W'(action.ch);
        snoop_carr_rate = chan.arm_carr_rate;
        snoop_code_rate = chan.arm_code_rate;
      end
      ACT_BAND: begin
        snoop_cfg  = 1'b1;
        snoop_ch   = CH_W'(action.ch);
        snoop_band = band_e'(action.value_a[0]);
      end
      ACT_LOOP: begin
        loop_we  = 1'b1;
        loop_ch  = CH_W'(action.ch);
        loop_cfg = loop_cfg_t'(action.wide[$bits(loop_cfg_t)-1:0]);
      end
      ACT_PROF: begin
        prof_we = 1'b1;
        prof_idx = PROF_W'(action.ch);
        prof = loop_prof_t'(action.wide[$bits(loop_prof_t)-1:0]);
      end
      ACT_AID: begin
        aid_l1 = AID_W'(action.value_a);
        aid_l5 = AID_W'(action.value_b);
      end
      ACT_CORR_EN: corr_en = action.wide[NUM_CHANNELS-1:0];
      ACT_RETAG: chans[action.ch].tag = TAG_W'(action.value_a);
      ACT_EDGE: begin
        edge_valid = 1'b1;
        edge_in = '{
            ch: CH_W'(action.ch),
            tag: TAG_W'(action.value_a),
            epoch: EPOCH_W'(action.value_b)
        };
      end
      ACT_STOP: chans[action.ch].active = 1'b0;
      default: ;
    endcase
  endtask

  // ONE ROUND: ONE EPOCH OF EVERY ACTIVE CHANNEL
  task automatic run_round(input int round, inout int next_action);
    int order[$];
    int slot;
    int swap;
    int flag_or[NUM_CHANNELS];
    bit drop[NUM_CHANNELS];
    bit raw[NUM_CHANNELS];
    bit burst;
    bit lock_log;
    int idle_cycles;
    int progress;
    int start_cycle;
    dump_t dump;
    tlp_channel chan;

    burst = 1'b0;
    lock_log = lock_every > 0 && (round % lock_every) == lock_every - 1;
    upd_hold = 0;
    rec_hold = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      flag_or[ch] = 0;
      drop[ch] = 1'b0;
      raw[ch] = 1'b0;
      pop_cycle[ch] = -1;
    end

    // Actions of this round, in file order.
    while (next_action < actions.size() && actions[next_action].round <= round) begin
      if (actions[next_action].round == round) begin
        case (actions[next_action].kind)
          ACT_FLAG: flag_or[actions[next_action].ch] |= actions[next_action].value_a;
          ACT_DROP: drop[actions[next_action].ch] = 1'b1;
          ACT_RAW: raw[actions[next_action].ch] = 1'b1;
          ACT_UPD_HOLD: upd_hold = actions[next_action].value_a;
          ACT_REC_HOLD: rec_hold = actions[next_action].value_a;
          ACT_BURST: burst = 1'b1;
          ACT_LOCK: lock_log = 1'b1;
          ACT_EDGE: begin
            if (actions[next_action].value_c < 0) run_idle_action(actions[next_action]);
            else
              mid_edges.push_back('{
                                  edge_in: '{
                                      ch: CH_W'(actions[next_action].ch),
                                      tag: TAG_W'(actions[next_action].value_a),
                                      epoch: EPOCH_W'(actions[next_action].value_b)
                                  },
                                  delay: actions[next_action].value_c});
          end
          ACT_LOOP: begin
            if (actions[next_action].value_a < 0) run_idle_action(actions[next_action]);
            else
              mid_loops.push_back(
                  '{ch: actions[next_action].ch,
                  cfg: loop_cfg_t'(actions[next_action].wide[$bits(loop_cfg_t)-1:0]),
                  delay: actions[next_action].value_a});
          end
          default: run_idle_action(actions[next_action]);
        endcase
      end
      next_action++;
    end

    // DUMPS IN A RANDOM ORDER
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (chans[ch] != null && chans[ch].active) order.push_back(ch);
    end
    for (int n = order.size() - 1; n > 0; n--) begin
      slot = int'($urandom % (n + 1));
      swap = order[n];
      order[n] = order[slot];
      order[slot] = swap;
    end
    pushed = 0;
    popped = 0;
    reports = 0;
    closed = 0;
    updates = 0;
    forwards = 0;
    expected_forwards = 0;
    round_updates.delete();
    first_valid_cycle = -1;
    last_output_cycle = -1;
    foreach (order[n]) begin
      chan = chans[order[n]];
      dump = chan.next_dump();
      $fwrite(log_fd, "J %0d %0d %0d %.9e %.9e\n", chan.ch, dump.epoch, chan.count - 1,
              chan.code_error, chan.carrier_error);
      dump.flags = dump.flags | dump_flags_t'(flag_or[chan.ch]);
      // Full-scale accumulators reach the saturating and normalizing paths.
      if (raw[chan.ch]) begin
        for (int tap = 0; tap < NUM_TAPS; tap++) begin
          dump.acc[tap].i = ACC_W'($urandom);
          dump.acc[tap].q = ACC_W'($urandom);
        end
      end
      if (drop[chan.ch]) chan.lost_pending = 1'b1;
      else begin
        queue.push_back(dump);
        pushed++;
      end
    end

    // WAIT FOR EVERY OUTPUT OF THE ROUND
    start_cycle = cycle;
    idle_cycles = 0;
    progress = -1;
    while (!(popped == pushed && reports == popped && updates >= closed &&
             forwards == expected_forwards && mid_loops.size() == 0 &&
             mid_edges.size() == 0)) begin
      step();
      if (popped + reports + updates + forwards != progress) begin
        progress = popped + reports + updates + forwards;
        idle_cycles = 0;
      end else if (++idle_cycles > WATCHDOG_CYCLES) begin
        check(1'b0, $sformatf(
              "round %0d stalled: %0d pushed, %0d taken, %0d reports, %0d of %0d updates, %0d of %0d forwarded",
              round,
              pushed,
              popped,
              reports,
              updates,
              closed,
              forwards,
              expected_forwards
              ));
        finish_run();
      end
    end
    check(reports == popped && updates == closed, $sformatf(
          "round %0d: %0d dumps, %0d reports, %0d closed, %0d updates",
          round,
          popped,
          reports,
          closed,
          updates
          ));

    // THROUGHPUT
    if (burst && pushed > 0) begin
      burst_rounds++;
      if (last_output_cycle - first_valid_cycle + 1 > burst_worst)
        burst_worst = last_output_cycle - first_valid_cycle + 1;
      $fwrite(log_fd, "T %0d %0d %0d\n", round, pushed, last_output_cycle - first_valid_cycle + 1);
      if (pushed == NUM_CHANNELS)
        check(last_output_cycle - first_valid_cycle + 1 <= BURST_BUDGET, $sformatf(
              "round %0d: %0d dumps took %0d cycles, budget %0d",
              round,
              pushed,
              last_output_cycle - first_valid_cycle + 1,
              BURST_BUDGET
              ));
    end

    // UPDATES REACH THE CHANNELS THROUGH THE ARBITER'S TAG CHECK
    foreach (round_updates[n]) begin
      chan = chans[round_updates[n].ch];
      if (chan != null && chan.active && chan.tag == round_updates[n].tag)
        chan.take_update(round_updates[n].upd.epoch, round_updates[n].upd.carr_rate,
                         round_updates[n].upd.code_rate);
    end

    if (lock_log) begin
      idle_step();
      $fwrite(log_fd, "K %0d %0h\n", cycle, lock);
    end
  endtask

  task automatic finish_run();
    int clamped;
    clamped = 0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) if (chans[ch] != null) clamped += chans[ch].clamped;
    check(clamped == 0, $sformatf("%0d epochs ran at a clamped code rate", clamped));
    check(assert_failures == 0, $sformatf("%0d handshake assertions failed", assert_failures));
    if (burst_rounds > 0)
      $display(
          "tb: %0d burst rounds, worst %0d cycles (budget %0d for %0d dumps)",
          burst_rounds,
          burst_worst,
          BURST_BUDGET,
          NUM_CHANNELS
      );
    $fwrite(log_fd, "END %0d %0d\n", passed, failed);
    $fclose(log_fd);
    $display("tb: %0d checks passed, %0d failed", passed, failed);
    $finish;
  endtask

  // MAIN
  initial begin
    string case_path;
    string log_path;
    int next_action;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "missing +case=");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "missing +log=");
    read_case(case_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
    $fwrite(log_fd, "H %0d %0d %0d %0d %0d %0d\n", $bits(dump_t), $bits(tlp_cmd_t),
            $bits(loop_rep_t), $bits(loop_cfg_t), $bits(loop_prof_t), $bits(lock_entry_t));

    passed = 0;
    failed = 0;
    burst_rounds = 0;
    burst_worst = 0;
    assert_failures = 0;
    rec_popped_last = 1'b0;
    idle_inputs();
    dq_valid = 1'b0;
    dq_dump = '0;
    rec_pop = 1'b0;
    upd_ready = 1'b1;
    corr_en = '0;
    snoop_ch = '0;
    snoop_carr_rate = '0;
    snoop_code_rate = '0;
    snoop_band = BAND_L1;
    loop_ch = '0;
    loop_cfg = '0;
    edge_in = '0;
    prof_idx = '0;
    prof = '0;
    aid_l1 = AID_L1_RESET;
    aid_l5 = AID_L5_RESET;
    logged_aid_l1 = AID_L1_RESET;
    logged_aid_l5 = AID_L5_RESET;
    logged_corr_en = '0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    repeat (2) idle_step();

    next_action = 0;
    for (int round = 0; round < num_rounds; round++) run_round(round, next_action);
    repeat (16) idle_step();
    check(!rep_valid && !upd_valid && !rec_valid, "outputs idle after the last round");
    finish_run();
  end

  // ASSERTIONS
  // An offered update or forwarded dump stays, unchanged, until it is taken.
  property p_upd_held;
    @(posedge i_clk) disable iff (!i_rst_n) upd_valid && !upd_ready |=> upd_valid && $stable(
        upd
    );
  endproperty

  property p_rec_held;
    @(posedge i_clk) disable iff (!i_rst_n) rec_valid && !rec_pop |=> rec_valid && $stable(
        rec_dump
    );
  endproperty

  a_upd_held :
  assert property (p_upd_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: update withdrawn or changed before it was taken", cycle);
  end

  a_rec_held :
  assert property (p_rec_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: forwarded dump withdrawn or changed before it was taken", cycle);
  end

endmodule
