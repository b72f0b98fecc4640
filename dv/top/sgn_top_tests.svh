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
      "cmd_wait": test_cmd_wait();
      "storm": test_storm();
      "code_write": test_code_write();
      "agc_gaps": test_agc_gaps();
      "meas_smoke": test_meas_smoke();
      "acq_cold": test_acq_cold();
      "acq_arm": test_acq_arm();
      "acq_queue": test_acq_queue();
      default: begin
        bit known;
        run_loop_test(known);
        if (!known) run_lock_test(known);
        if (!known) run_event_test(known);
        if (!known) run_event_lock_test(known);
        if (!known) check(0, {"unknown test ", test_name});
      end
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
      // The readies come from flops that the reset clears, so an access
      // presented in the first cycle after it is taken in the second.
      begin
        @(posedge rst_n);
        @(negedge clk);
        check(!s_awready && !s_wready && !s_arready, $sformatf(
              "AXI4-Lite ready in the first cycle after a %0d-cycle reset", cycles));
        @(negedge clk);
        check(s_awready && s_wready && s_arready, $sformatf(
              "AXI4-Lite ready low in the second cycle after a %0d-cycle reset", cycles));
      end
    join
    check(status == int'(RESP_OKAY) && id_value == 32'h5347_4E31, $sformatf(
          "read in the first cycle after a %0d-cycle reset returns ID %h", cycles, id_value));
    check(write_status == int'(RESP_OKAY), "write in the first cycle after a processing reset");
    check(u_host.last_aw_wait == 1, $sformatf(
          "write address presented after a processing reset waited %0d cycles, expected 1",
          u_host.last_aw_wait
          ));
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

  // CMD WRITE HELD BY A PENDING COMMAND
  // A host that waits for each response never finds a command pending,
  // because the arbiter takes it within two cycles. Here the host presents
  // each write as soon as the one before has its address and data taken.
  // ASSIGN and ARM of one channel are staged, then written as two CMD
  // writes with a staging write behind them, so the ARM write arrives while
  // the ASSIGN is pending and the staging write while the ARM is. Each pair
  // must leave the channel armed under a tag two steps on, and the runs are
  // compared with the model, which would fail if the ARM had taken the
  // staging value written after it.
  task test_cmd_wait();
    int channels[$];
    sgn_tb_sat sat;
    int pairs;
    int held_cmd;
    int held_staging;
    int longest;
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
    start_channels();
    drain_enable = 1;
    fork
      watch_write_holds();
    join_none
    wait_us(300.0);

    pairs = 8;
    held_cmd = 0;
    held_staging = 0;
    longest = 0;
    for (int pair = 0; pair < pairs; pair++) begin
      logic [15:0] addrs[$];
      logic [31:0] values[$];
      logic [15:0] cmd_addrs[$];
      logic [31:0] cmd_values[$];
      longint now_index;
      int ch;
      int holds_before;
      bit cmd_held;
      ch = 14 + pair % 2;
      repeat ($urandom_range(0, 389)) @(posedge clk);
      read_sample_index(now_index);
      assign_writes(ch, sat_by_ch[ch], half_narrow_of(sat_by_ch[ch]), half_wide_of(sat_by_ch[ch]),
                    addrs, values);
      cmd_addrs.push_back(addrs.pop_back());
      cmd_values.push_back(values.pop_back());
      arm_writes(ch, 4096, 0, now_index, addrs, values);
      cmd_addrs.push_back(addrs.pop_back());
      cmd_values.push_back(values.pop_back());
      cmd_addrs.push_back(REG_ARM_CARR_RATE);
      cmd_values.push_back(32'h5A5A_0000 + 32'(pair));
      write_back_to_back(addrs, values);

      holds_before = hold_lengths.size();
      u_host.early_next = 1;
      hold_watch = 1;
      write_back_to_back(cmd_addrs, cmd_values);
      repeat (2) @(negedge clk);
      hold_watch = 0;
      u_host.early_next = 0;
      cmd_held = 0;
      for (int h = holds_before; h < hold_lengths.size(); h++) begin
        if (hold_addrs[h] == REG_CMD) cmd_held = 1;
        else if (hold_addrs[h] == REG_ARM_CARR_RATE) held_staging++;
        else check(0, $sformatf("a write to %h is held", hold_addrs[h]));
        if (hold_lengths[h] > longest) longest = hold_lengths[h];
        note($sformatf(
             "hold p=%0d ch=%0d addr=%0d cycles=%0d", phase, ch, hold_addrs[h], hold_lengths[h]));
      end
      held_cmd += int'(cmd_held);
      expect_reg(REG_CH_STATE + 16'(4 * ch), 32'h1FF, 32'h100 | 32'(tag_by_ch[ch]), $sformatf(
                 "CH_STATE %0d after ASSIGN then ARM with no wait for the response", ch));
    end
    $display("cmd_wait: %0d of %0d ARM writes and %0d staging writes held, longest %0d cycles",
             held_cmd, pairs, held_staging, longest);
    foreach (cmd_latency[cycles])
      $display(
          "cmd_wait: %0d CMD writes answered %0d cycles after the address",
          cmd_latency[cycles],
          cycles
      );
    check(held_cmd == pairs, $sformatf(
          "every CMD write behind a pending CMD write is held (%0d of %0d)", held_cmd, pairs));
    check(hold_wready_cycles == 0, $sformatf(
          "wready stays low while a write is held (%0d cycles with wready high)", hold_wready_cycles
          ));

    wait_us(real'(run_us) - 1000.0);
    final_drain();
    foreach (channels[i])
      expect_reg(REG_CH_STATE + 16'(4 * channels[i]), 32'h1FF,
                 32'h100 | 32'(tag_by_ch[channels[i]]), $sformatf(
                 "CH_STATE %0d at the end", channels[i]));
    check(last_idx_by_key.exists($sformatf("14/%0d", tag_by_ch[14])) && last_idx_by_key.exists(
          $sformatf("15/%0d", tag_by_ch[15])),
          "channels 14 and 15 report under the tag of their last ARM");
    check_quiet_end("cmd_wait");
  endtask

  // REASSIGN STORM WITH THE DUMP PATH NEAR FULL
  // awready is held low until the dump queue is nearly full, then a third
  // of the channels is reassigned and armed again and a sixth is stopped
  // while their dumps wait in the queue. Every record is compared with the
  // model after the release: the waiting dumps must arrive with their old
  // tags, no new run may report before its start, and every dump made more
  // than four blocks before its command must be there.
  task test_storm();
    int channels[$];
    int reassigned[$];
    int stopped[$];
    int old_tags[int];
    sgn_tb_sat sat;
    real fill_us;
    logic [31:0] lost;
    int bursts_before;
    longint stall_index;
    longint storm_index;
    if (!$value$plusargs("storm_fill_us=%f", fill_us)) fill_us = 1300.0;
    sat = make_ca(1, 48.0, 500.0, 10.0);
    gen.add_sat(sat);
    for (int ch = 0; ch < 48; ch++) begin
      sat_by_ch[ch] = (ch == 0) ? sat : make_ca(1 + ch % 32, 40.0, 100.0 * ch, 21.3 * ch);
      channels.push_back(ch);
    end
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(1300.0);

    // Fill the dump path behind a stalled AXI4 master.
    u_mem.aw_ready_pct = 0;
    repeat (2) @(posedge clk);
    bursts_before = u_mem.bursts_accepted;
    read_sample_index(stall_index);
    for (real waited = 0.0; waited < fill_us; waited += 20.0) begin
      wait_us(20.0);
      reg_read(REG_DUMP_LOST, lost);
      note($sformatf("fill p=%0d us=%0f dump_lost=%0d", phase, waited + 20.0, lost));
      if (lost != 0) break;
    end

    // The storm, while the dumps wait.
    read_sample_index(storm_index);
    note($sformatf("expect storm_stall_index=%0d storm_index=%0d", stall_index, storm_index));
    for (int ch = 2; ch < 48; ch += 3) reassigned.push_back(ch);
    for (int ch = 4; ch < 48; ch += 6) stopped.push_back(ch);
    foreach (reassigned[i]) begin
      int ch;
      ch = reassigned[i];
      old_tags[ch] = tag_by_ch[ch];
      sat = sat_by_ch[(ch+7)%48];
      assign_channel(ch, sat, half_narrow_of(sat), half_wide_of(sat));
      arm_channel(ch, 4096);
    end
    foreach (stopped[i]) begin
      if (old_tags.exists(stopped[i])) continue;
      old_tags[stopped[i]] = tag_by_ch[stopped[i]];
      stop_channel(stopped[i]);
    end
    check(u_mem.bursts_accepted == bursts_before, "no burst is accepted during the storm");
    reg_read(REG_DUMP_LOST, lost);
    check(lost == 0, $sformatf("no dump is lost while the queue fills (DUMP_LOST %0d)", lost));
    wait_us(30.0);
    u_mem.aw_ready_pct = 100;
    wait_us(real'(run_us) - 1300.0 - fill_us - 200.0);
    final_drain();

    foreach (old_tags[ch]) begin
      check(last_idx_by_key.exists($sformatf("%0d/%0d", ch, old_tags[ch])), $sformatf(
            "channel %0d reported under its old tag %0d", ch, old_tags[ch]));
    end
    foreach (stopped[i])
      if (!reassigned.size() || !(stopped[i] inside {reassigned}))
        check(!last_idx_by_key.exists($sformatf("%0d/%0d", stopped[i], tag_by_ch[stopped[i]])),
              $sformatf("stopped channel %0d makes no dump under its new tag", stopped[i]));
    foreach (reassigned[i])
      check(last_idx_by_key.exists($sformatf("%0d/%0d", reassigned[i], tag_by_ch[reassigned[i]])),
            $sformatf("reassigned channel %0d reports under its new tag", reassigned[i]));
    check_quiet_end("storm");
  endtask

  // MEASUREMENT PATH SMOKE TEST
  // Periodic epochs with one-shots before, between, on and behind them. The
  // expected sets follow from the programmed indices and the spec's record
  // layout.
  task wait_index(input longint index);
    longint now_index;
    read_sample_index(now_index);
    while (now_index < index) begin
      wait_us(real'(index - now_index) / FS_HZ * 1.0e6 / 2.0 + 1.0);
      read_sample_index(now_index);
    end
  endtask

  task write_meas_index(input longint index);
    reg_write(REG_MEAS_INDEX_LO, 32'(index));
    reg_write(REG_MEAS_INDEX_HI, 32'((index >> 32) & 16'hFFFF));
  endtask

  task meas_oneshot(input longint index, input string what);
    write_meas_index(index);
    reg_write(REG_MEAS_CMD, 32'h2);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h3, {"one-shot pending, periodic epoch armed: ", what});
  endtask

  task test_meas_smoke();
    longint period;
    int channels[$];
    logic [59:0] running;
    longint first;
    longint index_before;
    longint index_after;
    longint passed;
    longint req_list[$];
    bit oneshot_list[$];
    longint last_latched;
    int rec_pos;

    standard_sky(0);
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    running = channel_mask(channels);
    start_up();
    expect_reg(REG_MEAS_STATUS, 32'hFFFF_0003, 32'h0, "MEAS_STATUS after reset");
    bring_up(32'h0, 32'h0, 16, running);
    start_channels();
    drain_enable = 1;
    foreach (channels[i]) wait_index((arm_target_by_ch[channels[i]] >> 16) + 1000);

    // Periodic epochs from a loaded index
    read_sample_index(index_before);
    first = index_before + 12000;
    period = 30690;
    reg_write(REG_MEAS_PERIOD, 32'(period));
    write_meas_index(first);
    reg_write(REG_MEAS_CMD, 32'h1);
    reg_write(REG_MEAS_CTRL, 32'h1);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h2, "periodic epoch armed");
    req_list.push_back(first);
    oneshot_list.push_back(0);
    wait_index(first + 2000);

    // A one-shot ahead of the next periodic epoch is armed first
    meas_oneshot(first + period / 2, "ahead of the next epoch");
    req_list.push_back(first + period / 2);
    oneshot_list.push_back(1);
    req_list.push_back(first + period);
    oneshot_list.push_back(0);
    wait_index(first + period / 2 + 2000);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h2, "one-shot marked, periodic epoch armed");

    // A one-shot beyond the next periodic epoch waits behind it
    wait_index(first + period + 2000);
    meas_oneshot(first + 2 * period + period / 2, "beyond the next epoch");
    req_list.push_back(first + 2 * period);
    oneshot_list.push_back(0);
    req_list.push_back(first + 2 * period + period / 2);
    oneshot_list.push_back(1);
    req_list.push_back(first + 3 * period);
    oneshot_list.push_back(0);
    wait_index(first + 2 * period + 2000);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h3, "one-shot still pending after the epoch before it");

    // A one-shot on the periodic index the sequencer holds, and one on the
    // index after the next, written while an earlier epoch is held. Each
    // gives one set, flagged one-shot.
    wait_index(first + 3 * period + 2000);
    meas_oneshot(first + 4 * period, "on the held periodic index");
    req_list.push_back(first + 4 * period);
    oneshot_list.push_back(1);
    wait_index(first + 4 * period + 2000);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h2, "one set served the one-shot and the epoch");
    meas_oneshot(first + 6 * period, "on a later periodic index");
    req_list.push_back(first + 5 * period);
    oneshot_list.push_back(0);
    req_list.push_back(first + 6 * period);
    oneshot_list.push_back(1);

    // One-shot whose index has passed, a quarter period after an epoch
    wait_index(first + 6 * period + period / 4);
    read_sample_index(index_before);
    passed = index_before - 5000;
    write_meas_index(passed);
    reg_write(REG_MEAS_CMD, 32'h2);
    read_sample_index(index_after);
    req_list.push_back(passed);
    oneshot_list.push_back(1);
    req_list.push_back(first + 7 * period);
    oneshot_list.push_back(0);

    // Stop well before the next periodic epoch
    wait_index(first + 7 * period + period / 4);
    reg_write(REG_MEAS_CTRL, 32'h0);
    wait_us(100.0);
    final_drain();

    // Sets in mark order, each a header and its channel records
    check(meas_headers == req_list.size(), $sformatf(
          "%0d measurement headers, %0d expected", meas_headers, req_list.size()));
    rec_pos = 0;
    last_latched = -1;
    for (int set = 0; set < meas_headers && rec_pos < meas_recs.size(); set++) begin
      logic [7:0][63:0] rec;
      logic [59:0] set_mask;
      longint latched;
      longint requested;
      bit moved;
      rec = meas_recs[rec_pos++];
      latched = longint'(rec[1][47:0]);
      requested = longint'(rec[2][47:0]);
      moved = rec[1][48];
      set_mask = rec[3][59:0];
      check(rec[0][7:0] == REC_MEAS_HDR && rec[0][15:8] == 8'd1 && rec[0][23:16] == 8'hFF &&
            rec[0][31:24] == 8'h0 && rec[0][63:48] == 16'(set + 1), $sformatf(
            "set %0d: header fields %h", set + 1, rec[0]));
      check(rec[1][63:50] == '0 && rec[3][63:60] == '0, $sformatf(
            "set %0d: header reserved bits zero", set + 1));
      check(rec[2][63:48] == 16'h0, $sformatf("set %0d: no overrun recorded", set + 1));
      check(rec[3][59:0] == running, $sformatf(
            "set %0d: running channels %h, expected %h", set + 1, rec[3][59:0], running));
      check(latched > last_latched, $sformatf("set %0d: latched index %0d follows %0d", set + 1,
                                              latched, last_latched));
      last_latched = latched;
      if (set < req_list.size()) begin
        check(requested == req_list[set] && rec[1][49] == oneshot_list[set], $sformatf(
              "set %0d: requested %0d one-shot %0d, expected %0d one-shot %0d", set + 1,
              requested, rec[1][49], req_list[set], oneshot_list[set]));
        if (requested == passed) begin
          check(moved && latched >= index_before && latched <= index_after + 2 * BLOCK_LEN,
                $sformatf(
                "set %0d: passed index latched at %0d (moved %0d), between %0d and %0d",
                set + 1, latched, moved, index_before, index_after + 2 * BLOCK_LEN));
        end else begin
          check(!moved && latched == requested, $sformatf(
                "set %0d: latched %0d moved %0d for a future index", set + 1, latched, moved));
        end
      end

      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        longint elapsed;
        longint epoch;
        if (!set_mask[ch] || !sat_by_ch.exists(ch)) continue;
        if (rec_pos >= meas_recs.size()) break;
        rec = meas_recs[rec_pos++];
        elapsed = (latched * 65536 - arm_target_by_ch[ch]) / arm_period_by_ch[ch];
        epoch = (arm_epoch_by_ch[ch] + elapsed) & 16'hFFFF;
        check(rec[0][7:0] == REC_MEAS_CH && rec[0][15:8] == 8'd2 &&
              rec[0][23:16] == 8'(ch) && rec[0][31:24] == 8'(tag_by_ch[ch]) &&
              rec[0][63:48] == 16'(set + 1), $sformatf(
              "set %0d: channel record header %h, expected channel %0d tag %0d", set + 1,
              rec[0], ch, tag_by_ch[ch]));
        check(((longint'(rec[1][15:0]) - epoch) & 16'hFFFF) inside {0, 1, 16'hFFFF},
              $sformatf("set %0d ch %0d: epoch %0d, about %0d expected", set + 1, ch,
                        rec[1][15:0], epoch));
        check(int'(rec[1][29:16]) < sat_by_ch[ch].code_len && rec[1][31:30] == '0, $sformatf(
              "set %0d ch %0d: chip %0d", set + 1, ch, rec[1][29:16]));
        check(rec[3][31:0] == 32'(arm_carr_by_ch[ch]) && rec[3][63:32] == 32'(arm_code_by_ch[ch]),
              $sformatf("set %0d ch %0d: rates %h, armed %h %h", set + 1, ch, rec[3],
                        32'(arm_carr_by_ch[ch]), 32'(arm_code_by_ch[ch])));
        // No blanking, no gap and loops off. The lock monitor's flags, C/N0 and
        // its valid bit (bits 23:19 and 32:24) depend on its own settings.
        check(rec[4][18:0] == '0 && rec[4][63:33] == '0 && rec[5] == 64'h0 &&
              rec[6] == 64'h0 && rec[7] == 64'h0, $sformatf(
              "set %0d ch %0d: flagged count and lock word %h, then zeros", set + 1, ch, rec[4]));
      end
    end
    check(rec_pos == meas_recs.size() &&
          meas_channel_records == channels.size() * req_list.size(),
          $sformatf("%0d measurement records, %0d channel records", meas_recs.size(),
                    meas_channel_records));

    // Clearing PERIODIC leaves the armed epoch armed
    expect_reg(REG_MEAS_STATUS, 32'hFFFF_0003, (32'(req_list.size()) << 16) | 32'h2,
               "MEAS_STATUS set number of the last epoch, no one-shot pending");
    expect_reg(REG_MEAS_OVERRUN, 32'hFFFF_FFFF, 32'h0, "MEAS_OVERRUN");
    check(seq_jumps == 0, "record sequence numbers without a gap");
    check_quiet_end("meas_smoke");
  endtask

  // HOST WRITE TO A CODE RAM WORD IN USE
  // Channel 21 runs a 1,023-chip memory code, and word 8 of it (chips 512
  // to 575) is rewritten while the channel's prompt is in the middle of that
  // word. The checker accepts the records only if they equal the model with
  // the old word up to some block and the new word from that block on, the
  // block lying between the index reads around the write.
  task test_code_write();
    int channels[$];
    sgn_tb_sat sat;
    logic [63:0] old_word;
    logic [63:0] new_word;
    logic [31:0] addr_after;
    longint index_before;
    longint index_after;
    longint unsigned write_edge;
    real start;
    real period;
    real count;
    sat = make_ca(3, 45.0, 1200.0, 100.3);
    gen.add_sat(sat);
    sat_by_ch[0] = sat;
    sat = make_mem("m1", 0, 1023, 0, 20'h0, 1, 47.0, -800.0, 300.25);
    gen.add_sat(sat);
    sat_by_ch[21] = sat;
    sat = make_ca(11, 42.0, -2500.0, 700.7);
    gen.add_sat(sat);
    sat_by_ch[7] = sat;
    foreach (sat_by_ch[ch]) channels.push_back(ch);
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    start_channels();
    drain_enable = 1;
    wait_us(1500.0);

    // Prompt of channel 21 at chip 544, the middle of word 8
    start = real'(arm_target_by_ch[21]) / TWO_POW_16 + real'(offset_estimate);
    period = real'(arm_period_by_ch[21]) / TWO_POW_16;
    count = $ceil((real'(u_fe.edge_count + 2000) - start) / period - 544.0 / 1023.0);
    write_edge = longint'(start + (count + 544.0 / 1023.0) * period);
    sat = sat_by_ch[21];
    for (int b = 0; b < 64; b++) old_word[b] = sat.code[(8*64+b)%sat.code_len];
    new_word = old_word ^ {$urandom, $urandom} ^ 64'hF0F0_0F0F_F00F_0FF0;
    reg_write(REG_CODE_ADDR, 32'd8);
    reg_write(REG_CODE_DATA_LO, new_word[31:0]);
    wait_edge(write_edge);
    read_sample_index(index_before);
    reg_write(REG_CODE_DATA_HI, new_word[63:32]);
    read_sample_index(index_after);
    note($sformatf(
         "code_rewrite p=%0d addr=8 data=%h old=%h index_before=%0d index_after=%0d",
         phase,
         new_word,
         old_word,
         index_before,
         index_after
         ));
    reg_read(REG_CODE_ADDR, addr_after);
    check(addr_after[10:0] == 11'd9, $sformatf(
          "CODE_ADDR steps to 9 after the word write (%0d)", addr_after[10:0]));

    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    final_drain();
    check(records_by_ch.exists(21) && records_by_ch[21] >= 3,
          "channel 21 reports across the write");
    check_quiet_end("code_write");
  endtask

  // AGC STATISTICS ACROSS GAPS
  // As the agc case at W 11, with an i_clk pause that drops samples at the
  // full FIFO and then a stop of i_fe_clk that stalls the input, each placed
  // in a pulse of interference so that a saturated run meets the gap.
  // Snapshots are taken back to back over the windows around each gap, so
  // the windows that span them are read.
  task test_agc_gaps();
    int snapshots;
    int discarded;
    bit consistent;
    longint unsigned target;
    logic [31:0] gap_count;
    gen.dc_offset[0] = 0.4;
    gen.dc_offset[1] = -0.3;
    gen.pulse_period = 1499;
    gen.pulse_width = 60;
    gen.pulse_phase = 800;
    gen.pulse_amp = 12.0;
    gen.pulse_band[0] = 1;
    gen.pulse_band[1] = 1;

    start_up();
    reg_write(REG_IRQ_ENABLE, 32'hFF);
    // DC removal on both bands (k 10 and 12), blanking on both (R 3, H 5)
    set_conditioner(32'h0000_0CA3, 32'h0005_0033);
    set_agc_window(11);
    snapshots = 0;
    discarded = 0;

    for (int gap = 0; gap < 2; gap++) begin
      longint unsigned burst_end;
      // Periodic snapshots first
      for (int k = 0; k < 4; k++) begin
        wait_us(60.0 + real'($urandom_range(0, 40)));
        agc_snapshot(consistent);
        if (consistent) snapshots++;
        else discarded++;
      end

      // The next pulse starts at an edge k with (k + 800) % 1499 == 0 and
      // lasts 60 edges. The pause lets the FIFO fill for about 16 edges
      // first, so about 40 drops start some 10 edges into the pulse. The
      // stop starts at once, 20 edges into it.
      target = u_fe.edge_count + 3000;
      target = target + 1499 - (target + 800) % 1499;
      if (gap == 0) begin
        wait_edge(target - 6);
        pause_for(24, "");
      end else begin
        wait_edge(target + 20);
        note($sformatf("hint p=%0d kind=fe_stop edge=%0d", phase, u_fe.edge_count));
        u_fe.stop_fe_clk(3000.0);
        note($sformatf("hint p=%0d kind=fe_resume edge=%0d", phase, u_fe.edge_count));
      end

      // Back to back over the windows around the gap
      burst_end = u_fe.edge_count + 3 * 2048;
      while (u_fe.edge_count < burst_end) begin
        agc_snapshot(consistent);
        if (consistent) snapshots++;
        else discarded++;
      end
    end
    wait_us(100.0);
    agc_snapshot(consistent);
    if (consistent) snapshots++;
    else discarded++;

    reg_read(REG_GAP_COUNT, gap_count);
    check(gap_count >= 2, $sformatf("the pause and the stop make gaps (GAP_COUNT %0d)", gap_count));
    expect_reg(REG_STATUS, 32'h1, 32'h1, "the stall sets STATUS.TIME_LOST");
    expect_reg(REG_IRQ_STATUS, 32'hC8, 32'hC8, "GAP, STALL and AGC interrupt status");
    check(snapshots >= 20, $sformatf("consistent AGC snapshots: %0d", snapshots));
    $display("agc_gaps: %0d consistent snapshots, %0d discarded", snapshots, discarded);
  endtask

  // LOOP PROCESSOR AND MEASUREMENT TESTS
  task run_loop_test(output bit known);
    known = 1;
    case (test_name)
      "loop_ca": test_loop_ca();
      "loop_l5": test_loop_l5();
      "loop_e1": test_loop_e1();
      "loop_pilot": test_loop_pilot();
      "loop_edge": test_loop_edge();
      "loop_weak": test_loop_weak();
      "loop_meas": test_loop_meas();
      "loop_reassign": test_loop_reassign();
      default: known = 0;
    endcase
  endtask

  // PROFILES
  // The gains are fractions of the error removed per update: K = g * 2^32 /
  // (61380 * T/1 ms) for the FLL and PLL, and for the DLL also the slope of
  // the early-minus-late ratio at the spacing used.
  localparam int PROFILE_CA = 0;  // C/A, 1 ms
  localparam int PROFILE_L5 = 1;  // L5 with 1 chip early-late spacing, 1 ms
  localparam int PROFILE_E1 = 2;  // BOC(1,1), 4 ms
  localparam int PROFILE_PILOT = 3;  // E5a pilot, 1 ms epochs, 4 ms intervals
  localparam int PROFILE_HANDOFF = 4;  // C/A handed over in phase lock

  function logic [31:0] coef(input int mantissa, input int shift);
    return 32'(mantissa) | (32'(shift) << 16);
  endfunction

  function logic [31:0] freq_th(input int threshold, input int drop);
    return 32'(threshold) | (32'(drop) << 16);
  endfunction

  function logic [31:0] phase_th(input int threshold, input int lock_count, input int smooth);
    return 32'(threshold) | (32'(lock_count) << 16) | (32'(smooth) << 24);
  endfunction

  task load_profiles();
    logic [31:0] values[PROF_REGS];
    // FLL 0.25, PLL 0.15 and 0.011, assist 0.1, DLL 0.2 (slope 4/3 at 0.5
    // chip); FLL-PLL below 60 Hz, PLL below 0.1 cycle, FLL above 150 Hz.
    values = '{
        coef(41984, 2),
        coef(50374, 6),
        0,
        coef(34987, 1),
        coef(55979, 3),
        coef(41984, 1),
        0,
        freq_th(3932, 9830),
        phase_th(6554, 3, 2)
    };
    write_profile(PROFILE_CA, values);
    // DLL slope 2 at 1 chip spacing
    values[5] = coef(55980, 2);
    write_profile(PROFILE_L5, values);
    // 4 ms: FLL 0.5, PLL 0.3 and 0.045, assist 0.2; FLL range 62.5 Hz,
    // FLL-PLL below 30 Hz, PLL below 0.1 cycle, DLL slope 4.8 at 0.25 chip on
    // the BOC(1,1) peak
    values = '{
        coef(41984, 3),
        coef(50374, 6),
        0,
        coef(34987, 2),
        coef(55979, 4),
        coef(46656, 5),
        0,
        freq_th(7864, 16384),
        phase_th(6554, 1, 0)
    };
    write_profile(PROFILE_E1, values);
    // Pilot: phase errors of 4 ms intervals, frequency errors per 1 ms
    // epoch; FLL 0.5 and assist 0.2 per interval, PLL 0.3 and 0.045,
    // FLL-PLL below 15 Hz, FLL above 40 Hz
    values = '{
        coef(41984, 3),
        coef(50374, 6),
        0,
        coef(34987, 0),
        coef(55979, 2),
        coef(55980, 4),
        0,
        freq_th(983, 2621),
        phase_th(6554, 2, 0)
    };
    write_profile(PROFILE_PILOT, values);
    // Handoff: into PLL at the first intervals, narrow FLL assist, DLL 0.05
    values = '{
        coef(41984, 2),
        coef(50374, 6),
        0,
        coef(55979, 5),
        coef(44784, 6),
        coef(41984, 3),
        0,
        freq_th(16'hFFFF, 16'hFFFF),
        phase_th(16'hFFFF, 1, 0)
    };
    write_profile(PROFILE_HANDOFF, values);
  endtask

  // LOOP_CTRL clamps coh_len like the other clamped fields.
  task check_loop_ctrl_clamp();
    reg_write(REG_LOOP_CTRL, 32'h0000_0001);
    expect_reg(REG_LOOP_CTRL, 32'h0000_1FF7, 32'h0000_0101, "LOOP_CTRL coh_len 0 reads as 1");
    reg_write(REG_LOOP_CTRL, 32'h0000_1F00);
    expect_reg(REG_LOOP_CTRL, 32'h0000_1FF7, 32'h0000_1400, "LOOP_CTRL coh_len 31 reads as 20");
    reg_write(REG_LOOP_CTRL, 32'h0000_0100);
  endtask

  // Common start of the loop tests: records of the given channels, the
  // profiles, and periodic measurements from about 0.5 ms on.
  task loop_bring_up(input int channels[$], input int meas_period);
    longint index;
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    note_aid();
    load_profiles();
    check_loop_ctrl_clamp();
    read_sample_index(index);
    meas_start(index + 30000, meas_period);
  endtask

  task assign_loop_channel(input int ch, input bit enable, input bit pilot, input bit edge_valid,
                           input int profile, input int coh_len, input int edge_epoch);
    sgn_tb_sat sat;
    sat = sat_by_ch[ch];
    if (sat.use_mem) upload_code(sat);
    assign_channel(ch, sat, half_narrow_of(sat), half_wide_of(sat));
    loop_command(ch, enable, pilot, edge_valid, profile, coh_len, edge_epoch);
    note_sat(ch);
  endtask

  // A one-shot half a period after a periodic epoch that has already been
  // marked, so the pending one-shot never holds back a periodic epoch.
  task oneshot_between();
    longint index;
    longint base;
    read_sample_index(index);
    base = meas_first + ((index - meas_first) / meas_every) * meas_every;
    if (index < base + 2000) begin
      wait_edge(longint'(base + 2000 + offset_estimate));
    end else if (index > base + meas_every / 2 - 8000) begin
      base += meas_every;
      wait_edge(longint'(base + 2000 + offset_estimate));
    end
    meas_setting("oneshot", base + meas_every / 2);
  endtask

  task loop_finish(input string what);
    final_drain();
    check_quiet_end(what);
    expect_reg(REG_MEAS_OVERRUN, 32'hFFFF_FFFF, 32'h0, {what, ": MEAS_OVERRUN"});
    note_meas_status("end");
    check(meas_headers > 3, $sformatf(
          "%s: measurement header records written (%0d)", what, meas_headers));
  endtask

  // A one-shot in the middle of the run, then the rest of the run.
  task loop_run_with_oneshot();
    drain_enable = 1;
    wait_us(real'(run_us) / 2.0);
    oneshot_between();
    wait_us(real'(run_us) / 2.0);
  endtask

  // C/A PULL-IN FROM 0.3 CHIP AND 200 HZ
  task test_loop_ca();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_ca(3, 55.0, 1200.0, 100.3);
    sat.doppler_rate_hz = 10.0;
    gen.add_sat(sat);
    sat_by_ch[4] = sat;
    sat = make_ca(11, 45.0, -2500.0, 700.7);
    gen.add_sat(sat);
    sat_by_ch[9] = sat;
    channels = '{4, 9};
    loop_bring_up(channels, 100_003);
    assign_loop_channel(4, 1, 0, 0, PROFILE_CA, 1, 0);
    assign_loop_channel(9, 0, 0, 0, PROFILE_CA, 1, 0);
    arm_channel_err(4, 4096, 0.3, 200.0);
    arm_channel(9, 4096);
    loop_run_with_oneshot();
    loop_finish("loop_ca");
  endtask

  // L5 WITH NH10 FROM 0.3 CHIP AND 200 HZ
  task test_loop_l5();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_l5(13'h0A5F, 20'h00035, 10, 55.0, 1200.0 * 115.0 / 154.0, 5000.5);
    sat.doppler_rate_hz = 7.5;
    gen.add_sat(sat);
    sat_by_ch[31] = sat;
    channels = '{31};
    loop_bring_up(channels, 50_003);
    assign_loop_channel(31, 1, 0, 0, PROFILE_L5, 1, 0);
    arm_channel_err(31, 4096, 0.3, 200.0);
    loop_run_with_oneshot();
    loop_finish("loop_l5");
  endtask

  // E1 BOC(1,1) MEMORY CODE AT 4 MS
  // The cross-dot FLL over 4 ms epochs sees at most 62.5 Hz, so this channel
  // starts 20 Hz and 0.1 chip off.
  task test_loop_e1();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_mem("e1", 0, 4092, 0, 20'h0, 1, 55.0, -800.0, 2000.25);
    sat.doppler_rate_hz = -5.0;
    gen.add_sat(sat);
    sat_by_ch[21] = sat;
    channels = '{21};
    loop_bring_up(channels, 200_003);
    assign_loop_channel(21, 1, 0, 0, PROFILE_E1, 1, 0);
    arm_channel_err(21, 4096, 0.1, 20.0);
    loop_run_with_oneshot();
    loop_finish("loop_e1");
  endtask

  // E5A PILOT WITH NH20, FOUR-EPOCH INTERVALS FROM LOOP_EDGE
  // The LOOP command follows the ARM, so the host knows the epoch count of
  // the start, and it lands before the first dump.
  task test_loop_pilot();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_mem("e5a", 1, 10230, 128, 20'h842E9, 20, 55.0, -800.0 * 115.0 / 154.0, 3000.75);
    sat.data = new[1];
    sat.data[0] = 0;
    gen.add_sat(sat);
    sat_by_ch[59] = sat;
    channels = '{59};
    loop_bring_up(channels, 100_003);
    upload_code(sat);
    assign_channel(59, sat, half_narrow_of(sat), half_wide_of(sat));
    note_sat(59);
    arm_channel_err(59, 4096, 0.2, 30.0);
    loop_command(59, 1, 1, 1, PROFILE_PILOT, 4, int'(arm_epoch_by_ch[59] + 1));
    loop_run_with_oneshot();
    loop_finish("loop_pilot");
  endtask

  // DATA-BIT EDGES AND TWO-EPOCH INTERVALS
  // Data bits of four epochs here, alternating, so that a short run holds
  // many bit edges and each is a transition. Coherent length 2 with the edge not valid (intervals of one epoch), then
  // with the edge one epoch off the data bits, so intervals span bit edges,
  // then on the bit edges. The second and third LOOP commands realign the
  // intervals and keep the loop state.
  task test_loop_edge();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_ca(24, 55.0, 300.0, 250.4);
    sat.bit_epochs = 4;
    sat.data = new[64];
    foreach (sat.data[i]) sat.data[i] = i % 2;
    gen.add_sat(sat);
    sat_by_ch[14] = sat;
    channels = '{14};
    loop_bring_up(channels, 100_003);
    assign_loop_channel(14, 1, 0, 0, PROFILE_CA, 2, 0);
    // The edges here are the host's alone. With four-epoch bits and a bit-sync
    // count of 63 (252 ms of transitions) the lock monitor sends none in the run.
    reg_write(REG_LPROF_BASE + 16'h8, 32'h003F_3F00);
    reg_write(REG_LPROF_CMD, 32'h0);
    reg_write(REG_LOCK_CFG, 32'h0000_0400);
    host_command(CMD_LOCK, 14);
    arm_channel_err(14, 4096, 0.05, 10.0);
    drain_enable = 1;
    wait_us(real'(run_us) / 3.0);
    loop_command(14, 1, 0, 1, PROFILE_CA, 2, 1);
    wait_us(real'(run_us) / 3.0);
    loop_command(14, 1, 0, 1, PROFILE_CA, 2, 0);
    wait_us(real'(run_us) / 3.0);
    loop_finish("loop_edge");
  endtask

  // A SATELLITE 20 DB BELOW ANOTHER AT THE SAME DOPPLER
  // The weak one is handed over in phase lock, the strong one pulls in from
  // 0.1 chip and 50 Hz (the 200 Hz pull-in is loop_ca's).
  task test_loop_weak();
    int channels[$];
    sgn_tb_sat sat;
    sat = make_ca(3, 55.0, 1500.0, 100.3);
    gen.add_sat(sat);
    sat_by_ch[2] = sat;
    sat = make_ca(11, 35.0, 1500.0, 612.9);
    gen.add_sat(sat);
    sat_by_ch[8] = sat;
    channels = '{2, 8};
    loop_bring_up(channels, 50_003);
    assign_loop_channel(2, 1, 0, 0, PROFILE_CA, 1, 0);
    assign_loop_channel(8, 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    arm_channel_err(2, 4096, 0.1, 50.0);
    arm_channel_err(8, 4096, 0.02, 2.0);
    loop_run_with_oneshot();
    loop_finish("loop_weak");
  endtask

  // MEASUREMENT EPOCHS IN A GAP, IN THE PAST AND BEYOND BOTH BANKS
  task test_loop_meas();
    int channels[$];
    sgn_tb_sat sat;
    longint index;
    longint target;
    logic [31:0] overrun;
    int drops;
    sat = make_ca(3, 55.0, 1200.0, 100.3);
    gen.add_sat(sat);
    sat_by_ch[4] = sat;
    channels = '{4};
    loop_bring_up(channels, 100_003);
    assign_loop_channel(4, 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    arm_channel_err(4, 4096, 0.02, 2.0);
    drain_enable = 1;
    wait_us(1500.0);

    // A gap of about 120 samples centred on a periodic epoch
    read_sample_index(index);
    target = meas_first + ((index + 20000 - meas_first) / meas_every + 1) * meas_every;
    drops  = 120;
    wait_edge(longint'(target + offset_estimate - CDC_DEPTH - drops / 2));
    fifo_overflow(drops, "meas_gap");
    note($sformatf("expect meas_gap_target=%0d", target));

    // A one-shot whose index has passed, right after a periodic epoch
    wait_edge(longint'(target + meas_every + 3000 + offset_estimate));
    read_sample_index(index);
    meas_setting("oneshot", index - 5000);
    wait_us(200.0);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h2,
               "MEAS_STATUS: the past one-shot is marked, the periodic epoch armed");

    // Stop the periodic epochs; the armed one is still marked
    meas_setting("periodic", 0);
    wait_us(real'(meas_every) / FS_HZ * 1.0e6 + 100.0);
    expect_reg(REG_MEAS_STATUS, 32'h3, 32'h0,
               "MEAS_STATUS: nothing armed after PERIODIC is cleared");

    // Epochs every 384 samples while the writer takes nothing
    read_sample_index(index);
    meas_setting("period", 100);
    meas_setting("load", index + 3000);
    meas_setting("periodic", 1);
    wait_edge(longint'(index + 3000 + offset_estimate + 500));
    u_mem.aw_ready_pct = 0;
    wait_us(150.0);
    u_mem.aw_ready_pct = 100;
    wait_us(50.0);
    meas_setting("periodic", 0);
    wait_us(50.0);
    reg_read(REG_MEAS_OVERRUN, overrun);
    check(overrun > 0, $sformatf("sets dropped while both banks are held (%0d)", overrun));
    note($sformatf("regval p=%0d name=MEAS_OVERRUN value=%0d", phase, overrun));

    // Back to the long period
    read_sample_index(index);
    meas_setting("period", 100_003);
    meas_start(index + 20000, 100_003);
    wait_us(real'(run_us) - 6500.0);
    final_drain();
    check_quiet_end("loop_meas");
    note_meas_status("end");
  endtask

  // REASSIGNMENT WITH A DUMP IN FLIGHT
  // The record writer is held while channel 0 is reassigned and armed again,
  // so its last dump reaches the loop processor after the ARM and its
  // update carries the old tag. A one-shot between the new start and the
  // first new dump finds the mode array entry under the old tag.
  task test_loop_reassign();
    int channels[$];
    sgn_tb_sat sat;
    sgn_tb_sat new_sat;
    longint index;
    longint dump_index;
    longint start;
    sat = make_ca(3, 55.0, 1200.0, 100.3);
    gen.add_sat(sat);
    sat_by_ch[0] = sat;
    sat = make_ca(11, 50.0, -2500.0, 700.7);
    gen.add_sat(sat);
    sat_by_ch[7] = sat;
    new_sat = make_ca(24, 55.0, 2100.0, 412.6);
    gen.add_sat(new_sat);
    channels = '{0, 7};
    loop_bring_up(channels, 100_003);
    assign_loop_channel(0, 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    assign_loop_channel(7, 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    arm_channel_err(0, 4096, 0.02, 2.0);
    arm_channel_err(7, 4096, 0.02, 2.0);
    drain_enable = 1;
    wait_us(6000.0);

    read_sample_index(index);
    dump_index = next_dump_index(0, index + 1000);
    wait_edge(longint'(dump_index + offset_estimate - 200));
    u_mem.aw_ready_pct = 0;
    wait_edge(longint'(dump_index + offset_estimate + 400));
    sat_by_ch[0] = new_sat;
    assign_channel(0, new_sat, half_narrow_of(new_sat), half_wide_of(new_sat));
    note_sat(0);
    arm_channel_err(0, 4096, 0.02, 2.0);
    wait_us(20.0);
    u_mem.aw_ready_pct = 100;
    start = (arm_target_by_ch[0] + 64'hFFFF) >> 16;
    meas_setting("oneshot", start + (arm_period_by_ch[0] >> 17));
    note($sformatf("expect reassign_oneshot=%0d", start + (arm_period_by_ch[0] >> 17)));
    wait_us(real'(run_us) - 6200.0);
    loop_finish("loop_reassign");
  endtask

  // ACQUISITION
  // The generator quantizes with floor, which leaves a DC of half an LSB
  // that DC removal cannot take out. Moved by ACQ_IF, it would leak through
  // the C/A code lines into the bins at whole kHz, so the acquisition tests
  // centre the quantizer instead.
  localparam real ACQ_TEST_IF_HZ = 14_250.0;
  localparam int ACQ_TH_NOISE = 192;  // peak 12 times the mean of the window
  localparam int ACQ_TH_SECOND = 512;  // and twice the second peak

  function tb_acq_job_t ca_search(input sgn_tb_sat sat, input int id, input int k, input int nbins,
                                  input real center_hz, input real step_hz);
    tb_acq_job_t job;
    job = acq_job(sat, id);
    job.k = k;
    job.nbins = nbins;
    job.center = hz_rate(center_hz);
    job.step = hz_rate(step_hz);
    job.prod_shift = 4;
    job.pwr_shift = 2;
    job.th_noise = ACQ_TH_NOISE;
    job.th_second = ACQ_TH_SECOND;
    return job;
  endfunction

  task push_expect(input tb_acq_job_t job, input bit refusal, input string what);
    bit refused;
    push_job(job, refused);
    check(refused == refusal, $sformatf(
          "%s: push of job %0d %s", what, job.id, refusal ? "refused" : "accepted"));
  endtask

  // SEVERAL C/A SATELLITES, ONE E1 AND TWO ABSENT CODES
  // The first search holds 10 ms of data and must finish within 2,000,000
  // cycles. The reuse jobs queued behind it search the same capture, and the
  // last job, without reuse, waits for a fresh one.
  task test_acq_cold();
    sgn_tb_sat present[$];
    sgn_tb_sat absent[$];
    sgn_tb_sat e1;
    tb_acq_job_t job;
    logic [31:0] unbroken;
    logic [31:0] done;
    int channels[$];
    gen.dc_offset[0] = 0.5;
    present.push_back(make_ca(3, 48.0, 1800.0, 100.3));
    present.push_back(make_ca(11, 46.0, -3200.0, 700.7));
    present.push_back(make_ca(24, 50.0, 4300.0, 412.6));
    e1 = make_mem("e1", 0, 4092, 0, 20'h0, 1, 47.0, -2300.0, 2000.25);
    e1.data = new[1];
    e1.data[0] = 0;
    present.push_back(e1);
    foreach (present[i]) begin
      present[i].if_hz = ACQ_TEST_IF_HZ;
      gen.add_sat(present[i]);
    end
    absent.push_back(make_ca(7, 48.0, 0.0, 0.0));
    absent.push_back(make_ca(30, 48.0, 0.0, 0.0));
    sat_by_ch[0] = present[0];
    channels = '{0};

    start_up();
    acq_reset_values("after power-up");
    // DC removal on L1 with k 10
    bring_up(32'h0000_01A1, 32'h0, 16, channel_mask(channels));
    reg_write(REG_IRQ_ENABLE, 32'h3FF);
    upload_code(e1);
    assign_channel(0, present[0], half_narrow_of(present[0]), half_wide_of(present[0]));
    arm_channel(0, 4096);
    acq_settings(32'h0000_0501, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    drain_enable = 1;

    // Ten milliseconds in the ring
    wait_us(9800.0);
    do begin
      wait_us(20.0);
      reg_read(REG_ACQ_UNBROKEN, unbroken);
    end while (unbroken < 32'd41200 && u_fe.edge_count < longint'(12.0e-3 * FS_HZ));
    check(unbroken >= 32'd41200, $sformatf("the ring records 10 ms (ACQ_UNBROKEN %0d)", unbroken));
    expect_acq_status(0, 0, 0, 0, "recording before the first job");

    job = ca_search(present[0], 1, 10, 21, 0.0, 500.0);
    push_expect(job, 0, "acq_cold");
    note_acq_sat(1, present[0], 1);
    job = ca_search(present[1], 2, 3, 21, 0.0, 500.0);
    job.reuse = 1;
    push_expect(job, 0, "acq_cold");
    note_acq_sat(2, present[1], 1);
    job = ca_search(present[2], 3, 3, 21, 0.0, 500.0);
    job.reuse = 1;
    push_expect(job, 0, "acq_cold");
    note_acq_sat(3, present[2], 1);
    job = ca_search(absent[0], 4, 3, 21, 0.0, 500.0);
    job.reuse = 1;
    push_expect(job, 0, "acq_cold");
    note_acq_sat(4, absent[0], 0);
    // E1: one 4 ms code period per frame, 125 Hz bins around a prior
    job = ca_search(e1, 6, 2, 9, -2250.0, 125.0);
    job.reuse = 1;
    job.size_16k = 1;
    job.prod_shift = 5;
    push_expect(job, 0, "acq_cold");
    note_acq_sat(6, e1, 1);
    // Without reuse, so the ring resumes and the job waits for fresh samples
    job = ca_search(absent[1], 5, 1, 21, 0.0, 500.0);
    push_expect(job, 0, "acq_cold");
    note_acq_sat(5, absent[1], 0);
    expect_acq_status(5, 1, 1, 0, "five jobs queued behind the first");

    wait_acq_done(6, 16000.0, "acq_cold");
    note_acq_result("acq_cold");
    wait_us(20.0);
    expect_acq_status(0, 0, 0, 0, "recording again after the last job");
    expect_reg(REG_ACQ_PUSH_DROP, 32'hFFFF_FFFF, 32'h0, "no push refused");
    reg_read(REG_ACQ_JOBS_DONE, done);
    check(done == 32'd6, $sformatf("ACQ_JOBS_DONE %0d after six jobs", done));
    expect_reg(REG_IRQ_STATUS, 32'h300, 32'h100, "ACQ_DONE status set, ACQ_FULL clear");
    check_irq_level("acq_cold");
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    final_drain();
    check_quiet_end("acq_cold");
    check(acq_recs.size() == 6, $sformatf(
          "six acquisition records in the ring (%0d)", acq_recs.size()));
  endtask

  // A RESULT ARMS A LOOP CHANNEL
  // Channel 5 has its code and its loop but no arm. The job arms it, and the
  // loop pulls in from the acquisition errors. Channel 9 is armed by the host
  // and aligns the logged samples for the checker.
  task test_acq_arm();
    sgn_tb_sat sat;
    tb_acq_job_t job;
    int channels[$];
    gen.dc_offset[0] = 0.5;
    sat = make_ca(3, 55.0, 1700.0, 300.6);
    sat.doppler_rate_hz = 10.0;
    sat.if_hz = ACQ_TEST_IF_HZ;
    gen.add_sat(sat);
    sat_by_ch[5] = sat;
    sat = make_ca(11, 45.0, -2500.0, 700.7);
    sat.if_hz = ACQ_TEST_IF_HZ;
    gen.add_sat(sat);
    sat_by_ch[9] = sat;
    channels = '{5, 9};
    loop_bring_up(channels, 50_003);
    reg_write(REG_IRQ_ENABLE, 32'h3FF);
    acq_settings(32'h0000_0501, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    assign_loop_channel(5, 1, 0, 0, PROFILE_CA, 1, 0);
    assign_loop_channel(9, 0, 0, 0, PROFILE_CA, 1, 0);
    arm_channel(9, 4096);
    expect_reg(REG_CH_STATE + 16'(4 * 5), 32'h1FF, 32'(tag_by_ch[5]),
               "channel 5 assigned, not armed");

    // 250 Hz bins around a prior 200 Hz off the truth
    job = ca_search(sat_by_ch[5], 1, 2, 9, 1500.0, 250.0);
    job.arm_en = 1;
    job.ch = 5;
    job.epoch = 1000;
    job.sec_idx = 0;
    push_expect(job, 0, "acq_arm");
    note_acq_sat(1, sat_by_ch[5], 1);
    expect_acq_status(0, 1, 0, 0, "the job waits for samples");
    drain_enable = 1;

    wait_acq_done(1, 8000.0, "acq_arm");
    tag_by_ch[5] = (tag_by_ch[5] + 1) & 8'hFF;
    expect_reg(REG_CH_STATE + 16'(4 * 5), 32'h1FF, 32'h100 | 32'(tag_by_ch[5]),
               "the acquisition arm runs channel 5 under the next tag");
    note_acq_result("acq_arm");
    expect_reg(REG_IRQ_STATUS, 32'h300, 32'h100, "ACQ_DONE status set");
    wait_edge(longint'(real'(run_us) / 2.0 * 1.0e-6 * FS_HZ));
    oneshot_between();
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    loop_finish("acq_arm");
  endtask

  // NINE PUSHES, A FULL QUEUE AND A GAP WHILE A JOB WAITS
  // The pushes are made with ENABLE clear, so none is taken and the ninth
  // finds the queue full. The third job needs more than the frozen ring
  // holds, so recording resumes, and a FIFO overflow during its wait
  // restarts the capture: its data are the first samples after the gap. The
  // fifth, without reuse, resumes the ring again for the jobs behind it.
  task test_acq_queue();
    sgn_tb_sat sat;
    sgn_tb_sat other;
    tb_acq_job_t jobs[$];
    tb_acq_job_t job;
    logic [31:0] status;
    logic [31:0] unbroken;
    logic [31:0] done;
    int channels[$];
    gen.dc_offset[0] = 0.5;
    // No data bits, so the 4 ms frames of job 5 hold no transition
    sat = make_ca(3, 48.0, 1800.0, 100.3);
    sat.if_hz = ACQ_TEST_IF_HZ;
    sat.data = new[1];
    sat.data[0] = 0;
    gen.add_sat(sat);
    sat_by_ch[0] = sat;
    other = make_ca(19, 48.0, 0.0, 0.0);
    channels = '{0};

    start_up();
    acq_reset_values("after power-up");
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    reg_write(REG_IRQ_ENABLE, 32'h3FF);
    assign_channel(0, sat, half_narrow_of(sat), half_wide_of(sat));
    arm_channel(0, 4096);
    drain_enable = 1;
    acq_settings(32'h0000_0500, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);

    // Waits for samples
    jobs.push_back(ca_search(sat, 1, 4, 3, 1500.0, 500.0));
    // Reuses the frozen ring
    job = ca_search(sat, 2, 2, 3, 1500.0, 500.0);
    job.reuse = 1;
    jobs.push_back(job);
    // Asks for reuse but needs more than the ring holds
    job = ca_search(sat, 3, 5, 3, 1500.0, 500.0);
    job.reuse = 1;
    jobs.push_back(job);
    // A code window and a narrow exclusion
    job = ca_search(other, 4, 3, 3, 0.0, 500.0);
    job.reuse = 1;
    job.win_start = 1000;
    job.win_len = 500;
    job.excl = 4;
    jobs.push_back(job);
    // 16,384 points without reuse, which resumes the ring. Four C/A periods
    // per frame repeat the peak, so the window spans one period.
    job = ca_search(sat, 5, 1, 3, 1750.0, 125.0);
    job.size_16k = 1;
    job.win_len = 4092;
    jobs.push_back(job);
    // Window start near the end with an open length, widest exclusion
    job = ca_search(sat, 6, 2, 5, 2000.0, 250.0);
    job.reuse = 1;
    job.win_start = 4000;
    job.excl = 31;
    jobs.push_back(job);
    // K and the bin count written as 0 are taken as 1
    job = ca_search(other, 7, 0, 0, 0.0, 500.0);
    job.reuse = 1;
    jobs.push_back(job);
    // A bin count above 64 is taken as 64
    job = ca_search(sat, 8, 1, 100, 0.0, 500.0);
    job.reuse = 1;
    jobs.push_back(job);
    foreach (jobs[i]) begin
      push_expect(jobs[i], 0, "acq_queue");
      if (jobs[i].id inside {4, 7}) note_acq_sat(jobs[i].id, other, 0);
      else if (jobs[i].id == 6) note_acq_sat(jobs[i].id, sat, 2);
      else note_acq_sat(jobs[i].id, sat, 1);
    end
    expect_acq_status(8, 0, 0, 0, "eight jobs queued while ENABLE is clear");
    expect_reg(REG_IRQ_STATUS, 32'h200, 32'h0, "no ACQ_FULL status before the ninth push");

    job = ca_search(other, 9, 1, 1, 0.0, 0.0);
    push_expect(job, 1, "acq_queue");
    expect_reg(REG_ACQ_PUSH_DROP, 32'hFFFF_FFFF, 32'h1, "the refused push is counted");
    expect_acq_status(8, 0, 0, 1, "the refused push sets FULL and queues nothing");
    expect_reg(REG_IRQ_STATUS, 32'h300, 32'h200, "ACQ_FULL status after the refused push");
    check(irq, "o_irq high for an enabled ACQ_FULL");
    expect_job_staging(job, "after the refused push");
    reg_write(REG_ACQ_STATUS, 32'h1 << ACQ_STATUS_FULL);
    expect_acq_status(8, 0, 0, 0, "FULL clears by W1C");
    reg_write(REG_IRQ_STATUS, 32'h1 << IRQ_ACQ_FULL);
    expect_reg(REG_IRQ_STATUS, 32'h200, 32'h0, "ACQ_FULL status clears by W1C");

    acq_settings(32'h0000_0501, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    expect_acq_status(7, 1, 0, 0, "the first job waits for samples");

    // The first job holds exactly its own length
    do begin
      wait_us(10.0);
      reg_read(REG_ACQ_STATUS, status);
      reg_read(REG_ACQ_JOBS_DONE, done);
    end while (!status[5] && done == 0 && u_fe.edge_count < longint'(8.0e-3 * FS_HZ));
    reg_read(REG_ACQ_UNBROKEN, unbroken);
    check(status[5] && done == 0 && unbroken == 32'd16384, $sformatf(
          "the waiting job freezes the ring at 16,384 samples (FROZEN %0d, ACQ_UNBROKEN %0d)",
          status[5],
          unbroken
          ));
    wait_acq_done(1, 1000.0, "acq_queue");

    // The third job resumes recording and waits; a gap restarts its capture
    wait_acq_done(2, 3000.0, "acq_queue");
    wait_us(800.0);
    expect_acq_status(5, 1, 0, 0, "the third job waits on a recording ring");
    fifo_overflow(24, "acq_gap");
    wait_us(20.0);
    expect_acq_status(5, 1, 0, 0, "the third job still waits after the gap");
    reg_read(REG_ACQ_UNBROKEN, unbroken);
    check(unbroken < 32'd2000, $sformatf("the gap restarts the capture (ACQ_UNBROKEN %0d)", unbroken
          ));

    wait_acq_done(8, 14000.0, "acq_queue");
    note_acq_result("acq_queue");
    wait_us(20.0);
    expect_acq_status(0, 0, 0, 0, "recording again after the last job");
    reg_read(REG_ACQ_JOBS_DONE, done);
    check(done == 32'd8, $sformatf("ACQ_JOBS_DONE %0d after eight jobs", done));
    expect_reg(REG_ACQ_PUSH_DROP, 32'hFFFF_FFFF, 32'h1, "one push refused in all");
    expect_reg(REG_IRQ_STATUS, 32'h300, 32'h100, "ACQ_DONE status set");
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    final_drain();
    check_quiet_end("acq_queue");
    check(acq_recs.size() == 8, $sformatf(
          "eight acquisition records in the ring (%0d)", acq_recs.size()));
  endtask

  // LOCK MONITOR AND RECOVERY
  // The lock settings are shortened so that each run fits in about 40 ms:
  // windows of two reports, data bits of one epoch (bit_len 1) where bits
  // matter, and cross-correlation windows of 8 bits.
  task run_lock_test(output bit known);
    known = 1;
    case (test_name)
      "lock_outage": test_lock_outage();
      "lock_boc": test_lock_boc();
      "lock_xcorr": test_lock_xcorr();
      "lock_partner": test_lock_partner();
      "lock_race": test_lock_race();
      default: known = 0;
    endcase
  endtask

  localparam int PROFILE_L5_HANDOFF = 5;  // L5 handed over in phase lock
  localparam int LOCK_PROF_MS = 0;  // 1 ms epochs
  localparam int LOCK_PROF_E1 = 1;  // 4 ms BOC(1,1) epochs
  localparam int LOCK_PROF_WEAK = 2;  // 1 ms epochs near 36 dB-Hz
  localparam int CA_HALF_CHIP_SLEW = 34_987;  // half a chip over a 1 ms epoch
  localparam int E1_HALF_CHIP_SLEW = 8_747;  // half a chip over a 4 ms epoch

  // A window is low when its prompt power is below 6 times the noise tap's
  // per report, three times per report for windows of two.
  function tb_lock_prof_t short_lock_profile(input int cn0_bias, input int out_w, input int out_n,
                                             input int hold_max, input int slew);
    tb_lock_prof_t prof;
    prof = '{default: 0};
    prof.nw_m = 1;
    prof.nw_k = 4;
    prof.cn0_bias = cn0_bias;
    prof.pli_th = 128;
    prof.out_w = out_w;
    prof.out_n = out_n;
    prof.nf_k = 4;
    prof.out_th = 96;
    prof.hold_max = hold_max;
    prof.bs_min = 2;
    prof.bs_gap = 2;
    prof.slip_th = 16'h3000;
    prof.sp_w = 2;
    prof.sp_n = 2;
    prof.slew = slew;
    return prof;
  endfunction

  function tb_lock_cfg_t lock_cfg(input bit rec_en, input int profile);
    tb_lock_cfg_t cfg;
    cfg = '{default: 0};
    cfg.rec_en = rec_en;
    cfg.profile = profile;
    cfg.bit_len = 1;
    cfg.ratio = 1;
    return cfg;
  endfunction

  // Common start of the lock tests: records of the given channels, the
  // loop profiles and the two lock profiles.
  task lock_bring_up(input int channels[$]);
    logic [31:0] values[PROF_REGS];
    start_up();
    bring_up(32'h0, 32'h0, 16, channel_mask(channels));
    reg_write(REG_IRQ_ENABLE, 32'hFFF);
    note_aid();
    load_profiles();
    values = '{
        coef(41984, 2),
        coef(50374, 6),
        0,
        coef(55979, 5),
        coef(44784, 6),
        coef(55980, 2),
        0,
        freq_th(16'hFFFF, 16'hFFFF),
        phase_th(16'hFFFF, 1, 0)
    };
    write_profile(PROFILE_L5_HANDOFF, values);
    write_lock_profile(LOCK_PROF_MS, short_lock_profile(120, 2, 2, 4, CA_HALF_CHIP_SLEW));
    write_lock_profile(LOCK_PROF_E1, short_lock_profile(96, 2, 3, 2, E1_HALF_CHIP_SLEW));
    // At 36 dB-Hz a window of two reports falls below three times the
    // noise in one case out of six, so weak channels take windows of four
    // and a threshold of 1.5 times the noise per report.
    write_lock_profile(LOCK_PROF_WEAK, short_lock_profile(120, 4, 3, 4, CA_HALF_CHIP_SLEW));
  endtask

  // Prompt well above the noise tap in the last records of a channel, read
  // from the records drained so far.
  task lock_finish(input string what);
    final_drain();
    check_quiet_end(what);
    expect_reg(REG_LOCK_DROP, 32'hFFFF_FFFF, 32'h0, {what, ": LOCK_DROP"});
    expect_reg(REG_REC_EVENT_DROP, 32'hFFFF_FFFF, 32'h0, {what, ": REC_EVENT_DROP"});
    check_irq_level({what, " end"});
  endtask

  // LOSS IN A BLOCKAGE, REQUEUES, REACQUISITION
  // The satellite is blocked from 7 to 15 ms. Narrow jobs of two frames run
  // on fresh data one after the other; the first two are narrow searches and
  // the rest warm ones (max_narrow 2), until one after the blockage arms the
  // channel again.
  localparam int OUTAGE_CH = 4;

  task test_lock_outage();
    int channels[$];
    sgn_tb_sat sat;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    logic [59:0] req;
    logic [59:0] waiting;
    logic [59:0] acq_req;
    bit seen;
    int tag_run;
    gen.dc_offset[0] = 0.5;
    sat = make_ca(3, 50.0, 1200.0, 100.3);
    sat.if_hz = ACQ_TEST_IF_HZ;
    sat.data = new[1];
    sat.data[0] = 0;
    sat.block_start = int'(7.0e-3 * FS_HZ);
    sat.block_stop = int'(15.0e-3 * FS_HZ);
    gen.add_sat(sat);
    sat_by_ch[OUTAGE_CH] = sat;
    channels = '{OUTAGE_CH};
    lock_bring_up(channels);
    acq_settings(32'h0000_0501, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    write_template(0, ca_template(32, 2, 5, 9, 250.0));
    rec_control(1, 2, 10);
    assign_loop_channel(OUTAGE_CH, 1, 0, 0, PROFILE_CA, 1, 0);
    cfg = lock_cfg(1, LOCK_PROF_MS);
    lock_command(OUTAGE_CH, cfg);
    arm_channel_err(OUTAGE_CH, 4096, 0.02, 2.0);
    tag_run = tag_by_ch[OUTAGE_CH];
    note($sformatf(
         "expect lock_ch=%0d lock_tag=%0d block_start=%0d block_stop=%0d max_narrow=2 tmpl_id=32 tmpl_k=2 tmpl_nbins=5 tmpl_warm=9",
         OUTAGE_CH,
         tag_run,
         longint'(sat.block_start) - offset_estimate,
         longint'(sat.block_stop) - offset_estimate
         ));
    drain_enable = 1;

    // Code lock before the blockage
    wait_edge(longint'(sat.block_start - 30000));
    read_lock_state(OUTAGE_CH, value);
    check(value[7:0] == 8'(tag_run) && value[24+LOCK_FLAG_CODE], $sformatf(
          "lock_outage: LOCK_STATE %h shows code lock under tag %0d before the blockage",
          value,
          tag_run
          ));
    note_irq_status("before_blockage", value);
    check(!value[IRQ_LOSS] && !value[IRQ_RECOVERY], $sformatf(
          "lock_outage: no LOSS or RECOVERY status before the blockage (%h)", value));

    // The loss stops the channel under the next tag
    poll_reg(REG_CH_STATE + 16'(4 * OUTAGE_CH), 32'h1FF, 32'((tag_run + 1) & 8'hFF), 8000.0, seen);
    check(seen, "lock_outage: the sequencer stops the channel after the loss");
    sync_tag(OUTAGE_CH, value);
    note($sformatf("expect loss_seen_index=%0d", longint'(u_fe.edge_count) - offset_estimate));
    check(u_fe.edge_count > longint'(sat.block_start), $sformatf(
          "lock_outage: the stop follows the start of the blockage (edge %0d)", u_fe.edge_count));
    read_rec_maps(req, waiting, acq_req);
    check(waiting[OUTAGE_CH] || acq_req[OUTAGE_CH], $sformatf(
          "lock_outage: the channel waits for a narrow result after the stop (REC_WAIT %h)", waiting
          ));
    note_irq_status("after_loss", value);
    check(value[IRQ_LOSS] && !value[IRQ_RECOVERY], $sformatf(
          "lock_outage: LOSS status set, RECOVERY clear after the loss (%h)", value));
    read_lock_state(OUTAGE_CH, value);
    check(value[7:0] == 8'(tag_run) && !value[24+LOCK_FLAG_CODE] && !value[8], $sformatf(
          "lock_outage: the lost entry keeps tag %0d with code lock and C/N0 valid clear (%h)",
          tag_run,
          value
          ));

    // Reacquired by a narrow job after the blockage
    poll_reg(REG_CH_STATE + 16'(4 * OUTAGE_CH), 32'h1FF, 32'h100 | 32'((tag_run + 2) & 8'hFF),
             12000.0, seen);
    check(seen, "lock_outage: a narrow job arms the channel again under the tag after the stop");
    sync_tag(OUTAGE_CH, value);
    check(u_fe.edge_count > longint'(sat.block_stop), $sformatf(
          "lock_outage: the channel is armed again only after the blockage (edge %0d)",
          u_fe.edge_count
          ));
    wait_us(50.0);
    note_irq_status("after_reacquisition", value);
    check(value[IRQ_RECOVERY], $sformatf(
          "lock_outage: RECOVERY status set after the reacquisition (%h)", value));
    read_rec_maps(req, waiting, acq_req);
    check(!req[OUTAGE_CH] && !waiting[OUTAGE_CH] && !acq_req[OUTAGE_CH], $sformatf(
          "lock_outage: no request or wait left after the reacquisition (%h %h %h)",
          req,
          waiting,
          acq_req
          ));

    // Tracking again
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    read_lock_state(OUTAGE_CH, value);
    check(value[7:0] == 8'((tag_run + 2) & 8'hFF) && value[24+LOCK_FLAG_CODE], $sformatf(
          "lock_outage: LOCK_STATE %h shows code lock under the new tag at the end", value));
    lock_finish("lock_outage");
  endtask

  // BOC SIDE PEAK
  // The E1 channel starts half a chip late, where the BOC(1,1) correlation
  // has its first side peak. Very early and very late taps half a chip out
  // (half_wide 128) see the main peak from there.
  localparam int BOC_CH = 21;

  task test_lock_boc();
    int channels[$];
    sgn_tb_sat sat;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    bit seen;
    int tag_run;
    gen.dc_offset[0] = 0.5;
    sat = make_mem("e1", 0, 4092, 0, 20'h0, 1, 50.0, -800.0, 2000.25);
    sat.data = new[1];
    sat.data[0] = 0;
    gen.add_sat(sat);
    sat_by_ch[BOC_CH] = sat;
    channels = '{BOC_CH};
    lock_bring_up(channels);
    rec_control(1, 2, 2);
    upload_code(sat);
    assign_channel(BOC_CH, sat, 32, 128);
    loop_command(BOC_CH, 1, 0, 0, PROFILE_E1, 1, 0);
    note_sat(BOC_CH);
    cfg = lock_cfg(1, LOCK_PROF_E1);
    cfg.boc = 1;
    lock_command(BOC_CH, cfg);
    arm_channel_err(BOC_CH, 4096, 0.5, 0.0);
    tag_run = tag_by_ch[BOC_CH];
    note($sformatf("expect lock_ch=%0d lock_tag=%0d direction=1", BOC_CH, tag_run));
    drain_enable = 1;

    // Side peak found, re-centred by the sequencer
    poll_reg(REG_IRQ_STATUS, 32'h1 << IRQ_LOSS, 32'h1 << IRQ_LOSS, 20000.0, seen);
    check(seen, "lock_boc: the side peak raises the LOSS status");
    note_irq_status("after_side_peak", value);
    check(!value[IRQ_RECOVERY], $sformatf("lock_boc: no RECOVERY status for a re-center (%h)", value
          ));
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    sync_tag(BOC_CH, value);
    check(value[8:0] == (9'h100 | 9'(tag_run)), $sformatf(
          "lock_boc: the re-center keeps the channel running under its tag (CH_STATE %h)", value));
    read_lock_state(BOC_CH, value);
    check(value[7:0] == 8'(tag_run) && value[24+LOCK_FLAG_CODE], $sformatf(
          "lock_boc: LOCK_STATE %h shows code lock at the end", value));
    lock_finish("lock_boc");
  endtask

  // CROSS-CORRELATION
  // The false channel's memory code is the strong C/A code moved by 20 chips
  // with 460 of its 1,023 chips flipped, so it tracks the strong signal about
  // 20 dB down, with its epochs ending 20 chips after the strong ones. The
  // genuine weak satellite shares ten data bits with the strong one.
  localparam int XC_STRONG_CH = 2;
  localparam int XC_WEAK_CH = 8;
  localparam int XC_FALSE_CH = 10;
  localparam int XC_SHIFT = 20;
  localparam int XC_FLIPS = 460;
  localparam int XC_SHARED_FIRST = 12;
  localparam int XC_SHARED_BITS = 10;

  function sgn_tb_sat make_xc_false(input sgn_tb_sat strong_sat);
    sgn_tb_sat sat;
    int order[];
    int pick;
    int keep;
    sat = new("xc_false");
    sat.band = 0;
    sat.boc = 0;
    sat.use_mem = 1;
    sat.mem_base = 0;
    sat.code_len = strong_sat.code_len;
    sat.code = new[strong_sat.code_len];
    foreach (sat.code[j]) sat.code[j] = strong_sat.code[(j+XC_SHIFT)%strong_sat.code_len];
    order = new[strong_sat.code_len];
    foreach (order[j]) order[j] = j;
    for (int j = strong_sat.code_len - 1; j > 0; j--) begin
      pick = int'(gen.rng.below(j + 1));
      keep = order[j];
      order[j] = order[pick];
      order[pick] = keep;
    end
    for (int j = 0; j < XC_FLIPS; j++) sat.code[order[j]] = !sat.code[order[j]];
    sat.lfsr1 = '{default: 0};
    sat.lfsr2 = '{default: 0};
    sat.chip_hz = strong_sat.chip_hz;
    sat.carrier_hz = strong_sat.carrier_hz;
    sat.bit_epochs = strong_sat.bit_epochs;
    sat.data = strong_sat.data;
    sat.cn0_dbhz = strong_sat.cn0_dbhz - 20.0;
    sat.doppler_hz = strong_sat.doppler_hz;
    sat.delay_chips = strong_sat.delay_chips - real'(XC_SHIFT);
    sat.carr_phase0 = strong_sat.carr_phase0;
    sat.if_hz = strong_sat.if_hz;
    return sat;
  endfunction

  task test_lock_xcorr();
    int channels[$];
    sgn_tb_sat strong_sat;
    sgn_tb_sat weak_sat;
    sgn_tb_sat false_sat;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    logic [59:0] req;
    logic [59:0] waiting;
    logic [59:0] acq_req;
    bit seen;
    int strong_list[$];
    real false_start;
    gen.dc_offset[0] = 0.5;
    strong_sat = make_ca(3, 56.0, 1500.0, 400.9);
    strong_sat.bit_epochs = 1;
    strong_sat.data = new[96];
    foreach (strong_sat.data[i]) strong_sat.data[i] = gen.rng.next64() & 1;
    weak_sat = make_ca(11, 36.0, 1500.0, 100.3);
    weak_sat.bit_epochs = 1;
    weak_sat.data = new[96];
    foreach (weak_sat.data[i])
      weak_sat.data[i] = (i >= XC_SHARED_FIRST && i < XC_SHARED_FIRST + XC_SHARED_BITS) ?
          strong_sat.data[i] : 1'(gen.rng.next64() & 1);
    gen.add_sat(strong_sat);
    gen.add_sat(weak_sat);
    false_sat = make_xc_false(strong_sat);
    sat_by_ch[XC_STRONG_CH] = strong_sat;
    sat_by_ch[XC_WEAK_CH] = weak_sat;
    sat_by_ch[XC_FALSE_CH] = false_sat;
    channels = '{XC_STRONG_CH, XC_WEAK_CH, XC_FALSE_CH};
    lock_bring_up(channels);
    rec_control(1, 2, 2);
    strong_list = '{XC_STRONG_CH};
    xc_settings(8, 8, 0, 3, 0, hz_rate(40.0), int'(CA_PERIOD_SAMPLES), strong_list);
    foreach (channels[i]) assign_loop_channel(channels[i], 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    lock_command(XC_STRONG_CH, lock_cfg(0, LOCK_PROF_MS));
    cfg = lock_cfg(1, LOCK_PROF_WEAK);
    cfg.xc_weak = 1;
    lock_command(XC_WEAK_CH, cfg);
    lock_command(XC_FALSE_CH, cfg);
    foreach (channels[i]) arm_channel_err(channels[i], 4096, 0.02, 2.0);
    // The carrier NCO starts at phase zero, so the strong satellite's phase
    // is moved to zero where the false channel starts, before either channel
    // starts. Both then lock their phase within a few epochs, which leaves
    // the run enough bits. The strong channel starts within a millisecond of
    // it, and 1,500 Hz turns the phase by 1.5 cycles in 1 ms, the same for a
    // Costas loop.
    false_start = real'(arm_target_by_ch[XC_FALSE_CH]) / TWO_POW_16 + real'(offset_estimate);
    strong_sat.carr_phase0 -= strong_sat.carr_phase(false_start);
    strong_sat.carr_phase0 -= $floor(strong_sat.carr_phase0);
    note_sat(XC_STRONG_CH);
    note($sformatf(
         "expect xc_strong=%0d xc_weak=%0d xc_false=%0d xc_false_tag=%0d xc_weak_tag=%0d",
         XC_STRONG_CH,
         XC_WEAK_CH,
         XC_FALSE_CH,
         tag_by_ch[XC_FALSE_CH],
         tag_by_ch[XC_WEAK_CH]
         ));
    drain_enable = 1;

    // The false channel is dropped and requeued; the acquisition engine is
    // off, so its narrow request waits
    poll_reg(REG_CH_STATE + 16'(4 * XC_FALSE_CH), 32'h1FF,
             32'((tag_by_ch[XC_FALSE_CH] + 1) & 8'hFF), real'(run_us) - 3000.0, seen);
    check(seen, "lock_xcorr: the false channel is stopped after the cross-correlation");
    sync_tag(XC_FALSE_CH, value);
    wait_us(50.0);
    read_rec_maps(req, waiting, acq_req);
    check(waiting[XC_FALSE_CH] && acq_req[XC_FALSE_CH] && !waiting[XC_WEAK_CH], $sformatf(
          "lock_xcorr: the false channel's narrow request waits (REC_WAIT %h, ACQ_REQ %h)",
          waiting,
          acq_req
          ));
    note_irq_status("after_false_lock", value);
    check(value[IRQ_LOSS] && !value[IRQ_RECOVERY], $sformatf(
          "lock_xcorr: LOSS status set, RECOVERY clear (%h)", value));
    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    expect_reg(REG_CH_STATE + 16'(4 * XC_WEAK_CH), 32'h1FF, 32'h100 | 32'(tag_by_ch[XC_WEAK_CH]),
               "lock_xcorr: the weak channel keeps running under its tag");
    expect_reg(REG_CH_STATE + 16'(4 * XC_STRONG_CH), 32'h1FF,
               32'h100 | 32'(tag_by_ch[XC_STRONG_CH]),
               "lock_xcorr: the strong channel keeps running under its tag");
    foreach (channels[i]) read_lock_state(channels[i], value);
    lock_finish("lock_xcorr");
  endtask

  // PARTNER START OF AN L5 CHANNEL
  // The L5 signal is the L1 one ten times finer in code and 0.8 L5 chip
  // later, with no data. Its secondary code has 5 chips and the L1 data bits
  // last 5 epochs and alternate, so bit sync comes within a few bits, and
  // the bit position of an L1 epoch is the secondary index of the L5 epoch
  // that starts with it, as with 20-epoch bits and NH10. The partner arm's
  // code offset takes back 0.75 chip in its first epoch, so the DLL pulls in
  // the rest. A second L5 channel, armed by the host with its secondary
  // index three epochs off, finds the index by secondary sync and is
  // corrected.
  localparam int PARTNER_L1_CH = 12;
  localparam int PARTNER_L5_CH = 30;
  localparam int PARTNER_SEC_CH = 33;
  localparam real PARTNER_DELAY_CHIPS = 0.8;
  localparam real PARTNER_OFS_CHIPS = 0.75;
  localparam int PARTNER_BIT_LEN = 5;
  localparam logic [19:0] PARTNER_SEC_CODE = 20'h00005;  // 00101

  task test_lock_partner();
    int channels[$];
    sgn_tb_sat l1;
    sgn_tb_sat l5;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    bit seen;
    int code_ofs;
    int tag_before;
    int per_aid;
    gen.dc_offset[0] = 0.5;
    l1 = make_ca(24, 50.0, 1200.0, 250.4);
    l1.bit_epochs = PARTNER_BIT_LEN;
    l1.data = new[64];
    foreach (l1.data[i]) l1.data[i] = 1'(i % 2);
    l5 = make_l5(
        13'h0A5F,
        PARTNER_SEC_CODE,
        PARTNER_BIT_LEN,
        50.0,
        1200.0 * 115.0 / 154.0,
        10.0 * 250.4 - PARTNER_DELAY_CHIPS
    );
    l5.data = new[1];
    l5.data[0] = 0;
    gen.add_sat(l1);
    gen.add_sat(l5);
    sat_by_ch[PARTNER_L1_CH] = l1;
    sat_by_ch[PARTNER_L5_CH] = l5;
    sat_by_ch[PARTNER_SEC_CH] = l5;
    channels = '{PARTNER_L1_CH, PARTNER_L5_CH, PARTNER_SEC_CH};
    lock_bring_up(channels);
    rec_control(1, 2, 2);
    expect_reg(REG_REC_L5_CODE_RATE0, 32'hFFFF_FFFF, 32'h2AAA_AAAB,
               "REC_L5_CODE_RATE0 reset value");
    expect_reg(REG_REC_L5_PERIOD0_LO, 32'hFFFF_FFFF, 32'hEFC4_0000,
               "REC_L5_PERIOD0_LO reset value");
    per_aid = int'(longint'(real'(longint'(CA_PERIOD_SAMPLES) << 16) * FS_HZ / L5_HZ + 0.5));
    reg_write(REG_REC_L5_PER_AID, 32'(per_aid));
    note($sformatf("regval p=%0d name=REC_L5_PER_AID value=%0d", phase, per_aid));

    // L1 channel with bit sync on 5-epoch bits
    assign_loop_channel(PARTNER_L1_CH, 1, 0, 0, PROFILE_HANDOFF, 1, 0);
    cfg = lock_cfg(0, LOCK_PROF_MS);
    cfg.bit_len = PARTNER_BIT_LEN;
    lock_command(PARTNER_L1_CH, cfg);
    arm_channel_err(PARTNER_L1_CH, 4096, 0.02, 2.0);

    // L5 channel armed by the host three indices off
    assign_loop_channel(PARTNER_SEC_CH, 1, 0, 0, PROFILE_L5_HANDOFF, 1, 0);
    cfg = lock_cfg(1, LOCK_PROF_MS);
    cfg.pilot = 1;
    lock_command(PARTNER_SEC_CH, cfg);
    arm_sec_shift = 3;
    arm_channel_err(PARTNER_SEC_CH, 4096, 0.05, 2.0);
    arm_sec_shift = 0;

    // L5 channel of the partner start, assigned and not armed
    assign_loop_channel(PARTNER_L5_CH, 1, 0, 0, PROFILE_L5_HANDOFF, 1, 0);
    code_ofs = -int'(PARTNER_OFS_CHIPS / real'(CA_PERIOD_SAMPLES) * TWO_POW_32 + 0.5);
    note($sformatf(
         "expect partner_l1=%0d partner_l5=%0d partner_sec=%0d sec_len=%0d sec_epoch=%0d sec_tag=%0d code_ofs=%0d ofs_chips=%.3f delay_chips=%.3f",
         PARTNER_L1_CH,
         PARTNER_L5_CH,
         PARTNER_SEC_CH,
         PARTNER_BIT_LEN,
         arm_epoch_by_ch[PARTNER_SEC_CH],
         tag_by_ch[PARTNER_SEC_CH],
         code_ofs,
         PARTNER_OFS_CHIPS,
         PARTNER_DELAY_CHIPS
         ));
    drain_enable = 1;

    // Code lock and bit sync of the L1 channel, then LOCK with start
    poll_reg(REG_LOCK_STATE + 16'(4 * PARTNER_L1_CH),
             32'h0000_00FF | (32'h1 << (24 + LOCK_FLAG_CODE)) | (32'h1 << (24 + LOCK_FLAG_SYNC)),
             32'(tag_by_ch[PARTNER_L1_CH]) | (32'h1 << (24 + LOCK_FLAG_CODE)) |
                 (32'h1 << (24 + LOCK_FLAG_SYNC)),
             12000.0, seen);
    check(seen, "lock_partner: the L1 channel reaches code lock and bit sync");
    read_lock_state(PARTNER_L1_CH, value);
    sync_tag(PARTNER_L5_CH, value);
    check(value[8] == 0, "lock_partner: the L5 channel is not armed before the partner start");
    tag_before = tag_by_ch[PARTNER_L5_CH];
    cfg = lock_cfg(1, LOCK_PROF_MS);
    cfg.pilot = 1;
    cfg.partner = PARTNER_L1_CH;
    cfg.partner_valid = 1;
    cfg.ratio = 1;
    cfg.code_ofs = code_ofs;
    cfg.start = 1;
    lock_command(PARTNER_L5_CH, cfg);
    note($sformatf("expect partner_tag=%0d", tag_before));
    poll_reg(REG_CH_STATE + 16'(4 * PARTNER_L5_CH), 32'h1FF,
             32'h100 | 32'((tag_before + 1) & 8'hFF), 2000.0, seen);
    check(seen, "lock_partner: the partner start arms the L5 channel under the next tag");
    sync_tag(PARTNER_L5_CH, value);
    wait_us(50.0);
    note_irq_status("after_partner_start", value);
    check(value[IRQ_RECOVERY], $sformatf(
          "lock_partner: RECOVERY status set by the partner start (%h)", value));

    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    read_lock_state(PARTNER_L5_CH, value);
    check(
        value[7:0] == 8'(tag_by_ch[PARTNER_L5_CH]) && value[24+LOCK_FLAG_CODE] &&
              value[24+LOCK_FLAG_SYNC],
        $sformatf(
        "lock_partner: LOCK_STATE %h of the partner-started channel shows code lock and secondary sync",
        value
        ));
    read_lock_state(PARTNER_SEC_CH, value);
    check(value[7:0] == 8'(tag_by_ch[PARTNER_SEC_CH]) && value[24+LOCK_FLAG_SYNC], $sformatf(
          "lock_partner: LOCK_STATE %h of the host-armed L5 channel shows secondary sync", value));
    note_irq_status("end", value);
    check(!value[IRQ_LOSS], $sformatf("lock_partner: no loss declared (%h)", value));
    lock_finish("lock_partner");
  endtask

  // REASSIGNMENT RACING RECOVERY
  // Both satellites are blocked from 4 ms, long enough for three windows of
  // two reports, so both channels are lost and requeued while the
  // acquisition engine is off, and the narrow requests wait. Channel A is
  // reassigned with its request waiting. The engine is then enabled, and
  // channel B is reassigned while its job waits for samples of a sky where
  // its old satellite is back.
  localparam int RACE_A_CH = 0;
  localparam int RACE_B_CH = 7;

  task test_lock_race();
    int channels[$];
    sgn_tb_sat old_a;
    sgn_tb_sat old_b;
    sgn_tb_sat new_a;
    sgn_tb_sat new_b;
    tb_lock_cfg_t cfg;
    logic [31:0] value;
    logic [31:0] done;
    logic [59:0] req;
    logic [59:0] waiting;
    logic [59:0] acq_req;
    bit seen;
    gen.dc_offset[0] = 0.5;
    old_a = make_ca(3, 50.0, 1200.0, 100.3);
    old_b = make_ca(11, 50.0, -2500.0, 700.7);
    new_a = make_ca(24, 50.0, 2100.0, 412.6);
    new_b = make_ca(19, 50.0, 300.0, 850.2);
    old_a.block_start = int'(4.0e-3 * FS_HZ);
    old_a.block_stop = int'(11.5e-3 * FS_HZ);
    old_b.block_start = int'(4.0e-3 * FS_HZ);
    old_b.block_stop = int'(11.0e-3 * FS_HZ);
    old_b.data = new[1];
    old_b.data[0] = 0;
    old_a.if_hz = ACQ_TEST_IF_HZ;
    old_b.if_hz = ACQ_TEST_IF_HZ;
    new_a.if_hz = ACQ_TEST_IF_HZ;
    new_b.if_hz = ACQ_TEST_IF_HZ;
    gen.add_sat(old_a);
    gen.add_sat(old_b);
    gen.add_sat(new_a);
    gen.add_sat(new_b);
    sat_by_ch[RACE_A_CH] = old_a;
    sat_by_ch[RACE_B_CH] = old_b;
    channels = '{RACE_A_CH, RACE_B_CH};
    lock_bring_up(channels);
    acq_settings(32'h0000_0500, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    write_template(0, ca_template(32, 2, 5, 9, 250.0));
    rec_control(1, 2, 10);
    cfg = lock_cfg(1, LOCK_PROF_MS);
    foreach (channels[i]) begin
      assign_loop_channel(channels[i], 1, 0, 0, PROFILE_HANDOFF, 1, 0);
      lock_command(channels[i], cfg);
    end
    foreach (channels[i]) arm_channel_err(channels[i], 4096, 0.02, 2.0);
    note($sformatf(
         "expect race_a=%0d race_b=%0d race_a_tag=%0d race_b_tag=%0d",
         RACE_A_CH,
         RACE_B_CH,
         tag_by_ch[RACE_A_CH],
         tag_by_ch[RACE_B_CH]
         ));
    drain_enable = 1;

    // Both lost and requeued; the requests wait for the acquisition engine
    poll_reg(REG_REC_WAIT_LO, (32'h1 << RACE_A_CH) | (32'h1 << RACE_B_CH),
             (32'h1 << RACE_A_CH) | (32'h1 << RACE_B_CH), 12000.0, seen);
    check(seen, "lock_race: both channels wait for a narrow result after their loss");
    sync_tag(RACE_A_CH, value);
    sync_tag(RACE_B_CH, value);
    read_rec_maps(req, waiting, acq_req);
    check(acq_req[RACE_A_CH] && acq_req[RACE_B_CH], $sformatf(
          "lock_race: both narrow requests wait in the acquisition engine (ACQ_REQ %h)", acq_req));

    // A is reassigned while its request waits
    wait_edge(longint'(old_a.block_stop + 30000));
    sat_by_ch[RACE_A_CH] = new_a;
    assign_channel(RACE_A_CH, new_a, half_narrow_of(new_a), half_wide_of(new_a));
    note_sat(RACE_A_CH);
    arm_channel_err(RACE_A_CH, 4096, 0.02, 2.0);
    read_rec_maps(req, waiting, acq_req);
    check(!acq_req[RACE_A_CH] && !waiting[RACE_A_CH] && !req[RACE_A_CH], $sformatf(
          "lock_race: the reassignment clears A's request and wait (ACQ_REQ %h, REC_WAIT %h)",
          acq_req,
          waiting
          ));
    check(acq_req[RACE_B_CH] && waiting[RACE_B_CH], $sformatf(
          "lock_race: B's request still waits (ACQ_REQ %h, REC_WAIT %h)", acq_req, waiting));

    // B's job takes the ring, and B is reassigned while it waits for samples
    acq_settings(32'h0000_0501, hz_rate(ACQ_TEST_IF_HZ), 32'h1115_5667, 32'h0EFC_4000);
    poll_reg(REG_ACQ_STATUS, 32'h10, 32'h10, 500.0, seen);
    check(seen, "lock_race: B's narrow job is taken once the engine is enabled");
    sat_by_ch[RACE_B_CH] = new_b;
    assign_channel(RACE_B_CH, new_b, half_narrow_of(new_b), half_wide_of(new_b));
    note_sat(RACE_B_CH);
    arm_channel_err(RACE_B_CH, 4096, 0.02, 2.0);
    reg_read(REG_ACQ_JOBS_DONE, done);
    reg_read(REG_ACQ_STATUS, value);
    check(done == 0 && value[4], $sformatf(
          "lock_race: B's job still runs after the reassignment (ACQ_JOBS_DONE %0d, ACQ_STATUS %h)",
          done,
          value
          ));
    read_rec_maps(req, waiting, acq_req);
    check(!waiting[RACE_B_CH] && !req[RACE_B_CH], $sformatf(
          "lock_race: the reassignment ends B's wait (REC_WAIT %h)", waiting));
    note($sformatf(
         "expect race_a_new_tag=%0d race_b_new_tag=%0d", tag_by_ch[RACE_A_CH], tag_by_ch[RACE_B_CH]
         ));
    wait_acq_done(1, 6000.0, "lock_race");

    wait_edge(longint'(real'(run_us) * 1.0e-6 * FS_HZ));
    foreach (channels[i]) begin
      expect_reg(REG_CH_STATE + 16'(4 * channels[i]), 32'h1FF,
                 32'h100 | 32'(tag_by_ch[channels[i]]), $sformatf(
                 "lock_race: channel %0d runs under the tag of its host arm", channels[i]));
      read_lock_state(channels[i], value);
      check(value[7:0] == 8'(tag_by_ch[channels[i]]) && value[24+LOCK_FLAG_CODE], $sformatf(
            "lock_race: LOCK_STATE %h of channel %0d shows code lock under the new tag",
            value,
            channels[i]
            ));
    end
    read_rec_maps(req, waiting, acq_req);
    check(req == '0 && waiting == '0 && acq_req == '0, "lock_race: no request or wait is left");
    note_irq_status("end", value);
    check(value[IRQ_LOSS] && !value[IRQ_RECOVERY], $sformatf(
          "lock_race: LOSS status set, and no reacquisition sets RECOVERY (%h)", value));
    expect_reg(REG_ACQ_JOBS_DONE, 32'hFFFF_FFFF, 32'h1, "lock_race: one narrow job ran");
    lock_finish("lock_race");
  endtask

  `include "sgn_top_event_tests.svh"
  `include "sgn_top_event_lock_tests.svh"

endclass
