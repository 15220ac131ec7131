// Decision checks: fixed latency, look count and fusion rules, shadow loads

`include "anm_defs.vh"

module anm_decide_chk (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, size and fusion fields are checked
    input logic [    `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      sh_wr_en,
    input logic                      sh_wr_pooled,
    input logic [               8:0] sh_wr_addr,
    input logic                      ws_valid,
    input logic                      dc_valid,
    input logic [`ANM_MAX_LOOKS-1:0] dc_mask,
    input logic                      dc_fused,
    input logic [  `ANM_NLOOK_W-1:0] dc_snr_l
);

  localparam int LATENCY = 17;

  int   looks;
  int   fuse_k;
  logic pooled;

  assign looks  = int'(job_cfg[`ANM_JOB_LOOKS]);
  assign fuse_k = int'(job_cfg[`ANM_JOB_FUSE_K]);
  assign pooled = job_cfg[`ANM_JOB_POOLED];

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

  a_mask_looks :
  assert property (@(posedge clk) disable iff (!rst_n) dc_valid |-> (dc_mask >> looks) == '0)
  else $error("decide: decision for a look beyond L");

  a_k_of_l :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && !pooled |-> dc_fused == ($countones(
      dc_mask
  ) >= fuse_k))
  else $error("decide: k-of-L fusion does not match the mask");

  a_part_k_of_l :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_fused && !pooled |-> int'(dc_snr_l) == $countones(
      dc_mask
  ))
  else $error("decide: participating looks are not the declaring looks");

  a_part_pooled :
  assert property (@(posedge clk) disable iff (!rst_n)
    dc_valid && dc_fused && pooled |-> int'(dc_snr_l) == looks)
  else $error("decide: pooled decision does not count every look");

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
    .dc_valid    (dc_valid),
    .dc_mask     (dc_mask),
    .dc_fused    (dc_fused),
    .dc_snr_l    (dc_snr_l)
);
