// Column tests of the interference detector
//
// A column's four sums come from one RAM word, and every look of the column
// is tested in the same cycle. Cross mode compares each look with the
// smallest sum of the other looks, found from two pair minima, and Absolute
// mode with the job's Nf*D. Each look then has its own pipelined
// F*2^32 >= Ti*(Z*2^16) test, which is F*2^16 >= Ti*Z.

`include "anm_defs.vh"

module anm_intf_test #(
    parameter COL_W = 9
) (
    input  wire                                        clk,
    input  wire                                        rst_n,
    input  wire                                        kill,
    input  wire                                        cross_mode,
    input  wire [                  `ANM_MAX_LOOKS-1:0] look_used,
    input  wire [                    `ANM_IF_TI_W-1:0] ti,
    input  wire [`ANM_MAX_LOOKS*(`ANM_IF_SUM_W+1)-1:0] look_floor,
    // Column read in the previous cycle, its sums arrive now
    input  wire                                        col_valid,
    input  wire [                           COL_W-1:0] col,
    input  wire                                        col_last,
    input  wire [    `ANM_MAX_LOOKS*`ANM_IF_SUM_W-1:0] sums,
    // Results
    output wire                                        result_valid,
    output wire [                           COL_W-1:0] result_col,
    output wire                                        result_last,
    output wire [                  `ANM_MAX_LOOKS-1:0] result_blank
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam SUM_W = `ANM_IF_SUM_W;
  localparam Z_W = SUM_W + 1;
  localparam SHIFT_W = 16;
  localparam MULCMP_LATENCY = 6;
  localparam STAGES = MULCMP_LATENCY + 2;
  localparam [SUM_W-1:0] SUM_MAX = {SUM_W{1'b1}};

  integer l;
  integer stage;

  // Unused looks compare as the largest sum
  reg [SUM_W-1:0] look_sum[0:LOOKS-1];

  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      look_sum[l] = look_used[l] ? sums[l*SUM_W+:SUM_W] : SUM_MAX;
    end
  end

  // Pair minima. The sums load only with a column, because the RAM output
  // also moves with every read-modify-write of pass 1.
  reg [SUM_W-1:0] sum_reg[0:LOOKS-1];
  reg [SUM_W-1:0] low_pair_reg;
  reg [SUM_W-1:0] high_pair_reg;
  wire sum_load = col_valid;

  always @(posedge clk) begin
    if (sum_load) begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        sum_reg[l] <= look_sum[l];
      end
      low_pair_reg  <= (look_sum[1] < look_sum[0]) ? look_sum[1] : look_sum[0];
      high_pair_reg <= (look_sum[3] < look_sum[2]) ? look_sum[3] : look_sum[2];
    end
  end

  // Smallest other sum, or the floor
  reg [SUM_W-1:0] other  [0:LOOKS-1];
  reg [SUM_W-1:0] cut_reg[0:LOOKS-1];
  reg [  Z_W-1:0] z_reg  [0:LOOKS-1];

  always @(*) begin
    other[0] = (sum_reg[1] < high_pair_reg) ? sum_reg[1] : high_pair_reg;
    other[1] = (sum_reg[0] < high_pair_reg) ? sum_reg[0] : high_pair_reg;
    other[2] = (sum_reg[3] < low_pair_reg) ? sum_reg[3] : low_pair_reg;
    other[3] = (sum_reg[2] < low_pair_reg) ? sum_reg[2] : low_pair_reg;
  end

  // Looks beyond L take a zero Z, since other[] still moves with the used
  // looks. A load enable here slowed the multipliers in synthesis.
  wire [LOOKS-1:0] z_load = look_used;

  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      cut_reg[l] <= sum_reg[l];
      if (z_load[l]) begin
        z_reg[l] <= cross_mode ? {1'b0, other[l]} : look_floor[l*Z_W+:Z_W];
      end else begin
        z_reg[l] <= {Z_W{1'b0}};
      end
    end
  end

  // Tests
  wire [LOOKS-1:0] blank;

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      anm_cmap_mulcmp #(
          .CUT_W(SUM_W),
          .Z_W  (Z_W + SHIFT_W),
          .T_W  (`ANM_IF_TI_W)
      ) u_mulcmp (
          .clk     (clk),
          .cut     (cut_reg[g]),
          .t       (ti),
          .z       ({z_reg[g], {SHIFT_W{1'b0}}}),
          .enable  (look_used[g]),
          .pass_reg(blank[g])
      );
    end
  endgenerate

  // Column tags alongside
  reg [STAGES:1] valid_reg;
  reg [STAGES:1] last_reg;
  reg [COL_W-1:0] col_reg[1:STAGES];

  always @(posedge clk) begin
    if (!rst_n || kill) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], col_valid};
    end
  end

  always @(posedge clk) begin
    last_reg   <= {last_reg[STAGES-1:1], col_last};
    col_reg[1] <= col;
    for (stage = 2; stage <= STAGES; stage = stage + 1) begin
      col_reg[stage] <= col_reg[stage-1];
    end
  end

  assign result_valid = valid_reg[STAGES];
  assign result_col   = col_reg[STAGES];
  assign result_last  = last_reg[STAGES];
  assign result_blank = blank;

endmodule
