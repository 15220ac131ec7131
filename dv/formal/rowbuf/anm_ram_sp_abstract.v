// One-port RAM stand-in for the row buffer proof
//
// Only the low KEEP_W bits of every 32-bit field are stored, which is where
// the proof harness puts its fill tags. The other bits read as zero, and so
// does every cycle that does not follow a read, like the macros.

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

  localparam FIELD_W = 32;
  localparam FIELDS = WIDTH / FIELD_W;
  localparam KEEP_W = 8;

  reg [FIELDS*KEEP_W-1:0] mem[0:DEPTH-1];
  reg [FIELDS*KEEP_W-1:0] rdata_reg;
  reg read_reg;

  wire [FIELDS*KEEP_W-1:0] wdata_kept;

  genvar f;
  generate
    for (f = 0; f < FIELDS; f = f + 1) begin : g_field
      assign wdata_kept[f*KEEP_W+:KEEP_W] = wdata[f*FIELD_W+:KEEP_W];
      assign rdata[f*FIELD_W+:FIELD_W] = read_reg ?
          {{(FIELD_W - KEEP_W) {1'b0}}, rdata_reg[f*KEEP_W+:KEEP_W]} : {FIELD_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    read_reg <= en && !we;
    if (en && we) begin
      mem[addr] <= wdata_kept;
    end
    if (en && !we) begin
      rdata_reg <= mem[addr];
    end
  end

endmodule
