// One-port RAM wrapper

`include "anm_defs.vh"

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

  // Flops up to 4,096 bits, RAM macros above
  localparam FLOP_LIMIT = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= FLOP_LIMIT;

  // Macro shape
  localparam KIND_2048X39 = 0;
  localparam KIND_256X32 = 1;
  localparam KIND_64X256 = 2;
  localparam KIND_256X256 = 3;
  localparam KIND = (DEPTH > 256 && WIDTH <= 39) ? KIND_2048X39 :
                    (WIDTH <= 32) ? KIND_256X32 :
                    (DEPTH <= 64) ? KIND_64X256 : KIND_256X256;
  localparam MACRO_DEPTH = (KIND == KIND_2048X39) ? 2048 : (KIND == KIND_64X256) ? 64 : 256;
  localparam MACRO_WIDTH = (KIND == KIND_2048X39) ? 39 : (KIND == KIND_256X32) ? 32 : 256;
  localparam MACRO_ADDR_W = (KIND == KIND_2048X39) ? 11 : (KIND == KIND_64X256) ? 6 : 8;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // Callers must take read data in the cycle after the read, because the
  // macros do not hold their output
  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            mem[addr] <= wdata;
          end else begin
            rdata_reg <= mem[addr];
          end
        end
      end

      assign rdata = rdata_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] macro_addr;
      wire [BANK_W-1:0] bank;
      reg [BANK_W-1:0] bank_reg;
      wire [COLUMNS*MACRO_WIDTH-1:0] wdata_wide;
      wire [BANKS*COLUMNS*MACRO_WIDTH-1:0] rdata_all;

      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign macro_addr = addr[MACRO_ADDR_W-1:0];
        assign bank = addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_pad
        assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign bank = {BANK_W{1'b0}};
      end

      assign wdata_wide = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wdata};

      always @(posedge clk) begin
        if (en && !we) begin
          bank_reg <= bank;
        end
      end

      genvar b;
      genvar c;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_en = en && (bank == b);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_rd;
          wire [MACRO_WIDTH-1:0] macro_wd = wdata_wide[c*MACRO_WIDTH+:MACRO_WIDTH];
          if (KIND == KIND_2048X39) begin : g_m
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (KIND == KIND_256X32) begin : g_m
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else if (KIND == KIND_64X256) begin : g_m
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end else begin : g_m
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (bank_en),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (macro_wd),
                .rd_out (macro_rd)
            );
          end
          assign rdata_all[(b*COLUMNS+c)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
        end
      end

      // Bank select as an AND-OR tree, so no index can pass the last bank
      wire [COLUMNS*MACRO_WIDTH-1:0] select_chain[0:BANKS];
      assign select_chain[0] = {(COLUMNS * MACRO_WIDTH) {1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin : g_select
        localparam [BANK_W-1:0] BANK_ID = b;
        assign select_chain[b+1] = select_chain[b] |
            ({(COLUMNS * MACRO_WIDTH) {bank_reg == BANK_ID}} &
             rdata_all[b*COLUMNS*MACRO_WIDTH+:COLUMNS*MACRO_WIDTH]);
      end

      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] rdata_bank = select_chain[BANKS];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rdata = rdata_bank[WIDTH-1:0];
    end
  endgenerate

endmodule
