// Slot ownership proof harness for anm_rowbuf

`include "anm_defs.vh"

module anm_rowbuf_formal #(
    parameter SLOTS       = 4,
    parameter MAX_RANGE   = 4,
    parameter MAX_DOPPLER = 4
) (
    input logic                   clk,
    input logic                   det_room,
    input logic [`ANM_WORD_W-1:0] spare_word
);

  localparam CELL_W = `ANM_LOOK_BUS_W;

  // The smallest frame that reuses a slot: four rows in four slots, so fill
  // indices 4 and 5 land on the slots of indices 0 and 1. One look of three
  // cells keeps a whole frame inside the proof depth.
  localparam [2:0] LOOKS = 3'd1;
  localparam [9:0] RANGE_SIZE = 10'd3;
  localparam [8:0] DOPPLER_SIZE = 9'd4;
  localparam [5:0] TRAIN_R = 6'd1;
  localparam [2:0] GUARD_R = 3'd0;
  localparam [3:0] TRAIN_D = 4'd0;
  localparam [1:0] GUARD_D = 2'd0;
  localparam [4:0] HALF = 5'd1;

  wire [2:0] looks = LOOKS;
  wire [9:0] range_size = RANGE_SIZE;
  wire [8:0] doppler_size = DOPPLER_SIZE;
  wire [5:0] train_r = TRAIN_R;
  wire [2:0] guard_r = GUARD_R;
  wire [4:0] half = HALF;

  logic [`ANM_JOB_W-1:0] job_cfg;
  always @* begin
    job_cfg = '0;
    job_cfg[`ANM_JOB_LOOKS] = LOOKS;
    job_cfg[`ANM_JOB_RANGE] = RANGE_SIZE;
    job_cfg[`ANM_JOB_DOPPLER] = DOPPLER_SIZE;
    job_cfg[`ANM_JOB_TR] = TRAIN_R;
    job_cfg[`ANM_JOB_GR] = GUARD_R;
    job_cfg[`ANM_JOB_TD] = TRAIN_D;
    job_cfg[`ANM_JOB_GD] = GUARD_D;
  end

  // Reset for one cycle, then one job_clear
  logic [1:0] start_reg = 2'd0;
  always @(posedge clk) if (start_reg != 2'd2) start_reg <= start_reg + 2'd1;
  wire rst_n = (start_reg != 2'd0);
  wire job_clear = (start_reg == 2'd1);

  // Both sources offer a word whenever they have one, so the fill runs as far
  // ahead of a stalled scan as the slots let it. Only det_room is free.
  wire fill_go = 1'b1;
  wire back_go = 1'b1;

  // Every word carries its fill index, look and cell, so a slot overwritten
  // while a scan still needs it shows up as a wrong word. The tag sits in
  // the low bits that the RAM stand-in keeps, and is never zero. Only those
  // bits are compared, which leaves the rest of the datapath out of the proof.
  localparam TAG_W = 8;

  function automatic logic [TAG_W-1:0] tag(input int index, input int look, input int col);
    tag = {4'(index + 1), 2'(look), 2'(col)};
  endfunction

  // Cube words in fill order
  logic fill_valid;
  wire fill_ready;
  logic [`ANM_WORD_W-1:0] fill_word;
  logic [`ANM_LOOK_W-1:0] fill_look;
  logic fill_row_end;
  logic [7:0] gen_index_reg;
  logic [1:0] gen_look_reg;
  logic [9:0] gen_col_reg;

  wire fill_fire = fill_valid && fill_ready;
  wire gen_row_done = (gen_col_reg + 10'd1 == range_size);
  wire gen_look_done = gen_row_done && ({1'b0, gen_look_reg} + 3'd1 == looks);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fill_valid    <= 1'b0;
      gen_index_reg <= 8'd0;
      gen_look_reg  <= 2'd0;
      gen_col_reg   <= 10'd0;
    end else begin
      if (fill_fire) begin
        fill_valid  <= 1'b0;
        gen_col_reg <= gen_row_done ? 10'd0 : gen_col_reg + 10'd1;
        if (gen_look_done) begin
          gen_look_reg  <= 2'd0;
          gen_index_reg <= gen_index_reg + 8'd1;
        end else if (gen_row_done) begin
          gen_look_reg <= gen_look_reg + 2'd1;
        end
      end else if (!fill_valid && fill_go && {1'b0, gen_index_reg} < doppler_size) begin
        fill_valid <= 1'b1;
      end
    end
  end

  assign fill_word = {
    {(`ANM_WORD_W - TAG_W) {1'b0}}, tag(gen_index_reg, gen_look_reg, gen_col_reg)
  };
  assign fill_look = gen_look_reg;
  assign fill_row_end = gen_row_done;

  // Read-back beats, one a look row since the range fits in a beat
  logic mapbk_valid;
  wire mapbk_ready;
  logic [`ANM_DATA_W-1:0] mapbk_data;
  logic [`ANM_RTAG_W-1:0] mapbk_tag;
  logic [7:0] back_index_reg;
  logic [1:0] back_look_reg;
  logic [`ANM_WORD_W-1:0] spare_reg;

  wire back_fire = mapbk_valid && mapbk_ready;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      mapbk_valid    <= 1'b0;
      back_index_reg <= 8'd0;
      back_look_reg  <= 2'd0;
    end else begin
      if (back_fire) begin
        mapbk_valid <= 1'b0;
        if ({1'b0, back_look_reg} + 3'd1 == looks) begin
          back_look_reg  <= 2'd0;
          back_index_reg <= back_index_reg + 8'd1;
        end else begin
          back_look_reg <= back_look_reg + 2'd1;
        end
      end else if (!mapbk_valid && back_go && {3'd0, back_index_reg} < 2 * {6'd0, half}) begin
        mapbk_valid <= 1'b1;
        spare_reg   <= spare_word;
      end
    end
  end

  always @* begin
    for (int k = 0; k < 8; k++) begin
      mapbk_data[32*k+:32] = (k < range_size) ?
          {{(`ANM_WORD_W - TAG_W) {1'b0}}, tag(doppler_size + back_index_reg, back_look_reg, k)} :
          spare_reg;
    end
    mapbk_tag = {1'b1, back_look_reg, `ANM_SINK_MAPBK};
  end

  // Design
  wire sc_valid;
  wire sc_first;
  wire sc_last;
  wire sc_frame_last;
  wire [`ANM_DOPPLER_W-1:0] sc_row;
  wire [`ANM_COL_W-1:0] sc_lead_col;
  wire sc_lead_valid;
  wire [CELL_W-1:0] sc_lead_data;
  wire sc_col_valid;
  wire [SLOTS*CELL_W-1:0] sc_col_data;
  wire [SLOTS-1:0] sc_arm_a_mask;
  wire [SLOTS-1:0] sc_arm_b_mask;
  wire [SLOTS-1:0] sc_prev_mask;
  wire [SLOTS-1:0] sc_next_mask;
  wire scan_done;
  wire slots_free;
  wire idle;

  anm_rowbuf #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER),
      .SLOTS      (SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (1'b0),
      .fill_valid   (fill_valid),
      .fill_ready   (fill_ready),
      .fill_word    (fill_word),
      .fill_look    (fill_look),
      .fill_row_end (fill_row_end),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (mapbk_ready),
      .mapbk_data   (mapbk_data),
      .mapbk_tag    (mapbk_tag),
      .mapbk_last   (1'b1),
      .det_room     (det_room),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_frame_last(sc_frame_last),
      .sc_row       (sc_row),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_col_valid (sc_col_valid),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .sc_prev_mask (sc_prev_mask),
      .sc_next_mask (sc_next_mask),
      .scan_done    (scan_done),
      .slots_free   (slots_free),
      .idle         (idle)
  );

  // Expected step order
  logic [ 8:0] exp_row_reg;
  logic [10:0] exp_col_reg;
  wire  [10:0] last_step = {1'b0, range_size} + {5'd0, train_r} + {8'd0, guard_r} - 11'd1;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      exp_row_reg <= 9'd0;
      exp_col_reg <= 11'd0;
    end else if (sc_valid) begin
      if (exp_col_reg == last_step) begin
        exp_col_reg <= 11'd0;
        exp_row_reg <= exp_row_reg + 9'd1;
      end else begin
        exp_col_reg <= exp_col_reg + 11'd1;
      end
    end
  end

  // Every word a step shows is the one its fill index wrote there
  always @* begin
    if (rst_n && sc_valid) begin
      int col;
      int slot;
      int index;
      col = exp_col_reg - train_r - guard_r + 1;
      assert (sc_row == exp_row_reg && sc_lead_col == exp_col_reg);
      assert (exp_row_reg < doppler_size);
      assert (sc_first == (exp_col_reg == 11'd0));
      assert (sc_last == (exp_col_reg == last_step));
      assert (sc_frame_last == (sc_last && exp_row_reg + 9'd1 == doppler_size));
      assert (sc_lead_valid == (exp_col_reg < range_size));
      assert (sc_col_valid == (col >= 0 && col < range_size));
      for (int look = 0; look < 4; look++) begin
        if (sc_lead_valid) begin
          assert (sc_lead_data[32*look+:TAG_W] ==
                  ((look < looks) ? tag(exp_row_reg + half, look, exp_col_reg) : '0));
        end
        for (int k = 0; k < SLOTS; k++) begin
          slot  = (exp_row_reg + k) % SLOTS;
          index = exp_row_reg + k;
          if (sc_col_valid && k <= 2 * half && k != half) begin
            assert (sc_col_data[CELL_W*slot+32*look+:TAG_W] ==
                    ((look < looks) ? tag(index, look, col) : '0));
          end
        end
      end
      assert (sc_prev_mask == (1 << ((exp_row_reg + half - 1) % SLOTS)));
      assert (sc_next_mask == (1 << ((exp_row_reg + half + 1) % SLOTS)));
    end
  end

  // Every slot is free once the frame is scanned
  always @* begin
    if (rst_n && !job_clear && scan_done && !fill_valid && !mapbk_valid &&
        {1'b0, gen_index_reg} == doppler_size && {3'd0, back_index_reg} == 2 * {6'd0, half}) begin
      assert (slots_free);
    end
  end

  // Reach: a frame whose fills wrap onto a slot that a scan released
  always @* begin
    cover (start_reg == 2'd2 && scan_done && slots_free && doppler_size == MAX_DOPPLER);
  end

endmodule
