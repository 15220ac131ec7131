// Job end bounds of the sequencer, the rules of the job-end proof

`include "anm_defs.vh"

module anm_ctl_bound_chk (
    input logic                  clk,
    input logic                  rst_n,
    input logic [`ANM_JOB_W-1:0] job_cfg,
    input logic                  job_pending,
    input logic [          31:0] watchdog_budget,
    input logic                  abort_req,
    input logic                  rd_err_valid,
    input logic                  wr_err_valid,
    input logic                  job_start,
    input logic                  unwind,
    input logic                  job_end,
    input logic [`ANM_RES_W-1:0] end_status,
    input logic                  rd0_cmd_valid,
    input logic                  rd_idle,
    input logic                  wr_idle,
    input logic                  int_idle,
    input logic                  rb_idle,
    input logic                  gth_idle
);

  // The proof adds the peer's drain latency to the sequencer's own share
  // checked here: the budget runs out at age B+1, unwinding starts by the
  // next cycle, and the job ends the cycle after the units are idle.
  localparam int STOP_LAG = 2;
  localparam int TABLE_DRAIN = 3;

  logic job_open;
  logic [2:0] job_age;
  logic budget_set;
  logic [31:0] watch;
  logic command_seen;
  logic stop_seen;
  logic [1:0] stop_age;
  logic [2:0] unwind_age;

  wire stop_event = job_open && (abort_req || rd_err_valid || wr_err_valid);
  wire all_idle = rd_idle && wr_idle && int_idle && rb_idle && gth_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      job_age <= '0;
      budget_set <= 1'b0;
      watch <= '0;
      command_seen <= 1'b0;
      stop_seen <= 1'b0;
      stop_age <= '0;
      unwind_age <= '0;
    end else begin
      if (job_start) begin
        job_open <= 1'b1;
      end else if (job_end) begin
        job_open <= 1'b0;
      end

      if (job_start) begin
        job_age <= 3'd1;
      end else if (job_open && job_age != 3'd7) begin
        job_age <= job_age + 1'b1;
      end

      if (job_start) begin
        budget_set <= (watchdog_budget != '0);
        watch <= watchdog_budget;
      end else if (job_open && watch != '0) begin
        watch <= watch - 1'b1;
      end

      if (job_start) begin
        command_seen <= 1'b0;
      end else if (rd0_cmd_valid) begin
        command_seen <= 1'b1;
      end

      if (job_start) begin
        stop_seen <= 1'b0;
        stop_age  <= '0;
      end else if (stop_event && !stop_seen) begin
        stop_seen <= 1'b1;
        stop_age  <= 2'd1;
      end else if (stop_seen && stop_age != 2'd3) begin
        stop_age <= stop_age + 1'b1;
      end

      if (!unwind) begin
        unwind_age <= '0;
      end else if (unwind_age != 3'd7) begin
        unwind_age <= unwind_age + 1'b1;
      end
    end
  end

  // Config errors visible without the size limits
  logic short_stride;

  always_comb begin
    logic [`ANM_STRIDE_W-1:0] stride;
    short_stride = 1'b0;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      stride = job_cfg[`ANM_JOB_RSTRIDE_LSB(l)+:`ANM_STRIDE_W];
      if (l < job_cfg[`ANM_JOB_LOOKS] && stride < `ANM_CELL_BYTES) begin
        short_stride = 1'b1;
      end
    end
  end

  wire [`ANM_ADDR_W-1:0] rec_base = job_cfg[`ANM_JOB_REC_BASE];
  wire [`ANM_ADDR_W-1:0] snap_base = job_cfg[`ANM_JOB_SNAP_BASE];

  wire job_bad = (job_cfg[`ANM_JOB_LOOKS] == 3'd0) || (job_cfg[`ANM_JOB_LOOKS] > `ANM_MAX_LOOKS) ||
      (job_cfg[`ANM_JOB_RANGE] == '0) || (job_cfg[`ANM_JOB_DOPPLER] == '0) ||
      (job_cfg[`ANM_JOB_CAP] == '0) || (job_cfg[`ANM_JOB_CAP] > `ANM_MAX_CAP) ||
      (job_cfg[`ANM_JOB_EST] == 3'd7) || (|rec_base[4:0]) || (|snap_base[4:0]) || short_stride;

  wire config_end = job_end && (end_status == `ANM_RES_CONFIG);

  // Watchdog
  a_watchdog_unwind :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && budget_set && watch == '0 |=> unwind || job_end || !job_open)
  else $error("watchdog budget spent and the job neither unwinding nor ended");

  // Abort and bus error
  a_stop_unwind :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && stop_seen && stop_age >= 2'(STOP_LAG) |-> unwind || job_end)
  else $error("abort or bus error and the job neither unwinding nor ended");

  // Drain
  a_drain_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      unwind && unwind_age >= 3'(TABLE_DRAIN) && all_idle |=> job_end)
  else $error("units idle while unwinding and the job did not end");

  // One end per start
  a_start_pending :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> job_pending)
  else $error("job_start without job_pending");

  a_start_closed :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> !job_open)
  else $error("job_start while a job is open");

  a_end_open :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> job_open)
  else $error("job_end with no job open");

  a_end_status :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> end_status != `ANM_RES_NONE)
  else $error("job_end with no status");

  // Config errors
  a_config_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      config_end |-> !command_seen && !rd0_cmd_valid && job_age == 3'd3)
  else $error("config error end late or after a read command");

  a_bad_job_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) job_open && job_bad |-> !rd0_cmd_valid)
  else $error("read command in a job that fails its config check");

  a_bad_job_not_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_open && job_bad && job_end |-> end_status != `ANM_RES_DONE)
  else $error("job that fails its config check ended DONE");

endmodule

bind anm_ctl anm_ctl_bound_chk u_ctl_bound_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_cfg        (job_cfg),
    .job_pending    (job_pending),
    .watchdog_budget(watchdog_budget),
    .abort_req      (abort_req),
    .rd_err_valid   (rd_err_valid),
    .wr_err_valid   (wr_err_valid),
    .job_start      (job_start),
    .unwind         (unwind),
    .job_end        (job_end),
    .end_status     (end_status),
    .rd0_cmd_valid  (rd0_cmd_valid),
    .rd_idle        (rd_idle),
    .wr_idle        (wr_idle),
    .int_idle       (int_idle),
    .rb_idle        (rb_idle),
    .gth_idle       (gth_idle)
);
