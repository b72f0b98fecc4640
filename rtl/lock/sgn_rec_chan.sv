// Per-channel recovery settings, lock-profile slews and partner readiness.
module sgn_rec_chan
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMANDS
    input logic                     i_lock_we,
    input logic       [   CH_W-1:0] i_lock_ch,
    // The detector settings of LOCK belong to the lock monitor alone.
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_cfg_t                i_lock_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     i_prof_we,
    input logic       [LPROF_W-1:0] i_prof_idx,
    // Only the re-center slew of a lock profile is kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_prof_t               i_prof,
    /* verilator lint_on UNUSEDSIGNAL */

    // CHANNEL STATE
    input chan_gen_t   [NUM_CHANNELS-1:0] i_ch_state,
    // The tag and the code-lock flag of each entry are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input lock_entry_t [NUM_CHANNELS-1:0] i_lock,
    /* verilator lint_on UNUSEDSIGNAL */

    // SETTINGS
    output logic [     NUM_CHANNELS-1:0]                    o_rec_en,
    output logic [     NUM_CHANNELS-1:0]                    o_tmpl_sel,
    output logic [     NUM_CHANNELS-1:0][      LPROF_W-1:0] o_profile,
    output logic [     NUM_CHANNELS-1:0]                    o_partner_valid,
    output logic [     NUM_CHANNELS-1:0][         CH_W-1:0] o_partner,
    output logic [     NUM_CHANNELS-1:0][EPOCH_RATIO_W-1:0] o_ratio,
    output logic [     NUM_CHANNELS-1:0][       RATE_W-1:0] o_code_ofs,
    output logic [NUM_LOCK_PROFILES-1:0][       RATE_W-1:0] o_slew,

    // PARTNERS
    output logic [NUM_CHANNELS-1:0] o_ready  // entry under the current tag with code lock
);

  // LOCK SETTINGS
  // All zero after reset, like the lock monitor's copy.
  logic lock_ok;
  logic [NUM_CHANNELS-1:0] rec_en_r;
  logic [NUM_CHANNELS-1:0] tmpl_sel_r;
  logic [NUM_CHANNELS-1:0][LPROF_W-1:0] profile_r;
  logic [NUM_CHANNELS-1:0] partner_valid_r;
  logic [NUM_CHANNELS-1:0][CH_W-1:0] partner_r;
  logic [NUM_CHANNELS-1:0][EPOCH_RATIO_W-1:0] ratio_r;
  logic [NUM_CHANNELS-1:0][RATE_W-1:0] code_ofs_r;
  logic [NUM_LOCK_PROFILES-1:0][RATE_W-1:0] slew_r;

  assign lock_ok = i_lock_we && (int'(i_lock_ch) < NUM_CHANNELS);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rec_en_r <= '0;
      tmpl_sel_r <= '0;
      profile_r <= '0;
      partner_valid_r <= '0;
      partner_r <= '0;
      ratio_r <= '0;
      code_ofs_r <= '0;
      slew_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (lock_ok && (int'(i_lock_ch) == c)) begin
          rec_en_r[c] <= i_lock_cfg.rec_en;
          tmpl_sel_r[c] <= i_lock_cfg.tmpl;
          profile_r[c] <= i_lock_cfg.profile;
          partner_valid_r[c] <= i_lock_cfg.partner_valid;
          partner_r[c] <= i_lock_cfg.partner;
          ratio_r[c] <= i_lock_cfg.epoch_ratio;
          code_ofs_r[c] <= i_lock_cfg.code_ofs;
        end
      end
      if (i_prof_we) begin
        slew_r[i_prof_idx] <= i_prof.slew;
      end
    end
  end

  assign o_rec_en = rec_en_r;
  assign o_tmpl_sel = tmpl_sel_r;
  assign o_profile = profile_r;
  assign o_partner_valid = partner_valid_r;
  assign o_partner = partner_r;
  assign o_ratio = ratio_r;
  assign o_code_ofs = code_ofs_r;
  assign o_slew = slew_r;

  // PARTNER READINESS
  // Registered, so a partner start sees its partner one cycle late, which no
  // host can tell apart.
  logic [NUM_CHANNELS-1:0] ready_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        ready_r[c] <= (i_lock[c].tag == i_ch_state[c].tag) && i_lock[c].flags[LF_CODE];
      end
    end
  end

  assign o_ready = ready_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0] code_flags;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      code_flags[c] = i_lock[c].flags[LF_CODE];
    end
  end

  a_ready_needs_lock :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_ready & ~$past(code_flags)) == '0)
  else $error("sgn_rec_chan partner ready without code lock");
`endif

endmodule
