// Detection SNR in Q8.8 dB without a divider
//
// We take log2 of the CUT sum, the cell count and the noise sum, subtract the
// log2 of the look count, and scale by 2560*log10(2) to get 256ths of a dB. A
// zero CUT sum or cell count gives the smallest code and a zero noise sum the
// largest.

`include "anm_defs.vh"

module anm_snr (
    input  wire                    clk,
    input  wire [`ANM_SNR_P_W-1:0] cut_sum,
    input  wire [`ANM_SNR_N_W-1:0] cell_count,
    input  wire [`ANM_SNR_Z_W-1:0] noise_sum,
    input  wire [`ANM_NLOOK_W-1:0] looks,
    output wire [  `ANM_SNR_W-1:0] snr,
    output wire                    cut_zero,
    output wire                    noise_zero
);

  localparam EXP_W = 6;
  localparam FRAC_W = 18;
  localparam LOG_W = EXP_W + FRAC_W;
  localparam DIFF_W = LOG_W + 1;
  localparam LOG_LATENCY = 5;
  localparam LOW_W = 13;
  localparam HIGH_W = DIFF_W - LOW_W;
  localparam SCALE_W = 23;
  localparam PART_W = HIGH_W + SCALE_W;
  localparam LOW_PART_W = LOW_W + 1 + SCALE_W;
  localparam PROD_W = DIFF_W + SCALE_W;
  localparam SHIFT = FRAC_W + 12;

  // 2560*log10(2) with 12 fraction bits
  localparam signed [SCALE_W-1:0] SCALE = 23'sd3156528;

  // log2 of the look count with FRAC_W fraction bits
  localparam [LOG_W-1:0] LOG_ONE = 24'd0;
  localparam [LOG_W-1:0] LOG_TWO = 24'd262144;
  localparam [LOG_W-1:0] LOG_THREE = 24'd415487;
  localparam [LOG_W-1:0] LOG_FOUR = 24'd524288;

  localparam signed [PROD_W-1:0] HALF = 48'sd1 <<< (SHIFT - 1);
  localparam signed [PROD_W-1:0] CODE_MAX = 48'sd32767;
  localparam signed [PROD_W-1:0] CODE_MIN = -48'sd32768;

  integer k;

  // Input stage
  reg [`ANM_SNR_P_W-1:0] s0_cut_reg;
  reg [`ANM_SNR_N_W-1:0] s0_count_reg;
  reg [`ANM_SNR_Z_W-1:0] s0_noise_reg;
  reg [`ANM_NLOOK_W-1:0] s0_looks_reg;
  reg s0_cut_zero_reg;
  reg s0_count_zero_reg;
  reg s0_noise_zero_reg;
  always @(posedge clk) begin
    s0_cut_reg        <= cut_sum;
    s0_count_reg      <= cell_count;
    s0_noise_reg      <= noise_sum;
    s0_looks_reg      <= looks;
    s0_cut_zero_reg   <= (cut_sum == {`ANM_SNR_P_W{1'b0}});
    s0_count_zero_reg <= (cell_count == {`ANM_SNR_N_W{1'b0}});
    s0_noise_zero_reg <= (noise_sum == {`ANM_SNR_Z_W{1'b0}});
  end

  // Logarithms
  wire [ EXP_W-1:0] cut_exp;
  wire [FRAC_W-1:0] cut_frac;
  wire [ EXP_W-1:0] count_exp;
  wire [FRAC_W-1:0] count_frac;
  wire [ EXP_W-1:0] noise_exp;
  wire [FRAC_W-1:0] noise_frac;

  anm_log2 #(
      .IN_W  (`ANM_SNR_P_W),
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_log_cut (
      .clk     (clk),
      .value   (s0_cut_reg),
      .exponent(cut_exp),
      .fraction(cut_frac)
  );

  anm_log2 #(
      .IN_W  (`ANM_SNR_N_W),
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_log_count (
      .clk     (clk),
      .value   (s0_count_reg),
      .exponent(count_exp),
      .fraction(count_frac)
  );

  anm_log2 #(
      .IN_W  (`ANM_SNR_Z_W),
      .EXP_W (EXP_W),
      .FRAC_W(FRAC_W)
  ) u_log_noise (
      .clk     (clk),
      .value   (s0_noise_reg),
      .exponent(noise_exp),
      .fraction(noise_frac)
  );

  // Side data alongside the logarithms
  reg [`ANM_NLOOK_W-1:0] looks_pipe_reg[0:LOG_LATENCY-1];
  reg [2:0] flags_pipe_reg[0:LOG_LATENCY-1];
  always @(posedge clk) begin
    looks_pipe_reg[0] <= s0_looks_reg;
    flags_pipe_reg[0] <= {s0_noise_zero_reg, s0_count_zero_reg, s0_cut_zero_reg};
    for (k = 1; k < LOG_LATENCY; k = k + 1) begin
      looks_pipe_reg[k] <= looks_pipe_reg[k-1];
      flags_pipe_reg[k] <= flags_pipe_reg[k-1];
    end
  end

  reg [LOG_W-1:0] look_log;
  always @(*) begin
    case (looks_pipe_reg[LOG_LATENCY-1])
      3'd2: look_log = LOG_TWO;
      3'd3: look_log = LOG_THREE;
      3'd4: look_log = LOG_FOUR;
      default: look_log = LOG_ONE;
    endcase
  end

  // Numerator and denominator logs
  reg [LOG_W-1:0] s6_top_reg;
  reg [LOG_W-1:0] s6_bottom_reg;
  reg [2:0] s6_flags_reg;
  always @(posedge clk) begin
    s6_top_reg    <= {cut_exp, cut_frac} + {count_exp, count_frac};
    s6_bottom_reg <= {noise_exp, noise_frac} + look_log;
    s6_flags_reg  <= flags_pipe_reg[LOG_LATENCY-1];
  end

  reg signed [DIFF_W-1:0] s7_diff_reg;
  reg [2:0] s7_flags_reg;
  always @(posedge clk) begin
    s7_diff_reg  <= $signed({1'b0, s6_top_reg}) - $signed({1'b0, s6_bottom_reg});
    s7_flags_reg <= s6_flags_reg;
  end

  // Constant multiply in two halves
  wire signed [HIGH_W-1:0] diff_high = s7_diff_reg[DIFF_W-1:LOW_W];
  wire signed [LOW_W:0] diff_low = {1'b0, s7_diff_reg[LOW_W-1:0]};

  reg signed [PART_W-1:0] s8_high_reg;
  reg signed [LOW_PART_W-1:0] s8_low_reg;
  reg [2:0] s8_flags_reg;
  always @(posedge clk) begin
    s8_high_reg  <= diff_high * SCALE;
    s8_low_reg   <= diff_low * SCALE;
    s8_flags_reg <= s7_flags_reg;
  end

  reg signed [PROD_W-1:0] s9_prod_reg;
  reg [2:0] s9_flags_reg;
  always @(posedge clk) begin
    s9_prod_reg <= ($signed(
        {{(PROD_W - PART_W) {s8_high_reg[PART_W-1]}}, s8_high_reg}
    ) <<< LOW_W) + $signed(
        {{(PROD_W - LOW_PART_W) {1'b0}}, s8_low_reg}
    );
    s9_flags_reg <= s8_flags_reg;
  end

  // Round, saturate and apply the zero cases
  wire signed [PROD_W-1:0] rounded = (s9_prod_reg + HALF) >>> SHIFT;
  wire cut_zero_now = s9_flags_reg[0];
  wire count_zero_now = s9_flags_reg[1];
  wire noise_zero_now = s9_flags_reg[2];

  reg [`ANM_SNR_W-1:0] code;
  always @(*) begin
    if (cut_zero_now) begin
      code = `ANM_SNR_MIN;
    end else if (noise_zero_now || count_zero_now) begin
      // A cell with no training cells left (all blanked, declared by the
      // clutter test alone) has no noise either
      code = `ANM_SNR_MAX;
    end else if (rounded > CODE_MAX) begin
      code = `ANM_SNR_MAX;
    end else if (rounded < CODE_MIN) begin
      code = `ANM_SNR_MIN;
    end else begin
      code = rounded[`ANM_SNR_W-1:0];
    end
  end

  reg [`ANM_SNR_W-1:0] s10_snr_reg;
  reg s10_cut_zero_reg;
  reg s10_noise_zero_reg;
  always @(posedge clk) begin
    s10_snr_reg        <= code;
    s10_cut_zero_reg   <= cut_zero_now;
    s10_noise_zero_reg <= noise_zero_now;
  end

  assign snr = s10_snr_reg;
  assign cut_zero = s10_cut_zero_reg;
  assign noise_zero = s10_noise_zero_reg;

endmodule
