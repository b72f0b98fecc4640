// Carrier wipe-off, tap accumulators and dump records of the correlator engine.
module sgn_corr_accum
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic        [        ENG_W-1:0] i_eng_id,
    input  smp_bundle_t                     i_bundle,
    // Each stage reads only its own fields of the slot record.
    /* verilator lint_off UNUSEDSIGNAL */
    input  slot_t                           i_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [CH_PER_ENGINE-1:0] i_lost,
    input  logic        [     NUM_TAPS-1:0] i_rep_on,
    input  logic        [     NUM_TAPS-1:0] i_rep_neg,
    input  logic                            i_base_load,
    input  logic                            i_flags_load,
    input  logic        [        CTX_W-1:0] i_word,
    input  logic                            i_acc_take,
    output acc_pair_t                       o_base_acc,
    output acc_flags_t                      o_base_flags,
    output logic                            o_dump_valid,
    output logic        [       SLOT_W-1:0] o_dump_slot,
    output dump_t                           o_dump,
    output logic                            o_snap_valid,
    output logic        [   FLAG_CNT_W-1:0] o_snap_flag_cnt
);

  localparam int PROD_W = SMP_W + TRIG_W;
  localparam int WIPE_W = PROD_W + 1;

  function automatic logic [FLAG_CNT_W-1:0] sat_add(input logic [FLAG_CNT_W-1:0] count,
                                                    input logic [DROP_W:0] inc);
    logic [FLAG_CNT_W:0] sum;
    sum = {1'b0, count} + (FLAG_CNT_W + 1)'(inc);
    return sum[FLAG_CNT_W] ? '1 : sum[FLAG_CNT_W-1:0];
  endfunction

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [TAG_W-1:0]  tag;
    logic [IDX_W-1:0]  start_idx;
    logic              marker_valid;
    logic [OFF_W-1:0]  marker_off;
    logic [DROP_W-1:0] marker_cnt;
    logic [GAP_W-1:0]  marker_idx_cnt;
    logic              time_lost;
    logic              first;
    logic              late;
    logic              slewed;
  } acc_hdr_t;

  smp_bundle_t                  bundle2_r;
  // The sample and carrier fields were used two stages earlier.
  /* verilator lint_off UNUSEDSIGNAL */
  smp_bundle_t                  bundle3_r;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [    PROD_W-1:0] prod_ic_r;
  logic signed [    PROD_W-1:0] prod_qs_r;
  logic signed [    PROD_W-1:0] prod_qc_r;
  logic signed [    PROD_W-1:0] prod_is_r;
  logic signed [    WIPE_W-1:0] wipe_i_r;
  logic signed [    WIPE_W-1:0] wipe_q_r;
  acc_hdr_t                     hdr_r;

  acc_pair_t   [  NUM_TAPS-1:0] acc_r;
  acc_pair_t   [  NUM_TAPS-1:0] base_acc_r;
  acc_flags_t                   base_flags_r;
  acc_pair_t   [  NUM_TAPS-1:0] acc_base;
  acc_pair_t   [  NUM_TAPS-1:0] acc_term;
  acc_pair_t   [  NUM_TAPS-1:0] acc_nxt;
  logic        [FLAG_CNT_W-1:0] flag_cnt_r;
  logic                         fl_blank_r;
  logic                         fl_gap_r;
  logic                         fl_tl_r;
  logic        [FLAG_CNT_W-1:0] cnt_base;
  logic                         blank_base;
  logic                         gap_base;
  logic                         tl_base;
  logic                         blank_now;
  logic                         gap_now;
  logic                         tl_now;
  logic        [FLAG_CNT_W-1:0] cnt_pre;
  logic                         gap_pre;
  logic        [FLAG_CNT_W-1:0] cnt_nxt;
  logic                         blank_nxt;
  logic                         gap_nxt;
  logic                         tl_nxt;
  logic        [     IDX_W-1:0] dump_idx;

  // WIPE-OFF PRODUCTS
  always_ff @(posedge i_clk) begin
    prod_ic_r <= i_bundle.si * carr_cos(i_bundle.carr_idx);
    prod_qs_r <= i_bundle.sq * carr_sin(i_bundle.carr_idx);
    prod_qc_r <= i_bundle.sq * carr_cos(i_bundle.carr_idx);
    prod_is_r <= i_bundle.si * carr_sin(i_bundle.carr_idx);
    wipe_i_r  <= WIPE_W'(prod_ic_r) + WIPE_W'(prod_qs_r);
    wipe_q_r  <= WIPE_W'(prod_qc_r) - WIPE_W'(prod_is_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bundle2_r <= '0;
      bundle3_r <= '0;
    end else begin
      bundle2_r <= i_bundle;
      bundle3_r <= bundle2_r;
    end
  end

  // SLOT HEADER
  // Taken with the first sample one stage ahead, because the slot registers
  // already hold the next slot when the last sample gets here.
  always_ff @(posedge i_clk) begin
    if (bundle2_r.first) begin
      hdr_r <= '{
          slot: i_slot.slot,
          tag: i_slot.tag,
          start_idx: i_slot.start_idx,
          marker_valid: i_slot.marker_valid,
          marker_off: i_slot.marker_off,
          marker_cnt: i_slot.marker_cnt,
          marker_idx_cnt: i_slot.marker_idx_cnt,
          time_lost: i_slot.time_lost,
          first: i_slot.first,
          late: i_slot.late,
          slewed: i_slot.ofs_now
      };
    end
  end

  // BASE REGISTERS
  // The base registers hold the stored accumulators of the slot in
  // read-ahead. Its first sample swaps them with the running ones, so they
  // then hold the previous slot's final values until its write-back. Words
  // leave at tap 0 and arrive at the last tap, so both moves shift by one.
  // Only the accumulator pair and the flags are taken from their words.
  /* verilator lint_off UNUSEDSIGNAL */
  ctx_acc_t   word_acc;
  ctx_flags_t word_flags;
  /* verilator lint_on UNUSEDSIGNAL */

  assign word_acc   = ctx_acc_t'(i_word);
  assign word_flags = ctx_flags_t'(i_word);

  always_ff @(posedge i_clk) begin
    if (bundle3_r.first) begin
      base_acc_r <= acc_r;
    end else if (i_base_load || i_acc_take) begin
      base_acc_r <= {word_acc.acc, base_acc_r[NUM_TAPS-1:1]};
    end
    if (bundle3_r.first) begin
      base_flags_r <= '{
          blank: fl_blank_r,
          gap: fl_gap_r,
          time_lost: fl_tl_r,
          count: flag_cnt_r
      };
    end else if (i_flags_load) begin
      base_flags_r <= word_flags.flags;
    end
  end

  assign o_base_acc   = base_acc_r[0];
  assign o_base_flags = base_flags_r;

  // TAP TERMS
  for (genvar tap = 0; tap < NUM_TAPS; tap++) begin : g_tap
    always_comb begin
      acc_term[tap].i = '0;
      acc_term[tap].q = '0;
      if (i_rep_on[tap]) begin
        acc_term[tap].i = i_rep_neg[tap] ? -ACC_W'(wipe_i_r) : ACC_W'(wipe_i_r);
        acc_term[tap].q = i_rep_neg[tap] ? -ACC_W'(wipe_q_r) : ACC_W'(wipe_q_r);
      end
    end
  end

  // ACCUMULATE
  assign acc_base = bundle3_r.first ? base_acc_r : acc_r;

  always_comb begin
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      if (!bundle3_r.run) begin
        acc_nxt[tap] = acc_base[tap];
      end else if (bundle3_r.dump) begin
        acc_nxt[tap] = acc_term[tap];
      end else begin
        acc_nxt[tap].i = acc_base[tap].i + acc_term[tap].i;
        acc_nxt[tap].q = acc_base[tap].q + acc_term[tap].q;
      end
    end
  end

  // FLAGS AND FLAGGED COUNT
  assign cnt_base   = bundle3_r.first ? base_flags_r.count : flag_cnt_r;
  assign blank_base = bundle3_r.first ? base_flags_r.blank : fl_blank_r;
  assign gap_base   = bundle3_r.first ? base_flags_r.gap : fl_gap_r;
  assign tl_base    = bundle3_r.first ? base_flags_r.time_lost : fl_tl_r;
  assign blank_now  = bundle3_r.run && bundle3_r.blank;
  assign gap_now    = bundle3_r.marker && !hdr_r.time_lost;
  assign tl_now     = bundle3_r.marker && hdr_r.time_lost;

  // Gap periods belong to the epoch of the sample before the marker, so they
  // are counted ahead of a dump at the marker.
  assign cnt_pre    = sat_add(cnt_base, gap_now ? (DROP_W + 1)'(hdr_r.marker_cnt) : '0);
  assign gap_pre    = gap_base || gap_now;

  always_comb begin
    cnt_nxt   = cnt_base;
    blank_nxt = blank_base;
    gap_nxt   = gap_base;
    tl_nxt    = tl_base;
    if (bundle3_r.run && bundle3_r.dump) begin
      cnt_nxt   = FLAG_CNT_W'(blank_now);
      blank_nxt = blank_now;
      gap_nxt   = 1'b0;
      tl_nxt    = tl_now;
    end else if (bundle3_r.run) begin
      cnt_nxt   = sat_add(cnt_pre, (DROP_W + 1)'(blank_now));
      blank_nxt = blank_base || blank_now;
      gap_nxt   = gap_pre;
      tl_nxt    = tl_base || tl_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (bundle3_r.valid) begin
      acc_r      <= acc_nxt;
      flag_cnt_r <= cnt_nxt;
      fl_blank_r <= blank_nxt;
      fl_gap_r   <= gap_nxt;
      fl_tl_r    <= tl_nxt;
    end
  end

  // DUMP RECORD
  assign dump_idx = hdr_r.start_idx + IDX_W'(bundle3_r.off) +
      ((hdr_r.marker_valid && (bundle3_r.off >= hdr_r.marker_off)) ?
      IDX_W'(hdr_r.marker_idx_cnt) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_snap_valid <= 1'b0;
    end else begin
      o_snap_valid <= bundle3_r.snap;
    end
  end

  // The record goes to the dump FIFO in the cycle of the dump sample.
  assign o_dump_valid = bundle3_r.run && bundle3_r.dump;
  assign o_dump_slot  = hdr_r.slot;

  always_comb begin
    o_dump = '{
        ch: CH_W'(i_eng_id) * CH_W'(CH_PER_ENGINE) + CH_W'(hdr_r.slot),
        tag: hdr_r.tag,
        epoch: bundle3_r.epoch_prev,
        idx: dump_idx,
        flag_cnt: cnt_pre,
        flags: '{
            dump_lost: i_lost[hdr_r.slot],
            first: hdr_r.first,
            slewed: hdr_r.slewed,
            time_lost: tl_base,
            gap: gap_pre,
            blank: blank_base,
            late: hdr_r.late
        },
        acc: acc_base
    };
  end

  always_ff @(posedge i_clk) begin
    // The snapshot holds the count before the measurement sample, like the
    // phases, so a dump at that sample reads the new epoch's empty count.
    if (bundle3_r.snap) begin
      o_snap_flag_cnt <= (bundle3_r.run && bundle3_r.dump) ? '0 : cnt_pre;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_dump_needs_run;
    @(posedge i_clk) disable iff (!i_rst_n) bundle3_r.dump |-> bundle3_r.run;
  endproperty
  property p_first_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) bundle3_r.first |-> bundle3_r.off == '0;
  endproperty
  property p_base_load_outside_swap;
    @(posedge i_clk) disable iff (!i_rst_n)
        i_base_load || i_flags_load || i_acc_take |-> !bundle3_r.first;
  endproperty
  a_dump_needs_run :
  assert property (p_dump_needs_run);
  a_first_in_order :
  assert property (p_first_in_order);
  a_base_load_outside_swap :
  assert property (p_base_load_outside_swap)
  else $error("sgn_corr_accum base load in the cycle of a slot's first sample");
`endif

endmodule
