// Pipelined clutter test: CUT*2^32 >= T*Z
//
// T*Z is built like mulcmp's, from 8-bit chunks of Z summed in pairs, but
// each chunk product is split into two 12x8 halves that are joined in the
// next stage. The narrower products keep the high fanout of the job's Tc off
// the longest path, at the cost of one more stage.

`include "anm_defs.vh"

module anm_cmap_mulcmp #(
    parameter CUT_W = `ANM_WORD_W,
    parameter Z_W   = 48,
    parameter T_W   = `ANM_CM_TC_W
) (
    input  wire             clk,
    input  wire [CUT_W-1:0] cut,
    input  wire [  T_W-1:0] t,
    input  wire [  Z_W-1:0] z,
    input  wire             enable,
    output reg              pass_reg
);

  localparam CHUNK_W = 8;
  localparam CHUNKS = 8;
  localparam T_LOW_W = T_W / 2;
  localparam T_HIGH_W = T_W - T_LOW_W;
  localparam HALF_LOW_W = T_LOW_W + CHUNK_W;
  localparam HALF_HIGH_W = T_HIGH_W + CHUNK_W;
  localparam PART_W = T_W + CHUNK_W;
  localparam PAIR_W = PART_W + CHUNK_W;
  localparam QUAD_W = PAIR_W + 2 * CHUNK_W;
  localparam PROD_W = T_W + CHUNKS * CHUNK_W;
  localparam CUT_SHIFT = 32;
  localparam LHS_W = CUT_W + CUT_SHIFT;
  localparam CMP_W = (LHS_W > PROD_W) ? LHS_W : PROD_W;
  localparam STAGES = 5;

  wire [CHUNKS*CHUNK_W-1:0] z_wide = {{(CHUNKS * CHUNK_W - Z_W) {1'b0}}, z};

  integer i;
  integer stage;

  // Half products
  reg [HALF_LOW_W-1:0] low_reg[0:CHUNKS-1];
  reg [HALF_HIGH_W-1:0] high_reg[0:CHUNKS-1];
  reg [CUT_W-1:0] cut_reg[1:STAGES];
  reg [STAGES:1] enable_reg;

  always @(posedge clk) begin
    for (i = 0; i < CHUNKS; i = i + 1) begin
      low_reg[i]  <= t[T_LOW_W-1:0] * z_wide[i*CHUNK_W+:CHUNK_W];
      high_reg[i] <= t[T_W-1:T_LOW_W] * z_wide[i*CHUNK_W+:CHUNK_W];
    end
    cut_reg[1]    <= cut;
    enable_reg[1] <= enable;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      cut_reg[stage]    <= cut_reg[stage-1];
      enable_reg[stage] <= enable_reg[stage-1];
    end
  end

  // Chunk products, the low bits of the low half pass through
  reg [PART_W-1:0] part_reg[0:CHUNKS-1];

  always @(posedge clk) begin
    for (i = 0; i < CHUNKS; i = i + 1) begin
      part_reg[i] <= {
        high_reg[i] + {{(HALF_HIGH_W - CHUNK_W) {1'b0}}, low_reg[i][HALF_LOW_W-1:T_LOW_W]},
        low_reg[i][T_LOW_W-1:0]
      };
    end
  end

  // Pairs
  reg [PAIR_W-1:0] pair_reg[0:CHUNKS/2-1];

  always @(posedge clk) begin
    for (i = 0; i < CHUNKS / 2; i = i + 1) begin
      pair_reg[i] <= {{CHUNK_W{1'b0}}, part_reg[2*i]} + {part_reg[2*i+1], {CHUNK_W{1'b0}}};
    end
  end

  // Quads
  reg [QUAD_W-1:0] quad_reg[0:1];

  always @(posedge clk) begin
    quad_reg[0] <= {{(2 * CHUNK_W) {1'b0}}, pair_reg[0]} + {pair_reg[1], {(2 * CHUNK_W) {1'b0}}};
    quad_reg[1] <= {{(2 * CHUNK_W) {1'b0}}, pair_reg[2]} + {pair_reg[3], {(2 * CHUNK_W) {1'b0}}};
  end

  // Full product, the low half of the low quad passes through
  reg [PROD_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {
      quad_reg[1] + {{(4 * CHUNK_W) {1'b0}}, quad_reg[0][QUAD_W-1:4*CHUNK_W]},
      quad_reg[0][4*CHUNK_W-1:0]
    };
  end

  // Compare
  wire [CMP_W-1:0] lhs_wide = {{(CMP_W - LHS_W) {1'b0}}, cut_reg[STAGES], {CUT_SHIFT{1'b0}}};
  wire [CMP_W-1:0] product_wide = {{(CMP_W - PROD_W) {1'b0}}, product_reg};

  always @(posedge clk) begin
    pass_reg <= enable_reg[STAGES] && (lhs_wide >= product_wide);
  end

endmodule
