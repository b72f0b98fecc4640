  // EVENT PATH
  task run_event_test(output bit known);
    known = 1;
    case (test_name)
      "ev_seq_hold": test_ev_seq_hold();
      "ev_dump_lost": test_ev_dump(0);
      "ev_dump_pair": test_ev_dump(1);
      default: known = 0;
    endcase
  endtask

  // RING READER
  // The host drains every EV_DRAIN_CYCLES and keeps every event record and
  // every sequence number it finds.
  localparam int EV_DRAIN_CYCLES = 1000;
  localparam int EV_REPORT_MAX = 8;  // offenders printed per check

  logic [3:0][63:0] ev_recs[$];  // event records in ring order
  int ev_records = 0;
  int ev_seq_first = -1;
  int ev_seq_last = -1;
  int ev_seq_missing = 0;
  bit ev_drain_on = 0;

  task ev_wait_cycles(input longint cycles);
    longint unsigned target;
    target = u_fe.clk_count + longint'(cycles);
    while (u_fe.clk_count < target) @(posedge clk);
  endtask

  task ev_wait_until(input longint unsigned cycle);
    while (u_fe.clk_count < cycle) @(posedge clk);
  endtask

  task ev_drain();
    logic [31:0] wr_ptr;
    logic [31:0] size;
    logic [63:0] words[$];
    logic [63:0] header;
    bit written;
    int unit_count;
    int seq;
    string line;
    size = 32'd1 << ring_log2;
    drain_busy = 1;
    read_wr_ptr(wr_ptr);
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

      // Sequence numbers
      seq = int'(words[0][47:32]);
      if (ev_seq_first < 0) ev_seq_first = seq;
      else ev_seq_missing += (seq - ev_seq_last - 1) & 16'hFFFF;
      ev_seq_last = seq;
      ev_records++;

      if (header[7:0] == REC_EVENT) begin
        logic [3:0][63:0] rec;
        foreach (rec[w]) rec[w] = words[w];
        ev_recs.push_back(rec);
      end
      rd_ptr = (rd_ptr + 32'(32 * unit_count)) & (size - 1);
    end
    reg_write(REG_RD_PTR, rd_ptr);
    drain_busy = 0;
  endtask

  task ev_drain_loop();
    while (ev_drain_on) begin
      ev_wait_cycles(EV_DRAIN_CYCLES);
      if (ev_drain_on) ev_drain();
    end
  endtask

  task ev_drain_start();
    ev_drain_on = 1;
    fork
      ev_drain_loop();
    join_none
  endtask

  // Stop the drain loop and read the ring up to WR_PTR once more.
  task ev_drain_final();
    ev_drain_on = 0;
    while (drain_busy) @(posedge clk);
    ev_drain();
  endtask

  // Sequence numbers start at 0 after reset and none is missing.
  task ev_check_sequence(input string what);
    check(ev_records > 0, $sformatf("%s: records written (%0d)", what, ev_records));
    check(ev_seq_first == 0, $sformatf(
          "%s: the first record written has sequence number 0 (%0d)", what, ev_seq_first));
    check(ev_seq_missing == 0, $sformatf(
          "%s: no sequence number missing among %0d records (%0d missing)",
          what,
          ev_records,
          ev_seq_missing
          ));
  endtask

  // EVENTS HELD BY THE MEMORY SIDE
  // No channel runs, so the sequencer's stall events are the only records.
  // The memory side holds awready and wready low while the sample clock is
  // stopped again and again, and every stop raises EV_STALL and then
  // EV_TIME_LOST. Nothing can be written during the hold, so the records
  // that reach the ring are the oldest events, in order, and the newer ones
  // are lost in the four-entry queue.
  localparam int EV_HOLD_STOPS = 16;
  localparam int EV_HOLD_STOP_CYCLES = 400;
  localparam int EV_HOLD_SPACING = 2000;  // cycles from one stop to the next
  localparam int EV_HOLD_LEAD = 200;  // cycles of hold before the first stop
  localparam int EV_HOLD_TAIL = 1500;  // cycles of hold after the last stop
  localparam int EV_HOLD_WINDOW = 64;  // index slack around a stop

  task test_ev_seq_hold();
    longint index_before[$];
    longint index_after[$];
    longint unsigned hold_start;
    longint unsigned hold_end;
    logic [31:0] markers_before;
    logic [31:0] markers_after;
    logic [31:0] event_drop;
    logic [31:0] rec_drop;
    logic [31:0] status;
    int bursts_before;
    int stops;
    int raised;
    int written;
    int dropped;
    int codes_wrong;
    int args_wrong;
    int outside;
    int reserved_wrong;
    real stop_ns;

    stops = EV_HOLD_STOPS;
    void'($value$plusargs("ev_stops=%d", stops));
    stop_ns = real'(EV_HOLD_STOP_CYCLES) * 1.0e9 / CLK_HZ;

    start_up();
    bring_up(32'h0, 32'h0, 16, 60'h0);
    expect_reg(REG_STALL_LIMIT, 32'hFFFF, 32'd64, "STALL_LIMIT at its reset value");
    expect_reg(REG_EVENT_DROP, 32'hFFFF, 32'h0, "EVENT_DROP after reset");
    expect_reg(REG_STATUS, 32'h4, 32'h0, "STATUS.EVENT_DROP after reset");
    ev_drain_start();
    wait_us(20.0);
    ev_drain_final();
    check(ev_records == 0, $sformatf("no record before the first stop (%0d)", ev_records));
    reg_read(REG_GAP_COUNT, markers_before);

    // Memory held while the sample clock stops
    ev_drain_start();
    bursts_before = u_mem.bursts_accepted;
    u_mem.aw_ready_pct = 0;
    u_mem.w_ready_pct = 0;
    hold_start = u_fe.clk_count;
    note($sformatf("hold p=%0d kind=mem_hold cycle=%0d edge=%0d", phase, hold_start,
                   u_fe.edge_count));
    for (int s = 0; s < stops; s++) begin
      longint unsigned stop_cycle;
      longint index;
      stop_cycle = hold_start + longint'(EV_HOLD_LEAD) + longint'(s) * longint'(EV_HOLD_SPACING);
      ev_wait_until(stop_cycle - 150);
      read_sample_index(index);
      index_before.push_back(index);
      ev_wait_until(stop_cycle);
      note($sformatf("hint p=%0d kind=fe_stop edge=%0d", phase, u_fe.edge_count));
      u_fe.stop_fe_clk(stop_ns);
      note($sformatf("hint p=%0d kind=fe_resume edge=%0d", phase, u_fe.stop_edge));
      ev_wait_cycles(300);
      read_sample_index(index);
      index_after.push_back(index);
    end
    ev_wait_cycles(EV_HOLD_TAIL);
    hold_end = u_fe.clk_count;
    check(u_mem.bursts_accepted == bursts_before, $sformatf(
          "no burst accepted while the memory side holds awready low (%0d)",
          u_mem.bursts_accepted - bursts_before
          ));
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct = 100;
    note($sformatf("hold p=%0d kind=mem_release cycle=%0d edge=%0d", phase, hold_end,
                   u_fe.edge_count));
    $display("ev_seq_hold: memory held for %0d cycles over %0d stops of %0d cycles",
             hold_end - hold_start, stops, EV_HOLD_STOP_CYCLES);

    wait_us(30.0);
    ev_drain_final();

    // Counters
    reg_read(REG_GAP_COUNT, markers_after);
    reg_read(REG_EVENT_DROP, event_drop);
    reg_read(REG_REC_DROP, rec_drop);
    reg_read(REG_STATUS, status);
    raised = 2 * stops;
    written = ev_recs.size();
    dropped = int'(event_drop[7:0]);
    note($sformatf(
         "regval p=%0d name=EVENT_DROP value=%0d written=%0d raised=%0d rec_drop=%0d",
         phase,
         event_drop,
         written,
         raised,
         rec_drop
         ));
    $display("ev_seq_hold: %0d events raised, %0d written, EVENT_DROP %h, REC_DROP %0d", raised,
             written, event_drop, rec_drop);
    check(markers_after - markers_before == 32'(stops), $sformatf(
          "every stop marks one time-lost gap: GAP_COUNT +%0d for %0d stops",
          markers_after - markers_before,
          stops
          ));
    check(rec_drop == 0, $sformatf("REC_DROP is 0 while the writer is held off (%0d)", rec_drop));
    check(written + dropped == raised, $sformatf(
          "events written (%0d) plus EVENT_DROP 7:0 (%0d) equal the events raised (%0d)",
          written,
          dropped,
          raised
          ));
    // Events are the only records, so REC_DROP counts events presented and dropped.
    check(written + int'(rec_drop) + dropped == raised, $sformatf(
          "every event raised is written, dropped by the writer or counted in EVENT_DROP 7:0 (%0d + %0d + %0d, %0d raised)",
          written,
          rec_drop,
          dropped,
          raised
          ));
    check(dropped > 0, $sformatf(
          "the events that did not fit are counted in EVENT_DROP 7:0 (%0d)", dropped));
    check(dropped <= raised - 4, $sformatf(
          "the four-entry queue keeps at least four events (EVENT_DROP 7:0 %0d, %0d raised)",
          dropped,
          raised
          ));
    check(event_drop[15:8] == 8'h0, $sformatf(
          "no EV_DUMP_LOST event lost without channels (EVENT_DROP 15:8 %0d)", event_drop[15:8]));
    check(status[2], $sformatf("STATUS.EVENT_DROP set after a lost event (STATUS %h)", status));
    check(status[0], $sformatf("STATUS.TIME_LOST set by the stalls (STATUS %h)", status));
    reg_write(REG_STATUS, 32'h4);
    expect_reg(REG_STATUS, 32'h4, 32'h0, "STATUS.EVENT_DROP clears by W1C");
    expect_reg(REG_IRQ_STATUS, 32'h54, 32'h50,
               "STALL and TIME_LOST interrupt status set, REC_DROP clear");
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, "DMA_STATUS.ERROR clear");
    ev_check_sequence("ev_seq_hold");

    // The records are the oldest events, EV_STALL and EV_TIME_LOST by turns
    codes_wrong = 0;
    args_wrong = 0;
    outside = 0;
    reserved_wrong = 0;
    foreach (ev_recs[i]) begin
      logic [3:0][63:0] rec;
      logic [7:0] code;
      logic [7:0] expected_code;
      longint index;
      int stop;
      rec = ev_recs[i];
      code = rec[0][55:48];
      index = longint'(rec[1][47:0]);
      stop = i / 2;
      expected_code = (i % 2 == 0) ? EV_STALL : EV_TIME_LOST;
      if (code != expected_code) begin
        if (codes_wrong < EV_REPORT_MAX)
          $display("ev_seq_hold: event %0d has code %0d, %0d expected", i, code, expected_code);
        codes_wrong++;
      end
      if ((code == EV_STALL && rec[2][31:0] != 32'd0) ||
          (code == EV_TIME_LOST && rec[2][31:0] != 32'd3))
        args_wrong++;
      if (rec[0][63:56] != 8'h0 || rec[0][23:16] != 8'hFF || rec[1][63:48] != 16'h0 ||
          rec[2][63:32] != 32'h0 || rec[3] != 64'h0)
        reserved_wrong++;
      if (stop >= stops || index < index_before[stop] - EV_HOLD_WINDOW ||
          index > index_after[stop] + EV_HOLD_WINDOW) begin
        if (outside < EV_REPORT_MAX)
          $display("ev_seq_hold: event %0d (code %0d) at index %0d, stop %0d read %0d to %0d", i,
                   code, index, stop, stop < stops ? index_before[stop] : -1,
                   stop < stops ? index_after[stop] : -1);
        outside++;
      end
    end
    check(codes_wrong == 0, $sformatf(
          "the events written alternate EV_STALL and EV_TIME_LOST from the first stop (%0d of %0d out of turn)",
          codes_wrong,
          written
          ));
    check(outside == 0, $sformatf(
          "event i of the ring belongs to stop i/2, so the newest events were the lost ones (%0d of %0d elsewhere)",
          outside,
          written
          ));
    check(args_wrong == 0, $sformatf(
          "EV_STALL argument 0 and EV_TIME_LOST cause 3 (%0d wrong)", args_wrong));
    check(reserved_wrong == 0, $sformatf(
          "event records carry channel 0xFF and zero reserved bits (%0d wrong)", reserved_wrong));
  endtask

  // DUMPS LOST IN THE COLLECTOR
  // Sixty channels with a 64-chip code at 1/8 chip per sample dump every 512
  // samples, all within two blocks of every eight. The loop processor cannot
  // take 60 dumps per 3,072 cycles, so the dump queue fills and the engine
  // FIFOs overflow. Even slots start, and dump, at the last sample of a
  // block. Odd slots dump at the first sample of the next block, or with
  // pair set at the first sample of the same block, so that slots k-1 and k
  // of every engine dump in consecutive cycles.
  localparam int EV_DUMP_CHIPS = 64;
  localparam int EV_DUMP_PERIOD = 512;  // samples per code period
  localparam logic [31:0] EV_DUMP_CODE_RATE = 32'h2000_0000;  // 1/8 chip per sample
  localparam int EV_DUMP_RUN_CYCLES = 80000;
  localparam int EV_DUMP_MARGIN = 4096;  // samples from the index read to the first start
  localparam int EV_DUMP_SETTLE = 3000;  // cycles after the stops

  task test_ev_dump(input bit pair);
    sgn_tb_sat sat;
    string what;
    longint start_by_ch[int];
    longint now_index;
    longint first_block;
    longint min_margin;
    longint stop_issue;
    longint stop_done;
    longint run_end;
    logic [31:0] lost_first;
    logic [31:0] lost_final;
    logic [31:0] event_drop;
    logic [31:0] rec_drop;
    logic [31:0] status;
    logic [31:0] markers;
    longint last_arg;
    longint max_arg;
    int count;
    int others;
    int off_grid;
    int duplicates;
    int arg_down;
    int arg_short;
    int reserved_wrong;
    int bad_channel;
    int events_by_ch[int];
    bit seen[string];

    what = pair ? "ev_dump_pair" : "ev_dump_lost";
    sat = new("lfsr64");
    sat.band = 0;
    sat.boc = 0;
    sat.use_mem = 0;
    sat.code_len = EV_DUMP_CHIPS;
    sat.lfsr1 = '{taps: 32'h60, init: 32'h55, stages_m1: 6, reload_en: 0, reload_idx: 0};
    sat.lfsr2 = '{default: 0};

    start_up();
    bring_up(32'h0, 32'h0, 20, 60'h0);
    expect_reg(REG_DMA_CTRL, 32'h3, 32'h3, "DMA_CTRL ENABLE and EVENT_EN set");
    expect_reg(REG_CORR_EN_LO, 32'hFFFF_FFFF, 32'h0, "CORR_EN_LO clear");
    expect_reg(REG_CORR_EN_HI, 32'h0FFF_FFFF, 32'h0, "CORR_EN_HI clear");
    ev_drain_start();

    // Channels
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      logic [15:0] addrs[$];
      logic [31:0] values[$];
      assign_writes(ch, sat, 64, 128, addrs, values);
      foreach (addrs[i]) reg_write(addrs[i], values[i]);
    end
    read_sample_index(now_index);
    first_block = (now_index + EV_DUMP_MARGIN) / BLOCK_LEN + 1;
    min_margin = longint'(1) << 40;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      longint start;
      int slot;
      slot = ch % CH_PER_ENGINE;
      if (slot % 2 == 0) start = first_block * BLOCK_LEN + BLOCK_LEN - 1;
      else if (pair) start = first_block * BLOCK_LEN;
      else start = (first_block + 1) * BLOCK_LEN;
      start_by_ch[ch] = start;
      read_sample_index(now_index);
      if (start - now_index < min_margin) min_margin = start - now_index;
      reg_write(REG_ARM_TARGET_FRAC, 32'h0);
      reg_write(REG_ARM_TARGET_LO, 32'(start));
      reg_write(REG_ARM_TARGET_HI, 32'((start >> 32) & 16'hFFFF));
      reg_write(REG_ARM_PERIOD_FRAC, 32'h0);
      reg_write(REG_ARM_PERIOD_INT, 32'(EV_DUMP_PERIOD));
      reg_write(REG_ARM_EPOCH, 32'h0);
      reg_write(REG_ARM_CARR_RATE, 32'(hz_rate(1000.0)));
      reg_write(REG_ARM_CODE_RATE, EV_DUMP_CODE_RATE);
      reg_write(REG_ARM_CODE_OFS, 32'h0);
      host_command(CMD_ARM, ch);
      tag_by_ch[ch] = (tag_by_ch[ch] + 1) & 8'hFF;
      arm_target_by_ch[ch] = start << 16;
      arm_period_by_ch[ch] = longint'(EV_DUMP_PERIOD) << 16;
      arm_epoch_by_ch[ch] = 0;
      note($sformatf(
           "arm p=%0d ch=%0d target=%0d period=%0d epoch=0 sec_idx=0 carr_rate=%0d code_rate=%0d code_ofs=0 index_at_issue=%0d tag=%0d",
           phase,
           ch,
           start << 16,
           longint'(EV_DUMP_PERIOD) << 16,
           hz_rate(1000.0),
           EV_DUMP_CODE_RATE,
           now_index,
           tag_by_ch[ch]
           ));
    end
    check(min_margin >= 2048, $sformatf(
          "%s: every arm target at least 2,048 samples ahead of the index read before it (%0d)",
          what,
          min_margin
          ));
    for (int ch = 0; ch < NUM_CHANNELS; ch += 7)
      expect_reg(REG_CH_STATE + 16'(4 * ch), 32'h1FF, 32'h100 | 32'(tag_by_ch[ch]), $sformatf(
                 "%s: CH_STATE %0d armed", what, ch));

    // Run, then stop every channel so that DUMP_LOST settles
    run_end = first_block * BLOCK_LEN + longint'(EV_DUMP_RUN_CYCLES / 6);
    wait_index(run_end);
    read_sample_index(stop_issue);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      host_command(CMD_STOP, ch);
      tag_by_ch[ch] = (tag_by_ch[ch] + 1) & 8'hFF;
    end
    read_sample_index(stop_done);
    note($sformatf("stops p=%0d index_at_issue=%0d index_done=%0d", phase, stop_issue, stop_done));
    ev_wait_cycles(EV_DUMP_SETTLE);
    reg_read(REG_DUMP_LOST, lost_first);
    ev_wait_cycles(EV_DUMP_SETTLE);
    reg_read(REG_DUMP_LOST, lost_final);
    ev_drain_final();

    // Counters
    reg_read(REG_EVENT_DROP, event_drop);
    reg_read(REG_REC_DROP, rec_drop);
    reg_read(REG_STATUS, status);
    reg_read(REG_GAP_COUNT, markers);
    count = event_records.exists(EV_DUMP_LOST) ? event_records[EV_DUMP_LOST] : 0;
    note($sformatf(
         "regval p=%0d name=DUMP_LOST value=%0d events=%0d event_drop=%0d rec_drop=%0d",
         phase,
         lost_final,
         count,
         event_drop,
         rec_drop
         ));
    $display("%s: DUMP_LOST %0d, %0d EV_DUMP_LOST records, EVENT_DROP %h, REC_DROP %0d", what,
             lost_final, count, event_drop, rec_drop);
    check(markers == 0, $sformatf("%s: no gap, so every block holds 64 samples (GAP_COUNT %0d)",
                                  what, markers));
    check(lost_final > 0, $sformatf("%s: the engine FIFOs overflow (DUMP_LOST %0d)", what,
                                    lost_final));
    check(lost_first == lost_final, $sformatf(
          "%s: DUMP_LOST settles once every channel is stopped (%0d then %0d)",
          what,
          lost_first,
          lost_final
          ));
    check(event_drop[15:8] == 8'h0, $sformatf(
          "%s: no EV_DUMP_LOST event lost in the collector (EVENT_DROP 15:8 %0d)",
          what,
          event_drop[15:8]
          ));
    check(event_drop[7:0] == 8'h0, $sformatf(
          "%s: no sequencer event lost (EVENT_DROP 7:0 %0d)", what, event_drop[7:0]));
    check(longint'(count) == longint'(lost_final) - longint'(event_drop[15:8]), $sformatf(
          "%s: every lost dump raises one EV_DUMP_LOST record (%0d records, DUMP_LOST %0d, EVENT_DROP 15:8 %0d)",
          what,
          count,
          lost_final,
          event_drop[15:8]
          ));
    // Events are the only records, so REC_DROP counts events presented and dropped.
    check(longint'(count) + longint'(rec_drop) + longint'(event_drop[15:8]) == longint'(lost_final),
          $sformatf(
          "%s: every lost dump presents an EV_DUMP_LOST record or is counted in EVENT_DROP 15:8 (%0d written + %0d dropped + %0d, DUMP_LOST %0d)",
          what,
          count,
          rec_drop,
          event_drop[15:8],
          lost_final
          ));
    check(rec_drop == 0, $sformatf("%s: REC_DROP is 0 (%0d)", what, rec_drop));
    check(status[2] == (event_drop != 0), $sformatf(
          "%s: STATUS.EVENT_DROP %0d with EVENT_DROP %h", what, status[2], event_drop));
    expect_reg(REG_IRQ_STATUS, 32'h24, 32'h20, {
               what, ": DUMP_LOST interrupt status set, REC_DROP clear"});
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, {what, ": DMA_STATUS.ERROR clear"});
    ev_check_sequence(what);

    // Every event names a channel, one of its dump samples and the total
    others = 0;
    off_grid = 0;
    duplicates = 0;
    arg_down = 0;
    arg_short = 0;
    reserved_wrong = 0;
    bad_channel = 0;
    last_arg = 0;
    max_arg = 0;
    count = 0;
    foreach (ev_recs[i]) begin
      logic [3:0][63:0] rec;
      longint index;
      longint arg;
      int ch;
      string key;
      rec = ev_recs[i];
      if (rec[0][55:48] != EV_DUMP_LOST) begin
        if (others < EV_REPORT_MAX)
          $display("%s: event record %0d has code %0d", what, i, rec[0][55:48]);
        others++;
        continue;
      end
      count++;
      ch = int'(rec[0][23:16]);
      index = longint'(rec[1][47:0]);
      arg = longint'(rec[2][31:0]);
      if (rec[0][63:56] != 8'h0 || rec[1][63:48] != 16'h0 || rec[2][63:32] != 32'h0 ||
          rec[3] != 64'h0)
        reserved_wrong++;
      if (ch >= NUM_CHANNELS) begin
        bad_channel++;
        continue;
      end
      events_by_ch[ch] = events_by_ch.exists(ch) ? events_by_ch[ch] + 1 : 1;
      if (index < start_by_ch[ch] + EV_DUMP_PERIOD ||
          (index - start_by_ch[ch]) % EV_DUMP_PERIOD != 0 ||
          index > stop_done + 2 * EV_DUMP_PERIOD) begin
        if (off_grid < EV_REPORT_MAX)
          $display("%s: EV_DUMP_LOST of channel %0d at index %0d, dumps at %0d + k * %0d", what,
                   ch, index, start_by_ch[ch], EV_DUMP_PERIOD);
        off_grid++;
      end
      key = $sformatf("%0d/%0d", ch, index);
      if (seen.exists(key)) duplicates++;
      seen[key] = 1;
      if (arg < last_arg) begin
        if (arg_down < EV_REPORT_MAX)
          $display("%s: EV_DUMP_LOST %0d has argument %0d after %0d", what, count, arg, last_arg);
        arg_down++;
      end
      if (arg < longint'(count)) begin
        if (arg_short < EV_REPORT_MAX)
          $display("%s: EV_DUMP_LOST %0d has argument %0d", what, count, arg);
        arg_short++;
      end
      last_arg = arg;
      if (arg > max_arg) max_arg = arg;
    end
    check(others == 0, $sformatf("%s: no event other than EV_DUMP_LOST (%0d)", what, others));
    check(bad_channel == 0, $sformatf(
          "%s: every EV_DUMP_LOST names a channel below 60 (%0d do not)", what, bad_channel));
    check(off_grid == 0, $sformatf(
          "%s: every EV_DUMP_LOST index is a dump sample of its channel (%0d of %0d are not)",
          what,
          off_grid,
          count
          ));
    check(duplicates == 0, $sformatf(
          "%s: no dump is reported lost twice (%0d repeats)", what, duplicates));
    check(arg_down == 0, $sformatf(
          "%s: the EV_DUMP_LOST argument never decreases (%0d decreases)", what, arg_down));
    check(arg_short == 0, $sformatf(
          "%s: each argument is at least the number of EV_DUMP_LOST records so far (%0d short)",
          what,
          arg_short
          ));
    check(max_arg <= longint'(lost_final), $sformatf(
          "%s: the largest argument %0d is at most DUMP_LOST %0d", what, max_arg, lost_final));
    check(count == 0 || max_arg == longint'(lost_final) || event_drop[15:8] != 0, $sformatf(
          "%s: the event of the last loss carries the final DUMP_LOST (%0d, DUMP_LOST %0d)",
          what,
          max_arg,
          lost_final
          ));
    check(reserved_wrong == 0, $sformatf(
          "%s: EV_DUMP_LOST records have zero reserved bits (%0d wrong)", what, reserved_wrong));
    foreach (events_by_ch[ch])
      if (events_by_ch[ch] > int'((stop_done + 2 * EV_DUMP_PERIOD - start_by_ch[ch]) /
                                  EV_DUMP_PERIOD))
        check(0, $sformatf(
              "%s: channel %0d has %0d EV_DUMP_LOST, more than the dumps it made",
              what,
              ch,
              events_by_ch[ch]
              ));
  endtask
