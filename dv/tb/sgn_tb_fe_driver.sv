// Testbench clocks and front-end sample buses with a log of every sample edge.
module sgn_tb_fe_driver
  import sgn_tb_pkg::*;
(
    input  logic       i_fe_rst_n,
    output logic       o_clk,
    output logic       o_fe_clk,
    output logic [3:0] o_fe_l1_i,
    output logic [3:0] o_fe_l1_q,
    output logic [3:0] o_fe_l5_i,
    output logic [3:0] o_fe_l5_q
);
  timeunit 1ps; timeprecision 1fs;

  // CONTROLS
  sgn_tb_sig_gen gen;
  real clk_slow_ppm = 0.0;  // processing clock slower than 6 x sample clock
  real clk_pause_ps = 0.0;  // pending i_clk gate, taken at the next low phase
  real fe_stop_ps = 0.0;  // pending i_fe_clk stop, taken at the next low phase
  longint unsigned edge_count = 0;  // rising edges of o_fe_clk so far
  longint unsigned clk_count = 0;
  longint unsigned stop_edge = 0;  // edge_count when the last sample clock stop began
  int log_fd = 0;
  logic [15:0] bus;

  function automatic real clk_half_ps();
    return 0.5e12 / CLK_HZ * (1.0 + clk_slow_ppm * 1.0e-6);
  endfunction

  function automatic real fe_half_ps();
    return 0.5e12 / FS_HZ;
  endfunction

  task automatic pause_clk(input real ns);
    clk_pause_ps = ns * 1000.0;
    wait (clk_pause_ps == 0.0);
  endtask

  task automatic stop_fe_clk(input real ns);
    fe_stop_ps = ns * 1000.0;
    wait (fe_stop_ps == 0.0);
  endtask

  // PROCESSING CLOCK
  initial begin
    real gate_ps;
    o_clk = 1'b0;
    forever begin
      if (clk_pause_ps > 0.0) begin
        gate_ps = clk_pause_ps;
        #(gate_ps);
        clk_pause_ps = 0.0;
      end
      #(clk_half_ps());
      o_clk = 1'b1;
      clk_count++;
      #(clk_half_ps());
      o_clk = 1'b0;
    end
  end

  // SAMPLE CLOCK
  // The sample clock starts a third of a processing cycle late so that its
  // edges never coincide with i_clk edges at the nominal 6:1 ratio.
  initial begin
    real gate_ps;
    o_fe_clk = 1'b0;
    #(clk_half_ps() * 2.0 / 3.0);
    forever begin
      if (fe_stop_ps > 0.0) begin
        stop_edge = edge_count;
        gate_ps   = fe_stop_ps;
        #(gate_ps);
        fe_stop_ps = 0.0;
      end
      #(fe_half_ps());
      o_fe_clk = 1'b1;
      #(fe_half_ps());
      o_fe_clk = 1'b0;
    end
  end

  // SAMPLE BUSES
  initial begin
    bus = '0;
    #1;
    if (gen != null) bus = gen.sample(0);
  end

  always @(posedge o_fe_clk) begin
    if (log_fd != 0) $fwrite(log_fd, "%05h\n", {i_fe_rst_n, bus});
    edge_count++;
  end

  always @(negedge o_fe_clk) begin
    if (gen != null) bus = gen.sample(int'(edge_count));
  end

  assign o_fe_l1_i = bus[15:12];
  assign o_fe_l1_q = bus[11:8];
  assign o_fe_l5_i = bus[7:4];
  assign o_fe_l5_q = bus[3:0];

endmodule
