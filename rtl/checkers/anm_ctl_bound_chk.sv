// Job end bounds of the sequencer

`include "anm_defs.vh"

module anm_ctl_bound_chk #(
    parameter int MAX_RANGE    = `ANM_MAX_RANGE,
    parameter int MAX_DOPPLER  = `ANM_MAX_DOPPLER,
    parameter int TROW_ENTRIES = `ANM_TROW_ENTRIES,
    parameter int POOL_ENTRIES = `ANM_POOL_ENTRIES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic [   `ANM_JOB_W-1:0] job_cfg,
    input logic                     job_pending,
    input logic [             31:0] watchdog_budget,
    input logic                     abort_req,
    input logic                     rd_err_valid,
    input logic                     wr_err_valid,
    input logic                     job_start,
    input logic                     unwind,
    input logic                     job_end,
    input logic [   `ANM_RES_W-1:0] end_status,
    input logic [`ANM_CFGERR_W-1:0] cfg_err,
    input logic                     job_run,
    input logic                     rd0_cmd_valid,
    input logic                     rd0_cmd_ready,
    input logic [  `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                     map_row_ack,
    input logic                     rd_idle,
    input logic                     wr_idle,
    input logic                     int_idle,
    input logic                     rb_idle,
    input logic                     gth_idle,
    input logic                     cm_idle,
    input logic                     intf_done,
    input logic                     intf_idle,
    input logic                     dres_idle
);

  // The proof adds the peer's drain latency to the sequencer's own share
  // checked here: the budget runs out at age B+1, unwinding starts by the
  // next cycle, and the job ends the cycle after the units are idle.
  localparam int STOP_LAG = 2;
  localparam int TABLE_DRAIN = 3;

  logic job_open;
  logic budget_set;
  logic [31:0] watch;
  logic command_seen;
  logic stop_seen;
  logic [1:0] stop_age;
  logic [2:0] unwind_age;

  wire stop_event = job_open && (abort_req || rd_err_valid || wr_err_valid);
  wire all_idle = rd_idle && wr_idle && int_idle && rb_idle && gth_idle && cm_idle && intf_idle &&
      dres_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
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
      (job_cfg[`ANM_JOB_EST] > `ANM_EST_CMLD2D) || (|rec_base[4:0]) || (|snap_base[4:0]) ||
      short_stride;

  wire config_end = job_end && (end_status == `ANM_RES_CONFIG);

  // Every config check, recomputed from the job word with the limits of the
  // register map. Bit b is check b of CFG_ERR.
  function automatic logic [21:0] config_checks(input logic [`ANM_JOB_W-1:0] cfg);
    int looks, range_cells, doppler, tr, gr, td, gd, est, fuse_k, osk, cap, cmode, cshift, imode;
    bit pooled, cm_reads, cm_writes, stagger;
    logic [39:0] base;
    logic [31:0] stride;
    logic [21:0] bad;
    looks = int'(cfg[`ANM_JOB_LOOKS]);
    range_cells = int'(cfg[`ANM_JOB_RANGE]);
    doppler = int'(cfg[`ANM_JOB_DOPPLER]);
    tr = int'(cfg[`ANM_JOB_TR]);
    gr = int'(cfg[`ANM_JOB_GR]);
    td = int'(cfg[`ANM_JOB_TD]);
    gd = int'(cfg[`ANM_JOB_GD]);
    est = int'(cfg[`ANM_JOB_EST]);
    fuse_k = int'(cfg[`ANM_JOB_FUSE_K]);
    pooled = cfg[`ANM_JOB_POOLED];
    osk = int'(cfg[`ANM_JOB_OSK]);
    cap = int'(cfg[`ANM_JOB_CAP]);
    cmode = int'(cfg[`ANM_JOB_CM_MODE]);
    cshift = int'(cfg[`ANM_JOB_CM_SHIFT]);
    cm_reads = (cmode >= 2) && (cmode <= 4);
    cm_writes = (cmode >= 1) && (cmode <= 4);
    bad = '0;
    bad[0] = (looks == 0) || (looks > 4);
    bad[1] = (range_cells == 0) || (range_cells > MAX_RANGE);
    bad[2] = (doppler == 0) || (doppler > MAX_DOPPLER);
    bad[3] = (tr == 0) || (tr > 32) || (gr > 4) || (td > 8);
    bad[4] = range_cells < 2 * (tr + gr) + 1;
    bad[5] = 2 * (td + gd) + 1 > doppler;
    bad[6] = (est > 8);
    stagger = cfg[`ANM_JOB_ST_MODE];
    bad[7] = !pooled && !stagger && ((fuse_k == 0) || (fuse_k > looks));
    bad[8] = ((est == 5) || (est == 6)) && ((osk == 0) || (osk > 2 * tr));
    if ((est == 7) || (est == 8)) bad[8] = (osk == 0) || (osk > 2 * tr + 2 * td);
    bad[9] = (cap == 0) || (cap > 4096);
    base   = cfg[`ANM_JOB_REC_BASE];
    if (base[4:0] != 0) bad[10] = 1'b1;
    base = cfg[`ANM_JOB_SNAP_BASE];
    if (base[4:0] != 0) bad[10] = 1'b1;
    for (int l = 0; l < 4; l++) begin
      if (l < looks) begin
        base = cfg[`ANM_JOB_CUBE_BASE_LSB(l)+:40];
        if (base[4:0] != 0) bad[10] = 1'b1;
        base = cfg[`ANM_JOB_MAP_BASE_LSB(l)+:40];
        if (base[4:0] != 0) bad[10] = 1'b1;
        stride = cfg[`ANM_JOB_DSTRIDE_LSB(l)+:32];
        if (stride[4:0] != 0) bad[10] = 1'b1;
        stride = cfg[`ANM_JOB_RSTRIDE_LSB(l)+:32];
        if (stride[4:0] != 0) bad[10] = 1'b1;
        if (stride < 768) bad[11] = 1'b1;
        base = cfg[`ANM_JOB_CM_OUT_LSB(l)+:40];
        if (cm_writes && base[4:0] != 0) bad[14] = 1'b1;
        base = cfg[`ANM_JOB_CM_IN_LSB(l)+:40];
        if (cm_reads && base[4:0] != 0) bad[14] = 1'b1;
      end
    end
    bad[12] = (cmode > 4);
    bad[13] = cm_reads && ((cshift == 0) || (cshift > 8));
    imode = int'(cfg[`ANM_JOB_IF_MODE]);
    base = cfg[`ANM_JOB_IF_MASK];
    bad[15] = (imode == 3);
    bad[16] = (imode == 2) && (looks < 2);
    bad[17] = (imode != 0) && ((est == 3) || (pooled && (est != 0) && (est != 4)));
    bad[18] = (imode != 0) && (base[5:0] != 0);
    bad[19] = stagger && (looks < 2);
    bad[20] = stagger && pooled;
    bad[21] = stagger && (looks >= 2) && fold_alias(cfg);
    return bad;
  endfunction

  // Fold check: some h in 1 to 2M brings K_l(h) within 2*tau of 0 in every
  // look l = 1 to min(L, 4)-1, in units of 2^-16 bin modulo Q = D*2^16
  function automatic bit fold_alias(input logic [`ANM_JOB_W-1:0] cfg);
    longint q, limit, shift, fold, distance;
    int looks, folds;
    bit every;
    looks = int'(cfg[`ANM_JOB_LOOKS]);
    folds = int'(cfg[`ANM_JOB_ST_FOLDS]);
    q = longint'(cfg[`ANM_JOB_DOPPLER]) * 65536;
    limit = longint'(cfg[`ANM_JOB_ST_TAU]) * 4096;
    fold_alias = 1'b0;
    for (int h = 1; h <= 2 * folds; h++) begin
      every = 1'b1;
      for (int l = 1; l < `ANM_MAX_LOOKS; l++) begin
        if (l < looks) begin
          shift = (longint'(cfg[`ANM_JOB_DOPPLER]) * longint'(cfg[
          `ANM_JOB_ST_RHO(l)
          +:`ANM_RHO_W])) % q;
          fold = (longint'(h) * shift) % q;
          distance = (fold < q - fold) ? fold : q - fold;
          if (distance > limit) every = 1'b0;
        end
      end
      if (every) fold_alias = 1'b1;
    end
  endfunction

  // The fold check of a job with no Doppler rows has no modulus, so its bit
  // is not compared
  wire alias_defined = (job_cfg[`ANM_JOB_DOPPLER] != '0);
  wire [21:0] checks_compared = alias_defined ? 22'h3F_FFFF : ~(22'd1 << `ANM_CFGERR_SALIAS);
  wire [21:0] checks_expected = config_checks(job_cfg);
  wire stagger_job = job_cfg[`ANM_JOB_ST_MODE];
  wire [31:0] config_age = stagger_job ? 32'(3 + `ANM_ST_CHECK_CYCLES) : 32'd3;

  // Watchdog
  a_watchdog_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && budget_set && watch == '0 |=> unwind || job_end || !job_open)
  else $error("watchdog budget spent and the job neither unwinding nor ended");

  // Abort and bus error
  a_stop_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && stop_seen && stop_age >= 2'(STOP_LAG) |-> unwind || job_end)
  else $error("abort or bus error and the job neither unwinding nor ended");

  // Drain
  a_drain_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind && unwind_age >= 3'(TABLE_DRAIN) && all_idle |=> job_end)
  else $error("units idle while unwinding and the job did not end");

  // One end per start
  a_start_pending :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> job_pending)
  else $error("job_start without job_pending");

  a_start_closed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> !job_open)
  else $error("job_start while a job is open");

  a_end_open :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> job_open)
  else $error("job_end with no job open");

  a_end_status :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> end_status != `ANM_RES_NONE)
  else $error("job_end with no status");

  // Config errors
  a_bad_job_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && job_bad |-> !rd0_cmd_valid)
  else $error("read command in a job that fails its config check");

  a_config_bits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end |-> (cfg_err & checks_compared) == (checks_expected & checks_compared) &&
          cfg_err != '0)
  else
    $error(
        "CFG_ERR %h at a CONFIG end, the checks give %h",
        $sampled(
            cfg_err
        ),
        $sampled(
            checks_expected
        )
    );

  a_clean_not_config :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && checks_expected == '0 |-> end_status != `ANM_RES_CONFIG)
  else $error("job that passes every config check ended CONFIG");

  a_failed_not_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && checks_expected != '0 |-> end_status != `ANM_RES_DONE)
  else $error("job that fails a config check ended DONE");

  a_failed_no_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && checks_expected != '0 |-> !job_run && !rd0_cmd_valid)
  else $error("job that fails a config check reached the run state");

  a_bad_job_not_done :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && job_bad && job_end |-> end_status != `ANM_RES_DONE)
  else $error("job that fails its config check ended DONE");

  // DONE bound. The proof bounds a job that nothing stops by
  //   4 + Tcopy + (C+1)(Ncube + 2WL) + (A+1) L min(2W, D) + E + 3
  // cycles, and a blanking job by
  //   4 + Tcopy + (C+1)(Ncube + (D+2W)L) + (A+1) L D + Ttest + E + 3
  // with Ttest = LR + 26, where C, A and E are the longest command wait, the
  // longest gap between map row acks while one is owed, and the frame drain
  // after the last read-back command. Here we measure C, A and E in the run
  // and check the same bound at every DONE end. The proof assumes that the
  // column tests end within Ttest of the last map row ack of pass 1, and we
  // check that too.
  localparam int KP_ENTRIES = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_TD + 1;

  logic [31:0] age;
  logic [31:0] cmd_wait;
  logic [31:0] cmd_wait_max;
  logic [31:0] acks_owed;
  logic [31:0] ack_gap;
  logic [31:0] ack_gap_max;
  logic [31:0] readbacks;
  logic [31:0] last_readback_age;

  wire cmd_fire = rd0_cmd_valid && rd0_cmd_ready;
  wire cmd_mapbk = rd0_cmd_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK;
  wire [2:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire [4:0] half_sum = {1'b0, job_cfg[`ANM_JOB_TD]} + {3'd0, job_cfg[`ANM_JOB_GD]};
  wire [31:0] window_rows = (half_sum == 5'd0) ? 32'd1 : 32'(half_sum);
  wire blank_job = (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);
  wire [31:0] pass1_rows = 32'(job_looks) * 32'(job_cfg[`ANM_JOB_DOPPLER]);
  wire [31:0] test_time = 32'(job_looks) * 32'(job_cfg[`ANM_JOB_RANGE]) + 32'd26;
  wire [31:0] readback_rows = blank_job ? 32'(job_cfg[`ANM_JOB_DOPPLER]) + 2 * window_rows :
      2 * window_rows;
  wire last_look_readback = cmd_fire && cmd_mapbk &&
      ({1'b0, rd0_cmd_tag[`ANM_RTAG_LOOK]} == job_looks - 3'd1);

  // The age is 1 in the cycle after job_start, as in the proof
  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      age <= 32'd1;
      cmd_wait <= '0;
      cmd_wait_max <= '0;
      acks_owed <= '0;
      ack_gap <= '0;
      ack_gap_max <= '0;
      readbacks <= '0;
      last_readback_age <= '0;
    end else if (job_open) begin
      age <= age + 1'b1;

      cmd_wait <= (rd0_cmd_valid && !rd0_cmd_ready) ? cmd_wait + 1'b1 : '0;
      if (rd0_cmd_valid && !rd0_cmd_ready && cmd_wait + 1'b1 > cmd_wait_max) begin
        cmd_wait_max <= cmd_wait + 1'b1;
      end

      acks_owed <= acks_owed + 32'(cmd_fire && !cmd_mapbk && rd0_cmd_tag[`ANM_RTAG_ROW_END]) -
          32'(map_row_ack);
      ack_gap <= (acks_owed != '0 && !map_row_ack) ? ack_gap + 1'b1 : '0;
      if (acks_owed != '0 && !map_row_ack && ack_gap + 1'b1 > ack_gap_max) begin
        ack_gap_max <= ack_gap + 1'b1;
      end

      if (last_look_readback) begin
        readbacks <= readbacks + 1'b1;
        last_readback_age <= age;
      end
    end
  end

  function automatic logic [31:0] done_bound(input logic [`ANM_JOB_W-1:0] cfg,
                                             input logic [31:0] rows, input logic [31:0] wait_max,
                                             input logic [31:0] gap_max, input logic [31:0] drain);
    logic [31:0] looks;
    logic [31:0] range_cells;
    logic [31:0] doppler;
    logic [31:0] copy;
    logic [31:0] row_commands;
    logic [31:0] ack_rows;
    logic [31:0] readback_runs;
    logic [31:0] tests;
    looks = 32'(cfg[`ANM_JOB_LOOKS]);
    range_cells = 32'(cfg[`ANM_JOB_RANGE]);
    doppler = 32'(cfg[`ANM_JOB_DOPPLER]);
    copy = 32'(TROW_ENTRIES + 3) + (cfg[`ANM_JOB_POOLED] ? 32'(POOL_ENTRIES) : 32'd0);
    if (copy < 32'(KP_ENTRIES + 1)) copy = 32'(KP_ENTRIES + 1);
    if (cfg[`ANM_JOB_ST_MODE]) copy += 32'(`ANM_ST_CHECK_CYCLES);
    row_commands = '0;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      if (32'(l) < looks) begin
        row_commands += (cfg[
        `ANM_JOB_RSTRIDE_LSB(l)
        +:`ANM_STRIDE_W] == `ANM_CELL_BYTES) ? 32'd1 : range_cells;
      end
    end
    ack_rows = (2 * rows < doppler) ? 2 * rows : doppler;
    readback_runs = 2 * rows * looks;
    tests = '0;
    if (cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF) begin
      ack_rows = doppler;
      readback_runs = (doppler + 2 * rows) * looks;
      tests = looks * range_cells + 32'd26;
    end
    done_bound = 32'd4 + copy + (wait_max + 1) * (row_commands * doppler + readback_runs) +
        (gap_max + 1) * looks * ack_rows + tests + drain + 32'd3;
  endfunction

  wire done_end = job_end && end_status == `ANM_RES_DONE;
  wire [31:0] frame_drain = (age > last_readback_age + 32'd1) ? age - last_readback_age - 32'd2 : '0;

  a_ack_owed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      map_row_ack |-> job_open && acks_owed != '0)
  else $error("map row ack with no map row owed");

  a_done_readbacks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      done_end |-> readbacks == readback_rows)
  else
    $error(
        "DONE job ended with %0d of %0d read-back rows",
        $sampled(
            readbacks
        ),
        $sampled(
            readback_rows
        )
    );

  // Column tests of a blanking job, until the job starts to unwind
  logic [31:0] acks_seen;
  logic [31:0] last_ack_age;
  logic unwound;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      acks_seen <= '0;
      last_ack_age <= '0;
      unwound <= 1'b0;
    end else begin
      if (map_row_ack) begin
        acks_seen <= acks_seen + 1'b1;
        last_ack_age <= age;
      end
      if (unwind) unwound <= 1'b1;
    end
  end

  a_test_time :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && blank_job && !unwind && !unwound && acks_seen == pass1_rows && !intf_done |->
        age < last_ack_age + test_time)
  else
    $error(
        "column tests still running %0d cycles after the last map row ack of pass 1",
        $sampled(
            age - last_ack_age
        )
    );

  a_done_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done_end |-> age <= done_bound(
      job_cfg, window_rows, cmd_wait_max, ack_gap_max, frame_drain
  ))
  else $error("DONE job ended past its bound");

  // A config error ends the job at the check, or after the fold check of a
  // stagger job
  a_config_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      config_end |-> !command_seen && !rd0_cmd_valid && age == config_age)
  else $error("config error end late or after a read command");

  // Watchdog, abort and bus error bounds: B + drain + 3 from the start, and
  // drain + 3 from the first abort or error, with the drain measured here as
  // the unwind cycles until every unit is idle (at least 4, as in the proof)
  logic [31:0] stop_at;
  logic [31:0] unwind_at;
  logic [31:0] drain;
  logic first_stop_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      stop_at <= '0;
      unwind_at <= '0;
      drain <= 32'd4;
      first_stop_seen <= 1'b0;
    end else begin
      if (stop_event && !first_stop_seen) begin
        first_stop_seen <= 1'b1;
        stop_at <= age;
      end
      if (unwind && unwind_age == '0) unwind_at <= age;
      if (unwind && !all_idle && age - unwind_at + 1'b1 > drain) drain <= age - unwind_at + 1'b1;
    end
  end

  logic [31:0] budget_used;
  always_ff @(posedge clk) if (job_start) budget_used <= watchdog_budget;

  a_timeout_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_status == `ANM_RES_TIMEOUT |-> {1'b0, age} <= {1'b0, budget_used} + drain + 3)
  else $error("TIMEOUT job ended past its bound");

  a_stop_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && (end_status == `ANM_RES_ABORTED || end_status == `ANM_RES_BUS) |->
        first_stop_seen && age <= stop_at + drain + 3)
  else $error("ABORTED or BUS job ended past its bound");

endmodule

bind anm_ctl anm_ctl_bound_chk #(
    .MAX_RANGE   (MAX_RANGE),
    .MAX_DOPPLER (MAX_DOPPLER),
    .TROW_ENTRIES(TROW_ENTRIES),
    .POOL_ENTRIES(POOL_ENTRIES)
) u_ctl_bound_chk (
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
    .cfg_err        (cfg_err),
    .job_run        (job_run),
    .rd0_cmd_valid  (rd0_cmd_valid),
    .rd0_cmd_ready  (rd0_cmd_ready),
    .rd0_cmd_tag    (rd0_cmd_tag),
    .map_row_ack    (map_row_ack),
    .rd_idle        (rd_idle),
    .wr_idle        (wr_idle),
    .int_idle       (int_idle),
    .rb_idle        (rb_idle),
    .gth_idle       (gth_idle),
    .cm_idle        (cm_idle),
    .intf_done      (intf_done),
    .intf_idle      (intf_idle),
    .dres_idle      (dres_idle)
);
