// One radix-2 decimation-in-frequency stage of the angle FFT
//
// The stage takes x[i] on lane 0 and x[i+HALF] on lane 1, with i in natural
// order. A commutator in front pairs up the outputs of the stage before, and
// the first stage in use takes its pairs from the feed instead. The butterfly
// adds, then multiplies the difference by the twiddle and rounds it.

`include "anm_angle_defs.vh"

module anm_angle_fft_stage #(
    parameter HALF    = 64,
    parameter COMMUTE = 1,
    parameter TAG_W   = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       use_feed,
    input  wire [          TAG_W-1:0] feed_tag,
    input  wire [`ANG_FFT_CPLX_W-1:0] feed_data0,
    input  wire [`ANG_FFT_CPLX_W-1:0] feed_data1,
    input  wire [          TAG_W-1:0] in_tag,
    input  wire [`ANG_FFT_CPLX_W-1:0] in_data0,
    input  wire [`ANG_FFT_CPLX_W-1:0] in_data1,
    output wire [          TAG_W-1:0] out_tag,
    output wire [`ANG_FFT_CPLX_W-1:0] out_data0,
    output wire [`ANG_FFT_CPLX_W-1:0] out_data1
);

  localparam W = `ANG_FFT_W;
  localparam CW = `ANG_FFT_CPLX_W;
  localparam TW_W = `ANG_TW_W;
  localparam TW_SPLIT = TW_W / 2;
  localparam DIFF_LOW_W = 13;
  localparam PARTS = 4;
  localparam PART_PROD_W = DIFF_LOW_W + TW_SPLIT + 2;
  localparam SUM_W = W + TW_W + 1;
  localparam HALF_LOG2 = $clog2(HALF);
  localparam COUNT_W = (HALF_LOG2 > 0) ? HALF_LOG2 : 1;
  localparam TW_SHIFT = `ANG_TW_IDX_W - HALF_LOG2;
  localparam signed [SUM_W-1:0] ROUND = 1 << 15;

  integer k;

  // Butterfly inputs
  wire [TAG_W-1:0] pair_tag;
  wire [   CW-1:0] pair_a;
  wire [   CW-1:0] pair_b;

  generate
    if (COMMUTE != 0) begin : g_commute
      reg  [HALF_LOG2:0] token_count_reg;
      wire               in_valid = in_tag[0];
      wire               second = in_valid && token_count_reg[HALF_LOG2];
      wire [  TAG_W-1:0] held_tag;
      wire [     CW-1:0] held_data;
      wire [  TAG_W-1:0] early_tag;
      wire [     CW-1:0] early_data;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          token_count_reg <= {(HALF_LOG2 + 1) {1'b0}};
        end else if (in_valid) begin
          token_count_reg <= token_count_reg + 1'b1;
        end
      end

      // Lane 1 held for the block's second half
      anm_angle_fft_delay #(
          .WIDTH(CW),
          .TAG_W(TAG_W),
          .DEPTH(HALF)
      ) u_lower (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .in_tag  (in_tag),
          .in_data (in_data1),
          .out_tag (held_tag),
          .out_data(held_data)
      );

      // Lane 0 pairs with the value HALF tokens later
      anm_angle_fft_delay #(
          .WIDTH(CW),
          .TAG_W(TAG_W),
          .DEPTH(HALF)
      ) u_upper (
          .clk     (clk),
          .rst_n   (rst_n),
          .clear   (clear),
          .in_tag  (second ? held_tag : in_tag),
          .in_data (second ? held_data : in_data0),
          .out_tag (early_tag),
          .out_data(early_data)
      );

      assign pair_tag = use_feed ? feed_tag : early_tag;
      assign pair_a   = use_feed ? feed_data0 : early_data;
      assign pair_b   = use_feed ? feed_data1 : (second ? in_data0 : held_data);
    end else begin : g_feed
      /* verilator lint_off UNUSEDSIGNAL */
      // The first stage of a chain only ever takes the feed
      wire [TAG_W-1:0] unused_tag = in_tag;
      wire [CW-1:0] unused_data0 = in_data0;
      wire [CW-1:0] unused_data1 = in_data1;
      /* verilator lint_on UNUSEDSIGNAL */
      assign pair_tag = use_feed ? feed_tag : {TAG_W{1'b0}};
      assign pair_a   = feed_data0;
      assign pair_b   = feed_data1;
    end
  endgenerate

  // Twiddle index of the butterfly, (i mod HALF) * 64 / HALF
  wire [`ANG_TW_IDX_W-1:0] tw_index;

  generate
    if (HALF_LOG2 > 0) begin : g_index
      reg [COUNT_W-1:0] pair_count_reg;

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          pair_count_reg <= {COUNT_W{1'b0}};
        end else if (pair_tag[0]) begin
          pair_count_reg <= pair_count_reg + 1'b1;
        end
      end

      assign tw_index = {pair_count_reg, {TW_SHIFT{1'b0}}};
    end else begin : g_zero
      assign tw_index = {`ANG_TW_IDX_W{1'b0}};
    end
  endgenerate

  wire signed [TW_W-1:0] tw_c;
  wire signed [TW_W-1:0] tw_s;

  anm_angle_twiddle u_twiddle (
      .index(tw_index),
      .wc   (tw_c),
      .ws   (tw_s)
  );

  // Stage 1: sum and difference
  wire [W-1:0] a_re = pair_a[W-1:0];
  wire [W-1:0] a_im = pair_a[CW-1:W];
  wire [W-1:0] b_re = pair_b[W-1:0];
  wire [W-1:0] b_im = pair_b[CW-1:W];

  reg [TAG_W-1:0] s1_tag_reg;
  reg [CW-1:0] s1_sum_reg;
  reg signed [W-1:0] s1_diff_re_reg;
  reg signed [W-1:0] s1_diff_im_reg;
  always @(posedge clk) begin
    s1_sum_reg     <= {a_im + b_im, a_re + b_re};
    s1_diff_re_reg <= a_re - b_re;
    s1_diff_im_reg <= a_im - b_im;
  end

  // With four or more butterflies a block, each difference gets its own copy
  // of the twiddle, so that a twiddle bit drives the partial products of one
  // multiplier pair only. Smaller stages have at most two twiddles, which
  // synthesis folds into the products, so they keep one copy.
  wire signed [TW_W-1:0] wc_re;
  wire signed [TW_W-1:0] ws_re;
  wire signed [TW_W-1:0] wc_im;
  wire signed [TW_W-1:0] ws_im;

  generate
    if (HALF >= 4) begin : g_tw_copies
      (* keep *) reg [TW_W-1:0] s1_wc_re_reg;
      (* keep *) reg [TW_W-1:0] s1_ws_re_reg;
      (* keep *) reg [TW_W-1:0] s1_wc_im_reg;
      (* keep *) reg [TW_W-1:0] s1_ws_im_reg;

      always @(posedge clk) begin
        s1_wc_re_reg <= tw_c;
        s1_ws_re_reg <= tw_s;
        s1_wc_im_reg <= tw_c;
        s1_ws_im_reg <= tw_s;
      end

      assign wc_re = s1_wc_re_reg;
      assign ws_re = s1_ws_re_reg;
      assign wc_im = s1_wc_im_reg;
      assign ws_im = s1_ws_im_reg;
    end else begin : g_tw_shared
      reg signed [TW_W-1:0] s1_wc_reg;
      reg signed [TW_W-1:0] s1_ws_reg;

      always @(posedge clk) begin
        s1_wc_reg <= tw_c;
        s1_ws_reg <= tw_s;
      end

      assign wc_re = s1_wc_reg;
      assign ws_re = s1_ws_reg;
      assign wc_im = s1_wc_reg;
      assign ws_im = s1_ws_reg;
    end
  endgenerate

  // Stage 2: products of both halves of each difference with both halves of
  // each twiddle, so that no multiplier is wider than 14 x 10 bits. A
  // difference d is D_HIGH*2^13 + D_LOW and a twiddle w is W_HIGH*2^9 +
  // W_LOW, the high halves signed and the low halves unsigned. Products of
  // the whole difference missed the clock behind the recoding of the
  // twiddle, whose bits each drove a row 25 bits wide.
  function signed [DIFF_LOW_W:0] diff_half;
    input [W-1:0] value;
    input integer half;
    begin
      if (half == 0) begin
        diff_half = {1'b0, value[DIFF_LOW_W-1:0]};
      end else begin
        diff_half = {{(2 * DIFF_LOW_W + 1 - W) {value[W-1]}}, value[W-1:DIFF_LOW_W]};
      end
    end
  endfunction

  function signed [TW_SPLIT:0] tw_half;
    input [TW_W-1:0] value;
    input integer half;
    begin
      if (half == 0) begin
        tw_half = {1'b0, value[TW_SPLIT-1:0]};
      end else begin
        tw_half = {{(2 * TW_SPLIT + 1 - TW_W) {value[TW_W-1]}}, value[TW_W-1:TW_SPLIT]};
      end
    end
  endfunction

  reg [TAG_W-1:0] s2_tag_reg;
  reg [CW-1:0] s2_sum_reg;
  reg signed [PART_PROD_W-1:0] s2_re_c_reg[0:PARTS-1];
  reg signed [PART_PROD_W-1:0] s2_im_s_reg[0:PARTS-1];
  reg signed [PART_PROD_W-1:0] s2_im_c_reg[0:PARTS-1];
  reg signed [PART_PROD_W-1:0] s2_re_s_reg[0:PARTS-1];

  // Part 2*i+j is half i of the difference times half j of the twiddle
  always @(posedge clk) begin
    s2_sum_reg <= s1_sum_reg;
    for (k = 0; k < PARTS; k = k + 1) begin
      s2_re_c_reg[k] <= diff_half(s1_diff_re_reg, k / 2) * tw_half(wc_re, k % 2);
      s2_im_s_reg[k] <= diff_half(s1_diff_im_reg, k / 2) * tw_half(ws_im, k % 2);
      s2_im_c_reg[k] <= diff_half(s1_diff_im_reg, k / 2) * tw_half(wc_im, k % 2);
      s2_re_s_reg[k] <= diff_half(s1_diff_re_reg, k / 2) * tw_half(ws_re, k % 2);
    end
  end

  // Stage 3: the partial products and the rounding constant summed, then
  // the shift. The result fits 25 bits, so the top bits of the sums are
  // never read.
  function [SUM_W-1:0] placed;
    input [PART_PROD_W-1:0] product;
    input integer part;
    begin
      placed = {{(SUM_W - PART_PROD_W) {product[PART_PROD_W-1]}}, product} <<
          ((part / 2) * DIFF_LOW_W + (part % 2) * TW_SPLIT);
    end
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  reg [SUM_W-1:0] round_re;
  reg [SUM_W-1:0] round_im;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    round_re = ROUND;
    round_im = ROUND;
    for (k = 0; k < PARTS; k = k + 1) begin
      round_re = round_re + placed(s2_re_c_reg[k], k) + placed(s2_im_s_reg[k], k);
      round_im = round_im + placed(s2_im_c_reg[k], k) - placed(s2_re_s_reg[k], k);
    end
  end

  reg [TAG_W-1:0] s3_tag_reg;
  reg [CW-1:0] s3_sum_reg;
  reg [CW-1:0] s3_twiddled_reg;

  always @(posedge clk) begin
    s3_sum_reg      <= s2_sum_reg;
    s3_twiddled_reg <= {round_im[W+15:16], round_re[W+15:16]};
  end

  // Tags
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_tag_reg <= {TAG_W{1'b0}};
      s2_tag_reg <= {TAG_W{1'b0}};
      s3_tag_reg <= {TAG_W{1'b0}};
    end else begin
      s1_tag_reg <= pair_tag;
      s2_tag_reg <= s1_tag_reg;
      s3_tag_reg <= s2_tag_reg;
    end
  end

  assign out_tag   = s3_tag_reg;
  assign out_data0 = s3_sum_reg;
  assign out_data1 = s3_twiddled_reg;

endmodule
