// Clutter tests and clutter level update
//
// Each look tests CUT*2^32 >= Tc*floor(C/2^16) on its own multiply-compare,
// and the pooled test does the same on the sums over the looks. The update
// C' = C + floor((CUT*2^32 - C)/2^s) is done in 32-bit halves over three
// stages, and a blanked cell takes a zero step so that it keeps C. The tests
// run on their own copies of the CUTs and words, which stay at zero in jobs
// without clutter tests.

`include "anm_defs.vh"

module anm_cmap_update #(
    // Cycles from the inputs to the pass outputs
    parameter PASS_DELAY = 10
) (
    input  wire                                     clk,
    input  wire [              `ANM_CM_SHIFT_W-1:0] shift,
    input  wire [                 `ANM_CM_TC_W-1:0] tc,
    input  wire [  `ANM_MAX_LOOKS*`ANM_CM_TC_W-1:0] look_tc,
    input  wire [               `ANM_MAX_LOOKS-1:0] look_en,
    input  wire [   `ANM_MAX_LOOKS*`ANM_WORD_W-1:0] update_cut,
    input  wire [               `ANM_MAX_LOOKS-1:0] blank,
    input  wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] update_word,
    // Copies for the clutter tests
    input  wire [   `ANM_MAX_LOOKS*`ANM_WORD_W-1:0] test_cut,
    /* verilator lint_off UNUSEDSIGNAL */
    // The tests drop the fraction bits of C
    input  wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] test_word,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] new_word,
    output wire [               `ANM_MAX_LOOKS-1:0] look_pass,
    output wire                                     pool_pass
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam CUT_W = `ANM_WORD_W;
  localparam WORD_W = `ANM_CM_WORD_W;
  localparam HALF_W = WORD_W / 2;
  localparam DIFF_W = WORD_W + 1;
  // The tests use C without its low 16 fraction bits
  localparam C_DROP = 16;
  localparam Z_W = WORD_W - C_DROP;
  localparam PAIR_Z_W = Z_W + 1;
  localparam POOL_Z_W = Z_W + 2;
  localparam PAIR_CUT_W = CUT_W + 1;
  localparam POOL_CUT_W = CUT_W + 2;
  localparam MULCMP_LATENCY = 6;
  localparam POOL_SUM_CYCLES = 4;
  localparam Z_HALF_W = Z_W / 2;
  localparam POOL_HALF_W = PAIR_Z_W / 2;
  localparam LOOK_DELAY = PASS_DELAY - MULCMP_LATENCY;
  localparam POOL_DELAY = PASS_DELAY - POOL_SUM_CYCLES - MULCMP_LATENCY;

  integer stage;
  wire [LOOKS-1:0] look_chain[0:LOOK_DELAY];
  wire [POOL_DELAY:0] pool_chain;

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      wire [ CUT_W-1:0] cut_in = update_cut[g*CUT_W+:CUT_W];
      wire [WORD_W-1:0] c_in = update_word[g*WORD_W+:WORD_W];
      wire [ CUT_W-1:0] test_cut_in = test_cut[g*CUT_W+:CUT_W];
      wire [   Z_W-1:0] test_z = test_word[g*WORD_W+C_DROP+:Z_W];

      // Difference CUT*2^32 - C, the high half picked by the low borrow
      reg  [HALF_W-1:0] diff_low_reg;
      reg  [  HALF_W:0] diff_high_reg;
      reg  [WORD_W-1:0] c_a_reg;
      wire [  HALF_W:0] high_no_borrow = {1'b0, cut_in} - {1'b0, c_in[WORD_W-1:HALF_W]};
      wire [  HALF_W:0] high_borrow = high_no_borrow - 1'b1;
      wire              borrow = (c_in[HALF_W-1:0] != {HALF_W{1'b0}});

      // A blanked cell takes a zero step, so C' = C
      always @(posedge clk) begin
        if (blank[g]) begin
          diff_low_reg  <= {HALF_W{1'b0}};
          diff_high_reg <= {(HALF_W + 1) {1'b0}};
        end else begin
          diff_low_reg  <= {HALF_W{1'b0}} - c_in[HALF_W-1:0];
          diff_high_reg <= borrow ? high_borrow : high_no_borrow;
        end
        c_a_reg <= c_in;
      end

      // Arithmetic shift, a floor division by 2^s, and the low half of the sum
      reg         [  HALF_W:0] low_sum_reg;
      reg         [HALF_W-1:0] step_high_reg;
      reg         [HALF_W-1:0] c_high_reg;
      wire signed [DIFF_W-1:0] diff = {diff_high_reg, diff_low_reg};
      wire signed [DIFF_W-1:0] step = diff >>> shift;

      always @(posedge clk) begin
        low_sum_reg   <= {1'b0, c_a_reg[HALF_W-1:0]} + {1'b0, step[HALF_W-1:0]};
        step_high_reg <= step[WORD_W-1:HALF_W];
        c_high_reg    <= c_a_reg[WORD_W-1:HALF_W];
      end

      // High half with the registered low carry. A 64-bit sum in one stage
      // came out of synthesis as a single ripple chain that missed the clock.
      // We add modulo 2^64, which is exact because C' lies between C and
      // CUT*2^32.
      reg  [WORD_W-1:0] new_reg;
      wire [HALF_W-1:0] low_carry = {{(HALF_W - 1) {1'b0}}, low_sum_reg[HALF_W]};

      always @(posedge clk) begin
        new_reg <= {c_high_reg + step_high_reg + low_carry, low_sum_reg[HALF_W-1:0]};
      end

      assign new_word[g*WORD_W+:WORD_W] = new_reg;

      // Per-look test, blind to the blanking
      wire declare;

      anm_cmap_mulcmp #(
          .CUT_W(CUT_W),
          .Z_W  (Z_W),
          .T_W  (`ANM_CM_TC_W)
      ) u_mulcmp (
          .clk     (clk),
          .cut     (test_cut_in),
          .t       (look_tc[g*`ANM_CM_TC_W+:`ANM_CM_TC_W]),
          .z       (test_z),
          .enable  (look_en[g]),
          .pass_reg(declare)
      );

      assign look_chain[0][g] = declare;

      // The sign of the step is not needed modulo 2^64
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_step_sign = step[DIFF_W-1];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  // Pooled sums, looks beyond L arrive as zero. The wide sums are taken in
  // halves with the carry registered between them.
  reg [PAIR_CUT_W-1:0] pair_cut_reg[0:1];
  reg [Z_HALF_W:0] pair_low_reg[0:1];
  reg [Z_HALF_W-1:0] pair_high_reg[0:3];
  reg [PAIR_Z_W-1:0] pair_z_reg[0:1];
  reg [POOL_CUT_W-1:0] pool_cut_reg[2:POOL_SUM_CYCLES];
  reg [POOL_HALF_W:0] pool_low_reg;
  reg [PAIR_Z_W-POOL_HALF_W-1:0] pool_high_reg[0:1];
  reg [POOL_Z_W-1:0] pool_z_reg;

  always @(posedge clk) begin
    for (stage = 0; stage < 2; stage = stage + 1) begin
      pair_cut_reg[stage] <= {1'b0, test_cut[2*stage*CUT_W+:CUT_W]} +
          {1'b0, test_cut[(2*stage+1)*CUT_W+:CUT_W]};
      pair_low_reg[stage] <= {1'b0, test_word[2*stage*WORD_W+C_DROP+:Z_HALF_W]} +
          {1'b0, test_word[(2*stage+1)*WORD_W+C_DROP+:Z_HALF_W]};
      pair_high_reg[2*stage] <= test_word[2*stage*WORD_W+C_DROP+Z_HALF_W+:Z_HALF_W];
      pair_high_reg[2*stage+1] <= test_word[(2*stage+1)*WORD_W+C_DROP+Z_HALF_W+:Z_HALF_W];
      pair_z_reg[stage] <= {
        {1'b0, pair_high_reg[2*stage]} + {1'b0, pair_high_reg[2*stage+1]} +
            {{Z_HALF_W{1'b0}}, pair_low_reg[stage][Z_HALF_W]},
        pair_low_reg[stage][Z_HALF_W-1:0]
      };
    end
    pool_cut_reg[2] <= {1'b0, pair_cut_reg[0]} + {1'b0, pair_cut_reg[1]};
    for (stage = 3; stage <= POOL_SUM_CYCLES; stage = stage + 1) begin
      pool_cut_reg[stage] <= pool_cut_reg[stage-1];
    end
    pool_low_reg <= {1'b0, pair_z_reg[0][POOL_HALF_W-1:0]} + {1'b0, pair_z_reg[1][POOL_HALF_W-1:0]};
    pool_high_reg[0] <= pair_z_reg[0][PAIR_Z_W-1:POOL_HALF_W];
    pool_high_reg[1] <= pair_z_reg[1][PAIR_Z_W-1:POOL_HALF_W];
    pool_z_reg <= {
      {1'b0, pool_high_reg[0]} + {1'b0, pool_high_reg[1]} +
          {{(PAIR_Z_W - POOL_HALF_W) {1'b0}}, pool_low_reg[POOL_HALF_W]},
      pool_low_reg[POOL_HALF_W-1:0]
    };
  end

  wire pool_declare;

  anm_cmap_mulcmp #(
      .CUT_W(POOL_CUT_W),
      .Z_W  (POOL_Z_W),
      .T_W  (`ANM_CM_TC_W)
  ) u_pool_mulcmp (
      .clk     (clk),
      .cut     (pool_cut_reg[POOL_SUM_CYCLES]),
      .t       (tc),
      .z       (pool_z_reg),
      .enable  (1'b1),
      .pass_reg(pool_declare)
  );

  assign pool_chain[0] = pool_declare;

  // Result delays up to the pass latency
  genvar d;
  generate
    for (d = 1; d <= LOOK_DELAY; d = d + 1) begin : g_look_delay
      reg [LOOKS-1:0] pass_reg;
      always @(posedge clk) begin
        pass_reg <= look_chain[d-1];
      end
      assign look_chain[d] = pass_reg;
    end
    for (d = 1; d <= POOL_DELAY; d = d + 1) begin : g_pool_delay
      reg pass_reg;
      always @(posedge clk) begin
        pass_reg <= pool_chain[d-1];
      end
      assign pool_chain[d] = pass_reg;
    end
  endgenerate

  assign look_pass = look_chain[LOOK_DELAY];
  assign pool_pass = pool_chain[POOL_DELAY];

endmodule
