// Host-side helpers of sgn_top_tb.

// LOOP PROCESSOR AND MEASUREMENT REGISTERS
localparam logic [15:0] REG_LOOP_CTRL = 16'h0490;
localparam logic [15:0] REG_LOOP_EDGE = 16'h0494;
localparam logic [15:0] REG_PROF_BASE = 16'h0600;  // PROF_K1 to PROF_PHASE_TH
localparam logic [15:0] REG_PROF_CMD = 16'h0624;
localparam logic [15:0] REG_TLP_AID_L1 = 16'h0628;
localparam logic [15:0] REG_TLP_AID_L5 = 16'h062C;
localparam logic [15:0] REG_MEAS_CTRL = 16'h0A00;
localparam logic [15:0] REG_MEAS_PERIOD = 16'h0A04;
localparam logic [15:0] REG_MEAS_INDEX_LO = 16'h0A08;
localparam logic [15:0] REG_MEAS_INDEX_HI = 16'h0A0C;
localparam logic [15:0] REG_MEAS_CMD = 16'h0A10;
localparam logic [15:0] REG_MEAS_STATUS = 16'h0A14;
localparam logic [15:0] REG_MEAS_OVERRUN = 16'h0A18;
localparam int PROF_REGS = 9;

// LOCK MONITOR AND RECOVERY REGISTERS
localparam logic [15:0] REG_REC_CTRL = 16'h0E00;
localparam logic [15:0] REG_LOCK_STALL = 16'h0E04;
localparam logic [15:0] REG_LOCK_DROP = 16'h0E08;
localparam logic [15:0] REG_REC_EVENT_DROP = 16'h0E0C;
localparam logic [15:0] REG_LOCK_CFG = 16'h0E10;
localparam logic [15:0] REG_LOCK_CODE_OFS = 16'h0E14;
localparam logic [15:0] REG_LPROF_BASE = 16'h0E20;  // LPROF_CN0 to LPROF_SLEW
localparam logic [15:0] REG_LPROF_CMD = 16'h0E38;
localparam logic [15:0] REG_XC_CTRL = 16'h0E40;
localparam logic [15:0] REG_XC_GAP = 16'h0E44;
localparam logic [15:0] REG_XC_TOL = 16'h0E48;
localparam logic [15:0] REG_XC_MOD = 16'h0E4C;
localparam logic [15:0] REG_XC_INV = 16'h0E50;
localparam logic [15:0] REG_XC_BIT = 16'h0E54;
localparam logic [15:0] REG_XC_TABLE_L1_A = 16'h0E58;
localparam logic [15:0] REG_XC_TABLE_L1_B = 16'h0E5C;
localparam logic [15:0] REG_XC_TABLE_L5_A = 16'h0E60;
localparam logic [15:0] REG_XC_TABLE_L5_B = 16'h0E64;
localparam logic [15:0] REG_REC_L5_IF = 16'h0E80;
localparam logic [15:0] REG_REC_L5_CODE_RATE0 = 16'h0E84;
localparam logic [15:0] REG_REC_L5_PERIOD0_LO = 16'h0E88;
localparam logic [15:0] REG_REC_L5_PERIOD0_HI = 16'h0E8C;
localparam logic [15:0] REG_REC_L5_PER_AID = 16'h0E90;
localparam logic [15:0] REG_TMPL_BASE = 16'h0EA0;  // TMPL_SHAPE to TMPL_PER_AID
localparam logic [15:0] REG_TMPL_CMD = 16'h0EC8;
localparam logic [15:0] REG_REC_REQ_LO = 16'h0ED0;
localparam logic [15:0] REG_REC_REQ_HI = 16'h0ED4;
localparam logic [15:0] REG_REC_WAIT_LO = 16'h0ED8;
localparam logic [15:0] REG_REC_WAIT_HI = 16'h0EDC;
localparam logic [15:0] REG_LOCK_STATE = 16'h0F00;
localparam int LPROF_REGS = 6;
localparam int TMPL_REGS = 10;
localparam logic [31:0] LPROF_MASKS[LPROF_REGS] = '{
    32'hFFFF_FF1F,
    32'hFFFF_FF3F,
    32'h003F_3FFF,
    32'h0000_FFFF,
    32'h0000_3F3F,
    32'hFFFF_FFFF
};
localparam logic [31:0] TMPL_MASKS[TMPL_REGS] = '{
    32'h1F7F_7EFF,
    32'h0000_007F,
    32'h0000_1F0F,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'hFFFF_FFFF
};

// LOCK_STATE flags, bits 31:24 of the register
localparam int LOCK_FLAG_LOOP = 0;
localparam int LOCK_FLAG_CODE = 3;
localparam int LOCK_FLAG_PHASE = 4;
localparam int LOCK_FLAG_SYNC = 5;

// Host view of the LOCK command and its staging registers
typedef struct {
  bit rec_en;
  bit boc;
  bit xc_weak;
  bit pilot;
  int unsigned profile;
  int unsigned tmpl;
  int unsigned bit_len;
  int unsigned partner;
  bit partner_valid;
  int unsigned ratio;
  int code_ofs;
  bit start;
} tb_lock_cfg_t;

// Host view of one lock profile
typedef struct {
  int unsigned nw_m;
  int unsigned nw_k;
  int unsigned cn0_bias;
  int unsigned pli_th;
  int unsigned out_w;
  int unsigned out_n;
  int unsigned nf_k;
  int unsigned out_th;
  int unsigned hold_max;
  int unsigned bs_min;
  int unsigned bs_gap;
  int unsigned slip_th;
  int unsigned sp_w;
  int unsigned sp_n;
  int unsigned slew;
} tb_lock_prof_t;

// Host view of one requeue template
typedef struct {
  int unsigned id;
  bit size_16k;
  int unsigned k;
  int unsigned nbins;
  int unsigned nbins_warm;
  int unsigned excl;
  int unsigned prod_shift;
  int unsigned pwr_shift;
  int step;
  int unsigned th_noise;
  int unsigned th_second;
  int unsigned code_rate;
  int unsigned code_rate0;
  longint unsigned period0;
  int unsigned per_aid;
} tb_tmpl_t;

// ACQUISITION ENGINE
localparam logic [31:0] JOB_MASKS[JOB_REGS] = '{
    32'h07FF_FFFF,
    32'hFFFF_FFFF,
    32'h003F_FF1F,
    32'hFFFF_FFFF,
    32'h003F_FF1F,
    32'hFFFF_FFFF,
    32'h1F7F_7FFF,
    32'h0000_1F0F,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h7FFF_3FFF,
    32'hFFFF_FFFF,
    32'hFFFF_3FFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_00FF,
    32'hFFFF_FFFF
};
localparam int ACQ_STATUS_FULL = 6;
localparam logic [31:0] CA_JOB_RATE = 32'h3FF0_0000;  // 1023 chips in 4,096 samples
localparam int unsigned CA_PERIOD_SAMPLES = 61380;  // 1 ms at 61.38 MSa/s
localparam int unsigned CA_PER_AID = 156_724_663;
localparam logic [31:0] PROF_MASKS[PROF_REGS] = '{
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'h001F_FFFF,
    32'hFFFF_FFFF,
    32'h0FFF_FFFF
};

