// Host job queue and narrow request map of the acquisition engine.
module sgn_acq_queue
  import sgn_pkg::*;
  import sgn_acq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // TIME BASE
    input logic [STAMP_W-1:0] i_stamp,
    input logic               i_wrap,   // the cycle counter passed a multiple of 2^31

    // HOST PUSH
    input  logic            i_push,
    input  acq_job_t        i_push_job,
    output logic            o_full_pulse,
    output logic     [31:0] o_push_drop,

    // NARROW REQUESTS
    input logic                         i_req_valid,
    input acq_req_t                     i_req,
    input logic                         i_clear_valid,
    input logic      [        CH_W-1:0] i_clear_ch,
    input chan_gen_t [NUM_CHANNELS-1:0] i_ch_state,

    // TAKE
    output logic                   o_avail,      // a job can be taken in this cycle
    output logic                   o_waiting,    // a request or a queued job waits
    input  logic                   i_take,
    output logic                   o_job_valid,  // the taken job, in the cycle after i_take
    output logic                   o_job_drop,   // or the taken request was stale
    output acq_job_t               o_job,
    output logic     [STAMP_W-1:0] o_job_stamp,
    output logic     [ WRAP_W-1:0] o_job_wraps,

    // STATUS
    output logic [$clog2(JOB_Q_DEPTH+1)-1:0] o_queued,
    output logic [         NUM_CHANNELS-1:0] o_req_map
);

  // SIZES
  localparam int Q_AW = $clog2(JOB_Q_DEPTH);
  localparam int Q_CW = $clog2(JOB_Q_DEPTH + 1);
  localparam int K_MAX_SMALL = CAP_DEPTH / (2 ** FFT_LOG2_SMALL);
  localparam int K_MAX_LARGE = CAP_DEPTH / FFT_N_MAX;
  localparam int TABLE_LANE_W = 64;
  localparam logic [31:0] DROP_MAX = '1;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    acq_job_t job;
  } table_entry_t;

  localparam int TABLE_W = $bits(table_entry_t);
  localparam int TABLE_LANES = (TABLE_W + TABLE_LANE_W - 1) / TABLE_LANE_W;

  // HELPERS
  function automatic logic [TAG_W-1:0] chan_tag(input chan_gen_t [NUM_CHANNELS-1:0] gen,
                                                input logic [CH_W-1:0] ch);
    chan_tag = '0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (int'(ch) == c) begin
        chan_tag = gen[c].tag;
      end
    end
  endfunction

  function automatic logic [CH_W-1:0] lowest_channel(input logic [NUM_CHANNELS-1:0] map);
    lowest_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (map[c]) begin
        lowest_channel = CH_W'(c);
      end
    end
  endfunction

  // K to 1..65,536/N and the bin count to 1..64.
  function automatic acq_job_t clamp_job(input acq_job_t job);
    logic [K_W-1:0] k_max;
    clamp_job = job;
    k_max = job.size_16k ? K_W'(K_MAX_LARGE) : K_W'(K_MAX_SMALL);
    if (job.k == '0) begin
      clamp_job.k = K_W'(1);
    end else if (job.k > k_max) begin
      clamp_job.k = k_max;
    end
    if (job.nbins == '0) begin
      clamp_job.nbins = NBINS_W'(1);
    end else if (int'(job.nbins) > NBINS_MAX) begin
      clamp_job.nbins = NBINS_W'(NBINS_MAX);
    end
  endfunction

  function automatic logic [WRAP_W-1:0] wrap_step(input logic [WRAP_W-1:0] wraps, input logic pass);
    wrap_step = (pass && (wraps != '1)) ? wraps + 1'b1 : wraps;
  endfunction

  // HOST QUEUE
  acq_job_t q_job_r[JOB_Q_DEPTH];
  logic [STAMP_W-1:0] q_stamp_r[JOB_Q_DEPTH];
  logic [WRAP_W-1:0] q_wraps_r[JOB_Q_DEPTH];
  logic [Q_AW-1:0] wr_ptr_r;
  logic [Q_AW-1:0] rd_ptr_r;
  logic [Q_CW-1:0] count_r;
  logic [31:0] drop_r;
  logic full_r;
  acq_job_t push_entry;
  logic q_full;
  logic push_ok;
  logic push_refused;
  logic take_q;

  always_comb begin
    push_entry = clamp_job(i_push_job);
    push_entry.narrow = 1'b0;
    push_entry.tag = chan_tag(i_ch_state, i_push_job.ch);
  end

  assign q_full = (int'(count_r) == JOB_Q_DEPTH);
  assign push_ok = i_push && !q_full;
  assign push_refused = i_push && q_full;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      count_r  <= '0;
      drop_r   <= '0;
      full_r   <= 1'b0;
    end else begin
      if (push_ok) begin
        wr_ptr_r <= wr_ptr_r + 1'b1;
      end
      if (take_q) begin
        rd_ptr_r <= rd_ptr_r + 1'b1;
      end
      count_r <= count_r + Q_CW'(push_ok) - Q_CW'(take_q);
      if (push_refused && (drop_r != DROP_MAX)) begin
        drop_r <= drop_r + 1'b1;
      end
      full_r <= push_refused;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_ok) begin
      q_job_r[wr_ptr_r]   <= push_entry;
      q_stamp_r[wr_ptr_r] <= i_stamp;
    end
  end

  // The wrap counts of every entry step together, and a push restarts its own.
  always_ff @(posedge i_clk) begin
    for (int e = 0; e < JOB_Q_DEPTH; e++) begin
      if (push_ok && (int'(wr_ptr_r) == e)) begin
        q_wraps_r[e] <= '0;
      end else begin
        q_wraps_r[e] <= wrap_step(q_wraps_r[e], i_wrap);
      end
    end
  end

  // REQUEST MAP
  logic [NUM_CHANNELS-1:0] map_r;
  logic [NUM_CHANNELS-1:0] map_nxt;
  logic [NUM_CHANNELS-1:0] after_r;  // channels above the one taken last
  logic [NUM_CHANNELS-1:0] map_after;
  logic [WRAP_W-1:0] req_wraps_r[NUM_CHANNELS];
  logic req_ok;
  logic map_any;
  logic [CH_W-1:0] pick_ch;
  logic pick_blocked;
  logic take_req;

  assign req_ok = i_req_valid && (int'(i_req.ch) < NUM_CHANNELS);
  assign map_any = (map_r != '0);

  // Round robin
  // Two priority encoders run side by side, one on the channels above the
  // last taken and one on the whole map, so no search loop is needed.
  assign map_after = map_r & after_r;
  assign pick_ch = (map_after != '0) ? lowest_channel(map_after) : lowest_channel(map_r);

  // A request written or cleared in this cycle for the picked channel holds
  // the take back by one cycle. The table is not read and written at one
  // address in the same cycle, and a clear wins over the take.
  assign pick_blocked = (i_req_valid && (i_req.ch == pick_ch)) ||
      (i_clear_valid && (i_clear_ch == pick_ch));

  always_comb begin
    map_nxt = map_r;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (req_ok && (int'(i_req.ch) == c)) begin
        map_nxt[c] = 1'b1;
      end
      if (take_req && (int'(pick_ch) == c)) begin
        map_nxt[c] = 1'b0;
      end
      if (i_clear_valid && (int'(i_clear_ch) == c)) begin
        map_nxt[c] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      map_r   <= '0;
      after_r <= '1;
    end else begin
      map_r <= map_nxt;
      if (take_req) begin
        for (int c = 0; c < NUM_CHANNELS; c++) begin
          after_r[c] <= c > int'(pick_ch);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (req_ok && (int'(i_req.ch) == c)) begin
        req_wraps_r[c] <= '0;
      end else begin
        req_wraps_r[c] <= wrap_step(req_wraps_r[c], i_wrap);
      end
    end
  end

  // REQUEST TABLE
  table_entry_t table_wdata;
  table_entry_t table_rdata;

  always_comb begin
    table_wdata.stamp = i_stamp;
    table_wdata.job = clamp_job(i_req.job);
    table_wdata.job.narrow = 1'b1;
    table_wdata.job.ch = i_req.ch;
    table_wdata.job.tag = i_req.tag;
  end

  sgn_ram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (TABLE_W),
      .LANE_W(TABLE_LANE_W)
  ) u_table (
      .i_clk  (i_clk),
      .i_re   (take_req),
      .i_raddr(pick_ch),
      .o_rdata(table_rdata),
      .i_we   (req_ok),
      .i_waddr(i_req.ch),
      .i_wdata(table_wdata),
      .i_wmask({TABLE_LANES{1'b1}})
  );

  // TAKE
  // When both sources wait they take turns, and the turn passes to the host
  // queue after every request taken, a stale one included. On the requests'
  // turn the queue also waits out a cycle in which the request is held back.
  logic q_any;
  logic req_turn;
  logic host_turn_r;
  logic take_req_r;
  logic take_q_r;
  logic [CH_W-1:0] take_ch_r;
  logic [WRAP_W-1:0] take_wraps_r;
  acq_job_t q_out_r;
  logic [STAMP_W-1:0] q_stamp_out_r;
  logic stale;

  assign q_any = (count_r != '0);
  assign req_turn = map_any && (!q_any || !host_turn_r);
  assign o_avail = req_turn ? !pick_blocked : q_any;
  assign take_req = i_take && req_turn && !pick_blocked;
  assign take_q = i_take && !req_turn && q_any;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      host_turn_r <= 1'b0;
      take_req_r  <= 1'b0;
      take_q_r    <= 1'b0;
    end else begin
      if (take_req) begin
        host_turn_r <= 1'b1;
      end else if (take_q) begin
        host_turn_r <= 1'b0;
      end
      take_req_r <= take_req;
      take_q_r   <= take_q;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take_req) begin
      take_ch_r    <= pick_ch;
      take_wraps_r <= wrap_step(req_wraps_r[pick_ch], i_wrap);
    end else if (take_q) begin
      take_wraps_r <= wrap_step(q_wraps_r[rd_ptr_r], i_wrap);
    end
    if (take_q) begin
      q_out_r       <= q_job_r[rd_ptr_r];
      q_stamp_out_r <= q_stamp_r[rd_ptr_r];
    end
  end

  // A request is checked against its channel's tag as it leaves the table.
  assign stale = table_rdata.job.tag != chan_tag(i_ch_state, take_ch_r);

  assign o_job_valid = take_q_r || (take_req_r && !stale);
  assign o_job_drop = take_req_r && stale;
  assign o_job = take_req_r ? table_rdata.job : q_out_r;
  assign o_job_stamp = take_req_r ? table_rdata.stamp : q_stamp_out_r;
  assign o_job_wraps = take_wraps_r;

  // OUTPUTS
  assign o_waiting = map_any || q_any;
  assign o_full_pulse = full_r;
  assign o_push_drop = drop_r;
  assign o_queued = count_r;
  assign o_req_map = map_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Order checks kept apart from the encoders: the channel taken last, the
  // source taken last, and whether a set bit lies closer after the last
  // channel than the one picked.
  logic [CH_W-1:0] check_last_ch_r;
  logic check_last_req_r;
  logic check_closer;

  function automatic int ring_distance(input int ch, input int last);
    return (ch - last - 1 + NUM_CHANNELS) % NUM_CHANNELS;
  endfunction

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_last_ch_r  <= CH_W'(NUM_CHANNELS - 1);
      check_last_req_r <= 1'b0;
    end else begin
      if (take_req) begin
        check_last_ch_r <= pick_ch;
      end
      if (take_req || take_q) begin
        check_last_req_r <= take_req;
      end
    end
  end

  always_comb begin
    int pick_distance;
    pick_distance = ring_distance(int'(pick_ch), int'(check_last_ch_r));
    check_closer  = 1'b0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (map_r[c] && (ring_distance(c, int'(check_last_ch_r)) < pick_distance)) begin
        check_closer = 1'b1;
      end
    end
  end

  a_take_avail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |-> o_avail)
  else $error("sgn_acq_queue take with nothing to take");

  a_take_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take |=> o_job_valid || o_job_drop)
  else $error("sgn_acq_queue take without a job or a drop");

  a_result_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_job_valid || o_job_drop |-> $past(
      i_take
  ))
  else $error("sgn_acq_queue job presented without a take");

  a_take_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_req && take_q))
  else $error("sgn_acq_queue request and queue taken together");

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(count_r) <= JOB_Q_DEPTH)
  else $error("sgn_acq_queue count out of range");

  a_pointers :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (wr_ptr_r - rd_ptr_r) == Q_AW'(count_r))
  else $error("sgn_acq_queue pointers and count disagree");

  a_req_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> req_ok)
  else $error("sgn_acq_queue narrow request for a channel out of range");

  a_take_clears :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_req |=> !map_r[take_ch_r])
  else $error("sgn_acq_queue taken request left in the map");

  a_pick_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_req |-> map_r[pick_ch])
  else $error("sgn_acq_queue request taken for a channel not in the map");

  a_round_robin_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_req |-> !check_closer)
  else $error("sgn_acq_queue request taken ahead of one closer after the last channel");

  a_round_robin_no_repeat :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_req && ((map_r & ~(NUM_CHANNELS'(1) << check_last_ch_r)) != '0) |->
      pick_ch != check_last_ch_r)
  else $error("sgn_acq_queue same channel taken twice while another waits");

  a_alternate_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_req && q_any |-> !check_last_req_r)
  else $error("sgn_acq_queue two requests in a row while host jobs wait");

  a_alternate_host :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) take_q && map_any |-> check_last_req_r)
  else $error("sgn_acq_queue two host jobs in a row while requests wait");
`endif

endmodule
