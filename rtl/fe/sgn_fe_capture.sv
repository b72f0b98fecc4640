// Sample-domain input registers feeding the CDC FIFO with a drop count and restart flag.
module sgn_fe_capture
  import sgn_pkg::*;
(
    input  logic                   i_fe_clk,
    input  logic                   i_fe_rst_n,
    input  logic signed [FE_W-1:0] i_fe_l1_i,
    input  logic signed [FE_W-1:0] i_fe_l1_q,
    input  logic signed [FE_W-1:0] i_fe_l5_i,
    input  logic signed [FE_W-1:0] i_fe_l5_q,
    output logic                   o_wr_valid,
    output fe_entry_t              o_wr_entry,
    input  logic                   i_wr_full
);

  localparam logic [DROP_W-1:0] DROP_MAX = '1;

  fe_sample_t smp_r;
  logic smp_valid_r;
  logic [DROP_W-1:0] drop_cnt_r;
  logic [DROP_W-1:0] drop_cnt_nxt;
  logic restart_r;
  logic restart_nxt;
  logic written;
  logic dropped;

  // INPUT REGISTERS
  always_ff @(posedge i_fe_clk) begin
    smp_r.l1_i <= i_fe_l1_i;
    smp_r.l1_q <= i_fe_l1_q;
    smp_r.l5_i <= i_fe_l5_i;
    smp_r.l5_q <= i_fe_l5_q;
  end

  // DROP COUNT AND RESTART
  assign written = smp_valid_r && !i_wr_full;
  assign dropped = smp_valid_r && i_wr_full;

  always_comb begin
    drop_cnt_nxt = drop_cnt_r;
    restart_nxt  = restart_r;
    if (written) begin
      drop_cnt_nxt = '0;
      restart_nxt  = 1'b0;
    end else if (dropped && drop_cnt_r != DROP_MAX) begin
      drop_cnt_nxt = drop_cnt_r + 1'b1;
    end
  end

  always_ff @(posedge i_fe_clk) begin
    if (!i_fe_rst_n) begin
      smp_valid_r <= 1'b0;
      drop_cnt_r  <= '0;
      restart_r   <= 1'b1;
    end else begin
      smp_valid_r <= 1'b1;
      drop_cnt_r  <= drop_cnt_nxt;
      restart_r   <= restart_nxt;
    end
  end

  // FIFO WRITE
  assign o_wr_valid = smp_valid_r;

  always_comb begin
    o_wr_entry.restart  = restart_r;
    o_wr_entry.drop_cnt = drop_cnt_r;
    o_wr_entry.smp      = smp_r;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  property p_write_every_clock;
    @(posedge i_fe_clk) disable iff (!i_fe_rst_n) o_wr_valid |=> o_wr_valid;
  endproperty
  property p_drop_counts;
    @(posedge i_fe_clk) disable iff (!i_fe_rst_n)
        dropped && drop_cnt_r != DROP_MAX |=> drop_cnt_r == $past(
        drop_cnt_r
    ) + 1'b1;
  endproperty
  property p_drop_saturates;
    @(posedge i_fe_clk) disable iff (!i_fe_rst_n)
        dropped && drop_cnt_r == DROP_MAX |=> drop_cnt_r == DROP_MAX;
  endproperty
  property p_write_clears;
    @(posedge i_fe_clk) disable iff (!i_fe_rst_n) written |=> drop_cnt_r == '0 && !restart_r;
  endproperty
  property p_restart_until_written;
    @(posedge i_fe_clk) disable iff (!i_fe_rst_n) restart_r && !written |=> restart_r;
  endproperty

  a_write_every_clock :
  assert property (p_write_every_clock)
  else $error("sgn_fe_capture missed a sample clock");
  a_drop_counts :
  assert property (p_drop_counts)
  else $error("sgn_fe_capture drop not counted");
  a_drop_saturates :
  assert property (p_drop_saturates)
  else $error("sgn_fe_capture drop count wrapped");
  a_write_clears :
  assert property (p_write_clears)
  else $error("sgn_fe_capture count or restart kept after a write");
  a_restart_until_written :
  assert property (p_restart_until_written)
  else $error("sgn_fe_capture restart lost before a write");
`endif

endmodule
