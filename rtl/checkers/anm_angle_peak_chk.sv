// Bound checks of the angle peak unit

`include "anm_angle_defs.vh"

module anm_angle_peak_chk (
    input logic                    clk,
    input logic                    rst_n,
    input logic [  `ANG_JOB_W-1:0] job_cfg,
    input logic                    job_clear,
    input logic                    unwind,
    input logic                    peak_idle,
    input logic                    pd_valid,
    input logic                    pd_ready,
    input logic [`ANG_COUNT_W-1:0] pd_index,
    input logic [`ANG_LMASK_W-1:0] pd_looks,
    input logic [            31:0] pd_cword0,
    input logic [            31:0] pd_cword1,
    input logic                    fo_valid,
    input logic                    fo_ready,
    input logic [   `ANG_AZ_W-1:0] fo_az0,
    input logic [   `ANG_EL_W-1:0] fo_el0,
    input logic [   `ANG_AZ_W-1:0] fo_az1,
    input logic [   `ANG_EL_W-1:0] fo_el1,
    input logic [  `ANG_FFT_W-1:0] fo_re0,
    input logic [  `ANG_FFT_W-1:0] fo_im0,
    input logic [  `ANG_FFT_W-1:0] fo_re1,
    input logic [  `ANG_FFT_W-1:0] fo_im1,
    input logic                    fo_last,
    input logic                    fo_look_last,
    input logic                    gw_req_valid,
    input logic                    gw_req_ready,
    input logic [ `ANM_ADDR_W-1:0] gw_req_addr,
    input logic [`ANM_BEATS_W-1:0] gw_req_beats,
    input logic                    gw_data_valid,
    input logic                    gw_data_ready,
    input logic [ `ANM_DATA_W-1:0] gw_data,
    input logic                    result_push,
    input logic                    result_room
);

  // Inputs may be withdrawn while unwinding; the unit's own offers never are
  anm_handshake_chk #(
      .WIDTH(`ANG_COUNT_W + `ANG_LMASK_W + 64)
  ) u_pd_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (pd_valid),
      .ready  (pd_ready),
      .payload({pd_index, pd_looks, pd_cword0, pd_cword1})
  );

  localparam int FoW = 4 * `ANG_FFT_W + 2 * `ANG_AZ_W + 2 * `ANG_EL_W + 2;
  logic [FoW-1:0] fo_payload;
  assign fo_payload = {
    fo_re0, fo_im0, fo_re1, fo_im1, fo_az0, fo_el0, fo_az1, fo_el1, fo_last, fo_look_last
  };

  anm_handshake_chk #(
      .WIDTH(FoW)
  ) u_fo_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (fo_valid),
      .ready  (fo_ready),
      .payload(fo_payload)
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_req_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (gw_req_valid),
      .ready  (gw_req_ready),
      .payload({gw_req_addr, gw_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_data_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (gw_data_valid),
      .ready  (gw_data_ready),
      .payload(gw_data)
  );

  wire pd_take = pd_valid && pd_ready && !unwind && !job_clear;
  wire fo_take = fo_valid && fo_ready && !unwind && !job_clear;
  wire req_take = gw_req_valid && gw_req_ready;
  wire data_take = gw_data_valid && gw_data_ready;

  a_inputs_open_in_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |-> pd_ready && fo_ready)
  else $error("angle peak refused an input while unwinding");

  a_one_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) gw_req_valid |-> gw_req_beats == 1)
  else $error("angle record request of %0d beats", gw_req_beats);

  a_result_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) result_push |-> result_room)
  else $error("angle peak result queue overflow");

  // Each request is followed by its beat before the next request
  logic beat_owed;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) beat_owed <= 1'b0;
    else if (req_take) beat_owed <= 1'b1;
    else if (data_take) beat_owed <= 1'b0;
  end

  a_beat_after_request :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      gw_data_valid |-> beat_owed)
  else $error("angle record beat offered before its request");

  a_request_after_beat :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      gw_req_valid |-> !beat_owed)
  else $error("angle record request before the previous beat");

  // Descriptors come in index order from 0, and every one of them gets one
  // record, written at ABASE + 32*j in the same order
  typedef struct packed {
    logic [`ANG_COUNT_W-1:0] index;
    logic [`ANG_LMASK_W-1:0] looks;
    logic [31:0] cword0;
    logic [31:0] cword1;
  } desc_t;

  desc_t pending_q[$];
  desc_t head;
  logic unwound;
  logic [`ANG_COUNT_W:0] next_index;
  logic [`ANG_COUNT_W:0] fo_records;
  logic [`ANG_COUNT_W:0] full_written;
  logic [`ANM_ADDR_W-1:0] base;

  assign base = job_cfg[`ANG_JOB_ABASE];
  always_comb head = (pending_q.size() != 0) ? pending_q[0] : '0;

  // The unwound flag clears one cycle after the counters, because disable iff
  // reads its condition as it stands after the clock edge, while the
  // properties read the counters as they stood before it
  logic clear_seen;
  always_ff @(posedge clk) clear_seen <= rst_n && job_clear;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_seen) unwound <= 1'b0;
    else if (unwind) unwound <= 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      pending_q.delete();
      next_index   <= '0;
      fo_records   <= '0;
      full_written <= '0;
    end else begin
      if (pd_take) begin
        pending_q.push_back('{pd_index, pd_looks, pd_cword0, pd_cword1});
        next_index <= next_index + 1'b1;
      end
      if (fo_take && fo_last && fo_look_last) fo_records <= fo_records + 1'b1;
      if (data_take && pending_q.size() != 0) begin
        if (head.looks != '0) full_written <= full_written + 1'b1;
        void'(pending_q.pop_front());
      end
    end
  end

  a_pd_in_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind || unwound)
      pd_take |-> {1'b0, pd_index} == next_index)
  else $error("record descriptor %0d out of order, %0d expected", pd_index, next_index);

  a_request_has_descriptor :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      req_take |-> pending_q.size() != 0)
  else $error("angle record request without a descriptor");

  a_request_address :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      req_take && pending_q.size() != 0 |->
          gw_req_addr == base + {{(`ANM_ADDR_W - `ANG_COUNT_W - 5) {1'b0}}, head.index, 5'd0})
  else $error("angle record %0d written at %h", head.index, gw_req_addr);

  a_record_fields :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      data_take && pending_q.size() != 0 |->
          gw_data[28:16] == head.index && gw_data[3:0] == head.looks &&
          gw_data[4] == (head.looks == '0) && gw_data[5] == (head.looks != '0) &&
          gw_data[15:7] == '0 && gw_data[31:29] == '0 &&
          gw_data[191:160] == head.cword0 && gw_data[223:192] == head.cword1 &&
          gw_data[255:224] == '0)
  else $error("angle record %0d header or CFAR words differ from its descriptor", head.index);

  a_empty_record :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      data_take && gw_data[4] |-> gw_data[159:32] == '0 && !gw_data[6])
  else $error("empty angle record with peak fields");

  a_second_peak_fields :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      data_take && !gw_data[6] |-> gw_data[159:96] == '0)
  else $error("angle record without VALID2 has peak 2 fields");

  a_peak_unused_bits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      data_take |-> gw_data[39:39] == '0 && gw_data[47:43] == '0 &&
          gw_data[103:103] == '0 && gw_data[111:107] == '0)
  else $error("angle record unused peak bits set");

  // A non-empty record is written after its last look, an empty one without
  // any transform data and at once in its turn
  a_record_after_data :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwound)
      data_take && pending_q.size() != 0 && head.looks != '0 |-> fo_records > full_written)
  else $error("angle record %0d written before its last look arrived", head.index);

  a_empty_in_turn :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind || unwound)
      pending_q.size() != 0 && head.looks == '0 && !gw_req_valid && !gw_data_valid |->
          ##[1:2] (gw_req_valid || unwind))
  else $error("empty angle record %0d not written in its turn", head.index);

  a_idle_all_written :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind || unwound)
      peak_idle |-> pending_q.size() == 0 && fo_records == full_written)
  else
    $error("angle peak idle with %0d records unwritten or transform data unused", pending_q.size());

  // Transform order: azimuth-major, two consecutive bins a transfer
  logic [`ANG_BIN_W-1:0] bin_next;
  logic [`ANG_BIN_W:0] bin0;
  logic [`ANG_BIN_W:0] bin1;
  logic [2:0] ne_log2;

  assign ne_log2 = job_cfg[`ANG_JOB_NE_LOG2];
  assign bin0 = {1'b0, bin_next};
  assign bin1 = {1'b0, bin_next} + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) bin_next <= '0;
    else if (fo_take) bin_next <= fo_last ? '0 : bin_next + `ANG_BIN_W'(2);
  end

  a_fo_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind || unwound)
      fo_valid |-> fo_az0 == `ANG_AZ_W'(bin0 >> ne_log2) &&
          fo_el0 == `ANG_EL_W'(bin0 & ((11'd1 << ne_log2) - 1'b1)) &&
          fo_az1 == `ANG_AZ_W'(bin1 >> ne_log2) &&
          fo_el1 == `ANG_EL_W'(bin1 & ((11'd1 << ne_log2) - 1'b1)))
  else $error("transform bins out of order");

  // Bounded unwind: idle by the third cycle while the write master takes the
  // request and the beat at once
  a_unwind_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (unwind && gw_req_ready && gw_data_ready) [* 3] |-> peak_idle)
  else $error("angle peak not idle by the third cycle of unwind");

  c_empty_record :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) data_take && gw_data[4]);

  c_second_peak :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) data_take && gw_data[6]);

  c_search_waits :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) fo_valid && !fo_ready);

