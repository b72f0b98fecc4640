// Block sequencer: sample index, three-block buffer, gap markers and the slot bus.
module sgn_block_seq
  import sgn_pkg::*;
#(
    localparam int STAT_W = 32,
    localparam int BUF_W  = $clog2(NUM_BLOCK_BUFS)
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_valid,
    input  cond_word_t                    i_word,
    input  logic                          i_stall,
    input  logic                          i_meas_arm,
    input  logic       [       IDX_W-1:0] i_meas_idx,
    output logic                          o_ra_start,
    output logic       [      SLOT_W-1:0] o_ra_slot,
    output blk_desc_t                     o_ra_desc,
    output logic                          o_smp_valid,
    output logic       [      SLOT_W-1:0] o_smp_slot,
    output logic       [       OFF_W-1:0] o_smp_off,
    output cond_smp_t                     o_smp,
    output logic                          o_event_valid,
    output event_t                        o_event,
    input  logic                          i_event_ready,
    output logic       [       IDX_W-1:0] o_sample_idx,
    output logic                          o_gap_pulse,
    output logic                          o_time_lost_pulse,
    output logic                          o_stall_pulse,
    output logic       [      STAT_W-1:0] o_gap_count,
    output logic       [      STAT_W-1:0] o_gap_samples,
    output logic                          o_event_drop,
    output logic       [EVENT_DROP_W-1:0] o_event_drop_count,
    output logic                          o_time_lost,
    output logic                          o_meas_done,
    output logic                          o_word_valid,
    output logic       [       IDX_W-1:0] o_word_idx,
    output band_smp_t                     o_word_smp,
    output logic                          o_word_gap,
    output logic                          o_word_lost
);

  localparam int IDX_LO_W = 24;
  localparam int IDX_HI_W = IDX_W - IDX_LO_W;
  localparam int SUM_W = GAP_W + 2;
  localparam int EVENT_DEPTH = 4;
  localparam int EVENT_CNT_W = $clog2(EVENT_DEPTH + 1);
  localparam int DROP_CNT_W = EVENT_DROP_W;
  localparam logic [OFF_W-1:0] LAST_OFF = OFF_W'(BLOCK_LEN - 1);
  localparam logic [BUF_W-1:0] LAST_BUF = BUF_W'(NUM_BLOCK_BUFS - 1);
  localparam logic [GAP_W-1:0] GAP_MAX = '1;
  localparam logic [GAP_W-1:0] MARK_CNT_MAX = GAP_W'(2 ** DROP_W - 1);
  localparam logic [STAT_W-1:0] STAT_MAX = '1;
  localparam logic [DROP_CNT_W-1:0] DROP_CNT_MAX = '1;

  typedef enum logic [1:0] {
    BUF_FREE = 2'd0,
    BUF_FILL = 2'd1,
    BUF_DONE = 2'd2,  // complete, read-ahead not begun
    BUF_PROC = 2'd3
  } buf_state_e;

  typedef struct packed {
    logic stall;
    logic time_lost;
    logic [IDX_W-1:0] idx;
    logic [GAP_W-1:0] arg;  // full count, or the cause under time-lost
  } queue_event_t;

  function automatic logic [GAP_W-1:0] gap_clamp(input logic [SUM_W-1:0] value);
    return (value > SUM_W'(GAP_MAX)) ? GAP_MAX : value[GAP_W-1:0];
  endfunction

  function automatic logic [BUF_W-1:0] next_buf(input logic [BUF_W-1:0] value);
    return (value == LAST_BUF) ? '0 : value + 1'b1;
  endfunction

  // SAMPLE INDEX
  logic                first_r;
  logic [IDX_LO_W-1:0] idx_lo_r;
  logic [IDX_HI_W-1:0] idx_hi_r;
  logic [IDX_HI_W-1:0] idx_hi_inc_r;  // idx_hi_r + 1
  logic                in_gap;
  logic [   GAP_W-1:0] in_cnt;
  logic [  IDX_LO_W:0] word_lo_sum;
  logic [  IDX_LO_W:0] next_lo_sum;
  logic [   IDX_W-1:0] in_idx;
  logic [   IDX_W-1:0] next_idx;

  // The gap of the first word after reset is ignored, so that word gets index 0.
  assign in_gap = i_valid && i_word.gap.gap && !first_r;
  assign in_cnt = in_gap ? i_word.gap.cnt : '0;

  // The 48-bit add is split. Only the low half adds, and its carry selects
  // the upper half or its precomputed successor.
  assign word_lo_sum = {1'b0, idx_lo_r} + (IDX_LO_W + 1)'(in_cnt);
  assign next_lo_sum = {1'b0, idx_lo_r} + (IDX_LO_W + 1)'(in_cnt) + (IDX_LO_W + 1)'(1);
  assign in_idx = {word_lo_sum[IDX_LO_W] ? idx_hi_inc_r : idx_hi_r, word_lo_sum[IDX_LO_W-1:0]};
  assign next_idx = {idx_hi_r, idx_lo_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r      <= 1'b1;
      idx_lo_r     <= '0;
      idx_hi_r     <= '0;
      idx_hi_inc_r <= IDX_HI_W'(1);
    end else if (i_valid) begin
      first_r  <= 1'b0;
      idx_lo_r <= next_lo_sum[IDX_LO_W-1:0];
      if (next_lo_sum[IDX_LO_W]) begin
        idx_hi_r     <= idx_hi_inc_r;
        idx_hi_inc_r <= idx_hi_inc_r + 1'b1;
      end
    end
  end

  // WORD STAGE
  logic                         word_valid_r;
  logic                         word_gap_r;
  logic                         word_lost_r;
  time_lost_cause_e             word_cause_r;
  logic             [GAP_W-1:0] word_cnt_r;
  logic             [IDX_W-1:0] word_idx_r;
  cond_smp_t                    word_smp_r;
  logic                         stall_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      word_gap_r   <= 1'b0;
      word_lost_r  <= 1'b0;
      stall_r      <= 1'b0;
    end else begin
      word_valid_r <= i_valid;
      word_gap_r   <= in_gap;
      word_lost_r  <= in_gap && i_word.gap.time_lost;
      stall_r      <= i_stall;
    end
  end

  always_ff @(posedge i_clk) begin
    word_cause_r <= i_word.gap.cause;
    word_cnt_r   <= in_cnt;
    word_idx_r   <= in_idx;
    word_smp_r   <= i_word.smp;
  end

  // BUFFER STATE
  buf_state_e buf_state_r[NUM_BLOCK_BUFS];
  buf_state_e buf_state_nxt[NUM_BLOCK_BUFS];
  logic [BUF_W-1:0] open_buf_r;  // next buffer to fill, round robin
  logic [BUF_W-1:0] claim_buf_r;  // next buffer to process, same order
  logic open_ready;
  logic block_waiting;
  logic claim;
  logic release_buf;
  logic [BUF_W-1:0] release_buf_idx;

  assign open_ready    = (buf_state_r[open_buf_r] == BUF_FREE);
  assign block_waiting = (buf_state_r[claim_buf_r] == BUF_DONE);

  // FILLING BLOCK
  logic fill_active_r;
  logic fill_active_nxt;
  logic [BUF_W-1:0] fill_buf_r;
  logic [BUF_W-1:0] fill_buf_nxt;
  logic [OFF_W-1:0] wr_off_r;
  logic [OFF_W-1:0] wr_off_nxt;
  logic [IDX_W-1:0] block_start_r;
  logic [IDX_W-1:0] block_start_nxt;
  logic mark_valid_r;
  logic mark_valid_nxt;
  logic [OFF_W-1:0] mark_off_r;
  logic [OFF_W-1:0] mark_off_nxt;
  logic [GAP_W-1:0] mark_cnt_r;  // full merged count
  logic [GAP_W-1:0] mark_cnt_nxt;
  logic mark_lost_r;
  logic mark_lost_nxt;
  time_lost_cause_e mark_cause_r;
  time_lost_cause_e mark_cause_nxt;
  logic [GAP_W-1:0] merge_base_r;  // marker count plus samples written after the marker sample
  logic [GAP_W-1:0] merge_base_nxt;
  logic blk_meas_valid_r;
  logic blk_meas_valid_nxt;
  logic [OFF_W-1:0] blk_meas_off_r;
  logic [OFF_W-1:0] blk_meas_off_nxt;

  // PENDING GAP
  logic pending_valid_r;
  logic pending_valid_nxt;
  logic [GAP_W-1:0] pending_cnt_r;
  logic [GAP_W-1:0] pending_cnt_nxt;
  logic pending_lost_r;
  logic pending_lost_nxt;
  time_lost_cause_e pending_cause_r;
  time_lost_cause_e pending_cause_nxt;

  // MEASUREMENT EPOCH
  logic meas_armed_r;
  logic [IDX_W-1:0] meas_target_r;
  logic meas_hit;

  // WRITE DECISION
  logic gap_now;
  logic discard;
  logic write;
  logic open_block;
  logic merge;
  logic new_mark;
  logic complete;
  logic [BUF_W-1:0] write_buf;
  logic [OFF_W-1:0] write_off;

  assign gap_now = pending_valid_r || word_gap_r;
  assign discard = word_valid_r && ((!fill_active_r && !open_ready) || (gap_now && block_waiting));
  assign write = word_valid_r && !discard;
  assign open_block = write && !fill_active_r;
  assign merge = write && fill_active_r && gap_now && mark_valid_r;
  assign new_mark = write && gap_now && !merge;
  assign write_buf = fill_active_r ? fill_buf_r : open_buf_r;
  assign write_off = open_block ? '0 : (merge ? mark_off_r : wr_off_r);
  assign complete = write && !merge && (write_off == LAST_OFF);

  // GAP ARITHMETIC
  logic                         merge_sel;
  logic             [SUM_W-1:0] mark_sum;
  logic             [GAP_W-1:0] mark_total;
  logic             [SUM_W-1:0] pending_sum;
  logic                         any_lost;
  time_lost_cause_e             newest_cause;
  logic                         mark_lost;
  time_lost_cause_e             mark_cause;

  // The operands come from registers only. merge_sel equals merge whenever a
  // marker is written, and a merge also discards the marker sample itself,
  // hence the carry-in.
  assign merge_sel = fill_active_r && mark_valid_r;
  assign mark_sum = (merge_sel ? SUM_W'(merge_base_r) : '0) + SUM_W'(pending_cnt_r) +
      SUM_W'(word_cnt_r) + SUM_W'(merge_sel);
  assign mark_total = gap_clamp(mark_sum);
  assign pending_sum = SUM_W'(pending_cnt_r) + SUM_W'(word_cnt_r) + SUM_W'(1);

  // The newest time-lost contribution names the cause.
  assign any_lost = word_lost_r || pending_lost_r || (merge_sel && mark_lost_r);
  assign newest_cause = word_lost_r ? word_cause_r : (pending_lost_r ? pending_cause_r : mark_cause_r);
  assign mark_lost = any_lost || (mark_total > MARK_CNT_MAX);
  assign mark_cause = any_lost ? newest_cause : TL_OVERRANGE;

  assign meas_hit = meas_armed_r && write && (open_block || !blk_meas_valid_r) &&
      (word_idx_r >= meas_target_r);

  // BLOCK UPDATE
  always_comb begin
    fill_active_nxt = fill_active_r;
    fill_buf_nxt = fill_buf_r;
    wr_off_nxt = wr_off_r;
    block_start_nxt = block_start_r;
    mark_valid_nxt = mark_valid_r;
    mark_off_nxt = mark_off_r;
    mark_cnt_nxt = mark_cnt_r;
    mark_lost_nxt = mark_lost_r;
    mark_cause_nxt = mark_cause_r;
    merge_base_nxt = merge_base_r;
    blk_meas_valid_nxt = blk_meas_valid_r;
    blk_meas_off_nxt = blk_meas_off_r;

    if (write) begin
      if (open_block) begin
        fill_active_nxt = 1'b1;
        fill_buf_nxt = open_buf_r;
        mark_valid_nxt = 1'b0;
        blk_meas_valid_nxt = 1'b0;
      end
      wr_off_nxt = write_off + 1'b1;

      if (new_mark || merge) begin
        mark_valid_nxt = 1'b1;
        mark_off_nxt   = write_off;
        mark_cnt_nxt   = mark_total;
        mark_lost_nxt  = mark_lost;
        mark_cause_nxt = mark_cause;
        merge_base_nxt = mark_total;
      end else if (mark_valid_nxt && (merge_base_r != GAP_MAX)) begin
        merge_base_nxt = merge_base_r + 1'b1;
      end

      // A merge that discards the epoch sample moves it to the new marker sample.
      if (merge && blk_meas_valid_r && (blk_meas_off_r >= mark_off_r)) begin
        blk_meas_off_nxt = mark_off_r;
      end
      if (meas_hit) begin
        blk_meas_valid_nxt = 1'b1;
        blk_meas_off_nxt   = write_off;
      end

      if (complete) begin
        fill_active_nxt = 1'b0;
        block_start_nxt = next_idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_active_r    <= 1'b0;
      fill_buf_r       <= '0;
      wr_off_r         <= '0;
      block_start_r    <= '0;
      mark_valid_r     <= 1'b0;
      mark_off_r       <= '0;
      mark_cnt_r       <= '0;
      mark_lost_r      <= 1'b0;
      mark_cause_r     <= TL_NONE;
      merge_base_r     <= '0;
      blk_meas_valid_r <= 1'b0;
      blk_meas_off_r   <= '0;
    end else begin
      fill_active_r    <= fill_active_nxt;
      fill_buf_r       <= fill_buf_nxt;
      wr_off_r         <= wr_off_nxt;
      block_start_r    <= block_start_nxt;
      mark_valid_r     <= mark_valid_nxt;
      mark_off_r       <= mark_off_nxt;
      mark_cnt_r       <= mark_cnt_nxt;
      mark_lost_r      <= mark_lost_nxt;
      mark_cause_r     <= mark_cause_nxt;
      merge_base_r     <= merge_base_nxt;
      blk_meas_valid_r <= blk_meas_valid_nxt;
      blk_meas_off_r   <= blk_meas_off_nxt;
    end
  end

  // PENDING GAP UPDATE
  always_comb begin
    pending_valid_nxt = pending_valid_r;
    pending_cnt_nxt   = pending_cnt_r;
    pending_lost_nxt  = pending_lost_r;
    pending_cause_nxt = pending_cause_r;
    if (discard) begin
      pending_valid_nxt = 1'b1;
      pending_cnt_nxt   = gap_clamp(pending_sum);
      pending_lost_nxt  = pending_lost_r || word_lost_r;
      pending_cause_nxt = word_lost_r ? word_cause_r : pending_cause_r;
    end else if (write) begin
      pending_valid_nxt = 1'b0;
      pending_cnt_nxt   = '0;
      pending_lost_nxt  = 1'b0;
      pending_cause_nxt = TL_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_valid_r <= 1'b0;
      pending_cnt_r   <= '0;
      pending_lost_r  <= 1'b0;
      pending_cause_r <= TL_NONE;
    end else begin
      pending_valid_r <= pending_valid_nxt;
      pending_cnt_r   <= pending_cnt_nxt;
      pending_lost_r  <= pending_lost_nxt;
      pending_cause_r <= pending_cause_nxt;
    end
  end

  // MEASUREMENT TARGET
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meas_armed_r  <= 1'b0;
      meas_target_r <= '0;
    end else if (i_meas_arm) begin
      meas_armed_r  <= 1'b1;
      meas_target_r <= i_meas_idx;
    end else if (meas_hit) begin
      meas_armed_r <= 1'b0;
    end
  end

  // BLOCK DESCRIPTORS
  blk_desc_t desc_r[NUM_BLOCK_BUFS];
  blk_desc_t done_desc;

  always_comb begin
    done_desc = '0;
    done_desc.start_idx = block_start_r;
    if (mark_valid_nxt) begin
      done_desc.marker.valid = 1'b1;
      done_desc.marker.off = mark_off_nxt;
      done_desc.marker.cnt = mark_lost_nxt ? '0 : mark_cnt_nxt[DROP_W-1:0];
      done_desc.marker.idx_cnt = mark_cnt_nxt;
      done_desc.time_lost = mark_lost_nxt;
    end
    if (blk_meas_valid_nxt) begin
      done_desc.meas_valid = 1'b1;
      done_desc.meas_off   = blk_meas_off_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (complete) begin
      desc_r[write_buf] <= done_desc;
    end
  end

  // BUFFER STATE UPDATE
  always_comb begin
    for (int buf_idx = 0; buf_idx < NUM_BLOCK_BUFS; buf_idx++) begin
      buf_state_nxt[buf_idx] = buf_state_r[buf_idx];
      if (open_block && (open_buf_r == BUF_W'(buf_idx))) begin
        buf_state_nxt[buf_idx] = BUF_FILL;
      end
      if (complete && (write_buf == BUF_W'(buf_idx))) begin
        buf_state_nxt[buf_idx] = BUF_DONE;
      end
      if (claim && (claim_buf_r == BUF_W'(buf_idx))) begin
        buf_state_nxt[buf_idx] = BUF_PROC;
      end
      if (release_buf && (release_buf_idx == BUF_W'(buf_idx))) begin
        buf_state_nxt[buf_idx] = BUF_FREE;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int buf_idx = 0; buf_idx < NUM_BLOCK_BUFS; buf_idx++) begin
        buf_state_r[buf_idx] <= BUF_FREE;
      end
      open_buf_r  <= '0;
      claim_buf_r <= '0;
    end else begin
      buf_state_r <= buf_state_nxt;
      if (open_block) begin
        open_buf_r <= next_buf(open_buf_r);
      end
      if (claim) begin
        claim_buf_r <= next_buf(claim_buf_r);
      end
    end
  end

  // BUFFER RAMS AND SLOT BUS
  sgn_block_buf u_block_buf (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_wr_en      (write),
      .i_wr_buf     (write_buf),
      .i_wr_off     (write_off),
      .i_wr_smp     (word_smp_r),
      .i_block_ready(block_waiting),
      .i_block_buf  (claim_buf_r),
      .i_block_desc (desc_r[claim_buf_r]),
      .o_claim      (claim),
      .o_release    (release_buf),
      .o_release_buf(release_buf_idx),
      .o_ra_start   (o_ra_start),
      .o_ra_slot    (o_ra_slot),
      .o_ra_desc    (o_ra_desc),
      .o_smp_valid  (o_smp_valid),
      .o_smp_slot   (o_smp_slot),
      .o_smp_off    (o_smp_off),
      .o_smp        (o_smp)
  );

  // EVENT QUEUE
  // Marker and stall events share the queue in order, one push a cycle. A
  // stall that meets a marker event waits in stall_pend_r for the next cycle.
  // An event that finds the queue full is lost and counted, and so is a
  // second stall pulse that arrives while one is still waiting.
  logic                           mark_event;
  logic                           stall_event;  // stall pulse or a waiting stall
  logic                           stall_pend_r;
  logic                           stall_clash;  // second stall while one waits
  logic         [      IDX_W-1:0] stall_idx_r;
  queue_event_t                   event_in;
  queue_event_t                   event_head;
  logic                           event_empty;
  logic                           event_full;
  logic                           event_push;
  logic                           event_pop;
  logic         [EVENT_CNT_W-1:0] event_count;
  logic         [            1:0] drop_num;
  logic         [   DROP_CNT_W:0] drop_sum;
  logic         [ DROP_CNT_W-1:0] event_drop_r;

  assign mark_event  = new_mark || merge;
  assign stall_event = stall_r || stall_pend_r;
  assign stall_clash = mark_event && stall_r && stall_pend_r;

  always_comb begin
    event_in = '0;
    if (mark_event) begin
      event_in.time_lost = mark_lost;
      event_in.idx = word_idx_r;
      event_in.arg = mark_lost ? GAP_W'(mark_cause) : mark_total;
    end else begin
      event_in.stall = 1'b1;
      event_in.idx   = stall_pend_r ? stall_idx_r : next_idx;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_drop_r <= '0;
      o_event_drop <= 1'b0;
      stall_pend_r <= 1'b0;
      stall_idx_r  <= '0;
    end else begin
      event_drop_r <= drop_sum[DROP_CNT_W] ? DROP_CNT_MAX : drop_sum[DROP_CNT_W-1:0];
      o_event_drop <= drop_num != '0;
      stall_pend_r <= mark_event ? stall_event : (stall_r && stall_pend_r);
      if (stall_r) begin
        stall_idx_r <= next_idx;
      end
    end
  end

  assign event_push = (mark_event || stall_event) && !event_full;
  assign event_pop  = i_event_ready && !event_empty;
  assign drop_num   = 2'((mark_event || stall_event) && event_full) + 2'(stall_clash);
  assign drop_sum   = {1'b0, event_drop_r} + (DROP_CNT_W + 1)'(drop_num);

  sgn_fifo #(
      .DEPTH(EVENT_DEPTH),
      .WIDTH($bits(queue_event_t))
  ) u_event_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_push (event_push),
      .i_data (event_in),
      .i_pop  (event_pop),
      .o_data (event_head),
      .o_empty(event_empty),
      .o_full (event_full),
      .o_count(event_count)
  );

  assign o_event_drop_count = event_drop_r;

  // The queue head is the output, so an event is held until it is taken.
  always_comb begin
    o_event = '0;
    if (event_head.stall) begin
      o_event.code = EV_STALL;
    end else begin
      o_event.code = event_head.time_lost ? EV_TIME_LOST : EV_GAP;
    end
    o_event.idx = event_head.idx;
    o_event.arg = 32'(event_head.arg);
  end

  assign o_event_valid = !event_empty;

  // STATISTICS
  logic             stat_mark_r;
  logic             stat_new_r;
  logic [GAP_W-1:0] stat_pending_r;
  logic [GAP_W-1:0] stat_word_r;
  logic [OFF_W-1:0] stat_merged_r;  // samples discarded by a merge
  logic             stat_delta_valid_r;
  logic [SUM_W-1:0] stat_delta_r;
  logic [ STAT_W:0] gap_samples_sum;

  assign gap_samples_sum = {1'b0, o_gap_samples} + (STAT_W + 1)'(stat_delta_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stat_mark_r        <= 1'b0;
      stat_new_r         <= 1'b0;
      stat_pending_r     <= '0;
      stat_word_r        <= '0;
      stat_merged_r      <= '0;
      stat_delta_valid_r <= 1'b0;
      stat_delta_r       <= '0;
      o_gap_count        <= '0;
      o_gap_samples      <= '0;
      o_gap_pulse        <= 1'b0;
      o_time_lost_pulse  <= 1'b0;
      o_time_lost        <= 1'b0;
      o_stall_pulse      <= 1'b0;
      o_meas_done        <= 1'b0;
    end else begin
      stat_mark_r        <= mark_event;
      stat_new_r         <= new_mark;
      stat_pending_r     <= pending_cnt_r;
      stat_word_r        <= word_cnt_r;
      stat_merged_r      <= merge ? (wr_off_r - mark_off_r) : '0;
      stat_delta_valid_r <= stat_mark_r;
      stat_delta_r       <= SUM_W'(stat_pending_r) + SUM_W'(stat_word_r) + SUM_W'(stat_merged_r);
      if (stat_new_r && (o_gap_count != STAT_MAX)) begin
        o_gap_count <= o_gap_count + 1'b1;
      end
      if (stat_delta_valid_r) begin
        o_gap_samples <= gap_samples_sum[STAT_W] ? STAT_MAX : gap_samples_sum[STAT_W-1:0];
      end
      o_gap_pulse       <= mark_event;
      o_time_lost_pulse <= mark_event && mark_lost;
      if (mark_event) begin
        o_time_lost <= mark_lost;
      end
      o_stall_pulse <= stall_r;
      o_meas_done   <= meas_hit;
    end
  end

  assign o_sample_idx = next_idx;

  // WORD TAP
  // Every word written into a block leaves here with the gap in front of it,
  // so a word discarded while no block is free belongs to the gap, as in the
  // markers. Words that a later merge drops were written and are included,
  // because their index is exact.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_word_valid <= 1'b0;
      o_word_gap   <= 1'b0;
      o_word_lost  <= 1'b0;
    end else begin
      o_word_valid <= write;
      o_word_gap   <= write && gap_now;
      o_word_lost  <= write && (word_lost_r || pending_lost_r);
    end
  end

  always_ff @(posedge i_clk) begin
    o_word_idx <= word_idx_r;
    o_word_smp <= word_smp_r.l1;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int fill_count;
  int proc_count;
  int free_count;
  int done_count;

  always_comb begin
    fill_count = 0;
    proc_count = 0;
    free_count = 0;
    done_count = 0;
    for (int buf_idx = 0; buf_idx < NUM_BLOCK_BUFS; buf_idx++) begin
      fill_count += int'(buf_state_r[buf_idx] == BUF_FILL);
      proc_count += int'(buf_state_r[buf_idx] == BUF_PROC);
      free_count += int'(buf_state_r[buf_idx] == BUF_FREE);
      done_count += int'(buf_state_r[buf_idx] == BUF_DONE);
    end
  end

  a_claim_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim |-> (buf_state_r[claim_buf_r] == BUF_DONE));
  a_release_processing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    release_buf |-> (buf_state_r[release_buf_idx] == BUF_PROC));

  // Markers
  a_one_marker_per_block :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    new_mark |-> open_block || !mark_valid_r);
  a_merge_moves_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) merge |-> (mark_off_r < wr_off_r));
  a_pending_clear :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    !pending_valid_r |-> (pending_cnt_r == '0) && !pending_lost_r);
  a_word_lost_gap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_word_lost |-> o_word_valid && o_word_gap);

  // Buffer states
  a_one_filling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (fill_count == int'(fill_active_r)) &&
    (!fill_active_r || (buf_state_r[fill_buf_r] == BUF_FILL)));
  a_proc_at_most_two :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) proc_count <= 2);
  a_open_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !open_ready |-> (free_count == 0));
  a_claim_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !block_waiting |-> (done_count == 0));
  a_write_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    write |-> (buf_state_r[write_buf] == (open_block ? BUF_FREE : BUF_FILL)));

  // Event queue
  a_event_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(event_count) <= EVENT_DEPTH);
  a_event_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_event_valid && !i_event_ready |=> o_event_valid && $stable(
      o_event
  ));
  a_event_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_push |-> !event_full);
  a_event_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_pop |-> !event_empty);
  a_event_loss_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (mark_event || stall_event) && !event_push |-> drop_num != '0);
  a_stall_after_mark :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    mark_event && stall_event |=> stall_pend_r);
  c_event_drop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) (mark_event || stall_event) && event_full);
  c_stall_waits :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) stall_pend_r);
`endif

endmodule
