// One-port RAM wrapper with registered read data.
module sgn_ram_sp #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 32,
    localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             i_clk,
    input  logic             i_en,
    input  logic             i_we,
    input  logic [   AW-1:0] i_addr,
    input  logic [WIDTH-1:0] i_wdata,
    output logic [WIDTH-1:0] o_rdata
);

  // Behavioral array. Synthesis maps large instances to the platform macros;
  // contents are never reset, so no logic may depend on them before a write.
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge i_clk) begin
    if (i_en) begin
      if (i_we) begin
        mem[i_addr] <= i_wdata;
      end else begin
        o_rdata <= mem[i_addr];
      end
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_ff @(posedge i_clk) begin
    if (i_en) begin
      assert (int'(i_addr) < DEPTH)
      else $error("sgn_ram_sp address %0d out of range", i_addr);
    end
  end
`endif

endmodule
