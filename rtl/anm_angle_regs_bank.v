// Table bank of the angle block, channel entries and coefficients

`include "anm_angle_defs.vh"

module anm_angle_regs_bank (
    input wire clk,

    // Channel entries
    input  wire                   chan_en,
    input  wire                   chan_we,
    input  wire [  `ANG_CH_W-1:0] chan_index,
    input  wire [`ANG_CHAN_W-1:0] chan_wdata,
    output wire [`ANG_CHAN_W-1:0] chan_rdata,

    // Coefficients
    input  wire                       coef_en,
    input  wire                       coef_we,
    input  wire [`ANG_COEF_IDX_W-1:0] coef_index,
    input  wire [  2*`ANG_COEF_W-1:0] coef_wdata,
    output wire [  2*`ANG_COEF_W-1:0] coef_rdata
);

  localparam COEF_W = 2 * `ANG_COEF_W;
  localparam PART_ADDR_W = 8;
  localparam PART_DEPTH = 1 << PART_ADDR_W;
  localparam PARTS = (`ANG_COEFS + PART_DEPTH - 1) / PART_DEPTH;
  localparam PART_SEL_W = `ANG_COEF_IDX_W - PART_ADDR_W;

  // Channel entries, in RAMs of 128 and 64 so that no index can pass the end
  // of an array
  localparam LOW_CHANNELS = 1 << (`ANG_CH_W - 1);
  localparam HIGH_CHANNELS = `ANG_CHANNELS - LOW_CHANNELS;
  localparam HIGH_ADDR_W = $clog2(HIGH_CHANNELS);

  wire chan_high = chan_index[`ANG_CH_W-1];
  reg chan_read_high_reg;
  wire [`ANG_CHAN_W-1:0] chan_low_rdata;
  wire [`ANG_CHAN_W-1:0] chan_high_rdata;

  always @(posedge clk) begin
    if (chan_en && !chan_we) begin
      chan_read_high_reg <= chan_high;
    end
  end

  anm_ram_sp #(
      .WIDTH (`ANG_CHAN_W),
      .DEPTH (LOW_CHANNELS),
      .ADDR_W(`ANG_CH_W - 1)
  ) u_chan_low (
      .clk  (clk),
      .en   (chan_en && !chan_high),
      .we   (chan_we),
      .addr (chan_index[`ANG_CH_W-2:0]),
      .wdata(chan_wdata),
      .rdata(chan_low_rdata)
  );

  anm_ram_sp #(
      .WIDTH (`ANG_CHAN_W),
      .DEPTH (HIGH_CHANNELS),
      .ADDR_W(HIGH_ADDR_W)
  ) u_chan_high (
      .clk  (clk),
      .en   (chan_en && chan_high),
      .we   (chan_we),
      .addr (chan_index[HIGH_ADDR_W-1:0]),
      .wdata(chan_wdata),
      .rdata(chan_high_rdata)
  );

  assign chan_rdata = chan_read_high_reg ? chan_high_rdata : chan_low_rdata;

  // Coefficients in three RAMs of 256, picked by the top two index bits. One
  // 768-entry array would be mapped to a 2,048-deep macro, mostly unused.
  wire [PART_SEL_W-1:0] part = coef_index[`ANG_COEF_IDX_W-1:PART_ADDR_W];
  wire [PART_ADDR_W-1:0] part_addr = coef_index[PART_ADDR_W-1:0];
  reg [PART_SEL_W-1:0] part_read_reg;
  wire [PARTS*COEF_W-1:0] part_rdata;
  wire [COEF_W-1:0] select_chain[0:PARTS];

  always @(posedge clk) begin
    if (coef_en && !coef_we) begin
      part_read_reg <= part;
    end
  end

  assign select_chain[0] = {COEF_W{1'b0}};

  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_part
      localparam [PART_SEL_W-1:0] PART_ID = p;

      anm_ram_sp #(
          .WIDTH (COEF_W),
          .DEPTH (PART_DEPTH),
          .ADDR_W(PART_ADDR_W)
      ) u_coef (
          .clk  (clk),
          .en   (coef_en && (part == PART_ID)),
          .we   (coef_we),
          .addr (part_addr),
          .wdata(coef_wdata),
          .rdata(part_rdata[p*COEF_W+:COEF_W])
      );

      assign select_chain[p+1] = select_chain[p] |
          ({COEF_W{part_read_reg == PART_ID}} & part_rdata[p*COEF_W+:COEF_W]);
    end
  endgenerate

  assign coef_rdata = select_chain[PARTS];

endmodule
