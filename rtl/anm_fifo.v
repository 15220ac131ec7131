// First-word-fall-through FIFO wrapper
//
// Small FIFOs are a flop array read combinationally. Large ones keep their
// entries in a two-port RAM and prefetch into a three-entry output buffer,
// which hides the RAM's read latency so one entry can leave every cycle.

`include "anm_defs.vh"

module anm_fifo #(
    parameter WIDTH   = 32,
    parameter DEPTH   = 4,
    parameter COUNT_W = 3
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire               clear,
    input  wire               in_valid,
    output wire               in_ready,
    input  wire [  WIDTH-1:0] in_data,
    output wire               out_valid,
    input  wire               out_ready,
    output wire [  WIDTH-1:0] out_data,
    output wire [COUNT_W-1:0] count
);

  localparam FLOP_LIMIT = 4096;
  localparam USE_FLOPS = (WIDTH * DEPTH) <= FLOP_LIMIT;
  localparam PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam [31:0] LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] LAST_ENTRY = LAST_INDEX[PTR_W-1:0];
  localparam [31:0] DEPTH_WORD = DEPTH;
  localparam [COUNT_W-1:0] FULL_COUNT = DEPTH_WORD[COUNT_W-1:0];

  wire push = in_valid && in_ready;
  wire pop = out_valid && out_ready;

  generate
    if (USE_FLOPS) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] count_reg;

      always @(posedge clk) begin
        if (push) begin
          mem[wr_ptr_reg] <= in_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg <= {PTR_W{1'b0}};
          rd_ptr_reg <= {PTR_W{1'b0}};
          count_reg  <= {COUNT_W{1'b0}};
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (pop) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          count_reg <= count_reg + {{(COUNT_W - 1) {1'b0}}, push} - {{(COUNT_W - 1) {1'b0}}, pop};
        end
      end

      assign in_ready  = (count_reg != FULL_COUNT);
      assign out_valid = (count_reg != {COUNT_W{1'b0}});
      assign out_data  = mem[rd_ptr_reg];
      assign count     = count_reg;
    end else begin : g_ram
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [PTR_W-1:0] rd_ptr_reg;
      reg [COUNT_W-1:0] ram_count_reg;
      reg read_pending_reg;
      reg [1:0] buf_count_reg;
      reg [1:0] buf_head_reg;
      // Four words so every value of the two-bit head indexes a word
      reg [WIDTH-1:0] buf_data[0:3];
      wire [WIDTH-1:0] ram_rd_data;

      // Prefetch whenever the buffer can take the data a cycle later
      wire ram_read = (ram_count_reg != {COUNT_W{1'b0}}) &&
                      ({1'b0, buf_count_reg} + {2'b00, read_pending_reg} < 3'd3);
      wire [2:0] buf_end = {1'b0, buf_head_reg} + {1'b0, buf_count_reg};
      wire [1:0] buf_tail = (buf_end >= 3'd3) ? buf_end[1:0] + 2'd1 : buf_end[1:0];
      wire buf_pop = pop;

      anm_ram_1r1w #(
          .WIDTH (WIDTH),
          .DEPTH (DEPTH),
          .ADDR_W(PTR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (push),
          .wr_addr(wr_ptr_reg),
          .wr_data(in_data),
          .rd_en  (ram_read),
          .rd_addr(rd_ptr_reg),
          .rd_data(ram_rd_data)
      );

      always @(posedge clk) begin
        if (read_pending_reg) begin
          buf_data[buf_tail] <= ram_rd_data;
        end
      end

      always @(posedge clk) begin
        if (!rst_n || clear) begin
          wr_ptr_reg       <= {PTR_W{1'b0}};
          rd_ptr_reg       <= {PTR_W{1'b0}};
          ram_count_reg    <= {COUNT_W{1'b0}};
          read_pending_reg <= 1'b0;
          buf_count_reg    <= 2'd0;
          buf_head_reg     <= 2'd0;
        end else begin
          if (push) begin
            wr_ptr_reg <= (wr_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : wr_ptr_reg + 1'b1;
          end
          if (ram_read) begin
            rd_ptr_reg <= (rd_ptr_reg == LAST_ENTRY) ? {PTR_W{1'b0}} : rd_ptr_reg + 1'b1;
          end
          ram_count_reg <= ram_count_reg + {{(COUNT_W - 1) {1'b0}}, push} -
                           {{(COUNT_W - 1) {1'b0}}, ram_read};
          read_pending_reg <= ram_read;
          buf_count_reg <= buf_count_reg + {1'b0, read_pending_reg} - {1'b0, buf_pop};
          if (buf_pop) begin
            buf_head_reg <= (buf_head_reg == 2'd2) ? 2'd0 : buf_head_reg + 2'd1;
          end
        end
      end

      assign in_ready = (ram_count_reg != FULL_COUNT);
      assign out_valid = (buf_count_reg != 2'd0);
      assign out_data = buf_data[buf_head_reg];
      assign count = ram_count_reg + {{(COUNT_W - 2) {1'b0}}, buf_count_reg} +
                     {{(COUNT_W - 1) {1'b0}}, read_pending_reg};
    end
  endgenerate

endmodule
