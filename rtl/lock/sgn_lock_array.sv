// Register array of the lock monitor, with the stall clear and the peek port.
module sgn_lock_array
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_lock_mon_pkg::*;
(
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_commit,
    input  logic        [        CH_W-1:0]             i_ch,
    input  logic        [       TAG_W-1:0]             i_tag,
    input  entry_upd_t                                 i_upd,
    input  logic                                       i_clean,
    input  peek_word_t                                 i_peek_wdata,
    input  logic                                       i_read,
    // Only the tags and bits 2:0 of the mode array are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_entry_t [NUM_CHANNELS-1:0]             i_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                       i_stall,
    input  logic        [            31:0]             i_stall_limit,
    input  logic signed [NUM_CHANNELS-1:0][RATE_W-1:0] i_rate,
    input  logic                                       i_peek_valid,
    input  logic        [        CH_W-1:0]             i_peek_ch,
    output logic                                       o_peek_ready,
    output logic                                       o_peek_valid,
    output lock_peek_t                                 o_peek,
    output lock_entry_t [NUM_CHANNELS-1:0]             o_lock,
    output logic        [NUM_CHANNELS-1:0]             o_seen,
    output logic        [NUM_CHANNELS-1:0]             o_stall_lost,
    output logic        [NUM_CHANNELS-1:0]             o_stall_loss
);

  localparam int STALL_W = 32;
  localparam int PEEK_LAT = 2;

  // ENTRY AT THE END OF A REPORT
  // The report's changes apply on top of the entry as it then stands, so a
  // stall clear during the report is kept. Bits 2:0 come from the mode array
  // at that time when its tag is the same.
  lock_entry_t [NUM_CHANNELS-1:0] lock_r;
  logic [NUM_CHANNELS-1:0] seen_r;
  lock_entry_t entry;
  logic [TAG_W-1:0] mode_tag;
  logic [LF_CODE-1:0] mode_bits;

  assign mode_tag  = i_mode[i_ch].tag;
  assign mode_bits = i_mode[i_ch].flags[LF_CODE-1:0];

  always_comb begin
    entry = lock_r[i_ch];
    if (i_upd.reinit) begin
      entry = '0;
    end
    entry.tag = i_tag;
    entry.flags[LF_CODE-1:0] = (mode_tag == i_tag) ? mode_bits : '0;
    if (i_upd.hold_end) begin
      entry.flags[LF_CODE] = 1'b1;
    end
    if (i_upd.loss) begin
      entry.flags[LF_CODE] = 1'b0;
      entry.flags[LF_PHASE] = 1'b0;
      entry.cn0_valid = 1'b0;
    end
    if (i_upd.est) begin
      entry.cn0 = i_upd.cn0;
      entry.cn0_valid = !i_upd.lost;
      entry.flags[LF_PHASE] = i_upd.pli;
    end
    if (i_upd.sync) begin
      entry.flags[LF_SYNC] = 1'b1;
    end
    if (i_upd.slip) begin
      entry.flags[LF_SLIP+:SLIP_W] = entry.flags[LF_SLIP+:SLIP_W] + 1'b1;
    end
  end

  // STALL CLEAR
  // Fires once per stall, after LOCK_STALL consecutive stalled cycles, on the
  // entries as the report ending in the same cycle leaves them. Each channel
  // it takes code lock from is lost as from its next report.
  lock_entry_t [NUM_CHANNELS-1:0] lock_nxt;
  logic [NUM_CHANNELS-1:0] stall_map;
  logic [STALL_W-1:0] stall_cnt_r;
  logic stall_fired_r;
  logic stall_fire;
  logic [NUM_CHANNELS-1:0] stall_loss_r;
  logic [NUM_CHANNELS-1:0] stall_lost_r;

  assign stall_fire = (i_stall_limit != '0) && (stall_cnt_r == i_stall_limit) && !stall_fired_r;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      lock_nxt[c] = lock_r[c];
      if (i_commit && (i_ch == CH_W'(c))) begin
        lock_nxt[c] = entry;
      end
      stall_map[c] = lock_nxt[c].flags[LF_CODE];
      if (stall_fire) begin
        lock_nxt[c].cn0_valid = 1'b0;
        lock_nxt[c].flags[LF_CODE] = 1'b0;
        lock_nxt[c].flags[LF_PHASE] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= '0;
      seen_r <= '0;
    end else begin
      lock_r <= lock_nxt;
      if (i_commit) begin
        seen_r[i_ch] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_cnt_r   <= '0;
      stall_fired_r <= 1'b0;
      stall_loss_r  <= '0;
      stall_lost_r  <= '0;
    end else begin
      if (!i_stall) begin
        stall_cnt_r <= '0;
      end else if (stall_cnt_r != '1) begin
        stall_cnt_r <= stall_cnt_r + 1'b1;
      end
      if (!i_stall) begin
        stall_fired_r <= 1'b0;
      end else if (stall_fire) begin
        stall_fired_r <= 1'b1;
      end
      stall_loss_r <= stall_fire ? stall_map : '0;
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (stall_fire && stall_map[c]) begin
          stall_lost_r[c] <= 1'b1;
        end else if (i_read && (i_ch == CH_W'(c))) begin
          stall_lost_r[c] <= 1'b0;
        end
      end
    end
  end

  assign o_lock = lock_r;
  assign o_seen = seen_r;
  assign o_stall_lost = stall_lost_r;
  assign o_stall_loss = stall_loss_r;

  // PEEK
  // The RAM keeps the last report with skip clear under the channel's tag,
  // and a reinitialized channel reads as invalid, with zeros but its rate,
  // until it has one. The data
  // leave PEEK_LAT cycles after the request is taken. Requests wait only in
  // the cycle a report ends.
  logic [NUM_CHANNELS-1:0] clean_r;
  logic peek_take;
  logic peek_read_r;
  logic [CH_W-1:0] peek_ch_r;
  peek_word_t peek_rdata;
  logic peek_valid_r;
  lock_peek_t peek_r;

  assign o_peek_ready = !i_commit;
  assign peek_take = i_peek_valid && !i_commit;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clean_r <= '0;
    end else if (i_commit) begin
      clean_r[i_ch] <= i_clean || (clean_r[i_ch] && !i_upd.reinit);
    end
  end

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH($bits(peek_word_t))
  ) u_peek_ram (
      .i_clk  (i_clk),
      .i_en   ((i_commit && i_clean) || peek_take),
      .i_we   (i_commit),
      .i_addr (i_commit ? i_ch : i_peek_ch),
      .i_wdata(i_peek_wdata),
      .o_rdata(peek_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      peek_read_r  <= 1'b0;
      peek_valid_r <= 1'b0;
    end else begin
      peek_read_r  <= peek_take;
      peek_valid_r <= peek_read_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peek_take) begin
      peek_ch_r <= i_peek_ch;
    end
    if (peek_read_r) begin
      peek_r <= '0;
      peek_r.valid <= clean_r[peek_ch_r];
      peek_r.carr_rate <= i_rate[peek_ch_r];
      if (clean_r[peek_ch_r]) begin
        peek_r.tag <= lock_r[peek_ch_r].tag;
        peek_r.epoch <= peek_rdata.epoch;
        peek_r.idx <= peek_rdata.idx;
        peek_r.sync <= peek_rdata.sync;
        peek_r.phase <= peek_rdata.phase;
        peek_r.period_m1 <= peek_rdata.period_m1;
      end
    end
  end

  assign o_peek_valid = peek_valid_r;
  assign o_peek = peek_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [NUM_CHANNELS-1:0] code_map;

  always_comb begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      code_map[c] = lock_r[c].flags[LF_CODE];
    end
  end

  a_peek_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_peek_valid |-> int'(i_peek_ch) < NUM_CHANNELS)
  else $error("sgn_lock_array peek of channel %0d", i_peek_ch);

  a_peek_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) peek_take |-> ##PEEK_LAT o_peek_valid)
  else $error("sgn_lock_array peek not answered at its latency");

  a_peek_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_peek_valid |-> $past(
      peek_take, PEEK_LAT
  ))
  else $error("sgn_lock_array peek answer without a request");

  a_stall_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_fire |=> !stall_fire)
  else $error("sgn_lock_array stall clear on two cycles in a row");

  a_stall_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_fire |=> o_stall_loss == $past(
      stall_map
  ) && code_map == '0)
  else $error("sgn_lock_array stall losses do not match the code-lock flags");

  a_stall_loss_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_stall_loss != '0 |-> $past(stall_fire))
  else $error("sgn_lock_array stall losses without a stall clear");

  a_entry_tag :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_commit |=> o_lock[$past(
      i_ch
  )].tag == $past(
      i_tag
  ))
  else $error("sgn_lock_array entry not written with its report's tag");
`endif

endmodule
