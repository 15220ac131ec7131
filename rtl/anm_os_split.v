// Rank k' of the union of the range and Doppler lists of one look
//
// Split j takes the j smallest Doppler words and the k'-j smallest range
// words, and is right when no word left out is below a word taken. We test
// every split at once, take the lowest right one and answer with the larger
// of its last words. For the sum we add the range lanes and Doppler words that
// the split takes beyond rank k'-T, and the select adds the range words up to
// that rank.

`include "anm_defs.vh"

module anm_os_split #(
    parameter DATA_W = `ANM_POWER_W,
    parameter MAX_T  = 2 * `ANM_MAX_TD,
    parameter T_W    = 5,
    parameter CNT_W  = `ANM_KP_W,
    parameter SUM_W  = `ANM_CMLD_W
) (
    input  wire                        clk,
    // The job has Doppler words, static for a job
    input  wire                        two_d,
    // Lane i holds the range word ranked k'-i
    input  wire [(MAX_T+1)*DATA_W-1:0] lane_flat,
    // Doppler keys, sorted
    input  wire [MAX_T*(DATA_W+1)-1:0] doppler_flat,
    input  wire [             T_W-1:0] doppler_count,
    input  wire [           CNT_W-1:0] kp,
    input  wire [           CNT_W-1:0] range_n,
    output reg  [          DATA_W-1:0] kth_reg,
    output reg  [           SUM_W-1:0] sum_reg,
    output reg  [           SUM_W-1:0] carry_reg
);

  localparam SPLITS = MAX_T + 1;
  localparam KEY_W = DATA_W + 2;
  localparam TERMS = 2 * MAX_T;
  localparam C1 = (TERMS + 1) / 2;
  localparam C2 = (C1 + 1) / 2;
  localparam C3 = (C2 + 1) / 2;
  localparam CSA_TERMS = 4;
  localparam W1 = DATA_W + 1;
  localparam W2 = DATA_W + 2;
  localparam W3 = DATA_W + 3;

  genvar j;
  genvar i;

  // Inputs of the tests against the Doppler words, zero in a job without
  // them, so only split 0 can be right there and the other tests hold. Lanes
  // past the first are already zero in such a job.
  wire [CNT_W-1:0] kp_held = two_d ? kp : {CNT_W{1'b0}};
  wire [CNT_W-1:0] range_n_held = two_d ? range_n : {CNT_W{1'b0}};
  wire [DATA_W-1:0] lane_held = two_d ? lane_flat[DATA_W-1:0] : {DATA_W{1'b0}};

  // Compare keys. A missing rank carries a flag above the word, so a rank
  // below 1 sorts under every word and a rank past the list over every word,
  // saturated words included. They meet only the Doppler words.
  wire [SPLITS*KEY_W-1:0] range_key;
  wire [MAX_T*KEY_W-1:0] doppler_key;

  generate
    for (j = 0; j < SPLITS; j = j + 1) begin : g_range_key
      wire below = ({{(32 - CNT_W) {1'b0}}, kp_held} <= j);
      wire above = ({{(32 - CNT_W) {1'b0}}, kp_held} > {{(32 - CNT_W) {1'b0}}, range_n_held} + j);
      wire [DATA_W-1:0] lane_word = (j == 0) ? lane_held : lane_flat[j*DATA_W+:DATA_W];
      assign range_key[j*KEY_W+:KEY_W] = {above, ~below, lane_word};
    end

    for (j = 0; j < MAX_T; j = j + 1) begin : g_doppler_key
      wire [DATA_W:0] entry = doppler_flat[j*(DATA_W+1)+:DATA_W+1];
      assign doppler_key[j*KEY_W+:KEY_W] = {entry[DATA_W], 1'b1, entry[DATA_W-1:0]};
    end
  endgenerate

  // Stage 3: split tests. Doppler word t (from 1) is doppler_key entry t-1.
  wire [       SPLITS-1:0] split_ok;
  wire [SPLITS*DATA_W-1:0] candidate;

  generate
    for (j = 0; j < SPLITS; j = j + 1) begin : g_split
      wire [KEY_W-1:0] last_range = range_key[j*KEY_W+:KEY_W];
      wire [CNT_W-1:0] split_kp = (j == 0) ? kp : kp_held;
      wire [CNT_W-1:0] split_range_n = (j == 0) ? range_n : range_n_held;
      wire range_enough = ({{(32 - CNT_W) {1'b0}}, split_range_n} + j >=
          {{(32 - CNT_W) {1'b0}}, split_kp});
      wire possible;
      wire doppler_fits;
      wire range_fits;

      if (j == 0) begin : g_none
        assign possible = range_enough;
        assign doppler_fits = 1'b1;
        assign candidate[j*DATA_W+:DATA_W] = lane_flat[j*DATA_W+:DATA_W];
      end else begin : g_some
        wire [KEY_W-1:0] last_doppler = doppler_key[(j-1)*KEY_W+:KEY_W];
        assign possible = ({{(32 - T_W) {1'b0}}, doppler_count} >= j) &&
            ({{(32 - CNT_W) {1'b0}}, kp_held} >= j) && range_enough;
        assign doppler_fits = (last_doppler <= range_key[(j-1)*KEY_W+:KEY_W]);
        wire doppler_last = (last_range <= last_doppler);
        assign candidate[j*DATA_W+:DATA_W] =
            doppler_last ? last_doppler[DATA_W-1:0] : lane_flat[j*DATA_W+:DATA_W];
      end

      if (j == MAX_T) begin : g_all
        assign range_fits = 1'b1;
      end else begin : g_next
        assign range_fits = ({{(32 - T_W) {1'b0}}, doppler_count} <= j) ||
            (last_range <= doppler_key[j*KEY_W+:KEY_W]);
      end

      assign split_ok[j] = possible & doppler_fits & range_fits;
    end
  endgenerate

  // Lowest right split, as a one-hot and as the splits at or below it
  wire [ MAX_T-1:0] ok_seen;
  wire [SPLITS-1:0] first;

  assign ok_seen[0] = split_ok[0];
  assign first[0]   = split_ok[0];

  generate
    for (j = 1; j < SPLITS; j = j + 1) begin : g_first
      if (j < MAX_T) begin : g_seen
        assign ok_seen[j] = ok_seen[j-1] | split_ok[j];
      end
      assign first[j] = split_ok[j] & ~ok_seen[j-1];
    end
  endgenerate

  reg [SPLITS-1:0] s3_first_reg;
  reg [MAX_T-1:0] s3_seen_reg;
  reg s3_any_reg;
  reg [SPLITS*DATA_W-1:0] s3_candidate_reg;
  reg [MAX_T*DATA_W-1:0] s3_range_reg;
  reg [MAX_T*DATA_W-1:0] s3_doppler_reg;
  reg [T_W-1:0] s3_count_reg;
  integer word;

  always @(posedge clk) begin
    s3_first_reg     <= first;
    s3_seen_reg      <= ok_seen & {MAX_T{two_d}};
    s3_any_reg       <= two_d & (|split_ok);
    s3_candidate_reg <= candidate;
    s3_range_reg     <= {lane_flat[MAX_T*DATA_W-1:DATA_W], lane_held};
    for (word = 0; word < MAX_T; word = word + 1) begin
      s3_doppler_reg[word*DATA_W+:DATA_W] <= doppler_key[word*KEY_W+:DATA_W];
    end
    s3_count_reg <= doppler_count;
  end

  // Stage 4: the answer of the split and the words it takes. Range lane i is
  // taken past rank k'-T when i is below T and at or above the split,
  // Doppler word t when t is at most the split.
  reg  [      DATA_W-1:0] kth;
  wire [TERMS*DATA_W-1:0] terms;

  generate
    for (i = 0; i < MAX_T; i = i + 1) begin : g_take
      wire count_above = ({{(32 - T_W) {1'b0}}, s3_count_reg} > i);
      wire take_range = count_above & s3_seen_reg[i];
      wire take_doppler = count_above & s3_any_reg & ~s3_seen_reg[i];
      assign terms[i*DATA_W+:DATA_W] = take_range ? s3_range_reg[i*DATA_W+:DATA_W] : {DATA_W{1'b0}};
      assign terms[(MAX_T+i)*DATA_W+:DATA_W] =
          take_doppler ? s3_doppler_reg[i*DATA_W+:DATA_W] : {DATA_W{1'b0}};
    end
  endgenerate

  integer split;

  always @* begin
    kth = {DATA_W{1'b0}};
    for (split = 0; split < SPLITS; split = split + 1) begin
      kth = kth | ({DATA_W{s3_first_reg[split]}} & s3_candidate_reg[split*DATA_W+:DATA_W]);
    end
  end

  wire [C1*W1-1:0] level1;

  anm_os_pair_sum #(
      .IN_COUNT(TERMS),
      .IN_W    (DATA_W),
      .OUT_W   (W1)
  ) u_level1 (
      .in_flat (terms),
      .out_flat(level1)
  );

  reg [ C1*W1-1:0] s4_sum_reg;
  reg [DATA_W-1:0] s4_kth_reg;

  always @(posedge clk) begin
    s4_sum_reg <= level1;
    s4_kth_reg <= kth;
  end

  // Stage 5: levels 2 and 3
  wire [C2*W2-1:0] level2;
  wire [C3*W3-1:0] level3;

  anm_os_pair_sum #(
      .IN_COUNT(C1),
      .IN_W    (W1),
      .OUT_W   (W2)
  ) u_level2 (
      .in_flat (s4_sum_reg),
      .out_flat(level2)
  );

  anm_os_pair_sum #(
      .IN_COUNT(C2),
      .IN_W    (W2),
      .OUT_W   (W3)
  ) u_level3 (
      .in_flat (level2),
      .out_flat(level3)
  );

  reg [ C3*W3-1:0] s5_sum_reg;
  reg [DATA_W-1:0] s5_kth_reg;

  always @(posedge clk) begin
    s5_sum_reg <= level3;
    s5_kth_reg <= s4_kth_reg;
  end

  // Stage 6: the partial sums left as a sum and a carry word, kept modulo
  // 2^SUM_W like the range sum they join
  wire [SUM_W-1:0] term[0:CSA_TERMS-1];

  generate
    for (i = 0; i < CSA_TERMS; i = i + 1) begin : g_term
      if (i < C3) begin : g_used
        assign term[i] = {{(SUM_W - W3) {1'b0}}, s5_sum_reg[i*W3+:W3]};
      end else begin : g_unused
        assign term[i] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  wire [SUM_W-1:0] sum_a = term[0] ^ term[1] ^ term[2];
  wire [SUM_W-1:0] carry_a = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
  wire [SUM_W-1:0] sum_b = sum_a ^ carry_a ^ term[3];
  wire [SUM_W-1:0] carry_b = ((sum_a & carry_a) | (sum_a & term[3]) | (carry_a & term[3])) << 1;

  always @(posedge clk) begin
    sum_reg   <= sum_b;
    carry_reg <= carry_b;
    kth_reg   <= s5_kth_reg;
  end

endmodule
