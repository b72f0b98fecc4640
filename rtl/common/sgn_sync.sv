// Multi-flop synchronizer for single-bit level signals crossing into i_clk.
module sgn_sync #(
    parameter int STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_d,
    output logic o_q
);

  logic [STAGES-1:0] sync_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sync_r <= {STAGES{RESET_VALUE}};
    end else begin
      sync_r <= {sync_r[STAGES-2:0], i_d};
    end
  end

  assign o_q = sync_r[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (STAGES >= 2)
    else $fatal(1, "sgn_sync needs at least two stages");
  end
`endif

endmodule
