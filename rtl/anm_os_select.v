// Rank select and k'-smallest sum of one look
//
// A training entry is a live slot whose distance from the lead column falls
// outside the guard band and CUT. A running count over the sorted slots ranks
// the training entries, so the one ranked k' is the k'-th smallest value and
// those ranked up to k' make the sum. The count and the pick take a stage
// each. The adder tree then adds two levels a stage twice, reduces the five
// partial sums left to a sum and a carry word without carry chains, and
// makes the one final add. The last stage holds its result until the next CUT.

`include "anm_defs.vh"

module anm_os_select #(
    parameter DATA_W = `ANM_POWER_W,
    parameter SLOTS  = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_GR + 1,
    parameter TAG_W  = 7,
    parameter CNT_W  = `ANM_NIDX_W,
    parameter SUM_W  = `ANM_CMLD_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    in_valid,
    input  wire [       TAG_W-1:0] in_tag,
    input  wire [       CNT_W-1:0] in_n,
    input  wire [       CNT_W-1:0] in_kp,
    input  wire [       TAG_W-1:0] train_end,
    input  wire [       TAG_W-1:0] guard_end,
    input  wire [SLOTS*DATA_W-1:0] value_flat,
    input  wire [ SLOTS*TAG_W-1:0] tag_flat,
    input  wire [       SLOTS-1:0] live,
    output reg                     out_valid_reg,
    output reg  [      DATA_W-1:0] kth_reg,
    output reg  [       CNT_W-1:0] n_reg,
    output reg  [       CNT_W-1:0] kp_reg,
    output reg  [       SUM_W-1:0] sum_reg
);

  localparam LEVELS = $clog2(SLOTS);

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

  reg                    s1_valid_reg;
  reg [SLOTS*DATA_W-1:0] s1_value_reg;
  reg [ SLOTS*CNT_W-1:0] s1_rank_reg;
  reg [       SLOTS-1:0] s1_train_reg;
  reg [       CNT_W-1:0] s1_n_reg;
  reg [       CNT_W-1:0] s1_kp_reg;

  always @(posedge clk) begin
    s1_value_reg <= value_flat;
    s1_rank_reg  <= rank[LEVELS*SLOTS*CNT_W+:SLOTS*CNT_W];
    s1_train_reg <= train;
    s1_n_reg     <= in_n;
    s1_kp_reg    <= in_kp;
  end

  // Stage 2: pick rank k', mask ranks above k'
  reg  [      DATA_W-1:0] kth;
  wire [SLOTS*DATA_W-1:0] kept_flat;
  wire [       SLOTS-1:0] pick;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_pick
      wire [CNT_W-1:0] entry_rank = s1_rank_reg[i*CNT_W+:CNT_W];
      assign pick[i] = s1_train_reg[i] & (entry_rank == s1_kp_reg);
      assign kept_flat[i*DATA_W+:DATA_W] =
          (s1_train_reg[i] & (entry_rank <= s1_kp_reg)) ? s1_value_reg[i*DATA_W+:DATA_W] : {DATA_W{1'b0}};
    end
  endgenerate

  always @* begin
    kth = {DATA_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      kth = kth | ({DATA_W{pick[slot]}} & s1_value_reg[slot*DATA_W+:DATA_W]);
    end
  end

  reg                    s2_valid_reg;
  reg [SLOTS*DATA_W-1:0] s2_kept_reg;
  reg [      DATA_W-1:0] s2_kth_reg;
  reg [       CNT_W-1:0] s2_n_reg;
  reg [       CNT_W-1:0] s2_kp_reg;

  always @(posedge clk) begin
    s2_kept_reg <= kept_flat;
    s2_kth_reg  <= kth;
    s2_n_reg    <= s1_n_reg;
    s2_kp_reg   <= s1_kp_reg;
  end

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

  reg              s3_valid_reg;
  reg [ C2*W2-1:0] s3_sum_reg;
  reg [DATA_W-1:0] s3_kth_reg;
  reg [ CNT_W-1:0] s3_n_reg;
  reg [ CNT_W-1:0] s3_kp_reg;

  always @(posedge clk) begin
    s3_sum_reg <= level2;
    s3_kth_reg <= s2_kth_reg;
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

  reg              s4_valid_reg;
  reg [ C4*W4-1:0] s4_sum_reg;
  reg [DATA_W-1:0] s4_kth_reg;
  reg [ CNT_W-1:0] s4_n_reg;
  reg [ CNT_W-1:0] s4_kp_reg;

  always @(posedge clk) begin
    s4_sum_reg <= level4;
    s4_kth_reg <= s3_kth_reg;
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
  reg [DATA_W-1:0] s5_kth_reg;
  reg [CNT_W-1:0] s5_n_reg;
  reg [CNT_W-1:0] s5_kp_reg;

  always @(posedge clk) begin
    s5_sum_reg   <= sum_c;
    s5_carry_reg <= carry_c;
    s5_kth_reg   <= s4_kth_reg;
    s5_n_reg     <= s4_n_reg;
    s5_kp_reg    <= s4_kp_reg;
  end

  // Stage 6: the final add, held until the next CUT
  always @(posedge clk) begin
    if (s5_valid_reg) begin
      sum_reg <= s5_sum_reg + s5_carry_reg;
      kth_reg <= s5_kth_reg;
      n_reg   <= s5_n_reg;
      kp_reg  <= s5_kp_reg;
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
      out_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg  <= in_valid;
      s2_valid_reg  <= s1_valid_reg;
      s3_valid_reg  <= s2_valid_reg;
      s4_valid_reg  <= s3_valid_reg;
      s5_valid_reg  <= s4_valid_reg;
      out_valid_reg <= s5_valid_reg;
    end
  end

endmodule
