// AXI4-Lite register block with command staging, code RAM window and interrupts.
module sgn_regs
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // AXI4-LITE SLAVE
    input  logic [  AXIL_AW-1:0] i_s_awaddr,
    // verilator lint_off UNUSEDSIGNAL
    // Protection bits are ignored, because every register is open to every
    // access type.
    input  logic [          2:0] i_s_awprot,
    // verilator lint_on UNUSEDSIGNAL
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
    // verilator lint_off UNUSEDSIGNAL
    // Ignored for the same reason as the write protection bits.
    input  logic [          2:0] i_s_arprot,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                 i_s_arvalid,
    output logic                 o_s_arready,
    output logic [  AXIL_DW-1:0] o_s_rdata,
    output logic [          1:0] o_s_rresp,
    output logic                 o_s_rvalid,
    input  logic                 i_s_rready,

    // CHANNEL COMMANDS
    output logic                         o_host_valid,
    output host_cmd_t                    o_host_cmd,
    input  logic                         i_host_ready,
    input  chan_gen_t [NUM_CHANNELS-1:0] i_ch_state,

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
    output meas_cfg_t                o_meas_cfg,
    output logic                     o_meas_load,
    output logic                     o_meas_oneshot,
    output logic         [IDX_W-1:0] o_meas_index,
    input  meas_status_t             i_meas_status,

    // ACQUISITION
    output acq_cfg_t    o_acq_cfg,
    output logic        o_acq_push,
    output acq_job_t    o_acq_push_job,
    input  acq_status_t i_acq_status,
    input  acq_rec_t    i_acq_last_rec,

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
    input  logic      [NUM_CHANNELS-1:0] i_rec_wait_map,

    // CONFIGURATION
    output fe_cfg_t  o_fe_cfg,
    output dma_cfg_t o_dma_cfg,

    // STATUS
    input logic        [       IDX_W-1:0] i_sample_idx,
    input logic        [            31:0] i_gap_count,
    input logic        [            31:0] i_gap_samples,
    input logic        [            31:0] i_dump_lost,
    input logic                           i_event_drop,
    input logic        [EVENT_DROP_W-1:0] i_event_drop_count,
    input logic                           i_dump_event_drop,
    input logic        [EVENT_DROP_W-1:0] i_dump_event_drop_count,
    input agc_stats_t                     i_agc,
    input logic        [            31:0] i_agc_seq,
    input dma_status_t                    i_dma_status,

    // INTERRUPTS
    input  logic [IRQ_W-1:0] i_irq_set,
    output logic             o_irq,
    output logic             o_stalled   // STATUS.STALLED
);

  // INTERNAL ACCESS
  logic                 wr_valid;
  logic [  AXIL_AW-1:0] wr_addr;
  logic [  AXIL_DW-1:0] wr_data;
  logic [AXIL_DW/8-1:0] wr_strb;
  logic                 wr_defer;
  logic                 wr_resume;
  logic                 wr_hold;
  logic                 wr_hold_nxt;
  logic                 rd_sample;
  logic [  AXIL_AW-1:0] rd_addr;
  logic [  AXIL_DW-1:0] rd_value;
  logic [  AXIL_DW-1:0] file_rd_value;
  logic [  AXIL_DW-1:0] status_rd_value;
  logic [  AXIL_DW-1:0] lock_rd_value;

  // AXI4-LITE FRONT END
  sgn_regs_axil u_axil (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_s_awaddr   (i_s_awaddr),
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
      .i_s_arvalid  (i_s_arvalid),
      .o_s_arready  (o_s_arready),
      .o_s_rdata    (o_s_rdata),
      .o_s_rresp    (o_s_rresp),
      .o_s_rvalid   (o_s_rvalid),
      .i_s_rready   (i_s_rready),
      .o_wr_valid   (wr_valid),
      .o_wr_addr    (wr_addr),
      .o_wr_data    (wr_data),
      .o_wr_strb    (wr_strb),
      .i_wr_defer   (wr_defer),
      .i_wr_resume  (wr_resume),
      .i_wr_hold    (wr_hold),
      .i_wr_hold_nxt(wr_hold_nxt),
      .o_rd_sample  (rd_sample),
      .o_rd_addr    (rd_addr),
      .i_rd_value   (rd_value)
  );

  // REGISTER FILE AND COMMAND STAGING
  sgn_regs_file u_file (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (wr_valid),
      .i_wr_addr     (wr_addr),
      .i_wr_data     (wr_data),
      .i_wr_strb     (wr_strb),
      .o_wr_defer    (wr_defer),
      .o_wr_resume   (wr_resume),
      .o_wr_hold     (wr_hold),
      .o_wr_hold_nxt (wr_hold_nxt),
      .i_rd_addr     (rd_addr),
      .o_rd_value    (file_rd_value),
      .o_host_valid  (o_host_valid),
      .o_host_cmd    (o_host_cmd),
      .i_host_ready  (i_host_ready),
      .o_code_we     (o_code_we),
      .o_code_addr   (o_code_addr),
      .o_code_wdata  (o_code_wdata),
      .i_code_wready (i_code_wready),
      .o_loop_we     (o_loop_we),
      .o_loop_ch     (o_loop_ch),
      .o_loop_cfg    (o_loop_cfg),
      .o_prof_we     (o_prof_we),
      .o_prof_idx    (o_prof_idx),
      .o_prof        (o_prof),
      .o_aid_l1      (o_aid_l1),
      .o_aid_l5      (o_aid_l5),
      .o_meas_cfg    (o_meas_cfg),
      .o_meas_load   (o_meas_load),
      .o_meas_oneshot(o_meas_oneshot),
      .o_meas_index  (o_meas_index),
      .o_acq_cfg     (o_acq_cfg),
      .o_acq_push    (o_acq_push),
      .o_acq_push_job(o_acq_push_job),
      .o_fe_cfg      (o_fe_cfg),
      .o_dma_cfg     (o_dma_cfg)
  );

  // STATUS, INTERRUPTS AND READ MULTIPLEXER
  sgn_regs_status u_status (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_wr_valid             (wr_valid),
      .i_wr_addr              (wr_addr),
      .i_wr_data              (wr_data),
      .i_wr_strb              (wr_strb),
      .i_rd_sample            (rd_sample),
      .i_rd_addr              (rd_addr),
      .i_file_rd_value        (file_rd_value),
      .o_rd_value             (status_rd_value),
      .i_ch_state             (i_ch_state),
      .i_sample_idx           (i_sample_idx),
      .i_gap_count            (i_gap_count),
      .i_gap_samples          (i_gap_samples),
      .i_dump_lost            (i_dump_lost),
      .i_event_drop           (i_event_drop),
      .i_event_drop_count     (i_event_drop_count),
      .i_dump_event_drop      (i_dump_event_drop),
      .i_dump_event_drop_count(i_dump_event_drop_count),
      .i_agc                  (i_agc),
      .i_agc_seq              (i_agc_seq),
      .i_dma_status           (i_dma_status),
      .i_meas_status          (i_meas_status),
      .i_acq_status           (i_acq_status),
      .i_acq_last_rec         (i_acq_last_rec),
      .i_irq_set              (i_irq_set),
      .o_irq                  (o_irq),
      .o_stalled              (o_stalled)
  );

  // LOCK MONITOR AND RECOVERY REGISTERS
  sgn_regs_lock u_lock (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_wr_valid    (wr_valid),
      .i_wr_addr     (wr_addr),
      .i_wr_data     (wr_data),
      .i_wr_strb     (wr_strb),
      .i_rd_sample   (rd_sample),
      .i_rd_addr     (rd_addr),
      .o_rd_value    (lock_rd_value),
      .o_lock_we     (o_lock_we),
      .o_lock_ch     (o_lock_ch),
      .o_lock_cfg    (o_lock_cfg),
      .o_lock_start  (o_lock_start),
      .o_lprof_we    (o_lprof_we),
      .o_lprof_idx   (o_lprof_idx),
      .o_lprof       (o_lprof),
      .o_xc_cfg      (o_xc_cfg),
      .o_xc_clear    (o_xc_clear),
      .o_lock_stall  (o_lock_stall),
      .i_lock        (i_lock),
      .i_lock_drop   (i_lock_drop),
      .o_rec_cfg     (o_rec_cfg),
      .o_tmpl_we     (o_tmpl_we),
      .o_tmpl_idx    (o_tmpl_idx),
      .o_tmpl        (o_tmpl),
      .i_rec_ev_drop (i_rec_ev_drop),
      .i_rec_req_map (i_rec_req_map),
      .i_rec_wait_map(i_rec_wait_map)
  );

  // Each part reads zero outside its own addresses, so the parts merge by OR.
  assign rd_value = status_rd_value | lock_rd_value;

endmodule
