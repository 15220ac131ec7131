// Offsets, dB and second-peak test of a record's two peaks
//
// Peak 1 and then peak 2 go through one azimuth and one elevation interpolator
// and one logarithm, so a record can start every other cycle. The threshold
// product runs beside them, and the two peaks leave together as one result.

`include "anm_angle_defs.vh"

module anm_angle_peak_finish #(
    parameter PEAK_W = `ANG_BIN_W + `ANG_DB_W + 2 * `ANG_OFFSET_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    drop,
    input  wire [             1:0] ne_log2,
    input  wire [  `ANG_THR_W-1:0] threshold,
    input  wire                    start,
    input  wire                    second_valid,
    input  wire [`ANG_POWER_W-1:0] first_power,
    input  wire [`ANG_POWER_W-1:0] first_left,
    input  wire [`ANG_POWER_W-1:0] first_right,
    input  wire [`ANG_POWER_W-1:0] first_up,
    input  wire [`ANG_POWER_W-1:0] first_down,
    input  wire [  `ANG_BIN_W-1:0] first_bin,
    input  wire [`ANG_POWER_W-1:0] second_power,
    input  wire [`ANG_POWER_W-1:0] second_left,
    input  wire [`ANG_POWER_W-1:0] second_right,
    input  wire [`ANG_POWER_W-1:0] second_up,
    input  wire [`ANG_POWER_W-1:0] second_down,
    input  wire [  `ANG_BIN_W-1:0] second_bin,
    output wire                    release_result,
    output wire                    out_valid,
    output wire [      PEAK_W-1:0] out_first,
    output wire [      PEAK_W-1:0] out_second,
    output wire                    out_second_valid,
    output wire                    busy
);

  localparam POWER_W = `ANG_POWER_W;
  localparam BIN_W = `ANG_BIN_W;
  localparam THR_W = `ANG_THR_W;
  localparam DB_W = `ANG_DB_W;
  localparam OFFSET_W = `ANG_OFFSET_W;

  // Latencies from the issue stage. The interpolators split their carry
  // chains, which adds OFFSET_FRAC + 3 cycles to their 16.
  localparam INTERP_LATENCY = 16 + `ANM_OFFSET_FRAC + 3;
  localparam LOG_LATENCY = 5;
  localparam DB_LATENCY = LOG_LATENCY + 3;
  localparam DB_DELAY = INTERP_LATENCY - DB_LATENCY;
  localparam THR_LATENCY = 4;
  // The threshold test starts a cycle before peak 1 issues
  localparam THR_LAST = INTERP_LATENCY + 1 - THR_LATENCY;

  // Threshold product in two halves
  localparam THR_LOW_W = 25;
  localparam THR_HIGH_W = POWER_W - THR_LOW_W;
  localparam THR_PROD_W = POWER_W + THR_W;
  localparam THR_NIBBLE_W = 4;
  localparam THR_NIBBLES = THR_W / THR_NIBBLE_W;

  // dB scale 2560*log10(2) with 12 fraction bits, product in two halves
  localparam EXP_W = 6;
  localparam FRAC_W = 18;
  localparam LOG_W = EXP_W + FRAC_W;
  localparam SCALE_W = 22;
  localparam [SCALE_W-1:0] SCALE = 22'd3156528;
  localparam LOG_LOW_W = 13;
  localparam LOG_HIGH_W = LOG_W - LOG_LOW_W;
  localparam DB_PROD_W = LOG_W + SCALE_W;
  localparam DB_SHIFT = 30;
  localparam [DB_PROD_W-1:0] DB_HALF = 46'd1 << (DB_SHIFT - 1);

  localparam SIDE_W = 1 + BIN_W;

  integer k;

  // Issue: peak 1 in the start cycle, peak 2 in the next
  reg phase_reg;
  always @(posedge clk) begin
    if (!rst_n || drop) begin
      phase_reg <= 1'b0;
    end else begin
      phase_reg <= start;
    end
  end

  assign release_result = phase_reg;

  reg issue_valid_reg;
  reg issue_second_reg;
  reg [POWER_W-1:0] issue_power_reg;
  reg [POWER_W-1:0] issue_left_reg;
  reg [POWER_W-1:0] issue_right_reg;
  reg [POWER_W-1:0] issue_up_reg;
  reg [POWER_W-1:0] issue_down_reg;
  reg [BIN_W-1:0] issue_bin_reg;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      issue_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= start || phase_reg;
    end
  end

  always @(posedge clk) begin
    issue_second_reg <= phase_reg;
    issue_power_reg  <= phase_reg ? second_power : first_power;
    issue_left_reg   <= phase_reg ? second_left : first_left;
    issue_right_reg  <= phase_reg ? second_right : first_right;
    issue_up_reg     <= phase_reg ? second_up : first_up;
    issue_down_reg   <= phase_reg ? second_down : first_down;
    issue_bin_reg    <= phase_reg ? second_bin : first_bin;
  end

  // Offsets
  wire [OFFSET_W-1:0] azimuth_offset;
  wire [OFFSET_W-1:0] elevation_offset;
  wire elevation_enable = (ne_log2 > 2'd1);

  anm_interp #(
      .VALUE_W(POWER_W),
      .SPLIT  (1)
  ) u_azimuth (
      .clk   (clk),
      .enable(1'b1),
      .left  (issue_left_reg),
      .centre(issue_power_reg),
      .right (issue_right_reg),
      .offset(azimuth_offset)
  );

  anm_interp #(
      .VALUE_W(POWER_W),
      .SPLIT  (1)
  ) u_elevation (
      .clk   (clk),
      .enable(elevation_enable),
      .left  (issue_up_reg),
      .centre(issue_power_reg),
      .right (issue_down_reg),
      .offset(elevation_offset)
  );

  // Power in dB
  wire [ EXP_W-1:0] log_exp;
  wire [FRAC_W-1:0] log_frac;

  anm_log2 #(
      .IN_W  (POWER_W),
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_log (
      .clk     (clk),
      .value   (issue_power_reg),
      .exponent(log_exp),
      .fraction(log_frac)
  );

  reg [LOG_LATENCY-1:0] zero_pipe_reg;
  always @(posedge clk) begin
    zero_pipe_reg <= {zero_pipe_reg[LOG_LATENCY-2:0], (issue_power_reg == {POWER_W{1'b0}})};
  end

  wire [LOG_W-1:0] log_value = {log_exp, log_frac};

  reg [LOG_HIGH_W+SCALE_W-1:0] d1_high_reg;
  reg [LOG_LOW_W+SCALE_W-1:0] d1_low_reg;
  reg d1_zero_reg;
  always @(posedge clk) begin
    d1_high_reg <= log_value[LOG_W-1:LOG_LOW_W] * SCALE;
    d1_low_reg  <= log_value[LOG_LOW_W-1:0] * SCALE;
    d1_zero_reg <= zero_pipe_reg[LOG_LATENCY-1];
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Bits below the rounding point are dropped
  reg [DB_PROD_W-1:0] d2_sum_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg d2_zero_reg;
  always @(posedge clk) begin
    d2_sum_reg  <= {d1_high_reg, {LOG_LOW_W{1'b0}}} +
        {{(DB_PROD_W - LOG_LOW_W - SCALE_W) {1'b0}}, d1_low_reg} + DB_HALF;
    d2_zero_reg <= d1_zero_reg;
  end

  reg [DB_W-1:0] db_pipe_reg[0:DB_DELAY];
  always @(posedge clk) begin
    db_pipe_reg[0] <= d2_zero_reg ? {DB_W{1'b0}} : d2_sum_reg[DB_SHIFT+:DB_W];
    for (k = 1; k <= DB_DELAY; k = k + 1) begin
      db_pipe_reg[k] <= db_pipe_reg[k-1];
    end
  end

  // Second-peak test P2 * 2^16 >= THR * P1
  // Each half of the product takes its own copy of the threshold. It is
  // static for a job, so the copy a cycle late is harmless, and keep stops
  // synthesis from joining the copies into one register that drives both.
  (* keep *) reg [THR_W-1:0] threshold_high_reg;
  (* keep *) reg [THR_W-1:0] threshold_low_reg;

  always @(posedge clk) begin
    threshold_high_reg <= threshold;
    threshold_low_reg  <= threshold;
  end

  // The threshold drives a partial product row per bit, so it is taken a
  // nibble at a time to keep the arrays behind that load shallow. Products
  // of the whole threshold or of a byte missed the clock.
  reg [THR_HIGH_W+THR_NIBBLE_W-1:0] t1_high_reg[0:THR_NIBBLES-1];
  reg [THR_LOW_W+THR_NIBBLE_W-1:0] t1_low_reg[0:THR_NIBBLES-1];
  reg [POWER_W-1:0] t1_second_reg;
  reg t1_valid_reg;
  always @(posedge clk) begin
    for (k = 0; k < THR_NIBBLES; k = k + 1) begin
      t1_high_reg[k] <= first_power[POWER_W-1:THR_LOW_W] *
          threshold_high_reg[k*THR_NIBBLE_W+:THR_NIBBLE_W];
      t1_low_reg[k] <= first_power[THR_LOW_W-1:0] * threshold_low_reg[k*THR_NIBBLE_W+:THR_NIBBLE_W];
    end
    t1_second_reg <= second_power;
    t1_valid_reg  <= second_valid;
  end

  reg [THR_HIGH_W+THR_W-1:0] high_product;
  reg [ THR_LOW_W+THR_W-1:0] low_product;
  always @(*) begin
    high_product = {(THR_HIGH_W + THR_W) {1'b0}};
    low_product  = {(THR_LOW_W + THR_W) {1'b0}};
    for (k = 0; k < THR_NIBBLES; k = k + 1) begin
      high_product = high_product +
          ({{(THR_W - THR_NIBBLE_W) {1'b0}}, t1_high_reg[k]} << (k * THR_NIBBLE_W));
      low_product = low_product +
          ({{(THR_W - THR_NIBBLE_W) {1'b0}}, t1_low_reg[k]} << (k * THR_NIBBLE_W));
    end
  end

  reg [THR_HIGH_W+THR_W-1:0] t2_high_reg;
  reg [THR_LOW_W+THR_W-1:0] t2_low_reg;
  reg [POWER_W-1:0] t2_second_reg;
  reg t2_valid_reg;
  always @(posedge clk) begin
    t2_high_reg   <= high_product;
    t2_low_reg    <= low_product;
    t2_second_reg <= t1_second_reg;
    t2_valid_reg  <= t1_valid_reg;
  end

  reg [THR_PROD_W-1:0] t3_product_reg;
  reg [POWER_W-1:0] t3_second_reg;
  reg t3_valid_reg;
  always @(posedge clk) begin
    t3_product_reg <= {t2_high_reg, {THR_LOW_W{1'b0}}} +
        {{(THR_PROD_W - THR_LOW_W - THR_W) {1'b0}}, t2_low_reg};
    t3_second_reg <= t2_second_reg;
    t3_valid_reg <= t2_valid_reg;
  end

  reg [THR_LAST:0] second_pipe_reg;
  always @(posedge clk) begin
    second_pipe_reg <= {
      second_pipe_reg[THR_LAST-1:0],
      t3_valid_reg && ({t3_second_reg, {THR_W{1'b0}}} >= t3_product_reg)
    };
  end

  // Peak side data beside the interpolators
  reg [INTERP_LATENCY:1] side_valid_reg;
  reg [SIDE_W-1:0] side_reg[1:INTERP_LATENCY];

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      side_valid_reg <= {INTERP_LATENCY{1'b0}};
    end else begin
      side_valid_reg <= {side_valid_reg[INTERP_LATENCY-1:1], issue_valid_reg};
    end
  end

  always @(posedge clk) begin
    side_reg[1] <= {issue_second_reg, issue_bin_reg};
    for (k = 2; k <= INTERP_LATENCY; k = k + 1) begin
      side_reg[k] <= side_reg[k-1];
    end
  end

  // Pair the peaks
  wire [SIDE_W-1:0] side_out = side_reg[INTERP_LATENCY];
  wire side_second = side_out[SIDE_W-1];
  wire [BIN_W-1:0] side_bin = side_out[BIN_W-1:0];
  wire [PEAK_W-1:0] peak_out = {side_bin, db_pipe_reg[DB_DELAY], elevation_offset, azimuth_offset};

  reg [PEAK_W-1:0] held_first_reg;
  reg held_second_valid_reg;
  always @(posedge clk) begin
    if (side_valid_reg[INTERP_LATENCY] && !side_second) begin
      held_first_reg        <= peak_out;
      held_second_valid_reg <= second_pipe_reg[THR_LAST];
    end
  end

  assign out_valid = side_valid_reg[INTERP_LATENCY] && side_second;
  assign out_first = held_first_reg;
  assign out_second = peak_out;
  assign out_second_valid = held_second_valid_reg;
  assign busy = phase_reg || issue_valid_reg || (side_valid_reg != {INTERP_LATENCY{1'b0}});

endmodule
