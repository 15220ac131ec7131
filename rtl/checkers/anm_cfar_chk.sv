// Job-end rules across units

`include "anm_defs.vh"

module anm_cfar_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  job_end,
    input logic [`ANM_RES_W-1:0] end_status,
    input logic                  rb_slots_free,
    input logic                  rd_idle,
    input logic                  wr_idle,
    input logic                  job_stagger,
    input logic                  dr_valid,
    input logic                  dr_frame_end,
    input logic                  dr_idle
);

  a_slots_free_when_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && (end_status == `ANM_RES_DONE) |-> rb_slots_free)
  else $error("job ended with a row slot still held");

  // An unwound job clears the units in its last cycle
  a_slots_free_after_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |=> rb_slots_free)
  else $error("row slot held after job end");

  a_axi_quiet_at_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> rd_idle && wr_idle)
  else $error("job ended with AXI transactions outstanding");

  // dres is quiet outside stagger mode, and idle when any job ends
  a_dres_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_stagger |-> !dr_valid && !dr_frame_end)
  else $error("dres output outside stagger mode");

  a_dres_idle_at_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> dr_idle)
  else $error("job ended with dres busy");

endmodule

bind anm_cfar anm_cfar_chk u_cfar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_end      (job_end),
    .end_status   (end_status),
    .rb_slots_free(rb_slots_free),
    .rd_idle      (rd_idle),
    .wr_idle      (wr_idle),
    .job_stagger  (job_stagger),
    .dr_valid     (dr_valid),
    .dr_frame_end (dr_frame_end),
    .dr_idle      (dr_idle)
);
