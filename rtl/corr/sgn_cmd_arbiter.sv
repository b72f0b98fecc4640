// Single writer of the engine command RAMs and keeper of the channel tags.
module sgn_cmd_arbiter
  import sgn_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_host_valid,
    input  host_cmd_t                    i_host_cmd,
    output logic                         o_host_ready,
    input  logic                         i_seq_valid,
    input  seq_cmd_t                     i_seq_cmd,
    output logic                         o_seq_ready,
    input  logic                         i_tlp_valid,
    input  tlp_cmd_t                     i_tlp_cmd,
    output logic                         o_tlp_ready,
    input  logic                         i_ra_start,
    output logic                         o_cram_valid,
    output cram_sel_e                    o_cram_sel,
    output logic      [       ENG_W-1:0] o_cram_eng,
    output logic      [      SLOT_W-1:0] o_cram_slot,
    output chan_cfg_t                    o_cram_cfg,
    output chan_arm_t                    o_cram_arm,
    output rate_upd_t                    o_cram_upd,
    output code_ofs_t                    o_cram_ofs,
    output chan_gen_t                    o_cram_gen,
    output chan_gen_t [NUM_CHANNELS-1:0] o_ch_state,
    output logic                         o_discard_pulse
);

  // CHANNEL MAP
  function automatic logic [ENG_W-1:0] chan_engine(input logic [CH_W-1:0] ch);
    chan_engine = '0;
    for (int e = 1; e < NUM_ENGINES; e++) begin
      if (int'(ch) >= CH_PER_ENGINE * e) begin
        chan_engine = ENG_W'(e);
      end
    end
  endfunction

  function automatic logic [SLOT_W-1:0] chan_slot(input logic [CH_W-1:0] ch);
    chan_slot = ch[SLOT_W-1:0];
    for (int e = 1; e < NUM_ENGINES; e++) begin
      if (int'(ch) >= CH_PER_ENGINE * e) begin
        chan_slot = SLOT_W'(ch - CH_W'(CH_PER_ENGINE * e));
      end
    end
  endfunction

  function automatic logic [TAG_W-1:0] chan_tag(input chan_gen_t [NUM_CHANNELS-1:0] gen,
                                                input logic [CH_W-1:0] ch);
    chan_tag = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_tag = gen[c].tag;
      end
    end
  endfunction

  function automatic logic chan_bit(input logic [NUM_CHANNELS-1:0] bits, input logic [CH_W-1:0] ch);
    chan_bit = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_bit = bits[c];
      end
    end
  endfunction

  // STATE
  chan_gen_t [NUM_CHANNELS-1:0] gen_r;
  chan_gen_t [NUM_CHANNELS-1:0] gen_nxt;
  logic [NUM_CHANNELS-1:0] upd_seq_r;
  logic [NUM_CHANNELS-1:0] upd_seq_nxt;
  logic [NUM_CHANNELS-1:0] ofs_seq_r;
  logic [NUM_CHANNELS-1:0] ofs_seq_nxt;

  // Pending command, one or two writes
  logic cmd_valid_r;
  logic cmd_valid_nxt;
  logic cmd_second_r;  // first write done
  logic cmd_second_nxt;
  cram_sel_e cmd_sel_first_r;
  cram_sel_e cmd_sel_first_nxt;
  cram_sel_e cmd_sel_second_r;  // CRAM_NONE for a one-write command
  cram_sel_e cmd_sel_second_nxt;
  logic [ENG_W-1:0] cmd_eng_r;
  logic [ENG_W-1:0] cmd_eng_nxt;
  logic [SLOT_W-1:0] cmd_slot_r;
  logic [SLOT_W-1:0] cmd_slot_nxt;
  chan_cfg_t cfg_r;
  chan_cfg_t cfg_nxt;
  chan_arm_t arm_r;
  chan_arm_t arm_nxt;
  rate_upd_t upd_r;
  rate_upd_t upd_nxt;
  code_ofs_t ofs_r;
  code_ofs_t ofs_nxt;
  chan_gen_t gen_data_r;
  chan_gen_t gen_data_nxt;

  logic active_r;  // low in reset and in the cycle after, so no port takes a command then

  logic discard_r;
  logic discard_nxt;

  // SOURCE CHECKS
  // Each source looks up its channel's tag on its own, so the stale checks and
  // the new tag do not wait for the priority decision.
  logic [TAG_W-1:0] host_tag;
  logic [TAG_W-1:0] seq_tag;
  logic [TAG_W-1:0] tlp_tag;
  logic host_ch_ok;
  logic host_op_ok;
  logic host_writes;
  logic seq_ch_ok;
  logic seq_op_ok;
  logic seq_stale;
  logic seq_writes;
  logic tlp_ch_ok;
  logic tlp_stale;
  logic tlp_writes;

  always_comb begin
    host_tag = chan_tag(gen_r, i_host_cmd.ch);
    seq_tag = chan_tag(gen_r, i_seq_cmd.ch);
    tlp_tag = chan_tag(gen_r, i_tlp_cmd.ch);

    host_ch_ok = int'(i_host_cmd.ch) < NUM_CHANNELS;
    host_op_ok = i_host_cmd.op inside {CMD_ASSIGN, CMD_ARM, CMD_RATE, CMD_OFFSET, CMD_STOP};
    host_writes = host_ch_ok && host_op_ok;

    seq_ch_ok = int'(i_seq_cmd.ch) < NUM_CHANNELS;
    seq_op_ok = i_seq_cmd.op inside {CMD_ARM, CMD_OFFSET, CMD_STOP};
    seq_stale = seq_ch_ok && (seq_tag != i_seq_cmd.tag);
    seq_writes = seq_ch_ok && seq_op_ok && !seq_stale;

    tlp_ch_ok = int'(i_tlp_cmd.ch) < NUM_CHANNELS;
    tlp_stale = tlp_ch_ok && (tlp_tag != i_tlp_cmd.tag);
    tlp_writes = tlp_ch_ok && !tlp_stale;
  end

  // ISSUE AND ACCEPT
  logic cmd_issue;
  logic cmd_done;
  logic can_load;
  logic host_take;
  logic seq_take;
  logic tlp_take;
  logic load;

  // The write of the read-ahead cycle slips by one cycle, so the engine read
  // wins; the command holds its data meanwhile.
  assign cmd_issue = cmd_valid_r && !i_ra_start;
  assign cmd_done = cmd_issue && (cmd_second_r || (cmd_sel_second_r == CRAM_NONE));
  assign can_load = !cmd_valid_r || cmd_done;

  assign o_host_ready = active_r && (!host_writes || can_load);
  assign o_seq_ready = active_r && !i_host_valid && (!seq_writes || can_load);
  assign o_tlp_ready = active_r && !i_host_valid && !i_seq_valid && (!tlp_writes || can_load);

  assign host_take = i_host_valid && o_host_ready;
  assign seq_take = i_seq_valid && o_seq_ready;
  assign tlp_take = i_tlp_valid && o_tlp_ready;

  assign load = (host_take && host_writes) || (seq_take && seq_writes) || (tlp_take && tlp_writes);
  assign discard_nxt = (seq_take && seq_stale) || (tlp_take && tlp_stale);

  // PICKED SOURCE
  // The source is picked by priority alone. Whenever the register can take a
  // command the picked source is the one accepted, so the wide data registers
  // load on can_load and stay off the stale-check path.
  cmd_op_e pick_op;
  logic [CH_W-1:0] pick_ch;
  logic [TAG_W-1:0] pick_tag;
  chan_gen_t new_gen;

  always_comb begin
    if (i_host_valid) begin
      pick_op  = i_host_cmd.op;
      pick_ch  = i_host_cmd.ch;
      pick_tag = host_tag;
    end else if (i_seq_valid) begin
      pick_op  = i_seq_cmd.op;
      pick_ch  = i_seq_cmd.ch;
      pick_tag = seq_tag;
    end else begin
      pick_op  = CMD_RATE;
      pick_ch  = i_tlp_cmd.ch;
      pick_tag = tlp_tag;
    end
    new_gen.tag = pick_tag + 1'b1;
    new_gen.run = (pick_op == CMD_ARM);
  end

  // CHANNEL STATE UPDATE
  always_comb begin
    gen_nxt = gen_r;
    upd_seq_nxt = upd_seq_r;
    ofs_seq_nxt = ofs_seq_r;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (load && (int'(pick_ch) == c)) begin
        if (pick_op inside {CMD_ASSIGN, CMD_ARM, CMD_STOP}) begin
          gen_nxt[c] = new_gen;
        end
        if (pick_op == CMD_RATE) begin
          upd_seq_nxt[c] = !upd_seq_r[c];
        end
        if (pick_op == CMD_OFFSET) begin
          ofs_seq_nxt[c] = !ofs_seq_r[c];
        end
      end
    end
  end

  // COMMAND REGISTER
  always_comb begin
    cmd_valid_nxt = cmd_valid_r;
    cmd_second_nxt = cmd_second_r;
    cmd_sel_first_nxt = cmd_sel_first_r;
    cmd_sel_second_nxt = cmd_sel_second_r;
    cmd_eng_nxt = cmd_eng_r;
    cmd_slot_nxt = cmd_slot_r;
    cfg_nxt = cfg_r;
    arm_nxt = arm_r;
    upd_nxt = upd_r;
    ofs_nxt = ofs_r;
    gen_data_nxt = gen_data_r;

    if (cmd_done) begin
      cmd_valid_nxt = 1'b0;
    end else if (cmd_issue) begin
      cmd_second_nxt = 1'b1;
    end

    if (load) begin
      cmd_valid_nxt  = 1'b1;
      cmd_second_nxt = 1'b0;
    end

    if (can_load) begin
      cmd_eng_nxt = chan_engine(pick_ch);
      cmd_slot_nxt = chan_slot(pick_ch);
      cmd_sel_second_nxt = CRAM_NONE;
      case (pick_op)
        CMD_ASSIGN: begin
          cmd_sel_first_nxt  = CRAM_GEN;
          cmd_sel_second_nxt = CRAM_CFG;
        end
        CMD_ARM: begin
          cmd_sel_first_nxt  = CRAM_ARM;
          cmd_sel_second_nxt = CRAM_GEN;
        end
        CMD_RATE: cmd_sel_first_nxt = CRAM_UPD;
        CMD_OFFSET: cmd_sel_first_nxt = CRAM_OFS;
        default: cmd_sel_first_nxt = CRAM_GEN;
      endcase

      cfg_nxt = i_host_cmd.cfg;
      arm_nxt = i_host_valid ? i_host_cmd.arm : i_seq_cmd.arm;
      upd_nxt = i_host_valid ? i_host_cmd.upd : i_tlp_cmd.upd;
      upd_nxt.seq = !chan_bit(upd_seq_r, pick_ch);
      ofs_nxt = i_host_valid ? i_host_cmd.ofs : i_seq_cmd.ofs;
      ofs_nxt.seq = !chan_bit(ofs_seq_r, pick_ch);
      gen_data_nxt = new_gen;
    end
  end

  // REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      gen_r <= '0;
      upd_seq_r <= '0;
      ofs_seq_r <= '0;
      cmd_valid_r <= 1'b0;
      cmd_second_r <= 1'b0;
      cmd_sel_first_r <= CRAM_NONE;
      cmd_sel_second_r <= CRAM_NONE;
      cmd_eng_r <= '0;
      cmd_slot_r <= '0;
      discard_r <= 1'b0;
    end else begin
      active_r <= 1'b1;
      gen_r <= gen_nxt;
      upd_seq_r <= upd_seq_nxt;
      ofs_seq_r <= ofs_seq_nxt;
      cmd_valid_r <= cmd_valid_nxt;
      cmd_second_r <= cmd_second_nxt;
      cmd_sel_first_r <= cmd_sel_first_nxt;
      cmd_sel_second_r <= cmd_sel_second_nxt;
      cmd_eng_r <= cmd_eng_nxt;
      cmd_slot_r <= cmd_slot_nxt;
      discard_r <= discard_nxt;
    end
  end

  // Write data is only read under cmd_valid_r.
  always_ff @(posedge i_clk) begin
    cfg_r <= cfg_nxt;
    arm_r <= arm_nxt;
    upd_r <= upd_nxt;
    ofs_r <= ofs_nxt;
    gen_data_r <= gen_data_nxt;
  end

  // OUTPUTS
  assign o_cram_valid = cmd_issue;
  assign o_cram_sel = cmd_second_r ? cmd_sel_second_r : cmd_sel_first_r;
  assign o_cram_eng = cmd_eng_r;
  assign o_cram_slot = cmd_slot_r;
  assign o_cram_cfg = cfg_r;
  assign o_cram_arm = arm_r;
  assign o_cram_upd = upd_r;
  assign o_cram_ofs = ofs_r;
  assign o_cram_gen = gen_data_r;
  assign o_ch_state = gen_r;
  assign o_discard_pulse = discard_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [2:0] takes;
  logic host_waits;
  logic seq_waits;
  logic tlp_waits;
  logic host_held;
  logic seq_held;
  logic tlp_held;
  logic load_tag;
  host_cmd_t host_cmd_prev_r;
  seq_cmd_t seq_cmd_prev_r;
  tlp_cmd_t tlp_cmd_prev_r;
  logic [TAG_W-1:0] tag_next_r;

  // Commands of the cycle before and the tag a load should write, for the
  // hold and tag checks.
  always_ff @(posedge i_clk) begin
    host_cmd_prev_r <= i_host_cmd;
    seq_cmd_prev_r  <= i_seq_cmd;
    tlp_cmd_prev_r  <= i_tlp_cmd;
    tag_next_r      <= chan_tag(gen_r, pick_ch) + 1'b1;
  end

  assign takes = {host_take, seq_take, tlp_take};
  assign host_waits = i_host_valid && !o_host_ready;
  assign seq_waits = i_seq_valid && !o_seq_ready;
  assign tlp_waits = i_tlp_valid && !o_tlp_ready;
  assign host_held = i_host_valid && (i_host_cmd == host_cmd_prev_r);
  assign seq_held = i_seq_valid && (i_seq_cmd == seq_cmd_prev_r);
  assign tlp_held = i_tlp_valid && (i_tlp_cmd == tlp_cmd_prev_r);
  assign load_tag = load && (pick_op inside {CMD_ASSIGN, CMD_ARM, CMD_STOP});

  a_one_accept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(takes))
  else $error("sgn_cmd_arbiter accepted two commands in one cycle");

  a_host_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_host_valid |-> !o_seq_ready && !o_tlp_ready)
  else $error("sgn_cmd_arbiter lower source ready while the host is valid");

  a_seq_before_tlp :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_valid |-> !o_tlp_ready)
  else $error("sgn_cmd_arbiter loop processor ready while the sequencer is valid");

  a_no_write_at_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cram_valid |-> !i_ra_start)
  else $error("sgn_cmd_arbiter write in the engine read cycle");

  a_write_target :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cram_valid |->
      (o_cram_sel != CRAM_NONE) && (int'(o_cram_eng) < NUM_ENGINES) &&
      (int'(o_cram_slot) < CH_PER_ENGINE))
  else $error("sgn_cmd_arbiter write with no group or channel out of range");

  a_no_ready_after_reset :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !active_r |->
      !o_host_ready && !o_seq_ready && !o_tlp_ready)
  else $error("sgn_cmd_arbiter ready in the cycle after reset");

  a_host_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_waits |=> host_held)
  else $error("sgn_cmd_arbiter host command changed while waiting");

  a_seq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) seq_waits |=> seq_held)
  else $error("sgn_cmd_arbiter sequencer command changed while waiting");

  a_tlp_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) tlp_waits |=> tlp_held)
  else $error("sgn_cmd_arbiter loop processor command changed while waiting");

  a_seq_op :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_seq_valid |-> seq_op_ok && seq_ch_ok)
  else $error("sgn_cmd_arbiter sequencer command with a bad opcode or channel");

  a_host_ofs_no_sec :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_host_valid && (i_host_cmd.op == CMD_OFFSET) |-> !i_host_cmd.ofs.sec_set)
  else $error("sgn_cmd_arbiter host offset sets a secondary index");

  a_tlp_ch :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tlp_valid |-> tlp_ch_ok)
  else $error("sgn_cmd_arbiter loop processor command with a bad channel");

  a_tag_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_tag |=> gen_data_r.tag == tag_next_r)
  else $error("sgn_cmd_arbiter tag did not step by one");

  a_second_write_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cmd_issue && !cmd_done |=> cmd_valid_r && cmd_second_r)
  else $error("sgn_cmd_arbiter second write of a command lost");
`endif

endmodule
