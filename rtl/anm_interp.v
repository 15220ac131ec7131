// Parabolic peak offset along one axis
//
// The offset of the vertex through (-1, left), (0, centre), (1, right) is
// (right - left) / (2 * (2*centre - left - right)) bins. We form it only
// when the centre is at least both neighbours and the curvature is
// negative, which keeps it within half a bin, and divide with one restoring
// quotient bit a stage. The result has OFFSET_FRAC fraction bits, is rounded
// to nearest, and appears INTERP_LATENCY = 16 cycles after the inputs.

`include "anm_defs.vh"

module anm_interp #(
    parameter VALUE_W = `ANM_FUSED_W
) (
    input  wire                     clk,
    input  wire                     enable,
    input  wire [      VALUE_W-1:0] left,
    input  wire [      VALUE_W-1:0] centre,
    input  wire [      VALUE_W-1:0] right,
    output wire [`ANM_OFFSET_W-1:0] offset
);

  localparam DIFF_W = VALUE_W + 1;
  localparam CURVE_W = VALUE_W + 2;
  localparam DEN_W = CURVE_W + 1;
  localparam REM_W = DEN_W + 1;
  localparam QUOT_W = `ANM_OFFSET_FRAC + 1;
  localparam STEPS = QUOT_W;

  integer k;

  // Numerator, neighbour sum and the conditions
  // The curvature 2*centre - left - right is a three-input add, so we add
  // the neighbours here and subtract them from the doubled centre in the
  // next stage, where the divisor is formed anyway.
  wire signed [DIFF_W-1:0] slope = $signed({1'b0, right}) - $signed({1'b0, left});
  wire [DIFF_W-1:0] neighbours = {1'b0, left} + {1'b0, right};

  reg signed [DIFF_W-1:0] s1_slope_reg;
  reg [DIFF_W-1:0] s1_neighbours_reg;
  reg [VALUE_W-1:0] s1_centre_reg;
  reg s1_peak_reg;
  always @(posedge clk) begin
    s1_slope_reg      <= slope;
    s1_neighbours_reg <= neighbours;
    s1_centre_reg     <= centre;
    s1_peak_reg       <= enable && (centre >= left) && (centre >= right);
  end

  // Curvature, magnitude and divisor
  wire signed [CURVE_W-1:0] curve = $signed(
      {1'b0, s1_centre_reg, 1'b0}
  ) - $signed(
      {1'b0, s1_neighbours_reg}
  );
  wire [DIFF_W-1:0] slope_abs = s1_slope_reg[DIFF_W-1] ? -s1_slope_reg : s1_slope_reg;
  wire curve_negative = !curve[CURVE_W-1] && (curve != {CURVE_W{1'b0}});

  reg [REM_W-1:0] rem_reg[0:STEPS];
  reg [DEN_W-1:0] den_reg[0:STEPS];
  reg [QUOT_W-1:0] quot_reg[0:STEPS];
  reg valid_reg[0:STEPS];
  reg negative_reg[0:STEPS];

  always @(posedge clk) begin
    rem_reg[0]      <= {{(REM_W - DIFF_W) {1'b0}}, slope_abs};
    den_reg[0]      <= {curve[CURVE_W-1:0], 1'b0};
    quot_reg[0]     <= {QUOT_W{1'b0}};
    valid_reg[0]    <= s1_peak_reg && curve_negative;
    negative_reg[0] <= s1_slope_reg[DIFF_W-1];
  end

  // One quotient bit a stage
  reg [REM_W-1:0] doubled[0:STEPS-1];
  reg [REM_W-1:0] reduced[0:STEPS-1];
  always @(*) begin
    for (k = 0; k < STEPS; k = k + 1) begin
      doubled[k] = {rem_reg[k][REM_W-2:0], 1'b0};
      reduced[k] = doubled[k] - {1'b0, den_reg[k]};
    end
  end

  always @(posedge clk) begin
    for (k = 0; k < STEPS; k = k + 1) begin
      rem_reg[k+1]      <= reduced[k][REM_W-1] ? doubled[k] : reduced[k];
      quot_reg[k+1]     <= {quot_reg[k][QUOT_W-2:0], !reduced[k][REM_W-1]};
      den_reg[k+1]      <= den_reg[k];
      valid_reg[k+1]    <= valid_reg[k];
      negative_reg[k+1] <= negative_reg[k];
    end
  end

  // Round and sign
  wire [QUOT_W-1:0] rounded = (quot_reg[STEPS] + 1'b1) >> 1;
  wire [`ANM_OFFSET_W-1:0] magnitude = {{(`ANM_OFFSET_W - QUOT_W) {1'b0}}, rounded};

  reg [`ANM_OFFSET_W-1:0] offset_reg;
  always @(posedge clk) begin
    if (!valid_reg[STEPS]) begin
      offset_reg <= {`ANM_OFFSET_W{1'b0}};
    end else if (negative_reg[STEPS]) begin
      offset_reg <= -magnitude;
    end else begin
      offset_reg <= magnitude;
    end
  end

  assign offset = offset_reg;

endmodule
