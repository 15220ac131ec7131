// Top-level cover points

`include "anm_defs.vh"

module anm_cover_chk (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `ANM_JOB_W-1:0] job_cfg,
    input logic                     job_end,
    input logic [   `ANM_RES_W-1:0] end_status,
    input logic [`ANM_CFGERR_W-1:0] cfg_err,
    input logic [`ANM_RECCNT_W-1:0] record_count,
    input logic                     overflow,

    // Error responses
    input logic                      rd_err_valid,
    input logic [               1:0] rd_err_resp,
    input logic [`ANM_ERR_SRC_W-1:0] rd_err_source,
    input logic                      wr_err_valid,
    input logic [               1:0] wr_err_resp,
    input logic [`ANM_ERR_SRC_W-1:0] wr_err_source,

    // Job queue
    input logic apb_done,
    input logic jobq_full,
    input logic push_refused,

    // Fork of each map word to rowbuf and the map writer
    input logic integ_rb_valid,
    input logic integ_rb_ready,
    input logic integ_mw_valid,
    input logic integ_mw_ready,

    // Sequencer events that meet requests
    input logic job_start,
    input logic job_clear,
    input logic job_run,
    input logic abort_req,
    input logic stop_now,
    input logic frame_end,
    input logic wd_expired,

    // Local-maximum filter, stage 0 and stage 1 of the peak unit
    input logic                    first_row,
    input logic                    last_row,
    input logic                    single_row,
    input logic                    filter,
    input logic                    s1_valid,
    input logic                    s1_fused,
    input logic                    s1_inner,
    input logic                    s1_report,
    input logic [             7:0] s1_present,
    input logic [             7:0] s1_tie_wins,
    input logic [`ANM_FUSED_W-1:0] s1_centre,
    input logic [`ANM_FUSED_W-1:0] s1_up_left,
    input logic [`ANM_FUSED_W-1:0] s1_up,
    input logic [`ANM_FUSED_W-1:0] s1_up_right,
    input logic [`ANM_FUSED_W-1:0] s1_left,
    input logic [`ANM_FUSED_W-1:0] s1_right,
    input logic [`ANM_FUSED_W-1:0] s1_down_left,
    input logic [`ANM_FUSED_W-1:0] s1_down,
    input logic [`ANM_FUSED_W-1:0] s1_down_right,

    // Records
    input logic pk_valid,
    input logic pk_noise_zero,
    input logic pk_cut_zero,

    // Stagger mode
    input logic                       dr_valid,
    input logic [`ANM_ST_STATE_W-1:0] dr_state,
    input logic [ `ANM_MAX_LOOKS-2:0] dr_matched,
    input logic                       list_overflow,
    input logic                       table_overflow
);

  localparam int NB_UP_LEFT = 0;
  localparam int NB_UP = 1;
  localparam int NB_UP_RIGHT = 2;
  localparam int NB_LEFT = 3;
  localparam int NB_RIGHT = 4;
  localparam int NB_DOWN_LEFT = 5;
  localparam int NB_DOWN = 6;
  localparam int NB_DOWN_RIGHT = 7;
  localparam logic [7:0] ROW_ABOVE = 8'b0000_0111;
  localparam logic [7:0] ROW_BELOW = 8'b1110_0000;

  wire [   `ANM_EST_W-1:0] job_est = job_cfg[`ANM_JOB_EST];
  wire [              2:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire                     job_pooled = job_cfg[`ANM_JOB_POOLED];
  wire [`ANM_RECCNT_W-1:0] job_cap = job_cfg[`ANM_JOB_CAP];
  wire                     two_rows = (job_cfg[`ANM_JOB_DOPPLER] == 'd2);
  wire                     done = job_end && (end_status == `ANM_RES_DONE);
  wire                     config_end = job_end && (end_status == `ANM_RES_CONFIG);

  // End status
  c_end_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done);
  c_end_config :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) config_end);
  c_end_bus :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && (end_status == `ANM_RES_BUS));
  c_end_timeout :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && (end_status == `ANM_RES_TIMEOUT));
  c_end_aborted :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && (end_status == `ANM_RES_ABORTED));

  // Config error bits, one point each so that they count apart
  c_cfg_looks :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_LOOKS]);
  c_cfg_range :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_RANGE]);
  c_cfg_doppler :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_DOPPLER]);
  c_cfg_window :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_WINDOW]);
  c_cfg_rspan :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_RSPAN]);
  c_cfg_dspan :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_DSPAN]);
  c_cfg_est :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_EST]);
  c_cfg_fuse :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_FUSE]);
  c_cfg_osk :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_OSK]);
  c_cfg_cap :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_CAP]);
  c_cfg_align :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_ALIGN]);
  c_cfg_stride :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_STRIDE]);
  c_cfg_cmode :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_CMODE]);
  c_cfg_cshift :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_CSHIFT]);
  c_cfg_calign :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_CALIGN]);
  c_cfg_slooks :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_SLOOKS]);
  c_cfg_spool :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_SPOOL]);
  c_cfg_salias :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end && cfg_err[`ANM_CFGERR_SALIAS]);

  // Stagger mode: resolve states, matches over the range neighbours and the
  // two overflows
  wire stagger = job_cfg[`ANM_JOB_ST_MODE];

  c_st_done :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && stagger);
  c_st_resolved :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_RESOLVED);
  c_st_ambiguous :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_AMBIGUOUS);
  c_st_unresolved :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      dr_valid && dr_state == `ANM_ST_UNRESOLVED);
  c_st_all_matched :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) dr_valid && dr_matched == '1);
  c_st_list_overflow :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && stagger && list_overflow);
  c_st_table_overflow :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && table_overflow);

  // Error responses by source
  wire rd_cube = rd_err_valid && (rd_err_source == `ANM_ERR_SRC_CUBE);
  wire rd_snap = rd_err_valid && (rd_err_source == `ANM_ERR_SRC_SNAP);
  wire rd_cmap = rd_err_valid && (rd_err_source == `ANM_ERR_SRC_CM_RD);
  wire wr_map = wr_err_valid && (wr_err_source == `ANM_ERR_SRC_MAP);
  wire wr_gather = wr_err_valid && (wr_err_source == `ANM_ERR_SRC_GATHER);
  wire wr_cmap = wr_err_valid && (wr_err_source == `ANM_ERR_SRC_CM_WR);

  c_err_cube_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_cube && (rd_err_resp == `ANM_RESP_SLVERR));
  c_err_cube_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_cube && (rd_err_resp == `ANM_RESP_DECERR));
  c_err_snap_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_snap && (rd_err_resp == `ANM_RESP_SLVERR));
  c_err_snap_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_snap && (rd_err_resp == `ANM_RESP_DECERR));
  c_err_map_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_map && (wr_err_resp == `ANM_RESP_SLVERR));
  c_err_map_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_map && (wr_err_resp == `ANM_RESP_DECERR));
  c_err_gather_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_gather && (wr_err_resp == `ANM_RESP_SLVERR));
  c_err_gather_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_gather && (wr_err_resp == `ANM_RESP_DECERR));
  c_err_cmap_rd_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_cmap && (rd_err_resp == `ANM_RESP_SLVERR));
  c_err_cmap_rd_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd_cmap && (rd_err_resp == `ANM_RESP_DECERR));
  c_err_cmap_wr_slverr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_cmap && (wr_err_resp == `ANM_RESP_SLVERR));
  c_err_cmap_wr_decerr :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      wr_cmap && (wr_err_resp == `ANM_RESP_DECERR));

  // Clutter map modes over jobs that complete
  wire [`ANM_CM_MODE_W-1:0] job_cmode = job_cfg[`ANM_JOB_CM_MODE];

  c_cm_done_off :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && (job_cmode == `ANM_CM_OFF));
  c_cm_done_init :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_INIT));
  c_cm_done_learn :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_LEARN));
  c_cm_done_detect :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_DETECT));
  c_cm_done_alone :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_ALONE));
  c_cm_done_detect_pooled :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_DETECT) && job_cfg[`ANM_JOB_POOLED]);
  c_cm_done_alone_pooled :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && (job_cmode == `ANM_CM_ALONE) && job_cfg[`ANM_JOB_POOLED]);

  // Cap and job queue
  c_cap_reached :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && !overflow && (record_count == job_cap));
  c_cap_exceeded :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) done && overflow);
  c_jobq_full :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) jobq_full);
  // One consumer of a map word takes it while the other stalls
  c_fork_rowbuf_alone :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      integ_rb_valid && integ_rb_ready && integ_mw_valid && !integ_mw_ready);
  c_fork_map_alone :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      integ_mw_valid && integ_mw_ready && integ_rb_valid && !integ_rb_ready);

  c_push_refused :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) apb_done && push_refused);

  // Requests in the exact cycle of a sequencer event. job_clear is high in the
  // check and at the end of an unwound job, and stop_now only while the job is
  // live, so together they mark an abort taken in the check, ahead of the copy.
  c_push_refused_at_start :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      apb_done && push_refused && job_start);
  c_abort_in_check :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_req && stop_now && job_clear);
  c_watchdog_at_frame_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run && frame_end && wd_expired && stop_now);

  // Scan order of each neighbour, aligned with the peak unit's stage 1
  logic [7:0] earlier;
  logic [7:0] earlier_reg;
  logic first_row_reg;
  logic last_row_reg;
  always_comb begin
    earlier = '0;
    earlier[NB_LEFT] = 1'b1;
    if (single_row) begin
      earlier[NB_UP_LEFT]   = 1'b1;
      earlier[NB_DOWN_LEFT] = 1'b1;
    end else begin
      earlier[NB_UP_LEFT]    = !first_row;
      earlier[NB_UP]         = !first_row;
      earlier[NB_UP_RIGHT]   = !first_row;
      earlier[NB_DOWN_LEFT]  = last_row;
      earlier[NB_DOWN]       = last_row;
      earlier[NB_DOWN_RIGHT] = last_row;
    end
  end

  always_ff @(posedge clk) begin
    earlier_reg   <= earlier;
    first_row_reg <= first_row && !single_row;
    last_row_reg  <= last_row && !single_row;
  end

  // Neighbour comparisons of the cell in stage 1
  logic [`ANM_FUSED_W-1:0] power[8];
  logic [7:0] greater;
  logic [7:0] equal;
  always_comb begin
    power[NB_UP_LEFT]    = s1_up_left;
    power[NB_UP]         = s1_up;
    power[NB_UP_RIGHT]   = s1_up_right;
    power[NB_LEFT]       = s1_left;
    power[NB_RIGHT]      = s1_right;
    power[NB_DOWN_LEFT]  = s1_down_left;
    power[NB_DOWN]       = s1_down;
    power[NB_DOWN_RIGHT] = s1_down_right;
    for (int k = 0; k < 8; k++) begin
      greater[k] = s1_present[k] && (power[k] > s1_centre);
      equal[k]   = s1_present[k] && (power[k] == s1_centre);
    end
  end

  wire declared = s1_valid && s1_fused;
  wire filtered = declared && filter;
  wire kept = s1_valid && s1_report;

  // Local-maximum filter outcomes
  c_lm_greater_dropped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && (greater != '0) && !s1_report);
  c_lm_tie_earlier_declared_dropped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && ((equal & s1_tie_wins) != '0) && (greater == '0) && !s1_report);
  c_lm_tie_earlier_undeclared_kept :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && kept && ((equal & earlier_reg & ~s1_tie_wins) != '0));
  c_lm_tie_later_kept :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && kept && ((equal & ~earlier_reg) != '0));
  c_lm_tie_wrap_row_kept :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && kept && first_row_reg && ((equal & ROW_ABOVE) != '0));
  c_lm_tie_wrap_row_dropped :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && last_row_reg && ((equal & s1_tie_wins & ROW_BELOW) != '0) && (greater == '0) &&
      !s1_report);
  c_lm_single_row_tie :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && single_row && (equal != '0));
  c_lm_two_row_tie :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      filtered && two_rows && ((equal & (ROW_ABOVE | ROW_BELOW)) != '0));
  c_lm_off_greater_kept :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      declared && !filter && kept && (greater != '0));

  // Interpolation of reported cells, taken or skipped in each axis
  wire range_peak = (s1_centre >= s1_left) && (s1_centre >= s1_right);
  wire range_curved = ({1'b0, s1_centre, 1'b0} > ({2'b00, s1_left} + {2'b00, s1_right}));
  wire doppler_peak = (s1_centre >= s1_up) && (s1_centre >= s1_down);
  wire doppler_curved = ({1'b0, s1_centre, 1'b0} > ({2'b00, s1_up} + {2'b00, s1_down}));

  c_roff_taken :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      kept && s1_inner && range_peak && range_curved);
  c_roff_skipped_edge :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) kept && !s1_inner);
  c_roff_skipped_not_peak :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) kept && s1_inner && !range_peak);
  c_roff_skipped_flat :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      kept && s1_inner && range_peak && !range_curved);
  c_doff_taken :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      kept && doppler_peak && doppler_curved);
  c_doff_skipped_not_peak :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) kept && !doppler_peak);
  c_doff_skipped_flat :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      kept && doppler_peak && !doppler_curved);

  // Zero noise and zero CUT
  c_snr_noise_zero :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      pk_valid && pk_noise_zero && !pk_cut_zero);
  c_snr_cut_zero :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      pk_valid && pk_cut_zero && !pk_noise_zero);
  c_snr_both_zero :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      pk_valid && pk_cut_zero && pk_noise_zero);

  // Estimator by looks by fusion rule, over jobs that complete
  covergroup cg_job @(posedge clk iff (rst_n && done));
    cp_est: coverpoint job_est {
      bins ca = {`ANM_EST_CA};
      bins go = {`ANM_EST_GO};
      bins so = {`ANM_EST_SO};
      bins wca = {`ANM_EST_WCA};
      bins cc = {`ANM_EST_CC};
      bins os = {`ANM_EST_OS};
      bins cmld = {`ANM_EST_CMLD};
      bins os2d = {`ANM_EST_OS2D};
      bins cmld2d = {`ANM_EST_CMLD2D};
    }
    cp_looks: coverpoint job_looks {
      bins one = {3'd1}; bins two = {3'd2}; bins three = {3'd3}; bins four = {3'd4};
    }
    cp_fusion: coverpoint job_pooled {bins k_of_l = {1'b0}; bins pooled = {1'b1};}
    x_est_looks_fusion: cross cp_est, cp_looks, cp_fusion;
  endgroup

  cg_job job_cover = new();

