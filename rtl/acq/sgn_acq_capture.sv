// Capture ring of resampled samples with its unbroken count and capture number.
module sgn_acq_capture
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_enable,
    input  logic                     i_valid,
    input  acq_smp_t                 i_smp,
    input  logic     [    IDX_W-1:0] i_idx,
    input  logic     [         31:0] i_phase,
    input  logic                     i_restart,
    input  logic                     i_time_lost,
    input  logic                     i_freeze,
    input  logic                     i_release,
    output logic                     o_frozen,
    output logic     [CAP_CNT_W-1:0] o_unbroken,
    output logic     [CAP_NUM_W-1:0] o_cap_num,
    output logic     [   CAP_AW-1:0] o_wptr,
    output logic     [    IDX_W-1:0] o_newest_idx,
    output logic     [         31:0] o_newest_phase,
    input  logic                     i_rd_en,
    input  logic     [   CAP_AW-1:0] i_rd_addr,
    output acq_smp_t                 o_rd_smp
);

  // SIZES
  localparam int LANES = 4;
  localparam int LANE_W = $clog2(LANES);
  localparam int WORD_W = LANES * ACQ_SMP_W * 2;
  localparam int WORD_DEPTH = CAP_DEPTH / LANES;
  localparam int WORD_AW = CAP_AW - LANE_W;

  localparam logic [CAP_CNT_W-1:0] UNBROKEN_MAX = CAP_CNT_W'(CAP_DEPTH);
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  // RING STATE
  logic recording;
  logic write;
  logic restart;
  logic release_take;
  logic lost_held;
  logic frozen_r;
  logic [CAP_CNT_W-1:0] unbroken_r;
  logic [CAP_CNT_W-1:0] unbroken_base;
  logic [CAP_NUM_W-1:0] cap_num_r;
  logic [CAP_AW-1:0] wptr_r;

  // A freeze takes effect in its own cycle, so a sample or restart in that
  // cycle is dropped and the frozen data end with the sample before.
  assign recording = i_enable && !frozen_r && !i_freeze;
  assign write = i_valid && recording;
  assign restart = i_restart && recording;
  assign release_take = i_release && frozen_r;

  // A time-lost gap still clears the count while frozen, and in the freeze
  // cycle as well, because the frozen samples no longer have a known time.
  assign lost_held = i_time_lost && (frozen_r || i_freeze);
  assign unbroken_base = (restart || release_take || lost_held) ? '0 : unbroken_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frozen_r   <= 1'b0;
      unbroken_r <= '0;
      cap_num_r  <= '0;
      wptr_r     <= '0;
    end else begin
      if (i_freeze) begin
        frozen_r <= 1'b1;
      end else if (i_release) begin
        frozen_r <= 1'b0;
      end

      if (!i_enable) begin
        unbroken_r <= '0;
      end else if (write && (unbroken_base != UNBROKEN_MAX)) begin
        unbroken_r <= unbroken_base + 1'b1;
      end else begin
        unbroken_r <= unbroken_base;
      end

      if (restart || release_take) begin
        cap_num_r <= cap_num_r + 1'b1;
      end

      if (write) begin
        wptr_r <= wptr_r + 1'b1;
      end
    end
  end

  // NEWEST TAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_newest_idx   <= '0;
      o_newest_phase <= '0;
    end else if (write) begin
      o_newest_idx   <= i_idx;
      o_newest_phase <= i_phase;
    end
  end

  assign o_frozen   = frozen_r;
  assign o_unbroken = unbroken_r;
  assign o_cap_num  = cap_num_r;
  assign o_wptr     = wptr_r;

  // PARTIAL WORD
  // Samples collect in a word register and the RAM is written once the last
  // lane is in, so no sample needs a read of its word. The lanes at and above
  // the write pointer stay in the RAM with the oldest samples of the ring,
  // and a read of the partial word takes the newer lanes from here instead.
  logic [WORD_AW-1:0] write_word;
  logic [LANE_W-1:0] write_lane;
  acq_smp_t [LANES-1:0] partial_r;
  acq_smp_t [LANES-1:0] full_word;
  logic store;

  assign write_word = wptr_r[CAP_AW-1:LANE_W];
  assign write_lane = wptr_r[LANE_W-1:0];
  assign store = write && (write_lane == LAST_LANE);

  always_comb begin
    full_word = partial_r;
    full_word[LAST_LANE] = i_smp;
  end

  // Only lanes below the write pointer are ever read from here, and each is
  // written before the pointer passes it, so the register needs no reset.
  always_ff @(posedge i_clk) begin
    if (write) begin
      partial_r[write_lane] <= i_smp;
    end
  end

  // RING RAM
  // Writes happen only while recording and reads only while frozen, so the
  // one port never sees both.
  logic ram_en;
  logic [WORD_AW-1:0] ram_addr;
  logic [WORD_W-1:0] ram_rdata;

  assign ram_en   = store || i_rd_en;
  assign ram_addr = store ? write_word : i_rd_addr[CAP_AW-1:LANE_W];

  sgn_ram_sp #(
      .DEPTH(WORD_DEPTH),
      .WIDTH(WORD_W)
  ) u_ring (
      .i_clk  (i_clk),
      .i_en   (ram_en),
      .i_we   (store),
      .i_addr (ram_addr),
      .i_wdata(full_word),
      .o_rdata(ram_rdata)
  );

  // READ PORT
  logic [LANE_W-1:0] read_lane_r;
  logic read_partial_r;
  acq_smp_t [LANES-1:0] read_word;
  logic read_valid_r;

  assign read_word = ram_rdata;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= 1'b0;
    end else begin
      read_valid_r <= i_rd_en;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_en) begin
      read_lane_r <= i_rd_addr[LANE_W-1:0];
      read_partial_r <= (i_rd_addr[CAP_AW-1:LANE_W] == write_word) &&
          (i_rd_addr[LANE_W-1:0] < write_lane);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_valid_r) begin
      o_rd_smp <= read_partial_r ? partial_r[read_lane_r] : read_word[read_lane_r];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_en |-> frozen_r)
  else $error("sgn_acq_capture ring read while recording");

  a_freeze_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_freeze && i_release))
  else $error("sgn_acq_capture freeze and release in one cycle");

  a_release_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_release |-> frozen_r)
  else $error("sgn_acq_capture release while recording");

  a_restart_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_valid && i_restart))
  else $error("sgn_acq_capture sample and restart in one cycle");

  a_lost_clears_frozen :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      frozen_r && i_time_lost |=> unbroken_r == '0)
  else $error("sgn_acq_capture time-lost while frozen kept the unbroken count");

  a_unbroken_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) unbroken_r <= UNBROKEN_MAX)
  else $error("sgn_acq_capture unbroken count above the ring size");

  a_disabled_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_enable |=> unbroken_r == '0)
  else $error("sgn_acq_capture unbroken count kept while disabled");

  a_frozen_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frozen_r && !i_release |=> $stable(
      wptr_r
  ) && $stable(
      cap_num_r
  ) && $stable(
      partial_r
  ))
  else $error("sgn_acq_capture ring moved while frozen");
`endif

endmodule
