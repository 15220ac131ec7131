// Bin power summed over the looks of an angle record
//
// Even bins sit in one RAM bank and odd bins in the other. The first look of a
// record writes its power, later looks add theirs to what the banks hold, and
// the last look adds without writing and hands the sums on in transfer order.

`include "anm_angle_defs.vh"

module anm_angle_peak_power (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    drop,
    input  wire                    take,
    input  wire [  `ANG_FFT_W-1:0] re0,
    input  wire [  `ANG_FFT_W-1:0] im0,
    input  wire [  `ANG_FFT_W-1:0] re1,
    input  wire [  `ANG_FFT_W-1:0] im1,
    input  wire                    look_end,
    input  wire                    look_last,
    output wire                    sum_valid,
    output wire [`ANG_POWER_W-1:0] sum0,
    output wire [`ANG_POWER_W-1:0] sum1,
    output wire                    sum_end,
    output wire                    first_look,
    output wire                    busy
);

  localparam PART_W = `ANG_FFT_W;
  localparam LOW_W = 13;
  localparam HIGH_W = PART_W - LOW_W;
  localparam HIGH_PROD_W = PART_W + HIGH_W;
  localparam LOW_PROD_W = PART_W + LOW_W;
  localparam POWER_W = `ANG_POWER_W;
  localparam ADDR_W = `ANG_BIN_W - 1;
  localparam DEPTH = `ANG_BINS / 2;
  localparam PARTS = 4;
  localparam STAGES = 7;
  localparam READ_STAGE = 3;
  localparam SUM_LOW_W = 25;
  localparam SUM_HIGH_W = POWER_W - SUM_LOW_W;

  integer k;

  // Look position
  reg first_look_reg;
  reg [ADDR_W-1:0] addr_reg;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      first_look_reg <= 1'b1;
      addr_reg       <= {ADDR_W{1'b0}};
    end else if (take) begin
      if (look_end) begin
        first_look_reg <= look_last;
        addr_reg       <= {ADDR_W{1'b0}};
      end else begin
        addr_reg <= addr_reg + 1'b1;
      end
    end
  end

  assign first_look = first_look_reg;

  // Stage control: the pipeline never stalls
  reg [STAGES:1] valid_reg;
  reg [READ_STAGE+1:1] first_reg;
  reg [STAGES:1] last_reg;
  reg [STAGES:1] end_reg;
  reg [ADDR_W-1:0] addr_pipe_reg[1:STAGES];

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], take};
    end
  end

  always @(posedge clk) begin
    first_reg        <= {first_reg[READ_STAGE:1], first_look_reg};
    last_reg         <= {last_reg[STAGES-1:1], look_last};
    end_reg          <= {end_reg[STAGES-1:1], look_end && look_last};
    addr_pipe_reg[1] <= addr_reg;
    for (k = 2; k <= STAGES; k = k + 1) begin
      addr_pipe_reg[k] <= addr_pipe_reg[k-1];
    end
  end

  // Stage 1: the four parts
  reg [PART_W-1:0] s1_part_reg[0:PARTS-1];
  always @(posedge clk) begin
    s1_part_reg[0] <= re0;
    s1_part_reg[1] <= im0;
    s1_part_reg[2] <= re1;
    s1_part_reg[3] <= im1;
  end

  // Stage 2: magnitudes, where -2^24 becomes 2^24 in the unsigned word
  reg [PART_W-1:0] s2_magnitude_reg[0:PARTS-1];
  always @(posedge clk) begin
    for (k = 0; k < PARTS; k = k + 1) begin
      s2_magnitude_reg[k] <= s1_part_reg[k][PART_W-1] ? -s1_part_reg[k] : s1_part_reg[k];
    end
  end

  // Stage 3: squares in two partial products
  reg [HIGH_PROD_W-1:0] s3_high_reg[0:PARTS-1];
  reg [ LOW_PROD_W-1:0] s3_low_reg [0:PARTS-1];
  always @(posedge clk) begin
    for (k = 0; k < PARTS; k = k + 1) begin
      s3_high_reg[k] <= s2_magnitude_reg[k] * s2_magnitude_reg[k][PART_W-1:LOW_W];
      s3_low_reg[k]  <= s2_magnitude_reg[k] * s2_magnitude_reg[k][LOW_W-1:0];
    end
  end

  // Stage 4: squares, at most 2^48
  reg [POWER_W-1:0] s4_square_reg[0:PARTS-1];
  always @(posedge clk) begin
    for (k = 0; k < PARTS; k = k + 1) begin
      s4_square_reg[k] <= {s3_high_reg[k][POWER_W-1-LOW_W:0], {LOW_W{1'b0}}} +
          {{(POWER_W - LOW_PROD_W) {1'b0}}, s3_low_reg[k]};
    end
  end

  // Earlier looks' sums, read in stage 3 and taken into stage 5. A look is
  // at least eight transfers, so the next look reads a bin at least four
  // cycles after its write in stage 7, and no bypass is needed.
  wire read_sum = valid_reg[READ_STAGE] && !first_reg[READ_STAGE];
  wire write_sum = valid_reg[STAGES] && !last_reg[STAGES];
  wire [POWER_W-1:0] stored0;
  wire [POWER_W-1:0] stored1;
  wire [POWER_W-1:0] sum0_value;
  wire [POWER_W-1:0] sum1_value;

  anm_ram_1r1w #(
      .WIDTH (POWER_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_even (
      .clk    (clk),
      .wr_en  (write_sum),
      .wr_addr(addr_pipe_reg[STAGES]),
      .wr_data(sum0_value),
      .rd_en  (read_sum),
      .rd_addr(addr_pipe_reg[READ_STAGE]),
      .rd_data(stored0)
  );

  anm_ram_1r1w #(
      .WIDTH (POWER_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_odd (
      .clk    (clk),
      .wr_en  (write_sum),
      .wr_addr(addr_pipe_reg[STAGES]),
      .wr_data(sum1_value),
      .rd_en  (read_sum),
      .rd_addr(addr_pipe_reg[READ_STAGE]),
      .rd_data(stored1)
  );

  // Stage 5: lower halves of the bin powers, and the stored sums held for
  // the add
  reg [SUM_LOW_W:0] s5_power0_low_reg;
  reg [SUM_LOW_W:0] s5_power1_low_reg;
  reg [SUM_HIGH_W-1:0] s5_square_high_reg[0:PARTS-1];
  reg [POWER_W-1:0] s5_stored0_reg;
  reg [POWER_W-1:0] s5_stored1_reg;
  always @(posedge clk) begin
    s5_power0_low_reg <= {1'b0, s4_square_reg[0][SUM_LOW_W-1:0]} +
        {1'b0, s4_square_reg[1][SUM_LOW_W-1:0]};
    s5_power1_low_reg <= {1'b0, s4_square_reg[2][SUM_LOW_W-1:0]} +
        {1'b0, s4_square_reg[3][SUM_LOW_W-1:0]};
    for (k = 0; k < PARTS; k = k + 1) begin
      s5_square_high_reg[k] <= s4_square_reg[k][POWER_W-1:SUM_LOW_W];
    end
    s5_stored0_reg <= first_reg[READ_STAGE+1] ? {POWER_W{1'b0}} : stored0;
    s5_stored1_reg <= first_reg[READ_STAGE+1] ? {POWER_W{1'b0}} : stored1;
  end

  // Stage 6: upper halves of the bin powers, lower halves of the sums over
  // the looks so far. A carry out of the top bit is dropped, as in one
  // 49-bit add.
  reg [SUM_HIGH_W-1:0] s6_power0_high_reg;
  reg [SUM_HIGH_W-1:0] s6_power1_high_reg;
  reg [SUM_LOW_W:0] s6_sum0_low_reg;
  reg [SUM_LOW_W:0] s6_sum1_low_reg;
  reg [SUM_HIGH_W-1:0] s6_stored0_high_reg;
  reg [SUM_HIGH_W-1:0] s6_stored1_high_reg;
  always @(posedge clk) begin
    s6_power0_high_reg  <= s5_square_high_reg[0] + s5_square_high_reg[1] +
        {{(SUM_HIGH_W - 1) {1'b0}}, s5_power0_low_reg[SUM_LOW_W]};
    s6_power1_high_reg  <= s5_square_high_reg[2] + s5_square_high_reg[3] +
        {{(SUM_HIGH_W - 1) {1'b0}}, s5_power1_low_reg[SUM_LOW_W]};
    s6_sum0_low_reg     <= {1'b0, s5_power0_low_reg[SUM_LOW_W-1:0]} +
        {1'b0, s5_stored0_reg[SUM_LOW_W-1:0]};
    s6_sum1_low_reg     <= {1'b0, s5_power1_low_reg[SUM_LOW_W-1:0]} +
        {1'b0, s5_stored1_reg[SUM_LOW_W-1:0]};
    s6_stored0_high_reg <= s5_stored0_reg[POWER_W-1:SUM_LOW_W];
    s6_stored1_high_reg <= s5_stored1_reg[POWER_W-1:SUM_LOW_W];
  end

  // Stage 7: upper halves of the sums
  reg [SUM_HIGH_W-1:0] s7_sum0_high_reg;
  reg [SUM_HIGH_W-1:0] s7_sum1_high_reg;
  reg [ SUM_LOW_W-1:0] s7_sum0_low_reg;
  reg [ SUM_LOW_W-1:0] s7_sum1_low_reg;
  always @(posedge clk) begin
    s7_sum0_high_reg <= s6_power0_high_reg + s6_stored0_high_reg +
        {{(SUM_HIGH_W - 1) {1'b0}}, s6_sum0_low_reg[SUM_LOW_W]};
    s7_sum1_high_reg <= s6_power1_high_reg + s6_stored1_high_reg +
        {{(SUM_HIGH_W - 1) {1'b0}}, s6_sum1_low_reg[SUM_LOW_W]};
    s7_sum0_low_reg <= s6_sum0_low_reg[SUM_LOW_W-1:0];
    s7_sum1_low_reg <= s6_sum1_low_reg[SUM_LOW_W-1:0];
  end

  assign sum0_value = {s7_sum0_high_reg, s7_sum0_low_reg};
  assign sum1_value = {s7_sum1_high_reg, s7_sum1_low_reg};

  assign sum_valid = valid_reg[STAGES] && last_reg[STAGES];
  assign sum0 = sum0_value;
  assign sum1 = sum1_value;
  assign sum_end = end_reg[STAGES];
  assign busy = (valid_reg != {STAGES{1'b0}}) || !first_look_reg;

endmodule
