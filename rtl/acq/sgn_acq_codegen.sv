// Code replica at the resampled rate from the LFSR pair or the code RAM.
module sgn_acq_codegen
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic                    i_start,
    input  acq_code_t               i_code,
    output logic                    o_valid,
    output logic                    o_neg,
    input  logic                    i_ready,
    output logic                    o_cram_rd,
    output logic      [CODE_AW-1:0] o_cram_addr,
    input  logic                    i_cram_ready,
    input  logic                    i_cram_valid,
    input  logic      [CODE_DW-1:0] i_cram_data
);

  // SIZES
  localparam int BIT_W = $clog2(CODE_DW);
  localparam int WORD_IDX_W = LEN_W - BIT_W;
  localparam int BUF_DEPTH = 3;
  localparam int BUF_PTR_W = $clog2(BUF_DEPTH);
  localparam int BUF_CNT_W = $clog2(BUF_DEPTH + 1);

  localparam logic [BIT_W-1:0] LAST_BIT = '1;

  // FRACTION AND CHIP
  // The fraction is kept one step ahead with its carry, so a consumed sample
  // moves the chip from a register and not from the adder.
  logic run_r;
  logic take;
  logic chip_step;
  logic [RATE_W-1:0] frac_r;
  logic [RATE_W-1:0] frac_ahead_r;
  logic carry_ahead_r;
  logic [RATE_W:0] start_ahead;
  logic [RATE_W:0] next_ahead;
  logic [CHIP_W-1:0] chip_r;
  logic [CHIP_W-1:0] next_chip;
  logic period_end;

  assign take = o_valid && i_ready;
  assign chip_step = take && carry_ahead_r;
  assign start_ahead = {1'b0, i_code.rate >> 1} + {1'b0, i_code.rate};
  assign next_ahead = {1'b0, frac_ahead_r} + {1'b0, i_code.rate};
  assign period_end = (chip_r == CHIP_W'(i_code.len_m1));
  assign next_chip = period_end ? '0 : chip_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else if (i_start) begin
      run_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      frac_r        <= i_code.rate >> 1;
      frac_ahead_r  <= start_ahead[RATE_W-1:0];
      carry_ahead_r <= start_ahead[RATE_W];
      chip_r        <= '0;
    end else if (take) begin
      frac_r        <= frac_ahead_r;
      frac_ahead_r  <= next_ahead[RATE_W-1:0];
      carry_ahead_r <= next_ahead[RATE_W];
      if (carry_ahead_r) begin
        chip_r <= next_chip;
      end
    end
  end

  // LFSR PAIR
  // Both registers are loaded at chip 0 of every period, and a register with
  // its reload enabled again at its reload chip.
  logic [LFSR_W-1:0] mask1;
  logic [LFSR_W-1:0] mask2;
  logic [LFSR_W-1:0] lfsr1_r;
  logic [LFSR_W-1:0] lfsr2_r;
  logic reload1;
  logic reload2;
  logic [LFSR_W-1:0] lfsr1_nxt;
  logic [LFSR_W-1:0] lfsr2_nxt;
  logic lfsr_bit;

  assign mask1 = lfsr_stage_mask(i_code.lfsr1.stages_m1);
  assign mask2 = lfsr_stage_mask(i_code.lfsr2.stages_m1);
  assign reload1 = period_end || (i_code.lfsr1.reload_en && (next_chip == i_code.lfsr1.reload_idx));
  assign reload2 = period_end || (i_code.lfsr2.reload_en && (next_chip == i_code.lfsr2.reload_idx));
  assign lfsr1_nxt = lfsr_step(lfsr1_r, i_code.lfsr1.taps, mask1);
  assign lfsr2_nxt = lfsr_step(lfsr2_r, i_code.lfsr2.taps, mask2);
  assign lfsr_bit = lfsr1_r[i_code.lfsr1.stages_m1] ^ lfsr2_r[i_code.lfsr2.stages_m1];

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      lfsr1_r <= i_code.lfsr1.init & mask1;
      lfsr2_r <= i_code.lfsr2.init & mask2;
    end else if (chip_step) begin
      lfsr1_r <= reload1 ? (i_code.lfsr1.init & mask1) : lfsr1_nxt;
      lfsr2_r <= reload2 ? (i_code.lfsr2.init & mask2) : lfsr2_nxt;
    end
  end

  // MEMORY-CODE WORD BUFFER
  // Three words are held or in flight, from the word of the current chip on.
  // The last word of a period can hold a single chip, and the third entry
  // keeps the stream going over it. A start drops the buffer, and a word
  // returning in the start cycle belongs to the old code.
  logic mem_code;
  logic word_done;
  logic fetch;
  logic fetch_take;
  logic fill;
  logic in_flight_r;
  logic [BUF_CNT_W-1:0] buf_count_r;
  logic [BUF_CNT_W-1:0] buf_count_nxt;
  logic [BUF_PTR_W-1:0] buf_head_r;
  logic [BUF_PTR_W-1:0] buf_tail_r;
  logic [BUF_DEPTH-1:0][CODE_DW-1:0] buf_word_r;
  logic [WORD_IDX_W-1:0] fetch_idx_r;
  logic [WORD_IDX_W-1:0] last_word;
  logic [CODE_AW-1:0] fetch_addr_r;
  logic mem_bit;

  function automatic logic [BUF_PTR_W-1:0] next_slot(input logic [BUF_PTR_W-1:0] slot);
    return (int'(slot) == BUF_DEPTH - 1) ? '0 : slot + 1'b1;
  endfunction

  assign mem_code = (i_code.src == SRC_MEM);
  assign word_done = mem_code && chip_step && (period_end || (chip_r[BIT_W-1:0] == LAST_BIT));
  assign fetch = run_r && mem_code && !i_start &&
      ((int'(buf_count_r) + int'(in_flight_r)) < BUF_DEPTH);
  assign fetch_take = fetch && i_cram_ready;
  assign fill = i_cram_valid && !i_start;
  assign last_word = i_code.len_m1[LEN_W-1:BIT_W];

  always_comb begin
    buf_count_nxt = buf_count_r;
    if (fill && !word_done) begin
      buf_count_nxt = buf_count_r + 1'b1;
    end else if (word_done && !fill) begin
      buf_count_nxt = buf_count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= 1'b0;
      buf_count_r <= '0;
      buf_head_r  <= '0;
      buf_tail_r  <= '0;
    end else if (i_start) begin
      in_flight_r <= 1'b0;
      buf_count_r <= '0;
      buf_head_r  <= '0;
      buf_tail_r  <= '0;
    end else begin
      in_flight_r <= fetch_take;
      buf_count_r <= buf_count_nxt;
      if (word_done) begin
        buf_head_r <= next_slot(buf_head_r);
      end
      if (fill) begin
        buf_tail_r <= next_slot(buf_tail_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill) begin
      buf_word_r[buf_tail_r] <= i_cram_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      fetch_idx_r  <= '0;
      fetch_addr_r <= i_code.mem_base;
    end else if (fetch_take) begin
      if (fetch_idx_r == last_word) begin
        fetch_idx_r  <= '0;
        fetch_addr_r <= i_code.mem_base;
      end else begin
        fetch_idx_r  <= fetch_idx_r + 1'b1;
        fetch_addr_r <= fetch_addr_r + 1'b1;
      end
    end
  end

  assign o_cram_rd = fetch;
  assign o_cram_addr = fetch_addr_r;
  assign mem_bit = buf_word_r[buf_head_r][chip_r[BIT_W-1:0]];

  // REPLICA
  // The memory code waits for the word of the current chip. The FFT input is
  // gated by valid, so a late word only stretches the frame.
  logic chip_bit;

  assign chip_bit = mem_code ? mem_bit : lfsr_bit;
  assign o_valid = run_r && (!mem_code || (buf_count_r != '0));
  assign o_neg = chip_bit ^ (i_code.boc && frac_r[RATE_W-1]);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_fill_follows_fetch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cram_valid == in_flight_r)
  else $error("sgn_acq_codegen code RAM data without a request taken the cycle before");

  a_buffer_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (int'(buf_count_r) + int'(in_flight_r)) <= BUF_DEPTH)
  else $error("sgn_acq_codegen word buffer overfilled");

  a_word_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_done |-> buf_count_r != '0)
  else $error("sgn_acq_codegen chip left a word that was never fetched");
`endif

endmodule
