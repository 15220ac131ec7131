// Gather checks

`include "anm_defs.vh"

module anm_gather_chk (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         job_clear,
    input logic                                         unwind,
    input logic                                         pk_valid,
    input logic [                   `ANM_DOPPLER_W-1:0] pk_row,
    input logic [                     `ANM_RANGE_W-1:0] pk_col,
    input logic [                   `ANM_MAX_LOOKS-1:0] pk_blank,
    input logic [                  `ANM_ST_STATE_W-1:0] pk_state,
    input logic [                      `ANM_FOLD_W-1:0] pk_fold,
    input logic [                      `ANM_NACC_W-1:0] pk_nacc,
    input logic [                   `ANM_MAX_LOOKS-2:0] pk_matched,
    input logic [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] pk_match_d,
    input logic [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] pk_match_step,
    input logic                                         stagger,
    input logic [                     `ANM_NLOOK_W-1:0] looks,
    input logic                                         take_record,
    input logic [                      `ANM_DATA_W-1:0] record,
    input logic                                         rd_cmd_valid,
    input logic                                         rd_cmd_ready,
    input logic [                      `ANM_ADDR_W-1:0] rd_cmd_addr,
    input logic [                     `ANM_BEATS_W-1:0] rd_cmd_beats,
    input logic                                         snap_valid,
    input logic                                         snap_ready,
    input logic [                      `ANM_DATA_W-1:0] snap_data,
    input logic                                         snap_last,
    input logic                                         wr_req_valid,
    input logic                                         wr_req_ready,
    input logic [                      `ANM_ADDR_W-1:0] wr_req_addr,
    input logic [                     `ANM_BEATS_W-1:0] wr_req_beats,
    input logic                                         wr_data_valid,
    input logic                                         wr_data_ready,
    input logic [                      `ANM_DATA_W-1:0] wr_data,
    input logic                                         detq_in_valid,
    input logic                                         detq_in_ready,
    input logic                                         take_beat,
    input logic                                         last_beat,
    input logic [                    `ANM_RECCNT_W-1:0] kept_count,
    input logic [                    `ANM_RECCNT_W-1:0] cap,
    input logic [                    `ANM_RECCNT_W-1:0] record_count,
    input logic                                         overflow,
    input logic [                   `ANM_MAX_LOOKS-2:0] iss_matched,
    input logic [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] iss_match_d,
    input logic [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] iss_match_step
);

  // Requests are withdrawn when unwinding starts, and the reader stops
  // delivering, so those two rules hold only outside unwinding
  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_rd_cmd_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (rd_cmd_valid),
      .ready  (rd_cmd_ready),
      .payload({rd_cmd_addr, rd_cmd_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + 1)
  ) u_snap_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (snap_valid),
      .ready  (snap_ready),
      .payload({snap_data, snap_last})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_wr_req_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (wr_req_valid),
      .ready  (wr_req_ready),
      .payload({wr_req_addr, wr_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_wr_data_chk (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (wr_data_valid),
      .ready  (wr_data_ready),
      .payload(wr_data)
  );

  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) detq_in_valid |-> detq_in_ready)
  else $error("gather detection queue overflow");

  a_kept_within_cap :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) kept_count <= cap)
  else $error("gather kept more detections than the cap");

  a_record_within_cap :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) record_count <= cap)
  else $error("gather record count above the cap");

  a_record_count_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_clear |=> (record_count == $past(
      record_count
  )) || (record_count == $past(
      record_count
  ) + 1'b1))
  else $error("gather record count moved by more than one");

  a_overflow_cause :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !overflow && !job_clear |=> !overflow || $past(
      pk_valid && !unwind && kept_count == cap
  ))
  else $error("gather overflow without a detection at the cap");

  a_no_request_in_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind |-> !rd_cmd_valid && !wr_req_valid)
  else $error("gather request while unwinding");

  a_snap_last :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_beat && !unwind |-> snap_last == last_beat)
  else $error("gather snapshot run length is not 24 beats");

  // Records leave in detection order with the position and blanked looks
  // of their detection, the looks at or above L cleared
  typedef struct packed {
    logic [`ANM_DOPPLER_W-1:0] row;
    logic [`ANM_RANGE_W-1:0] col;
    logic [`ANM_MAX_LOOKS-1:0] blank;
    logic [`ANM_ST_STATE_W-1:0] state;
    logic [`ANM_FOLD_W-1:0] fold;
    logic [`ANM_NACC_W-1:0] nacc;
    logic [`ANM_MAX_LOOKS-2:0] matched;
    logic [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] match_d;
    logic [(`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] match_step;
  } detection_t;

  detection_t kept_q[$];
  detection_t head;
  logic unwound_reg;
  logic [`ANM_MAX_LOOKS-1:0] look_set;

  assign look_set = `ANM_MAX_LOOKS'((5'd1 << looks) - 5'd1);
  always_comb head = (kept_q.size() != 0) ? kept_q[0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      kept_q.delete();
      unwound_reg <= 1'b0;
    end else begin
      if (unwind) unwound_reg <= 1'b1;
      if (detq_in_valid && detq_in_ready) begin
        kept_q.push_back('{pk_row, pk_col, pk_blank, pk_state, pk_fold, pk_nacc, pk_matched,
                         pk_match_d, pk_match_step});
      end
      if (take_record && kept_q.size() != 0) void'(kept_q.pop_front());
    end
  end

  a_record_known :
  assert property (@(posedge clk)
      disable iff (!$sampled(rst_n) || job_clear || unwind || unwound_reg)
      take_record |-> kept_q.size() != 0)
  else $error("gather record without a kept detection");

  a_record_blank :
  assert property (@(posedge clk)
      disable iff (!$sampled(rst_n) || job_clear || unwind || unwound_reg)
      take_record && kept_q.size() != 0 |->
          record[`ANM_REC_BLANK] == (head.blank & look_set) &&
          record[`ANM_REC_RANGE] == head.col && record[`ANM_REC_DOPPLER] == head.row)
  else
    $error(
        "gather record BLANK %b at (%0d, %0d), expected %b at (%0d, %0d)",
        record[`ANM_REC_BLANK],
        record[`ANM_REC_DOPPLER],
        record[`ANM_REC_RANGE],
        head.blank & look_set,
        head.row,
        head.col
    );

  // Stagger records carry the resolve fields of their entry, one look taking
  // part, and the matched cell of each matched look in word 3
  logic [`ANM_WORD_W-1:0] match_word;

  always_comb begin
    match_word = '0;
    for (int l = 0; l < `ANM_MAX_LOOKS - 1; l++) begin
      if (head.matched[l]) begin
        match_word[l*`ANM_REC_MATCH_W+:`ANM_MATCH_D_W] = head.match_d[l*`ANM_MATCH_D_W+:`ANM_MATCH_D_W];
        match_word[l*`ANM_REC_MATCH_W+`ANM_MATCH_D_W+:`ANM_STEP_W] =
            head.match_step[l*`ANM_STEP_W+:`ANM_STEP_W];
      end
    end
  end

  a_record_stagger :
  assert property (@(posedge clk)
      disable iff (!$sampled(rst_n) || job_clear || unwind || unwound_reg)
      take_record && kept_q.size() != 0 && stagger |->
          record[`ANM_REC_NACC] == head.nacc && record[`ANM_REC_MATCHED] == head.matched &&
          record[`ANM_REC_STATE] == head.state && record[`ANM_REC_FOLD] == head.fold &&
          record[`ANM_REC_NPART] == `ANM_NLOOK_W'(1) && record[`ANM_REC_MATCH] == match_word)
  else $error("gather stagger record fields differ from the resolved entry");

  a_record_normal :
  assert property (@(posedge clk)
      disable iff (!$sampled(rst_n) || job_clear || unwind || unwound_reg)
      take_record && !stagger |-> record[`ANM_REC_NACC] == '0 && record[`ANM_REC_MATCHED] == '0 &&
          record[`ANM_REC_STATE] == '0)
  else $error("gather stagger fields set outside stagger mode");

  // The matched cells of the issuer stay put outside stagger jobs
  logic [`ANM_MAX_LOOKS-2:0] matched_before_reg;
  logic [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] match_d_before_reg;
  logic [(`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] match_step_before_reg;
  logic normal_before_reg;

  always_ff @(posedge clk) begin
    matched_before_reg    <= iss_matched;
    match_d_before_reg    <= iss_match_d;
    match_step_before_reg <= iss_match_step;
    normal_before_reg     <= rst_n && !stagger;
  end

  a_match_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      normal_before_reg |-> {iss_matched, iss_match_d, iss_match_step} ===
      {matched_before_reg, match_d_before_reg, match_step_before_reg})
  else $error("gather: matched cell fields changed outside stagger mode");

  c_record_stagger :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_record && stagger && head.matched != '0);

  c_record_blank :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_record && record[`ANM_REC_BLANK] != '0);

  // Write beats never run ahead of the requests that carry them
  localparam int BeatCountW = 24;
  logic [BeatCountW-1:0] beats_requested;
  logic [BeatCountW-1:0] beats_sent;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      beats_requested <= '0;
      beats_sent      <= '0;
    end else begin
      if (wr_req_valid && wr_req_ready) begin
        beats_requested <= beats_requested + BeatCountW'(wr_req_beats);
      end
      if (wr_data_valid && wr_data_ready) begin
        beats_sent <= beats_sent + 1'b1;
      end
    end
  end

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      wr_data_valid |-> beats_sent < beats_requested)
  else $error("write beat offered before its request was taken");

endmodule

bind anm_gather anm_gather_chk u_anm_gather_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_clear     (job_clear),
    .unwind        (unwind),
    .pk_valid      (pk_valid),
    .pk_row        (pk_row),
    .pk_col        (pk_col),
    .pk_blank      (pk_blank),
    .pk_state      (pk_state),
    .pk_fold       (pk_fold),
    .pk_nacc       (pk_nacc),
    .pk_matched    (pk_matched),
    .pk_match_d    (pk_match_d),
    .pk_match_step (pk_match_step),
    .stagger       (stagger_reg),
    .looks         (looks_reg),
    .take_record   (take_record),
    .record        (record),
    .rd_cmd_valid  (rd_cmd_valid),
    .rd_cmd_ready  (rd_cmd_ready),
    .rd_cmd_addr   (rd_cmd_addr),
    .rd_cmd_beats  (rd_cmd_beats),
    .snap_valid    (snap_valid),
    .snap_ready    (snap_ready),
    .snap_data     (snap_data),
    .snap_last     (snap_last),
    .wr_req_valid  (wr_req_valid),
    .wr_req_ready  (wr_req_ready),
    .wr_req_addr   (wr_req_addr),
    .wr_req_beats  (wr_req_beats),
    .wr_data_valid (wr_data_valid),
    .wr_data_ready (wr_data_ready),
    .wr_data       (wr_data),
    .detq_in_valid (detq_in_valid),
    .detq_in_ready (detq_in_ready),
    .take_beat     (take_beat),
    .last_beat     (dm_beat_reg == LAST_BEAT),
    .kept_count    (kept_count_reg),
    .cap           (cap_reg),
    .record_count  (record_count),
    .overflow      (overflow),
    .iss_matched   (matched_reg),
    .iss_match_d   (match_d_reg),
    .iss_match_step(match_step_reg)
);
