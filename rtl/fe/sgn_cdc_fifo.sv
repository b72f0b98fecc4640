// Asynchronous FIFO with Gray pointers and a reset handshake between its two clocks.
module sgn_cdc_fifo
  import sgn_pkg::*;
#(
    parameter int WIDTH = $bits(fe_entry_t),
    parameter int DEPTH = CDC_DEPTH,
    localparam int AW = $clog2(DEPTH),
    localparam int PW = AW + 1
) (
    input  logic             i_wr_clk,
    input  logic             i_wr_rst_n,
    output logic             o_wr_rst_n,
    input  logic             i_wr_valid,
    input  logic [WIDTH-1:0] i_wr_data,
    output logic             o_wr_full,
    input  logic             i_rd_clk,
    input  logic             i_rd_rst_n,
    output logic             o_rd_valid,
    output logic [WIDTH-1:0] o_rd_data,
    input  logic             i_rd_ready
);

  typedef enum logic [1:0] {
    RD_RUN     = 2'd0,
    RD_REQ     = 2'd1,
    RD_RELEASE = 2'd2,
    RD_DRAIN   = 2'd3
  } rd_state_e;

  function automatic logic [PW-1:0] bin_to_gray(logic [PW-1:0] bin);
    return bin ^ (bin >> 1);
  endfunction

  function automatic logic [PW-1:0] gray_to_bin(logic [PW-1:0] gray);
    logic [PW-1:0] bin;
    bin[PW-1] = gray[PW-1];
    for (int bit_idx = PW - 2; bit_idx >= 0; bit_idx--) begin
      bin[bit_idx] = bin[bit_idx+1] ^ gray[bit_idx];
    end
    return bin;
  endfunction

  // STORAGE
  logic [WIDTH-1:0] mem_r[DEPTH];

  // WRITE SIDE
  logic wr_flush;  // read side requests a flush, also the acknowledge
  logic wr_reset_req_r;  // own reset seen, flush still owed
  logic wr_active;
  logic wr_full;
  logic wr_push;
  logic [PW-1:0] wr_bin_r;
  logic [PW-1:0] wr_bin_nxt;
  logic [PW-1:0] wr_gray_r;
  logic [PW-1:0] wr_rd_gray;

  // READ SIDE
  rd_state_e rd_state_r;
  rd_state_e rd_state_nxt;
  rd_state_e rd_reset_state;
  logic rd_req_r;
  logic rd_ack;
  logic rd_wr_reset;
  logic rd_run;
  logic rd_empty;
  logic rd_pop;
  logic [PW-1:0] rd_bin_r;
  logic [PW-1:0] rd_bin_nxt;
  logic [PW-1:0] rd_gray_r;
  logic [PW-1:0] rd_wr_gray;

  // HANDSHAKE SYNCHRONIZERS
  // The acknowledge copy is never reset, because the read reset takes its next
  // state from it and a cleared copy would hide a stale acknowledge. The write
  // reset clears the request copy, which the write side ignores until its own
  // reset request is served, and the read reset sets the copy of that request.
  sgn_sync #(
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(i_wr_rst_n),
      .i_d    (rd_req_r),
      .o_q    (wr_flush)
  );

  sgn_sync u_ack_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(1'b1),
      .i_d    (wr_flush),
      .o_q    (rd_ack)
  );

  sgn_sync #(
      .RESET_VALUE(1'b1)
  ) u_wr_reset_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(i_rd_rst_n),
      .i_d    (wr_reset_req_r),
      .o_q    (rd_wr_reset)
  );

  // WRITE RESET REQUEST
  always_ff @(posedge i_wr_clk) begin
    if (!i_wr_rst_n) begin
      wr_reset_req_r <= 1'b1;
    end else if (wr_flush) begin
      wr_reset_req_r <= 1'b0;
    end
  end

  assign wr_active  = i_wr_rst_n && !wr_reset_req_r && !wr_flush;
  assign o_wr_rst_n = wr_active;

  // WRITE POINTER
  sgn_sync_bus #(
      .WIDTH(PW)
  ) u_rd_gray_sync (
      .i_clk  (i_wr_clk),
      .i_rst_n(!wr_flush),
      .i_d    (rd_gray_r),
      .o_q    (wr_rd_gray)
  );

  assign wr_full = (wr_gray_r == {~wr_rd_gray[PW-1:PW-2], wr_rd_gray[PW-3:0]});
  assign o_wr_full = wr_full || !wr_active;
  assign wr_push = i_wr_valid && !o_wr_full;
  assign wr_bin_nxt = wr_bin_r + 1'b1;

  // The pointers clear only during a flush, while the read side ignores them.
  // Clearing them on the reset pin would make the Gray pointer jump under the
  // read-side synchronizer.
  always_ff @(posedge i_wr_clk) begin
    if (wr_flush) begin
      wr_bin_r  <= '0;
      wr_gray_r <= '0;
    end else if (wr_push) begin
      wr_bin_r  <= wr_bin_nxt;
      wr_gray_r <= bin_to_gray(wr_bin_nxt);
    end
  end

  always_ff @(posedge i_wr_clk) begin
    if (wr_push) begin
      mem_r[wr_bin_r[AW-1:0]] <= i_wr_data;
    end
  end

  // READ HANDSHAKE
  // The read reset never drops a request before its acknowledge, and it raises
  // one only once the old acknowledge has dropped, so a stale acknowledge is
  // never taken for a new one. Its next state depends on the acknowledge and
  // the request flop alone, so it is defined from an unknown state.
  assign rd_reset_state = (rd_ack && !rd_req_r) ? RD_DRAIN : RD_REQ;

  always_comb begin
    rd_state_nxt = rd_state_r;
    if (!i_rd_rst_n) begin
      rd_state_nxt = rd_reset_state;
    end else begin
      case (rd_state_r)
        RD_RUN: begin
          if (rd_wr_reset) begin
            rd_state_nxt = RD_REQ;
          end
        end
        RD_REQ: begin
          if (rd_ack && !rd_wr_reset) begin
            rd_state_nxt = RD_RELEASE;
          end
        end
        RD_RELEASE: begin
          if (!rd_ack) begin
            rd_state_nxt = RD_RUN;
          end
        end
        RD_DRAIN: begin
          if (!rd_ack) begin
            rd_state_nxt = RD_REQ;
          end
        end
        default: rd_state_nxt = RD_DRAIN;
      endcase
    end
  end

  always_ff @(posedge i_rd_clk) begin
    rd_state_r <= rd_state_nxt;
    rd_req_r   <= (rd_state_nxt == RD_REQ);
  end

  // READ POINTER
  assign rd_run = (rd_state_r == RD_RUN);

  sgn_sync_bus #(
      .WIDTH(PW)
  ) u_wr_gray_sync (
      .i_clk  (i_rd_clk),
      .i_rst_n(rd_run),
      .i_d    (wr_gray_r),
      .o_q    (rd_wr_gray)
  );

  assign rd_empty = (rd_gray_r == rd_wr_gray);
  assign o_rd_valid = i_rd_rst_n && rd_run && !rd_empty;
  assign rd_pop = o_rd_valid && i_rd_ready;
  assign rd_bin_nxt = rd_bin_r + 1'b1;
  assign o_rd_data = mem_r[rd_bin_r[AW-1:0]];

  // Cleared from the cycle the request drops, while the write side still
  // holds its copy of this pointer in reset.
  always_ff @(posedge i_rd_clk) begin
    if (rd_state_nxt == RD_RELEASE) begin
      rd_bin_r  <= '0;
      rd_gray_r <= '0;
    end else if (rd_pop) begin
      rd_bin_r  <= rd_bin_nxt;
      rd_gray_r <= bin_to_gray(rd_bin_nxt);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [PW-1:0] wr_level;
  logic [PW-1:0] rd_level;

  assign wr_level = wr_bin_r - gray_to_bin(wr_rd_gray);
  assign rd_level = gray_to_bin(rd_wr_gray) - rd_bin_r;

  initial begin
    assert (DEPTH >= 4 && DEPTH == (1 << AW))
    else $fatal(1, "sgn_cdc_fifo depth must be a power of two of at least 4");
  end

  property p_wr_gray_step;
    @(posedge i_wr_clk) disable iff (wr_flush) wr_push |=> $countones(
        wr_gray_r ^ $past(wr_gray_r)
    ) == 1;
  endproperty
  property p_wr_gray_hold;
    @(posedge i_wr_clk) !wr_push && !wr_flush |=> $stable(
        wr_gray_r
    );
  endproperty
  property p_rd_gray_step;
    @(posedge i_rd_clk) rd_pop |=> $countones(
        rd_gray_r ^ $past(rd_gray_r)
    ) == 1;
  endproperty
  property p_rd_gray_hold;
    @(posedge i_rd_clk) !rd_pop && rd_state_nxt != RD_RELEASE |=> $stable(
        rd_gray_r
    );
  endproperty
  property p_no_write_when_full;
    @(posedge i_wr_clk) disable iff (!wr_active) int'(wr_level) <= DEPTH;
  endproperty
  property p_no_read_when_empty;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n || !rd_run) int'(rd_level) <= DEPTH;
  endproperty
  property p_no_write_in_reset;
    @(posedge i_wr_clk) !o_wr_rst_n |-> !wr_push;
  endproperty
  property p_wr_leaves_reset_after_flush;
    @(posedge i_wr_clk) $rose(
        o_wr_rst_n
    ) |-> $past(
        wr_flush
    );
  endproperty
  property p_req_held_until_ack;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) $fell(
        rd_req_r
    ) |-> $past(
        rd_ack
    );
  endproperty
  property p_run_without_ack;
    @(posedge i_rd_clk) disable iff (!i_rd_rst_n) rd_run |-> !rd_ack;
  endproperty
  property p_no_read_in_reset;
    @(posedge i_rd_clk) o_rd_valid |-> i_rd_rst_n && rd_run;
  endproperty

  a_wr_gray_step :
  assert property (p_wr_gray_step)
  else $error("sgn_cdc_fifo write Gray pointer changed more than one bit");
  a_wr_gray_hold :
  assert property (p_wr_gray_hold)
  else $error("sgn_cdc_fifo write Gray pointer moved without a write");
  a_rd_gray_step :
  assert property (p_rd_gray_step)
  else $error("sgn_cdc_fifo read Gray pointer changed more than one bit");
  a_rd_gray_hold :
  assert property (p_rd_gray_hold)
  else $error("sgn_cdc_fifo read Gray pointer moved without a read");
  a_no_write_when_full :
  assert property (p_no_write_when_full)
  else $error("sgn_cdc_fifo written past full");
  a_no_read_when_empty :
  assert property (p_no_read_when_empty)
  else $error("sgn_cdc_fifo read past empty");
  a_no_write_in_reset :
  assert property (p_no_write_in_reset)
  else $error("sgn_cdc_fifo write accepted in reset");
  a_wr_leaves_reset_after_flush :
  assert property (p_wr_leaves_reset_after_flush)
  else $error("sgn_cdc_fifo write side left reset without a flush");
  a_req_held_until_ack :
  assert property (p_req_held_until_ack)
  else $error("sgn_cdc_fifo flush request dropped before its acknowledge");
  a_run_without_ack :
  assert property (p_run_without_ack)
  else $error("sgn_cdc_fifo acknowledge high while the read side runs");
  a_no_read_in_reset :
  assert property (p_no_read_in_reset)
  else $error("sgn_cdc_fifo read offered in reset");
`endif

endmodule
