// Job sequencer rules

`include "anm_defs.vh"

module anm_ctl_chk (
    input logic                      clk,
    input logic                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the estimator, window, rank, size, interference and stagger fields are checked
    input logic [    `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      job_pending,
    input logic                      job_start,
    input logic                      job_clear,
    input logic                      unwind,
    input logic                      job_end,
    input logic [    `ANM_RES_W-1:0] end_status,
    input logic [ `ANM_CFGERR_W-1:0] cfg_err,
    input logic                      timeout,
    input logic                      ctl_busy,
    input logic                      job_run,
    input logic                      table_busy,
    input logic                      tbl_rd_en,
    input logic                      sh_wr_en,
    input logic                      kp_wr_en,
    input logic [`ANM_KP_ADDR_W-1:0] kp_wr_addr,
    input logic [     `ANM_KP_W-1:0] kp_wr_data,
    input logic                      rd0_cmd_valid,
    input logic                      rd0_cmd_ready,
    input logic [   `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input logic [  `ANM_BEATS_W-1:0] rd0_cmd_beats,
    input logic [   `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                      rd_idle,
    input logic                      wr_idle,
    input logic                      cm_idle,
    input logic                      map_row_ack,
    input logic                      intf_done,
    input logic [`ANM_DOPPLER_W-1:0] gen_row_reg,
    input logic [`ANM_DOPPLER_W-1:0] last_row_reg,
    input logic                      gen_row_last_reg,
    input logic                      st_check_done,
    input logic                      dres_idle
);

  // Job bookkeeping
  logic job_open;
  logic command_seen;
  logic run_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      command_seen <= 1'b0;
      run_seen <= 1'b0;
    end else begin
      if (job_start) begin
        job_open <= 1'b1;
        command_seen <= 1'b0;
        run_seen <= 1'b0;
      end else if (job_end) begin
        job_open <= 1'b0;
      end
      if (rd0_cmd_valid) begin
        command_seen <= 1'b1;
      end
      if (job_run) begin
        run_seen <= 1'b1;
      end
    end
  end

  // Start and end
  a_start_pending :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> job_pending)
  else $error("job_start without job_pending");

  a_start_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> !job_open)
  else $error("job_start while a job is open");

  a_end_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> job_open && !job_start)
  else $error("job_end without an open job");

  a_end_status :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> end_status != `ANM_RES_NONE)
  else $error("job_end with no status");

  a_cfg_err_config :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cfg_err != '0 |-> job_end && end_status == `ANM_RES_CONFIG)
  else $error("cfg_err outside a CONFIG job end");

  a_busy_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ctl_busy == job_open)
  else $error("ctl_busy does not match the open job");

  a_timeout_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) timeout |-> job_open)
  else $error("timeout outside a job");

  // Commands
  a_no_cmd_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |-> !rd0_cmd_valid)
  else $error("read command during unwind");

  a_no_cmd_table :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) table_busy |-> !rd0_cmd_valid)
  else $error("read command while the table copy runs");

  a_no_cmd_config :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_status == `ANM_RES_CONFIG |-> !command_seen && !rd0_cmd_valid)
  else $error("read command in a job with a config error");

  a_no_cmd_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !job_open |-> !rd0_cmd_valid)
  else $error("read command outside a job");

  a_copy_first :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd0_cmd_valid |-> !sh_wr_en && !kp_wr_en)
  else $error("read command before the shadow and k' writes finished");

  // A command is withdrawn only when the job starts to unwind
  a_cmd_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd0_cmd_valid && !rd0_cmd_ready |=> rd0_cmd_valid || unwind)
  else $error("read command dropped before ready");

  a_cmd_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd0_cmd_valid && !rd0_cmd_ready |=> unwind ||
      $stable(
      {rd0_cmd_addr, rd0_cmd_beats, rd0_cmd_tag}
  ))
  else $error("read command changed while stalled");

  // Run state: after the config check and the table copy, never while
  // unwinding, and left only by unwinding or by the job end
  a_run_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run |-> job_open && ctl_busy && !unwind && !table_busy && !sh_wr_en && !kp_wr_en &&
        !job_clear && !job_end)
  else $error("job_run outside the run state");

  a_run_leave :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $fell(job_run) |-> unwind || job_end)
  else $error("job_run fell without unwind or job end");

  a_cmd_in_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) rd0_cmd_valid |-> job_run)
  else $error("read command outside the run state");

  a_no_run_config :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_status == `ANM_RES_CONFIG |-> !run_seen)
  else $error("run state in a job with a config error");

  // The registered last-row flag matches the row it was set with
  a_row_last_flag :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run |-> gen_row_last_reg == (gen_row_reg == last_row_reg))
  else $error("last-row flag does not match the command row");

  // Pass 2 of a blanking job reads the maps back only once the column tests
  // are done and every map row of pass 1 is acknowledged
  logic blank_job_reg;
  logic intf_done_seen;
  int pass1_acks;

  wire cmd_mapbk = rd0_cmd_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK;
  wire [31:0] pass1_rows = 32'(job_cfg[`ANM_JOB_LOOKS]) * 32'(job_cfg[`ANM_JOB_DOPPLER]);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      blank_job_reg <= 1'b0;
      intf_done_seen <= 1'b0;
      pass1_acks <= 0;
    end else begin
      if (job_clear && !job_end) begin
        blank_job_reg <= (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);
      end
      // The previous job's level may still be high before the job's clear
      if (job_run && intf_done) begin
        intf_done_seen <= 1'b1;
      end
      if (map_row_ack) begin
        pass1_acks <= pass1_acks + 1;
      end
    end
  end

  a_pass2_gate :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      rd0_cmd_valid && cmd_mapbk && blank_job_reg |->
        intf_done_seen && 32'(pass1_acks) >= pass1_rows)
  else $error("pass-2 read-back before the column tests or the last map row ack of pass 1");

  a_intf_done_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_run && intf_done_seen |-> intf_done)
  else $error("intf_done fell within a job");

  // job_clear is one pulse at the check, and one more at the end of an unwound job
  logic clear_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      clear_seen <= 1'b0;
    end else if (job_clear) begin
      clear_seen <= 1'b1;
    end
  end

  a_clear_pulse :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear |=> !job_clear)
  else $error("job_clear longer than one cycle");

  a_clear_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_clear && !job_end |-> !clear_seen)
  else $error("second job_clear before the job end");

  // A stagger job copies and runs only once the fold check is done, and its
  // frame completes only once dres is idle
  wire stagger_job = job_cfg[`ANM_JOB_ST_MODE];

  a_fold_first :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      stagger_job && (sh_wr_en || kp_wr_en || job_run) |-> st_check_done)
  else $error("stagger job copied or ran before the fold check was done");

  a_dres_idle_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_status == `ANM_RES_DONE |-> dres_idle)
  else $error("job ended DONE with dres busy");

  // Table port
  a_table_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tbl_rd_en |-> table_busy)
  else $error("table read without table_busy");

  // k' table: entries n = 0 to 80 in order, each ceil(K*n/N) for a rank estimator
  localparam int KP_ENTRIES = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_TD + 1;

  int kp_writes;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      kp_writes <= 0;
    end else if (kp_wr_en) begin
      kp_writes <= kp_writes + 1;
    end
  end

  function automatic int kp_expected(input logic [`ANM_JOB_W-1:0] cfg, input int n);
    int est;
    int rank;
    int span;
    est  = int'(cfg[`ANM_JOB_EST]);
    rank = int'(cfg[`ANM_JOB_OSK]);
    span = 2 * int'(cfg[`ANM_JOB_TR]);
    if ((est == 7) || (est == 8)) span += 2 * int'(cfg[`ANM_JOB_TD]);
    if (span == 0) return 0;
    return (rank * n + span - 1) / span;
  endfunction

  wire [`ANM_EST_W-1:0] job_est = job_cfg[`ANM_JOB_EST];
  wire rank_job = (job_est >= `ANM_EST_OS) && (job_est <= `ANM_EST_CMLD2D);
  int kp_want;

  assign kp_want = kp_expected(job_cfg, int'(kp_wr_addr));

  a_kp_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      kp_wr_en |-> int'(kp_wr_addr) == kp_writes)
  else $error("k' entry %0d written out of order", $sampled(kp_wr_addr));

  a_kp_value :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      kp_wr_en && rank_job |-> int'(kp_wr_data) == kp_want)
  else $error("k' entry %0d is not ceil(K*n/N) = %0d", $sampled(kp_wr_addr), $sampled(kp_want));

  a_kp_length :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $rose(job_run) |-> kp_writes == KP_ENTRIES)
  else $error("run state after %0d k' entries, not %0d", $sampled(kp_writes), KP_ENTRIES);

  // Unwind
  a_unwind_drain :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $fell(unwind) |-> $past(rd_idle && wr_idle && cm_idle))
  else $error("unwind dropped with AXI or clutter map work outstanding");

  a_unwind_clear :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $fell(unwind) |-> job_clear && job_end)
  else $error("unwind ended without job_clear and job_end");

