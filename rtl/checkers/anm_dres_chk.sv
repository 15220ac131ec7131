// Resolve unit checks

`include "anm_defs.vh"

module anm_dres_chk #(
    parameter MAX_CAP = `ANM_MAX_CAP,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER,
    localparam int LOOKS = `ANM_ST_LOOKS,
    localparam int PROD_W = $clog2(MAX_DOPPLER) + `ANM_RHO_W,
    localparam int POS_W = $clog2(MAX_DOPPLER) + `ANM_ST_FRAC_W
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      job_clear,
    input logic                                      unwind,
    input logic                                      smode,
    input logic [                  `ANM_NLOOK_W-1:0] looks,
    input logic [                  `ANM_FOLDS_W-1:0] folds,
    input logic [                 `ANM_RECCNT_W-1:0] cap,
    input logic                                      st_check_done,
    input logic                                      st_alias,
    input logic                                      pk_valid,
    input logic                                      pk_frame_end,
    input logic [                `ANM_DOPPLER_W-1:0] pk_row,
    input logic [                  `ANM_RANGE_W-1:0] pk_col,
    input logic [                `ANM_MAX_LOOKS-1:0] pk_det,
    input logic                                      scanning,
    input logic                                      det_room,
    input logic                                      issue,
    input logic                                      start,
    input logic                                      entry_wait,
    input logic                                      entry_arrive,
    input logic                                      fetch_load,
    input logic                                      fetch_busy,
    input logic [                               1:0] front,
    input logic                                      entryq_push,
    input logic                                      entryq_in_ready,
    input logic                                      entryq_pop,
    input logic                                      entryq_out_valid,
    input logic [                 `ANM_RECCNT_W-1:0] list_count,
    input logic                                      dr_valid,
    input logic                                      dr_frame_end,
    input logic [                `ANM_DOPPLER_W-1:0] dr_row,
    input logic [                  `ANM_RANGE_W-1:0] dr_col,
    input logic [                `ANM_MAX_LOOKS-1:0] dr_blank,
    input logic [               `ANM_ST_STATE_W-1:0] dr_state,
    input logic [                   `ANM_FOLD_W-1:0] dr_fold,
    input logic [                `ANM_MAX_LOOKS-2:0] dr_matched,
    input logic [(`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] dr_match_step,
    input logic                                      list_overflow,
    input logic                                      table_overflow,
    input logic                                      idle,
    input logic [                         LOOKS-1:0] look_on,
    input logic [                        PROD_W-1:0] look_prod       [LOOKS],
    input logic [                         POS_W-1:0] look_predict    [LOOKS]
);

  localparam int CHECK_CYCLES = `ANM_ST_CHECK_CYCLES;
  localparam int ROOM_WINDOW = 60;

  // Cycles since job_clear, from the first one on
  logic job_known_reg;
  int unsigned since_clear_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known_reg   <= 1'b0;
      since_clear_reg <= 0;
    end else if (job_clear) begin
      job_known_reg   <= 1'b1;
      since_clear_reg <= 1;
    end else if (since_clear_reg < CHECK_CYCLES) begin
      since_clear_reg <= since_clear_reg + 1;
    end
  end

  a_check_done_time :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_known_reg && !job_clear |-> st_check_done == (since_clear_reg >= CHECK_CYCLES))
  else $error("fold check verdict not exactly 16 cycles after job_clear");

  a_alias_stagger_only :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) st_alias |-> smode)
  else $error("alias verdict outside stagger mode");

  // Look-0 detections in scan order, kept up to the cap
  logic [`ANM_DOPPLER_W+`ANM_RANGE_W-1:0] listed_reg[MAX_CAP];
  int unsigned det0_reg;
  int unsigned records_reg;
  int unsigned frame_ends_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      det0_reg       <= 0;
      records_reg    <= 0;
      frame_ends_reg <= 0;
    end else begin
      if (pk_valid && scanning && pk_det[0]) begin
        if (det0_reg < cap && det0_reg < MAX_CAP) listed_reg[det0_reg] <= {pk_row, pk_col};
        det0_reg <= det0_reg + 1;
      end
      if (dr_valid) records_reg <= records_reg + 1;
      if (dr_frame_end) frame_ends_reg <= frame_ends_reg + 1;
    end
  end

  a_record_in_list_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid |-> (records_reg < MAX_CAP) && ({dr_row, dr_col} == listed_reg[records_reg]))
  else $error("resolve record out of list order");

  a_records_cover_list :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_frame_end |-> (records_reg == 32'(list_count)) &&
      (32'(list_count) == ((det0_reg < cap) ? det0_reg : 32'(cap))))
  else $error("resolve pass ended with records missing or repeated");

  a_list_overflow_cause :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_frame_end |-> list_overflow == (det0_reg > cap))
  else $error("list overflow flag does not match the look-0 detections");

  a_one_frame_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_frame_end |-> frame_ends_reg == 0)
  else $error("second resolve frame end in one job");

  a_records_stagger_only :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (dr_valid || dr_frame_end) |-> smode && !unwind)
  else $error("resolve output outside a running stagger job");

  a_no_record_after_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid |-> frame_ends_reg == 0)
  else $error("resolve record after the frame end");

  // A record leaves within the window after gather last had room
  int unsigned since_room_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || det_room) begin
      since_room_reg <= 0;
    end else if (since_room_reg <= ROOM_WINDOW) begin
      since_room_reg <= since_room_reg + 1;
    end
  end

  a_issue_with_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) issue |-> det_room)
  else $error("resolve entry started without room in gather");

  a_start_with_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |-> det_room)
  else $error("resolve hypotheses started without room in gather");

  // At most two entries between the list read and the start, so the entry
  // waiting for the fetch is never overwritten
  a_front_limit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) front <= 2)
  else $error("more than two resolve entries ahead of the hypotheses");

  a_wait_not_overwritten :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      entry_arrive && entry_wait |-> fetch_load)
  else $error("resolve entry waiting for the fetch overwritten");

  a_start_fetched :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) start |-> fetch_busy)
  else $error("resolve hypotheses started without a fetched entry");

  a_record_near_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid |-> since_room_reg < ROOM_WINDOW)
  else $error("resolve record more than 60 cycles after gather had room");

  a_entryq_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) entryq_push |-> entryq_in_ready)
  else $error("resolve entry queue overflow");

  a_entryq_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) entryq_pop |-> entryq_out_valid)
  else $error("resolve result without its list entry");

  // Resolve pass bound, counting only cycles in which gather has room
  logic pass_on_reg;
  int unsigned pass_cycles_reg;
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      pass_on_reg     <= 1'b0;
      pass_cycles_reg <= 0;
    end else if (pk_frame_end && smode && !pass_on_reg) begin
      pass_on_reg     <= 1'b1;
      pass_cycles_reg <= 0;
    end else if (dr_frame_end) begin
      pass_on_reg <= 1'b0;
    end else if (pass_on_reg && det_room) begin
      pass_cycles_reg <= pass_cycles_reg + 1;
    end
  end

  a_pass_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      pass_on_reg |-> pass_cycles_reg <= list_count * (2 * folds + 32) + 32)
  else $error("resolve pass longer than N0*(2M+32)+32 cycles");

  // Idle and unwinding
  a_idle_outside_stagger :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !smode && !job_clear |-> idle)
  else $error("resolve unit busy outside stagger mode");

  a_idle_after_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |=> idle)
  else $error("resolve unit not idle after unwinding started");

  a_idle_no_record :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) idle |-> !dr_valid)
  else $error("resolve record while idle");

  a_busy_until_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      pass_on_reg && !dr_frame_end |-> !idle)
  else $error("resolve unit idle before its frame end");

  // Looks the job does not resolve keep their products and predictions. The
  // previous values and the look flags are kept here, with the reset of the
  // cycle before, so that a product loaded before the reset ended (from the
  // unknown start state) is never compared.
  for (genvar l = 0; l < LOOKS; l++) begin : g_look_held
    wire  [PROD_W-1:0] prod = look_prod[l];
    wire  [ POS_W-1:0] predict = look_predict[l];
    logic [PROD_W-1:0] prod_before_reg;
    logic [ POS_W-1:0] predict_before_reg;
    logic              off_before_reg;

    always_ff @(posedge clk) begin
      prod_before_reg    <= prod;
      predict_before_reg <= predict;
      off_before_reg     <= rst_n && !look_on[l];
    end

    a_unused_prod_held :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        off_before_reg |-> prod === prod_before_reg)
    else $error("dres: product of look %0d changed in a job without it", l + 1);

    a_unused_predict_held :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        off_before_reg |-> predict === predict_before_reg)
    else $error("dres: prediction of look %0d changed in a job without it", l + 1);
  end

  // Covers
  logic [`ANM_MAX_LOOKS-2:0] step_low;
  logic [`ANM_MAX_LOOKS-2:0] step_high;
  logic [`ANM_MAX_LOOKS-2:0] look_out;
  always_comb begin
    for (int l = 0; l < `ANM_MAX_LOOKS - 1; l++) begin
      step_low[l]  = dr_matched[l] && (dr_match_step[2*l+:2] == 2'b11);
      step_high[l] = dr_matched[l] && (dr_match_step[2*l+:2] == 2'b01);
      look_out[l]  = (l + 1 < looks) && dr_blank[l+1];
    end
  end

  c_resolved :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_RESOLVED);
  c_ambiguous :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_AMBIGUOUS);
  c_unresolved :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_UNRESOLVED);
  c_fold_positive :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && $signed(dr_fold) > 0);
  c_fold_negative :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && $signed(dr_fold) < 0);
  c_table_overflow :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !job_clear && $rose(table_overflow));
  c_step_minus :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && (step_low != '0));
  c_step_plus :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && (step_high != '0));
  c_look_blanked :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && (look_out != '0));
  c_list_overflow :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !job_clear && $rose(list_overflow));
  c_alias :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) st_check_done && st_alias);

