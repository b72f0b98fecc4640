// Unit testbench of the radix-2^2 FFT pipeline, played from a stimulus file and checked in Python.
module tb_fft;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;

  localparam int DRAIN_LIMIT = 20000;  // cycles to wait for the outputs of a run

  // A clear line carries i_large in the re field.
  typedef struct {
    int kind;
    int cycles;
    int re;
    int im;
  } entry_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fft_clear;
  logic fft_large;
  logic in_valid;
  fft_word_t in_data;
  logic out_valid;
  fft_word_t out_data;
  logic out_first;
  logic out_last;

  sgn_fft_r22 u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_clear(fft_clear),
      .i_large(fft_large),
      .i_valid(in_valid),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_data (out_data),
      .o_first(out_first),
      .o_last (out_last)
  );

  always #5 clk = ~clk;

  entry_t entries[$];
  longint input_cycles[$];  // inputs whose output is still due
  longint cycle = 0;
  int fd_out;
  int run = -1;
  int size = 0;
  int inputs = 0;
  int outputs = 0;

  // STIMULUS FILE
  task automatic load_stimulus(input string path);
    int fd;
    int count;
    entry_t entry;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_fft: cannot open %s", path);
    while (!$feof(
        fd
    )) begin
      count = $fscanf(fd, "%d %d %d %d\n", entry.kind, entry.cycles, entry.re, entry.im);
      if (count == 4) begin
        entries.push_back(entry);
      end else if (count > 0) begin
        $fatal(1, "tb_fft: unparsed line in %s", path);
      end
    end
    $fclose(fd);
    if (entries.size() == 0) $fatal(1, "tb_fft: %s is empty", path);
  endtask

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n && fft_clear) begin
      input_cycles.delete();
      inputs  = 0;
      outputs = 0;
    end
    if (rst_n && in_valid) begin
      if (inputs >= size - 1) input_cycles.push_back(cycle);
      inputs++;
    end
    if (rst_n && out_valid) begin
      longint latency;
      int out_re;
      int out_im;
      out_re  = int'(out_data.re);
      out_im  = int'(out_data.im);
      latency = -1;
      if (input_cycles.size() != 0) latency = cycle - input_cycles.pop_front();
      $fwrite(fd_out, "o %0d %0d %0d %0d %0d %0d\n", run, out_re, out_im, out_first, out_last,
              latency);
      outputs++;
    end
  end

  // DRIVER
  task automatic idle_cycle();
    in_valid <= 1'b0;
    in_data  <= fft_word_t'($urandom);
    @(posedge clk);
  endtask

  task automatic finish_run();
    int waited;
    int due;
    if (run < 0) return;

    // The monitor counts the last input at the next edge, so the count is
    // taken after one idle cycle.
    idle_cycle();
    due = (inputs >= size) ? inputs - (size - 1) : 0;
    waited = 0;
    while (outputs < due && waited < DRAIN_LIMIT) begin
      idle_cycle();
      waited++;
    end
    repeat (64) idle_cycle();
    if (outputs != due) begin
      $display("tb_fft: run %0d gave %0d outputs for %0d inputs", run, outputs, inputs);
    end
    $fwrite(fd_out, "r %0d %0d\n", run, inputs);
  endtask

  initial begin
    string stim_path;
    string out_path;
    int seed;
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "tb_fft: +stim=FILE is missing");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "tb_fft: +out=FILE is missing");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    load_stimulus(stim_path);
    fd_out = $fopen(out_path, "w");
    if (fd_out == 0) $fatal(1, "tb_fft: cannot write %s", out_path);

    fft_clear = 1'b0;
    fft_large = 1'b1;
    in_valid  = 1'b0;
    in_data   = '0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    foreach (entries[index]) begin
      entry_t entry;
      entry = entries[index];
      if (entry.kind == 1) begin
        finish_run();
        repeat (entry.cycles) idle_cycle();
        run++;
        size = (entry.re != 0) ? FFT_N_MAX : 2 ** FFT_LOG2_SMALL;
        fft_clear <= 1'b1;
        fft_large <= (entry.re != 0);
        idle_cycle();
        fft_clear <= 1'b0;
      end else begin
        repeat (entry.cycles) idle_cycle();
        in_valid   <= 1'b1;
        in_data.re <= FFT_DW'(entry.re);
        in_data.im <= FFT_DW'(entry.im);
        @(posedge clk);
      end
    end
    finish_run();
    $fclose(fd_out);
    $display("tb_fft: %0d runs, %0d stimulus lines, %0d cycles", run + 1, entries.size(), cycle);
    $finish;
  end

endmodule
