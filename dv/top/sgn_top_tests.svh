// Test sequences of sgn_top_tb, one method per +test name.

class sgn_top_test extends sgn_top_env;

  function new(string name, sgn_tb_sig_gen generator, int run_time_us);
    super.new(name, generator, run_time_us);
  endfunction

  task run();
    case (test_name)
      "corr": test_corr();
      "overflow": test_overflow();
      "gaps": test_gaps();
      "slow_clock": test_slow_clock();
      "reset_sample": test_reset_sample();
      "reset_proc": test_reset_proc(4);
      "reset_pulse": test_reset_proc(1);
      "dma": test_dma();
      "stall": test_stall();
      "stall_index": test_stall();
      "reassign": test_reassign();
      "stop": test_stop();
      "cmd_b2b": test_cmd_b2b();
      "arm_gap": test_arm_gap();
      "overrange": test_overrange();
      "dma_commit": test_dma_commit();
      "agc": test_agc();
      default: check(0, {"unknown test ", test_name});
    endcase
  endtask

  // SEVERAL SATELLITES, BOTH BANDS, CONDITIONING ON
  task test_corr();
    int channels[$];
    sgn_tb_sat sat;
    gen.dc_offset[0] = 0.4;
    gen.dc_offset[1] = -0.3;
    gen.pulse_period = 20011;
    gen.pulse_width = 6;
    gen.pulse_amp = 12.0;
    gen.pulse_band[0] = 1;
    standard_sky(1);
    sat = make_ca(24, 48.0, 3300.0, 300.1);
    sat.doppler_rate_hz = 60.0;
    gen.add_sat(sat);
    sat_by_ch[14] = sat;
    sat = make_l5(13'h1234, 20'h04D4E, 20, 44.0, -2000.0, 8000.25);
    gen.add_sat(sat);
    sat_by_ch[45] = sat;
    foreach (sat_by_ch[ch]) channels.push_back(ch);

    start_up();
    check_reset_values("after power-up");
    // DC removal on both bands (k 10 and 12), blanking on L1 (R 4, H 8)
    bring_up(32'h0000_0CA3, 32'h0008_0041, 16, channel_mask(channels));
    start_channels();
    rate_update(0, 2000, 40);
    code_offset(7, 32'h0002_0000);
    code_offset(30, -32'sh0001_0000);
    drain_enable = 1;
    wait_us(real'(run_us));
    final_drain();

    expect_reg(REG_GAP_COUNT, 32'hFFFF_FFFF, 32'h0, "no gap at 6:1");
    expect_reg(REG_STATUS, 32'h1, 32'h0, "no time lost at 6:1");
    check_quiet_end("corr");
    check_channels_reported("corr");
    check(!event_records.exists(EV_GAP), "no gap event at 6:1");
    check_agc_bank();
    expect_reg(REG_IRQ_STATUS, 32'h81, 32'h81, "REC and AGC interrupt status set");
    check_irq_level("corr end");
  endtask

  // AGC STATISTICS WINDOW BY WINDOW
  task test_agc();
    int snapshots  [2];
    int discarded;
    bit consistent;
    gen.dc_offset[0] = 0.4;
    gen.dc_offset[1] = -0.3;
    gen.pulse_period = 1499;
    gen.pulse_width = 6;
    gen.pulse_phase = 800;
    gen.pulse_amp = 12.0;
    gen.pulse_band[0] = 1;
    gen.pulse_band[1] = 1;

    start_up();
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    // DC removal on both bands (k 10 and 12), blanking on both (R 3, H 5)
    set_conditioner(32'h0000_0CA3, 32'h0005_0033);
    set_agc_window(12);
    discarded = 0;
    snapshots = '{0, 0};

    // Two window sizes, the second set in mid-window to check the restart
    for (int segment = 0; segment < 2; segment++) begin
      longint unsigned segment_end;
      segment_end = u_fe.edge_count + longint'(real'(run_us) * 0.45e-6 * FS_HZ);
      while (u_fe.edge_count < segment_end) begin
        wait_us(80.0 + real'($urandom_range(0, 60)));
        agc_snapshot(consistent);
        if (consistent) snapshots[segment]++;
        else discarded++;
      end
      if (segment == 0) begin
        wait_us(13.7);
        set_agc_window(11);
      end
    end

    // Snapshots back to back over more than one window, so one straddles a close
    begin
      longint unsigned burst_end;
      burst_end = u_fe.edge_count + 2 * 2048;
      while (u_fe.edge_count < burst_end) begin
        agc_snapshot(consistent);
        if (consistent) snapshots[1]++;
        else discarded++;
      end
    end

    // AGC status is set again by the next window after a clear
    expect_reg(REG_IRQ_STATUS, 32'h80, 32'h80, "AGC interrupt status set by closed windows");
    reg_write(REG_IRQ_STATUS, 32'h80);
    wait_us(80.0);
    expect_reg(REG_IRQ_STATUS, 32'h80, 32'h80, "AGC interrupt status set again after W1C");
    check_irq_level("agc end");

    expect_reg(REG_GAP_COUNT, 32'hFFFF_FFFF, 32'h0, "no gap, so every driven sample arrives");
    expect_reg(REG_STATUS, 32'h1, 32'h0, "no time lost");
    check(snapshots[0] >= 4 && snapshots[1] >= 4, $sformatf(
          "consistent AGC snapshots: %0d at W 12, %0d at W 11", snapshots[0], snapshots[1]));
    $display("agc: %0d and %0d consistent snapshots, %0d discarded", snapshots[0], snapshots[1],
             discarded);
  endtask

  // ONE TRANSIENT OVERFLOW MID-EPOCH
  task test_overflow();
    int channels[$];
    logic [31:0] markers_after;
    logic [31:0] markers_end;
    standard_sky(1);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_edge(mid_epoch_edge(0, u_fe.edge_count + 61380));
    fifo_overflow(24, "transient");
    expect_reg(REG_IRQ_STATUS, 32'h08, 32'h08, "GAP interrupt status after the overflow");
    expect_reg(REG_STATUS, 32'h1, 32'h0, "an exact overflow is not time-lost");
    reg_read(REG_GAP_COUNT, markers_after);
    wait_us(real'(run_us) - 1300.0);
    final_drain();
    reg_read(REG_GAP_COUNT, markers_end);
    check(markers_end == markers_after, $sformatf(
          "loss returns to zero after one transient: %0d markers then %0d at the end",
          markers_after,
          markers_end
          ));
    check(event_records.exists(EV_GAP), "the overflow raises an EV_GAP record");
    check(!event_records.exists(EV_TIME_LOST), "the overflow raises no EV_TIME_LOST record");
    check_quiet_end("overflow");
    check_channels_reported("overflow");
  endtask

  // GAPS OF ABOUT 1, 9, 12, 16 AND 255 SAMPLES MID-EPOCH
  task test_gaps();
    int channels[$];
    int sizes[5] = '{1, 9, 12, 16, 250};
    int owners[5] = '{0, 30, 59, 21, 7};
    standard_sky(1);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(900.0);
    for (int g = 0; g < 4; g++) begin
      wait_edge(mid_epoch_edge(owners[g], u_fe.edge_count + 12000));
      fifo_overflow(sizes[g], $sformatf("gap_%0d", sizes[g]));
    end
    expect_reg(REG_STATUS, 32'h1, 32'h0, "exact gaps are not time-lost");
    // A drop count of 255 or more is time-lost (TL_SATURATED, or TL_OVERRANGE
    // once merged), so this one comes last.
    wait_edge(mid_epoch_edge(owners[4], u_fe.edge_count + 12000));
    fifo_overflow(sizes[4] + 16, "gap_saturated", 1);
    expect_reg(REG_STATUS, 32'h1, 32'h1, "a saturated drop count sets STATUS.TIME_LOST");
    expect_reg(REG_IRQ_STATUS, 32'h18, 32'h18, "GAP and TIME_LOST interrupt status");
    wait_us(600.0);
    final_drain();
    check(event_records.exists(EV_TIME_LOST), "the saturated drop raises EV_TIME_LOST");
    check_quiet_end("gaps");
  endtask

  // PROCESSING CLOCK SLOWER THAN 6:1
  task test_slow_clock();
    int channels[$];
    real slow_ppm;
    logic [31:0] gap_samples;
    logic [31:0] markers;
    longint index;
    real loss_ppm;
    if (!$value$plusargs("slow_ppm=%f", slow_ppm)) slow_ppm = 2000.0;
    standard_sky(0);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    u_fe.clk_slow_ppm = slow_ppm;
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(real'(run_us));
    final_drain();
    reg_read(REG_GAP_SAMPLES, gap_samples);
    reg_read(REG_GAP_COUNT, markers);
    read_sample_index(index);
    loss_ppm = real'(gap_samples) / real'(index) * 1.0e6;
    note($sformatf(
         "loss p=%0d slow_ppm=%0f gap_samples=%0d markers=%0d index=%0d loss_ppm=%0f",
         phase,
         slow_ppm,
         gap_samples,
         markers,
         index,
         loss_ppm
         ));
    $display("slow clock: %0.1f ppm slow, %0d of %0d sample periods lost in %0d gaps (%0.1f ppm)",
             slow_ppm, gap_samples, index, markers, loss_ppm);
    check(markers > 0, "a slow processing clock loses samples within the run");
    // The backlog is returned to nominal after every gap, so the loss stays
    // near the clock deficit. The bound allows one block and the FIFO of slack.
    check(
        real'(gap_samples) <= 2.0 * slow_ppm * 1.0e-6 * real'(index) +
              2.0 * (BLOCK_LEN + CDC_DEPTH),
        $sformatf("loss %0.1f ppm stays near the %0.1f ppm deficit", loss_ppm, slow_ppm));
    expect_reg(REG_STATUS, 32'h1, 32'h0, "losses at a slow clock are exact, not time-lost");
    check_quiet_end("slow clock");
  endtask

  // SAMPLE-DOMAIN RESET ALONE, MID-TRAFFIC
  task test_reset_sample();
    int channels[$];
    longint index_before;
    longint index_after;
    logic [31:0] id_value;
    int status;
    standard_sky(1);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_edge(mid_epoch_edge(0, u_fe.edge_count + 61380));
    read_sample_index(index_before);
    note($sformatf("hint p=%0d kind=fe_reset edge=%0d", phase, u_fe.edge_count));
    fork
      sample_reset(8);
      begin
        @(posedge fe_rst_n);
        fork
          u_host.read(REG_ID, id_value, status, 1);
          begin
            int write_status;
            u_host.write(REG_IRQ_ENABLE, 32'h0000_00A5, write_status, 4'hF, 1);
            check(write_status == int'(RESP_OKAY),
                  "write in the first cycle after the sample reset");
          end
        join
        check(status == int'(RESP_OKAY) && id_value == 32'h5347_4E31, $sformatf(
              "read in the first cycle after the sample reset returns ID %h", id_value));
      end
    join
    expect_reg(REG_IRQ_ENABLE, 32'hFF, 32'hA5, "IRQ_ENABLE written right after the sample reset");
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    wait_us(200.0);
    read_sample_index(index_after);
    check(index_after > index_before, $sformatf(
          "the sample index keeps counting across a sample reset (%0d then %0d)",
          index_before,
          index_after
          ));
    expect_reg(REG_STATUS, 32'h1, 32'h1, "a sample reset sets STATUS.TIME_LOST");
    expect_reg(REG_IRQ_STATUS, 32'h10, 32'h10, "TIME_LOST interrupt status after a sample reset");
    expect_reg(REG_DMA_CTRL, 32'h3, 32'h3, "the DMA keeps its state across a sample reset");
    foreach (channels[i])
      expect_reg(REG_CH_STATE + 16'(4 * channels[i]), 32'h1FF,
                 32'h100 | 32'(tag_by_ch[channels[i]]), $sformatf(
                 "channel %0d keeps running across a sample reset", channels[i]));
    wait_us(real'(run_us) - 1500.0);
    final_drain();
    check(event_records.exists(EV_TIME_LOST), "the sample reset raises EV_TIME_LOST");
    check_quiet_end("sample reset");
    check_channels_reported("sample reset");
  endtask

  // PROCESSING-DOMAIN RESET ALONE, MID-TRAFFIC
  task test_reset_proc(input int cycles);
    int channels[$];
    logic [31:0] id_value;
    int status;
    int write_status;
    longint index;
    standard_sky(1);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    u_mem.aw_ready_pct = 30;
    u_mem.w_ready_pct  = 30;
    u_mem.b_delay_max  = 300;
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_edge(mid_epoch_edge(0, u_fe.edge_count + 61380));
    final_drain();
    // Reset while bursts are outstanding at the slow memory.
    while (u_mem.outstanding == 0 && u_fe.edge_count < 64'd400_000) @(posedge clk);
    note($sformatf(
         "reset p=%0d cycles=%0d outstanding=%0d edge=%0d",
         phase,
         cycles,
         u_mem.outstanding,
         u_fe.edge_count
         ));
    fork
      processing_reset(cycles);
      begin
        @(negedge rst_n);
        #1;
        fork
          u_host.read(REG_ID, id_value, status, 1);
          u_host.write(REG_IRQ_ENABLE, 32'h0000_005A, write_status, 4'hF, 1);
        join
      end
    join
    check(status == int'(RESP_OKAY) && id_value == 32'h5347_4E31, $sformatf(
          "read in the first cycle after a %0d-cycle reset returns ID %h", cycles, id_value));
    check(write_status == int'(RESP_OKAY), "write in the first cycle after a processing reset");
    begin_phase();
    // Units answered after the last drain stay in the memory image, and must
    // not pass for records of the new phase.
    u_mem.forget(ring_base, 1 << ring_log2);
    expect_reg(REG_IRQ_ENABLE, 32'hFF, 32'h5A, "IRQ_ENABLE written in the first cycle");
    read_sample_index(index);
    check(index < 4000, $sformatf("the sample index restarts at a processing reset (%0d)", index));
    check_reset_values($sformatf("after a %0d-cycle processing reset", cycles));
    expect_reg(REG_IRQ_STATUS, 32'h7F, 32'h0, "IRQ_STATUS cleared by the processing reset");
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_delay_max  = 4;
    records_by_ch.delete();
    event_records.delete();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(real'(run_us) - 1500.0);
    final_drain();
    check_channels_reported("after the processing reset");
    expect_reg(REG_GAP_COUNT, 32'hFFFF_FFFF, 32'h0, "no gap after the processing reset");
    check_quiet_end("processing reset");
  endtask

  // RING FILL, WRAP, BACKPRESSURE, ERRORS AND INTERRUPTS
  task test_dma();
    int channels[$];
    sgn_tb_sat sat;
    logic [31:0] wr_ptr;
    logic [31:0] wr_ptr_later;
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    logic [31:0] failed_offset;
    int failures_before;
    int records_before;
    sat = make_ca(1, 48.0, 500.0, 10.0);
    gen.add_sat(sat);
    for (int ch = 0; ch < 40; ch++) begin
      sat_by_ch[ch] = (ch == 0) ? sat : make_ca(1 + ch % 32, 40.0, 100.0 * ch, 25.3 * ch);
      channels.push_back(ch);
    end
    u_mem.aw_ready_pct = 50;
    u_mem.w_ready_pct  = 60;
    u_mem.b_delay_max  = 16;
    start_up();
    bring_up(32'h0, 32'h0, 9, channel_mask(channels));
    start_channels();

    // Fill: nothing drains, so records beyond 480 bytes are dropped.
    wait_us(2200.0);
    read_wr_ptr(wr_ptr);
    check(wr_ptr == 448 || wr_ptr == 480, $sformatf(
          "a full 512-byte ring holds at most 480 bytes (WR_PTR %0d)", wr_ptr));
    reg_read(REG_REC_DROP, drops_before);
    check(drops_before > 0, $sformatf(
          "records dropped on a full ring are counted (%0d)", drops_before));
    expect_reg(REG_IRQ_STATUS, 32'h05, 32'h05, "REC and REC_DROP interrupt status on a full ring");
    note($sformatf("regval p=%0d name=REC_DROP value=%0d", phase, drops_before));
    drain_ring();
    note("expect seq_gap=1");

    // Wrap under backpressure.
    drain_period_us = 20;
    drain_enable = 1;
    wait_us(1500.0);
    stop_drain();
    check(records_total > 60, $sformatf(
          "records keep flowing through the wrapping ring (%0d)", records_total));

    // W1C: writing 0 keeps a bit, writing 1 clears it.
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_IRQ_STATUS, 32'h0);
    expect_reg(REG_IRQ_STATUS, 32'h04, 32'h04, "writing 0 leaves REC_DROP status set");
    reg_write(REG_IRQ_STATUS, 32'h04);
    expect_reg(REG_IRQ_STATUS, 32'h04, 32'h00, "writing 1 clears REC_DROP status");
    check(!irq, "o_irq low with every interrupt disabled");

    // Error response: the writer stops at the last good record.
    reg_write(REG_IRQ_ENABLE, 32'h02);
    drain_ring();
    failures_before = u_mem.bursts_failed;
    u_mem.error_by_burst[u_mem.bursts_accepted+5] = RESP_SLVERR;
    while (u_mem.bursts_failed == failures_before && u_fe.edge_count < 64'd600_000) @(posedge clk);
    wait_us(20.0);
    expect_reg(REG_DMA_STATUS, 32'hD, 32'h9, "SLVERR sets DMA_STATUS.ERROR with response 2");
    expect_reg(REG_IRQ_STATUS, 32'h02, 32'h02, "DMA_ERR interrupt status");
    check(irq, "o_irq high for an enabled DMA_ERR");
    read_wr_ptr(wr_ptr);
    reg_read(REG_REC_DROP, drops_before);
    wait_us(1000.0);
    read_wr_ptr(wr_ptr_later);
    reg_read(REG_REC_DROP, drops_after);
    check(wr_ptr_later == wr_ptr, "WR_PTR stays put after an error response");
    check(drops_after > drops_before, "records are dropped and counted while stopped by an error");
    check(u_mem.failed_addr.size() > 0, "the memory answered SLVERR");
    if (u_mem.failed_addr.size() > 0) begin
      failed_offset = 32'(u_mem.failed_addr[0] - ring_base);
      check(
          ((failed_offset - wr_ptr) & 32'h1FF) <= 32, $sformatf(
          "WR_PTR %0d is the last good record before the failed unit at %0d", wr_ptr, failed_offset
          ));
    end
    drain_ring();
    note($sformatf("regval p=%0d name=REC_DROP value=%0d", phase, drops_after));

    reg_write(REG_IRQ_STATUS, 32'h02);
    expect_reg(REG_IRQ_STATUS, 32'h02, 32'h00, "DMA_ERR status clears by W1C");
    check(!irq, "o_irq falls when the enabled status is cleared");

    // Recovery: ENABLE copies RD_PTR into WR_PTR and clears ERROR.
    reg_write(REG_DMA_CTRL, 32'h2);
    reg_write(REG_RD_PTR, 32'h40);
    rd_ptr = 32'h40;
    reg_write(REG_DMA_CTRL, 32'h3);
    expect_reg(REG_WR_PTR, 32'hFFFF_FFFF, 32'h40, "ENABLE copies RD_PTR into WR_PTR");
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, "ENABLE clears DMA_STATUS.ERROR");
    records_before = records_total;
    drain_enable   = 1;
    wait_us(600.0);
    stop_drain();
    check(records_total > records_before, "records resume after the error is cleared");

    // DECERR on a later burst.
    failures_before = u_mem.bursts_failed;
    u_mem.error_by_burst[u_mem.bursts_accepted+3] = RESP_DECERR;
    while (u_mem.bursts_failed == failures_before && u_fe.edge_count < 64'd700_000) @(posedge clk);
    wait_us(20.0);
    expect_reg(REG_DMA_STATUS, 32'hD, 32'hD, "DECERR sets DMA_STATUS.ERROR with response 3");
    drain_ring();
    reg_write(REG_DMA_CTRL, 32'h0);
    read_wr_ptr(wr_ptr);
    rd_ptr = wr_ptr;
    reg_write(REG_RD_PTR, rd_ptr);
    reg_write(REG_DMA_CTRL, 32'h3);
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, "ENABLE clears the DECERR error");
    check_irq_level("dma end");
  endtask

  // INPUT STALL
  task test_stall();
    int channels[$];
    logic [31:0] markers_before;
    logic [31:0] markers_after;
    standard_sky(0);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    reg_write(REG_STALL_LIMIT, 32'h1234);
    expect_reg(REG_STALL_LIMIT, 32'hFFFF, 32'h1234, "STALL_LIMIT reads back");
    reg_write(REG_STALL_LIMIT, 32'd64);
    start_channels();
    drain_enable = 1;
    wait_us(1000.0);

    // A stop shorter than STALL_LIMIT cycles loses nothing.
    reg_read(REG_GAP_COUNT, markers_before);
    u_fe.stop_fe_clk(5.0 * 1.0e9 / FS_HZ);
    wait_us(100.0);
    reg_read(REG_GAP_COUNT, markers_after);
    check(markers_after == markers_before, "a short input pause marks no gap");
    expect_reg(REG_IRQ_STATUS, 32'h40, 32'h00, "a short input pause is no stall");

    // A stop of about 1100 processing cycles stalls.
    wait_edge(mid_epoch_edge(0, u_fe.edge_count + 6000));
    note($sformatf("hint p=%0d kind=fe_stop edge=%0d", phase, u_fe.edge_count));
    fork
      u_fe.stop_fe_clk(3000.0);
      begin
        #(1500.0 * 1000.0);
        expect_reg(REG_STATUS, 32'h2, 32'h2, "STATUS.STALLED while the input is stopped");
        expect_reg(REG_IRQ_STATUS, 32'h40, 32'h40, "STALL interrupt status");
      end
    join
    // The first edge after the stop is the sample that must carry the marker.
    note($sformatf("hint p=%0d kind=fe_resume edge=%0d", phase, u_fe.stop_edge));
    note($sformatf("expect stall_edge=%0d", u_fe.stop_edge));
    if ($test$plusargs("stall_index_exact")) note("expect stall_index_exact=1");
    wait_us(100.0);
    expect_reg(REG_STATUS, 32'h3, 32'h1, "STALLED clears on resume and TIME_LOST stays");
    expect_reg(REG_IRQ_STATUS, 32'h10, 32'h10, "TIME_LOST interrupt status after a stall");
    wait_us(real'(run_us) - 1400.0);
    final_drain();
    check(event_records.exists(EV_STALL), "the stall raises EV_STALL");
    check(event_records.exists(EV_TIME_LOST), "the stall is followed by EV_TIME_LOST");
    check_quiet_end("stall");
    check_channels_reported("stall");
  endtask

  // REASSIGN WHILE A DUMP IS IN FLIGHT
  // The AXI4 memory holds awready low around a dump of channel 0, so the
  // dump is still inside the record path when ASSIGN and ARM land.
  task test_reassign();
    int channels[$];
    sgn_tb_sat sat;
    sgn_tb_sat new_sat;
    longint index;
    longint dump_index;
    int old_tag;
    int bursts_before;
    string old_key;
    standard_sky(1);
    new_sat = make_ca(24, 47.0, 2100.0, 412.6);
    gen.add_sat(new_sat);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(1200.0);

    read_sample_index(index);
    dump_index = next_dump_index(0, index + 1000);
    wait_edge(longint'(dump_index + offset_estimate - 200));
    u_mem.aw_ready_pct = 0;
    repeat (2) @(posedge clk);
    bursts_before = u_mem.bursts_accepted;
    wait_edge(longint'(dump_index + offset_estimate + 400));
    old_tag = tag_by_ch[0];
    assign_channel(0, new_sat, half_narrow_of(new_sat), half_wide_of(new_sat));
    arm_channel(0, 4096);
    expect_reg(REG_CH_STATE, 32'h1FF, 32'h100 | 32'(tag_by_ch[0]),
               "CH_STATE 0 shows the new tag and run after the reassignment");
    wait_us(150.0);
    check(u_mem.bursts_accepted == bursts_before,
          "no burst is accepted while the reassignment lands");
    u_mem.aw_ready_pct = 100;
    wait_us(real'(run_us) - 1700.0);
    final_drain();

    old_key = $sformatf("0/%0d", old_tag);
    check(last_idx_by_key.exists(old_key) && last_idx_by_key[old_key] >= dump_index - 2, $sformatf(
          "the dump at %0d, in flight at the reassignment, arrives with the old tag %0d (last %0d)",
          dump_index,
          old_tag,
          last_idx_by_key.exists(
              old_key
          ) ? last_idx_by_key[old_key] : -1
          ));
    check(last_idx_by_key.exists($sformatf("0/%0d", tag_by_ch[0])), $sformatf(
          "channel 0 reports under its new tag %0d", tag_by_ch[0]));
    check_quiet_end("reassign");
  endtask

  // STOP OF A RUNNING AND OF AN ARMED CHANNEL
  task test_stop();
    int channels[$];
    sgn_tb_sat sat;
    longint index;
    longint target_45;
    int running_tag;
    int stopped_tag;
    standard_sky(0);
    sat = make_ca(24, 44.0, 300.0, 61.0);
    gen.add_sat(sat);
    sat_by_ch[45] = sat;
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    foreach (channels[i]) begin
      sat = sat_by_ch[channels[i]];
      assign_channel(channels[i], sat, half_narrow_of(sat), half_wide_of(sat));
    end
    foreach (channels[i]) if (channels[i] != 45) arm_channel(channels[i], 4096);
    // Channel 45 is armed about 1.1 ms ahead and stopped before its target.
    arm_channel(45, 70_000);
    target_45 = arm_target_by_ch[45] >> 16;
    drain_enable = 1;
    wait_us(800.0);

    read_sample_index(index);
    check(index + 2048 < target_45, $sformatf(
          "channel 45 is stopped before its target (index %0d, target %0d)", index, target_45));
    stop_channel(45);
    expect_reg(REG_CH_STATE + 16'(4 * 45), 32'h1FF, 32'(tag_by_ch[45]),
               "CH_STATE 45 shows the new tag and run 0 after STOP of an armed channel");

    wait_us(600.0);
    wait_edge(mid_epoch_edge(7, u_fe.edge_count + 6000));
    running_tag = tag_by_ch[7];
    stop_channel(7);
    stopped_tag = tag_by_ch[7];
    expect_reg(REG_CH_STATE + 16'(4 * 7), 32'h1FF, 32'(stopped_tag),
               "CH_STATE 7 shows the new tag and run 0 after STOP");
    wait_us(real'(run_us) - 2200.0);
    final_drain();
    read_sample_index(index);
    check(index > target_45 + 2 * (arm_period_by_ch[45] >> 16), $sformatf(
          "the run goes two periods past the target of channel 45 (index %0d)", index));
    expect_reg(REG_CH_STATE + 16'(4 * 7), 32'h1FF, 32'(stopped_tag),
               "CH_STATE 7 still stopped at the end");
    check(!records_by_ch.exists(45), "a channel stopped before its target never reports");
    check(!last_idx_by_key.exists($sformatf("7/%0d", stopped_tag)),
          "a stopped channel makes no dump under its new tag");
    check(last_idx_by_key.exists($sformatf("7/%0d", running_tag)),
          "channel 7 reported before the STOP");
    check_quiet_end("stop");
  endtask

  // BACK-TO-BACK CMD WRITES
  task test_cmd_b2b();
    int channels[$];
    sgn_tb_sat sat;
    logic [15:0] addrs[$];
    logic [31:0] values[$];
    longint now_index;
    longint epoch;
    standard_sky(0);
    sat = make_ca(24, 46.0, -1500.0, 812.2);
    gen.add_sat(sat);
    sat_by_ch[14] = sat;
    sat = make_ca(17, 44.0, 2900.0, 37.9);
    gen.add_sat(sat);
    sat_by_ch[15] = sat;
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    u_host.max_gap = 0;
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));

    // ASSIGN of 0 then of 7, and ARM of 0 then of 7. The staging writes of 7
    // follow the CMD write of 0 while that command may still be pending.
    foreach (channels[i])
      if (channels[i] >= 14) begin
        sat = sat_by_ch[channels[i]];
        assign_channel(channels[i], sat, half_narrow_of(sat), half_wide_of(sat));
      end
    assign_writes(0, sat_by_ch[0], half_narrow_of(sat_by_ch[0]), half_wide_of(sat_by_ch[0]), addrs,
                  values);
    assign_writes(7, sat_by_ch[7], half_narrow_of(sat_by_ch[7]), half_wide_of(sat_by_ch[7]), addrs,
                  values);
    write_back_to_back(addrs, values);
    addrs.delete();
    values.delete();
    read_sample_index(now_index);
    arm_writes(0, 4096, 0, now_index, addrs, values);
    arm_writes(7, 4096, 0, now_index, addrs, values);
    write_back_to_back(addrs, values);

    // ASSIGN then ARM of channel 30 as two consecutive CMD writes.
    addrs.delete();
    values.delete();
    assign_writes(30, sat_by_ch[30], 128, 256, addrs, values);
    begin
      logic [15:0] cmd_addr;
      logic [31:0] cmd_value;
      logic [15:0] arm_addrs [$];
      logic [31:0] arm_values[$];
      cmd_addr  = addrs.pop_back();
      cmd_value = values.pop_back();
      read_sample_index(now_index);
      arm_writes(30, 4096, 0, now_index, arm_addrs, arm_values);
      for (int i = 0; i + 1 < arm_addrs.size(); i++) begin
        addrs.push_back(arm_addrs[i]);
        values.push_back(arm_values[i]);
      end
      addrs.push_back(cmd_addr);
      values.push_back(cmd_value);
      addrs.push_back(arm_addrs[arm_addrs.size()-1]);
      values.push_back(arm_values[arm_values.size()-1]);
    end
    write_back_to_back(addrs, values);
    $display("cmd_b2b: the ARM write after the ASSIGN write waited %0d cycles for awready",
             u_host.last_aw_wait);

    // ARM of 14 and 15 as consecutive CMD writes after both stagings.
    addrs.delete();
    values.delete();
    read_sample_index(now_index);
    arm_writes(14, 4096, 0, now_index, addrs, values);
    arm_writes(15, 4096, 0, now_index, addrs, values);
    write_back_to_back(addrs, values);
    foreach (channels[i])
      expect_reg(REG_CH_STATE + 16'(4 * channels[i]), 32'h1FF,
                 32'h100 | 32'(tag_by_ch[channels[i]]), $sformatf(
                 "CH_STATE %0d after back-to-back commands", channels[i]));

    drain_enable = 1;
    wait_us(1200.0);

    // RATE then OFFSET of channel 14 as consecutive CMD writes.
    addrs.delete();
    values.delete();
    future_epoch(14, 4096, epoch, now_index);
    rate_writes(14, 1500, 30, epoch, now_index, addrs, values);
    offset_writes(14, 32'h0001_8000, epoch, now_index, addrs, values);
    begin
      logic [15:0] rate_cmd_addr;
      logic [31:0] rate_cmd_value;
      rate_cmd_addr  = addrs[3];
      rate_cmd_value = values[3];
      addrs.delete(3);
      values.delete(3);
      addrs.insert(addrs.size() - 1, rate_cmd_addr);
      values.insert(values.size() - 1, rate_cmd_value);
    end
    write_back_to_back(addrs, values);

    // STOP of 15 and 7 back to back.
    begin
      longint index_at_issue;
      read_sample_index(index_at_issue);
      addrs.delete();
      values.delete();
      addrs.push_back(REG_CMD);
      values.push_back(command_word(CMD_STOP, 15));
      addrs.push_back(REG_CMD);
      values.push_back(command_word(CMD_STOP, 7));
      write_back_to_back(addrs, values);
      tag_by_ch[15] = (tag_by_ch[15] + 1) & 8'hFF;
      note_tag_change("stop", 15, index_at_issue);
      tag_by_ch[7] = (tag_by_ch[7] + 1) & 8'hFF;
      note_tag_change("stop", 7, index_at_issue);
    end
    expect_reg(REG_CH_STATE + 16'(4 * 15), 32'h1FF, 32'(tag_by_ch[15]),
               "CH_STATE 15 after two STOP writes back to back");
    expect_reg(REG_CH_STATE + 16'(4 * 7), 32'h1FF, 32'(tag_by_ch[7]),
               "CH_STATE 7 after two STOP writes back to back");

    wait_us(real'(run_us) - 1800.0);
    final_drain();
    check_quiet_end("cmd_b2b");
  endtask

  // ARM WITH ITS TARGET INSIDE A GAP
  task test_arm_gap();
    int channels[$];
    sgn_tb_sat sat;
    longint target_index;
    int drops;
    standard_sky(0);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    sat = make_ca(24, 46.0, 1700.0, 250.4);
    gen.add_sat(sat);
    channels.push_back(14);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(900.0);

    sat_by_ch[14] = sat;
    assign_channel(14, sat, half_narrow_of(sat), half_wide_of(sat));
    arm_channel(14, 6000);
    // Centre a gap of about 120 indices on the target.
    drops = 120;
    target_index = (arm_target_by_ch[14] + 64'hFFFF) >> 16;
    wait_edge(longint'(target_index + offset_estimate - CDC_DEPTH - drops / 2));
    fifo_overflow(drops, "arm_gap");
    note($sformatf("expect arm_gap_ch=14 arm_gap_target=%0d", target_index));
    wait_us(real'(run_us) - 1500.0);
    final_drain();
    check(records_by_ch.exists(14), "the channel armed into a gap starts one period later");
    check_quiet_end("arm_gap");
  endtask

  // TWO GAPS IN ONE BLOCK, MERGED COUNT ABOVE 255
  task test_overrange();
    int channels[$];
    longint index_before;
    longint index_after;
    longint offset_before;
    longint first_marker;
    logic [31:0] gap_samples_before;
    logic [31:0] gap_samples_after;
    logic [31:0] gap_count_before;
    logic [31:0] gap_count_after;
    int drops;
    standard_sky(1);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    // Every channel dumps at least once before the gaps, so the checker can
    // align the stream on records from before them.
    wait_us(1800.0);

    // No gap came before, so blocks start at multiples of 64. The first
    // marker is aimed at block offset 12, and the second pause follows two
    // sample periods after the first ends.
    drops = 160;
    read_sample_index(index_before);
    offset_before = offset_estimate;
    reg_read(REG_GAP_SAMPLES, gap_samples_before);
    reg_read(REG_GAP_COUNT, gap_count_before);
    first_marker = ((index_before + 4000) & ~longint'(63)) + 12;
    wait_edge(longint'(first_marker + offset_estimate - drops - CDC_DEPTH));
    pause_for(drops, "");
    wait_edge(u_fe.edge_count + 2);
    pause_for(drops, "");
    wait_us(100.0);
    read_sample_index(index_after);
    reg_read(REG_GAP_SAMPLES, gap_samples_after);
    reg_read(REG_GAP_COUNT, gap_count_after);
    note($sformatf(
         "overflow p=%0d name=overrange target=%0d gap_samples=%0d markers=%0d time_lost=1",
         phase,
         2 * drops,
         gap_samples_after - gap_samples_before,
         gap_count_after - gap_count_before
         ));
    $display("overrange: GAP_SAMPLES +%0d, GAP_COUNT +%0d, edge minus index %0d then %0d",
             gap_samples_after - gap_samples_before, gap_count_after - gap_count_before,
             offset_before, offset_estimate);
    check(gap_samples_after - gap_samples_before > 255, $sformatf(
          "two gaps in one block count more than 255 sample periods (%0d)",
          gap_samples_after - gap_samples_before
          ));
    check(offset_estimate - offset_before inside {[-3 : 3]}, $sformatf(
          "the sample index advances by the full merged count (edge minus index %0d then %0d)",
          offset_before,
          offset_estimate
          ));
    expect_reg(REG_STATUS, 32'h1, 32'h1, "an over-range gap sets STATUS.TIME_LOST");
    expect_reg(REG_IRQ_STATUS, 32'h10, 32'h10,
               "TIME_LOST interrupt status after an over-range gap");
    wait_us(real'(run_us) - 2400.0);
    final_drain();
    check(event_records.exists(EV_TIME_LOST), "the over-range gap raises EV_TIME_LOST");
    check_quiet_end("overrange");
    check_channels_reported("overrange");
  endtask

  // DMA VISIBILITY: NOTHING BELOW WR_PTR OR ANNOUNCED BY REC BEFORE ITS OKAY
  task test_dma_commit();
    int channels[$];
    sgn_tb_sat sat;
    logic [31:0] wr_ptr;
    logic [31:0] wr_ptr_later;
    logic [31:0] failed_offset;
    logic [31:0] size;
    int failures_before;
    int records_before;
    sat = make_ca(1, 48.0, 500.0, 10.0);
    gen.add_sat(sat);
    // Code delays in groups of eight, so that records come in bursts.
    for (int ch = 0; ch < 40; ch++) begin
      sat_by_ch[ch] = (ch == 0) ? sat :
          make_ca(1 + ch % 32, 40.0, 100.0 * ch, 10.0 + 200.0 * (ch / 8) + 0.37 * (ch % 8));
      channels.push_back(ch);
    end
    // Slow random responses keep four bursts outstanding.
    u_mem.aw_ready_pct = 100;
    u_mem.w_ready_pct  = 100;
    u_mem.b_delay_max  = 1500;
    start_up();
    bring_up(32'h0, 32'h0, 14, channel_mask(channels));
    size = 32'd1 << 14;
    reg_write(REG_IRQ_ENABLE, 32'h1);
    start_channels();
    drain_period_us = 30;
    drain_clears_rec = 1;
    rec_irq_watch = 1;
    drain_enable = 1;
    wait_us(real'(run_us) - 1000.0);
    stop_drain();
    check(
        u_mem.max_outstanding == AXI_MAX_OUTSTANDING, $sformatf(
        "four bursts were outstanding at the slow memory (at most %0d seen)", u_mem.max_outstanding
        ));
    check(rec_irq_edges > 10, $sformatf(
          "REC interrupt edges checked against memory (%0d)", rec_irq_edges));

    // An error response on a unit: the failed record is never announced.
    drain_ring();
    rec_irq_watch = 0;
    failures_before = u_mem.bursts_failed;
    u_mem.error_by_burst[u_mem.bursts_accepted+6] = RESP_SLVERR;
    while (u_mem.bursts_failed == failures_before) begin
      drain_ring();
      wait_us(10.0);
    end
    wait_us(400.0);
    read_wr_ptr(wr_ptr);
    failed_offset = 32'(u_mem.failed_addr[u_mem.failed_addr.size()-1] - ring_base);
    check(((failed_offset - wr_ptr) & (size - 1)) < 64, $sformatf(
          "WR_PTR %0d stops at the record of the failed unit at %0d", wr_ptr, failed_offset));
    drain_ring();
    wait_us(300.0);
    read_wr_ptr(wr_ptr_later);
    check(wr_ptr_later == wr_ptr, $sformatf(
          "WR_PTR stays at %0d after the error (%0d)", wr_ptr, wr_ptr_later));
    expect_reg(REG_DMA_STATUS, 32'hD, 32'h9, "SLVERR sets DMA_STATUS.ERROR with response 2");

    // Recovery at a new RD_PTR, then the visibility checks again. The ring
    // image is forgotten, so the units answered OKAY behind the failed one
    // cannot pass for new records.
    u_mem.forget(ring_base, int'(size));
    reg_write(REG_DMA_CTRL, 32'h2);
    rd_ptr = (rd_ptr + 32'h100) & (size - 1);
    reg_write(REG_RD_PTR, rd_ptr);
    reg_write(REG_DMA_CTRL, 32'h3);
    expect_reg(REG_DMA_STATUS, 32'h1, 32'h0, "ENABLE clears DMA_STATUS.ERROR");
    reg_write(REG_IRQ_STATUS, 32'hFF);
    read_wr_ptr(wr_ptr);
    check(wr_ptr == rd_ptr, "ENABLE copies RD_PTR into WR_PTR");
    records_before = records_total;
    rec_irq_watch  = 1;
    drain_enable   = 1;
    wait_us(600.0);
    final_drain();
    rec_irq_watch = 0;
    check(records_total > records_before, "records resume after the error is cleared");
    $display(
        "dma_commit: %0d WR_PTR reads and %0d REC edges checked, %0d bursts, max %0d outstanding",
        wr_ptr_reads, rec_irq_edges, u_mem.bursts_accepted, u_mem.max_outstanding);
  endtask

endclass
