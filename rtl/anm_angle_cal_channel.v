// Channel datapath of the calibration unit
//
// One channel a cycle goes through the slot phasor and the coefficient, each
// a complex multiply split into a product stage and a rounding stage, and
// leaves with its grid position. The pipeline never stalls, so a channel
// issued in cycle t reaches the grid in cycle t + 6.

`include "anm_angle_defs.vh"

module anm_angle_cal_channel (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       flush,
    input  wire [    `ANG_LOG2_W-1:0] na_log2,
    input  wire                       issue,
    input  wire [2*`ANG_SAMPLE_W-1:0] issue_sample,
    input  wire                       issue_end,
    input  wire                       issue_buf,
    input  wire [    `ANG_CHAN_W-1:0] chan_entry,
    output wire [    `ANG_SLOT_W-1:0] slot,
    input  wire [  `ANG_PHASOR_W-1:0] cosine,
    input  wire [  `ANG_PHASOR_W-1:0] sine,
    input  wire [  2*`ANG_COEF_W-1:0] coef,
    output wire                       acc_valid,
    output wire                       acc_en,
    output wire                       acc_buf,
    output wire                       acc_half,
    output wire [      `ANG_EL_W-1:0] acc_row,
    output wire [    `ANG_PAIR_W-1:0] acc_pair,
    output wire [       `ANG_Y_W-1:0] acc_re,
    output wire [       `ANG_Y_W-1:0] acc_im,
    output wire                       acc_end,
    output wire                       busy
);

  localparam SAMPLE_W = `ANG_SAMPLE_W;
  localparam PHASOR_W = `ANG_PHASOR_W;
  localparam X1_W = `ANG_X1_W;
  localparam COEF_W = `ANG_COEF_W;
  localparam Y_W = `ANG_Y_W;
  localparam EL_W = `ANG_EL_W;
  localparam PAIR_W = `ANG_PAIR_W;
  localparam AZ_W = `ANG_AZ_W;
  localparam TURN_PROD_W = SAMPLE_W + PHASOR_W;
  localparam TURN_SUM_W = TURN_PROD_W + 1;
  localparam CAL_PROD_W = X1_W + COEF_W;
  localparam CAL_SUM_W = CAL_PROD_W + 1;
  localparam FRAC = 15;
  localparam CAL_OUT_W = CAL_SUM_W - FRAC;
  // Position, end and buffer ride along: {end, buf, en, half, row, pair}
  localparam TAG_W = 4 + EL_W + PAIR_W;

  // Stage 1: channel entry and phasor
  reg s1_valid_reg;
  reg [2*SAMPLE_W-1:0] s1_sample_reg;
  reg s1_end_reg;
  reg s1_buf_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      s1_sample_reg <= issue_sample;
      s1_end_reg    <= issue_end;
      s1_buf_reg    <= issue_buf;
    end
  end

  wire [AZ_W-1:0] apos = chan_entry[`ANG_CHAN_APOS];
  reg half;
  reg [PAIR_W-1:0] pair_mask;

  always @(*) begin
    case (na_log2)
      3'd4: begin
        half = apos[3];
        pair_mask = 6'h07;
      end
      3'd5: begin
        half = apos[4];
        pair_mask = 6'h0F;
      end
      3'd6: begin
        half = apos[5];
        pair_mask = 6'h1F;
      end
      default: begin
        half = apos[6];
        pair_mask = 6'h3F;
      end
    endcase
  end

  assign slot = chan_entry[`ANG_CHAN_SLOT];
  wire [TAG_W-1:0] s1_tag = {
    s1_end_reg,
    s1_buf_reg,
    chan_entry[`ANG_CHAN_EN],
    half,
    chan_entry[`ANG_CHAN_EPOS],
    apos[PAIR_W-1:0] & pair_mask
  };

  reg s2_valid_reg;
  reg [TAG_W-1:0] s2_tag_reg;
  reg [SAMPLE_W-1:0] s2_i_reg;
  reg [SAMPLE_W-1:0] s2_q_reg;
  reg [PHASOR_W-1:0] s2_cos_reg;
  reg [PHASOR_W-1:0] s2_sin_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s2_valid_reg <= 1'b0;
    end else begin
      s2_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_tag_reg <= s1_tag;
      s2_i_reg   <= s1_sample_reg[SAMPLE_W-1:0];
      s2_q_reg   <= s1_sample_reg[2*SAMPLE_W-1:SAMPLE_W];
      s2_cos_reg <= cosine;
      s2_sin_reg <= sine;
    end
  end

  // Stage 2: phasor products, coefficient in
  wire signed [TURN_PROD_W-1:0] i_cos = $signed(s2_i_reg) * $signed(s2_cos_reg);
  wire signed [TURN_PROD_W-1:0] q_sin = $signed(s2_q_reg) * $signed(s2_sin_reg);
  wire signed [TURN_PROD_W-1:0] q_cos = $signed(s2_q_reg) * $signed(s2_cos_reg);
  wire signed [TURN_PROD_W-1:0] i_sin = $signed(s2_i_reg) * $signed(s2_sin_reg);

  reg s3_valid_reg;
  reg [TAG_W-1:0] s3_tag_reg;
  reg [TURN_PROD_W-1:0] s3_i_cos_reg;
  reg [TURN_PROD_W-1:0] s3_q_sin_reg;
  reg [TURN_PROD_W-1:0] s3_q_cos_reg;
  reg [TURN_PROD_W-1:0] s3_i_sin_reg;
  reg [2*COEF_W-1:0] s3_coef_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s3_valid_reg <= 1'b0;
    end else begin
      s3_valid_reg <= s2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_tag_reg   <= s2_tag_reg;
      s3_i_cos_reg <= i_cos;
      s3_q_sin_reg <= q_sin;
      s3_q_cos_reg <= q_cos;
      s3_i_sin_reg <= i_sin;
      s3_coef_reg  <= coef;
    end
  end

  // Stage 3: x' = ((I*C + Q*N + 2^14) >> 15) + j*((Q*C - I*N + 2^14) >> 15)
  // The rounded-off bits and, since |x'| stays below 2^16, the top two bits
  // are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TURN_SUM_W-1:0] turn_re = {s3_i_cos_reg[TURN_PROD_W-1], s3_i_cos_reg} +
      {s3_q_sin_reg[TURN_PROD_W-1], s3_q_sin_reg} + (1 << (FRAC - 1));
  wire [TURN_SUM_W-1:0] turn_im = {s3_q_cos_reg[TURN_PROD_W-1], s3_q_cos_reg} -
      {s3_i_sin_reg[TURN_PROD_W-1], s3_i_sin_reg} + (1 << (FRAC - 1));
  /* verilator lint_on UNUSEDSIGNAL */

  reg s4_valid_reg;
  reg [TAG_W-1:0] s4_tag_reg;
  reg [X1_W-1:0] s4_a_reg;
  reg [X1_W-1:0] s4_b_reg;
  reg [2*COEF_W-1:0] s4_coef_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s4_valid_reg <= 1'b0;
    end else begin
      s4_valid_reg <= s3_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_tag_reg  <= s3_tag_reg;
      s4_a_reg    <= turn_re[FRAC+:X1_W];
      s4_b_reg    <= turn_im[FRAC+:X1_W];
      s4_coef_reg <= s3_coef_reg;
    end
  end

  // Stage 4: coefficient products
  wire signed [COEF_W-1:0] coef_re = s4_coef_reg[COEF_W-1:0];
  wire signed [COEF_W-1:0] coef_im = s4_coef_reg[2*COEF_W-1:COEF_W];
  wire signed [CAL_PROD_W-1:0] a_cr = $signed(s4_a_reg) * coef_re;
  wire signed [CAL_PROD_W-1:0] b_ci = $signed(s4_b_reg) * coef_im;
  wire signed [CAL_PROD_W-1:0] a_ci = $signed(s4_a_reg) * coef_im;
  wire signed [CAL_PROD_W-1:0] b_cr = $signed(s4_b_reg) * coef_re;

  reg s5_valid_reg;
  reg [TAG_W-1:0] s5_tag_reg;
  reg [CAL_PROD_W-1:0] s5_a_cr_reg;
  reg [CAL_PROD_W-1:0] s5_b_ci_reg;
  reg [CAL_PROD_W-1:0] s5_a_ci_reg;
  reg [CAL_PROD_W-1:0] s5_b_cr_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s5_valid_reg <= 1'b0;
    end else begin
      s5_valid_reg <= s4_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_tag_reg  <= s4_tag_reg;
      s5_a_cr_reg <= a_cr;
      s5_b_ci_reg <= b_ci;
      s5_a_ci_reg <= a_ci;
      s5_b_cr_reg <= b_cr;
    end
  end

  // Stage 5: y = sat((a*CR - b*CI + 2^14) >> 15) + j*sat((a*CI + b*CR + 2^14) >> 15)
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CAL_SUM_W-1:0] cal_re = {s5_a_cr_reg[CAL_PROD_W-1], s5_a_cr_reg} -
      {s5_b_ci_reg[CAL_PROD_W-1], s5_b_ci_reg} + (1 << (FRAC - 1));
  wire [CAL_SUM_W-1:0] cal_im = {s5_a_ci_reg[CAL_PROD_W-1], s5_a_ci_reg} +
      {s5_b_cr_reg[CAL_PROD_W-1], s5_b_cr_reg} + (1 << (FRAC - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAL_OUT_W-1:0] round_re = cal_re[CAL_SUM_W-1:FRAC];
  wire [CAL_OUT_W-1:0] round_im = cal_im[CAL_SUM_W-1:FRAC];
  wire fits_re = (round_re[CAL_OUT_W-1:Y_W-1] == {(CAL_OUT_W - Y_W + 1) {1'b0}}) ||
      (round_re[CAL_OUT_W-1:Y_W-1] == {(CAL_OUT_W - Y_W + 1) {1'b1}});
  wire fits_im = (round_im[CAL_OUT_W-1:Y_W-1] == {(CAL_OUT_W - Y_W + 1) {1'b0}}) ||
      (round_im[CAL_OUT_W-1:Y_W-1] == {(CAL_OUT_W - Y_W + 1) {1'b1}});
  wire [Y_W-1:0] y_max = {1'b0, {(Y_W - 1) {1'b1}}};
  wire [Y_W-1:0] y_min = {1'b1, {(Y_W - 1) {1'b0}}};
  wire [Y_W-1:0] sat_re = fits_re ? round_re[Y_W-1:0] : round_re[CAL_OUT_W-1] ? y_min : y_max;
  wire [Y_W-1:0] sat_im = fits_im ? round_im[Y_W-1:0] : round_im[CAL_OUT_W-1] ? y_min : y_max;

  reg s6_valid_reg;
  reg [TAG_W-1:0] s6_tag_reg;
  reg [Y_W-1:0] s6_re_reg;
  reg [Y_W-1:0] s6_im_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s6_valid_reg <= 1'b0;
    end else begin
      s6_valid_reg <= s5_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s5_valid_reg) begin
      s6_tag_reg <= s5_tag_reg;
      s6_re_reg  <= sat_re;
      s6_im_reg  <= sat_im;
    end
  end

  assign acc_valid = s6_valid_reg;
  assign acc_end = s6_tag_reg[TAG_W-1];
  assign acc_buf = s6_tag_reg[TAG_W-2];
  assign acc_en = s6_tag_reg[TAG_W-3];
  assign acc_half = s6_tag_reg[TAG_W-4];
  assign acc_row = s6_tag_reg[PAIR_W+:EL_W];
  assign acc_pair = s6_tag_reg[PAIR_W-1:0];
  assign acc_re = s6_re_reg;
  assign acc_im = s6_im_reg;
  assign busy = s1_valid_reg || s2_valid_reg || s3_valid_reg || s4_valid_reg || s5_valid_reg ||
      s6_valid_reg;

endmodule
