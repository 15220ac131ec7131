// Step-driven delay segment of programmable length

`include "anm_defs.vh"

module anm_winsum_delay #(
    parameter WIDTH = 34,
    parameter DEPTH = 32,
    parameter LEN_W = 6
) (
    input  wire             clk,
    input  wire             step,
    input  wire             clear,
    input  wire [LEN_W-1:0] len,
    input  wire [LEN_W-1:0] tap_sel,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data,
    output wire [WIDTH-1:0] tap_data
);

  // New entries are written at position len-1 and move towards position 0,
  // so the output is always a flop and the length needs no read mux. A zero
  // length passes the input straight through.
  reg [WIDTH-1:0] line_reg[0:DEPTH-1];

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      wire             insert = (len == i + 1);
      wire [WIDTH-1:0] shifted;

      if (i == DEPTH - 1) begin : g_last
        assign shifted = {WIDTH{1'b0}};
      end else begin : g_mid
        assign shifted = line_reg[i+1];
      end

      always @(posedge clk) begin
        if (step) begin
          if (insert) begin
            line_reg[i] <= in_data;
          end else if (clear) begin
            line_reg[i] <= {WIDTH{1'b0}};
          end else begin
            line_reg[i] <= shifted;
          end
        end
      end
    end
  endgenerate

  // Old contents read as zero on the first step of a row
  assign out_data = (len == {LEN_W{1'b0}}) ? in_data : clear ? {WIDTH{1'b0}} : line_reg[0];

  // Static tap
  reg [WIDTH-1:0] tap_pick;
  integer entry;

  always @* begin
    tap_pick = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (tap_sel == entry[LEN_W-1:0]) begin
        tap_pick = line_reg[entry];
      end
    end
  end

  assign tap_data = clear ? {WIDTH{1'b0}} : tap_pick;

endmodule
