// Parabolic peak offset along one axis
//
// The vertex through (-1, left), (0, centre) and (1, right) lies
// (right - left) / (2 * (2*centre - left - right)) bins from the centre. We
// form it only when the centre is at least both neighbours and the curvature
// is negative, which keeps it within half a bin, and divide with one restoring
// quotient bit a stage.

`include "anm_defs.vh"

module anm_interp #(
    parameter VALUE_W = `ANM_FUSED_W,
    // Cuts every carry chain of a wide value in halves, at OFFSET_FRAC + 3
    // more cycles
    parameter SPLIT   = 0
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
  wire signed [DIFF_W-1:0] slope;
  wire [DIFF_W-1:0] neighbours;
  wire [VALUE_W-1:0] centre_value;
  wire peak;

  reg signed [DIFF_W-1:0] s1_slope_reg;
  reg [DIFF_W-1:0] s1_neighbours_reg;
  reg [VALUE_W-1:0] s1_centre_reg;
  reg s1_peak_reg;
  always @(posedge clk) begin
    s1_slope_reg      <= slope;
    s1_neighbours_reg <= neighbours;
    s1_centre_reg     <= centre_value;
    s1_peak_reg       <= peak;
  end

  // Curvature, magnitude and divisor
  wire signed [CURVE_W-1:0] curve;
  wire [DIFF_W-1:0] slope_abs;
  wire curve_negative;
  wire curve_peak;
  wire slope_negative;

  reg [REM_W-1:0] rem_reg[0:STEPS];
  reg [DEN_W-1:0] den_reg[0:STEPS];
  reg [QUOT_W-1:0] quot_reg[0:STEPS];
  reg valid_reg[0:STEPS];
  reg negative_reg[0:STEPS];

  always @(posedge clk) begin
    rem_reg[0]      <= {{(REM_W - DIFF_W) {1'b0}}, slope_abs};
    den_reg[0]      <= {curve[CURVE_W-1:0], 1'b0};
    quot_reg[0]     <= {QUOT_W{1'b0}};
    valid_reg[0]    <= curve_peak && curve_negative;
    negative_reg[0] <= slope_negative;
  end

  generate
    if (SPLIT == 0) begin : g_whole
      assign slope = $signed({1'b0, right}) - $signed({1'b0, left});
      assign neighbours = {1'b0, left} + {1'b0, right};
      assign centre_value = centre;
      assign peak = enable && (centre >= left) && (centre >= right);

      assign curve = $signed({1'b0, s1_centre_reg, 1'b0}) - $signed({1'b0, s1_neighbours_reg});
      assign slope_abs = s1_slope_reg[DIFF_W-1] ? -s1_slope_reg : s1_slope_reg;
      assign curve_negative = !curve[CURVE_W-1] && (curve != {CURVE_W{1'b0}});
      assign curve_peak = s1_peak_reg;
      assign slope_negative = s1_slope_reg[DIFF_W-1];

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
    end else begin : g_split
      // Every add, subtract and compare below is done a half at a time, the
      // lower half a stage ahead of the upper one with its carry or borrow.
      // A wide value's full carry chain does not fit one cycle.
      localparam LOW_W = VALUE_W / 2;
      localparam HIGH_W = VALUE_W - LOW_W;
      localparam CURVE_LOW_W = LOW_W + 1;
      localparam REM_LOW_W = REM_W / 2;
      localparam REM_HIGH_W = REM_W - REM_LOW_W;

      // Lower halves of the slope, the neighbour sum and the compares
      wire [LOW_W:0] slope_low = {1'b0, right[LOW_W-1:0]} - {1'b0, left[LOW_W-1:0]};
      wire [LOW_W:0] sum_low = {1'b0, left[LOW_W-1:0]} + {1'b0, right[LOW_W-1:0]};

      reg [LOW_W:0] pre1_slope_low_reg;
      reg [LOW_W:0] pre1_sum_low_reg;
      reg pre1_left_low_reg;
      reg pre1_right_low_reg;
      reg [HIGH_W-1:0] pre1_left_high_reg;
      reg [HIGH_W-1:0] pre1_right_high_reg;
      reg [VALUE_W-1:0] pre1_centre_reg;
      reg pre1_enable_reg;
      always @(posedge clk) begin
        pre1_slope_low_reg  <= slope_low;
        pre1_sum_low_reg    <= sum_low;
        pre1_left_low_reg   <= (centre[LOW_W-1:0] < left[LOW_W-1:0]);
        pre1_right_low_reg  <= (centre[LOW_W-1:0] < right[LOW_W-1:0]);
        pre1_left_high_reg  <= left[VALUE_W-1:LOW_W];
        pre1_right_high_reg <= right[VALUE_W-1:LOW_W];
        pre1_centre_reg     <= centre;
        pre1_enable_reg     <= enable;
      end

      // Upper halves
      wire [HIGH_W-1:0] centre_high = pre1_centre_reg[VALUE_W-1:LOW_W];
      wire [HIGH_W:0] slope_high = {1'b0, pre1_right_high_reg} - {1'b0, pre1_left_high_reg} -
          {{HIGH_W{1'b0}}, pre1_slope_low_reg[LOW_W]};
      wire [HIGH_W:0] sum_high = {1'b0, pre1_left_high_reg} + {1'b0, pre1_right_high_reg} +
          {{HIGH_W{1'b0}}, pre1_sum_low_reg[LOW_W]};
      wire [HIGH_W:0] left_above = {1'b0, centre_high} - {1'b0, pre1_left_high_reg} -
          {{HIGH_W{1'b0}}, pre1_left_low_reg};
      wire [HIGH_W:0] right_above = {1'b0, centre_high} - {1'b0, pre1_right_high_reg} -
          {{HIGH_W{1'b0}}, pre1_right_low_reg};

      assign slope = {slope_high, pre1_slope_low_reg[LOW_W-1:0]};
      assign neighbours = {sum_high, pre1_sum_low_reg[LOW_W-1:0]};
      assign centre_value = pre1_centre_reg;
      assign peak = pre1_enable_reg && !left_above[HIGH_W] && !right_above[HIGH_W];

      // Lower halves of the curvature and of the magnitude. The magnitude of
      // a negative slope is its complement plus one, which carries out of
      // the lower half only when that half is zero.
      wire [CURVE_W-2:0] doubled_centre = {s1_centre_reg, 1'b0};
      wire [CURVE_LOW_W:0] curve_low = {1'b0, doubled_centre[CURVE_LOW_W-1:0]} -
          {1'b0, s1_neighbours_reg[CURVE_LOW_W-1:0]};
      wire slope_sign = s1_slope_reg[DIFF_W-1];
      wire [LOW_W-1:0] slope_low_part = s1_slope_reg[LOW_W-1:0];
      wire [LOW_W:0] abs_low = slope_sign ? {1'b0, ~slope_low_part} + 1'b1 : {1'b0, slope_low_part};

      reg [CURVE_LOW_W:0] pre2_curve_low_reg;
      reg pre2_curve_low_zero_reg;
      reg [CURVE_W-CURVE_LOW_W-2:0] pre2_centre_high_reg;
      reg [DIFF_W-CURVE_LOW_W-1:0] pre2_neighbours_high_reg;
      reg [LOW_W:0] pre2_abs_low_reg;
      reg [DIFF_W-LOW_W-1:0] pre2_slope_high_reg;
      reg pre2_peak_reg;
      always @(posedge clk) begin
        pre2_curve_low_reg       <= curve_low;
        pre2_curve_low_zero_reg  <= (curve_low[CURVE_LOW_W-1:0] == {CURVE_LOW_W{1'b0}});
        pre2_centre_high_reg     <= doubled_centre[CURVE_W-2:CURVE_LOW_W];
        pre2_neighbours_high_reg <= s1_neighbours_reg[DIFF_W-1:CURVE_LOW_W];
        pre2_abs_low_reg         <= abs_low;
        pre2_slope_high_reg      <= s1_slope_reg[DIFF_W-1:LOW_W];
        pre2_peak_reg            <= s1_peak_reg;
      end

      // Upper halves
      wire [CURVE_W-CURVE_LOW_W-1:0] curve_high = {1'b0, pre2_centre_high_reg} -
          {1'b0, pre2_neighbours_high_reg} - {{(CURVE_W - CURVE_LOW_W - 1) {1'b0}},
          pre2_curve_low_reg[CURVE_LOW_W]};
      wire high_sign = pre2_slope_high_reg[DIFF_W-LOW_W-1];
      wire [DIFF_W-LOW_W-1:0] abs_high = high_sign ?
          ~pre2_slope_high_reg + {{(DIFF_W - LOW_W - 1) {1'b0}}, pre2_abs_low_reg[LOW_W]} :
          pre2_slope_high_reg;

      assign curve = {curve_high, pre2_curve_low_reg[CURVE_LOW_W-1:0]};
      assign slope_abs = {abs_high, pre2_abs_low_reg[LOW_W-1:0]};
      assign curve_negative = !curve_high[CURVE_W-CURVE_LOW_W-1] &&
          !(pre2_curve_low_zero_reg && (curve_high == {(CURVE_W - CURVE_LOW_W) {1'b0}}));
      assign curve_peak = pre2_peak_reg;
      assign slope_negative = high_sign;

      // One quotient bit in two stages: the lower half of the subtract, then
      // the upper half with the lower half's borrow, and the choice
      reg [REM_W-1:0] doubled[0:STEPS-1];
      reg [REM_W-1:0] divisor[0:STEPS-1];
      reg [REM_LOW_W:0] low[0:STEPS-1];

      always @(*) begin
        for (k = 0; k < STEPS; k = k + 1) begin
          doubled[k] = {rem_reg[k][REM_W-2:0], 1'b0};
          divisor[k] = {1'b0, den_reg[k]};
          low[k] = {1'b0, doubled[k][REM_LOW_W-1:0]} - {1'b0, divisor[k][REM_LOW_W-1:0]};
        end
      end

      reg [REM_W-1:0] half_doubled_reg[0:STEPS-1];
      reg [REM_LOW_W-1:0] half_low_reg[0:STEPS-1];
      reg half_borrow_reg[0:STEPS-1];
      reg [DEN_W-1:0] half_den_reg[0:STEPS-1];
      reg [QUOT_W-1:0] half_quot_reg[0:STEPS-1];
      reg half_valid_reg[0:STEPS-1];
      reg half_negative_reg[0:STEPS-1];

      always @(posedge clk) begin
        for (k = 0; k < STEPS; k = k + 1) begin
          half_low_reg[k]      <= low[k][REM_LOW_W-1:0];
          half_borrow_reg[k]   <= low[k][REM_LOW_W];
          half_doubled_reg[k]  <= doubled[k];
          half_den_reg[k]      <= den_reg[k];
          half_quot_reg[k]     <= quot_reg[k];
          half_valid_reg[k]    <= valid_reg[k];
          half_negative_reg[k] <= negative_reg[k];
        end
      end

      reg [REM_W-1:0] half_divisor[0:STEPS-1];
      reg [REM_HIGH_W-1:0] high[0:STEPS-1];

      always @(*) begin
        for (k = 0; k < STEPS; k = k + 1) begin
          half_divisor[k] = {1'b0, half_den_reg[k]};
          high[k] = half_doubled_reg[k][REM_W-1:REM_LOW_W] - half_divisor[k][REM_W-1:REM_LOW_W] -
              {{(REM_HIGH_W - 1) {1'b0}}, half_borrow_reg[k]};
        end
      end

      always @(posedge clk) begin
        for (k = 0; k < STEPS; k = k + 1) begin
          rem_reg[k+1] <= high[k][REM_HIGH_W-1] ? half_doubled_reg[k] : {high[k], half_low_reg[k]};
          quot_reg[k+1] <= {half_quot_reg[k][QUOT_W-2:0], !high[k][REM_HIGH_W-1]};
          den_reg[k+1] <= half_den_reg[k];
          valid_reg[k+1] <= half_valid_reg[k];
          negative_reg[k+1] <= half_negative_reg[k];
        end
      end
    end
  endgenerate

  // Round to nearest and sign, 16 cycles after the inputs without SPLIT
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
