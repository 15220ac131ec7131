// Peak checker: input order, detection count, frame end, field ranges and blanked columns

`include "anm_defs.vh"

module anm_peak_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    input logic                      dc_valid,
    input logic [`ANM_DOPPLER_W-1:0] dc_row,
    input logic [  `ANM_RANGE_W-1:0] dc_col,
    input logic                      dc_row_last,
    input logic                      dc_fused,
    input logic                      dc_fp_valid,
    input logic [`ANM_MAX_LOOKS-1:0] dc_blank,
    input logic [`ANM_MAX_LOOKS-1:0] dc_fp_blank,
    input logic                      filter,
    input logic                      pk_valid,
    input logic                      pk_frame_end,
    input logic [    `ANM_SNR_W-1:0] pk_snr,
    input logic                      pk_cut_zero,
    input logic                      pk_noise_zero,
    input logic [ `ANM_OFFSET_W-1:0] pk_roff,
    input logic [ `ANM_OFFSET_W-1:0] pk_doff,
    input logic [  `ANM_RANGE_W-1:0] pk_col,
    input logic [`ANM_MAX_LOOKS-1:0] pk_blank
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
      if (dc_valid && dc_fused) declared_reg <= declared_reg + 1;
      if (pk_valid) reported_reg <= reported_reg + 1;
      if (pk_frame_end) frame_end_seen_reg <= 1'b1;
    end
  end

  // Cells arrive in scan order
  a_scan_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_valid && started_reg && !job_clear |->
          (last_was_row_end_reg ? (dc_col == '0 && dc_row == last_row_reg + 1'b1)
                                : (dc_row == last_row_reg && dc_col == last_col_reg + 1'b1)))
  else $error("peak input out of scan order");

  a_first_cell :
  assert property (@(posedge clk) disable iff (!rst_n)
      dc_valid && !started_reg && !job_clear |-> dc_row == '0 && dc_col == '0)
  else $error("peak frame does not start at cell (0, 0)");

  a_reported_declared :
  assert property (@(posedge clk) disable iff (!rst_n) reported_reg <= declared_reg)
  else $error("peak reported more cells than were declared");

  a_one_frame_end :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      pk_frame_end |-> !frame_end_seen_reg)
  else $error("peak frame end raised twice");

  a_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid |-> $signed(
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
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      dc_valid && column_known[dc_col] |-> column_set[dc_col] == dc_blank)
  else $error("peak blanked set of column %0d changed within the job", dc_col);

  // The powers of column r came one step ahead of cell r, with their set
  a_fp_set_is_cut_set :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      dc_valid && fp_seen_reg |-> fp_set_reg == dc_blank)
  else $error("peak fused powers of the CUT column carry another blanked set");

  a_right_set_fixed :
  assert property (@(posedge clk) disable iff (!rst_n || job_clear)
      dc_valid && !dc_row_last && column_known[dc_col+1'b1] |->
          column_set[dc_col+1'b1] == dc_fp_blank)
  else $error("peak blanked set of the right neighbour changed within the job");

  /* verilator lint_off TICKCOUNT */
  a_blank_record :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid |-> $past(
      dc_valid, LATENCY
  ) && pk_blank == $past(
      dc_blank, LATENCY
  ) && pk_col == $past(
      dc_col, LATENCY
  ))
  else $error("peak record blank set is not that of its cell");

  a_roff_neighbour_set :
  assert property (@(posedge clk) disable iff (!rst_n) pk_valid && $past(
      neighbour_differs, LATENCY
  ) |-> pk_roff == '0)
  else $error("peak range offset beside a neighbour with another blanked set");

  c_roff_forced :
  cover property (@(posedge clk) disable iff (!rst_n) pk_valid && $past(
      neighbour_differs && (dc_col != '0) && !dc_row_last, LATENCY
  ));
  /* verilator lint_on TICKCOUNT */

  c_filter_neighbour_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      dc_valid && dc_fused && filter && neighbour_differs);

  a_cut_zero_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_valid && pk_cut_zero |-> pk_snr == `ANM_SNR_MIN)
  else $error("peak zero CUT sum without the smallest SNR code");

  a_noise_zero_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      pk_valid && pk_noise_zero && !pk_cut_zero |-> pk_snr == `ANM_SNR_MAX)
  else $error("peak zero noise sum without the largest SNR code");

endmodule

bind anm_peak anm_peak_chk u_anm_peak_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_clear    (job_clear),
    .dc_valid     (dc_valid),
    .dc_row       (dc_row),
    .dc_col       (dc_col),
    .dc_row_last  (dc_row_last),
    .dc_fused     (dc_fused),
    .pk_valid     (pk_valid),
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
