// Sample conditioning: pulse blanking, DC removal, AGC statistics and gap tagging.
module sgn_sample_cond
  import sgn_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_valid,
    input  fe_entry_t                i_entry,
    output logic                     o_ready,
    input  fe_cfg_t                  i_cfg,
    output logic                     o_valid,
    output cond_word_t               o_word,
    output logic                     o_stall,
    output agc_stats_t               o_agc,
    output logic       [AXIL_DW-1:0] o_agc_seq,
    output logic                     o_agc_done
);

  // SIZES
  localparam int NUM_BANDS = 2;
  localparam int NUM_COMPS = 2;
  localparam int L1_IDX = 0;
  localparam int L5_IDX = 1;
  localparam int I_IDX = 0;
  localparam int Q_IDX = 1;
  localparam int MEAN_W = FE_W + DC_FRAC_W;
  localparam int SHIFT_W = 4;
  localparam int RUN_W = $clog2(BLANK_DELAY + 1);
  localparam int HOLD_W = 8;
  localparam int STALL_W = 16;
  localparam int AGC_W = 32;
  localparam int SEQ_W = AXIL_DW;
  localparam int AGC_LOG2_W = 5;
  localparam int AGC_LOG2_MIN = 4;
  localparam int AGC_LOG2_MAX = 24;
  localparam int WIN_W = AGC_LOG2_MAX;
  localparam int BIN_W = $clog2(AGC_BINS);
  localparam int BIN_INC_W = 2;  // I and Q may fall in the same bin
  localparam int POWER_W = 2 * FE_W;  // I*I + Q*Q is at most 128

  localparam logic signed [FE_W-1:0] FE_MAX = {1'b0, {(FE_W - 1) {1'b1}}};
  localparam logic signed [FE_W-1:0] FE_MIN = {1'b1, {(FE_W - 1) {1'b0}}};
  localparam logic [DROP_W-1:0] DROP_MAX = '1;
  localparam logic [RUN_W-1:0] RUN_MAX = RUN_W'(BLANK_DELAY);
  localparam logic signed [MEAN_W-1:0] MEAN_MAX = MEAN_W'(FE_MAX) <<< DC_FRAC_W;
  localparam logic signed [MEAN_W-1:0] MEAN_MIN = MEAN_W'(FE_MIN) <<< DC_FRAC_W;

  // LOCAL TYPES
  typedef struct packed {
    logic restart;
    logic stall;
    logic [DROP_W-1:0] drop_cnt;
  } gap_tag_t;

  typedef struct packed {
    fe_sample_t smp;
    gap_tag_t   tag;
  } line_data_t;

  typedef struct packed {
    logic [AGC_BINS-1:0][BIN_INC_W-1:0] bin_inc;
    logic sat;
    logic blank;
    logic [POWER_W-1:0] power;
  } agc_inc_t;

  function automatic logic signed [FE_W-1:0] component(fe_sample_t smp, int band, int comp);
    if (band == L1_IDX) begin
      return (comp == I_IDX) ? smp.l1_i : smp.l1_q;
    end
    return (comp == I_IDX) ? smp.l5_i : smp.l5_q;
  endfunction

  function automatic logic is_saturated(logic signed [FE_W-1:0] value);
    return (value == FE_MAX) || (value == FE_MIN);
  endfunction

  function automatic logic [BIN_W-1:0] magnitude_bin(logic signed [FE_W-1:0] value);
    logic [FE_W-1:0] magnitude;
    magnitude = value[FE_W-1] ? -value : value;  // -8 gives 4'b1000, read as 8
    if (magnitude >= FE_W'(6)) begin
      return BIN_W'(AGC_BINS - 1);
    end
    return magnitude[BIN_W:1];
  endfunction

  function automatic logic [POWER_W-1:0] square(logic signed [FE_W-1:0] value);
    logic signed [POWER_W-1:0] product;
    product = value * value;
    return product;
  endfunction

  // CONFIGURATION
  // Registered once here, after clamping, to keep the register block off the
  // wide enables below.
  logic [NUM_BANDS-1:0] dc_en_r;
  logic [NUM_BANDS-1:0][SHIFT_W-1:0] dc_shift_r;
  logic [NUM_BANDS-1:0] blank_en_r;
  logic [RUN_W-1:0] blank_len_r;
  logic [HOLD_W-1:0] blank_hold_r;
  logic [AGC_LOG2_W-1:0] agc_log2_r;
  logic [STALL_W-1:0] stall_limit_r;
  logic [RUN_W-1:0] blank_len;
  logic [AGC_LOG2_W-1:0] agc_log2;

  always_comb begin
    blank_len = i_cfg.blank_r;
    if (i_cfg.blank_r == '0) begin
      blank_len = RUN_W'(1);
    end else if (i_cfg.blank_r > RUN_MAX) begin
      blank_len = RUN_MAX;
    end
  end

  always_comb begin
    agc_log2 = i_cfg.agc_log2;
    if (i_cfg.agc_log2 < AGC_LOG2_W'(AGC_LOG2_MIN)) begin
      agc_log2 = AGC_LOG2_W'(AGC_LOG2_MIN);
    end else if (i_cfg.agc_log2 > AGC_LOG2_W'(AGC_LOG2_MAX)) begin
      agc_log2 = AGC_LOG2_W'(AGC_LOG2_MAX);
    end
  end

  always_ff @(posedge i_clk) begin
    dc_en_r[L1_IDX] <= i_cfg.dc_en_l1;
    dc_en_r[L5_IDX] <= i_cfg.dc_en_l5;
    dc_shift_r[L1_IDX] <= (i_cfg.dc_k_l1 == '0) ? SHIFT_W'(1) : i_cfg.dc_k_l1;
    dc_shift_r[L5_IDX] <= (i_cfg.dc_k_l5 == '0) ? SHIFT_W'(1) : i_cfg.dc_k_l5;
    blank_en_r[L1_IDX] <= i_cfg.blank_en_l1;
    blank_en_r[L5_IDX] <= i_cfg.blank_en_l5;
    blank_len_r <= blank_len;
    blank_hold_r <= i_cfg.blank_h;
    agc_log2_r <= agc_log2;
    stall_limit_r <= i_cfg.stall_limit;
  end

  // INPUT AND GAP TAG
  logic take;
  logic first_r;
  logic in_valid_r;
  fe_sample_t in_smp_r;
  gap_tag_t in_tag_r;
  gap_tag_t take_tag;
  logic stall_pending_r;

  assign o_ready = i_rst_n;
  assign take = i_valid && o_ready;

  // The first entry after a reset starts the sample index, so it carries no gap.
  always_comb begin
    take_tag = '0;
    if (!first_r) begin
      take_tag.restart  = i_entry.restart;
      take_tag.stall    = stall_pending_r;
      take_tag.drop_cnt = i_entry.drop_cnt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
      first_r    <= 1'b1;
    end else begin
      in_valid_r <= take;
      if (take) begin
        first_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      in_smp_r <= i_entry.smp;
      in_tag_r <= take_tag;
    end
  end

  // STALL WATCHDOG
  logic [STALL_W-1:0] idle_r;
  logic stall_armed;
  logic stall_fired_r;
  logic stall_hit;
  logic stall_r;

  // Armed from the first entry after reset. A limit of zero turns it off.
  assign stall_armed = !first_r && (stall_limit_r != '0) && !stall_fired_r;
  assign stall_hit   = stall_armed && !take && (idle_r + 1'b1 >= stall_limit_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r          <= '0;
      stall_fired_r   <= 1'b0;
      stall_pending_r <= 1'b0;
      stall_r         <= 1'b0;
    end else begin
      stall_r <= stall_hit;
      if (take) begin
        idle_r          <= '0;
        stall_fired_r   <= 1'b0;
        stall_pending_r <= 1'b0;
      end else if (stall_hit) begin
        stall_fired_r   <= 1'b1;
        stall_pending_r <= 1'b1;
      end else if (stall_armed) begin
        idle_r <= idle_r + 1'b1;
      end
    end
  end

  assign o_stall = stall_r;

  // SATURATION RUNS
  logic [NUM_BANDS-1:0] in_sat;
  logic [NUM_BANDS-1:0][RUN_W-1:0] run_r;
  logic [NUM_BANDS-1:0][RUN_W-1:0] run_nxt;
  logic [NUM_BANDS-1:0][HOLD_W-1:0] hold_r;
  logic [NUM_BANDS-1:0][HOLD_W-1:0] hold_nxt;
  logic [NUM_BANDS-1:0] mark;
  logic [NUM_BANDS-1:0] hold_blank;

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_run
    assign in_sat[band] = is_saturated(
        component(in_smp_r, band, I_IDX)
    ) || is_saturated(
        component(in_smp_r, band, Q_IDX)
    );

    always_comb begin
      run_nxt[band] = '0;
      if (in_sat[band]) begin
        run_nxt[band] = (run_r[band] == RUN_MAX) ? RUN_MAX : run_r[band] + 1'b1;
      end
    end

    // A qualifying run marks its last blank_len samples, all still in the line.
    assign mark[band] = blank_en_r[band] && in_sat[band] && (run_nxt[band] >= blank_len_r);
    assign hold_blank[band] = blank_en_r[band] && (hold_r[band] != '0);

    always_comb begin
      hold_nxt[band] = '0;
      if (mark[band]) begin
        hold_nxt[band] = blank_hold_r;
      end else if (hold_r[band] != '0) begin
        hold_nxt[band] = hold_r[band] - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        run_r[band]  <= '0;
        hold_r[band] <= '0;
      end else if (in_valid_r) begin
        run_r[band]  <= run_nxt[band];
        hold_r[band] <= hold_nxt[band];
      end
    end
  end

  // DELAY LINE
  // A sample leaves when the sixteenth sample after it arrives. When the input
  // stops, the last sixteen samples wait here for the input to resume, and a
  // reset discards them.
  logic [BLANK_DELAY-1:0] line_valid_r;
  line_data_t line_data_r[BLANK_DELAY];
  logic [BLANK_DELAY-1:0][NUM_BANDS-1:0] line_blank_r;
  logic depart;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      line_valid_r <= '0;
    end else if (in_valid_r) begin
      line_valid_r <= {line_valid_r[BLANK_DELAY-2:0], 1'b1};
    end
  end

  always_ff @(posedge i_clk) begin
    if (in_valid_r) begin
      line_data_r[0].smp <= in_smp_r;
      line_data_r[0].tag <= in_tag_r;
      line_blank_r[0]    <= mark | hold_blank;
      for (int stage = 1; stage < BLANK_DELAY; stage++) begin
        line_data_r[stage] <= line_data_r[stage-1];
        for (int band = 0; band < NUM_BANDS; band++) begin
          line_blank_r[stage][band] <= line_blank_r[stage-1][band] ||
              (mark[band] && (stage < int'(blank_len_r)));
        end
      end
    end
  end

  assign depart = in_valid_r && line_valid_r[BLANK_DELAY-1];

  // DEPARTURE
  logic dep_valid_r;
  line_data_t dep_data_r;
  logic [NUM_BANDS-1:0] dep_blank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dep_valid_r <= 1'b0;
    end else begin
      dep_valid_r <= depart;
    end
  end

  always_ff @(posedge i_clk) begin
    if (depart) begin
      dep_data_r  <= line_data_r[BLANK_DELAY-1];
      dep_blank_r <= line_blank_r[BLANK_DELAY-1];
    end
  end

  // DC REMOVAL
  logic signed [MEAN_W-1:0] mean_r[NUM_BANDS][NUM_COMPS];
  logic signed [ SMP_W-1:0] dc_out[NUM_BANDS][NUM_COMPS];

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_dc_band
    for (genvar comp = 0; comp < NUM_COMPS; comp++) begin : g_dc_comp
      logic signed [FE_W-1:0] raw;
      logic signed [SMP_W-1:0] mean_round;
      logic signed [MEAN_W-1:0] x_term;
      logic signed [MEAN_W-1:0] mean_term;
      logic [MEAN_W-1:0] low_mask;
      logic low_zero;
      logic [MEAN_W-1:0] csa_sum;
      logic [MEAN_W-1:0] csa_carry;
      logic signed [MEAN_W-1:0] mean_nxt;
      logic mean_update;

      assign raw = component(dep_data_r.smp, band, comp);
      assign mean_round = SMP_W'(mean_r[band][comp] >>> DC_FRAC_W) +
          SMP_W'(mean_r[band][comp][DC_FRAC_W-1]);

      always_comb begin
        dc_out[band][comp] = SMP_W'(raw);
        if (dep_blank_r[band]) begin
          dc_out[band][comp] = '0;
        end else if (dc_en_r[band]) begin
          dc_out[band][comp] = SMP_W'(raw) - mean_round;
        end
      end

      // m + ((x << 16) - m) >>> k is rewritten as m + (x << (16 - k)) + floor(-m / 2^k),
      // exact because k < 16, with floor(-m / 2^k) = ~(m >>> k) + (low k bits of m
      // all zero). A carry-save stage then leaves one carry chain in the loop.
      assign x_term = $signed({raw, {DC_FRAC_W{1'b0}}}) >>> dc_shift_r[band];
      assign mean_term = ~(mean_r[band][comp] >>> dc_shift_r[band]);
      assign low_mask = ~({MEAN_W{1'b1}} << dc_shift_r[band]);
      assign low_zero = (mean_r[band][comp] & low_mask) == '0;
      assign csa_sum = mean_r[band][comp] ^ x_term ^ mean_term;
      assign csa_carry = {
        (mean_r[band][comp][MEAN_W-2:0] & x_term[MEAN_W-2:0]) |
            (mean_r[band][comp][MEAN_W-2:0] & mean_term[MEAN_W-2:0]) |
            (x_term[MEAN_W-2:0] & mean_term[MEAN_W-2:0]),
        low_zero
      };
      assign mean_nxt = csa_sum + csa_carry;
      assign mean_update = dep_valid_r && dc_en_r[band] && !dep_blank_r[band];

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          mean_r[band][comp] <= '0;
        end else if (mean_update) begin
          mean_r[band][comp] <= mean_nxt;
        end
      end
    end
  end

  // OUTPUT WORD
  cond_word_t word_nxt;
  logic o_valid_r;
  cond_word_t o_word_r;

  always_comb begin
    word_nxt = '0;
    word_nxt.smp.l1.i = dc_out[L1_IDX][I_IDX];
    word_nxt.smp.l1.q = dc_out[L1_IDX][Q_IDX];
    word_nxt.smp.l1.blank = dep_blank_r[L1_IDX];
    word_nxt.smp.l5.i = dc_out[L5_IDX][I_IDX];
    word_nxt.smp.l5.q = dc_out[L5_IDX][Q_IDX];
    word_nxt.smp.l5.blank = dep_blank_r[L5_IDX];

    // Restart outranks a saturated count, which outranks a stall.
    word_nxt.gap.cause = TL_NONE;
    if (dep_data_r.tag.restart) begin
      word_nxt.gap.cause = TL_RESTART;
    end else if (dep_data_r.tag.drop_cnt == DROP_MAX) begin
      word_nxt.gap.cause = TL_SATURATED;
    end else if (dep_data_r.tag.stall) begin
      word_nxt.gap.cause = TL_STALL;
    end
    word_nxt.gap.time_lost = (word_nxt.gap.cause != TL_NONE);
    word_nxt.gap.gap = word_nxt.gap.time_lost || (dep_data_r.tag.drop_cnt != '0);
    word_nxt.gap.cnt = GAP_W'(dep_data_r.tag.drop_cnt);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_valid_r <= 1'b0;
    end else begin
      o_valid_r <= dep_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dep_valid_r) begin
      o_word_r <= word_nxt;
    end
  end

  assign o_valid = o_valid_r;
  assign o_word  = o_word_r;

  // AGC INCREMENTS
  // Samples are counted as they leave the delay line, when their blank flag is
  // final, so every count of a window covers the same 2^W arrived samples.
  logic agc_valid_r;
  agc_inc_t agc_inc_r[NUM_BANDS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      agc_valid_r <= 1'b0;
    end else begin
      agc_valid_r <= dep_valid_r;
    end
  end

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_agc_inc
    logic signed [FE_W-1:0] raw_i;
    logic signed [FE_W-1:0] raw_q;
    logic [BIN_W-1:0] bin_i;
    logic [BIN_W-1:0] bin_q;
    agc_inc_t inc;

    assign raw_i = component(dep_data_r.smp, band, I_IDX);
    assign raw_q = component(dep_data_r.smp, band, Q_IDX);
    assign bin_i = magnitude_bin(raw_i);
    assign bin_q = magnitude_bin(raw_q);

    always_comb begin
      for (int bin = 0; bin < AGC_BINS; bin++) begin
        inc.bin_inc[bin] = BIN_INC_W'(bin_i == BIN_W'(bin)) + BIN_INC_W'(bin_q == BIN_W'(bin));
      end
      inc.sat   = is_saturated(raw_i) || is_saturated(raw_q);
      inc.blank = dep_blank_r[band];
      inc.power = square(raw_i) + square(raw_q);
    end

    always_ff @(posedge i_clk) begin
      if (dep_valid_r) begin
        agc_inc_r[band] <= inc;
      end
    end
  end

  // AGC WINDOW
  logic [AGC_LOG2_W-1:0] win_log2_r;
  logic window_restart;
  logic [WIN_W-1:0] win_cnt_r;
  logic [WIN_W-1:0] win_last;
  logic win_close;
  agc_band_t acc_r[NUM_BANDS];
  agc_band_t acc_nxt[NUM_BANDS];
  agc_band_t bank_r[NUM_BANDS];
  logic [SEQ_W-1:0] agc_seq_r;
  logic agc_done_r;

  assign window_restart = (agc_log2_r != win_log2_r);
  assign win_last = WIN_W'((32'd1 << win_log2_r) - 32'd1);
  assign win_close = agc_valid_r && (win_cnt_r == win_last);

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_agc_acc
    always_comb begin
      for (int bin = 0; bin < AGC_BINS; bin++) begin
        acc_nxt[band].bin_cnt[bin] = acc_r[band].bin_cnt[bin] +
            AGC_W'(agc_inc_r[band].bin_inc[bin]);
      end
      acc_nxt[band].sat   = acc_r[band].sat + AGC_W'(agc_inc_r[band].sat);
      acc_nxt[band].blank = acc_r[band].blank + AGC_W'(agc_inc_r[band].blank);
      acc_nxt[band].power = acc_r[band].power + AGC_W'(agc_inc_r[band].power);
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        acc_r[band]  <= '0;
        bank_r[band] <= '0;
      end else if (window_restart) begin
        acc_r[band] <= '0;
      end else if (win_close) begin
        acc_r[band]  <= '0;
        bank_r[band] <= acc_nxt[band];
      end else if (agc_valid_r) begin
        acc_r[band] <= acc_nxt[band];
      end
    end
  end

  // A window restart drops the sample being counted in that cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      win_log2_r <= AGC_LOG2_W'(AGC_LOG2_MIN);
      win_cnt_r  <= '0;
      agc_seq_r  <= '0;
      agc_done_r <= 1'b0;
    end else begin
      win_log2_r <= agc_log2_r;
      agc_done_r <= 1'b0;
      if (window_restart) begin
        win_cnt_r <= '0;
      end else if (win_close) begin
        win_cnt_r  <= '0;
        agc_seq_r  <= agc_seq_r + 1'b1;
        agc_done_r <= 1'b1;
      end else if (agc_valid_r) begin
        win_cnt_r <= win_cnt_r + 1'b1;
      end
    end
  end

  assign o_agc.l1   = bank_r[L1_IDX];
  assign o_agc.l5   = bank_r[L5_IDX];
  assign o_agc_seq  = agc_seq_r;
  assign o_agc_done = agc_done_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_ready;
  endproperty
  property p_line_fill;
    @(posedge i_clk) disable iff (!i_rst_n) (line_valid_r & (line_valid_r + 1'b1)) == '0;
  endproperty
  property p_output_follows_departure;
    @(posedge i_clk) disable iff (!i_rst_n) depart |-> ##2 o_valid;
  endproperty
  property p_output_needs_arrival;
    @(posedge i_clk) disable iff (!i_rst_n) o_valid |-> $past(
        in_valid_r, 2
    );
  endproperty
  property p_output_range;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> o_word.smp.l1.i != SMP_W'(-16) && o_word.smp.l1.q != SMP_W'(-16) &&
        o_word.smp.l5.i != SMP_W'(-16) && o_word.smp.l5.q != SMP_W'(-16);
  endproperty
  property p_blank_is_zero;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_valid |-> (!o_word.smp.l1.blank || (o_word.smp.l1.i == '0 && o_word.smp.l1.q == '0)) &&
        (!o_word.smp.l5.blank || (o_word.smp.l5.i == '0 && o_word.smp.l5.q == '0));
  endproperty
  property p_time_lost_has_cause;
    @(posedge i_clk) disable iff (!i_rst_n)
        o_valid && o_word.gap.time_lost |-> o_word.gap.gap && o_word.gap.cause != TL_NONE;
  endproperty
  property p_stall_pulse;
    @(posedge i_clk) disable iff (!i_rst_n) o_stall |=> !o_stall;
  endproperty
  property p_agc_seq_step;
    @(posedge i_clk) disable iff (!i_rst_n) o_agc_done && $past(i_rst_n) |-> o_agc_seq == $past(
        o_agc_seq
    ) + 1'b1;
  endproperty
  property p_agc_seq_hold;
    @(posedge i_clk) disable iff (!i_rst_n) !o_agc_done && $past(i_rst_n) |-> $stable(
        o_agc_seq
    );
  endproperty
  property p_window_bound;
    @(posedge i_clk) disable iff (!i_rst_n) win_cnt_r <= win_last || window_restart;
  endproperty

  a_ready_in_reset :
  assert property (p_ready_in_reset)
  else $error("sgn_sample_cond ready in reset");
  a_line_fill :
  assert property (p_line_fill)
  else $error("sgn_sample_cond delay line valid bits not contiguous");
  a_output_follows_departure :
  assert property (p_output_follows_departure)
  else $error("sgn_sample_cond departed sample not output");
  a_output_needs_arrival :
  assert property (p_output_needs_arrival)
  else $error("sgn_sample_cond output without an arrival");
  a_output_range :
  assert property (p_output_range)
  else $error("sgn_sample_cond output out of range");
  a_blank_is_zero :
  assert property (p_blank_is_zero)
  else $error("sgn_sample_cond blanked sample not zero");
  a_time_lost_has_cause :
  assert property (p_time_lost_has_cause)
  else $error("sgn_sample_cond time-lost gap without a cause");
  a_stall_pulse :
  assert property (p_stall_pulse)
  else $error("sgn_sample_cond stall longer than one cycle");
  a_agc_seq_step :
  assert property (p_agc_seq_step)
  else $error("sgn_sample_cond AGC sequence did not step");
  a_agc_seq_hold :
  assert property (p_agc_seq_hold)
  else $error("sgn_sample_cond AGC sequence moved without a window");
  a_window_bound :
  assert property (p_window_bound)
  else $error("sgn_sample_cond AGC window overran");

  for (genvar band = 0; band < NUM_BANDS; band++) begin : g_assert_band
    property p_run_bound;
      @(posedge i_clk) disable iff (!i_rst_n) run_r[band] <= RUN_MAX;
    endproperty
    a_run_bound :
    assert property (p_run_bound)
    else $error("sgn_sample_cond run length overran");

    for (genvar comp = 0; comp < NUM_COMPS; comp++) begin : g_comp
      property p_mean_range;
        @(posedge i_clk) disable iff (!i_rst_n)
            mean_r[band][comp] >= MEAN_MIN && mean_r[band][comp] <= MEAN_MAX;
      endproperty
      a_mean_range :
      assert property (p_mean_range)
      else $error("sgn_sample_cond mean out of range");
    end
  end
`endif

endmodule
