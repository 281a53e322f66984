// Pipelined CORDIC vectoring: magnitude and angle of a normalized vector
//
// A vector in the left half plane is first turned by half a turn, and then
// every stage rotates it by the table angle towards the positive x axis, so
// the angle collects in z and x grows to the magnitude times the gain.
module nbf_flow_cordic
  import nbf_flow_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // The assertion macro samples the reset synchronously in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Normalized vector in
    input logic                            valid_i,
    input logic signed [FlowCordicInW-1:0] x_i,
    input logic signed [FlowCordicInW-1:0] y_i,

    // Result FlowCordicIters + 1 cycles later
    output logic                          valid_o,
    output logic signed [FlowCordicW-1:0] x_o,
    output logic        [ FlowAngleW-1:0] z_o
);

  `include "nbf_assert.svh"

  localparam int unsigned Stages = FlowCordicIters + 1;
  localparam logic [FlowAngleW-1:0] HalfTurn = FlowAngleW'(1) << (FlowAngleW - 1);
  localparam logic signed [FlowCordicInW-1:0] InMax = FlowCordicInW'(1) << (FlowNormBit + 1);

  typedef logic signed [FlowCordicW-1:0] coord_t;

  logic                    valid_q[Stages];
  coord_t                  x_q    [Stages];
  coord_t                  y_q    [Stages];
  logic   [FlowAngleW-1:0] z_q    [Stages];

  // Pre-rotation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q[0] <= 1'b0;
    end else begin
      valid_q[0] <= valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (x_i < 0) begin
      x_q[0] <= -coord_t'(x_i);
      y_q[0] <= -coord_t'(y_i);
      z_q[0] <= HalfTurn;
    end else begin
      x_q[0] <= coord_t'(x_i);
      y_q[0] <= coord_t'(y_i);
      z_q[0] <= '0;
    end
  end

  // Iterations
  for (genvar i = 0; i < FlowCordicIters; i++) begin : g_iter
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i+1] <= 1'b0;
      end else begin
        valid_q[i+1] <= valid_q[i];
      end
    end

    always_ff @(posedge clk_i) begin
      if (y_q[i] >= 0) begin
        x_q[i+1] <= x_q[i] + (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] - (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] + FlowAtan[i];
      end else begin
        x_q[i+1] <= x_q[i] - (y_q[i] >>> i);
        y_q[i+1] <= y_q[i] + (x_q[i] >>> i);
        z_q[i+1] <= z_q[i] - FlowAtan[i];
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign x_o = x_q[Stages-1];
  assign z_o = z_q[Stages-1];

  // A normalized input never leaves 2^22 in magnitude, so x never overflows
  // and stays positive once turned
  `NBF_ASSERT(InputNormalized,
              valid_i |-> x_i >= -InMax && x_i <= InMax && y_i >= -InMax && y_i <= InMax)
  `NBF_ASSERT(InputNotZero, valid_i |-> x_i != '0 || y_i != '0)
  `NBF_ASSERT(MagnitudePositive, valid_o |-> x_o > 0)

endmodule
