// AXI4 write-only memory with random backpressure and error injection.
module sgn_tb_axi_mem
  import sgn_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [ 3:0] i_awid,
    input  logic [39:0] i_awaddr,
    input  logic [ 7:0] i_awlen,
    input  logic [ 2:0] i_awsize,
    input  logic [ 1:0] i_awburst,
    input  logic [ 3:0] i_awcache,
    input  logic [ 2:0] i_awprot,
    input  logic        i_awvalid,
    output logic        o_awready,
    input  logic [63:0] i_wdata,
    input  logic [ 7:0] i_wstrb,
    input  logic        i_wlast,
    input  logic        i_wvalid,
    output logic        o_wready,
    output logic [ 3:0] o_bid,
    output logic [ 1:0] o_bresp,
    output logic        o_bvalid,
    input  logic        i_bready
);

  typedef struct {
    logic [39:0] addr;
    int          beats;
    int          number;
    logic [3:0]  id;
  } burst_t;

  typedef struct {
    logic [63:0] data;
    logic [7:0]  strb;
  } beat_t;

  typedef struct {
    burst_t     burst;
    beat_t      beats[$];
    logic [1:0] resp;
    longint     due;
  } response_t;

  localparam int REC_UNIT_BEATS_M1 = REC_UNIT_BEATS - 1;

  // CONTROLS
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned b_delay_max = 0;
  logic [1:0] error_by_burst[int];  // response forced on a burst number
  logic [39:0] ring_base = '0;
  longint unsigned ring_bytes = 0;  // address window check, 0 for none

  // STATE AND STATISTICS
  logic [63:0] mem[longint unsigned];  // by 8-byte word address
  longint unsigned committed_at[longint unsigned];  // cycle of the OKAY handshake, by word
  int bursts_accepted = 0;
  int bursts_committed = 0;
  int bursts_failed = 0;
  logic [39:0] failed_addr[$];  // bursts answered with an error, in order
  int outstanding = 0;
  int max_outstanding = 0;
  int protocol_errors = 0;
  longint cycle = 0;
  burst_t aw_queue[$];
  beat_t w_current[$];
  beat_t w_bursts[$][$];
  response_t b_queue[$];
  bit aw_ready = 0;
  bit w_ready = 0;
  bit b_valid = 0;
  bit rst_n_q = 0;

  function automatic void protocol_error(string what);
    protocol_errors++;
    $error("axi mem: %s", what);
  endfunction

  function automatic void check_address(burst_t burst, logic [7:0] len, logic [2:0] size,
                                        logic [1:0] kind, logic [3:0] cache, logic [2:0] prot);
    if (len != 8'(REC_UNIT_BEATS_M1)) protocol_error($sformatf("awlen %0d", len));
    if (size != 3'd3) protocol_error($sformatf("awsize %0d", size));
    if (kind != 2'b01) protocol_error($sformatf("awburst %0d", kind));
    if (cache != 4'b0011) protocol_error($sformatf("awcache %b", cache));
    if (prot != 3'b000) protocol_error($sformatf("awprot %b", prot));
    if (burst.id != 4'd0) protocol_error($sformatf("awid %0d", burst.id));
    if (burst.addr[4:0] != 5'd0)
      protocol_error($sformatf("awaddr %h not 32-byte aligned", burst.addr));
    if (ring_bytes != 0 &&
        (burst.addr < ring_base || longint'(burst.addr) + 32 > longint'(ring_base) + ring_bytes))
      protocol_error($sformatf("awaddr %h outside the ring", burst.addr));
  endfunction

  // Read back one committed 8-byte word; written is 0 for memory never committed.
  function automatic logic [63:0] peek(input logic [39:0] addr, output bit written);
    longint unsigned word_addr;
    word_addr = longint'(addr) >> 3;
    written   = mem.exists(word_addr);
    return written ? mem[word_addr] : 64'hDEAD_DEAD_DEAD_DEAD;
  endfunction

  // Cycle at which a word was last committed; written is 0 if never.
  function automatic longint unsigned commit_cycle(input logic [39:0] addr, output bit written);
    longint unsigned word_addr;
    word_addr = longint'(addr) >> 3;
    written   = committed_at.exists(word_addr);
    return written ? committed_at[word_addr] : 0;
  endfunction

  // Forget a consumed region so a later stale read cannot pass as new data.
  function automatic void forget(input logic [39:0] addr, input int bytes);
    longint unsigned word_addr;
    for (int b = 0; b < bytes; b += 8) begin
      word_addr = (longint'(addr) + b) >> 3;
      if (mem.exists(word_addr)) mem.delete(word_addr);
      if (committed_at.exists(word_addr)) committed_at.delete(word_addr);
    end
  endfunction

  always @(posedge i_clk) begin
    cycle++;
    if (!i_rst_n) begin
      // The interconnect port is reset with the block, so bursts in flight
      // at the reset are dropped without a response.
      if (rst_n_q) begin
        aw_queue.delete();
        w_current.delete();
        w_bursts.delete();
        b_queue.delete();
        outstanding = 0;
      end
      aw_ready = 0;
      w_ready  = 0;
      b_valid  = 0;
    end else begin
      // HANDSHAKES OF THE CYCLE JUST ENDED
      if (aw_ready && i_awvalid) begin
        burst_t burst;
        burst.addr = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.number = bursts_accepted++;
        burst.id = i_awid;
        check_address(burst, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot);
        aw_queue.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
        if (outstanding > AXI_MAX_OUTSTANDING) protocol_error("more than four bursts outstanding");
      end
      if (w_ready && i_wvalid) begin
        beat_t beat;
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        w_current.push_back(beat);
        if (i_wstrb != 8'hFF) protocol_error($sformatf("wstrb %h", i_wstrb));
        if (i_wlast) begin
          w_bursts.push_back(w_current);
          w_current.delete();
        end else if (w_current.size() > REC_UNIT_BEATS_M1 + 1) begin
          protocol_error("burst longer than four beats without wlast");
        end
      end
      if (b_valid && i_bready) begin
        response_t done;
        done = b_queue.pop_front();
        if (done.resp == RESP_OKAY) begin
          foreach (done.beats[i]) begin
            longint unsigned word_addr;
            logic [63:0] word;
            word_addr = (longint'(done.burst.addr) >> 3) + i;
            word = mem.exists(word_addr) ? mem[word_addr] : 64'hDEAD_DEAD_DEAD_DEAD;
            for (int byte_index = 0; byte_index < 8; byte_index++)
            if (done.beats[i].strb[byte_index])
              word[byte_index*8+:8] = done.beats[i].data[byte_index*8+:8];
            mem[word_addr] = word;
            committed_at[word_addr] = cycle;
          end
          bursts_committed++;
        end else begin
          bursts_failed++;
          failed_addr.push_back(done.burst.addr);
        end
        outstanding--;
        b_valid = 0;
      end

      // PAIR ADDRESS AND DATA
      while (aw_queue.size() > 0 && w_bursts.size() > 0) begin
        response_t response;
        response.burst = aw_queue.pop_front();
        response.beats = w_bursts.pop_front();
        if (response.beats.size() != response.burst.beats)
          protocol_error($sformatf(
                         "burst %0d has %0d beats for awlen %0d",
                         response.burst.number,
                         response.beats.size(),
                         response.burst.beats - 1
                         ));
        response.resp = error_by_burst.exists(response.burst.number) ?
            error_by_burst[response.burst.number] : RESP_OKAY;
        response.due = cycle + longint'($urandom_range(b_delay_max, 0));
        b_queue.push_back(response);
      end

      // RANDOM READY AND RESPONSE TIMING
      aw_ready = $urandom_range(99, 0) < aw_ready_pct;
      w_ready  = $urandom_range(99, 0) < w_ready_pct;
      if (!b_valid && b_queue.size() > 0 && b_queue[0].due <= cycle) b_valid = 1;
    end
    rst_n_q = i_rst_n;

    o_awready <= aw_ready;
    o_wready <= w_ready;
    o_bvalid <= b_valid;
    o_bresp <= (b_queue.size() > 0) ? b_queue[0].resp : RESP_OKAY;
    o_bid <= (b_queue.size() > 0) ? b_queue[0].burst.id : 4'd0;
  end

  // MASTER RULES
  property p_hold(valid, ready, payload);
    @(posedge i_clk) disable iff (!i_rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(
      i_awvalid, o_awready, {i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot}
  ))
  else $error("axi mem: aw channel changed before awready");
  a_w_hold :
  assert property (p_hold(i_wvalid, o_wready, {i_wdata, i_wstrb, i_wlast}))
  else $error("axi mem: w channel changed before wready");
  // The rule needs a sampled edge in reset before it, so it starts at the
  // second edge. Before that, $past holds no sampled value.
  bit past_valid = 0;
  always @(posedge i_clk) past_valid <= 1'b1;

  a_quiet_in_reset :
  assert property (@(posedge i_clk) past_valid && !i_rst_n && $past(
      !i_rst_n
  ) |-> !i_awvalid && !i_wvalid && !i_bready)
  else $error("axi mem: master valid or bready while i_rst_n is low");

endmodule
