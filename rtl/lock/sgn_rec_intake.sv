// Action intake of the recovery sequencer: lock actions and stall losses into events and requests.
module sgn_rec_intake
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
  import sgn_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // ACTIONS
    input  logic                           i_act_valid,
    input  lock_act_t                      i_act,
    output logic                           o_act_ready,
    input  logic        [NUM_CHANNELS-1:0] i_stall_loss,
    // The tag of each entry is used.
    /* verilator lint_off UNUSEDSIGNAL */
    input  lock_entry_t [NUM_CHANNELS-1:0] i_lock,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [       IDX_W-1:0] i_sample_idx,
    input  logic                           i_slot_free,   // the event slot is free in this cycle

    // ROUTES
    input logic                     i_enable,        // REC_CTRL.ENABLE
    input logic  [NUM_CHANNELS-1:0] i_rec_en,
    input band_e [NUM_CHANNELS-1:0] i_band,
    input logic  [NUM_CHANNELS-1:0] i_partner_valid,

    // OUTCOME
    output logic     o_valid,  // an action or a stall loss is taken, its event raised
    output event_t   o_ev,
    output logic     o_set,    // and its request
    output rec_req_t o_req
);

  function automatic logic [CH_W-1:0] lowest_channel(input logic [NUM_CHANNELS-1:0] map);
    lowest_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (map[c]) begin
        lowest_channel = CH_W'(c);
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

  // STALL LOSSES
  // Each channel of a stall pulse becomes a loss (cause 2) with the tag of
  // its register-array entry. They are taken lowest channel first whenever
  // no action is offered, and their events carry the index when raised.
  logic [NUM_CHANNELS-1:0] stall_map_r;
  logic [NUM_CHANNELS-1:0][TAG_W-1:0] stall_tag_r;
  logic stall_pick_valid_r;
  logic [CH_W-1:0] stall_pick_r;
  logic stall_take;
  logic act_take;

  assign act_take = i_act_valid && i_slot_free;
  assign stall_take = stall_pick_valid_r && chan_bit(
      stall_map_r, stall_pick_r
  ) && i_slot_free && !i_act_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stall_map_r <= '0;
      stall_pick_valid_r <= 1'b0;
      stall_pick_r <= '0;
    end else begin
      for (int c = 0; c < NUM_CHANNELS; c++) begin
        if (i_stall_loss[c]) begin
          stall_map_r[c] <= 1'b1;
        end else if (stall_take && (int'(stall_pick_r) == c)) begin
          stall_map_r[c] <= 1'b0;
        end
      end
      stall_pick_valid_r <= (stall_map_r != '0);
      stall_pick_r <= lowest_channel(stall_map_r);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (i_stall_loss[c]) begin
        stall_tag_r[c] <= i_lock[c].tag;
      end
    end
  end

  // ACTION OR STALL LOSS
  lock_act_e in_kind;
  logic [CH_W-1:0] in_ch;
  logic [TAG_W-1:0] in_tag;
  logic [EPOCH_W-1:0] in_epoch;
  logic [IDX_W-1:0] in_idx;
  logic [15:0] in_arg;

  always_comb begin
    if (act_take) begin
      in_kind  = i_act.kind;
      in_ch    = i_act.ch;
      in_tag   = i_act.tag;
      in_epoch = i_act.epoch;
      in_idx   = i_act.idx;
      in_arg   = i_act.arg;
    end else begin
      in_kind  = ACT_LOSS;
      in_ch    = stall_pick_r;
      in_tag   = stall_tag_r[stall_pick_r];
      in_epoch = '0;
      in_idx   = i_sample_idx;
      in_arg   = LOSS_STALL;
    end
  end

  // REQUEST
  // A loss or false lock requeues an L1/E1 channel, starts an L5/E5a channel
  // from its partner, and otherwise drops the channel. A drop waits in the
  // requeue map marked as having no recovery path.
  logic in_l5;
  logic in_partner;

  always_comb begin
    in_l5 = (i_band[in_ch] == BAND_L5);
    in_partner = chan_bit(i_partner_valid, in_ch);

    o_req = '0;
    o_req.ch = in_ch;
    o_req.tag = in_tag;
    o_req.epoch = in_epoch;
    o_req.sec_idx = SEC_W'(in_arg);
    o_req.retard = (in_arg == DIR_RETARD);
    o_req.no_path = in_l5 && !in_partner;
    case (in_kind)
      ACT_SEC_SET: o_req.kind = KIND_INDEX;
      ACT_SIDE_PEAK: o_req.kind = KIND_RECENTER;
      default: o_req.kind = (in_l5 && in_partner) ? KIND_PARTNER : KIND_REQUEUE;
    endcase
  end

  assign o_valid = act_take || stall_take;
  assign o_set = o_valid && i_enable && chan_bit(i_rec_en, in_ch);
  assign o_act_ready = i_slot_free;

  // EVENT
  always_comb begin
    o_ev = '0;
    o_ev.ch = in_ch;
    o_ev.ch_valid = 1'b1;
    o_ev.tag = in_tag;
    o_ev.idx = in_idx;
    case (in_kind)
      ACT_LOSS: begin
        o_ev.code = EV_LOSS;
        o_ev.arg  = 32'(in_arg);
      end
      ACT_XCORR: begin
        o_ev.code = EV_FALSE_LOCK;
        o_ev.arg  = {16'b0, in_arg[7:0], FALSE_XCORR};
      end
      ACT_SIDE_PEAK: begin
        o_ev.code = EV_FALSE_LOCK;
        o_ev.arg  = {16'b0, in_arg[7:0], FALSE_SIDE_PEAK};
      end
      default: begin
        o_ev.code = EV_SEC_SYNC;
        o_ev.arg  = 32'(in_arg);
      end
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_one_intake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(act_take && stall_take))
  else $error("sgn_rec_intake action and stall loss taken together");

  a_act_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_valid |-> int'(i_act.ch) < NUM_CHANNELS)
  else $error("sgn_rec_intake action for a channel out of range");

  a_side_peak_dir :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_act_valid && (i_act.kind == ACT_SIDE_PEAK) |-> i_act.arg inside {DIR_ADVANCE, DIR_RETARD})
  else $error("sgn_rec_intake side peak with no direction");

  a_stall_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stall_take && !chan_bit(
      i_stall_loss, stall_pick_r
  ) |=> !chan_bit(
      stall_map_r, $past(stall_pick_r)
  ))
  else $error("sgn_rec_intake stall loss taken but still pending");
`endif

endmodule
