// Address run to INCR burst splitter
//
// A run is cut at every 4 KB page boundary. A piece between two cuts that
// holds SINGLE_MAX beats or fewer goes out whole, and a longer one is cut
// into bursts of MAX_BEATS with a shorter last burst. The burst on offer sits
// in registers, and the one after it is worked out in the cycle it is taken.

`include "anm_defs.vh"

module anm_axi_split #(
    parameter SINGLE_MAX = `ANM_CELL_BEATS,
    parameter MAX_BEATS  = `ANM_BURST_BEATS,
    parameter LEN_W      = 5
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire                    cmd_valid,
    output wire                    cmd_ready,
    input  wire [ `ANM_ADDR_W-1:0] cmd_addr,
    input  wire [`ANM_BEATS_W-1:0] cmd_beats,
    output wire                    burst_valid,
    input  wire                    burst_take,
    output wire [ `ANM_ADDR_W-1:0] burst_addr,
    output wire [       LEN_W-1:0] burst_beats,
    output wire                    burst_last
);

  localparam BEAT_SHIFT = 5;
  localparam PAGE_W = 7;
  localparam [31:0] PAGE_WORD = `ANM_PAGE_BYTES >> BEAT_SHIFT;
  localparam [PAGE_W:0] PAGE_BEATS = PAGE_WORD[PAGE_W:0];
  localparam [31:0] SINGLE_WORD = SINGLE_MAX;
  localparam [31:0] MAX_WORD = MAX_BEATS;
  localparam [`ANM_BEATS_W-1:0] SINGLE_LIMIT = SINGLE_WORD[`ANM_BEATS_W-1:0];
  localparam [`ANM_BEATS_W-1:0] BURST_LIMIT = MAX_WORD[`ANM_BEATS_W-1:0];

  reg busy_reg;
  reg [`ANM_ADDR_W-1:0] addr_reg;
  reg [`ANM_BEATS_W-1:0] left_reg;
  reg [LEN_W-1:0] len_reg;
  reg last_reg;

  wire accept = cmd_valid && !busy_reg;
  wire advance = busy_reg && burst_take;

  // Next burst start
  wire [ `ANM_ADDR_W-1:0] step_addr = addr_reg + {{(`ANM_ADDR_W - LEN_W - BEAT_SHIFT) {1'b0}},
                                                  len_reg, {BEAT_SHIFT{1'b0}}};
  wire [`ANM_BEATS_W-1:0] step_left = left_reg - {{(`ANM_BEATS_W - LEN_W) {1'b0}}, len_reg};

  wire [`ANM_ADDR_W-1:0] start_addr = busy_reg ? step_addr : cmd_addr;
  wire [`ANM_BEATS_W-1:0] start_left = busy_reg ? step_left : cmd_beats;
  wire run_start = !busy_reg;

  // Length of the burst at start_addr
  wire [PAGE_W-1:0] page_beat = start_addr[BEAT_SHIFT+:PAGE_W];
  wire [PAGE_W:0] page_left = PAGE_BEATS - {1'b0, page_beat};
  wire [`ANM_BEATS_W-1:0] page_left_wide = {{(`ANM_BEATS_W - PAGE_W - 1) {1'b0}}, page_left};
  wire [`ANM_BEATS_W-1:0] piece = (start_left < page_left_wide) ? start_left : page_left_wide;
  wire piece_start = run_start || (page_beat == {PAGE_W{1'b0}});
  wire whole_piece = piece_start && (piece <= SINGLE_LIMIT);
  wire [`ANM_BEATS_W-1:0] start_len = (whole_piece || (piece < BURST_LIMIT)) ? piece : BURST_LIMIT;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      busy_reg <= 1'b0;
    end else if (accept) begin
      busy_reg <= 1'b1;
    end else if (advance && last_reg) begin
      busy_reg <= 1'b0;
    end
  end

  // Burst on offer
  always @(posedge clk) begin
    if (accept || (advance && !last_reg)) begin
      addr_reg <= start_addr;
      left_reg <= start_left;
      len_reg  <= start_len[LEN_W-1:0];
      last_reg <= (start_left == start_len);
    end
  end

  assign cmd_ready   = !busy_reg;
  assign burst_valid = busy_reg;
  assign burst_addr  = addr_reg;
  assign burst_beats = len_reg;
  assign burst_last  = last_reg;

endmodule
