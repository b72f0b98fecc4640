// Status bits, interrupts and the read multiplexer of the register block.
module sgn_regs_status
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
    input  logic                 i_rd_sample,
    input  logic [  AXIL_AW-1:0] i_rd_addr,
    input  logic [  AXIL_DW-1:0] i_file_rd_value,
    output logic [  AXIL_DW-1:0] o_rd_value,

    // STATUS
    input chan_gen_t    [NUM_CHANNELS-1:0] i_ch_state,
    input logic         [       IDX_W-1:0] i_sample_idx,
    input logic         [            31:0] i_gap_count,
    input logic         [            31:0] i_gap_samples,
    input logic         [            31:0] i_dump_lost,
    input logic                            i_event_drop,
    input logic         [EVENT_DROP_W-1:0] i_event_drop_count,
    input logic                            i_dump_event_drop,
    input logic         [EVENT_DROP_W-1:0] i_dump_event_drop_count,
    input agc_stats_t                      i_agc,
    input logic         [            31:0] i_agc_seq,
    input dma_status_t                     i_dma_status,
    input meas_status_t                    i_meas_status,
    input acq_status_t                     i_acq_status,
    input acq_rec_t                        i_acq_last_rec,

    // INTERRUPTS
    input  logic [IRQ_W-1:0] i_irq_set,
    output logic             o_irq,
    output logic             o_stalled
);

  // STATE
  logic [  IRQ_W-1:0] irq_status_r;
  logic [  IRQ_W-1:0] irq_status_nxt;
  logic [  IRQ_W-1:0] irq_enable_r;
  logic [  IRQ_W-1:0] irq_enable_nxt;
  logic               irq_r;
  logic               time_lost_r;
  logic               time_lost_nxt;
  logic               event_drop_r;
  logic               event_drop_nxt;
  logic               acq_full_r;
  logic               acq_full_nxt;
  logic               stalled_r;
  logic [  IDX_W-1:0] idx_seen_r;
  logic [       15:0] sample_hi_r;
  logic [AXIL_DW-1:0] rd_value;

  // INTERRUPT AND STATUS BITS
  // A hardware set in the same cycle as a host clear leaves the bit set.
  always_comb begin
    logic [AXIL_DW-1:0] clear_bits;
    // verilator lint_off UNUSEDSIGNAL
    // Only the low bits of the merged word hold the enables.
    logic [AXIL_DW-1:0] enable_word;
    // verilator lint_on UNUSEDSIGNAL
    clear_bits = merge_strobes('0, i_wr_data, i_wr_strb);
    enable_word = merge_strobes(AXIL_DW'(irq_enable_r), i_wr_data, i_wr_strb);

    irq_status_nxt = irq_status_r;
    if (i_wr_valid && i_wr_addr == ADDR_IRQ_STATUS) begin
      irq_status_nxt = irq_status_r & ~clear_bits[IRQ_W-1:0];
    end
    irq_status_nxt |= i_irq_set;

    irq_enable_nxt = irq_enable_r;
    if (i_wr_valid && i_wr_addr == ADDR_IRQ_ENABLE) begin
      irq_enable_nxt = enable_word[IRQ_W-1:0];
    end

    time_lost_nxt = time_lost_r;
    if (i_wr_valid && i_wr_addr == ADDR_STATUS && clear_bits[STATUS_TIME_LOST]) begin
      time_lost_nxt = 1'b0;
    end
    time_lost_nxt |= i_irq_set[IRQ_TIME_LOST];

    event_drop_nxt = event_drop_r;
    if (i_wr_valid && i_wr_addr == ADDR_STATUS && clear_bits[STATUS_EVENT_DROP]) begin
      event_drop_nxt = 1'b0;
    end
    event_drop_nxt |= i_event_drop || i_dump_event_drop;

    acq_full_nxt = acq_full_r;
    if (i_wr_valid && i_wr_addr == ADDR_ACQ_STATUS && clear_bits[ACQ_STATUS_FULL]) begin
      acq_full_nxt = 1'b0;
    end
    acq_full_nxt |= i_irq_set[IRQ_ACQ_FULL];
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r <= 1'b0;
      time_lost_r <= 1'b0;
      event_drop_r <= 1'b0;
      acq_full_r <= 1'b0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r <= |(irq_status_nxt & irq_enable_nxt);
      time_lost_r <= time_lost_nxt;
      event_drop_r <= event_drop_nxt;
      acq_full_r <= acq_full_nxt;
    end
  end

  assign o_irq = irq_r;
  assign o_stalled = stalled_r;

  // STALL STATE
  // The stall watchdog only pulses, so the live flag holds until the sample
  // index moves again.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stalled_r  <= 1'b0;
      idx_seen_r <= '0;
    end else begin
      idx_seen_r <= i_sample_idx;
      if (i_irq_set[IRQ_STALL]) begin
        stalled_r <= 1'b1;
      end else if (i_sample_idx != idx_seen_r) begin
        stalled_r <= 1'b0;
      end
    end
  end

  // SAMPLE INDEX HIGH HALF
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_hi_r <= '0;
    end else if (i_rd_sample && i_rd_addr == ADDR_SAMPLE_INDEX_LO) begin
      sample_hi_r <= i_sample_idx[IDX_W-1:32];
    end
  end

  // ACQUISITION RESULT WORDS
  logic [ACQ_RESULT_REGS-1:0][AXIL_DW-1:0] acq_result;

  assign acq_result = {i_acq_last_rec.body, i_acq_last_rec.hdr};

  // READ MULTIPLEXER
  // Each part returns zero outside its own addresses, so the two merge by OR.
  always_comb begin
    rd_value = '0;
    case (i_rd_addr)
      ADDR_ID: rd_value = ID_VALUE;
      ADDR_VERSION: rd_value = VERSION_VALUE;
      ADDR_STATUS: begin
        rd_value[STATUS_TIME_LOST]  = time_lost_r;
        rd_value[STATUS_STALLED]    = stalled_r;
        rd_value[STATUS_EVENT_DROP] = event_drop_r;
      end
      ADDR_SAMPLE_INDEX_LO: rd_value = i_sample_idx[31:0];
      ADDR_SAMPLE_INDEX_HI: rd_value = {16'h0000, sample_hi_r};
      ADDR_GAP_COUNT: rd_value = i_gap_count;
      ADDR_GAP_SAMPLES: rd_value = i_gap_samples;
      ADDR_DUMP_LOST: rd_value = i_dump_lost;
      ADDR_EVENT_DROP: begin
        rd_value[EVENT_DROP_SEQ_LSB+:EVENT_DROP_W]  = i_event_drop_count;
        rd_value[EVENT_DROP_DUMP_LSB+:EVENT_DROP_W] = i_dump_event_drop_count;
      end
      ADDR_IRQ_STATUS: rd_value = AXIL_DW'(irq_status_r);
      ADDR_IRQ_ENABLE: rd_value = AXIL_DW'(irq_enable_r);
      ADDR_AGC_SEQ: rd_value = i_agc_seq;
      ADDR_AGC_L1_BIN0: rd_value = i_agc.l1.bin_cnt[0];
      ADDR_AGC_L1_BIN1: rd_value = i_agc.l1.bin_cnt[1];
      ADDR_AGC_L1_BIN2: rd_value = i_agc.l1.bin_cnt[2];
      ADDR_AGC_L1_BIN3: rd_value = i_agc.l1.bin_cnt[3];
      ADDR_AGC_L1_SAT: rd_value = i_agc.l1.sat;
      ADDR_AGC_L1_BLANK: rd_value = i_agc.l1.blank;
      ADDR_AGC_L1_POWER: rd_value = i_agc.l1.power;
      ADDR_AGC_L5_BIN0: rd_value = i_agc.l5.bin_cnt[0];
      ADDR_AGC_L5_BIN1: rd_value = i_agc.l5.bin_cnt[1];
      ADDR_AGC_L5_BIN2: rd_value = i_agc.l5.bin_cnt[2];
      ADDR_AGC_L5_BIN3: rd_value = i_agc.l5.bin_cnt[3];
      ADDR_AGC_L5_SAT: rd_value = i_agc.l5.sat;
      ADDR_AGC_L5_BLANK: rd_value = i_agc.l5.blank;
      ADDR_AGC_L5_POWER: rd_value = i_agc.l5.power;
      ADDR_DMA_STATUS: begin
        rd_value[0]   = i_dma_status.error;
        rd_value[1]   = i_dma_status.idle;
        rd_value[3:2] = i_dma_status.last_resp;
      end
      ADDR_WR_PTR: rd_value = i_dma_status.wr_ptr;
      ADDR_REC_DROP: rd_value = i_dma_status.rec_drop;
      ADDR_MEAS_STATUS: begin
        rd_value[0] = i_meas_status.oneshot_pending;
        rd_value[1] = i_meas_status.periodic_armed;
        rd_value[31:16] = i_meas_status.set_num;
      end
      ADDR_MEAS_OVERRUN: rd_value = AXIL_DW'(i_meas_status.overrun);
      ADDR_ACQ_STATUS: begin
        rd_value[ACQ_STATUS_QUEUED_LSB+:ACQ_STATUS_QUEUED_W] = i_acq_status.queued;
        rd_value[ACQ_STATUS_BUSY] = i_acq_status.busy;
        rd_value[ACQ_STATUS_FROZEN] = i_acq_status.frozen;
        rd_value[ACQ_STATUS_FULL] = acq_full_r;
        rd_value[ACQ_STATUS_CAP_NUM_LSB+:ACQ_STATUS_CAP_NUM_W] = i_acq_status.cap_num;
      end
      ADDR_ACQ_UNBROKEN:
      rd_value[ACQ_UNBROKEN_COUNT_LSB+:ACQ_UNBROKEN_COUNT_W] = i_acq_status.unbroken;
      ADDR_ACQ_PUSH_DROP: rd_value = i_acq_status.push_drop;
      ADDR_ACQ_JOBS_DONE: rd_value = i_acq_status.jobs_done;
      ADDR_ACQ_REQ_LO: rd_value = i_acq_status.req_map[31:0];
      ADDR_ACQ_REQ_HI: rd_value = AXIL_DW'(i_acq_status.req_map[NUM_CHANNELS-1:32]);
      default: ;
    endcase
    if (is_ch_state(i_rd_addr)) begin
      rd_value = AXIL_DW'({i_ch_state[i_rd_addr[2+:CH_W]].run, i_ch_state[i_rd_addr[2+:CH_W]].tag});
    end
    if (is_acq_result(i_rd_addr)) begin
      rd_value = acq_result[i_rd_addr[2+:ACQ_RESULT_IDX_W]];
    end
  end

  assign o_rd_value = rd_value | i_file_rd_value;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_irq_follows_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_irq == |(irq_status_r & irq_enable_r));
  a_event_drop_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_event_drop || i_dump_event_drop |=> event_drop_r);
  a_acq_full_sticky :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_irq_set[IRQ_ACQ_FULL] |=> acq_full_r);
`endif

endmodule
