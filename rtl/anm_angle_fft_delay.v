// Fixed delay line of the FFT commutators

`include "anm_defs.vh"

module anm_angle_fft_delay #(
    parameter WIDTH = 50,
    parameter TAG_W = 2,
    parameter DEPTH = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             clear,
    input  wire [TAG_W-1:0] in_tag,
    input  wire [WIDTH-1:0] in_data,
    output wire [TAG_W-1:0] out_tag,
    output wire [WIDTH-1:0] out_data
);

  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // Tags, in reset flops beside the data
  reg [TAG_W-1:0] tag_reg[0:DEPTH-1];
  integer slot;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        tag_reg[slot] <= {TAG_W{1'b0}};
      end
    end else begin
      tag_reg[0] <= in_tag;
      for (slot = 1; slot < DEPTH; slot = slot + 1) begin
        tag_reg[slot] <= tag_reg[slot-1];
      end
    end
  end

  assign out_tag = tag_reg[DEPTH-1];

  // Data. From four words on we use a ring in the two-port RAM, read one
  // entry ahead of the write, so a word leaves exactly DEPTH cycles after it
  // entered.
  generate
    if (DEPTH >= 4) begin : g_ring
      reg  [PTR_W-1:0] ptr_reg;
      wire [PTR_W-1:0] read_ptr = ptr_reg + 1'b1;

      always @(posedge clk) begin
        if (!rst_n) begin
          ptr_reg <= {PTR_W{1'b0}};
        end else begin
          ptr_reg <= read_ptr;
        end
      end

      anm_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(PTR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(ptr_reg),
          .wr_data(in_data),
          .rd_en  (1'b1),
          .rd_addr(read_ptr),
          .rd_data(out_data)
      );
    end else begin : g_regs
      reg [WIDTH-1:0] data_reg[0:DEPTH-1];

      always @(posedge clk) begin
        data_reg[0] <= in_data;
        for (slot = 1; slot < DEPTH; slot = slot + 1) begin
          data_reg[slot] <= data_reg[slot-1];
        end
      end

      assign out_data = data_reg[DEPTH-1];
    end
  endgenerate

endmodule