endmodule

bind anm_ctl anm_ctl_chk u_ctl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_cfg         (job_cfg),
    .job_pending     (job_pending),
    .job_start       (job_start),
    .job_clear       (job_clear),
    .unwind          (unwind),
    .job_end         (job_end),
    .end_status      (end_status),
    .cfg_err         (cfg_err),
    .timeout         (timeout),
    .ctl_busy        (ctl_busy),
    .job_run         (job_run),
    .table_busy      (table_busy),
    .tbl_rd_en       (tbl_rd_en),
    .sh_wr_en        (sh_wr_en),
    .kp_wr_en        (kp_wr_en),
    .kp_wr_addr      (kp_wr_addr),
    .kp_wr_data      (kp_wr_data),
    .rd0_cmd_valid   (rd0_cmd_valid),
    .rd0_cmd_ready   (rd0_cmd_ready),
    .rd0_cmd_addr    (rd0_cmd_addr),
    .rd0_cmd_beats   (rd0_cmd_beats),
    .rd0_cmd_tag     (rd0_cmd_tag),
    .rd_idle         (rd_idle),
    .wr_idle         (wr_idle),
    .cm_idle         (cm_idle),
    .map_row_ack     (map_row_ack),
    .intf_done       (intf_done),
    .gen_row_reg     (gen_row_reg),
    .last_row_reg    (last_row_reg),
    .gen_row_last_reg(gen_row_last_reg),
    .st_check_done   (st_check_done),
    .dres_idle       (dres_idle)
);
