// Read data pool of one client
//
// Beats of one ARID arrive in AR order and leave in the same order, so the
// pool is a ring with one write and one read pointer. Space is claimed for a
// whole burst before its AR goes out and given back as each beat leaves the
// ring. A run queue holds the tag and length of every accepted run, which
// marks the last beat of each run on the way out.

`include "anm_defs.vh"

module anm_axi_rd_buf #(
    parameter POOL_BEATS = 256,
    parameter RUN_DEPTH  = 8,
    parameter TAG_W      = `ANM_RTAG_W,
    parameter LEN_W      = 5,
    parameter DATA_W     = `ANM_DATA_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    // Space claim for the burst on offer
    input  wire [       LEN_W-1:0] claim_beats,
    output wire                    claim_room,
    input  wire                    claim_en,
    // Run queue
    input  wire                    run_valid,
    output wire                    run_ready,
    input  wire [       TAG_W-1:0] run_tag,
    input  wire [`ANM_BEATS_W-1:0] run_beats,
    // Beats from R
    input  wire                    wr_en,
    input  wire [      DATA_W-1:0] wr_data,
    // Beats to the client
    output wire                    out_valid,
    input  wire                    out_ready,
    output wire [      DATA_W-1:0] out_data,
    output wire [       TAG_W-1:0] out_tag,
    output wire                    out_last,
    output wire                    empty
);

  // The ring is written by R and read towards the client in the same cycle,
  // and the RAM macros have one port. We split it into an even and an odd
  // bank of one-port RAM. R always wins its bank, and a read that collides
  // waits one cycle, after which both pointers run on opposite banks.
  localparam BANK_DEPTH = POOL_BEATS / 2;
  localparam ROW_W = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam COUNT_W = $clog2(POOL_BEATS + 1);
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam OUT_W = TAG_W + 1 + DATA_W;
  localparam RUN_W = TAG_W + `ANM_BEATS_W;
  localparam RUN_COUNT_W = $clog2(RUN_DEPTH + 1);
  localparam [31:0] LAST_ROW_WORD = BANK_DEPTH - 1;
  localparam [ROW_W-1:0] LAST_ROW = LAST_ROW_WORD[ROW_W-1:0];
  localparam [31:0] POOL_WORD = POOL_BEATS;
  localparam [COUNT_W-1:0] POOL_COUNT = POOL_WORD[COUNT_W-1:0];
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH;
  localparam WIDE_W = COUNT_W + LEN_W;

  reg wr_bank_reg;
  reg [ROW_W-1:0] wr_row_reg;
  reg rd_bank_reg;
  reg [ROW_W-1:0] rd_row_reg;
  reg [COUNT_W-1:0] filled_reg;
  reg [COUNT_W-1:0] free_reg;
  reg [`ANM_BEATS_W-1:0] run_count_reg;
  reg pend_reg;
  reg pend_bank_reg;
  reg [TAG_W-1:0] pend_tag_reg;
  reg pend_last_reg;

  wire [DATA_W-1:0] bank_rdata[0:1];
  wire [OUT_COUNT_W-1:0] out_count;
  // Reads wait for room in the output queue, and the run queue level is not
  // needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire out_in_ready;
  wire [RUN_COUNT_W-1:0] run_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] out_word;
  wire run_head_valid;
  wire [RUN_W-1:0] run_head;

  // Run queue, lengths kept as beats minus one
  wire [`ANM_BEATS_W-1:0] run_final = run_beats - 1'b1;
  wire [TAG_W-1:0] head_tag = run_head[`ANM_BEATS_W+:TAG_W];
  wire [`ANM_BEATS_W-1:0] head_final = run_head[`ANM_BEATS_W-1:0];

  // Ring read
  wire rd_clash = wr_en && (wr_bank_reg == rd_bank_reg);
  wire [OUT_COUNT_W:0] out_used = {1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, pend_reg};
  wire rd_go = (filled_reg != {COUNT_W{1'b0}}) && !rd_clash && (out_used < OUT_LIMIT);
  wire rd_final = (run_count_reg == head_final);

  // Space
  wire [WIDE_W-1:0] free_wide = {{LEN_W{1'b0}}, free_reg};
  wire [WIDE_W-1:0] claim_wide = {{COUNT_W{1'b0}}, claim_beats};
  // A claim never exceeds the free count, so its upper bits are not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WIDE_W-1:0] claim_take = claim_en ? claim_wide : {WIDE_W{1'b0}};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      COUNT_W-1:0] free_next = free_reg + {{(COUNT_W - 1) {1'b0}}, rd_go} -
                                       claim_take[COUNT_W-1:0];

  // Bank ports
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_bank
      wire bank_we = wr_en && (wr_bank_reg == b);
      wire bank_re = rd_go && (rd_bank_reg == b);
      anm_ram_sp #(
          .WIDTH (DATA_W),
          .DEPTH (BANK_DEPTH),
          .ADDR_W(ROW_W)
      ) u_ram (
          .clk  (clk),
          .en   (bank_we || bank_re),
          .we   (bank_we),
          .addr (bank_we ? wr_row_reg : rd_row_reg),
          .wdata(wr_data),
          .rdata(bank_rdata[b])
      );
    end
  endgenerate

  // Pointers and counts
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_bank_reg   <= 1'b0;
      wr_row_reg    <= {ROW_W{1'b0}};
      rd_bank_reg   <= 1'b0;
      rd_row_reg    <= {ROW_W{1'b0}};
      filled_reg    <= {COUNT_W{1'b0}};
      free_reg      <= POOL_COUNT;
      run_count_reg <= {`ANM_BEATS_W{1'b0}};
      pend_reg      <= 1'b0;
    end else begin
      if (wr_en) begin
        wr_bank_reg <= !wr_bank_reg;
        if (wr_bank_reg) begin
          wr_row_reg <= (wr_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : wr_row_reg + 1'b1;
        end
      end

      if (rd_go) begin
        rd_bank_reg <= !rd_bank_reg;
        if (rd_bank_reg) begin
          rd_row_reg <= (rd_row_reg == LAST_ROW) ? {ROW_W{1'b0}} : rd_row_reg + 1'b1;
        end
        run_count_reg <= rd_final ? {`ANM_BEATS_W{1'b0}} : run_count_reg + 1'b1;
      end

      filled_reg <= filled_reg + {{(COUNT_W - 1) {1'b0}}, wr_en} - {{(COUNT_W - 1) {1'b0}}, rd_go};
      free_reg   <= free_next;
      pend_reg   <= rd_go;
    end
  end

  // Side data of the beat being read
  always @(posedge clk) begin
    if (rd_go) begin
      pend_bank_reg <= rd_bank_reg;
      pend_tag_reg  <= head_tag;
      pend_last_reg <= rd_final;
    end
  end

  anm_fifo #(
      .WIDTH  (RUN_W),
      .DEPTH  (RUN_DEPTH),
      .COUNT_W(RUN_COUNT_W)
  ) u_runs (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (run_valid),
      .in_ready (run_ready),
      .in_data  ({run_tag, run_final}),
      .out_valid(run_head_valid),
      .out_ready(rd_go && rd_final),
      .out_data (run_head),
      .count    (run_fill)
  );

  // Output queue covers the RAM read latency
  anm_fifo #(
      .WIDTH  (OUT_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pend_reg),
      .in_ready (out_in_ready),
      .in_data  ({pend_tag_reg, pend_last_reg, bank_rdata[pend_bank_reg]}),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_word),
      .count    (out_count)
  );

  assign claim_room = (free_wide >= claim_wide);
  assign out_tag = out_word[DATA_W+1+:TAG_W];
  assign out_last = out_word[DATA_W];
  assign out_data = out_word[DATA_W-1:0];
  assign empty = (free_reg == POOL_COUNT) && !pend_reg && !out_valid && !run_head_valid;

endmodule
