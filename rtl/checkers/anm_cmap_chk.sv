// Clutter map checks

`include "anm_defs.vh"

module anm_cmap_chk (
    input logic clk,
    input logic rst_n,
    input logic [`ANM_JOB_W-1:0] job_cfg,
    input logic job_clear,
    input logic job_run,
    input logic unwind,
    input logic rd_cmd_valid,
    input logic rd_cmd_ready,
    input logic [`ANM_ADDR_W-1:0] rd_cmd_addr,
    input logic [`ANM_BEATS_W-1:0] rd_cmd_beats,
    input logic rd_valid,
    input logic [`ANM_DATA_W-1:0] rd_data,
    input logic cm_room,
    input logic cm_step,
    input logic ws_valid,
    input logic [`ANM_RANGE_W-1:0] ws_col,
    input logic [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look,
    input logic [`ANM_MAX_LOOKS-1:0] ws_blank,
    input logic [`ANM_MAX_LOOKS-1:0] cm_look_pass,
    input logic cm_pool_pass,
    input logic wr_req_valid,
    input logic wr_req_ready,
    input logic [`ANM_ADDR_W-1:0] wr_req_addr,
    input logic [`ANM_BEATS_W-1:0] wr_req_beats,
    input logic [`ANM_CM_WORDS_W-1:0] wr_req_last_words,
    input logic wr_data_valid,
    input logic wr_data_ready,
    input logic [`ANM_DATA_W-1:0] wr_data,
    input logic wr_ack,
    input logic idle,
    // Internal state
    input logic [`ANM_MAX_LOOKS*($clog2(`ANM_CM_FIFO_CHUNKS*`ANM_CM_CHUNK_BEATS)+1)-1:0] credit,
    input logic fifo_room,
    input logic stage_room,
    input logic slot_free,
    input logic [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] update_word,
    input logic [`ANM_MAX_LOOKS*`ANM_WORD_W-1:0] update_cut,
    input logic new_valid,
    input logic [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] new_word,
    // First registers of the update and the tests
    input logic [`ANM_MAX_LOOKS*`ANM_WORD_W-1:0] cell_cut,
    input logic [`ANM_MAX_LOOKS-1:0] cell_blank,
    input logic [`ANM_MAX_LOOKS*`ANM_WORD_W-1:0] test_cut,
    input logic [`ANM_MAX_LOOKS*`ANM_CM_WORD_W-1:0] test_word
);

  localparam int Looks = `ANM_MAX_LOOKS;
  localparam int WordW = `ANM_CM_WORD_W;
  localparam int CutW = `ANM_WORD_W;
  localparam int FifoBeats = `ANM_CM_FIFO_CHUNKS * `ANM_CM_CHUNK_BEATS;
  localparam int ChunkCells = `ANM_CM_CHUNK_CELLS;
  localparam int ChunkBeats = `ANM_CM_CHUNK_BEATS;
  localparam int Lanes = `ANM_DATA_W / WordW;
  localparam int StageSlots = 2;
  localparam int TestStage = 2;
  localparam int UpdateStage = 5;
  localparam int PassStage = `ANM_CM_PASS_LATENCY;
  localparam int QueueDepth = 256;
  localparam int CreditW = $clog2(FifoBeats) + 1;

  // Job values, taken at job_clear as the unit takes them
  logic [`ANM_CM_MODE_W-1:0] mode;
  int looks, range, rows, chunks, shift;
  logic [`ANM_CM_TC_W-1:0] tc;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mode   <= `ANM_CM_OFF;
      looks  <= 1;
      range  <= 1;
      rows   <= 1;
      chunks <= 1;
      shift  <= 0;
      tc     <= '0;
    end else if (job_clear) begin
      mode   <= job_cfg[`ANM_JOB_CM_MODE];
      looks  <= int'(job_cfg[`ANM_JOB_LOOKS]);
      range  <= int'(job_cfg[`ANM_JOB_RANGE]);
      rows   <= int'(job_cfg[`ANM_JOB_DOPPLER]);
      chunks <= (int'(job_cfg[`ANM_JOB_RANGE]) + ChunkCells - 1) / ChunkCells;
      shift  <= int'(job_cfg[`ANM_JOB_CM_SHIFT]);
      tc     <= job_cfg[`ANM_JOB_CM_TC];
    end
  end

  wire reads = (mode == `ANM_CM_LEARN) || (mode == `ANM_CM_DETECT) || (mode == `ANM_CM_ALONE);
  wire writes = reads || (mode == `ANM_CM_INIT);
  wire tests = (mode == `ANM_CM_DETECT) || (mode == `ANM_CM_ALONE);
  wire flush = job_clear || unwind;
  wire live = rst_n && !flush;

  function automatic int chunk_beats(int r, int k);
    int left = r - ChunkCells * k;
    return (left >= ChunkCells) ? ChunkBeats : (left + Lanes - 1) / Lanes;
  endfunction

  function automatic int chunk_words(int r, int k, int kmax);
    return (k == kmax - 1 && (r % Lanes) != 0) ? r % Lanes : Lanes;
  endfunction

  function automatic logic [`ANM_ADDR_W-1:0] chunk_addr(logic [`ANM_ADDR_W-1:0] base, int d, int k);
    return base + `ANM_ADDR_W'(d) * `ANM_ADDR_W'(`ANM_CM_PITCH) + `ANM_ADDR_W'(k) * `ANM_ADDR_W'(512);
  endfunction

  // C + floor((CUT*2^32 - C) / 2^s) in 66-bit signed arithmetic
  function automatic logic [WordW-1:0] update_of(logic [WordW-1:0] c, logic [CutW-1:0] cut, int s,
                                                 logic init);
    logic signed [65:0] x;
    logic signed [65:0] d;
    logic signed [65:0] n;
    x = {2'b00, cut, 32'd0};
    if (init) return x[WordW-1:0];
    d = x - $signed({2'b00, c});
    n = $signed({2'b00, c}) + (d >>> s);
    return n[WordW-1:0];
  endfunction

  // Handshakes, withdrawn at once on unwind
  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_rd_cmd_chk (
      .clk    (clk),
      .rst_n  (live),
      .valid  (rd_cmd_valid),
      .ready  (rd_cmd_ready),
      .payload({rd_cmd_addr, rd_cmd_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W + `ANM_CM_WORDS_W)
  ) u_wr_req_chk (
      .clk    (clk),
      .rst_n  (live),
      .valid  (wr_req_valid),
      .ready  (wr_req_ready),
      .payload({wr_req_addr, wr_req_beats, wr_req_last_words})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_wr_data_chk (
      .clk    (clk),
      .rst_n  (live),
      .valid  (wr_data_valid),
      .ready  (wr_data_ready),
      .payload(wr_data)
  );

  a_no_offer_in_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind |-> !rd_cmd_valid && !wr_req_valid && !wr_data_valid)
  else $error("cmap: request or beat offered while unwinding");

  // Read requests: order, address and beats
  wire rd_fire = rd_cmd_valid && rd_cmd_ready;
  int rd_d, rd_k, rd_l;
  logic rd_done;
  logic [`ANM_ADDR_W-1:0] rd_exp_addr;
  int rd_exp_beats;

  always_comb begin
    rd_exp_addr  = chunk_addr(job_cfg[`ANM_JOB_CM_IN_LSB(rd_l)+:`ANM_ADDR_W], rd_d, rd_k);
    rd_exp_beats = chunk_beats(range, rd_k);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_d    <= 0;
      rd_k    <= 0;
      rd_l    <= 0;
      rd_done <= 1'b0;
    end else if (rd_fire) begin
      if (rd_l == looks - 1) begin
        rd_l <= 0;
        if (rd_k == chunks - 1) begin
          rd_k <= 0;
          rd_d <= rd_d + 1;
          rd_done <= (rd_d == rows - 1);
        end else begin
          rd_k <= rd_k + 1;
        end
      end else begin
        rd_l <= rd_l + 1;
      end
    end
  end

  a_rd_only_reading :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      rd_cmd_valid |-> reads && job_run && !rd_done)
  else $error("cmap: read request outside a reading job or past the frame");

  a_rd_addr :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      rd_cmd_valid |-> rd_cmd_addr == rd_exp_addr)
  else $error("cmap: read of row %0d chunk %0d look %0d at %h", rd_d, rd_k, rd_l, rd_cmd_addr);

  a_rd_beats :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      rd_cmd_valid |-> int'(rd_cmd_beats) == rd_exp_beats)
  else $error("cmap: read of %0d beats, expected %0d", rd_cmd_beats, rd_exp_beats);

  // FIFO model: requests taken, beats returned (kept here to check the
  // words), beats started and finished by cells, per look
  int q_look [QueueDepth];
  int q_beats[QueueDepth];
  int q_head, q_tail, q_beat;
  int taken[Looks];
  int arrived[Looks];
  int arrived_seen[Looks];
  int cell_beats;
  int cell_done;
  logic [`ANM_DATA_W-1:0] fifo_mem[Looks][FifoBeats];
  int head_look;

  assign head_look = q_look[q_head%QueueDepth];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      q_head <= 0;
      q_tail <= 0;
      q_beat <= 0;
      cell_beats <= 0;
      cell_done <= 0;
      for (int i = 0; i < Looks; i++) begin
        taken[i] <= 0;
        arrived[i] <= 0;
        arrived_seen[i] <= 0;
      end
    end else begin
      for (int i = 0; i < Looks; i++) arrived_seen[i] <= arrived[i];
      if (rd_fire) begin
        q_look[q_tail%QueueDepth] <= rd_l;
        q_beats[q_tail%QueueDepth] <= int'(rd_cmd_beats);
        q_tail <= q_tail + 1;
        taken[rd_l] <= taken[rd_l] + int'(rd_cmd_beats);
      end
      if (rd_valid && q_head != q_tail) begin
        fifo_mem[head_look][arrived[head_look]%FifoBeats] <= rd_data;
        arrived[head_look] <= arrived[head_look] + 1;
        if (q_beat == q_beats[q_head%QueueDepth] - 1) begin
          q_beat <= 0;
          q_head <= q_head + 1;
        end else begin
          q_beat <= q_beat + 1;
        end
      end
      if (ws_valid && reads) begin
        if (int'(ws_col) % Lanes == 0) cell_beats <= cell_beats + 1;
        if (int'(ws_col) % Lanes == Lanes - 1 || int'(ws_col) == range - 1) begin
          cell_done <= cell_done + 1;
        end
      end
    end
  end

  a_beat_requested :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      rd_valid |-> q_head != q_tail)
  else $error("cmap: read beat with no request outstanding");

  // The offered request is already reserved in the unit's credit, and only
  // looks below L free beats
  int offered[Looks];
  int freed  [Looks];
  always_comb begin
    for (int i = 0; i < Looks; i++) begin
      offered[i] = (rd_cmd_valid && rd_l == i) ? int'(rd_cmd_beats) : 0;
      freed[i]   = (i < looks) ? cell_done : 0;
    end
  end

  for (genvar g = 0; g < Looks; g++) begin : g_fifo
    a_reserved_limit :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
        taken[g] + offered[g] - freed[g] <= FifoBeats)
    else $error("cmap: look %0d has more than %0d beats reserved", g, FifoBeats);

    a_credit :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
        int'(credit[g*CreditW+:CreditW]) == FifoBeats - (taken[g] + offered[g] - freed[g]))
    else
      $error(
          "cmap: look %0d credit %0d, expected %0d",
          g,
          credit[g*CreditW+:CreditW],
          FifoBeats - (taken[g] + offered[g] - freed[g])
      );

    a_beat_has_space :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
        rd_valid && head_look == g |-> arrived[g] < taken[g] && arrived[g] - freed[g] < FifoBeats)
    else $error("cmap: beat of look %0d with no reserved space", g);
  end

  // Claims by the scan
  int claim_col, claim_beats, claims, claim_chunks, freed_chunks;
  wire claim = cm_step && writes;
  wire frame_open = claims < rows * range;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      claim_col <= 0;
      claim_beats <= 0;
      claims <= 0;
      claim_chunks <= 0;
      freed_chunks <= 0;
    end else begin
      if (claim) begin
        claim_col <= (claim_col == range - 1) ? 0 : claim_col + 1;
        claims <= claims + 1;
        if (claim_col % Lanes == 0) claim_beats <= claim_beats + 1;
        if (claim_col % ChunkCells == 0) claim_chunks <= claim_chunks + 1;
      end
      if (slot_free) freed_chunks <= freed_chunks + 1;
    end
  end

  logic words_missing;
  logic stage_full;
  always_comb begin
    words_missing = 1'b0;
    for (int i = 0; i < Looks; i++) begin
      if (i < looks && claim_col % Lanes == 0 && arrived_seen[i] <= claim_beats)
        words_missing = 1'b1;
    end
    stage_full = (claim_col % ChunkCells == 0) && (claim_chunks - freed_chunks >= StageSlots);
  end

  a_off_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !writes |-> cm_room)
  else $error("cmap: cm_room low with the map off");

  a_step_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush) cm_step |-> cm_room)
  else $error("cmap: step issued without room");

  a_room_words :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cm_room && reads && frame_open |-> !words_missing)
  else $error("cmap: room for a claim whose word has not arrived");

  a_room_stage :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cm_room && writes && frame_open |-> !stage_full)
  else $error("cmap: room for a claim that would overflow the staging");

  a_stage_claims :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      claim_chunks - freed_chunks <= StageSlots)
  else $error("cmap: more chunks claimed than the staging holds");

  a_word_claimed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      ws_valid && reads |-> int'(ws_col) % Lanes != 0 || cell_beats < claim_beats)
  else $error("cmap: cell arrived before its claim");

  // Cells: the expected word, update and tests, carried to their stages
  logic [`ANM_MAX_LOOKS*WordW-1:0] now_word;
  logic [`ANM_MAX_LOOKS*CutW-1:0] now_cut;
  logic [`ANM_MAX_LOOKS*WordW-1:0] now_new;
  logic [`ANM_MAX_LOOKS*WordW-1:0] now_keep;
  logic [Looks-1:0] now_blank;
  logic [Looks-1:0] now_look_pass;
  logic now_pool_pass;
  logic now_valid;
  logic now_present;

  always_comb begin
    logic [WordW-1:0] c;
    logic [CutW-1:0] cut;
    logic [CutW+1:0] cut_sum;
    logic [WordW-16+1:0] z_sum;
    int beat;
    now_valid = ws_valid && writes && live;
    beat = (int'(ws_col) % Lanes == 0) ? cell_beats : cell_beats - 1;
    now_present = 1'b1;
    cut_sum = '0;
    z_sum = '0;
    now_look_pass = '0;
    now_blank = '0;
    for (int i = 0; i < Looks; i++) begin
      c   = '0;
      cut = '0;
      if (i < looks) begin
        cut = ws_look[i*`ANM_WS_LOOK_W+:CutW];
        if (reads) begin
          c = fifo_mem[i][beat%FifoBeats][(int'(ws_col)%Lanes)*WordW+:WordW];
          if (arrived[i] <= beat) now_present = 1'b0;
        end
      end
      now_word[i*WordW+:WordW] = c;
      now_cut[i*CutW+:CutW] = cut;
      now_new[i*WordW+:WordW] = update_of(c, cut, shift, mode == `ANM_CM_INIT);
      // A blanked cell keeps C, and Init writes it as zero
      now_keep[i*WordW+:WordW] = (mode == `ANM_CM_INIT) ? '0 : c;
      if (i < looks && ws_blank[i]) begin
        now_blank[i] = 1'b1;
        now_new[i*WordW+:WordW] = now_keep[i*WordW+:WordW];
      end
      if (i < looks) begin
        now_look_pass[i] = (88'({cut, 32'd0}) >= 88'(tc) * 88'(c[WordW-1:16]));
      end
      cut_sum = cut_sum + (CutW + 2)'(cut);
      z_sum   = z_sum + (WordW - 16 + 2)'(c[WordW-1:16]);
    end
    now_pool_pass = (90'({cut_sum, 32'd0}) >= 90'(tc) * 90'(z_sum));
  end

  logic [`ANM_MAX_LOOKS*WordW-1:0] exp_word[1:TestStage];
  logic [`ANM_MAX_LOOKS*CutW-1:0] exp_cut[1:TestStage];
  logic [`ANM_MAX_LOOKS*WordW-1:0] exp_new[1:UpdateStage];
  logic [`ANM_MAX_LOOKS*WordW-1:0] exp_keep[1:UpdateStage];
  logic [Looks-1:0] exp_blank[1:UpdateStage];
  logic [Looks-1:0] exp_look_pass[1:PassStage];
  logic exp_pool_pass[1:PassStage];
  logic cell_valid[1:PassStage];

  always_ff @(posedge clk) begin
    cell_valid[1] <= now_valid;
    exp_look_pass[1] <= now_look_pass;
    exp_pool_pass[1] <= now_pool_pass;
    exp_word[1] <= now_word;
    exp_cut[1] <= now_cut;
    exp_new[1] <= now_new;
    exp_keep[1] <= now_keep;
    exp_blank[1] <= now_blank;
    for (int i = 2; i <= PassStage; i++) begin
      cell_valid[i] <= cell_valid[i-1];
      exp_look_pass[i] <= exp_look_pass[i-1];
      exp_pool_pass[i] <= exp_pool_pass[i-1];
    end
    for (int i = 2; i <= UpdateStage; i++) begin
      exp_new[i]   <= exp_new[i-1];
      exp_keep[i]  <= exp_keep[i-1];
      exp_blank[i] <= exp_blank[i-1];
    end
    for (int i = 2; i <= TestStage; i++) begin
      exp_word[i] <= exp_word[i-1];
      exp_cut[i]  <= exp_cut[i-1];
    end
    if (!rst_n || flush) begin
      for (int i = 1; i <= PassStage; i++) cell_valid[i] <= 1'b0;
    end
  end

  a_word_present :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      now_valid && reads |-> now_present)
  else $error("cmap: cell arrived before its clutter word");

  a_update_word :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cell_valid[TestStage] |-> update_word == exp_word[TestStage])
  else $error("cmap: clutter word of the cell differs from the word read");

  a_update_cut :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cell_valid[TestStage] |-> update_cut == exp_cut[TestStage])
  else $error("cmap: CUT of the cell differs from ws_look");

  a_new_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      new_valid == cell_valid[UpdateStage])
  else $error("cmap: updated word not at its stage");

  for (genvar g = 0; g < Looks; g++) begin : g_update
    a_update :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
        cell_valid[UpdateStage] && g < looks |->
        new_word[g*WordW+:WordW] == exp_new[UpdateStage][g*WordW+:WordW])
    else
      $error(
          "cmap: look %0d update %h, expected %h",
          g,
          new_word[g*WordW+:WordW],
          exp_new[UpdateStage][g*WordW+:WordW]
      );
  end

  for (genvar g = 0; g < Looks; g++) begin : g_blank
    a_blank_word :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
        cell_valid[UpdateStage] && exp_blank[UpdateStage][g] |->
        new_word[g*WordW+:WordW] == exp_keep[UpdateStage][g*WordW+:WordW])
    else
      $error(
          "cmap: blanked look %0d wrote %h, expected %h",
          g,
          new_word[g*WordW+:WordW],
          exp_keep[UpdateStage][g*WordW+:WordW]
      );
  end

  a_look_pass :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cell_valid[PassStage] && tests |->
      ((cm_look_pass ^ exp_look_pass[PassStage]) & ((4'd1 << looks) - 4'd1)) == '0)
  else $error("cmap: look pass %b, expected %b", cm_look_pass, exp_look_pass[PassStage]);

  a_pool_pass :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cell_valid[PassStage] && tests |-> cm_pool_pass == exp_pool_pass[PassStage])
  else $error("cmap: pooled pass %b, expected %b", cm_pool_pass, exp_pool_pass[PassStage]);

  // Held paths. A job that does not write the map holds the cells at the
  // update's input, and one without clutter tests holds the tests' operands.
  // Each register loads on the edge after the setting it obeys, so the values
  // and settings of the cycle before are kept here. Those of a reset cycle
  // never count, because a register may load from the unknown start state
  // before the reset has cleared the job settings. Looks beyond L load zero
  // or hold, so a register held from an earlier job may drop to zero once.
  logic [`ANM_MAX_LOOKS*CutW-1:0] cell_cut_before_reg;
  logic [`ANM_MAX_LOOKS-1:0] cell_blank_before_reg;
  logic [`ANM_MAX_LOOKS*CutW-1:0] test_cut_before_reg;
  logic [`ANM_MAX_LOOKS*WordW-1:0] update_word_before_reg;
  logic [`ANM_MAX_LOOKS*WordW-1:0] test_word_before_reg;
  logic no_writes_before_reg;
  logic no_tests_before_reg;
  logic [`ANM_MAX_LOOKS-1:0] look_off_before_reg;

  always_ff @(posedge clk) begin
    cell_cut_before_reg <= cell_cut;
    cell_blank_before_reg <= cell_blank;
    test_cut_before_reg <= test_cut;
    update_word_before_reg <= update_word;
    test_word_before_reg <= test_word;
    no_writes_before_reg <= rst_n && !writes && !job_clear;
    no_tests_before_reg <= rst_n && !tests;
    for (int g = 0; g < `ANM_MAX_LOOKS; g++) begin
      look_off_before_reg[g] <= rst_n && g >= looks && !job_clear;
    end
  end

  a_cell_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      no_writes_before_reg |->
      {cell_cut, cell_blank} === {cell_cut_before_reg, cell_blank_before_reg})
  else $error("cmap: cell operands moved in a job that does not write the map");

  a_test_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      no_tests_before_reg |->
      {test_cut, test_word} === {test_cut_before_reg, test_word_before_reg})
  else $error("cmap: clutter test operands moved in a job without clutter tests");

  for (genvar g = 0; g < Looks; g++) begin : g_look_hold
    wire [CutW-1:0] cut_of_look = cell_cut[g*CutW+:CutW];
    wire blank_of_look = cell_blank[g];
    wire [CutW-1:0] test_cut_of_look = test_cut[g*CutW+:CutW];
    wire [WordW-1:0] update_word_of_look = update_word[g*WordW+:WordW];
    wire [WordW-1:0] test_word_of_look = test_word[g*WordW+:WordW];

    a_look_hold :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        look_off_before_reg[g] |->
        (cut_of_look === cell_cut_before_reg[g*CutW+:CutW] || cut_of_look == '0) &&
        (blank_of_look === cell_blank_before_reg[g] || !blank_of_look) &&
        (test_cut_of_look === test_cut_before_reg[g*CutW+:CutW] || test_cut_of_look == '0) &&
        (update_word_of_look === update_word_before_reg[g*WordW+:WordW] || update_word_of_look == '0) &&
        (test_word_of_look === test_word_before_reg[g*WordW+:WordW] || test_word_of_look == '0))
    else $error("cmap: operands of look %0d moved beyond the job's looks", g);
  end

  // Write requests: order, address, beats and last words
  wire wr_fire = wr_req_valid && wr_req_ready;
  int wr_d, wr_k, wr_l, wr_reqs, wr_acks, beats_requested, beats_sent;
  logic [`ANM_ADDR_W-1:0] wr_exp_addr;
  int wr_exp_beats, wr_exp_words;

  always_comb begin
    wr_exp_addr  = chunk_addr(job_cfg[`ANM_JOB_CM_OUT_LSB(wr_l)+:`ANM_ADDR_W], wr_d, wr_k);
    wr_exp_beats = chunk_beats(range, wr_k);
    wr_exp_words = chunk_words(range, wr_k, chunks);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      wr_d <= 0;
      wr_k <= 0;
      wr_l <= 0;
      wr_reqs <= 0;
      wr_acks <= 0;
      beats_requested <= 0;
      beats_sent <= 0;
    end else begin
      if (wr_fire) begin
        wr_reqs <= wr_reqs + 1;
        beats_requested <= beats_requested + int'(wr_req_beats);
        if (wr_l == looks - 1) begin
          wr_l <= 0;
          if (wr_k == chunks - 1) begin
            wr_k <= 0;
            wr_d <= wr_d + 1;
          end else begin
            wr_k <= wr_k + 1;
          end
        end else begin
          wr_l <= wr_l + 1;
        end
      end
      if (wr_data_valid && wr_data_ready) beats_sent <= beats_sent + 1;
      if (wr_ack) wr_acks <= wr_acks + 1;
    end
  end

  a_wr_only_writing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      wr_req_valid |-> writes && wr_reqs < rows * chunks * looks)
  else $error("cmap: write request outside a writing job or past the frame");

  a_wr_addr :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      wr_req_valid |-> wr_req_addr == wr_exp_addr)
  else $error("cmap: write of row %0d chunk %0d look %0d at %h", wr_d, wr_k, wr_l, wr_req_addr);

  a_wr_beats :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      wr_req_valid |-> int'(wr_req_beats) == wr_exp_beats &&
      int'(wr_req_last_words) == wr_exp_words)
  else
    $error(
        "cmap: write of %0d beats with %0d last words, expected %0d and %0d",
        wr_req_beats,
        wr_req_last_words,
        wr_exp_beats,
        wr_exp_words
    );

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      wr_data_valid |-> beats_sent < beats_requested)
  else $error("cmap: write beat offered before its request was taken");

  a_ack_owed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      wr_ack |-> wr_acks < wr_reqs)
  else $error("cmap: ack with no write request outstanding");

  // Idle
  a_idle_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind && $past(rst_n) && $past(unwind) |-> idle)
  else $error("cmap: not idle while unwinding");

  a_idle_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      idle && job_run && writes |-> wr_reqs == rows * chunks * looks && wr_acks == wr_reqs &&
      beats_sent == beats_requested)
  else $error("cmap: idle in the run state before the frame's writes are acknowledged");

  // Cover points
  wire running_cell = ws_valid && job_run && !unwind;

  c_cm_cell_off :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      running_cell && mode == `ANM_CM_OFF);
  c_cm_cell_init :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      running_cell && mode == `ANM_CM_INIT);
  c_cm_cell_learn :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      running_cell && mode == `ANM_CM_LEARN);
  c_cm_cell_detect :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      running_cell && mode == `ANM_CM_DETECT);
  c_cm_cell_alone :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      running_cell && mode == `ANM_CM_ALONE);
  c_cm_blank_keep :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      cell_valid[UpdateStage] && reads && exp_blank[UpdateStage] != '0);
  c_cm_blank_init_zero :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      cell_valid[UpdateStage] && mode == `ANM_CM_INIT && exp_blank[UpdateStage] != '0);
  c_cm_fifo_wait :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run && !unwind && reads && frame_open && !cm_room && !fifo_room && words_missing);
  c_cm_stage_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run && !unwind && writes && frame_open && !cm_room && !stage_room && stage_full);
  c_cm_in_place_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) wr_fire && reads && job_cfg[
  `ANM_JOB_CM_IN_LSB(wr_l)
  +:`ANM_ADDR_W] == job_cfg[
  `ANM_JOB_CM_OUT_LSB(wr_l)
  +:`ANM_ADDR_W]);
  c_cm_partial_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_fire && int'(wr_req_last_words) < Lanes);
  c_cm_partial_read :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      ws_valid && reads && job_run && int'(ws_col) == range - 1 && range % Lanes != 0);
  c_cm_unwind_outstanding :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && unwind && !$past(unwind) && q_head != q_tail && wr_acks < wr_reqs);

