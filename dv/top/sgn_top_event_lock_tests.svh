  // EVENT PATH UNDER RECOVERY
  task run_event_lock_test(output bit known);
    known = 1;
    case (test_name)
      "ev_recovery": test_ev_recovery(2);
      "ev_recovery_slow": test_ev_recovery(20);
      default: known = 0;
    endcase
  endtask

  // Event record as read from the ring
  typedef struct {
    int code;
    int ch;
    int tag;
    int seq;
    longint index;
    int arg;
  } ev_recovery_event_t;

  localparam int EV_RECOVERY_CHANNELS = 8;
  localparam int EV_RECOVERY_FIRST_CH = 30;
  localparam int EV_RECOVERY_LOCK_STALL = 1000;
  localparam int EV_RECOVERY_STOP_CYCLES = 2500;
  localparam int EV_RECOVERY_RING_LOG2 = 18;  // 256 KB
  localparam real EV_RECOVERY_TRACK_US = 300.0;  // about ten epochs in lock

  // Short L5/E5a LFSR code: the first chips of an L5-structured code, so one
  // epoch lasts len / 10.23 MHz (about 1,800 samples for 300 chips).
  function sgn_tb_sat make_short_l5(input int unsigned xb_init, input int len, input real cn0,
                                    input real doppler);
    sgn_tb_sat sat;
    bit full[];
    sat = make_l5(xb_init, 20'h0, 1, cn0, doppler, 0.0);
    full = sat.code;
    sat.code = new[len];
    foreach (sat.code[i]) sat.code[i] = full[i];
    sat.code_len = len;
    sat.name = $sformatf("l5s_%h", xb_init);
    // XA's short cycle at chip 8,190 lies beyond the period.
    sat.lfsr1.reload_en = 0;
    sat.lfsr1.reload_idx = 0;
    sat.delay_chips = real'(len) * gen.rng.uniform();
    sat.data = new[1];
    sat.data[0] = 0;
    return sat;
  endfunction

  // Prompt and noise tap powers of the correlator records, by channel
  real ring_prompt_power[int][$];
  real ring_noise_power[int] [$];

  function real tap_power(input logic [63:0] word);
    real i_part;
    real q_part;
    i_part = real'($signed(word[31:0]));
    q_part = real'($signed(word[63:32]));
    return i_part * i_part + q_part * q_part;
  endfunction

  // Every record from rd_ptr up to WR_PTR, read from the memory model
  // without freeing it: the event records, the tap powers of the correlator
  // records, the record count and the sequence numbers missing between
  // consecutive records.
  task read_ring_events(output ev_recovery_event_t events[$], output int records,
                        output int missing, output int first_seq);
    logic [31:0] wr_ptr;
    logic [31:0] offset;
    logic [63:0] header;
    logic [63:0] word;
    bit written;
    int unit_count;
    int expected;
    ev_recovery_event_t event_rec;
    events.delete();
    ring_prompt_power.delete();
    ring_noise_power.delete();
    records   = 0;
    missing   = 0;
    first_seq = -1;
    expected  = -1;
    read_wr_ptr(wr_ptr);
    offset = rd_ptr;
    while (offset != wr_ptr) begin
      header = u_mem.peek(ring_base + 40'(offset), written);
      unit_count = int'(header[15:8]);
      if (!written || unit_count == 0 || unit_count > CORR_REC_UNITS) begin
        check(0, $sformatf(
              "%s: record at ring offset %0d is %s (header %h)",
              test_name,
              offset,
              written ? "malformed" : "not in memory",
              header
              ));
        break;
      end
      records++;
      if (first_seq < 0) first_seq = int'(header[47:32]);
      if (expected >= 0) missing += (int'(header[47:32]) - expected) & 16'hFFFF;
      expected = (int'(header[47:32]) + 1) & 16'hFFFF;
      if (header[7:0] == REC_CORR) begin
        word = u_mem.peek(ring_base + 40'((offset + 32) & ((32'd1 << ring_log2) - 1)), written);
        ring_prompt_power[int'(header[23:16])].push_back(tap_power(word));
        word = u_mem.peek(ring_base + 40'((offset + 56) & ((32'd1 << ring_log2) - 1)), written);
        ring_noise_power[int'(header[23:16])].push_back(tap_power(word));
      end
      if (header[7:0] == REC_EVENT) begin
        event_rec.code = int'(header[55:48]);
        event_rec.ch = int'(header[23:16]);
        event_rec.tag = int'(header[31:24]);
        event_rec.seq = int'(header[47:32]);
        word = u_mem.peek(ring_base + 40'((offset + 8) & ((32'd1 << ring_log2) - 1)), written);
        event_rec.index = longint'(word[47:0]);
        word = u_mem.peek(ring_base + 40'((offset + 16) & ((32'd1 << ring_log2) - 1)), written);
        event_rec.arg = int'(word[31:0]);
        events.push_back(event_rec);
        note($sformatf(
             "event p=%0d code=%0d ch=%0d tag=%0d seq=%0d index=%0d arg=%0d",
             phase,
             event_rec.code,
             event_rec.ch,
             event_rec.tag,
             event_rec.seq,
             event_rec.index,
             event_rec.arg
             ));
      end
      offset = (offset + 32'(32 * unit_count)) & ((32'd1 << ring_log2) - 1);
    end
  endtask

  // LOCK STALL OF EIGHT CHANNELS WITHOUT A RECOVERY PATH
  // Eight L5/E5a channels without a partner track short codes with code
  // lock. The sample clock then stops for 2,500 processing cycles, so the
  // input stalls after STALL_LIMIT (64) cycles and the lock flags clear
  // LOCK_STALL cycles later. The sequencer takes the map as LOSS (cause 2)
  // for each channel and drops it (STOP, EV_DROP cause 1), which gives
  // sixteen events at once. The memory answers each burst within
  // response_delay_max cycles. The ring is large and not drained
  // during the run, so no record may be dropped and every event must be in
  // the ring.
  task test_ev_recovery(input int response_delay_max);
    int channels[$];
    int tag_run[int];
    sgn_tb_sat sat;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    logic [31:0] lock_mask;
    logic [31:0] lock_expected;
    longint index_before;
    longint index_after;
    ev_recovery_event_t events[$];
    int records;
    int missing;
    int first_seq;
    int stalls;
    int time_lost;
    int delay_max;
    bit seen;
    string what;
    what = test_name;
    if (!$value$plusargs("resp_delay_max=%d", delay_max)) delay_max = response_delay_max;
    u_mem.b_delay_max = delay_max;
    for (int i = 0; i < EV_RECOVERY_CHANNELS; i++) begin
      sat =
          make_short_l5(13'h0A5F + 13'(16'h0123 * i), 300 + 4 * i, 60.0, (real'(i) - 3.5) * 300.0);
      gen.add_sat(sat);
      sat_by_ch[EV_RECOVERY_FIRST_CH+i] = sat;
      channels.push_back(EV_RECOVERY_FIRST_CH + i);
    end
    lock_bring_up(channels);

    // The ring of 256 KB, set while no record can be presented
    reg_write(REG_DMA_CTRL, 32'h0);
    dma_start(EV_RECOVERY_RING_LOG2, channel_mask(channels));
    expect_reg(REG_DMA_CTRL, 32'h3, 32'h3, {what, ": DMA_CTRL.ENABLE and EVENT_EN set"});
    expect_reg(REG_RING_SIZE_LOG2, 32'h1F, 32'(EV_RECOVERY_RING_LOG2), {what, ": RING_SIZE_LOG2"});
    rec_control(1, 2, 2);
    reg_write(REG_LOCK_STALL, 32'(EV_RECOVERY_LOCK_STALL));
    expect_reg(REG_LOCK_STALL, 32'hFFFF_FFFF, 32'(EV_RECOVERY_LOCK_STALL), {what, ": LOCK_STALL"});
    expect_reg(REG_STALL_LIMIT, 32'hFFFF, 32'd64, {what, ": STALL_LIMIT"});
    note($sformatf(
         "evrec p=%0d resp_delay_max=%0d lock_stall=%0d stop_cycles=%0d",
         phase,
         delay_max,
         EV_RECOVERY_LOCK_STALL,
         EV_RECOVERY_STOP_CYCLES
         ));

    cfg = lock_cfg(1, LOCK_PROF_MS);
    foreach (channels[i]) begin
      assign_loop_channel(channels[i], 1, 0, 0, PROFILE_L5_HANDOFF, 1, 0);
      lock_command(channels[i], cfg);
    end
    foreach (channels[i]) arm_channel(channels[i], 4096);
    foreach (channels[i]) tag_run[channels[i]] = tag_by_ch[channels[i]];

    // Code lock in PLL mode with the loop enabled, on every channel
    lock_mask = 32'hFF | (32'h1 << (24 + LOCK_FLAG_LOOP)) | (32'h3 << 25) |
        (32'h1 << (24 + LOCK_FLAG_CODE));
    foreach (channels[i]) begin
      lock_expected = 32'(tag_run[channels[i]]) | (32'h1 << (24 + LOCK_FLAG_LOOP)) |
          (32'h2 << 25) | (32'h1 << (24 + LOCK_FLAG_CODE));
      poll_reg(REG_LOCK_STATE + 16'(4 * channels[i]), lock_mask, lock_expected, 1500.0, seen);
      read_lock_state(channels[i], value);
      check(seen, $sformatf(
            "%s: channel %0d reaches code lock in PLL mode under tag %0d (LOCK_STATE %h)",
            what,
            channels[i],
            tag_run[channels[i]],
            value
            ));
    end
    wait_us(EV_RECOVERY_TRACK_US);
    foreach (channels[i]) begin
      lock_expected = 32'(tag_run[channels[i]]) | (32'h1 << (24 + LOCK_FLAG_LOOP)) |
          (32'h2 << 25) | (32'h1 << (24 + LOCK_FLAG_CODE));
      read_lock_state(channels[i], value);
      check((value & lock_mask) == lock_expected, $sformatf(
            "%s: channel %0d still in code lock just before the stop (LOCK_STATE %h)",
            what,
            channels[i],
            value
            ));
    end
    expect_reg(REG_REC_DROP, 32'hFFFF_FFFF, 32'h0, {what, ": REC_DROP, before"});
    expect_reg(REG_REC_EVENT_DROP, 32'hFFFF_FFFF, 32'h0, {what, ": REC_EVENT_DROP, before"});
    note_irq_status("before_stop", value);
    check(!value[IRQ_LOSS] && !value[IRQ_RECOVERY], $sformatf(
          "%s: no LOSS or RECOVERY status before the stop (%h)", what, value));

    // The stop: stall after 64 cycles, lock flags cleared after 1,064
    read_sample_index(index_before);
    note($sformatf("hint p=%0d kind=fe_stop edge=%0d", phase, u_fe.edge_count));
    fork
      u_fe.stop_fe_clk(real'(EV_RECOVERY_STOP_CYCLES) * 1.0e9 / CLK_HZ);
      begin
        repeat (1500) @(posedge clk);
        expect_reg(REG_STATUS, 32'h2, 32'h2, {what, ": STATUS.STALLED while the input is stopped"});
        read_lock_state(channels[0], value);
        check(!value[24+LOCK_FLAG_CODE] && !value[24+LOCK_FLAG_PHASE] && !value[8], $sformatf(
              "%s: LOCK_STALL clears code lock, phase lock and C/N0 valid (LOCK_STATE %h)",
              what,
              value
              ));
      end
    join
    note($sformatf("hint p=%0d kind=fe_resume edge=%0d", phase, u_fe.stop_edge));
    wait_us(100.0);
    read_sample_index(index_after);
    expect_reg(REG_STATUS, 32'h2, 32'h0, {what, ": STALLED clears on resume"});

    // Outcome in the registers
    foreach (channels[i]) begin
      sync_tag(channels[i], value);
      check(value[8:0] == 9'(((tag_run[channels[i]] + 1) & 8'hFF)), $sformatf(
            "%s: the sequencer stops channel %0d under the next tag (CH_STATE %h)",
            what,
            channels[i],
            value
            ));
      read_lock_state(channels[i], value);
      check(value[7:0] == 8'(tag_run[channels[i]]) && !value[24+LOCK_FLAG_CODE], $sformatf(
            "%s: channel %0d keeps its tag with code lock clear (LOCK_STATE %h)",
            what,
            channels[i],
            value
            ));
    end
    note_irq_status("after_stop", value);
    check(value[IRQ_LOSS] && value[IRQ_RECOVERY] && value[6], $sformatf(
          "%s: STALL, LOSS and RECOVERY status set after the stop (%h)", what, value));
    check(!value[2], $sformatf("%s: REC_DROP status clear (%h)", what, value));
    reg_read(REG_REC_DROP, value);
    check(value == 0, $sformatf("%s: REC_DROP is %0d, 0 expected", what, value));
    reg_read(REG_REC_EVENT_DROP, value);
    check(value == 0, $sformatf("%s: REC_EVENT_DROP is %0d, 0 expected", what, value));
    expect_reg(REG_EVENT_DROP, 32'hFFFF, 32'h0, {what, ": EVENT_DROP"});
    expect_reg(REG_STATUS, 32'h4, 32'h0, {what, ": STATUS.EVENT_DROP clear"});
    expect_reg(REG_LOCK_DROP, 32'hFFFF_FFFF, 32'h0, {what, ": LOCK_DROP"});
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, {what, ": DMA_STATUS.ERROR"});

    // Outcome in the ring
    read_ring_events(events, records, missing, first_seq);
    $display("%s: %0d records, %0d events, first sequence number %0d, %0d missing", what, records,
             events.size(), first_seq, missing);
    check(missing == 0, $sformatf(
          "%s: no sequence number missing between the %0d records in the ring (%0d missing)",
          what,
          records,
          missing
          ));
    // Tracking before the stop: the last four records of each channel carry
    // a prompt power over four times that of the noise tap (about thirty
    // times at 60 dB-Hz over 30 us).
    foreach (channels[i]) begin
      real prompt_sum;
      real noise_sum;
      int  count;
      int  ch;
      ch = channels[i];
      prompt_sum = 0.0;
      noise_sum = 0.0;
      count = ring_prompt_power.exists(ch) ? ring_prompt_power[ch].size() : 0;
      for (int r = (count > 4) ? count - 4 : 0; r < count; r++) begin
        prompt_sum += ring_prompt_power[ch][r];
        noise_sum += ring_noise_power[ch][r];
      end
      check(count >= 8 && prompt_sum > 4.0 * noise_sum, $sformatf(
            "%s: channel %0d wrote %0d correlator records, prompt %.3g over noise tap %.3g in the last four",
            what,
            ch,
            count,
            prompt_sum,
            noise_sum
            ));
    end

    // Per channel: its loss, then its drop
    foreach (channels[i]) begin
      int losses;
      int drops;
      int loss_seq;
      int drop_seq;
      int ch;
      ch = channels[i];
      losses = 0;
      drops = 0;
      loss_seq = -1;
      drop_seq = -1;
      foreach (events[e]) begin
        if (events[e].ch != ch) continue;
        if (events[e].code == EV_LOSS && events[e].arg == 2 && events[e].tag == tag_run[ch] &&
            events[e].index >= index_before && events[e].index <= index_after) begin
          losses++;
          loss_seq = events[e].seq;
        end
        if (events[e].code == EV_DROP && events[e].arg == 1 && events[e].tag == tag_run[ch] &&
            events[e].index >= index_before && events[e].index <= index_after) begin
          drops++;
          drop_seq = events[e].seq;
        end
      end
      if (losses == 1 && drops == 1)
        check(((drop_seq - loss_seq) & 16'hFFFF) < 16'h8000, $sformatf(
              "%s: channel %0d has its EV_LOSS (sequence %0d) before its EV_DROP (%0d)",
              what,
              ch,
              loss_seq,
              drop_seq
              ));
      check(losses == 1, $sformatf(
            "%s: channel %0d has one EV_LOSS cause 2 under tag %0d in the ring (%0d)",
            what,
            ch,
            tag_run[ch],
            losses
            ));
      check(drops == 1, $sformatf(
            "%s: channel %0d has one EV_DROP cause 1 under tag %0d in the ring (%0d)",
            what,
            ch,
            tag_run[ch],
            drops
            ));
    end
    // The stall itself, and nothing else
    stalls = 0;
    time_lost = 0;
    foreach (events[e]) begin
      if (events[e].code == EV_STALL) stalls++;
      if (events[e].code == EV_TIME_LOST && events[e].arg == 3) time_lost++;
    end
    check(stalls == 1 && time_lost == 1, $sformatf(
          "%s: one EV_STALL and one EV_TIME_LOST cause 3 in the ring (%0d, %0d)",
          what,
          stalls,
          time_lost
          ));
    check(events.size() == 2 * EV_RECOVERY_CHANNELS + 2, $sformatf(
          "%s: %0d event records in the ring, %0d expected",
          what,
          events.size(),
          2 * EV_RECOVERY_CHANNELS + 2
          ));

    final_drain();
    check(seq_jumps == 0, $sformatf(
          "%s: the drained records show %0d sequence gaps", what, seq_jumps));
    check_irq_level({what, " end"});
  endtask
