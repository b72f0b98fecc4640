// Top-level testbench of sgn_top, driven and observed through its ports only.
module sgn_top_tb;
  import sgn_pkg::*;
  import sgn_tb_pkg::*;
  timeunit 1ps; timeprecision 1fs;

  // PINS
  logic                clk;
  logic                fe_clk;
  logic                rst_n = 1'b0;
  logic                fe_rst_n = 1'b0;
  logic [         3:0] fe_l1_i;
  logic [         3:0] fe_l1_q;
  logic [         3:0] fe_l5_i;
  logic [         3:0] fe_l5_q;

  logic [ AXIL_AW-1:0] s_awaddr;
  logic [         2:0] s_awprot;
  logic                s_awvalid;
  logic                s_awready;
  logic [ AXIL_DW-1:0] s_wdata;
  logic [         3:0] s_wstrb;
  logic                s_wvalid;
  logic                s_wready;
  logic [         1:0] s_bresp;
  logic                s_bvalid;
  logic                s_bready;
  logic [ AXIL_AW-1:0] s_araddr;
  logic [         2:0] s_arprot;
  logic                s_arvalid;
  logic                s_arready;
  logic [ AXIL_DW-1:0] s_rdata;
  logic [         1:0] s_rresp;
  logic                s_rvalid;
  logic                s_rready;

  logic [ AXI_IDW-1:0] m_awid;
  logic [  AXI_AW-1:0] m_awaddr;
  logic [         7:0] m_awlen;
  logic [         2:0] m_awsize;
  logic [         1:0] m_awburst;
  logic [         3:0] m_awcache;
  logic [         2:0] m_awprot;
  logic                m_awvalid;
  logic                m_awready;
  logic [  AXI_DW-1:0] m_wdata;
  logic [AXI_DW/8-1:0] m_wstrb;
  logic                m_wlast;
  logic                m_wvalid;
  logic                m_wready;
  logic [ AXI_IDW-1:0] m_bid;
  logic [         1:0] m_bresp;
  logic                m_bvalid;
  logic                m_bready;
  logic                irq;

  // DESIGN
  sgn_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_fe_clk   (fe_clk),
      .i_fe_rst_n (fe_rst_n),
      .i_fe_l1_i  (fe_l1_i),
      .i_fe_l1_q  (fe_l1_q),
      .i_fe_l5_i  (fe_l5_i),
      .i_fe_l5_q  (fe_l5_q),
      .i_s_awaddr (s_awaddr),
      .i_s_awprot (s_awprot),
      .i_s_awvalid(s_awvalid),
      .o_s_awready(s_awready),
      .i_s_wdata  (s_wdata),
      .i_s_wstrb  (s_wstrb),
      .i_s_wvalid (s_wvalid),
      .o_s_wready (s_wready),
      .o_s_bresp  (s_bresp),
      .o_s_bvalid (s_bvalid),
      .i_s_bready (s_bready),
      .i_s_araddr (s_araddr),
      .i_s_arprot (s_arprot),
      .i_s_arvalid(s_arvalid),
      .o_s_arready(s_arready),
      .o_s_rdata  (s_rdata),
      .o_s_rresp  (s_rresp),
      .o_s_rvalid (s_rvalid),
      .i_s_rready (s_rready),
      .o_m_awid   (m_awid),
      .o_m_awaddr (m_awaddr),
      .o_m_awlen  (m_awlen),
      .o_m_awsize (m_awsize),
      .o_m_awburst(m_awburst),
      .o_m_awcache(m_awcache),
      .o_m_awprot (m_awprot),
      .o_m_awvalid(m_awvalid),
      .i_m_awready(m_awready),
      .o_m_wdata  (m_wdata),
      .o_m_wstrb  (m_wstrb),
      .o_m_wlast  (m_wlast),
      .o_m_wvalid (m_wvalid),
      .i_m_wready (m_wready),
      .i_m_bid    (m_bid),
      .i_m_bresp  (m_bresp),
      .i_m_bvalid (m_bvalid),
      .o_m_bready (m_bready),
      .o_irq      (irq)
  );

  // OUTSIDE WORLD
  sgn_tb_fe_driver u_fe (
      .i_fe_rst_n(fe_rst_n),
      .o_clk     (clk),
      .o_fe_clk  (fe_clk),
      .o_fe_l1_i (fe_l1_i),
      .o_fe_l1_q (fe_l1_q),
      .o_fe_l5_i (fe_l5_i),
      .o_fe_l5_q (fe_l5_q)
  );

  sgn_tb_axil_master u_host (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_awaddr (s_awaddr),
      .o_awprot (s_awprot),
      .o_awvalid(s_awvalid),
      .i_awready(s_awready),
      .o_wdata  (s_wdata),
      .o_wstrb  (s_wstrb),
      .o_wvalid (s_wvalid),
      .i_wready (s_wready),
      .i_bresp  (s_bresp),
      .i_bvalid (s_bvalid),
      .o_bready (s_bready),
      .o_araddr (s_araddr),
      .o_arprot (s_arprot),
      .o_arvalid(s_arvalid),
      .i_arready(s_arready),
      .i_rdata  (s_rdata),
      .i_rresp  (s_rresp),
      .i_rvalid (s_rvalid),
      .o_rready (s_rready)
  );

  sgn_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awid   (m_awid),
      .i_awaddr (m_awaddr),
      .i_awlen  (m_awlen),
      .i_awsize (m_awsize),
      .i_awburst(m_awburst),
      .i_awcache(m_awcache),
      .i_awprot (m_awprot),
      .i_awvalid(m_awvalid),
      .o_awready(m_awready),
      .i_wdata  (m_wdata),
      .i_wstrb  (m_wstrb),
      .i_wlast  (m_wlast),
      .i_wvalid (m_wvalid),
      .o_wready (m_wready),
      .o_bid    (m_bid),
      .o_bresp  (m_bresp),
      .o_bvalid (m_bvalid),
      .i_bready (m_bready)
  );

  // RESET DRIVERS
  // A nonblocking write from a class method becomes a forked process that
  // waits for the NBA region in Verilator. The resets are driven here from
  // request bits instead, so their timing is that of plain module code.
  bit rst_n_request = 1'b0;
  bit fe_rst_n_request = 1'b0;
  always @(posedge clk) rst_n <= rst_n_request;
  always @(posedge fe_clk) fe_rst_n <= fe_rst_n_request;

  // SCOREBOARD
  int checks_passed = 0;
  int checks_failed = 0;
  int log_fd;
  int fail_fd;
  string test_name;

  function automatic void tb_check(bit ok, string what);
    if (ok) begin
      checks_passed++;
    end else begin
      checks_failed++;
      $display("FAIL [%0t] %s", $time, what);
      if (fail_fd != 0) $fdisplay(fail_fd, "%s: %s", test_name, what);
    end
  endfunction

  `include "sgn_top_env.svh"
  `include "sgn_top_tests.svh"

  // WATCHDOG
  longint unsigned cycle_limit = 0;
  always @(posedge clk) begin
    if (cycle_limit != 0 && u_fe.clk_count > cycle_limit) begin
      tb_check(0, $sformatf("cycle watchdog at %0d processing cycles", u_fe.clk_count));
      $display("%0d passed, %0d failed", checks_passed, checks_failed);
      $fatal(1, "watchdog");
    end
  end

  // MAIN
  initial begin
    sgn_top_test test;
    sgn_tb_sig_gen gen;
    longint unsigned seed;
    string out_dir;
    int run_us;
    if (!$value$plusargs("test=%s", test_name)) test_name = "corr";
    if (!$value$plusargs("out=%s", out_dir)) out_dir = ".";
    if (!$value$plusargs("run_us=%d", run_us)) run_us = 3000;
    if (!$value$plusargs("tb_seed=%d", seed)) seed = 1;
    log_fd = $fopen({out_dir, "/host.txt"}, "w");
    fail_fd = $fopen({out_dir, "/tb_failures.txt"}, "w");
    u_fe.log_fd = $fopen({out_dir, "/samples.txt"}, "w");
    if (log_fd == 0 || u_fe.log_fd == 0) $fatal(1, "cannot open the logs in %s", out_dir);
    gen = new(seed);
    u_fe.gen = gen;
    cycle_limit = longint'(real'(run_us) * 1.0e-6 * CLK_HZ * 2.0) + 2_000_000;
    $fdisplay(log_fd, "test name=%s seed=%0d run_us=%0d", test_name, seed, run_us);
    $fdisplay(log_fd, "phase p=0 edge=0");

    test = new(test_name, gen, run_us);
    fork
      test.drain_loop();
      test.watch_rec_irq();
    join_none
    test.run();

    $fdisplay(log_fd, "end p=%0d edge=%0d", test.phase, u_fe.edge_count);
    tb_check(u_host.protocol_errors == 0, "AXI4-Lite responses follow the protocol");
    tb_check(u_mem.protocol_errors == 0, "AXI4 master bursts follow the protocol and the ring");
    $fclose(u_fe.log_fd);
    u_fe.log_fd = 0;
    $fclose(log_fd);
    $fclose(fail_fd);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "%0d checks failed", checks_failed);
    $finish;
  end

  // PORT TRACE
  // With +port_trace=FILE, every clock edge, every change of the other inputs
  // and the outputs at every rising edge of clk are written with their time in
  // femtoseconds, for a replay on the netlist. The outputs are the values the
  // edge samples, before it updates them.
  logic [1:0] trace_clocks;
  logic [105:0] trace_inputs;
  int trace_fd = 0;

  assign trace_clocks = {clk, fe_clk};
  assign trace_inputs = {
    rst_n, fe_rst_n, fe_l1_i, fe_l1_q, fe_l5_i, fe_l5_q,
    s_awaddr, s_awprot, s_awvalid, s_wdata, s_wstrb, s_wvalid, s_bready,
    s_araddr, s_arprot, s_arvalid, s_rready,
    m_awready, m_wready, m_bid, m_bresp, m_bvalid
  };

  function automatic longint trace_time();
    return longint'($realtime * 1000.0);
  endfunction

  initial begin
    string trace_file;
    if ($value$plusargs("port_trace=%s", trace_file)) begin
      trace_fd = $fopen(trace_file, "w");
      if (trace_fd == 0) $fatal(1, "cannot open %s", trace_file);
      $fdisplay(trace_fd, "I %0d %h", trace_time(), trace_inputs);
    end
  end

  always @(trace_clocks) begin
    if (trace_fd != 0) $fdisplay(trace_fd, "C %0d %b", trace_time(), trace_clocks);
  end

  always @(trace_inputs) begin
    if (trace_fd != 0) $fdisplay(trace_fd, "I %0d %h", trace_time(), trace_inputs);
  end

  always @(posedge clk) begin
    if (trace_fd != 0) begin
      $fdisplay(trace_fd, "O %0d %h", trace_time(), {
                s_awready, s_wready, s_bresp, s_bvalid, s_arready, s_rdata, s_rresp, s_rvalid,
                m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awcache, m_awprot, m_awvalid,
                m_wdata, m_wstrb, m_wlast, m_wvalid, m_bready, irq});
    end
  end

  final begin
    if (trace_fd != 0) $fclose(trace_fd);
  end

  // PORT RULES
  a_no_x_irq :
  assert property (@(posedge clk) rst_n |-> !$isunknown(irq))
  else $error("o_irq unknown");
  a_no_x_master_valid :
  assert property (@(posedge clk) rst_n |-> !$isunknown({m_awvalid, m_wvalid, m_bready}))
  else $error("AXI4 master control unknown");
  a_no_x_slave_ready :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {s_awready, s_wready, s_bvalid, s_arready, s_rvalid}
  ))
  else $error("AXI4-Lite control unknown");

endmodule
