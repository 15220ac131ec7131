// Bound checks of the calibration unit

`include "anm_angle_defs.vh"

module anm_angle_cal_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    input logic                       unwind,
    input logic                       cd_valid,
    input logic                       cd_ready,
    input logic [   `ANG_LMASK_W-1:0] cd_looks,
    input logic [       `ANG_D_W-1:0] cd_doppler,
    input logic [    `ANG_DOFF_W-1:0] cd_doff,
    input logic [    `ANG_FOLD_W-1:0] cd_fold,
    input logic                       snap_valid,
    input logic                       snap_ready,
    input logic [    `ANM_DATA_W-1:0] snap_data,
    input logic                       snap_last,
    input logic                       cal_chan_en,
    input logic [      `ANG_CH_W-1:0] cal_chan_index,
    input logic                       cal_coef_en,
    input logic [`ANG_COEF_IDX_W-1:0] cal_coef_index,
    input logic                       look_valid,
    input logic                       look_ready,
    input logic                       look_buf,
    input logic                       look_last,
    input logic                       buf_free,
    input logic                       buf_free_id,
    input logic                       gr_en,
    input logic                       gr_buf,
    input logic [                1:0] buf_write,
    input logic                       look_start,
    input logic                       clear_buf,
    input logic                       issue_buf,
    input logic                       grid_done,
    input logic                       grid_done_buf,
    input logic                       idle
);

  localparam int BEATS = `ANG_SNAP_BEATS;
  localparam int CHANNELS = `ANG_CHANNELS;
  localparam int DEPTH = 8;
  localparam int COUNT_W = $clog2(DEPTH) + 1;

  wire flush = job_clear || unwind;
  wire cd_fire = cd_valid && cd_ready && !flush;
  wire snap_fire = snap_valid && snap_ready && !flush;
  wire look_fire = look_valid && look_ready;

  // Handshakes. unwind drops every transfer on both sides, so the rules
  // pause while it is high.
  a_cd_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
    cd_valid && !cd_ready |=> cd_valid && $stable(
      {cd_looks, cd_doppler, cd_doff, cd_fold}
  ))
  else $error("angle_cal: cd descriptor dropped or changed before cd_ready");

  a_cd_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cd_fire |-> cd_looks != '0)
  else $error("angle_cal: descriptor with no look");

  a_snap_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
    snap_valid && !snap_ready |=> snap_valid && $stable(
      {snap_last, snap_data}
  ))
  else $error("angle_cal: snapshot beat dropped or changed before snap_ready");

  a_look_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
    look_valid && !look_ready |=> look_valid && $stable(
      {look_buf, look_last}
  ))
  else $error("angle_cal: look offer dropped or changed before look_ready");

  a_look_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown({look_valid, idle}))
  else $error("angle_cal: look_valid or idle unknown");

  a_unwind_accepts :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind |-> cd_ready && snap_ready && !look_valid)
  else $error("angle_cal: unwind must accept every input and offer no look");

  // unwind drops everything in its first cycle
  a_unwind_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind && $past(rst_n) && $past(unwind) |-> idle)
  else $error("angle_cal: not idle in the second cycle of unwind");

  // Table reads
  a_reads_together :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cal_chan_en == cal_coef_en)
  else $error("angle_cal: channel and coefficient reads apart");

  a_read_index :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    cal_chan_en |-> cal_chan_index < `ANG_CHANNELS && cal_coef_index < `ANG_COEFS)
  else $error("angle_cal: table index out of range");

  // Buffer ownership: a buffer belongs to the transform from its look
  // transfer until buf_free
  logic [1:0] fft_owns_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fft_owns_reg <= 2'b00;
    end else begin
      if (look_fire) fft_owns_reg[look_buf] <= 1'b1;
      if (buf_free) fft_owns_reg[buf_free_id] <= 1'b0;
    end
  end

  a_write_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (buf_write & fft_owns_reg) == 2'b00)
  else $error("angle_cal: write to a buffer the transform owns");

  a_offer_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid |-> !fft_owns_reg[look_buf])
  else $error("angle_cal: look offered in a buffer the transform owns");

  a_free_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      buf_free |-> fft_owns_reg[buf_free_id])
  else $error("angle_cal: buf_free for a buffer the transform does not own");

  // Buffer fill: a look start clears the buffer, its 192 channels are issued
  // and the grid then reports it complete. Only such a buffer is offered, and
  // only a buffer being filled is written. unwind drops the fill.
  logic [1:0] filling_reg;
  logic [1:0] filled_reg;
  logic [7:0] issued_reg  [2];

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      filling_reg <= 2'b00;
      filled_reg  <= 2'b00;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (look_start && clear_buf == 1'(b)) begin
          filling_reg[b] <= 1'b1;
          issued_reg[b]  <= '0;
        end else if (cal_chan_en && issue_buf == 1'(b)) begin
          issued_reg[b] <= issued_reg[b] + 8'd1;
        end
        if (grid_done && grid_done_buf == 1'(b)) begin
          filling_reg[b] <= 1'b0;
          filled_reg[b]  <= 1'b1;
        end
        if (look_fire && look_buf == 1'(b)) filled_reg[b] <= 1'b0;
      end
    end
  end

  wire [1:0] clear_now = {look_start && clear_buf, look_start && !clear_buf};

  a_clear_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    look_start |-> !fft_owns_reg[clear_buf] && !filling_reg[clear_buf] && !filled_reg[clear_buf])
  else $error("angle_cal: look started in a buffer that is not free");

  a_write_filling :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (buf_write & ~filling_reg & ~clear_now) == 2'b00)
  else $error("angle_cal: write to a buffer outside its fill");

  a_fill_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    grid_done |-> filling_reg[grid_done_buf] && issued_reg[grid_done_buf] == 8'(CHANNELS))
  else $error("angle_cal: grid complete without all 192 channels of its look");

  a_offer_filled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid |-> filled_reg[look_buf])
  else $error("angle_cal: look offered in a buffer not filled since its release");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) gr_en |-> fft_owns_reg[gr_buf])
  else $error("angle_cal: grid read of a buffer the transform does not own");

  // Looks per descriptor: popcount(cd_looks) looks, the last with look_last
  logic [2:0] want_reg[DEPTH];
  logic [$clog2(DEPTH)-1:0] head_reg;
  logic [$clog2(DEPTH)-1:0] tail_reg;
  logic [COUNT_W-1:0] count_reg;
  logic [2:0] offered_reg;

  wire desc_done = look_fire && look_last;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      head_reg    <= '0;
      tail_reg    <= '0;
      count_reg   <= '0;
      offered_reg <= '0;
    end else begin
      if (cd_fire) begin
        want_reg[tail_reg] <= 3'($countones(cd_looks));
        tail_reg <= tail_reg + 1'b1;
      end
      if (look_fire) begin
        offered_reg <= look_last ? 3'd0 : offered_reg + 3'd1;
      end
      if (desc_done) begin
        head_reg <= head_reg + 1'b1;
      end
      count_reg <= count_reg + COUNT_W'(cd_fire) - COUNT_W'(desc_done);
    end
  end

  a_desc_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      cd_fire |-> count_reg < COUNT_W'(DEPTH))
  else $error("angle_cal: more descriptors in the unit than the checker tracks");

  a_look_desc :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
      look_fire |-> count_reg != 0)
  else $error("angle_cal: look offered with no descriptor");

  a_look_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
    look_fire && count_reg != 0 |-> look_last == (offered_reg + 3'd1 == want_reg[head_reg]))
  else $error("angle_cal: look_last not on the last look of the descriptor");

  // 24 beats a look, snap_last on the 24th
  logic [4:0] beat_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_reg <= '0;
    end else if (snap_fire) begin
      beat_reg <= (beat_reg == 5'(BEATS - 1)) ? 5'd0 : beat_reg + 5'd1;
    end
  end

  a_snap_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || flush)
    snap_fire |-> snap_last == (beat_reg == 5'(BEATS - 1)))
  else $error("angle_cal: snap_last not on the 24th beat of a look");

endmodule

bind anm_angle_cal anm_angle_cal_chk u_angle_cal_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_clear     (job_clear),
    .unwind        (unwind),
    .cd_valid      (cd_valid),
    .cd_ready      (cd_ready),
    .cd_looks      (cd_looks),
    .cd_doppler    (cd_doppler),
    .cd_doff       (cd_doff),
    .cd_fold       (cd_fold),
    .snap_valid    (snap_valid),
    .snap_ready    (snap_ready),
    .snap_data     (snap_data),
    .snap_last     (snap_last),
    .cal_chan_en   (cal_chan_en),
    .cal_chan_index(cal_chan_index),
    .cal_coef_en   (cal_coef_en),
    .cal_coef_index(cal_coef_index),
    .look_valid    (look_valid),
    .look_ready    (look_ready),
    .look_buf      (look_buf),
    .look_last     (look_last),
    .buf_free      (buf_free),
    .buf_free_id   (buf_free_id),
    .gr_en         (gr_en),
    .gr_buf        (gr_buf),
    .buf_write     (buf_write),
    .look_start    (look_start),
    .clear_buf     (fill_ptr_reg),
    .issue_buf     (look_buf_reg),
    .grid_done     (grid_done),
    .grid_done_buf (grid_done_buf),
    .idle          (idle)
);