endmodule

bind anm_dres anm_dres_chk #(
    .MAX_CAP    (MAX_CAP),
    .MAX_DOPPLER(MAX_DOPPLER)
) u_anm_dres_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_clear       (job_clear),
    .unwind          (unwind),
    .smode           (smode_reg),
    .looks           (looks_reg),
    .folds           (folds_reg),
    .cap             (cap_reg),
    .st_check_done   (st_check_done),
    .st_alias        (st_alias),
    .pk_valid        (pk_valid),
    .pk_frame_end    (pk_frame_end),
    .pk_row          (pk_row),
    .pk_col          (pk_col),
    .pk_det          (pk_det),
    .scanning        (scanning),
    .det_room        (det_room),
    .issue           (issue),
    .start           (start),
    .entry_wait      (s5_valid_reg),
    .entry_arrive    (s4_valid_reg),
    .fetch_load      (fetch_load),
    .fetch_busy      (fetch_busy),
    .front           (front_reg),
    .entryq_push     (s1_valid_reg),
    .entryq_in_ready (entryq_in_ready),
    .entryq_pop      (fin_valid),
    .entryq_out_valid(entryq_out_valid),
    .list_count      (list_count),
    .dr_valid        (dr_valid),
    .dr_frame_end    (dr_frame_end),
    .dr_row          (dr_row),
    .dr_col          (dr_col),
    .dr_blank        (dr_blank),
    .dr_state        (dr_state),
    .dr_fold         (dr_fold),
    .dr_matched      (dr_matched),
    .dr_match_step   (dr_match_step),
    .list_overflow   (list_overflow),
    .table_overflow  (table_overflow),
    .idle            (idle),
    .look_on         (look_on_reg),
    .look_prod       (s3_prod_reg),
    .look_predict    (u_match.predict_reg)
);