// Module tasks are inlined into the calling process by Verilator, and class
// methods compile as functions of their own, so the helpers live in a class
// to keep the C++ of the test process small.
class sgn_top_env;

  // SCOREBOARD STATE
  string test_name;
  int phase = 0;
  int run_us = 3000;
  longint offset_estimate = 0;  // driven edge minus sample index, roughly
  sgn_tb_sig_gen gen;
  sgn_tb_sat sat_by_ch[int];
  int tag_by_ch[int];
  longint arm_epoch_by_ch[int];
  longint arm_target_by_ch[int];
  longint arm_period_by_ch[int];
  longint arm_carr_by_ch[int];
  longint arm_code_by_ch[int];
  int records_by_ch[int];
  int event_records[int];  // by event code
  int meas_headers = 0;
  int meas_channel_records = 0;
  logic [7:0][63:0] meas_recs[$];  // measurement records in ring order, zero-padded
  logic [7:0][63:0] acq_recs[$];  // acquisition records in ring order
  int records_total = 0;
  int seq_expected = -1;
  int seq_jumps = 0;
  bit drain_enable = 0;
  bit drain_busy = 0;
  int drain_period_us = 50;
  bit drain_clears_rec = 0;  // W1C of REC status after every WR_PTR read
  logic [39:0] ring_base = 40'h12_3400_0000;
  int ring_log2 = 16;
  logic [31:0] rd_ptr = 0;
  int wr_ptr_reads = 0;
  logic [31:0] wr_ptr_seen = 0;  // last WR_PTR value read
  bit rec_irq_watch = 0;  // check the ring at every rising edge of o_irq
  int rec_irq_edges = 0;

  // Last correlator record seen per channel and tag
  longint last_idx_by_key[string];

  // Arms give a secondary index moved on by arm_sec_shift from the truth.
  int arm_sec_shift = 0;

  function new(string name, sgn_tb_sig_gen generator, int run_time_us);
    test_name = name;
    gen = generator;
    run_us = run_time_us;
  endfunction

  function void check(bit ok, string what);
    tb_check(ok, what);
  endfunction

  function void note(string line);
    $fdisplay(log_fd, "%s", line);
  endfunction

  // REGISTER ACCESS
  task reg_write(input logic [15:0] addr, input logic [31:0] data);
    int status;
    u_host.write(addr, data, status);
    if (status != int'(RESP_OKAY))
      check(0, $sformatf("write %h = %h answered %0d", addr, data, status));
  endtask

  task reg_read(input logic [15:0] addr, output logic [31:0] data);
    int status;
    u_host.read(addr, data, status);
    if (status != int'(RESP_OKAY)) check(0, $sformatf("read %h answered %0d", addr, status));
  endtask

  // Queue every write at once with no host delay, so that each one follows
  // the response of the one before it by a single cycle.
  task write_back_to_back(input logic [15:0] addrs[$], input logic [31:0] values[$]);
    int status[$];
    u_host.write_burst(addrs, values, status);
    foreach (status[i])
      if (status[i] != int'(RESP_OKAY))
        check(0, $sformatf("back-to-back write %h = %h answered %0d", addrs[i], values[i], status[i]
              ));
  endtask

  task expect_reg(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] value,
                  input string what);
    logic [31:0] data;
    reg_read(addr, data);
    check((data & mask) == value, $sformatf(
          "%s: %h reads %h, expected %h under mask %h", what, addr, data, value, mask));
  endtask

  task read_sample_index(output longint index);
    logic [31:0] lo;
    logic [31:0] hi;
    longint unsigned edge_at_read;
    reg_read(REG_SAMPLE_INDEX_LO, lo);
    edge_at_read = u_fe.edge_count;
    reg_read(REG_SAMPLE_INDEX_HI, hi);
    index = longint'({hi[15:0], lo});
    // The read data trails the pins by 18 samples here. The checker put
    // index 0 at edge 6 in every loop run, where 24 gave an estimate of 0.
    offset_estimate = longint'(edge_at_read) - index - 18;
  endtask

  task host_command(input cmd_op_e op, input int ch);
    reg_write(REG_CMD, command_word(op, ch));
  endtask

  function logic [31:0] command_word(cmd_op_e op, int ch);
    return 32'(ch) | (32'(op) << 8);
  endfunction

  // TIME
  task wait_us(input real us);
    longint unsigned target;
    target = u_fe.edge_count + longint'(us * FS_HZ * 1.0e-6);
    while (u_fe.edge_count < target) @(posedge clk);
  endtask

  task wait_edge(input longint unsigned edge_number);
    while (u_fe.edge_count < edge_number) @(posedge clk);
  endtask

  // SATELLITES
  function sgn_tb_sat make_ca(int prn, real cn0, real doppler, real delay);
    sgn_tb_sat sat;
    bit g1[];
    bit g2[];
    bit check_seq[];
    sat = new($sformatf("ca%0d", prn));
    sat.band = 0;
    sat.boc = 0;
    sat.use_mem = 0;
    sgn_tb_codes::ca_code(prn, sat.code);
    sat.code_len = 1023;
    sat.chip_hz = 1.023e6;
    sat.carrier_hz = L1_HZ;
    sat.lfsr1 = '{taps: 32'h204, init: 32'h3FF, stages_m1: 9, reload_en: 0, reload_idx: 0};
    sgn_tb_codes::spec_lfsr(sat.lfsr1, 1023, g1);
    g2 = new[1023];
    foreach (g2[i]) g2[i] = sat.code[i] ^ g1[i];
    sat.lfsr2 = '{
        taps: 32'h3A6,
        init: sgn_tb_codes::init_from_seq(g2, 10),
        stages_m1: 9,
        reload_en: 0,
        reload_idx: 0
    };
    sgn_tb_codes::spec_lfsr(sat.lfsr2, 1023, check_seq);
    foreach (check_seq[i])
    if ((check_seq[i] ^ g1[i]) != sat.code[i]) $fatal(1, "C/A PRN %0d host form differs", prn);
    sat.bit_epochs = 20;
    sat.cn0_dbhz = cn0;
    sat.doppler_hz = doppler;
    sat.delay_chips = delay;
    sat.carr_phase0 = gen.rng.uniform();
    return sat;
  endfunction

  function sgn_tb_sat make_l5(int unsigned xb_init, bit [19:0] sec_word, int sec_len, real cn0,
                              real doppler, real delay);
    sgn_tb_sat sat;
    bit xa[];
    bit xb[];
    sat = new($sformatf("l5_%h", xb_init));
    sat.band = 1;
    sat.boc = 0;
    sat.use_mem = 0;
    sgn_tb_codes::l5_code(xb_init, sat.code);
    sat.code_len = 10230;
    sat.chip_hz = 10.23e6;
    sat.carrier_hz = L5_HZ;
    sat.lfsr1 = '{
        taps: 32'h1B00,
        init: 32'h1FFF,
        stages_m1: 12,
        reload_en: 1,
        reload_idx: 8190
    };
    sat.lfsr2 = '{taps: 32'h18ED, init: xb_init, stages_m1: 12, reload_en: 0, reload_idx: 0};
    sgn_tb_codes::spec_lfsr(sat.lfsr1, 10230, xa);
    sgn_tb_codes::spec_lfsr(sat.lfsr2, 10230, xb);
    foreach (xa[i]) if ((xa[i] ^ xb[i]) != sat.code[i]) $fatal(1, "L5 host form differs at %0d", i);
    sgn_tb_codes::bits_from_word(longint'(sec_word) & ((64'd1 << sec_len) - 1), sec_len, sat.sec);
    sat.sec_len = sec_len;
    sat.bit_epochs = sec_len;
    sat.cn0_dbhz = cn0;
    sat.doppler_hz = doppler;
    sat.delay_chips = delay;
    sat.carr_phase0 = gen.rng.uniform();
    return sat;
  endfunction

  function sgn_tb_sat make_mem(string name, bit band, int len, int mem_base, bit [19:0] sec_word,
                               int sec_len, real cn0, real doppler, real delay);
    sgn_tb_sat sat;
    sat = new(name);
    sat.band = band;
    sat.boc = (band == 0);
    sat.use_mem = 1;
    sat.mem_base = mem_base;
    sgn_tb_codes::random_code(gen.rng, len, sat.code);
    sat.code_len = len;
    sat.chip_hz = band ? 10.23e6 : 1.023e6;
    sat.carrier_hz = band ? L5_HZ : L1_HZ;
    sat.lfsr1 = '{default: 0};
    sat.lfsr2 = '{default: 0};
    if (sec_len > 1) begin
      sgn_tb_codes::bits_from_word(longint'(sec_word), sec_len, sat.sec);
      sat.sec_len = sec_len;
    end
    sat.bit_epochs = band ? 20 : 1;
    sat.cn0_dbhz = cn0;
    sat.doppler_hz = doppler;
    sat.delay_chips = delay;
    sat.carr_phase0 = gen.rng.uniform();
    return sat;
  endfunction

  // CHANNEL SET-UP
  task upload_code(sgn_tb_sat sat);
    logic [63:0] word;
    int words;
    words = (sat.code_len + 64 + 63) / 64;
    reg_write(REG_CODE_ADDR, 32'(sat.mem_base));
    for (int w = 0; w < words; w++) begin
      for (int b = 0; b < 64; b++) word[b] = sat.code[(w*64+b)%sat.code_len];
      reg_write(REG_CODE_DATA_LO, word[31:0]);
      reg_write(REG_CODE_DATA_HI, word[63:32]);
      note($sformatf("code p=%0d addr=%0d data=%h", phase, sat.mem_base + w, word));
    end
  endtask

  // Log the end of the run of a channel at a tag change. The run ends no
  // earlier than the index read before the command and no later than the
  // index read after its response.
  task note_tag_change(input string what, input int ch, input longint index_at_issue);
    longint index_done;
    read_sample_index(index_done);
    note($sformatf(
         "retag p=%0d ch=%0d cmd=%s tag=%0d index_at_issue=%0d index_done=%0d",
         phase,
         ch,
         what,
         tag_by_ch[ch],
         index_at_issue,
         index_done
         ));
  endtask

  // Staging writes and the CMD write of an ASSIGN, with the bookkeeping.
  function void assign_writes(input int ch, input sgn_tb_sat sat, input int half_narrow,
                              input int half_wide, ref logic [15:0] addrs[$],
                              ref logic [31:0] values[$]);
    logic [127:0] sec_code;
    logic [ 31:0] code_ctrl;
    logic [ 31:0] code_len;
    sec_code = '0;
    for (int s = 0; s < sat.sec_len; s++) sec_code[s] = sat.sec[s];
    code_ctrl = 32'(sat.use_mem) | (32'(sat.boc) << 1) | (32'(sat.band) << 2) |
        (32'(sat.sec_len - 1) << 16);
    code_len = 32'(sat.code_len - 1) | (32'(sat.mem_base) << 16);
    addrs.push_back(REG_CODE_CTRL);
    values.push_back(code_ctrl);
    addrs.push_back(REG_CODE_LEN);
    values.push_back(code_len);
    addrs.push_back(REG_LFSR1_POLY);
    values.push_back((sat.lfsr1.taps & 32'hFFFF) | (sat.lfsr1.init << 16));
    addrs.push_back(REG_LFSR1_CTRL);
    values.push_back(
        sat.lfsr1.stages_m1 | (sat.lfsr1.reload_idx << 16) | (32'(sat.lfsr1.reload_en) << 31));
    addrs.push_back(REG_LFSR2_POLY);
    values.push_back((sat.lfsr2.taps & 32'hFFFF) | (sat.lfsr2.init << 16));
    addrs.push_back(REG_LFSR2_CTRL);
    values.push_back(
        sat.lfsr2.stages_m1 | (sat.lfsr2.reload_idx << 16) | (32'(sat.lfsr2.reload_en) << 31));
    addrs.push_back(REG_SPACING);
    values.push_back(32'(half_narrow) | (32'(half_wide) << 16));
    for (int r = 0; r < 4; r++) begin
      addrs.push_back(REG_SEC_CODE0 + 16'(4 * r));
      values.push_back(sec_code[32*r+:32]);
    end
    addrs.push_back(REG_CMD);
    values.push_back(command_word(CMD_ASSIGN, ch));
    sat_by_ch[ch] = sat;
    tag_by_ch[ch] = tag_by_ch.exists(ch) ? ((tag_by_ch[ch] + 1) & 8'hFF) : 1;
    note($sformatf(
         {
           "assign p=%0d ch=%0d sat=%s src=%0d boc=%0d band=%0d len_m1=%0d ",
           "mem_base=%0d l1_taps=%0d l1_init=%0d l1_stages_m1=%0d l1_reload_en=%0d ",
           "l1_reload_idx=%0d l2_taps=%0d l2_init=%0d l2_stages_m1=%0d ",
           "l2_reload_en=%0d l2_reload_idx=%0d sec_len_m1=%0d sec_code=%h ",
           "half_narrow=%0d half_wide=%0d tag=%0d"
         },
         phase,
         ch,
         sat.name,
         sat.use_mem,
         sat.boc,
         sat.band,
         sat.code_len - 1,
         sat.mem_base,
         sat.lfsr1.taps,
         sat.lfsr1.init,
         sat.lfsr1.stages_m1,
         sat.lfsr1.reload_en,
         sat.lfsr1.reload_idx,
         sat.lfsr2.taps,
         sat.lfsr2.init,
         sat.lfsr2.stages_m1,
         sat.lfsr2.reload_en,
         sat.lfsr2.reload_idx,
         sat.sec_len - 1,
         sec_code,
         half_narrow,
         half_wide,
         tag_by_ch[ch]
         ));
  endfunction

  task assign_channel(input int ch, input sgn_tb_sat sat, input int half_narrow,
                      input int half_wide);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint index_at_issue;
    bit running;
    running = tag_by_ch.exists(ch);
    if (running) read_sample_index(index_at_issue);
    assign_writes(ch, sat, half_narrow, half_wide, addrs, values);
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
    if (running) note_tag_change("assign", ch, index_at_issue);
  endtask

  // Staging writes and the CMD write of an arm at the first code epoch of the
  // satellite that starts at least margin sample periods after now_index.
  function void arm_writes(input int ch, input longint margin, input int code_ofs,
                           input longint now_index, ref logic [15:0] addrs[$],
                           ref logic [31:0] values[$]);
    sgn_tb_sat sat;
    real edge_min;
    real phase_chips;
    real start_edge;
    real rate;
    longint epoch;
    longint target;
    longint period;
    longint code_rate;
    longint carr_rate;
    int sec_idx;
    sat = sat_by_ch[ch];
    edge_min = real'(now_index + margin + offset_estimate);
    phase_chips = sat.code_phase(edge_min);
    epoch = longint'($floor(phase_chips / real'(sat.code_len))) + 1;
    start_edge = edge_min;
    for (int iteration = 0; iteration < 4; iteration++)
    start_edge += (real'(epoch) * real'(sat.code_len) - sat.code_phase(
        start_edge
    )) / sat.code_rate(
        start_edge
    );
    rate = sat.code_rate(start_edge);
    target = longint'((start_edge - real'(offset_estimate)) * TWO_POW_16);
    period = longint'(real'(sat.code_len) / rate * TWO_POW_16);
    code_rate = longint'(rate * TWO_POW_32);
    carr_rate = longint'((sat.if_hz + sat.doppler_hz + sat.doppler_rate_hz * start_edge / FS_HZ) /
                         FS_HZ * TWO_POW_32);
    addrs.push_back(REG_ARM_TARGET_FRAC);
    values.push_back(32'(target & 16'hFFFF));
    addrs.push_back(REG_ARM_TARGET_LO);
    values.push_back(32'(target >> 16));
    addrs.push_back(REG_ARM_TARGET_HI);
    values.push_back(32'((target >> 48) & 16'hFFFF));
    addrs.push_back(REG_ARM_PERIOD_FRAC);
    values.push_back(32'(period & 16'hFFFF));
    addrs.push_back(REG_ARM_PERIOD_INT);
    values.push_back(32'((period >> 16) & 24'hFF_FFFF));
    sec_idx = int'((epoch + longint'(arm_sec_shift)) % sat.sec_len);
    addrs.push_back(REG_ARM_EPOCH);
    values.push_back(32'(epoch & 16'hFFFF) | (32'(sec_idx) << 16));
    addrs.push_back(REG_ARM_CARR_RATE);
    values.push_back(32'(carr_rate));
    addrs.push_back(REG_ARM_CODE_RATE);
    values.push_back(32'(code_rate));
    addrs.push_back(REG_ARM_CODE_OFS);
    values.push_back(32'(code_ofs));
    addrs.push_back(REG_CMD);
    values.push_back(command_word(CMD_ARM, ch));
    tag_by_ch[ch] = (tag_by_ch[ch] + 1) & 8'hFF;
    arm_epoch_by_ch[ch] = epoch;
    arm_target_by_ch[ch] = target;
    arm_period_by_ch[ch] = period;
    arm_carr_by_ch[ch] = carr_rate;
    arm_code_by_ch[ch] = code_rate;
    note($sformatf(
         {
           "arm p=%0d ch=%0d target=%0d period=%0d epoch=%0d sec_idx=%0d ",
           "carr_rate=%0d code_rate=%0d code_ofs=%0d index_at_issue=%0d tag=%0d"
         },
         phase,
         ch,
         target,
         period,
         epoch & 16'hFFFF,
         sec_idx,
         32'(carr_rate),
         code_rate,
         code_ofs,
         now_index,
         tag_by_ch[ch]
         ));
  endfunction

  task arm_channel(input int ch, input longint margin, input int code_ofs = 0);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint now_index;
    read_sample_index(now_index);
    arm_writes(ch, margin, code_ofs, now_index, addrs, values);
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
  endtask

  task stop_channel(input int ch);
    longint index_at_issue;
    read_sample_index(index_at_issue);
    host_command(CMD_STOP, ch);
    tag_by_ch[ch] = (tag_by_ch[ch] + 1) & 8'hFF;
    note_tag_change("stop", ch, index_at_issue);
  endtask

  // Epoch of the channel that starts at least margin periods after now.
  task future_epoch(input int ch, input longint margin, output longint epoch,
                    output longint now_index);
    longint start;
    read_sample_index(now_index);
    // Never the start epoch itself: the first tag an update can name is the
    // epoch after the start.
    epoch = arm_epoch_by_ch[ch] + 1;
    start = (arm_target_by_ch[ch] + arm_period_by_ch[ch]) >> 16;
    while (start < now_index + margin) begin
      epoch++;
      start += arm_period_by_ch[ch] >> 16;
    end
  endtask

  function void rate_writes(input int ch, input longint carr_delta, input longint code_delta,
                            input longint epoch, input longint now_index, ref logic [15:0] addrs[$],
                            ref logic [31:0] values[$]);
    sgn_tb_sat sat;
    longint carr_rate;
    longint code_rate;
    sat = sat_by_ch[ch];
    carr_rate = longint'((sat.if_hz + sat.doppler_hz) / FS_HZ * TWO_POW_32) + carr_delta;
    code_rate = longint'(sat.code_rate(real'(now_index)) * TWO_POW_32) + code_delta;
    addrs.push_back(REG_UPD_CARR_RATE);
    values.push_back(32'(carr_rate));
    addrs.push_back(REG_UPD_CODE_RATE);
    values.push_back(32'(code_rate));
    addrs.push_back(REG_UPD_EPOCH);
    values.push_back(32'(epoch & 16'hFFFF));
    addrs.push_back(REG_CMD);
    values.push_back(command_word(CMD_RATE, ch));
    note($sformatf(
         "rate p=%0d ch=%0d epoch=%0d carr_rate=%0d code_rate=%0d index_at_issue=%0d",
         phase,
         ch,
         epoch & 16'hFFFF,
         32'(carr_rate),
         code_rate,
         now_index
         ));
  endfunction

  task rate_update(input int ch, input longint carr_delta, input longint code_delta);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint epoch;
    longint now_index;
    future_epoch(ch, 4096, epoch, now_index);
    rate_writes(ch, carr_delta, code_delta, epoch, now_index, addrs, values);
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
  endtask

  function void offset_writes(input int ch, input int offset_rate, input longint epoch,
                              input longint now_index, ref logic [15:0] addrs[$],
                              ref logic [31:0] values[$]);
    addrs.push_back(REG_OFS_RATE);
    values.push_back(32'(offset_rate));
    addrs.push_back(REG_OFS_EPOCH);
    values.push_back(32'(epoch & 16'hFFFF));
    addrs.push_back(REG_CMD);
    values.push_back(command_word(CMD_OFFSET, ch));
    note($sformatf(
         "offset p=%0d ch=%0d epoch=%0d ofs_rate=%0d index_at_issue=%0d",
         phase,
         ch,
         epoch & 16'hFFFF,
         offset_rate,
         now_index
         ));
  endfunction

  task code_offset(input int ch, input int offset_rate);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint epoch;
    longint now_index;
    future_epoch(ch, 4096, epoch, now_index);
    offset_writes(ch, offset_rate, epoch, now_index, addrs, values);
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
  endtask

  // CONDITIONER AND DMA SET-UP
  task set_conditioner(input logic [31:0] dc_ctrl, input logic [31:0] blank_ctrl);
    reg_write(REG_DC_CTRL, dc_ctrl);
    reg_write(REG_BLANK_CTRL, blank_ctrl);
    note($sformatf("cond p=%0d dc_ctrl=%0d blank_ctrl=%0d", phase, dc_ctrl, blank_ctrl));
  endtask

  task dma_start(input int log2_bytes, input logic [59:0] corr_en);
    ring_log2 = log2_bytes;
    rd_ptr = 0;
    u_mem.ring_base = ring_base;
    u_mem.ring_bytes = longint'(1) << log2_bytes;
    reg_write(REG_RING_BASE_LO, ring_base[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(ring_base[39:32]));
    reg_write(REG_RING_SIZE_LOG2, 32'(log2_bytes));
    reg_write(REG_RD_PTR, 32'h0);
    reg_write(REG_CORR_EN_LO, corr_en[31:0]);
    reg_write(REG_CORR_EN_HI, 32'(corr_en[59:32]));
    reg_write(REG_DMA_CTRL, 32'h3);
    note($sformatf("ring p=%0d base=%0d log2=%0d corr_en=%h", phase, ring_base, log2_bytes, corr_en
         ));
  endtask

  // RING DRAIN
  // WR_PTR is read with the cycle of its read data. Every byte below it must
  // have been committed by an OKAY response before that cycle.
  task read_wr_ptr(output logic [31:0] wr_ptr);
    int status;
    longint unsigned data_cycle;
    u_host.read(REG_WR_PTR, wr_ptr, status);
    data_cycle = u_host.last_read_cycle;
    if (status != int'(RESP_OKAY)) check(0, $sformatf("read WR_PTR answered %0d", status));
    wr_ptr_reads++;
    wr_ptr_seen = wr_ptr;
    check_committed(wr_ptr, data_cycle, "WR_PTR read");
  endtask

  // Every record from RD_PTR up to wr_ptr is in memory, committed before cycle.
  function void check_committed(logic [31:0] wr_ptr, longint unsigned cycle, string when);
    logic [31:0] offset;
    int unit_count;
    offset = rd_ptr;
    while (offset != wr_ptr) begin
      unit_count = check_record_committed(offset, cycle, when);
      if (unit_count == 0) return;
      offset = (offset + 32'(32 * unit_count)) & ((32'd1 << ring_log2) - 1);
    end
  endfunction

  // One record at a ring offset, every word committed before cycle. Returns
  // its unit count, or 0 after a failed check.
  function int check_record_committed(logic [31:0] offset, longint unsigned cycle, string when);
    logic [31:0] word_offset;
    logic [63:0] header;
    longint unsigned committed_at;
    bit written;
    int unit_count;
    header = u_mem.peek(ring_base + 40'(offset), written);
    unit_count = int'(header[15:8]);
    if (!written || unit_count == 0 || unit_count > CORR_REC_UNITS) begin
      check(0, $sformatf(
            "%s: record at ring offset %0d is %s (header %h)",
            when,
            offset,
            written ? "malformed" : "not in memory",
            header
            ));
      return 0;
    end
    for (int w = 0; w < 4 * unit_count; w++) begin
      word_offset  = (offset + 32'(8 * w)) & ((32'd1 << ring_log2) - 1);
      committed_at = u_mem.commit_cycle(ring_base + 40'(word_offset), written);
      if (!written || committed_at >= cycle) begin
        check(0, $sformatf(
              "%s at cycle %0d: word %0d of the record at ring offset %0d is %s",
              when,
              cycle,
              w,
              offset,
              written ? $sformatf(
                  "committed only at cycle %0d", committed_at
              ) : "not in memory"
              ));
        return 0;
      end
    end
    return unit_count;
  endfunction

  // REC status is set only when WR_PTR advances, so at a rising edge of
  // o_irq (REC the only enabled source) the record at the last WR_PTR value
  // read must already be in memory.
  task watch_rec_irq();
    bit irq_before;
    irq_before = 0;
    forever begin
      @(posedge clk);
      if (rec_irq_watch && rst_n && irq && !irq_before) begin
        rec_irq_edges++;
        void'(check_record_committed(wr_ptr_seen, u_fe.clk_count, "REC interrupt edge"));
      end
      irq_before = irq;
    end
  endtask

  // Reads every record below WR_PTR straight from the memory model, which
  // holds only data answered OKAY, then frees the space through RD_PTR.
  task drain_ring();
    logic [31:0] wr_ptr;
    logic [31:0] size;
    logic [63:0] words[$];
    logic [63:0] header;
    bit written;
    int unit_count;
    string line;
    size = 32'd1 << ring_log2;
    drain_busy = 1;
    read_wr_ptr(wr_ptr);
    if (drain_clears_rec) reg_write(REG_IRQ_STATUS, 32'h1);
    while (rd_ptr != wr_ptr) begin
      header = u_mem.peek(ring_base + 40'(rd_ptr), written);
      unit_count = int'(header[15:8]);
      if (!written || !((header[7:0] == REC_CORR && unit_count == 2) ||
                        (header[7:0] == REC_ACQ && unit_count == 2) ||
                        (header[7:0] == REC_EVENT && unit_count == 1) ||
                        (header[7:0] == REC_MEAS_HDR && unit_count == 1) ||
                        (header[7:0] == REC_MEAS_CH && unit_count == 2))) begin
        check(0, $sformatf(
              "record at ring offset %0d below WR_PTR %0d is %s (header %h)",
              rd_ptr,
              wr_ptr,
              written ? "malformed" : "not in memory",
              header
              ));
        rd_ptr = wr_ptr;
        break;
      end
      words.delete();
      line = $sformatf("rec p=%0d off=%0d", phase, rd_ptr);
      for (int w = 0; w < 4 * unit_count; w++) begin
        logic [31:0] offset;
        logic [63:0] word;
        offset = (rd_ptr + 32'(8 * w)) & (size - 1);
        word   = u_mem.peek(ring_base + 40'(offset), written);
        if (!written)
          check(0, $sformatf(
                "record word %0d at ring offset %0d below WR_PTR not in memory", w, offset));
        u_mem.forget(ring_base + 40'(offset), 8);
        line = {line, $sformatf(" %h", word)};
        words.push_back(word);
      end
      note(line);
      account_record(words);
      rd_ptr = (rd_ptr + 32'(32 * unit_count)) & (size - 1);
    end
    reg_write(REG_RD_PTR, rd_ptr);
    drain_busy = 0;
  endtask

  function void account_record(logic [63:0] words[$]);
    int seq;
    int ch;
    records_total++;
    seq = int'(words[0][47:32]);
    if (seq_expected >= 0 && seq != seq_expected) seq_jumps++;
    seq_expected = (seq + 1) & 16'hFFFF;
    if (words[0][7:0] == REC_CORR) begin
      ch = int'(words[0][23:16]);
      records_by_ch[ch] = records_by_ch.exists(ch) ? records_by_ch[ch] + 1 : 1;
      last_idx_by_key[$sformatf("%0d/%0d", ch, words[0][31:24])] = longint'(words[1][47:0]);
    end else if (words[0][7:0] == REC_MEAS_HDR || words[0][7:0] == REC_MEAS_CH) begin
      logic [7:0][63:0] padded;
      if (words[0][7:0] == REC_MEAS_HDR) meas_headers++;
      else meas_channel_records++;
      padded = '0;
      foreach (words[w]) padded[w] = words[w];
      meas_recs.push_back(padded);
    end else if (words[0][7:0] == REC_ACQ) begin
      logic [7:0][63:0] padded;
      foreach (words[w]) padded[w] = words[w];
      acq_recs.push_back(padded);
    end else begin
      ch = int'(words[0][55:48]);
      event_records[ch] = event_records.exists(ch) ? event_records[ch] + 1 : 1;
    end
  endfunction

  task drain_loop();
    forever begin
      wait_us(real'(drain_period_us));
      if (drain_enable && rst_n) drain_ring();
    end
  endtask

  task stop_drain();
    drain_enable = 0;
    while (drain_busy) @(posedge clk);
  endtask

  task final_drain();
    stop_drain();
    drain_ring();
  endtask

  // RESETS
  // The pins follow the requests at the next edge of their own clock, and
  // the requests change on the falling edge, so no write races a sampling
  // edge.
  task processing_reset(input int cycles);
    @(negedge clk);
    rst_n_request = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n_request = 1'b1;
    @(posedge clk);
    note($sformatf("hint p=%0d kind=proc_release edge=%0d", phase + 1, u_fe.edge_count));
  endtask

  task sample_reset(input int cycles);
    @(negedge fe_clk);
    fe_rst_n_request = 1'b0;
    repeat (cycles) @(negedge fe_clk);
    fe_rst_n_request = 1'b1;
    @(posedge fe_clk);
    note($sformatf("hint p=%0d kind=fe_release edge=%0d", phase, u_fe.edge_count));
  endtask

  // Start a new phase after a processing reset: the checker aligns each
  // phase on its own.
  task begin_phase();
    phase++;
    seq_expected = -1;
    tag_by_ch.delete();
    note($sformatf("phase p=%0d edge=%0d", phase, u_fe.edge_count));
  endtask

  task start_up();
    rst_n_request = 1'b0;
    fe_rst_n_request = 1'b0;
    repeat (8) @(posedge clk);
    @(negedge fe_clk);
    fe_rst_n_request = 1'b1;
    @(posedge fe_clk);
    @(negedge clk);
    rst_n_request = 1'b1;
    @(posedge clk);
    note($sformatf("hint p=%0d kind=proc_release edge=%0d", phase, u_fe.edge_count));
    repeat (4) @(posedge clk);
  endtask

  task bring_up(input logic [31:0] dc_ctrl, input logic [31:0] blank_ctrl, input int ring_log2_in,
                input logic [59:0] corr_en);
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    set_conditioner(dc_ctrl, blank_ctrl);
    dma_start(ring_log2_in, corr_en);
  endtask

  // CHECKS
  // Registers that must read their reset value.
  task check_reset_values(input string when);
    expect_reg(REG_ID, 32'hFFFF_FFFF, 32'h5347_4E31, {when, " ID"});
    expect_reg(REG_VERSION, 32'hFFFF_FFFF, 32'h0001_0000, {when, " VERSION"});
    expect_reg(REG_STATUS, 32'h1, 32'h0, {when, " STATUS.TIME_LOST"});
    expect_reg(REG_GAP_COUNT, 32'hFFFF_FFFF, 32'h0, {when, " GAP_COUNT"});
    expect_reg(REG_GAP_SAMPLES, 32'hFFFF_FFFF, 32'h0, {when, " GAP_SAMPLES"});
    expect_reg(REG_DUMP_LOST, 32'hFFFF_FFFF, 32'h0, {when, " DUMP_LOST"});
    expect_reg(REG_STALL_LIMIT, 32'hFFFF, 32'd64, {when, " STALL_LIMIT"});
    expect_reg(REG_DC_CTRL, 32'hFF3, 32'h110, {when, " DC_CTRL (a shift of 0 reads as 1)"});
    expect_reg(REG_BLANK_CTRL, 32'h3, 32'h0, {when, " BLANK_CTRL enables"});
    expect_reg(REG_AGC_CTRL, 32'h1F, 32'd16, {when, " AGC_CTRL"});
    expect_reg(REG_CMD_STATUS, 32'h1, 32'h0, {when, " CMD_STATUS"});
    expect_reg(REG_DMA_CTRL, 32'h3, 32'h0, {when, " DMA_CTRL"});
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, {when, " DMA_STATUS.ERROR"});
    expect_reg(REG_RING_SIZE_LOG2, 32'h1F, 32'd12, {when, " RING_SIZE_LOG2"});
    expect_reg(REG_RD_PTR, 32'hFFFF_FFFF, 32'h0, {when, " RD_PTR"});
    expect_reg(REG_WR_PTR, 32'hFFFF_FFFF, 32'h0, {when, " WR_PTR"});
    expect_reg(REG_REC_DROP, 32'hFFFF_FFFF, 32'h0, {when, " REC_DROP"});
    expect_reg(REG_CORR_EN_LO, 32'hFFFF_FFFF, 32'h0, {when, " CORR_EN_LO"});
    expect_reg(REG_CORR_EN_HI, 32'h0FFF_FFFF, 32'h0, {when, " CORR_EN_HI"});
    for (int ch = 0; ch < NUM_CHANNELS; ch += 7)
      expect_reg(REG_CH_STATE + 16'(4 * ch), 32'h1FF, 32'h0, $sformatf("%s CH_STATE %0d", when, ch
                 ));
  endtask

  // Every enabled status bit drives o_irq and nothing else does.
  task check_irq_level(input string when);
    logic [31:0] status;
    logic [31:0] enable;
    reg_read(REG_IRQ_STATUS, status);
    reg_read(REG_IRQ_ENABLE, enable);
    check(irq == ((status & enable & ((32'h1 << IRQ_W) - 1)) != 0), $sformatf(
          "%s: o_irq %0b with status %h enable %h", when, irq, status, enable));
  endtask

  function logic [59:0] channel_mask(int channels[$]);
    logic [59:0] mask;
    mask = '0;
    foreach (channels[i]) mask[channels[i]] = 1'b1;
    return mask;
  endfunction

  // First sample edge after after_edge at which channel ch is half way through
  // an epoch, from its arm and the offset estimate.
  function longint unsigned mid_epoch_edge(int ch, longint unsigned after_edge);
    real start;
    real period;
    real count;
    start  = real'(arm_target_by_ch[ch]) / TWO_POW_16 + real'(offset_estimate);
    period = real'(arm_period_by_ch[ch]) / TWO_POW_16;
    count  = $ceil((real'(after_edge) - start) / period - 0.5);
    if (count < 0.0) count = 0.0;
    return longint'(start + (count + 0.5) * period);
  endfunction

  // First dump index of channel ch at or after an index, from its arm.
  function longint next_dump_index(int ch, longint index);
    longint target;
    target = arm_target_by_ch[ch];
    while ((target >> 16) < index) target += arm_period_by_ch[ch];
    return (target + 64'hFFFF) >> 16;
  endfunction

  // Pause i_clk long enough that about drops samples cannot enter the full FIFO.
  task fifo_overflow(input int drops, input string what, input bit time_lost = 0);
    logic [31:0] gap_samples_before;
    logic [31:0] gap_samples_after;
    logic [31:0] gap_count_before;
    logic [31:0] gap_count_after;
    reg_read(REG_GAP_SAMPLES, gap_samples_before);
    reg_read(REG_GAP_COUNT, gap_count_before);
    pause_for(drops, "");
    wait_us(100.0);
    reg_read(REG_GAP_SAMPLES, gap_samples_after);
    reg_read(REG_GAP_COUNT, gap_count_after);
    note($sformatf(
         "overflow p=%0d name=%s target=%0d gap_samples=%0d markers=%0d time_lost=%0d",
         phase,
         what,
         drops,
         gap_samples_after - gap_samples_before,
         gap_count_after - gap_count_before,
         time_lost
         ));
    $display("overflow %s: about %0d drops targeted, GAP_SAMPLES +%0d, GAP_COUNT +%0d", what,
             drops, gap_samples_after - gap_samples_before, gap_count_after - gap_count_before);
    check(gap_count_after > gap_count_before, $sformatf("%s: an i_clk pause marks a gap", what));
  endtask

  // One i_clk pause with its hints for the checker.
  task pause_for(input int drops, input string what);
    note($sformatf(
         "hint p=%0d kind=clk_pause edge=%0d samples=%0d", phase, u_fe.edge_count, drops + CDC_DEPTH
         ));
    u_fe.pause_clk(real'(drops + CDC_DEPTH) * 1.0e9 / FS_HZ);
    note($sformatf("hint p=%0d kind=clk_resume edge=%0d", phase, u_fe.edge_count));
  endtask

  // Both satellites of a band share the generator with the channels that
  // track them.
  task standard_sky(input bit with_memory_codes);
    sgn_tb_sat sat;
    sat = make_ca(3, 45.0, 1200.0, 100.3);
    gen.add_sat(sat);
    sat_by_ch[0] = sat;
    sat = make_ca(11, 42.0, -2500.0, 700.7);
    gen.add_sat(sat);
    sat_by_ch[7] = sat;
    sat = make_l5(13'h0A5F, 20'h00035, 10, 46.0, 1200.0 * 115.0 / 154.0, 5000.5);
    gen.add_sat(sat);
    sat_by_ch[30] = sat;
    if (with_memory_codes) begin
      sat = make_mem("e1", 0, 4092, 0, 20'h0, 1, 46.0, -800.0, 2000.25);
      gen.add_sat(sat);
      sat_by_ch[21] = sat;
      sat = make_mem("e5a", 1, 10230, 128, 20'h842E9, 20, 45.0, -800.0 * 115.0 / 154.0, 3000.75);
      gen.add_sat(sat);
      sat_by_ch[59] = sat;
    end
  endtask

  function int half_narrow_of(sgn_tb_sat sat);
    return sat.band ? 128 : (sat.boc ? 32 : 64);
  endfunction

  function int half_wide_of(sgn_tb_sat sat);
    return sat.band ? 256 : (sat.boc ? 64 : 128);
  endfunction

  // Upload the memory codes, assign every channel of sat_by_ch and arm it.
  task start_channels();
    int channels[$];
    sgn_tb_sat sat;
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    foreach (channels[i]) begin
      sat = sat_by_ch[channels[i]];
      if (sat.use_mem) upload_code(sat);
    end
    foreach (channels[i]) begin
      sat = sat_by_ch[channels[i]];
      assign_channel(channels[i], sat, half_narrow_of(sat), half_wide_of(sat));
    end
    foreach (channels[i]) arm_channel(channels[i], 4096);
    foreach (channels[i])
      expect_reg(REG_CH_STATE + 16'(4 * channels[i]), 32'h1FF,
                 32'h100 | 32'(tag_by_ch[channels[i]]), $sformatf(
                 "CH_STATE %0d after ASSIGN and ARM", channels[i]));
  endtask

  function int expected_min_records(int ch, longint end_index);
    longint start;
    longint period;
    start  = arm_target_by_ch[ch] >> 16;
    period = arm_period_by_ch[ch] >> 16;
    if (end_index <= start + 2 * period) return 0;
    // the last epoch may still sit in the dump path at the final drain
    return int'((end_index - start) / period) - 2;
  endfunction

  task check_channels_reported(input string when);
    longint end_index;
    read_sample_index(end_index);
    foreach (sat_by_ch[ch]) begin
      int seen;
      seen = records_by_ch.exists(ch) ? records_by_ch[ch] : 0;
      check(seen >= expected_min_records(ch, end_index), $sformatf(
            "%s: channel %0d wrote %0d correlator records, at least %0d expected",
            when,
            ch,
            seen,
            expected_min_records(
                ch, end_index
            )
            ));
    end
  endtask

  task check_agc_bank();
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    logic [31:0] control;
    logic [31:0] value;
    longint bin_total;
    int window;
    reg_read(REG_AGC_CTRL, control);
    window = 1 << control[4:0];
    for (int attempt = 0; attempt < 3; attempt++) begin
      reg_read(REG_AGC_SEQ, seq_before);
      for (int band = 0; band < 2; band++) begin
        logic [15:0] base;
        base = band ? REG_AGC_L5_BASE : REG_AGC_L1_BASE;
        bin_total = 0;
        for (int b = 0; b < 4; b++) begin
          reg_read(base + 16'(4 * b), value);
          bin_total += longint'(value);
        end
        reg_read(REG_AGC_SEQ, seq_after);
        if (seq_after != seq_before) break;
        check(seq_before == 0 || bin_total == 2 * longint'(window), $sformatf(
              "AGC band %0d: bin_total sum to %0d over a window of %0d samples",
              band,
              bin_total,
              window
              ));
        reg_read(base + 16'd16, value);
        check(seq_before == 0 || value <= 32'(window), $sformatf(
              "AGC band %0d: SAT %0d within the window", band, value));
      end
      if (seq_after == seq_before) begin
        check(seq_before != 0, "AGC windows close during the run");
        break;
      end
    end
  endtask

  // AGC window change, logged with the closed-window count after it and the
  // sample edges around the write, so the checker can place the restart.
  task set_agc_window(input int log2_window);
    logic [31:0] control;
    logic [31:0] seq;
    longint unsigned edge_issue;
    longint unsigned edge_done;
    edge_issue = u_fe.edge_count;
    reg_write(REG_AGC_CTRL, 32'(log2_window));
    edge_done = u_fe.edge_count;
    reg_read(REG_AGC_SEQ, seq);
    check(u_fe.edge_count - edge_done < 64,
          "AGC_SEQ read back within 64 samples of the AGC_CTRL write");
    reg_read(REG_AGC_CTRL, control);
    check(control[4:0] == 5'(log2_window), $sformatf(
          "AGC_CTRL reads %0d after a write of %0d", control[4:0], log2_window));
    note($sformatf(
         "agc_ctrl p=%0d log2=%0d seq=%0d edge_issue=%0d edge_done=%0d",
         phase,
         control[4:0],
         seq,
         edge_issue,
         edge_done
         ));
  endtask

  // AGC_SEQ, the fourteen statistics registers, then AGC_SEQ again. The
  // snapshot is logged either way, and the checker keeps it only when the two
  // AGC_SEQ reads agree.
  task agc_snapshot(output bit consistent);
    logic [31:0] seq_before;
    logic [31:0] seq_after;
    logic [31:0] value;
    longint unsigned edge_start;
    longint unsigned edge_first;
    longint unsigned edge_last;
    longint unsigned edge_end;
    string line;
    edge_start = u_fe.edge_count;
    reg_read(REG_AGC_SEQ, seq_before);
    edge_first = u_fe.edge_count;
    line = "";
    for (int band = 0; band < 2; band++) begin
      logic [15:0] base;
      base = band ? REG_AGC_L5_BASE : REG_AGC_L1_BASE;
      for (int field = 0; field < 7; field++) begin
        reg_read(base + 16'(4 * field), value);
        line = {line, $sformatf(" %s_%0d=%0d", band ? "l5" : "l1", field, value)};
      end
    end
    edge_last = u_fe.edge_count;
    reg_read(REG_AGC_SEQ, seq_after);
    edge_end   = u_fe.edge_count;
    consistent = (seq_before == seq_after);
    note($sformatf(
         "agc p=%0d seq=%0d seq_after=%0d edge_start=%0d edge_first=%0d edge_last=%0d edge_end=%0d%s",
         phase,
         seq_before,
         seq_after,
         edge_start,
         edge_first,
         edge_last,
         edge_end,
         line
         ));
  endtask

  // WRITE HOLD-OFF MONITOR
  // Sampled on the falling edge, where the handshake signals of the cycle
  // are settled. A hold is a run of cycles with awvalid high and awready low.
  bit hold_watch = 0;
  int hold_lengths[$];
  logic [15:0] hold_addrs[$];
  int hold_wready_cycles = 0;  // cycles of a hold with wready high
  int cmd_latency[int];  // CMD writes by cycles from address taken to response

  task watch_write_holds();
    int length;
    int since_cmd;
    logic [15:0] addr;
    length = 0;
    since_cmd = -1;
    forever begin
      @(negedge clk);
      if (since_cmd >= 0) since_cmd++;
      if (rst_n && s_awvalid && s_awready && s_awaddr == REG_CMD) since_cmd = 0;
      if (rst_n && s_bvalid && s_bready && since_cmd >= 0) begin
        cmd_latency[since_cmd] = cmd_latency.exists(since_cmd) ? cmd_latency[since_cmd] + 1 : 1;
        since_cmd = -1;
      end
      if (hold_watch && rst_n && s_awvalid && !s_awready) begin
        if (length == 0) addr = s_awaddr;
        length++;
        if (s_wready) hold_wready_cycles++;
      end else if (length != 0) begin
        hold_lengths.push_back(length);
        hold_addrs.push_back(addr);
        length = 0;
      end
    end
  endtask

  task check_quiet_end(input string when);
    expect_reg(REG_DUMP_LOST, 32'hFFFF_FFFF, 32'h0, {when, ": DUMP_LOST"});
    expect_reg(REG_REC_DROP, 32'hFFFF_FFFF, 32'h0, {when, ": REC_DROP"});
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, {when, ": DMA_STATUS.ERROR"});
  endtask

  // LOOP PROCESSOR AND MEASUREMENT LATCH
  // Truth of the satellite a channel tracks, for the checker's comparison of
  // the measurement records.
  function void note_sat(int ch);
    note($sformatf("sat p=%0d ch=%0d %s", phase, ch, sat_text(sat_by_ch[ch])));
  endfunction

  function string sat_text(sgn_tb_sat sat);
    string bits;
    bits = "";
    foreach (sat.data[i]) bits = {bits, sat.data[i] ? "1" : "0"};
    return $sformatf(
        {
          "name=%s band=%0d code_len=%0d chip_hz=%.17e carrier_hz=%.17e delay=%.17e ",
          "doppler=%.17e doppler_rate=%.17e carr_phase0=%.17e cn0=%.17e bit_epochs=%0d ",
          "data=%s if_hz=%.17e"
        },
        sat.name,
        sat.band,
        sat.code_len,
        sat.chip_hz,
        sat.carrier_hz,
        sat.delay_chips,
        sat.doppler_hz,
        sat.doppler_rate_hz,
        sat.carr_phase0,
        sat.cn0_dbhz,
        sat.bit_epochs,
        bits,
        sat.if_hz
    );
  endfunction

  // Staging registers of one profile, then PROF_CMD. The staging registers
  // are read back before the command.
  task write_profile(input int index, input logic [31:0] values[PROF_REGS]);
    string line;
    line = $sformatf("prof p=%0d idx=%0d", phase, index);
    for (int r = 0; r < PROF_REGS; r++) begin
      reg_write(REG_PROF_BASE + 16'(4 * r), values[r]);
      line = {line, $sformatf(" r%0d=%0d", r, values[r])};
    end
    for (int r = 0; r < PROF_REGS; r++)
      expect_reg(REG_PROF_BASE + 16'(4 * r), 32'hFFFF_FFFF, values[r] & PROF_MASKS[r], $sformatf(
                 "profile staging register %0d reads back", r));
    reg_write(REG_PROF_CMD, 32'(index));
    note(line);
  endtask

  task note_aid();
    logic [31:0] aid_l1;
    logic [31:0] aid_l5;
    reg_read(REG_TLP_AID_L1, aid_l1);
    reg_read(REG_TLP_AID_L5, aid_l5);
    check(aid_l1 == 32'h002A_8E4C && aid_l5 == 32'h0239_E0D6, $sformatf(
          "TLP_AID_L1 %h and TLP_AID_L5 %h read their reset values", aid_l1, aid_l5));
    note($sformatf("aid p=%0d l1=%0d l5=%0d", phase, aid_l1, aid_l5));
  endtask

  // LOOP command, logged with the sample index before and after it.
  task loop_command(input int ch, input bit enable, input bit pilot, input bit edge_valid,
                    input int profile, input int coh_len, input int edge_epoch);
    logic [31:0] control;
    longint index_at_issue;
    longint index_done;
    control = 32'(enable) | (32'(pilot) << 1) | (32'(edge_valid) << 2) | (32'(profile) << 4) |
        (32'(coh_len) << 8);
    read_sample_index(index_at_issue);
    reg_write(REG_LOOP_CTRL, control);
    reg_write(REG_LOOP_EDGE, 32'(edge_epoch & 16'hFFFF));
    host_command(CMD_LOOP, ch);
    read_sample_index(index_done);
    note($sformatf(
         "loop p=%0d ch=%0d ctrl=%0d edge=%0d index_at_issue=%0d index_done=%0d",
         phase,
         ch,
         control,
         edge_epoch & 16'hFFFF,
         index_at_issue,
         index_done
         ));
  endtask

  // Arm at a code phase and carrier frequency off the truth. The host's
  // estimate of the satellite is the truth with its delay less chip_err and
  // its Doppler plus freq_err_hz, so the replica lags by chip_err chips.
  task arm_channel_err(input int ch, input longint margin, input real chip_err,
                       input real freq_err_hz);
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint now_index;
    sgn_tb_sat sat;
    real delay;
    real doppler;
    sat = sat_by_ch[ch];
    read_sample_index(now_index);
    delay = sat.delay_chips;
    doppler = sat.doppler_hz;
    sat.delay_chips = delay - chip_err;
    sat.doppler_hz = doppler + freq_err_hz;
    arm_writes(ch, margin, 0, now_index, addrs, values);
    sat.delay_chips = delay;
    sat.doppler_hz  = doppler;
    foreach (addrs[i]) reg_write(addrs[i], values[i]);
    note($sformatf(
         "armerr p=%0d ch=%0d chip_err=%.17e freq_err=%.17e", phase, ch, chip_err, freq_err_hz));
  endtask

  // One measurement latch setting, logged with the sample index before and
  // after it: kind is periodic, period, load or oneshot.
  task meas_setting(input string kind, input longint value);
    longint index_at_issue;
    longint index_done;
    read_sample_index(index_at_issue);
    case (kind)
      "periodic": reg_write(REG_MEAS_CTRL, 32'(value));
      "period":   reg_write(REG_MEAS_PERIOD, 32'(value));
      default: begin
        reg_write(REG_MEAS_INDEX_LO, 32'(value));
        reg_write(REG_MEAS_INDEX_HI, 32'((value >> 32) & 16'hFFFF));
        reg_write(REG_MEAS_CMD, (kind == "load") ? 32'h1 : 32'h2);
      end
    endcase
    read_sample_index(index_done);
    note($sformatf(
         "meas p=%0d kind=%s value=%0d index_at_issue=%0d index_done=%0d",
         phase,
         kind,
         value,
         index_at_issue,
         index_done
         ));
  endtask

  // Periodic epochs every period samples from first_index on.
  longint meas_first = 0;
  int meas_every = 1;

  task meas_start(input longint first_index, input int period);
    meas_first = first_index;
    meas_every = period;
    meas_setting("period", period);
    meas_setting("load", first_index);
    meas_setting("periodic", 1);
    expect_reg(REG_MEAS_STATUS, 32'h2, 32'h2, "MEAS_STATUS shows the periodic epoch armed");
  endtask

  task note_meas_status(input string when);
    logic [31:0] status;
    logic [31:0] overrun;
    reg_read(REG_MEAS_STATUS, status);
    reg_read(REG_MEAS_OVERRUN, overrun);
    note($sformatf("measstat p=%0d when=%s status=%0d overrun=%0d", phase, when, status, overrun));
  endtask

  // ACQUISITION ENGINE
  // The resampler restarts at the first word after ENABLE is set, so the
  // ACQ_CTRL write is logged with the sample index around it.
  task acq_settings(input logic [31:0] control, input int if_rate, input logic [31:0] rs_rate,
                    input logic [31:0] rs_period);
    longint index_at_issue;
    longint index_done;
    reg_write(REG_ACQ_IF, 32'(if_rate));
    reg_write(REG_ACQ_RS_RATE, rs_rate);
    reg_write(REG_ACQ_RS_PERIOD, rs_period);
    read_sample_index(index_at_issue);
    reg_write(REG_ACQ_CTRL, control);
    read_sample_index(index_done);
    note($sformatf(
         "acqcfg p=%0d ctrl=%0d if=%0d rs_rate=%0d rs_period=%0d index_at_issue=%0d index_done=%0d",
         phase,
         control,
         if_rate,
         rs_rate,
         rs_period,
         index_at_issue,
         index_done
         ));
  endtask

  task acq_reset_values(input string when);
    expect_reg(REG_ACQ_CTRL, 32'h0000_0F01, 32'h0000_0500, {when, " ACQ_CTRL"});
    expect_reg(REG_ACQ_IF, 32'hFFFF_FFFF, 32'h0, {when, " ACQ_IF"});
    expect_reg(REG_ACQ_RS_RATE, 32'hFFFF_FFFF, 32'h1115_5667, {when, " ACQ_RS_RATE"});
    expect_reg(REG_ACQ_RS_PERIOD, 32'hFFFF_FFFF, 32'h0EFC_4000, {when, " ACQ_RS_PERIOD"});
    expect_reg(REG_ACQ_STATUS, 32'hFFFF_007F, 32'h0, {when, " ACQ_STATUS"});
    expect_reg(REG_ACQ_UNBROKEN, 32'h0001_FFFF, 32'h0, {when, " ACQ_UNBROKEN"});
    expect_reg(REG_ACQ_PUSH_DROP, 32'hFFFF_FFFF, 32'h0, {when, " ACQ_PUSH_DROP"});
    expect_reg(REG_ACQ_JOBS_DONE, 32'hFFFF_FFFF, 32'h0, {when, " ACQ_JOBS_DONE"});
    expect_reg(REG_ACQ_REQ_LO, 32'hFFFF_FFFF, 32'h0, {when, " ACQ_REQ_LO"});
    expect_reg(REG_ACQ_REQ_HI, 32'h0FFF_FFFF, 32'h0, {when, " ACQ_REQ_HI"});
    for (int r = 0; r < JOB_REGS; r++)
      expect_reg(REG_JOB_BASE + 16'(4 * r), 32'hFFFF_FFFF, 32'h0, $sformatf(
                 "%s job staging register %0d", when, r));
  endtask

  // A job on the code of a satellite with the defaults of a C/A search:
  // one bin, one frame of 4,096 points, the whole code window.
  function tb_acq_job_t acq_job(input sgn_tb_sat sat, input int id);
    tb_acq_job_t job;
    job = '{default: 0};
    job.id = id;
    job.k = 1;
    job.nbins = 1;
    job.excl = 8;
    job.use_mem = sat.use_mem;
    job.boc = sat.boc;
    job.len_m1 = sat.code_len - 1;
    job.mem_base = sat.mem_base;
    job.lfsr1 = sat.lfsr1;
    job.lfsr2 = sat.lfsr2;
    job.code_rate = CA_JOB_RATE;
    job.code_rate0 = int'(longint'(sat.chip_hz / FS_HZ * TWO_POW_32 + 0.5));
    job.period0 = longint'(real'(sat.code_len) / sat.chip_hz * FS_HZ * TWO_POW_16 + 0.5);
    job.per_aid = int'(longint'(real'(job.period0) * FS_HZ / sat.carrier_hz + 0.5));
    return job;
  endfunction

  // Doppler in Hz as a carrier rate in 2^-32 cycle per sample
  function int hz_rate(input real hz);
    return int'(longint'($floor(hz / FS_HZ * TWO_POW_32 + 0.5)));
  endfunction

  function void job_values(input tb_acq_job_t job, output logic [31:0] values[JOB_REGS]);
    values[0] = 32'(job.use_mem) | (32'(job.boc) << 1) | (32'(job.len_m1) << 2) |
        (32'(job.mem_base) << 16);
    values[1] = (job.lfsr1.taps & 32'hFFFF) | (job.lfsr1.init << 16);
    values[2] = job.lfsr1.stages_m1 | (32'(job.lfsr1.reload_en) << 4) | (job.lfsr1.reload_idx << 8);
    values[3] = (job.lfsr2.taps & 32'hFFFF) | (job.lfsr2.init << 16);
    values[4] = job.lfsr2.stages_m1 | (32'(job.lfsr2.reload_en) << 4) | (job.lfsr2.reload_idx << 8);
    values[5] = job.code_rate;
    values[6] = (job.id & 32'hFF) | (32'(job.reuse) << 8) | (32'(job.size_16k) << 9) |
        ((job.k & 32'h1F) << 10) | ((job.nbins & 32'h7F) << 16) | ((job.excl & 32'h1F) << 24);
    values[7] = (job.prod_shift & 32'hF) | ((job.pwr_shift & 32'h1F) << 8);
    values[8] = 32'(job.center);
    values[9] = 32'(job.step);
    values[10] = (job.win_start & 32'h3FFF) | ((job.win_len & 32'h7FFF) << 16);
    values[11] = (job.th_noise & 32'hFFFF) | (job.th_second << 16);
    values[12] = 32'(job.arm_en) | ((job.sec_idx & 32'h7F) << 1) | ((job.ch & 32'h3F) << 8) |
        (job.epoch << 16);
    values[13] = job.code_rate0;
    values[14] = job.period0[31:0];
    values[15] = 32'(job.period0[39:32]);
    values[16] = job.per_aid;
  endfunction

  // Staging writes and JOB_PUSH, logged with the sample index around the
  // push and whether ACQ_PUSH_DROP counted it as refused.
  task push_job(input tb_acq_job_t job, output bit refused);
    logic [31:0] values[JOB_REGS];
    logic [31:0] drop_before;
    logic [31:0] drop_after;
    longint index_at_issue;
    longint index_done;
    string line;
    int tag;
    job_values(job, values);
    for (int r = 0; r < JOB_REGS; r++) reg_write(REG_JOB_BASE + 16'(4 * r), values[r]);
    reg_read(REG_ACQ_PUSH_DROP, drop_before);
    read_sample_index(index_at_issue);
    reg_write(REG_JOB_PUSH, 32'h1);
    read_sample_index(index_done);
    reg_read(REG_ACQ_PUSH_DROP, drop_after);
    refused = (drop_after != drop_before);
    tag = (job.arm_en && tag_by_ch.exists(job.ch)) ? tag_by_ch[job.ch] : 0;
    line = $sformatf(
        "acqjob p=%0d id=%0d tag=%0d refused=%0d index_at_issue=%0d index_done=%0d",
        phase,
        job.id,
        tag,
        refused,
        index_at_issue,
        index_done
    );
    for (int r = 0; r < JOB_REGS; r++) line = {line, $sformatf(" r%0d=%0d", r, values[r])};
    note(line);
  endtask

  // Truth of the satellite a job searches for, or of the code it searches
  // for when that satellite is not in the sky.
  function void note_acq_sat(input int id, input sgn_tb_sat sat, input bit present);
    note($sformatf("acqsat p=%0d id=%0d present=%0d %s", phase, id, present, sat_text(sat)));
  endfunction

  // Polls ACQ_JOBS_DONE until it reaches count and logs, for every record
  // presented, the sample indices read after the poll before and after the
  // poll that saw it. The poll state carries over from one call to the next.
  int acq_done_seen = 0;
  longint acq_done_index = 0;

  task wait_acq_done(input int count, input real timeout_us, input string what);
    logic [31:0] done;
    longint index;
    longint unsigned limit;
    limit = u_fe.edge_count + longint'(timeout_us * FS_HZ * 1.0e-6);
    forever begin
      reg_read(REG_ACQ_JOBS_DONE, done);
      read_sample_index(index);
      while (acq_done_seen < int'(done)) begin
        acq_done_seen++;
        note($sformatf(
             "acqdone p=%0d count=%0d index_before=%0d index_after=%0d",
             phase,
             acq_done_seen,
             acq_done_index,
             index
             ));
      end
      acq_done_index = index;
      if (acq_done_seen >= count || u_fe.edge_count >= limit) break;
      wait_us(5.0);
    end
    check(acq_done_seen >= count, $sformatf(
          "%s: %0d acquisition records presented, %0d expected", what, acq_done_seen, count));
  endtask

  // ACQ_RESULT0 to ACQ_RESULT15, between two reads of ACQ_JOBS_DONE, for the
  // checker to compare with the record of the last job.
  task note_acq_result(input string what);
    logic [31:0] done_before;
    logic [31:0] done_after;
    logic [31:0] value;
    string line;
    reg_read(REG_ACQ_JOBS_DONE, done_before);
    line = "";
    for (int r = 0; r < ACQ_RESULT_REGS; r++) begin
      reg_read(REG_ACQ_RESULT0 + 16'(4 * r), value);
      line = {line, $sformatf(" %08h", value)};
    end
    reg_read(REG_ACQ_JOBS_DONE, done_after);
    check(done_before == done_after, $sformatf(
          "%s: no record presented while ACQ_RESULT is read", what));
    note($sformatf("acqres p=%0d done=%0d%s", phase, done_before, line));
  endtask

  // Staging registers read back as written, whatever the push did.
  task expect_job_staging(input tb_acq_job_t job, input string what);
    logic [31:0] values[JOB_REGS];
    job_values(job, values);
    for (int r = 0; r < JOB_REGS; r++)
      expect_reg(REG_JOB_BASE + 16'(4 * r), 32'hFFFF_FFFF, values[r] & JOB_MASKS[r], $sformatf(
                 "%s: job staging register %0d", what, r));
  endtask

  task expect_acq_status(input int queued, input int busy, input int frozen, input int full,
                         input string what);
    logic [31:0] status;
    reg_read(REG_ACQ_STATUS, status);
    check(
        status[3:0] == 4'(queued) && status[4] == busy[0] && status[5] == frozen[0] &&
              status[6] == full[0],
        $sformatf(
        "%s: ACQ_STATUS %h, expected %0d queued, BUSY %0d, FROZEN %0d, FULL %0d",
        what,
        status,
        queued,
        busy,
        frozen,
        full
        ));
  endtask

  // LOCK MONITOR AND RECOVERY
  function logic [31:0] lock_cfg_word(input tb_lock_cfg_t cfg);
    return 32'(cfg.rec_en) | (32'(cfg.boc) << 1) | (32'(cfg.xc_weak) << 2) |
        (32'(cfg.pilot) << 3) | ((cfg.profile & 32'h3) << 4) | ((cfg.tmpl & 32'h1) << 6) |
        (32'(cfg.start) << 7) | ((cfg.bit_len & 32'h1F) << 8) | ((cfg.partner & 32'h3F) << 16) |
        (32'(cfg.partner_valid) << 22) | ((cfg.ratio & 32'h7) << 24);
  endfunction

  // LOCK command, logged with the sample index before and after it.
  task lock_command(input int ch, input tb_lock_cfg_t cfg);
    logic [31:0] word;
    longint index_at_issue;
    longint index_done;
    int tag;
    word = lock_cfg_word(cfg);
    tag  = tag_by_ch.exists(ch) ? tag_by_ch[ch] : 0;
    read_sample_index(index_at_issue);
    reg_write(REG_LOCK_CFG, word);
    reg_write(REG_LOCK_CODE_OFS, 32'(cfg.code_ofs));
    host_command(CMD_LOCK, ch);
    read_sample_index(index_done);
    note($sformatf(
         "lock p=%0d ch=%0d cfg=%0d code_ofs=%0d tag=%0d index_at_issue=%0d index_done=%0d",
         phase,
         ch,
         word,
         cfg.code_ofs,
         tag,
         index_at_issue,
         index_done
         ));
  endtask

  // Staging registers of one lock profile, read back, then LPROF_CMD.
  task write_lock_profile(input int index, input tb_lock_prof_t prof);
    logic [31:0] values[LPROF_REGS];
    string line;
    values[0] = (prof.nw_m & 32'h1F) | ((prof.nw_k & 32'hFF) << 8) |
        ((prof.cn0_bias & 32'hFF) << 16) | ((prof.pli_th & 32'hFF) << 24);
    values[1] = (prof.out_w & 32'h3F) | ((prof.out_n & 32'hF) << 8) | ((prof.nf_k & 32'hF) << 12) |
        ((prof.out_th & 32'hFFFF) << 16);
    values[2] = (prof.hold_max & 32'hFF) | ((prof.bs_min & 32'h3F) << 8) |
        ((prof.bs_gap & 32'h3F) << 16);
    values[3] = prof.slip_th & 32'hFFFF;
    values[4] = (prof.sp_w & 32'h3F) | ((prof.sp_n & 32'h3F) << 8);
    values[5] = prof.slew;
    line = $sformatf("lprof p=%0d idx=%0d", phase, index);
    for (int r = 0; r < LPROF_REGS; r++) begin
      reg_write(REG_LPROF_BASE + 16'(4 * r), values[r]);
      line = {line, $sformatf(" r%0d=%0d", r, values[r])};
    end
    for (int r = 0; r < LPROF_REGS; r++)
      expect_reg(REG_LPROF_BASE + 16'(4 * r), 32'hFFFF_FFFF, values[r] & LPROF_MASKS[r], $sformatf(
                 "lock profile staging register %0d reads back", r));
    reg_write(REG_LPROF_CMD, 32'(index));
    note(line);
  endtask

  // Staging registers of one requeue template, read back, then TMPL_CMD.
  task write_template(input int index, input tb_tmpl_t tmpl);
    logic [31:0] values[TMPL_REGS];
    string line;
    values[0] = (tmpl.id & 32'hFF) | (32'(tmpl.size_16k) << 9) | ((tmpl.k & 32'h1F) << 10) |
        ((tmpl.nbins & 32'h7F) << 16) | ((tmpl.excl & 32'h1F) << 24);
    values[1] = tmpl.nbins_warm & 32'h7F;
    values[2] = (tmpl.prod_shift & 32'hF) | ((tmpl.pwr_shift & 32'h1F) << 8);
    values[3] = 32'(tmpl.step);
    values[4] = (tmpl.th_noise & 32'hFFFF) | (tmpl.th_second << 16);
    values[5] = tmpl.code_rate;
    values[6] = tmpl.code_rate0;
    values[7] = tmpl.period0[31:0];
    values[8] = 32'(tmpl.period0[39:32]);
    values[9] = tmpl.per_aid;
    line = $sformatf("tmpl p=%0d idx=%0d", phase, index);
    for (int r = 0; r < TMPL_REGS; r++) begin
      reg_write(REG_TMPL_BASE + 16'(4 * r), values[r]);
      line = {line, $sformatf(" r%0d=%0d", r, values[r])};
    end
    for (int r = 0; r < TMPL_REGS; r++)
      expect_reg(REG_TMPL_BASE + 16'(4 * r), 32'hFFFF_FFFF, values[r] & TMPL_MASKS[r], $sformatf(
                 "template staging register %0d reads back", r));
    reg_write(REG_TMPL_CMD, 32'(index));
    note(line);
  endtask

  // The requeue template of a C/A search of K frames of 4,096 points.
  function tb_tmpl_t ca_template(input int id, input int k, input int nbins, input int nbins_warm,
                                 input real step_hz);
    tb_tmpl_t tmpl;
    tmpl = '{default: 0};
    tmpl.id = id;
    tmpl.k = k;
    tmpl.nbins = nbins;
    tmpl.nbins_warm = nbins_warm;
    tmpl.excl = 8;
    tmpl.prod_shift = 4;
    tmpl.pwr_shift = 2;
    tmpl.step = hz_rate(step_hz);
    tmpl.th_noise = 192;
    tmpl.th_second = 512;
    tmpl.code_rate = CA_JOB_RATE;
    tmpl.code_rate0 = int'(longint'(1.023e6 / FS_HZ * TWO_POW_32 + 0.5));
    tmpl.period0 = longint'(CA_PERIOD_SAMPLES) << 16;
    tmpl.per_aid = CA_PER_AID;
    return tmpl;
  endfunction

  task rec_control(input bit enable, input int max_narrow, input int max_warm);
    logic [31:0] value;
    value = 32'(enable) | ((max_narrow & 32'hF) << 4) | ((max_warm & 32'hF) << 8);
    reg_write(REG_REC_CTRL, value);
    expect_reg(REG_REC_CTRL, 32'h0000_0FF1, value, "REC_CTRL reads back");
    note($sformatf(
         "recctrl p=%0d enable=%0d max_narrow=%0d max_warm=%0d", phase, enable, max_narrow, max_warm
         ));
  endtask

  // Cross-correlation settings and the strong channels of the L1/E1 table.
  task xc_settings(input int len, input int hi, input int lo, input int windows, input int gap,
                   input int tol, input int bit_samples, input int strong_channels[$]);
    logic [31:0] table_a;
    logic [31:0] table_b;
    table_a = '0;
    table_b = '0;
    foreach (strong_channels[i]) begin
      if (i < 4) table_a[8*i+:8] = 8'h80 | 8'(strong_channels[i]);
      else table_b[8*(i-4)+:8] = 8'h80 | 8'(strong_channels[i]);
    end
    reg_write(REG_XC_CTRL,
              (32'(len) & 32'h3F) | ((32'(hi) & 32'h3F) << 8) |
                  ((32'(lo) & 32'h3F) << 16) | ((32'(windows) & 32'hFF) << 24));
    reg_write(REG_XC_GAP, 32'(gap));
    reg_write(REG_XC_TOL, 32'(tol));
    reg_write(REG_XC_MOD, 32'h0);
    reg_write(REG_XC_INV, 32'h0);
    reg_write(REG_XC_BIT, 32'(bit_samples));
    reg_write(REG_XC_TABLE_L1_A, table_a);
    reg_write(REG_XC_TABLE_L1_B, table_b);
    note($sformatf(
         "xc p=%0d len=%0d hi=%0d lo=%0d windows=%0d gap=%0d tol=%0d bit=%0d table=%h%h",
         phase,
         len,
         hi,
         lo,
         windows,
         gap,
         tol,
         bit_samples,
         table_b,
         table_a
         ));
  endtask

  // CH_STATE of a channel; the tag the sequencer or an acquisition arm gave
  // it becomes the host's view, so the next host command counts from it.
  task sync_tag(input int ch, output logic [31:0] state);
    reg_read(REG_CH_STATE + 16'(4 * ch), state);
    tag_by_ch[ch] = int'(state[7:0]);
    note($sformatf("chstate p=%0d ch=%0d tag=%0d run=%0d", phase, ch, state[7:0], state[8]));
  endtask

  task read_lock_state(input int ch, output logic [31:0] value);
    reg_read(REG_LOCK_STATE + 16'(4 * ch), value);
    note($sformatf(
         "lockstate p=%0d ch=%0d tag=%0d cn0_valid=%0d cn0=%0d flags=%0d",
         phase,
         ch,
         value[7:0],
         value[8],
         value[23:16],
         value[31:24]
         ));
  endtask

  task read_rec_maps(output logic [59:0] req, output logic [59:0] waiting,
                     output logic [59:0] acq_req);
    logic [31:0] lo;
    logic [31:0] hi;
    reg_read(REG_REC_REQ_LO, lo);
    reg_read(REG_REC_REQ_HI, hi);
    req = {hi[27:0], lo};
    reg_read(REG_REC_WAIT_LO, lo);
    reg_read(REG_REC_WAIT_HI, hi);
    waiting = {hi[27:0], lo};
    reg_read(REG_ACQ_REQ_LO, lo);
    reg_read(REG_ACQ_REQ_HI, hi);
    acq_req = {hi[27:0], lo};
    note($sformatf("recmap p=%0d req=%h wait=%h acq_req=%h", phase, req, waiting, acq_req));
  endtask

  // Polls a register every 20 us until (value & mask) == expected, or a
  // timeout; returns whether it was seen.
  task poll_reg(input logic [15:0] addr, input logic [31:0] mask, input logic [31:0] expected,
                input real timeout_us, output bit seen);
    logic [31:0] value;
    longint unsigned limit;
    limit = u_fe.edge_count + longint'(timeout_us * FS_HZ * 1.0e-6);
    seen  = 0;
    forever begin
      reg_read(addr, value);
      if ((value & mask) == expected) begin
        seen = 1;
        break;
      end
      if (u_fe.edge_count >= limit) break;
      wait_us(20.0);
    end
  endtask

  // Interrupt status bits 10 and 11, logged for the checker.
  task note_irq_status(input string when, output logic [31:0] status);
    reg_read(REG_IRQ_STATUS, status);
    note($sformatf("irqstat p=%0d when=%s status=%0d", phase, when, status));
  endtask

endclass
