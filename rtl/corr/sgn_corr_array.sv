// Ten correlator engines in lock step with their shared code RAM.
module sgn_corr_array
  import sgn_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_ra_start,
    input  logic      [     SLOT_W-1:0] i_ra_slot,
    input  blk_desc_t                   i_ra_desc,
    input  logic                        i_smp_valid,
    input  logic      [     SLOT_W-1:0] i_smp_slot,
    input  logic      [      OFF_W-1:0] i_smp_off,
    input  cond_smp_t                   i_smp,
    input  logic                        i_cram_valid,
    input  cram_sel_e                   i_cram_sel,
    input  logic      [      ENG_W-1:0] i_cram_eng,
    input  logic      [     SLOT_W-1:0] i_cram_slot,
    input  chan_cfg_t                   i_cram_cfg,
    input  chan_arm_t                   i_cram_arm,
    input  rate_upd_t                   i_cram_upd,
    input  code_ofs_t                   i_cram_ofs,
    input  chan_gen_t                   i_cram_gen,
    input  logic                        i_code_we,
    input  logic      [    CODE_AW-1:0] i_code_addr,
    input  logic      [    CODE_DW-1:0] i_code_wdata,
    output logic                        o_code_wready,
    input  logic                        i_acq_rd,
    input  logic      [    CODE_AW-1:0] i_acq_addr,
    output logic                        o_acq_ready,
    output logic                        o_acq_valid,
    output logic      [    CODE_DW-1:0] o_acq_data,
    output logic      [NUM_ENGINES-1:0] o_dump_valid,
    output dump_t     [NUM_ENGINES-1:0] o_dump,
    input  logic      [NUM_ENGINES-1:0] i_dump_pop,
    output logic      [NUM_ENGINES-1:0] o_lost_valid,
    output dump_t     [NUM_ENGINES-1:0] o_lost,
    output logic      [NUM_ENGINES-1:0] o_snap_valid,
    output snap_t     [NUM_ENGINES-1:0] o_snap
);

  // FAN-OUT STAGE
  // The slot bus and the command RAM writes reach the engines one cycle late,
  // through the same register, so the arbiter's rule of no write in the
  // read-ahead cycle still holds at the engines. Every engine and the code RAM
  // schedule work from the delayed read-ahead pulse.
  logic ra_start_r;
  logic [SLOT_W-1:0] ra_slot_r;
  blk_desc_t ra_desc_r;
  logic smp_valid_r;
  logic [SLOT_W-1:0] smp_slot_r;
  logic [OFF_W-1:0] smp_off_r;
  cond_smp_t smp_r;

  cram_we_t [NUM_ENGINES-1:0] cram_we_r;
  cram_we_t [NUM_ENGINES-1:0] cram_we_nxt;
  chan_cfg_t cram_cfg_r;
  chan_arm_t cram_arm_r;
  rate_upd_t cram_upd_r;
  code_ofs_t cram_ofs_r;
  chan_gen_t cram_gen_r;

  // Write decode
  always_comb begin
    cram_we_nxt = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int s = 0; s < CH_PER_ENGINE; s++) begin
        if (i_cram_valid && (int'(i_cram_eng) == e) && (int'(i_cram_slot) == s)) begin
          cram_we_nxt[e].cfg_we[s] = (i_cram_sel == CRAM_CFG);
          cram_we_nxt[e].arm_we[s] = (i_cram_sel == CRAM_ARM);
          cram_we_nxt[e].upd_we[s] = (i_cram_sel == CRAM_UPD);
          cram_we_nxt[e].ofs_we[s] = (i_cram_sel == CRAM_OFS);
          cram_we_nxt[e].gen_we[s] = (i_cram_sel == CRAM_GEN);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ra_start_r  <= 1'b0;
      smp_valid_r <= 1'b0;
      cram_we_r   <= '0;
    end else begin
      ra_start_r  <= i_ra_start;
      smp_valid_r <= i_smp_valid;
      cram_we_r   <= cram_we_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ra_slot_r  <= i_ra_slot;
    ra_desc_r  <= i_ra_desc;
    smp_slot_r <= i_smp_slot;
    smp_off_r  <= i_smp_off;
    smp_r      <= i_smp;
  end

  // Write data is only loaded with a write, to avoid toggling the fan-out.
  always_ff @(posedge i_clk) begin
    if (i_cram_valid) begin
      cram_cfg_r <= i_cram_cfg;
      cram_arm_r <= i_cram_arm;
      cram_upd_r <= i_cram_upd;
      cram_ofs_r <= i_cram_ofs;
      cram_gen_r <= i_cram_gen;
    end
  end

  // CODE RAM
  logic [NUM_ENGINES-1:0][1:0][CODE_AW-1:0] code_addr;
  logic [CODE_DW-1:0] code_rdata;

  sgn_code_ram u_code_ram (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_ra_start   (ra_start_r),
      .i_rd_addr    (code_addr),
      .o_rd_data    (code_rdata),
      .i_code_we    (i_code_we),
      .i_code_addr  (i_code_addr),
      .i_code_wdata (i_code_wdata),
      .o_code_wready(o_code_wready),
      .i_acq_rd     (i_acq_rd),
      .i_acq_addr   (i_acq_addr),
      .o_acq_ready  (o_acq_ready),
      .o_acq_valid  (o_acq_valid),
      .o_acq_data   (o_acq_data)
  );

  // ENGINES
  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_engine
    sgn_corr_engine u_engine (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_eng_id    (ENG_W'(e)),
        .i_ra_start  (ra_start_r),
        .i_ra_slot   (ra_slot_r),
        .i_ra_desc   (ra_desc_r),
        .i_smp_valid (smp_valid_r),
        .i_smp_slot  (smp_slot_r),
        .i_smp_off   (smp_off_r),
        .i_smp       (smp_r),
        .i_cram_we   (cram_we_r[e]),
        .i_cram_cfg  (cram_cfg_r),
        .i_cram_arm  (cram_arm_r),
        .i_cram_upd  (cram_upd_r),
        .i_cram_ofs  (cram_ofs_r),
        .i_cram_gen  (cram_gen_r),
        .o_code_addr (code_addr[e]),
        .i_code_rdata(code_rdata),
        .o_dump_valid(o_dump_valid[e]),
        .o_dump      (o_dump[e]),
        .i_dump_pop  (i_dump_pop[e]),
        .o_lost_valid(o_lost_valid[e]),
        .o_lost      (o_lost[e]),
        .o_snap_valid(o_snap_valid[e]),
        .o_snap      (o_snap[e])
    );
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cram_valid |->
      (i_cram_sel != CRAM_NONE) && (int'(i_cram_eng) < NUM_ENGINES) &&
      (int'(i_cram_slot) < CH_PER_ENGINE))
  else $error("sgn_corr_array command write to no group or to a missing channel");

  a_no_write_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_cram_valid |-> !i_ra_start)
  else $error("sgn_corr_array command write in the read-ahead cycle");

  a_one_write_enable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(cram_we_r))
  else $error("sgn_corr_array more than one command RAM write enable");

  a_engine_write_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ra_start_r |-> (cram_we_r == '0))
  else $error("sgn_corr_array engine command RAM written in its read cycle");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_dump_pop & ~o_dump_valid) == '0)
  else $error("sgn_corr_array dump popped from an empty engine FIFO");
`endif

endmodule
