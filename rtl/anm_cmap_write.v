// Clutter write staging and write requests
//
// Updated words are packed four to a beat per look into two chunk slots of
// staging. When a chunk is complete for all looks we request its write for
// looks 0 to L-1 in turn, and the data side streams each request's beats
// once the request has been taken. A slot is free again once its last beat
// has been read, and acks are only counted for the idle flag.

`include "anm_defs.vh"

module anm_cmap_write #(
    parameter ROW_W   = 8,
    parameter CHUNK_W = 3
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire                                     flush,
    input  wire                                     unwind,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the clutter output bases are used here
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `ANM_MAX_LOOKS-1:0] look_en,
    input  wire [                  `ANM_LOOK_W-1:0] look_last,
    input  wire [                        ROW_W-1:0] row_last,
    input  wire [                      CHUNK_W-1:0] chunk_last,
    // Updated cells
    input  wire                                     cell_valid,
    input  wire                                     cell_row_end,
    input  wire                                     cell_chunk_end,
    input  wire [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] cell_word,
    // Clutter writes
    output wire                                     wr_req_valid,
    input  wire                                     wr_req_ready,
    output wire [                  `ANM_ADDR_W-1:0] wr_req_addr,
    output wire [                 `ANM_BEATS_W-1:0] wr_req_beats,
    output wire [              `ANM_CM_WORDS_W-1:0] wr_req_last_words,
    output wire                                     wr_data_valid,
    input  wire                                     wr_data_ready,
    output wire [                  `ANM_DATA_W-1:0] wr_data,
    input  wire                                     wr_ack,
    // Staging slots and progress
    output wire                                     slot_free,
    output wire                                     frame_written,
    output wire                                     quiet
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_CM_WORD_W;
  localparam DATA_W = `ANM_DATA_W;
  localparam ADDR_W = `ANM_ADDR_W;
  localparam LOOK_W = `ANM_LOOK_W;
  localparam LANES = DATA_W / WORD_W;
  localparam LANE_W = 2;
  localparam WORDS_W = `ANM_CM_WORDS_W;
  localparam BEAT_W = 4;
  localparam SLOTS = 2;
  localparam STAGE_DEPTH = SLOTS * `ANM_CM_CHUNK_BEATS;
  localparam STAGE_ADDR_W = $clog2(STAGE_DEPTH);
  localparam GRANT_W = 4;
  localparam ACK_W = 8;
  localparam OUT_DEPTH = 4;
  localparam OUT_COUNT_W = 3;
  localparam [31:0] LAST_LANE_WORD = LANES - 1;
  localparam [LANE_W-1:0] LAST_LANE = LAST_LANE_WORD[LANE_W-1:0];
  localparam [OUT_COUNT_W:0] OUT_LIMIT = OUT_DEPTH;

  integer l;

  // Packing
  reg [LANE_W-1:0] pack_lane_reg;
  reg [BEAT_W-1:0] fill_beat_reg;
  reg fill_slot_reg;

  wire beat_end = cell_valid && (cell_row_end || (pack_lane_reg == LAST_LANE));
  wire chunk_end = beat_end && cell_chunk_end;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pack_lane_reg <= {LANE_W{1'b0}};
      fill_beat_reg <= {BEAT_W{1'b0}};
      fill_slot_reg <= 1'b0;
    end else if (cell_valid) begin
      if (beat_end) begin
        pack_lane_reg <= {LANE_W{1'b0}};
        if (chunk_end) begin
          fill_beat_reg <= {BEAT_W{1'b0}};
          fill_slot_reg <= !fill_slot_reg;
        end else begin
          fill_beat_reg <= fill_beat_reg + 1'b1;
        end
      end else begin
        pack_lane_reg <= pack_lane_reg + 1'b1;
      end
    end
  end

  // Completed chunks, their last beat and its word count
  reg [  SLOTS-1:0] slot_ready_reg;
  reg [ BEAT_W-1:0] slot_last_reg  [0:SLOTS-1];
  reg [WORDS_W-1:0] slot_words_reg [0:SLOTS-1];

  always @(posedge clk) begin
    if (chunk_end) begin
      slot_last_reg[fill_slot_reg]  <= fill_beat_reg;
      slot_words_reg[fill_slot_reg] <= {1'b0, pack_lane_reg} + 1'b1;
    end
  end

  // Requests
  reg req_slot_reg;
  reg [LOOK_W-1:0] req_look_reg;
  reg [CHUNK_W-1:0] req_chunk_reg;
  reg [ROW_W-1:0] req_row_reg;
  reg req_done_reg;
  reg req_valid_reg;
  reg [ADDR_W-1:0] req_addr_reg;
  reg [BEAT_W:0] req_beats_reg;
  reg [WORDS_W-1:0] req_words_reg;

  wire req_fire = req_valid_reg && !unwind && wr_req_ready;
  wire req_load = slot_ready_reg[req_slot_reg] && !req_done_reg && !unwind &&
      (!req_valid_reg || req_fire);
  wire req_slot_done = req_load && (req_look_reg == look_last);
  wire [ADDR_W-1:0] req_offset = {{(ADDR_W - ROW_W - 12) {1'b0}}, req_row_reg, 12'd0} |
                                 {{(ADDR_W - CHUNK_W - 9) {1'b0}}, req_chunk_reg, 9'd0};

  reg [ADDR_W-1:0] req_base;
  always @(*) begin
    req_base = job_cfg[`ANM_JOB_CM_OUT_LSB(0)+:ADDR_W];
    for (l = 1; l < LOOKS; l = l + 1) begin
      if (req_look_reg == l[LOOK_W-1:0]) begin
        req_base = job_cfg[`ANM_JOB_CM_OUT_LSB(l)+:ADDR_W];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      slot_ready_reg <= {SLOTS{1'b0}};
      req_slot_reg   <= 1'b0;
      req_look_reg   <= {LOOK_W{1'b0}};
      req_chunk_reg  <= {CHUNK_W{1'b0}};
      req_row_reg    <= {ROW_W{1'b0}};
      req_done_reg   <= 1'b0;
      req_valid_reg  <= 1'b0;
    end else begin
      if (req_slot_done) begin
        slot_ready_reg[req_slot_reg] <= 1'b0;
      end
      if (chunk_end) begin
        slot_ready_reg[fill_slot_reg] <= 1'b1;
      end
      if (req_load) begin
        req_valid_reg <= 1'b1;
        if (req_slot_done) begin
          req_look_reg <= {LOOK_W{1'b0}};
          req_slot_reg <= !req_slot_reg;
          if (req_chunk_reg == chunk_last) begin
            req_chunk_reg <= {CHUNK_W{1'b0}};
            if (req_row_reg == row_last) begin
              req_done_reg <= 1'b1;
            end else begin
              req_row_reg <= req_row_reg + 1'b1;
            end
          end else begin
            req_chunk_reg <= req_chunk_reg + 1'b1;
          end
        end else begin
          req_look_reg <= req_look_reg + 1'b1;
        end
      end else if (req_fire) begin
        req_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (req_load) begin
      req_addr_reg  <= req_base + req_offset;
      req_beats_reg <= {1'b0, slot_last_reg[req_slot_reg]} + 1'b1;
      req_words_reg <= slot_words_reg[req_slot_reg];
    end
  end

  assign wr_req_valid = req_valid_reg && !unwind;
  assign wr_req_addr = req_addr_reg;
  assign wr_req_beats = {{(`ANM_BEATS_W - BEAT_W - 1) {1'b0}}, req_beats_reg};
  assign wr_req_last_words = req_words_reg;

  // Data, read from staging once its request has been taken
  reg [GRANT_W-1:0] granted_reg;
  reg data_slot_reg;
  reg [LOOK_W-1:0] data_look_reg;
  reg [BEAT_W-1:0] data_beat_reg;
  reg read_pending_reg;
  reg [LOOK_W-1:0] read_look_reg;
  reg [ACK_W-1:0] acks_owed_reg;

  wire out_valid;
  wire [OUT_COUNT_W-1:0] out_count;
  wire stream_read = (granted_reg != {GRANT_W{1'b0}}) && !unwind &&
      ({1'b0, out_count} + {{OUT_COUNT_W{1'b0}}, read_pending_reg} < OUT_LIMIT);
  wire data_req_end = stream_read && (data_beat_reg == slot_last_reg[data_slot_reg]);
  wire data_slot_end = data_req_end && (data_look_reg == look_last);
  wire ack = wr_ack && !unwind;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      granted_reg      <= {GRANT_W{1'b0}};
      data_slot_reg    <= 1'b0;
      data_look_reg    <= {LOOK_W{1'b0}};
      data_beat_reg    <= {BEAT_W{1'b0}};
      read_pending_reg <= 1'b0;
      acks_owed_reg    <= {ACK_W{1'b0}};
    end else begin
      granted_reg <= granted_reg + {{(GRANT_W - 1) {1'b0}}, req_fire} -
                     {{(GRANT_W - 1) {1'b0}}, data_req_end};
      acks_owed_reg <= acks_owed_reg + {{(ACK_W - 1) {1'b0}}, req_fire} -
                       {{(ACK_W - 1) {1'b0}}, ack};
      read_pending_reg <= stream_read;
      if (stream_read) begin
        if (data_req_end) begin
          data_beat_reg <= {BEAT_W{1'b0}};
          if (data_slot_end) begin
            data_look_reg <= {LOOK_W{1'b0}};
            data_slot_reg <= !data_slot_reg;
          end else begin
            data_look_reg <= data_look_reg + 1'b1;
          end
        end else begin
          data_beat_reg <= data_beat_reg + 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    read_look_reg <= data_look_reg;
  end

  // Staging, one RAM per look
  wire [DATA_W-1:0] stage_rd_data[0:LOOKS-1];

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      localparam [LOOK_W-1:0] LOOK_ID = g;
      reg     [(LANES-1)*WORD_W-1:0] pack_reg;
      wire    [          WORD_W-1:0] word = cell_word[g*WORD_W+:WORD_W];
      reg     [          DATA_W-1:0] beat;
      integer                        lane;

      // The last lane always comes straight from the cell
      always @(*) begin
        beat = {word, pack_reg};
        for (lane = 0; lane < LANES - 1; lane = lane + 1) begin
          if (pack_lane_reg == lane[LANE_W-1:0]) begin
            beat[lane*WORD_W+:WORD_W] = word;
          end
        end
      end

      always @(posedge clk) begin
        if (cell_valid) begin
          pack_reg <= beat[(LANES-1)*WORD_W-1:0];
        end
      end

      anm_ram_1r1w #(
          .WIDTH (DATA_W),
          .DEPTH (STAGE_DEPTH),
          .ADDR_W(STAGE_ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (beat_end && look_en[g]),
          .wr_addr({fill_slot_reg, fill_beat_reg}),
          .wr_data(beat),
          .rd_en  (stream_read && (data_look_reg == LOOK_ID)),
          .rd_addr({data_slot_reg, data_beat_reg}),
          .rd_data(stage_rd_data[g])
      );
    end
  endgenerate

  reg [DATA_W-1:0] read_data;
  always @(*) begin
    read_data = stage_rd_data[0];
    for (l = 1; l < LOOKS; l = l + 1) begin
      if (read_look_reg == l[LOOK_W-1:0]) begin
        read_data = stage_rd_data[l];
      end
    end
  end

  // Beats on offer, held in a small queue so the RAM read latency is hidden
  /* verilator lint_off UNUSEDSIGNAL */
  // The read rule above keeps the queue from filling
  wire out_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (DATA_W),
      .DEPTH  (OUT_DEPTH),
      .COUNT_W(OUT_COUNT_W)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (read_pending_reg),
      .in_ready (out_in_ready),
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(wr_data_ready && !unwind),
      .out_data (wr_data),
      .count    (out_count)
  );

  assign wr_data_valid = out_valid && !unwind;

  // Progress
  wire data_quiet = (granted_reg == {GRANT_W{1'b0}}) && !read_pending_reg && !out_valid;

  assign slot_free = data_slot_end;
  assign frame_written = req_done_reg && data_quiet && (acks_owed_reg == {ACK_W{1'b0}});
  assign quiet = !req_valid_reg && data_quiet && (acks_owed_reg == {ACK_W{1'b0}});

endmodule