endmodule

bind anm_angle_peak anm_angle_peak_chk u_anm_angle_peak_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_cfg      (job_cfg),
    .job_clear    (job_clear),
    .unwind       (unwind),
    .peak_idle    (peak_idle),
    .pd_valid     (pd_valid),
    .pd_ready     (pd_ready),
    .pd_index     (pd_index),
    .pd_looks     (pd_looks),
    .pd_cword0    (pd_cword0),
    .pd_cword1    (pd_cword1),
    .fo_valid     (fo_valid),
    .fo_ready     (fo_ready),
    .fo_az0       (fo_az0),
    .fo_el0       (fo_el0),
    .fo_az1       (fo_az1),
    .fo_el1       (fo_el1),
    .fo_re0       (fo_re0),
    .fo_im0       (fo_im0),
    .fo_re1       (fo_re1),
    .fo_im1       (fo_im1),
    .fo_last      (fo_last),
    .fo_look_last (fo_look_last),
    .gw_req_valid (gw_req_valid),
    .gw_req_ready (gw_req_ready),
    .gw_req_addr  (gw_req_addr),
    .gw_req_beats (gw_req_beats),
    .gw_data_valid(gw_data_valid),
    .gw_data_ready(gw_data_ready),
    .gw_data      (gw_data),
    .result_push  (finish_valid),
    .result_room  (result_room)
);
