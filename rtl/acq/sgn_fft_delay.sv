// Valid-gated feedback delay line of one FFT butterfly.
module sgn_fft_delay
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
#(
    parameter  int DEPTH  = 8192,                            // samples
    parameter  int WORD_W = 34,                              // bits of a sample
    localparam int POS_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_valid,
    input  logic [ POS_W-1:0] i_pos,    // sample position modulo DEPTH
    input  logic [WORD_W-1:0] i_data,
    output logic [WORD_W-1:0] o_data    // sample written DEPTH valid samples ago
);

  if (DEPTH * WORD_W > RAM_FLOP_MAX_BITS) begin : g_ram
    // PAIRED RAM
    // Word a holds the samples at positions 2a and 2a + 1. The even sample
    // reads the word of the next pair and the odd sample writes the pair
    // before its own, so the one port serves a sample every cycle. Both
    // accesses are keyed to valid samples, and the read word is held in
    // registers until its two samples have passed, so bubbles of any length
    // are allowed.
    localparam int AW = POS_W - 1;

    logic odd;
    logic [AW-1:0] pair;
    logic ram_en;
    logic [AW-1:0] ram_addr;
    logic [2*WORD_W-1:0] ram_rdata;
    logic read_r;
    logic [2*WORD_W-1:0] next_r;  // pair of the next even sample
    logic [WORD_W-1:0] odd_r;
    logic [WORD_W-1:0] even_r;
    logic [2*WORD_W-1:0] pair_r;  // last complete pair to write

    assign odd = i_pos[0];
    assign pair = i_pos[POS_W-1:1];
    assign ram_en = i_valid;
    assign ram_addr = odd ? pair - AW'(1) : pair + AW'(1);

    sgn_ram_sp #(
        .DEPTH(DEPTH / 2),
        .WIDTH(2 * WORD_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_en),
        .i_we   (odd),
        .i_addr (ram_addr),
        .i_wdata(pair_r),
        .o_rdata(ram_rdata)
    );

    // READ SIDE
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        read_r <= 1'b0;
      end else begin
        read_r <= i_valid && !odd;
      end
    end

    always_ff @(posedge i_clk) begin
      if (read_r) begin
        next_r <= ram_rdata;
      end
      if (i_valid && !odd) begin
        odd_r <= next_r[2*WORD_W-1:WORD_W];
      end
    end

    assign o_data = odd ? odd_r : next_r[WORD_W-1:0];

    // WRITE SIDE
    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        if (odd) begin
          pair_r <= {i_data, even_r};
        end else begin
          even_r <= i_data;
        end
      end
    end

  end else begin : g_flops
    // SHIFT REGISTER
    logic [WORD_W-1:0] line_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_valid) begin
        line_r[0] <= i_data;
        for (int tap = 1; tap < DEPTH; tap++) begin
          line_r[tap] <= line_r[tap-1];
        end
      end
    end

    assign o_data = line_r[DEPTH-1];

    // The shift register needs neither the position nor a reset.
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_inputs;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_inputs = ^{i_pos, i_rst_n};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // An odd sample completes the pair of the even sample just before it, so
  // the position may only restart at an even sample.
  if (DEPTH * WORD_W > RAM_FLOP_MAX_BITS) begin : g_pair_check
    logic seen_r;
    logic [POS_W-1:0] last_pos_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        seen_r <= 1'b0;
      end else if (i_valid) begin
        seen_r <= 1'b1;
      end
      if (i_valid) begin
        last_pos_r <= i_pos;
      end
    end

    a_pairs_in_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_pos[0] |-> seen_r && (i_pos == last_pos_r + POS_W'(1)))
    else $error("sgn_fft_delay odd sample %0d does not follow its even sample", i_pos);
  end
`endif

endmodule
