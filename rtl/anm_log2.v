// Pipelined base-2 logarithm of an unsigned integer
//
// The integer part is the leading-one position. The bits below the leading
// one index a 64-entry table of log2(1 + m), and the next 12 bits interpolate
// linearly to the following entry.

`include "anm_defs.vh"

module anm_log2 #(
    parameter IN_W   = 41,
    parameter EXP_W  = 6,
    // Must match the generated table
    parameter FRAC_W = 18
) (
    input  wire              clk,
    input  wire [  IN_W-1:0] value,
    output wire [ EXP_W-1:0] exponent,
    output wire [FRAC_W-1:0] fraction
);

  localparam INDEX_W = 6;
  localparam REM_W = 12;
  localparam MANT_W = INDEX_W + REM_W;
  localparam STEP_W = 13;
  localparam PROD_W = REM_W + STEP_W;
  localparam WIDE_W = IN_W + MANT_W;
  localparam [EXP_W-1:0] TOP_BIT = IN_W - 1;

  integer i;

  // Leading one. The result for a zero input is a don't-care.
  reg [EXP_W-1:0] lead;
  always @(*) begin
    lead = {EXP_W{1'b0}};
    for (i = 0; i < IN_W; i = i + 1) begin
      if (value[i]) begin
        lead = i[EXP_W-1:0];
      end
    end
  end

  reg [ IN_W-1:0] s1_value_reg;
  reg [EXP_W-1:0] s1_exp_reg;
  always @(posedge clk) begin
    s1_value_reg <= value;
    s1_exp_reg   <= lead;
  end

  // Normalize below the leading one
  /* verilator lint_off UNUSEDSIGNAL */
  // The leading one itself and the bits below the interpolation are dropped
  wire [ WIDE_W-1:0] wide = {s1_value_reg, {MANT_W{1'b0}}} << (TOP_BIT - s1_exp_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ MANT_W-1:0] mantissa = wide[WIDE_W-2-:MANT_W];

  reg  [INDEX_W-1:0] s2_index_reg;
  reg  [  REM_W-1:0] s2_rem_reg;
  reg  [  EXP_W-1:0] s2_exp_reg;
  always @(posedge clk) begin
    s2_index_reg <= mantissa[MANT_W-1-:INDEX_W];
    s2_rem_reg   <= mantissa[REM_W-1:0];
    s2_exp_reg   <= s1_exp_reg;
  end

  // Table
  wire [FRAC_W-1:0] table_base;
  wire [STEP_W-1:0] table_step;

  anm_log2_table u_table (
      .index(s2_index_reg),
      .base (table_base),
      .step (table_step)
  );

  reg [FRAC_W-1:0] s3_base_reg;
  reg [STEP_W-1:0] s3_step_reg;
  reg [ REM_W-1:0] s3_rem_reg;
  reg [ EXP_W-1:0] s3_exp_reg;
  always @(posedge clk) begin
    s3_base_reg <= table_base;
    s3_step_reg <= table_step;
    s3_rem_reg  <= s2_rem_reg;
    s3_exp_reg  <= s2_exp_reg;
  end

  // Interpolate
  /* verilator lint_off UNUSEDSIGNAL */
  // Product bits below the table's resolution are dropped
  reg [PROD_W-1:0] s4_prod_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [FRAC_W-1:0] s4_base_reg;
  reg [ EXP_W-1:0] s4_exp_reg;
  always @(posedge clk) begin
    s4_prod_reg <= s3_rem_reg * s3_step_reg;
    s4_base_reg <= s3_base_reg;
    s4_exp_reg  <= s3_exp_reg;
  end

  reg [FRAC_W-1:0] s5_frac_reg;
  reg [ EXP_W-1:0] s5_exp_reg;
  always @(posedge clk) begin
    s5_frac_reg <= s4_base_reg + {{(FRAC_W - STEP_W) {1'b0}}, s4_prod_reg[PROD_W-1:REM_W]};
    s5_exp_reg  <= s4_exp_reg;
  end

  // Result five cycles after the input
  assign exponent = s5_exp_reg;
  assign fraction = s5_frac_reg;

endmodule
