// Interference detector checks

`include "anm_defs.vh"

module anm_intf_chk #(
    parameter int MAX_RANGE = `ANM_MAX_RANGE
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             job_clear,
    input logic                             unwind,
    input logic                             mw_fire,
    input logic [          `ANM_LOOK_W-1:0] mw_look,
    input logic                             mw_row_end,
    input logic [         `ANM_RANGE_W-1:0] bl_col,
    input logic [       `ANM_MAX_LOOKS-1:0] bl_flags,
    input logic                             iw_req_valid,
    input logic                             iw_req_ready,
    input logic [          `ANM_ADDR_W-1:0] iw_req_addr,
    input logic [         `ANM_BEATS_W-1:0] iw_req_beats,
    input logic                             iw_data_valid,
    input logic                             iw_data_ready,
    input logic [          `ANM_DATA_W-1:0] iw_data,
    input logic                             iw_ack,
    input logic                             intf_done,
    input logic                             intf_idle,
    input logic [        `ANM_NBLANK_W-1:0] blank_count,
    // Internal state
    input logic [       `ANM_IF_MODE_W-1:0] mode,
    input logic [         `ANM_NLOOK_W-1:0] looks,
    input logic [         `ANM_RANGE_W-1:0] range,
    input logic [          `ANM_ADDR_W-1:0] mask_base,
    input logic                             stopped,
    input logic                             take_word,
    input logic                             inq_in_ready,
    input logic [          `ANM_LOOK_W-1:0] in_look,
    input logic [         `ANM_RANGE_W-1:0] in_col,
    input logic                             pass_done,
    input logic [          4*MAX_RANGE-1:0] flags,
    // First registers of the floor and the column sums
    input logic [      8*`ANM_IF_SUM_W+7:0] floors,
    input logic [`ANM_WORD_W+`ANM_LOOK_W:0] rmw_operands
);

  wire active = (mode != `ANM_IF_OFF);

  // Requests are withdrawn when unwinding starts, beats of taken requests
  // still go out
  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_iw_req_chk (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (iw_req_valid),
      .ready  (iw_req_ready),
      .payload({iw_req_addr, iw_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_iw_data_chk (
      .clk    (clk),
      .rst_n  (rst_n && !job_clear),
      .valid  (iw_data_valid),
      .ready  (iw_data_ready),
      .payload(iw_data)
  );

  // Word order
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take_word |-> inq_in_ready)
  else $error("interference word queue overflow");

  a_word_look :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) take_word |-> mw_look == in_look)
  else $error("map word of look %0d, expected look %0d", mw_look, in_look);

  a_word_row_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_word |-> mw_row_end == (in_col + 1'b1 == range))
  else $error("map word row end out of step with the column count");

  a_no_word_after_pass :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind)
      mw_fire && active && !stopped |-> !pass_done)
  else $error("map word after the last row of pass 1");

  // Done, flags and count
  a_done_off :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !active |-> !intf_done)
  else $error("interference tests done in an Off job");

  a_done_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      intf_done && !job_clear |=> intf_done)
  else $error("interference done dropped before the clear");

  a_flags_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      intf_done && !job_clear |=> $stable(flags))
  else $error("flags changed after the tests completed");

  a_blank_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      intf_done |-> int'(blank_count) == $countones(
      flags
  ))
  else $error("blank count %0d, flags hold %0d", blank_count, $countones(flags));

  logic [`ANM_MAX_LOOKS-1:0] look_used;
  always_comb begin
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) look_used[l] = (l < int'(looks));
  end

  a_lookup_unused_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) |-> (bl_flags & ~$past(
      look_used
  )) == '0)
  else $error("flag of an unused look");

  a_lookup_off :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) && !$past(
      active
  ) |-> bl_flags == '0)
  else $error("flag lookup in an Off job");

  a_lookup_outside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) && $past(
      bl_col >= range
  ) |-> bl_flags == '0)
  else $error("flag of a column outside the map");

  // Mask writes
  a_no_mask_off :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      iw_req_valid |-> active && intf_done)
  else $error("mask request outside a tested blanking job");

  a_mask_shape :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) iw_req_valid |->
      iw_req_beats == `ANM_BEATS_W'(`ANM_IF_MASK_BEATS) &&
      iw_req_addr - mask_base < `ANM_ADDR_W'(64 * int'(looks)) &&
      iw_req_addr[5:0] == mask_base[5:0])
  else $error("mask request shape or address");

  a_no_request_in_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |-> !iw_req_valid)
  else $error("mask request while unwinding");

  // Beats never run ahead of their requests, and acks never ahead of either
  int requests;
  int beats_sent;
  int acks;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      requests   <= 0;
      beats_sent <= 0;
      acks       <= 0;
    end else begin
      requests   <= requests + int'(iw_req_valid && iw_req_ready);
      beats_sent <= beats_sent + int'(iw_data_valid && iw_data_ready);
      acks       <= acks + int'(iw_ack);
    end
  end

  a_data_after_request :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      iw_data_valid |-> beats_sent < `ANM_IF_MASK_BEATS * requests)
  else $error("mask beat offered before its request was taken");

  a_acks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear) acks <= requests)
  else $error("mask ack without a request");

  a_idle_acked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear || unwind || stopped)
      intf_idle |-> acks == requests && beats_sent == `ANM_IF_MASK_BEATS * requests)
  else $error("idle with mask writes outstanding");

  // Held paths. Only Absolute jobs compute Nf*D, and a job without blanking
  // never starts a read-modify-write of the column sums. The values and
  // settings of the cycle before are kept here, none of them from a reset
  // cycle.
  logic [      8*`ANM_IF_SUM_W+7:0] floors_before_reg;
  logic [`ANM_WORD_W+`ANM_LOOK_W:0] rmw_before_reg;
  logic                             not_absolute_before_reg;
  logic                             off_before_reg;

  always_ff @(posedge clk) begin
    floors_before_reg       <= floors;
    rmw_before_reg          <= rmw_operands;
    not_absolute_before_reg <= rst_n && mode != `ANM_IF_ABSOLUTE && !job_clear;
    off_before_reg          <= rst_n && !active;
  end

  a_floor_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      not_absolute_before_reg |-> floors === floors_before_reg)
  else $error("intf: floor moved in a job that is not Absolute");

  a_sum_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      off_before_reg |-> rmw_operands === rmw_before_reg)
  else $error("intf: column sum operands moved in a job without blanking");

  // Cover points
  c_absolute_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      intf_done && mode == `ANM_IF_ABSOLUTE);
  c_cross_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) intf_done && mode == `ANM_IF_CROSS);
  c_off_words :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) mw_fire && mode == `ANM_IF_OFF);
  c_every_column :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      intf_done && int'(blank_count) == int'(looks) * int'(range));
  c_no_column :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) intf_done && blank_count == '0);
  c_mask_unwind :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind && acks < requests);
  c_queue_burst :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      take_word ##1 take_word ##1 take_word);

