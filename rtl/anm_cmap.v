// Clutter map
//
// We keep a clutter level per cell and look in memory, test the scan's cells
// against it and write the updated level back. The words are prefetched
// chunk by chunk into per-look FIFOs, and cm_room holds the scan back until
// every look has an unclaimed word and the write staging has a place for the
// cell. A cell takes its words when it arrives from winsum, and its updated
// words are staged and written back chunk by chunk.

`include "anm_defs.vh"

module anm_cmap #(
    parameter MAX_RANGE   = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    input  wire                                     job_clear,
    input  wire                                     job_run,
    input  wire                                     unwind,
    // Clutter reads, axi_rd client 2
    output wire                                     rd_cmd_valid,
    input  wire                                     rd_cmd_ready,
    output wire [                  `ANM_ADDR_W-1:0] rd_cmd_addr,
    output wire [                 `ANM_BEATS_W-1:0] rd_cmd_beats,
    input  wire                                     rd_valid,
    input  wire [                  `ANM_DATA_W-1:0] rd_data,
    // Scan issue
    output wire                                     cm_room,
    input  wire                                     cm_step,
    // Cells from winsum
    input  wire                                     ws_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // The row and frame position come from our own chunk counters, and the
    // column from ws_col
    input  wire [               `ANM_DOPPLER_W-1:0] ws_row,
    input  wire [                 `ANM_RANGE_W-1:0] ws_col,
    input  wire                                     ws_row_last,
    input  wire                                     ws_frame_last,
    // Only the CUT of each look is used
    input  wire [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               `ANM_MAX_LOOKS-1:0] ws_blank,
    // Clutter tests to decide, at ws_valid + `ANM_CM_PASS_LATENCY
    output wire [               `ANM_MAX_LOOKS-1:0] cm_look_pass,
    output wire                                     cm_pool_pass,
    // Clutter writes, axi_wr client 3
    output wire                                     wr_req_valid,
    input  wire                                     wr_req_ready,
    output wire [                  `ANM_ADDR_W-1:0] wr_req_addr,
    output wire [                 `ANM_BEATS_W-1:0] wr_req_beats,
    output wire [              `ANM_CM_WORDS_W-1:0] wr_req_last_words,
    output wire                                     wr_data_valid,
    input  wire                                     wr_data_ready,
    output wire [                  `ANM_DATA_W-1:0] wr_data,
    input  wire                                     wr_ack,
    output wire                                     idle
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_CM_WORD_W;
  localparam CUT_W = `ANM_WORD_W;
  localparam LOOK_W = `ANM_LOOK_W;
  localparam COL_W = $clog2(MAX_RANGE);
  localparam ROW_W = $clog2(MAX_DOPPLER);
  localparam CHUNK_CELLS_W = $clog2(`ANM_CM_CHUNK_CELLS);
  localparam CHUNK_W = (COL_W > CHUNK_CELLS_W) ? COL_W - CHUNK_CELLS_W : 1;
  localparam CREDIT_W = $clog2(`ANM_CM_FIFO_CHUNKS * `ANM_CM_CHUNK_BEATS) + 1;
  localparam LANE_W = 2;
  localparam SLOT_W = 2;
  localparam BEATS_IN_CHUNK_W = $clog2(`ANM_CM_CHUNK_BEATS);
  localparam [LANE_W-1:0] LAST_LANE = 2'd3;
  localparam [31:0] CHUNK_LAST_WORD = `ANM_CM_CHUNK_CELLS - 1;
  localparam [CHUNK_CELLS_W-1:0] CHUNK_LAST_CELL = CHUNK_LAST_WORD[CHUNK_CELLS_W-1:0];
  localparam [SLOT_W:0] SLOTS = 2;

  // Stages (cycles after ws_valid): words read in 0, selected in 1,
  // tests and update start in 2, updated words staged in 5, and the pass
  // bits leave in 12.
  localparam TEST_STAGE = 2;
  localparam UPDATE_CYCLES = 3;
  localparam PASS_DELAY = `ANM_CM_PASS_LATENCY - TEST_STAGE;

  // Job settings
  reg reads_reg;
  reg writes_reg;
  reg tests_reg;
  reg [`ANM_CM_SHIFT_W-1:0] shift_reg;
  reg [`ANM_CM_TC_W-1:0] tc_reg;
  reg [LOOKS*`ANM_CM_TC_W-1:0] look_tc_reg;
  reg [LOOKS-1:0] look_en_reg;
  reg [LOOK_W-1:0] look_last_reg;
  reg [COL_W-1:0] range_last_reg;
  reg [CHUNK_W-1:0] chunk_last_reg;
  reg [BEATS_IN_CHUNK_W:0] last_beats_reg;
  reg [ROW_W-1:0] row_last_reg;

  wire [`ANM_CM_MODE_W-1:0] job_mode = job_cfg[`ANM_JOB_CM_MODE];
  wire [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  // The config check keeps R and D within the build's limits, so the top
  // bits of these are zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ANM_RANGE_W-1:0] job_range_last = job_cfg[`ANM_JOB_RANGE] - 1'b1;
  wire [`ANM_RANGE_W-1:0] job_chunk_last = job_range_last >> CHUNK_CELLS_W;
  wire [`ANM_DOPPLER_W-1:0] job_row_last = job_cfg[`ANM_JOB_DOPPLER] - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                          job_reads = (job_mode == `ANM_CM_LEARN) ||
      (job_mode == `ANM_CM_DETECT) || (job_mode == `ANM_CM_ALONE);
  wire job_writes = job_reads || (job_mode == `ANM_CM_INIT);
  wire job_tests = (job_mode == `ANM_CM_DETECT) || (job_mode == `ANM_CM_ALONE);
  integer l;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_reg      <= 1'b0;
      writes_reg     <= 1'b0;
      tests_reg      <= 1'b0;
      shift_reg      <= {`ANM_CM_SHIFT_W{1'b0}};
      tc_reg         <= {`ANM_CM_TC_W{1'b0}};
      look_tc_reg    <= {(LOOKS * `ANM_CM_TC_W) {1'b0}};
      look_en_reg    <= {LOOKS{1'b0}};
      look_last_reg  <= {LOOK_W{1'b0}};
      range_last_reg <= {COL_W{1'b0}};
      chunk_last_reg <= {CHUNK_W{1'b0}};
      last_beats_reg <= {(BEATS_IN_CHUNK_W + 1) {1'b0}};
      row_last_reg   <= {ROW_W{1'b0}};
    end else if (job_clear) begin
      reads_reg <= job_reads;
      writes_reg <= job_writes;
      tests_reg <= job_tests;
      // Init writes CUT*2^32, which is the update of a zero word at shift 0
      shift_reg <= job_reads ? job_cfg[`ANM_JOB_CM_SHIFT] : {`ANM_CM_SHIFT_W{1'b0}};
      tc_reg <= job_cfg[`ANM_JOB_CM_TC];
      // Each test gets its own copy of Tc, zero beyond L, to keep the fanout
      // into the multipliers low
      for (l = 0; l < LOOKS; l = l + 1) begin
        look_en_reg[l] <= ({29'd0, job_looks} > l);
        look_tc_reg[l*`ANM_CM_TC_W+:`ANM_CM_TC_W] <= ({29'd0, job_looks} > l) ?
            job_cfg[`ANM_JOB_CM_TC] : {`ANM_CM_TC_W{1'b0}};
      end
      look_last_reg  <= job_looks[LOOK_W-1:0] - 1'b1;
      range_last_reg <= job_range_last[COL_W-1:0];
      chunk_last_reg <= job_chunk_last[CHUNK_W-1:0];
      last_beats_reg <= {1'b0, job_range_last[CHUNK_CELLS_W-1:LANE_W]} + 1'b1;
      row_last_reg   <= job_row_last[ROW_W-1:0];
    end
  end

  wire flush = job_clear || unwind;

  // Claims by the scan, in lockstep over the looks
  reg [COL_W-1:0] claim_col_reg;
  reg [LANE_W-1:0] claim_lane_reg;
  reg [SLOT_W-1:0] slots_used_reg;
  reg fifo_room_reg;
  reg stage_room_reg;
  wire [LOOKS-1:0] has_one;
  wire [LOOKS-1:0] has_two;
  wire slot_free;

  wire claim = cm_step && writes_reg && !flush;
  wire claim_last = (claim_col_reg == range_last_reg);
  wire claim_new_beat = (claim_lane_reg == {LANE_W{1'b0}});
  wire claim_new_chunk = (claim_col_reg[CHUNK_CELLS_W-1:0] == {CHUNK_CELLS_W{1'b0}});
  wire beat_after_step = claim_last || (claim_lane_reg == LAST_LANE);
  wire chunk_after_step = claim_last || (claim_col_reg[CHUNK_CELLS_W-1:0] == CHUNK_LAST_CELL);
  wire [SLOT_W:0] slots_kept = {1'b0, slots_used_reg} - {{SLOT_W{1'b0}}, slot_free};

  // Room after this cycle, with and without a step. The step only selects,
  // so cm_room stays a register.
  wire fifo_room_step = !beat_after_step || (claim_new_beat ? &has_two : &has_one);
  wire fifo_room_hold = !claim_new_beat || &has_one;
  wire stage_room_step = !chunk_after_step ||
      (slots_kept + {{SLOT_W{1'b0}}, claim_new_chunk} < SLOTS);
  wire stage_room_hold = !claim_new_chunk || (slots_kept < SLOTS);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      claim_col_reg  <= {COL_W{1'b0}};
      claim_lane_reg <= {LANE_W{1'b0}};
      slots_used_reg <= {SLOT_W{1'b0}};
      fifo_room_reg  <= 1'b0;
      stage_room_reg <= 1'b0;
    end else begin
      if (claim) begin
        claim_col_reg  <= claim_last ? {COL_W{1'b0}} : claim_col_reg + 1'b1;
        claim_lane_reg <= beat_after_step ? {LANE_W{1'b0}} : claim_lane_reg + 1'b1;
      end
      slots_used_reg <= slots_kept[SLOT_W-1:0] + {{(SLOT_W - 1) {1'b0}}, claim && claim_new_chunk};
      fifo_room_reg  <= cm_step ? fifo_room_step : fifo_room_hold;
      stage_room_reg <= cm_step ? stage_room_step : stage_room_hold;
    end
  end

  assign cm_room = !writes_reg || (stage_room_reg && (fifo_room_reg || !reads_reg));

  // Cells, stages 0 to 2
  wire cell_valid = ws_valid && writes_reg && !unwind;
  wire cell_row_end = (ws_col == {{(`ANM_RANGE_W - COL_W) {1'b0}}, range_last_reg});
  wire cell_chunk_end = cell_row_end || (ws_col[CHUNK_CELLS_W-1:0] == CHUNK_LAST_CELL);

  reg [TEST_STAGE:1] valid_reg;
  reg [TEST_STAGE:1] row_end_reg;
  reg [TEST_STAGE:1] chunk_end_reg;
  reg [LOOKS*CUT_W-1:0] cut_reg[1:TEST_STAGE];
  reg [LOOKS*CUT_W-1:0] test_cut_reg;
  reg [LOOKS-1:0] blank_reg[1:TEST_STAGE];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {TEST_STAGE{1'b0}};
    end else begin
      valid_reg <= {valid_reg[TEST_STAGE-1:1], cell_valid};
    end
  end

  // CUTs of looks beyond L and of empty cycles are zero for the pooled sums.
  // A job that leaves the map alone holds the CUTs and blanks from the
  // clear, which keeps unknowns out of the tests' copies, and one
  // without clutter tests keeps the tests' own copies of the CUTs and words
  // at zero.
  wire cell_load = writes_reg;
  wire test_load = tests_reg;

  always @(posedge clk) begin
    row_end_reg   <= {row_end_reg[TEST_STAGE-1:1], cell_row_end};
    chunk_end_reg <= {chunk_end_reg[TEST_STAGE-1:1], cell_chunk_end};
    if (job_clear) begin
      cut_reg[1]   <= {(LOOKS * CUT_W) {1'b0}};
      blank_reg[1] <= {LOOKS{1'b0}};
    end else if (cell_load) begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        cut_reg[1][l*CUT_W+:CUT_W] <= (ws_valid && look_en_reg[l]) ?
            ws_look[l*`ANM_WS_LOOK_W+:CUT_W] : {CUT_W{1'b0}};
      end
      blank_reg[1] <= ws_valid ? (ws_blank & look_en_reg) : {LOOKS{1'b0}};
    end
    cut_reg[2]   <= cut_reg[1];
    blank_reg[2] <= blank_reg[1];
    test_cut_reg <= test_load ? cut_reg[1] : {(LOOKS * CUT_W) {1'b0}};
  end

  // Prefetch and FIFOs
  wire [LOOKS*WORD_W-1:0] update_word;
  wire [LOOKS*WORD_W-1:0] test_word;
  /* verilator lint_off UNUSEDSIGNAL */
  // Read by the checker
  wire [LOOKS*CREDIT_W-1:0] credit;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fetch_quiet;

  anm_cmap_fetch #(
      .ROW_W   (ROW_W),
      .CHUNK_W (CHUNK_W),
      .CREDIT_W(CREDIT_W)
  ) u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .unwind      (unwind),
      .job_cfg     (job_cfg),
      .run         (job_run && !unwind && reads_reg),
      .look_en     (look_en_reg),
      .look_last   (look_last_reg),
      .row_last    (row_last_reg),
      .chunk_last  (chunk_last_reg),
      .last_beats  (last_beats_reg),
      .rd_cmd_valid(rd_cmd_valid),
      .rd_cmd_ready(rd_cmd_ready),
      .rd_cmd_addr (rd_cmd_addr),
      .rd_cmd_beats(rd_cmd_beats),
      .rd_valid    (rd_valid),
      .rd_data     (rd_data),
      .claim_beat  (claim && claim_new_beat && reads_reg),
      .has_one     (has_one),
      .has_two     (has_two),
      .cell_read   (cell_valid && reads_reg),
      .cell_row_end(cell_row_end),
      .cell_word   (update_word),
      .test_load   (test_load),
      .test_word   (test_word),
      .credit      (credit),
      .quiet       (fetch_quiet)
  );

  // Tests and update, stages 2 to 5
  wire [LOOKS*WORD_W-1:0] new_word;

  anm_cmap_update #(
      .PASS_DELAY(PASS_DELAY)
  ) u_update (
      .clk        (clk),
      .shift      (shift_reg),
      .tc         (tc_reg),
      .look_tc    (look_tc_reg),
      .look_en    (look_en_reg),
      .update_cut (cut_reg[TEST_STAGE]),
      .blank      (blank_reg[TEST_STAGE]),
      .update_word(update_word),
      .test_cut   (test_cut_reg),
      .test_word  (test_word),
      .new_word   (new_word),
      .look_pass  (cm_look_pass),
      .pool_pass  (cm_pool_pass)
  );

  reg [UPDATE_CYCLES:1] update_valid_reg;
  reg [UPDATE_CYCLES:1] update_row_end_reg;
  reg [UPDATE_CYCLES:1] update_chunk_end_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      update_valid_reg <= {UPDATE_CYCLES{1'b0}};
    end else begin
      update_valid_reg <= {update_valid_reg[UPDATE_CYCLES-1:1], valid_reg[TEST_STAGE]};
    end
  end

  always @(posedge clk) begin
    update_row_end_reg   <= {update_row_end_reg[UPDATE_CYCLES-1:1], row_end_reg[TEST_STAGE]};
    update_chunk_end_reg <= {update_chunk_end_reg[UPDATE_CYCLES-1:1], chunk_end_reg[TEST_STAGE]};
  end

  // Staging and writes
  wire frame_written;
  wire write_quiet;

  anm_cmap_write #(
      .ROW_W  (ROW_W),
      .CHUNK_W(CHUNK_W)
  ) u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .flush            (flush),
      .unwind           (unwind),
      .job_cfg          (job_cfg),
      .look_en          (look_en_reg),
      .look_last        (look_last_reg),
      .row_last         (row_last_reg),
      .chunk_last       (chunk_last_reg),
      .cell_valid       (update_valid_reg[UPDATE_CYCLES]),
      .cell_row_end     (update_row_end_reg[UPDATE_CYCLES]),
      .cell_chunk_end   (update_chunk_end_reg[UPDATE_CYCLES]),
      .cell_word        (new_word),
      .wr_req_valid     (wr_req_valid),
      .wr_req_ready     (wr_req_ready),
      .wr_req_addr      (wr_req_addr),
      .wr_req_beats     (wr_req_beats),
      .wr_req_last_words(wr_req_last_words),
      .wr_data_valid    (wr_data_valid),
      .wr_data_ready    (wr_data_ready),
      .wr_data          (wr_data),
      .wr_ack           (wr_ack),
      .slot_free        (slot_free),
      .frame_written    (frame_written),
      .quiet            (write_quiet)
  );

  // Idle. In the run state of a job that writes the map, idle also waits
  // for the frame's last chunk to be acknowledged.
  wire cells_quiet = (valid_reg == {TEST_STAGE{1'b0}}) &&
      (update_valid_reg == {UPDATE_CYCLES{1'b0}});
  wire quiet = fetch_quiet && write_quiet && cells_quiet && (slots_used_reg == {SLOT_W{1'b0}});
  wire frame_open = job_run && !unwind && writes_reg && !frame_written;

  assign idle = quiet && !frame_open;

endmodule
