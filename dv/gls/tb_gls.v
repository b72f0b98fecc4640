// Replay of a top-level port trace on the sgn_top netlist, started from an unknown state.
`timescale 1ps / 1fs
module tb_gls;

  localparam SETTLE_CYCLES = 1;  // processing cycles from the release of both resets to the checks
  localparam MAX_PRINTED = 40;

  // PINS
  // Nothing is initialized. The clocks and inputs take the traced values.
  reg clk;
  reg fe_clk;
  reg [105:0] inputs;
  wire rst_n, fe_rst_n;
  wire [3:0] fe_l1_i, fe_l1_q, fe_l5_i, fe_l5_q;
  wire [15:0] s_awaddr, s_araddr;
  wire [2:0] s_awprot, s_arprot;
  wire s_awvalid, s_wvalid, s_bready, s_arvalid, s_rready;
  wire [31:0] s_wdata;
  wire [3:0] s_wstrb;
  wire m_awready, m_wready, m_bvalid;
  wire [3:0] m_bid;
  wire [1:0] m_bresp;

  assign {
    rst_n, fe_rst_n, fe_l1_i, fe_l1_q, fe_l5_i, fe_l5_q,
    s_awaddr, s_awprot, s_awvalid, s_wdata, s_wstrb, s_wvalid, s_bready,
    s_araddr, s_arprot, s_arvalid, s_rready,
    m_awready, m_wready, m_bid, m_bresp, m_bvalid
  } = inputs;

  wire s_awready, s_wready, s_bvalid, s_arready, s_rvalid;
  wire [1:0] s_bresp, s_rresp;
  wire [31:0] s_rdata;
  wire [3:0] m_awid, m_awcache;
  wire [39:0] m_awaddr;
  wire [7:0] m_awlen;
  wire [2:0] m_awsize, m_awprot;
  wire [1:0] m_awburst;
  wire m_awvalid, m_wlast, m_wvalid, m_bready, irq;
  wire [63:0] m_wdata;
  wire [7:0] m_wstrb;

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

  // EXPECTED OUTPUTS
  reg [181:0] expected;
  reg e_s_awready, e_s_wready, e_s_bvalid, e_s_arready, e_s_rvalid;
  reg [1:0] e_s_bresp, e_s_rresp;
  reg [31:0] e_s_rdata;
  reg [3:0] e_m_awid, e_m_awcache;
  reg [39:0] e_m_awaddr;
  reg [7:0] e_m_awlen;
  reg [2:0] e_m_awsize, e_m_awprot;
  reg [1:0] e_m_awburst;
  reg e_m_awvalid, e_m_wlast, e_m_wvalid, e_m_bready, e_irq;
  reg [63:0] e_m_wdata;
  reg [7:0] e_m_wstrb;

  // CHECKS
  integer checks_passed = 0;
  integer checks_failed = 0;
  integer known_failed = 0;
  integer compared_cycles = 0;

  task check(input ok, input [8*64-1:0] what);
    begin
      if (ok) begin
        checks_passed = checks_passed + 1;
      end else begin
        checks_failed = checks_failed + 1;
        if (checks_failed <= MAX_PRINTED) $display("FAIL %0t ps: %0s", $realtime, what);
      end
    end
  endtask

  wire [8:0] control = {
    s_awready, s_wready, s_bvalid, s_arready, s_rvalid, m_awvalid, m_wvalid, m_bready, irq
  };
  reg [8:0] e_control;

  // Compares the outputs the current edge samples with the trace
  task compare;
    begin
      {e_s_awready, e_s_wready, e_s_bresp, e_s_bvalid, e_s_arready, e_s_rdata, e_s_rresp, e_s_rvalid,
       e_m_awid, e_m_awaddr, e_m_awlen, e_m_awsize, e_m_awburst, e_m_awcache, e_m_awprot, e_m_awvalid,
       e_m_wdata, e_m_wstrb, e_m_wlast, e_m_wvalid, e_m_bready, e_irq} = expected;
      e_control = {e_s_awready, e_s_wready, e_s_bvalid, e_s_arready, e_s_rvalid,
                   e_m_awvalid, e_m_wvalid, e_m_bready, e_irq};
      compared_cycles = compared_cycles + 1;
      if (^control === 1'bx) known_failed = known_failed + 1;
      check(^control !== 1'bx, "control output unknown");
      check(control === e_control, "control output differs from the RTL");
      if (e_s_bvalid) check({s_bresp} === {e_s_bresp}, "write response differs");
      if (e_s_rvalid) check({s_rdata, s_rresp} === {e_s_rdata, e_s_rresp}, "read data differs");
      if (e_m_awvalid)
        check({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst, m_awcache, m_awprot} ===
              {e_m_awid, e_m_awaddr, e_m_awlen, e_m_awsize, e_m_awburst, e_m_awcache, e_m_awprot},
              "master write address differs");
      if (e_m_wvalid)
        check({m_wdata, m_wstrb, m_wlast} === {e_m_wdata, e_m_wstrb, e_m_wlast},
              "master write data differs");
      if (checks_failed > 0 && checks_failed <= MAX_PRINTED && control !== e_control)
        $display("  control %b, RTL %b (awready wready bvalid arready rvalid awvalid wvalid bready irq)",
                 control, e_control);
    end
  endtask

  // REPLAY
  integer trace_fd;
  integer status;
  integer lines = 0;
  integer settle = 0;
  reg [8*8-1:0] kind;
  reg [63:0] now_fs = 0;
  reg [63:0] line_fs;
  reg [181:0] value;
  reg [8*1024-1:0] trace_file;
  integer max_cycles;  // zero replays the whole trace

  initial begin
    if (!$value$plusargs("trace=%s", trace_file)) begin
      $display("tb_gls: no +trace=FILE given");
      $display("0 passed, 1 failed");
      $fatal(1, "no trace");
    end
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    trace_fd = $fopen(trace_file, "r");
    if (trace_fd == 0) begin
      $display("tb_gls: cannot open %0s", trace_file);
      $display("0 passed, 1 failed");
      $fatal(1, "no trace");
    end

    status = $fscanf(trace_fd, "%s %d %h\n", kind, line_fs, value);
    while (status == 3 && (max_cycles == 0 || compared_cycles < max_cycles)) begin
      lines = lines + 1;
      if (line_fs > now_fs) begin
        #((line_fs - now_fs) / 1000.0);
        now_fs = line_fs;
      end
      case (kind[7:0])
        "C": begin
          // Clock lines are binary, read as hex digits 0 and 1
          clk = value[4];
          fe_clk = value[0];
        end
        "I": inputs <= value[105:0];
        "O": begin
          // Outputs are taken before the edge's updates, as in the trace
          if (rst_n === 1'b1 && fe_rst_n === 1'b1 && settle < SETTLE_CYCLES) settle = settle + 1;
          if (settle == SETTLE_CYCLES) begin
            expected = value;
            compare;
          end
        end
        default: begin
          check(1'b0, "unparsed trace line");
        end
      endcase
      status = $fscanf(trace_fd, "%s %d %h\n", kind, line_fs, value);
    end
    if (status != 3 && !$feof(trace_fd)) check(1'b0, "trace ends in an unparsed line");
    if (status == 3) $display("replay stopped after %0d processing cycles, the trace goes on", max_cycles);
    $fclose(trace_fd);

    check(compared_cycles > 0, "no processing cycle compared");
    $display("%0d trace lines, %0d processing cycles compared, %0d with an unknown control output",
             lines, compared_cycles, known_failed);
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "netlist replay: %0d checks failed", checks_failed);
    $finish;
  end

endmodule
