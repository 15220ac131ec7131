// Clutter word prefetch and per-look FIFOs
//
// We walk the chunks of the frame (row, chunk, look) and request each one
// after taking its beats from that look's FIFO credit, so every returning
// beat has a place. Beats come back in request order and a small tracker
// tells each one its look. The scan claims words in lockstep over the looks,
// and a cell reads its words when it arrives from winsum.

`include "anm_defs.vh"

module anm_cmap_fetch #(
    parameter ROW_W = 8,
    parameter CHUNK_W = 3,
    // Credits count 0 to 64 beats
    parameter CREDIT_W = 7
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     flush,
    input  wire                                     unwind,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the clutter input bases are used here
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                     run,
    input  wire [               `ANM_MAX_LOOKS-1:0] look_en,
    input  wire [                  `ANM_LOOK_W-1:0] look_last,
    input  wire [                        ROW_W-1:0] row_last,
    input  wire [                      CHUNK_W-1:0] chunk_last,
    input  wire [                              4:0] last_beats,
    // Read commands and beats
    output wire                                     rd_cmd_valid,
    input  wire                                     rd_cmd_ready,
    output wire [                  `ANM_ADDR_W-1:0] rd_cmd_addr,
    output wire [                 `ANM_BEATS_W-1:0] rd_cmd_beats,
    input  wire                                     rd_valid,
    input  wire [                  `ANM_DATA_W-1:0] rd_data,
    // Claims by the scan
    input  wire                                     claim_beat,
    output wire [               `ANM_MAX_LOOKS-1:0] has_one,
    output wire [               `ANM_MAX_LOOKS-1:0] has_two,
    // Cells
    input  wire                                     cell_read,
    input  wire                                     cell_row_end,
    output wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] cell_word,
    // Copy of the words for the clutter tests, loaded only when test_load
    input  wire                                     test_load,
    output wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] test_word,
    // State seen by the checker and the idle flag
    output wire [      `ANM_MAX_LOOKS*CREDIT_W-1:0] credit,
    output wire                                     quiet
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_CM_WORD_W;
  localparam DATA_W = `ANM_DATA_W;
  localparam ADDR_W = `ANM_ADDR_W;
  localparam LOOK_W = `ANM_LOOK_W;
  localparam LANE_W = 2;
  localparam BEAT_W = 5;
  localparam FIFO_BEATS = `ANM_CM_FIFO_CHUNKS * `ANM_CM_CHUNK_BEATS;
  localparam PTR_W = $clog2(FIFO_BEATS);
  localparam TRK_DEPTH = 16;
  localparam TRK_COUNT_W = 5;
  localparam TRK_W = LOOK_W + BEAT_W;
  localparam [BEAT_W-1:0] CHUNK_BEATS = `ANM_CM_CHUNK_BEATS;
  localparam [CREDIT_W-1:0] FULL_CREDIT = FIFO_BEATS;
  localparam [LANE_W-1:0] LAST_LANE = 2'd3;

  integer l;

  // Next chunk request
  reg [LOOK_W-1:0] gen_look_reg;
  reg [CHUNK_W-1:0] gen_chunk_reg;
  reg [ROW_W-1:0] gen_row_reg;
  reg gen_done_reg;
  reg [CREDIT_W-1:0] credit_reg[0:LOOKS-1];
  reg cmd_valid_reg;
  reg [ADDR_W-1:0] cmd_addr_reg;
  reg [BEAT_W-1:0] cmd_beats_reg;

  wire trk_in_ready;
  wire gen_chunk_end = (gen_chunk_reg == chunk_last);
  wire [BEAT_W-1:0] gen_beats = gen_chunk_end ? last_beats : CHUNK_BEATS;
  wire [      ADDR_W-1:0] gen_offset = {{(ADDR_W - ROW_W - 12) {1'b0}}, gen_row_reg, 12'd0} |
                                       {{(ADDR_W - CHUNK_W - 9) {1'b0}}, gen_chunk_reg, 9'd0};

  reg [ADDR_W-1:0] gen_base;
  reg [CREDIT_W-1:0] gen_credit;
  always @(*) begin
    gen_base   = job_cfg[`ANM_JOB_CM_IN_LSB(0)+:ADDR_W];
    gen_credit = credit_reg[0];
    for (l = 1; l < LOOKS; l = l + 1) begin
      if (gen_look_reg == l[LOOK_W-1:0]) begin
        gen_base   = job_cfg[`ANM_JOB_CM_IN_LSB(l)+:ADDR_W];
        gen_credit = credit_reg[l];
      end
    end
  end

  wire cmd_fire = cmd_valid_reg && !unwind && rd_cmd_ready;
  wire cmd_free = !cmd_valid_reg || cmd_fire;
  wire load = run && !gen_done_reg && cmd_free && trk_in_ready &&
      (gen_credit >= {{(CREDIT_W - BEAT_W) {1'b0}}, gen_beats});

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      gen_look_reg  <= {LOOK_W{1'b0}};
      gen_chunk_reg <= {CHUNK_W{1'b0}};
      gen_row_reg   <= {ROW_W{1'b0}};
      gen_done_reg  <= 1'b0;
      cmd_valid_reg <= 1'b0;
    end else begin
      if (load) begin
        cmd_valid_reg <= 1'b1;
        if (gen_look_reg == look_last) begin
          gen_look_reg <= {LOOK_W{1'b0}};
          if (gen_chunk_end) begin
            gen_chunk_reg <= {CHUNK_W{1'b0}};
            if (gen_row_reg == row_last) begin
              gen_done_reg <= 1'b1;
            end else begin
              gen_row_reg <= gen_row_reg + 1'b1;
            end
          end else begin
            gen_chunk_reg <= gen_chunk_reg + 1'b1;
          end
        end else begin
          gen_look_reg <= gen_look_reg + 1'b1;
        end
      end else if (cmd_fire) begin
        cmd_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cmd_addr_reg  <= gen_base + gen_offset;
      cmd_beats_reg <= gen_beats;
    end
  end

  assign rd_cmd_valid = cmd_valid_reg && !unwind;
  assign rd_cmd_addr  = cmd_addr_reg;
  assign rd_cmd_beats = {{(`ANM_BEATS_W - BEAT_W) {1'b0}}, cmd_beats_reg};

  // Tracker of requested chunks, in request order
  reg beat_valid_reg;
  reg [DATA_W-1:0] beat_data_reg;
  reg [BEAT_W-1:0] trk_beat_reg;
  wire trk_out_valid;
  wire [TRK_W-1:0] trk_head;
  wire [TRK_COUNT_W-1:0] trk_count;
  wire [LOOK_W-1:0] head_look = trk_head[BEAT_W+:LOOK_W];
  wire [BEAT_W-1:0] head_beats = trk_head[BEAT_W-1:0];
  wire head_done = beat_valid_reg && (trk_beat_reg + 1'b1 == head_beats);

  anm_fifo #(
      .WIDTH  (TRK_W),
      .DEPTH  (TRK_DEPTH),
      .COUNT_W(TRK_COUNT_W)
  ) u_tracker (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (load),
      .in_ready (trk_in_ready),
      .in_data  ({gen_look_reg, gen_beats}),
      .out_valid(trk_out_valid),
      .out_ready(head_done),
      .out_data (trk_head),
      .count    (trk_count)
  );

  // Beats are registered once on arrival and written the cycle after
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
      trk_beat_reg   <= {BEAT_W{1'b0}};
    end else begin
      beat_valid_reg <= rd_valid && !unwind;
      if (head_done) begin
        trk_beat_reg <= {BEAT_W{1'b0}};
      end else if (beat_valid_reg) begin
        trk_beat_reg <= trk_beat_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      beat_data_reg <= rd_data;
    end
  end

  // Consume position, shared by the looks
  reg [PTR_W-1:0] cons_ptr_reg;
  reg [LANE_W-1:0] cons_lane_reg;
  wire beat_end = cell_read && (cell_row_end || (cons_lane_reg == LAST_LANE));

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cons_ptr_reg  <= {PTR_W{1'b0}};
      cons_lane_reg <= {LANE_W{1'b0}};
    end else if (cell_read) begin
      if (beat_end) begin
        cons_ptr_reg  <= cons_ptr_reg + 1'b1;
        cons_lane_reg <= {LANE_W{1'b0}};
      end else begin
        cons_lane_reg <= cons_lane_reg + 1'b1;
      end
    end
  end

  reg read_valid_reg;
  reg [LANE_W-1:0] read_lane_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      read_valid_reg <= 1'b0;
    end else begin
      read_valid_reg <= cell_read;
    end
  end

  always @(posedge clk) begin
    read_lane_reg <= cons_lane_reg;
  end

  // FIFOs, credits and unclaimed beats
  wire [LOOKS-1:0] arrive;
  wire [LOOKS-1:0] ready_nonzero;

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      localparam [LOOK_W-1:0] LOOK_ID = g;
      reg [PTR_W-1:0] wr_ptr_reg;
      reg [CREDIT_W-1:0] ready_reg;
      reg [WORD_W-1:0] word_reg;
      reg [WORD_W-1:0] test_word_reg;
      wire [DATA_W-1:0] ram_rd_data;
      wire take = (gen_look_reg == LOOK_ID) && load;
      wire free = beat_end && look_en[g];
      wire claim = claim_beat && look_en[g];

      assign arrive[g] = beat_valid_reg && (head_look == LOOK_ID);

      anm_ram_1r1w #(
          .WIDTH (DATA_W),
          .DEPTH (FIFO_BEATS),
          .ADDR_W(PTR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (arrive[g]),
          .wr_addr(wr_ptr_reg),
          .wr_data(beat_data_reg),
          .rd_en  (cell_read && look_en[g]),
          .rd_addr(cons_ptr_reg),
          .rd_data(ram_rd_data)
      );

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          wr_ptr_reg    <= {PTR_W{1'b0}};
          ready_reg     <= {CREDIT_W{1'b0}};
          credit_reg[g] <= FULL_CREDIT;
        end else begin
          if (arrive[g]) begin
            wr_ptr_reg <= wr_ptr_reg + 1'b1;
          end
          ready_reg <= ready_reg + {{(CREDIT_W - 1) {1'b0}}, arrive[g]} -
                       {{(CREDIT_W - 1) {1'b0}}, claim};
          credit_reg[g] <= credit_reg[g] + {{(CREDIT_W - 1) {1'b0}}, free} -
                           (take ? {{(CREDIT_W - BEAT_W) {1'b0}}, gen_beats} : {CREDIT_W{1'b0}});
        end
      end

      // Word select, zero when no word was read so the tests see no unknowns
      always @(posedge clk) begin
        if (read_valid_reg && look_en[g]) begin
          word_reg <= ram_rd_data[read_lane_reg*WORD_W+:WORD_W];
        end else begin
          word_reg <= {WORD_W{1'b0}};
        end
      end

      // The multipliers of the tests sit right behind this copy, so jobs
      // without clutter tests keep it at zero. A load enable here cost the
      // multipliers 300 ps in synthesis, while the zero only widens the select.
      always @(posedge clk) begin
        if (test_load && read_valid_reg && look_en[g]) begin
          test_word_reg <= ram_rd_data[read_lane_reg*WORD_W+:WORD_W];
        end else begin
          test_word_reg <= {WORD_W{1'b0}};
        end
      end

      assign ready_nonzero[g] = (ready_reg != {CREDIT_W{1'b0}});
      assign has_one[g] = !look_en[g] || ready_nonzero[g] || arrive[g];
      assign has_two[g] = !look_en[g] || (ready_reg > {{(CREDIT_W - 1) {1'b0}}, 1'b1}) ||
          (ready_nonzero[g] && arrive[g]);
      assign cell_word[g*WORD_W+:WORD_W] = word_reg;
      assign test_word[g*WORD_W+:WORD_W] = test_word_reg;
      assign credit[g*CREDIT_W+:CREDIT_W] = credit_reg[g];
    end
  endgenerate

  assign quiet = !cmd_valid_reg && !trk_out_valid && !beat_valid_reg;

  // The tracker count is only compared by its own ready flag
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TRK_COUNT_W-1:0] unused_count = trk_count;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
