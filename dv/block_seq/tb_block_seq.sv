// Self-checking testbench of the block sequencer against a model of the block and gap rules.
module tb_block_seq;
  import sgn_pkg::*;

  timeunit 1ns; timeprecision 1ps;

  // TIMING BOUNDS
  // The specification fixes the slot bus timing but not the pipeline depth
  // between an arriving word and the sequencer's decisions, so the model
  // accepts these bounds and the driver keeps arrivals away from the cycles
  // where an unknown depth could change a decision.
  localparam int START_LAT_MAX = 8;  // block complete to slot 0 read-ahead when idle
  localparam int EVENT_LAT_MAX = 16;  // arrival or stall to its event
  localparam int STAT_LAT_MAX = 6;  // arrival to statistics and sample index
  localparam int GUARD_BEFORE = 7;
  localparam int GUARD_AFTER = 4;
  localparam int SLOT_CYCLES = BLOCK_LEN;
  localparam int BLOCK_CYCLES = CH_PER_ENGINE * SLOT_CYCLES;
  localparam int LAST_SAMPLE = BLOCK_CYCLES + SLOT_CYCLES - 1;  // from slot 0 read-ahead
  localparam int MAX_PRINTED = 60;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  // CLOCK AND DUT
  logic clk = 1'b0;
  always #1.3575 clk = ~clk;

  logic rst_n = 1'b0;
  logic in_valid = 1'b0;
  cond_word_t in_word = '0;
  logic in_stall = 1'b0;
  logic meas_arm = 1'b0;
  logic [IDX_W-1:0] meas_idx = '0;

  logic ra_start;
  logic [SLOT_W-1:0] ra_slot;
  blk_desc_t ra_desc;
  logic smp_valid;
  logic [SLOT_W-1:0] smp_slot;
  logic [OFF_W-1:0] smp_off;
  cond_smp_t smp;
  logic event_valid;
  event_t event_word;
  logic event_ready = 1'b1;
  logic [IDX_W-1:0] sample_idx;
  logic gap_pulse;
  logic time_lost_pulse;
  logic stall_pulse;
  logic [31:0] gap_count;
  logic [31:0] gap_samples;
  logic event_drop;
  logic [EVENT_DROP_W-1:0] event_drop_count;
  logic time_lost;
  logic meas_done;

  sgn_block_seq u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_valid           (in_valid),
      .i_word            (in_word),
      .i_stall           (in_stall),
      .i_meas_arm        (meas_arm),
      .i_meas_idx        (meas_idx),
      .o_ra_start        (ra_start),
      .o_ra_slot         (ra_slot),
      .o_ra_desc         (ra_desc),
      .o_smp_valid       (smp_valid),
      .o_smp_slot        (smp_slot),
      .o_smp_off         (smp_off),
      .o_smp             (smp),
      .o_event_valid     (event_valid),
      .o_event           (event_word),
      .i_event_ready     (event_ready),
      .o_sample_idx      (sample_idx),
      .o_gap_pulse       (gap_pulse),
      .o_time_lost_pulse (time_lost_pulse),
      .o_stall_pulse     (stall_pulse),
      .o_gap_count       (gap_count),
      .o_gap_samples     (gap_samples),
      .o_event_drop      (event_drop),
      .o_event_drop_count(event_drop_count),
      .o_time_lost       (time_lost),
      .o_meas_done       (meas_done)
  );

  // CHECK COUNTS
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  longint cycle = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= MAX_PRINTED) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // MODEL BLOCK
  class block_c;
    int number;
    cond_smp_t samples[BLOCK_LEN];
    logic [IDX_W-1:0] start_idx;
    bit marker_valid;
    int marker_off;
    longint marker_count;  // full merged count
    bit lost;  // block is time-lost
    logic [7:0] cause;
    bit meas_valid;
    int meas_off;
    longint complete_cycle;
    longint start_cycle;
    bit overdue_reported;

    function blk_desc_t desc();
      blk_desc_t d;
      d = '0;
      d.start_idx = start_idx;
      d.marker.valid = marker_valid;
      d.marker.off = OFF_W'(marker_off);
      d.marker.cnt = lost ? 8'd0 : DROP_W'(marker_count);
      d.marker.idx_cnt = (marker_count > 65535) ? 16'hFFFF : GAP_W'(marker_count);
      d.time_lost = lost;
      d.meas_valid = meas_valid;
      d.meas_off = OFF_W'(meas_off);
      return d;
    endfunction
  endclass

  typedef struct {
    event_code_e code;
    logic [IDX_W-1:0] idx;
    logic [31:0] arg;
    longint deadline;
  } exp_event_t;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    logic [OFF_W-1:0] off;
    cond_smp_t smp;
    int block;
  } exp_smp_t;

  typedef struct {
    logic [SLOT_W-1:0] slot;
    block_c block;
  } exp_ra_t;

  // MODEL STATE
  logic [IDX_W-1:0] next_idx;
  block_c writing;
  int write_off;
  block_c waiting[$];  // complete, processing not begun
  block_c active[$];  // begun, buffer not yet released
  longint last_start;  // slot 0 read-ahead of the newest begun block
  int block_number;
  bit gap_open;
  longint gap_count_open;
  bit gap_lost;
  logic [7:0] gap_cause;
  longint model_gap_count;
  longint model_gap_samples;
  bit model_time_lost;
  longint model_gap_pulses;
  longint model_lost_pulses;
  longint model_stall_pulses;
  longint model_meas_done;
  bit meas_pending;  // armed in the model, sample not reached
  logic [IDX_W-1:0] meas_target;
  exp_event_t exp_events[$];
  exp_ra_t exp_ra[longint];
  exp_smp_t exp_smp[longint];
  bit desc_held_valid;
  blk_desc_t desc_held;
  bit event_held;  // an event was offered and not taken in the last cycle
  event_t event_held_word;

  // Observed counts
  longint seen_event_drops;
  longint seen_gap_pulses;
  longint seen_lost_pulses;
  longint seen_stall_pulses;
  longint seen_meas_done;

  // Coverage of the rules the stimulus reached
  int unsigned cov_markers = 0;
  int unsigned cov_merges = 0;
  int unsigned cov_overrange = 0;
  int unsigned cov_no_buffer = 0;
  int unsigned cov_backlog = 0;
  int unsigned cov_lost[5];
  int unsigned cov_meas = 0;
  int unsigned cov_blocks = 0;
  int unsigned cov_exact_start = 0;
  int unsigned cov_late_start = 0;
  int unsigned cov_marker_zero = 0;
  int unsigned cov_resets = 0;
  int unsigned cov_guard_holds = 0;
  int unsigned cov_stall_with_word = 0;

  // Histories for outputs with an unspecified latency, newest first
  typedef struct {
    logic [IDX_W-1:0] next_idx;
    longint gap_count;
    longint gap_samples;
    longint gap_pulses;
    longint lost_pulses;
    longint stall_pulses;
    bit time_lost;
  } stat_t;
  stat_t history[STAT_LAT_MAX+1];

  function automatic stat_t model_stats();
    stat_t stats;
    stats.next_idx = next_idx;
    stats.gap_count = model_gap_count;
    stats.gap_samples = model_gap_samples;
    stats.gap_pulses = model_gap_pulses;
    stats.lost_pulses = model_lost_pulses;
    stats.stall_pulses = model_stall_pulses;
    stats.time_lost = model_time_lost;
    return stats;
  endfunction

  function automatic void push_history();
    for (int i = STAT_LAT_MAX; i > 0; i--) history[i] = history[i-1];
    history[0] = model_stats();
  endfunction

  function automatic void model_reset();
    next_idx  = '0;
    writing   = null;
    write_off = 0;
    waiting.delete();
    active.delete();
    last_start = -1_000_000;
    gap_open = 0;
    gap_count_open = 0;
    gap_lost = 0;
    gap_cause = 8'(TL_NONE);
    model_gap_count = 0;
    model_gap_samples = 0;
    model_time_lost = 0;
    model_gap_pulses = 0;
    model_lost_pulses = 0;
    model_stall_pulses = 0;
    model_meas_done = 0;
    meas_pending = 0;
    exp_events.delete();
    exp_ra.delete();
    exp_smp.delete();
    desc_held_valid = 0;
    event_held = 0;
    seen_event_drops = 0;
    seen_gap_pulses = 0;
    seen_lost_pulses = 0;
    seen_stall_pulses = 0;
    seen_meas_done = 0;
    foreach (history[i]) history[i] = model_stats();
  endfunction

  // Buffers held at cycle now: the block being written, the complete ones
  // and the begun ones up to the last sample of their slot 5.
  function automatic int buffers_held(longint now);
    int held = waiting.size() + (writing != null ? 1 : 0);
    foreach (active[i]) if (active[i].start_cycle + LAST_SAMPLE >= now) held++;
    return held;
  endfunction

  function automatic void drop_released(longint now);
    while (active.size() > 0 && active[0].start_cycle + LAST_SAMPLE < now)
    void'(active.pop_front());
  endfunction

  // Earliest and latest slot 0 read-ahead of the next waiting block.
  function automatic void start_window(output longint lo, output longint hi);
    longint ready = last_start + BLOCK_CYCLES;
    longint done = waiting[0].complete_cycle;
    lo = (ready > done + 1) ? ready : done + 1;
    hi = (ready > done + START_LAT_MAX) ? ready : done + START_LAT_MAX;
  endfunction

  function automatic void push_event(event_code_e code, logic [IDX_W-1:0] idx, logic [31:0] arg,
                                     longint now);
    exp_event_t entry;
    entry.code = code;
    entry.idx = idx;
    entry.arg = arg;
    entry.deadline = now + EVENT_LAT_MAX;
    exp_events.push_back(entry);
  endfunction

  // One arriving word, sampled by the DUT at cycle now.
  function automatic void model_arrive(cond_word_t word, longint now);
    logic [IDX_W-1:0] idx;
    longint added;
    bit merged;
    drop_released(now);

    // Gap carried by the word
    if (word.gap.gap) begin
      gap_open = 1;
      gap_count_open += longint'(word.gap.cnt);
      // The newest time-lost contribution names the cause.
      if (word.gap.time_lost) begin
        gap_lost  = 1;
        gap_cause = word.gap.cause;
      end
      next_idx += IDX_W'(word.gap.cnt);
    end

    // Discard without a free buffer, or while a complete block waits after a gap
    if (writing == null && buffers_held(now) >= NUM_BLOCK_BUFS) begin
      if (!gap_open) cov_no_buffer++;
      gap_open = 1;
      gap_count_open++;
      next_idx++;
      return;
    end
    if (gap_open && waiting.size() > 0) begin
      cov_backlog++;
      gap_count_open++;
      next_idx++;
      return;
    end

    // Write
    idx = next_idx;
    next_idx++;
    if (writing == null) begin
      writing = new();
      writing.number = block_number++;
      writing.marker_valid = 0;
      writing.lost = 0;
      writing.meas_valid = 0;
      writing.overdue_reported = 0;
      write_off = 0;
    end
    if (gap_open) begin
      merged = writing.marker_valid;
      if (merged) begin
        added = longint'(write_off - writing.marker_off) + gap_count_open;
        writing.marker_count += added;
        write_off = writing.marker_off;
        if (writing.meas_valid && writing.meas_off >= write_off) begin
          // The measurement sample was discarded by the merge. The driver
          // never lets this happen, so it is reported as a stimulus fault.
          check(0, "stimulus merged away a measurement sample");
        end
        cov_merges++;
        if (gap_lost && !writing.lost) begin
          writing.lost  = 1;
          writing.cause = gap_cause;
        end
      end else begin
        writing.marker_valid = 1;
        writing.marker_off = write_off;
        writing.marker_count = gap_count_open;
        writing.lost = gap_lost;
        writing.cause = gap_cause;
        model_gap_count++;
        cov_markers++;
        if (write_off == 0) cov_marker_zero++;
      end
      if (!writing.lost && writing.marker_count > 255) begin
        writing.lost  = 1;
        writing.cause = 8'(TL_OVERRANGE);
        cov_overrange++;
      end
      // The event names the cause of the gap being marked now: its own
      // time-lost cause, else the cause the block already carries.
      if (gap_lost) writing.cause = gap_cause;
      if (writing.lost) begin
        push_event(EV_TIME_LOST, idx, 32'(writing.cause), now);
        model_lost_pulses++;
        if (writing.cause <= 4) cov_lost[writing.cause]++;
      end else begin
        push_event(EV_GAP, idx, 32'(writing.marker_count), now);
      end
      model_gap_pulses++;
      model_gap_samples += merged ? added : gap_count_open;
      model_time_lost = writing.lost;
      gap_open = 0;
      gap_count_open = 0;
      gap_lost = 0;
      gap_cause = 8'(TL_NONE);
    end
    writing.samples[write_off] = word.smp;
    writing.start_idx = idx - IDX_W'(write_off) -
        ((writing.marker_valid && write_off >= writing.marker_off) ?
         IDX_W'(writing.marker_count) : '0);

    // Measurement epoch sample
    if (meas_pending && idx >= meas_target) begin
      writing.meas_valid = 1;
      writing.meas_off = write_off;
      meas_pending = 0;
      model_meas_done++;
      cov_meas++;
    end

    write_off++;
    if (write_off == BLOCK_LEN) begin
      writing.complete_cycle = now;
      waiting.push_back(writing);
      writing   = null;
      write_off = 0;
    end
  endfunction

  function automatic void model_stall(longint now);
    push_event(EV_STALL, next_idx, 32'd0, now);
    model_stall_pulses++;
  endfunction

  // DESCRIPTOR COMPARE
  function automatic string desc_diff(blk_desc_t seen, blk_desc_t want);
    string text = "";
    if (seen.start_idx != want.start_idx)
      text = {text, $sformatf(" start_idx %0d/%0d", seen.start_idx, want.start_idx)};
    if (seen.marker.valid != want.marker.valid)
      text = {text, $sformatf(" marker.valid %0d/%0d", seen.marker.valid, want.marker.valid)};
    if (want.marker.valid) begin
      if (seen.marker.off != want.marker.off)
        text = {text, $sformatf(" marker.off %0d/%0d", seen.marker.off, want.marker.off)};
      if (seen.marker.cnt != want.marker.cnt)
        text = {text, $sformatf(" marker.cnt %0d/%0d", seen.marker.cnt, want.marker.cnt)};
      if (seen.marker.idx_cnt != want.marker.idx_cnt)
        text = {
          text, $sformatf(" marker.idx_cnt %0d/%0d", seen.marker.idx_cnt, want.marker.idx_cnt)
        };
    end
    if (seen.time_lost != want.time_lost)
      text = {text, $sformatf(" time_lost %0d/%0d", seen.time_lost, want.time_lost)};
    if (seen.meas_valid != want.meas_valid)
      text = {text, $sformatf(" meas_valid %0d/%0d", seen.meas_valid, want.meas_valid)};
    if (want.meas_valid && seen.meas_off != want.meas_off)
      text = {text, $sformatf(" meas_off %0d/%0d", seen.meas_off, want.meas_off)};
    return text;
  endfunction

  // SLOT BUS AND OUTPUT CHECKS
  function automatic void begin_block(longint now);
    block_c block;
    longint lo;
    longint hi;
    blk_desc_t want;
    string diff;
    if (waiting.size() == 0) begin
      check(0, $sformatf("slot %0d read-ahead with no complete block waiting", ra_slot));
      return;
    end
    start_window(lo, hi);
    check(now >= lo && now <= hi, $sformatf(
          "block %0d slot 0 read-ahead at %0d, expected in %0d..%0d (complete at %0d)",
          waiting[0].number,
          now,
          lo,
          hi,
          waiting[0].complete_cycle
          ));
    if (lo == hi) cov_exact_start++;
    else cov_late_start++;
    block = waiting.pop_front();
    block.start_cycle = now;
    last_start = now;
    active.push_back(block);
    cov_blocks++;
    want = block.desc();
    diff = desc_diff(ra_desc, want);
    check(ra_slot == 0, $sformatf("new block read-ahead on slot %0d", ra_slot));
    check(diff == "", $sformatf("block %0d descriptor (seen/expected):%s", block.number, diff));
    for (int slot = 0; slot < CH_PER_ENGINE; slot++) begin
      exp_ra_t ra;
      ra.slot  = SLOT_W'(slot);
      ra.block = block;
      if (slot > 0) exp_ra[now+slot*SLOT_CYCLES] = ra;
      for (int off = 0; off < BLOCK_LEN; off++) begin
        exp_smp_t entry;
        entry.slot = SLOT_W'(slot);
        entry.off = OFF_W'(off);
        entry.smp = block.samples[off];
        entry.block = block.number;
        exp_smp[now+(slot+1)*SLOT_CYCLES+off] = entry;
      end
    end
  endfunction

  function automatic void observe(longint now);
    longint lo;
    longint hi;
    bit idx_ok;

    // Read-ahead
    if (exp_ra.exists(now)) begin
      exp_ra_t ra = exp_ra[now];
      string   diff;
      exp_ra.delete(now);
      check(ra_start === 1'b1, $sformatf(
            "missing read-ahead of block %0d slot %0d", ra.block.number, ra.slot));
      check(ra_slot == ra.slot, $sformatf("read-ahead slot %0d, expected %0d", ra_slot, ra.slot));
      diff = desc_diff(ra_desc, ra.block.desc());
      check(diff == "", $sformatf(
            "block %0d slot %0d descriptor (seen/expected):%s", ra.block.number, ra.slot, diff));
      desc_held = ra_desc;
    end else if (ra_start === 1'b1) begin
      begin_block(now);
      desc_held = ra_desc;
      desc_held_valid = 1;
    end else if (desc_held_valid) begin
      check(ra_desc === desc_held, "o_ra_desc changed between read-aheads");
    end
    if (waiting.size() > 0 && !waiting[0].overdue_reported) begin
      start_window(lo, hi);
      if (now > hi) begin
        check(0, $sformatf(
              "block %0d complete at %0d not begun by %0d",
              waiting[0].number,
              waiting[0].complete_cycle,
              hi
              ));
        waiting[0].overdue_reported = 1;
      end
    end

    // Samples
    if (exp_smp.exists(now)) begin
      exp_smp_t entry = exp_smp[now];
      exp_smp.delete(now);
      check(
          smp_valid === 1'b1 && smp_slot == entry.slot && smp_off == entry.off && smp == entry.smp,
          $sformatf(
          "block %0d slot %0d offset %0d: valid %0b slot %0d offset %0d sample %h, expected %h",
          entry.block,
          entry.slot,
          entry.off,
          smp_valid,
          smp_slot,
          smp_off,
          smp,
          entry.smp
          ));
    end else begin
      check(smp_valid === 1'b0, $sformatf(
            "sample valid outside a slot (slot %0d offset %0d)", smp_slot, smp_off));
    end

    // Events, taken on the handshake. An event offered and not taken must
    // be offered again unchanged, and waiting time does not count against
    // the latency bound.
    if (event_held)
      check(event_valid === 1'b1 && event_word == event_held_word, $sformatf(
            "event code %0d idx %0d withdrawn or changed before it was taken",
            event_held_word.code,
            event_held_word.idx
            ));
    event_held = event_valid === 1'b1 && event_ready !== 1'b1;
    event_held_word = event_word;
    if (event_ready !== 1'b1) foreach (exp_events[i]) exp_events[i].deadline++;
    if (event_valid === 1'b1 && event_ready === 1'b1) begin
      if (exp_events.size() == 0) begin
        check(0, $sformatf(
              "unexpected event code %0d idx %0d arg %0d",
              event_word.code,
              event_word.idx,
              event_word.arg
              ));
      end else begin
        exp_event_t want = exp_events.pop_front();
        check(
            event_word.code == want.code && event_word.idx == want.idx &&
                  event_word.arg == want.arg && !event_word.ch_valid,
            $sformatf(
            "event code %0d idx %0d arg %0d ch_valid %0b, expected code %0d idx %0d arg %0d",
            event_word.code,
            event_word.idx,
            event_word.arg,
            event_word.ch_valid,
            want.code,
            want.idx,
            want.arg
            ));
      end
    end
    if (exp_events.size() > 0 && exp_events[0].deadline < now) begin
      exp_event_t want = exp_events.pop_front();
      check(0, $sformatf("missing event code %0d idx %0d arg %0d", want.code, want.idx, want.arg));
    end

    // Pulses
    if (gap_pulse === 1'b1) seen_gap_pulses++;
    if (time_lost_pulse === 1'b1) seen_lost_pulses++;
    if (stall_pulse === 1'b1) seen_stall_pulses++;
    if (meas_done === 1'b1) seen_meas_done++;
    if (event_drop === 1'b1) seen_event_drops++;

    // Sample index and statistics within the latency window. A count may
    // lag the model by up to STAT_LAT_MAX cycles, and the gap samples may
    // also include a gap that is still open.
    begin
      bit idx_ok = 0;
      bit lost_stable = 1;
      stat_t old = history[STAT_LAT_MAX];
      stat_t now_stats = history[0];
      foreach (history[i]) begin
        if (sample_idx === history[i].next_idx) idx_ok = 1;
        if (history[i].time_lost != now_stats.time_lost) lost_stable = 0;
      end
      check(idx_ok, $sformatf(
            "o_sample_idx %0d, expected %0d within %0d cycles", sample_idx, next_idx, STAT_LAT_MAX
            ));
      check(in_range(gap_count, old.gap_count, now_stats.gap_count), $sformatf(
            "o_gap_count %0d, expected %0d..%0d", gap_count, old.gap_count, now_stats.gap_count));
      check(in_range(gap_samples, old.gap_samples, now_stats.gap_samples + gap_count_open),
            $sformatf(
            "o_gap_samples %0d, expected %0d..%0d",
            gap_samples,
            old.gap_samples,
            now_stats.gap_samples + gap_count_open
            ));
      check(
          in_range(seen_gap_pulses, old.gap_pulses, now_stats.gap_pulses), $sformatf(
          "%0d gap pulses, expected %0d..%0d", seen_gap_pulses, old.gap_pulses, now_stats.gap_pulses
          ));
      check(in_range(seen_lost_pulses, old.lost_pulses, now_stats.lost_pulses), $sformatf(
            "%0d time-lost pulses, expected %0d..%0d",
            seen_lost_pulses,
            old.lost_pulses,
            now_stats.lost_pulses
            ));
      check(in_range(seen_stall_pulses, old.stall_pulses, now_stats.stall_pulses), $sformatf(
            "%0d stall pulses, expected %0d..%0d",
            seen_stall_pulses,
            old.stall_pulses,
            now_stats.stall_pulses
            ));
      if (lost_stable)
        check(time_lost === now_stats.time_lost, $sformatf(
              "o_time_lost %0b, expected %0b", time_lost, now_stats.time_lost));
      check(seen_meas_done <= model_meas_done, $sformatf(
            "%0d measurement done pulses before %0d epoch samples", seen_meas_done, model_meas_done
            ));
    end
  endfunction

  function automatic bit in_range(longint value, longint low, longint high);
    return value >= low && value <= high;
  endfunction

  function automatic void check_quiet_in_reset();
    check(
        ra_start === 1'b0 && smp_valid === 1'b0 && event_valid === 1'b0 &&
              gap_pulse === 1'b0 && time_lost_pulse === 1'b0 && stall_pulse === 1'b0 &&
              meas_done === 1'b0,
        "pulse or valid output during reset");
  endfunction

  // STIMULUS
  typedef struct {
    bit valid;
    bit stall;
    cond_word_t word;
  } directed_t;

  directed_t directed[$];  // inputs of the next cycles, ahead of the generator

  // EVENT READY
  // The record writer holds events off for a while when the memory side is
  // slow, and hold_all stands for a writer that takes nothing.
  int unsigned hold_permille = 0;
  bit hold_all = 0;

  always @(posedge clk) begin
    event_ready <= !hold_all && $urandom_range(999, 0) >= hold_permille;
  end

  typedef enum int {
    PACE_NOMINAL,
    PACE_SLOW,
    PACE_FAST,
    PACE_BURST
  } pace_e;

  typedef enum int {
    MEAS_OFF,
    MEAS_SET,
    MEAS_PENDING
  } meas_state_e;

  localparam logic [IDX_W-1:0] MEAS_FAR = 48'hFFFF_0000_0000;

  pace_e pace = PACE_NOMINAL;
  int unsigned gap_permille = 0;  // chance per word of a FIFO drop count
  int unsigned restart_permille = 0;
  int unsigned saturate_permille = 0;
  int unsigned big_gap_permille = 0;
  int unsigned slow_permille = 250;
  int unsigned fast_permille = 150;
  int unsigned burst_permille = 8;
  bit meas_enable = 0;
  bit traffic = 1;

  logic [21:0] payload = '0;
  bit word_ready = 0;  // a word is waiting to be presented
  cond_word_t next_word;
  longint next_earliest = 0;
  int burst_left = 0;
  int burst_drop = 0;  // drop count carried by the word after a burst
  longint last_arrival = -100;
  bit first_after_reset = 1;
  bit stall_request = 0;
  longint stall_at = 0;  // cycle of the planned stall pulse
  meas_state_e meas_state = MEAS_OFF;
  longint meas_next = 0;

  function automatic cond_word_t make_word();
    cond_word_t  word;
    int unsigned roll;
    word = '0;
    word.smp = cond_smp_t'(payload);
    payload++;
    if (first_after_reset) return word;

    // A gap after the measurement sample of the block being written would
    // merge the sample away, which the specification leaves open.
    if (writing != null && writing.meas_valid) return word;
    if (burst_drop > 0 && burst_left == 0) begin
      word.gap.gap = 1;
      word.gap.cnt = GAP_W'(burst_drop);
      burst_drop   = 0;
      return word;
    end
    roll = $urandom_range(999, 0);
    if (roll < restart_permille) begin
      word.gap.gap = 1;
      word.gap.time_lost = 1;
      word.gap.cause = TL_RESTART;
    end else if (roll < restart_permille + saturate_permille) begin
      word.gap.gap = 1;
      word.gap.time_lost = 1;
      word.gap.cause = TL_SATURATED;
      word.gap.cnt = 16'd255;
    end else if (roll < restart_permille + saturate_permille + big_gap_permille) begin
      word.gap.gap = 1;
      word.gap.cnt = GAP_W'($urandom_range(254, 150));
    end else if (roll < restart_permille + saturate_permille + big_gap_permille + gap_permille) begin
      word.gap.gap = 1;
      word.gap.cnt = GAP_W'($urandom_range(40, 1));
    end
    return word;
  endfunction

  function automatic int interval();
    case (pace)
      PACE_SLOW: return ($urandom_range(999, 0) < slow_permille) ? 7 : 6;
      PACE_FAST: return ($urandom_range(999, 0) < fast_permille) ? 5 : 6;
      default:   return 6;
    endcase
  endfunction

  // An arrival at cycle at is safe when no begin or release of a block that
  // could change its outcome lies within the guard band around it.
  function automatic bit safe_arrival(longint at, cond_word_t word);
    longint lo;
    longint hi;
    longint release_at;
    if (waiting.size() > 0 && (gap_open || word.gap.gap)) begin
      start_window(lo, hi);
      if (at >= lo - GUARD_BEFORE && at <= hi + GUARD_AFTER) return 0;
    end
    if (writing == null) begin
      foreach (active[i]) begin
        release_at = active[i].start_cycle + LAST_SAMPLE;
        if (at >= release_at - GUARD_BEFORE && at <= release_at + GUARD_AFTER) return 0;
      end
    end
    return 1;
  endfunction

  // Decide the inputs sampled at cycle at = cycle + 1.
  task automatic drive_next();
    longint at = cycle + 1;
    in_valid <= 1'b0;
    in_stall <= 1'b0;
    if (directed.size() > 0) begin
      directed_t step = directed.pop_front();
      in_valid <= step.valid;
      in_stall <= step.stall;
      in_word  <= step.word;
      if (step.valid) last_arrival = at;
      return;
    end
    if (stall_request) begin
      if (at == stall_at) begin
        in_stall <= 1'b1;
        stall_request = 0;
        // Half of the stall pulses meet an arrival in the same cycle.
        if ($urandom_range(1, 0) == 1) begin
          cond_word_t extra = '0;
          extra.smp = cond_smp_t'(payload);
          payload++;
          if (safe_arrival(at, extra)) begin
            in_valid <= 1'b1;
            in_word  <= extra;
            last_arrival = at;
            cov_stall_with_word++;
          end
        end
      end
      return;
    end
    if (!traffic) return;
    if (!word_ready) begin
      next_word  = make_word();
      word_ready = 1;
    end
    if (at < next_earliest) return;
    if (!safe_arrival(at, next_word)) begin
      cov_guard_holds++;
      return;
    end
    in_valid <= 1'b1;
    in_word  <= next_word;
    word_ready = 0;
    first_after_reset = 0;
    last_arrival = at;
    if (burst_left > 0) begin
      burst_left--;
      next_earliest = at + 1;
    end else if (pace == PACE_BURST && $urandom_range(999, 0) < burst_permille) begin
      // A pause of several sample periods, then the FIFO drains back to back
      // and the entry after the overflow carries the drop count.
      int unsigned pause = $urandom_range(60, 4);
      next_earliest = at + 6 * pause;
      burst_left = (pause > CDC_DEPTH) ? CDC_DEPTH : int'(pause);
      burst_drop = (pause > CDC_DEPTH) ? int'(pause) - CDC_DEPTH : 0;
    end else begin
      next_earliest = at + interval();
    end
  endtask

  // STALL
  // A stall is a long pause with one i_stall pulse in it, and the next word
  // carries the time-lost gap that the conditioner would mark.
  task automatic plan_stall();
    wait (!(writing != null && writing.meas_valid) && !stall_request);
    @(posedge clk);
    stall_request = 1;
    stall_at = cycle + 40;
    burst_left = 0;
    burst_drop = 0;
    next_earliest = stall_at + 12;
    word_ready = 1;
    next_word = '0;
    next_word.smp = cond_smp_t'(payload);
    payload++;
    next_word.gap.gap = 1;
    next_word.gap.time_lost = 1;
    next_word.gap.cause = TL_STALL;
  endtask

  // MAIN CLOCKED PROCESS
  bit started = 0;
  bit rst_q = 1;
  int reset_left = 4;
  longint reset_next = -1;  // cycle of the next planned mid-traffic reset
  int reset_len = 1;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      // Outputs seen at the second reset edge onwards come from reset state.
      if (started && !rst_q) check_quiet_in_reset();
      if (started && rst_q) cov_resets++;
      model_reset();
      started = 1;
      word_ready = 0;
      burst_left = 0;
      burst_drop = 0;
      first_after_reset = 1;
      stall_request = 0;
      meas_state = MEAS_OFF;
      meas_next = cycle + 200;
      meas_arm <= 1'b0;
      meas_idx <= MEAS_FAR;
      in_valid <= 1'b0;
      in_stall <= 1'b0;
      reset_left--;
      if (reset_left <= 0) begin
        // A word presented in the first cycle after reset
        rst_n <= 1'b1;
        next_word = make_word();
        in_valid <= 1'b1;
        in_word  <= next_word;
        word_ready = 0;
        first_after_reset = 0;
        last_arrival = cycle + 1;
        next_earliest = cycle + 1 + 6;
      end
      push_history();
    end else begin
      observe(cycle);

      // Inputs sampled at this edge
      if (meas_state == MEAS_SET) begin
        meas_state   = MEAS_PENDING;
        meas_pending = 1;
        meas_target  = meas_idx;
      end
      // A word that arrives with the stall pulse is counted before it.
      if (in_valid) model_arrive(in_word, cycle);
      if (in_stall) model_stall(cycle);
      push_history();

      // Measurement epochs: arm with a target, and once the model has marked
      // the sample, drop the arm and hold arrivals for a few cycles.
      if (meas_state == MEAS_PENDING && !meas_pending) begin
        meas_state = MEAS_OFF;
        meas_arm <= 1'b0;
        meas_idx <= MEAS_FAR;
        if (next_earliest < cycle + 4) next_earliest = cycle + 4;
        meas_next = cycle + 600 + longint'($urandom_range(2000, 0));
      end else if (meas_state == MEAS_OFF && meas_enable && cycle > meas_next &&
                   !stall_request && cycle - last_arrival > 3 &&
                   !(writing != null && writing.meas_valid)) begin
        meas_idx <= next_idx + IDX_W'($urandom_range(400, 0));
        meas_arm <= 1'b1;
        meas_state = MEAS_SET;
        if (next_earliest < cycle + 4) next_earliest = cycle + 4;
      end

      // Mid-traffic reset
      if (reset_next >= 0 && cycle >= reset_next) begin
        rst_n <= 1'b0;
        reset_left = reset_len;
        reset_next = -1;
        in_valid <= 1'b0;
        in_stall <= 1'b0;
      end else begin
        drive_next();
      end
    end
    rst_q = rst_n;

    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL cycle %0d: cycle watchdog", cycle);
      checks_failed++;
      finish_run();
    end
  end

  // EVENT QUEUE OVERRUN
  // With the writer taking nothing, the queue keeps the oldest
  // EVENT_QUEUE_DEPTH events and every later one is lost and counted. Gap
  // words arrive back to back into a fresh block, so each one marks or merges,
  // and stall pulses fall between them or meet them. A stall that meets a gap
  // word queues after that word's event, and the next cycle is left without
  // an arrival, because the order against a gap event one cycle later is not
  // specified.
  localparam int EVENT_QUEUE_DEPTH = 4;
  localparam int EVENT_DROP_MAX = 255;
  longint drops_expected = 0;
  int unsigned cov_overrun_stall_meets_word = 0;
  int unsigned cov_overrun_stall_alone = 0;

  task automatic overrun_events(int words);
    int events;
    int kept;
    int stalls = 0;

    // Complete the block being written and let it run, so the overrun opens
    // a fresh block that its merges keep at offset 0.
    if (writing != null) begin
      int pad = BLOCK_LEN - write_off;
      for (int word = 0; word < pad; word++) begin
        for (int step = 0; step < 6; step++) begin
          directed_t entry;
          entry.valid = step == 0;
          entry.stall = 0;
          entry.word  = '0;
          if (entry.valid) begin
            entry.word.smp = cond_smp_t'(payload);
            payload++;
          end
          directed.push_back(entry);
        end
      end
      wait (directed.size() == 0);
    end
    quiet_drain();
    check(writing == null && waiting.size() == 0, "no fresh block for the overrun");
    check(exp_events.size() == 0, "events still expected before the overrun");
    hold_all = 1;
    repeat (2) @(posedge clk);

    for (int word = 0; word < words; word++) begin
      directed_t entry;
      int unsigned roll = $urandom_range(7, 0);
      entry.valid = 1;
      entry.stall = roll == 0 || word == 1;
      entry.word = '0;
      entry.word.smp = cond_smp_t'(payload);
      payload++;
      entry.word.gap.gap = 1;
      entry.word.gap.cnt = GAP_W'($urandom_range(3, 1));
      directed.push_back(entry);
      if (entry.stall) begin
        stalls++;
        cov_overrun_stall_meets_word++;
        entry = '{valid: 0, stall: 0, word: '0};
        directed.push_back(entry);
      end else if (roll == 1 || word == 2) begin
        stalls++;
        cov_overrun_stall_alone++;
        entry = '{valid: 0, stall: 1, word: '0};
        directed.push_back(entry);
      end
    end
    wait (directed.size() == 0);
    repeat (EVENT_LAT_MAX) @(posedge clk);

    // The model holds every event in order. The writer took none, so the
    // first ones are in the queue and the rest were lost.
    events = exp_events.size();
    check(events == words + stalls, $sformatf(
          "model holds %0d events for %0d gap words and %0d stalls", events, words, stalls));
    kept = EVENT_QUEUE_DEPTH;
    while (exp_events.size() > kept) void'(exp_events.pop_back());
    drops_expected += events - kept;
    hold_all = 0;
    repeat (2 * EVENT_LAT_MAX) @(posedge clk);
    check(exp_events.size() == 0, $sformatf(
          "%0d queued events not delivered after the overrun", exp_events.size()));
    check(seen_event_drops == drops_expected, $sformatf(
          "%0d event drop pulses, expected %0d", seen_event_drops, drops_expected));
    check(
        int'(event_drop_count) == (drops_expected > EVENT_DROP_MAX ? EVENT_DROP_MAX :
                                     int'(drops_expected)),
        $sformatf("event drop count %0d after %0d drops", event_drop_count, drops_expected));
    $display("block_seq: event queue overrun by %0d events, %0d drops in all", events,
             drops_expected);
  endtask

  // SEQUENCE
  task automatic run_blocks(int blocks);
    repeat (blocks * BLOCK_CYCLES) @(posedge clk);
  endtask

  task automatic quiet_drain();
    // Let every complete block run through its six slots.
    repeat (3 * BLOCK_CYCLES) @(posedge clk);
  endtask

  task automatic finish_run();
    $display("block_seq: %0d blocks, %0d markers, %0d merges, %0d over range, %0d no-buffer gaps,",
             cov_blocks, cov_markers, cov_merges, cov_overrange, cov_no_buffer);
    $display("block_seq: %0d backlog discards, time-lost causes 1..4: %0d %0d %0d %0d,",
             cov_backlog, cov_lost[1], cov_lost[2], cov_lost[3], cov_lost[4]);
    $display(
        "block_seq: %0d marker at offset 0, %0d measurement epochs, %0d exact and %0d late starts,",
        cov_marker_zero, cov_meas, cov_exact_start, cov_late_start);
    $display("block_seq: %0d mid-traffic resets, %0d arrivals held by the guard band", cov_resets,
             cov_guard_holds);
    $display("block_seq: %0d stall pulses with an arrival in the same cycle", cov_stall_with_word);
    $display("block_seq: overrun stalls: %0d with a gap word, %0d alone",
             cov_overrun_stall_meets_word, cov_overrun_stall_alone);
    check(cov_stall_with_word > 0, "no stall pulse met an arrival");
    check(cov_overrun_stall_meets_word > 0, "no stall pulse met a gap event");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "block_seq: %0d checks failed", checks_failed);
    $finish;
  endtask

  initial begin
    wait (started && rst_n);

    // Nominal 6:1 without gaps
    pace = PACE_NOMINAL;
    run_blocks(12);

    // Nominal with drop counts, restarts and saturated counts
    gap_permille = 10;
    restart_permille = 2;
    saturate_permille = 2;
    big_gap_permille = 3;
    meas_enable = 1;
    run_blocks(60);

    // Slightly slow input, with the writer taking events late
    pace = PACE_SLOW;
    hold_permille = 300;
    run_blocks(40);

    // Stalls
    gap_permille = 10;
    hold_permille = 500;
    repeat (6) begin
      plan_stall();
      run_blocks(3);
    end

    // Slightly fast input without drops, so blocks back up until no buffer
    // is free and the backlog is discarded
    pace = PACE_FAST;
    gap_permille = 0;
    restart_permille = 0;
    saturate_permille = 0;
    big_gap_permille = 0;
    fast_permille = 300;
    run_blocks(80);

    // Slightly fast input with drops
    gap_permille = 10;
    restart_permille = 2;
    saturate_permille = 2;
    big_gap_permille = 3;
    fast_permille = 150;
    run_blocks(80);

    // Bursts after pauses, as the FIFO drains after a processing clock hold-off
    pace = PACE_BURST;
    gap_permille = 20;
    hold_permille = 300;
    run_blocks(100);

    // Mid-traffic resets of one to four cycles
    repeat (4) begin
      reset_len  = $urandom_range(4, 1);
      reset_next = cycle + $urandom_range(3 * BLOCK_CYCLES, BLOCK_CYCLES);
      wait (reset_next < 0);
      wait (rst_n);
      pace = PACE_FAST;
      run_blocks(10);
      pace = PACE_BURST;
      run_blocks(10);
    end

    // Large gaps that merge past 255
    pace = PACE_NOMINAL;
    gap_permille = 40;
    big_gap_permille = 30;
    run_blocks(60);

    // Fast with everything
    pace = PACE_FAST;
    fast_permille = 300;
    run_blocks(60);
    plan_stall();
    run_blocks(4);

    // Drain
    hold_permille = 0;
    gap_permille = 0;
    big_gap_permille = 0;
    restart_permille = 0;
    saturate_permille = 0;
    meas_enable = 0;
    pace = PACE_SLOW;
    run_blocks(4);
    traffic = 0;
    quiet_drain();
    check(waiting.size() == 0, $sformatf("%0d complete blocks never begun", waiting.size()));
    check(exp_smp.size() == 0, "slot samples still expected at the end");
    check(exp_events.size() == 0, "events still expected at the end");
    check(seen_meas_done == model_meas_done, $sformatf(
          "%0d measurement done pulses for %0d epoch samples", seen_meas_done, model_meas_done));
    check(seen_event_drops == 0 && event_drop_count == 0, $sformatf(
          "%0d event drops under conditioner-like input", seen_event_drops));

    // A small overrun, then one past the saturation of the count
    overrun_events(10);
    overrun_events(EVENT_DROP_MAX + 10);
    finish_run();
  end

  // TESTBENCH ASSERTIONS
  a_ra_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) ra_start |=> !ra_start)
  else $error("o_ra_start high for two cycles");
  a_slot_range :
  assert property (@(posedge clk) disable iff (!rst_n) smp_valid |-> smp_slot < CH_PER_ENGINE)
  else $error("slot number out of range");

endmodule
