// Non-coherent accumulator of the inverse-frame power per lag, and the window scan of each bin.
module sgn_acq_accum
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                 i_clk,
    input  logic                 i_rst_n,
    input  logic                 i_large,
    input  logic [   FFT_AW-1:0] i_win_start,
    input  logic [     FFT_AW:0] i_win_len,
    input  logic                 i_valid,
    input  logic [   FFT_AW-1:0] i_lag,
    input  logic [ACQ_ACC_W-1:0] i_value,
    input  logic                 i_first,
    input  logic                 i_final,
    input  logic [    BIN_W-1:0] i_bin,
    output logic                 o_scan_valid,
    output logic [   FFT_AW-1:0] o_scan_lag,
    output logic [ACQ_ACC_W-1:0] o_scan_value,
    output logic                 o_scan_first,
    output logic                 o_scan_last,
    output logic [    BIN_W-1:0] o_scan_bin,
    output logic                 o_scan_busy
);

  localparam int WORDS = FFT_N_MAX / 2;
  localparam int WORD_AW = FFT_AW - 1;
  localparam int WORD_W = 2 * ACQ_ACC_W;
  localparam int SMALL_WORD_AW = FFT_LOG2_SMALL - 1;

  // LAG SPLIT
  // Word (lag mod N/2) holds lag l in its low half and l + N/2 in its high
  // half. In the bit-reversed stream the two lags are consecutive, low first.
  function automatic logic [WORD_AW-1:0] lag_word(input logic [WORD_AW-1:0] lag,
                                                  input logic size_16k);
    return size_16k ? lag[WORD_AW-1:0] : WORD_AW'(lag[SMALL_WORD_AW-1:0]);
  endfunction

  function automatic logic lag_high(input logic [FFT_AW-1:0] lag, input logic size_16k);
    return size_16k ? lag[FFT_AW-1] : lag[FFT_LOG2_SMALL-1];
  endfunction

  function automatic logic [ACQ_ACC_W-1:0] sat_add(input logic [ACQ_ACC_W-1:0] a,
                                                   input logic [ACQ_ACC_W-1:0] b);
    logic [ACQ_ACC_W:0] total;
    total = {1'b0, a} + {1'b0, b};
    return total[ACQ_ACC_W] ? ACQ_ACC_MAX : total[ACQ_ACC_W-1:0];
  endfunction

  logic [WORD_AW-1:0] in_word;
  logic               in_high;
  logic [WORD_AW-1:0] word_last;
  logic               take_low;
  logic               take_high;
  logic               acc_read;
  logic               frame_end;

  assign in_word   = lag_word(i_lag[WORD_AW-1:0], i_large);
  assign in_high   = lag_high(i_lag, i_large);
  assign word_last = i_large ? WORD_AW'(WORDS - 1) : WORD_AW'(2 ** SMALL_WORD_AW - 1);
  assign take_low  = i_valid && !in_high;
  assign take_high = i_valid && in_high;
  assign acc_read  = take_low && !i_first;
  assign frame_end = take_high && (in_word == word_last);

  // PAIR STAGE
  // The low lag reads its word. The high lag completes the pair and takes
  // the read data, which the RAM holds until the next read, so the pair may
  // be split by idle cycles. Frame 0 of a bin writes without reading.
  logic                 low_pending_r;
  logic [  WORD_AW-1:0] low_word_r;
  logic [ACQ_ACC_W-1:0] low_value_r;
  logic                 pair_valid_r;
  logic [  WORD_AW-1:0] pair_word_r;
  logic [ACQ_ACC_W-1:0] pair_low_r;
  logic [ACQ_ACC_W-1:0] pair_high_r;
  logic [   WORD_W-1:0] pair_old_r;
  logic [   WORD_W-1:0] ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_pending_r <= 1'b0;
      pair_valid_r  <= 1'b0;
    end else begin
      if (take_low) begin
        low_pending_r <= 1'b1;
      end else if (take_high) begin
        low_pending_r <= 1'b0;
      end
      pair_valid_r <= take_high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_low) begin
      low_word_r  <= in_word;
      low_value_r <= i_value;
    end
    if (take_high) begin
      pair_word_r <= in_word;
      pair_low_r  <= low_value_r;
      pair_high_r <= i_value;
      pair_old_r  <= i_first ? '0 : ram_rdata;
    end
  end

  // SUM AND WRITE
  // The write waits one cycle when a low lag reads in its slot. Reads never
  // come in two consecutive cycles and pairs are at least two cycles apart,
  // so one held write is enough.
  logic               wr_pending_r;
  logic [WORD_AW-1:0] wr_word_r;
  logic [ WORD_W-1:0] wr_data_r;
  logic               wr_go;

  assign wr_go = wr_pending_r && !acc_read;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_pending_r <= 1'b0;
    end else if (pair_valid_r) begin
      wr_pending_r <= 1'b1;
    end else if (wr_go) begin
      wr_pending_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pair_valid_r) begin
      wr_word_r <= pair_word_r;
      wr_data_r <= {
        sat_add(pair_old_r[WORD_W-1:ACQ_ACC_W], pair_high_r),
        sat_add(pair_old_r[ACQ_ACC_W-1:0], pair_low_r)
      };
    end
  end

  // SCAN CONTROL
  // The scan is due from the last value of a bin's final frame and starts
  // once that frame's last pair is written. Busy covers the wait, the reads
  // and the read data on their way out.
  logic              scan_due_r;
  logic [ BIN_W-1:0] scan_bin_r;
  logic              scan_active_r;
  logic [FFT_AW-1:0] scan_lag_r;
  logic [  FFT_AW:0] scan_left_r;
  logic              scan_first_r;
  logic              scan_large_r;
  logic              scan_go;
  logic              scan_read;
  logic              read_valid_r;
  logic [FFT_AW-1:0] read_lag_r;
  logic              read_high_r;
  logic              read_first_r;
  logic              read_last_r;

  assign scan_go   = scan_due_r && !pair_valid_r && !wr_pending_r;
  assign scan_read = scan_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_due_r    <= 1'b0;
      scan_active_r <= 1'b0;
      read_valid_r  <= 1'b0;
    end else begin
      if (take_high && i_final && frame_end) begin
        scan_due_r <= 1'b1;
      end else if (scan_go) begin
        scan_due_r <= 1'b0;
      end
      if (scan_go) begin
        scan_active_r <= 1'b1;
      end else if (scan_read && (scan_left_r == (FFT_AW + 1)'(1))) begin
        scan_active_r <= 1'b0;
      end
      read_valid_r <= scan_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_lag_r   <= '0;
      scan_left_r  <= '0;
      scan_first_r <= 1'b0;
      scan_large_r <= 1'b0;
    end else if (scan_go) begin
      scan_lag_r   <= i_win_start;
      scan_left_r  <= i_win_len;
      scan_first_r <= 1'b1;
      scan_large_r <= i_large;
    end else if (scan_read) begin
      scan_lag_r   <= scan_lag_r + 1'b1;
      scan_left_r  <= scan_left_r - 1'b1;
      scan_first_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_high && i_final && frame_end) begin
      scan_bin_r <= i_bin;
    end
    read_lag_r   <= scan_lag_r;
    read_high_r  <= lag_high(scan_lag_r, scan_large_r);
    read_first_r <= scan_first_r;
    read_last_r  <= (scan_left_r == (FFT_AW + 1)'(1));
  end

  // RAM PORT
  // Accumulation and the scan never share a cycle, because the frame that
  // would bring the next bin's reads waits for the scan.
  logic               ram_en;
  logic               ram_we;
  logic [WORD_AW-1:0] ram_addr;

  assign ram_en = acc_read || scan_read || wr_go;
  assign ram_we = !acc_read && !scan_read;

  always_comb begin
    if (acc_read) begin
      ram_addr = in_word;
    end else if (scan_read) begin
      ram_addr = lag_word(scan_lag_r[WORD_AW-1:0], scan_large_r);
    end else begin
      ram_addr = wr_word_r;
    end
  end

  sgn_ram_sp #(
      .DEPTH(WORDS),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_addr),
      .i_wdata(wr_data_r),
      .o_rdata(ram_rdata)
  );

  // SCAN OUTPUT
  logic                 out_valid_r;
  logic [   FFT_AW-1:0] out_lag_r;
  logic [ACQ_ACC_W-1:0] out_value_r;
  logic                 out_first_r;
  logic                 out_last_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else begin
      out_valid_r <= read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    out_lag_r   <= read_lag_r;
    out_value_r <= read_high_r ? ram_rdata[WORD_W-1:ACQ_ACC_W] : ram_rdata[ACQ_ACC_W-1:0];
    out_first_r <= read_first_r;
    out_last_r  <= read_last_r;
  end

  assign o_scan_valid = out_valid_r;
  assign o_scan_lag   = out_lag_r;
  assign o_scan_value = out_value_r;
  assign o_scan_first = out_first_r;
  assign o_scan_last  = out_last_r;
  assign o_scan_bin   = scan_bin_r;
  assign o_scan_busy  = scan_due_r || scan_active_r || read_valid_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_lag_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid |-> i_large || (int'(i_lag) < 2 ** FFT_LOG2_SMALL))
  else $error("sgn_acq_accum lag beyond the frame");

  a_pair_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_high |-> low_pending_r && (low_word_r == in_word))
  else $error("sgn_acq_accum high lag without its low lag");

  a_low_twice :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_low |-> !low_pending_r)
  else $error("sgn_acq_accum two low lags in a row");

  a_write_held_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pair_valid_r |-> !wr_pending_r || wr_go)
  else $error("sgn_acq_accum pair completed with a write still held");

  a_scan_no_accumulate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_read |-> !acc_read && !take_high && !pair_valid_r && !wr_pending_r)
  else $error("sgn_acq_accum accumulation during the scan");

  a_read_not_due :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) acc_read |-> !scan_due_r)
  else $error("sgn_acq_accum accumulator read while a scan is due");

  a_window :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      scan_go |-> (i_win_len != '0) &&
      (int'(i_win_start) + int'(i_win_len) <= (i_large ? FFT_N_MAX : 2 ** FFT_LOG2_SMALL)))
  else $error("sgn_acq_accum scan window outside the frame");

  a_scan_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_high && i_final && frame_end |-> !scan_due_r && !scan_active_r)
  else $error("sgn_acq_accum bin ended with the previous scan not started");
`endif

endmodule