endmodule

// The staging checker sits with the unit checker
/* verilator lint_off DECLFILENAME */
module anm_cmap_write_chk (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic beat_end,
    input logic chunk_end,
    input logic fill_slot,
    input logic data_slot_end,
    input logic data_slot,
    input logic stream_read,
    input logic req_load,
    input logic req_slot,
    input logic [1:0] slot_ready
);

  logic [1:0] full;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      full <= '0;
    end else begin
      if (data_slot_end) full[data_slot] <= 1'b0;
      if (chunk_end) full[fill_slot] <= 1'b1;
    end
  end

  a_stage_no_overwrite :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      beat_end |-> !full[fill_slot])
  else $error("cmap: staging slot %0d written before it was read", fill_slot);

  a_stage_read_full :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      stream_read |-> full[data_slot])
  else $error("cmap: staging slot %0d read before it was complete", data_slot);

  a_request_full :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      req_load |-> full[req_slot] && slot_ready[req_slot])
  else $error("cmap: write requested for a slot that is not complete");

endmodule
/* verilator lint_on DECLFILENAME */

bind anm_cmap anm_cmap_chk u_cmap_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_cfg          (job_cfg),
    .job_clear        (job_clear),
    .job_run          (job_run),
    .unwind           (unwind),
    .rd_cmd_valid     (rd_cmd_valid),
    .rd_cmd_ready     (rd_cmd_ready),
    .rd_cmd_addr      (rd_cmd_addr),
    .rd_cmd_beats     (rd_cmd_beats),
    .rd_valid         (rd_valid),
    .rd_data          (rd_data),
    .cm_room          (cm_room),
    .cm_step          (cm_step),
    .ws_valid         (ws_valid),
    .ws_col           (ws_col),
    .ws_look          (ws_look),
    .ws_blank         (ws_blank),
    .cm_look_pass     (cm_look_pass),
    .cm_pool_pass     (cm_pool_pass),
    .wr_req_valid     (wr_req_valid),
    .wr_req_ready     (wr_req_ready),
    .wr_req_addr      (wr_req_addr),
    .wr_req_beats     (wr_req_beats),
    .wr_req_last_words(wr_req_last_words),
    .wr_data_valid    (wr_data_valid),
    .wr_data_ready    (wr_data_ready),
    .wr_data          (wr_data),
    .wr_ack           (wr_ack),
    .idle             (idle),
    .credit           (credit),
    .fifo_room        (fifo_room_reg),
    .stage_room       (stage_room_reg),
    .slot_free        (slot_free),
    .update_word      (update_word),
    .update_cut       (cut_reg[TEST_STAGE]),
    .new_valid        (update_valid_reg[UPDATE_CYCLES]),
    .new_word         (new_word),
    .cell_cut         (cut_reg[1]),
    .cell_blank       (blank_reg[1]),
    .test_cut         (test_cut_reg),
    .test_word        (test_word)
);

bind anm_cmap_write anm_cmap_write_chk u_cmap_write_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .flush        (flush),
    .beat_end     (beat_end),
    .chunk_end    (chunk_end),
    .fill_slot    (fill_slot_reg),
    .data_slot_end(data_slot_end),
    .data_slot    (data_slot_reg),
    .stream_read  (stream_read),
    .req_load     (req_load),
    .req_slot     (req_slot_reg),
    .slot_ready   (slot_ready_reg)
);
