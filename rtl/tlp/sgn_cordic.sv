// Pipelined CORDIC, circular vectoring for angle and magnitude, linear for ratio.
module sgn_cordic
  import sgn_pkg::*;
  import sgn_tlp_pkg::*;
#(
    parameter int RATIO_LIMIT = 1  // largest quotient magnitude of a linear input
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    input  logic                           i_linear,
    input  logic        [CORDIC_TAG_W-1:0] i_tag,
    input  logic signed [ CORDIC_IN_W-1:0] i_x,
    input  logic signed [ CORDIC_IN_W-1:0] i_y,
    output logic                           o_valid,
    output logic        [CORDIC_TAG_W-1:0] o_tag,
    output logic signed [       ANG_W-1:0] o_angle,
    output logic        [CORDIC_MAG_W-1:0] o_mag,
    output logic signed [     RATIO_W-1:0] o_ratio
);

  localparam int SHIFT_W = 7;
  localparam int HALF_TURN = 1 << (CORDIC_Z_W - 2);
  localparam real PI = 3.14159265358979323846;

  // ARCTANGENT TABLE
  // A[i] = round(2^18 * atan(2^-i) / (2 * pi)), in 2^-18 cycle.
  typedef logic signed [CORDIC_Z_W-1:0] angle_table_t[CORDIC_ITER];

  function automatic angle_table_t atan_table();
    angle_table_t table_value;
    for (int i = 0; i < CORDIC_ITER; i++) begin
      table_value[i] =
          CORDIC_Z_W'(int'($atan(2.0 ** (-i)) * (2.0 ** (CORDIC_Z_W - 1)) / (2.0 * PI)));
    end
    return table_value;
  endfunction

  localparam angle_table_t ATAN = atan_table();

  // INPUT REGISTER
  logic in_valid_r;
  logic in_linear_r;
  logic [CORDIC_TAG_W-1:0] in_tag_r;
  logic signed [CORDIC_IN_W-1:0] in_x_r;
  logic signed [CORDIC_IN_W-1:0] in_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_valid_r <= 1'b0;
    end else begin
      in_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    in_linear_r <= i_linear;
    in_tag_r <= i_tag;
    in_x_r <= i_x;
    in_y_r <= i_y;
  end

  // MAGNITUDE BOUND
  // The magnitude of the most negative input is one bit wider, which the
  // unsigned result holds.
  logic [CORDIC_IN_W-1:0] abs_x;
  logic [CORDIC_IN_W-1:0] abs_y;
  logic bound_valid_r;
  logic bound_linear_r;
  logic [CORDIC_TAG_W-1:0] bound_tag_r;
  logic signed [CORDIC_IN_W-1:0] bound_x_r;
  logic signed [CORDIC_IN_W-1:0] bound_y_r;
  logic [CORDIC_IN_W-1:0] bound_r;

  assign abs_x = in_x_r[CORDIC_IN_W-1] ? -in_x_r : in_x_r;
  assign abs_y = in_y_r[CORDIC_IN_W-1] ? -in_y_r : in_y_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_valid_r <= 1'b0;
    end else begin
      bound_valid_r <= in_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    bound_linear_r <= in_linear_r;
    bound_tag_r <= in_tag_r;
    bound_x_r <= in_x_r;
    bound_y_r <= in_y_r;
    bound_r <= abs_x | abs_y;
  end

  // SHIFT AMOUNT
  // Linear vectoring takes its operands unscaled.
  logic amount_valid_r;
  logic amount_linear_r;
  logic [CORDIC_TAG_W-1:0] amount_tag_r;
  logic signed [CORDIC_IN_W-1:0] amount_x_r;
  logic signed [CORDIC_IN_W-1:0] amount_y_r;
  logic [SHIFT_W-1:0] amount_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      amount_valid_r <= 1'b0;
    end else begin
      amount_valid_r <= bound_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    amount_linear_r <= bound_linear_r;
    amount_tag_r <= bound_tag_r;
    amount_x_r <= bound_x_r;
    amount_y_r <= bound_y_r;
    amount_r <= bound_linear_r ? '0 : norm_shift(64'(bound_r), CORDIC_BITS);
  end

  // SCALE AND FOLD
  // A vector in the left half-plane is turned by half a cycle, which z
  // starts with.
  logic signed [CORDIC_W-1:0] scaled_x;
  logic signed [CORDIC_W-1:0] scaled_y;
  logic fold;

  assign scaled_x = CORDIC_W'(amount_x_r >>> amount_r);
  assign scaled_y = CORDIC_W'(amount_y_r >>> amount_r);
  assign fold = !amount_linear_r && scaled_x[CORDIC_W-1];

  // ITERATIONS
  // Entry 0 is the folded vector and entry i + 1 the vector after step i.
  logic [CORDIC_ITER:0] valid_r;
  logic [CORDIC_ITER:0] linear_r;
  logic [CORDIC_ITER:0] zero_r;
  logic [CORDIC_ITER:0][CORDIC_TAG_W-1:0] tag_r;
  logic signed [CORDIC_W-1:0] x_r[CORDIC_ITER+1];
  logic signed [CORDIC_W-1:0] y_r[CORDIC_ITER+1];
  logic signed [CORDIC_Z_W-1:0] z_r[CORDIC_ITER+1];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r[0] <= 1'b0;
    end else begin
      valid_r[0] <= amount_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    linear_r[0] <= amount_linear_r;
    tag_r[0] <= amount_tag_r;
    zero_r[0] <= !amount_linear_r && (scaled_x == '0) && (scaled_y == '0);
    x_r[0] <= fold ? -scaled_x : scaled_x;
    y_r[0] <= fold ? -scaled_y : scaled_y;
    if (!fold) begin
      z_r[0] <= '0;
    end else if (scaled_y[CORDIC_W-1]) begin
      z_r[0] <= -CORDIC_Z_W'(HALF_TURN);
    end else begin
      z_r[0] <= CORDIC_Z_W'(HALF_TURN);
    end
  end

  for (genvar i = 0; i < CORDIC_ITER; i++) begin : g_iter
    localparam logic signed [CORDIC_Z_W-1:0] RATIO_STEP = CORDIC_Z_W'(1 << (CORDIC_ITER - 1 - i));

    logic up;  // y >= 0
    logic signed [CORDIC_W-1:0] x_step;
    logic signed [CORDIC_W-1:0] y_step;
    logic signed [CORDIC_Z_W-1:0] z_step;

    assign up = !y_r[i][CORDIC_W-1];
    assign x_step = y_r[i] >>> i;
    assign y_step = x_r[i] >>> i;
    assign z_step = linear_r[i] ? RATIO_STEP : ATAN[i];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r[i+1] <= 1'b0;
      end else begin
        valid_r[i+1] <= valid_r[i];
      end
    end

    always_ff @(posedge i_clk) begin
      linear_r[i+1] <= linear_r[i];
      zero_r[i+1] <= zero_r[i];
      tag_r[i+1] <= tag_r[i];
      if (linear_r[i]) begin
        x_r[i+1] <= x_r[i];
      end else begin
        x_r[i+1] <= up ? x_r[i] + x_step : x_r[i] - x_step;
      end
      y_r[i+1] <= up ? y_r[i] - y_step : y_r[i] + y_step;
      z_r[i+1] <= up ? z_r[i] + z_step : z_r[i] - z_step;
    end
  end

  // RESULTS
  // The magnitude of a zero vector is already zero. Only its angle needs the
  // override, because every step of a zero vector turns the same way.
  assign o_valid = valid_r[CORDIC_ITER];
  assign o_tag   = tag_r[CORDIC_ITER];
  assign o_angle = zero_r[CORDIC_ITER] ? '0 : z_r[CORDIC_ITER][CORDIC_Z_W-2:CORDIC_Z_W-1-ANG_W];
  assign o_mag   = CORDIC_MAG_W'(x_r[CORDIC_ITER]);
  assign o_ratio = RATIO_W'(z_r[CORDIC_ITER]);

  // ASSERTIONS
`ifndef SYNTHESIS
  // Linear operands never need scaling: the divisor is positive and the
  // quotient magnitude at most RATIO_LIMIT.
  a_linear_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && i_linear |->
      (i_x > 0) && (i_x < (CORDIC_IN_W'(1) <<< (CORDIC_W - 3))) &&
      (i_y <= CORDIC_IN_W'(RATIO_LIMIT) * i_x) && (i_y >= -CORDIC_IN_W'(RATIO_LIMIT) * i_x))
  else $error("sgn_cordic linear operands out of range");

  a_magnitude_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r[CORDIC_ITER] && !linear_r[CORDIC_ITER] |->
      x_r[CORDIC_ITER] >= 0 && x_r[CORDIC_ITER] < (CORDIC_W'(1) <<< CORDIC_MAG_W))
  else $error("sgn_cordic magnitude outside its width");

  a_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> ##CORDIC_LAT o_valid)
  else $error("sgn_cordic result not at the fixed latency");
`endif

endmodule
