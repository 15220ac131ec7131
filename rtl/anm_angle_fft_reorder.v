// Column reorder of the elevation pass

`include "anm_angle_defs.vh"

module anm_angle_fft_reorder #(
    parameter TAG_W = 2
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       clear,
    input  wire                       eight,
    input  wire [          TAG_W-1:0] in_tag,
    input  wire [`ANG_FFT_CPLX_W-1:0] in_data0,
    input  wire [`ANG_FFT_CPLX_W-1:0] in_data1,
    output wire [          TAG_W-1:0] out_tag,
    output wire [`ANG_FFT_CPLX_W-1:0] out_data0,
    output wire [`ANG_FFT_CPLX_W-1:0] out_data1
);

  localparam CW = `ANG_FFT_CPLX_W;
  localparam BINS = `ANG_MAX_NE;

  integer bin;

  // Collect. The stages leave a column in bit-reversed order, so we gather
  // it here and copy it in natural order into the shift register in the cycle
  // its last pair arrives. The next column then fills behind it.
  reg [1:0] fill_reg;
  wire in_valid = in_tag[0];
  wire [1:0] fill_last = eight ? 2'd3 : 2'd1;
  wire complete = in_valid && (fill_reg == fill_last);
  wire [`ANG_EL_W-1:0] bin0 = eight ? {1'b0, fill_reg[0], fill_reg[1]} : {2'b00, fill_reg[0]};
  wire [`ANG_EL_W-1:0] bin1 = bin0 + (eight ? 3'd4 : 3'd2);

  reg [CW-1:0] column_reg[0:BINS-1];
  reg [CW-1:0] column[0:BINS-1];

  always @* begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      if (in_valid && bin0 == bin[2:0]) begin
        column[bin] = in_data0;
      end else if (in_valid && bin1 == bin[2:0]) begin
        column[bin] = in_data1;
      end else begin
        column[bin] = column_reg[bin];
      end
    end
  end

  always @(posedge clk) begin
    for (bin = 0; bin < BINS; bin = bin + 1) begin
      column_reg[bin] <= column[bin];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      fill_reg <= 2'd0;
    end else if (in_valid) begin
      fill_reg <= complete ? 2'd0 : fill_reg + 2'd1;
    end
  end

  // Shift out
  reg [CW-1:0] out_reg[0:BINS-1];
  reg [TAG_W-1:0] out_tag_reg;
  reg [1:0] left_reg;

  always @(posedge clk) begin
    if (complete) begin
      for (bin = 0; bin < BINS; bin = bin + 1) begin
        out_reg[bin] <= column[bin];
      end
    end else begin
      for (bin = 0; bin + 2 < BINS; bin = bin + 1) begin
        out_reg[bin] <= out_reg[bin+2];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      left_reg    <= 2'd0;
      out_tag_reg <= {TAG_W{1'b0}};
    end else if (complete) begin
      left_reg    <= fill_last;
      out_tag_reg <= in_tag;
    end else if (left_reg != 2'd0) begin
      left_reg <= left_reg - 2'd1;
    end else begin
      out_tag_reg <= {TAG_W{1'b0}};
    end
  end

  assign out_tag   = out_tag_reg;
  assign out_data0 = out_reg[0];
  assign out_data1 = out_reg[1];

endmodule
