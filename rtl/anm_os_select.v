// Rank select and k'-smallest sum of one look
//
// A running count over the sorted slots ranks the training entries, the live
// slots outside the guard band and CUT. We pick the entries ranked k'-T to k'
// into lanes for the split against the T sorted Doppler words, and an adder
// tree sums those ranked up to k'-T. The last stage adds the words the split
// takes and holds the result until the next CUT.

`include "anm_defs.vh"

module anm_os_select #(
    parameter DATA_W = `ANM_POWER_W,
    parameter SLOTS  = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_GR + 1,
    parameter TAG_W  = 7,
    parameter CNT_W  = `ANM_NIDX_W,
    parameter SUM_W  = `ANM_CMLD_W,
    parameter MAX_T  = 2 * `ANM_MAX_TD,
    parameter T_W    = 5
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        clear,
    // The job has Doppler words, static for a job
    input  wire                        two_d,
    input  wire                        in_valid,
    input  wire [           TAG_W-1:0] in_tag,
    input  wire [           CNT_W-1:0] in_n,
    input  wire [           CNT_W-1:0] in_range_n,
    input  wire [           CNT_W-1:0] in_kp,
    input  wire [             T_W-1:0] in_doppler_count,
    input  wire [           TAG_W-1:0] train_end,
    input  wire [           TAG_W-1:0] guard_end,
    input  wire [    SLOTS*DATA_W-1:0] value_flat,
    input  wire [     SLOTS*TAG_W-1:0] tag_flat,
    input  wire [           SLOTS-1:0] live,
    // Sorted Doppler keys of the CUT in the input stage, two cycles late
    input  wire [MAX_T*(DATA_W+1)-1:0] doppler_flat,
    output reg                         out_valid_reg,
    output reg  [          DATA_W-1:0] kth_reg,
    output reg  [           CNT_W-1:0] n_reg,
    output reg  [           CNT_W-1:0] kp_reg,
    output reg  [           SUM_W-1:0] sum_reg
);

  localparam LEVELS = $clog2(SLOTS);
  localparam LANES = MAX_T + 1;

  // Adder tree shape
  localparam C1 = (SLOTS + 1) / 2;
  localparam C2 = (C1 + 1) / 2;
  localparam C3 = (C2 + 1) / 2;
  localparam C4 = (C3 + 1) / 2;
  localparam CSA_TERMS = 5;
  localparam W1 = (DATA_W + 1 < SUM_W) ? DATA_W + 1 : SUM_W;
  localparam W2 = (DATA_W + 2 < SUM_W) ? DATA_W + 2 : SUM_W;
  localparam W3 = (DATA_W + 3 < SUM_W) ? DATA_W + 3 : SUM_W;
  localparam W4 = (DATA_W + 4 < SUM_W) ? DATA_W + 4 : SUM_W;

  genvar i;
  genvar level;
  genvar lane;
  integer                              slot;

  // Stage 1: training entries and their rank
  wire    [                 SLOTS-1:0] train;
  wire    [(LEVELS+1)*SLOTS*CNT_W-1:0] rank;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_train
      wire [TAG_W-1:0] offset = in_tag - tag_flat[i*TAG_W+:TAG_W];
      assign train[i] = live[i] & ((offset < train_end) | (offset > guard_end));
      assign rank[i*CNT_W+:CNT_W] = {{(CNT_W - 1) {1'b0}}, train[i]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : g_rank
      for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
        if (i >= (1 << level)) begin : g_add
          assign rank[((level+1)*SLOTS+i)*CNT_W+:CNT_W] =
              rank[(level*SLOTS+i)*CNT_W+:CNT_W] + rank[(level*SLOTS+i-(1<<level))*CNT_W+:CNT_W];
        end else begin : g_pass
          assign rank[((level+1)*SLOTS+i)*CNT_W+:CNT_W] = rank[(level*SLOTS+i)*CNT_W+:CNT_W];
        end
      end
    end
  endgenerate

  reg                     s1_valid_reg;
  reg  [SLOTS*DATA_W-1:0] s1_value_reg;
  reg  [ SLOTS*CNT_W-1:0] s1_rank_reg;
  reg  [       SLOTS-1:0] s1_train_reg;
  reg  [       CNT_W-1:0] s1_n_reg;
  reg  [       CNT_W-1:0] s1_range_n_reg;
  reg  [       CNT_W-1:0] s1_kp_reg;
  reg  [       CNT_W-1:0] s1_limit_reg;
  reg  [         T_W-1:0] s1_count_reg;

  // The tree sums the ranks up to k'-T, none when k' is at most T
  wire [       CNT_W-1:0] in_count = {{(CNT_W - T_W) {1'b0}}, in_doppler_count};
  wire [       CNT_W-1:0] in_limit = (in_kp > in_count) ? in_kp - in_count : {CNT_W{1'b0}};

  always @(posedge clk) begin
    s1_value_reg   <= value_flat;
    s1_rank_reg    <= rank[LEVELS*SLOTS*CNT_W+:SLOTS*CNT_W];
    s1_train_reg   <= train;
    s1_n_reg       <= in_n;
    s1_range_n_reg <= in_range_n;
    s1_kp_reg      <= in_kp;
    s1_limit_reg   <= in_limit;
    s1_count_reg   <= in_doppler_count;
  end

  // Stage 2: lane i takes the entry ranked k'-i, the tree the ranks up to
  // the limit. A rank that no entry holds leaves its lane at zero, and so
  // does every lane past the first in a job without Doppler words.
  reg  [LANES*DATA_W-1:0] lane_flat;
  wire [SLOTS*DATA_W-1:0] kept_flat;
  wire [ SLOTS*LANES-1:0] pick;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_pick
      wire [CNT_W-1:0] entry_rank = s1_rank_reg[i*CNT_W+:CNT_W];
      wire [CNT_W-1:0] gap = s1_kp_reg - entry_rank;
      for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
        if (lane == 0) begin : g_range
          assign pick[i*LANES+lane] = s1_train_reg[i] & (gap == lane);
        end else begin : g_doppler
          assign pick[i*LANES+lane] = s1_train_reg[i] & (gap == lane) & two_d;
        end
      end
      assign kept_flat[i*DATA_W+:DATA_W] =
          (s1_train_reg[i] & (entry_rank <= s1_limit_reg)) ? s1_value_reg[i*DATA_W+:DATA_W] : {DATA_W{1'b0}};
    end
  endgenerate

  integer lane_index;

  always @* begin
    lane_flat = {LANES * DATA_W{1'b0}};
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        lane_flat[lane_index*DATA_W+:DATA_W] = lane_flat[lane_index*DATA_W+:DATA_W] |
            ({DATA_W{pick[slot*LANES+lane_index]}} & s1_value_reg[slot*DATA_W+:DATA_W]);
      end
    end
  end

  reg                    s2_valid_reg;
  reg [SLOTS*DATA_W-1:0] s2_kept_reg;
  reg [LANES*DATA_W-1:0] s2_lane_reg;
  reg [       CNT_W-1:0] s2_n_reg;
  reg [       CNT_W-1:0] s2_range_n_reg;
  reg [       CNT_W-1:0] s2_kp_reg;
  reg [         T_W-1:0] s2_count_reg;

  always @(posedge clk) begin
    s2_kept_reg    <= kept_flat;
    s2_lane_reg    <= lane_flat;
    s2_n_reg       <= s1_n_reg;
    s2_range_n_reg <= s1_range_n_reg;
    s2_kp_reg      <= s1_kp_reg;
    s2_count_reg   <= s1_count_reg;
  end

  // Stages 3 to 6 of the split
  wire [DATA_W-1:0] split_kth;
  wire [ SUM_W-1:0] split_sum;
  wire [ SUM_W-1:0] split_carry;

  anm_os_split #(
      .DATA_W(DATA_W),
      .MAX_T (MAX_T),
      .T_W   (T_W),
      .CNT_W (CNT_W),
      .SUM_W (SUM_W)
  ) u_split (
      .clk          (clk),
      .two_d        (two_d),
      .lane_flat    (s2_lane_reg),
      .doppler_flat (doppler_flat),
      .doppler_count(s2_count_reg),
      .kp           (s2_kp_reg),
      .range_n      (s2_range_n_reg),
      .kth_reg      (split_kth),
      .sum_reg      (split_sum),
      .carry_reg    (split_carry)
  );

  // Stage 3: levels 1 and 2
  wire [C1*W1-1:0] level1;
  wire [C2*W2-1:0] level2;

  anm_os_pair_sum #(
      .IN_COUNT(SLOTS),
      .IN_W    (DATA_W),
      .OUT_W   (W1)
  ) u_level1 (
      .in_flat (s2_kept_reg),
      .out_flat(level1)
  );

  anm_os_pair_sum #(
      .IN_COUNT(C1),
      .IN_W    (W1),
      .OUT_W   (W2)
  ) u_level2 (
      .in_flat (level1),
      .out_flat(level2)
  );

  reg             s3_valid_reg;
  reg [C2*W2-1:0] s3_sum_reg;
  reg [CNT_W-1:0] s3_n_reg;
  reg [CNT_W-1:0] s3_kp_reg;

  always @(posedge clk) begin
    s3_sum_reg <= level2;
    s3_n_reg   <= s2_n_reg;
    s3_kp_reg  <= s2_kp_reg;
  end

  // Stage 4: levels 3 and 4
  wire [C3*W3-1:0] level3;
  wire [C4*W4-1:0] level4;

  anm_os_pair_sum #(
      .IN_COUNT(C2),
      .IN_W    (W2),
      .OUT_W   (W3)
  ) u_level3 (
      .in_flat (s3_sum_reg),
      .out_flat(level3)
  );

  anm_os_pair_sum #(
      .IN_COUNT(C3),
      .IN_W    (W3),
      .OUT_W   (W4)
  ) u_level4 (
      .in_flat (level3),
      .out_flat(level4)
  );

  reg             s4_valid_reg;
  reg [C4*W4-1:0] s4_sum_reg;
  reg [CNT_W-1:0] s4_n_reg;
  reg [CNT_W-1:0] s4_kp_reg;

  always @(posedge clk) begin
    s4_sum_reg <= level4;
    s4_n_reg   <= s3_n_reg;
    s4_kp_reg  <= s3_kp_reg;
  end

  // Stage 5: carry-save reduction of the partial sums left. The total fits
  // SUM_W bits, so the words are kept modulo 2^SUM_W and the carries out of
  // the top are dropped.
  wire [SUM_W-1:0] term[0:CSA_TERMS-1];

  generate
    for (i = 0; i < CSA_TERMS; i = i + 1) begin : g_term
      if (i < C4 && W4 < SUM_W) begin : g_pad
        assign term[i] = {{(SUM_W - W4) {1'b0}}, s4_sum_reg[i*W4+:W4]};
      end else if (i < C4) begin : g_same
        assign term[i] = s4_sum_reg[i*W4+:SUM_W];
      end else begin : g_unused
        assign term[i] = {SUM_W{1'b0}};
      end
    end
  endgenerate

  wire [SUM_W-1:0] sum_a = term[0] ^ term[1] ^ term[2];
  wire [SUM_W-1:0] carry_a = ((term[0] & term[1]) | (term[0] & term[2]) | (term[1] & term[2])) << 1;
  wire [SUM_W-1:0] sum_b = sum_a ^ carry_a ^ term[3];
  wire [SUM_W-1:0] carry_b = ((sum_a & carry_a) | (sum_a & term[3]) | (carry_a & term[3])) << 1;
  wire [SUM_W-1:0] sum_c = sum_b ^ carry_b ^ term[4];
  wire [SUM_W-1:0] carry_c = ((sum_b & carry_b) | (sum_b & term[4]) | (carry_b & term[4])) << 1;

  reg s5_valid_reg;
  reg [SUM_W-1:0] s5_sum_reg;
  reg [SUM_W-1:0] s5_carry_reg;
  reg [CNT_W-1:0] s5_n_reg;
  reg [CNT_W-1:0] s5_kp_reg;

  always @(posedge clk) begin
    s5_sum_reg   <= sum_c;
    s5_carry_reg <= carry_c;
    s5_n_reg     <= s4_n_reg;
    s5_kp_reg    <= s4_kp_reg;
  end

  // Stage 6: the range sum
  reg             s6_valid_reg;
  reg [SUM_W-1:0] s6_range_sum_reg;
  reg [CNT_W-1:0] s6_n_reg;
  reg [CNT_W-1:0] s6_kp_reg;

  always @(posedge clk) begin
    s6_range_sum_reg <= s5_sum_reg + s5_carry_reg;
    s6_n_reg         <= s5_n_reg;
    s6_kp_reg        <= s5_kp_reg;
  end

  // Stage 7: the words the split takes join the range sum, held until the
  // next CUT
  wire [SUM_W-1:0] total_sum = s6_range_sum_reg ^ split_sum ^ split_carry;
  wire [SUM_W-1:0] total_carry = ((s6_range_sum_reg & split_sum) | (s6_range_sum_reg & split_carry) |
      (split_sum & split_carry)) << 1;

  always @(posedge clk) begin
    if (s6_valid_reg) begin
      sum_reg <= total_sum + total_carry;
      kth_reg <= split_kth;
      n_reg   <= s6_n_reg;
      kp_reg  <= s6_kp_reg;
    end
  end

  // Stage valids
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      s1_valid_reg  <= 1'b0;
      s2_valid_reg  <= 1'b0;
      s3_valid_reg  <= 1'b0;
      s4_valid_reg  <= 1'b0;
      s5_valid_reg  <= 1'b0;
      s6_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= in_valid;
      s2_valid_reg  <= s1_valid_reg;
      s3_valid_reg  <= s2_valid_reg;
      s4_valid_reg  <= s3_valid_reg;
      s5_valid_reg  <= s4_valid_reg;
      s6_valid_reg  <= s5_valid_reg;
      out_valid_reg <= s6_valid_reg;
    end
  end

endmodule
