// Top level of the Seine-GNSS baseband.
module sgn_top
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // SAMPLE INTERFACE
    input logic            i_fe_clk,
    input logic            i_fe_rst_n,
    input logic [FE_W-1:0] i_fe_l1_i,
    input logic [FE_W-1:0] i_fe_l1_q,
    input logic [FE_W-1:0] i_fe_l5_i,
    input logic [FE_W-1:0] i_fe_l5_q,

    // AXI4-LITE SLAVE
    input  logic [  AXIL_AW-1:0] i_s_awaddr,
    input  logic [          2:0] i_s_awprot,
    input  logic                 i_s_awvalid,
    output logic                 o_s_awready,
    input  logic [  AXIL_DW-1:0] i_s_wdata,
    input  logic [AXIL_DW/8-1:0] i_s_wstrb,
    input  logic                 i_s_wvalid,
    output logic                 o_s_wready,
    output logic [          1:0] o_s_bresp,
    output logic                 o_s_bvalid,
    input  logic                 i_s_bready,
    input  logic [  AXIL_AW-1:0] i_s_araddr,
    input  logic [          2:0] i_s_arprot,
    input  logic                 i_s_arvalid,
    output logic                 o_s_arready,
    output logic [  AXIL_DW-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,

    // AXI4 MASTER
    output logic [ AXI_IDW-1:0] o_m_awid,
    output logic [  AXI_AW-1:0] o_m_awaddr,
    output logic [         7:0] o_m_awlen,
    output logic [         2:0] o_m_awsize,
    output logic [         1:0] o_m_awburst,
    output logic [         3:0] o_m_awcache,
    output logic [         2:0] o_m_awprot,
    output logic                o_m_awvalid,
    input  logic                i_m_awready,
    output logic [  AXI_DW-1:0] o_m_wdata,
    output logic [AXI_DW/8-1:0] o_m_wstrb,
    output logic                o_m_wlast,
    output logic                o_m_wvalid,
    input  logic                i_m_wready,
    input  logic [ AXI_IDW-1:0] i_m_bid,
    input  logic [         1:0] i_m_bresp,
    input  logic                i_m_bvalid,
    output logic                o_m_bready,

    // INTERRUPT
    output logic o_irq
);

  // SAMPLE DOMAIN
  logic fe_rst_n;
  logic fe_wr_valid;
  fe_entry_t fe_wr_entry;
  logic fe_wr_full;

  // CONDITIONER
  logic cdc_rd_valid;
  fe_entry_t cdc_rd_data;
  logic cond_ready;
  logic cond_valid;
  cond_word_t cond_word;
  logic cond_stall;
  agc_stats_t agc_stats;
  logic [31:0] agc_seq;
  logic agc_done;

  // BLOCK SEQUENCER
  logic ra_start;
  logic [SLOT_W-1:0] ra_slot;
  blk_desc_t ra_desc;
  logic smp_valid;
  logic [SLOT_W-1:0] smp_slot;
  logic [OFF_W-1:0] smp_off;
  cond_smp_t smp;
  logic seq_ev_valid;
  event_t seq_ev;
  logic seq_ev_ready;
  logic [IDX_W-1:0] sample_idx;
  logic gap_pulse;
  logic time_lost_pulse;
  logic stall_pulse;
  logic [31:0] gap_count;
  logic [31:0] gap_samples;
  logic event_drop;
  logic [EVENT_DROP_W-1:0] event_drop_count;

  // COMMANDS
  logic host_valid;
  host_cmd_t host_cmd;
  logic host_ready;
  chan_gen_t [NUM_CHANNELS-1:0] ch_state;
  logic cram_valid;
  cram_sel_e cram_sel;
  logic [ENG_W-1:0] cram_eng;
  logic [SLOT_W-1:0] cram_slot;
  chan_cfg_t cram_cfg;
  chan_arm_t cram_arm;
  rate_upd_t cram_upd;
  code_ofs_t cram_ofs;
  chan_gen_t cram_gen;

  // CODE RAM WRITE
  logic code_we;
  logic [CODE_AW-1:0] code_addr;
  logic [CODE_DW-1:0] code_wdata;
  logic code_wready;

  // DUMP PATH
  logic [NUM_ENGINES-1:0] eng_dump_valid;
  dump_t [NUM_ENGINES-1:0] eng_dump;
  logic [NUM_ENGINES-1:0] eng_dump_pop;
  logic [NUM_ENGINES-1:0] eng_lost_valid;
  dump_t [NUM_ENGINES-1:0] eng_lost;
  logic dq_valid;
  dump_t dq_dump;
  logic dq_pop;
  logic col_ev_valid;
  event_t col_ev;
  logic col_ev_ready;
  logic lost_pulse;
  logic [31:0] dump_lost_count;
  logic dump_event_drop;
  logic [EVENT_DROP_W-1:0] dump_event_drop_count;

  // MEASUREMENTS
  meas_cfg_t meas_cfg;
  logic meas_load;
  logic meas_oneshot;
  logic [IDX_W-1:0] meas_index;
  logic meas_arm;
  logic [IDX_W-1:0] meas_idx;
  logic meas_done;
  logic [NUM_ENGINES-1:0] snap_valid;
  snap_t [NUM_ENGINES-1:0] snap;
  lock_entry_t [NUM_CHANNELS-1:0] lock;
  logic meas_rec_valid;
  meas_rec_t meas_rec;
  logic meas_rec_pop;
  meas_status_t meas_status;

  // LOOP PROCESSOR
  logic loop_we;
  logic [CH_W-1:0] loop_ch;
  loop_cfg_t loop_cfg;
  logic prof_we;
  logic [PROF_W-1:0] prof_idx;
  loop_prof_t prof;
  logic [AID_W-1:0] aid_l1;
  logic [AID_W-1:0] aid_l5;
  logic snoop_arm;
  logic snoop_cfg;
  logic [CH_W-1:0] snoop_ch;
  logic tlp_upd_valid;
  tlp_cmd_t tlp_upd;
  logic tlp_upd_ready;
  logic rec_dump_valid;
  dump_t rec_dump;
  logic rec_dump_pop;

  // HOST AND DMA
  fe_cfg_t fe_cfg;
  dma_cfg_t dma_cfg;
  dma_status_t dma_status;
  logic rec_pulse;
  logic dma_err_pulse;
  logic rec_drop_pulse;
  logic [IRQ_W-1:0] irq_set;

  // ACQUISITION
  acq_cfg_t acq_cfg;
  logic acq_push;
  acq_job_t acq_push_job;
  acq_status_t acq_status;
  acq_rec_t acq_last_rec;
  logic acq_rec_valid;
  acq_rec_t acq_rec;
  logic acq_rec_pop;
  logic word_valid;
  logic [IDX_W-1:0] word_idx;
  band_smp_t word_smp;
  logic word_gap;
  logic word_lost;
  logic acq_done_pulse;
  logic acq_full_pulse;
  logic acq_arm_valid;
  seq_cmd_t acq_arm;
  logic acq_arm_ready;
  logic acq_clear_valid;
  logic acq_cram_rd;
  logic [CODE_AW-1:0] acq_cram_addr;
  logic acq_cram_ready;
  logic acq_cram_valid;
  logic [CODE_DW-1:0] acq_cram_data;

  // LOCK MONITOR AND RECOVERY
  logic rep_valid;
  loop_rep_t rep;
  lock_entry_t [NUM_CHANNELS-1:0] mode;
  logic lock_we;
  logic [CH_W-1:0] lock_ch;
  lock_cfg_t lock_cfg;
  logic lock_start;
  logic lprof_we;
  logic [LPROF_W-1:0] lprof_idx;
  lock_prof_t lprof;
  xc_cfg_t xc_cfg;
  logic [1:0][XC_ENTRIES-1:0] xc_clear;
  logic [31:0] lock_stall;
  logic stalled;
  rec_cfg_t rec_cfg;
  logic tmpl_we;
  logic tmpl_idx;
  rec_tmpl_t tmpl;
  logic snoop_upd;
  logic signed [RATE_W-1:0] snoop_carr_rate;
  logic edge_valid;
  lock_edge_t edge_data;
  logic act_valid;
  lock_act_t act;
  logic act_ready;
  logic [NUM_CHANNELS-1:0] stall_loss;
  logic peek_req;
  logic [CH_W-1:0] peek_ch;
  logic peek_ready;
  logic peek_valid;
  lock_peek_t peek;
  logic [LOCK_DROP_W-1:0] lock_drop;
  logic seq_valid;
  seq_cmd_t seq_cmd;
  logic seq_ready;
  logic acq_req_valid;
  acq_req_t acq_req;
  logic rs_ev_valid;
  event_t rs_ev;
  logic rs_ev_ready;
  logic loss_pulse;
  logic recovery_pulse;
  logic [NUM_CHANNELS-1:0] rec_req_map;
  logic [NUM_CHANNELS-1:0] rec_wait_map;
  logic [31:0] rec_ev_drop;

  // SAMPLE CAPTURE AND CROSSING
  sgn_fe_capture u_fe_capture (
      .i_fe_clk  (i_fe_clk),
      .i_fe_rst_n(fe_rst_n),
      .i_fe_l1_i (i_fe_l1_i),
      .i_fe_l1_q (i_fe_l1_q),
      .i_fe_l5_i (i_fe_l5_i),
      .i_fe_l5_q (i_fe_l5_q),
      .o_wr_valid(fe_wr_valid),
      .o_wr_entry(fe_wr_entry),
      .i_wr_full (fe_wr_full)
  );

  sgn_cdc_fifo #(
      .WIDTH($bits(fe_entry_t))
  ) u_cdc_fifo (
      .i_wr_clk  (i_fe_clk),
      .i_wr_rst_n(i_fe_rst_n),
      .o_wr_rst_n(fe_rst_n),
      .i_wr_valid(fe_wr_valid),
      .i_wr_data (fe_wr_entry),
      .o_wr_full (fe_wr_full),
      .i_rd_clk  (i_clk),
      .i_rd_rst_n(i_rst_n),
      .o_rd_valid(cdc_rd_valid),
      .o_rd_data (cdc_rd_data),
      .i_rd_ready(cond_ready)
  );

  // CONDITIONING
  sgn_sample_cond u_sample_cond (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_valid   (cdc_rd_valid),
      .i_entry   (cdc_rd_data),
      .o_ready   (cond_ready),
      .i_cfg     (fe_cfg),
      .o_valid   (cond_valid),
      .o_word    (cond_word),
      .o_stall   (cond_stall),
      .o_agc     (agc_stats),
      .o_agc_seq (agc_seq),
      .o_agc_done(agc_done)
  );

  // BLOCK SEQUENCER
  sgn_block_seq u_block_seq (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_valid           (cond_valid),
      .i_word            (cond_word),
      .i_stall           (cond_stall),
      .i_meas_arm        (meas_arm),
      .i_meas_idx        (meas_idx),
      .o_ra_start        (ra_start),
      .o_ra_slot         (ra_slot),
      .o_ra_desc         (ra_desc),
      .o_smp_valid       (smp_valid),
      .o_smp_slot        (smp_slot),
      .o_smp_off         (smp_off),
      .o_smp             (smp),
      .o_event_valid     (seq_ev_valid),
      .o_event           (seq_ev),
      .i_event_ready     (seq_ev_ready),
      .o_sample_idx      (sample_idx),
      .o_gap_pulse       (gap_pulse),
      .o_time_lost_pulse (time_lost_pulse),
      .o_stall_pulse     (stall_pulse),
      .o_gap_count       (gap_count),
      .o_gap_samples     (gap_samples),
      .o_event_drop      (event_drop),
      .o_event_drop_count(event_drop_count),
      // verilator lint_off PINCONNECTEMPTY
      // STATUS.TIME_LOST is kept sticky from the pulse.
      .o_time_lost       (),
      // verilator lint_on PINCONNECTEMPTY
      .o_meas_done       (meas_done),
      .o_word_valid      (word_valid),
      .o_word_idx        (word_idx),
      .o_word_smp        (word_smp),
      .o_word_gap        (word_gap),
      .o_word_lost       (word_lost)
  );

  // COMMAND ARBITER
  // The recovery sequencer owns the sequencer port and passes the acquisition
  // engine's arms through it.
  sgn_cmd_arbiter u_cmd_arbiter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_host_valid   (host_valid),
      .i_host_cmd     (host_cmd),
      .o_host_ready   (host_ready),
      .i_seq_valid    (seq_valid),
      .i_seq_cmd      (seq_cmd),
      .o_seq_ready    (seq_ready),
      .i_tlp_valid    (tlp_upd_valid),
      .i_tlp_cmd      (tlp_upd),
      .o_tlp_ready    (tlp_upd_ready),
      .i_ra_start     (ra_start),
      .o_cram_valid   (cram_valid),
      .o_cram_sel     (cram_sel),
      .o_cram_eng     (cram_eng),
      .o_cram_slot    (cram_slot),
      .o_cram_cfg     (cram_cfg),
      .o_cram_arm     (cram_arm),
      .o_cram_upd     (cram_upd),
      .o_cram_ofs     (cram_ofs),
      .o_cram_gen     (cram_gen),
      .o_ch_state     (ch_state),
      // verilator lint_off PINCONNECTEMPTY
      // Only sequencer and loop commands are ever discarded.
      .o_discard_pulse()
      // verilator lint_on PINCONNECTEMPTY
  );

  // CORRELATOR ARRAY
  sgn_corr_array u_corr_array (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ra_start   (ra_start),
      .i_ra_slot    (ra_slot),
      .i_ra_desc    (ra_desc),
      .i_smp_valid  (smp_valid),
      .i_smp_slot   (smp_slot),
      .i_smp_off    (smp_off),
      .i_smp        (smp),
      .i_cram_valid (cram_valid),
      .i_cram_sel   (cram_sel),
      .i_cram_eng   (cram_eng),
      .i_cram_slot  (cram_slot),
      .i_cram_cfg   (cram_cfg),
      .i_cram_arm   (cram_arm),
      .i_cram_upd   (cram_upd),
      .i_cram_ofs   (cram_ofs),
      .i_cram_gen   (cram_gen),
      .i_code_we    (code_we),
      .i_code_addr  (code_addr),
      .i_code_wdata (code_wdata),
      .o_code_wready(code_wready),
      .i_acq_rd     (acq_cram_rd),
      .i_acq_addr   (acq_cram_addr),
      .o_acq_ready  (acq_cram_ready),
      .o_acq_valid  (acq_cram_valid),
      .o_acq_data   (acq_cram_data),
      .o_dump_valid (eng_dump_valid),
      .o_dump       (eng_dump),
      .i_dump_pop   (eng_dump_pop),
      .o_lost_valid (eng_lost_valid),
      .o_lost       (eng_lost),
      .o_snap_valid (snap_valid),
      .o_snap       (snap)
  );

  // DUMP COLLECTOR
  sgn_dump_collect u_dump_collect (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_dump_valid      (eng_dump_valid),
      .i_dump            (eng_dump),
      .o_dump_pop        (eng_dump_pop),
      .i_lost_valid      (eng_lost_valid),
      .i_lost            (eng_lost),
      .o_dq_valid        (dq_valid),
      .o_dq_dump         (dq_dump),
      .i_dq_pop          (dq_pop),
      .o_event_valid     (col_ev_valid),
      .o_event           (col_ev),
      .i_event_ready     (col_ev_ready),
      .o_lost_pulse      (lost_pulse),
      .o_dump_lost_count (dump_lost_count),
      .o_event_drop      (dump_event_drop),
      .o_event_drop_count(dump_event_drop_count)
  );

  // LOOP PROCESSOR
  // The loop processor sees every command RAM write of an arm group (with its
  // rates) and of a configuration group (with its band).
  assign snoop_arm = cram_valid && (cram_sel == CRAM_ARM);
  assign snoop_cfg = cram_valid && (cram_sel == CRAM_CFG);
  assign snoop_ch  = CH_W'(cram_eng) * CH_W'(CH_PER_ENGINE) + CH_W'(cram_slot);

  sgn_tlp u_tlp (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dq_valid       (dq_valid),
      .i_dq_dump        (dq_dump),
      .o_dq_pop         (dq_pop),
      .o_rec_valid      (rec_dump_valid),
      .o_rec_dump       (rec_dump),
      .i_rec_pop        (rec_dump_pop),
      .i_corr_en        (dma_cfg.corr_en),
      .i_snoop_arm      (snoop_arm),
      .i_snoop_cfg      (snoop_cfg),
      .i_snoop_ch       (snoop_ch),
      .i_snoop_carr_rate(cram_arm.carr_rate),
      .i_snoop_code_rate(cram_arm.code_rate),
      .i_snoop_band     (cram_cfg.band),
      .o_upd_valid      (tlp_upd_valid),
      .o_upd            (tlp_upd),
      .i_upd_ready      (tlp_upd_ready),
      .i_loop_we        (loop_we),
      .i_loop_ch        (loop_ch),
      .i_loop_cfg       (loop_cfg),
      .i_prof_we        (prof_we),
      .i_prof_idx       (prof_idx),
      .i_prof           (prof),
      .i_aid_l1         (aid_l1),
      .i_aid_l5         (aid_l5),
      .i_edge_valid     (edge_valid),
      .i_edge           (edge_data),
      .o_rep_valid      (rep_valid),
      .o_rep            (rep),
      .o_lock           (mode)
  );

  // MEASUREMENT LATCH
  sgn_meas_latch u_meas_latch (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_cfg       (meas_cfg),
      .i_load      (meas_load),
      .i_oneshot   (meas_oneshot),
      .i_index     (meas_index),
      .o_status    (meas_status),
      .o_meas_arm  (meas_arm),
      .o_meas_idx  (meas_idx),
      .i_meas_done (meas_done),
      .i_snap_valid(snap_valid),
      .i_snap      (snap),
      .i_lock      (lock),
      .o_rec_valid (meas_rec_valid),
      .o_rec       (meas_rec),
      .i_rec_pop   (meas_rec_pop)
  );

  // RECORD WRITER
  sgn_rec_writer u_rec_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dq_valid    (rec_dump_valid),
      .i_dq_dump     (rec_dump),
      .o_dq_pop      (rec_dump_pop),
      .i_meas_valid  (meas_rec_valid),
      .i_meas_rec    (meas_rec),
      .o_meas_pop    (meas_rec_pop),
      .i_acq_valid   (acq_rec_valid),
      .i_acq_rec     (acq_rec),
      .o_acq_pop     (acq_rec_pop),
      .i_seq_ev_valid(seq_ev_valid),
      .i_seq_ev      (seq_ev),
      .o_seq_ev_ready(seq_ev_ready),
      .i_col_ev_valid(col_ev_valid),
      .i_col_ev      (col_ev),
      .o_col_ev_ready(col_ev_ready),
      .i_rs_ev_valid (rs_ev_valid),
      .i_rs_ev       (rs_ev),
      .o_rs_ev_ready (rs_ev_ready),
      .i_cfg         (dma_cfg),
      .o_status      (dma_status),
      .o_rec_pulse   (rec_pulse),
      .o_err_pulse   (dma_err_pulse),
      .o_drop_pulse  (rec_drop_pulse),
      .o_m_awid      (o_m_awid),
      .o_m_awaddr    (o_m_awaddr),
      .o_m_awlen     (o_m_awlen),
      .o_m_awsize    (o_m_awsize),
      .o_m_awburst   (o_m_awburst),
      .o_m_awcache   (o_m_awcache),
      .o_m_awprot    (o_m_awprot),
      .o_m_awvalid   (o_m_awvalid),
      .i_m_awready   (i_m_awready),
      .o_m_wdata     (o_m_wdata),
      .o_m_wstrb     (o_m_wstrb),
      .o_m_wlast     (o_m_wlast),
      .o_m_wvalid    (o_m_wvalid),
      .i_m_wready    (i_m_wready),
      .i_m_bid       (i_m_bid),
      .i_m_bresp     (i_m_bresp),
      .i_m_bvalid    (i_m_bvalid),
      .o_m_bready    (o_m_bready)
  );

  // INTERRUPT SOURCES
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_REC] = rec_pulse;
    irq_set[IRQ_DMA_ERR] = dma_err_pulse;
    irq_set[IRQ_REC_DROP] = rec_drop_pulse;
    irq_set[IRQ_GAP] = gap_pulse;
    irq_set[IRQ_TIME_LOST] = time_lost_pulse;
    irq_set[IRQ_DUMP_LOST] = lost_pulse;
    irq_set[IRQ_STALL] = stall_pulse;
    irq_set[IRQ_AGC] = agc_done;
    irq_set[IRQ_ACQ_DONE] = acq_done_pulse;
    irq_set[IRQ_ACQ_FULL] = acq_full_pulse;
    irq_set[IRQ_LOSS] = loss_pulse;
    irq_set[IRQ_RECOVERY] = recovery_pulse;
  end

  // REGISTERS
  sgn_regs u_regs (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_s_awaddr             (i_s_awaddr),
      .i_s_awprot             (i_s_awprot),
      .i_s_awvalid            (i_s_awvalid),
      .o_s_awready            (o_s_awready),
      .i_s_wdata              (i_s_wdata),
      .i_s_wstrb              (i_s_wstrb),
      .i_s_wvalid             (i_s_wvalid),
      .o_s_wready             (o_s_wready),
      .o_s_bresp              (o_s_bresp),
      .o_s_bvalid             (o_s_bvalid),
      .i_s_bready             (i_s_bready),
      .i_s_araddr             (i_s_araddr),
      .i_s_arprot             (i_s_arprot),
      .i_s_arvalid            (i_s_arvalid),
      .o_s_arready            (o_s_arready),
      .o_s_rdata              (o_s_rdata),
      .o_s_rresp              (o_s_rresp),
      .o_s_rvalid             (o_s_rvalid),
      .i_s_rready             (i_s_rready),
      .o_host_valid           (host_valid),
      .o_host_cmd             (host_cmd),
      .i_host_ready           (host_ready),
      .i_ch_state             (ch_state),
      .o_code_we              (code_we),
      .o_code_addr            (code_addr),
      .o_code_wdata           (code_wdata),
      .i_code_wready          (code_wready),
      .o_fe_cfg               (fe_cfg),
      .o_loop_we              (loop_we),
      .o_loop_ch              (loop_ch),
      .o_loop_cfg             (loop_cfg),
      .o_prof_we              (prof_we),
      .o_prof_idx             (prof_idx),
      .o_prof                 (prof),
      .o_aid_l1               (aid_l1),
      .o_aid_l5               (aid_l5),
      .o_meas_cfg             (meas_cfg),
      .o_meas_load            (meas_load),
      .o_meas_oneshot         (meas_oneshot),
      .o_meas_index           (meas_index),
      .i_meas_status          (meas_status),
      .o_acq_cfg              (acq_cfg),
      .o_acq_push             (acq_push),
      .o_acq_push_job         (acq_push_job),
      .i_acq_status           (acq_status),
      .i_acq_last_rec         (acq_last_rec),
      .o_lock_we              (lock_we),
      .o_lock_ch              (lock_ch),
      .o_lock_cfg             (lock_cfg),
      .o_lock_start           (lock_start),
      .o_lprof_we             (lprof_we),
      .o_lprof_idx            (lprof_idx),
      .o_lprof                (lprof),
      .o_xc_cfg               (xc_cfg),
      .o_xc_clear             (xc_clear),
      .o_lock_stall           (lock_stall),
      .o_rec_cfg              (rec_cfg),
      .o_tmpl_we              (tmpl_we),
      .o_tmpl_idx             (tmpl_idx),
      .o_tmpl                 (tmpl),
      .i_lock                 (lock),
      .i_lock_drop            (lock_drop),
      .i_rec_ev_drop          (rec_ev_drop),
      .i_rec_req_map          (rec_req_map),
      .i_rec_wait_map         (rec_wait_map),
      .o_dma_cfg              (dma_cfg),
      .i_sample_idx           (sample_idx),
      .i_gap_count            (gap_count),
      .i_gap_samples          (gap_samples),
      .i_dump_lost            (dump_lost_count),
      .i_event_drop           (event_drop),
      .i_event_drop_count     (event_drop_count),
      .i_dump_event_drop      (dump_event_drop),
      .i_dump_event_drop_count(dump_event_drop_count),
      .i_agc                  (agc_stats),
      .i_agc_seq              (agc_seq),
      .i_dma_status           (dma_status),
      .i_irq_set              (irq_set),
      .o_irq                  (o_irq),
      .o_stalled              (stalled)
  );

  // ACQUISITION ENGINE
  // A host ASSIGN, ARM or STOP accepted for a channel clears its narrow
  // request and the sequencer's requests for it.
  assign acq_clear_valid = host_valid && host_ready &&
      ((host_cmd.op == CMD_ASSIGN) || (host_cmd.op == CMD_ARM) || (host_cmd.op == CMD_STOP));

  sgn_acq u_acq (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_word_valid (word_valid),
      .i_word_idx   (word_idx),
      .i_word_smp   (word_smp),
      .i_word_gap   (word_gap),
      .i_word_lost  (word_lost),
      .i_cfg        (acq_cfg),
      .i_aid_l1     (aid_l1),
      .i_push       (acq_push),
      .i_push_job   (acq_push_job),
      .i_ch_state   (ch_state),
      .i_req_valid  (acq_req_valid),
      .i_req        (acq_req),
      .i_clear_valid(acq_clear_valid),
      .i_clear_ch   (host_cmd.ch),
      .o_cram_rd    (acq_cram_rd),
      .o_cram_addr  (acq_cram_addr),
      .i_cram_ready (acq_cram_ready),
      .i_cram_valid (acq_cram_valid),
      .i_cram_data  (acq_cram_data),
      .o_arm_valid  (acq_arm_valid),
      .o_arm        (acq_arm),
      .i_arm_ready  (acq_arm_ready),
      .o_rec_valid  (acq_rec_valid),
      .o_rec        (acq_rec),
      .i_rec_pop    (acq_rec_pop),
      .o_last_rec   (acq_last_rec),
      .o_status     (acq_status),
      .o_done_pulse (acq_done_pulse),
      .o_full_pulse (acq_full_pulse)
  );

  // LOCK MONITOR
  // The lock monitor and the sequencer see every command RAM write of a
  // configuration, arm or update group, with the fields they keep.
  assign snoop_upd = cram_valid && (cram_sel == CRAM_UPD);
  assign snoop_carr_rate = (cram_sel == CRAM_UPD) ? cram_upd.carr_rate : cram_arm.carr_rate;

  sgn_lock_mon u_lock_mon (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_rep_valid       (rep_valid),
      .i_rep             (rep),
      .i_cfg_we          (lock_we),
      .i_cfg_ch          (lock_ch),
      .i_cfg             (lock_cfg),
      .i_prof_we         (lprof_we),
      .i_prof_idx        (lprof_idx),
      .i_prof            (lprof),
      .i_xc_cfg          (xc_cfg),
      .i_xc_clear        (xc_clear),
      .i_stall           (stalled),
      .i_stall_limit     (lock_stall),
      .i_loop_we         (loop_we),
      .i_loop_ch         (loop_ch),
      .i_snoop_cfg       (snoop_cfg),
      .i_snoop_arm       (snoop_arm),
      .i_snoop_upd       (snoop_upd),
      .i_snoop_ch        (snoop_ch),
      .i_snoop_band      (cram_cfg.band),
      .i_snoop_sec_len_m1(cram_cfg.sec_len_m1),
      .i_snoop_sec_code  (cram_cfg.sec_code),
      .i_snoop_carr_rate (snoop_carr_rate),
      .i_snoop_arm_epoch (cram_arm.epoch),
      .i_snoop_arm_sec   (cram_arm.sec_idx),
      .i_mode            (mode),
      .o_lock            (lock),
      .o_edge_valid      (edge_valid),
      .o_edge            (edge_data),
      .o_act_valid       (act_valid),
      .o_act             (act),
      .i_act_ready       (act_ready),
      .o_stall_loss      (stall_loss),
      .i_peek_valid      (peek_req),
      .i_peek_ch         (peek_ch),
      .o_peek_ready      (peek_ready),
      .o_peek_valid      (peek_valid),
      .o_peek            (peek),
      .o_drop_count      (lock_drop)
  );

  // RECOVERY SEQUENCER
  sgn_recovery_seq u_recovery_seq (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_cfg           (rec_cfg),
      .i_tmpl_we       (tmpl_we),
      .i_tmpl_idx      (tmpl_idx),
      .i_tmpl          (tmpl),
      .i_lock_we       (lock_we),
      .i_lock_ch       (lock_ch),
      .i_lock_cfg      (lock_cfg),
      .i_lock_start    (lock_start),
      .i_prof_we       (lprof_we),
      .i_prof_idx      (lprof_idx),
      .i_prof          (lprof),
      .i_acq_if        (acq_cfg.if_rate),
      .i_aid_l5        (aid_l5),
      .i_host_clear    (acq_clear_valid),
      .i_host_clear_ch (host_cmd.ch),
      .i_ch_state      (ch_state),
      .i_lock          (lock),
      .i_act_valid     (act_valid),
      .i_act           (act),
      .o_act_ready     (act_ready),
      .i_stall_loss    (stall_loss),
      .o_peek_valid    (peek_req),
      .o_peek_ch       (peek_ch),
      .i_peek_ready    (peek_ready),
      .i_peek_valid    (peek_valid),
      .i_peek          (peek),
      .i_snoop_cfg     (snoop_cfg),
      .i_snoop_ch      (snoop_ch),
      .i_snoop_chan_cfg(cram_cfg),
      .i_acq_rec_valid (acq_rec_valid),
      .i_acq_rec       (acq_rec),
      .i_acq_rec_pop   (acq_rec_pop),
      .i_sample_idx    (sample_idx),
      .o_req_valid     (acq_req_valid),
      .o_req           (acq_req),
      .i_arm_valid     (acq_arm_valid),
      .i_arm           (acq_arm),
      .o_arm_ready     (acq_arm_ready),
      .o_seq_valid     (seq_valid),
      .o_seq_cmd       (seq_cmd),
      .i_seq_ready     (seq_ready),
      .o_ev_valid      (rs_ev_valid),
      .o_ev            (rs_ev),
      .i_ev_ready      (rs_ev_ready),
      .o_loss_pulse    (loss_pulse),
      .o_recovery_pulse(recovery_pulse),
      .o_req_map       (rec_req_map),
      .o_wait_map      (rec_wait_map),
      .o_ev_drop       (rec_ev_drop)
  );

endmodule
