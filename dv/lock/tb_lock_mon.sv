// Lock monitor testbench: replays a case file of reports and settings and logs every output for the model.
module tb_lock_mon;
  import sgn_pkg::*;
  import sgn_lock_pkg::*;

  localparam int WIDE_W = 512;
  localparam int MIN_GAP = 80;  // reports are at least 80 cycles apart
  localparam int PEEK_TIMEOUT = 2000;
  localparam int DRAIN_CYCLES = 30000;
  localparam int RANDOM_PEEK_DELAY = 8;  // cycles into a report gap before a random peek

  // Command kinds of the case file.
  typedef enum int {
    CMD_REP,
    CMD_WAIT,
    CMD_CFG,
    CMD_PROF,
    CMD_XC,
    CMD_SCFG,
    CMD_SARM,
    CMD_SUPD,
    CMD_MODE,
    CMD_STALL,
    CMD_STALL_BG,
    CMD_LIMIT,
    CMD_HOLD,
    CMD_RELEASE,
    CMD_PEEK,
    CMD_READY,
    CMD_LOOP
  } cmd_e;

  typedef struct {
    cmd_e kind;
    int value_a;
    int value_b;
    int value_c;
    int value_d;
    logic [WIDE_W-1:0] wide;
  } command_t;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // DUT PORTS
  logic rep_valid;
  loop_rep_t rep;
  logic cfg_we;
  logic [CH_W-1:0] cfg_ch;
  lock_cfg_t cfg;
  logic prof_we;
  logic [LPROF_W-1:0] prof_idx;
  lock_prof_t prof;
  xc_cfg_t xc_cfg;
  logic [2*XC_ENTRIES-1:0] xc_clear;  // bit band * 8 + entry
  logic stall;
  logic [31:0] stall_limit;
  logic loop_we;
  logic [CH_W-1:0] loop_ch;
  logic snoop_cfg;
  logic snoop_arm;
  logic snoop_upd;
  logic [CH_W-1:0] snoop_ch;
  band_e snoop_band;
  logic [SEC_W-1:0] snoop_sec_len_m1;
  logic [SEC_LEN-1:0] snoop_sec_code;
  logic signed [RATE_W-1:0] snoop_carr_rate;
  logic [EPOCH_W-1:0] snoop_arm_epoch;
  logic [SEC_W-1:0] snoop_arm_sec;
  lock_entry_t [NUM_CHANNELS-1:0] mode;
  lock_entry_t [NUM_CHANNELS-1:0] lock;
  logic edge_valid;
  lock_edge_t edge_out;
  logic act_valid;
  lock_act_t act;
  logic act_ready;
  logic [NUM_CHANNELS-1:0] stall_loss;
  logic peek_valid;
  logic [CH_W-1:0] peek_ch;
  logic peek_ready;
  logic peek_out_valid;
  lock_peek_t peek;
  logic [LOCK_DROP_W-1:0] drop_count;

  sgn_lock_mon dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rep_valid       (rep_valid),
      .i_rep             (rep),
      .i_cfg_we          (cfg_we),
      .i_cfg_ch          (cfg_ch),
      .i_cfg             (cfg),
      .i_prof_we         (prof_we),
      .i_prof_idx        (prof_idx),
      .i_prof            (prof),
      .i_xc_cfg          (xc_cfg),
      .i_xc_clear        (xc_clear),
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
      .i_peek_valid      (peek_valid),
      .i_peek_ch         (peek_ch),
      .o_peek_ready      (peek_ready),
      .o_peek_valid      (peek_out_valid),
      .o_peek            (peek),
      .o_drop_count      (drop_count)
  );

  // CASE
  string case_name;
  command_t commands[$];
  int quiet_cycles;
  int ready_percent;
  int peek_rate;  // random peeks per 1,000 gap cycles

  // RUN STATE
  int cycle;
  int last_rep_cycle;
  logic act_hold;
  logic in_gap;
  int gap_start;
  logic stall_main;
  logic stall_bg;
  int stall_bg_left;
  logic running;

  // PEEK STATE
  logic peek_busy;
  logic peek_strict_req;
  logic [CH_W-1:0] peek_strict_ch;
  logic peek_strict;
  logic peek_taken;
  int peek_take_cycle;
  int peek_latency;
  int peek_answers;

  // LOG STATE
  lock_entry_t [NUM_CHANNELS-1:0] lock_seen;
  lock_entry_t [NUM_CHANNELS-1:0] mode_seen;
  xc_cfg_t xc_seen;
  logic stall_seen;
  logic [31:0] limit_seen;
  logic [LOCK_DROP_W-1:0] drop_seen;
  logic act_hold_seen;

  // CHECKS AND LOG
  int passed;
  int failed;
  int log_fd;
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
    string line;
    string kind;
    string name;
    int value;
    command_t command;
    logic [WIDE_W-1:0] wide;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    quiet_cycles  = 20000;
    ready_percent = 100;
    peek_rate     = 0;
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", kind) != 1) continue;
      command = '{kind: CMD_WAIT, value_a: 0, value_b: 0, value_c: 0, value_d: 0, wide: '0};
      if (kind == "case") begin
        void'($sscanf(line, "%s %s", kind, case_name));
        continue;
      end else if (kind == "option") begin
        if ($sscanf(line, "%s %s %d", kind, name, value) != 3) $fatal(1, "bad option: %s", line);
        if (name == "quiet") quiet_cycles = value;
        else if (name == "ready_pct") ready_percent = value;
        else if (name == "peek_rate") peek_rate = value;
        else $fatal(1, "unknown option %s", name);
        continue;
      end else if (kind == "expect" || kind == "#") begin
        continue;
      end else if (kind == "rep") begin
        command.kind = CMD_REP;
        if ($sscanf(line, "%s %d %h", kind, command.value_a, wide) != 3)
          $fatal(1, "bad rep line: %s", line);
        command.wide = wide;
      end else if (kind == "wait") begin
        command.kind = CMD_WAIT;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad wait: %s", line);
      end else if (kind == "cfg") begin
        command.kind = CMD_CFG;
        if ($sscanf(line, "%s %d %h", kind, command.value_a, wide) != 3)
          $fatal(1, "bad cfg line: %s", line);
        command.wide = wide;
      end else if (kind == "prof") begin
        command.kind = CMD_PROF;
        if ($sscanf(line, "%s %d %h", kind, command.value_a, wide) != 3)
          $fatal(1, "bad prof line: %s", line);
        command.wide = wide;
      end else if (kind == "xc") begin
        command.kind = CMD_XC;
        if ($sscanf(line, "%s %h %h", kind, wide, command.value_b) != 3)
          $fatal(1, "bad xc line: %s", line);
        command.wide = wide;
      end else if (kind == "scfg") begin
        command.kind = CMD_SCFG;
        if ($sscanf(
                line,
                "%s %d %d %d %h",
                kind,
                command.value_a,
                command.value_b,
                command.value_c,
                wide
            ) != 5)
          $fatal(1, "bad scfg line: %s", line);
        command.wide = wide;
      end else if (kind == "sarm") begin
        command.kind = CMD_SARM;
        if ($sscanf(
                line,
                "%s %d %h %d %d",
                kind,
                command.value_a,
                command.value_b,
                command.value_c,
                command.value_d
            ) != 5)
          $fatal(1, "bad sarm line: %s", line);
      end else if (kind == "supd") begin
        command.kind = CMD_SUPD;
        if ($sscanf(line, "%s %d %h", kind, command.value_a, command.value_b) != 3)
          $fatal(1, "bad supd line: %s", line);
      end else if (kind == "mode") begin
        command.kind = CMD_MODE;
        if ($sscanf(line, "%s %d %h", kind, command.value_a, wide) != 3)
          $fatal(1, "bad mode line: %s", line);
        command.wide = wide;
      end else if (kind == "stall") begin
        command.kind = CMD_STALL;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad stall: %s", line);
      end else if (kind == "stall_bg") begin
        command.kind = CMD_STALL_BG;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad stall_bg: %s", line);
      end else if (kind == "limit") begin
        command.kind = CMD_LIMIT;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad limit: %s", line);
      end else if (kind == "hold") begin
        command.kind = CMD_HOLD;
      end else if (kind == "release") begin
        command.kind = CMD_RELEASE;
      end else if (kind == "peek") begin
        command.kind = CMD_PEEK;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad peek: %s", line);
      end else if (kind == "loop") begin
        command.kind = CMD_LOOP;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad loop: %s", line);
      end else if (kind == "ready") begin
        command.kind = CMD_READY;
        if ($sscanf(line, "%s %d", kind, command.value_a) != 2) $fatal(1, "bad ready: %s", line);
      end else begin
        $fatal(1, "unknown case line: %s", line);
      end
      commands.push_back(command);
    end
    $fclose(fd);
    if (commands.size() == 0) $fatal(1, "case %s has no commands", path);
  endtask

  // DRIVERS
  // Inputs change at the falling edge, so the design and the monitor both
  // see them settled at the rising edge.
  task automatic clear_pulses();
    rep_valid = 1'b0;
    cfg_we    = 1'b0;
    prof_we   = 1'b0;
    xc_clear  = '0;
    snoop_cfg = 1'b0;
    snoop_arm = 1'b0;
    snoop_upd = 1'b0;
    loop_we   = 1'b0;
  endtask

  task automatic step();
    @(negedge i_clk);
    clear_pulses();
  endtask

  // Sequencer backpressure and the background stall.
  always @(negedge i_clk) begin
    if (running) begin
      act_ready <= !act_hold && (($urandom % 100) < ready_percent);
      stall_bg  <= stall_bg_left > 0;
      if (stall_bg_left > 0) stall_bg_left <= stall_bg_left - 1;
    end
  end

  assign stall = stall_main || stall_bg;

  // Peek requests: strict ones from the case, random ones inside report gaps.
  always @(negedge i_clk) begin
    if (running) begin
      if (peek_valid && peek_taken) begin
        peek_valid <= 1'b0;
        peek_ch    <= CH_W'($urandom);
      end
      if (!peek_busy) begin
        if (peek_strict_req) begin
          peek_busy <= 1'b1;
          peek_valid <= 1'b1;
          peek_ch <= peek_strict_ch;
          peek_strict <= 1'b1;
          peek_taken <= 1'b0;
          peek_strict_req <= 1'b0;
        end else if (peek_rate > 0 && in_gap && cycle - gap_start >= RANDOM_PEEK_DELAY &&
                     ($urandom % 1000) < peek_rate) begin
          peek_busy <= 1'b1;
          peek_valid <= 1'b1;
          peek_ch <= CH_W'($urandom % NUM_CHANNELS);
          peek_strict <= 1'b0;
          peek_taken <= 1'b0;
        end
      end
    end
  end

  // MONITOR
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Inputs
      if (rep_valid) $fwrite(log_fd, "R %0d %0h\n", cycle, rep);
      if (cfg_we) $fwrite(log_fd, "C %0d %0d %0h\n", cycle, cfg_ch, cfg);
      if (prof_we) $fwrite(log_fd, "F %0d %0d %0h\n", cycle, prof_idx, prof);
      if (xc_cfg != xc_seen) begin
        $fwrite(log_fd, "X %0d %0h\n", cycle, xc_cfg);
        xc_seen = xc_cfg;
      end
      if (xc_clear != '0) $fwrite(log_fd, "Y %0d %0h\n", cycle, xc_clear);
      if (snoop_cfg)
        $fwrite(
            log_fd,
            "SC %0d %0d %0d %0d %0h\n",
            cycle,
            snoop_ch,
            snoop_band,
            snoop_sec_len_m1,
            snoop_sec_code
        );
      if (snoop_arm)
        $fwrite(
            log_fd,
            "SA %0d %0d %0h %0d %0d\n",
            cycle,
            snoop_ch,
            snoop_carr_rate,
            snoop_arm_epoch,
            snoop_arm_sec
        );
      if (snoop_upd) $fwrite(log_fd, "SU %0d %0d %0h\n", cycle, snoop_ch, snoop_carr_rate);
      if (loop_we) $fwrite(log_fd, "L %0d %0d\n", cycle, loop_ch);
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (mode[ch] != mode_seen[ch]) begin
          $fwrite(log_fd, "M %0d %0d %0h\n", cycle, ch, mode[ch]);
          mode_seen[ch] = mode[ch];
        end
      end
      if (stall !== stall_seen) begin
        $fwrite(log_fd, "T %0d %0d\n", cycle, stall);
        stall_seen = stall;
      end
      if (stall_limit != limit_seen) begin
        $fwrite(log_fd, "TL %0d %0d\n", cycle, stall_limit);
        limit_seen = stall_limit;
      end
      if (act_hold != act_hold_seen) begin
        $fwrite(log_fd, "RH %0d %0d\n", cycle, act_hold);
        act_hold_seen = act_hold;
      end

      // Outputs
      if ($isunknown(
              {act_valid, edge_valid, peek_out_valid, peek_ready, stall_loss, drop_count, lock}
          ))
        check(1'b0, "an output is unknown");
      if (act_valid && act_ready) $fwrite(log_fd, "A %0d %0h\n", cycle, act);
      if (edge_valid) $fwrite(log_fd, "E %0d %0h\n", cycle, edge_out);
      if (stall_loss != '0) $fwrite(log_fd, "Z %0d %0h\n", cycle, stall_loss);
      if (drop_count != drop_seen) begin
        $fwrite(log_fd, "D %0d %0d\n", cycle, drop_count);
        drop_seen = drop_count;
      end
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        if (lock[ch] != lock_seen[ch]) begin
          $fwrite(log_fd, "G %0d %0d %0h\n", cycle, ch, lock[ch]);
          lock_seen[ch] = lock[ch];
        end
      end

      // Peek handshake
      if (peek_valid && peek_ready && !peek_taken) begin
        $fwrite(log_fd, "PQ %0d %0d %0d\n", cycle, peek_ch, peek_strict);
        peek_taken = 1'b1;
        peek_take_cycle = cycle;
      end
      if (peek_out_valid) begin
        $fwrite(log_fd, "PA %0d %0h\n", cycle, peek);
        if (!peek_busy || !peek_taken) check(1'b0, "peek answer without a request");
        else begin
          if (peek_latency < 0) peek_latency = cycle - peek_take_cycle;
          check(cycle - peek_take_cycle == peek_latency, $sformatf(
                "peek answered %0d cycles after the request, earlier answers took %0d",
                cycle - peek_take_cycle,
                peek_latency
                ));
        end
        peek_busy  = 1'b0;
        peek_taken = 1'b0;
        peek_answers++;
      end
      if (peek_busy && peek_taken && cycle - peek_take_cycle > PEEK_TIMEOUT) begin
        check(1'b0, "peek request not answered");
        peek_busy  = 1'b0;
        peek_taken = 1'b0;
      end
    end
  end

  // COMMANDS
  task automatic run_command(input command_t command);
    int gap;
    int answers;
    case (command.kind)
      CMD_REP: begin
        gap = (command.value_a > MIN_GAP) ? command.value_a : MIN_GAP;
        in_gap = 1'b1;
        gap_start = cycle;
        while (cycle - last_rep_cycle < gap) step();
        in_gap = 1'b0;
        rep_valid = 1'b1;
        rep = loop_rep_t'(command.wide[$bits(loop_rep_t)-1:0]);
        last_rep_cycle = cycle;
        step();
      end
      CMD_WAIT: repeat (command.value_a) step();
      CMD_CFG: begin
        cfg_we = 1'b1;
        cfg_ch = CH_W'(command.value_a);
        cfg = lock_cfg_t'(command.wide[$bits(lock_cfg_t)-1:0]);
        step();
      end
      CMD_PROF: begin
        prof_we = 1'b1;
        prof_idx = LPROF_W'(command.value_a);
        prof = lock_prof_t'(command.wide[$bits(lock_prof_t)-1:0]);
        step();
      end
      CMD_XC: begin
        xc_cfg   = xc_cfg_t'(command.wide[$bits(xc_cfg_t)-1:0]);
        xc_clear = (2 * XC_ENTRIES)'(command.value_b);
        step();
      end
      CMD_SCFG: begin
        snoop_cfg = 1'b1;
        snoop_ch = CH_W'(command.value_a);
        snoop_band = band_e'(command.value_b[0]);
        snoop_sec_len_m1 = SEC_W'(command.value_c);
        snoop_sec_code = command.wide[SEC_LEN-1:0];
        step();
      end
      CMD_SARM: begin
        snoop_arm = 1'b1;
        snoop_ch = CH_W'(command.value_a);
        snoop_carr_rate = RATE_W'(command.value_b);
        snoop_arm_epoch = EPOCH_W'(command.value_c);
        snoop_arm_sec = SEC_W'(command.value_d);
        step();
      end
      CMD_SUPD: begin
        snoop_upd = 1'b1;
        snoop_ch = CH_W'(command.value_a);
        snoop_carr_rate = RATE_W'(command.value_b);
        step();
      end
      CMD_MODE: begin
        mode[command.value_a] = lock_entry_t'(command.wide[$bits(lock_entry_t)-1:0]);
        step();
      end
      CMD_STALL: begin
        stall_main = 1'b1;
        repeat (command.value_a) step();
        stall_main = 1'b0;
        step();
      end
      CMD_STALL_BG: begin
        stall_bg_left = command.value_a;
        step();
      end
      CMD_LIMIT: begin
        stall_limit = command.value_a;
        step();
      end
      CMD_HOLD: begin
        act_hold = 1'b1;
        step();
      end
      CMD_RELEASE: begin
        act_hold = 1'b0;
        step();
      end
      CMD_PEEK: begin
        while (peek_busy || peek_strict_req) step();
        answers = peek_answers;
        peek_strict_ch = CH_W'(command.value_a);
        peek_strict_req = 1'b1;
        while (peek_answers == answers) step();
      end
      CMD_LOOP: begin
        loop_we = 1'b1;
        loop_ch = CH_W'(command.value_a);
        step();
      end
      CMD_READY: begin
        ready_percent = command.value_a;
        step();
      end
      default:  $fatal(1, "unknown command kind %0d", command.kind);
    endcase
  endtask

  task automatic finish_run();
    check(assert_failures == 0, $sformatf("%0d assertions failed", assert_failures));
    $fwrite(log_fd, "END %0d %0d\n", passed, failed);
    $fclose(log_fd);
    $display("tb: case %s, %0d commands, %0d cycles, %0d checks passed, %0d failed", case_name,
             commands.size(), cycle, passed, failed);
    $finish;
  endtask

  // MAIN
  initial begin
    string case_path;
    string log_path;

    if (!$value$plusargs("case=%s", case_path)) $fatal(1, "missing +case=");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "missing +log=");
    read_case(case_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
    $fwrite(log_fd, "H %0d %0d %0d %0d %0d %0d %0d %0d\n", $bits(loop_rep_t), $bits(lock_cfg_t),
            $bits(lock_prof_t), $bits(xc_cfg_t), $bits(lock_act_t), $bits(lock_edge_t),
            $bits(lock_peek_t), $bits(lock_entry_t));

    passed = 0;
    failed = 0;
    assert_failures = 0;
    running = 1'b0;
    clear_pulses();
    rep = '0;
    cfg_ch = '0;
    cfg = '0;
    prof_idx = '0;
    prof = '0;
    // XC_CTRL and XC_BIT reset values, empty tables.
    xc_cfg = '0;
    xc_cfg.len = 6'd32;
    xc_cfg.hi = 6'd28;
    xc_cfg.lo = 6'd4;
    xc_cfg.windows = 8'd24;
    xc_cfg.bit_samples = 32'd1227600;
    stall_main = 1'b0;
    stall_bg = 1'b0;
    stall_limit = '0;
    loop_ch = '0;
    snoop_ch = '0;
    snoop_band = BAND_L1;
    snoop_sec_len_m1 = '0;
    snoop_sec_code = '0;
    snoop_carr_rate = '0;
    snoop_arm_epoch = '0;
    snoop_arm_sec = '0;
    mode = '0;
    act_ready = 1'b0;
    act_hold = 1'b0;
    peek_valid = 1'b0;
    peek_ch = '0;
    peek_busy = 1'b0;
    peek_strict_req = 1'b0;
    peek_strict = 1'b0;
    peek_taken = 1'b0;
    peek_latency = -1;
    peek_answers = 0;
    in_gap = 1'b0;
    gap_start = 0;
    stall_bg_left = 0;
    lock_seen = '0;
    mode_seen = '0;
    xc_seen = xc_cfg;
    stall_seen = 1'b0;
    limit_seen = '0;
    drop_seen = '0;
    act_hold_seen = 1'b0;
    i_rst_n = 1'b0;
    repeat (4) @(negedge i_clk);
    i_rst_n = 1'b1;
    running = 1'b1;
    last_rep_cycle = -MIN_GAP;
    repeat (4) step();

    foreach (commands[n]) run_command(commands[n]);

    // Let the queues drain with the sequencer always ready.
    ready_percent = 100;
    act_hold = 1'b0;
    repeat (DRAIN_CYCLES) step();
    check(!act_valid, "actions still queued after the drain");
    finish_run();
  end

  // ASSERTIONS
  // An offered action stays, unchanged, until it is taken.
  property p_act_held;
    @(posedge i_clk) disable iff (!i_rst_n) act_valid && !act_ready |=> act_valid && $stable(
        act
    );
  endproperty

  // The stall loss map is a one-cycle pulse.
  property p_stall_loss_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) stall_loss != '0 |=> stall_loss == '0;
  endproperty

  a_act_held :
  assert property (p_act_held)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: action withdrawn or changed before it was taken", cycle);
  end

  a_stall_loss_pulse :
  assert property (p_stall_loss_pulse)
  else begin
    assert_failures++;
    $display("FAIL cycle %0d: stall loss map held for more than one cycle", cycle);
  end

endmodule
