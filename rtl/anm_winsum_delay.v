// Step-driven delay segment of programmable length

`include "anm_defs.vh"

module anm_winsum_delay #(
    parameter WIDTH       = 34,
    parameter DEPTH       = 32,
    parameter LEN_W       = 6,
    parameter ZERO_LENGTH = 1
) (
    input  wire             clk,
    input  wire             step,
    input  wire             clear,
    input  wire [LEN_W-1:0] len,
    input  wire [LEN_W-1:0] tap_age,
    input  wire [WIDTH-1:0] in_data,
    output wire [WIDTH-1:0] out_data,
    output reg  [WIDTH-1:0] out_next,
    output reg  [WIDTH-1:0] tap_next
);

  // Entry i holds the input of i+1 steps ago. The input is written into
  // entry 0 alone and the reads are muxes, so the input drives one flop,
  // which matters where it also feeds a running sum.
  reg  [      WIDTH-1:0] line_reg  [0:DEPTH-1];
  wire [DEPTH*WIDTH-1:0] line_next;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_entry
      if (i == 0) begin : g_first
        assign line_next[0+:WIDTH] = in_data;
      end else begin : g_rest
        assign line_next[i*WIDTH+:WIDTH] = clear ? {WIDTH{1'b0}} : line_reg[i-1];
      end

      always @(posedge clk) begin
        if (step) begin
          line_reg[i] <= line_next[i*WIDTH+:WIDTH];
        end
      end
    end
  endgenerate

  // Reads
  // Old contents read as zero on the first step of a row. Only a segment
  // built with ZERO_LENGTH takes a zero length, which passes the input
  // straight through.
  reg     [WIDTH-1:0] out_pick;
  integer             entry;

  always @* begin
    out_pick = {WIDTH{1'b0}};
    out_next = {WIDTH{1'b0}};
    tap_next = {WIDTH{1'b0}};
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin
      if (len == entry[LEN_W-1:0] + 1'b1) begin
        out_pick = line_reg[entry];
        out_next = line_next[entry*WIDTH+:WIDTH];
      end
      if (tap_age == entry[LEN_W-1:0] + 1'b1) begin
        tap_next = line_next[entry*WIDTH+:WIDTH];
      end
    end
  end

  generate
    if (ZERO_LENGTH != 0) begin : g_pass
      assign out_data = (len == {LEN_W{1'b0}}) ? in_data : clear ? {WIDTH{1'b0}} : out_pick;
    end else begin : g_no_pass
      assign out_data = clear ? {WIDTH{1'b0}} : out_pick;
    end
  endgenerate

endmodule
