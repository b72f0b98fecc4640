// Request maps of the recovery sequencer: one 60-bit map per kind, round-robin pick and take.
module sgn_rec_req
  import sgn_pkg::*;
  import sgn_rec_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // CLEAR AND RAISE
    input logic                 i_clear,      // host ASSIGN, ARM or STOP
    input logic     [ CH_W-1:0] i_clear_ch,
    input logic                 i_act_set,    // from an action or a stall loss
    input rec_req_t             i_act_req,
    input logic                 i_start_set,  // LOCK with start
    input logic     [ CH_W-1:0] i_start_ch,
    input logic     [TAG_W-1:0] i_start_tag,
    input logic                 i_again_set,  // requeue raised again by a result
    input logic     [ CH_W-1:0] i_again_ch,
    input logic     [TAG_W-1:0] i_again_tag,

    // TAKE
    input logic i_idle,  // the sequencer can take a request in this cycle
    output logic o_take,
    output rec_req_t o_take_req,
    output logic [NUM_CHANNELS-1:0] o_req_map  // waiting requeues, drops left out
);

  function automatic logic [CH_W-1:0] lowest_channel(input logic [NUM_CHANNELS-1:0] map);
    lowest_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (map[c]) begin
        lowest_channel = CH_W'(c);
      end
    end
  endfunction

  // MAPS
  // A host clear comes first in a cycle, then the take, then new requests,
  // so an action raised with a clear waits with its old tag and is dropped
  // as stale when taken. A new request replaces a waiting one of its kind.
  logic clear_ok;
  logic act_ok;
  logic start_ok;
  logic again_ok;
  logic [NUM_KINDS-1:0][NUM_CHANNELS-1:0] map_r;
  logic [NUM_KINDS-1:0][NUM_CHANNELS-1:0] map_nxt;
  rec_kind_e pick_kind_r;
  logic [CH_W-1:0] pick_ch_r;

  assign clear_ok = i_clear && (int'(i_clear_ch) < NUM_CHANNELS);
  assign act_ok   = i_act_set && (int'(i_act_req.ch) < NUM_CHANNELS);
  assign start_ok = i_start_set && (int'(i_start_ch) < NUM_CHANNELS);
  assign again_ok = i_again_set && (int'(i_again_ch) < NUM_CHANNELS);

  always_comb begin
    map_nxt = map_r;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (clear_ok && (int'(i_clear_ch) == c)) begin
        for (int k = 0; k < NUM_KINDS; k++) begin
          map_nxt[k][c] = 1'b0;
        end
      end
      if (o_take && (int'(pick_ch_r) == c)) begin
        map_nxt[pick_kind_r][c] = 1'b0;
      end
      if (again_ok && (int'(i_again_ch) == c)) begin
        map_nxt[KIND_REQUEUE][c] = 1'b1;
      end
      if (start_ok && (int'(i_start_ch) == c)) begin
        map_nxt[KIND_PARTNER][c] = 1'b1;
      end
      if (act_ok && (int'(i_act_req.ch) == c)) begin
        map_nxt[i_act_req.kind][c] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r <= '0;
    end else begin
      map_r <= map_nxt;
    end
  end

  // REQUEST DATA
  // Valid only under the map bits, so never reset.
  logic [NUM_KINDS-1:0][NUM_CHANNELS-1:0][TAG_W-1:0] tag_r;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] index_epoch_r;
  logic [NUM_CHANNELS-1:0][SEC_W-1:0] index_sec_r;
  logic [NUM_CHANNELS-1:0][EPOCH_W-1:0] recenter_epoch_r;
  logic [NUM_CHANNELS-1:0] recenter_retard_r;
  logic [NUM_CHANNELS-1:0] requeue_drop_r;

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (again_ok && (int'(i_again_ch) == c)) begin
        tag_r[KIND_REQUEUE][c] <= i_again_tag;
        requeue_drop_r[c] <= 1'b0;
      end
      if (start_ok && (int'(i_start_ch) == c)) begin
        tag_r[KIND_PARTNER][c] <= i_start_tag;
      end
      if (act_ok && (int'(i_act_req.ch) == c)) begin
        tag_r[i_act_req.kind][c] <= i_act_req.tag;
        case (i_act_req.kind)
          KIND_INDEX: begin
            index_epoch_r[c] <= i_act_req.epoch;
            index_sec_r[c]   <= i_act_req.sec_idx;
          end
          KIND_RECENTER: begin
            recenter_epoch_r[c]  <= i_act_req.epoch;
            recenter_retard_r[c] <= i_act_req.retard;
          end
          KIND_REQUEUE: requeue_drop_r[c] <= i_act_req.no_path;
          default: ;
        endcase
      end
    end
  end

  assign o_req_map = map_r[KIND_REQUEUE] & ~requeue_drop_r;

  // PICK
  // Per kind, the lowest waiting channel above the one taken last, else the
  // lowest waiting one, and the first kind with any. The pick is registered
  // and checked again against the maps when it is taken.
  logic [NUM_KINDS-1:0][NUM_CHANNELS-1:0] after_r;  // channels above the one taken last
  logic [NUM_KINDS-1:0][NUM_CHANNELS-1:0] map_after;
  logic [NUM_KINDS-1:0][CH_W-1:0] kind_ch;
  logic pick_any;
  rec_kind_e pick_kind;
  logic pick_valid_r;

  always_comb begin
    pick_any  = 1'b0;
    pick_kind = KIND_INDEX;
    for (int k = NUM_KINDS - 1; k >= 0; k--) begin
      map_after[k] = map_r[k] & after_r[k];
      kind_ch[k]   = (map_after[k] != '0) ? lowest_channel(map_after[k]) : lowest_channel(map_r[k]);
      if (map_r[k] != '0) begin
        pick_any  = 1'b1;
        pick_kind = rec_kind_e'(k);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_kind_r <= KIND_INDEX;
      pick_ch_r <= '0;
      after_r <= '1;
    end else begin
      pick_valid_r <= pick_any;
      pick_kind_r  <= pick_kind;
      pick_ch_r    <= kind_ch[pick_kind];
      if (o_take) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          after_r[pick_kind_r][c] <= c > int'(pick_ch_r);
        end
      end
    end
  end

  // TAKE
  // A clear or a new request of the picked kind and channel in this cycle
  // holds the take back by one cycle, so the data taken are the newest.
  logic pick_live;
  logic pick_blocked;

  always_comb begin
    pick_live = map_r[pick_kind_r][pick_ch_r];
    pick_blocked = (clear_ok && (i_clear_ch == pick_ch_r)) ||
        (act_ok && (i_act_req.kind == pick_kind_r) && (i_act_req.ch == pick_ch_r)) ||
        (start_ok && (pick_kind_r == KIND_PARTNER) && (i_start_ch == pick_ch_r)) ||
        (again_ok && (pick_kind_r == KIND_REQUEUE) && (i_again_ch == pick_ch_r));
  end

  assign o_take = i_idle && pick_valid_r && pick_live && !pick_blocked;

  always_comb begin
    o_take_req = '0;
    o_take_req.kind = pick_kind_r;
    o_take_req.ch = pick_ch_r;
    o_take_req.tag = tag_r[pick_kind_r][pick_ch_r];
    case (pick_kind_r)
      KIND_INDEX: begin
        o_take_req.epoch   = index_epoch_r[pick_ch_r];
        o_take_req.sec_idx = index_sec_r[pick_ch_r];
      end
      KIND_RECENTER: begin
        o_take_req.epoch  = recenter_epoch_r[pick_ch_r];
        o_take_req.retard = recenter_retard_r[pick_ch_r];
      end
      KIND_REQUEUE: o_take_req.no_path = requeue_drop_r[pick_ch_r];
      default: ;
    endcase
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_take_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take |-> map_r[o_take_req.kind][o_take_req.ch] && (int'(o_take_req.ch) < NUM_CHANNELS))
  else $error("sgn_rec_req took a request that does not wait");

  a_take_cleared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_take && !(act_ok && (i_act_req.ch == o_take_req.ch)) &&
      !(again_ok && (i_again_ch == o_take_req.ch)) && !(start_ok && (i_start_ch == o_take_req.ch))
      |=> !map_r[$past(
      o_take_req.kind
  )][$past(
      o_take_req.ch
  )])
  else $error("sgn_rec_req taken request still waits");

  a_clear_all :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      clear_ok && !(act_ok && (i_act_req.ch == i_clear_ch)) &&
      !(again_ok && (i_again_ch == i_clear_ch)) && !(start_ok && (i_start_ch == i_clear_ch))
      |=> (map_r[KIND_INDEX][$past(
      i_clear_ch
  )] || map_r[KIND_RECENTER][$past(
      i_clear_ch
  )] || map_r[KIND_REQUEUE][$past(
      i_clear_ch
  )] || map_r[KIND_PARTNER][$past(
      i_clear_ch
  )]) == 1'b0)
  else $error("sgn_rec_req host clear left a request");

`endif

endmodule
