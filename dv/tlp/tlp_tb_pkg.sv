// Channel model of the loop processor testbench: a true signal, the engine NCO and its dumps.
package tlp_tb_pkg;
  import sgn_pkg::*;

  localparam real SAMPLE_RATE = 61.38e6;
  localparam real CHIP_RATE = 1.023e6;
  localparam real CARRIER_L1 = 1575.42e6;
  localparam real PHASE_ONE = 4294967296.0;
  localparam real TWO_PI = 6.283185307179586;
  localparam real TABLE_GAIN = 7.07;  // carrier table magnitude of the engine
  localparam real NOISE_SIGMA = 2.0;  // per component and sample, conditioned units
  localparam int CODE_LEN = 1023;
  localparam longint PERIOD_PHASE = longint'(CODE_LEN) << 32;
  localparam int BIT_EPOCHS = 20;
  localparam int NUM_EDGES = 10;
  localparam int NUM_SEGMENTS = NUM_EDGES - 1;
  localparam int NUM_SIGNAL_TAPS = 5;
  localparam int MAX_SEGMENTS = 3 * NUM_SIGNAL_TAPS;  // room for a subclass with finer windows
  localparam int HALF_EPOCH = 1 << (EPOCH_W - 1);

  // Code rates outside half to twice the nominal rate would stall or race the
  // epoch loop, so a wild update is clamped here and counted.
  localparam longint CODE_RATE_LOW = 35791394;
  localparam longint CODE_RATE_HIGH = 143165577;

  // GAUSSIAN NOISE
  function automatic real uniform_open();
    return (real'($urandom) + 1.0) / (PHASE_ONE + 1.0);
  endfunction

  function automatic real gauss();
    real radius;
    radius = $sqrt(-2.0 * $ln(uniform_open()));
    return radius * $cos(TWO_PI * uniform_open());
  endfunction

  function automatic int round_int(input real value);
    return (value >= 0.0) ? $rtoi(value + 0.5) : -$rtoi(0.5 - value);
  endfunction

  class tlp_channel;
    int ch;
    logic [TAG_W-1:0] tag;
    logic active;
    logic pilot;
    int bit_edge;

    // TRUE SIGNAL
    real amplitude;
    real doppler;  // Hz at sample 0
    real doppler_rate;  // Hz per second
    real carrier_origin;  // cycles of the NCO carrier origin on the true phase
    real code_origin;  // chips of the NCO code origin on the true code phase
    int bit_sign;

    // CODE
    longint period_phase;  // 2^-32 chip per epoch
    int bit_epochs;

    // TAP NOISE STRUCTURE
    real tap_offset[NUM_SIGNAL_TAPS];
    int num_segments;
    real segment_sigma[MAX_SEGMENTS];
    real segment_weight[NUM_SIGNAL_TAPS][MAX_SEGMENTS];

    // ENGINE NCO
    real start;  // absolute sample index of the epoch start
    longint code_phase;  // 2^-32 chip since the arm
    longint carrier;  // 2^-32 cycle since the arm
    logic signed [RATE_W-1:0] carr_rate;
    logic [RATE_W-1:0] code_rate;
    logic signed [RATE_W-1:0] arm_carr_rate;
    logic [RATE_W-1:0] arm_code_rate;
    logic [EPOCH_W-1:0] epoch;
    int count;
    int arm_epoch_count;  // data bits follow the unwrapped epoch count
    logic lost_pending;
    int clamped;

    // PENDING RATE UPDATE
    logic pending;
    logic [EPOCH_W-1:0] pending_epoch;
    logic [EPOCH_W-1:0] pending_seen;
    logic signed [RATE_W-1:0] pending_carr;
    logic [RATE_W-1:0] pending_code;

    // LAST DUMP ERRORS
    real code_error;  // chips, true minus prompt, at mid-epoch
    real carrier_error;  // cycles, true minus NCO, at mid-epoch

    function new(input int ch_index, input real cn0_dbhz, input real doppler_hz,
                 input real rate_hz_s, input logic is_pilot, input int edge_epoch,
                 input int half_narrow, input int half_wide);
      ch = ch_index;
      amplitude =
          $sqrt(2.0 * NOISE_SIGMA * NOISE_SIGMA * (10.0 ** (cn0_dbhz / 10.0)) / SAMPLE_RATE);
      doppler = doppler_hz;
      doppler_rate = rate_hz_s;
      pilot = is_pilot;
      bit_edge = edge_epoch;
      bit_sign = 1;
      active = 1'b0;
      clamped = 0;
      period_phase = PERIOD_PHASE;
      bit_epochs = BIT_EPOCHS;
      tap_offset[0] = real'(half_wide) / 256.0;
      tap_offset[1] = real'(half_narrow) / 256.0;
      tap_offset[2] = 0.0;
      tap_offset[3] = -real'(half_narrow) / 256.0;
      tap_offset[4] = -real'(half_wide) / 256.0;
      build_segments();
    endfunction

    // Tap noise is white noise integrated over a one-chip window around each
    // tap, so taps closer than a chip share the overlap of their windows.
    virtual function void build_segments();
      real edges[NUM_EDGES];
      real swap;
      for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
        edges[2*tap]   = tap_offset[tap] - 0.5;
        edges[2*tap+1] = tap_offset[tap] + 0.5;
      end
      for (int outer = 0; outer < NUM_EDGES; outer++) begin
        for (int inner = 0; inner + 1 < NUM_EDGES - outer; inner++) begin
          if (edges[inner] > edges[inner+1]) begin
            swap = edges[inner];
            edges[inner] = edges[inner+1];
            edges[inner+1] = swap;
          end
        end
      end
      num_segments = NUM_SEGMENTS;
      for (int segment = 0; segment < NUM_SEGMENTS; segment++) begin
        segment_sigma[segment] = $sqrt(edges[segment+1] - edges[segment]);
        for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
          segment_weight[tap][segment] =
              ((edges[segment] >= tap_offset[tap] - 0.5 - 1e-9) &&
               (edges[segment+1] <= tap_offset[tap] + 0.5 + 1e-9)) ? 1.0 : 0.0;
        end
      end
    endfunction

    // Correlation of a tap placed offset chips ahead of the true code phase.
    virtual function real correlation(input real offset);
      real value;
      value = 1.0 - ((offset >= 0.0) ? offset : -offset);
      return (value < 0.0) ? 0.0 : value;
    endfunction

    // Signal amplitude over the samples from..to, relative to the nominal.
    virtual function real signal_scale(input real from, input real to);
      return 1.0;
    endfunction

    // Code rate of the NCO over the current epoch.
    virtual function longint epoch_code_rate();
      return longint'(code_rate);
    endfunction

    // Gain of the noise on the five signal taps.
    virtual function real noise_gain();
      return 1.0;
    endfunction

    // Noise tap of one dump.
    virtual function acc_pair_t noise_tap(input real noise_scale);
      acc_pair_t pair;
      pair.i = ACC_W'(round_int(noise_scale * gauss()));
      pair.q = ACC_W'(round_int(noise_scale * gauss()));
      return pair;
    endfunction

    // TRUE SIGNAL
    function real elapsed(input real sample);
      return sample / SAMPLE_RATE;
    endfunction

    function real true_carrier(input real sample);
      real t;
      t = elapsed(sample);
      return doppler * t + 0.5 * doppler_rate * t * t;
    endfunction

    function real true_code(input real sample);
      return CHIP_RATE * elapsed(sample) + CHIP_RATE / CARRIER_L1 * true_carrier(sample);
    endfunction

    function real true_freq(input real sample);
      return (doppler + doppler_rate * elapsed(sample)) / SAMPLE_RATE;
    endfunction

    // START
    // Arms at the given absolute sample with a code and frequency error, a
    // random carrier phase and the given epoch count.
    function void arm(input real at_sample, input logic [TAG_W-1:0] new_tag, input real code_err,
                      input real freq_err, input logic [EPOCH_W-1:0] arm_epoch);
      real arm_doppler;
      tag = new_tag;
      active = 1'b1;
      start = at_sample;
      code_phase = 0;
      carrier = 0;
      count = 0;
      epoch = arm_epoch;
      arm_epoch_count = int'(arm_epoch);
      pending = 1'b0;
      lost_pending = 1'b0;
      code_origin = true_code(at_sample) - code_err;
      carrier_origin = true_carrier(at_sample) - real'($urandom) / PHASE_ONE;
      arm_doppler = doppler + doppler_rate * elapsed(at_sample) + freq_err;
      arm_carr_rate = RATE_W'(round_int(arm_doppler / SAMPLE_RATE * PHASE_ONE));
      arm_code_rate = RATE_W
          '($rtoi(CHIP_RATE * (1.0 + arm_doppler / CARRIER_L1) / SAMPLE_RATE * PHASE_ONE + 0.5));
      carr_rate = arm_carr_rate;
      code_rate = arm_code_rate;
    endfunction

    // Rate update accepted by the arbiter. It is seen at a read-ahead in the
    // epoch after the dump it came from, and it replaces an earlier one that
    // has not taken effect.
    function void take_update(input logic [EPOCH_W-1:0] upd_epoch,
                              input logic signed [RATE_W-1:0] upd_carr,
                              input logic [RATE_W-1:0] upd_code);
      pending = 1'b1;
      pending_epoch = upd_epoch;
      pending_seen = epoch;
      pending_carr = upd_carr;
      pending_code = upd_code;
    endfunction

    // DUMP OF THE CURRENT EPOCH
    function dump_t next_dump();
      dump_t dump;
      longint rate;
      longint span;
      real middle;
      real freq_error;
      real beat;
      real envelope;
      real noise_scale;
      real value;
      real noise_i[NUM_SIGNAL_TAPS];
      real noise_q[NUM_SIGNAL_TAPS];
      real part_i;
      real part_q;
      logic begun;
      logic [EPOCH_W-1:0] next_epoch;

      rate = epoch_code_rate();
      if (rate < CODE_RATE_LOW || rate > CODE_RATE_HIGH) begin
        rate = (rate < CODE_RATE_LOW) ? CODE_RATE_LOW : CODE_RATE_HIGH;
        clamped++;
      end
      span = (period_phase * longint'(count + 1) - code_phase + rate - 1) / rate;

      // ERRORS AT MID-EPOCH
      middle = start + real'(span) / 2.0;
      carrier_error = true_carrier(middle) - carrier_origin -
          (real'(carrier) + real'(carr_rate) * real'(span) / 2.0) / PHASE_ONE;
      code_error = true_code(middle) - code_origin -
          (real'(code_phase) + real'(rate) * real'(span) / 2.0) / PHASE_ONE;
      freq_error = true_freq(middle) - real'(carr_rate) / PHASE_ONE;

      // CORRELATOR TAPS
      if (!pilot && ((arm_epoch_count + count - bit_edge) % bit_epochs == 0))
        bit_sign = ($urandom % 2 == 0) ? 1 : -1;
      beat = 3.141592653589793 * freq_error * real'(span);
      envelope = (beat == 0.0) ? 1.0 : $sin(beat) / beat;
      envelope = envelope * amplitude * TABLE_GAIN * real'(span) * real'(bit_sign) *
          signal_scale(start, start + real'(span));
      noise_scale = NOISE_SIGMA * TABLE_GAIN * $sqrt(real'(span));
      for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
        noise_i[tap] = 0.0;
        noise_q[tap] = 0.0;
      end
      for (int segment = 0; segment < num_segments; segment++) begin
        part_i = gauss() * segment_sigma[segment];
        part_q = gauss() * segment_sigma[segment];
        for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
          noise_i[tap] += segment_weight[tap][segment] * part_i;
          noise_q[tap] += segment_weight[tap][segment] * part_q;
        end
      end
      dump = '0;
      dump.ch = CH_W'(ch);
      dump.tag = tag;
      dump.epoch = epoch;
      dump.idx = IDX_W'(longint'(start) + span);
      for (int tap = 0; tap < NUM_SIGNAL_TAPS; tap++) begin
        value = envelope * correlation(tap_offset[tap] - code_error);
        dump.acc[tap].i = ACC_W'(round_int(value * $cos(TWO_PI * carrier_error) +
                                           noise_gain() * noise_scale * noise_i[tap]));
        dump.acc[tap].q = ACC_W'(round_int(value * $sin(TWO_PI * carrier_error) +
                                           noise_gain() * noise_scale * noise_q[tap]));
      end
      dump.acc[TAP_N] = noise_tap(noise_scale);
      dump.flags.first = (count == 0);
      dump.flags.dump_lost = lost_pending;
      lost_pending = 1'b0;

      // ADVANCE TO THE DUMP SAMPLE
      code_phase += span * rate;
      carrier += span * longint'(carr_rate);
      start += real'(span);
      count++;
      next_epoch = epoch + 1'b1;

      // RATES AT THE DUMP SAMPLE
      // An update tagged t applies from the first sample of epoch t. It is
      // late only when epoch t had begun when it arrived, and then applies
      // here with the late flag on this dump.
      if (pending) begin
        begun = EPOCH_W'(pending_seen - pending_epoch) < EPOCH_W'(HALF_EPOCH);
        if (begun || pending_epoch == next_epoch) begin
          carr_rate = pending_carr;
          code_rate = pending_code;
          pending   = 1'b0;
          if (begun) dump.flags.late = 1'b1;
        end
      end
      epoch = next_epoch;
      return dump;
    endfunction
  endclass

endpackage
