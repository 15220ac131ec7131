// Interference blanking cover points

`include "anm_defs.vh"

module anm_blank_cover_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `ANM_JOB_W-1:0] job_cfg,
    input logic                     job_start,
    input logic                     ctl_busy,
    input logic                     job_end,
    input logic [   `ANM_RES_W-1:0] end_status,
    input logic [`ANM_CFGERR_W-1:0] cfg_err,

    // Stop causes
    input logic                      abort_req,
    input logic                      timeout,
    input logic                      rd_err_valid,
    input logic                      wr_err_valid,
    input logic [`ANM_ERR_SRC_W-1:0] wr_err_source,

    // Passes
    input logic                     rd0_cmd_valid,
    input logic                     rd0_cmd_ready,
    input logic [  `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                     intf_done,
    input logic [`ANM_NBLANK_W-1:0] blank_count,

    // Decided cells
    input logic                      dc_valid,
    input logic                      dc_fused,
    input logic [  `ANM_RANGE_W-1:0] dc_col,
    input logic [`ANM_MAX_LOOKS-1:0] dc_blank,
    input logic [`ANM_MAX_LOOKS-1:0] dc_mask,
    input logic                      pk_valid,
    input logic [`ANM_MAX_LOOKS-1:0] pk_blank
);

  wire [`ANM_IF_MODE_W-1:0] imode = job_cfg[`ANM_JOB_IF_MODE];
  wire [2:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire [`ANM_RANGE_W-1:0] job_range = job_cfg[`ANM_JOB_RANGE];
  wire job_pooled = job_cfg[`ANM_JOB_POOLED];
  wire job_filter = job_cfg[`ANM_JOB_FILTER];
  wire [`ANM_EST_W-1:0] job_est = job_cfg[`ANM_JOB_EST];
  wire blanking = (imode != `ANM_IF_OFF);
  wire running = blanking && ctl_busy;
  wire done = job_end && (end_status == `ANM_RES_DONE);
  wire config_end = job_end && (end_status == `ANM_RES_CONFIG);
  wire [`ANM_NBLANK_W-1:0] pairs = job_looks * job_range;

  // Pass tracking from the read-back commands
  logic readback_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      readback_seen_reg <= 1'b0;
    end else if (rd0_cmd_valid && rd0_cmd_ready &&
                 (rd0_cmd_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK)) begin
      readback_seen_reg <= 1'b1;
    end
  end

  wire in_pass1 = running && !intf_done && !readback_seen_reg;
  wire between = running && intf_done && !readback_seen_reg;
  wire in_pass2 = running && readback_seen_reg;
  wire bus_error = rd_err_valid || wr_err_valid;

  // Modes over jobs that complete
  c_blank_absolute_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (imode == `ANM_IF_ABSOLUTE));
  c_blank_cross_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && (imode == `ANM_IF_CROSS));
  c_blank_every_column :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && blanking && intf_done && (blank_count == pairs));
  c_blank_no_column :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && blanking && intf_done && (blank_count == '0));

  // Where a stop lands
  c_error_pass1 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) bus_error && in_pass1);
  c_error_between :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) bus_error && between);
  c_error_pass2 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) bus_error && in_pass2);
  c_error_mask_write :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_err_valid && (wr_err_source == `ANM_ERR_SRC_MASK));
  c_abort_pass1 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_req && in_pass1);
  c_abort_between :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_req && between);
  c_abort_pass2 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_req && in_pass2);
  c_timeout_pass1 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) timeout && in_pass1);
  c_timeout_between :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) timeout && between);
  c_timeout_pass2 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) timeout && in_pass2);

  // Refused combinations, one point each
  c_cfg_imode :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_IMODE]);
  c_cfg_icross :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_ICROSS]);
  c_cfg_iest_wca :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_IEST] && (job_est == `ANM_EST_WCA));
  c_cfg_iest_pooled :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_IEST] && job_pooled && (job_est != `ANM_EST_WCA));
  c_cfg_ialign :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_IALIGN]);

  // Blanked cells at the decision and filter
  logic [`ANM_MAX_LOOKS-1:0] prev_blank_reg;

  always_ff @(posedge clk) begin
    if (dc_valid) begin
      prev_blank_reg <= dc_blank;
    end
  end

  c_blank_look_gated :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && !job_pooled && (dc_blank != '0) && (dc_mask != '0));
  c_blank_pooled_suppressed :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && job_pooled && (dc_blank != '0));
  c_blank_neighbour_differs :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dc_valid && dc_fused && job_filter && (dc_col != '0) && (dc_blank != prev_blank_reg));
  c_blank_record :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) pk_valid && (pk_blank != '0));

endmodule

bind anm_cfar anm_blank_cover_chk u_blank_cover_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_cfg      (job_cfg),
    .job_start    (job_start),
    .ctl_busy     (ctl_busy),
    .job_end      (job_end),
    .end_status   (end_status),
    .cfg_err      (cfg_err),
    .abort_req    (abort_req),
    .timeout      (timeout),
    .rd_err_valid (rd_err_valid),
    .wr_err_valid (wr_err_valid),
    .wr_err_source(wr_err_source),
    .rd0_cmd_valid(rd0_cmd_valid),
    .rd0_cmd_ready(rd0_cmd_ready),
    .rd0_cmd_tag  (rd0_cmd_tag),
    .intf_done    (intf_done),
    .blank_count  (blank_count),
    .dc_valid     (dc_valid),
    .dc_fused     (dc_fused),
    .dc_col       (dc_col),
    .dc_blank     (dc_blank),
    .dc_mask      (dc_mask),
    .pk_valid     (pk_valid),
    .pk_blank     (pk_blank)
);