endmodule

bind anm_intf anm_intf_chk #(
    .MAX_RANGE(MAX_RANGE)
) u_intf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_clear(job_clear),
    .unwind(unwind),
    .mw_fire(mw_fire),
    .mw_look(mw_look),
    .mw_row_end(mw_row_end),
    .bl_col(bl_col),
    .bl_flags(bl_flags),
    .iw_req_valid(iw_req_valid),
    .iw_req_ready(iw_req_ready),
    .iw_req_addr(iw_req_addr),
    .iw_req_beats(iw_req_beats),
    .iw_data_valid(iw_data_valid),
    .iw_data_ready(iw_data_ready),
    .iw_data(iw_data),
    .iw_ack(iw_ack),
    .intf_done(intf_done),
    .intf_idle(intf_idle),
    .blank_count(blank_count),
    .mode(mode_reg),
    .looks(looks_reg),
    .range(range_reg),
    .mask_base(mask_base),
    .stopped(stopped_reg),
    .take_word(take_word),
    .inq_in_ready(inq_in_ready),
    .in_look(in_look_reg),
    .in_col(in_col_reg),
    .pass_done(pass_done_reg),
    .flags({flags_reg[3], flags_reg[2], flags_reg[1], flags_reg[0]}),
    .floors({
      floor_reg[3],
      floor_reg[2],
      floor_reg[1],
      floor_reg[0],
      floor_step_reg[3],
      floor_step_reg[2],
      floor_step_reg[1],
      floor_step_reg[0]
    }),
    .rmw_operands({rmw_first_reg, rmw_look_reg, rmw_clip_reg})
);

/* verilator lint_off DECLFILENAME */
// Column tests: the sums load only with a column and looks beyond L take a
// zero Z, so the multipliers see no change between columns or beyond L
module anm_intf_test_chk (
    input logic                                        clk,
    input logic                                        rst_n,
    input logic                                        col_valid,
    input logic [                  `ANM_MAX_LOOKS-1:0] look_used,
    input logic [(`ANM_MAX_LOOKS+2)*`ANM_IF_SUM_W-1:0] sums,
    input logic [`ANM_MAX_LOOKS*(`ANM_IF_SUM_W+1)-1:0] z
);

  localparam int ZW = `ANM_IF_SUM_W + 1;

  logic [(`ANM_MAX_LOOKS+2)*`ANM_IF_SUM_W-1:0] sums_before_reg;
  logic no_column_before_reg;

  always_ff @(posedge clk) begin
    sums_before_reg      <= sums;
    no_column_before_reg <= rst_n && !col_valid;
  end

  a_column_hold :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      no_column_before_reg |-> sums === sums_before_reg)
  else $error("intf: column test sums moved without a column");

  for (genvar g = 0; g < `ANM_MAX_LOOKS; g++) begin : g_look_hold
    a_look_hold :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        !look_used[g] |=> z[g*ZW+:ZW] == '0)
    else $error("intf: column test Z of look %0d moved beyond the job's looks", g);
  end

endmodule

bind anm_intf_test anm_intf_test_chk u_intf_test_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .col_valid(col_valid),
    .look_used(look_used),
    .sums     ({sum_reg[3], sum_reg[2], sum_reg[1], sum_reg[0], high_pair_reg, low_pair_reg}),
    .z        ({z_reg[3], z_reg[2], z_reg[1], z_reg[0]})
);
/* verilator lint_on DECLFILENAME */
