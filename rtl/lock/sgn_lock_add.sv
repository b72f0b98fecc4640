// Two-stage wrapping adder and subtractor for the wide sums of the lock monitor.
module sgn_lock_add #(
    parameter int WIDTH = 58
) (
    input  logic             i_clk,
    input  logic             i_sub,
    input  logic [WIDTH-1:0] i_a,
    input  logic [WIDTH-1:0] i_b,
    output logic [WIDTH-1:0] o_sum
);

  // The low half with its carry is added in the first stage and the high
  // half in the second. A subtraction adds the inverted operand and a carry.
  localparam int LO_W = WIDTH / 2;
  localparam int HI_W = WIDTH - LO_W;

  logic [WIDTH-1:0] b_in;
  logic [LO_W:0] low_sum;
  logic [LO_W-1:0] low_r;
  logic carry_r;
  logic [HI_W-1:0] a_hi_r;
  logic [HI_W-1:0] b_hi_r;
  logic [HI_W-1:0] high_r;
  logic [LO_W-1:0] low_out_r;

  assign b_in = i_sub ? ~i_b : i_b;
  assign low_sum = {1'b0, i_a[LO_W-1:0]} + {1'b0, b_in[LO_W-1:0]} + (LO_W + 1)'(i_sub);

  always_ff @(posedge i_clk) begin
    low_r <= low_sum[LO_W-1:0];
    carry_r <= low_sum[LO_W];
    a_hi_r <= i_a[WIDTH-1:LO_W];
    b_hi_r <= b_in[WIDTH-1:LO_W];
    high_r <= a_hi_r + b_hi_r + HI_W'(carry_r);
    low_out_r <= low_r;
  end

  assign o_sum = {high_r, low_out_r};

endmodule
