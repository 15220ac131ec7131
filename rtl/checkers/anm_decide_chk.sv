// Decision checks: fixed latency, look count, clutter gating, blanking and fusion rules, stagger
// mode, shadow loads

`include "anm_defs.vh"

module anm_decide_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the look count, fusion, clutter and stagger mode fields are checked
    input logic [     `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                       sh_wr_en,
    input logic                       sh_wr_pooled,
    input logic [                8:0] sh_wr_addr,
    input logic                       ws_valid,
    input logic                       ws_fp_valid,
    input logic [`ANM_LOOK_BUS_W-1:0] ws_lp_prev,
    input logic [`ANM_LOOK_BUS_W-1:0] ws_lp_cur,
    input logic [`ANM_LOOK_BUS_W-1:0] ws_lp_next,
    input logic [ `ANM_MAX_LOOKS-1:0] ws_blank,
    input logic [ `ANM_MAX_LOOKS-1:0] cm_look_pass,
    input logic                       cm_pool_pass,
    input logic [ `ANM_MAX_LOOKS-1:0] look_declare,
    input logic                       pool_declare,
    input logic                       dc_valid,
    input logic [ `ANM_MAX_LOOKS-1:0] dc_mask,
    input logic                       dc_fused,
    input logic [   `ANM_NLOOK_W-1:0] dc_snr_l,
    input logic [ `ANM_MAX_LOOKS-1:0] dc_blank,
    input logic                       dc_fp_valid,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_prev,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_cur,
    input logic [`ANM_LOOK_BUS_W-1:0] dc_lp_next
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
  assign cm_detect = (job_cfg[`ANM_JOB_CM_MODE] == 3'd3);
  assign cm_alone = (job_cfg[`ANM_JOB_CM_MODE] == 3'd4);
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

  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg == 5'(LATENCY) |-> dc_valid == $past(
      ws_valid, LATENCY
  ))
  else $error("decide: cell not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

  /* verilator lint_off TICKCOUNT */
  a_clutter_mask :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> dc_mask == (expected_mask(
      $past(look_declare, LOOK_TEST_LAG), $past(cm_look_pass, CM_LAG), looks, cm_detect, cm_alone
  ) & ~$past(
      ws_blank, LATENCY
  )))
  else $error("decide: per-look decisions do not follow the clutter map mode");

  a_clutter_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && pooled |-> dc_fused == (expected_pool(
      $past(pool_declare, POOL_TEST_LAG), $past(cm_pool_pass, CM_LAG), cm_detect, cm_alone
  ) && (($past(
      ws_blank, LATENCY
  ) & look_set) == '0)))
  else $error("decide: pooled decision does not follow the clutter map mode");

  // Blanking, with the set of the cell taken where it entered
  a_blank_no_declare :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> (dc_mask & $past(
      ws_blank, LATENCY
  )) == '0)
  else $error("decide: a blanked look declared");

  a_blank_pooled :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid && pooled && (($past(
      ws_blank, LATENCY
  ) & look_set) != '0) |-> !dc_fused)
  else $error("decide: pooled detection in a column with a blanked look");

  a_blank_out :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> dc_blank == ($past(
      ws_blank, LATENCY
  ) & look_set))
  else $error("decide: dc_blank is not the set of the cell");

  // A look gated in k-of-L: it passed its tests, but the blank cleared it
  c_blank_k_of_l_gated :
  cover property (@(posedge clk) disable iff (!rst_n) dc_valid && !pooled && ((expected_mask(
      $past(look_declare, LOOK_TEST_LAG), $past(cm_look_pass, CM_LAG), looks, cm_detect, cm_alone
  ) & $past(
      ws_blank, LATENCY
  )) != '0));

  c_blank_pooled_suppressed :
  cover property (@(posedge clk) disable iff (!rst_n) dc_valid && pooled && expected_pool(
      $past(pool_declare, POOL_TEST_LAG), $past(cm_pool_pass, CM_LAG), cm_detect, cm_alone
  ) && (($past(
      ws_blank, LATENCY
  ) & look_set) != '0));
  /* verilator lint_on TICKCOUNT */

  a_blank_looks :
  assert property (@(posedge clk) disable iff (!rst_n) ws_valid |-> (ws_blank & ~look_set) == '0)
  else $error("decide: blanked look beyond L");

  a_mask_looks :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> (dc_mask >> looks) == '0)
  else $error("decide: decision for a look beyond L");

  a_k_of_l :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && !pooled && !stagger |-> dc_fused == ($countones(
      dc_mask
  ) >= fuse_k))
  else $error("decide: k-of-L fusion does not match the mask");

  a_part_k_of_l :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_fused && !pooled && !stagger |-> int'(dc_snr_l) == $countones(
      dc_mask
  ))
  else $error("decide: participating looks are not the declaring looks");

  a_part_pooled :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_fused && pooled |-> int'(dc_snr_l) == looks)
  else $error("decide: pooled decision does not count every look");

  // Stagger mode: no fusion, look 0 alone in the SNR sums
  a_stagger_fused :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid && stagger |-> dc_fused == dc_mask[0])
  else $error("decide: stagger mode fused bit is not look 0's decision");

  a_stagger_part :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && stagger |-> dc_snr_l == `ANM_NLOOK_W'(dc_mask[0]))
  else $error("decide: stagger mode SNR does not take look 0 alone");

  c_stagger_other_look :
  cover property (@(posedge clk) disable iff (!rst_n) dc_valid && stagger && !dc_mask[0] &&
    dc_mask[`ANM_MAX_LOOKS-1:1] != '0);

  // Per-look powers keep the fused powers' delay
  /* verilator lint_off TICKCOUNT */
  a_lp_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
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
  assert property (@(posedge clk) disable iff (!rst_n)
    sh_wr_en && !sh_wr_pooled |-> sh_wr_addr < 9'(`ANM_TROW_ENTRIES))
  else $error("decide: per-look shadow address out of range");

  a_shadow_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !(sh_wr_en && ws_valid))
  else $error("decide: shadow load while cells are in flight");

endmodule

bind anm_decide anm_decide_chk u_decide_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .job_clear   (job_clear),
    .job_cfg     (job_cfg),
    .sh_wr_en    (sh_wr_en),
    .sh_wr_pooled(sh_wr_pooled),
    .sh_wr_addr  (sh_wr_addr),
    .ws_valid    (ws_valid),
    .ws_blank    (ws_blank),
    .cm_look_pass(cm_look_pass),
    .cm_pool_pass(cm_pool_pass),
    .look_declare(look_declare),
    .pool_declare(pool_declare),
    .dc_valid    (dc_valid),
    .dc_mask     (dc_mask),
    .dc_fused    (dc_fused),
    .dc_snr_l    (dc_snr_l),
    .dc_blank    (dc_blank),
    .ws_fp_valid (ws_fp_valid),
    .ws_lp_prev  (ws_lp_prev),
    .ws_lp_cur   (ws_lp_cur),
    .ws_lp_next  (ws_lp_next),
    .dc_fp_valid (dc_fp_valid),
    .dc_lp_prev  (dc_lp_prev),
    .dc_lp_cur   (dc_lp_cur),
    .dc_lp_next  (dc_lp_next)
);
