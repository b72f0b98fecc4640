// Block buffer RAMs and the slot schedule that reads them onto the slot bus.
module sgn_block_buf
  import sgn_pkg::*;
#(
    localparam int BUF_W = $clog2(NUM_BLOCK_BUFS)
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_wr_en,
    input  logic      [ BUF_W-1:0] i_wr_buf,
    input  logic      [ OFF_W-1:0] i_wr_off,
    input  cond_smp_t              i_wr_smp,
    input  logic                   i_block_ready,  // next block in order is complete
    input  logic      [ BUF_W-1:0] i_block_buf,
    input  blk_desc_t              i_block_desc,
    output logic                   o_claim,
    output logic                   o_release,
    output logic      [ BUF_W-1:0] o_release_buf,
    output logic                   o_ra_start,
    output logic      [SLOT_W-1:0] o_ra_slot,
    output blk_desc_t              o_ra_desc,
    output logic                   o_smp_valid,
    output logic      [SLOT_W-1:0] o_smp_slot,
    output logic      [ OFF_W-1:0] o_smp_off,
    output cond_smp_t              o_smp
);

  localparam int SMP_BITS = $bits(cond_smp_t);
  localparam logic [OFF_W-1:0] LAST_OFF = OFF_W'(BLOCK_LEN - 1);
  localparam logic [SLOT_W-1:0] LAST_SLOT = SLOT_W'(CH_PER_ENGINE - 1);

  // SLOT SCHEDULE
  // The schedule runs two cycles ahead of the slot bus, one cycle for the RAM
  // read and one for the output register behind the buffer select.
  logic                   ra_busy_r;
  logic      [ BUF_W-1:0] ra_buf_r;
  logic      [SLOT_W-1:0] ra_slot_r;
  logic      [ OFF_W-1:0] ra_cnt_r;
  logic                   ra_start_r;
  blk_desc_t              ra_desc_r;
  logic                   rd_busy_r;
  logic      [ BUF_W-1:0] rd_buf_r;
  logic      [SLOT_W-1:0] rd_slot_r;
  logic      [ OFF_W-1:0] rd_off_r;
  logic                   ra_done;
  logic                   rd_last;
  logic                   next_slot;
  logic                   claim;

  assign ra_done = ra_busy_r && (ra_cnt_r == LAST_OFF);
  assign rd_last = rd_busy_r && (rd_off_r == LAST_OFF);
  assign next_slot = ra_done && (ra_slot_r != LAST_SLOT);

  // Slot 0 of a block may start with the first sample of slot 5 of the one before.
  assign claim = i_block_ready && (!ra_busy_r || (ra_done && (ra_slot_r == LAST_SLOT)));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_busy_r  <= 1'b0;
      ra_buf_r   <= '0;
      ra_slot_r  <= '0;
      ra_cnt_r   <= '0;
      ra_start_r <= 1'b0;
    end else begin
      ra_start_r <= claim || next_slot;
      if (claim) begin
        ra_busy_r <= 1'b1;
        ra_buf_r  <= i_block_buf;
        ra_slot_r <= '0;
        ra_cnt_r  <= '0;
      end else if (next_slot) begin
        ra_slot_r <= ra_slot_r + 1'b1;
        ra_cnt_r  <= '0;
      end else if (ra_done) begin
        ra_busy_r <= 1'b0;
      end else if (ra_busy_r) begin
        ra_cnt_r <= ra_cnt_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim) begin
      ra_desc_r <= i_block_desc;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_busy_r <= 1'b0;
      rd_buf_r  <= '0;
      rd_slot_r <= '0;
      rd_off_r  <= '0;
    end else if (ra_done) begin
      rd_busy_r <= 1'b1;
      rd_buf_r  <= ra_buf_r;
      rd_slot_r <= ra_slot_r;
      rd_off_r  <= '0;
    end else if (rd_last) begin
      rd_busy_r <= 1'b0;
    end else if (rd_busy_r) begin
      rd_off_r <= rd_off_r + 1'b1;
    end
  end

  assign o_claim = claim;
  assign o_release = rd_last && (rd_slot_r == LAST_SLOT);
  assign o_release_buf = rd_buf_r;

  // BLOCK RAMS
  logic [NUM_BLOCK_BUFS-1:0]               ram_wr;
  logic [NUM_BLOCK_BUFS-1:0]               ram_rd;
  logic [NUM_BLOCK_BUFS-1:0][SMP_BITS-1:0] ram_rdata;

  for (genvar buf_idx = 0; buf_idx < NUM_BLOCK_BUFS; buf_idx++) begin : g_buf
    assign ram_wr[buf_idx] = i_wr_en && (i_wr_buf == BUF_W'(buf_idx));
    assign ram_rd[buf_idx] = rd_busy_r && (rd_buf_r == BUF_W'(buf_idx));

    sgn_ram_sp #(
        .DEPTH(BLOCK_LEN),
        .WIDTH(SMP_BITS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (ram_wr[buf_idx] || ram_rd[buf_idx]),
        .i_we   (ram_wr[buf_idx]),
        .i_addr (ram_wr[buf_idx] ? i_wr_off : rd_off_r),
        .i_wdata(i_wr_smp),
        .o_rdata(ram_rdata[buf_idx])
    );
  end

  // SLOT BUS
  logic              ra_start_d_r;
  logic [SLOT_W-1:0] ra_slot_d_r;
  logic              rd_valid_d_r;
  logic [ BUF_W-1:0] rd_buf_d_r;
  logic [SLOT_W-1:0] rd_slot_d_r;
  logic [ OFF_W-1:0] rd_off_d_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_start_d_r <= 1'b0;
      ra_slot_d_r  <= '0;
      rd_valid_d_r <= 1'b0;
      rd_buf_d_r   <= '0;
      rd_slot_d_r  <= '0;
      rd_off_d_r   <= '0;
    end else begin
      ra_start_d_r <= ra_start_r;
      ra_slot_d_r  <= ra_slot_r;
      rd_valid_d_r <= rd_busy_r;
      rd_buf_d_r   <= rd_buf_r;
      rd_slot_d_r  <= rd_slot_r;
      rd_off_d_r   <= rd_off_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ra_start  <= 1'b0;
      o_ra_slot   <= '0;
      o_ra_desc   <= '0;
      o_smp_valid <= 1'b0;
      o_smp_slot  <= '0;
      o_smp_off   <= '0;
      o_smp       <= '0;
    end else begin
      o_ra_start  <= ra_start_d_r;
      o_smp_valid <= rd_valid_d_r;
      if (ra_start_d_r) begin
        o_ra_slot <= ra_slot_d_r;
        o_ra_desc <= ra_desc_r;
      end
      if (rd_valid_d_r) begin
        o_smp_slot <= rd_slot_d_r;
        o_smp_off  <= rd_off_d_r;
        o_smp      <= ram_rdata[rd_buf_d_r];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [SLOT_W-1:0] last_ra_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_ra_slot_r <= LAST_SLOT;
    end else if (o_ra_start) begin
      last_ra_slot_r <= o_ra_slot;
    end
  end

  // TICKCOUNT waived: a $past across one block length is slow to simulate,
  // but these checks exist only in testbench builds and need that depth.
  /* verilator lint_off TICKCOUNT */
  a_smp_after_ra :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ra_start |-> ##BLOCK_LEN (o_smp_valid && (o_smp_off == '0) &&
                                (o_smp_slot == $past(
      o_ra_slot, BLOCK_LEN
  ))));
  a_ra_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ra_start && (o_ra_slot != LAST_SLOT) |-> ##BLOCK_LEN
      (o_ra_start && (o_ra_slot == $past(
      o_ra_slot, BLOCK_LEN
  ) + 1'b1)));
  /* verilator lint_on TICKCOUNT */
  a_smp_back_to_back :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_smp_valid && (o_smp_off != LAST_OFF) |=>
      o_smp_valid && (o_smp_off == $past(
      o_smp_off
  ) + 1'b1) && (o_smp_slot == $past(
      o_smp_slot
  )));
  a_smp_slot_starts_at_zero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_smp_valid
  ) |-> (o_smp_off == '0));
  a_ra_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ra_start |=> !o_ra_start [* BLOCK_LEN - 1]);
  a_ra_slot_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ra_start |-> (o_ra_slot == ((last_ra_slot_r == LAST_SLOT) ? '0 : last_ra_slot_r + 1'b1)));
  a_desc_time_lost_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_ra_start && o_ra_desc.time_lost |-> o_ra_desc.marker.valid && (o_ra_desc.marker.cnt == '0));
  a_no_read_write_clash :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ram_wr & ram_rd) == '0);
  a_write_not_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_wr_en |-> (!ra_busy_r || (i_wr_buf != ra_buf_r)) && (!rd_busy_r || (i_wr_buf != rd_buf_r)));
  a_claim_other_buffer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    claim |-> !rd_busy_r || (i_block_buf != rd_buf_r));
`endif

endmodule
