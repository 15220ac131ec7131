// RAM wrapper with one read and one write port

`include "anm_defs.vh"

module anm_ram_1r1w #(
    parameter WIDTH  = 32,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              wr_en,
    input  wire [ADDR_W-1:0] wr_addr,
    input  wire [ WIDTH-1:0] wr_data,
    input  wire              rd_en,
    input  wire [ADDR_W-1:0] rd_addr,
    output wire [ WIDTH-1:0] rd_data
);

  // Flops up to 4,096 bits, register-file macros above
  localparam FLOP_LIMIT = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= FLOP_LIMIT;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : 128;
  localparam MACRO_ADDR_W = (DEPTH <= 64) ? 6 : 7;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

  // Callers must take read data in the cycle after the read, because the
  // macros do not hold their output
  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en) begin
          mem[wr_addr] <= wr_data;
        end
        if (rd_en) begin
          rd_data_reg <= mem[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end else begin : g_macros
      wire [MACRO_ADDR_W-1:0] wr_macro_addr;
      wire [MACRO_ADDR_W-1:0] rd_macro_addr;
      wire [BANK_W-1:0] wr_bank;
      wire [BANK_W-1:0] rd_bank;
      reg [BANK_W-1:0] rd_bank_reg;
      wire [COLUMNS*MACRO_WIDTH-1:0] wr_data_wide;
      wire [BANKS*COLUMNS*MACRO_WIDTH-1:0] rd_data_all;

      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign wr_macro_addr = wr_addr[MACRO_ADDR_W-1:0];
        assign rd_macro_addr = rd_addr[MACRO_ADDR_W-1:0];
        assign wr_bank = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign rd_bank = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else begin : g_pad
        assign wr_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign rd_macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign wr_bank = {BANK_W{1'b0}};
        assign rd_bank = {BANK_W{1'b0}};
      end

      assign wr_data_wide = {{(COLUMNS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};

      always @(posedge clk) begin
        if (rd_en) begin
          rd_bank_reg <= rd_bank;
        end
      end

      genvar b;
      genvar c;
      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        wire bank_wr = wr_en && (wr_bank == b);
        wire bank_rd = rd_en && (rd_bank == b);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_col
          wire [MACRO_WIDTH-1:0] macro_rd;
          if (MACRO_DEPTH == 64) begin : g_m
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (bank_wr),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .ren_in   (bank_rd),
                .raddr_in (rd_macro_addr),
                .rdata_out(macro_rd)
            );
          end else begin : g_m
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .rclk     (clk),
                .wen_in   (bank_wr),
                .waddr_in (wr_macro_addr),
                .wdata_in (wr_data_wide[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}}),
                .ren_in   (bank_rd),
                .raddr_in (rd_macro_addr),
                .rdata_out(macro_rd)
            );
          end
          assign rd_data_all[(b*COLUMNS+c)*MACRO_WIDTH+:MACRO_WIDTH] = macro_rd;
        end
      end

      // Bank select as an AND-OR tree, so no index can pass the last bank
      wire [COLUMNS*MACRO_WIDTH-1:0] select_chain[0:BANKS];
      assign select_chain[0] = {(COLUMNS * MACRO_WIDTH) {1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin : g_select
        localparam [BANK_W-1:0] BANK_ID = b;
        assign select_chain[b+1] = select_chain[b] |
            ({(COLUMNS * MACRO_WIDTH) {rd_bank_reg == BANK_ID}} &
             rd_data_all[b*COLUMNS*MACRO_WIDTH+:COLUMNS*MACRO_WIDTH]);
      end

      // Pad bits of the last column are never read
      /* verilator lint_off UNUSEDSIGNAL */
      wire [COLUMNS*MACRO_WIDTH-1:0] rd_data_bank = select_chain[BANKS];
      /* verilator lint_on UNUSEDSIGNAL */
      assign rd_data = rd_data_bank[WIDTH-1:0];
    end
  endgenerate

endmodule
