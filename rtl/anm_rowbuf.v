// Row buffer and scan controller
//
// Each slot is a one-port RAM holding one Doppler row, two cells of all four
// looks a word, and fill index i goes into slot i mod SLOTS by
// read-modify-write. The first D indices come from integ and the rest are read
// back from the maps. Once fill index c+2W is in, the scan of CUT row c steps
// its lead column once a cycle, reading the CUT slot at the lead column and the
// other window slots at column r+1.

`include "anm_defs.vh"

module anm_rowbuf #(
    parameter MAX_RANGE   = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER,
    parameter SLOTS       = `ANM_SLOTS
) (
    input  wire                             clk,
    input  wire                             rst_n,
    // Window, size, look and interference mode fields of the job word only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             job_clear,
    input  wire                             unwind,
    input  wire                             fill_valid,
    output wire                             fill_ready,
    input  wire [          `ANM_WORD_W-1:0] fill_word,
    // Look and row end tags are compared with our own counts in the checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `ANM_LOOK_W-1:0] fill_look,
    input  wire                             fill_row_end,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             mapbk_valid,
    output wire                             mapbk_ready,
    input  wire [          `ANM_DATA_W-1:0] mapbk_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [          `ANM_RTAG_W-1:0] mapbk_tag,
    input  wire                             mapbk_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                             det_room,
    input  wire                             cm_room,
    output wire [         `ANM_RANGE_W-1:0] bl_col,
    input  wire [       `ANM_MAX_LOOKS-1:0] bl_flags,
    output wire                             cm_step,
    output wire                             sc_valid,
    output wire                             sc_first,
    output wire                             sc_last,
    output wire                             sc_frame_last,
    output wire [       `ANM_DOPPLER_W-1:0] sc_row,
    output wire [           `ANM_COL_W-1:0] sc_lead_col,
    output wire                             sc_lead_valid,
    output wire [      `ANM_LOOK_BUS_W-1:0] sc_lead_data,
    output wire [       `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    output wire                             sc_col_valid,
    output wire [SLOTS*`ANM_LOOK_BUS_W-1:0] sc_col_data,
    output wire [                SLOTS-1:0] sc_arm_a_mask,
    output wire [                SLOTS-1:0] sc_arm_b_mask,
    output wire [                SLOTS-1:0] sc_prev_mask,
    output wire [                SLOTS-1:0] sc_next_mask,
    output wire                             scan_done,
    output wire                             slots_free,
    output wire                             idle
);

  localparam WORD_W = `ANM_WORD_W;
  localparam CELL_W = `ANM_LOOK_BUS_W;
  localparam RAM_W = 2 * CELL_W;
  localparam DEPTH = (MAX_RANGE + 1) / 2;
  localparam ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam RANGE_W = `ANM_RANGE_W;
  localparam COL_W = `ANM_COL_W;
  localparam DOPPLER_W = `ANM_DOPPLER_W;
  localparam LOOK_W = `ANM_LOOK_W;
  localparam HALF_W = 4;
  localparam MAX_HALF = `ANM_MAX_TD + `ANM_MAX_GD;
  localparam FILL_W = $clog2(MAX_DOPPLER + 2 * MAX_HALF + 2);

  // Slot states
  localparam [1:0] SLOT_FREE = 2'd0;
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_FULL = 2'd2;

  // Job values, registered at job_clear
  wire [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire [RANGE_W-1:0] job_range = job_cfg[`ANM_JOB_RANGE];
  wire [DOPPLER_W-1:0] job_doppler = job_cfg[`ANM_JOB_DOPPLER];
  wire [5:0] job_tr = job_cfg[`ANM_JOB_TR];
  wire [2:0] job_gr = job_cfg[`ANM_JOB_GR];
  wire [3:0] job_td = job_cfg[`ANM_JOB_TD];
  wire [1:0] job_gd = job_cfg[`ANM_JOB_GD];
  wire job_blank = (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);

  wire [HALF_W-1:0] job_sum_d = job_td + {2'b00, job_gd};
  wire [HALF_W-1:0] job_half = (job_sum_d == {HALF_W{1'b0}}) ? {{(HALF_W - 1) {1'b0}}, 1'b1} : job_sum_d;
  wire [FILL_W-1:0] job_doppler_fill;
  generate
    if (FILL_W > DOPPLER_W) begin : g_doppler_wide
      assign job_doppler_fill = {{(FILL_W - DOPPLER_W) {1'b0}}, job_doppler};
    end else begin : g_doppler_narrow
      assign job_doppler_fill = job_doppler[FILL_W-1:0];
    end
  endgenerate
  wire [FILL_W-1:0] job_half_fill = {{(FILL_W - HALF_W) {1'b0}}, job_half};
  wire [COL_W-1:0] job_reach = {{(COL_W - 6) {1'b0}}, job_tr} + {{(COL_W - 3) {1'b0}}, job_gr};

  reg [`ANM_NLOOK_W-1:0] last_look_reg;
  reg [RANGE_W-1:0] range_reg;
  reg [DOPPLER_W-1:0] last_row_reg;
  reg [FILL_W-1:0] cube_total_reg;
  reg [FILL_W-1:0] fill_total_reg;
  reg [COL_W-1:0] last_step_reg;
  reg [COL_W:0] col_start_reg;
  reg blank_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      blank_reg      <= 1'b0;
      last_look_reg  <= {`ANM_NLOOK_W{1'b0}};
      range_reg      <= {RANGE_W{1'b0}};
      last_row_reg   <= {DOPPLER_W{1'b0}};
      cube_total_reg <= {FILL_W{1'b0}};
      fill_total_reg <= {FILL_W{1'b0}};
      last_step_reg  <= {COL_W{1'b0}};
      col_start_reg  <= {(COL_W + 1) {1'b0}};
    end else if (job_clear) begin
      blank_reg      <= job_blank;
      last_look_reg  <= job_looks - 1'b1;
      range_reg      <= job_range;
      last_row_reg   <= job_doppler - 1'b1;
      cube_total_reg <= job_blank ? {FILL_W{1'b0}} : job_doppler_fill;
      fill_total_reg <= job_doppler_fill + job_half_fill + job_half_fill;
      last_step_reg  <= {1'b0, job_range} + job_reach - 1'b1;
      col_start_reg  <= {{COL_W{1'b0}}, 1'b1} - {1'b0, job_reach};
    end
  end

  wire [SLOTS-1:0] base_pattern;
  wire [SLOTS-1:0] window_pattern;
  wire [SLOTS-1:0] cut_pattern;
  wire [SLOTS-1:0] arm_a_pattern;
  wire [SLOTS-1:0] arm_b_pattern;
  wire [SLOTS-1:0] prev_pattern;
  wire [SLOTS-1:0] next_pattern;

  // Window patterns for the row whose window starts at slot 0
  localparam [SLOTS-1:0] ONE = {{(SLOTS - 1) {1'b0}}, 1'b1};

  wire [HALF_W-1:0] arm_a_start = job_half - {2'b00, job_gd} - job_td;
  wire [HALF_W-1:0] arm_b_start = job_half + {2'b00, job_gd} + 1'b1;
  wire [ SLOTS-1:0] arm_ones = (ONE << job_td) - 1'b1;

  assign base_pattern   = ONE;
  assign window_pattern = (ONE << {job_half, 1'b1}) - 1'b1;
  assign cut_pattern    = ONE << job_half;
  assign prev_pattern   = ONE << (job_half - 1'b1);
  assign next_pattern   = ONE << (job_half + 1'b1);
  assign arm_a_pattern  = arm_ones << arm_a_start;
  assign arm_b_pattern  = arm_ones << arm_b_start;

  // Slot states
  reg  [2*SLOTS-1:0] slot_state_reg;
  wire [  SLOTS-1:0] slot_is_free;
  wire [  SLOTS-1:0] slot_is_full;

  genvar s;
  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_state
      assign slot_is_free[s] = (slot_state_reg[2*s+:2] == SLOT_FREE);
      assign slot_is_full[s] = (slot_state_reg[2*s+:2] == SLOT_FULL);
    end
  endgenerate

  assign slots_free = &slot_is_free;

  // Fill counters
  reg [FILL_W-1:0] fill_index_reg;
  reg [SLOTS-1:0] fill_slot_reg;
  reg [LOOK_W-1:0] fill_look_reg;
  reg [RANGE_W-1:0] fill_col_reg;

  // Read-modify-write operation in flight
  reg write_phase_reg;
  reg op_cube_reg;
  reg [ADDR_W-1:0] op_addr_reg;
  reg [1:0] op_halves_reg;
  reg [LOOK_W-1:0] op_look_reg;
  reg [2*WORD_W-1:0] op_data_reg;

  // Read-back beat being unpacked
  reg beat_valid_reg;
  reg [1:0] beat_pair_reg;
  reg [`ANM_DATA_W-1:0] beat_data_reg;

  // A blanking job has no cube phase and reads every fill index back
  wire cube_phase = (fill_index_reg < cube_total_reg);
  wire back_phase = !cube_phase && (fill_index_reg < fill_total_reg);
  wire fill_slot_held = |(fill_slot_reg & slot_is_full);
  wire can_start = !write_phase_reg && !fill_slot_held && !unwind && !job_clear;

  assign fill_ready = can_start && cube_phase;
  wire cube_start = fill_valid && fill_ready;
  wire pair_start = can_start && back_phase && beat_valid_reg;
  wire op_start = cube_start || pair_start;

  wire [RANGE_W:0] col_plus_one = {1'b0, fill_col_reg} + 1'b1;
  wire [RANGE_W:0] col_plus_two = {1'b0, fill_col_reg} + {{(RANGE_W - 1) {1'b0}}, 2'd2};
  wire pair_high_present = (col_plus_one < {1'b0, range_reg});

  // End of the operation in the write phase
  wire [RANGE_W:0] col_after = op_cube_reg ? col_plus_one : col_plus_two;
  wire look_row_done = (col_after >= {1'b0, range_reg});
  wire index_done = look_row_done && ({1'b0, fill_look_reg} == last_look_reg);
  wire write_done = write_phase_reg;
  wire beat_done = write_done && !op_cube_reg && (look_row_done || (beat_pair_reg == 2'd3));
  wire last_index = (fill_index_reg + 1'b1 == fill_total_reg);

  assign mapbk_ready = back_phase && !unwind && !job_clear &&
                       (!beat_valid_reg || (beat_done && !(index_done && last_index)));
  wire beat_fire = mapbk_valid && mapbk_ready;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fill_index_reg  <= {FILL_W{1'b0}};
      fill_slot_reg   <= {{(SLOTS - 1) {1'b0}}, 1'b1};
      fill_look_reg   <= {LOOK_W{1'b0}};
      fill_col_reg    <= {RANGE_W{1'b0}};
      write_phase_reg <= 1'b0;
      beat_valid_reg  <= 1'b0;
      beat_pair_reg   <= 2'd0;
    end else begin
      write_phase_reg <= op_start;

      if (write_done) begin
        if (look_row_done) begin
          fill_col_reg <= {RANGE_W{1'b0}};
          if (index_done) begin
            fill_look_reg  <= {LOOK_W{1'b0}};
            fill_index_reg <= fill_index_reg + 1'b1;
            fill_slot_reg  <= {fill_slot_reg[SLOTS-2:0], fill_slot_reg[SLOTS-1]};
          end else begin
            fill_look_reg <= fill_look_reg + 1'b1;
          end
        end else begin
          fill_col_reg <= col_after[RANGE_W-1:0];
        end
      end

      if (beat_fire) begin
        beat_valid_reg <= 1'b1;
        beat_pair_reg  <= 2'd0;
      end else if (beat_done || unwind) begin
        beat_valid_reg <= 1'b0;
        beat_pair_reg  <= 2'd0;
      end else if (write_done && !op_cube_reg) begin
        beat_pair_reg <= beat_pair_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      beat_data_reg <= mapbk_data;
    end
  end

  always @(posedge clk) begin
    if (op_start) begin
      op_cube_reg <= cube_start;
      op_look_reg <= fill_look_reg;
      op_addr_reg <= fill_col_reg[ADDR_W:1];
      if (cube_start) begin
        op_halves_reg <= fill_col_reg[0] ? 2'b10 : 2'b01;
        op_data_reg   <= {fill_word, fill_word};
      end else begin
        op_halves_reg <= {pair_high_present, 1'b1};
        op_data_reg   <= beat_data_reg[beat_pair_reg*2*WORD_W+:2*WORD_W];
      end
    end
  end

  // Scan counters
  reg [DOPPLER_W-1:0] scan_row_reg;
  reg [FILL_W-1:0] scan_need_reg;
  reg [COL_W-1:0] lead_col_reg;
  reg [COL_W:0] col_reg;
  reg scan_done_reg;
  reg [SLOTS-1:0] base_rot_reg;
  reg [SLOTS-1:0] window_rot_reg;
  reg [SLOTS-1:0] cut_rot_reg;
  reg [SLOTS-1:0] arm_a_rot_reg;
  reg [SLOTS-1:0] arm_b_rot_reg;
  reg [SLOTS-1:0] prev_rot_reg;
  reg [SLOTS-1:0] next_rot_reg;

  wire window_ready = (fill_index_reg >= scan_need_reg);

  // col_reg runs one ahead of the CUT column r, so r lies in 0..R-1 exactly
  // when col_reg is positive (its top bit is the sign)
  wire cut_in_map = !col_reg[COL_W] && (col_reg[COL_W-1:0] != {COL_W{1'b0}});

  // A step waits for det_room. One whose CUT lies in the map also waits for
  // cm_room, because it takes one clutter word per look.
  wire step_fire = window_ready && det_room && (cm_room || !cut_in_map) && !scan_done_reg &&
      !unwind && !job_clear;
  wire step_first = (lead_col_reg == {COL_W{1'b0}});
  wire step_last = (lead_col_reg == last_step_reg);
  wire frame_last = step_last && (scan_row_reg == last_row_reg);
  wire lead_valid = (lead_col_reg < {1'b0, range_reg});
  wire col_valid = !col_reg[COL_W] && (col_reg < {2'b00, range_reg});
  wire lead_read = step_fire && lead_valid && !lead_col_reg[0];
  wire col_read = step_fire && col_valid && !col_reg[0];
  wire row_end = step_fire && step_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      scan_row_reg   <= {DOPPLER_W{1'b0}};
      scan_need_reg  <= {FILL_W{1'b1}};
      lead_col_reg   <= {COL_W{1'b0}};
      col_reg        <= {(COL_W + 1) {1'b0}};
      scan_done_reg  <= 1'b0;
      base_rot_reg   <= {SLOTS{1'b0}};
      window_rot_reg <= {SLOTS{1'b0}};
      cut_rot_reg    <= {SLOTS{1'b0}};
      arm_a_rot_reg  <= {SLOTS{1'b0}};
      arm_b_rot_reg  <= {SLOTS{1'b0}};
      prev_rot_reg   <= {SLOTS{1'b0}};
      next_rot_reg   <= {SLOTS{1'b0}};
    end else if (job_clear) begin
      scan_row_reg   <= {DOPPLER_W{1'b0}};
      scan_need_reg  <= job_half_fill + job_half_fill + 1'b1;
      lead_col_reg   <= {COL_W{1'b0}};
      col_reg        <= {{COL_W{1'b0}}, 1'b1} - {1'b0, job_reach};
      scan_done_reg  <= 1'b0;
      base_rot_reg   <= base_pattern;
      window_rot_reg <= window_pattern;
      cut_rot_reg    <= cut_pattern;
      arm_a_rot_reg  <= arm_a_pattern;
      arm_b_rot_reg  <= arm_b_pattern;
      prev_rot_reg   <= prev_pattern;
      next_rot_reg   <= next_pattern;
    end else if (step_fire) begin
      if (step_last) begin
        lead_col_reg   <= {COL_W{1'b0}};
        col_reg        <= col_start_reg;
        scan_row_reg   <= scan_row_reg + 1'b1;
        scan_need_reg  <= scan_need_reg + 1'b1;
        scan_done_reg  <= frame_last;
        base_rot_reg   <= {base_rot_reg[SLOTS-2:0], base_rot_reg[SLOTS-1]};
        window_rot_reg <= {window_rot_reg[SLOTS-2:0], window_rot_reg[SLOTS-1]};
        cut_rot_reg    <= {cut_rot_reg[SLOTS-2:0], cut_rot_reg[SLOTS-1]};
        arm_a_rot_reg  <= {arm_a_rot_reg[SLOTS-2:0], arm_a_rot_reg[SLOTS-1]};
        arm_b_rot_reg  <= {arm_b_rot_reg[SLOTS-2:0], arm_b_rot_reg[SLOTS-1]};
        prev_rot_reg   <= {prev_rot_reg[SLOTS-2:0], prev_rot_reg[SLOTS-1]};
        next_rot_reg   <= {next_rot_reg[SLOTS-2:0], next_rot_reg[SLOTS-1]};
      end else begin
        lead_col_reg <= lead_col_reg + 1'b1;
        col_reg      <= col_reg + 1'b1;
      end
    end
  end

  assign scan_done = scan_done_reg;
  assign cm_step = step_fire && cut_in_map;

  // Flag lookup. The flags of a step's lead column come back while the step
  // is in stage 1. The lead column stays below R+Tr+Gr, which fits the range
  // width.
  assign bl_col = lead_col_reg[RANGE_W-1:0];

  // Slot state updates. A row releases the slot of its first window index,
  // and the last row releases every slot, read-back slots included.
  wire [SLOTS-1:0] claim = op_start ? fill_slot_reg : {SLOTS{1'b0}};
  wire [SLOTS-1:0] complete = (write_done && index_done) ? fill_slot_reg : {SLOTS{1'b0}};
  wire [SLOTS-1:0] slot_release = !row_end ? {SLOTS{1'b0}} : frame_last ? {SLOTS{1'b1}} : base_rot_reg;

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_state_next
      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          slot_state_reg[2*s+:2] <= SLOT_FREE;
        end else if (slot_release[s]) begin
          slot_state_reg[2*s+:2] <= SLOT_FREE;
        end else if (complete[s]) begin
          slot_state_reg[2*s+:2] <= SLOT_FULL;
        end else if (claim[s] && slot_is_free[s]) begin
          slot_state_reg[2*s+:2] <= SLOT_FILL;
        end
      end
    end
  endgenerate

  // One-hot slot select
  function [RAM_W-1:0] pick_slot;
    input [SLOTS-1:0] select;
    input [SLOTS*RAM_W-1:0] data;
    integer i;
    begin
      pick_slot = {RAM_W{1'b0}};
      for (i = 0; i < SLOTS; i = i + 1) begin
        pick_slot = pick_slot | (data[i*RAM_W+:RAM_W] & {RAM_W{select[i]}});
      end
    end
  endfunction

  // Slot RAMs
  wire [SLOTS*RAM_W-1:0] ram_rdata;
  wire [RAM_W-1:0] fill_rdata;
  wire [RAM_W-1:0] fill_wdata;
  wire [ADDR_W-1:0] fill_addr = write_phase_reg ? op_addr_reg : fill_col_reg[ADDR_W:1];
  wire fill_port_active = op_start || write_phase_reg;
  wire [ADDR_W-1:0] lead_addr = lead_col_reg[ADDR_W:1];
  wire [ADDR_W-1:0] col_addr = col_reg[ADDR_W:1];

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
      wire fill_owns = fill_slot_reg[s] && fill_port_active;
      wire scan_reads = cut_rot_reg[s] ? lead_read : (window_rot_reg[s] && col_read);
      wire [ADDR_W-1:0] scan_addr = cut_rot_reg[s] ? lead_addr : col_addr;

      anm_ram_sp #(
          .WIDTH (RAM_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk  (clk),
          .en   (fill_owns || scan_reads),
          .we   (fill_owns && write_phase_reg),
          .addr (fill_owns ? fill_addr : scan_addr),
          .wdata(fill_wdata),
          .rdata(ram_rdata[s*RAM_W+:RAM_W])
      );
    end
  endgenerate

  // Merge into the fill word. A look 0 write clears the other looks of its
  // cell, so looks at or above L read as zero whatever the slot held.
  assign fill_rdata = pick_slot(fill_slot_reg, ram_rdata);

  genvar h;
  genvar l;
  generate
    for (h = 0; h < 2; h = h + 1) begin : g_half
      for (l = 0; l < `ANM_MAX_LOOKS; l = l + 1) begin : g_look
        wire [WORD_W-1:0] old_field = fill_rdata[h*CELL_W+l*WORD_W+:WORD_W];
        wire this_look = (op_look_reg == l);
        wire clear_look = (op_look_reg == {LOOK_W{1'b0}});
        assign fill_wdata[h*CELL_W+l*WORD_W+:WORD_W] =
            !op_halves_reg[h] ? old_field :
            this_look ? op_data_reg[h*WORD_W+:WORD_W] :
            clear_look ? {WORD_W{1'b0}} : old_field;
      end
    end
  endgenerate

  // Step pipeline, stage 1: RAM access
  reg s1_valid_reg;
  reg s1_first_reg;
  reg s1_last_reg;
  reg s1_frame_last_reg;
  reg [DOPPLER_W-1:0] s1_row_reg;
  reg [COL_W-1:0] s1_lead_col_reg;
  reg s1_lead_valid_reg;
  reg s1_col_valid_reg;
  reg s1_col_odd_reg;
  reg [SLOTS-1:0] s1_cut_reg;
  reg [SLOTS-1:0] s1_col_slots_reg;
  reg [SLOTS-1:0] s1_arm_a_reg;
  reg [SLOTS-1:0] s1_arm_b_reg;
  reg [SLOTS-1:0] s1_prev_reg;
  reg [SLOTS-1:0] s1_next_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= step_fire;
    end
  end

  always @(posedge clk) begin
    if (step_fire) begin
      s1_first_reg      <= step_first;
      s1_last_reg       <= step_last;
      s1_frame_last_reg <= frame_last;
      s1_row_reg        <= scan_row_reg;
      s1_lead_col_reg   <= lead_col_reg;
      s1_lead_valid_reg <= lead_valid;
      s1_col_valid_reg  <= col_valid;
      s1_col_odd_reg    <= col_reg[0];
      s1_cut_reg        <= cut_rot_reg;
      s1_col_slots_reg  <= window_rot_reg & ~cut_rot_reg;
      s1_arm_a_reg      <= arm_a_rot_reg;
      s1_arm_b_reg      <= arm_b_rot_reg;
      s1_prev_reg       <= prev_rot_reg;
      s1_next_reg       <= next_rot_reg;
    end
  end

  // Stage 2: outputs. An even column reads a new word, shows its low cell
  // and keeps the high cell for the next step, because the macros do not
  // hold their read data.
  reg sc_valid_reg;
  reg sc_first_reg;
  reg sc_last_reg;
  reg sc_frame_last_reg;
  reg [DOPPLER_W-1:0] sc_row_reg;
  reg [COL_W-1:0] sc_lead_col_reg;
  reg sc_lead_valid_reg;
  reg [CELL_W-1:0] sc_lead_data_reg;
  reg [`ANM_MAX_LOOKS-1:0] sc_lead_blank_reg;
  reg sc_col_valid_reg;
  reg [SLOTS*CELL_W-1:0] sc_col_data_reg;
  reg [SLOTS-1:0] sc_arm_a_reg;
  reg [SLOTS-1:0] sc_arm_b_reg;
  reg [SLOTS-1:0] sc_prev_reg;
  reg [SLOTS-1:0] sc_next_reg;
  reg [CELL_W-1:0] lead_hold_reg;

  wire [RAM_W-1:0] lead_rdata;

  assign lead_rdata = pick_slot(s1_cut_reg, ram_rdata);

  wire lead_show = s1_valid_reg && s1_lead_valid_reg;
  wire col_show = s1_valid_reg && s1_col_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      sc_valid_reg <= 1'b0;
    end else begin
      sc_valid_reg <= s1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      sc_first_reg      <= s1_first_reg;
      sc_last_reg       <= s1_last_reg;
      sc_frame_last_reg <= s1_frame_last_reg;
      sc_row_reg        <= s1_row_reg;
      sc_lead_col_reg   <= s1_lead_col_reg;
      sc_lead_valid_reg <= s1_lead_valid_reg;
      sc_col_valid_reg  <= s1_col_valid_reg;
      sc_arm_a_reg      <= s1_arm_a_reg;
      sc_arm_b_reg      <= s1_arm_b_reg;
      sc_prev_reg       <= s1_prev_reg;
      sc_next_reg       <= s1_next_reg;
      sc_lead_blank_reg <= (lead_show && blank_reg) ? bl_flags : {`ANM_MAX_LOOKS{1'b0}};
      if (!lead_show) begin
        sc_lead_data_reg <= {CELL_W{1'b0}};
      end else if (s1_lead_col_reg[0]) begin
        sc_lead_data_reg <= lead_hold_reg;
      end else begin
        sc_lead_data_reg <= lead_rdata[CELL_W-1:0];
      end
    end
    if (lead_show && !s1_lead_col_reg[0]) begin
      lead_hold_reg <= lead_rdata[RAM_W-1:CELL_W];
    end
  end

  generate
    for (s = 0; s < SLOTS; s = s + 1) begin : g_col
      reg [CELL_W-1:0] col_hold_reg;
      wire [RAM_W-1:0] slot_rdata = ram_rdata[s*RAM_W+:RAM_W];
      wire slot_show = col_show && s1_col_slots_reg[s];

      always @(posedge clk) begin
        if (s1_valid_reg) begin
          if (!slot_show) begin
            sc_col_data_reg[s*CELL_W+:CELL_W] <= {CELL_W{1'b0}};
          end else if (s1_col_odd_reg) begin
            sc_col_data_reg[s*CELL_W+:CELL_W] <= col_hold_reg;
          end else begin
            sc_col_data_reg[s*CELL_W+:CELL_W] <= slot_rdata[CELL_W-1:0];
          end
        end
        if (slot_show && !s1_col_odd_reg) begin
          col_hold_reg <= slot_rdata[RAM_W-1:CELL_W];
        end
      end
    end
  endgenerate

  assign sc_valid = sc_valid_reg;
  assign sc_first = sc_first_reg;
  assign sc_last = sc_last_reg;
  assign sc_frame_last = sc_frame_last_reg;
  assign sc_row = sc_row_reg;
  assign sc_lead_col = sc_lead_col_reg;
  assign sc_lead_valid = sc_lead_valid_reg;
  assign sc_lead_data = sc_lead_data_reg;
  assign sc_lead_blank = sc_lead_blank_reg;
  assign sc_col_valid = sc_col_valid_reg;
  assign sc_col_data = sc_col_data_reg;
  assign sc_arm_a_mask = sc_arm_a_reg;
  assign sc_arm_b_mask = sc_arm_b_reg;
  assign sc_prev_mask = sc_prev_reg;
  assign sc_next_mask = sc_next_reg;

  assign idle = !write_phase_reg && !beat_valid_reg && !s1_valid_reg && !sc_valid_reg;

endmodule
