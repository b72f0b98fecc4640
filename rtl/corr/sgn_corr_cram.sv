// Command RAM of one engine, one lane-aligned row per channel plus the generation group, with written flags.
module sgn_corr_cram
  import sgn_pkg::*;
  import sgn_corr_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_ra_start,
    input  logic      [       SLOT_W-1:0] i_ra_slot,
    input  cram_we_t                      i_cram_we,
    input  chan_cfg_t                     i_cram_cfg,
    input  chan_arm_t                     i_cram_arm,
    input  rate_upd_t                     i_cram_upd,
    input  code_ofs_t                     i_cram_ofs,
    input  chan_gen_t                     i_cram_gen,
    output chan_gen_t                     o_gen,
    output chan_cfg_t                     o_cfg,
    output chan_arm_t                     o_arm,
    output rate_upd_t                     o_upd,
    output code_ofs_t                     o_ofs,
    output logic      [CH_PER_ENGINE-1:0] o_gen_valid,
    output logic      [CH_PER_ENGINE-1:0] o_cfg_valid,
    output logic      [CH_PER_ENGINE-1:0] o_arm_valid,
    output logic                          o_upd_new,
    output logic                          o_ofs_new
);

  localparam int CH_AW = $clog2(CH_PER_ENGINE);
  localparam int ROW_W = $bits(cmd_row_t);
  localparam int ROW_AW = $clog2(CMD_DEPTH);
  localparam int GEN_W = $bits(chan_gen_t);
  localparam int CFG_LANES = ($bits(chan_cfg_t) + CMD_CFG_PAD) / CMD_LANE_W;
  localparam int ARM_LANES = ($bits(chan_arm_t) + CMD_ARM_PAD) / CMD_LANE_W;
  localparam int OFS_LANES = ($bits(code_ofs_t) + CMD_OFS_PAD) / CMD_LANE_W;
  localparam int UPD_LANES = ($bits(rate_upd_t) + CMD_LANE_W - 1) / CMD_LANE_W;
  localparam int ROW_LANES = CFG_LANES + ARM_LANES + OFS_LANES + UPD_LANES;

  function automatic logic [CH_AW-1:0] onehot_index(input logic [CH_PER_ENGINE-1:0] onehot);
    logic [CH_AW-1:0] index;
    index = '0;
    for (int slot = 0; slot < CH_PER_ENGINE; slot++) begin
      if (onehot[slot]) begin
        index = CH_AW'(slot);
      end
    end
    return index;
  endfunction

  // WRITE PORT
  // A write carries one group. A row group is written through the lanes it
  // occupies, and the rest of the row keeps its contents.
  logic [CH_PER_ENGINE-1:0] row_we;
  logic row_write;
  logic gen_write;
  logic [ROW_AW-1:0] ram_waddr;
  cmd_row_t ram_wdata;
  logic [ROW_LANES-1:0] ram_wmask;

  assign row_we = i_cram_we.cfg_we | i_cram_we.arm_we | i_cram_we.upd_we | i_cram_we.ofs_we;
  assign row_write = |row_we;
  assign gen_write = |i_cram_we.gen_we;
  assign ram_waddr = ROW_AW'(onehot_index(row_we | i_cram_we.gen_we));

  assign ram_wdata = '{
          upd: i_cram_upd,
          ofs_pad: '0,
          ofs: i_cram_ofs,
          arm_pad: '0,
          arm: i_cram_arm,
          cfg_pad: '0,
          cfg: i_cram_cfg
      };
  assign ram_wmask = {
    {UPD_LANES{|i_cram_we.upd_we}},
    {OFS_LANES{|i_cram_we.ofs_we}},
    {ARM_LANES{|i_cram_we.arm_we}},
    {CFG_LANES{|i_cram_we.cfg_we}}
  };

  // READ PORT
  // The read address comes from the slot bus, which holds no valid slot
  // number until the first cycle of reset has passed, so reads are gated.
  logic ra_read;
  // The spare bits after each group are never used.
  /* verilator lint_off UNUSEDSIGNAL */
  cmd_row_t ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign ra_read = i_ra_start && i_rst_n;

  sgn_ram_2p #(
      .DEPTH (CMD_DEPTH),
      .WIDTH (ROW_W),
      .LANE_W(CMD_LANE_W)
  ) u_ram (
      .i_clk  (i_clk),
      .i_re   (ra_read),
      .i_raddr(ROW_AW'(i_ra_slot)),
      .o_rdata(ram_rdata),
      .i_we   (row_write),
      .i_waddr(ram_waddr),
      .i_wdata(ram_wdata),
      .i_wmask(ram_wmask)
  );

  assign o_cfg = ram_rdata.cfg;
  assign o_arm = ram_rdata.arm;
  assign o_upd = ram_rdata.upd;
  assign o_ofs = ram_rdata.ofs;

  // GENERATION GROUP
  // A whole 64-bit lane for nine bits would add a register-file column, so
  // the group stays in the wrapper's flops and is read with the row. Its
  // read enable is formed from the pulse apart from the row's, gated by the
  // slot range instead of the reset, so that synthesis cannot merge the two.
  // The row's enable drives the read pins of 120 macros in the whole block,
  // and the hold multiplexers of the group behind that net missed the clock
  // before placement.
  logic gen_read;

  assign gen_read = i_ra_start && (int'(i_ra_slot) < CH_PER_ENGINE);

  sgn_ram_2p #(
      .DEPTH (CH_PER_ENGINE),
      .WIDTH (GEN_W),
      .LANE_W(GEN_W)
  ) u_gen_ram (
      .i_clk  (i_clk),
      .i_re   (gen_read),
      .i_raddr(ROW_AW'(i_ra_slot)),
      .o_rdata(o_gen),
      .i_we   (gen_write),
      .i_waddr(ram_waddr),
      .i_wdata(i_cram_gen),
      .i_wmask(1'b1)
  );

  // WRITTEN FLAGS
  // RAM contents are unknown after reset, so every entry has a written flag.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_gen_valid <= '0;
      o_cfg_valid <= '0;
      o_arm_valid <= '0;
    end else begin
      o_gen_valid <= o_gen_valid | i_cram_we.gen_we;
      o_cfg_valid <= o_cfg_valid | i_cram_we.cfg_we;
      o_arm_valid <= o_arm_valid | i_cram_we.arm_we;
    end
  end

  // A write to the update or offset group is noted per channel until the
  // channel's next read-ahead, so two writes between read-aheads still count
  // although their seq toggles cancel. A generation write forgets earlier
  // writes, so only updates written after an assign, arm or stop survive the
  // reinitialization, whenever the read-ahead falls.
  logic [CH_PER_ENGINE-1:0] upd_written_r;
  logic [CH_PER_ENGINE-1:0] ofs_written_r;
  logic [CH_PER_ENGINE-1:0] forget;

  always_comb begin
    for (int slot = 0; slot < CH_PER_ENGINE; slot++) begin
      forget[slot] = i_cram_we.gen_we[slot] || (i_ra_start && (int'(i_ra_slot) == slot));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      upd_written_r <= '0;
      ofs_written_r <= '0;
      o_upd_new     <= 1'b0;
      o_ofs_new     <= 1'b0;
    end else begin
      for (int slot = 0; slot < CH_PER_ENGINE; slot++) begin
        if (i_cram_we.upd_we[slot]) begin
          upd_written_r[slot] <= 1'b1;
        end else if (forget[slot]) begin
          upd_written_r[slot] <= 1'b0;
        end
        if (i_cram_we.ofs_we[slot]) begin
          ofs_written_r[slot] <= 1'b1;
        end else if (forget[slot]) begin
          ofs_written_r[slot] <= 1'b0;
        end
      end
      if (i_ra_start) begin
        o_upd_new <= upd_written_r[i_ra_slot];
        o_ofs_new <= ofs_written_r[i_ra_slot];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic one_write;
  assign one_write = $onehot0(i_cram_we);

  property p_no_write_at_read;
    @(posedge i_clk) disable iff (!i_rst_n) i_ra_start |-> i_cram_we == '0;
  endproperty
  property p_one_write;
    @(posedge i_clk) disable iff (!i_rst_n) one_write;
  endproperty
  property p_read_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_ra_start |-> int'(i_ra_slot) < CH_PER_ENGINE;
  endproperty
  a_no_write_at_read :
  assert property (p_no_write_at_read)
  else $error("sgn_corr_cram command RAM write in a read-ahead cycle");
  a_one_write :
  assert property (p_one_write)
  else $error("sgn_corr_cram more than one command RAM write");
  a_read_slot :
  assert property (p_read_slot);
`endif

endmodule
