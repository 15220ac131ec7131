// Peak checks

`include "anm_defs.vh"

module anm_peak_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the Doppler size and the stagger mode are read
    input logic [     `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       dc_valid,
    input logic [ `ANM_DOPPLER_W-1:0] dc_row,
    input logic [   `ANM_RANGE_W-1:0] dc_col,
    input logic                       dc_row_last,
    input logic                       dc_fused,
    input logic [ `ANM_MAX_LOOKS-1:0] dc_mask,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_prev,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_cur,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_next,
    input logic                       dc_fp_valid,
    input logic [ `ANM_MAX_LOOKS-1:0] dc_blank,
    input logic [ `ANM_MAX_LOOKS-1:0] dc_fp_blank,
    input logic                       filter,
    input logic                       pk_valid,
    input logic [ `ANM_MAX_LOOKS-1:0] pk_det,
    input logic                       pk_frame_end,
    input logic [     `ANM_SNR_W-1:0] pk_snr,
    input logic                       pk_cut_zero,
    input logic                       pk_noise_zero,
    input logic [  `ANM_OFFSET_W-1:0] pk_roff,
    input logic [  `ANM_OFFSET_W-1:0] pk_doff,
    input logic [   `ANM_RANGE_W-1:0] pk_col,
    input logic [ `ANM_MAX_LOOKS-1:0] pk_blank
);

  localparam signed [`ANM_OFFSET_W-1:0] HALF_BIN = 16'sd2048;
  localparam int LATENCY = 17;
  localparam int COLUMNS = 1 << `ANM_RANGE_W;

  logic                             started_reg;
  logic        [`ANM_DOPPLER_W-1:0] last_row_reg;
  logic        [  `ANM_RANGE_W-1:0] last_col_reg;
  logic                             last_was_row_end_reg;
  logic                             frame_end_seen_reg;
  int unsigned                      declared_reg;
  int unsigned                      reported_reg;
  logic                             stagger;
  logic                             job_known_reg;
  logic        [               4:0] age_reg;

  assign stagger = job_cfg[`ANM_JOB_ST_MODE];

  // Job settings are known from the first job_clear on, and cells reach the
  // output LATENCY cycles after it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known_reg <= 1'b0;
      age_reg       <= '0;
    end else if (job_clear) begin
      job_known_reg <= 1'b1;
      age_reg       <= '0;
    end else if (age_reg != 5'(LATENCY)) begin
      age_reg <= age_reg + 5'd1;
    end
  end

  // Edges since reset. The looks back over LATENCY edges wait for it, so
  // that none of them reaches the state from before a reset.
  logic [4:0] reset_age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_age_reg <= '0;
    end else if (reset_age_reg != 5'(LATENCY)) begin
      reset_age_reg <= reset_age_reg + 5'd1;
    end
  end

  wire past_valid = (reset_age_reg == 5'(LATENCY));

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      started_reg          <= 1'b0;
      frame_end_seen_reg   <= 1'b0;
      last_was_row_end_reg <= 1'b0;
      declared_reg         <= 0;
      reported_reg         <= 0;
    end else begin
      if (dc_valid) begin
        started_reg          <= 1'b1;
        last_row_reg         <= dc_row;
        last_col_reg         <= dc_col;
        last_was_row_end_reg <= dc_row_last;
      end
      if (dc_valid && (stagger ? (dc_mask != '0) : dc_fused)) declared_reg <= declared_reg + 1;
      if (pk_valid) reported_reg <= reported_reg + 1;
      if (pk_frame_end) frame_end_seen_reg <= 1'b1;
    end
  end

  // Cells arrive in scan order
  a_scan_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && started_reg && !job_clear |->
          (last_was_row_end_reg ? (dc_col == '0 && dc_row == last_row_reg + 1'b1)
                                : (dc_row == last_row_reg && dc_col == last_col_reg + 1'b1)))
  else $error("peak input out of scan order");

  a_first_cell :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && !started_reg && !job_clear |-> dc_row == '0 && dc_col == '0)
  else $error("peak frame does not start at cell (0, 0)");

  a_reported_declared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) reported_reg <= declared_reg)
  else $error("peak reported more cells than were declared");

  a_one_frame_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      pk_frame_end |-> !frame_end_seen_reg)
  else $error("peak frame end raised twice");

  a_offset_range :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pk_valid |-> $signed(
      pk_roff
  ) <= HALF_BIN && $signed(
      pk_roff
  ) >= -HALF_BIN && $signed(
      pk_doff
  ) <= HALF_BIN && $signed(
      pk_doff
  ) >= -HALF_BIN)
  else $error("peak offset beyond half a bin");

  // Blanked sets by column, from the cells seen so far in this job. The
  // set of a column is fixed for the frame.
  logic [`ANM_MAX_LOOKS-1:0] column_set[COLUMNS];
  logic [COLUMNS-1:0] column_known;
  logic [`ANM_MAX_LOOKS-1:0] fp_set_reg;
  logic fp_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      column_known <= '0;
      fp_seen_reg  <= 1'b0;
    end else begin
      if (dc_valid) begin
        column_set[dc_col]   <= dc_blank;
        column_known[dc_col] <= 1'b1;
      end
      if (dc_fp_valid) begin
        fp_set_reg  <= dc_fp_blank;
        fp_seen_reg <= 1'b1;
      end
    end
  end

  wire left_known = (dc_col != '0) && column_known[dc_col-1'b1];
  wire left_differs = left_known && (column_set[dc_col-1'b1] != dc_blank);
  wire right_differs = !dc_row_last && (dc_fp_blank != dc_blank);
  wire neighbour_differs = left_differs || right_differs;

  a_column_set_fixed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      dc_valid && column_known[dc_col] |-> column_set[dc_col] == dc_blank)
  else $error("peak blanked set of column %0d changed within the job", dc_col);

  // The powers of column r came one step ahead of cell r, with their set
  a_fp_set_is_cut_set :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      dc_valid && fp_seen_reg |-> fp_set_reg == dc_blank)
  else $error("peak fused powers of the CUT column carry another blanked set");

  a_right_set_fixed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      dc_valid && !dc_row_last && column_known[dc_col+1'b1] |->
          column_set[dc_col+1'b1] == dc_fp_blank)
  else $error("peak blanked set of the right neighbour changed within the job");

  /* verilator lint_off TICKCOUNT */
  a_blank_record :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid && pk_valid |-> $past(
      dc_valid, LATENCY
  ) && pk_blank == $past(
      dc_blank, LATENCY
  ) && pk_col == $past(
      dc_col, LATENCY
  ))
  else $error("peak record blank set is not that of its cell");

  a_roff_neighbour_set :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && pk_valid && !stagger && $past(
      neighbour_differs, LATENCY
  ) |-> pk_roff == '0)
  else $error("peak range offset beside a neighbour with another blanked set");

  c_roff_forced :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) past_valid && pk_valid && $past(
      neighbour_differs && (dc_col != '0) && !dc_row_last, LATENCY
  ));
  /* verilator lint_on TICKCOUNT */

  c_filter_neighbour_ignored :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && dc_fused && filter && neighbour_differs);

  // Stagger mode: look 0's range offset needs both range neighbours, neither
  // blanked for look 0
  wire left_blanked_look0 = left_known && column_set[dc_col-1'b1][0];
  wire right_blanked_look0 = !dc_row_last && dc_fp_blank[0];
  wire roff_skipped_look0 = (dc_col == '0) || dc_row_last || left_blanked_look0 ||
      right_blanked_look0;

  /* verilator lint_off TICKCOUNT */
  a_roff_stagger :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && pk_det[0] && stagger && $past(
      roff_skipped_look0, LATENCY
  ) |-> pk_roff == '0)
  else $error("peak look 0 range offset beside a neighbour blanked for look 0");
  /* verilator lint_on TICKCOUNT */

  // Per-look detections
  a_det_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pk_valid == (pk_det != '0))
  else $error("peak pk_valid is not the OR of pk_det");

  a_det_normal :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_known_reg && !stagger |-> pk_det[`ANM_MAX_LOOKS-1:1] == '0)
  else $error("peak detection of a look beyond 0 outside stagger mode");

  /* verilator lint_off TICKCOUNT */
  a_det_declared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && pk_valid && stagger |-> (pk_det & ~$past(
      dc_mask, LATENCY
  )) == '0)
  else $error("peak detection of a look that did not declare the cell");
  /* verilator lint_on TICKCOUNT */

  // Reference of the per-look filter. Every look's words of column c are
  // kept by column as they arrive, one column ahead of the cells, and every
  // decision of the frame is kept by cell.
  localparam int MAX_RANGE = `ANM_MAX_RANGE;
  localparam int MAX_ROWS = 1 << `ANM_DOPPLER_W;
  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int WORD_W = `ANM_POWER_W;

  logic [`ANM_LOOK_BUS_W-1:0] look_prev_reg[MAX_RANGE];
  logic [`ANM_LOOK_BUS_W-1:0] look_cur_reg[MAX_RANGE];
  logic [`ANM_LOOK_BUS_W-1:0] look_next_reg[MAX_RANGE];
  logic [LOOKS-1:0] decided_reg[MAX_ROWS][MAX_RANGE];
  int fp_col;

  assign fp_col = dc_valid ? int'(dc_col) + 1 : 0;

  always_ff @(posedge clk) begin
    if (dc_fp_valid && fp_col < MAX_RANGE) begin
      look_prev_reg[fp_col] <= dc_lp_prev;
      look_cur_reg[fp_col]  <= dc_lp_cur;
      look_next_reg[fp_col] <= dc_lp_next;
    end
    if (dc_valid && int'(dc_col) < MAX_RANGE) decided_reg[dc_row][int'(dc_col)] <= dc_mask;
  end

  logic [LOOKS-1:0] want_det;
  logic [LOOKS-1:0] tie_only;
  logic [LOOKS-1:0] blank_left_out;

  // Per look: the expected detection, whether ties alone suppress the cell,
  // and whether a neighbour left out for its blanked column would have
  function automatic logic [3*LOOKS-1:0] lane_reference();
    int rows = int'(job_cfg[`ANM_JOB_DOPPLER]);
    int row = int'(dc_row);
    int col = int'(dc_col);
    logic [LOOKS-1:0] detect = '0;
    logic [LOOKS-1:0] ties = '0;
    logic [LOOKS-1:0] left_out = '0;
    if (!dc_valid || rows == 0 || col >= MAX_RANGE) return '0;
    for (int l = 0; l < LOOKS; l++) begin
      logic [WORD_W-1:0] centre = look_cur_reg[col][l*WORD_W+:WORD_W];
      logic beaten = 1'b0;
      logic tied = 1'b0;
      for (int dr = -1; dr <= 1; dr++) begin
        for (int dd = -1; dd <= 1; dd++) begin
          int n_row = (row + dd + rows) % rows;
          int n_col = col + dr;
          logic exists;
          logic blanked;
          logic earlier;
          logic [`ANM_LOOK_BUS_W-1:0] words;
          logic [WORD_W-1:0] power;
          if (n_row == row && n_col == col) continue;
          if (dr == -1) begin
            exists = (col != 0);
            blanked = exists && left_known && column_set[n_col][l];
            words   = (dd < 0) ? look_prev_reg[n_col] : (dd == 0) ? look_cur_reg[n_col] :
                look_next_reg[n_col];
          end else if (dr == 0) begin
            exists  = 1'b1;
            blanked = dc_blank[l];
            words   = (dd < 0) ? look_prev_reg[col] : look_next_reg[col];
          end else begin
            exists  = !dc_row_last;
            blanked = dc_fp_blank[l];
            words   = (dd < 0) ? dc_lp_prev : (dd == 0) ? dc_lp_cur : dc_lp_next;
          end
          if (!exists) continue;
          power   = words[l*WORD_W+:WORD_W];
          earlier = (n_row < row) || (n_row == row && n_col < col);
          if (power > centre || (power == centre && earlier && decided_reg[n_row][n_col][l])) begin
            if (blanked) left_out[l] = 1'b1;
            else if (power > centre) beaten = 1'b1;
            else tied = 1'b1;
          end
        end
      end
      detect[l] = dc_mask[l] && !(filter && (beaten || tied));
      ties[l]   = dc_mask[l] && tied && !beaten;
    end
    return {left_out, ties, detect};
  endfunction

  always_comb begin
    {blank_left_out, tie_only, want_det} = lane_reference();
  end

  /* verilator lint_off TICKCOUNT */
  a_det_lanes :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_known_reg && stagger && age_reg == 5'(LATENCY) |-> pk_det == $past(
      want_det, LATENCY
  ))
  else $error("peak per-look detections differ from the reference filter");
  /* verilator lint_on TICKCOUNT */

  c_look_only :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) stagger && pk_valid && !pk_det[0]);

  c_lane_blank_left_out :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      stagger && filter && (want_det & blank_left_out & ~`ANM_MAX_LOOKS'(1)) != '0);

  c_lane_tie_suppressed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      stagger && filter && (tie_only & ~`ANM_MAX_LOOKS'(1)) != '0);

  a_cut_zero_code :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      pk_valid && pk_cut_zero |-> pk_snr == `ANM_SNR_MIN)
  else $error("peak zero CUT sum without the smallest SNR code");

  a_noise_zero_code :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      pk_valid && pk_noise_zero && !pk_cut_zero |-> pk_snr == `ANM_SNR_MAX)
  else $error("peak zero noise sum without the largest SNR code");

endmodule

bind anm_peak anm_peak_chk u_anm_peak_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_clear    (job_clear),
    .job_cfg      (job_cfg),
    .dc_valid     (dc_valid),
    .dc_row       (dc_row),
    .dc_col       (dc_col),
    .dc_row_last  (dc_row_last),
    .dc_fused     (dc_fused),
    .dc_mask      (dc_mask),
    .dc_lp_prev   (dc_lp_prev),
    .dc_lp_cur    (dc_lp_cur),
    .dc_lp_next   (dc_lp_next),
    .pk_valid     (pk_valid),
    .pk_det       (pk_det),
    .pk_frame_end (pk_frame_end),
    .pk_snr       (pk_snr),
    .pk_cut_zero  (pk_cut_zero),
    .pk_noise_zero(pk_noise_zero),
    .pk_roff      (pk_roff),
    .pk_doff      (pk_doff),
    .dc_fp_valid  (dc_fp_valid),
    .dc_blank     (dc_blank),
    .dc_fp_blank  (dc_fp_blank),
    .filter       (filter_reg),
    .pk_col       (pk_col),
    .pk_blank     (pk_blank)
);
