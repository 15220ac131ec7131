// Peak checker: input order, detection count, frame end and field ranges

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
    input logic                      pk_valid,
    input logic                      pk_frame_end,
    input logic [    `ANM_SNR_W-1:0] pk_snr,
    input logic                      pk_cut_zero,
    input logic                      pk_noise_zero,
    input logic [ `ANM_OFFSET_W-1:0] pk_roff,
    input logic [ `ANM_OFFSET_W-1:0] pk_doff
);

  localparam signed [`ANM_OFFSET_W-1:0] HALF_BIN = 16'sd2048;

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
    .pk_doff      (pk_doff)
);
