// One-port RAM stand-in for the resolve store proof: flops in one flat vector

module anm_ram_sp #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 256,
    parameter ADDR_W = 8
) (
    input  wire              clk,
    input  wire              en,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [ WIDTH-1:0] wdata,
    output wire [ WIDTH-1:0] rdata
);

  // One vector rather than an array, so the harness can name each word
  reg [DEPTH*WIDTH-1:0] mem_reg;
  reg [WIDTH-1:0] rdata_reg;
  integer a;

  always @(posedge clk) begin
    if (en) begin
      if (we) begin
        for (a = 0; a < DEPTH; a = a + 1) begin
          if (addr == a) begin
            mem_reg[a*WIDTH+:WIDTH] <= wdata;
          end
        end
      end else begin
        for (a = 0; a < DEPTH; a = a + 1) begin
          if (addr == a) begin
            rdata_reg <= mem_reg[a*WIDTH+:WIDTH];
          end
        end
      end
    end
  end

  assign rdata = rdata_reg;

endmodule
