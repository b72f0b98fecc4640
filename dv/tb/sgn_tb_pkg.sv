// Testbench types, register map and signal generator of the outside world.
package sgn_tb_pkg;

  // REGISTER MAP
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_VERSION = 16'h0004;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_SAMPLE_INDEX_LO = 16'h0010;
  localparam logic [15:0] REG_SAMPLE_INDEX_HI = 16'h0014;
  localparam logic [15:0] REG_GAP_COUNT = 16'h0018;
  localparam logic [15:0] REG_GAP_SAMPLES = 16'h001C;
  localparam logic [15:0] REG_DUMP_LOST = 16'h0020;
  localparam logic [15:0] REG_STALL_LIMIT = 16'h0024;
  localparam logic [15:0] REG_EVENT_DROP = 16'h0028;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0100;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0104;
  localparam logic [15:0] REG_DC_CTRL = 16'h0200;
  localparam logic [15:0] REG_BLANK_CTRL = 16'h0204;
  localparam logic [15:0] REG_AGC_CTRL = 16'h0208;
  localparam logic [15:0] REG_AGC_SEQ = 16'h020C;
  localparam logic [15:0] REG_AGC_L1_BASE = 16'h0210;
  localparam logic [15:0] REG_AGC_L5_BASE = 16'h0230;
  localparam logic [15:0] REG_CMD = 16'h0400;
  localparam logic [15:0] REG_CMD_STATUS = 16'h0404;
  localparam logic [15:0] REG_CODE_CTRL = 16'h0410;
  localparam logic [15:0] REG_CODE_LEN = 16'h0414;
  localparam logic [15:0] REG_LFSR1_POLY = 16'h0418;
  localparam logic [15:0] REG_LFSR1_CTRL = 16'h041C;
  localparam logic [15:0] REG_LFSR2_POLY = 16'h0420;
  localparam logic [15:0] REG_LFSR2_CTRL = 16'h0424;
  localparam logic [15:0] REG_SPACING = 16'h0428;
  localparam logic [15:0] REG_SEC_CODE0 = 16'h0430;
  localparam logic [15:0] REG_ARM_TARGET_FRAC = 16'h0440;
  localparam logic [15:0] REG_ARM_TARGET_LO = 16'h0444;
  localparam logic [15:0] REG_ARM_TARGET_HI = 16'h0448;
  localparam logic [15:0] REG_ARM_PERIOD_FRAC = 16'h044C;
  localparam logic [15:0] REG_ARM_PERIOD_INT = 16'h0450;
  localparam logic [15:0] REG_ARM_EPOCH = 16'h0454;
  localparam logic [15:0] REG_ARM_CARR_RATE = 16'h0458;
  localparam logic [15:0] REG_ARM_CODE_RATE = 16'h045C;
  localparam logic [15:0] REG_ARM_CODE_OFS = 16'h0460;
  localparam logic [15:0] REG_UPD_CARR_RATE = 16'h0470;
  localparam logic [15:0] REG_UPD_CODE_RATE = 16'h0474;
  localparam logic [15:0] REG_UPD_EPOCH = 16'h0478;
  localparam logic [15:0] REG_OFS_RATE = 16'h0480;
  localparam logic [15:0] REG_OFS_EPOCH = 16'h0484;
  localparam logic [15:0] REG_CH_STATE = 16'h0500;
  localparam logic [15:0] REG_CODE_ADDR = 16'h0800;
  localparam logic [15:0] REG_CODE_DATA_LO = 16'h0804;
  localparam logic [15:0] REG_CODE_DATA_HI = 16'h0808;
  localparam logic [15:0] REG_DMA_CTRL = 16'h0900;
  localparam logic [15:0] REG_DMA_STATUS = 16'h0904;
  localparam logic [15:0] REG_RING_BASE_LO = 16'h0908;
  localparam logic [15:0] REG_RING_BASE_HI = 16'h090C;
  localparam logic [15:0] REG_RING_SIZE_LOG2 = 16'h0910;
  localparam logic [15:0] REG_RD_PTR = 16'h0914;
  localparam logic [15:0] REG_WR_PTR = 16'h0918;
  localparam logic [15:0] REG_REC_DROP = 16'h091C;
  localparam logic [15:0] REG_CORR_EN_LO = 16'h0920;
  localparam logic [15:0] REG_CORR_EN_HI = 16'h0924;
  localparam logic [15:0] REG_ACQ_CTRL = 16'h0C00;
  localparam logic [15:0] REG_ACQ_IF = 16'h0C04;
  localparam logic [15:0] REG_ACQ_RS_RATE = 16'h0C08;
  localparam logic [15:0] REG_ACQ_RS_PERIOD = 16'h0C0C;
  localparam logic [15:0] REG_ACQ_STATUS = 16'h0C10;
  localparam logic [15:0] REG_ACQ_UNBROKEN = 16'h0C14;
  localparam logic [15:0] REG_ACQ_PUSH_DROP = 16'h0C18;
  localparam logic [15:0] REG_ACQ_JOBS_DONE = 16'h0C1C;
  localparam logic [15:0] REG_ACQ_REQ_LO = 16'h0C20;
  localparam logic [15:0] REG_ACQ_REQ_HI = 16'h0C24;
  localparam logic [15:0] REG_JOB_BASE = 16'h0C40;  // JOB_CODE to JOB_PER_AID
  localparam logic [15:0] REG_JOB_PUSH = 16'h0C84;
  localparam logic [15:0] REG_ACQ_RESULT0 = 16'h0CC0;
  localparam int JOB_REGS = 17;
  localparam int ACQ_RESULT_REGS = 16;

  // RATES
  localparam real FS_HZ = 61.38e6;
  localparam real CLK_HZ = 368.28e6;
  localparam real L1_HZ = 1575.42e6;
  localparam real L5_HZ = 1176.45e6;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TWO_POW_32 = 4294967296.0;
  localparam real TWO_POW_16 = 65536.0;

  // Set in a host access status when a reset ended the access
  localparam int HOST_ABORTED = 4;

  // DETERMINISTIC RANDOM SOURCE
  class sgn_tb_rng;
    local longint unsigned state;

    function new(longint unsigned seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state << 13;
      state ^= state >> 7;
      state ^= state << 17;
      return state;
    endfunction

    function int unsigned below(int unsigned limit);
      return int'(next64() % limit);
    endfunction

    function real uniform();
      return real'(next64() >> 11) / 9007199254740992.0;
    endfunction

    // Box-Muller, one value per call
    function real gauss();
      real u1;
      real u2;
      u1 = uniform();
      if (u1 < 1.0e-300) u1 = 1.0e-300;
      u2 = uniform();
      return $sqrt(-2.0 * $ln(u1)) * $cos(TWO_PI * u2);
    endfunction
  endclass

  // HOST VIEW OF ONE LFSR
  typedef struct {
    int unsigned taps;
    int unsigned init;
    int unsigned stages_m1;
    bit reload_en;
    int unsigned reload_idx;
  } tb_lfsr_t;

  // HOST VIEW OF ONE ACQUISITION JOB
  typedef struct {
    int unsigned id;
    bit reuse;
    bit size_16k;
    int unsigned k;
    int unsigned nbins;
    int unsigned excl;
    int unsigned prod_shift;
    int unsigned pwr_shift;
    int center;
    int step;
    int unsigned win_start;
    int unsigned win_len;
    int unsigned th_noise;
    int unsigned th_second;
    bit arm_en;
    int unsigned ch;
    int unsigned epoch;
    int unsigned sec_idx;
    int unsigned code_rate0;
    longint unsigned period0;
    int unsigned per_aid;
    bit use_mem;
    bit boc;
    int unsigned len_m1;
    int unsigned mem_base;
    tb_lfsr_t lfsr1;
    tb_lfsr_t lfsr2;
    int unsigned code_rate;
  } tb_acq_job_t;

  // SATELLITE
  class sgn_tb_sat;
    string name;
    bit band;  // 0 L1/E1, 1 L5/E5a
    bit boc;
    bit use_mem;  // memory code, else LFSR pair
    bit code[];
    int code_len;
    tb_lfsr_t lfsr1;
    tb_lfsr_t lfsr2;
    bit sec[];
    int sec_len;
    int bit_epochs;  // code periods per data bit
    bit data[];
    real chip_hz;
    real carrier_hz;
    real delay_chips;  // code phase at sample 0
    real doppler_hz;
    real doppler_rate_hz;
    real carr_phase0;  // cycles
    real if_hz;  // front-end IF, on the carrier only
    real cn0_dbhz;
    real amplitude;
    int block_start;  // blockage in samples, empty when stop <= start
    int block_stop;
    int mem_base;

    function new(string name_in);
      name = name_in;
      sec_len = 1;
      sec = new[1];
      sec[0] = 0;
      bit_epochs = 20;
      block_start = 0;
      block_stop = 0;
      if_hz = 0.0;
    endfunction

    // Code phase in chips, counted from the epoch that starts at chip 0.
    function real code_phase(real k);
      real t;
      real carr_cyc;
      t = k / FS_HZ;
      carr_cyc = doppler_hz * t + 0.5 * doppler_rate_hz * t * t;
      return delay_chips + chip_hz * t + carr_cyc * chip_hz / carrier_hz;
    endfunction

    function real carr_phase(real k);
      real t;
      t = k / FS_HZ;
      return carr_phase0 + (if_hz + doppler_hz) * t + 0.5 * doppler_rate_hz * t * t;
    endfunction

    // Code rate in chips per sample at sample k.
    function real code_rate(real k);
      real t;
      t = k / FS_HZ;
      return (chip_hz + (doppler_hz + doppler_rate_hz * t) * chip_hz / carrier_hz) / FS_HZ;
    endfunction

    function void add_to(input int k, inout real re, inout real im);
      real phase_chips;
      longint epoch;
      int chip;
      real frac;
      real sign;
      real arg;
      longint sec_index;
      longint bit_index;
      if (k >= block_start && k < block_stop) return;
      phase_chips = code_phase(real'(k));
      epoch = longint'($floor(phase_chips / real'(code_len)));
      chip = int'($floor(phase_chips - real'(epoch) * real'(code_len)));
      if (chip >= code_len) chip = code_len - 1;
      if (chip < 0) chip = 0;
      frac = phase_chips - $floor(phase_chips);
      sign = code[chip] ? -1.0 : 1.0;
      sec_index = ((epoch % sec_len) + sec_len) % sec_len;
      bit_index = (epoch >= 0) ? (epoch / bit_epochs) % data.size() : 0;
      if (sec[sec_index]) sign = -sign;
      if (data[bit_index]) sign = -sign;
      if (boc && frac >= 0.5) sign = -sign;
      arg = TWO_PI * carr_phase(real'(k));
      re += amplitude * sign * $cos(arg);
      im += amplitude * sign * $sin(arg);
    endfunction
  endclass

  // CODE TABLES
  class sgn_tb_codes;

    // Run a host-form Fibonacci LFSR as the interface specification defines it.
    static function void spec_lfsr(tb_lfsr_t cfg, int len, ref bit seq[]);
      int unsigned state;
      int unsigned stages;
      int unsigned mask;
      bit fb;
      stages = cfg.stages_m1 + 1;
      mask = (stages == 32) ? 32'hFFFF_FFFF : ((32'd1 << stages) - 1);
      seq = new[len];
      state = cfg.init & mask;
      for (int i = 0; i < len; i++) begin
        if (cfg.reload_en && i == int'(cfg.reload_idx)) state = cfg.init & mask;
        seq[i] = state[stages-1];
        fb = ^(state & cfg.taps);
        state = ((state << 1) | fb) & mask;
      end
    endfunction

    // GPS C/A from G1 and G2 with the phase-selector taps of the PRN.
    static function void ca_code(int prn, ref bit code[]);
      // verilog_format: off
      int sel_a[32] = '{2, 3, 4, 5, 1, 2, 1, 2, 3, 2, 3, 5, 6, 7, 8, 9,
                        1, 2, 3, 4, 5, 6, 1, 4, 5, 6, 7, 8, 1, 2, 3, 4};
      int sel_b[32] = '{6, 7, 8, 9, 9, 10, 8, 9, 10, 3, 4, 6, 7, 8, 9, 10,
                        4, 5, 6, 7, 8, 9, 3, 6, 7, 8, 9, 10, 6, 7, 8, 9};
      // verilog_format: on
      bit g1[1:10];
      bit g2[1:10];
      bit fb1;
      bit fb2;
      code = new[1023];
      for (int s = 1; s <= 10; s++) begin
        g1[s] = 1;
        g2[s] = 1;
      end
      for (int i = 0; i < 1023; i++) begin
        code[i] = g1[10] ^ g2[sel_a[prn-1]] ^ g2[sel_b[prn-1]];
        fb1 = g1[3] ^ g1[10];
        fb2 = g2[2] ^ g2[3] ^ g2[6] ^ g2[8] ^ g2[9] ^ g2[10];
        for (int s = 10; s > 1; s--) begin
          g1[s] = g1[s-1];
          g2[s] = g2[s-1];
        end
        g1[1] = fb1;
        g2[1] = fb2;
      end
    endfunction

    // L5-structured code: XA short-cycled at 8190 chips, XB from its own start
    // state (a stand-in, because the host owns the code tables).
    static function void l5_code(int unsigned xb_init, ref bit code[]);
      bit xa [1:13];
      bit xb [1:13];
      bit fa;
      bit fb;
      code = new[10230];
      for (int s = 1; s <= 13; s++) begin
        xa[s] = 1;
        xb[s] = xb_init[s-1];
      end
      for (int i = 0; i < 10230; i++) begin
        if (i == 8190) for (int s = 1; s <= 13; s++) xa[s] = 1;
        code[i] = xa[13] ^ xb[13];
        fa = xa[9] ^ xa[10] ^ xa[12] ^ xa[13];
        fb = xb[1] ^ xb[3] ^ xb[4] ^ xb[6] ^ xb[7] ^ xb[8] ^ xb[12] ^ xb[13];
        for (int s = 13; s > 1; s--) begin
          xa[s] = xa[s-1];
          xb[s] = xb[s-1];
        end
        xa[1] = fa;
        xb[1] = fb;
      end
    endfunction

    // Host form of a sequence generated by a register whose taps are known:
    // the start state holds the first outputs in reverse stage order.
    static function int unsigned init_from_seq(ref bit seq[], input int stages);
      int unsigned init;
      init = 0;
      for (int j = 0; j < stages; j++) init[j] = seq[stages-1-j];
      return init;
    endfunction

    static function void random_code(sgn_tb_rng rng, int len, ref bit code[]);
      code = new[len];
      foreach (code[i]) code[i] = rng.next64() & 1;
    endfunction

    static function void bits_from_word(longint unsigned word, int len, ref bit seq[]);
      seq = new[len];
      for (int i = 0; i < len; i++) seq[i] = word[len-1-i];
    endfunction
  endclass

  // SIGNAL GENERATOR
  class sgn_tb_sig_gen;
    sgn_tb_sat sats[$];
    sgn_tb_rng rng;
    real noise_sigma[2];  // per component, LSB
    real dc_offset[2];
    real pulse_amp;  // pulsed interference, LSB, both components
    int pulse_period;  // samples, 0 for none
    int pulse_width;
    int pulse_phase;
    bit pulse_band[2];

    function new(longint unsigned seed);
      rng = new(seed);
      noise_sigma[0] = 2.0;
      noise_sigma[1] = 2.0;
      dc_offset[0] = 0.0;
      dc_offset[1] = 0.0;
      pulse_period = 0;
      pulse_width = 0;
      pulse_phase = 0;
      pulse_amp = 0.0;
      pulse_band[0] = 0;
      pulse_band[1] = 0;
    endfunction

    // Amplitude from C/N0 against the complex noise of the band.
    function void add_sat(sgn_tb_sat sat);
      real sigma;
      sigma = noise_sigma[sat.band];
      sat.amplitude = $sqrt(2.0 * sigma * sigma * $pow(10.0, sat.cn0_dbhz / 10.0) / FS_HZ);
      if (sat.data.size() == 0) begin
        sat.data = new[64];
        foreach (sat.data[i]) sat.data[i] = rng.next64() & 1;
      end
      sats.push_back(sat);
    endfunction

    static function logic [3:0] quantize(real x);
      real q;
      q = $floor(x);
      if (q > 7.0) q = 7.0;
      if (q < -8.0) q = -8.0;
      return 4'(int'(q));
    endfunction

    // One sample of both bands: {l1_i, l1_q, l5_i, l5_q}.
    function logic [15:0] sample (int k);
      real re[2];
      real im[2];
      logic [15:0] word;
      for (int b = 0; b < 2; b++) begin
        re[b] = dc_offset[b] + noise_sigma[b] * rng.gauss();
        im[b] = dc_offset[b] + noise_sigma[b] * rng.gauss();
        if (pulse_period > 0 && pulse_band[b] && ((k + pulse_phase) % pulse_period) < pulse_width)
        begin
          re[b] += pulse_amp;
          im[b] -= pulse_amp;
        end
      end
      foreach (sats[s]) sats[s].add_to(k, re[sats[s].band], im[sats[s].band]);
      word = {quantize(re[0]), quantize(im[0]), quantize(re[1]), quantize(im[1])};
      return word;
    endfunction
  endclass

endpackage
