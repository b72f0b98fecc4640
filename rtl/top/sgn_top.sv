// Top level of the Seine-GNSS baseband.
module sgn_top
  import sgn_pkg::*;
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
  logic [IDX_W-1:0] sample_idx;
  logic gap_pulse;
  logic time_lost_pulse;
  logic stall_pulse;
  logic [31:0] gap_count;
  logic [31:0] gap_samples;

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

  // HOST AND DMA
  fe_cfg_t fe_cfg;
  dma_cfg_t dma_cfg;
  dma_status_t dma_status;
  logic rec_pulse;
  logic dma_err_pulse;
  logic rec_drop_pulse;
  logic [IRQ_W-1:0] irq_set;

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
  // The measurement latch is not built, so no measurement epoch is armed.
  sgn_block_seq u_block_seq (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_valid          (cond_valid),
      .i_word           (cond_word),
      .i_stall          (cond_stall),
      .i_meas_arm       (1'b0),
      .i_meas_idx       ('0),
      .o_ra_start       (ra_start),
      .o_ra_slot        (ra_slot),
      .o_ra_desc        (ra_desc),
      .o_smp_valid      (smp_valid),
      .o_smp_slot       (smp_slot),
      .o_smp_off        (smp_off),
      .o_smp            (smp),
      .o_event_valid    (seq_ev_valid),
      .o_event          (seq_ev),
      .o_sample_idx     (sample_idx),
      .o_gap_pulse      (gap_pulse),
      .o_time_lost_pulse(time_lost_pulse),
      .o_stall_pulse    (stall_pulse),
      .o_gap_count      (gap_count),
      .o_gap_samples    (gap_samples),
      // verilator lint_off PINCONNECTEMPTY
      // STATUS.TIME_LOST is kept sticky from the pulse, and no measurement
      // is armed, so neither output has a reader yet.
      .o_time_lost      (),
      .o_meas_done      ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // COMMAND ARBITER
  // The recovery sequencer and the loop processor are not built, so their
  // request ports are held idle.
  sgn_cmd_arbiter u_cmd_arbiter (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_host_valid   (host_valid),
      .i_host_cmd     (host_cmd),
      .o_host_ready   (host_ready),
      .i_seq_valid    (1'b0),
      .i_seq_cmd      ('0),
      // verilator lint_off PINCONNECTEMPTY
      // No requester behind these ports yet.
      .o_seq_ready    (),
      // verilator lint_on PINCONNECTEMPTY
      .i_tlp_valid    (1'b0),
      .i_tlp_cmd      ('0),
      // verilator lint_off PINCONNECTEMPTY
      // No requester behind these ports yet.
      .o_tlp_ready    (),
      // verilator lint_on PINCONNECTEMPTY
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
      .o_dump_valid (eng_dump_valid),
      .o_dump       (eng_dump),
      .i_dump_pop   (eng_dump_pop),
      .o_lost_valid (eng_lost_valid),
      .o_lost       (eng_lost),
      // verilator lint_off PINCONNECTEMPTY
      // Snapshots wait for the measurement latch.
      .o_snap_valid (),
      .o_snap       ()
      // verilator lint_on PINCONNECTEMPTY
  );

  // DUMP COLLECTOR
  sgn_dump_collect u_dump_collect (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dump_valid     (eng_dump_valid),
      .i_dump           (eng_dump),
      .o_dump_pop       (eng_dump_pop),
      .i_lost_valid     (eng_lost_valid),
      .i_lost           (eng_lost),
      .o_dq_valid       (dq_valid),
      .o_dq_dump        (dq_dump),
      .i_dq_pop         (dq_pop),
      .o_event_valid    (col_ev_valid),
      .o_event          (col_ev),
      .i_event_ready    (col_ev_ready),
      .o_lost_pulse     (lost_pulse),
      .o_dump_lost_count(dump_lost_count)
  );

  // RECORD WRITER
  sgn_rec_writer u_rec_writer (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_dq_valid    (dq_valid),
      .i_dq_dump     (dq_dump),
      .o_dq_pop      (dq_pop),
      .i_seq_ev_valid(seq_ev_valid),
      .i_seq_ev      (seq_ev),
      .i_col_ev_valid(col_ev_valid),
      .i_col_ev      (col_ev),
      .o_col_ev_ready(col_ev_ready),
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
  end

  // REGISTERS
  sgn_regs u_regs (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_s_awaddr   (i_s_awaddr),
      .i_s_awprot   (i_s_awprot),
      .i_s_awvalid  (i_s_awvalid),
      .o_s_awready  (o_s_awready),
      .i_s_wdata    (i_s_wdata),
      .i_s_wstrb    (i_s_wstrb),
      .i_s_wvalid   (i_s_wvalid),
      .o_s_wready   (o_s_wready),
      .o_s_bresp    (o_s_bresp),
      .o_s_bvalid   (o_s_bvalid),
      .i_s_bready   (i_s_bready),
      .i_s_araddr   (i_s_araddr),
      .i_s_arprot   (i_s_arprot),
      .i_s_arvalid  (i_s_arvalid),
      .o_s_arready  (o_s_arready),
      .o_s_rdata    (o_s_rdata),
      .o_s_rresp    (o_s_rresp),
      .o_s_rvalid   (o_s_rvalid),
      .i_s_rready   (i_s_rready),
      .o_host_valid (host_valid),
      .o_host_cmd   (host_cmd),
      .i_host_ready (host_ready),
      .i_ch_state   (ch_state),
      .o_code_we    (code_we),
      .o_code_addr  (code_addr),
      .o_code_wdata (code_wdata),
      .i_code_wready(code_wready),
      .o_fe_cfg     (fe_cfg),
      .o_dma_cfg    (dma_cfg),
      .i_sample_idx (sample_idx),
      .i_gap_count  (gap_count),
      .i_gap_samples(gap_samples),
      .i_dump_lost  (dump_lost_count),
      .i_agc        (agc_stats),
      .i_agc_seq    (agc_seq),
      .i_dma_status (dma_status),
      .i_irq_set    (irq_set),
      .o_irq        (o_irq)
  );

endmodule
