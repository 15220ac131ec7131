// Decision checks

`include "anm_defs.vh"

module anm_decide_chk #(
    // Widths of the first registers of each held path, per look
    parameter int CROSS_W   = 88,
    parameter int HALVES_W  = 76,
    parameter int CC_W      = 83,
    parameter int OS_W      = `ANM_OS_LOOK_W,
    parameter int LOOK_IN_W = 122,
    parameter int POOL_W    = 239
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                job_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the look count, fusion, clutter and stagger mode fields are checked
    input logic [              `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                sh_wr_en,
    input logic                                sh_wr_pooled,
    input logic [             `ANM_PIDX_W-1:0] sh_wr_addr,
    input logic                                ws_valid,
    input logic                                ws_fp_valid,
    input logic [         `ANM_LOOK_BUS_W-1:0] ws_lp_prev,
    input logic [         `ANM_LOOK_BUS_W-1:0] ws_lp_cur,
    input logic [         `ANM_LOOK_BUS_W-1:0] ws_lp_next,
    input logic [          `ANM_MAX_LOOKS-1:0] ws_blank,
    input logic [          `ANM_MAX_LOOKS-1:0] cm_look_pass,
    input logic                                cm_pool_pass,
    input logic [          `ANM_MAX_LOOKS-1:0] look_declare,
    input logic                                pool_declare,
    input logic                                dc_valid,
    input logic [          `ANM_MAX_LOOKS-1:0] dc_mask,
    input logic                                dc_fused,
    input logic [            `ANM_NLOOK_W-1:0] dc_snr_l,
    input logic [          `ANM_MAX_LOOKS-1:0] dc_blank,
    input logic                                dc_fp_valid,
    input logic [         `ANM_LOOK_BUS_W-1:0] dc_lp_prev,
    input logic [         `ANM_LOOK_BUS_W-1:0] dc_lp_cur,
    input logic [         `ANM_LOOK_BUS_W-1:0] dc_lp_next,
    input logic [  `ANM_MAX_LOOKS*CROSS_W-1:0] cross_operands,
    input logic [ `ANM_MAX_LOOKS*HALVES_W-1:0] go_so_halves,
    input logic [ `ANM_MAX_LOOKS*HALVES_W-1:0] weighted_halves,
    input logic [     `ANM_MAX_LOOKS*CC_W-1:0] cc_operands,
    input logic [     `ANM_MAX_LOOKS*OS_W-1:0] os_operands,
    input logic [`ANM_MAX_LOOKS*LOOK_IN_W-1:0] look_operands,
    input logic [                  POOL_W-1:0] pool_operands
);

  localparam int LATENCY = 17;
  // The spatial tests are read where the per-look and pooled multiply-compares
  // end, 12 and 15 cycles after ws_valid
  localparam int LOOK_TEST_LAG = LATENCY - 12;
  localparam int POOL_TEST_LAG = LATENCY - 15;
  localparam int CM_LAG = LATENCY - `ANM_CM_PASS_LATENCY;

  int   looks;
  int   fuse_k;
  logic pooled;
  logic cm_detect;
  logic cm_alone;
  logic stagger;

  assign looks = int'(job_cfg[`ANM_JOB_LOOKS]);
  assign fuse_k = int'(job_cfg[`ANM_JOB_FUSE_K]);
  assign pooled = job_cfg[`ANM_JOB_POOLED];
  assign cm_detect = (job_cfg[`ANM_JOB_CM_MODE] == `ANM_CM_DETECT);
  assign cm_alone = (job_cfg[`ANM_JOB_CM_MODE] == `ANM_CM_ALONE);
  assign stagger = job_cfg[`ANM_JOB_ST_MODE];

  logic [`ANM_MAX_LOOKS-1:0] look_set;
  assign look_set = `ANM_MAX_LOOKS'((5'd1 << looks) - 5'd1);

  // Decisions expected from the raw spatial and clutter tests of the cell
  function automatic logic [`ANM_MAX_LOOKS-1:0] expected_mask(
      input logic [`ANM_MAX_LOOKS-1:0] spatial, input logic [`ANM_MAX_LOOKS-1:0] clutter,
      input int look_count, input logic detect, input logic alone);
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      if (l >= look_count) expected_mask[l] = 1'b0;
      else if (alone) expected_mask[l] = clutter[l];
      else if (detect) expected_mask[l] = spatial[l] && clutter[l];
      else expected_mask[l] = spatial[l];
    end
  endfunction

  function automatic logic expected_pool(input logic spatial, input logic clutter,
                                         input logic detect, input logic alone);
    if (alone) expected_pool = clutter;
    else if (detect) expected_pool = spatial && clutter;
    else expected_pool = spatial;
  endfunction

  // Cycles since reset or job_clear, which drop the bundles in flight
  logic [4:0] age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      age_reg <= '0;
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

  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      age_reg == 5'(LATENCY) |-> dc_valid == $past(
      ws_valid, LATENCY
  ))
  else $error("decide: cell not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

  /* verilator lint_off TICKCOUNT */
  a_clutter_mask :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid |-> dc_mask == (expected_mask(
      $past(look_declare, LOOK_TEST_LAG), $past(cm_look_pass, CM_LAG), looks, cm_detect, cm_alone
  ) & ~$past(
      ws_blank, LATENCY
  )))
  else $error("decide: per-look decisions do not follow the clutter map mode");

  a_clutter_pool :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    past_valid && dc_valid && pooled |-> dc_fused == (expected_pool(
      $past(pool_declare, POOL_TEST_LAG), $past(cm_pool_pass, CM_LAG), cm_detect, cm_alone
  ) && (($past(
      ws_blank, LATENCY
  ) & look_set) == '0)))
  else $error("decide: pooled decision does not follow the clutter map mode");

  // Blanking, with the set of the cell taken where it entered
  a_blank_no_declare :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid |-> (dc_mask & $past(
      ws_blank, LATENCY
  )) == '0)
  else $error("decide: a blanked look declared");

  a_blank_pooled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid && pooled && (($past(
      ws_blank, LATENCY
  ) & look_set) != '0) |-> !dc_fused)
  else $error("decide: pooled detection in a column with a blanked look");

  a_blank_out :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid |-> dc_blank == ($past(
      ws_blank, LATENCY
  ) & look_set))
  else $error("decide: dc_blank is not the set of the cell");

  // A look gated in k-of-L: it passed its tests, but the blank cleared it
  c_blank_k_of_l_gated :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid && !pooled && ((expected_mask(
      $past(look_declare, LOOK_TEST_LAG), $past(cm_look_pass, CM_LAG), looks, cm_detect, cm_alone
  ) & $past(
      ws_blank, LATENCY
  )) != '0));

  c_blank_pooled_suppressed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      past_valid && dc_valid && pooled && expected_pool(
      $past(pool_declare, POOL_TEST_LAG), $past(cm_pool_pass, CM_LAG), cm_detect, cm_alone
  ) && (($past(
      ws_blank, LATENCY
  ) & look_set) != '0));
  /* verilator lint_on TICKCOUNT */

  a_blank_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ws_valid |-> (ws_blank & ~look_set) == '0)
  else $error("decide: blanked look beyond L");

  a_mask_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid |-> (dc_mask >> looks) == '0)
  else $error("decide: decision for a look beyond L");

  a_k_of_l :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    dc_valid && !pooled && !stagger |-> dc_fused == ($countones(
      dc_mask
  ) >= fuse_k))
  else $error("decide: k-of-L fusion does not match the mask");

  a_part_k_of_l :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    dc_valid && dc_fused && !pooled && !stagger |-> int'(dc_snr_l) == $countones(
      dc_mask
  ))
  else $error("decide: participating looks are not the declaring looks");

  a_part_pooled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    dc_valid && dc_fused && pooled |-> int'(dc_snr_l) == looks)
  else $error("decide: pooled decision does not count every look");

  // Stagger mode: no fusion, look 0 alone in the SNR sums
  a_stagger_fused :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && stagger |-> dc_fused == dc_mask[0])
  else $error("decide: stagger mode fused bit is not look 0's decision");

  a_stagger_part :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    dc_valid && stagger |-> dc_snr_l == `ANM_NLOOK_W'(dc_mask[0]))
  else $error("decide: stagger mode SNR does not take look 0 alone");

  c_stagger_other_look :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && stagger && !dc_mask[0] &&
    dc_mask[`ANM_MAX_LOOKS-1:1] != '0);

  // Per-look powers keep the fused powers' delay
  /* verilator lint_off TICKCOUNT */
  a_lp_delay :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    age_reg == 5'(LATENCY) && dc_fp_valid |-> $past(
      ws_fp_valid, LATENCY
  ) && dc_lp_prev == $past(
      ws_lp_prev, LATENCY
  ) && dc_lp_cur == $past(
      ws_lp_cur, LATENCY
  ) && dc_lp_next == $past(
      ws_lp_next, LATENCY
  ))
  else $error("decide: per-look powers not at the fused powers' latency");
  /* verilator lint_on TICKCOUNT */

  a_shadow_addr :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sh_wr_en && !sh_wr_pooled |-> sh_wr_addr < 9'(`ANM_TROW_ENTRIES))
  else $error("decide: per-look shadow address out of range");

  a_shadow_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(sh_wr_en && ws_valid))
  else $error("decide: shadow load while cells are in flight");

  // Held datapaths. The job settings are taken at job_clear as the unit takes
  // them, and a register loaded on one edge was enabled by the settings of
  // the cycle before.
  logic [`ANM_EST_W-1:0] held_est_reg;
  logic [`ANM_NLOOK_W-1:0] held_looks_reg;
  logic held_pooled_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_est_reg    <= `ANM_EST_CA;
      held_looks_reg  <= '0;
      held_pooled_reg <= 1'b0;
    end else if (job_clear) begin
      held_est_reg    <= job_cfg[`ANM_JOB_EST];
      held_looks_reg  <= job_cfg[`ANM_JOB_LOOKS];
      held_pooled_reg <= job_cfg[`ANM_JOB_POOLED];
    end
  end

  logic go_so_job;
  logic weighted_job;
  logic cc_job;
  logic os_job;

  assign go_so_job = (held_est_reg == `ANM_EST_GO) || (held_est_reg == `ANM_EST_SO);
  assign weighted_job = (held_est_reg == `ANM_EST_WCA);
  assign cc_job = (held_est_reg == `ANM_EST_CC);
  assign os_job = (held_est_reg == `ANM_EST_OS) || (held_est_reg == `ANM_EST_CMLD) ||
      (held_est_reg == `ANM_EST_OS2D) || (held_est_reg == `ANM_EST_CMLD2D);

  // Values and settings of the cycle before, none of them from a reset cycle,
  // in which a register may load from the unknown start state
  logic [  `ANM_MAX_LOOKS*CROSS_W-1:0] cross_before_reg;
  logic [ `ANM_MAX_LOOKS*HALVES_W-1:0] go_so_before_reg;
  logic [ `ANM_MAX_LOOKS*HALVES_W-1:0] weighted_before_reg;
  logic [     `ANM_MAX_LOOKS*CC_W-1:0] cc_before_reg;
  logic [     `ANM_MAX_LOOKS*OS_W-1:0] os_before_reg;
  logic [`ANM_MAX_LOOKS*LOOK_IN_W-1:0] look_before_reg;
  logic [                  POOL_W-1:0] pool_before_reg;
  logic                                no_go_so_before_reg;
  logic                                no_weighted_before_reg;
  logic                                no_cc_before_reg;
  logic                                no_os_before_reg;
  logic                                no_pooled_before_reg;
  logic [          `ANM_MAX_LOOKS-1:0] idle_look_before_reg;

  always_ff @(posedge clk) begin
    cross_before_reg       <= cross_operands;
    go_so_before_reg       <= go_so_halves;
    weighted_before_reg    <= weighted_halves;
    cc_before_reg          <= cc_operands;
    os_before_reg          <= os_operands;
    look_before_reg        <= look_operands;
    pool_before_reg        <= pool_operands;
    no_go_so_before_reg    <= rst_n && !go_so_job;
    no_weighted_before_reg <= rst_n && !weighted_job;
    no_cc_before_reg       <= rst_n && !cc_job;
    no_os_before_reg       <= rst_n && !os_job;
    no_pooled_before_reg   <= rst_n && !held_pooled_reg;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      idle_look_before_reg[l] <= rst_n && l >= int'(held_looks_reg);
    end
  end

  for (genvar l = 0; l < `ANM_MAX_LOOKS; l++) begin : g_held
    a_hold_go_so :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        no_go_so_before_reg |->
        cross_operands[l*CROSS_W+:CROSS_W] === cross_before_reg[l*CROSS_W+:CROSS_W])
    else $error("decide: cross product operands moved outside GO and SO");

    a_hold_go_so_halves :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        no_go_so_before_reg |->
        go_so_halves[l*HALVES_W+:HALVES_W] === go_so_before_reg[l*HALVES_W+:HALVES_W])
    else $error("decide: GO and SO halves moved outside GO and SO");

    a_hold_weighted :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        no_weighted_before_reg |->
        weighted_halves[l*HALVES_W+:HALVES_W] === weighted_before_reg[l*HALVES_W+:HALVES_W])
    else $error("decide: weighted halves moved outside WCA");

    a_hold_cc :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        no_cc_before_reg |-> cc_operands[l*CC_W+:CC_W] === cc_before_reg[l*CC_W+:CC_W])
    else $error("decide: CC sums moved outside CC");

    a_hold_os :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        no_os_before_reg |-> os_operands[l*OS_W+:OS_W] === os_before_reg[l*OS_W+:OS_W])
    else $error("decide: os fields moved outside the OS and CMLD estimators");

    // The window sums of a look at or above L are zero from winsum, which
    // takes the new look count in the cycle after job_clear, so the first
    // registers settle three cycles after it
    a_hold_idle_look :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        age_reg >= 5'd3 && idle_look_before_reg[l] |->
        {
          look_operands[l*LOOK_IN_W+:LOOK_IN_W],
          cross_operands[l*CROSS_W+:CROSS_W],
          weighted_halves[l*HALVES_W+:HALVES_W],
          cc_operands[l*CC_W+:CC_W],
          os_operands[l*OS_W+:OS_W]
        } === {
          look_before_reg[l*LOOK_IN_W+:LOOK_IN_W],
          cross_before_reg[l*CROSS_W+:CROSS_W],
          weighted_before_reg[l*HALVES_W+:HALVES_W],
          cc_before_reg[l*CC_W+:CC_W],
          os_before_reg[l*OS_W+:OS_W]
        })
    else $error("decide: a look at or above L moved its estimate operands");
  end

  a_hold_pooled :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      no_pooled_before_reg |-> pool_operands === pool_before_reg)
  else $error("decide: pooled sums moved outside a pooled job");

