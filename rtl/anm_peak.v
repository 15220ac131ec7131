// Local-maximum filter, interpolation offsets and SNR of declared cells
//
// Every decided cell runs through a fixed pipeline that compares it with its
// 3x3 neighbourhood of fused powers and forms its range and Doppler offsets and
// its SNR. The fused powers arrive one column ahead of the cell, so we keep the
// two previous columns, and we keep the fused decisions of the previous row and
// of row 0 for the scan-order tie rule. In stagger mode the fused lane carries
// look 0's power and lanes 1 to 3 filter the raw words of their own look.

`include "anm_defs.vh"

module anm_peak (
    input  wire                       clk,
    input  wire                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the Doppler size, the filter bit and the stagger mode are used here
    input  wire [     `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                       job_clear,
    input  wire                       dc_valid,
    input  wire [ `ANM_DOPPLER_W-1:0] dc_row,
    input  wire [   `ANM_RANGE_W-1:0] dc_col,
    input  wire                       dc_row_last,
    input  wire                       dc_frame_last,
    input  wire [ `ANM_MAX_LOOKS-1:0] dc_mask,
    input  wire                       dc_fused,
    input  wire [`ANM_LOOK_BUS_W-1:0] dc_cut,
    input  wire [   `ANM_FUSED_W-1:0] dc_fp_prev,
    input  wire [   `ANM_FUSED_W-1:0] dc_fp_cur,
    input  wire [   `ANM_FUSED_W-1:0] dc_fp_next,
    input  wire                       dc_fp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Look 0 is filtered from the fused stream
    input  wire [`ANM_LOOK_BUS_W-1:0] dc_lp_prev,
    input  wire [`ANM_LOOK_BUS_W-1:0] dc_lp_cur,
    input  wire [`ANM_LOOK_BUS_W-1:0] dc_lp_next,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ `ANM_MAX_LOOKS-1:0] dc_blank,
    input  wire [ `ANM_MAX_LOOKS-1:0] dc_fp_blank,
    input  wire [   `ANM_SNR_P_W-1:0] dc_snr_p,
    input  wire [   `ANM_SNR_N_W-1:0] dc_snr_n,
    input  wire [   `ANM_SNR_Z_W-1:0] dc_snr_z,
    input  wire [   `ANM_NLOOK_W-1:0] dc_snr_l,
    output wire                       pk_valid,
    output wire [ `ANM_MAX_LOOKS-1:0] pk_det,
    output wire                       pk_frame_end,
    output wire [ `ANM_DOPPLER_W-1:0] pk_row,
    output wire [   `ANM_RANGE_W-1:0] pk_col,
    output wire [ `ANM_MAX_LOOKS-1:0] pk_mask,
    output wire [   `ANM_NLOOK_W-1:0] pk_npart,
    output wire [     `ANM_SNR_W-1:0] pk_snr,
    output wire                       pk_noise_zero,
    output wire                       pk_cut_zero,
    output wire [   `ANM_FUSED_W-1:0] pk_fp,
    output wire [  `ANM_OFFSET_W-1:0] pk_roff,
    output wire [  `ANM_OFFSET_W-1:0] pk_doff,
    output wire [`ANM_LOOK_BUS_W-1:0] pk_cut,
    output wire [ `ANM_MAX_LOOKS-1:0] pk_blank
);

  localparam MAX_RANGE = `ANM_MAX_RANGE;
  localparam INDEX_W = $clog2(MAX_RANGE);
  localparam POWER_W = `ANM_FUSED_W;
  localparam WORD_W = `ANM_POWER_W;

  // Stage numbers, counted in cycles after the dc_* cycle
  localparam INTERP_LATENCY = 16;
  localparam SNR_LATENCY = 11;
  localparam PEAK_LATENCY = INTERP_LATENCY + 1;
  localparam SNR_DELAY = PEAK_LATENCY - SNR_LATENCY;
  localparam CELL_DELAY = PEAK_LATENCY - 1;

  // Neighbour order in the suppression vectors
  localparam NB_UP_LEFT = 0;
  localparam NB_UP = 1;
  localparam NB_UP_RIGHT = 2;
  localparam NB_LEFT = 3;
  localparam NB_RIGHT = 4;
  localparam NB_DOWN_LEFT = 5;
  localparam NB_DOWN = 6;
  localparam NB_DOWN_RIGHT = 7;
  localparam NEIGHBOURS = 8;

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam HEAD_W = 1 + `ANM_DOPPLER_W + `ANM_RANGE_W + 2 * LOOKS + `ANM_NLOOK_W;
  localparam CELL_W = HEAD_W + POWER_W + `ANM_LOOK_BUS_W;

  integer k;

  // Job values
  reg [`ANM_DOPPLER_W-1:0] doppler_last_reg;
  reg single_row_reg;
  reg filter_reg;
  reg stagger_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      doppler_last_reg <= {`ANM_DOPPLER_W{1'b0}};
      single_row_reg   <= 1'b0;
      filter_reg       <= 1'b0;
      stagger_reg      <= 1'b0;
    end else if (job_clear) begin
      doppler_last_reg <= job_cfg[`ANM_JOB_DOPPLER] - 1'b1;
      single_row_reg   <= (job_cfg[`ANM_JOB_DOPPLER] == {{(`ANM_DOPPLER_W - 1) {1'b0}}, 1'b1});
      filter_reg       <= job_cfg[`ANM_JOB_FILTER];
      stagger_reg      <= job_cfg[`ANM_JOB_ST_MODE];
    end
  end

  // Neighbours that exist and neighbours that win a tie, from the kept range
  // neighbours and the decisions of earlier cells. A neighbour wins a tie
  // when it was declared and comes earlier in scan order. With D = 1 the rows
  // above and below are the CUT row itself, so they follow the same-row rule
  // and the centre of those rows is the CUT and is left out.
  function [2*NEIGHBOURS-1:0] neighbour_rule;
    input keep_left;
    input keep_right;
    input declared_left;
    input prev_row_left;
    input prev_row_mid;
    input prev_row_right;
    input row0_left;
    input row0_mid;
    input row0_right;
    input at_first_row;
    input at_last_row;
    input one_row;
    input left_exists;
    input right_exists;
    reg [NEIGHBOURS-1:0] exists;
    reg [NEIGHBOURS-1:0] wins;
    begin
      exists[NB_LEFT] = keep_left;
      wins[NB_LEFT] = declared_left;
      exists[NB_RIGHT] = keep_right;
      wins[NB_RIGHT] = 1'b0;

      exists[NB_UP_LEFT] = keep_left;
      exists[NB_UP] = !one_row;
      exists[NB_UP_RIGHT] = keep_right;
      exists[NB_DOWN_LEFT] = keep_left;
      exists[NB_DOWN] = !one_row;
      exists[NB_DOWN_RIGHT] = keep_right;

      if (one_row) begin
        wins[NB_UP_LEFT]    = declared_left;
        wins[NB_UP]         = 1'b0;
        wins[NB_UP_RIGHT]   = 1'b0;
        wins[NB_DOWN_LEFT]  = declared_left;
        wins[NB_DOWN]       = 1'b0;
        wins[NB_DOWN_RIGHT] = 1'b0;
      end else begin
        // Row d-1 is earlier except at d = 0, where it wraps to D-1
        wins[NB_UP_LEFT]    = !at_first_row && prev_row_left;
        wins[NB_UP]         = !at_first_row && prev_row_mid;
        wins[NB_UP_RIGHT]   = !at_first_row && right_exists && prev_row_right;
        // Row d+1 is later except at d = D-1, where it wraps to row 0
        wins[NB_DOWN_LEFT]  = at_last_row && left_exists && row0_left;
        wins[NB_DOWN]       = at_last_row && row0_mid;
        wins[NB_DOWN_RIGHT] = at_last_row && right_exists && row0_right;
      end
      neighbour_rule = {wins, exists};
    end
  endfunction

  // Column history of the fused powers and their blanked looks
  reg [  LOOKS-1:0] col1_blank_reg;
  reg [  LOOKS-1:0] col2_blank_reg;
  reg [POWER_W-1:0] col1_prev_reg;
  reg [POWER_W-1:0] col1_cur_reg;
  reg [POWER_W-1:0] col1_next_reg;
  reg [POWER_W-1:0] col2_prev_reg;
  reg [POWER_W-1:0] col2_cur_reg;
  reg [POWER_W-1:0] col2_next_reg;
  always @(posedge clk) begin
    if (dc_fp_valid) begin
      col2_prev_reg  <= col1_prev_reg;
      col2_cur_reg   <= col1_cur_reg;
      col2_next_reg  <= col1_next_reg;
      col2_blank_reg <= col1_blank_reg;
      col1_prev_reg  <= dc_fp_prev;
      col1_cur_reg   <= dc_fp_cur;
      col1_next_reg  <= dc_fp_next;
      col1_blank_reg <= dc_fp_blank;
    end
  end

  // Fused decisions of earlier cells
  reg [MAX_RANGE-1:0] prev_row_bits_reg;
  reg [MAX_RANGE-1:0] row0_bits_reg;
  reg prev_row_left_reg;
  reg fused_left_reg;

  wire [INDEX_W-1:0] index_mid = dc_col[INDEX_W-1:0];
  wire [INDEX_W-1:0] index_right = index_mid + 1'b1;
  wire [INDEX_W-1:0] index_left = index_mid - 1'b1;
  wire has_left = (dc_col != {`ANM_RANGE_W{1'b0}});
  wire has_right = !dc_row_last;

  // A range neighbour whose column has other blanked looks counts as outside
  // the map, for the filter and for the range offset. In stagger mode only
  // look 0's blank counts for lane 0.
  wire left_kept = has_left && (stagger_reg ? !col2_blank_reg[0] : (col2_blank_reg == dc_blank));
  wire right_kept = has_right && (stagger_reg ? !dc_fp_blank[0] : (dc_fp_blank == dc_blank));
  wire first_row = (dc_row == {`ANM_DOPPLER_W{1'b0}});
  wire last_row = (dc_row == doppler_last_reg);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      prev_row_bits_reg <= {MAX_RANGE{1'b0}};
      row0_bits_reg     <= {MAX_RANGE{1'b0}};
      prev_row_left_reg <= 1'b0;
      fused_left_reg    <= 1'b0;
    end else if (dc_valid) begin
      prev_row_bits_reg[index_mid] <= dc_fused;
      if (first_row) begin
        row0_bits_reg[index_mid] <= dc_fused;
      end
      prev_row_left_reg <= prev_row_bits_reg[index_mid];
      fused_left_reg    <= dc_fused;
    end
  end

  // Neighbour rule of the fused lane
  wire [NEIGHBOURS-1:0] present;
  wire [NEIGHBOURS-1:0] tie_wins;

  assign {tie_wins, present} = neighbour_rule(
      left_kept,
      right_kept,
      fused_left_reg,
      prev_row_left_reg,
      prev_row_bits_reg[index_mid],
      prev_row_bits_reg[index_right],
      row0_bits_reg[index_left],
      row0_bits_reg[index_mid],
      row0_bits_reg[index_right],
      first_row,
      last_row,
      single_row_reg,
      has_left,
      has_right
  );

  // Stage 1: the neighbourhood
  reg s1_valid_reg;
  reg [POWER_W-1:0] s1_power_reg[0:NEIGHBOURS-1];
  reg [POWER_W-1:0] s1_centre_reg;
  reg [NEIGHBOURS-1:0] s1_present_reg;
  reg [NEIGHBOURS-1:0] s1_tie_wins_reg;
  reg s1_fused_reg;
  reg s1_inner_reg;
  reg [HEAD_W-1:0] s1_head_reg;
  reg [`ANM_LOOK_BUS_W-1:0] s1_cut_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= dc_valid;
    end
  end

  always @(posedge clk) begin
    s1_power_reg[NB_UP_LEFT]    <= col2_prev_reg;
    s1_power_reg[NB_UP]         <= col1_prev_reg;
    s1_power_reg[NB_UP_RIGHT]   <= dc_fp_prev;
    s1_power_reg[NB_LEFT]       <= col2_cur_reg;
    s1_power_reg[NB_RIGHT]      <= dc_fp_cur;
    s1_power_reg[NB_DOWN_LEFT]  <= col2_next_reg;
    s1_power_reg[NB_DOWN]       <= col1_next_reg;
    s1_power_reg[NB_DOWN_RIGHT] <= dc_fp_next;
    s1_centre_reg               <= col1_cur_reg;
    s1_present_reg              <= present;
    s1_tie_wins_reg             <= tie_wins;
    s1_fused_reg                <= dc_fused;
    s1_inner_reg                <= left_kept && right_kept;
    s1_head_reg                 <= {dc_frame_last, dc_row, dc_col, dc_blank, dc_mask, dc_snr_l};
    s1_cut_reg                  <= dc_cut;
  end

  // Stage 2: compare against the neighbours
  reg [NEIGHBOURS-1:0] suppress;
  always @(*) begin
    for (k = 0; k < NEIGHBOURS; k = k + 1) begin
      suppress[k] = s1_present_reg[k] && ((s1_power_reg[k] > s1_centre_reg) ||
                    ((s1_power_reg[k] == s1_centre_reg) && s1_tie_wins_reg[k]));
    end
  end

  wire report = s1_fused_reg && !(filter_reg && (suppress != {NEIGHBOURS{1'b0}}));

  // Look lanes 1 to 3, used in stagger mode alone. Each keeps its look's
  // column history and decision history and runs the same neighbour rule on
  // its look's raw words.
  wire [LOOKS-1:1] lane_report;

  genvar lane;
  generate
    for (lane = 1; lane < LOOKS; lane = lane + 1) begin : g_lane
      wire [WORD_W-1:0] lp_prev = dc_lp_prev[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] lp_cur = dc_lp_cur[lane*WORD_W+:WORD_W];
      wire [WORD_W-1:0] lp_next = dc_lp_next[lane*WORD_W+:WORD_W];
      wire declared = dc_mask[lane];

      // Column history
      reg [WORD_W-1:0] look_col1_prev_reg;
      reg [WORD_W-1:0] look_col1_cur_reg;
      reg [WORD_W-1:0] look_col1_next_reg;
      reg [WORD_W-1:0] look_col2_prev_reg;
      reg [WORD_W-1:0] look_col2_cur_reg;
      reg [WORD_W-1:0] look_col2_next_reg;

      always @(posedge clk) begin
        if (dc_fp_valid) begin
          look_col2_prev_reg <= look_col1_prev_reg;
          look_col2_cur_reg  <= look_col1_cur_reg;
          look_col2_next_reg <= look_col1_next_reg;
          look_col1_prev_reg <= lp_prev;
          look_col1_cur_reg  <= lp_cur;
          look_col1_next_reg <= lp_next;
        end
      end

      // Decisions of earlier cells
      reg [MAX_RANGE-1:0] look_prev_row_reg;
      reg [MAX_RANGE-1:0] look_row0_reg;
      reg look_prev_left_reg;
      reg declared_left_reg;

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          look_prev_row_reg  <= {MAX_RANGE{1'b0}};
          look_row0_reg      <= {MAX_RANGE{1'b0}};
          look_prev_left_reg <= 1'b0;
          declared_left_reg  <= 1'b0;
        end else if (dc_valid) begin
          look_prev_row_reg[index_mid] <= declared;
          if (first_row) begin
            look_row0_reg[index_mid] <= declared;
          end
          look_prev_left_reg <= look_prev_row_reg[index_mid];
          declared_left_reg  <= declared;
        end
      end

      // A neighbour column blanked for this look is outside the map
      wire lane_left_kept = has_left && !col2_blank_reg[lane];
      wire lane_right_kept = has_right && !dc_fp_blank[lane];
      wire [NEIGHBOURS-1:0] lane_present;
      wire [NEIGHBOURS-1:0] lane_tie_wins;

      assign {lane_tie_wins, lane_present} = neighbour_rule(
          lane_left_kept,
          lane_right_kept,
          declared_left_reg,
          look_prev_left_reg,
          look_prev_row_reg[index_mid],
          look_prev_row_reg[index_right],
          look_row0_reg[index_left],
          look_row0_reg[index_mid],
          look_row0_reg[index_right],
          first_row,
          last_row,
          single_row_reg,
          has_left,
          has_right
      );

      // Stage 1
      reg [WORD_W-1:0] look_s1_power_reg[0:NEIGHBOURS-1];
      reg [WORD_W-1:0] look_s1_centre_reg;
      reg [NEIGHBOURS-1:0] look_s1_present_reg;
      reg [NEIGHBOURS-1:0] look_s1_tie_wins_reg;
      reg look_s1_declared_reg;

      always @(posedge clk) begin
        look_s1_power_reg[NB_UP_LEFT]    <= look_col2_prev_reg;
        look_s1_power_reg[NB_UP]         <= look_col1_prev_reg;
        look_s1_power_reg[NB_UP_RIGHT]   <= lp_prev;
        look_s1_power_reg[NB_LEFT]       <= look_col2_cur_reg;
        look_s1_power_reg[NB_RIGHT]      <= lp_cur;
        look_s1_power_reg[NB_DOWN_LEFT]  <= look_col2_next_reg;
        look_s1_power_reg[NB_DOWN]       <= look_col1_next_reg;
        look_s1_power_reg[NB_DOWN_RIGHT] <= lp_next;
        look_s1_centre_reg               <= look_col1_cur_reg;
        look_s1_present_reg              <= lane_present;
        look_s1_tie_wins_reg             <= lane_tie_wins;
        look_s1_declared_reg             <= stagger_reg && declared;
      end

      // Stage 2
      reg [NEIGHBOURS-1:0] lane_suppress;
      integer n;

      always @(*) begin
        for (n = 0; n < NEIGHBOURS; n = n + 1) begin
          lane_suppress[n] = look_s1_present_reg[n] && ((look_s1_power_reg[n] > look_s1_centre_reg) ||
                             ((look_s1_power_reg[n] == look_s1_centre_reg) && look_s1_tie_wins_reg[n]));
        end
      end

      assign lane_report[lane] = look_s1_declared_reg &&
          !(filter_reg && (lane_suppress != {NEIGHBOURS{1'b0}}));
    end
  endgenerate

  // Cell delay from stage 2 to the output
  reg detect_pipe_reg[0:CELL_DELAY-1];
  reg [LOOKS-1:1] lane_pipe_reg[0:CELL_DELAY-1];
  reg valid_pipe_reg[0:CELL_DELAY-1];
  reg [CELL_W-1:0] cell_pipe_reg[0:CELL_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (k = 0; k < CELL_DELAY; k = k + 1) begin
        detect_pipe_reg[k] <= 1'b0;
        lane_pipe_reg[k]   <= {(LOOKS - 1) {1'b0}};
        valid_pipe_reg[k]  <= 1'b0;
      end
    end else begin
      detect_pipe_reg[0] <= s1_valid_reg && report;
      lane_pipe_reg[0]   <= {(LOOKS - 1) {s1_valid_reg}} & lane_report;
      valid_pipe_reg[0]  <= s1_valid_reg;
      for (k = 1; k < CELL_DELAY; k = k + 1) begin
        detect_pipe_reg[k] <= detect_pipe_reg[k-1];
        lane_pipe_reg[k]   <= lane_pipe_reg[k-1];
        valid_pipe_reg[k]  <= valid_pipe_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    cell_pipe_reg[0] <= {s1_head_reg, s1_centre_reg, s1_cut_reg};
    for (k = 1; k < CELL_DELAY; k = k + 1) begin
      cell_pipe_reg[k] <= cell_pipe_reg[k-1];
    end
  end

  // Offsets
  anm_interp u_range_interp (
      .clk   (clk),
      .enable(s1_inner_reg),
      .left  (s1_power_reg[NB_LEFT]),
      .centre(s1_centre_reg),
      .right (s1_power_reg[NB_RIGHT]),
      .offset(pk_roff)
  );

  anm_interp u_doppler_interp (
      .clk   (clk),
      .enable(1'b1),
      .left  (s1_power_reg[NB_UP]),
      .centre(s1_centre_reg),
      .right (s1_power_reg[NB_DOWN]),
      .offset(pk_doff)
  );

  // SNR and its delay to the output
  wire [`ANM_SNR_W-1:0] snr;
  wire snr_cut_zero;
  wire snr_noise_zero;

  anm_snr u_snr (
      .clk       (clk),
      .cut_sum   (dc_snr_p),
      .cell_count(dc_snr_n),
      .noise_sum (dc_snr_z),
      .looks     (dc_snr_l),
      .snr       (snr),
      .cut_zero  (snr_cut_zero),
      .noise_zero(snr_noise_zero)
  );

  reg [`ANM_SNR_W+1:0] snr_pipe_reg[0:SNR_DELAY-1];
  always @(posedge clk) begin
    snr_pipe_reg[0] <= {snr_noise_zero, snr_cut_zero, snr};
    for (k = 1; k < SNR_DELAY; k = k + 1) begin
      snr_pipe_reg[k] <= snr_pipe_reg[k-1];
    end
  end

  // Outputs
  wire [CELL_W-1:0] cell_out = cell_pipe_reg[CELL_DELAY-1];
  wire [`ANM_SNR_W+1:0] snr_out = snr_pipe_reg[SNR_DELAY-1];

  assign pk_det = {lane_pipe_reg[CELL_DELAY-1], detect_pipe_reg[CELL_DELAY-1]};
  assign pk_valid = (pk_det != {LOOKS{1'b0}});
  assign pk_frame_end = valid_pipe_reg[CELL_DELAY-1] && cell_out[CELL_W-1];
  assign {pk_row, pk_col, pk_blank, pk_mask, pk_npart, pk_fp, pk_cut} = cell_out[CELL_W-2:0];
  assign pk_snr = snr_out[`ANM_SNR_W-1:0];
  assign pk_cut_zero = snr_out[`ANM_SNR_W];
  assign pk_noise_zero = snr_out[`ANM_SNR_W+1];

endmodule
