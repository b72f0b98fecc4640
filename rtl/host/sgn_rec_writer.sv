// Record writer that packs every record type into a memory ring over AXI4.
module sgn_rec_writer
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // DUMP QUEUE
    input  logic  i_dq_valid,
    input  dump_t i_dq_dump,
    output logic  o_dq_pop,

    // MEASUREMENT RECORDS
    input  logic      i_meas_valid,
    input  meas_rec_t i_meas_rec,
    output logic      o_meas_pop,

    // ACQUISITION RECORDS
    input  logic     i_acq_valid,
    input  acq_rec_t i_acq_rec,
    output logic     o_acq_pop,

    // EVENTS
    input  logic   i_seq_ev_valid,
    input  event_t i_seq_ev,
    output logic   o_seq_ev_ready,
    input  logic   i_col_ev_valid,
    input  event_t i_col_ev,
    output logic   o_col_ev_ready,
    input  logic   i_rs_ev_valid,
    input  event_t i_rs_ev,
    output logic   o_rs_ev_ready,

    // CONFIGURATION AND STATUS
    input  dma_cfg_t    i_cfg,
    output dma_status_t o_status,
    output logic        o_rec_pulse,
    output logic        o_err_pulse,
    output logic        o_drop_pulse,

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
    output logic                o_m_bready
);

  // SIZES
  localparam int UNIT_SHIFT = $clog2(REC_UNIT_BYTES);
  localparam int PTR_W = 32;
  localparam int UNIT_W = PTR_W - UNIT_SHIFT;
  localparam int WORDS_PER_REC = CORR_REC_UNITS * REC_UNIT_BEATS;
  localparam int BEAT_W = $clog2(WORDS_PER_REC);
  localparam int UNIT_BEAT_W = $clog2(REC_UNIT_BEATS);
  localparam int OUT_W = $clog2(AXI_MAX_OUTSTANDING + 1);
  localparam int EV_FIFO_DEPTH = 4;
  localparam int DESC_FIFO_DEPTH = 4;
  localparam int DATA_FIFO_DEPTH = 2;
  localparam int DROP_CNT_W = 32;

  // AXI BURST CONSTANTS
  localparam logic [7:0] AWLEN_UNIT = 8'(REC_UNIT_BEATS - 1);
  localparam logic [2:0] AWSIZE_8B = 3'($clog2(AXI_DW / 8));
  localparam logic [1:0] AWBURST_INCR = 2'b01;
  localparam logic [3:0] AWCACHE_MODIFIABLE = 4'b0011;
  localparam int PAGE_BYTES = 4096;

  typedef logic [WORDS_PER_REC-1:0][AXI_DW-1:0] rec_words_t;

  // Source served last among those that take turns
  typedef enum logic [1:0] {
    TURN_DUMP = 2'd0,
    TURN_MEAS = 2'd1,
    TURN_ACQ  = 2'd2
  } turn_e;

  typedef struct packed {
    logic              two_units;
    logic [UNIT_W-1:0] off0;
    logic [UNIT_W-1:0] off1;
  } aw_desc_t;

  typedef struct packed {
    logic       two_units;
    rec_words_t words;
  } w_desc_t;

  typedef struct packed {
    logic              two_units;
    logic [UNIT_W-1:0] end_off;
  } cm_desc_t;

  // EVENT FIFOS
  logic seq_ev_push;
  logic seq_ev_pop;
  logic seq_ev_empty;
  logic seq_ev_full;
  event_t seq_ev_head;
  logic col_ev_push;
  logic col_ev_pop;
  logic col_ev_empty;
  logic col_ev_full;
  event_t col_ev_head;
  logic rs_ev_push;
  logic rs_ev_pop;
  logic rs_ev_empty;
  logic rs_ev_full;
  event_t rs_ev_head;
  logic ev_none;

  // DUMP HOLDING REGISTER
  logic dq_hold_valid_r;
  dump_t dq_hold_r;
  logic dq_hold_en_r;
  logic dq_take;

  // ACCEPT STAGE
  logic sel_seq;
  logic sel_col;
  logic sel_rs;
  logic sel_dq;
  logic sel_meas;
  logic sel_acq;
  turn_e turn_r;
  logic has_rec;
  logic is_event;
  logic two_units;
  event_t ev_sel;
  logic discard;
  logic fits;
  logic writable;
  logic desc_room;
  logic take;
  logic accept;
  logic drop;
  logic [UNIT_W-1:0] alloc_off1;
  logic [UNIT_W-1:0] alloc_end;
  rec_words_t rec_words;
  rec_hdr_t rec_hdr;

  // RING STATE
  logic run_r;
  logic enable_r;
  logic restart_pend_r;
  logic restart_req;
  logic restart_now;
  logic error_r;
  logic [1:0] last_resp_r;
  logic [UNIT_W-1:0] mask_r;
  logic [UNIT_W-1:0] rd_off;
  logic [UNIT_W-1:0] alloc_r;
  logic [UNIT_W-1:0] wr_r;
  logic [UNIT_W-1:0] free_r;
  logic free_stale_r;
  logic [15:0] seq_r;
  logic [DROP_CNT_W-1:0] drop_cnt_r;
  logic [1:0] drop_inc;
  logic [1:0] drop_inc_r;
  logic [DROP_CNT_W:0] drop_sum;
  logic idle;

  // DESCRIPTOR FIFOS
  aw_desc_t aw_desc_in;
  aw_desc_t aw_head;
  logic aw_fifo_pop;
  logic aw_fifo_empty;
  logic aw_fifo_full;
  w_desc_t w_desc_in;
  w_desc_t w_head;
  logic w_fifo_pop;
  logic w_fifo_empty;
  logic w_fifo_full;
  cm_desc_t cm_desc_in;
  cm_desc_t cm_head;
  logic cm_fifo_pop;
  logic cm_fifo_empty;
  logic cm_fifo_full;
  logic cm_flush;

  // AW STAGE
  logic aw_valid_r;
  logic [AXI_AW-1:0] aw_addr_r;
  logic aw_unit_r;
  logic aw_load;
  logic aw_hs;
  logic aw_flush;
  logic [UNIT_W-1:0] aw_off;
  logic [OUT_W-1:0] out_cnt_r;

  // W STAGE
  logic w_valid_r;
  logic [AXI_DW-1:0] w_data_r;
  logic w_last_r;
  logic [BEAT_W-1:0] w_beat_r;
  logic [OUT_W-1:0] w_credit_r;
  logic w_mid_unit;
  logic w_load;
  logic w_unit_start;
  logic w_rec_end;
  logic w_flush;

  // B STAGE
  logic b_hs;
  logic b_cnt_r;
  logic b_err;
  logic resp_error;
  logic commit;

  // EVENT INPUT
  // Every source holds its event until it is taken. While EVENT_EN is clear
  // an event is taken and discarded, since it is no record.
  assign o_seq_ev_ready = run_r && (!i_cfg.event_en || !seq_ev_full);
  assign o_col_ev_ready = run_r && (!i_cfg.event_en || !col_ev_full);
  assign o_rs_ev_ready = run_r && (!i_cfg.event_en || !rs_ev_full);
  assign seq_ev_push = i_seq_ev_valid && o_seq_ev_ready && i_cfg.event_en;
  assign col_ev_push = i_col_ev_valid && o_col_ev_ready && i_cfg.event_en;
  assign rs_ev_push = i_rs_ev_valid && o_rs_ev_ready && i_cfg.event_en;

  sgn_fifo #(
      .DEPTH(EV_FIFO_DEPTH),
      .WIDTH($bits(event_t))
  ) u_seq_ev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (seq_ev_push),
      .i_data (i_seq_ev),
      .i_pop  (seq_ev_pop),
      .o_data (seq_ev_head),
      .o_empty(seq_ev_empty),
      .o_full (seq_ev_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  sgn_fifo #(
      .DEPTH(EV_FIFO_DEPTH),
      .WIDTH($bits(event_t))
  ) u_col_ev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (col_ev_push),
      .i_data (i_col_ev),
      .i_pop  (col_ev_pop),
      .o_data (col_ev_head),
      .o_empty(col_ev_empty),
      .o_full (col_ev_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  sgn_fifo #(
      .DEPTH(EV_FIFO_DEPTH),
      .WIDTH($bits(event_t))
  ) u_rs_ev_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (rs_ev_push),
      .i_data (i_rs_ev),
      .i_pop  (rs_ev_pop),
      .o_data (rs_ev_head),
      .o_empty(rs_ev_empty),
      .o_full (rs_ev_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // DUMP HOLDING REGISTER
  // The queue head is copied in before it is judged, with its enable bit
  // already looked up, to keep the queue's output path off the decision.
  // A dump is taken at most every other cycle, which is above the record rate.
  assign o_dq_pop = i_dq_valid && !dq_hold_valid_r && run_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dq_hold_valid_r <= 1'b0;
    end else if (o_dq_pop) begin
      dq_hold_valid_r <= 1'b1;
    end else if (dq_take) begin
      dq_hold_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (o_dq_pop) begin
      dq_hold_r <= i_dq_dump;
      dq_hold_en_r <= i_cfg.corr_en[i_dq_dump.ch];
    end
  end

  // SOURCE SELECT
  // Events go first, since their sources hold them in short queues. Dumps,
  // measurement and acquisition records take turns in that order, so no
  // source can hold another off. Reset leaves the turn with the dumps.
  assign sel_seq = !seq_ev_empty;
  assign sel_col = seq_ev_empty && !col_ev_empty;
  assign sel_rs  = seq_ev_empty && col_ev_empty && !rs_ev_empty;
  assign ev_none = seq_ev_empty && col_ev_empty && rs_ev_empty;

  always_comb begin
    sel_dq   = 1'b0;
    sel_meas = 1'b0;
    sel_acq  = 1'b0;
    if (ev_none) begin
      case (turn_r)
        TURN_DUMP: begin
          sel_meas = i_meas_valid;
          sel_acq  = !i_meas_valid && i_acq_valid;
          sel_dq   = !i_meas_valid && !i_acq_valid && dq_hold_valid_r;
        end
        TURN_MEAS: begin
          sel_acq  = i_acq_valid;
          sel_dq   = !i_acq_valid && dq_hold_valid_r;
          sel_meas = !i_acq_valid && !dq_hold_valid_r && i_meas_valid;
        end
        default: begin
          sel_dq   = dq_hold_valid_r;
          sel_meas = !dq_hold_valid_r && i_meas_valid;
          sel_acq  = !dq_hold_valid_r && !i_meas_valid && i_acq_valid;
        end
      endcase
    end
  end

  assign has_rec = !ev_none || sel_dq || sel_meas || sel_acq;
  assign is_event = !ev_none;
  assign two_units = sel_dq || sel_acq ||
      (sel_meas && (i_meas_rec.hdr.len_units != 8'(MEAS_HDR_REC_UNITS)));
  assign discard = sel_dq && !dq_hold_en_r;

  always_comb begin
    if (sel_seq) begin
      ev_sel = seq_ev_head;
    end else if (sel_col) begin
      ev_sel = col_ev_head;
    end else begin
      ev_sel = rs_ev_head;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      turn_r <= TURN_ACQ;
    end else if (dq_take) begin
      turn_r <= TURN_DUMP;
    end else if (o_meas_pop) begin
      turn_r <= TURN_MEAS;
    end else if (o_acq_pop) begin
      turn_r <= TURN_ACQ;
    end
  end

  // ACCEPT DECISION
  // Free space is registered, so the cycle after an allocation is skipped.
  assign fits = two_units ? (free_r[UNIT_W-1:1] != '0) : (free_r != '0);
  assign writable = i_cfg.enable && !error_r && !restart_req;
  assign desc_room = !aw_fifo_full && !w_fifo_full && !cm_fifo_full;
  assign take = has_rec && !free_stale_r && (discard || !writable || !fits || desc_room);
  assign accept = take && !discard && writable && fits;
  assign drop = take && !discard && !(writable && fits);

  assign seq_ev_pop = take && sel_seq;
  assign col_ev_pop = take && sel_col;
  assign rs_ev_pop = take && sel_rs;
  assign dq_take = take && sel_dq;
  assign o_meas_pop = take && sel_meas;
  assign o_acq_pop = take && sel_acq;

  // RECORD BUILD
  always_comb begin
    rec_hdr = '0;
    rec_words = '0;
    rec_hdr.seq = seq_r;
    if (is_event) begin
      rec_hdr.rtype = REC_EVENT;
      rec_hdr.len_units = 8'(EVENT_REC_UNITS);
      rec_hdr.ch = ev_sel.ch_valid ? 8'(ev_sel.ch) : REC_NO_CHANNEL;
      rec_hdr.tag = ev_sel.tag;
      rec_hdr.info = 16'(ev_sel.code);
      rec_words[1] = AXI_DW'(ev_sel.idx);
      rec_words[2] = AXI_DW'(ev_sel.arg);
    end else if (sel_meas) begin
      rec_hdr = i_meas_rec.hdr;
      rec_hdr.seq = seq_r;
      rec_words[WORDS_PER_REC-1:1] = i_meas_rec.body;
    end else if (sel_acq) begin
      rec_hdr = i_acq_rec.hdr;
      rec_hdr.seq = seq_r;
      rec_words[WORDS_PER_REC-1:1] = i_acq_rec.body;
    end else begin
      rec_hdr.rtype = REC_CORR;
      rec_hdr.len_units = 8'(CORR_REC_UNITS);
      rec_hdr.ch = 8'(dq_hold_r.ch);
      rec_hdr.tag = dq_hold_r.tag;
      rec_hdr.info = {1'b0, dq_hold_r.flags, dq_hold_r.epoch[7:0]};
      rec_words[1] = {dq_hold_r.flag_cnt, dq_hold_r.idx};
      for (int tap = 0; tap < NUM_TAPS; tap++) begin
        rec_words[2+tap] = {32'(signed'(dq_hold_r.acc[tap].q)), 32'(signed'(dq_hold_r.acc[tap].i))};
      end
    end
    rec_words[0] = rec_hdr;
  end

  assign alloc_off1 = (alloc_r + 1'b1) & mask_r;
  assign alloc_end  = two_units ? ((alloc_r + UNIT_W'(CORR_REC_UNITS)) & mask_r) : alloc_off1;

  assign aw_desc_in = '{two_units: two_units, off0: alloc_r, off1: alloc_off1};
  assign w_desc_in  = '{two_units: two_units, words: rec_words};
  assign cm_desc_in = '{two_units: two_units, end_off: alloc_end};

  sgn_fifo #(
      .DEPTH(DESC_FIFO_DEPTH),
      .WIDTH($bits(aw_desc_t))
  ) u_aw_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept),
      .i_data (aw_desc_in),
      .i_pop  (aw_fifo_pop),
      .o_data (aw_head),
      .o_empty(aw_fifo_empty),
      .o_full (aw_fifo_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  sgn_fifo #(
      .DEPTH(DATA_FIFO_DEPTH),
      .WIDTH($bits(w_desc_t))
  ) u_w_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept),
      .i_data (w_desc_in),
      .i_pop  (w_fifo_pop),
      .o_data (w_head),
      .o_empty(w_fifo_empty),
      .o_full (w_fifo_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  sgn_fifo #(
      .DEPTH(DESC_FIFO_DEPTH),
      .WIDTH($bits(cm_desc_t))
  ) u_cm_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (accept),
      .i_data (cm_desc_in),
      .i_pop  (cm_fifo_pop),
      .o_data (cm_head),
      .o_empty(cm_fifo_empty),
      .o_full (cm_fifo_full),
      // verilator lint_off PINCONNECTEMPTY
      // The fill level is not needed, only the flags.
      .o_count()
      // verilator lint_on PINCONNECTEMPTY
  );

  // RING POINTERS
  assign rd_off = i_cfg.rd_ptr[PTR_W-1:UNIT_SHIFT] & mask_r;
  assign idle = (out_cnt_r == '0) && aw_fifo_empty && w_fifo_empty && cm_fifo_empty &&
      !aw_valid_r && !w_valid_r;

  // A rising ENABLE restarts the ring only once earlier bursts have drained,
  // so their responses cannot move the new WR_PTR.
  assign restart_req = (i_cfg.enable && !enable_r) || restart_pend_r;
  assign restart_now = restart_req && idle;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
      enable_r <= 1'b0;
      restart_pend_r <= 1'b0;
      mask_r <= '0;
      free_r <= '0;
      free_stale_r <= 1'b1;
      alloc_r <= '0;
      wr_r <= '0;
    end else begin
      run_r <= 1'b1;
      enable_r <= i_cfg.enable;
      restart_pend_r <= restart_req && !idle && i_cfg.enable;
      for (int bit_idx = 0; bit_idx < UNIT_W; bit_idx++) begin
        mask_r[bit_idx] <= bit_idx < int'(i_cfg.size_log2) - UNIT_SHIFT;
      end
      // Free units are size - 1 - used, which is rd - alloc - 1 in one adder.
      free_r <= (rd_off + ~alloc_r) & mask_r;
      free_stale_r <= accept || restart_now;
      if (restart_now) begin
        alloc_r <= rd_off;
        wr_r <= rd_off;
      end else begin
        if (accept) begin
          alloc_r <= alloc_end;
        end
        if (commit) begin
          wr_r <= cm_head.end_off;
        end
      end
    end
  end

  // SEQUENCE AND DROP COUNTS
  // Records lost behind an error response are counted as they are flushed.
  assign drop_inc = 2'(drop) + 2'(cm_flush);
  assign drop_sum = {1'b0, drop_cnt_r} + (DROP_CNT_W + 1)'(drop_inc_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seq_r <= '0;
      drop_inc_r <= '0;
      drop_cnt_r <= '0;
    end else begin
      seq_r <= seq_r + 16'(accept || drop);
      drop_inc_r <= drop_inc;
      drop_cnt_r <= drop_sum[DROP_CNT_W] ? '1 : drop_sum[DROP_CNT_W-1:0];
    end
  end

  // AW STAGE
  assign aw_hs = aw_valid_r && i_m_awready;
  assign aw_load = (!aw_valid_r || i_m_awready) && !aw_fifo_empty && !error_r &&
      (int'(out_cnt_r) < AXI_MAX_OUTSTANDING);
  // After an error, addresses not yet issued are discarded, and data is sent
  // only for bursts whose address already went out.
  assign aw_flush = error_r && !aw_valid_r && !aw_fifo_empty;
  assign aw_fifo_pop = (aw_load && (aw_unit_r || !aw_head.two_units)) || aw_flush;
  assign aw_off = aw_unit_r ? aw_head.off1 : aw_head.off0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_valid_r <= 1'b0;
      aw_unit_r  <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_r <= 1'b1;
        aw_unit_r  <= aw_head.two_units && !aw_unit_r;
      end else begin
        if (i_m_awready) begin
          aw_valid_r <= 1'b0;
        end
        if (aw_flush) begin
          aw_unit_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      aw_addr_r <= {
        i_cfg.base[AXI_AW-1:UNIT_SHIFT] + (AXI_AW - UNIT_SHIFT)'(aw_off), UNIT_SHIFT'(0)
      };
    end
  end

  assign o_m_awid = '0;
  assign o_m_awaddr = aw_addr_r;
  assign o_m_awlen = AWLEN_UNIT;
  assign o_m_awsize = AWSIZE_8B;
  assign o_m_awburst = AWBURST_INCR;
  assign o_m_awcache = AWCACHE_MODIFIABLE;
  assign o_m_awprot = '0;
  assign o_m_awvalid = aw_valid_r;

  // W STAGE
  // Data of a unit starts only after its address has been taken, and the
  // credit counts addresses taken whose data has not yet started.
  assign w_mid_unit = w_beat_r[UNIT_BEAT_W-1:0] != '0;
  assign w_load = (!w_valid_r || i_m_wready) && !w_fifo_empty && (w_mid_unit || w_credit_r != '0);
  assign w_unit_start = w_load && !w_mid_unit;
  assign w_rec_end = (&w_beat_r[UNIT_BEAT_W-1:0]) && (w_head.two_units == w_beat_r[BEAT_W-1]);
  assign w_flush = error_r && !w_fifo_empty && !w_mid_unit && (w_credit_r == '0) && !aw_valid_r;
  assign w_fifo_pop = (w_load && w_rec_end) || w_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_valid_r  <= 1'b0;
      w_beat_r   <= '0;
      w_credit_r <= '0;
    end else begin
      w_credit_r <= w_credit_r + OUT_W'(aw_hs) - OUT_W'(w_unit_start);
      if (w_load) begin
        w_valid_r <= 1'b1;
        w_beat_r  <= w_rec_end ? '0 : w_beat_r + 1'b1;
      end else begin
        if (i_m_wready) begin
          w_valid_r <= 1'b0;
        end
        if (w_flush) begin
          w_beat_r <= '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_load) begin
      w_data_r <= w_head.words[w_beat_r];
      w_last_r <= &w_beat_r[UNIT_BEAT_W-1:0];
    end
  end

  assign o_m_wdata = w_data_r;
  assign o_m_wstrb = '1;
  assign o_m_wlast = w_last_r;
  assign o_m_wvalid = w_valid_r;

  // B STAGE
  // Responses to bursts issued before a reset are not awaited. A stray one
  // with nothing outstanding is taken and ignored.
  assign o_m_bready = run_r;
  assign b_hs = i_m_bvalid && run_r && (out_cnt_r != '0);
  assign resp_error = (i_m_bresp == RESP_SLVERR) || (i_m_bresp == RESP_DECERR);
  assign b_err = b_hs && !error_r && resp_error;
  assign commit = b_hs && !error_r && !resp_error && (b_cnt_r || !cm_head.two_units);
  assign cm_flush = error_r && !cm_fifo_empty;
  assign cm_fifo_pop = commit || cm_flush;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_cnt_r <= '0;
      b_cnt_r <= 1'b0;
      error_r <= 1'b0;
      last_resp_r <= RESP_OKAY;
    end else begin
      out_cnt_r <= out_cnt_r + OUT_W'(aw_load) - OUT_W'(b_hs);
      if (restart_now) begin
        error_r <= 1'b0;
        b_cnt_r <= 1'b0;
      end else if (b_err) begin
        error_r <= 1'b1;
        last_resp_r <= i_m_bresp;
        b_cnt_r <= 1'b0;
      end else if (b_hs && !error_r) begin
        b_cnt_r <= !commit;
      end
    end
  end

  // STATUS
  assign o_status = '{
          error: error_r,
          idle: idle,
          last_resp: last_resp_r,
          wr_ptr: {wr_r, UNIT_SHIFT'(0)},
          rec_drop: drop_cnt_r
      };
  assign o_rec_pulse = commit;
  assign o_err_pulse = b_err;
  assign o_drop_pulse = drop_inc_r != '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [OUT_W-1:0] aw_done_r;
  logic [OUT_W-1:0] w_done_r;
  logic [UNIT_BEAT_W-1:0] bus_beat_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_done_r  <= '0;
      w_done_r   <= '0;
      bus_beat_r <= '0;
    end else begin
      aw_done_r <= aw_done_r + OUT_W'(aw_hs) - OUT_W'(b_hs);
      w_done_r  <= w_done_r + OUT_W'(o_m_wvalid && i_m_wready && o_m_wlast) - OUT_W'(b_hs);
      if (o_m_wvalid && i_m_wready) begin
        bus_beat_r <= bus_beat_r + 1'b1;
      end
    end
  end

  a_b_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid && !o_m_bready |=> i_m_bvalid && $stable(
      i_m_bresp
  ));
  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid && !i_m_awready |=> o_m_awvalid && $stable(
      o_m_awaddr
  ));
  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid && !i_m_wready |=> o_m_wvalid && $stable(
      {o_m_wdata, o_m_wlast}
  ));
  a_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(out_cnt_r) <= AXI_MAX_OUTSTANDING);
  a_burst_aligned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> o_m_awaddr[UNIT_SHIFT-1:0] == '0);
  a_no_4k_cross :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_awvalid |-> 32'(o_m_awaddr[11:0]) + REC_UNIT_BYTES <= PAGE_BYTES);
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) w_unit_start |-> w_credit_r != '0);
  a_wlast_position :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_m_wvalid |-> o_m_wlast == (&bus_beat_r));
  a_b_after_aw_and_w :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_m_bvalid |-> aw_done_r != '0 && w_done_r != '0);
  a_b_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_m_bvalid |-> i_m_bid == '0);
  a_commit_has_record :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (b_hs && !error_r) |-> !cm_fifo_empty);
  a_wr_ptr_on_okay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) && $changed(
      wr_r
  ) |-> $past(
      restart_now
  ) || $past(
      commit
  ));
  a_no_accept_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> desc_room);
  a_meas_units :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_valid |-> i_meas_rec.hdr.len_units inside {8'(MEAS_HDR_REC_UNITS), 8'(MEAS_CH_REC_UNITS)});
  a_meas_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_meas_valid && !o_meas_pop |=> i_meas_valid);
  a_acq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_valid && !o_acq_pop |=> i_acq_valid && $stable(
      i_acq_rec
  ));
  a_acq_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_acq_pop |-> i_acq_valid);
  a_acq_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_acq_valid |-> i_acq_rec.hdr.rtype == REC_ACQ &&
      i_acq_rec.hdr.len_units == 8'(ACQ_REC_UNITS));
  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {sel_seq, sel_col, sel_rs, sel_dq, sel_meas, sel_acq}
  ));
  a_event_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_event |-> $onehot(
      {sel_seq, sel_col, sel_rs}
  ));
  a_seq_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_seq_ev_valid && !o_seq_ev_ready |=> i_seq_ev_valid && $stable(
      i_seq_ev
  ));
  a_col_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_ev_valid && !o_col_ev_ready |=> i_col_ev_valid && $stable(
      i_col_ev
  ));
  a_rs_ev_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rs_ev_valid && !o_rs_ev_ready |=> i_rs_ev_valid && $stable(
      i_rs_ev
  ));
  a_ev_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(seq_ev_push && seq_ev_full) && !(col_ev_push && col_ev_full) && !(rs_ev_push && rs_ev_full));
  a_ev_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(seq_ev_pop && seq_ev_empty) && !(col_ev_pop && col_ev_empty) && !(rs_ev_pop && rs_ev_empty));
`endif

endmodule
