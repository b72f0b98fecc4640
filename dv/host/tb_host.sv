// Self-checking testbench of the register block and the record writer.
module tb_host;
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_tb_pkg::*;

  timeunit 1ps; timeprecision 1ps;

  localparam int MAX_PRINTED = 60;
  localparam int READ_LATENCY = 3;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam int SRC_DUMP = 0;
  localparam int SRC_SEQ = 1;
  localparam int SRC_COL = 2;
  localparam int SRC_MEAS = 3;
  localparam int SRC_ACQ = 4;
  localparam int SRC_RS = 5;
  localparam int NUM_SRC = 6;

  // LOOP AND MEASUREMENT REGISTERS
  localparam logic [15:0] REG_LOOP_CTRL = 16'h0490;
  localparam logic [15:0] REG_LOOP_EDGE = 16'h0494;
  localparam logic [15:0] REG_PROF_K1 = 16'h0600;  // K1, K2, K3, KF, KFA, KD1, KD2 in turn
  localparam logic [15:0] REG_PROF_FREQ_TH = 16'h061C;
  localparam logic [15:0] REG_PROF_PHASE_TH = 16'h0620;
  localparam logic [15:0] REG_PROF_CMD = 16'h0624;
  localparam logic [15:0] REG_TLP_AID_L1 = 16'h0628;
  localparam logic [15:0] REG_TLP_AID_L5 = 16'h062C;
  localparam logic [15:0] REG_MEAS_CTRL = 16'h0A00;
  localparam logic [15:0] REG_MEAS_PERIOD = 16'h0A04;
  localparam logic [15:0] REG_MEAS_INDEX_LO = 16'h0A08;
  localparam logic [15:0] REG_MEAS_INDEX_HI = 16'h0A0C;
  localparam logic [15:0] REG_MEAS_CMD = 16'h0A10;
  localparam logic [15:0] REG_MEAS_STATUS = 16'h0A14;
  localparam logic [15:0] REG_MEAS_OVERRUN = 16'h0A18;
  localparam int NUM_COEFS = 7;

  // ACQUISITION REGISTERS AND INTERRUPTS
  // The others come from sgn_tb_pkg; the staging registers are named here.
  localparam logic [15:0] REG_JOB_CODE = 16'h0C40;
  localparam logic [15:0] REG_JOB_LFSR1_A = 16'h0C44;
  localparam logic [15:0] REG_JOB_LFSR1_B = 16'h0C48;
  localparam logic [15:0] REG_JOB_LFSR2_A = 16'h0C4C;
  localparam logic [15:0] REG_JOB_LFSR2_B = 16'h0C50;
  localparam logic [15:0] REG_JOB_CODE_RATE = 16'h0C54;
  localparam logic [15:0] REG_JOB_SHAPE = 16'h0C58;
  localparam logic [15:0] REG_JOB_SCALE = 16'h0C5C;
  localparam logic [15:0] REG_JOB_CENTER = 16'h0C60;
  localparam logic [15:0] REG_JOB_STEP = 16'h0C64;
  localparam logic [15:0] REG_JOB_WINDOW = 16'h0C68;
  localparam logic [15:0] REG_JOB_THRESH = 16'h0C6C;
  localparam logic [15:0] REG_JOB_ARM = 16'h0C70;
  localparam logic [15:0] REG_JOB_CODE_RATE0 = 16'h0C74;
  localparam logic [15:0] REG_JOB_PERIOD0_LO = 16'h0C78;
  localparam logic [15:0] REG_JOB_PERIOD0_HI = 16'h0C7C;
  localparam logic [15:0] REG_JOB_PER_AID = 16'h0C80;
  localparam logic [31:0] ACQ_CTRL_AT_RESET = 32'h0000_0500;
  localparam logic [31:0] RS_RATE_AT_RESET = 32'h1115_5667;
  localparam logic [31:0] RS_PERIOD_AT_RESET = 32'h0EFC_4000;
  localparam int ACQ_FULL_BIT = 6;  // in ACQ_STATUS
  localparam int NUM_IRQ = 12;
  localparam int IRQ_BIT_ACQ_DONE = 8;
  localparam int IRQ_BIT_ACQ_FULL = 9;
  localparam logic [31:0] IRQ_ALL = 32'h0000_0FFF;
  localparam logic [7:0] TYPE_ACQ = 8'h04;

  // LOCK MONITOR AND RECOVERY REGISTERS
  localparam logic [15:0] REG_REC_CTRL = 16'h0E00;
  localparam logic [15:0] REG_LOCK_STALL = 16'h0E04;
  localparam logic [15:0] REG_LOCK_DROP = 16'h0E08;
  localparam logic [15:0] REG_REC_EVENT_DROP = 16'h0E0C;
  localparam logic [15:0] REG_LOCK_CFG = 16'h0E10;
  localparam logic [15:0] REG_LOCK_CODE_OFS = 16'h0E14;
  localparam logic [15:0] REG_LPROF_CN0 = 16'h0E20;
  localparam logic [15:0] REG_LPROF_OUT = 16'h0E24;
  localparam logic [15:0] REG_LPROF_HOLD = 16'h0E28;
  localparam logic [15:0] REG_LPROF_SLIP = 16'h0E2C;
  localparam logic [15:0] REG_LPROF_SP = 16'h0E30;
  localparam logic [15:0] REG_LPROF_SLEW = 16'h0E34;
  localparam logic [15:0] REG_LPROF_CMD = 16'h0E38;
  localparam logic [15:0] REG_XC_CTRL = 16'h0E40;
  localparam logic [15:0] REG_XC_GAP = 16'h0E44;
  localparam logic [15:0] REG_XC_TOL = 16'h0E48;
  localparam logic [15:0] REG_XC_MOD = 16'h0E4C;
  localparam logic [15:0] REG_XC_INV = 16'h0E50;
  localparam logic [15:0] REG_XC_BIT = 16'h0E54;
  localparam logic [15:0] REG_XC_TABLE = 16'h0E58;  // L1_A, L1_B, L5_A, L5_B in turn
  localparam logic [15:0] REG_REC_L5_IF = 16'h0E80;
  localparam logic [15:0] REG_REC_L5_CODE_RATE0 = 16'h0E84;
  localparam logic [15:0] REG_REC_L5_PERIOD0_LO = 16'h0E88;
  localparam logic [15:0] REG_REC_L5_PERIOD0_HI = 16'h0E8C;
  localparam logic [15:0] REG_REC_L5_PER_AID = 16'h0E90;
  localparam logic [15:0] REG_TMPL_SHAPE = 16'h0EA0;
  localparam logic [15:0] REG_TMPL_WARM = 16'h0EA4;
  localparam logic [15:0] REG_TMPL_SCALE = 16'h0EA8;
  localparam logic [15:0] REG_TMPL_STEP = 16'h0EAC;
  localparam logic [15:0] REG_TMPL_THRESH = 16'h0EB0;
  localparam logic [15:0] REG_TMPL_CODE_RATE = 16'h0EB4;
  localparam logic [15:0] REG_TMPL_CODE_RATE0 = 16'h0EB8;
  localparam logic [15:0] REG_TMPL_PERIOD0_LO = 16'h0EBC;
  localparam logic [15:0] REG_TMPL_PERIOD0_HI = 16'h0EC0;
  localparam logic [15:0] REG_TMPL_PER_AID = 16'h0EC4;
  localparam logic [15:0] REG_TMPL_CMD = 16'h0EC8;
  localparam logic [15:0] REG_REC_REQ_LO = 16'h0ED0;
  localparam logic [15:0] REG_REC_REQ_HI = 16'h0ED4;
  localparam logic [15:0] REG_REC_WAIT_LO = 16'h0ED8;
  localparam logic [15:0] REG_REC_WAIT_HI = 16'h0EDC;
  localparam logic [15:0] REG_LOCK_STATE = 16'h0F00;
  localparam logic [31:0] XC_CTRL_AT_RESET = 32'h1804_1C20;
  localparam logic [31:0] XC_BIT_AT_RESET = 32'd1_227_600;
  localparam logic [31:0] L5_CODE_RATE0_AT_RESET = 32'h2AAA_AAAB;
  localparam logic [31:0] L5_PERIOD0_LO_AT_RESET = 32'hEFC4_0000;
  localparam int NUM_LPROF_REGS = 6;  // LPROF_CN0 to LPROF_SLEW
  localparam int NUM_TMPL_REGS = 10;  // TMPL_SHAPE to TMPL_PER_AID

  // CLOCK AND RESET
  logic clk = 1'b0;
  initial begin
    #1000;
    forever begin
      #1357 clk = 1'b1;
      #1358 clk = 1'b0;
    end
  end
  logic   rst_n = 1'b0;
  longint cycle = 0;
  always @(posedge clk) cycle++;

  // AXI4-LITE
  logic [15:0] s_awaddr;
  logic [2:0] s_awprot;
  logic s_awvalid;
  logic s_awready;
  logic [31:0] s_wdata;
  logic [3:0] s_wstrb;
  logic s_wvalid;
  logic s_wready;
  logic [1:0] s_bresp;
  logic s_bvalid;
  logic s_bready;
  logic [15:0] s_araddr;
  logic [2:0] s_arprot;
  logic s_arvalid;
  logic s_arready;
  logic [31:0] s_rdata;
  logic [1:0] s_rresp;
  logic s_rvalid;
  logic s_rready;

  // AXI4 MASTER
  logic [AXI_IDW-1:0] m_awid;
  logic [AXI_AW-1:0] m_awaddr;
  logic [7:0] m_awlen;
  logic [2:0] m_awsize;
  logic [1:0] m_awburst;
  logic [3:0] m_awcache;
  logic [2:0] m_awprot;
  logic m_awvalid;
  logic m_awready;
  logic [AXI_DW-1:0] m_wdata;
  logic [AXI_DW/8-1:0] m_wstrb;
  logic m_wlast;
  logic m_wvalid;
  logic m_wready;
  logic [AXI_IDW-1:0] m_bid;
  logic [1:0] m_bresp;
  logic m_bvalid;
  logic m_bready;

  // UNIT-SIDE STUBS
  logic host_valid;
  host_cmd_t host_cmd;
  logic host_ready = 1'b1;
  chan_gen_t [NUM_CHANNELS-1:0] ch_state = '0;
  logic code_we;
  logic [CODE_AW-1:0] code_addr;
  logic [CODE_DW-1:0] code_wdata;
  logic code_wready = 1'b1;
  fe_cfg_t fe_cfg;
  dma_cfg_t dma_cfg;
  logic loop_we;
  logic [CH_W-1:0] loop_ch;
  loop_cfg_t loop_cfg;
  logic prof_we;
  logic [PROF_W-1:0] prof_idx;
  loop_prof_t prof;
  logic [AID_W-1:0] aid_l1;
  logic [AID_W-1:0] aid_l5;
  meas_cfg_t meas_cfg;
  logic meas_load;
  logic meas_oneshot;
  logic [IDX_W-1:0] meas_index;
  meas_status_t meas_status_in = '0;
  dma_status_t dma_status;
  logic [IDX_W-1:0] sample_idx = '0;
  logic [31:0] gap_count_in = '0;
  logic [31:0] gap_samples_in = '0;
  logic [31:0] dump_lost_in = '0;
  logic event_drop_in = 1'b0;
  logic [EVENT_DROP_W-1:0] event_drop_count_in = '0;
  logic dump_event_drop_in = 1'b0;
  logic [EVENT_DROP_W-1:0] dump_event_drop_count_in = '0;
  agc_stats_t agc = '0;
  logic [31:0] agc_seq = '0;
  logic [IRQ_W-1:0] irq_stub = '0;  // GAP, TIME_LOST, DUMP_LOST, STALL and AGC sources
  logic [IRQ_W-1:0] irq_next = '0;  // pulses for the next cycle
  logic [IRQ_W-1:0] irq_set;
  logic irq;
  logic rec_pulse;
  logic err_pulse;
  logic drop_pulse;
  logic dq_valid = 1'b0;
  dump_t dq_dump = '0;
  logic dq_pop;
  logic seq_ev_valid = 1'b0;
  event_t seq_ev = '0;
  logic seq_ev_ready;
  logic col_ev_valid = 1'b0;
  event_t col_ev = '0;
  logic col_ev_ready;
  logic rs_ev_valid = 1'b0;
  event_t rs_ev = '0;
  logic rs_ev_ready;
  logic meas_src_valid = 1'b0;
  meas_rec_t meas_src_rec = '0;
  logic meas_src_pop;
  acq_cfg_t acq_cfg;
  logic acq_push;
  acq_job_t acq_push_job;
  acq_status_t acq_status_in = '0;
  acq_rec_t acq_last_rec_in = '0;
  logic acq_src_valid = 1'b0;
  acq_rec_t acq_src_rec = '0;
  logic acq_src_pop;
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
  lock_entry_t [NUM_CHANNELS-1:0] lock_in = '0;
  logic [31:0] lock_drop_in = '0;
  rec_cfg_t rec_cfg;
  logic tmpl_we;
  logic tmpl_idx;
  rec_tmpl_t tmpl;
  logic [31:0] rec_ev_drop_in = '0;
  logic [NUM_CHANNELS-1:0] rec_req_in = '0;
  logic [NUM_CHANNELS-1:0] rec_wait_in = '0;

  always_comb begin
    irq_set = irq_stub;
    irq_set[IRQ_REC] = rec_pulse;
    irq_set[IRQ_DMA_ERR] = err_pulse;
    irq_set[IRQ_REC_DROP] = drop_pulse;
  end

  sgn_regs u_regs (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_s_awaddr        (s_awaddr),
      .i_s_awprot        (s_awprot),
      .i_s_awvalid       (s_awvalid),
      .o_s_awready       (s_awready),
      .i_s_wdata         (s_wdata),
      .i_s_wstrb         (s_wstrb),
      .i_s_wvalid        (s_wvalid),
      .o_s_wready        (s_wready),
      .o_s_bresp         (s_bresp),
      .o_s_bvalid        (s_bvalid),
      .i_s_bready        (s_bready),
      .i_s_araddr        (s_araddr),
      .i_s_arprot        (s_arprot),
      .i_s_arvalid       (s_arvalid),
      .o_s_arready       (s_arready),
      .o_s_rdata         (s_rdata),
      .o_s_rresp         (s_rresp),
      .o_s_rvalid        (s_rvalid),
      .i_s_rready        (s_rready),
      .o_host_valid      (host_valid),
      .o_host_cmd        (host_cmd),
      .i_host_ready      (host_ready),
      .i_ch_state        (ch_state),
      .o_code_we         (code_we),
      .o_code_addr       (code_addr),
      .o_code_wdata      (code_wdata),
      .i_code_wready     (code_wready),
      .o_fe_cfg          (fe_cfg),
      .o_loop_we         (loop_we),
      .o_loop_ch         (loop_ch),
      .o_loop_cfg        (loop_cfg),
      .o_prof_we         (prof_we),
      .o_prof_idx        (prof_idx),
      .o_prof            (prof),
      .o_aid_l1          (aid_l1),
      .o_aid_l5          (aid_l5),
      .o_meas_cfg        (meas_cfg),
      .o_meas_load       (meas_load),
      .o_meas_oneshot    (meas_oneshot),
      .o_meas_index      (meas_index),
      .i_meas_status     (meas_status_in),
      .o_acq_cfg         (acq_cfg),
      .o_acq_push        (acq_push),
      .o_acq_push_job    (acq_push_job),
      .i_acq_status      (acq_status_in),
      .i_acq_last_rec    (acq_last_rec_in),
      .o_lock_we         (lock_we),
      .o_lock_ch         (lock_ch),
      .o_lock_cfg        (lock_cfg),
      .o_lock_start      (lock_start),
      .o_lprof_we        (lprof_we),
      .o_lprof_idx       (lprof_idx),
      .o_lprof           (lprof),
      .o_xc_cfg          (xc_cfg),
      .o_xc_clear        (xc_clear),
      .o_lock_stall      (lock_stall),
      .i_lock            (lock_in),
      .i_lock_drop       (lock_drop_in),
      .o_rec_cfg         (rec_cfg),
      .o_tmpl_we         (tmpl_we),
      .o_tmpl_idx        (tmpl_idx),
      .o_tmpl            (tmpl),
      .i_rec_ev_drop     (rec_ev_drop_in),
      .i_rec_req_map     (rec_req_in),
      .i_rec_wait_map    (rec_wait_in),
      .o_dma_cfg         (dma_cfg),
      .i_sample_idx      (sample_idx),
      .i_gap_count       (gap_count_in),
      .i_gap_samples     (gap_samples_in),
      .i_dump_lost       (dump_lost_in),
      .i_event_drop      (event_drop_in),
      .i_event_drop_count(event_drop_count_in),
      .i_dump_event_drop(dump_event_drop_in),
      .i_dump_event_drop_count(dump_event_drop_count_in),
      .i_agc             (agc),
      .i_agc_seq         (agc_seq),
      .i_dma_status      (dma_status),
      .i_irq_set         (irq_set),
      .o_irq             (irq)
  );

  sgn_rec_writer u_rec_writer (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_dq_valid    (dq_valid),
      .i_dq_dump     (dq_dump),
      .o_dq_pop      (dq_pop),
      .i_meas_valid  (meas_src_valid),
      .i_meas_rec    (meas_src_rec),
      .o_meas_pop    (meas_src_pop),
      .i_acq_valid   (acq_src_valid),
      .i_acq_rec     (acq_src_rec),
      .o_acq_pop     (acq_src_pop),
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
      .o_err_pulse   (err_pulse),
      .o_drop_pulse  (drop_pulse),
      .o_m_awid      (m_awid),
      .o_m_awaddr    (m_awaddr),
      .o_m_awlen     (m_awlen),
      .o_m_awsize    (m_awsize),
      .o_m_awburst   (m_awburst),
      .o_m_awcache   (m_awcache),
      .o_m_awprot    (m_awprot),
      .o_m_awvalid   (m_awvalid),
      .i_m_awready   (m_awready),
      .o_m_wdata     (m_wdata),
      .o_m_wstrb     (m_wstrb),
      .o_m_wlast     (m_wlast),
      .o_m_wvalid    (m_wvalid),
      .i_m_wready    (m_wready),
      .i_m_bid       (m_bid),
      .i_m_bresp     (m_bresp),
      .i_m_bvalid    (m_bvalid),
      .o_m_bready    (m_bready)
  );

  sgn_tb_axil_master u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awaddr (s_awaddr),
      .o_awprot (s_awprot),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .i_bresp  (s_bresp),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .o_araddr (s_araddr),
      .o_arprot (s_arprot),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready)
  );

  sgn_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_awcache(m_awcache),
      .i_awprot (m_awprot),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready)
  );

  // CHECK COUNTS
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      if (checks_failed <= MAX_PRINTED) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // HOST ACCESSES
  task automatic reg_write(input logic [15:0] addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, input int want = RESP_OKAY);
    int status;
    u_host.write(addr, data, status, strb);
    check(status == want, $sformatf("write %h: response %0d, expected %0d", addr, status, want));
  endtask

  task automatic reg_read(input logic [15:0] addr, output logic [31:0] data,
                          input int want = RESP_OKAY);
    int status;
    u_host.read(addr, data, status);
    check(status == want, $sformatf("read %h: response %0d, expected %0d", addr, status, want));
  endtask

  task automatic reg_expect(input logic [15:0] addr, input logic [31:0] want,
                            input string what = "");
    logic [31:0] data;
    reg_read(addr, data);
    check(data === want, $sformatf("read %h%s: %h, expected %h", addr, what, data, want));
  endtask

  // AXI4-LITE TIMING MONITOR
  // The read data follows the address handshake by exactly READ_LATENCY
  // cycles, and a write takes effect in the cycle after both halves are held.
  longint ar_cycle = -1;
  bit r_waiting = 0;
  bit aw_held = 0;
  bit w_held = 0;
  longint write_held_cycle = -1;  // cycle at which both halves were last held
  int irq_set_on_write = -1;  // interrupt bit to set in the cycle a write takes effect
  bit event_drop_on_write = 0;  // event drop pulse in the cycle a write takes effect
  bit event_drop_next = 0;
  bit dump_event_drop_next = 0;
  longint b_cycle = -1;  // last write response handshake

  always @(posedge clk) begin
    if (!rst_n) begin
      r_waiting = 0;
      aw_held   = 0;
      w_held    = 0;
    end else begin
      if (r_waiting && s_rvalid) begin
        check(cycle == ar_cycle + READ_LATENCY, $sformatf(
              "read data %0d cycles after the address, expected %0d", cycle - ar_cycle, READ_LATENCY
              ));
        r_waiting = 0;
      end
      if (s_arvalid && s_arready) begin
        ar_cycle  = cycle;
        r_waiting = 1;
      end
      if (s_awvalid && s_awready) aw_held = 1;
      if (s_wvalid && s_wready) w_held = 1;
      if (aw_held && w_held) begin
        aw_held = 0;
        w_held = 0;
        write_held_cycle = cycle;
        if (irq_set_on_write >= 0) begin
          irq_next[irq_set_on_write] = 1'b1;
          irq_set_on_write = -1;
        end
        if (event_drop_on_write) begin
          event_drop_next = 1;
          event_drop_on_write = 0;
        end
      end
      if (s_bvalid && s_bready) b_cycle = cycle;

      // Writes wait while a command or a code RAM word is pending.
      if ((host_valid && !host_ready) || (code_we && !code_wready))
        check(!s_awready && !s_wready, "write channel ready while a command or word is pending");
    end
    irq_stub <= rst_n ? irq_next : '0;
    irq_next = '0;
    event_drop_in <= rst_n && event_drop_next;
    event_drop_next = 0;
    dump_event_drop_in <= rst_n && dump_event_drop_next;
    dump_event_drop_next = 0;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("FAIL cycle %0d: cycle watchdog", cycle);
      checks_failed++;
      finish_run();
    end
  end

  // READY AROUND RESET
  // The readies are flops cleared by reset, so they are low from the second
  // reset edge through the first cycle after release and high in the second.
  bit rst_n_q = 1;  // no check before the first reset edge
  bit rst_n_qq = 1;
  longint release_cycle = -1;  // first edge that samples rst_n high
  int releases_seen = 0;

  always @(posedge clk) begin
    if (!rst_n && !rst_n_q)
      check(!s_awready && !s_wready && !s_arready, "ready while i_rst_n is low");
    if (rst_n && !rst_n_q) begin
      release_cycle = cycle;
      releases_seen++;
      check(!s_awready && !s_wready && !s_arready, $sformatf(
            "ready in the first cycle after reset (aw %0b w %0b ar %0b)",
            s_awready,
            s_wready,
            s_arready
            ));
    end
    if (rst_n && rst_n_q && !rst_n_qq)
      check(s_awready && s_wready && s_arready, $sformatf(
            "ready in the second cycle after reset (aw %0b w %0b ar %0b)",
            s_awready,
            s_wready,
            s_arready
            ));
    rst_n_qq = rst_n_q;
    rst_n_q  = rst_n;
  end

  // An access presented in the first cycle after reset is taken one cycle
  // late and completes.
  task automatic check_first_access(input string when, input int rstatus, input logic [31:0] data,
                                    input logic [31:0] want, input int wstatus = RESP_OKAY);
    check(ar_cycle == release_cycle + 1, $sformatf(
          "read address taken %0d cycles after the release %s, expected 1",
          ar_cycle - release_cycle,
          when
          ));
    check(rstatus == RESP_OKAY && data == want, $sformatf(
          "read in the first cycle after %s: response %0d data %h", when, rstatus, data));
    check(wstatus == RESP_OKAY, $sformatf("write in the first cycle after %s", when));
  endtask

  task automatic pulse_irq(int bit_index);
    @(posedge clk);
    irq_next[bit_index] = 1'b1;
    repeat (3) @(posedge clk);
  endtask

  task automatic pulse_event_drop();
    @(posedge clk);
    event_drop_next = 1;
    repeat (3) @(posedge clk);
  endtask

  task automatic pulse_dump_event_drop();
    @(posedge clk);
    dump_event_drop_next = 1;
    repeat (3) @(posedge clk);
  endtask

  // RECORD SOURCES AND EXPECTED RECORDS
  typedef struct {
    logic [63:0] words[8];
    int unit_count;
    int order;  // records presented before it, for serial checks
    bit serial;
  } rec_t;

  rec_t expected[NUM_SRC][$];
  int match_from[NUM_SRC];
  int presented = 0;  // records presented since reset, dropped ones included
  int written = 0;  // records found in the ring
  int serial_mode = 0;
  logic [NUM_CHANNELS-1:0] corr_en_mirror = '0;
  bit event_en_mirror = 0;
  dump_t dump_queue[$];
  int dumps_popped = 0;
  int events_sent[NUM_SRC];
  longint last_pop = -10;

  function automatic logic [63:0] header(logic [7:0] rtype, logic [7:0] unit_count, logic [7:0] ch,
                                         logic [7:0] tag, logic [15:0] info);
    return {info, 16'h0000, tag, ch, unit_count, rtype};
  endfunction

  function automatic rec_t dump_record(dump_t dump);
    rec_t rec;
    rec.unit_count = CORR_REC_UNITS;
    rec.words[0] = header(8'(REC_CORR), 8'(CORR_REC_UNITS), 8'(dump.ch), dump.tag,
                          {1'b0, dump.flags, dump.epoch[7:0]});
    rec.words[1] = {dump.flag_cnt, dump.idx};
    for (int tap = 0; tap < NUM_TAPS; tap++)
    rec.words[2+tap] = {
      {(32 - ACC_W) {dump.acc[tap].q[ACC_W-1]}},
      dump.acc[tap].q,
      {(32 - ACC_W) {dump.acc[tap].i[ACC_W-1]}},
      dump.acc[tap].i
    };
    return rec;
  endfunction

  function automatic rec_t event_record(event_t ev);
    rec_t rec;
    rec.unit_count = EVENT_REC_UNITS;
    rec.words[0] = header(
        8'(REC_EVENT),
        8'(EVENT_REC_UNITS),
        ev.ch_valid ? 8'(ev.ch) : REC_NO_CHANNEL,
        ev.tag,
        {
          8'h00, ev.code
        }
    );
    rec.words[1] = {16'h0000, ev.idx};
    rec.words[2] = {32'h0000_0000, ev.arg};
    rec.words[3] = 64'h0;
    for (int i = 4; i < 8; i++) rec.words[i] = 64'h0;
    return rec;
  endfunction

  function automatic void present(int src, rec_t rec);
    rec.order  = presented;
    rec.serial = serial_mode != 0;
    expected[src].push_back(rec);
    presented++;
  endfunction

  function automatic dump_t random_dump(bit enabled_only);
    dump_t dump;
    int ch;
    dump = '0;
    do ch = $urandom_range(NUM_CHANNELS - 1, 0); while (enabled_only && !corr_en_mirror[ch]);
    dump.ch = CH_W'(ch);
    dump.tag = 8'($urandom);
    dump.epoch = 16'($urandom);
    dump.idx = {16'($urandom), 32'($urandom)};
    dump.flag_cnt = 16'($urandom);
    dump.flags = 7'($urandom);
    for (int tap = 0; tap < NUM_TAPS; tap++) begin
      dump.acc[tap].i = ACC_W'($urandom);
      dump.acc[tap].q = ACC_W'($urandom);
    end
    return dump;
  endfunction

  function automatic event_t random_rs_event();
    event_t ev;
    ev = '0;
    ev.idx = {16'($urandom), 32'($urandom)};
    ev.code = event_code_e'($urandom_range(int'(EV_SEC_SYNC), int'(EV_LOSS)));
    ev.ch = CH_W'($urandom_range(NUM_CHANNELS - 1, 0));
    ev.ch_valid = 1;
    ev.tag = 8'($urandom);
    ev.arg = 32'($urandom_range(255, 0));
    return ev;
  endfunction

  function automatic event_t random_event(bit collector);
    event_t ev;
    ev = '0;
    ev.idx = {16'($urandom), 32'($urandom)};
    if (collector) begin
      ev.code = EV_DUMP_LOST;
      ev.ch = CH_W'($urandom_range(NUM_CHANNELS - 1, 0));
      ev.ch_valid = 1;
      ev.tag = 8'($urandom);
      ev.arg = 32'($urandom);
    end else begin
      case ($urandom_range(
          2, 0
      ))
        0: ev.code = EV_GAP;
        1: ev.code = EV_TIME_LOST;
        default: ev.code = EV_STALL;
      endcase
      ev.arg = (ev.code == EV_STALL) ? 32'd0 : 32'($urandom_range(300, 0));
    end
    return ev;
  endfunction

  // Dump queue head and the three event sources, taken on the writer's
  // handshakes.
  event_t col_queue[$];
  event_t seq_requests[$];
  event_t rs_queue[$];
  dump_t taken_dump;
  event_t taken_event;

  always @(posedge clk) begin
    if (!rst_n) begin
      dump_queue.delete();
      col_queue.delete();
      seq_requests.delete();
      rs_queue.delete();
      dq_valid <= 1'b0;
      col_ev_valid <= 1'b0;
      seq_ev_valid <= 1'b0;
      rs_ev_valid <= 1'b0;
    end else begin
      if (dq_pop) begin
        check(dq_valid, "o_dq_pop without a valid dump");
        check(cycle - last_pop >= 2, "two dumps taken in consecutive cycles");
        last_pop = cycle;
        if (dq_valid && dump_queue.size() > 0) begin
          taken_dump = dump_queue.pop_front();
          if (corr_en_mirror[taken_dump.ch]) present(SRC_DUMP, dump_record(taken_dump));
          dumps_popped++;
        end
      end
      if (col_ev_valid && col_ev_ready) begin
        taken_event = col_queue.pop_front();
        if (event_en_mirror) present(SRC_COL, event_record(taken_event));
        events_sent[SRC_COL]++;
      end
      if (seq_ev_valid && seq_ev_ready) begin
        taken_event = seq_requests.pop_front();
        if (event_en_mirror) present(SRC_SEQ, event_record(taken_event));
        events_sent[SRC_SEQ]++;
      end
      if (rs_ev_valid && rs_ev_ready) begin
        taken_event = rs_queue.pop_front();
        if (event_en_mirror) present(SRC_RS, event_record(taken_event));
        events_sent[SRC_RS]++;
      end
      seq_ev_valid <= seq_requests.size() > 0;
      if (seq_requests.size() > 0) seq_ev <= seq_requests[0];
      rs_ev_valid <= rs_queue.size() > 0;
      if (rs_queue.size() > 0) rs_ev <= rs_queue[0];
      dq_valid <= dump_queue.size() > 0;
      if (dump_queue.size() > 0) dq_dump <= dump_queue[0];
      col_ev_valid <= col_queue.size() > 0;
      if (col_queue.size() > 0) col_ev <= col_queue[0];
    end
  end

  task automatic send_seq_event(event_t ev);
    seq_requests.push_back(ev);
  endtask

  // RING READER
  logic [AXI_AW-1:0] ring_base = '0;
  int ring_log2 = 12;
  int unsigned host_rd = 0;
  int unsigned cov_wraps = 0;
  int unsigned last_seq = -1;
  bit seq_started = 0;

  function automatic int unsigned ring_size();
    return 32'd1 << ring_log2;
  endfunction

  function automatic logic [63:0] ring_word(int unsigned offset, output bit present_in_memory);
    logic [AXI_AW-1:0] addr;
    addr = ring_base + AXI_AW'(offset % ring_size());
    return u_mem.peek(addr, present_in_memory);
  endfunction

  // Find the record among those presented by its source, skipping dropped ones.
  function automatic void match_record(logic [63:0] words[8], int unit_count);
    int src;
    int found = -1;
    logic [15:0] seq = words[0][47:32];
    logic [63:0] head = words[0] & ~64'h0000_FFFF_0000_0000;
    if (words[0][7:0] == 8'(REC_CORR)) src = SRC_DUMP;
    else if (words[0][7:0] == 8'(REC_EVENT) && words[0][55:48] == 8'(EV_DUMP_LOST)) src = SRC_COL;
    else if (words[0][7:0] == 8'(REC_EVENT) && words[0][55:48] >= 8'(EV_LOSS)) src = SRC_RS;
    else if (words[0][7:0] == 8'(REC_EVENT)) src = SRC_SEQ;
    else if (words[0][7:0] inside {8'(REC_MEAS_HDR), 8'(REC_MEAS_CH)}) src = SRC_MEAS;
    else if (words[0][7:0] == TYPE_ACQ) src = SRC_ACQ;
    else begin
      check(0, $sformatf("record type %h at ring offset %0h", words[0][7:0], host_rd));
      return;
    end
    for (int i = match_from[src]; i < expected[src].size(); i++) begin
      bit same = (expected[src][i].words[0] & ~64'h0000_FFFF_0000_0000) == head &&
          expected[src][i].unit_count == unit_count;
      for (int w = 1; w < 4 * unit_count; w++) if (expected[src][i].words[w] !== words[w]) same = 0;
      if (same) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      string text = "";
      for (int w = 0; w < 4 * unit_count; w++) text = {text, $sformatf(" %h", words[w])};
      if (match_from[src] < expected[src].size()) begin
        text = {text, " next expected:"};
        for (int w = 0; w < 4 * unit_count; w++)
        text = {text, $sformatf(" %h", expected[src][match_from[src]].words[w])};
      end
      check(0, $sformatf("record at ring offset %0h matches nothing presented:%s", host_rd, text));
      return;
    end
    check(1, "record matched");
    if (seq_started)
      check(seq - 16'(last_seq) != 0 && seq - 16'(last_seq) < 16'h8000, $sformatf(
            "sequence number %0d after %0d", seq, 16'(last_seq)));
    if (expected[src][found].serial)
      check(seq == 16'(expected[src][found].order), $sformatf(
            "sequence number %0d, expected %0d", seq, 16'(expected[src][found].order)));
    seq_started = 1;
    last_seq = seq;
    match_from[src] = found + 1;
    written++;
  endfunction

  // Read WR_PTR and check every record up to it, then free the space.
  task automatic drain_ring();
    logic [31:0] wr_ptr;
    reg_read(REG_WR_PTR, wr_ptr);
    check(wr_ptr[4:0] == 0 && wr_ptr < ring_size(), $sformatf("WR_PTR %h", wr_ptr));
    while (host_rd != wr_ptr) begin
      logic [63:0] words[8];
      bit ok;
      bit all_ok = 1;
      int unit_count;
      words[0]   = ring_word(host_rd, ok);
      unit_count = int'(words[0][15:8]);
      if (!ok || (unit_count != 1 && unit_count != 2)) begin
        check(0, $sformatf("no record header at ring offset %0h below WR_PTR %0h", host_rd, wr_ptr
              ));
        host_rd = wr_ptr;
        break;
      end
      for (int w = 1; w < 8; w++) words[w] = '0;
      for (int w = 1; w < 4 * unit_count; w++) begin
        words[w] = ring_word(host_rd + 8 * w, ok);
        if (!ok) all_ok = 0;
      end
      check(all_ok, $sformatf("record at ring offset %0h below WR_PTR is not in memory", host_rd));
      match_record(words, unit_count);
      if (host_rd + 32 * unit_count > ring_size()) cov_wraps++;
      for (int w = 0; w < 4 * unit_count; w++)
      u_mem.forget(ring_base + AXI_AW'((host_rd + 8 * w) % ring_size()), 8);
      host_rd = (host_rd + 32 * unit_count) % ring_size();
    end
    reg_write(REG_RD_PTR, host_rd);
  endtask

  task automatic wait_idle(bit sources_too = 1);
    logic [31:0] status;
    int polls = 0;
    int idle_reads = 0;
    do begin
      repeat (20) @(posedge clk);
      reg_read(REG_DMA_STATUS, status);
      if (status[1] && (!sources_too || (dump_queue.size() == 0 && col_queue.size() == 0 &&
                                         seq_requests.size() == 0 && rs_queue.size() == 0 &&
                                         acq_queue.size() == 0 && !acq_src_valid)))
        idle_reads++;
      else idle_reads = 0;
      polls++;
    end while (idle_reads < 2 && polls < 2000);
    check(polls < 2000, "record writer never became idle");
  endtask

  // Settle, drain and check that every presented record is written or counted.
  task automatic account(string phase);
    logic [31:0] drops;
    wait_idle();
    drain_ring();
    reg_read(REG_REC_DROP, drops);
    check(written + int'(drops) == presented, $sformatf(
          "%s: %0d written plus %0d dropped, %0d presented", phase, written, drops, presented));
    $display("host: %s: %0d records presented, %0d written, %0d dropped", phase, presented,
             written, drops);
  endtask

  task automatic setup_ring(logic [AXI_AW-1:0] base, int log2, logic [NUM_CHANNELS-1:0] corr_en,
                            bit event_en);
    ring_base = base;
    ring_log2 = log2;
    u_mem.ring_base = base;
    u_mem.ring_bytes = longint'(1) << log2;
    reg_write(REG_DMA_CTRL, 32'h0);
    reg_write(REG_RING_BASE_LO, base[31:0]);
    reg_write(REG_RING_BASE_HI, 32'(base[39:32]));
    reg_write(REG_RING_SIZE_LOG2, 32'(log2));
    reg_write(REG_CORR_EN_LO, corr_en[31:0]);
    reg_write(REG_CORR_EN_HI, 32'(corr_en[59:32]));
    reg_write(REG_RD_PTR, host_rd);
    corr_en_mirror  = corr_en;
    event_en_mirror = event_en;
    reg_write(REG_DMA_CTRL, {30'h0, event_en, 1'b1});
    reg_expect(REG_WR_PTR, host_rd, " after ENABLE");
  endtask

  function automatic void clear_expected();
    for (int src = 0; src < NUM_SRC; src++) begin
      expected[src].delete();
      match_from[src] = 0;
    end
    presented = 0;
    written = 0;
    seq_started = 0;
  endfunction

  // REGISTER TABLE
  typedef struct {
    logic [15:0] addr;
    logic [31:0] reset;
    logic [31:0] mask;
  } rw_reg_t;

  rw_reg_t rw_regs[$];

  function automatic void add_rw(logic [15:0] addr, logic [31:0] reset, logic [31:0] mask);
    rw_reg_t entry;
    entry.addr  = addr;
    entry.reset = reset;
    entry.mask  = mask;
    rw_regs.push_back(entry);
  endfunction

  function automatic void build_table();
    add_rw(REG_STALL_LIMIT, 32'd64, 32'h0000_FFFF);
    add_rw(REG_IRQ_ENABLE, 32'h0, IRQ_ALL);
    add_rw(REG_DC_CTRL, 32'h110, 32'h0000_0FF3);
    add_rw(REG_BLANK_CTRL, 32'h010, 32'h00FF_01F3);
    add_rw(REG_AGC_CTRL, 32'd16, 32'h0000_001F);
    add_rw(REG_CODE_CTRL, 32'h0, 32'h007F_0007);
    add_rw(REG_CODE_LEN, 32'h0, 32'h07FF_3FFF);
    add_rw(REG_LFSR1_POLY, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_LFSR1_CTRL, 32'h0, 32'hBFFF_000F);
    add_rw(REG_LFSR2_POLY, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_LFSR2_CTRL, 32'h0, 32'hBFFF_000F);
    add_rw(REG_SPACING, 32'h0, 32'h01FF_01FF);
    for (int i = 0; i < 4; i++) add_rw(REG_SEC_CODE0 + 16'(4 * i), 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_ARM_TARGET_FRAC, 32'h0, 32'h0000_FFFF);
    add_rw(REG_ARM_TARGET_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_ARM_TARGET_HI, 32'h0, 32'h0000_FFFF);
    add_rw(REG_ARM_PERIOD_FRAC, 32'h0, 32'h0000_FFFF);
    add_rw(REG_ARM_PERIOD_INT, 32'h0, 32'h00FF_FFFF);
    add_rw(REG_ARM_EPOCH, 32'h0, 32'h007F_FFFF);
    add_rw(REG_ARM_CARR_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_ARM_CODE_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_ARM_CODE_OFS, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_UPD_CARR_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_UPD_CODE_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_UPD_EPOCH, 32'h0, 32'h0000_FFFF);
    add_rw(REG_OFS_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_OFS_EPOCH, 32'h0, 32'h0000_FFFF);
    add_rw(REG_CODE_ADDR, 32'h0, 32'h0000_07FF);
    add_rw(REG_CODE_DATA_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_RING_BASE_LO, 32'h0, 32'hFFFF_FFE0);
    add_rw(REG_RING_BASE_HI, 32'h0, 32'h0000_00FF);
    add_rw(REG_RING_SIZE_LOG2, 32'd12, 32'h0000_001F);
    add_rw(REG_CORR_EN_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_CORR_EN_HI, 32'h0, 32'h0FFF_FFFF);
    add_rw(REG_LOOP_CTRL, 32'h100, 32'h0000_1F77);
    add_rw(REG_LOOP_EDGE, 32'h0, 32'h0000_FFFF);
    for (int i = 0; i < NUM_COEFS; i++) add_rw(REG_PROF_K1 + 16'(4 * i), 32'h0, 32'h001F_FFFF);
    add_rw(REG_PROF_FREQ_TH, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_PROF_PHASE_TH, 32'h0, 32'h0FFF_FFFF);
    add_rw(REG_TLP_AID_L1, 32'h002A_8E4C, 32'h03FF_FFFF);
    add_rw(REG_TLP_AID_L5, 32'h0239_E0D6, 32'h03FF_FFFF);
    add_rw(REG_MEAS_CTRL, 32'h0, 32'h0000_0001);
    add_rw(REG_MEAS_PERIOD, 32'd6_138_000, 32'hFFFF_FFFF);
    add_rw(REG_MEAS_INDEX_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_MEAS_INDEX_HI, 32'h0, 32'h0000_FFFF);
    add_rw(REG_ACQ_CTRL, ACQ_CTRL_AT_RESET, 32'h0000_0F01);
    add_rw(REG_ACQ_IF, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_ACQ_RS_RATE, RS_RATE_AT_RESET, 32'hFFFF_FFFF);
    add_rw(REG_ACQ_RS_PERIOD, RS_PERIOD_AT_RESET, 32'hFFFF_FFFF);
    add_rw(REG_JOB_CODE, 32'h0, 32'h07FF_FFFF);
    add_rw(REG_JOB_LFSR1_A, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_LFSR1_B, 32'h0, 32'h003F_FF1F);
    add_rw(REG_JOB_LFSR2_A, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_LFSR2_B, 32'h0, 32'h003F_FF1F);
    add_rw(REG_JOB_CODE_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_SHAPE, 32'h0, 32'h1F7F_7FFF);
    add_rw(REG_JOB_SCALE, 32'h0, 32'h0000_1F0F);
    add_rw(REG_JOB_CENTER, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_STEP, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_WINDOW, 32'h0, 32'h7FFF_3FFF);
    add_rw(REG_JOB_THRESH, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_ARM, 32'h0, 32'hFFFF_3FFF);
    add_rw(REG_JOB_CODE_RATE0, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_PERIOD0_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_JOB_PERIOD0_HI, 32'h0, 32'h0000_00FF);
    add_rw(REG_JOB_PER_AID, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_REC_CTRL, 32'h0, 32'h0000_0FF1);
    add_rw(REG_LOCK_STALL, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_LOCK_CFG, 32'h0, 32'h077F_1FFF);
    add_rw(REG_LOCK_CODE_OFS, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_LPROF_CN0, 32'h0, 32'hFFFF_FF1F);
    add_rw(REG_LPROF_OUT, 32'h0, 32'hFFFF_FF3F);
    add_rw(REG_LPROF_HOLD, 32'h0, 32'h003F_3FFF);
    add_rw(REG_LPROF_SLIP, 32'h0, 32'h0000_FFFF);
    add_rw(REG_LPROF_SP, 32'h0, 32'h0000_3F3F);
    add_rw(REG_LPROF_SLEW, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_XC_CTRL, XC_CTRL_AT_RESET, 32'hFF3F_3F3F);
    add_rw(REG_XC_GAP, 32'h0, 32'h0000_00FF);
    add_rw(REG_XC_TOL, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_XC_MOD, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_XC_INV, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_XC_BIT, XC_BIT_AT_RESET, 32'hFFFF_FFFF);
    for (int i = 0; i < 4; i++) add_rw(REG_XC_TABLE + 16'(4 * i), 32'h0, 32'hBFBF_BFBF);
    add_rw(REG_REC_L5_IF, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_REC_L5_CODE_RATE0, L5_CODE_RATE0_AT_RESET, 32'hFFFF_FFFF);
    add_rw(REG_REC_L5_PERIOD0_LO, L5_PERIOD0_LO_AT_RESET, 32'hFFFF_FFFF);
    add_rw(REG_REC_L5_PERIOD0_HI, 32'h0, 32'h0000_00FF);
    add_rw(REG_REC_L5_PER_AID, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_SHAPE, 32'h0, 32'h1F7F_7EFF);
    add_rw(REG_TMPL_WARM, 32'h0, 32'h0000_007F);
    add_rw(REG_TMPL_SCALE, 32'h0, 32'h0000_1F0F);
    add_rw(REG_TMPL_STEP, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_THRESH, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_CODE_RATE, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_CODE_RATE0, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_PERIOD0_LO, 32'h0, 32'hFFFF_FFFF);
    add_rw(REG_TMPL_PERIOD0_HI, 32'h0, 32'h0000_00FF);
    add_rw(REG_TMPL_PER_AID, 32'h0, 32'hFFFF_FFFF);
  endfunction

  // Value read back after a write, with the table's clamps.
  function automatic logic [31:0] stored(logic [15:0] addr, logic [31:0] value, logic [31:0] mask);
    logic [31:0] result = value & mask;
    case (addr)
      REG_DC_CTRL: begin
        if (result[7:4] == 0) result[7:4] = 4'd1;
        if (result[11:8] == 0) result[11:8] = 4'd1;
      end
      REG_BLANK_CTRL: begin
        if (result[8:4] == 0) result[8:4] = 5'd1;
        else if (result[8:4] > 16) result[8:4] = 5'd16;
      end
      REG_AGC_CTRL: begin
        if (result[4:0] < 4) result[4:0] = 5'd4;
        else if (result[4:0] > 24) result[4:0] = 5'd24;
      end
      REG_RING_SIZE_LOG2: begin
        if (result[4:0] < 6) result[4:0] = 5'd6;
        else if (result[4:0] > 30) result[4:0] = 5'd30;
      end
      REG_LOOP_CTRL: begin
        if (result[12:8] == 0) result[12:8] = 5'd1;
        else if (result[12:8] > 20) result[12:8] = 5'd20;
      end
      default: ;
    endcase
    return result;
  endfunction

  function automatic logic [31:0] merge_strobes(logic [31:0] old, logic [31:0] value,
                                                logic [3:0] strb);
    logic [31:0] result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = value[8*b+:8];
    return result;
  endfunction

  // TESTS: RESET VALUES
  task automatic check_reset_values(string when);
    reg_expect(REG_ID, 32'h5347_4E31, {" ID ", when});
    reg_expect(REG_VERSION, 32'h0001_0000, {" VERSION ", when});
    reg_expect(REG_STATUS, 32'h0, {" STATUS ", when});
    reg_expect(REG_IRQ_STATUS, 32'h0, {" IRQ_STATUS ", when});
    reg_expect(REG_CMD, 32'h0, {" CMD ", when});
    reg_expect(REG_CMD_STATUS, 32'h0, {" CMD_STATUS ", when});
    reg_expect(REG_CODE_DATA_HI, 32'h0, {" CODE_DATA_HI ", when});
    reg_expect(REG_DMA_CTRL, 32'h0, {" DMA_CTRL ", when});
    reg_expect(REG_RD_PTR, 32'h0, {" RD_PTR ", when});
    reg_expect(REG_WR_PTR, 32'h0, {" WR_PTR ", when});
    reg_expect(REG_REC_DROP, 32'h0, {" REC_DROP ", when});
    reg_expect(REG_DMA_STATUS, 32'h2, {" DMA_STATUS (idle) ", when});
    reg_expect(REG_PROF_CMD, 32'h0, {" PROF_CMD ", when});
    reg_expect(REG_MEAS_CMD, 32'h0, {" MEAS_CMD ", when});
    reg_expect(REG_ACQ_STATUS, 32'h0, {" ACQ_STATUS ", when});
    reg_expect(REG_ACQ_UNBROKEN, 32'h0, {" ACQ_UNBROKEN ", when});
    reg_expect(REG_ACQ_PUSH_DROP, 32'h0, {" ACQ_PUSH_DROP ", when});
    reg_expect(REG_ACQ_JOBS_DONE, 32'h0, {" ACQ_JOBS_DONE ", when});
    reg_expect(REG_ACQ_REQ_LO, 32'h0, {" ACQ_REQ_LO ", when});
    reg_expect(REG_ACQ_REQ_HI, 32'h0, {" ACQ_REQ_HI ", when});
    reg_expect(REG_JOB_PUSH, 32'h0, {" JOB_PUSH ", when});
    reg_expect(REG_LOCK_DROP, 32'h0, {" LOCK_DROP ", when});
    reg_expect(REG_REC_EVENT_DROP, 32'h0, {" REC_EVENT_DROP ", when});
    reg_expect(REG_LPROF_CMD, 32'h0, {" LPROF_CMD ", when});
    reg_expect(REG_TMPL_CMD, 32'h0, {" TMPL_CMD ", when});
    reg_expect(REG_REC_REQ_LO, 32'h0, {" REC_REQ_LO ", when});
    reg_expect(REG_REC_REQ_HI, 32'h0, {" REC_REQ_HI ", when});
    reg_expect(REG_REC_WAIT_LO, 32'h0, {" REC_WAIT_LO ", when});
    reg_expect(REG_REC_WAIT_HI, 32'h0, {" REC_WAIT_HI ", when});
    for (int ch = 0; ch < NUM_CHANNELS; ch++)
      reg_expect(REG_LOCK_STATE + 16'(4 * ch), 32'h0, $sformatf(" LOCK_STATE %0d %s", ch, when));
    for (int i = 0; i < ACQ_RESULT_REGS; i++)
      reg_expect(REG_ACQ_RESULT0 + 16'(4 * i), 32'h0, $sformatf(" ACQ_RESULT%0d %s", i, when));
    foreach (rw_regs[i]) reg_expect(rw_regs[i].addr, rw_regs[i].reset, {" reset ", when});
    check(irq == 1'b0, {"o_irq after reset ", when});
    check(!host_valid && !code_we, {"command or code write after reset ", when});
    check(
        fe_cfg.stall_limit == 16'd64 && fe_cfg.agc_log2 == 5'd16 && fe_cfg.dc_k_l1 == 4'd1 &&
              fe_cfg.dc_k_l5 == 4'd1 && fe_cfg.blank_r == 5'd1 && !fe_cfg.dc_en_l1 &&
              !fe_cfg.blank_en_l1,
        {"o_fe_cfg after reset ", when});
    check(!dma_cfg.enable && dma_cfg.size_log2 == 5'd12 && dma_cfg.corr_en == '0, {
          "o_dma_cfg after reset ", when});
    check(!loop_we && !prof_we && !meas_load && !meas_oneshot, {
          "loop or measurement command after reset ", when});
    check(loop_cfg == staged_loop(32'h100, 32'h0) && prof == '0, {
          "o_loop_cfg or o_prof after reset ", when});
    check(aid_l1 == 26'h02A_8E4C && aid_l5 == 26'h239_E0D6, {"aiding factors after reset ", when});
    check(!meas_cfg.periodic && meas_cfg.period == 32'd6_138_000 && meas_index == '0, {
          "measurement settings after reset ", when});
    check(
        !acq_cfg.enable && acq_cfg.rs_shift == 4'd5 && acq_cfg.if_rate == '0 &&
              acq_cfg.rs_rate == RS_RATE_AT_RESET && acq_cfg.rs_period == RS_PERIOD_AT_RESET,
        {"o_acq_cfg after reset ", when});
    check(!acq_push && acq_push_job == '0, {"job push or staged job after reset ", when});
    check(!lock_we && !lprof_we && !tmpl_we && xc_clear == '0, {
          "lock, profile, template or history clear pulse after reset ", when});
    check(lock_cfg == '0 && !lock_start && lprof == '0 && tmpl == '0 && lock_stall == '0, {
          "lock settings, profile, template or LOCK_STALL after reset ", when});
    check(xc_cfg == expected_xc_cfg(reset_regs()), $sformatf(
          "o_xc_cfg after reset %s: %h, expected %h", when, xc_cfg, expected_xc_cfg(reset_regs())));
    check(rec_cfg == expected_rec_cfg(reset_regs()), $sformatf(
          "o_rec_cfg after reset %s: %h, expected %h", when, rec_cfg, expected_rec_cfg(reset_regs())
          ));
  endtask

  // TESTS: READ AND WRITE ACCESS
  task automatic test_rw_registers();
    logic [31:0] value;
    logic [31:0] want;
    logic [ 3:0] strb;
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr == REG_CODE_ADDR) continue;
      repeat (3) begin
        value = $urandom;
        want  = stored(rw_regs[i].addr, value, rw_regs[i].mask);
        reg_write(rw_regs[i].addr, value);
        reg_expect(rw_regs[i].addr, want, " after write");
      end

      // Byte strobes
      strb = 4'($urandom_range(14, 1));
      reg_read(rw_regs[i].addr, want);
      value = $urandom;
      reg_write(rw_regs[i].addr, value, strb);
      want = stored(rw_regs[i].addr, merge_strobes(want, value, strb), rw_regs[i].mask);
      reg_expect(rw_regs[i].addr, want, $sformatf(" after write with strobes %b", strb));
    end
    reg_write(REG_CODE_ADDR, 32'h0000_0F3C);
    reg_expect(REG_CODE_ADDR, 32'h0000_073C, " CODE_ADDR");
    reg_write(REG_RD_PTR, 32'h0000_0ABF);
    reg_expect(REG_RD_PTR, 32'h0000_0AA0, " RD_PTR bits 4:0 ignored");
    reg_write(REG_RD_PTR, 32'h0);
  endtask

  task automatic test_clamps();
    logic [31:0] data;
    reg_write(REG_DC_CTRL, 32'h0000_0003);
    reg_expect(REG_DC_CTRL, 32'h0000_0113, " DC_CTRL shift 0 stored as 1");
    check(fe_cfg.dc_en_l1 && fe_cfg.dc_en_l5 && fe_cfg.dc_k_l1 == 1 && fe_cfg.dc_k_l5 == 1,
          "o_fe_cfg DC fields");
    reg_write(REG_DC_CTRL, 32'h0000_0F72);
    check(!fe_cfg.dc_en_l1 && fe_cfg.dc_en_l5 && fe_cfg.dc_k_l1 == 7 && fe_cfg.dc_k_l5 == 15,
          "o_fe_cfg DC fields after second write");
    reg_write(REG_BLANK_CTRL, 32'h00AB_0001);
    reg_expect(REG_BLANK_CTRL, 32'h00AB_0011, " BLANK_CTRL R 0 stored as 1");
    reg_write(REG_BLANK_CTRL, 32'h0012_01F2);
    reg_expect(REG_BLANK_CTRL, 32'h0012_0102, " BLANK_CTRL R 31 stored as 16");
    check(
        !fe_cfg.blank_en_l1 && fe_cfg.blank_en_l5 && fe_cfg.blank_r == 16 &&
              fe_cfg.blank_h == 8'h12,
        "o_fe_cfg blanking fields");
    reg_write(REG_BLANK_CTRL, 32'h0000_0111);
    reg_expect(REG_BLANK_CTRL, 32'h0000_0101, " BLANK_CTRL R 17 stored as 16");
    reg_write(REG_BLANK_CTRL, 32'h0000_0101);
    reg_expect(REG_BLANK_CTRL, 32'h0000_0101, " BLANK_CTRL R 16 kept");
    for (int w = 0; w < 32; w++) begin
      reg_write(REG_AGC_CTRL, 32'(w));
      reg_read(REG_AGC_CTRL, data);
      check(data == 32'(w < 4 ? 4 : (w > 24 ? 24 : w)), $sformatf(
            "AGC_CTRL write %0d read %0d", w, data));
      check(fe_cfg.agc_log2 == data[4:0], "o_fe_cfg agc_log2");
    end
    for (int w = 0; w < 32; w++) begin
      reg_write(REG_RING_SIZE_LOG2, 32'(w));
      reg_read(REG_RING_SIZE_LOG2, data);
      check(data == 32'(w < 6 ? 6 : (w > 30 ? 30 : w)), $sformatf(
            "RING_SIZE_LOG2 write %0d read %0d", w, data));
      check(dma_cfg.size_log2 == data[4:0], "o_dma_cfg size_log2");
    end
    reg_write(REG_STALL_LIMIT, 32'hABCD_1234);
    check(fe_cfg.stall_limit == 16'h1234, "o_fe_cfg stall_limit");
    reg_write(REG_RING_BASE_LO, 32'hDEAD_BEFF);
    reg_write(REG_RING_BASE_HI, 32'h0000_01A5);
    reg_write(REG_CORR_EN_LO, 32'h1234_5678);
    reg_write(REG_CORR_EN_HI, 32'hF9AB_CDEF);
    reg_write(REG_RD_PTR, 32'h0000_0123);
    reg_write(REG_DMA_CTRL, 32'h0000_0002);
    check(
        dma_cfg.base == 40'hA5_DEAD_BEE0 && dma_cfg.corr_en == 60'h9AB_CDEF_1234_5678 &&
              dma_cfg.event_en && !dma_cfg.enable && dma_cfg.rd_ptr[4:0] == 5'd0 &&
              dma_cfg.rd_ptr[11:5] == 7'h09,
        "o_dma_cfg fields");
    reg_write(REG_DMA_CTRL, 32'h0);
    reg_write(REG_RD_PTR, 32'h0);
    reg_write(REG_RING_BASE_LO, 32'h0);
    reg_write(REG_RING_BASE_HI, 32'h0);
    reg_write(REG_CORR_EN_LO, 32'h0);
    reg_write(REG_CORR_EN_HI, 32'h0);
    reg_write(REG_RING_SIZE_LOG2, 32'd12);
  endtask

  // TESTS: READ-ONLY, UNMAPPED AND STATUS REGISTERS
  task automatic test_read_only();
    logic [31:0] data;
    logic [31:0] before_unmapped[int];
    logic [15:0] unmapped[] = '{
        16'h0008,
        16'h002C,
        16'h00FC,
        16'h0108,
        16'h022C,
        16'h024C,
        16'h0408,
        16'h040C,
        16'h042C,
        16'h0464,
        16'h047C,
        16'h0488,
        16'h0498,
        16'h05F0,
        16'h0630,
        16'h080C,
        16'h0928,
        16'h0A1C,
        16'h0C28,
        16'h0C3C,
        16'h0C88,
        16'h0CBC,
        16'h0D00,
        16'h0E18,
        16'h0E1C,
        16'h0E3C,
        16'h0E68,
        16'h0E7C,
        16'h0E94,
        16'h0E9C,
        16'h0ECC,
        16'h0EE0,
        16'h0EFC,
        16'h0FF0,
        16'h0FFC,
        16'h1000,
        16'hFFFC
    };

    // Status inputs
    gap_count_in <= $urandom;
    gap_samples_in <= $urandom;
    dump_lost_in <= $urandom;
    agc_seq <= $urandom;
    for (int band = 0; band < 2; band++) begin
      agc_band_t bank;
      for (int b = 0; b < AGC_BINS; b++) bank.bin_cnt[b] = $urandom;
      bank.sat   = $urandom;
      bank.blank = $urandom;
      bank.power = $urandom;
      if (band == 0) agc.l1 <= bank;
      else agc.l5 <= bank;
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      ch_state[ch].tag <= 8'($urandom);
      ch_state[ch].run <= 1'($urandom);
    end
    @(posedge clk);
    reg_expect(REG_GAP_COUNT, gap_count_in, " GAP_COUNT");
    reg_expect(REG_GAP_SAMPLES, gap_samples_in, " GAP_SAMPLES");
    reg_expect(REG_DUMP_LOST, dump_lost_in, " DUMP_LOST");
    reg_expect(REG_AGC_SEQ, agc_seq, " AGC_SEQ");
    for (int b = 0; b < AGC_BINS; b++) begin
      reg_expect(REG_AGC_L1_BASE + 16'(4 * b), agc.l1.bin_cnt[b], " AGC_L1_BIN");
      reg_expect(REG_AGC_L5_BASE + 16'(4 * b), agc.l5.bin_cnt[b], " AGC_L5_BIN");
    end
    reg_expect(REG_AGC_L1_BASE + 16'h10, agc.l1.sat, " AGC_L1_SAT");
    reg_expect(REG_AGC_L1_BASE + 16'h14, agc.l1.blank, " AGC_L1_BLANK");
    reg_expect(REG_AGC_L1_BASE + 16'h18, agc.l1.power, " AGC_L1_POWER");
    reg_expect(REG_AGC_L5_BASE + 16'h10, agc.l5.sat, " AGC_L5_SAT");
    reg_expect(REG_AGC_L5_BASE + 16'h14, agc.l5.blank, " AGC_L5_BLANK");
    reg_expect(REG_AGC_L5_BASE + 16'h18, agc.l5.power, " AGC_L5_POWER");
    for (int k = 0; k < 12; k++) begin
      int ch = (k < 2) ? k * 59 : $urandom_range(NUM_CHANNELS - 1, 0);
      reg_expect(REG_CH_STATE + 16'(4 * ch), {23'h0, ch_state[ch].run, ch_state[ch].tag}, $sformatf(
                 " CH_STATE %0d", ch));
    end

    // Writes to read-only registers have no effect
    reg_write(REG_ID, 32'hFFFF_FFFF);
    reg_write(REG_GAP_COUNT, ~gap_count_in);
    reg_write(REG_WR_PTR, 32'h0000_0FE0);
    reg_write(REG_REC_DROP, 32'h0000_0010);
    reg_write(REG_CH_STATE + 16'h8, 32'hFFFF_FFFF);
    reg_expect(REG_ID, 32'h5347_4E31, " ID after write");
    reg_expect(REG_GAP_COUNT, gap_count_in, " GAP_COUNT after write");
    reg_expect(REG_WR_PTR, 32'h0, " WR_PTR after write");
    reg_expect(REG_REC_DROP, 32'h0, " REC_DROP after write");

    // Unmapped addresses answer SLVERR, and the write goes nowhere. Address
    // bits 1:0 are ignored.
    foreach (rw_regs[i]) reg_read(rw_regs[i].addr, before_unmapped[i]);
    foreach (unmapped[i]) begin
      reg_read(unmapped[i], data, RESP_SLVERR);
      reg_write(unmapped[i], 32'hFFFF_FFFF, 4'hF, RESP_SLVERR);
    end
    reg_expect(REG_ID | 16'h3, 32'h5347_4E31, " ID with address bits 1:0 set");
    reg_write(REG_STALL_LIMIT | 16'h2, 32'h0000_0077);
    reg_expect(REG_STALL_LIMIT, 32'h0000_0077, " STALL_LIMIT written with address bits 1:0");
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr == REG_STALL_LIMIT) continue;
      reg_expect(rw_regs[i].addr, before_unmapped[i], " after unmapped writes");
    end
    reg_write(REG_STALL_LIMIT, 32'd64);
  endtask

  task automatic test_sample_index();
    logic [IDX_W-1:0] first;
    logic [IDX_W-1:0] second;
    first  = {16'hA5C3, 32'h1234_5678};
    second = {16'h5A3C, 32'h8765_4321};
    sample_idx <= first;
    @(posedge clk);
    reg_expect(REG_SAMPLE_INDEX_LO, first[31:0], " SAMPLE_INDEX_LO");
    sample_idx <= second;
    repeat (3) @(posedge clk);
    reg_expect(REG_SAMPLE_INDEX_HI, 32'(first[47:32]), " SAMPLE_INDEX_HI captured");
    reg_expect(REG_SAMPLE_INDEX_HI, 32'(first[47:32]), " SAMPLE_INDEX_HI captured twice");
    reg_expect(REG_SAMPLE_INDEX_LO, second[31:0], " SAMPLE_INDEX_LO second");
    reg_expect(REG_SAMPLE_INDEX_HI, 32'(second[47:32]), " SAMPLE_INDEX_HI second");
  endtask

  // TESTS: STATUS AND INTERRUPTS
  task automatic test_status_irq();
    logic [31:0] data;

    // Sticky TIME_LOST and STALLED
    pulse_irq(IRQ_TIME_LOST);
    reg_expect(REG_STATUS, 32'h1, " STATUS.TIME_LOST after the pulse");
    reg_expect(REG_STATUS, 32'h1, " STATUS.TIME_LOST sticky");
    reg_write(REG_STATUS, 32'h0);
    reg_expect(REG_STATUS, 32'h1, " STATUS after writing 0");
    reg_write(REG_STATUS, 32'h1);
    reg_expect(REG_STATUS, 32'h0, " STATUS after W1C");
    pulse_irq(IRQ_STALL);
    reg_expect(REG_STATUS, 32'h2, " STATUS.STALLED");
    reg_write(REG_STATUS, 32'h2);
    reg_expect(REG_STATUS, 32'h2, " STATUS.STALLED is not W1C");
    sample_idx <= sample_idx + 1;
    repeat (2) @(posedge clk);
    reg_expect(REG_STATUS, 32'h0, " STATUS.STALLED after the index moves");

    // Every status bit, its enable and o_irq
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_write(REG_IRQ_ENABLE, 32'h0);
    for (int b = IRQ_GAP; b < NUM_IRQ; b++) begin
      pulse_irq(b);
      reg_expect(REG_IRQ_STATUS, 32'(1 << b), $sformatf(" IRQ_STATUS bit %0d", b));
      check(!irq, $sformatf("o_irq with bit %0d set and not enabled", b));
      reg_write(REG_IRQ_ENABLE, 32'(~(1 << b)) & IRQ_ALL);
      check(!irq, $sformatf("o_irq with bit %0d masked", b));
      reg_write(REG_IRQ_ENABLE, 32'(1 << b));
      check(irq, $sformatf("o_irq with bit %0d enabled", b));
      reg_write(REG_IRQ_STATUS, 32'(~(1 << b)) & IRQ_ALL);
      check(irq, $sformatf("o_irq after W1C of other bits than %0d", b));
      reg_write(REG_IRQ_STATUS, 32'(1 << b));
      check(!irq, $sformatf("o_irq after W1C of bit %0d", b));
      reg_expect(REG_IRQ_STATUS, 32'h0, $sformatf(" IRQ_STATUS after W1C of bit %0d", b));
      reg_write(REG_IRQ_ENABLE, 32'h0);
    end

    // A set in the cycle a clear takes effect wins; a set the cycle before loses.
    reg_write(REG_IRQ_ENABLE, 32'h0);
    reg_write(REG_STATUS, 32'h1);
    for (int b = IRQ_GAP; b < NUM_IRQ; b++) begin
      pulse_irq(b);
      irq_set_on_write = b;
      reg_write(REG_IRQ_STATUS, 32'(1 << b));
      reg_expect(REG_IRQ_STATUS, 32'(1 << b), $sformatf(" bit %0d set in the W1C cycle", b));
      reg_write(REG_IRQ_STATUS, 32'(1 << b));
      reg_expect(REG_IRQ_STATUS, 32'h0, $sformatf(" bit %0d after a plain W1C", b));
    end
    irq_set_on_write = IRQ_TIME_LOST;
    reg_write(REG_STATUS, 32'h1);
    reg_read(REG_STATUS, data);
    check(data[0], "STATUS.TIME_LOST set in the W1C cycle stays set");
    reg_write(REG_STATUS, 32'h1);
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_expect(REG_IRQ_STATUS, 32'h0, " IRQ_STATUS cleared");
  endtask

  // TESTS: SEQUENCER EVENT DROPS
  task automatic test_event_drop();
    logic [EVENT_DROP_W-1:0] count;
    logic [EVENT_DROP_W-1:0] dump_count;

    // Bits 7:0 read as the block sequencer presents its count and bits 15:8
    // as the collector presents its own, and writes reach neither.
    for (int k = 0; k < 6; k++) begin
      count = (k == 3) ? '1 : EVENT_DROP_W'($urandom);
      dump_count = (k == 4) ? '1 : EVENT_DROP_W'($urandom);
      event_drop_count_in <= count;
      dump_event_drop_count_in <= dump_count;
      @(posedge clk);
      reg_expect(REG_EVENT_DROP, {16'h0000, dump_count, count}, " EVENT_DROP");
    end
    reg_write(REG_EVENT_DROP, 32'h0);
    reg_expect(REG_EVENT_DROP, {16'h0000, dump_count, count}, " EVENT_DROP after a write");

    // Sticky STATUS.EVENT_DROP, cleared only by a one in its own bit. The
    // index moves first to clear STALLED.
    sample_idx <= sample_idx + 1;
    repeat (2) @(posedge clk);
    reg_expect(REG_STATUS, 32'h0, " STATUS before an event drop");
    pulse_event_drop();
    reg_expect(REG_STATUS, 32'h4, " STATUS.EVENT_DROP after the pulse");
    reg_expect(REG_STATUS, 32'h4, " STATUS.EVENT_DROP sticky");
    reg_expect(REG_IRQ_STATUS, 32'h0, " IRQ_STATUS after an event drop");
    pulse_irq(IRQ_TIME_LOST);
    reg_expect(REG_STATUS, 32'h5, " STATUS with TIME_LOST and EVENT_DROP");
    reg_write(REG_STATUS, 32'h1);
    reg_expect(REG_STATUS, 32'h4, " STATUS after W1C of TIME_LOST alone");
    reg_write(REG_STATUS, 32'h0000_0404, 4'b0010);
    reg_expect(REG_STATUS, 32'h4, " STATUS after W1C with byte 0 not strobed");
    reg_write(REG_STATUS, 32'h4);
    reg_expect(REG_STATUS, 32'h0, " STATUS after W1C of EVENT_DROP");

    // A drop in the cycle the clear takes effect wins.
    pulse_event_drop();
    event_drop_on_write = 1;
    reg_write(REG_STATUS, 32'h4);
    reg_expect(REG_STATUS, 32'h4, " STATUS.EVENT_DROP set in the W1C cycle");
    reg_write(REG_STATUS, 32'h4);
    reg_expect(REG_STATUS, 32'h0, " STATUS.EVENT_DROP after a plain W1C");

    // A lost EV_DUMP_LOST event sets the same bit and no interrupt status.
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_expect(REG_IRQ_STATUS, 32'h0, " IRQ_STATUS before a collector drop");
    pulse_dump_event_drop();
    reg_expect(REG_STATUS, 32'h4, " STATUS.EVENT_DROP after a collector drop");
    reg_expect(REG_STATUS, 32'h4, " STATUS.EVENT_DROP sticky after a collector drop");
    reg_expect(REG_IRQ_STATUS, 32'h0, " IRQ_STATUS after a collector drop");
    reg_write(REG_STATUS, 32'h4);
    reg_expect(REG_STATUS, 32'h0, " STATUS after W1C of a collector drop");
    event_drop_count_in <= '0;
    dump_event_drop_count_in <= '0;
  endtask

  // Same-cycle read and write of one address: the read sees the write.
  task automatic test_same_cycle();
    logic [31:0] data;
    int wstatus;
    int rstatus;
    for (int k = 0; k < 4; k++) begin
      logic [31:0] value = $urandom;
      @(posedge clk);
      fork
        u_host.write(REG_ARM_CARR_RATE, value, wstatus, 4'hF, 1'b1);
        u_host.read(REG_ARM_CARR_RATE, data, rstatus, 1'b1);
      join
      check(wstatus == RESP_OKAY && rstatus == RESP_OKAY, "same-cycle read and write responses");
      check(data == value, $sformatf("same-cycle read %h, expected the written %h", data, value));
    end
  endtask

  // TESTS: COMMANDS
  function automatic host_cmd_t staged_command(logic [31:0] regs[logic [15:0]], int ch, int op);
    host_cmd_t cmd;
    cmd = '0;
    cmd.op = cmd_op_e'(op);
    cmd.ch = CH_W'(ch);
    cmd.cfg.src = code_src_e'(regs[REG_CODE_CTRL][0]);
    cmd.cfg.boc = regs[REG_CODE_CTRL][1];
    cmd.cfg.band = band_e'(regs[REG_CODE_CTRL][2]);
    cmd.cfg.sec_len_m1 = regs[REG_CODE_CTRL][22:16];
    cmd.cfg.len_m1 = regs[REG_CODE_LEN][13:0];
    cmd.cfg.mem_base = regs[REG_CODE_LEN][26:16];
    cmd.cfg.lfsr1.taps = regs[REG_LFSR1_POLY][15:0];
    cmd.cfg.lfsr1.init = regs[REG_LFSR1_POLY][31:16];
    cmd.cfg.lfsr1.stages_m1 = regs[REG_LFSR1_CTRL][3:0];
    cmd.cfg.lfsr1.reload_idx = regs[REG_LFSR1_CTRL][29:16];
    cmd.cfg.lfsr1.reload_en = regs[REG_LFSR1_CTRL][31];
    cmd.cfg.lfsr2.taps = regs[REG_LFSR2_POLY][15:0];
    cmd.cfg.lfsr2.init = regs[REG_LFSR2_POLY][31:16];
    cmd.cfg.lfsr2.stages_m1 = regs[REG_LFSR2_CTRL][3:0];
    cmd.cfg.lfsr2.reload_idx = regs[REG_LFSR2_CTRL][29:16];
    cmd.cfg.lfsr2.reload_en = regs[REG_LFSR2_CTRL][31];
    cmd.cfg.sec_code = {
      regs[REG_SEC_CODE0+12], regs[REG_SEC_CODE0+8], regs[REG_SEC_CODE0+4], regs[REG_SEC_CODE0]
    };
    cmd.cfg.half_narrow = regs[REG_SPACING][8:0];
    cmd.cfg.half_wide = regs[REG_SPACING][24:16];
    cmd.arm.target = {
      regs[REG_ARM_TARGET_HI][15:0], regs[REG_ARM_TARGET_LO], regs[REG_ARM_TARGET_FRAC][15:0]
    };
    cmd.arm.period = {regs[REG_ARM_PERIOD_INT][23:0], regs[REG_ARM_PERIOD_FRAC][15:0]};
    cmd.arm.epoch = regs[REG_ARM_EPOCH][15:0];
    cmd.arm.sec_idx = regs[REG_ARM_EPOCH][22:16];
    cmd.arm.carr_rate = regs[REG_ARM_CARR_RATE];
    cmd.arm.code_rate = regs[REG_ARM_CODE_RATE];
    cmd.arm.code_ofs = regs[REG_ARM_CODE_OFS];
    cmd.upd.epoch = regs[REG_UPD_EPOCH][15:0];
    cmd.upd.carr_rate = regs[REG_UPD_CARR_RATE];
    cmd.upd.code_rate = regs[REG_UPD_CODE_RATE];
    cmd.ofs.epoch = regs[REG_OFS_EPOCH][15:0];
    cmd.ofs.ofs_rate = regs[REG_OFS_RATE];
    return cmd;
  endfunction

  function automatic bit same_command(host_cmd_t seen, host_cmd_t want);
    seen.upd.seq = 1'b0;
    seen.ofs.seq = 1'b0;
    return seen == want;
  endfunction

  int commands_seen = 0;
  host_cmd_t last_command;

  always @(posedge clk) begin
    if (rst_n && host_valid && host_ready) begin
      commands_seen++;
      last_command = host_cmd;
    end
  end

  task automatic test_commands();
    logic [31:0] regs[logic [15:0]];
    logic [15:0] staging[$];
    host_cmd_t want;
    int count_before;
    logic [31:0] data;
    foreach (rw_regs[i])
      if (rw_regs[i].addr >= REG_CODE_CTRL && rw_regs[i].addr <= REG_OFS_EPOCH)
        staging.push_back(rw_regs[i].addr);

    for (int k = 0; k < 12; k++) begin
      int ch = (k == 0) ? 59 : $urandom_range(NUM_CHANNELS - 1, 0);
      int op = 1 + (k % 5);
      foreach (staging[i]) begin
        logic [31:0] value = $urandom;
        rw_reg_t entry;
        foreach (rw_regs[j]) if (rw_regs[j].addr == staging[i]) entry = rw_regs[j];
        reg_write(staging[i], value);
        regs[staging[i]] = stored(staging[i], value, entry.mask);
      end
      want = staged_command(regs, ch, op);

      // Hold the command pending, then change the staging registers
      host_ready <= 1'b0;
      count_before = commands_seen;
      fork
        reg_write(REG_CMD, {21'h0, 3'(op), 2'b00, 6'(ch)});
        begin
          int waited = 0;
          while (!host_valid && waited < 40) begin
            @(posedge clk);
            waited++;
          end
          check(host_valid, $sformatf("command %0d to channel %0d not issued", op, ch));
          check(same_command(host_cmd, want), $sformatf(
                "command %0d to channel %0d: fields differ from the staging registers", op, ch));
          reg_expect(REG_CMD_STATUS, 32'h1, " CMD_STATUS busy while pending");
          fork
            reg_write(REG_ARM_CARR_RATE, ~regs[REG_ARM_CARR_RATE]);
            begin
              repeat (30) @(posedge clk);
              check(host_valid && same_command(host_cmd, want),
                    "pending command held unchanged during a staging write");
              host_ready <= 1'b1;
            end
          join
        end
      join
      regs[REG_ARM_CARR_RATE] = ~regs[REG_ARM_CARR_RATE];
      check(commands_seen == count_before + 1, "pending command taken once");
      check(same_command(last_command, want), "command taken with its fields");
      reg_expect(REG_CMD_STATUS, 32'h0, " CMD_STATUS after the command was taken");
      reg_expect(REG_ARM_CARR_RATE, regs[REG_ARM_CARR_RATE], " staging write after the command");
    end

    // Commands that issue nothing
    host_ready <= 1'b1;
    count_before = commands_seen;
    reg_write(REG_CMD, {21'h0, 3'd0, 2'b00, 6'd3});
    reg_write(REG_CMD, {21'h0, 3'd6, 2'b00, 6'd3});
    reg_write(REG_CMD, {21'h0, 3'd7, 2'b00, 6'd3});
    reg_write(REG_CMD, {21'h0, 3'd1, 2'b00, 6'd60});
    reg_write(REG_CMD, {21'h0, 3'd2, 2'b00, 6'd63});
    repeat (4) @(posedge clk);
    check(commands_seen == count_before && !host_valid,
          "opcode 0, 6, 7 or channel above 59 issued");

    // Random ready
    for (int k = 0; k < 20; k++) begin
      int ch = $urandom_range(NUM_CHANNELS - 1, 0);
      int op = $urandom_range(5, 1);
      count_before = commands_seen;
      want = staged_command(regs, ch, op);
      fork
        reg_write(REG_CMD, {21'h0, 3'(op), 2'b00, 6'(ch)});
        repeat ($urandom_range(
            12, 0
        )) begin
          @(posedge clk);
          host_ready <= 1'($urandom_range(1, 0));
        end
      join
      host_ready <= 1'b1;
      repeat (2) @(posedge clk);
      check(commands_seen == count_before + 1 && same_command(last_command, want), $sformatf(
            "command %0d to channel %0d under random ready", op, ch));
    end
    reg_read(REG_CMD, data);
    check(data == 32'h0, "CMD reads as zero");
  endtask

  // TESTS: LOOP PROCESSOR AND MEASUREMENT LATCH
  int loop_pulses = 0;
  int prof_pulses = 0;
  int load_pulses = 0;
  int oneshot_pulses = 0;
  logic [CH_W-1:0] seen_loop_ch;
  loop_cfg_t seen_loop_cfg;
  logic [PROF_W-1:0] seen_prof_idx;
  loop_prof_t seen_prof;
  logic [IDX_W-1:0] seen_meas_index;

  always @(posedge clk) begin
    if (rst_n) begin
      if (loop_we) begin
        loop_pulses++;
        seen_loop_ch  = loop_ch;
        seen_loop_cfg = loop_cfg;
      end
      if (prof_we) begin
        prof_pulses++;
        seen_prof_idx = prof_idx;
        seen_prof = prof;
      end
      if (meas_load) load_pulses++;
      if (meas_oneshot) oneshot_pulses++;
      if (meas_load || meas_oneshot) seen_meas_index = meas_index;
    end
  end

  function automatic loop_cfg_t staged_loop(logic [31:0] ctrl, logic [31:0] edge_epoch);
    loop_cfg_t cfg;
    cfg = '0;
    cfg.enable = ctrl[0];
    cfg.pilot = ctrl[1];
    cfg.edge_valid = ctrl[2];
    cfg.profile = ctrl[6:4];
    cfg.coh_len = ctrl[12:8];
    cfg.edge_epoch = edge_epoch[15:0];
    return cfg;
  endfunction

  function automatic loop_coef_t coef(logic [31:0] value);
    loop_coef_t result;
    result.mant  = value[15:0];
    result.shift = value[20:16];
    return result;
  endfunction

  function automatic loop_prof_t staged_prof(logic [31:0] regs[logic [15:0]]);
    loop_prof_t result;
    result = '0;
    result.k1 = coef(regs[REG_PROF_K1]);
    result.k2 = coef(regs[REG_PROF_K1+4]);
    result.k3 = coef(regs[REG_PROF_K1+8]);
    result.kf = coef(regs[REG_PROF_K1+12]);
    result.kfa = coef(regs[REG_PROF_K1+16]);
    result.kd1 = coef(regs[REG_PROF_K1+20]);
    result.kd2 = coef(regs[REG_PROF_K1+24]);
    result.f_th = regs[REG_PROF_FREQ_TH][15:0];
    result.f_drop = regs[REG_PROF_FREQ_TH][31:16];
    result.p_th = regs[REG_PROF_PHASE_TH][15:0];
    result.lock_cnt = regs[REG_PROF_PHASE_TH][23:16];
    result.smooth = regs[REG_PROF_PHASE_TH][27:24];
    return result;
  endfunction

  // Writes a random value to a staging register and returns what it holds.
  task automatic stage_random(input logic [15:0] addr, inout logic [31:0] regs[logic [15:0]]);
    logic [31:0] value = $urandom;
    foreach (rw_regs[i]) begin
      if (rw_regs[i].addr == addr) begin
        reg_write(addr, value);
        regs[addr] = stored(addr, value, rw_regs[i].mask);
      end
    end
  endtask

  task automatic test_loop_commands();
    logic [31:0] regs[logic [15:0]];
    int loops_before;
    int commands_before;
    int profs_before;
    int ch;
    int index;

    // LOOP reaches the loop processor, not the arbiter.
    for (int k = 0; k < 10; k++) begin
      ch = (k == 0) ? 59 : $urandom_range(NUM_CHANNELS - 1, 0);
      stage_random(REG_LOOP_CTRL, regs);
      stage_random(REG_LOOP_EDGE, regs);
      loops_before = loop_pulses;
      commands_before = commands_seen;
      reg_write(REG_CMD, {21'h0, 3'(CMD_LOOP), 2'b00, 6'(ch)});
      repeat (3) @(posedge clk);
      check(loop_pulses == loops_before + 1, $sformatf(
            "%0d LOOP pulses for one LOOP command", loop_pulses - loops_before));
      check(seen_loop_ch == CH_W'(ch) && seen_loop_cfg == staged_loop(
            regs[REG_LOOP_CTRL], regs[REG_LOOP_EDGE]), $sformatf(
            "LOOP to channel %0d: channel %0d settings %h, expected %h",
            ch,
            seen_loop_ch,
            seen_loop_cfg,
            staged_loop(
                regs[REG_LOOP_CTRL], regs[REG_LOOP_EDGE]
            )
            ));
      check(commands_seen == commands_before && !host_valid, "LOOP issued an engine command");
      reg_expect(REG_CMD_STATUS, 32'h0, " CMD_STATUS after LOOP");
    end
    loops_before = loop_pulses;
    reg_write(REG_CMD, {21'h0, 3'(CMD_LOOP), 2'b00, 6'd60});
    reg_write(REG_CMD, {21'h0, 3'(CMD_LOOP), 2'b00, 6'd63});
    repeat (3) @(posedge clk);
    check(loop_pulses == loops_before, "LOOP to a channel above 59 issued");

    // PROF_CMD copies the nine profile staging registers.
    for (int k = 0; k < 10; k++) begin
      index = (k < NUM_PROFILES) ? k : $urandom_range(NUM_PROFILES - 1, 0);
      for (int i = 0; i < NUM_COEFS; i++) stage_random(REG_PROF_K1 + 16'(4 * i), regs);
      stage_random(REG_PROF_FREQ_TH, regs);
      stage_random(REG_PROF_PHASE_TH, regs);
      profs_before = prof_pulses;
      reg_write(REG_PROF_CMD, {$urandom_range(32'h1FFF_FFFF, 0), 3'(index)});
      repeat (3) @(posedge clk);
      check(prof_pulses == profs_before + 1, $sformatf(
            "%0d profile writes for one PROF_CMD", prof_pulses - profs_before));
      check(seen_prof_idx == PROF_W'(index) && seen_prof == staged_prof(regs), $sformatf(
            "PROF_CMD %0d: profile %0d values %h, expected %h",
            index,
            seen_prof_idx,
            seen_prof,
            staged_prof(
                regs
            )
            ));
      reg_expect(REG_PROF_CMD, 32'h0, " PROF_CMD reads as zero");
    end

    // Aiding factors
    stage_random(REG_TLP_AID_L1, regs);
    stage_random(REG_TLP_AID_L5, regs);
    check(aid_l1 == regs[REG_TLP_AID_L1][AID_W-1:0] && aid_l5 == regs[REG_TLP_AID_L5][AID_W-1:0],
          "aiding factors");
  endtask

  task automatic test_meas_registers();
    logic [31:0] regs[logic [15:0]];
    logic [IDX_W-1:0] index;
    int loads_before;
    int oneshots_before;

    for (int k = 0; k < 4; k++) begin
      stage_random(REG_MEAS_CTRL, regs);
      stage_random(REG_MEAS_PERIOD, regs);
      check(meas_cfg.periodic == regs[REG_MEAS_CTRL][0] && meas_cfg.period == regs[REG_MEAS_PERIOD],
            "o_meas_cfg fields");
    end
    reg_write(REG_MEAS_PERIOD, 32'd100);
    reg_expect(REG_MEAS_PERIOD, 32'd100, " MEAS_PERIOD below 384 is stored as written");

    // MEAS_CMD bits 0 and 1, alone and together, with the other bits ignored
    for (int k = 0; k < 8; k++) begin
      int command = k % 4;
      stage_random(REG_MEAS_INDEX_LO, regs);
      stage_random(REG_MEAS_INDEX_HI, regs);
      index = {regs[REG_MEAS_INDEX_HI][15:0], regs[REG_MEAS_INDEX_LO]};
      loads_before = load_pulses;
      oneshots_before = oneshot_pulses;
      reg_write(REG_MEAS_CMD, ($urandom & 32'hFFFF_FFFC) | 32'(command));
      repeat (3) @(posedge clk);
      check(
          load_pulses == loads_before + (command & 1) &&
                oneshot_pulses == oneshots_before + (command >> 1),
          $sformatf(
          "MEAS_CMD %0d: %0d LOAD and %0d ONESHOT pulses",
          command,
          load_pulses - loads_before,
          oneshot_pulses - oneshots_before
          ));
      if (command != 0)
        check(seen_meas_index == index, $sformatf(
              "MEAS_CMD index %h, expected %h", seen_meas_index, index));
      reg_expect(REG_MEAS_CMD, 32'h0, " MEAS_CMD reads as zero");
    end

    // Status from the latch
    for (int k = 0; k < 6; k++) begin
      meas_status_in.oneshot_pending <= 1'($urandom);
      meas_status_in.periodic_armed <= 1'($urandom);
      meas_status_in.set_num <= 16'($urandom);
      meas_status_in.overrun <= (k == 5) ? 16'hFFFF : 16'($urandom);
      @(posedge clk);
      reg_expect(REG_MEAS_STATUS, {
                 meas_status_in.set_num,
                 14'h0,
                 meas_status_in.periodic_armed,
                 meas_status_in.oneshot_pending
                 }, " MEAS_STATUS");
      reg_expect(REG_MEAS_OVERRUN, 32'(meas_status_in.overrun), " MEAS_OVERRUN");
    end
    meas_status_in <= '0;
    reg_write(REG_MEAS_CTRL, 32'h0);
    reg_write(REG_MEAS_PERIOD, 32'd6_138_000);
  endtask

  // TESTS: ACQUISITION REGISTERS
  int acq_pushes = 0;
  acq_job_t seen_job;

  always @(posedge clk) begin
    if (rst_n && acq_push) begin
      acq_pushes++;
      seen_job = acq_push_job;
    end
  end

  // The job as the register table lays it out, with no tag and no narrow
  // flag, and K and the bin count as written.
  function automatic acq_job_t staged_job(logic [31:0] regs[logic [15:0]]);
    acq_job_t job;
    job = '0;
    job.code.src = code_src_e'(regs[REG_JOB_CODE][0]);
    job.code.boc = regs[REG_JOB_CODE][1];
    job.code.len_m1 = regs[REG_JOB_CODE][15:2];
    job.code.mem_base = regs[REG_JOB_CODE][26:16];
    job.code.lfsr1.taps = regs[REG_JOB_LFSR1_A][15:0];
    job.code.lfsr1.init = regs[REG_JOB_LFSR1_A][31:16];
    job.code.lfsr1.stages_m1 = regs[REG_JOB_LFSR1_B][3:0];
    job.code.lfsr1.reload_en = regs[REG_JOB_LFSR1_B][4];
    job.code.lfsr1.reload_idx = regs[REG_JOB_LFSR1_B][21:8];
    job.code.lfsr2.taps = regs[REG_JOB_LFSR2_A][15:0];
    job.code.lfsr2.init = regs[REG_JOB_LFSR2_A][31:16];
    job.code.lfsr2.stages_m1 = regs[REG_JOB_LFSR2_B][3:0];
    job.code.lfsr2.reload_en = regs[REG_JOB_LFSR2_B][4];
    job.code.lfsr2.reload_idx = regs[REG_JOB_LFSR2_B][21:8];
    job.code.rate = regs[REG_JOB_CODE_RATE];
    job.id = regs[REG_JOB_SHAPE][7:0];
    job.reuse = regs[REG_JOB_SHAPE][8];
    job.size_16k = regs[REG_JOB_SHAPE][9];
    job.k = regs[REG_JOB_SHAPE][14:10];
    job.nbins = regs[REG_JOB_SHAPE][22:16];
    job.excl = regs[REG_JOB_SHAPE][28:24];
    job.prod_shift = regs[REG_JOB_SCALE][3:0];
    job.pwr_shift = regs[REG_JOB_SCALE][12:8];
    job.center = regs[REG_JOB_CENTER];
    job.step = regs[REG_JOB_STEP];
    job.win_start = regs[REG_JOB_WINDOW][13:0];
    job.win_len = regs[REG_JOB_WINDOW][30:16];
    job.th_noise = regs[REG_JOB_THRESH][15:0];
    job.th_second = regs[REG_JOB_THRESH][31:16];
    job.arm_en = regs[REG_JOB_ARM][0];
    job.sec_idx = regs[REG_JOB_ARM][7:1];
    job.ch = regs[REG_JOB_ARM][13:8];
    job.epoch = regs[REG_JOB_ARM][31:16];
    job.code_rate0 = regs[REG_JOB_CODE_RATE0];
    job.period0 = {regs[REG_JOB_PERIOD0_HI][7:0], regs[REG_JOB_PERIOD0_LO]};
    job.per_aid = regs[REG_JOB_PER_AID];
    return job;
  endfunction

  function automatic logic [31:0] acq_status_word(acq_status_t status, bit full);
    return {status.cap_num, 9'h000, full, status.frozen, status.busy, status.queued};
  endfunction

  task automatic test_acq_registers();
    logic [31:0] regs[logic [15:0]];
    logic [31:0] data;
    logic [63:0] words[8];
    acq_rec_t last_rec;
    acq_job_t want;
    int pushes_before;
    logic [15:0] staging[] = '{
        REG_JOB_CODE,
        REG_JOB_LFSR1_A,
        REG_JOB_LFSR1_B,
        REG_JOB_LFSR2_A,
        REG_JOB_LFSR2_B,
        REG_JOB_CODE_RATE,
        REG_JOB_SHAPE,
        REG_JOB_SCALE,
        REG_JOB_CENTER,
        REG_JOB_STEP,
        REG_JOB_WINDOW,
        REG_JOB_THRESH,
        REG_JOB_ARM,
        REG_JOB_CODE_RATE0,
        REG_JOB_PERIOD0_LO,
        REG_JOB_PERIOD0_HI,
        REG_JOB_PER_AID
    };

    // Settings reach the resampler and the ring
    for (int k = 0; k < 6; k++) begin
      stage_random(REG_ACQ_CTRL, regs);
      stage_random(REG_ACQ_IF, regs);
      stage_random(REG_ACQ_RS_RATE, regs);
      stage_random(REG_ACQ_RS_PERIOD, regs);
      check(
          acq_cfg.enable == regs[REG_ACQ_CTRL][0] && acq_cfg.rs_shift == regs[REG_ACQ_CTRL][11:8] &&
              acq_cfg.if_rate == regs[REG_ACQ_IF] && acq_cfg.rs_rate == regs[REG_ACQ_RS_RATE] &&
              acq_cfg.rs_period == regs[REG_ACQ_RS_PERIOD],
          $sformatf("o_acq_cfg %h after ACQ_CTRL %h", acq_cfg, regs[REG_ACQ_CTRL]));
    end
    reg_write(REG_ACQ_CTRL, ACQ_CTRL_AT_RESET);
    reg_write(REG_ACQ_IF, 32'h0);
    reg_write(REG_ACQ_RS_RATE, RS_RATE_AT_RESET);
    reg_write(REG_ACQ_RS_PERIOD, RS_PERIOD_AT_RESET);

    // Status words. FULL may be left set by the interrupt tests.
    reg_write(REG_ACQ_STATUS, 32'(1 << ACQ_FULL_BIT));
    for (int k = 0; k < 8; k++) begin
      acq_status_t status;
      status.queued = 4'($urandom_range(8, 0));
      status.busy = 1'($urandom);
      status.frozen = 1'($urandom);
      status.cap_num = (k == 7) ? 16'hFFFF : 16'($urandom);
      status.unbroken = (k == 7) ? 17'h1_0000 : 17'($urandom_range(65536, 0));
      status.push_drop = (k == 7) ? 32'hFFFF_FFFF : 32'($urandom);
      status.jobs_done = 32'($urandom);
      status.req_map = (k == 6) ? {60{1'b1}} : {28'($urandom), 32'($urandom)};
      acq_status_in <= status;
      @(posedge clk);
      reg_expect(REG_ACQ_STATUS, acq_status_word(status, 0), " ACQ_STATUS");
      reg_expect(REG_ACQ_UNBROKEN, 32'(status.unbroken), " ACQ_UNBROKEN");
      reg_expect(REG_ACQ_PUSH_DROP, status.push_drop, " ACQ_PUSH_DROP");
      reg_expect(REG_ACQ_JOBS_DONE, status.jobs_done, " ACQ_JOBS_DONE");
      reg_expect(REG_ACQ_REQ_LO, status.req_map[31:0], " ACQ_REQ_LO");
      reg_expect(REG_ACQ_REQ_HI, {4'h0, status.req_map[59:32]}, " ACQ_REQ_HI");
    end
    reg_write(REG_ACQ_STATUS, 32'hFFFF_FFFF);
    reg_write(REG_ACQ_UNBROKEN, 32'hFFFF_FFFF);
    reg_write(REG_ACQ_PUSH_DROP, 32'h0);
    reg_write(REG_ACQ_JOBS_DONE, 32'h0);
    reg_write(REG_ACQ_REQ_LO, 32'h0);
    reg_write(REG_ACQ_REQ_HI, 32'h0);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 0), " ACQ_STATUS after writes");
    reg_expect(REG_ACQ_UNBROKEN, 32'(acq_status_in.unbroken), " ACQ_UNBROKEN after a write");
    reg_expect(REG_ACQ_PUSH_DROP, acq_status_in.push_drop, " ACQ_PUSH_DROP after a write");
    reg_expect(REG_ACQ_JOBS_DONE, acq_status_in.jobs_done, " ACQ_JOBS_DONE after a write");
    reg_expect(REG_ACQ_REQ_LO, acq_status_in.req_map[31:0], " ACQ_REQ_LO after a write");

    // FULL is set by a refused push, sticky, and cleared only by a one in
    // bit 6 of byte 0. ACQ_DONE does not set it.
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    pulse_irq(IRQ_BIT_ACQ_DONE);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 0), " ACQ_STATUS after ACQ_DONE");
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_BIT_ACQ_DONE), " IRQ_STATUS after ACQ_DONE");
    pulse_irq(IRQ_BIT_ACQ_FULL);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1),
               " ACQ_STATUS.FULL after the pulse");
    reg_expect(REG_IRQ_STATUS, 32'(1 << IRQ_BIT_ACQ_DONE | 1 << IRQ_BIT_ACQ_FULL),
               " IRQ_STATUS after ACQ_FULL");
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " ACQ_STATUS.FULL sticky");
    reg_write(REG_ACQ_STATUS, 32'h0);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " FULL after writing 0");
    reg_write(REG_ACQ_STATUS, ~32'(1 << ACQ_FULL_BIT));
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " FULL after W1C of other bits");
    reg_write(REG_ACQ_STATUS, 32'h0000_4040, 4'b1110);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " FULL with byte 0 not strobed");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " FULL after W1C of IRQ_STATUS");
    reg_write(REG_ACQ_STATUS, 32'(1 << ACQ_FULL_BIT));
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 0), " ACQ_STATUS after W1C of FULL");
    pulse_irq(IRQ_BIT_ACQ_FULL);
    irq_set_on_write = IRQ_BIT_ACQ_FULL;
    reg_write(REG_ACQ_STATUS, 32'(1 << ACQ_FULL_BIT));
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 1), " FULL set in the W1C cycle");
    reg_write(REG_ACQ_STATUS, 32'(1 << ACQ_FULL_BIT));
    reg_expect(REG_ACQ_STATUS, acq_status_word(acq_status_in, 0), " FULL after a plain W1C");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    acq_status_in <= '0;

    // ACQ_RESULT0 to ACQ_RESULT15 read the eight record words, low half first
    for (int k = 0; k < 4; k++) begin
      for (int w = 0; w < 8; w++) words[w] = {32'($urandom), 32'($urandom)};
      last_rec.hdr = words[0];
      for (int w = 1; w < 8; w++) last_rec.body[w] = words[w];
      acq_last_rec_in <= last_rec;
      @(posedge clk);
      for (int i = 0; i < ACQ_RESULT_REGS; i++)
      reg_expect(REG_ACQ_RESULT0 + 16'(4 * i), words[i/2][32*(i%2)+:32], $sformatf(
                 " ACQ_RESULT%0d", i));
    end
    reg_write(REG_ACQ_RESULT0 + 16'h8, 32'h0);
    reg_expect(REG_ACQ_RESULT0 + 16'h8, words[1][31:0], " ACQ_RESULT2 after a write");
    reg_expect(REG_ACQ_RESULT0 | 16'h3, words[0][31:0], " ACQ_RESULT0 with address bits 1:0 set");
    acq_last_rec_in <= '0;

    // JOB_PUSH sends the staged job once, as written
    for (int k = 0; k < 12; k++) begin
      foreach (staging[i]) stage_random(staging[i], regs);
      want = staged_job(regs);
      pushes_before = acq_pushes;
      reg_write(REG_JOB_PUSH, $urandom | 32'h1);
      repeat (3) @(posedge clk);
      check(acq_pushes == pushes_before + 1, $sformatf(
            "%0d job pushes for one JOB_PUSH", acq_pushes - pushes_before));
      check(seen_job == want, $sformatf("pushed job %h, expected %h", seen_job, want));
      reg_expect(REG_JOB_PUSH, 32'h0, " JOB_PUSH reads as zero");
      foreach (staging[i]) reg_expect(staging[i], regs[staging[i]], " staging kept after a push");
    end

    // A write without bit 0, or without byte 0, pushes nothing.
    pushes_before = acq_pushes;
    reg_write(REG_JOB_PUSH, 32'hFFFF_FFFE);
    reg_write(REG_JOB_PUSH, 32'hFFFF_FFFF, 4'b1110);
    reg_write(REG_JOB_PUSH, 32'h0);
    repeat (3) @(posedge clk);
    check(acq_pushes == pushes_before, "JOB_PUSH without bit 0 pushed a job");

    // Pushes back to back, each with the job staged before it
    for (int k = 0; k < 4; k++) begin
      stage_random(REG_JOB_SHAPE, regs);
      want = staged_job(regs);
      pushes_before = acq_pushes;
      reg_write(REG_JOB_PUSH, 32'h1);
      repeat (2) @(posedge clk);
      check(acq_pushes == pushes_before + 1 && seen_job == want, $sformatf(
            "back-to-back push %0d: %0d pushes, job %h, expected %h",
            k,
            acq_pushes - pushes_before,
            seen_job,
            want
            ));
    end
    foreach (staging[i]) reg_write(staging[i], 32'h0);
  endtask

  // TESTS: LOCK MONITOR AND RECOVERY REGISTERS
  int lock_pulses = 0;
  int lprof_pulses = 0;
  int tmpl_pulses = 0;
  int xc_clear_cycles = 0;
  logic [CH_W-1:0] seen_lock_ch;
  lock_cfg_t seen_lock_cfg;
  logic seen_lock_start;
  logic [LPROF_W-1:0] seen_lprof_idx;
  lock_prof_t seen_lprof;
  logic seen_tmpl_idx;
  rec_tmpl_t seen_tmpl;
  logic [1:0][XC_ENTRIES-1:0] seen_xc_clear;
  xc_cfg_t xc_cfg_at_clear;

  always @(posedge clk) begin
    if (rst_n) begin
      if (lock_we) begin
        lock_pulses++;
        seen_lock_ch = lock_ch;
        seen_lock_cfg = lock_cfg;
        seen_lock_start = lock_start;
      end
      if (lprof_we) begin
        lprof_pulses++;
        seen_lprof_idx = lprof_idx;
        seen_lprof = lprof;
      end
      if (tmpl_we) begin
        tmpl_pulses++;
        seen_tmpl_idx = tmpl_idx;
        seen_tmpl = tmpl;
      end
      if (xc_clear != '0) begin
        xc_clear_cycles++;
        seen_xc_clear |= xc_clear;
        xc_cfg_at_clear = xc_cfg;
      end
    end
  end

  // Register values after reset, as the register table gives them
  typedef logic [31:0] reg_map_t[logic [15:0]];

  function automatic reg_map_t reset_regs();
    reg_map_t regs;
    foreach (rw_regs[i]) regs[rw_regs[i].addr] = rw_regs[i].reset;
    return regs;
  endfunction

  // The settings as the register table lays them out
  function automatic lock_cfg_t staged_lock_cfg(logic [31:0] regs[logic [15:0]]);
    lock_cfg_t cfg;
    logic [31:0] word = regs[REG_LOCK_CFG];
    cfg = '0;
    cfg.rec_en = word[0];
    cfg.boc = word[1];
    cfg.xc_weak = word[2];
    cfg.pilot = word[3];
    cfg.profile = word[5:4];
    cfg.tmpl = word[6];
    cfg.bit_len = word[12:8];
    cfg.partner = word[21:16];
    cfg.partner_valid = word[22];
    cfg.epoch_ratio = word[26:24];
    cfg.code_ofs = regs[REG_LOCK_CODE_OFS];
    return cfg;
  endfunction

  function automatic lock_prof_t staged_lprof(logic [31:0] regs[logic [15:0]]);
    lock_prof_t prof_value;
    prof_value = '0;
    prof_value.nw_m = regs[REG_LPROF_CN0][4:0];
    prof_value.nw_k = regs[REG_LPROF_CN0][15:8];
    prof_value.cn0_bias = regs[REG_LPROF_CN0][23:16];
    prof_value.pli_th = regs[REG_LPROF_CN0][31:24];
    prof_value.out_w = regs[REG_LPROF_OUT][5:0];
    prof_value.out_n = regs[REG_LPROF_OUT][11:8];
    prof_value.nf_k = regs[REG_LPROF_OUT][15:12];
    prof_value.out_th = regs[REG_LPROF_OUT][31:16];
    prof_value.hold_max = regs[REG_LPROF_HOLD][7:0];
    prof_value.bs_min = regs[REG_LPROF_HOLD][13:8];
    prof_value.bs_gap = regs[REG_LPROF_HOLD][21:16];
    prof_value.slip_th = regs[REG_LPROF_SLIP][15:0];
    prof_value.sp_w = regs[REG_LPROF_SP][5:0];
    prof_value.sp_n = regs[REG_LPROF_SP][13:8];
    prof_value.slew = regs[REG_LPROF_SLEW];
    return prof_value;
  endfunction

  function automatic rec_tmpl_t staged_tmpl(logic [31:0] regs[logic [15:0]]);
    rec_tmpl_t value;
    value = '0;
    value.id = regs[REG_TMPL_SHAPE][7:0];
    value.size_16k = regs[REG_TMPL_SHAPE][9];
    value.k = regs[REG_TMPL_SHAPE][14:10];
    value.nbins = regs[REG_TMPL_SHAPE][22:16];
    value.excl = regs[REG_TMPL_SHAPE][28:24];
    value.nbins_warm = regs[REG_TMPL_WARM][6:0];
    value.prod_shift = regs[REG_TMPL_SCALE][3:0];
    value.pwr_shift = regs[REG_TMPL_SCALE][12:8];
    value.step = regs[REG_TMPL_STEP];
    value.th_noise = regs[REG_TMPL_THRESH][15:0];
    value.th_second = regs[REG_TMPL_THRESH][31:16];
    value.code_rate = regs[REG_TMPL_CODE_RATE];
    value.code_rate0 = regs[REG_TMPL_CODE_RATE0];
    value.period0 = {regs[REG_TMPL_PERIOD0_HI][7:0], regs[REG_TMPL_PERIOD0_LO]};
    value.per_aid = regs[REG_TMPL_PER_AID];
    return value;
  endfunction

  function automatic xc_cfg_t expected_xc_cfg(logic [31:0] regs[logic [15:0]]);
    xc_cfg_t cfg;
    cfg = '0;
    cfg.len = regs[REG_XC_CTRL][5:0];
    cfg.hi = regs[REG_XC_CTRL][13:8];
    cfg.lo = regs[REG_XC_CTRL][21:16];
    cfg.windows = regs[REG_XC_CTRL][31:24];
    cfg.gap = regs[REG_XC_GAP][7:0];
    cfg.tol = regs[REG_XC_TOL];
    cfg.modulus = regs[REG_XC_MOD];
    cfg.inverse = regs[REG_XC_INV];
    cfg.bit_samples = regs[REG_XC_BIT];
    for (int band = 0; band < 2; band++) begin
      for (int entry = 0; entry < 8; entry++) begin
        logic [7:0] entry_byte;
        entry_byte = regs[REG_XC_TABLE+16'(8*band+4*(entry/4))][8*(entry%4)+:8];
        cfg.entries[band][entry].ch = entry_byte[5:0];
        cfg.entries[band][entry].valid = entry_byte[7];
      end
    end
    return cfg;
  endfunction

  function automatic rec_cfg_t expected_rec_cfg(logic [31:0] regs[logic [15:0]]);
    rec_cfg_t cfg;
    cfg = '0;
    cfg.enable = regs[REG_REC_CTRL][0];
    cfg.max_narrow = regs[REG_REC_CTRL][7:4];
    cfg.max_warm = regs[REG_REC_CTRL][11:8];
    cfg.l5_if = regs[REG_REC_L5_IF];
    cfg.l5_code_rate0 = regs[REG_REC_L5_CODE_RATE0];
    cfg.l5_period0 = {regs[REG_REC_L5_PERIOD0_HI][7:0], regs[REG_REC_L5_PERIOD0_LO]};
    cfg.l5_per_aid = regs[REG_REC_L5_PER_AID];
    return cfg;
  endfunction

  function automatic logic [31:0] lock_state_word(lock_entry_t entry);
    return {entry.flags, entry.cn0, 7'h00, entry.cn0_valid, entry.tag};
  endfunction

  task automatic test_lock_registers();
    logic [31:0] regs[logic [15:0]];
    logic [31:0] value;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0][XC_ENTRIES-1:0] want_clear;
    int count_before;
    int commands_before;
    int ch;
    int index;
    int wstatus;
    int rstatus;
    foreach (rw_regs[i]) reg_read(rw_regs[i].addr, regs[rw_regs[i].addr]);

    // LOCK reaches the lock monitor with the staged settings, not the
    // arbiter, and does not wait for the arbiter.
    for (int k = 0; k < 12; k++) begin
      ch = (k == 0) ? 59 : $urandom_range(NUM_CHANNELS - 1, 0);
      stage_random(REG_LOCK_CFG, regs);
      stage_random(REG_LOCK_CODE_OFS, regs);
      count_before = lock_pulses;
      commands_before = commands_seen;
      host_ready <= 1'(k % 2);
      reg_write(REG_CMD, {21'h0, 3'(CMD_LOCK), 2'b00, 6'(ch)});
      repeat (3) @(posedge clk);
      check(lock_pulses == count_before + 1, $sformatf(
            "%0d LOCK pulses for one LOCK command", lock_pulses - count_before));
      check(seen_lock_ch == CH_W'(ch) && seen_lock_cfg == staged_lock_cfg(regs
            ) && seen_lock_start == regs[REG_LOCK_CFG][7], $sformatf(
            "LOCK to channel %0d: channel %0d settings %h start %0b, expected %h start %0b",
            ch,
            seen_lock_ch,
            seen_lock_cfg,
            seen_lock_start,
            staged_lock_cfg(
                regs
            ),
            regs[REG_LOCK_CFG][7]
            ));
      check(commands_seen == commands_before && !host_valid, "LOCK issued an engine command");
      reg_expect(REG_CMD_STATUS, 32'h0, " CMD_STATUS after LOCK");
      host_ready <= 1'b1;
    end
    count_before = lock_pulses;
    reg_write(REG_CMD, {21'h0, 3'(CMD_LOCK), 2'b00, 6'd60});
    reg_write(REG_CMD, {21'h0, 3'(CMD_LOCK), 2'b00, 6'd63});
    reg_write(REG_CMD, {21'h0, 3'(CMD_LOOP), 2'b00, 6'd5});
    reg_write(REG_CMD, {21'h0, 3'(CMD_NOP), 2'b00, 6'd5});
    repeat (3) @(posedge clk);
    check(lock_pulses == count_before, "LOCK pulse for a channel above 59 or another opcode");

    // LPROF_CMD copies the six profile staging registers.
    for (int k = 0; k < 8; k++) begin
      index = (k < NUM_LOCK_PROFILES) ? k : $urandom_range(NUM_LOCK_PROFILES - 1, 0);
      for (int i = 0; i < NUM_LPROF_REGS; i++) stage_random(REG_LPROF_CN0 + 16'(4 * i), regs);
      count_before = lprof_pulses;
      reg_write(REG_LPROF_CMD, {$urandom_range(32'h3FFF_FFFF, 0), 2'(index)});
      repeat (3) @(posedge clk);
      check(lprof_pulses == count_before + 1, $sformatf(
            "%0d lock profile writes for one LPROF_CMD", lprof_pulses - count_before));
      check(seen_lprof_idx == LPROF_W'(index) && seen_lprof == staged_lprof(regs), $sformatf(
            "LPROF_CMD %0d: profile %0d values %h, expected %h",
            index,
            seen_lprof_idx,
            seen_lprof,
            staged_lprof(
                regs
            )
            ));
      reg_expect(REG_LPROF_CMD, 32'h0, " LPROF_CMD reads as zero");
    end

    // TMPL_CMD copies the template staging registers.
    for (int k = 0; k < 6; k++) begin
      index = (k < NUM_TEMPLATES) ? k : $urandom_range(NUM_TEMPLATES - 1, 0);
      for (int i = 0; i < NUM_TMPL_REGS; i++) stage_random(REG_TMPL_SHAPE + 16'(4 * i), regs);
      count_before = tmpl_pulses;
      reg_write(REG_TMPL_CMD, {$urandom_range(32'h7FFF_FFFF, 0), 1'(index)});
      repeat (3) @(posedge clk);
      check(tmpl_pulses == count_before + 1, $sformatf(
            "%0d template writes for one TMPL_CMD", tmpl_pulses - count_before));
      check(seen_tmpl_idx == 1'(index) && seen_tmpl == staged_tmpl(regs), $sformatf(
            "TMPL_CMD %0d: template %0d values %h, expected %h",
            index,
            seen_tmpl_idx,
            seen_tmpl,
            staged_tmpl(
                regs
            )
            ));
      reg_expect(REG_TMPL_CMD, 32'h0, " TMPL_CMD reads as zero");
    end

    // Settings held in the registers
    for (int k = 0; k < 4; k++) begin
      stage_random(REG_REC_CTRL, regs);
      for (int i = 0; i < 5; i++) stage_random(REG_REC_L5_IF + 16'(4 * i), regs);
      stage_random(REG_LOCK_STALL, regs);
      for (int i = 0; i < 6; i++) stage_random(REG_XC_CTRL + 16'(4 * i), regs);
      check(rec_cfg == expected_rec_cfg(regs), $sformatf(
            "o_rec_cfg %h, expected %h", rec_cfg, expected_rec_cfg(regs)));
      check(lock_stall == regs[REG_LOCK_STALL], "o_lock_stall");
      check(xc_cfg == expected_xc_cfg(regs), $sformatf(
            "o_xc_cfg %h, expected %h", xc_cfg, expected_xc_cfg(regs)));
    end

    // A table write restarts the histories of the entries in the bytes it
    // writes, and only those, together with the new entries.
    for (int k = 0; k < 16; k++) begin
      int word = k % 4;
      logic [15:0] addr = REG_XC_TABLE + 16'(4 * word);
      strb = (k < 4) ? 4'hF : 4'($urandom_range(15, 1));
      value = $urandom;
      want_clear = '0;
      for (int b = 0; b < 4; b++) want_clear[word/2][4*(word%2)+b] = strb[b];
      seen_xc_clear = '0;
      count_before  = xc_clear_cycles;
      reg_write(addr, value, strb);
      regs[addr] = merge_strobes(regs[addr], value, strb) & 32'hBFBF_BFBF;
      repeat (3) @(posedge clk);
      check(xc_clear_cycles == count_before + 1 && seen_xc_clear == want_clear, $sformatf(
            "XC_TABLE word %0d strobes %b: %0d clear cycles, entries %b, expected %b",
            word,
            strb,
            xc_clear_cycles - count_before,
            seen_xc_clear,
            want_clear
            ));
      check(xc_cfg_at_clear.entries == expected_xc_cfg(regs).entries, $sformatf(
            "XC_TABLE word %0d: entries at the clear %h, expected %h",
            word,
            xc_cfg_at_clear.entries,
            expected_xc_cfg(
                regs
            ).entries
            ));
    end
    count_before = xc_clear_cycles;
    reg_write(REG_XC_CTRL, regs[REG_XC_CTRL]);
    reg_write(REG_XC_TABLE, 32'hFFFF_FFFF, 4'h0);
    repeat (3) @(posedge clk);
    check(xc_clear_cycles == count_before, "history clear without a strobed table byte");

    // Read-only registers follow their inputs, and writes do not reach them.
    for (int k = 0; k < 6; k++) begin
      lock_drop_in <= (k == 5) ? '1 : $urandom;
      rec_ev_drop_in <= (k == 5) ? '1 : $urandom;
      rec_req_in <= (k == 4) ? '1 : {28'($urandom), 32'($urandom)};
      rec_wait_in <= (k == 4) ? '1 : {28'($urandom), 32'($urandom)};
      for (int i = 0; i < NUM_CHANNELS; i++) lock_in[i] <= (k == 4) ? '1 : 25'($urandom);
      @(posedge clk);
      reg_expect(REG_LOCK_DROP, lock_drop_in, " LOCK_DROP");
      reg_expect(REG_REC_EVENT_DROP, rec_ev_drop_in, " REC_EVENT_DROP");
      reg_expect(REG_REC_REQ_LO, rec_req_in[31:0], " REC_REQ_LO");
      reg_expect(REG_REC_REQ_HI, {4'h0, rec_req_in[59:32]}, " REC_REQ_HI");
      reg_expect(REG_REC_WAIT_LO, rec_wait_in[31:0], " REC_WAIT_LO");
      reg_expect(REG_REC_WAIT_HI, {4'h0, rec_wait_in[59:32]}, " REC_WAIT_HI");
      for (int i = 0; i < 12; i++) begin
        ch = (i < 2) ? i * 59 : $urandom_range(NUM_CHANNELS - 1, 0);
        reg_expect(REG_LOCK_STATE + 16'(4 * ch), lock_state_word(lock_in[ch]), $sformatf(
                   " LOCK_STATE %0d", ch));
      end
    end
    reg_write(REG_LOCK_DROP, ~lock_drop_in);
    reg_write(REG_REC_EVENT_DROP, ~rec_ev_drop_in);
    reg_write(REG_REC_REQ_LO, 32'h0);
    reg_write(REG_REC_WAIT_HI, 32'h0);
    reg_write(REG_LOCK_STATE + 16'h4, ~lock_state_word(lock_in[1]));
    reg_expect(REG_LOCK_DROP, lock_drop_in, " LOCK_DROP after a write");
    reg_expect(REG_REC_EVENT_DROP, rec_ev_drop_in, " REC_EVENT_DROP after a write");
    reg_expect(REG_REC_REQ_LO, rec_req_in[31:0], " REC_REQ_LO after a write");
    reg_expect(REG_REC_WAIT_HI, {4'h0, rec_wait_in[59:32]}, " REC_WAIT_HI after a write");
    reg_expect(REG_LOCK_STATE + 16'h4, lock_state_word(lock_in[1]), " LOCK_STATE 1 after a write");
    reg_expect(REG_LOCK_STATE | 16'h3, lock_state_word(lock_in[0]), " LOCK_STATE 0 with bits 1:0");

    // Same-cycle read and write of one address: the read sees the write.
    for (int k = 0; k < 4; k++) begin
      logic [15:0] addr = (k % 2 == 0) ? REG_LOCK_CODE_OFS : REG_XC_TABLE + 16'hC;
      logic [31:0] mask = (k % 2 == 0) ? 32'hFFFF_FFFF : 32'hBFBF_BFBF;
      value = $urandom;
      @(posedge clk);
      fork
        u_host.write(addr, value, wstatus, 4'hF, 1'b1);
        u_host.read(addr, data, rstatus, 1'b1);
      join
      check(wstatus == RESP_OKAY && rstatus == RESP_OKAY, "same-cycle read and write responses");
      check(data == (value & mask), $sformatf(
            "same-cycle read of %h: %h, expected the written %h", addr, data, value & mask));
      regs[addr] = value & mask;
    end

    // Back to reset values for the later tests
    lock_drop_in <= '0;
    rec_ev_drop_in <= '0;
    rec_req_in <= '0;
    rec_wait_in <= '0;
    lock_in <= '0;
    foreach (rw_regs[i])
      if (rw_regs[i].addr >= REG_REC_CTRL && rw_regs[i].addr < REG_LOCK_STATE)
        reg_write(rw_regs[i].addr, rw_regs[i].reset);
  endtask

  // TESTS: CODE RAM WRITES
  typedef struct {
    logic [CODE_AW-1:0] addr;
    logic [CODE_DW-1:0] data;
    longint cycle;
  } code_write_t;

  code_write_t code_writes[$];

  always @(posedge clk) begin
    if (rst_n && code_we && code_wready) begin
      code_write_t entry;
      entry.addr  = code_addr;
      entry.data  = code_wdata;
      entry.cycle = cycle;
      code_writes.push_back(entry);
    end
  end

  task automatic test_code_ram();
    logic [CODE_AW-1:0] addr = CODE_AW'(11'h7FD);
    logic [31:0] lo;
    logic [31:0] hi;
    int status;
    code_writes.delete();
    reg_write(REG_CODE_ADDR, 32'(addr));
    for (int k = 0; k < 8; k++) begin
      lo = $urandom;
      hi = $urandom;
      reg_write(REG_CODE_DATA_LO, lo);
      code_wready <= 1'b0;
      fork
        u_host.write(REG_CODE_DATA_HI, hi, status);
        begin
          int waited = 0;
          while (!code_we && waited < 60) begin
            @(posedge clk);
            waited++;
          end
          repeat ($urandom_range(12, 0)) @(posedge clk);
          check(code_we && code_addr == addr && code_wdata == {hi, lo}, $sformatf(
                "code word %0d: we %0b addr %h data %h, expected addr %h data %h",
                k,
                code_we,
                code_addr,
                code_wdata,
                addr,
                {
                  hi, lo
                }
                ));
          code_wready <= 1'b1;
        end
      join
      check(status == RESP_OKAY, "CODE_DATA_HI response");
      check(code_writes.size() == k + 1, $sformatf(
            "%0d code RAM writes after %0d words", code_writes.size(), k + 1));
      if (code_writes.size() == k + 1)
        check(code_writes[k].cycle < b_cycle, $sformatf(
              "CODE_DATA_HI response at cycle %0d, RAM write at %0d", b_cycle, code_writes[k].cycle
              ));
      addr++;
      reg_expect(REG_CODE_ADDR, 32'(addr), " CODE_ADDR increments and wraps");
      reg_expect(REG_CODE_DATA_LO, lo, " CODE_DATA_LO kept");
    end
    reg_expect(REG_CODE_DATA_HI, 32'h0, " CODE_DATA_HI reads as zero");
    code_wready <= 1'b1;
  endtask

  // RECORD WRITER TESTS
  task automatic push_dump(dump_t dump);
    dump_queue.push_back(dump);
  endtask

  task automatic push_col_event(event_t ev);
    col_queue.push_back(ev);
  endtask

  task automatic push_rs_event(event_t ev);
    rs_queue.push_back(ev);
  endtask

  // While the memory side holds the writer off, every source keeps its events
  // until the writer takes them, and none is dropped while the ring has room.
  task automatic test_events_held();
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    int written_before;
    int presented_before;
    int per_source = 12;
    account("before events held off");
    reg_read(REG_REC_DROP, drops_before);
    written_before = written;
    presented_before = presented;
    u_mem.aw_ready_pct = 0;
    u_mem.w_ready_pct = 0;
    for (int k = 0; k < per_source; k++) begin
      send_seq_event(random_event(0));
      push_col_event(random_event(1));
      push_rs_event(random_rs_event());
    end
    repeat (300) @(posedge clk);
    check(seq_requests.size() > 0 && col_queue.size() > 0 && rs_queue.size() > 0, $sformatf(
          "sources not held off: %0d %0d %0d events left",
          seq_requests.size(),
          col_queue.size(),
          rs_queue.size()
          ));
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct  = 80;
    account("events held off");
    reg_read(REG_REC_DROP, drops_after);
    check(drops_after == drops_before, $sformatf(
          "REC_DROP went from %0d to %0d while events were held off", drops_before, drops_after));
    check(written - written_before == 3 * per_source && presented - presented_before == 3 * per_source,
          $sformatf("%0d of %0d held events written", written - written_before, 3 * per_source));
  endtask

  // One record at a time, each written before the next, so the sequence
  // numbers are known exactly.
  task automatic test_records_serial();
    logic [31:0] data;
    serial_mode = 1;
    for (int k = 0; k < 25; k++) begin
      case (k % 5)
        0: push_dump(random_dump(1));
        1: send_seq_event(random_event(0));
        2: push_col_event(random_event(1));
        3: push_rs_event(random_rs_event());
        default: push_dump(random_dump(0));
      endcase
      wait_idle();
      drain_ring();
    end
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC], "REC interrupt status after records were written");
    check(!data[IRQ_REC_DROP] && !data[IRQ_DMA_ERR],
          "no drop or error status after serial records");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // EVENT_EN clear: events are no records and take no sequence number
    reg_write(REG_DMA_CTRL, 32'h1);
    event_en_mirror = 0;
    for (int k = 0; k < 4; k++) begin
      send_seq_event(random_event(0));
      push_col_event(random_event(1));
      push_rs_event(random_rs_event());
      wait_idle();
    end
    reg_read(REG_IRQ_STATUS, data);
    check(data[2:0] == 3'b000, $sformatf("IRQ_STATUS %h after events with EVENT_EN clear", data));
    reg_expect(REG_WR_PTR, host_rd, " WR_PTR after events with EVENT_EN clear");
    reg_write(REG_DMA_CTRL, 32'h3);
    event_en_mirror = 1;
    for (int k = 0; k < 4; k++) begin
      push_dump(random_dump(1));
      wait_idle();
      drain_ring();
    end
    serial_mode = 0;
    account("serial records");
  endtask

  // MEASUREMENT RECORDS
  // The latch side holds a record on the port until the writer pops it. Its
  // sequence field carries junk, and a header record carries junk past its
  // one unit, which the writer must not write.
  meas_rec_t meas_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      meas_queue.delete();
      meas_src_valid <= 1'b0;
    end else begin
      if (meas_src_pop) begin
        check(meas_src_valid, "o_meas_pop without a valid measurement record");
        if (meas_src_valid && meas_queue.size() > 0)
          present(SRC_MEAS, meas_expected(meas_queue.pop_front()));
      end
      meas_src_valid <= meas_queue.size() > 0;
      if (meas_queue.size() > 0) meas_src_rec <= meas_queue[0];
    end
  end

  function automatic meas_rec_t meas_header_rec(logic [15:0] set_num,
                                                logic [NUM_CHANNELS-1:0] running);
    meas_rec_t rec;
    rec.hdr = '{
        info: set_num,
        seq: 16'($urandom),
        tag: 8'h00,
        ch: REC_NO_CHANNEL,
        len_units: 8'(MEAS_HDR_REC_UNITS),
        rtype: REC_MEAS_HDR
    };
    rec.body[1] = {14'h0, 2'($urandom), 16'($urandom), 32'($urandom)};
    rec.body[2] = {16'($urandom), 16'($urandom), 32'($urandom)};
    rec.body[3] = {4'h0, running};
    for (int w = 4; w < 8; w++) rec.body[w] = {32'($urandom), 32'($urandom)};
    return rec;
  endfunction

  function automatic meas_rec_t meas_channel_rec(logic [15:0] set_num, int ch);
    meas_rec_t rec;
    rec.hdr = '{
        info: set_num,
        seq: 16'($urandom),
        tag: 8'($urandom),
        ch: 8'(ch),
        len_units: 8'(MEAS_CH_REC_UNITS),
        rtype: REC_MEAS_CH
    };
    rec.body[1] = {32'($urandom), 2'b00, 14'($urandom), 16'($urandom)};
    rec.body[2] = {32'($urandom), 32'($urandom)};
    rec.body[3] = {32'($urandom), 32'($urandom)};
    rec.body[4] = {31'h0, 1'($urandom), 8'($urandom), 8'($urandom), 16'($urandom)};
    for (int w = 5; w < 8; w++) rec.body[w] = '0;
    return rec;
  endfunction

  // The ring record: the header with the sequence number in bits 47:32, then
  // the body words of its length.
  function automatic rec_t meas_expected(meas_rec_t src);
    rec_t rec;
    rec.unit_count = int'(src.hdr.len_units);
    rec.words[0] =
        header(8'(src.hdr.rtype), src.hdr.len_units, src.hdr.ch, src.hdr.tag, src.hdr.info);
    for (int w = 1; w < 8; w++) rec.words[w] = (w < 4 * rec.unit_count) ? src.body[w] : 64'h0;
    return rec;
  endfunction

  // A set as the latch presents it: the header, then one record per running
  // channel in ascending order.
  function automatic int queue_meas_set(logic [15:0] set_num, int channels);
    logic [NUM_CHANNELS-1:0] running = '0;
    int unit_total = MEAS_HDR_REC_UNITS;
    while ($countones(running) < channels) running[$urandom_range(NUM_CHANNELS-1, 0)] = 1'b1;
    meas_queue.push_back(meas_header_rec(set_num, running));
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (running[ch]) begin
        meas_queue.push_back(meas_channel_rec(set_num, ch));
        unit_total += MEAS_CH_REC_UNITS;
      end
    end
    return unit_total;
  endfunction

  task automatic wait_meas_taken();
    int waited = 0;
    while ((meas_queue.size() > 0 || meas_src_valid) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200_000, "measurement records never taken by the writer");
  endtask

  // Walk the ring from the host's read offset to WR_PTR and list the
  // sequence number and type of every record, without freeing anything.
  task automatic scan_ring(output int seqs[$], output int types[$]);
    logic [31:0] wr_ptr;
    int unsigned offset = host_rd;
    seqs.delete();
    types.delete();
    reg_read(REG_WR_PTR, wr_ptr);
    while (offset != wr_ptr && seqs.size() < 256) begin
      logic [63:0] word;
      bit ok;
      word = ring_word(offset, ok);
      if (!ok || !(word[15:8] inside {8'd1, 8'd2})) break;
      seqs.push_back(int'(word[47:32]));
      types.push_back(int'(word[7:0]));
      offset = (offset + 32 * int'(word[15:8])) % ring_size();
    end
    check(offset == wr_ptr, $sformatf("ring walk ends at %0h, WR_PTR %0h", offset, wr_ptr));
  endtask

  // Sets that fit, then sets into a ring that is not drained. Run with the
  // 512-byte ring, which holds 15 units.
  task automatic test_meas_records();
    int unit_total;
    int first_order;
    int free_units;
    int kept[$];
    int dropped;
    int seqs[$];
    int types[$];
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    logic [31:0] wr_before;
    logic [31:0] data;
    account("before measurement records");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    // Three sets written one after the other, with exact sequence numbers
    // and WR_PTR moved by their units
    serial_mode = 1;
    reg_read(REG_WR_PTR, wr_before);
    unit_total = queue_meas_set(16'h0001, 3);
    unit_total += queue_meas_set(16'h0002, 0);
    unit_total += queue_meas_set(16'hFFFF, 2);
    wait_meas_taken();
    wait_idle();
    reg_expect(REG_WR_PTR, (wr_before + 32 * unit_total) % ring_size(),
               " after three measurement sets");
    drain_ring();
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC] && !data[IRQ_REC_DROP], $sformatf(
          "IRQ_STATUS %h after measurement records that fit", data));
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    account("measurement sets");

    // Without draining, each record is kept while its units fit in the free
    // space (the ring less one unit) and dropped otherwise. With 15 units
    // free, the second set loses two channel records to a single free unit,
    // which the third set's header then takes.
    reg_read(REG_REC_DROP, drops_before);
    first_order = presented;
    free_units  = int'(ring_size() / 32) - 1;
    void'(queue_meas_set(16'h0010, 4));
    void'(queue_meas_set(16'h0011, 4));
    void'(queue_meas_set(16'h0012, 4));
    kept.delete();
    dropped = 0;
    foreach (meas_queue[i]) begin
      if (int'(meas_queue[i].hdr.len_units) <= free_units) begin
        free_units -= int'(meas_queue[i].hdr.len_units);
        kept.push_back(first_order + i);
      end else begin
        dropped++;
      end
    end
    wait_meas_taken();
    wait_idle();
    scan_ring(seqs, types);
    check(seqs.size() == kept.size(), $sformatf(
          "%0d records in the full ring, %0d expected", seqs.size(), kept.size()));
    foreach (kept[i])
      if (i < seqs.size())
        check(seqs[i] == (kept[i] & 16'hFFFF), $sformatf(
              "full ring record %0d: sequence number %0d, expected %0d",
              i,
              seqs[i],
              kept[i] & 16'hFFFF
              ));
    reg_read(REG_REC_DROP, drops_after);
    check(drops_after - drops_before == dropped, $sformatf(
          "REC_DROP grew by %0d, %0d records did not fit", drops_after - drops_before, dropped));
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC_DROP], $sformatf("REC_DROP status after a full ring (%h)", data));
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    drain_ring();
    serial_mode = 0;
    account("measurement records into a full ring");
    $display("host: measurement records: %0d kept and %0d dropped in a full ring", kept.size(),
             dropped);
  endtask

  // Dumps and measurement records presented together must take turns, so
  // their sequence numbers alternate until one source runs out. Run with the
  // 4 KB ring, which holds all of them.
  task automatic test_meas_turns();
    int per_source = 24;
    int first_seq;
    int seqs[$];
    int types[$];
    int alternations = 0;
    account("before dumps and measurement records together");
    first_seq = presented;
    for (int k = 0; k < per_source; k++) push_dump(random_dump(1));
    for (int k = 0; k < per_source / 6; k++) void'(queue_meas_set(16'(16'h0020 + k), 5));
    wait_meas_taken();
    wait_idle();
    scan_ring(seqs, types);
    check(seqs.size() == 2 * per_source, $sformatf(
          "%0d records in the ring, %0d expected", seqs.size(), 2 * per_source));
    foreach (seqs[i]) begin
      check(seqs[i] == ((first_seq + i) & 16'hFFFF), $sformatf(
            "record %0d of the mix: sequence number %0d, expected %0d",
            i,
            seqs[i],
            (first_seq + i) & 16'hFFFF
            ));
      if (i > 0) begin
        bit meas_now = types[i] != int'(REC_CORR);
        bit meas_before = types[i-1] != int'(REC_CORR);
        check(meas_now != meas_before, $sformatf(
              "records %0d and %0d of the mix are both %s records",
              i - 1,
              i,
              meas_now ? "measurement" : "correlator"
              ));
        if (meas_now != meas_before) alternations++;
      end
    end
    drain_ring();
    account("dumps and measurement records together");
    $display("host: %0d alternations between correlator and measurement records", alternations);
  endtask

  // ACQUISITION RECORDS
  // The control holds a record on the port until the writer pops it. Its
  // sequence field carries junk, which the writer replaces.
  acq_rec_t acq_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      acq_queue.delete();
      acq_src_valid <= 1'b0;
    end else begin
      if (acq_src_pop) begin
        check(acq_src_valid, "o_acq_pop without a valid acquisition record");
        if (acq_src_valid && acq_queue.size() > 0)
          present(SRC_ACQ, acq_expected(acq_queue.pop_front()));
      end
      acq_src_valid <= acq_queue.size() > 0;
      if (acq_queue.size() > 0) acq_src_rec <= acq_queue[0];
    end
  end

  function automatic acq_rec_t random_acq_rec();
    acq_rec_t rec;
    bit armed = 1'($urandom);
    rec.hdr = '{
        info: {1'b0, 7'($urandom), 8'($urandom)},
        seq: 16'($urandom),
        tag: armed ? 8'($urandom) : 8'h00,
        ch: armed ? 8'($urandom_range(NUM_CHANNELS - 1, 0)) : REC_NO_CHANNEL,
        len_units: 8'd2,
        rtype: rec_type_e'(TYPE_ACQ)
    };
    for (int w = 1; w < 8; w++) rec.body[w] = {32'($urandom), 32'($urandom)};
    return rec;
  endfunction

  function automatic rec_t acq_expected(acq_rec_t src);
    rec_t rec;
    rec.unit_count = 2;
    rec.words[0]   = header(TYPE_ACQ, 8'd2, src.hdr.ch, src.hdr.tag, src.hdr.info);
    for (int w = 1; w < 8; w++) rec.words[w] = src.body[w];
    return rec;
  endfunction

  task automatic wait_acq_taken();
    int waited = 0;
    while ((acq_queue.size() > 0 || acq_src_valid) && waited < 200_000) begin
      @(posedge clk);
      waited++;
    end
    check(waited < 200_000, "acquisition records never taken by the writer");
  endtask

  // One at a time with exact sequence numbers, then into a ring that is not
  // drained, where each record needs two of the 15 free units. The record
  // written after the drops shows the gap in its sequence number. Run with
  // the 512-byte ring.
  task automatic test_acq_records();
    int first_order;
    int kept;
    int dropped;
    int seqs[$];
    int types[$];
    logic [31:0] drops_before;
    logic [31:0] drops_after;
    logic [31:0] wr_before;
    logic [31:0] data;
    account("before acquisition records");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    serial_mode = 1;
    for (int k = 0; k < 6; k++) begin
      reg_read(REG_WR_PTR, wr_before);
      acq_queue.push_back(random_acq_rec());
      wait_acq_taken();
      wait_idle();
      reg_expect(REG_WR_PTR, (wr_before + 64) % ring_size(), " after one acquisition record");
      drain_ring();
    end
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC] && !data[IRQ_REC_DROP], $sformatf(
          "IRQ_STATUS %h after acquisition records that fit", data));
    reg_write(REG_IRQ_STATUS, IRQ_ALL);

    reg_read(REG_REC_DROP, drops_before);
    first_order = presented;
    kept = (int'(ring_size() / 32) - 1) / 2;
    dropped = 3;
    repeat (kept + dropped) acq_queue.push_back(random_acq_rec());
    wait_acq_taken();
    wait_idle();
    scan_ring(seqs, types);
    check(seqs.size() == kept, $sformatf(
          "%0d records in the full ring, %0d expected", seqs.size(), kept));
    foreach (seqs[i])
      check(seqs[i] == ((first_order + i) & 16'hFFFF) && types[i] == int'(TYPE_ACQ), $sformatf(
            "full ring record %0d: type %h sequence number %0d, expected %0d",
            i,
            types[i],
            seqs[i],
            (first_order + i) & 16'hFFFF
            ));
    reg_read(REG_REC_DROP, drops_after);
    check(drops_after - drops_before == dropped, $sformatf(
          "REC_DROP grew by %0d, %0d acquisition records did not fit",
          drops_after - drops_before,
          dropped
          ));
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC_DROP], $sformatf("REC_DROP status after a full ring (%h)", data));
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    drain_ring();

    acq_queue.push_back(random_acq_rec());
    wait_acq_taken();
    wait_idle();
    scan_ring(seqs, types);
    check(seqs.size() == 1 && seqs[0] == ((first_order + kept + dropped) & 16'hFFFF), $sformatf(
          "record after %0d drops: sequence number %0d, expected %0d",
          dropped,
          seqs.size() > 0 ? seqs[0] : -1,
          (first_order + kept + dropped) & 16'hFFFF
          ));
    drain_ring();
    serial_mode = 0;
    account("acquisition records");
  endtask

  // Dumps, measurement records and acquisition records presented together
  // take turns in that order until one source runs out. Run with the 4 KB
  // ring, which holds all of them.
  task automatic test_acq_turns();
    int per_source = 18;
    int first_seq;
    int seqs[$];
    int types[$];
    int rotations = 0;
    account("before dumps, measurement and acquisition records together");
    first_seq = presented;
    for (int k = 0; k < per_source; k++) push_dump(random_dump(1));
    for (int k = 0; k < per_source / 6; k++) void'(queue_meas_set(16'(16'h0040 + k), 5));
    for (int k = 0; k < per_source; k++) acq_queue.push_back(random_acq_rec());
    wait_meas_taken();
    wait_acq_taken();
    wait_idle();
    scan_ring(seqs, types);
    check(seqs.size() == 3 * per_source, $sformatf(
          "%0d records in the ring, %0d expected", seqs.size(), 3 * per_source));
    foreach (seqs[i]) begin
      check(seqs[i] == ((first_seq + i) & 16'hFFFF), $sformatf(
            "record %0d of the mix: sequence number %0d, expected %0d",
            i,
            seqs[i],
            (first_seq + i) & 16'hFFFF
            ));
      if (i > 0) begin
        int current = source_of_type(types[i]);
        int previous = source_of_type(types[i-1]);
        int next_source = (previous == SRC_DUMP) ? SRC_MEAS : ((previous == SRC_MEAS) ? SRC_ACQ : SRC_DUMP);
        check(current == next_source, $sformatf(
              "record %0d of the mix is of source %0d after source %0d, expected %0d",
              i,
              current,
              previous,
              next_source
              ));
        if (current == next_source) rotations++;
      end
    end
    drain_ring();
    account("dumps, measurement and acquisition records together");
    $display("host: %0d turns in order among correlator, measurement and acquisition records",
             rotations);
  endtask

  function automatic int source_of_type(int rtype);
    if (rtype == int'(REC_CORR)) return SRC_DUMP;
    if (rtype == int'(TYPE_ACQ)) return SRC_ACQ;
    return SRC_MEAS;
  endfunction

  // Random traffic from all sources with the host draining slowly enough for
  // the ring to fill.
  bit traffic_on = 0;
  bit traffic_abort = 0;
  int traffic_permille = 40;

  task automatic traffic(int cycles);
    traffic_on = 1;
    repeat (cycles) begin
      @(posedge clk);
      if (traffic_abort) break;
      if ($urandom_range(999, 0) < traffic_permille && dump_queue.size() < 64)
        push_dump(random_dump($urandom_range(3, 0) != 0));
      if ($urandom_range(999, 0) < traffic_permille / 4) send_seq_event(random_event(0));
      if ($urandom_range(999, 0) < traffic_permille / 4) push_col_event(random_event(1));
      if ($urandom_range(999, 0) < traffic_permille / 8) push_rs_event(random_rs_event());
      if ($urandom_range(999, 0) < traffic_permille / 8 && acq_queue.size() < 8)
        acq_queue.push_back(random_acq_rec());
    end
    traffic_on = 0;
  endtask

  task automatic host_drainer(int cycles, int pause);
    longint stop_at = cycle + cycles;
    while (cycle < stop_at) begin
      repeat (pause) @(posedge clk);
      drain_ring();
    end
  endtask

  task automatic test_records_random();
    u_mem.aw_ready_pct = 60;
    u_mem.w_ready_pct = 70;
    u_mem.b_delay_max = 24;
    u_host.max_gap = 3;
    fork
      traffic(20000);
      host_drainer(20000, 300);
    join
    account("random traffic, 512-byte ring");
  endtask

  // Error responses stop the writer with WR_PTR at the last good record.
  longint aw_addr_by_burst[int];
  int burst_count_at_enable = 0;
  bit continuation = 0;
  int record_first_burst[int];  // by burst number, the burst of the record's first unit
  int w_burst = 0;
  int w_beat = 0;
  int current_first = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      continuation = 0;
      w_burst = u_mem.bursts_accepted;
      w_beat = 0;
    end else if (m_wvalid && m_wready) begin
      if (w_beat == 0) begin
        if (continuation) begin
          continuation = 0;
        end else begin
          current_first = w_burst;
          continuation  = (m_wdata[15:8] == 8'd2);
        end
        record_first_burst[w_burst] = current_first;
      end
      w_beat = m_wlast ? 0 : w_beat + 1;
      if (m_wlast) w_burst++;
    end
  end

  int aw_number = 0;
  always @(posedge clk) begin
    if (!rst_n) aw_number = u_mem.bursts_accepted;
    else if (m_awvalid && m_awready) begin
      aw_addr_by_burst[aw_number] = longint'(m_awaddr);
      aw_number++;
    end
  end

  task automatic test_error(logic [1:0] resp, int after);
    logic [31:0] data;
    int failed;
    int failed_before;
    int unsigned want_wr;
    int unsigned new_rd;
    account("before the error");
    failed_before = u_mem.bursts_failed;
    failed = u_mem.bursts_accepted + after;
    u_mem.error_by_burst[failed] = resp;
    fork
      traffic(3000);
      host_drainer(3000, 400);
    join
    wait_idle();
    check(u_mem.bursts_failed == failed_before + 1, "one error response was given");
    reg_read(REG_DMA_STATUS, data);
    check(data[0] && data[3:2] == resp, $sformatf("DMA_STATUS %h after response %0d", data, resp));
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_DMA_ERR], "DMA_ERR interrupt status");
    want_wr = 32'hFFFF_FFFF;
    if (record_first_burst.exists(failed) && aw_addr_by_burst.exists(record_first_burst[failed]))
      want_wr = 32'(aw_addr_by_burst[record_first_burst[failed]] - longint'(ring_base));
    reg_expect(REG_WR_PTR, want_wr, " WR_PTR at the record of the failed unit");
    drain_ring();

    // Later records are dropped and counted
    fork
      traffic(1500);
    join
    account("after the error");
    reg_read(REG_IRQ_STATUS, data);
    check(data[IRQ_REC_DROP], "REC_DROP interrupt status after drops");

    // Recovery through ENABLE with a new read pointer
    reg_write(REG_DMA_CTRL, 32'h2);
    reg_read(REG_DMA_STATUS, data);
    check(data[0], "ERROR holds while ENABLE is clear");
    new_rd = (host_rd + 32 * $urandom_range(5, 1)) % ring_size();
    u_mem.forget(ring_base, int'(ring_size()));
    host_rd = new_rd;
    reg_write(REG_RD_PTR, new_rd);
    reg_write(REG_DMA_CTRL, 32'h3);
    repeat (8) @(posedge clk);
    reg_read(REG_DMA_STATUS, data);
    check(!data[0], $sformatf("ERROR cleared by ENABLE (DMA_STATUS %h)", data));
    reg_expect(REG_WR_PTR, new_rd, " WR_PTR copied from RD_PTR by ENABLE");
    reg_write(REG_IRQ_STATUS, IRQ_ALL);
    fork
      traffic(2000);
      host_drainer(2000, 250);
    join
    account("after recovery");
  endtask

  // EXOKAY counts as success.
  task automatic test_exokay();
    logic [31:0] data;
    u_mem.error_by_burst[u_mem.bursts_accepted+1] = RESP_EXOKAY;
    push_dump(random_dump(1));
    push_dump(random_dump(1));
    wait_idle();
    reg_read(REG_DMA_STATUS, data);
    check(!data[0], "EXOKAY stops the writer");
    reg_read(REG_WR_PTR, data);
    check(data == (host_rd + 4 * 32) % ring_size(), "WR_PTR passes a unit answered EXOKAY");

    // The EXOKAY unit is not kept by the memory model, so the two records are
    // skipped by the reader and counted as written here.
    u_mem.forget(ring_base, int'(ring_size()));
    host_rd = data;
    reg_write(REG_RD_PTR, host_rd);
    void'(expected[SRC_DUMP].pop_back());
    void'(expected[SRC_DUMP].pop_back());
    presented -= 2;
  endtask

  // ENABLE cleared under traffic: records are dropped and counted, and
  // accepted records still commit.
  task automatic test_enable_toggle();
    fork
      traffic(4000);
      begin
        repeat (5) begin
          repeat ($urandom_range(600, 200)) @(posedge clk);
          reg_write(REG_DMA_CTRL, 32'h2);
          repeat ($urandom_range(300, 50)) @(posedge clk);
          wait_idle(0);
          drain_ring();
          reg_write(REG_RD_PTR, host_rd);
          reg_write(REG_DMA_CTRL, 32'h3);
        end
      end
    join
    account("ENABLE toggling");
  endtask

  // RESET IN MID-TRAFFIC
  task automatic test_reset(int length);
    int rstatus;
    int wstatus;
    logic [31:0] id;
    pulse_event_drop();
    drain_ring();
    u_mem.b_delay_max = 60;
    fork
      traffic(2000);
    join_none
    repeat (200) @(posedge clk);
    // The ring can fill before two bursts are outstanding, so it is drained
    // now and then while waiting.
    for (int wait_cycles = 0; wait_cycles < 2000 && u_mem.outstanding < 2; wait_cycles++) begin
      if (wait_cycles % 200 == 199) drain_ring();
      @(posedge clk);
    end
    check(u_mem.outstanding > 0 || m_awvalid || m_wvalid, $sformatf(
          "bursts in flight at the reset (%0d accepted, %0d dumps taken, %0d presented, DMA_CTRL %b)",
          u_mem.bursts_accepted,
          dumps_popped,
          presented,
          {
            dma_cfg.event_en, dma_cfg.enable
          }
          ));
    rst_n <= 1'b0;
    traffic_abort = 1;
    repeat (length + 1) @(posedge clk);
    traffic_abort = 0;

    // Accesses queued during reset are presented in the first cycle after it.
    fork
      u_host.read(REG_ID, id, rstatus, 1'b1);
      u_host.write(REG_IRQ_ENABLE, 32'h0000_00A5, wstatus, 4'hF, 1'b1);
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    check_first_access("a mid-traffic reset", rstatus, id, 32'h5347_4E31, wstatus);
    check(u_host.last_aw_wait == 1, $sformatf(
          "write address waited %0d cycles after a reset, expected 1", u_host.last_aw_wait));
    reg_expect(REG_IRQ_ENABLE, 32'h0000_00A5, " written in the first cycle after reset");
    reg_write(REG_IRQ_ENABLE, 32'h0);
    dump_queue.delete();
    col_queue.delete();
    rs_queue.delete();
    clear_expected();
    host_rd = 0;
    u_mem.b_delay_max = 24;
    u_mem.forget(ring_base, int'(ring_size()));
    sample_idx   <= '0;
    gap_count_in <= '0;
    check_reset_values("after a mid-traffic reset");
  endtask

  task automatic finish_run();
    check(releases_seen > 0, "no reset release seen by the ready monitor");
    check(u_mem.protocol_errors == 0, $sformatf("%0d AXI4 protocol errors", u_mem.protocol_errors));
    check(u_host.protocol_errors == 0, $sformatf(
          "%0d AXI4-Lite protocol errors", u_host.protocol_errors));
    check(u_mem.max_outstanding <= AXI_MAX_OUTSTANDING, "outstanding bursts");
    $display(
        "host: %0d bursts, %0d failed on purpose, at most %0d outstanding, %0d records wrapped",
        u_mem.bursts_accepted, u_mem.bursts_failed, u_mem.max_outstanding, cov_wraps);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "host: %0d checks failed", checks_failed);
    $finish;
  endtask

  // SEQUENCE
  initial begin
    int status;
    logic [31:0] data;
    build_table();
    clear_expected();

    // An access queued during reset is presented in the first cycle after it.
    repeat (3) @(posedge clk);
    fork
      u_host.read(REG_STALL_LIMIT, data, status, 1'b1);
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join
    check_first_access("power-up", status, data, 32'd64);
    check_reset_values("after power-up");

    u_host.max_gap = 4;

    // EXOKAY case on its own, because it stops the writer's own assertions
    if ($test$plusargs("exokay")) begin
      setup_ring(40'h12_3456_7000, 9, {60{1'b1}}, 1);
      test_records_serial();
      test_exokay();
      fork
        traffic(2000);
        host_drainer(2000, 250);
      join
      account("after EXOKAY");
      finish_run();
    end
    test_rw_registers();
    test_clamps();
    test_read_only();
    test_sample_index();
    test_status_irq();
    test_event_drop();
    test_same_cycle();
    test_loop_commands();
    test_meas_registers();
    test_commands();
    test_code_ram();
    test_acq_registers();
    test_lock_registers();

    // Record writer, 512-byte ring at a base with high address bits set
    u_mem.aw_ready_pct = 80;
    u_mem.w_ready_pct  = 80;
    u_mem.b_delay_max  = 8;
    setup_ring(40'h12_3456_7000, 9, {28'h0F0_F0F0, 32'hA5A5_5A5A}, 1);
    test_records_serial();
    test_records_random();
    test_meas_records();
    test_acq_records();
    test_error(RESP_SLVERR, 3);
    test_error(RESP_DECERR, 6);
    test_enable_toggle();
    test_reset(3);

    // A 4 KB ring after the reset
    setup_ring(40'h00_8000_0000, 12, {60{1'b1}}, 1);
    test_records_random();
    test_events_held();
    test_meas_turns();
    test_acq_turns();
    test_reset(1);
    // The smallest ring holds one unit, so every correlator record is dropped.
    setup_ring(40'h00_0000_0FC0, 6, {60{1'b1}}, 1);
    traffic_permille = 20;
    fork
      traffic(3000);
      host_drainer(3000, 100);
    join
    account("64-byte ring");
    finish_run();
  end

  // TESTBENCH ASSERTIONS
  a_cmd_hold :
  assert property (@(posedge clk) disable iff (!rst_n) host_valid && !host_ready |=> host_valid &&
      $stable(
      host_cmd
  ))
  else $error("host command dropped or changed while pending");
  a_code_hold :
  assert property (@(posedge clk) disable iff (!rst_n) code_we && !code_wready |=> code_we &&
      $stable(
      {code_addr, code_wdata}
  ))
  else $error("code RAM write dropped or changed while pending");

endmodule
