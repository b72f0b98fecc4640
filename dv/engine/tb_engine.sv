// Engine testbench that plays a stimulus file on the slot bus and logs dumps and snapshots.
module tb_engine;
  import sgn_pkg::*;

  localparam int DATA_W = 512;
  localparam int SLOT_CYCLES = BLOCK_LEN;
  localparam int BLOCK_CYCLES = CH_PER_ENGINE * SLOT_CYCLES;
  localparam int CODE_WINDOW = 2 * NUM_ENGINES;

  // CLOCK AND RESET
  logic i_clk;
  logic i_rst_n;

  initial i_clk = 1'b0;
  always #5 i_clk = ~i_clk;

  // DUT PORTS
  logic [ENG_W-1:0] eng_id;
  logic ra_start;
  logic [SLOT_W-1:0] ra_slot;
  blk_desc_t ra_desc;
  logic smp_valid;
  logic [SLOT_W-1:0] smp_slot;
  logic [OFF_W-1:0] smp_off;
  cond_smp_t smp;
  cram_we_t cram_we;
  chan_cfg_t cram_cfg;
  chan_arm_t cram_arm;
  rate_upd_t cram_upd;
  code_ofs_t cram_ofs;
  chan_gen_t cram_gen;
  logic [1:0][CODE_AW-1:0] code_addr;
  logic [CODE_DW-1:0] code_rdata;
  logic dump_valid;
  dump_t dump;
  logic dump_pop;
  logic lost_valid;
  dump_t lost;
  logic snap_valid;
  snap_t snap;

  sgn_corr_engine dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_eng_id(eng_id),
      .i_ra_start(ra_start),
      .i_ra_slot(ra_slot),
      .i_ra_desc(ra_desc),
      .i_smp_valid(smp_valid),
      .i_smp_slot(smp_slot),
      .i_smp_off(smp_off),
      .i_smp(smp),
      .i_cram_we(cram_we),
      .i_cram_cfg(cram_cfg),
      .i_cram_arm(cram_arm),
      .i_cram_upd(cram_upd),
      .i_cram_ofs(cram_ofs),
      .i_cram_gen(cram_gen),
      .o_code_addr(code_addr),
      .i_code_rdata(code_rdata),
      .o_dump_valid(dump_valid),
      .o_dump(dump),
      .i_dump_pop(dump_pop),
      .o_lost_valid(lost_valid),
      .o_lost(lost),
      .o_snap_valid(snap_valid),
      .o_snap(snap)
  );

  // STIMULUS
  int num_blocks;
  int num_writes;
  int num_mem;
  int num_pops;
  int end_cycle;
  int block_cycle[];
  blk_desc_t block_desc[];
  cond_smp_t samples[];
  int write_cycle[];
  int write_group[];
  int write_slot[];
  logic [DATA_W-1:0] write_data[];
  int pop_cycle[];
  int pop_percent[];
  logic [CODE_DW-1:0] code_mem[CODE_DEPTH];

  // CHECK COUNTS
  int cycle;
  int passed;
  int failed;
  int log_fd;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic logic [DATA_W-1:0] noise();
    logic [DATA_W-1:0] value;
    for (int n = 0; n < DATA_W / 32; n++) value[n*32+:32] = $urandom;
    return value;
  endfunction

  // Every hex token is read as a string and converted into a local, because
  // the simulator (5.052) loses a wide $fscanf %h conversion into an array
  // element.
  function automatic logic [DATA_W-1:0] read_hex(input int fd, input string what);
    string token;
    logic [DATA_W-1:0] value;
    if ($fscanf(fd, "%s", token) != 1) $fatal(1, "stimulus ends before %s", what);
    if (token.len() == 0 || token.len() > DATA_W / 4) $fatal(1, "bad hex token for %s", what);
    value = '0;
    if ($sscanf(token, "%h", value) != 1) $fatal(1, "bad hex token %s for %s", token, what);
    return value;
  endfunction

  function automatic int read_int(input int fd, input string what);
    int value;
    if ($fscanf(fd, "%d", value) != 1) $fatal(1, "stimulus ends before %s", what);
    return value;
  endfunction

  // Struct widths the stimulus was packed for, in file order.
  function automatic void check_width(input int fd, input int width, input string what);
    int value;
    value = read_int(fd, what);
    if (value != width)
      $fatal(1, "stimulus packs %s in %0d bits, the package has %0d", what, value, width);
  endfunction

  task automatic read_stimulus(input string path);
    int fd;
    int addr;
    logic [DATA_W-1:0] wide;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    eng_id = ENG_W'(read_int(fd, "engine"));
    num_blocks = read_int(fd, "block count");
    num_writes = read_int(fd, "write count");
    num_mem = read_int(fd, "code word count");
    num_pops = read_int(fd, "pop count");
    end_cycle = read_int(fd, "end cycle");
    check_width(fd, $bits(blk_desc_t), "blk_desc_t");
    check_width(fd, $bits(cond_smp_t), "cond_smp_t");
    check_width(fd, $bits(chan_cfg_t), "chan_cfg_t");
    check_width(fd, $bits(chan_arm_t), "chan_arm_t");
    check_width(fd, $bits(rate_upd_t), "rate_upd_t");
    check_width(fd, $bits(code_ofs_t), "code_ofs_t");
    check_width(fd, $bits(chan_gen_t), "chan_gen_t");

    for (int n = 0; n < CODE_DEPTH; n++) code_mem[n] = {$urandom, $urandom};
    for (int n = 0; n < num_mem; n++) begin
      addr = read_int(fd, "code address");
      wide = read_hex(fd, "code word");
      code_mem[addr] = wide[CODE_DW-1:0];
    end

    block_cycle = new[num_blocks];
    block_desc = new[num_blocks];
    samples = new[num_blocks * BLOCK_LEN];
    for (int b = 0; b < num_blocks; b++) begin
      block_cycle[b] = read_int(fd, "block cycle");
      wide = read_hex(fd, "block descriptor");
      block_desc[b] = blk_desc_t'(wide[$bits(blk_desc_t)-1:0]);
      for (int j = 0; j < BLOCK_LEN; j++) begin
        wide = read_hex(fd, "sample");
        samples[b*BLOCK_LEN+j] = cond_smp_t'(wide[$bits(cond_smp_t)-1:0]);
      end
    end

    write_cycle = new[num_writes];
    write_group = new[num_writes];
    write_slot  = new[num_writes];
    write_data  = new[num_writes];
    for (int w = 0; w < num_writes; w++) begin
      write_cycle[w] = read_int(fd, "write cycle");
      write_group[w] = read_int(fd, "write group");
      write_slot[w]  = read_int(fd, "write slot");
      write_data[w]  = read_hex(fd, "write data");
    end

    pop_cycle   = new[num_pops];
    pop_percent = new[num_pops];
    for (int p = 0; p < num_pops; p++) begin
      pop_cycle[p]   = read_int(fd, "pop cycle");
      pop_percent[p] = read_int(fd, "pop percent");
    end
    $fclose(fd);
  endtask

  // Parsed stimulus, so the checker can compare it with what it generated
  task automatic log_stimulus();
    for (int b = 0; b < num_blocks; b++) begin
      $fwrite(log_fd, "B %0d %0d %0h", b, block_cycle[b], block_desc[b]);
      for (int j = 0; j < BLOCK_LEN; j++) $fwrite(log_fd, " %0h", samples[b*BLOCK_LEN+j]);
      $fwrite(log_fd, "\n");
    end
    for (int w = 0; w < num_writes; w++)
      $fwrite(
          log_fd,
          "W %0d %0d %0d %0d %0h\n",
          w,
          write_cycle[w],
          write_group[w],
          write_slot[w],
          write_data[w]
      );
  endtask

  task automatic log_dump(input string kind, input dump_t entry);
    logic signed [ACC_W-1:0] acc_i;
    logic signed [ACC_W-1:0] acc_q;
    $fwrite(log_fd, "%s %0d %0d %0d %0d %0d %0d %0d", kind, cycle, entry.ch, entry.tag,
            entry.epoch, entry.idx, entry.flag_cnt, entry.flags);
    for (int t = 0; t < NUM_TAPS; t++) begin
      acc_i = entry.acc[t].i;
      acc_q = entry.acc[t].q;
      $fwrite(log_fd, " %0d %0d", acc_i, acc_q);
    end
    $fwrite(log_fd, "\n");
  endtask

  task automatic log_snap(input snap_t entry);
    logic signed [RATE_W-1:0] carr_rate;
    carr_rate = entry.carr_rate;
    $fwrite(log_fd, "S %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, entry.ch,
            entry.tag, entry.running, entry.idx, entry.epoch, entry.chip, entry.code_frac,
            entry.carr_cyc, entry.carr_phase, carr_rate, entry.code_rate, entry.flag_cnt);
  endtask

  // SLOT BUS AND COMMAND PLAYER
  int ra_block;
  int smp_block;
  int write_next;
  int pop_next;
  int percent;
  int pending[CH_PER_ENGINE][$];
  int ra_cycle;
  logic [1:0][CODE_AW-1:0] code_addr_held;
  logic [CODE_AW-1:0] read_addr;
  int read_word;
  bit head_held;
  dump_t head;

  initial begin
    string stim_path;
    string log_path;
    int rel;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "+stim= is required");
    if (!$value$plusargs("log=%s", log_path)) $fatal(1, "+log= is required");
    read_stimulus(stim_path);
    log_fd = $fopen(log_path, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_path);
    log_stimulus();
    passed  = 0;
    failed  = 0;
    cycle   = -1;

    // RESET
    i_rst_n = 1'b0;
    drive_idle();
    cram_we  = '0;
    dump_pop = 1'b0;
    repeat (4) begin
      @(negedge i_clk);
      drive_idle();
    end

    ra_block = 0;
    smp_block = 0;
    write_next = 0;
    pop_next = 0;
    percent = 100;
    ra_cycle = -1000;
    read_word = -1;
    head_held = 1'b0;
    for (cycle = 0; cycle < end_cycle; cycle++) begin
      @(negedge i_clk);
      i_rst_n = 1'b1;

      // OUTPUTS OF THIS CYCLE
      check(!$isunknown(dump_valid) && !$isunknown(lost_valid) && !$isunknown(snap_valid),
            "dump, lost or snapshot valid is unknown");
      if (dump_valid) check(!$isunknown(dump), "dump FIFO head has unknown bits");
      if (lost_valid) check(!$isunknown(lost), "lost dump has unknown bits");
      if (snap_valid) begin
        check(!$isunknown(snap), "snapshot has unknown bits");
        log_snap(snap);
      end
      if (head_held) check(dump_valid && dump == head, "dump FIFO head changed without a pop");
      while (pop_next < num_pops && pop_cycle[pop_next] <= cycle) begin
        percent = pop_percent[pop_next];
        pop_next++;
      end
      dump_pop = dump_valid && (($urandom % 100) < percent);
      if (dump_valid && dump_pop) log_dump("D", dump);
      head_held = dump_valid && !dump_pop;
      head = dump;
      if (lost_valid) begin
        log_dump("L", lost);
        check(lost.acc == '0, "lost dump with accumulators");
      end

      // CODE RAM
      rel = cycle - ra_cycle;
      code_rdata = {$urandom, $urandom};
      if (read_word >= 0) begin
        code_rdata = code_mem[read_addr];
        read_word  = -1;
      end
      if (rel == CODE_RD_CYCLE0) code_addr_held = code_addr;
      if (rel >= CODE_RD_CYCLE0 && rel <= CODE_RD_CYCLE0 + CODE_WINDOW)
        check(code_addr == code_addr_held, "code address moved inside the read window");
      for (int w = 0; w < 2; w++) begin
        if (rel == CODE_RD_CYCLE0 + 2 * int'(eng_id) + w) begin
          read_addr = code_addr[w];
          read_word = w;
        end
      end

      // SLOT BUS
      drive_slot_bus();

      // COMMAND RAM WRITES
      cram_we  = '0;
      cram_cfg = chan_cfg_t'(noise() >> (DATA_W - $bits(chan_cfg_t)));
      cram_arm = chan_arm_t'(noise() >> (DATA_W - $bits(chan_arm_t)));
      cram_upd = rate_upd_t'(noise() >> (DATA_W - $bits(rate_upd_t)));
      cram_ofs = code_ofs_t'(noise() >> (DATA_W - $bits(code_ofs_t)));
      cram_gen = chan_gen_t'(noise() >> (DATA_W - $bits(chan_gen_t)));
      if (write_next < num_writes && write_cycle[write_next] == cycle) begin
        check(!ra_start, "stimulus writes in a read-ahead cycle");
        drive_write(write_next);
        pending[write_slot[write_next]].push_back(write_next);
        write_next++;
      end
    end

    check(write_next == num_writes, "not every write was issued");
    check(ra_block == num_blocks, "not every block was played");
    check(!dump_valid, "dumps left in the FIFO at the end");
    $fclose(log_fd);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "engine testbench checks failed");
    $finish;
  end

  task automatic drive_idle();
    ra_start = 1'b0;
    ra_slot = SLOT_W'($urandom);
    ra_desc = blk_desc_t'(noise() >> (DATA_W - $bits(blk_desc_t)));
    smp_valid = 1'b0;
    smp_slot = SLOT_W'($urandom);
    smp_off = OFF_W'($urandom);
    smp = cond_smp_t'($urandom);
    code_rdata = {$urandom, $urandom};
  endtask

  task automatic drive_slot_bus();
    int rel;
    ra_start = 1'b0;
    if (ra_block < num_blocks) begin
      rel = cycle - block_cycle[ra_block];
      if (rel >= 0 && rel % SLOT_CYCLES == 0) begin
        ra_start = 1'b1;
        ra_slot  = SLOT_W'(rel / SLOT_CYCLES);
        ra_desc  = block_desc[ra_block];
        ra_cycle = cycle;
        while (pending[rel/SLOT_CYCLES].size() != 0)
        $fwrite(log_fd, "V %0d %0d\n", pending[rel/SLOT_CYCLES].pop_front(), ra_block);
        if (rel == BLOCK_CYCLES - SLOT_CYCLES) ra_block++;
      end
    end
    smp_valid = 1'b0;
    smp_slot = SLOT_W'($urandom);
    smp_off = OFF_W'($urandom);
    smp = cond_smp_t'($urandom);
    if (smp_block < num_blocks) begin
      rel = cycle - block_cycle[smp_block] - SLOT_CYCLES;
      if (rel >= 0 && rel < BLOCK_CYCLES) begin
        smp_valid = 1'b1;
        smp_slot = SLOT_W'(rel / SLOT_CYCLES);
        smp_off = OFF_W'(rel % SLOT_CYCLES);
        smp = samples[smp_block*BLOCK_LEN+rel%SLOT_CYCLES];
        if (rel == BLOCK_CYCLES - 1) smp_block++;
      end
    end
  endtask

  task automatic drive_write(input int w);
    logic [CH_PER_ENGINE-1:0] one_hot;
    one_hot = CH_PER_ENGINE'(1) << write_slot[w];
    case (write_group[w])
      CRAM_CFG: begin
        cram_we.cfg_we = one_hot;
        cram_cfg = chan_cfg_t'(write_data[w][$bits(chan_cfg_t)-1:0]);
      end
      CRAM_ARM: begin
        cram_we.arm_we = one_hot;
        cram_arm = chan_arm_t'(write_data[w][$bits(chan_arm_t)-1:0]);
      end
      CRAM_UPD: begin
        cram_we.upd_we = one_hot;
        cram_upd = rate_upd_t'(write_data[w][$bits(rate_upd_t)-1:0]);
      end
      CRAM_OFS: begin
        cram_we.ofs_we = one_hot;
        cram_ofs = code_ofs_t'(write_data[w][$bits(code_ofs_t)-1:0]);
      end
      CRAM_GEN: begin
        cram_we.gen_we = one_hot;
        cram_gen = chan_gen_t'(write_data[w][$bits(chan_gen_t)-1:0]);
      end
      default: $fatal(1, "bad write group %0d", write_group[w]);
    endcase
  endtask

endmodule
