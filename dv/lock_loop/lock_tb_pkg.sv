// Channel model of the lock loop testbench: outages, BOC(1,1), E1 timing, code offsets and arms.
package lock_tb_pkg;
  import sgn_pkg::*;
  import tlp_tb_pkg::*;

  localparam int CA_CODE_LEN = 1023;
  localparam int E1_CODE_LEN = 4092;
  localparam int CA_BIT_EPOCHS = 20;
  localparam int E1_BIT_EPOCHS = 1;
  localparam real TARGET_ONE = 65536.0;  // 48.16 and 24.16 fixed point
  localparam int MAX_SEC = SEC_LEN;

  class lock_channel extends tlp_channel;
    int code_len;
    logic boc;
    logic clean;  // no noise on the signal taps, a fixed noise tap

    // TRUE SIGNAL STRUCTURE
    // True epoch n starts where the true code phase is n code lengths. Data
    // bits change at true epochs n with n mod bit_epochs equal to bit_phase,
    // and the secondary chip of true epoch n is sec_code[(n + sec_phase) mod S].
    int bit_phase;
    int sec_len;
    logic [MAX_SEC-1:0] sec_code;
    int sec_phase;
    int true_epoch;  // true epoch of the channel's current NCO epoch
    int engine_sec;  // secondary index the engine uses in the current epoch

    // OUTAGE
    real outage_from;
    real outage_to;

    // CODE OFFSET
    logic ofs_active;  // the current epoch runs with the offset
    logic signed [RATE_W-1:0] ofs_active_rate;
    logic ofs_pending;
    logic [EPOCH_W-1:0] ofs_epoch;
    logic [EPOCH_W-1:0] ofs_seen;
    logic signed [RATE_W-1:0] ofs_rate;
    logic ofs_sec_set;
    logic [SEC_W-1:0] ofs_sec_idx;
    int slewed_dumps;

    function new(input int ch_index, input real cn0_dbhz, input real doppler_hz,
                 input real rate_hz_s, input logic is_pilot, input int half_narrow,
                 input int half_wide, input int length, input logic is_boc);
      super.new(ch_index, cn0_dbhz, doppler_hz, rate_hz_s, is_pilot, 0, half_narrow, half_wide);
      code_len = length;
      period_phase = longint'(length) << 32;
      bit_epochs = (length == E1_CODE_LEN) ? E1_BIT_EPOCHS : CA_BIT_EPOCHS;
      boc = is_boc;
      clean = 1'b0;
      bit_phase = 0;
      sec_len = 1;
      sec_code = '0;
      sec_phase = 0;
      true_epoch = 0;
      engine_sec = 0;
      outage_from = -1.0;
      outage_to = -1.0;
      ofs_active = 1'b0;
      ofs_pending = 1'b0;
      slewed_dumps = 0;
      build_segments();
    endfunction

    // BOC(1,1) noise is white noise weighted +1 over the first half of a
    // one-chip window and -1 over the second half, so two taps share the
    // BOC correlation of their spacing.
    virtual function void build_segments();
      real edges  [MAX_SEGMENTS+1];
      real swap;
      real middle;
      real offset;
      if (!boc) begin
        super.build_segments();
        return;
      end
      for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
        edges[3*tap]   = tap_offset[tap] - 0.5;
        edges[3*tap+1] = tap_offset[tap];
        edges[3*tap+2] = tap_offset[tap] + 0.5;
      end
      for (int outer = 0; outer < MAX_SEGMENTS; outer++) begin
        for (int inner = 0; inner + 1 < MAX_SEGMENTS - outer; inner++) begin
          if (edges[inner] > edges[inner+1]) begin
            swap = edges[inner];
            edges[inner] = edges[inner+1];
            edges[inner+1] = swap;
          end
        end
      end
      num_segments = MAX_SEGMENTS - 1;
      for (int segment = 0; segment < num_segments; segment++) begin
        segment_sigma[segment] = $sqrt(edges[segment+1] - edges[segment]);
        middle = 0.5 * (edges[segment] + edges[segment+1]);
        for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
          offset = middle - tap_offset[tap];
          if (offset >= -0.5 && offset < 0.0) segment_weight[tap][segment] = 1.0;
          else if (offset >= 0.0 && offset < 0.5) segment_weight[tap][segment] = -1.0;
          else segment_weight[tap][segment] = 0.0;
        end
      end
    endfunction

    virtual function real correlation(input real offset);
      real magnitude;
      if (!boc) return super.correlation(offset);
      magnitude = (offset >= 0.0) ? offset : -offset;
      if (magnitude <= 0.5) return 1.0 - 3.0 * magnitude;
      if (magnitude <= 1.0) return magnitude - 1.0;
      return 0.0;
    endfunction

    // Fraction of the span outside the outage, with the secondary chip of the
    // true epoch against the one the engine wipes off.
    virtual function real signal_scale(input real from, input real to);
      real covered;
      real low;
      real high;
      real scale;
      covered = 0.0;
      if (outage_to > outage_from) begin
        low  = (from > outage_from) ? from : outage_from;
        high = (to < outage_to) ? to : outage_to;
        if (high > low) covered = high - low;
      end
      scale = (to > from) ? 1.0 - covered / (to - from) : 1.0;
      if (sec_len > 1 && (sec_code[true_sec_index()] != sec_code[engine_sec])) scale = -scale;
      return scale;
    endfunction

    virtual function longint epoch_code_rate();
      return longint'(code_rate) + (ofs_active ? longint'(ofs_active_rate) : 64'sd0);
    endfunction

    virtual function real noise_gain();
      return clean ? 0.0 : 1.0;
    endfunction

    virtual function acc_pair_t noise_tap(input real noise_scale);
      acc_pair_t pair;
      real angle;
      if (!clean) return super.noise_tap(noise_scale);
      angle  = TWO_PI * real'($urandom) / PHASE_ONE;
      pair.i = ACC_W'(round_int(noise_scale * $cos(angle)));
      pair.q = ACC_W'(round_int(noise_scale * $sin(angle)));
      return pair;
    endfunction

    function int true_sec_index();
      int value;
      value = (true_epoch + sec_phase) % sec_len;
      return (value < 0) ? value + sec_len : value;
    endfunction

    // Sample index of the next dump, without advancing.
    function real next_dump_sample();
      longint rate;
      rate = epoch_code_rate();
      if (rate < CODE_RATE_LOW) rate = CODE_RATE_LOW;
      if (rate > CODE_RATE_HIGH) rate = CODE_RATE_HIGH;
      return start + real'((period_phase * longint'(count + 1) - code_phase + rate - 1) / rate);
    endfunction

    // Code error in chips at a sample, true minus prompt.
    function real code_error_at(input real sample);
      return true_code(sample) - code_origin - real'(code_phase) / PHASE_ONE -
          real'(epoch_code_rate()) * (sample - start) / PHASE_ONE;
    endfunction

    // DUMP
    function dump_t next_dump();
      dump_t dump;
      logic  slewed_now;
      logic  begun;
      slewed_now = ofs_active;
      dump = super.next_dump();
      true_epoch++;
      if (slewed_now) begin
        dump.flags.slewed = 1'b1;
        slewed_dumps++;
      end
      ofs_active = 1'b0;
      if (sec_len > 1) engine_sec = (engine_sec + 1) % sec_len;

      // An offset tagged t is active from the first sample of epoch t. Seen
      // after epoch t had begun, it is active in the next epoch instead, and
      // the dump that starts it carries the late flag.
      if (ofs_pending) begin
        begun = EPOCH_W'(ofs_seen - ofs_epoch) < EPOCH_W'(HALF_EPOCH);
        if (begun || ofs_epoch == epoch) begin
          ofs_active = 1'b1;
          ofs_active_rate = ofs_rate;
          if (ofs_sec_set && sec_len > 1) engine_sec = int'(ofs_sec_idx) % sec_len;
          ofs_pending = 1'b0;
          if (begun) dump.flags.late = 1'b1;
        end
      end
      return dump;
    endfunction

    // COMMANDS THROUGH THE ARBITER
    function void take_offset(input code_ofs_t ofs);
      ofs_pending = 1'b1;
      ofs_epoch = ofs.epoch;
      ofs_seen = epoch;
      ofs_rate = ofs.ofs_rate;
      ofs_sec_set = ofs.sec_set;
      ofs_sec_idx = ofs.sec_idx;
    endfunction

    function void stop(input logic [TAG_W-1:0] new_tag);
      tag = new_tag;
      active = 1'b0;
      pending = 1'b0;
      ofs_pending = 1'b0;
      ofs_active = 1'b0;
    endfunction

    // Arm at the first target at or after the sample now, with the engine's
    // start rule: the prompt chip is 0 at the start sample s, with fraction
    // ((s * 2^16 - target) * code_rate) >> 16.
    function void arm_command(input chan_arm_t arm, input logic [TAG_W-1:0] new_tag,
                              input real now);
      longint unsigned target;
      longint unsigned step;
      longint start_sample;
      longint fraction;
      logic [EPOCH_W-1:0] arm_epoch;
      int arm_sec;
      real target_sample;
      real code_at_target;
      int nearest;
      target = longint'(arm.target);
      step = longint'(arm.period);
      arm_epoch = arm.epoch;
      arm_sec = int'(arm.sec_idx);
      while (real'((target + 64'hFFFF) >> 16) < now) begin
        target += step;
        arm_epoch++;
        arm_sec++;
      end
      start_sample = longint'((target + 64'hFFFF) >> 16);
      fraction = longint'((((longint'(start_sample) << 16) - longint'(target)) *
                           longint'(arm.code_rate)) >>> 16);
      target_sample = real'(target) / TARGET_ONE;
      code_at_target = true_code(target_sample);
      nearest = $rtoi(code_at_target / real'(code_len) + 0.5);

      super.arm(real'(start_sample), new_tag, 0.0, 0.0, arm_epoch);
      code_phase = fraction;
      code_origin = real'(nearest) * real'(code_len);
      carr_rate = arm.carr_rate;
      arm_carr_rate = arm.carr_rate;
      code_rate = arm.code_rate;
      arm_code_rate = arm.code_rate;
      true_epoch = nearest;
      arm_epoch_count = nearest;
      bit_edge = bit_phase;
      engine_sec = (sec_len > 1) ? arm_sec % sec_len : 0;
      ofs_pending = 1'b0;
      ofs_active = (arm.code_ofs != 0);
      ofs_active_rate = arm.code_ofs;
    endfunction

    // ARM FOR A GIVEN ERROR
    // Target of the true epoch that starts at or after the sample after,
    // moved by code_err chips (positive: the NCO epoch starts late, so the
    // true code is ahead of the prompt).
    function chan_arm_t arm_for(input real after, input real code_err, input real freq_err,
                                output int epoch_number);
      chan_arm_t arm;
      real freq;
      real rate_chips;
      real boundary;
      real sample;
      int number;
      freq = true_freq(after) * SAMPLE_RATE;
      rate_chips = CHIP_RATE * (1.0 + freq / CARRIER_L1) / SAMPLE_RATE;
      number = $rtoi(true_code(after) / real'(code_len)) + 1;
      boundary = real'(number) * real'(code_len);
      sample = after + (boundary - true_code(after)) / rate_chips;
      for (int step = 0; step < 3; step++) begin
        sample = sample + (boundary - true_code(sample)) / rate_chips;
      end
      sample = sample + code_err / rate_chips;
      arm = '0;
      arm.target = (IDX_W + TGT_FRAC_W)'(longint'(sample * TARGET_ONE));
      arm.period = (PERIOD_INT_W + TGT_FRAC_W)'(
          longint'(real'(code_len) / rate_chips * TARGET_ONE));
      arm.epoch = '0;
      arm.sec_idx = '0;
      arm.carr_rate = RATE_W'(round_int((freq + freq_err) / SAMPLE_RATE * PHASE_ONE));
      arm.code_rate = RATE_W'($rtoi(CHIP_RATE * (1.0 + (freq + freq_err) / CARRIER_L1) /
                                    SAMPLE_RATE * PHASE_ONE + 0.5));
      arm.code_ofs = '0;
      epoch_number = number;
      return arm;
    endfunction
  endclass

endpackage
