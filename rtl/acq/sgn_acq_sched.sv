// Frame schedule of a search: the code frame, forward and inverse frames, and the flush frame.
module sgn_acq_sched
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_start,
    input  logic                     i_large,
    input  logic       [    K_W-1:0] i_k,
    input  logic       [NBINS_W-1:0] i_nbins,
    output logic                     o_busy,
    input  logic                     i_code_valid,
    output logic                     o_code_ready,
    output logic                     o_issue,       // one sample of the current frame
    output acq_frame_t               o_frame,
    output logic       [ FFT_AW-1:0] o_pos,
    output logic                     o_push,        // o_frame has just started
    input  logic                     i_frame_out,   // a frame's position 0 left the FFT
    input  logic       [        1:0] i_bank_done,   // last product of a forward frame written
    input  logic                     i_bin_sent,    // last power value of a bin sent
    input  logic                     i_scan_busy
);

  localparam int FRAMES_MAX = NBINS_MAX * K_MAX;
  localparam int FRAME_W = $clog2(FRAMES_MAX + 1);
  localparam int K_IDX_W = K_W - 1;
  localparam int INFLIGHT_W = 2;

  // JOB SHAPE
  logic [FRAME_W-1:0] frames_r;  // M = nbins x K
  logic [ FFT_AW-1:0] pos_last;
  logic [K_IDX_W-1:0] k_last;

  assign pos_last = i_large ? FFT_AW'(FFT_N_MAX - 1) : FFT_AW'(2 ** FFT_LOG2_SMALL - 1);
  assign k_last   = K_IDX_W'(i_k - 1'b1);

  // SEQUENCE STATE
  logic                        run_r;
  logic                        code_done_r;
  logic                        flush_done_r;
  logic                        prev_fwd_r;
  logic       [   FRAME_W-1:0] fwd_next_r;
  logic       [     BIN_W-1:0] fwd_bin_r;
  logic       [   K_IDX_W-1:0] fwd_k_r;
  logic       [   FRAME_W-1:0] inv_next_r;
  logic       [     BIN_W-1:0] inv_bin_r;
  logic       [   K_IDX_W-1:0] inv_k_r;
  logic       [           1:0] bank_full_r;
  logic                        gate_r;
  logic       [     BIN_W-1:0] gate_bin_r;
  logic                        bin_sent_r;
  logic       [   NBINS_W-1:0] bins_sent_r;
  logic       [INFLIGHT_W-1:0] inflight_r;
  logic                        active_r;
  acq_frame_t                  frame_r;
  logic       [    FFT_AW-1:0] pos_r;
  logic                        push_r;

  // NEXT FRAME
  // Forward frames run at most two ahead of the inverse frames. An inverse
  // frame never directly follows its own forward frame, whose output only
  // leaves the FFT as the next frame pushes it through, so with a single
  // frame per job a zero frame is placed between them.
  logic                        more_fwd;
  logic                        fwd_room;
  logic                        more_inv;
  logic                        pad;
  logic                        has_next;
  acq_frame_e                  next_kind;
  acq_frame_t                  next_frame;
  logic                        inv_bank;
  logic                        bank_ok;
  logic                        scan_ok;
  logic                        issue;
  logic                        frame_end;
  logic                        start;
  logic                        done;
  logic       [   FRAME_W-1:0] inv_next_inc;

  assign inv_next_inc = inv_next_r + 1'b1;
  assign more_fwd = (fwd_next_r < frames_r);
  assign fwd_room = (fwd_next_r <= inv_next_inc);
  assign more_inv = (inv_next_r < frames_r);
  assign pad = prev_fwd_r && (fwd_next_r == inv_next_inc);
  assign inv_bank = inv_next_r[0];

  always_comb begin
    has_next  = 1'b1;
    next_kind = FRAME_ZERO;
    if (!code_done_r) begin
      next_kind = FRAME_CODE;
    end else if (more_fwd && fwd_room) begin
      next_kind = FRAME_FWD;
    end else if (more_inv && !pad) begin
      next_kind = FRAME_INV;
    end else if (!more_inv && flush_done_r) begin
      has_next = 1'b0;
    end
  end

  always_comb begin
    next_frame = '{
        kind: next_kind,
        bin: '0,
        k: '0,
        bin_first: 1'b0,
        bin_last: 1'b0,
        bank: 1'b0
    };
    case (next_kind)
      FRAME_FWD: begin
        next_frame.bin = fwd_bin_r;
        next_frame.k = fwd_k_r;
        next_frame.bin_first = (fwd_k_r == '0);
        next_frame.bin_last = (fwd_k_r == k_last);
        next_frame.bank = fwd_next_r[0];
      end
      FRAME_INV: begin
        next_frame.bin = inv_bin_r;
        next_frame.k = inv_k_r;
        next_frame.bin_first = (inv_k_r == '0);
        next_frame.bin_last = (inv_k_r == k_last);
        next_frame.bank = inv_bank;
      end
      default: ;
    endcase
  end

  // START CONDITIONS
  // The gate holds the frame that follows the first inverse frame of a bin
  // until the previous bin has been sent and scanned, because that frame
  // pushes the inverse output into the accumulator. The sent count lags the
  // power output by two cycles, so the accumulator's busy flag is already
  // up when the count moves.
  assign bank_ok = (next_kind != FRAME_INV) || bank_full_r[inv_bank];
  assign scan_ok = !gate_r || ((bins_sent_r >= NBINS_W'(gate_bin_r)) && !i_scan_busy);
  assign issue = active_r && ((frame_r.kind != FRAME_CODE) || i_code_valid);
  assign frame_end = issue && (pos_r == pos_last);
  assign start = run_r && has_next && (!active_r || frame_end) && bank_ok && scan_ok;
  assign done = run_r && flush_done_r && !active_r && !push_r && (inflight_r == '0) &&
      (bins_sent_r == i_nbins);

  // SEQUENCER
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frames_r <= '0;
      run_r <= 1'b0;
      code_done_r <= 1'b0;
      flush_done_r <= 1'b0;
      prev_fwd_r <= 1'b0;
      fwd_next_r <= '0;
      fwd_bin_r <= '0;
      fwd_k_r <= '0;
      inv_next_r <= '0;
      inv_bin_r <= '0;
      inv_k_r <= '0;
      gate_r <= 1'b0;
      gate_bin_r <= '0;
      active_r <= 1'b0;
      frame_r <= '0;
      pos_r <= '0;
      push_r <= 1'b0;
    end else if (i_start) begin
      frames_r <= FRAME_W'(i_nbins) * FRAME_W'(i_k);
      run_r <= 1'b1;
      code_done_r <= 1'b0;
      flush_done_r <= 1'b0;
      prev_fwd_r <= 1'b0;
      fwd_next_r <= '0;
      fwd_bin_r <= '0;
      fwd_k_r <= '0;
      inv_next_r <= '0;
      inv_bin_r <= '0;
      inv_k_r <= '0;
      gate_r <= 1'b0;
      active_r <= 1'b0;
      push_r <= 1'b0;
    end else begin
      push_r <= start;
      if (done) begin
        run_r <= 1'b0;
      end

      if (issue) begin
        pos_r <= pos_r + 1'b1;
      end
      if (frame_end) begin
        active_r <= 1'b0;
      end

      if (start) begin
        active_r <= 1'b1;
        frame_r <= next_frame;
        pos_r <= '0;
        prev_fwd_r <= (next_kind == FRAME_FWD);
        gate_r <= 1'b0;
        case (next_kind)
          FRAME_CODE: begin
            code_done_r <= 1'b1;
          end
          FRAME_FWD: begin
            fwd_next_r <= fwd_next_r + 1'b1;
            fwd_k_r <= (fwd_k_r == k_last) ? '0 : fwd_k_r + 1'b1;
            if (fwd_k_r == k_last) begin
              fwd_bin_r <= fwd_bin_r + 1'b1;
            end
          end
          FRAME_INV: begin
            inv_next_r <= inv_next_inc;
            inv_k_r <= (inv_k_r == k_last) ? '0 : inv_k_r + 1'b1;
            if (inv_k_r == k_last) begin
              inv_bin_r <= inv_bin_r + 1'b1;
            end
            if ((inv_k_r == '0) && (inv_bin_r != '0)) begin
              gate_r <= 1'b1;
              gate_bin_r <= inv_bin_r;
            end
          end
          default: begin
            if (!more_inv) begin
              flush_done_r <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // BANKS, SENT BINS, FRAMES IN FLIGHT
  // A bank is full from the last product of its forward frame until its
  // inverse frame starts to read it.
  logic [1:0] bank_take;

  assign bank_take = (start && (next_kind == FRAME_INV)) ? (2'b01 << inv_bank) : 2'b00;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      bank_full_r <= '0;
      bin_sent_r  <= 1'b0;
      bins_sent_r <= '0;
      inflight_r  <= '0;
    end else begin
      bank_full_r <= (bank_full_r & ~bank_take) | i_bank_done;
      bin_sent_r  <= i_bin_sent;
      if (bin_sent_r) begin
        bins_sent_r <= bins_sent_r + 1'b1;
      end
      inflight_r <= inflight_r + INFLIGHT_W'(push_r) - INFLIGHT_W'(i_frame_out);
    end
  end

  assign o_busy = run_r;
  assign o_code_ready = active_r && (frame_r.kind == FRAME_CODE);
  assign o_issue = issue;
  assign o_frame = frame_r;
  assign o_pos = pos_r;
  assign o_push = push_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !run_r)
  else $error("sgn_acq_sched job started while one runs");

  a_job_shape :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |->
      (i_k != '0) && (int'(i_k) <= K_MAX) && (i_nbins != '0) && (int'(i_nbins) <= NBINS_MAX) &&
      (!i_large || (int'(i_k) <= CAP_DEPTH / FFT_N_MAX)))
  else $error("sgn_acq_sched K or bin count out of range");

  a_start_between_frames :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) start |-> !active_r || frame_end)
  else $error("sgn_acq_sched frame started inside another");

  a_inv_bank_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      start && (next_kind == FRAME_INV) |-> bank_full_r[inv_bank])
  else $error("sgn_acq_sched inverse frame started on an incomplete bank");

  a_bank_overwrite :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bank_done & bank_full_r) == '0)
  else $error("sgn_acq_sched bank completed again before it was read");

  a_fwd_ahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r |-> (fwd_next_r >= inv_next_r) && (fwd_next_r <= frames_r))
  else $error("sgn_acq_sched forward and inverse frame counts out of order");

  a_inflight_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (inflight_r != '0 || push_r || !i_frame_out) && (inflight_r <= 2'd2))
  else $error("sgn_acq_sched more frames left the FFT than entered, or three in flight");

  a_bins_sent_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_r |-> bins_sent_r <= i_nbins)
  else $error("sgn_acq_sched more bins sent than searched");

  a_frame_counts_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done |-> (fwd_next_r == frames_r) && (inv_next_r == frames_r))
  else $error("sgn_acq_sched job ended with frames missing");

  a_pos_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) active_r |-> pos_r <= pos_last)
  else $error("sgn_acq_sched frame position beyond N");
`endif

endmodule
