// Round-robin collector of engine dumps into the dump queue, with lost-dump events.
module sgn_dump_collect
  import sgn_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic   [ NUM_ENGINES-1:0] i_dump_valid,
    input  dump_t  [ NUM_ENGINES-1:0] i_dump,
    output logic   [ NUM_ENGINES-1:0] o_dump_pop,
    input  logic   [ NUM_ENGINES-1:0] i_lost_valid,
    input  dump_t  [ NUM_ENGINES-1:0] i_lost,
    output logic                      o_dq_valid,
    output dump_t                     o_dq_dump,
    input  logic                      i_dq_pop,
    output logic                      o_event_valid,
    output event_t                    o_event,
    input  logic                      i_event_ready,
    output logic                      o_lost_pulse,
    output logic   [            31:0] o_dump_lost_count,
    output logic                      o_event_drop,
    output logic   [EVENT_DROP_W-1:0] o_event_drop_count
);

  localparam int QUEUE_AW = $clog2(DUMP_Q_DEPTH);
  localparam int BANK_DEPTH = DUMP_Q_DEPTH / 2;
  localparam int BANK_AW = QUEUE_AW - 1;
  localparam int COUNT_W = $clog2(DUMP_Q_DEPTH + 1);
  localparam int DUMP_W = $bits(dump_t);
  localparam int LOST_W = 32;
  localparam int LOST_NUM_W = $clog2(NUM_ENGINES + 1);
  localparam int LOST_Q_DEPTH = 2;
  localparam logic [EVENT_DROP_W-1:0] EVENT_DROP_MAX = '1;

  // ROUND ROBIN
  // Grants the first requester above the last grant, wrapping to the lowest.
  function automatic logic [NUM_ENGINES-1:0] rr_grant(input logic [NUM_ENGINES-1:0] request,
                                                      input logic [NUM_ENGINES-1:0] last);
    logic [NUM_ENGINES-1:0] above;
    logic [NUM_ENGINES-1:0] request_above;
    logic [NUM_ENGINES-1:0] grant_above;
    logic [NUM_ENGINES-1:0] grant_any;
    logic seen;
    logic found_above;
    logic found_any;
    seen = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      above[e] = seen;
      seen = seen | last[e];
    end
    request_above = request & above;
    grant_above = '0;
    grant_any = '0;
    found_above = 1'b0;
    found_any = 1'b0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      grant_above[e] = request_above[e] && !found_above;
      found_above = found_above | request_above[e];
      grant_any[e] = request[e] && !found_any;
      found_any = found_any | request[e];
    end
    rr_grant = found_above ? grant_above : grant_any;
  endfunction

  // Engines flagged in a mask
  function automatic logic [LOST_NUM_W-1:0] engine_count(input logic [NUM_ENGINES-1:0] mask);
    logic [LOST_NUM_W-1:0] count;
    count = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      count += LOST_NUM_W'(mask[e]);
    end
    return count;
  endfunction

  // ENGINE POP
  logic [NUM_ENGINES-1:0] pop_last_r;
  logic [NUM_ENGINES-1:0] pop_grant;
  logic pop_any;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic queue_full;
  dump_t pop_dump;

  assign queue_full = (int'(count_r) == DUMP_Q_DEPTH);
  assign pop_grant = rr_grant(i_dump_valid, pop_last_r);
  assign o_dump_pop = queue_full ? '0 : pop_grant;
  assign pop_any = |o_dump_pop;

  always_comb begin
    pop_dump = '0;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      pop_dump |= i_dump[e] & {DUMP_W{pop_grant[e]}};
    end
  end

  // WRITE STAGE
  // A popped dump is written one cycle later. Writes have priority over the
  // prefetch reads, so a pop never waits for the RAM.
  logic push_valid_r;
  dump_t push_dump_r;
  logic [QUEUE_AW-1:0] wr_ptr_r;
  logic wr_bank;

  assign wr_bank = wr_ptr_r[0];

  // PREFETCH
  logic [QUEUE_AW-1:0] rd_ptr_r;
  logic [COUNT_W-1:0] stored_r;  // written and not yet read
  logic [COUNT_W-1:0] stored_nxt;
  logic rd_bank;
  logic read_en;
  logic read_room;
  logic inflight_r;
  logic inflight_bank_r;
  logic head_valid_r;
  logic head_valid_nxt;
  dump_t head_r;
  dump_t head_nxt;
  logic skid_valid_r;
  logic skid_valid_nxt;
  dump_t skid_r;
  dump_t skid_nxt;
  logic dq_pop;
  logic [1:0] held_after_pop;

  assign rd_bank = rd_ptr_r[0];
  assign dq_pop = i_dq_pop && head_valid_r;
  assign held_after_pop = 2'(head_valid_r) + 2'(skid_valid_r) + 2'(inflight_r) - 2'(dq_pop);
  assign read_room = (held_after_pop < 2'd2);
  assign read_en = (stored_r != '0) && read_room && !(push_valid_r && (wr_bank == rd_bank));

  // RAM BANKS
  // Even entries sit in bank 0 and odd entries in bank 1, so a write and a
  // prefetch read share a cycle whenever they fall in different banks.
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][BANK_AW-1:0] bank_addr;
  dump_t [1:0] bank_rdata;

  for (genvar b = 0; b < 2; b++) begin : g_bank
    assign bank_we[b]   = push_valid_r && (int'(wr_bank) == b);
    assign bank_en[b]   = bank_we[b] || (read_en && (int'(rd_bank) == b));
    assign bank_addr[b] = bank_we[b] ? wr_ptr_r[QUEUE_AW-1:1] : rd_ptr_r[QUEUE_AW-1:1];

    sgn_ram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(DUMP_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_en   (bank_en[b]),
        .i_we   (bank_we[b]),
        .i_addr (bank_addr[b]),
        .i_wdata(push_dump_r),
        .o_rdata(bank_rdata[b])
    );
  end

  // OUTPUT STAGE
  // The read credit keeps the skid empty whenever a read is in flight, so a
  // skid entry moves up with no arrival behind it.
  dump_t arrival;

  assign arrival = bank_rdata[inflight_bank_r];

  always_comb begin
    head_valid_nxt = head_valid_r;
    head_nxt = head_r;
    skid_valid_nxt = skid_valid_r;
    skid_nxt = skid_r;
    if (!head_valid_r || dq_pop) begin
      if (skid_valid_r) begin
        head_valid_nxt = 1'b1;
        head_nxt = skid_r;
        skid_valid_nxt = 1'b0;
      end else begin
        head_valid_nxt = inflight_r;
        head_nxt = arrival;
      end
    end else if (inflight_r) begin
      skid_valid_nxt = 1'b1;
      skid_nxt = arrival;
    end
  end

  assign stored_nxt = stored_r + COUNT_W'(push_valid_r) - COUNT_W'(read_en);
  assign count_nxt  = count_r + COUNT_W'(pop_any) - COUNT_W'(dq_pop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pop_last_r <= NUM_ENGINES'(1) << (NUM_ENGINES - 1);
      count_r <= '0;
      push_valid_r <= 1'b0;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      stored_r <= '0;
      inflight_r <= 1'b0;
      inflight_bank_r <= 1'b0;
      head_valid_r <= 1'b0;
      skid_valid_r <= 1'b0;
    end else begin
      if (pop_any) begin
        pop_last_r <= pop_grant;
      end
      count_r <= count_nxt;
      push_valid_r <= pop_any;
      if (push_valid_r) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (read_en) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      stored_r <= stored_nxt;
      inflight_r <= read_en;
      inflight_bank_r <= rd_bank;
      head_valid_r <= head_valid_nxt;
      skid_valid_r <= skid_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pop_any) begin
      push_dump_r <= pop_dump;
    end
    head_r <= head_nxt;
    skid_r <= skid_nxt;
  end

  assign o_dq_valid = head_valid_r;
  assign o_dq_dump  = head_r;

  // LOST COUNT
  logic [LOST_NUM_W-1:0] lost_num;
  logic [LOST_W:0] lost_sum;
  logic [LOST_W-1:0] lost_count_r;
  logic lost_pulse_r;

  assign lost_num = engine_count(i_lost_valid);

  assign lost_sum = {1'b0, lost_count_r} + (LOST_W + 1)'(lost_num);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_count_r <= '0;
      lost_pulse_r <= 1'b0;
    end else begin
      lost_count_r <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
      lost_pulse_r <= |i_lost_valid;
    end
  end

  assign o_lost_pulse = lost_pulse_r;
  assign o_dump_lost_count = lost_count_r;

  // LOST EVENTS
  // Each engine's losses wait in their own two-entry queue, and one queue head
  // a cycle moves into the output register, round robin. A loss that finds
  // its queue full raises no event and is counted.
  typedef struct packed {
    logic [CH_W-1:0]  ch;
    logic [TAG_W-1:0] tag;
    logic [IDX_W-1:0] idx;
  } lost_event_t;

  lost_event_t [NUM_ENGINES-1:0] lost_in;
  lost_event_t [NUM_ENGINES-1:0] lost_head;
  logic [NUM_ENGINES-1:0] lost_empty;
  logic [NUM_ENGINES-1:0] lost_full;
  logic [NUM_ENGINES-1:0] lost_push;
  logic [NUM_ENGINES-1:0] lost_overflow;
  logic [NUM_ENGINES-1:0] event_last_r;
  logic [NUM_ENGINES-1:0] event_grant;
  logic event_load;
  logic event_valid_r;
  event_t event_r;
  event_t event_nxt;

  assign lost_push = i_lost_valid & ~lost_full;
  assign lost_overflow = i_lost_valid & lost_full;

  for (genvar e = 0; e < NUM_ENGINES; e++) begin : g_lost_q
    assign lost_in[e] = '{ch: i_lost[e].ch, tag: i_lost[e].tag, idx: i_lost[e].idx};

    sgn_fifo #(
        .DEPTH(LOST_Q_DEPTH),
        .WIDTH($bits(lost_event_t))
    ) u_lost_q (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (lost_push[e]),
        .i_data (lost_in[e]),
        .i_pop  (event_grant[e]),
        .o_data (lost_head[e]),
        .o_empty(lost_empty[e]),
        .o_full (lost_full[e]),
        // verilator lint_off PINCONNECTEMPTY
        // The fill level is not needed, only the flags.
        .o_count()
        // verilator lint_on PINCONNECTEMPTY
    );
  end

  assign event_load  = !event_valid_r || i_event_ready;
  assign event_grant = event_load ? rr_grant(~lost_empty, event_last_r) : '0;

  // The count already holds every loss up to the one at the head.
  always_comb begin
    event_nxt = '0;
    event_nxt.code = EV_DUMP_LOST;
    event_nxt.ch_valid = 1'b1;
    event_nxt.arg = lost_count_r;
    for (int e = 0; e < NUM_ENGINES; e++) begin
      if (event_grant[e]) begin
        event_nxt.ch  = lost_head[e].ch;
        event_nxt.tag = lost_head[e].tag;
        event_nxt.idx = lost_head[e].idx;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_last_r  <= NUM_ENGINES'(1) << (NUM_ENGINES - 1);
      event_valid_r <= 1'b0;
    end else begin
      if (event_grant != '0) begin
        event_last_r <= event_grant;
      end
      if (event_load) begin
        event_valid_r <= (event_grant != '0);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (event_load) begin
      event_r <= event_nxt;
    end
  end

  assign o_event_valid = event_valid_r;
  assign o_event = event_r;

  // EVENT DROP COUNT
  logic [LOST_NUM_W-1:0] overflow_num;
  logic [EVENT_DROP_W:0] drop_sum;
  logic [EVENT_DROP_W-1:0] event_drop_r;
  logic event_drop_pulse_r;

  assign overflow_num = engine_count(lost_overflow);

  assign drop_sum = {1'b0, event_drop_r} + (EVENT_DROP_W + 1)'(overflow_num);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_drop_r <= '0;
      event_drop_pulse_r <= 1'b0;
    end else begin
      event_drop_r <= drop_sum[EVENT_DROP_W] ? EVENT_DROP_MAX : drop_sum[EVENT_DROP_W-1:0];
      event_drop_pulse_r <= |lost_overflow;
    end
  end

  assign o_event_drop = event_drop_pulse_r;
  assign o_event_drop_count = event_drop_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_pop_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_dump_pop))
  else $error("sgn_dump_collect popped two engines in one cycle");

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_dump_pop & ~i_dump_valid) == '0)
  else $error("sgn_dump_collect popped an empty engine FIFO");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= DUMP_Q_DEPTH)
  else $error("sgn_dump_collect queue count above its depth");

  a_no_pop_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_full |-> !pop_any)
  else $error("sgn_dump_collect popped an engine into a full queue");

  a_stored_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stored_r <= count_r)
  else $error("sgn_dump_collect more entries in RAM than in the queue");

  a_bank_conflict :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) read_en && push_valid_r |->
      wr_bank != rd_bank)
  else $error("sgn_dump_collect read and write of one bank in one cycle");

  a_skid_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) inflight_r |-> !skid_valid_r)
  else $error("sgn_dump_collect read data arrived with the skid full");

  a_skid_behind_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skid_valid_r |-> head_valid_r)
  else $error("sgn_dump_collect skid entry with no head");

  a_dq_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_dq_pop |-> o_dq_valid)
  else $error("sgn_dump_collect dump queue popped while empty");

  a_dq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dq_valid && !i_dq_pop |=>
      o_dq_valid && $stable(
      o_dq_dump
  ))
  else $error("sgn_dump_collect dump queue head changed before its pop");

  a_event_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_event_valid && !i_event_ready |=>
      o_event_valid && $stable(
      o_event
  ))
  else $error("sgn_dump_collect event changed before it was taken");

  a_event_grant_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(event_grant))
  else $error("sgn_dump_collect two lost events granted in one cycle");

  a_event_grant_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (event_grant & lost_empty) == '0)
  else $error("sgn_dump_collect lost-event queue popped while empty");

  a_event_load_any :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) event_load && (lost_empty != '1) |->
      event_grant != '0)
  else $error("sgn_dump_collect lost event waiting while the output was free");

  a_lost_push_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lost_push & lost_full) == '0)
  else $error("sgn_dump_collect lost event pushed into a full queue");

  a_lost_queued_or_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lost_valid & ~lost_push & ~lost_overflow) == '0)
  else $error("sgn_dump_collect loss neither queued nor counted");

  a_event_drop_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (lost_overflow != '0) |=> o_event_drop)
  else $error("sgn_dump_collect event drop without its pulse");

  a_lost_count_monotonic :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> lost_count_r >= $past(lost_count_r))
  else $error("sgn_dump_collect lost count went down");
`endif

endmodule
