// Narrow search requests built from the requeue templates and the channels' snooped codes.
module sgn_rec_job
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TEMPLATES
    input logic      i_tmpl_we,
    input logic      i_tmpl_idx,
    input rec_tmpl_t i_tmpl,

    // CONFIGURATION SNOOP
    input logic                 i_snoop_cfg,
    input logic      [CH_W-1:0] i_snoop_ch,
    // Spacings and the secondary code bits have no use in a search.
    /* verilator lint_off UNUSEDSIGNAL */
    input chan_cfg_t            i_snoop_chan_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    output band_e [NUM_CHANNELS-1:0]            o_band,
    output logic  [NUM_CHANNELS-1:0][SEC_W-1:0] o_sec_len_m1,

    // CODE FETCH
    // The code of i_rd_ch is read when no snoop writes in the same cycle, and
    // it stays at the RAM output from the cycle after o_rd_ack until the
    // next read.
    input  logic            i_rd,
    input  logic [CH_W-1:0] i_rd_ch,
    output logic            o_rd_ack,

    // REQUEST
    input  logic        [ TAG_W-1:0] i_tag,
    input  logic                     i_tmpl_sel,
    input  logic                     i_warm,
    input  logic signed [RATE_W-1:0] i_center,
    input  logic        [  CH_W-1:0] i_req_ch,
    output acq_req_t                 o_req
);

  // CODE STORE
  // The fields of an ASSIGN that a search needs, one word per channel. 60 x
  // 129 bits is above the flop limit, so the store is a one-port RAM.
  typedef struct packed {
    code_src_e src;
    logic boc;
    logic [LEN_W-1:0] len_m1;
    logic [CODE_AW-1:0] mem_base;
    lfsr_cfg_t lfsr1;
    lfsr_cfg_t lfsr2;
  } code_word_t;

  localparam int CODE_WORD_W = $bits(code_word_t);

  code_word_t code_wdata;
  code_word_t code_rdata;
  logic snoop_ok;
  logic code_en;
  logic [CH_W-1:0] code_addr;

  assign snoop_ok  = i_snoop_cfg && (int'(i_snoop_ch) < NUM_CHANNELS);
  assign o_rd_ack  = i_rd && !snoop_ok;
  assign code_en   = snoop_ok || i_rd;
  assign code_addr = snoop_ok ? i_snoop_ch : i_rd_ch;

  always_comb begin
    code_wdata.src = i_snoop_chan_cfg.src;
    code_wdata.boc = i_snoop_chan_cfg.boc;
    code_wdata.len_m1 = i_snoop_chan_cfg.len_m1;
    code_wdata.mem_base = i_snoop_chan_cfg.mem_base;
    code_wdata.lfsr1 = i_snoop_chan_cfg.lfsr1;
    code_wdata.lfsr2 = i_snoop_chan_cfg.lfsr2;
  end

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(CODE_WORD_W)
  ) u_code (
      .i_clk  (i_clk),
      .i_en   (code_en),
      .i_we   (snoop_ok),
      .i_addr (code_addr),
      .i_wdata(code_wdata),
      .o_rdata(code_rdata)
  );

  // BAND AND SECONDARY LENGTH
  band_e [NUM_CHANNELS-1:0] band_r;
  logic [NUM_CHANNELS-1:0][SEC_W-1:0] sec_len_m1_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      band_r <= {NUM_CHANNELS{BAND_L1}};
      sec_len_m1_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (snoop_ok && (int'(i_snoop_ch) == c)) begin
          band_r[c] <= i_snoop_chan_cfg.band;
          sec_len_m1_r[c] <= i_snoop_chan_cfg.sec_len_m1;
        end
      end
    end
  end

  assign o_band = band_r;
  assign o_sec_len_m1 = sec_len_m1_r;

  // TEMPLATES
  rec_tmpl_t [NUM_TEMPLATES-1:0] tmpl_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tmpl_r <= '0;
    end else if (i_tmpl_we) begin
      tmpl_r[i_tmpl_idx] <= i_tmpl;
    end
  end

  // REQUEST
  // Every lag is searched, nothing is reused, and the arm starts the channel
  // at epoch 0 with secondary index 0.
  rec_tmpl_t tmpl;

  assign tmpl = tmpl_r[i_tmpl_sel];

  always_comb begin
    o_req = '0;
    o_req.ch = i_req_ch;
    o_req.tag = i_tag;
    o_req.job.id = tmpl.id;
    o_req.job.narrow = 1'b1;
    o_req.job.reuse = 1'b0;
    o_req.job.size_16k = tmpl.size_16k;
    o_req.job.k = tmpl.k;
    o_req.job.nbins = i_warm ? tmpl.nbins_warm : tmpl.nbins;
    o_req.job.center = i_center;
    o_req.job.step = tmpl.step;
    o_req.job.win_start = '0;
    o_req.job.win_len = '0;
    o_req.job.excl = tmpl.excl;
    o_req.job.prod_shift = tmpl.prod_shift;
    o_req.job.pwr_shift = tmpl.pwr_shift;
    o_req.job.th_noise = tmpl.th_noise;
    o_req.job.th_second = tmpl.th_second;
    o_req.job.arm_en = 1'b1;
    o_req.job.ch = i_req_ch;
    o_req.job.tag = i_tag;
    o_req.job.epoch = '0;
    o_req.job.sec_idx = '0;
    o_req.job.code_rate0 = tmpl.code_rate0;
    o_req.job.period0 = tmpl.period0;
    o_req.job.per_aid = tmpl.per_aid;
    o_req.job.code.src = code_rdata.src;
    o_req.job.code.boc = code_rdata.boc;
    o_req.job.code.len_m1 = code_rdata.len_m1;
    o_req.job.code.mem_base = code_rdata.mem_base;
    o_req.job.code.lfsr1 = code_rdata.lfsr1;
    o_req.job.code.lfsr2 = code_rdata.lfsr2;
    o_req.job.code.rate = tmpl.code_rate;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd |-> int'(i_rd_ch) < NUM_CHANNELS)
  else $error("sgn_rec_job code read for a channel out of range");
`endif

endmodule
