// Doppler arm sums of one look over the slots of a column

`include "anm_defs.vh"

module anm_winsum_arm #(
    parameter SLOTS  = `ANM_SLOTS,
    parameter DATA_W = `ANM_POWER_W,
    parameter SUM_W  = `ANM_DSUM_W,
    parameter CNT_W  = `ANM_DCNT_W
) (
    input  wire                    clk,
    input  wire [SLOTS*DATA_W-1:0] col_data,
    input  wire [       SLOTS-1:0] col_keep,
    input  wire [       SLOTS-1:0] arm_a_mask,
    input  wire [       SLOTS-1:0] arm_b_mask,
    output wire [       SUM_W-1:0] a_sum,
    output wire [       SUM_W-1:0] b_sum,
    output wire [       SUM_W-1:0] ac_sum,
    output wire [       SUM_W-1:0] bc_sum,
    output reg  [       CNT_W-1:0] nca_reg,
    output reg  [       CNT_W-1:0] ncb_reg
);

  // Sum tree 24 -> 6 -> 2 -> 1, two adder levels a stage at most. The tree
  // is wide enough for every slot, the arms name at most eight.
  localparam TREE_W = DATA_W + 5;
  localparam GROUPS = SLOTS / 4;
  localparam ARMS = 4;
  localparam ARM_A = 0;
  localparam ARM_B = 1;
  localparam ARM_AC = 2;
  localparam ARM_BC = 3;

  wire [SLOTS-1:0] arm_select[0:ARMS-1];

  assign arm_select[ARM_A]  = arm_a_mask;
  assign arm_select[ARM_B]  = arm_b_mask;
  assign arm_select[ARM_AC] = arm_a_mask & col_keep;
  assign arm_select[ARM_BC] = arm_b_mask & col_keep;

  reg [TREE_W-1:0] group_reg    [0:ARMS-1] [0:GROUPS-1];
  reg [TREE_W-1:0] half_reg     [0:ARMS-1] [       0:1];
  reg [ CNT_W-1:0] nca_next;
  reg [ CNT_W-1:0] ncb_next;
  reg [ CNT_W-1:0] nca_stage_reg[     0:1];
  reg [ CNT_W-1:0] ncb_stage_reg[     0:1];
  reg [ SUM_W-1:0] total_reg    [0:ARMS-1];

  genvar arm;
  genvar group;
  generate
    for (arm = 0; arm < ARMS; arm = arm + 1) begin : g_arm
      // Masked groups of four
      for (group = 0; group < GROUPS; group = group + 1) begin : g_group
        wire [TREE_W-1:0] term0 = arm_select[arm][4*group] ?
            {5'd0, col_data[(4*group)*DATA_W+:DATA_W]} : {TREE_W{1'b0}};
        wire [TREE_W-1:0] term1 = arm_select[arm][4*group+1] ?
            {5'd0, col_data[(4*group+1)*DATA_W+:DATA_W]} : {TREE_W{1'b0}};
        wire [TREE_W-1:0] term2 = arm_select[arm][4*group+2] ?
            {5'd0, col_data[(4*group+2)*DATA_W+:DATA_W]} : {TREE_W{1'b0}};
        wire [TREE_W-1:0] term3 = arm_select[arm][4*group+3] ?
            {5'd0, col_data[(4*group+3)*DATA_W+:DATA_W]} : {TREE_W{1'b0}};

        always @(posedge clk) begin
          group_reg[arm][group] <= (term0 + term1) + (term2 + term3);
        end
      end

      // Groups of three
      always @(posedge clk) begin
        half_reg[arm][0] <= group_reg[arm][0] + group_reg[arm][1] + group_reg[arm][2];
        half_reg[arm][1] <= group_reg[arm][3] + group_reg[arm][4] + group_reg[arm][5];
      end

      // Final add, the top bits are zero with at most eight cells
      /* verilator lint_off UNUSEDSIGNAL */
      wire [TREE_W-1:0] total = half_reg[arm][0] + half_reg[arm][1];
      /* verilator lint_on UNUSEDSIGNAL */

      always @(posedge clk) begin
        total_reg[arm] <= total[SUM_W-1:0];
      end
    end
  endgenerate

  // Survivor counts
  integer slot;
  always @* begin
    nca_next = {CNT_W{1'b0}};
    ncb_next = {CNT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      nca_next = nca_next + {{(CNT_W - 1) {1'b0}}, arm_select[ARM_AC][slot]};
      ncb_next = ncb_next + {{(CNT_W - 1) {1'b0}}, arm_select[ARM_BC][slot]};
    end
  end

  always @(posedge clk) begin
    nca_stage_reg[0] <= nca_next;
    ncb_stage_reg[0] <= ncb_next;
    nca_stage_reg[1] <= nca_stage_reg[0];
    ncb_stage_reg[1] <= ncb_stage_reg[0];
    nca_reg          <= nca_stage_reg[1];
    ncb_reg          <= ncb_stage_reg[1];
  end

  assign a_sum  = total_reg[ARM_A];
  assign b_sum  = total_reg[ARM_B];
  assign ac_sum = total_reg[ARM_AC];
  assign bc_sum = total_reg[ARM_BC];

endmodule
