// Four-state testbench of the sample FIFO gate netlist, started from an unknown state.
`timescale 1ps / 1ps
module tb_cdc_fifo_x;
  import sgn_pkg::*;

  localparam int WIDTH = $bits(fe_entry_t);
  localparam int DEPTH = CDC_DEPTH;
  localparam int WR_HALF = 8_146;  // 6:1, the slowest processing clock allowed
  localparam int RD_HALF = 1_357;
  localparam int SETTLE_CYCLES = 8;  // write cycles from a release to the known-output checks
  localparam int TRAFFIC_CYCLES = 400;  // write cycles of traffic after each reset
  localparam int MAX_ENTRIES = 16_384;
  localparam int MAX_PRINTED = 20;

  // CLOCKS
  logic wr_clk = 1'b0;
  logic rd_clk = 1'b0;

  always #(WR_HALF) wr_clk = !wr_clk;

  initial begin
    #(1_111);  // arbitrary phase against the write clock
    forever #(RD_HALF) rd_clk = !rd_clk;
  end

  // DUT
  // Every flop of the netlist starts unknown. Only the inputs are driven.
  logic wr_rst_n = 1'b0;
  logic wr_rst_eff_n;
  logic wr_valid = 1'b0;
  logic [WIDTH-1:0] wr_data = '0;
  logic wr_full;
  logic rd_rst_n = 1'b0;
  logic rd_valid;
  logic [WIDTH-1:0] rd_data;
  logic rd_ready = 1'b0;

  sgn_cdc_fifo u_dut (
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
  int checks_passed = 0;
  int checks_failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= MAX_PRINTED) $display("FAIL %0t ps: %s", $time, what);
    end
  endtask

  // SCOREBOARD STATE
  // The payload is the write cycle count, so accepted entries increase.
  logic [WIDTH-1:0] entry_data[MAX_ENTRIES];
  int entry_resets[MAX_ENTRIES];  // reset edges of either side before the write
  int entry_rd_resets[MAX_ENTRIES];  // read reset edges before the write
  int num_written = 0;
  int next_read = 0;  // oldest entry not yet read or skipped
  int resets = 0;
  int rd_resets = 0;
  int reads = 0;
  bit known_checks = 1'b0;  // set once both sides have left the power-up reset

  // WRITE SIDE
  int wr_cycles = 0;

  always @(posedge wr_clk) begin
    wr_cycles++;
    if (!wr_rst_n || wr_rst_eff_n !== 1'b1) resets++;

    if (known_checks) begin
      check(!$isunknown(wr_full), "o_wr_full unknown");
      check(!$isunknown(wr_rst_eff_n), "o_wr_rst_n unknown");
    end

    if (wr_valid && wr_full === 1'b0 && wr_rst_eff_n === 1'b1 && wr_rst_n) begin
      if (num_written < MAX_ENTRIES) begin
        entry_data[num_written] = wr_data;
        entry_resets[num_written] = resets;
        entry_rd_resets[num_written] = rd_resets;
        num_written++;
      end
    end

    wr_data  <= wr_cycles;
    wr_valid <= ($urandom_range(99) < 80);
  end

  // READ SIDE
  always @(posedge rd_clk) begin
    if (!rd_rst_n) begin
      resets++;
      rd_resets++;
    end

    if (known_checks) begin
      check(!$isunknown(rd_valid), "o_rd_valid unknown");
      if (rd_valid === 1'b1) check(!$isunknown(rd_data), "o_rd_data unknown while valid");
    end

    if (rd_rst_n && rd_valid === 1'b1 && rd_ready) begin
      reads++;
      // Entries older than the one read are lost, which only a reset allows
      while (next_read < num_written && entry_data[next_read] < rd_data) begin
        check(entry_resets[next_read] < resets, $sformatf(
              "entry 0x%h lost without a reset", entry_data[next_read]));
        next_read++;
      end
      if (next_read < num_written && entry_data[next_read] == rd_data) begin
        check(entry_rd_resets[next_read] == rd_resets, $sformatf(
              "entry 0x%h read after a read reset that followed its write", rd_data));
        next_read++;
      end else begin
        check(1'b0, $sformatf("read 0x%h, which is a replay or was never written", rd_data));
      end
    end

    rd_ready <= ($urandom_range(99) < 70);
  end

  // SEQUENCE
  task automatic reset_write(input int cycles);
    @(posedge wr_clk);
    wr_rst_n <= 1'b0;
    repeat (cycles) @(posedge wr_clk);
    wr_rst_n <= 1'b1;
  endtask

  task automatic reset_read(input int cycles);
    @(posedge rd_clk);
    rd_rst_n <= 1'b0;
    repeat (cycles) @(posedge rd_clk);
    rd_rst_n <= 1'b1;
  endtask

  // Traffic after a reset, then the reads it must have given
  task automatic traffic(input string label);
    int start_reads;
    start_reads = reads;
    repeat (TRAFFIC_CYCLES) @(posedge wr_clk);
    check(reads - start_reads > 4 * DEPTH, $sformatf(
          "%s: %0d entries read after the reset", label, reads - start_reads));
    $display("%s: %0d entries read", label, reads - start_reads);
  endtask

  initial begin
    // Power-up: both resets together, from an unknown state
    fork
      reset_write(SETTLE_CYCLES);
      reset_read(6 * SETTLE_CYCLES);
    join
    repeat (SETTLE_CYCLES) @(posedge wr_clk);
    known_checks = 1'b1;
    traffic("power-up");

    // Each reset alone, at its shortest and longer
    reset_read(1);
    traffic("read reset, 1 cycle");
    reset_write(1);
    traffic("write reset, 1 cycle");
    reset_read(5);
    traffic("read reset, 5 cycles");
    reset_write(3);
    traffic("write reset, 3 cycles");
    fork
      reset_write(2);
      reset_read(2);
    join
    traffic("both resets");

    check(num_written < MAX_ENTRIES, "scoreboard full");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "sgn_cdc_fifo netlist: %0d checks failed", checks_failed);
    $finish;
  end

endmodule