endmodule

bind anm_cfar anm_cover_chk u_cover_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_cfg       (job_cfg),
    .job_end       (job_end),
    .end_status    (end_status),
    .cfg_err       (cfg_err),
    .record_count  (gth_record_count),
    .overflow      (gth_overflow),
    .rd_err_valid  (rd_err_valid),
    .rd_err_resp   (rd_err_resp),
    .rd_err_source (rd_err_source),
    .wr_err_valid  (wr_err_valid),
    .wr_err_resp   (wr_err_resp),
    .wr_err_source (wr_err_source),
    .apb_done      (u_regs.u_front.apb_done),
    .jobq_full     (u_regs.u_front.jobq_full),
    .push_refused  (u_regs.u_front.push_refused),
    .integ_rb_valid(u_integ.rb_valid),
    .integ_rb_ready(u_integ.rb_ready),
    .integ_mw_valid(u_integ.mw_valid),
    .integ_mw_ready(u_integ.mw_ready),
    .job_start     (job_start),
    .job_clear     (job_clear),
    .job_run       (job_run),
    .abort_req     (abort_req),
    .stop_now      (u_ctl.stop_now),
    .frame_end     (u_ctl.frame_complete),
    .wd_expired    (u_ctl.wd_expired_reg),
    .first_row     (u_peak.first_row),
    .last_row      (u_peak.last_row),
    .single_row    (u_peak.single_row_reg),
    .filter        (u_peak.filter_reg),
    .s1_valid      (u_peak.s1_valid_reg),
    .s1_fused      (u_peak.s1_fused_reg),
    .s1_inner      (u_peak.s1_inner_reg),
    .s1_report     (u_peak.report),
    .s1_present    (u_peak.s1_present_reg),
    .s1_tie_wins   (u_peak.s1_tie_wins_reg),
    .s1_centre     (u_peak.s1_centre_reg),
    .s1_up_left    (u_peak.s1_power_reg[0]),
    .s1_up         (u_peak.s1_power_reg[1]),
    .s1_up_right   (u_peak.s1_power_reg[2]),
    .s1_left       (u_peak.s1_power_reg[3]),
    .s1_right      (u_peak.s1_power_reg[4]),
    .s1_down_left  (u_peak.s1_power_reg[5]),
    .s1_down       (u_peak.s1_power_reg[6]),
    .s1_down_right (u_peak.s1_power_reg[7]),
    .pk_valid      (pk_valid),
    .pk_noise_zero (pk_noise_zero),
    .pk_cut_zero   (pk_cut_zero),
    .dr_valid      (dr_valid),
    .dr_state      (dr_state),
    .dr_matched    (dr_matched),
    .list_overflow (dr_list_overflow),
    .table_overflow(dr_table_overflow)
);
