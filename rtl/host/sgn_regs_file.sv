// Read-write registers, command staging and code RAM writes of the register block.
module sgn_regs_file
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_regs_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // REGISTER ACCESS
    input  logic                 i_wr_valid,
    input  logic [  AXIL_AW-1:0] i_wr_addr,
    input  logic [  AXIL_DW-1:0] i_wr_data,
    input  logic [AXIL_DW/8-1:0] i_wr_strb,
    output logic                 o_wr_defer,
    output logic                 o_wr_resume,
    output logic                 o_wr_hold,
    output logic                 o_wr_hold_nxt,
    input  logic [  AXIL_AW-1:0] i_rd_addr,
    output logic [  AXIL_DW-1:0] o_rd_value,

    // CHANNEL COMMANDS
    output logic      o_host_valid,
    output host_cmd_t o_host_cmd,
    input  logic      i_host_ready,

    // CODE RAM WRITE
    output logic               o_code_we,
    output logic [CODE_AW-1:0] o_code_addr,
    output logic [CODE_DW-1:0] o_code_wdata,
    input  logic               i_code_wready,

    // LOOP PROCESSOR
    output logic                    o_loop_we,
    output logic       [  CH_W-1:0] o_loop_ch,
    output loop_cfg_t               o_loop_cfg,
    output logic                    o_prof_we,
    output logic       [PROF_W-1:0] o_prof_idx,
    output loop_prof_t              o_prof,
    output logic       [ AID_W-1:0] o_aid_l1,
    output logic       [ AID_W-1:0] o_aid_l5,

    // MEASUREMENT LATCH
    output meas_cfg_t             o_meas_cfg,
    output logic                  o_meas_load,
    output logic                  o_meas_oneshot,
    output logic      [IDX_W-1:0] o_meas_index,

    // ACQUISITION
    output acq_cfg_t o_acq_cfg,
    output logic     o_acq_push,
    output acq_job_t o_acq_push_job,

    // CONFIGURATION
    output fe_cfg_t  o_fe_cfg,
    output dma_cfg_t o_dma_cfg
);

  // CLAMPED REGISTER FIELDS
  typedef struct packed {
    logic [19:0] rsvd1;
    logic [3:0]  k_l5;
    logic [3:0]  k_l1;
    logic [1:0]  rsvd0;
    logic        en_l5;
    logic        en_l1;
  } dc_ctrl_t;

  typedef struct packed {
    logic [7:0] rsvd2;
    logic [7:0] hold;
    logic [6:0] rsvd1;
    logic [4:0] run;
    logic [1:0] rsvd0;
    logic       en_l5;
    logic       en_l1;
  } blank_ctrl_t;

  typedef struct packed {
    logic [18:0] rsvd2;
    logic [4:0]  coh_len;
    logic        rsvd1;
    logic [2:0]  profile;
    logic        rsvd0;
    logic        edge_valid;
    logic        pilot;
    logic        enable;
  } loop_ctrl_t;

  localparam int DC_K_MIN = 1;
  localparam int BLANK_R_MIN = 1;
  localparam int BLANK_R_MAX = 16;
  localparam int AGC_LOG2_MIN = 4;
  localparam int AGC_LOG2_MAX = 24;
  localparam int AGC_LOG2_RESET = 16;
  localparam int RING_LOG2_MIN = 6;
  localparam int RING_LOG2_MAX = 30;
  localparam int RING_LOG2_RESET = 12;
  localparam int COH_LEN_MIN = 1;

  function automatic logic [4:0] clamp5(input logic [4:0] value, input int low, input int high);
    logic [4:0] result;
    if (int'(value) < low) begin
      result = 5'(low);
    end else if (int'(value) > high) begin
      result = 5'(high);
    end else begin
      result = value;
    end
    return result;
  endfunction

  // REGISTER STATE
  logic        [AXIL_DW-1:0] rw_r              [NUM_RW];
  logic        [AXIL_DW-1:0] rw_nxt            [NUM_RW];
  dc_ctrl_t                  dc_ctrl_r;
  dc_ctrl_t                  dc_ctrl_nxt;
  blank_ctrl_t               blank_ctrl_r;
  blank_ctrl_t               blank_ctrl_nxt;
  logic        [        4:0] agc_log2_r;
  logic        [        4:0] agc_log2_nxt;
  logic        [        4:0] ring_log2_r;
  logic        [        4:0] ring_log2_nxt;
  logic        [CODE_AW-1:0] code_addr_reg_r;
  logic        [CODE_AW-1:0] code_addr_reg_nxt;
  loop_ctrl_t                loop_ctrl_r;
  loop_ctrl_t                loop_ctrl_nxt;

  // COMMAND AND CODE WRITE STATE
  logic                      cmd_busy_r;
  logic                      cmd_busy_nxt;
  host_cmd_t                 host_cmd_r;
  host_cmd_t                 host_cmd_nxt;
  logic                      cmd_issue;
  logic        [AXIL_DW-1:0] cmd_word;
  cmd_op_e                   cmd_op;
  logic        [   CH_W-1:0] cmd_ch;
  logic                      code_busy_r;
  logic                      code_busy_nxt;
  logic        [CODE_AW-1:0] code_addr_r;
  logic        [CODE_DW-1:0] code_wdata_r;
  logic                      code_taken;
  logic                      code_issue;

  // LOOP AND MEASUREMENT COMMANDS
  logic                      loop_issue;
  logic                      loop_we_r;
  logic        [   CH_W-1:0] loop_ch_r;
  logic                      prof_issue;
  logic                      prof_we_r;
  logic        [ PROF_W-1:0] prof_idx_r;
  logic                      meas_issue;
  logic                      meas_load_r;
  logic                      meas_oneshot_r;
  logic                      acq_push_issue;
  logic                      acq_push_r;

  // REGISTER WRITES
  always_comb begin
    // verilator lint_off UNUSEDSIGNAL
    // Only the low bits of the merged word hold the code RAM address.
    logic [AXIL_DW-1:0] merged;
    // verilator lint_on UNUSEDSIGNAL

    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      rw_nxt[reg_idx] = rw_r[reg_idx];
      if (i_wr_valid && i_wr_addr == RW_ADDR[reg_idx]) begin
        rw_nxt[reg_idx] = merge_strobes(rw_r[reg_idx], i_wr_data, i_wr_strb) & RW_MASK[reg_idx];
      end
    end

    dc_ctrl_nxt = dc_ctrl_r;
    if (i_wr_valid && i_wr_addr == ADDR_DC_CTRL) begin
      dc_ctrl_nxt = merge_strobes(dc_ctrl_r, i_wr_data, i_wr_strb);
      dc_ctrl_nxt.rsvd0 = '0;
      dc_ctrl_nxt.rsvd1 = '0;
      if (dc_ctrl_nxt.k_l1 == '0) dc_ctrl_nxt.k_l1 = 4'(DC_K_MIN);
      if (dc_ctrl_nxt.k_l5 == '0) dc_ctrl_nxt.k_l5 = 4'(DC_K_MIN);
    end

    blank_ctrl_nxt = blank_ctrl_r;
    if (i_wr_valid && i_wr_addr == ADDR_BLANK_CTRL) begin
      blank_ctrl_nxt = merge_strobes(blank_ctrl_r, i_wr_data, i_wr_strb);
      blank_ctrl_nxt.rsvd0 = '0;
      blank_ctrl_nxt.rsvd1 = '0;
      blank_ctrl_nxt.rsvd2 = '0;
      blank_ctrl_nxt.run = clamp5(blank_ctrl_nxt.run, BLANK_R_MIN, BLANK_R_MAX);
    end

    agc_log2_nxt = agc_log2_r;
    if (i_wr_valid && i_wr_addr == ADDR_AGC_CTRL && i_wr_strb[0]) begin
      agc_log2_nxt = clamp5(i_wr_data[4:0], AGC_LOG2_MIN, AGC_LOG2_MAX);
    end

    loop_ctrl_nxt = loop_ctrl_r;
    if (i_wr_valid && i_wr_addr == ADDR_LOOP_CTRL) begin
      loop_ctrl_nxt = merge_strobes(loop_ctrl_r, i_wr_data, i_wr_strb);
      loop_ctrl_nxt.rsvd0 = '0;
      loop_ctrl_nxt.rsvd1 = '0;
      loop_ctrl_nxt.rsvd2 = '0;
      loop_ctrl_nxt.coh_len = clamp5(loop_ctrl_nxt.coh_len, COH_LEN_MIN, COH_MAX);
    end

    ring_log2_nxt = ring_log2_r;
    if (i_wr_valid && i_wr_addr == ADDR_RING_SIZE_LOG2 && i_wr_strb[0]) begin
      ring_log2_nxt = clamp5(i_wr_data[4:0], RING_LOG2_MIN, RING_LOG2_MAX);
    end

    merged = merge_strobes(AXIL_DW'(code_addr_reg_r), i_wr_data, i_wr_strb);
    code_addr_reg_nxt = code_addr_reg_r;
    if (i_wr_valid && i_wr_addr == ADDR_CODE_ADDR) begin
      code_addr_reg_nxt = merged[CODE_AW-1:0];
    end else if (code_issue) begin
      code_addr_reg_nxt = code_addr_reg_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
        rw_r[reg_idx] <= rw_reset(reg_idx);
      end
      dc_ctrl_r <= '{k_l1: 4'(DC_K_MIN), k_l5: 4'(DC_K_MIN), default: '0};
      blank_ctrl_r <= '{run: 5'(BLANK_R_MIN), default: '0};
      agc_log2_r <= 5'(AGC_LOG2_RESET);
      ring_log2_r <= 5'(RING_LOG2_RESET);
      code_addr_reg_r <= '0;
      loop_ctrl_r <= '{coh_len: 5'(COH_LEN_MIN), default: '0};
    end else begin
      rw_r <= rw_nxt;
      dc_ctrl_r <= dc_ctrl_nxt;
      blank_ctrl_r <= blank_ctrl_nxt;
      agc_log2_r <= agc_log2_nxt;
      ring_log2_r <= ring_log2_nxt;
      code_addr_reg_r <= code_addr_reg_nxt;
      loop_ctrl_r <= loop_ctrl_nxt;
    end
  end

  // HOST COMMAND
  assign cmd_word = merge_strobes('0, i_wr_data, i_wr_strb);
  assign cmd_op = cmd_op_e'(cmd_word[CMD_OP_LSB+:3]);
  assign cmd_ch = cmd_word[CH_W-1:0];
  // A CMD write without a valid opcode or channel completes with no command.
  assign cmd_issue = i_wr_valid && i_wr_addr == ADDR_CMD && int'(cmd_ch) < NUM_CHANNELS &&
      cmd_op inside {CMD_ASSIGN, CMD_ARM, CMD_RATE, CMD_OFFSET, CMD_STOP};

  always_comb begin
    host_cmd_nxt = '0;
    host_cmd_nxt.op = cmd_op;
    host_cmd_nxt.ch = cmd_ch;

    host_cmd_nxt.cfg.src = code_src_e'(rw_r[RW_CODE_CTRL][0]);
    host_cmd_nxt.cfg.boc = rw_r[RW_CODE_CTRL][1];
    host_cmd_nxt.cfg.band = band_e'(rw_r[RW_CODE_CTRL][2]);
    host_cmd_nxt.cfg.sec_len_m1 = rw_r[RW_CODE_CTRL][16+:SEC_W];
    host_cmd_nxt.cfg.len_m1 = rw_r[RW_CODE_LEN][LEN_W-1:0];
    host_cmd_nxt.cfg.mem_base = rw_r[RW_CODE_LEN][16+:CODE_AW];
    host_cmd_nxt.cfg.lfsr1.taps = rw_r[RW_LFSR1_POLY][LFSR_W-1:0];
    host_cmd_nxt.cfg.lfsr1.init = rw_r[RW_LFSR1_POLY][16+:LFSR_W];
    host_cmd_nxt.cfg.lfsr1.stages_m1 = rw_r[RW_LFSR1_CTRL][LFSR_STG_W-1:0];
    host_cmd_nxt.cfg.lfsr1.reload_idx = rw_r[RW_LFSR1_CTRL][16+:CHIP_W];
    host_cmd_nxt.cfg.lfsr1.reload_en = rw_r[RW_LFSR1_CTRL][31];
    host_cmd_nxt.cfg.lfsr2.taps = rw_r[RW_LFSR2_POLY][LFSR_W-1:0];
    host_cmd_nxt.cfg.lfsr2.init = rw_r[RW_LFSR2_POLY][16+:LFSR_W];
    host_cmd_nxt.cfg.lfsr2.stages_m1 = rw_r[RW_LFSR2_CTRL][LFSR_STG_W-1:0];
    host_cmd_nxt.cfg.lfsr2.reload_idx = rw_r[RW_LFSR2_CTRL][16+:CHIP_W];
    host_cmd_nxt.cfg.lfsr2.reload_en = rw_r[RW_LFSR2_CTRL][31];
    host_cmd_nxt.cfg.half_narrow = rw_r[RW_SPACING][SPC_W-1:0];
    host_cmd_nxt.cfg.half_wide = rw_r[RW_SPACING][16+:SPC_W];
    for (int word_idx = 0; word_idx < SEC_LEN / 32; word_idx++) begin
      host_cmd_nxt.cfg.sec_code[word_idx*32+:32] = rw_r[RW_SEC_CODE0+word_idx];
    end

    host_cmd_nxt.arm.target = {
      rw_r[RW_ARM_TARGET_HI][15:0], rw_r[RW_ARM_TARGET_LO], rw_r[RW_ARM_TARGET_FRAC][15:0]
    };
    host_cmd_nxt.arm.period = {
      rw_r[RW_ARM_PERIOD_INT][PERIOD_INT_W-1:0], rw_r[RW_ARM_PERIOD_FRAC][TGT_FRAC_W-1:0]
    };
    host_cmd_nxt.arm.epoch = rw_r[RW_ARM_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.arm.sec_idx = rw_r[RW_ARM_EPOCH][16+:SEC_W];
    host_cmd_nxt.arm.carr_rate = rw_r[RW_ARM_CARR_RATE];
    host_cmd_nxt.arm.code_rate = rw_r[RW_ARM_CODE_RATE];
    host_cmd_nxt.arm.code_ofs = rw_r[RW_ARM_CODE_OFS];

    host_cmd_nxt.upd.epoch = rw_r[RW_UPD_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.upd.carr_rate = rw_r[RW_UPD_CARR_RATE];
    host_cmd_nxt.upd.code_rate = rw_r[RW_UPD_CODE_RATE];

    host_cmd_nxt.ofs.epoch = rw_r[RW_OFS_EPOCH][EPOCH_W-1:0];
    host_cmd_nxt.ofs.ofs_rate = rw_r[RW_OFS_RATE];
  end

  assign cmd_busy_nxt = cmd_issue || (cmd_busy_r && !i_host_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cmd_busy_r <= 1'b0;
    end else begin
      cmd_busy_r <= cmd_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cmd_issue) begin
      host_cmd_r <= host_cmd_nxt;
    end
  end

  assign o_host_valid = cmd_busy_r;
  assign o_host_cmd = host_cmd_r;

  // CODE RAM WRITE
  assign code_issue = i_wr_valid && i_wr_addr == ADDR_CODE_DATA_HI;
  assign code_taken = code_busy_r && i_code_wready;
  assign code_busy_nxt = code_issue || (code_busy_r && !code_taken);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_busy_r <= 1'b0;
    end else begin
      code_busy_r <= code_busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (code_issue) begin
      code_addr_r  <= code_addr_reg_r;
      code_wdata_r <= {cmd_word, rw_r[RW_CODE_DATA_LO]};
    end
  end

  assign o_code_we = code_busy_r;
  assign o_code_addr = code_addr_r;
  assign o_code_wdata = code_wdata_r;

  // LOOP AND MEASUREMENT COMMANDS
  // These go straight to their units as one-cycle pulses. The settings come
  // from the staging registers, which no write can change before the pulse.
  assign loop_issue = i_wr_valid && i_wr_addr == ADDR_CMD && int'(cmd_ch) < NUM_CHANNELS &&
      cmd_op == CMD_LOOP;
  assign prof_issue = i_wr_valid && i_wr_addr == ADDR_PROF_CMD;
  assign meas_issue = i_wr_valid && i_wr_addr == ADDR_MEAS_CMD;
  assign acq_push_issue = i_wr_valid && i_wr_addr == ADDR_JOB_PUSH && cmd_word[JOB_PUSH_GO];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loop_we_r      <= 1'b0;
      prof_we_r      <= 1'b0;
      meas_load_r    <= 1'b0;
      meas_oneshot_r <= 1'b0;
      acq_push_r     <= 1'b0;
    end else begin
      loop_we_r      <= loop_issue;
      prof_we_r      <= prof_issue;
      meas_load_r    <= meas_issue && cmd_word[MEAS_CMD_LOAD];
      meas_oneshot_r <= meas_issue && cmd_word[MEAS_CMD_ONESHOT];
      acq_push_r     <= acq_push_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (loop_issue) begin
      loop_ch_r <= cmd_ch;
    end
    if (prof_issue) begin
      prof_idx_r <= cmd_word[PROF_W-1:0];
    end
  end

  always_comb begin
    o_loop_cfg = '0;
    o_loop_cfg.enable = loop_ctrl_r.enable;
    o_loop_cfg.pilot = loop_ctrl_r.pilot;
    o_loop_cfg.edge_valid = loop_ctrl_r.edge_valid;
    o_loop_cfg.profile = loop_ctrl_r.profile;
    o_loop_cfg.coh_len = loop_ctrl_r.coh_len;
    o_loop_cfg.edge_epoch = rw_r[RW_LOOP_EDGE][EPOCH_W-1:0];

    o_prof = '0;
    o_prof.k1 = rw_r[RW_PROF_K1][$bits(loop_coef_t)-1:0];
    o_prof.k2 = rw_r[RW_PROF_K1+1][$bits(loop_coef_t)-1:0];
    o_prof.k3 = rw_r[RW_PROF_K1+2][$bits(loop_coef_t)-1:0];
    o_prof.kf = rw_r[RW_PROF_K1+3][$bits(loop_coef_t)-1:0];
    o_prof.kfa = rw_r[RW_PROF_K1+4][$bits(loop_coef_t)-1:0];
    o_prof.kd1 = rw_r[RW_PROF_K1+5][$bits(loop_coef_t)-1:0];
    o_prof.kd2 = rw_r[RW_PROF_K1+6][$bits(loop_coef_t)-1:0];
    o_prof.f_th = rw_r[RW_PROF_FREQ_TH][15:0];
    o_prof.f_drop = rw_r[RW_PROF_FREQ_TH][31:16];
    o_prof.p_th = rw_r[RW_PROF_PHASE_TH][15:0];
    o_prof.lock_cnt = rw_r[RW_PROF_PHASE_TH][23:16];
    o_prof.smooth = rw_r[RW_PROF_PHASE_TH][27:24];

    o_meas_cfg = '0;
    o_meas_cfg.periodic = rw_r[RW_MEAS_CTRL][0];
    o_meas_cfg.period = rw_r[RW_MEAS_PERIOD];
  end

  assign o_loop_we      = loop_we_r;
  assign o_loop_ch      = loop_ch_r;
  assign o_prof_we      = prof_we_r;
  assign o_prof_idx     = prof_idx_r;
  assign o_aid_l1       = rw_r[RW_TLP_AID_L1][AID_W-1:0];
  assign o_aid_l5       = rw_r[RW_TLP_AID_L5][AID_W-1:0];
  assign o_meas_load    = meas_load_r;
  assign o_meas_oneshot = meas_oneshot_r;
  assign o_acq_push     = acq_push_r;
  assign o_meas_index   = {rw_r[RW_MEAS_INDEX_HI][IDX_W-33:0], rw_r[RW_MEAS_INDEX_LO]};

  // ACQUISITION SETTINGS AND JOB STAGING
  // A push goes out as a one-cycle pulse like the commands above. The queue
  // fills in the tag and clamps K and the bin count, so both are passed on
  // as written.
  always_comb begin
    o_acq_cfg = '0;
    o_acq_cfg.enable = rw_r[RW_ACQ_CTRL][ACQ_CTRL_ENABLE];
    o_acq_cfg.rs_shift = rw_r[RW_ACQ_CTRL][ACQ_CTRL_RS_SHIFT_LSB+:ACQ_CTRL_RS_SHIFT_W];
    o_acq_cfg.if_rate = rw_r[RW_ACQ_IF];
    o_acq_cfg.rs_rate = rw_r[RW_ACQ_RS_RATE];
    o_acq_cfg.rs_period = rw_r[RW_ACQ_RS_PERIOD];
  end

  always_comb begin
    acq_job_t job;
    job = '0;

    // Replica code
    job.code.src = code_src_e'(rw_r[RW_JOB_CODE][JOB_CODE_SRC_MEM]);
    job.code.boc = rw_r[RW_JOB_CODE][JOB_CODE_BOC];
    job.code.len_m1 = rw_r[RW_JOB_CODE][JOB_CODE_LEN_M1_LSB+:JOB_CODE_LEN_M1_W];
    job.code.mem_base = rw_r[RW_JOB_CODE][JOB_CODE_MEM_BASE_LSB+:JOB_CODE_MEM_BASE_W];
    job.code.lfsr1.taps = rw_r[RW_JOB_LFSR1_A][JOB_LFSR_A_TAPS_LSB+:JOB_LFSR_A_TAPS_W];
    job.code.lfsr1.init = rw_r[RW_JOB_LFSR1_A][JOB_LFSR_A_INIT_LSB+:JOB_LFSR_A_INIT_W];
    job.code.lfsr1.stages_m1 =
        rw_r[RW_JOB_LFSR1_B][JOB_LFSR_B_STAGES_M1_LSB+:JOB_LFSR_B_STAGES_M1_W];
    job.code.lfsr1.reload_en = rw_r[RW_JOB_LFSR1_B][JOB_LFSR_B_RELOAD_EN];
    job.code.lfsr1.reload_idx =
        rw_r[RW_JOB_LFSR1_B][JOB_LFSR_B_RELOAD_IDX_LSB+:JOB_LFSR_B_RELOAD_IDX_W];
    job.code.lfsr2.taps = rw_r[RW_JOB_LFSR2_A][JOB_LFSR_A_TAPS_LSB+:JOB_LFSR_A_TAPS_W];
    job.code.lfsr2.init = rw_r[RW_JOB_LFSR2_A][JOB_LFSR_A_INIT_LSB+:JOB_LFSR_A_INIT_W];
    job.code.lfsr2.stages_m1 =
        rw_r[RW_JOB_LFSR2_B][JOB_LFSR_B_STAGES_M1_LSB+:JOB_LFSR_B_STAGES_M1_W];
    job.code.lfsr2.reload_en = rw_r[RW_JOB_LFSR2_B][JOB_LFSR_B_RELOAD_EN];
    job.code.lfsr2.reload_idx =
        rw_r[RW_JOB_LFSR2_B][JOB_LFSR_B_RELOAD_IDX_LSB+:JOB_LFSR_B_RELOAD_IDX_W];
    job.code.rate = rw_r[RW_JOB_CODE_RATE];

    // Search shape and thresholds
    job.id = rw_r[RW_JOB_SHAPE][JOB_SHAPE_ID_LSB+:JOB_SHAPE_ID_W];
    job.reuse = rw_r[RW_JOB_SHAPE][JOB_SHAPE_REUSE];
    job.size_16k = rw_r[RW_JOB_SHAPE][JOB_SHAPE_SIZE_16K];
    job.k = rw_r[RW_JOB_SHAPE][JOB_SHAPE_K_LSB+:JOB_SHAPE_K_W];
    job.nbins = rw_r[RW_JOB_SHAPE][JOB_SHAPE_NBINS_LSB+:JOB_SHAPE_NBINS_W];
    job.excl = rw_r[RW_JOB_SHAPE][JOB_SHAPE_EXCL_LSB+:JOB_SHAPE_EXCL_W];
    job.prod_shift = rw_r[RW_JOB_SCALE][JOB_SCALE_PROD_SHIFT_LSB+:JOB_SCALE_PROD_SHIFT_W];
    job.pwr_shift = rw_r[RW_JOB_SCALE][JOB_SCALE_PWR_SHIFT_LSB+:JOB_SCALE_PWR_SHIFT_W];
    job.center = rw_r[RW_JOB_CENTER];
    job.step = rw_r[RW_JOB_STEP];
    job.win_start = rw_r[RW_JOB_WINDOW][JOB_WINDOW_START_LSB+:JOB_WINDOW_START_W];
    job.win_len = rw_r[RW_JOB_WINDOW][JOB_WINDOW_LEN_LSB+:JOB_WINDOW_LEN_W];
    job.th_noise = rw_r[RW_JOB_THRESH][JOB_THRESH_NOISE_LSB+:JOB_THRESH_NOISE_W];
    job.th_second = rw_r[RW_JOB_THRESH][JOB_THRESH_SECOND_LSB+:JOB_THRESH_SECOND_W];

    // Arm
    job.arm_en = rw_r[RW_JOB_ARM][JOB_ARM_EN];
    job.sec_idx = rw_r[RW_JOB_ARM][JOB_ARM_SEC_IDX_LSB+:JOB_ARM_SEC_IDX_W];
    job.ch = rw_r[RW_JOB_ARM][JOB_ARM_CH_LSB+:JOB_ARM_CH_W];
    job.epoch = rw_r[RW_JOB_ARM][JOB_ARM_EPOCH_LSB+:JOB_ARM_EPOCH_W];
    job.code_rate0 = rw_r[RW_JOB_CODE_RATE0];
    job.period0 = {rw_r[RW_JOB_PERIOD0_HI][PERIOD_W-33:0], rw_r[RW_JOB_PERIOD0_LO]};
    job.per_aid = rw_r[RW_JOB_PER_AID];

    o_acq_push_job = job;
  end

  // WRITE HANDSHAKE
  // A CODE_DATA_HI write answers only once the code RAM has taken the word.
  assign o_wr_defer    = code_issue;
  assign o_wr_resume   = code_taken;
  assign o_wr_hold     = cmd_busy_r || code_busy_r;
  assign o_wr_hold_nxt = cmd_busy_nxt || code_busy_nxt;

  // READ VALUES
  always_comb begin
    o_rd_value = '0;
    for (int reg_idx = 0; reg_idx < NUM_RW; reg_idx++) begin
      if (i_rd_addr == RW_ADDR[reg_idx]) begin
        o_rd_value = rw_r[reg_idx];
      end
    end
    case (i_rd_addr)
      ADDR_DC_CTRL: o_rd_value = dc_ctrl_r;
      ADDR_BLANK_CTRL: o_rd_value = blank_ctrl_r;
      ADDR_AGC_CTRL: o_rd_value = AXIL_DW'(agc_log2_r);
      ADDR_LOOP_CTRL: o_rd_value = loop_ctrl_r;
      ADDR_CMD_STATUS: o_rd_value[0] = cmd_busy_r;
      ADDR_CODE_ADDR: o_rd_value = AXIL_DW'(code_addr_reg_r);
      ADDR_RING_SIZE_LOG2: o_rd_value = AXIL_DW'(ring_log2_r);
      default: ;
    endcase
  end

  // CONFIGURATION OUTPUTS
  always_comb begin
    o_fe_cfg = '0;
    o_fe_cfg.dc_en_l1 = dc_ctrl_r.en_l1;
    o_fe_cfg.dc_en_l5 = dc_ctrl_r.en_l5;
    o_fe_cfg.dc_k_l1 = dc_ctrl_r.k_l1;
    o_fe_cfg.dc_k_l5 = dc_ctrl_r.k_l5;
    o_fe_cfg.blank_en_l1 = blank_ctrl_r.en_l1;
    o_fe_cfg.blank_en_l5 = blank_ctrl_r.en_l5;
    o_fe_cfg.blank_r = blank_ctrl_r.run;
    o_fe_cfg.blank_h = blank_ctrl_r.hold;
    o_fe_cfg.agc_log2 = agc_log2_r;
    o_fe_cfg.stall_limit = rw_r[RW_STALL_LIMIT][15:0];

    o_dma_cfg = '0;
    o_dma_cfg.enable = rw_r[RW_DMA_CTRL][0];
    o_dma_cfg.event_en = rw_r[RW_DMA_CTRL][1];
    o_dma_cfg.base = {rw_r[RW_RING_BASE_HI][AXI_AW-33:0], rw_r[RW_RING_BASE_LO]};
    o_dma_cfg.size_log2 = ring_log2_r;
    o_dma_cfg.rd_ptr = rw_r[RW_RD_PTR];
    o_dma_cfg.corr_en = {rw_r[RW_CORR_EN_HI][NUM_CHANNELS-33:0], rw_r[RW_CORR_EN_LO]};
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_host_cmd_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_host_valid && !i_host_ready |=> o_host_valid && $stable(
      o_host_cmd
  ));
  a_code_we_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_code_we && !i_code_wready |=> o_code_we && $stable(
      {o_code_addr, o_code_wdata}
  ));
  a_no_cmd_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cmd_issue |-> !cmd_busy_r);
  a_no_code_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) code_issue |-> !code_busy_r);

  // The settings are those staged when the command was written.
  a_loop_cfg_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_loop_we |-> $stable(o_loop_cfg));
  a_prof_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_prof_we |-> $stable(o_prof));
  a_meas_index_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_meas_load || o_meas_oneshot |-> $stable(
      o_meas_index
  ));

  // A push carries the job staged when JOB_PUSH was written, and the next
  // push cannot follow in the cycle after it.
  a_acq_push_job_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_push |-> $stable(o_acq_push_job));
  a_acq_push_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_push |=> !o_acq_push);
`endif

endmodule
