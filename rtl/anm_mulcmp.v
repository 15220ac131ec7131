// Pipelined threshold multiply-compare
//
// We test CUT*m*2^16 >= T*Z, or CUT*m*2^30 >= T*Z for the weighted estimator,
// whose Z carries 14 fraction bits. T*Z is built from eight 24x8 partial
// products summed in pairs, and the CUT side from two narrow partial products.

`include "anm_defs.vh"

module anm_mulcmp #(
    parameter CUT_W = `ANM_POWER_W,
    parameter M_W   = `ANM_NIDX_W,
    parameter Z_W   = 55,
    parameter T_W   = `ANM_TENTRY_W
) (
    input  wire             clk,
    input  wire [CUT_W-1:0] cut,
    input  wire [  M_W-1:0] m,
    input  wire [  T_W-1:0] t,
    input  wire [  Z_W-1:0] z,
    input  wire             weighted,
    input  wire             enable,
    output reg              declare_reg
);

  localparam CHUNK_W = 8;
  localparam CHUNKS = 8;
  localparam PART_W = T_W + CHUNK_W;
  localparam PAIR_W = PART_W + CHUNK_W;
  localparam QUAD_W = PAIR_W + 2 * CHUNK_W;
  localparam PROD_W = T_W + CHUNKS * CHUNK_W;
  localparam CUT_LOW_W = CUT_W / 2;
  localparam CUT_HIGH_W = CUT_W - CUT_LOW_W;
  localparam CM_LOW_W = CUT_LOW_W + M_W;
  localparam CM_HIGH_W = CUT_HIGH_W + M_W;
  localparam CM_W = CUT_W + M_W;
  localparam LHS_W = CM_W + 30;
  localparam CMP_W = (LHS_W > PROD_W) ? LHS_W : PROD_W;

  wire    [CHUNKS*CHUNK_W-1:0] z_wide = {{(CHUNKS * CHUNK_W - Z_W) {1'b0}}, z};

  // Partial products
  reg     [        PART_W-1:0] part_reg                                        [0:CHUNKS-1];
  reg     [      CM_LOW_W-1:0] cm_low_reg;
  reg     [     CM_HIGH_W-1:0] cm_high_reg;
  reg                          weighted_reg;
  reg     [               4:1] enable_reg;

  integer                      i;
  always @(posedge clk) begin
    for (i = 0; i < CHUNKS; i = i + 1) begin
      part_reg[i] <= t * z_wide[i*CHUNK_W+:CHUNK_W];
    end
    cm_low_reg    <= cut[CUT_LOW_W-1:0] * m;
    cm_high_reg   <= cut[CUT_W-1:CUT_LOW_W] * m;
    weighted_reg  <= weighted;
    enable_reg[1] <= enable;
  end

  // Pairs, and the CUT side in its final place
  reg [PAIR_W-1:0] pair_reg[0:CHUNKS/2-1];
  reg [LHS_W-1:0] lhs_reg[2:4];

  wire [CM_W-1:0] cm = {{(CM_W - CM_LOW_W) {1'b0}}, cm_low_reg} + {cm_high_reg, {CUT_LOW_W{1'b0}}};

  always @(posedge clk) begin
    for (i = 0; i < CHUNKS / 2; i = i + 1) begin
      pair_reg[i] <= {{CHUNK_W{1'b0}}, part_reg[2*i]} + {part_reg[2*i+1], {CHUNK_W{1'b0}}};
    end
    lhs_reg[2]    <= weighted_reg ? {cm, 30'd0} : {14'd0, cm, 16'd0};
    enable_reg[2] <= enable_reg[1];
  end

  // Quads
  reg [QUAD_W-1:0] quad_reg[0:1];

  always @(posedge clk) begin
    quad_reg[0]   <= {{(2 * CHUNK_W) {1'b0}}, pair_reg[0]} + {pair_reg[1], {(2 * CHUNK_W) {1'b0}}};
    quad_reg[1]   <= {{(2 * CHUNK_W) {1'b0}}, pair_reg[2]} + {pair_reg[3], {(2 * CHUNK_W) {1'b0}}};
    lhs_reg[3]    <= lhs_reg[2];
    enable_reg[3] <= enable_reg[2];
  end

  // Full product, the low half of the low quad passes through
  reg [PROD_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {
      quad_reg[1] + {{(4 * CHUNK_W) {1'b0}}, quad_reg[0][QUAD_W-1:4*CHUNK_W]},
      quad_reg[0][4*CHUNK_W-1:0]
    };
    lhs_reg[4] <= lhs_reg[3];
    enable_reg[4] <= enable_reg[3];
  end

  // Compare
  wire [CMP_W-1:0] lhs_wide = {{(CMP_W - LHS_W) {1'b0}}, lhs_reg[4]};
  wire [CMP_W-1:0] product_wide = {{(CMP_W - PROD_W) {1'b0}}, product_reg};

  always @(posedge clk) begin
    declare_reg <= enable_reg[4] && (lhs_wide >= product_wide);
  end

endmodule