endmodule

bind anm_decide anm_decide_chk u_decide_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_clear(job_clear),
    .job_cfg(job_cfg),
    .sh_wr_en(sh_wr_en),
    .sh_wr_pooled(sh_wr_pooled),
    .sh_wr_addr(sh_wr_addr),
    .ws_valid(ws_valid),
    .ws_blank(ws_blank),
    .cm_look_pass(cm_look_pass),
    .cm_pool_pass(cm_pool_pass),
    .look_declare(look_declare),
    .pool_declare(pool_declare),
    .dc_valid(dc_valid),
    .dc_mask(dc_mask),
    .dc_fused(dc_fused),
    .dc_snr_l(dc_snr_l),
    .dc_blank(dc_blank),
    .ws_fp_valid(ws_fp_valid),
    .ws_lp_prev(ws_lp_prev),
    .ws_lp_cur(ws_lp_cur),
    .ws_lp_next(ws_lp_next),
    .dc_fp_valid(dc_fp_valid),
    .dc_lp_prev(dc_lp_prev),
    .dc_lp_cur(dc_lp_cur),
    .dc_lp_next(dc_lp_next),
    .cross_operands({
      g_look[3].u_est.cross_h1_reg,
      g_look[3].u_est.cross_h2_reg,
      g_look[3].u_est.cross_n1_reg,
      g_look[3].u_est.cross_n2_reg,
      g_look[2].u_est.cross_h1_reg,
      g_look[2].u_est.cross_h2_reg,
      g_look[2].u_est.cross_n1_reg,
      g_look[2].u_est.cross_n2_reg,
      g_look[1].u_est.cross_h1_reg,
      g_look[1].u_est.cross_h2_reg,
      g_look[1].u_est.cross_n1_reg,
      g_look[1].u_est.cross_n2_reg,
      g_look[0].u_est.cross_h1_reg,
      g_look[0].u_est.cross_h2_reg,
      g_look[0].u_est.cross_n1_reg,
      g_look[0].u_est.cross_n2_reg
    }),
    .go_so_halves({
      g_look[3].u_est.h1_reg[3],
      g_look[3].u_est.h2_reg[3],
      g_look[2].u_est.h1_reg[3],
      g_look[2].u_est.h2_reg[3],
      g_look[1].u_est.h1_reg[3],
      g_look[1].u_est.h2_reg[3],
      g_look[0].u_est.h1_reg[3],
      g_look[0].u_est.h2_reg[3]
    }),
    .weighted_halves({
      g_look[3].u_est.weighted_h1_reg,
      g_look[3].u_est.weighted_h2_reg,
      g_look[2].u_est.weighted_h1_reg,
      g_look[2].u_est.weighted_h2_reg,
      g_look[1].u_est.weighted_h1_reg,
      g_look[1].u_est.weighted_h2_reg,
      g_look[0].u_est.weighted_h1_reg,
      g_look[0].u_est.weighted_h2_reg
    }),
    .cc_operands({
      g_look[3].u_est.cc_range_reg,
      g_look[3].u_est.cc_doppler_reg,
      g_look[3].u_est.cc_kept_reg,
      g_look[2].u_est.cc_range_reg,
      g_look[2].u_est.cc_doppler_reg,
      g_look[2].u_est.cc_kept_reg,
      g_look[1].u_est.cc_range_reg,
      g_look[1].u_est.cc_doppler_reg,
      g_look[1].u_est.cc_kept_reg,
      g_look[0].u_est.cc_range_reg,
      g_look[0].u_est.cc_doppler_reg,
      g_look[0].u_est.cc_kept_reg
    }),
    .os_operands({
      g_look[3].u_est.os_delay_reg[1],
      g_look[2].u_est.os_delay_reg[1],
      g_look[1].u_est.os_delay_reg[1],
      g_look[0].u_est.os_delay_reg[1]
    }),
    .look_operands({
      g_look[3].u_est.h1_reg[1],
      g_look[3].u_est.h2_reg[1],
      g_look[3].u_est.n1_reg[1],
      g_look[3].u_est.n2_reg[1],
      g_look[3].u_est.full1_reg[1],
      g_look[3].u_est.full2_reg[1],
      g_look[3].u_est.cut_delay_reg[1],
      g_look[2].u_est.h1_reg[1],
      g_look[2].u_est.h2_reg[1],
      g_look[2].u_est.n1_reg[1],
      g_look[2].u_est.n2_reg[1],
      g_look[2].u_est.full1_reg[1],
      g_look[2].u_est.full2_reg[1],
      g_look[2].u_est.cut_delay_reg[1],
      g_look[1].u_est.h1_reg[1],
      g_look[1].u_est.h2_reg[1],
      g_look[1].u_est.n1_reg[1],
      g_look[1].u_est.n2_reg[1],
      g_look[1].u_est.full1_reg[1],
      g_look[1].u_est.full2_reg[1],
      g_look[1].u_est.cut_delay_reg[1],
      g_look[0].u_est.h1_reg[1],
      g_look[0].u_est.h2_reg[1],
      g_look[0].u_est.n1_reg[1],
      g_look[0].u_est.n2_reg[1],
      g_look[0].u_est.full1_reg[1],
      g_look[0].u_est.full2_reg[1],
      g_look[0].u_est.cut_delay_reg[1]
    }),
    .pool_operands({
      pool_z_low_pair_reg[1],
      pool_z_low_pair_reg[0],
      pool_z_high_pair_reg[1],
      pool_z_high_pair_reg[0],
      pool_m_pair_reg[1],
      pool_m_pair_reg[0],
      pool_n_pair_reg[1],
      pool_n_pair_reg[0],
      pool_cut_pair_reg[1],
      pool_cut_pair_reg[0],
      pool_ok_pair_reg,
      pool_t_reg
    })
);
