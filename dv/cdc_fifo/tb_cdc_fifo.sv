// Self-checking testbench of the sample FIFO with its reset handshake.
module tb_cdc_fifo;
  import sgn_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int WIDTH = $bits(fe_entry_t);
  localparam int DEPTH = CDC_DEPTH;
  localparam int NUM_RATIOS = 4;
  localparam int RESETS_PER_RATIO = 24;
  localparam int HANDSHAKE_LIMIT = 64;  // write cycles for the write side to enter or leave reset
  localparam int QUIET_PERIODS = 16;  // slow-clock periods from reset activity to stability checks
  localparam int WATCHDOG_CYCLES = 2_000_000;  // read cycles
  localparam int MAX_PRINTED = 40;

  typedef struct {
    logic [WIDTH-1:0] data;
    int unsigned wr_starts;  // write-side reset intervals begun before the write
    int unsigned rd_resets;  // read-side reset cycles before the write
  } entry_t;

  // CLOCKS
  // The periods change between clock ratios, so the delays below cannot be
  // static. They are never zero.
  /* verilator lint_off ZERODLY */
  int unsigned wr_period = 16_292;
  int unsigned rd_period = 2_715;
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  initial begin
    forever begin
      #(wr_period / 2) wr_clk = 1'b1;
      #(wr_period - wr_period / 2) wr_clk = 1'b0;
    end
  end

  initial begin
    #(1_111);  // arbitrary phase against the write clock
    forever begin
      #(rd_period / 2) rd_clk = 1'b1;
      #(rd_period - rd_period / 2) rd_clk = 1'b0;
    end
  end
  /* verilator lint_on ZERODLY */

  // DUT
  logic wr_rst_n = 1'b0;
  logic wr_rst_eff_n;
  logic wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_full;
  logic rd_rst_n = 1'b0;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic rd_ready = 1'b0;

  sgn_cdc_fifo #(
      .WIDTH(WIDTH)
  ) u_dut (
      .i_wr_clk  (wr_clk),
      .i_wr_rst_n(wr_rst_n),
      .o_wr_rst_n(wr_rst_eff_n),
      .i_wr_valid(wr_valid),
      .i_wr_data (wr_data),
      .o_wr_full (wr_full),
      .i_rd_clk  (rd_clk),
      .i_rd_rst_n(rd_rst_n),
      .o_rd_valid(rd_valid),
      .o_rd_data (rd_data),
      .i_rd_ready(rd_ready)
  );

  // CHECK COUNTS
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= MAX_PRINTED) $display("FAIL %0t ps: %s", $time, what);
    end
  endfunction

  // SCOREBOARD STATE
  entry_t written[$];  // index is the write sequence number
  int unsigned seq_of_data[logic [WIDTH-1:0]];
  bit was_read[int unsigned];
  int last_read = -1;  // sequence number of the newest entry read
  int unsigned wr_starts = 0;  // write-side reset intervals begun
  int unsigned wr_ends = 0;  // write-side reset intervals ended
  int unsigned rd_resets = 0;  // read clock edges with the read reset applied
  int unsigned data_count = 0;  // fresh payload per write cycle, accepted or not
  int unsigned reads = 0;
  realtime last_reset_time = 0;

  // Handshake progress after a read reset
  bit wait_wr_low = 1'b1;
  bit wait_wr_high = 1'b0;
  int unsigned wr_low_wait = 0;
  int unsigned wr_reset_cycles = 0;

  // Traffic controls, set by the sequence below
  int unsigned wr_valid_pct = 100;
  int unsigned rd_ready_pct = 100;
  bit force_ready = 1'b1;  // ready held high until the first read after a reset

  function automatic bit flushable(input int unsigned seq);
    return wr_starts > written[seq].wr_starts || rd_resets > written[seq].rd_resets;
  endfunction

  function automatic int unsigned live_entries();
    int unsigned count = 0;
    for (int seq = written.size() - 1; seq > last_read; seq--) begin
      if (flushable(seq)) break;
      count++;
    end
    return count;
  endfunction

  function automatic logic [WIDTH-1:0] payload(input int unsigned count);
    logic [31:0] mixed = count * 32'h9E37_79B1;
    return mixed[WIDTH-1:0];
  endfunction

  // WRITE SIDE
  bit wr_rst_n_prev = 1'b0;
  bit wr_rst_eff_prev = 1'b1;  // so the reset at time zero counts as an interval

  always @(posedge wr_clk) begin
    bit accepted;
    entry_t entry;

    if (!wr_rst_n || !wr_rst_eff_n) last_reset_time = $realtime;

    // Own reset reaches the effective reset
    if (!wr_rst_n && !wr_rst_n_prev)
      check(!wr_rst_eff_n, "write side out of reset while i_wr_rst_n is held low");

    // Reset intervals of the write side
    if (!wr_rst_eff_n && wr_rst_eff_prev) begin
      wr_starts++;
      force_ready = 1'b1;
    end
    if (wr_rst_eff_n && !wr_rst_eff_prev) begin
      wr_ends++;
      // The first cycle after reset always offers a write
      check(!wr_full, "write refused in the first cycle after the write side left reset");
    end

    // Handshake after a read reset
    // The write side must be seen in reset after the last cycle of a read
    // reset, and out of it again, before the read side shows an entry.
    if (wait_wr_low) begin
      if (!wr_rst_eff_n) begin
        wait_wr_low  = 1'b0;
        wait_wr_high = 1'b1;
        wr_low_wait  = 0;
      end else begin
        wr_low_wait++;
        if (wr_low_wait == HANDSHAKE_LIMIT) begin
          check(1'b0, "read reset did not reset the write side");
          wait_wr_low = 1'b0;
        end
      end
    end else if (wait_wr_high && wr_rst_eff_n) begin
      wait_wr_high = 1'b0;
    end

    // Write side stuck in reset
    if (!wr_rst_eff_n && wr_rst_n && rd_rst_n) begin
      wr_reset_cycles++;
      if (wr_reset_cycles == HANDSHAKE_LIMIT)
        check(1'b0, "write side held in reset with both resets released");
    end else begin
      wr_reset_cycles = 0;
    end

    // Accepted write
    accepted = wr_valid && !wr_full && wr_rst_eff_n && wr_rst_n;
    if (accepted) begin
      entry.data = wr_data;
      entry.wr_starts = wr_starts;
      entry.rd_resets = rd_resets;
      seq_of_data[wr_data] = written.size();
      written.push_back(entry);
      check(live_entries() <= DEPTH, $sformatf("more than %0d entries held", DEPTH));
    end

    wr_rst_n_prev   = wr_rst_n;
    wr_rst_eff_prev = wr_rst_eff_n;

    // Next write: always offered during reset so the first cycle after it has one
    data_count++;
    wr_data  <= payload(data_count);
    wr_valid <= !wr_rst_eff_n || !wr_rst_n || ($urandom_range(99) < wr_valid_pct);
  end

  // READ SIDE
  bit rd_valid_prev = 1'b0;
  bit rd_ready_prev = 1'b0;
  logic [WIDTH-1:0] rd_data_prev = '0;
  int unsigned rd_cycles = 0;

  always @(posedge rd_clk) begin
    bit quiet;
    int unsigned slow_period;
    int unsigned seq;

    rd_cycles++;
    if (rd_cycles == WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d read cycles", rd_cycles);

    if (!rd_rst_n) begin
      last_reset_time = $realtime;
      rd_resets++;
      wait_wr_low  = 1'b1;
      wait_wr_high = 1'b0;
      wr_low_wait  = 0;
      force_ready  = 1'b1;
    end

    slow_period = wr_period > rd_period ? wr_period : rd_period;
    quiet = ($realtime - last_reset_time) > QUIET_PERIODS * slow_period;

    if (rd_rst_n) begin
      // Empty until the write side has acknowledged and left reset
      if (wait_wr_low || wait_wr_high)
        check(!rd_valid, "read valid before the write side acknowledged the reset");

      // Handshake rules on the read port
      if (quiet && rd_valid_prev && !rd_ready_prev) begin
        check(rd_valid, "read valid dropped before the entry was taken");
        check(rd_data == rd_data_prev, "read data changed before the entry was taken");
      end

      if (rd_valid && rd_ready) begin
        reads++;
        force_ready = 1'b0;
        if (!seq_of_data.exists(rd_data)) begin
          check(1'b0, $sformatf("read 0x%h, which was never written", rd_data));
        end else begin
          seq = seq_of_data[rd_data];
          check(!was_read.exists(seq), $sformatf("entry %0d read twice", seq));
          check(int'(seq) > last_read, $sformatf("entry %0d read after entry %0d", seq, last_read));
          check(written[seq].rd_resets == rd_resets, $sformatf(
                "entry %0d read after a read reset that followed its write", seq));
          // An entry written before a write-side reset may still be read while
          // that reset crosses over, but never once the write side has left it.
          check(written[seq].wr_starts >= wr_ends, $sformatf(
                "entry %0d read after a write-side reset that followed its write", seq));
          for (int skipped = last_read + 1; skipped < int'(seq); skipped++) begin
            check(flushable(skipped), $sformatf("entry %0d lost without a reset", skipped));
          end
          was_read[seq] = 1'b1;
          if (int'(seq) > last_read) last_read = seq;
        end
      end
    end

    rd_valid_prev = rd_valid && rd_rst_n;
    rd_ready_prev = rd_ready;
    rd_data_prev  = rd_data;

    rd_ready <= force_ready || !rd_rst_n || ($urandom_range(99) < rd_ready_pct);
  end

  // SEQUENCE
  task automatic reset_write(input int unsigned cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read(input int unsigned cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  task automatic random_traffic(input int unsigned wr_cycle_count);
    int unsigned valid_choice[4] = '{100, 90, 50, 10};
    int unsigned ready_choice[4] = '{100, 70, 30, 5};
    int unsigned remaining = wr_cycle_count;
    while (remaining > 0) begin
      int unsigned chunk = 20 + $urandom_range(100);
      wr_valid_pct = valid_choice[$urandom_range(3)];
      rd_ready_pct = ready_choice[$urandom_range(3)];
      if (chunk > remaining) chunk = remaining;
      repeat (chunk) @(posedge wr_clk);
      remaining -= chunk;
    end
  endtask

  // Waits until every live entry is read, with the write side idle.
  task automatic drain(input string label);
    int unsigned limit = 0;
    int unsigned remaining;
    wr_valid_pct = 0;
    rd_ready_pct = 100;
    while (live_entries() > 0 && limit < 20 * DEPTH * (1 + wr_period / rd_period)) begin
      @(posedge rd_clk);
      limit++;
    end
    remaining = live_entries();
    check(remaining == 0, $sformatf("%s: %0d written entries never read", label, remaining));
  endtask

  // Stops reading until the FIFO is full, then drains it.
  task automatic fill_and_drain(input string label);
    int unsigned start_count;
    drain({label, " before fill"});
    start_count  = written.size();
    force_ready  = 1'b0;
    rd_ready_pct = 0;
    wr_valid_pct = 100;
    repeat (3 * DEPTH + 16) @(posedge wr_clk);
    repeat (16) @(posedge rd_clk);
    check(written.size() - start_count == DEPTH, $sformatf(
          "%s: %0d entries taken with reads stopped, expected %0d",
          label,
          written.size() - start_count,
          DEPTH
          ));
    check(wr_full, $sformatf("%s: full not raised with %0d entries held", label, DEPTH));
    drain({label, " after fill"});
  endtask

  string ratio_name[NUM_RATIOS] = '{
      "6:1 nominal",
      "near 1:1, read faster",
      "near 1:1, read slower",
      "read 2.3x slower"
  };
  int unsigned ratio_wr[NUM_RATIOS] = '{16_292, 10_000, 10_000, 10_000};
  int unsigned ratio_rd[NUM_RATIOS] = '{2_715, 9_700, 10_300, 23_000};

  initial begin
    // Both sides start in reset
    fork
      reset_write(4);
      reset_read(4);
    join
    for (int ratio = 0; ratio < NUM_RATIOS; ratio++) begin
      int unsigned start_reads = reads;
      int unsigned start_writes = written.size();
      wr_period = ratio_wr[ratio];
      rd_period = ratio_rd[ratio];
      repeat (200) @(posedge rd_clk);

      for (int event_index = 0; event_index < RESETS_PER_RATIO; event_index++) begin
        random_traffic(200 + $urandom_range(600));
        case (event_index % 3)
          0: reset_write(2 + $urandom_range(4));
          1: reset_read(2 + $urandom_range(4));
          default: reset_read(1);
        endcase
      end
      random_traffic(400);
      drain(ratio_name[ratio]);
      fill_and_drain(ratio_name[ratio]);
      check(reads > start_reads + 100, $sformatf(
            "%s: only %0d entries read", ratio_name[ratio], reads - start_reads));
      $display("%s: %0d entries written, %0d read", ratio_name[ratio],
               written.size() - start_writes, reads - start_reads);
    end

    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "sgn_cdc_fifo: %0d checks failed", checks_failed);
    $finish;
  end

endmodule
