// Secondary-code phase search of pilot channels.
module sgn_lock_secsync
  import sgn_pkg::*;
  import sgn_lock_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // COMMAND RAM SNOOP
    input logic               i_snoop_cfg,
    input logic               i_snoop_arm,
    input logic [   CH_W-1:0] i_snoop_ch,
    input logic [  SEC_W-1:0] i_snoop_sec_len_m1,
    input logic [SEC_LEN-1:0] i_snoop_sec_code,
    input logic [EPOCH_W-1:0] i_snoop_arm_epoch,
    input logic [  SEC_W-1:0] i_snoop_arm_sec,

    // PILOT REPORT, held from i_start until o_done
    input logic    i_start,
    input sec_in_t i_in,

    // RESULT, held from o_done until the next i_start
    output logic     o_done,
    output sec_res_t o_res
);

  // SIZES
  localparam int S_W = SEC_W + 1;  // S, 1..128
  localparam int REM_IN_W = EPOCH_W + 1;  // arm index plus epochs since the arm
  localparam int REM_STEPS = EPOCH_W;
  localparam int REM_DIV_W = S_W + REM_STEPS - 1;
  localparam int STEP_W = $clog2(REM_STEPS + 1);
  localparam logic [SEC_CNT_W-1:0] COUNT_FULL = SEC_CNT_W'(SEC_LEN);

  typedef struct packed {
    logic [SEC_W-1:0]   len_m1;
    logic [SEC_LEN-1:0] code;
  } code_word_t;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SEC_W-1:0]   sec;
  } arm_word_t;

  // Per-channel search state. The raw signs are kept by replica index: after
  // n consecutive reports, position (u - j) mod S holds y_j for j < n.
  typedef struct packed {
    logic synced;
    logic known;  // u is known, no jump of S epochs or more
    logic [SEC_CNT_W-1:0] count;
    logic [SEC_W-1:0] u;
    logic [SEC_LEN-1:0] signs;
  } state_word_t;

  localparam int CODE_WORD_W = $bits(code_word_t);
  localparam int ARM_WORD_W = $bits(arm_word_t);
  localparam int STATE_WORD_W = $bits(state_word_t);

  typedef enum logic [3:0] {
    ST_IDLE = 4'd0,
    ST_LOAD = 4'd1,
    ST_INDEX = 4'd2,
    ST_REM = 4'd3,
    ST_UPDATE = 4'd4,
    ST_SEARCH = 4'd5,
    ST_RESULT = 4'd6,
    ST_EDGE = 4'd7,
    ST_WRITE = 4'd8
  } state_e;

  // CODE AND ARM RECORDS
  // A snoop write to the channel being read in the same cycle replaces the
  // read, and its data are taken from the snoop port instead. Every RAM
  // enable is held off in reset, when the inputs are not yet defined.
  code_word_t code_wdata;
  code_word_t code_rdata;
  arm_word_t arm_wdata;
  arm_word_t arm_rdata;
  logic code_hit;
  logic arm_hit;
  logic code_re;
  logic code_we;
  logic arm_re;
  logic arm_we;
  logic code_bypass_r;
  logic arm_bypass_r;
  code_word_t code_bypass_word_r;
  arm_word_t arm_bypass_word_r;
  logic [NUM_CHANNELS-1:0] code_written_r;
  logic [NUM_CHANNELS-1:0] arm_written_r;

  assign code_wdata.len_m1 = i_snoop_sec_len_m1;
  assign code_wdata.code = i_snoop_sec_code;
  assign arm_wdata.epoch = i_snoop_arm_epoch;
  assign arm_wdata.sec = i_snoop_arm_sec;
  assign code_hit = i_snoop_cfg && (i_snoop_ch == i_in.ch);
  assign arm_hit = i_snoop_arm && (i_snoop_ch == i_in.ch);
  assign code_re = i_rst_n && i_start && !code_hit;
  assign code_we = i_rst_n && i_snoop_cfg;
  assign arm_re = i_rst_n && i_start && !arm_hit;
  assign arm_we = i_rst_n && i_snoop_arm;

  sgn_ram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (CODE_WORD_W),
      .LANE_W(CODE_WORD_W)
  ) u_code_ram (
      .i_clk  (i_clk),
      .i_re   (code_re),
      .i_raddr(i_in.ch),
      .o_rdata(code_rdata),
      .i_we   (code_we),
      .i_waddr(i_snoop_ch),
      .i_wdata(code_wdata),
      .i_wmask(1'b1)
  );

  sgn_ram_2p #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (ARM_WORD_W),
      .LANE_W(ARM_WORD_W)
  ) u_arm_ram (
      .i_clk  (i_clk),
      .i_re   (arm_re),
      .i_raddr(i_in.ch),
      .o_rdata(arm_rdata),
      .i_we   (arm_we),
      .i_waddr(i_snoop_ch),
      .i_wdata(arm_wdata),
      .i_wmask(1'b1)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      code_written_r <= '0;
      arm_written_r  <= '0;
      code_bypass_r  <= 1'b0;
      arm_bypass_r   <= 1'b0;
    end else begin
      if (i_snoop_cfg) begin
        code_written_r[i_snoop_ch] <= 1'b1;
      end
      if (i_snoop_arm) begin
        arm_written_r[i_snoop_ch] <= 1'b1;
      end
      code_bypass_r <= i_start && code_hit;
      arm_bypass_r  <= i_start && arm_hit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start && code_hit) begin
      code_bypass_word_r <= code_wdata;
    end
    if (i_start && arm_hit) begin
      arm_bypass_word_r <= arm_wdata;
    end
  end

  // SEQUENCE
  state_e state_r;
  logic   short_r;  // S < 2, no search
  logic   use_rem;
  logic   rem_last;
  logic   search_due;
  logic   search_hit;
  logic   search_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      case (state_r)
        ST_IDLE: begin
          if (i_start) begin
            state_r <= ST_LOAD;
          end
        end
        ST_LOAD:   state_r <= ST_INDEX;
        ST_INDEX:  state_r <= use_rem ? ST_REM : ST_UPDATE;
        ST_REM: begin
          if (rem_last) begin
            state_r <= ST_UPDATE;
          end
        end
        ST_UPDATE: state_r <= search_due ? ST_SEARCH : ST_WRITE;
        ST_SEARCH: begin
          if (search_hit) begin
            state_r <= ST_RESULT;
          end else if (search_last) begin
            state_r <= ST_WRITE;
          end
        end
        ST_RESULT: state_r <= ST_EDGE;
        ST_EDGE:   state_r <= ST_WRITE;
        default:   state_r <= ST_IDLE;
      endcase
    end
  end

  // LOAD
  state_word_t state_rdata;
  state_word_t state_wdata;
  logic [NUM_CHANNELS-1:0] state_written_r;
  code_word_t code_word;
  arm_word_t arm_word;
  logic [SEC_LEN-1:0] code_r;
  logic [S_W-1:0] len_r;  // S
  arm_word_t arm_r;
  state_word_t old_r;

  always_comb begin
    code_word = '0;
    if (code_bypass_r) begin
      code_word = code_bypass_word_r;
    end else if (code_written_r[i_in.ch]) begin
      code_word = code_rdata;
    end
    arm_word = '0;
    if (arm_bypass_r) begin
      arm_word = arm_bypass_word_r;
    end else if (arm_written_r[i_in.ch]) begin
      arm_word = arm_rdata;
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_LOAD) begin
      code_r  <= code_word.code;
      len_r   <= S_W'(code_word.len_m1) + 1'b1;
      short_r <= (code_word.len_m1 == '0);
      arm_r   <= arm_word;
      old_r   <= state_written_r[i_in.ch] ? state_rdata : '0;
    end
  end

  // REPLICA INDEX
  // At a reinitialization u is the remainder of the arm index plus the
  // epochs since the arm, one restoring step per cycle from S x 2^15 down to
  // S. Otherwise u advances by the epoch step, with one conditional
  // subtraction. A jump, or a u at or above S because a configuration write
  // changed S under reports of the old tag, takes the remainder as well.
  logic [EPOCH_W-1:0] epoch_step;
  logic [EPOCH_W-1:0] arm_age;  // epochs since the arm, modulo 2^16
  logic jump;
  logic u_wide;  // u at or above S
  logic [S_W:0] u_sum;
  logic [REM_IN_W-1:0] rem_r;
  logic [REM_DIV_W-1:0] div_r;
  logic [STEP_W-1:0] step_r;
  logic [REM_DIV_W:0] rem_diff;
  logic [SEC_W-1:0] u_r;
  logic jump_r;
  logic [SEC_LEN-1:0] mask_r;  // the S positions in use
  logic [SEC_LEN-1:0] last_r;  // position S - 1

  assign epoch_step = i_in.epoch - i_in.prev_epoch;
  assign arm_age = i_in.epoch - arm_r.epoch;
  assign jump = (epoch_step >= EPOCH_W'(len_r));
  assign u_wide = (S_W'(old_r.u) >= len_r);
  assign use_rem = !short_r && (i_in.reinit || jump || u_wide);
  assign u_sum = (S_W + 1)'(old_r.u) + (S_W + 1)'(epoch_step[S_W-1:0]);
  assign rem_diff = {1'b0, REM_DIV_W'(rem_r)} - {1'b0, div_r};
  assign rem_last = (int'(step_r) == 1);

  always_ff @(posedge i_clk) begin
    if (state_r == ST_INDEX) begin
      if (i_in.reinit) begin
        rem_r <= REM_IN_W'(arm_r.sec) + REM_IN_W'(arm_age);
      end else begin
        rem_r <= REM_IN_W'(old_r.u) + REM_IN_W'(epoch_step);
      end
      div_r  <= REM_DIV_W'(len_r) << (REM_STEPS - 1);
      step_r <= STEP_W'(REM_STEPS);
      jump_r <= !i_in.reinit && jump;
      if (use_rem || short_r) begin
        u_r <= '0;
      end else if (u_sum >= (S_W + 1)'(len_r)) begin
        u_r <= SEC_W'(u_sum - (S_W + 1)'(len_r));
      end else begin
        u_r <= SEC_W'(u_sum);
      end
      for (int p = 0; p < SEC_LEN; p++) begin
        mask_r[p] <= (p < int'(len_r));
        last_r[p] <= (p == int'(len_r) - 1);
      end
    end else if (state_r == ST_REM) begin
      if (!rem_diff[REM_DIV_W]) begin
        rem_r <= REM_IN_W'(rem_diff);
      end
      div_r  <= div_r >> 1;
      step_r <= step_r - 1'b1;
      if (rem_last) begin
        u_r <= rem_diff[REM_DIV_W] ? SEC_W'(rem_r) : SEC_W'(rem_diff);
      end
    end
  end

  // SIGN HISTORY
  logic sign_y;
  state_word_t new_state;

  assign sign_y = i_in.sign ^ code_r[u_r];

  always_comb begin
    new_state = old_r;
    if (i_in.reinit) begin
      new_state = '0;
      new_state.known = 1'b1;
    end else if (jump_r) begin
      new_state.known = 1'b0;
    end
    new_state.u = u_r;
    new_state.signs[u_r] = sign_y;
    if (i_in.reinit || !i_in.ok) begin
      new_state.count = SEC_CNT_W'(1);
    end else if (old_r.count < COUNT_FULL) begin
      new_state.count = old_r.count + 1'b1;
    end
  end

  assign search_due = !short_r && !i_in.hold && new_state.known && !new_state.synced &&
      (new_state.count >= SEC_CNT_W'(len_r));

  // SEARCH
  // Offset d compares the signs with the code rotated by d within S
  // positions, so a(d) = S or 0 is an all-equal or all-different test.
  state_word_t work_r;
  logic [SEC_LEN-1:0] rot_r;
  logic [SEC_W-1:0] offset_r;  // d
  logic [SEC_W-1:0] index_r;  // (u + d) mod S
  logic [SEC_LEN-1:0] agree;
  logic [SEC_LEN-1:0] rot_next;

  assign agree = ~(work_r.signs ^ rot_r);
  assign search_hit = ((agree & mask_r) == mask_r) || ((agree & mask_r) == '0);
  assign search_last = (S_W'(offset_r) == len_r - 1'b1);

  always_comb begin
    for (int p = 0; p < SEC_LEN; p++) begin
      rot_next[p] = last_r[p] ? rot_r[0] : rot_r[(p+1)%SEC_LEN];
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_UPDATE) begin
      work_r <= new_state;
      rot_r <= code_r;
      offset_r <= '0;
      index_r <= u_r;
    end else if ((state_r == ST_SEARCH) && !search_hit) begin
      rot_r <= rot_next;
      offset_r <= offset_r + 1'b1;
      index_r <= (S_W'(index_r) == len_r - 1'b1) ? '0 : index_r + 1'b1;
    end else if (state_r == ST_RESULT) begin
      work_r.synced <= 1'b1;
    end
  end

  // RESULT
  // x = (u + 2 + d) mod S is the index of epoch + 2, and the edge is the
  // first epoch from there whose index is 0.
  logic [S_W:0] index_sum;
  logic [S_W-1:0] edge_ofs;
  sec_res_t res_r;
  logic done_r;

  assign index_sum = (S_W + 1)'(index_r) + (S_W + 1)'(2);
  assign edge_ofs  = (res_r.sec_idx == '0) ? '0 : len_r - S_W'(res_r.sec_idx);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      res_r  <= '0;
      done_r <= 1'b0;
    end else begin
      done_r <= (state_r == ST_WRITE);
      if (i_start) begin
        res_r <= '0;
      end else if (state_r == ST_RESULT) begin
        res_r.found <= 1'b1;
        res_r.set   <= (offset_r != '0);
        if (index_sum >= (S_W + 1)'(len_r)) begin
          res_r.sec_idx <= SEC_W'(index_sum - (S_W + 1)'(len_r));
        end else begin
          res_r.sec_idx <= SEC_W'(index_sum);
        end
      end else if (state_r == ST_EDGE) begin
        res_r.edge_epoch <= i_in.epoch + EPOCH_W'(edge_ofs) + EPOCH_W'(2);
      end
    end
  end

  // STATE RAM
  logic state_en;
  logic state_we;

  assign state_we = i_rst_n && (state_r == ST_WRITE);
  assign state_en = (i_rst_n && i_start) || state_we;
  assign state_wdata = work_r;

  sgn_ram_sp #(
      .DEPTH(NUM_CHANNELS),
      .WIDTH(STATE_WORD_W)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_en   (state_en),
      .i_we   (state_we),
      .i_addr (i_in.ch),
      .i_wdata(state_wdata),
      .o_rdata(state_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_written_r <= '0;
    end else if (state_r == ST_WRITE) begin
      state_written_r[i_in.ch] <= 1'b1;
    end
  end

  // OUTPUTS
  assign o_done = done_r;
  assign o_res  = res_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE)
  else $error("sgn_lock_secsync start while a report is processed");

  a_done_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> $past(
      state_r == ST_WRITE
  ) && (state_r == ST_IDLE))
  else $error("sgn_lock_secsync done without its report");

  a_input_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |-> $stable(i_in))
  else $error("sgn_lock_secsync report changed before done");

  a_report_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> int'(i_in.ch) < NUM_CHANNELS)
  else $error("sgn_lock_secsync report of a channel above the last");

  a_snoop_channel :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_snoop_cfg || i_snoop_arm) |->
      int'(i_snoop_ch) < NUM_CHANNELS)
  else $error("sgn_lock_secsync snoop of a channel above the last");

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_UPDATE) |->
      S_W'(u_r) < len_r)
  else $error("sgn_lock_secsync replica index outside the code");

  a_search_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_SEARCH) |->
      (S_W'(offset_r) < len_r) && (S_W'(index_r) < len_r) && !short_r)
  else $error("sgn_lock_secsync search offset outside the code");

  a_rem_steps :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_REM) |-> step_r != '0)
  else $error("sgn_lock_secsync remainder ran past its steps");

  a_result_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done && o_res.found |->
      S_W'(o_res.sec_idx) < len_r)
  else $error("sgn_lock_secsync secondary index outside the code");
`endif

endmodule
