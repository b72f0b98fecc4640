// Lock monitor and recovery registers, with their commands and a registered read stage.
module sgn_regs_lock
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS
    input  logic                 i_wr_valid,
    input  logic [  AXIL_AW-1:0] i_wr_addr,
    input  logic [  AXIL_DW-1:0] i_wr_data,
    input  logic [AXIL_DW/8-1:0] i_wr_strb,
    input  logic                 i_rd_sample,
    input  logic [  AXIL_AW-1:0] i_rd_addr,
    output logic [  AXIL_DW-1:0] o_rd_value,

    // LOCK MONITOR
    output logic                                           o_lock_we,
    output logic        [        CH_W-1:0]                 o_lock_ch,
    output lock_cfg_t                                      o_lock_cfg,
    output logic                                           o_lock_start,
    output logic                                           o_lprof_we,
    output logic        [     LPROF_W-1:0]                 o_lprof_idx,
    output lock_prof_t                                     o_lprof,
    output xc_cfg_t                                        o_xc_cfg,
    output logic        [             1:0][XC_ENTRIES-1:0] o_xc_clear,
    output logic        [            31:0]                 o_lock_stall,
    input  lock_entry_t [NUM_CHANNELS-1:0]                 i_lock,
    input  logic        [            31:0]                 i_lock_drop,

    // RECOVERY SEQUENCER
    output rec_cfg_t                     o_rec_cfg,
    output logic                         o_tmpl_we,
    output logic                         o_tmpl_idx,
    output rec_tmpl_t                    o_tmpl,
    input  logic      [            31:0] i_rec_ev_drop,
    input  logic      [NUM_CHANNELS-1:0] i_rec_req_map,
    input  logic      [NUM_CHANNELS-1:0] i_rec_wait_map
);

  // REGISTER STATE
  logic [AXIL_DW-1:0] lock_rw_r[NUM_LOCK_RW];
  logic [AXIL_DW-1:0] lock_rw_nxt[NUM_LOCK_RW];

  // COMMANDS
  // verilator lint_off UNUSEDSIGNAL
  // Commands use only the low bits of the written word.
  logic [AXIL_DW-1:0] cmd_word;
  // verilator lint_on UNUSEDSIGNAL
  cmd_op_e cmd_op;
  logic [CH_W-1:0] cmd_ch;
  logic lock_issue;
  logic lprof_issue;
  logic tmpl_issue;
  logic lock_we_r;
  logic [CH_W-1:0] lock_ch_r;
  logic lprof_we_r;
  logic [LPROF_W-1:0] lprof_idx_r;
  logic tmpl_we_r;
  logic tmpl_idx_r;
  logic [1:0][XC_ENTRIES-1:0] xc_clear_nxt;
  logic [1:0][XC_ENTRIES-1:0] xc_clear_r;

  // READ STAGE
  logic [AXIL_DW-1:0] rd_value_nxt;
  logic [AXIL_DW-1:0] rd_value_r;

  // REGISTER WRITES
  always_comb begin
    for (int reg_idx = 0; reg_idx < NUM_LOCK_RW; reg_idx++) begin
      lock_rw_nxt[reg_idx] = lock_rw_r[reg_idx];
      if (i_wr_valid && i_wr_addr == LOCK_RW_ADDR[reg_idx]) begin
        lock_rw_nxt[reg_idx] = merge_strobes(lock_rw_r[reg_idx], i_wr_data, i_wr_strb) &
            LOCK_RW_MASK[reg_idx];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int reg_idx = 0; reg_idx < NUM_LOCK_RW; reg_idx++) begin
        lock_rw_r[reg_idx] <= lock_rw_reset(reg_idx);
      end
    end else begin
      lock_rw_r <= lock_rw_nxt;
    end
  end

  // COMMANDS
  // LOCK, LPROF_CMD and TMPL_CMD go straight to their units as one-cycle
  // pulses, with the settings taken live from the staging registers.
  assign cmd_word = merge_strobes('0, i_wr_data, i_wr_strb);
  assign cmd_op = cmd_op_e'(cmd_word[CMD_OP_LSB+:3]);
  assign cmd_ch = cmd_word[CH_W-1:0];
  assign lock_issue = i_wr_valid && i_wr_addr == ADDR_CMD && int'(cmd_ch) < NUM_CHANNELS &&
      cmd_op == CMD_LOCK;
  assign lprof_issue = i_wr_valid && i_wr_addr == ADDR_LPROF_CMD;
  assign tmpl_issue = i_wr_valid && i_wr_addr == ADDR_TMPL_CMD;

  // A table write restarts the history of every entry whose byte it strobes.
  always_comb begin
    xc_clear_nxt = '0;
    for (int band = 0; band < 2; band++) begin
      for (int entry = 0; entry < XC_ENTRIES; entry++) begin
        if (i_wr_valid && i_wr_addr == LOCK_RW_ADDR[LOCK_RW_XC_TABLE+2*band+entry/XC_WORD_ENTRIES])
        begin
          xc_clear_nxt[band][entry] = i_wr_strb[entry%XC_WORD_ENTRIES];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_we_r  <= 1'b0;
      lprof_we_r <= 1'b0;
      tmpl_we_r  <= 1'b0;
      xc_clear_r <= '0;
    end else begin
      lock_we_r  <= lock_issue;
      lprof_we_r <= lprof_issue;
      tmpl_we_r  <= tmpl_issue;
      xc_clear_r <= xc_clear_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (lock_issue) begin
      lock_ch_r <= cmd_ch;
    end
    if (lprof_issue) begin
      lprof_idx_r <= cmd_word[LPROF_CMD_PROFILE_LSB+:LPROF_CMD_PROFILE_W];
    end
    if (tmpl_issue) begin
      tmpl_idx_r <= cmd_word[TMPL_CMD_TEMPLATE_LSB+:TMPL_CMD_TEMPLATE_W];
    end
  end

  assign o_lock_we   = lock_we_r;
  assign o_lock_ch   = lock_ch_r;
  assign o_lprof_we  = lprof_we_r;
  assign o_lprof_idx = lprof_idx_r;
  assign o_tmpl_we   = tmpl_we_r;
  assign o_tmpl_idx  = tmpl_idx_r;
  assign o_xc_clear  = xc_clear_r;

  // LOCK SETTINGS
  always_comb begin
    logic [AXIL_DW-1:0] cfg_word;
    cfg_word = lock_rw_r[LOCK_RW_LOCK_CFG];

    o_lock_cfg = '0;
    o_lock_cfg.rec_en = cfg_word[LOCK_CFG_REC_EN];
    o_lock_cfg.boc = cfg_word[LOCK_CFG_BOC];
    o_lock_cfg.xc_weak = cfg_word[LOCK_CFG_XC_WEAK];
    o_lock_cfg.pilot = cfg_word[LOCK_CFG_PILOT];
    o_lock_cfg.profile = cfg_word[LOCK_CFG_PROFILE_LSB+:LOCK_CFG_PROFILE_W];
    o_lock_cfg.tmpl = cfg_word[LOCK_CFG_TMPL];
    o_lock_cfg.bit_len = cfg_word[LOCK_CFG_BIT_LEN_LSB+:LOCK_CFG_BIT_LEN_W];
    o_lock_cfg.partner_valid = cfg_word[LOCK_CFG_PARTNER_VALID];
    o_lock_cfg.partner = cfg_word[LOCK_CFG_PARTNER_LSB+:LOCK_CFG_PARTNER_W];
    o_lock_cfg.epoch_ratio = cfg_word[LOCK_CFG_EPOCH_RATIO_LSB+:LOCK_CFG_EPOCH_RATIO_W];
    o_lock_cfg.code_ofs = lock_rw_r[LOCK_RW_LOCK_CODE_OFS];
    o_lock_start = cfg_word[LOCK_CFG_START];
  end

  // LOCK PROFILE
  always_comb begin
    o_lprof = '0;
    o_lprof.nw_m = lock_rw_r[LOCK_RW_LPROF_CN0][LPROF_CN0_NW_M_LSB+:LPROF_CN0_NW_M_W];
    o_lprof.nw_k = lock_rw_r[LOCK_RW_LPROF_CN0][LPROF_CN0_NW_K_LSB+:LPROF_CN0_NW_K_W];
    o_lprof.cn0_bias = lock_rw_r[LOCK_RW_LPROF_CN0][LPROF_CN0_BIAS_LSB+:LPROF_CN0_BIAS_W];
    o_lprof.pli_th = lock_rw_r[LOCK_RW_LPROF_CN0][LPROF_CN0_PLI_TH_LSB+:LPROF_CN0_PLI_TH_W];
    o_lprof.out_w = lock_rw_r[LOCK_RW_LPROF_OUT][LPROF_OUT_W_LSB+:LPROF_OUT_W_W];
    o_lprof.out_n = lock_rw_r[LOCK_RW_LPROF_OUT][LPROF_OUT_N_LSB+:LPROF_OUT_N_W];
    o_lprof.nf_k = lock_rw_r[LOCK_RW_LPROF_OUT][LPROF_OUT_NF_K_LSB+:LPROF_OUT_NF_K_W];
    o_lprof.out_th = lock_rw_r[LOCK_RW_LPROF_OUT][LPROF_OUT_TH_LSB+:LPROF_OUT_TH_W];
    o_lprof.hold_max = lock_rw_r[LOCK_RW_LPROF_HOLD][LPROF_HOLD_MAX_LSB+:LPROF_HOLD_MAX_W];
    o_lprof.bs_min = lock_rw_r[LOCK_RW_LPROF_HOLD][LPROF_HOLD_BS_MIN_LSB+:LPROF_HOLD_BS_MIN_W];
    o_lprof.bs_gap = lock_rw_r[LOCK_RW_LPROF_HOLD][LPROF_HOLD_BS_GAP_LSB+:LPROF_HOLD_BS_GAP_W];
    o_lprof.slip_th = lock_rw_r[LOCK_RW_LPROF_SLIP][LPROF_SLIP_TH_LSB+:LPROF_SLIP_TH_W];
    o_lprof.sp_w = lock_rw_r[LOCK_RW_LPROF_SP][LPROF_SP_W_LSB+:LPROF_SP_W_W];
    o_lprof.sp_n = lock_rw_r[LOCK_RW_LPROF_SP][LPROF_SP_N_LSB+:LPROF_SP_N_W];
    o_lprof.slew = lock_rw_r[LOCK_RW_LPROF_SLEW];
  end

  // CROSS-CORRELATION SETTINGS
  always_comb begin
    o_xc_cfg = '0;
    o_xc_cfg.len = lock_rw_r[LOCK_RW_XC_CTRL][XC_CTRL_LEN_LSB+:XC_CTRL_LEN_W];
    o_xc_cfg.hi = lock_rw_r[LOCK_RW_XC_CTRL][XC_CTRL_HI_LSB+:XC_CTRL_HI_W];
    o_xc_cfg.lo = lock_rw_r[LOCK_RW_XC_CTRL][XC_CTRL_LO_LSB+:XC_CTRL_LO_W];
    o_xc_cfg.windows = lock_rw_r[LOCK_RW_XC_CTRL][XC_CTRL_WINDOWS_LSB+:XC_CTRL_WINDOWS_W];
    o_xc_cfg.gap = lock_rw_r[LOCK_RW_XC_GAP][XC_GAP_CN0_LSB+:XC_GAP_CN0_W];
    o_xc_cfg.tol = lock_rw_r[LOCK_RW_XC_TOL];
    o_xc_cfg.modulus = lock_rw_r[LOCK_RW_XC_MOD];
    o_xc_cfg.inverse = lock_rw_r[LOCK_RW_XC_INV];
    o_xc_cfg.bit_samples = lock_rw_r[LOCK_RW_XC_BIT];
    for (int band = 0; band < 2; band++) begin
      for (int entry = 0; entry < XC_ENTRIES; entry++) begin
        logic [7:0] entry_byte;
        entry_byte = lock_rw_r[LOCK_RW_XC_TABLE+2*band+entry/XC_WORD_ENTRIES]
            [8*(entry%XC_WORD_ENTRIES)+:8];
        o_xc_cfg.entries[band][entry].valid = entry_byte[XC_TABLE_VALID];
        o_xc_cfg.entries[band][entry].ch = entry_byte[XC_TABLE_CH_LSB+:XC_TABLE_CH_W];
      end
    end
  end

  assign o_lock_stall = lock_rw_r[LOCK_RW_LOCK_STALL];

  // RECOVERY SETTINGS AND TEMPLATE STAGING
  always_comb begin
    o_rec_cfg = '0;
    o_rec_cfg.enable = lock_rw_r[LOCK_RW_REC_CTRL][REC_CTRL_ENABLE];
    o_rec_cfg.max_narrow = lock_rw_r[LOCK_RW_REC_CTRL][REC_CTRL_MAX_NARROW_LSB+:REC_CTRL_MAX_NARROW_W];
    o_rec_cfg.max_warm = lock_rw_r[LOCK_RW_REC_CTRL][REC_CTRL_MAX_WARM_LSB+:REC_CTRL_MAX_WARM_W];
    o_rec_cfg.l5_if = lock_rw_r[LOCK_RW_REC_L5_IF];
    o_rec_cfg.l5_code_rate0 = lock_rw_r[LOCK_RW_REC_L5_CODE_RATE0];
    o_rec_cfg.l5_period0 = {
      lock_rw_r[LOCK_RW_REC_L5_PERIOD0_HI][PERIOD_W-33:0], lock_rw_r[LOCK_RW_REC_L5_PERIOD0_LO]
    };
    o_rec_cfg.l5_per_aid = lock_rw_r[LOCK_RW_REC_L5_PER_AID];

    o_tmpl = '0;
    o_tmpl.id = lock_rw_r[LOCK_RW_TMPL_SHAPE][TMPL_SHAPE_ID_LSB+:TMPL_SHAPE_ID_W];
    o_tmpl.size_16k = lock_rw_r[LOCK_RW_TMPL_SHAPE][TMPL_SHAPE_SIZE_16K];
    o_tmpl.k = lock_rw_r[LOCK_RW_TMPL_SHAPE][TMPL_SHAPE_K_LSB+:TMPL_SHAPE_K_W];
    o_tmpl.nbins = lock_rw_r[LOCK_RW_TMPL_SHAPE][TMPL_SHAPE_NBINS_LSB+:TMPL_SHAPE_NBINS_W];
    o_tmpl.excl = lock_rw_r[LOCK_RW_TMPL_SHAPE][TMPL_SHAPE_EXCL_LSB+:TMPL_SHAPE_EXCL_W];
    o_tmpl.nbins_warm = lock_rw_r[LOCK_RW_TMPL_WARM][TMPL_WARM_NBINS_LSB+:TMPL_WARM_NBINS_W];
    o_tmpl.prod_shift = lock_rw_r[LOCK_RW_TMPL_SCALE][TMPL_SCALE_PROD_SHIFT_LSB+:TMPL_SCALE_PROD_SHIFT_W];
    o_tmpl.pwr_shift = lock_rw_r[LOCK_RW_TMPL_SCALE][TMPL_SCALE_PWR_SHIFT_LSB+:TMPL_SCALE_PWR_SHIFT_W];
    o_tmpl.step = lock_rw_r[LOCK_RW_TMPL_STEP];
    o_tmpl.th_noise = lock_rw_r[LOCK_RW_TMPL_THRESH][TMPL_THRESH_NOISE_LSB+:TMPL_THRESH_NOISE_W];
    o_tmpl.th_second = lock_rw_r[LOCK_RW_TMPL_THRESH][TMPL_THRESH_SECOND_LSB+:TMPL_THRESH_SECOND_W];
    o_tmpl.code_rate = lock_rw_r[LOCK_RW_TMPL_CODE_RATE];
    o_tmpl.code_rate0 = lock_rw_r[LOCK_RW_TMPL_CODE_RATE0];
    o_tmpl.period0 = {
      lock_rw_r[LOCK_RW_TMPL_PERIOD0_HI][PERIOD_W-33:0], lock_rw_r[LOCK_RW_TMPL_PERIOD0_LO]
    };
    o_tmpl.per_aid = lock_rw_r[LOCK_RW_TMPL_PER_AID];
  end

  // READ STAGE
  // The read address is held from the cycle after acceptance, so the value
  // is registered one cycle ahead of the sample. Writable registers are read
  // from their next state, which keeps a write of the same cycle ahead of the
  // read.
  always_comb begin
    lock_entry_t entry;
    entry = i_lock[i_rd_addr[2+:CH_W]];

    rd_value_nxt = '0;
    for (int reg_idx = 0; reg_idx < NUM_LOCK_RW; reg_idx++) begin
      if (i_rd_addr == LOCK_RW_ADDR[reg_idx]) begin
        rd_value_nxt = lock_rw_nxt[reg_idx];
      end
    end
    case (i_rd_addr)
      ADDR_LOCK_DROP: rd_value_nxt = i_lock_drop;
      ADDR_REC_EVENT_DROP: rd_value_nxt = i_rec_ev_drop;
      ADDR_REC_REQ_LO: rd_value_nxt = i_rec_req_map[31:0];
      ADDR_REC_REQ_HI: rd_value_nxt = AXIL_DW'(i_rec_req_map[NUM_CHANNELS-1:32]);
      ADDR_REC_WAIT_LO: rd_value_nxt = i_rec_wait_map[31:0];
      ADDR_REC_WAIT_HI: rd_value_nxt = AXIL_DW'(i_rec_wait_map[NUM_CHANNELS-1:32]);
      default: ;
    endcase
    if (is_lock_state(i_rd_addr)) begin
      rd_value_nxt[LOCK_STATE_TAG_LSB+:LOCK_STATE_TAG_W] = entry.tag;
      rd_value_nxt[LOCK_STATE_CN0_VALID] = entry.cn0_valid;
      rd_value_nxt[LOCK_STATE_CN0_LSB+:LOCK_STATE_CN0_W] = entry.cn0;
      rd_value_nxt[LOCK_STATE_FLAGS_LSB+:LOCK_STATE_FLAGS_W] = entry.flags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_value_r <= '0;
    end else begin
      rd_value_r <= rd_value_nxt;
    end
  end

  assign o_rd_value = rd_value_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The registered read stage needs the address one cycle before the sample.
  a_rd_addr_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_sample |-> $stable(i_rd_addr));

  // The settings are those staged when the command was written.
  a_lock_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lock_we |-> $stable(
      {o_lock_cfg, o_lock_start}
  ));
  a_lprof_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lprof_we |-> $stable(o_lprof));
  a_tmpl_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tmpl_we |-> $stable(o_tmpl));
  a_lock_ch_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_lock_we |-> int'(o_lock_ch) < NUM_CHANNELS);

  // A history restart follows a table write and lasts one cycle.
  logic xc_table_write;
  assign xc_table_write = i_wr_valid && (i_wr_addr inside {ADDR_XC_TABLE_L1_A, ADDR_XC_TABLE_L1_B,
      ADDR_XC_TABLE_L5_A, ADDR_XC_TABLE_L5_B});

  a_xc_clear_after_write :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_xc_clear |-> $past(xc_table_write));
  a_xc_clear_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) |o_xc_clear |=> !(|o_xc_clear));
`endif

endmodule
