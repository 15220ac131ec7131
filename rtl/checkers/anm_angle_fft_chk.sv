// Bound checks of the angle FFT

`include "anm_angle_defs.vh"

module anm_angle_fft_chk (
    input logic                   clk,
    input logic                   rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the grid sizes are checked
    input logic [ `ANG_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   job_clear,
    input logic                   unwind,
    input logic                   look_valid,
    input logic                   look_ready,
    input logic                   look_buf,
    input logic                   look_last,
    input logic                   buf_free,
    input logic                   buf_free_id,
    input logic                   gr_en,
    input logic                   gr_buf,
    input logic [  `ANG_EL_W-1:0] gr_row,
    input logic [`ANG_PAIR_W-1:0] gr_pair,
    input logic                   fo_valid,
    input logic                   fo_ready,
    input logic [  `ANG_AZ_W-1:0] fo_az0,
    input logic [  `ANG_EL_W-1:0] fo_el0,
    input logic [ `ANG_FFT_W-1:0] fo_re0,
    input logic [ `ANG_FFT_W-1:0] fo_im0,
    input logic [  `ANG_AZ_W-1:0] fo_az1,
    input logic [  `ANG_EL_W-1:0] fo_el1,
    input logic [ `ANG_FFT_W-1:0] fo_re1,
    input logic [ `ANG_FFT_W-1:0] fo_im1,
    input logic                   fo_last,
    input logic                   fo_look_last,
    input logic                   fft_idle,
    input logic                   fifo_push,
    input logic                   fifo_room,
    input logic                   tb_write,
    input logic                   tb_write_buf,
    input logic [            1:0] tb_full,
    input logic                   tb_read,
    input logic                   tb_read_buf
);

  int na;
  int ne;
  int look_size;

  assign na = 1 << int'(job_cfg[`ANG_JOB_NA_LOG2]);
  assign ne = 1 << int'(job_cfg[`ANG_JOB_NE_LOG2]);
  assign look_size = na * ne / 2;

  // A job_clear drops offers and outputs, so a handshake may break across it
  logic cleared_reg;

  always_ff @(posedge clk) begin
    cleared_reg <= rst_n && job_clear;
  end

  wire handshake_on = rst_n && !job_clear && !cleared_reg;

  // cal withdraws an offered look when unwinding begins, which the unwind
  // rule allows
  wire look_handshake_on = handshake_on && !unwind;

  anm_handshake_chk #(
      .WIDTH(2)
  ) u_look_chk (
      .clk    (clk),
      .rst_n  (look_handshake_on),
      .valid  (look_valid),
      .ready  (look_ready),
      .payload({look_buf, look_last})
  );

  anm_handshake_chk #(
      .WIDTH(2 * `ANG_AZ_W + 2 * `ANG_EL_W + 4 * `ANG_FFT_W + 2)
  ) u_fo_chk (
      .clk(clk),
      .rst_n(handshake_on),
      .valid(fo_valid),
      .ready(fo_ready),
      .payload({
        fo_az0, fo_el0, fo_re0, fo_im0, fo_az1, fo_el1, fo_re1, fo_im1, fo_last, fo_look_last
      })
  );

  // Grid buffer ownership: from the look transfer until buf_free
  wire look_take = look_valid && look_ready;
  logic [1:0] owned_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      owned_reg <= 2'b00;
    end else begin
      if (buf_free) owned_reg[buf_free_id] <= 1'b0;
      if (look_take) owned_reg[look_buf] <= 1'b1;
    end
  end

  a_take_cal_buffer :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      look_take |-> !owned_reg[look_buf])
  else $error("fft: look offered in a buffer the fft still owns");

  a_read_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      gr_en |-> owned_reg[gr_buf])
  else $error("fft: grid read of a buffer the fft does not own");

  a_read_in_grid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
    gr_en |-> int'(gr_row) < ne && int'(gr_pair) < na / 2)
  else $error("fft: grid read outside the grid");

  a_free_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      buf_free |-> owned_reg[buf_free_id])
  else $error("fft: buf_free of a buffer the fft does not own");

  a_idle_owns_nothing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
    fft_idle |-> owned_reg == 2'b00 && !gr_en && !fo_valid)
  else $error("fft: idle while owning a buffer or offering data");

  // Output order: bins ascending, e within a, fo_last on the last transfer
  int index_reg;
  int a0, e0, a1, e1;

  always_comb begin
    if (ne == 1) begin
      a0 = 2 * index_reg;
      e0 = 0;
      a1 = a0 + 1;
      e1 = 0;
    end else begin
      a0 = index_reg / (ne / 2);
      e0 = 2 * (index_reg % (ne / 2));
      a1 = a0;
      e1 = e0 + 1;
    end
  end

  wire fo_take = fo_valid && fo_ready;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      index_reg <= 0;
    end else if (fo_take) begin
      index_reg <= (index_reg == look_size - 1) ? 0 : index_reg + 1;
    end
  end

  a_fo_bins :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    fo_valid |-> int'(fo_az0) == a0 && int'(fo_el0) == e0 && int'(fo_az1) == a1 && int'(fo_el1) == e1)
  else $error("fft: transfer bins out of order");

  a_fo_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    fo_valid |-> fo_last == (index_reg == look_size - 1))
  else $error("fft: fo_last not on the last transfer of the look");

  // Looks leave in the order taken, each with its look_last
  bit look_queue[$];

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      look_queue.delete();
    end else begin
      if (fo_take && fo_last && look_queue.size() != 0) void'(look_queue.pop_front());
      if (look_take) look_queue.push_back(look_last);
    end
  end

  a_fo_has_look :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    fo_valid |-> look_queue.size() != 0)
  else $error("fft: output with no look taken");

  a_fo_look_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    fo_valid && look_queue.size() != 0 |-> fo_look_last == look_queue[0])
  else $error("fft: fo_look_last is not that of the oldest look");

  // Unwind: no new output transfer, and idle within the bound once peak
  // takes the held transfer and cal hands over nothing more
  a_unwind_no_new_output :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      $past(rst_n) && unwind && fo_valid |-> $past(fo_valid && !fo_ready))
  else $error("fft: new output transfer offered in unwind");

  a_unwind_no_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear) unwind |-> !gr_en)
  else $error("fft: grid read in unwind");

  a_unwind_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
    unwind [* 3] ##0 !look_take && fo_ready |=> fft_idle)
  else $error("fft: not idle three cycles into unwind");

  // The FIFO never overflows, so no credit is ever lost
  a_fifo_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      fifo_push |-> fifo_room)
  else $error("fft: output FIFO push while full");

  // Transpose buffers: the azimuth pass never writes a buffer that is full
  // or that the elevation pass reads
  a_transpose_not_full :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    tb_write |-> !tb_full[tb_write_buf])
  else $error("fft: transpose write into a full buffer");

  a_transpose_apart :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
    tb_write && tb_read |-> tb_write_buf != tb_read_buf)
  else $error("fft: transpose write and read in one buffer");

  // Back-to-back looks, stalls and unwinds with buffers held
  c_look_behind_look :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) look_take && gr_en);
  c_overlap :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) tb_write && tb_read);
  c_fo_stall :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      fo_valid && !fo_ready && !fifo_room);
  c_unwind_two_owned :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind && owned_reg == 2'b11);
  c_unwind_held :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind && fo_valid);
  c_clear_owned :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear && owned_reg != 2'b00);

endmodule

bind anm_angle_fft anm_angle_fft_chk u_fft_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_cfg     (job_cfg),
    .job_clear   (job_clear),
    .unwind      (unwind),
    .look_valid  (look_valid),
    .look_ready  (look_ready),
    .look_buf    (look_buf),
    .look_last   (look_last),
    .buf_free    (buf_free),
    .buf_free_id (buf_free_id),
    .gr_en       (gr_en),
    .gr_buf      (gr_buf),
    .gr_row      (gr_row),
    .gr_pair     (gr_pair),
    .fo_valid    (fo_valid),
    .fo_ready    (fo_ready),
    .fo_az0      (fo_az0),
    .fo_el0      (fo_el0),
    .fo_re0      (fo_re0),
    .fo_im0      (fo_im0),
    .fo_az1      (fo_az1),
    .fo_el1      (fo_el1),
    .fo_re1      (fo_re1),
    .fo_im1      (fo_im1),
    .fo_last     (fo_last),
    .fo_look_last(fo_look_last),
    .fft_idle    (fft_idle),
    .fifo_push   (u_out_fifo.in_valid),
    .fifo_room   (u_out_fifo.in_ready),
    .tb_write    (tw_en_reg),
    .tb_write_buf(tw_ptr_reg),
    .tb_full     (tb_full_reg),
    .tb_read     (el_issue),
    .tb_read_buf (el_ptr_reg)
);
