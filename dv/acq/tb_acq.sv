// Acquisition testbench that plays a word stream and a job program and logs what comes out.
module tb_acq;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;

  localparam int WORD_MAX = 1 << 22;
  localparam int HEX_W = 512;
  localparam int RESET_CYCLES = 8;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // DUT PORTS
  logic word_valid;
  logic [IDX_W-1:0] word_idx;
  band_smp_t word_smp;
  logic word_gap;
  logic word_lost;
  acq_cfg_t cfg;
  logic [AID_W-1:0] aid_l1;
  logic push;
  acq_job_t push_job;
  chan_gen_t [NUM_CHANNELS-1:0] ch_state;
  logic req_valid;
  acq_req_t req;
  logic clear_valid;
  logic [CH_W-1:0] clear_ch;
  logic cram_rd;
  logic [CODE_AW-1:0] cram_addr;
  logic cram_ready;
  logic cram_valid;
  logic [CODE_DW-1:0] cram_data;
  logic arm_valid;
  seq_cmd_t arm;
  logic arm_ready;
  logic rec_valid;
  acq_rec_t rec;
  logic rec_pop;
  acq_rec_t last_rec;
  acq_status_t status;
  logic done_pulse;
  logic full_pulse;

  sgn_acq dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_word_valid(word_valid),
      .i_word_idx(word_idx),
      .i_word_smp(word_smp),
      .i_word_gap(word_gap),
      .i_word_lost(word_lost),
      .i_cfg(cfg),
      .i_aid_l1(aid_l1),
      .i_push(push),
      .i_push_job(push_job),
      .i_ch_state(ch_state),
      .i_req_valid(req_valid),
      .i_req(req),
      .i_clear_valid(clear_valid),
      .i_clear_ch(clear_ch),
      .o_cram_rd(cram_rd),
      .o_cram_addr(cram_addr),
      .i_cram_ready(cram_ready),
      .i_cram_valid(cram_valid),
      .i_cram_data(cram_data),
      .o_arm_valid(arm_valid),
      .o_arm(arm),
      .i_arm_ready(arm_ready),
      .o_rec_valid(rec_valid),
      .o_rec(rec),
      .i_rec_pop(rec_pop),
      .o_last_rec(last_rec),
      .o_status(status),
      .o_done_pulse(done_pulse),
      .o_full_pulse(full_pulse)
  );

  // STIMULUS
  logic [31:0] word_mem[WORD_MAX];
  logic [CODE_DW-1:0] code_mem[CODE_DEPTH];
  int num_words;
  int prog_fd;
  int log_fd;
  int cycle;
  int errors;

  // Ready chances in percent, pop delays in cycles
  int cram_ready_pct;
  int arm_ready_pct;
  int pop_delay_min;
  int pop_delay_max;
  int max_cycles;

  // TESTBENCH STATE
  bit stream_on;
  int word_pos;
  int idle_left;
  bit gap_pending;
  bit lost_pending;
  int gap_skip;
  int wait_cycles;
  int wait_words;
  int wait_recs;
  bit finished;
  bit cram_taken;
  logic [CODE_AW-1:0] cram_taken_addr;
  bit arm_held;
  seq_cmd_t arm_last;
  int presented;
  bit rec_seen;
  int rec_present_cycle;
  int pop_wait;
  acq_rec_t rec_first;
  acq_status_t status_last;

  function automatic void error(input string what);
    errors++;
    $fwrite(log_fd, "ERR %0d %s\n", cycle, what);
    $display("ERR cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit chance(input int percent);
    return ($urandom % 100) < percent;
  endfunction

  // Every hex token is read as a string and converted into a local, because
  // the simulator loses a wide $fscanf %h conversion into a struct member.
  function automatic logic [HEX_W-1:0] read_hex(input string what);
    string token;
    logic [HEX_W-1:0] value;
    if ($fscanf(prog_fd, "%s", token) != 1) $fatal(1, "program ends before %s", what);
    if (token.len() == 0 || token.len() > HEX_W / 4) $fatal(1, "bad hex token for %s", what);
    value = '0;
    if ($sscanf(token, "%h", value) != 1) $fatal(1, "bad hex token %s for %s", token, what);
    return value;
  endfunction

  function automatic int read_int(input string what);
    int value;
    if ($fscanf(prog_fd, "%d", value) != 1) $fatal(1, "program ends before %s", what);
    return value;
  endfunction

  function automatic void check_width(input string what, input int width);
    int value;
    value = read_int(what);
    if (value != width)
      $fatal(1, "program packs %s in %0d bits, the package has %0d", what, value, width);
  endfunction

  // WORD STREAM
  // An entry holds I in 4:0, Q in 9:5, the gap flag in 10, the time-lost
  // flag in 11, the idle cycles before the word in 15:12 and the index
  // advance beyond one in 31:16. The program can turn the next word into a
  // gap word.
  task automatic drive_word();
    logic [31:0] entry;
    word_valid = 1'b0;
    word_gap   = 1'($urandom);
    word_lost  = 1'($urandom);
    word_smp   = band_smp_t'($urandom);
    if (!stream_on || word_pos >= num_words) return;
    entry = word_mem[word_pos];
    if (idle_left < 0) idle_left = int'(entry[15:12]);
    if (idle_left > 0) begin
      idle_left--;
      return;
    end
    if (gap_pending) begin
      entry[10] = 1'b1;
      entry[11] = lost_pending;
      entry[31:16] = 16'(gap_skip);
      gap_pending = 1'b0;
    end
    if (word_pos > 0) word_idx = word_idx + IDX_W'(1) + IDX_W'(entry[31:16]);
    word_valid = 1'b1;
    word_smp.i = entry[4:0];
    word_smp.q = entry[9:5];
    word_smp.blank = 1'b0;
    word_gap = entry[10];
    word_lost = entry[11];
    if (word_pos == 0) $fwrite(log_fd, "WS %0d %0d\n", cycle, word_idx);
    if (entry[10])
      $fwrite(log_fd, "WG %0d %0d %0d %0d\n", word_pos, cycle, entry[31:16], entry[11]);
    word_pos++;
    idle_left = -1;
    if (word_pos == num_words) $fwrite(log_fd, "WE %0d %0d\n", word_pos, cycle);
  endtask

  // PROGRAM
  task automatic run_program();
    string cmd;
    string label;
    int ch;
    push = 1'b0;
    req_valid = 1'b0;
    clear_valid = 1'b0;
    push_job = acq_job_t'({$urandom, $urandom, $urandom});
    req = acq_req_t'({$urandom, $urandom, $urandom});
    clear_ch = CH_W'($urandom);
    if (wait_cycles > 0) begin
      wait_cycles--;
      if (wait_cycles > 0) return;
    end
    if (word_pos < wait_words && word_pos < num_words) return;
    if (presented < wait_recs) return;
    wait_words = 0;
    wait_recs  = 0;
    while (!finished) begin
      if ($fscanf(prog_fd, "%s", cmd) != 1) $fatal(1, "program ends without end");
      case (cmd)
        "cfg": begin
          cfg = acq_cfg_t'(read_hex("cfg"));
          $fwrite(log_fd, "CFG %0d %0h\n", cycle, cfg);
        end
        "aid":   aid_l1 = AID_W'(read_hex("aid"));
        "tag": begin
          ch = read_int("channel");
          ch_state[ch].tag = TAG_W'(read_int("tag"));
          ch_state[ch].run = 1'(read_int("run"));
          $fwrite(log_fd, "TAG %0d %0d %0d %0d\n", cycle, ch, ch_state[ch].tag, ch_state[ch].run);
        end
        "ports": begin
          cram_ready_pct = read_int("code RAM ready percent");
          arm_ready_pct  = read_int("arm ready percent");
          pop_delay_min  = read_int("shortest pop delay");
          pop_delay_max  = read_int("longest pop delay");
        end
        "stream": begin
          stream_on = 1'b1;
          idle_left = -1;
          $fwrite(log_fd, "WON %0d %0d\n", cycle, word_pos);
        end
        "halt": begin
          stream_on = 1'b0;
          $fwrite(log_fd, "WOFF %0d %0d\n", cycle, word_pos);
        end
        "gap", "lost": begin
          gap_pending = 1'b1;
          lost_pending = cmd == "lost";
          gap_skip = read_int("index advance");
        end
        "push": begin
          push = 1'b1;
          push_job = acq_job_t'(read_hex("job"));
          $fwrite(log_fd, "PUSH %0d %0d\n", cycle, push_job.id);
        end
        "req": begin
          req_valid = 1'b1;
          req = acq_req_t'(read_hex("request"));
          $fwrite(log_fd, "REQ %0d %0d %0d %0d\n", cycle, req.ch, req.tag, req.job.id);
        end
        "clear": begin
          clear_valid = 1'b1;
          clear_ch = CH_W'(read_int("channel"));
          $fwrite(log_fd, "CLR %0d %0d\n", cycle, clear_ch);
        end
        "snap": begin
          if ($fscanf(prog_fd, "%s", label) != 1) $fatal(1, "snap without a label");
          $fwrite(log_fd, "SNAP %0d %s %0h\n", cycle, label, status);
        end
        "tick": begin
          wait_cycles = read_int("cycles");
          if (wait_cycles > 0) return;
        end
        "waitw": begin
          wait_words = read_int("words");
          if (word_pos < wait_words && word_pos < num_words) return;
        end
        "waitrec": begin
          wait_recs = read_int("records");
          if (presented < wait_recs) return;
        end
        "end":   finished = 1'b1;
        default: $fatal(1, "unknown program command %s", cmd);
      endcase
    end
  endtask

  // CODE RAM

  task automatic drive_cram();
    cram_valid = cram_taken;
    cram_data = cram_taken ? code_mem[cram_taken_addr] : {$urandom, $urandom};
    cram_ready = chance(cram_ready_pct);
    cram_taken = cram_rd && cram_ready;
    cram_taken_addr = cram_addr;
  endtask

  // ARM PORT

  task automatic drive_arm();
    if (arm_held && !(arm_valid && arm == arm_last))
      error("arm command changed before it was taken");
    arm_ready = chance(arm_ready_pct);
    if (arm_valid && arm_ready) $fwrite(log_fd, "ARM %0d %0h\n", cycle, arm);
    arm_held = arm_valid && !arm_ready;
    arm_last = arm;
  endtask

  // RECORD PORT

  task automatic log_record(input string kind, input acq_rec_t value);
    $fwrite(log_fd, "%s %0h", kind, value.hdr);
    for (int w = 1; w < ACQ_REC_UNITS * REC_UNIT_BEATS; w++) $fwrite(log_fd, " %0h", value.body[w]);
    $fwrite(log_fd, "\n");
  endtask

  task automatic drive_rec();
    rec_pop = 1'b0;
    if (!rec_valid) begin
      if (rec_seen) error("record valid fell without a pop");
      rec_seen = 1'b0;
      return;
    end
    if (!rec_seen) begin
      rec_seen = 1'b1;
      rec_present_cycle = cycle;
      rec_first = rec;
      pop_wait = pop_delay_min + int'($urandom % (pop_delay_max - pop_delay_min + 1));
      presented++;
    end else if (rec != rec_first) begin
      error("record changed before it was popped");
    end
    if (pop_wait > 0) begin
      pop_wait--;
      return;
    end
    rec_pop  = 1'b1;
    rec_seen = 1'b0;
    $fwrite(log_fd, "REC %0d %0d\n", rec_present_cycle, cycle);
    log_record("RW", rec);
    log_record("LW", last_rec);
  endtask

  // MONITORS

  task automatic observe();
    if ($isunknown({arm_valid, rec_valid, cram_rd, done_pulse, full_pulse}))
      error("a valid, request or pulse output is unknown");
    if (arm_valid && $isunknown(arm)) error("arm command has unknown bits");
    if (rec_valid && $isunknown(rec)) error("record has unknown bits");
    if ($isunknown(status)) error("status has unknown bits");
    if (status != status_last || cycle == 0) $fwrite(log_fd, "ST %0d %0h\n", cycle, status);
    status_last = status;
    if (done_pulse) $fwrite(log_fd, "DONE %0d\n", cycle);
    if (full_pulse) $fwrite(log_fd, "FULL %0d\n", cycle);
    if (dut.u_accum.o_scan_valid)
      $fwrite(
          log_fd,
          "S %0d %0d %0d %0d %0d %0d\n",
          cycle,
          dut.u_accum.o_scan_bin,
          dut.u_accum.o_scan_lag,
          dut.u_accum.o_scan_value,
          dut.u_accum.o_scan_first,
          dut.u_accum.o_scan_last
      );
  endtask

  // MAIN LOOP
  initial begin
    string prog_path;
    string log_path;
    string words_path;
    string cram_path;
    logic [IDX_W-1:0] idx0;
    if (!$value$plusargs("prog=%s", prog_path)) $fatal(1, "+prog= is required");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log= is required");
    if (!$value$plusargs("words=%s", words_path)) $fatal(1, "+words= is required");
    if (!$value$plusargs("cram=%s", cram_path)) $fatal(1, "+cram= is required");
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 10_000_000;
    prog_fd = $fopen(prog_path, "r");
    if (prog_fd == 0) $fatal(1, "cannot open %s", prog_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);

    check_width("acq_job_t", $bits(acq_job_t));
    check_width("acq_req_t", $bits(acq_req_t));
    check_width("acq_cfg_t", $bits(acq_cfg_t));
    check_width("seq_cmd_t", $bits(seq_cmd_t));
    check_width("acq_status_t", $bits(acq_status_t));
    num_words = read_int("word count");
    if (num_words > WORD_MAX) $fatal(1, "%0d words, the testbench holds %0d", num_words, WORD_MAX);
    idx0 = IDX_W'(read_hex("first index"));
    for (int n = 0; n < CODE_DEPTH; n++) code_mem[n] = {$urandom, $urandom};
    $readmemh(words_path, word_mem, 0, num_words - 1);
    $readmemh(cram_path, code_mem);

    // RESET
    errors = 0;
    cycle = -RESET_CYCLES;
    i_rst_n = 1'b0;
    cfg = '0;
    aid_l1 = AID_L1_RESET;
    ch_state = '0;
    cram_ready_pct = 100;
    arm_ready_pct = 100;
    pop_delay_min = 0;
    pop_delay_max = 0;
    stream_on = 1'b0;
    word_pos = 0;
    idle_left = -1;
    gap_pending = 1'b0;
    lost_pending = 1'b0;
    gap_skip = 0;
    word_idx = idx0;
    wait_cycles = 0;
    wait_words = 0;
    wait_recs = 0;
    finished = 1'b0;
    presented = 0;
    rec_seen = 1'b0;
    arm_held = 1'b0;
    cram_taken = 1'b0;
    rec_pop = 1'b0;
    arm_ready = 1'b0;
    cram_ready = 1'b0;
    cram_valid = 1'b0;
    cram_data = '0;
    push = 1'b0;
    req_valid = 1'b0;
    clear_valid = 1'b0;
    push_job = '0;
    req = '0;
    clear_ch = '0;
    word_valid = 1'b0;
    word_gap = 1'b0;
    word_lost = 1'b0;
    word_smp = '0;
    status_last = '0;

    while (!finished) begin
      @(negedge i_clk);
      if (cycle >= 0) begin
        i_rst_n = 1'b1;
        observe();
        drive_cram();
        drive_arm();
        drive_rec();
        drive_word();
        run_program();
      end
      if (cycle >= max_cycles) begin
        $fwrite(log_fd, "ERR %0d watchdog: the program did not end within %0d cycles\n", cycle,
                max_cycles);
        $fclose(log_fd);
        $fatal(1, "watchdog at cycle %0d", cycle);
      end
      cycle++;
    end

    // DRAIN
    repeat (8) begin
      @(negedge i_clk);
      observe();
      drive_cram();
      drive_arm();
      drive_rec();
      push = 1'b0;
      req_valid = 1'b0;
      clear_valid = 1'b0;
      word_valid = 1'b0;
      cycle++;
    end
    $fwrite(log_fd, "END %0d %0d\n", cycle, errors);
    $fclose(log_fd);
    $display("tb_acq: %0d cycles, %0d protocol errors", cycle, errors);
    $finish;
  end

endmodule
