// Radix-2^2 single-path delay-feedback FFT of 4,096 or 16,384 points.
module sgn_fft_r22
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_clear,
    input  logic      i_large,
    input  logic      i_valid,
    input  fft_word_t i_data,
    output logic      o_valid,
    output fft_word_t o_data,
    output logic      o_first,
    output logic      o_last
);

  localparam int ROT_STAGE_LAT = 6;
  localparam int LAST_STAGE_LAT = 2;
  localparam int LATENCY = 1 + (FFT_STAGES - 1) * ROT_STAGE_LAT + LAST_STAGE_LAT + 1;
  localparam logic [FFT_AW-1:0] LAST_POS_LARGE = FFT_AW'(FFT_N_MAX - 1);
  localparam logic [FFT_AW-1:0] LAST_POS_SMALL = FFT_AW'(2 ** FFT_LOG2_SMALL - 1);

  // INPUT REGISTER
  logic in_valid_r;
  logic in_clear_r;
  logic in_large_r;
  fft_word_t in_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      in_clear_r <= 1'b0;
      in_large_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
      in_clear_r <= i_clear;
      in_large_r <= i_large;
    end
  end

  always_ff @(posedge i_clk) begin
    in_data_r <= i_data;
  end

  // STAGES
  logic [FFT_STAGES:0] stage_valid;
  logic [FFT_STAGES:0] stage_clear;
  logic [FFT_STAGES:0] stage_large;
  fft_word_t stage_data[FFT_STAGES+1];

  assign stage_valid[0] = in_valid_r;
  assign stage_clear[0] = in_clear_r;
  assign stage_large[0] = in_large_r;
  assign stage_data[0]  = in_data_r;

  // Stage 0 passes its samples through for 4,096 points, with the same
  // register depth, so the clear and the size travel with the samples.
  for (genvar stage = 0; stage < FFT_STAGES; stage++) begin : g_stage
    sgn_fft_stage #(
        .LOG2_L   (FFT_LOG2_MAX - 2 * stage),
        .BYPASS_EN(stage == 0)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[stage]),
        .i_clear(stage_clear[stage]),
        .i_large(stage_large[stage]),
        .i_data (stage_data[stage]),
        .o_valid(stage_valid[stage+1]),
        .o_clear(stage_clear[stage+1]),
        .o_large(stage_large[stage+1]),
        .o_data (stage_data[stage+1])
    );
  end

  // OUTPUT POSITION
  // Sample k after a clear (from 0) pushes out position (k + 1) mod N, and
  // the output is valid from k = N - 1 on.
  logic out_valid;
  logic [FFT_AW-1:0] out_pos_r;
  logic [FFT_AW-1:0] out_pos;
  logic [FFT_AW-1:0] out_last_pos;
  logic filled_r;
  logic filled;
  logic pos_zero;
  logic pos_last;

  assign out_valid = stage_valid[FFT_STAGES];
  assign out_pos = stage_clear[FFT_STAGES] ? FFT_AW'(1) : out_pos_r;
  assign filled = !stage_clear[FFT_STAGES] && filled_r;
  assign out_last_pos = stage_large[FFT_STAGES] ? LAST_POS_LARGE : LAST_POS_SMALL;
  assign pos_zero = out_pos == '0;
  assign pos_last = out_pos == out_last_pos;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_pos_r <= FFT_AW'(1);
      filled_r  <= 1'b0;
    end else if (out_valid) begin
      out_pos_r <= pos_last ? '0 : out_pos + FFT_AW'(1);
      filled_r  <= filled || pos_zero;
    end else begin
      out_pos_r <= out_pos;
      filled_r  <= filled;
    end
  end

  // OUTPUT REGISTER
  logic o_valid_r;
  logic o_first_r;
  logic o_last_r;
  fft_word_t o_data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
      o_first_r <= 1'b0;
      o_last_r  <= 1'b0;
    end else begin
      o_valid_r <= out_valid && (filled || pos_zero);
      o_first_r <= out_valid && pos_zero;
      o_last_r  <= out_valid && filled && pos_last;
    end
  end

  always_ff @(posedge i_clk) begin
    o_data_r <= stage_data[FFT_STAGES];
  end

  assign o_valid = o_valid_r;
  assign o_first = o_first_r;
  assign o_last  = o_last_r;
  assign o_data  = o_data_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Every sample between two clears must see the same i_large.
  logic size_seen_r;
  logic size_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      size_seen_r <= 1'b0;
    end else if (i_clear) begin
      size_seen_r <= i_valid;
    end else if (i_valid) begin
      size_seen_r <= 1'b1;
    end
    if (i_valid) begin
      size_r <= i_large;
    end
  end

  a_size_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !i_clear && size_seen_r |-> i_large == size_r)
  else $error("sgn_fft_r22 i_large changed without i_clear");

  // Samples counted at the output since the clear reached it, so the frame
  // flushed ahead of a clear is still counted against the old alignment.
  logic [FFT_AW:0] fill_count_r;
  logic [FFT_AW:0] fill_count;

  assign fill_count = stage_clear[FFT_STAGES] ? '0 : fill_count_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_count_r <= '0;
    end else if (out_valid && fill_count != '1) begin
      fill_count_r <= fill_count + 1'b1;
    end else begin
      fill_count_r <= fill_count;
    end
  end

  a_no_output_while_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && int'(fill_count) < int'(out_last_pos) |=> !o_valid)
  else $error("sgn_fft_r22 valid output before the pipeline is full");

  a_output_when_filled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      out_valid && int'(fill_count) >= int'(out_last_pos) |=> o_valid)
  else $error("sgn_fft_r22 no output from a full pipeline");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##(LATENCY-1) out_valid)
  else $error("sgn_fft_r22 sample not at the fixed latency");

  a_marks_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_first || o_last |-> o_valid)
  else $error("sgn_fft_r22 frame mark without a valid sample");
`endif

endmodule
