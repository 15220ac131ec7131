// Pipelined threshold test: CUT*m*2^SHIFT >= T*Z
//
// T*Z is built from four 24x16 partial products, summed over two stages, and
// compared in the fourth. The CUT side is one narrow product shifted by 16,
// or by 30 for the weighted estimator whose Z carries 14 fraction bits.

`include "anm_defs.vh"

module anm_mulcmp #(
    parameter CUT_W = `ANM_POWER_W,
    parameter M_W   = 7,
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

  localparam CHUNK_W = 16;
  localparam PART_W = T_W + CHUNK_W;
  localparam HALF_W = PART_W + CHUNK_W;
  localparam PROD_W = T_W + 4 * CHUNK_W;
  localparam CM_W = CUT_W + M_W;
  localparam LHS_W = CM_W + 30;
  localparam CMP_W = (LHS_W > PROD_W) ? LHS_W : PROD_W;

  wire    [4*CHUNK_W-1:0] z_wide = {{(4 * CHUNK_W - Z_W) {1'b0}}, z};

  // Partial products
  reg     [   PART_W-1:0] part_reg                                   [0:3];
  reg     [     CM_W-1:0] cm_reg;
  reg                     weighted_reg;
  reg     [          3:1] enable_reg;

  integer                 i;
  always @(posedge clk) begin
    for (i = 0; i < 4; i = i + 1) begin
      part_reg[i] <= t * z_wide[i*CHUNK_W+:CHUNK_W];
    end
    cm_reg        <= cut * m;
    weighted_reg  <= weighted;
    enable_reg[1] <= enable;
  end

  // Pairs
  reg [HALF_W-1:0] low_reg;
  reg [HALF_W-1:0] high_reg;
  reg [ LHS_W-1:0] lhs_reg  [2:3];

  always @(posedge clk) begin
    low_reg       <= {{CHUNK_W{1'b0}}, part_reg[0]} + {part_reg[1], {CHUNK_W{1'b0}}};
    high_reg      <= {{CHUNK_W{1'b0}}, part_reg[2]} + {part_reg[3], {CHUNK_W{1'b0}}};
    lhs_reg[2]    <= weighted_reg ? {cm_reg, 30'd0} : {14'd0, cm_reg, 16'd0};
    enable_reg[2] <= enable_reg[1];
  end

  // Full product, the low half of the low pair passes through
  reg [PROD_W-1:0] product_reg;

  always @(posedge clk) begin
    product_reg <= {
      high_reg + {{(2 * CHUNK_W) {1'b0}}, low_reg[HALF_W-1:2*CHUNK_W]}, low_reg[2*CHUNK_W-1:0]
    };
    lhs_reg[3] <= lhs_reg[2];
    enable_reg[3] <= enable_reg[2];
  end

  // Compare
  wire [CMP_W-1:0] lhs_wide = {{(CMP_W - LHS_W) {1'b0}}, lhs_reg[3]};
  wire [CMP_W-1:0] product_wide = {{(CMP_W - PROD_W) {1'b0}}, product_reg};

  always @(posedge clk) begin
    declare_reg <= enable_reg[3] && (lhs_wide >= product_wide);
  end

endmodule
