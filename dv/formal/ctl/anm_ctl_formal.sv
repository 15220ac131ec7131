// Job end proofs of the sequencer

`include "anm_defs.vh"

module anm_ctl_formal #(
    // PROGRESS = 0 keeps only the drain assumption, so scan, gather and the
    // AXI peer may stall the frame for ever and the watchdog has to end the
    // job. PROGRESS = 1 adds progress on the normal path. REACH picks the
    // goal of a reach run and turns the properties off.
    parameter PROGRESS = 0,
    parameter REACH = 0,
    // A frame of at most 4 cells by 3 rows keeps the run short, and every
    // valid job then has W = 1. The k' table proof raises both, so that the
    // span checks let Tr and Td reach their limits.
    parameter MAX_RANGE = 4,
    parameter MAX_DOPPLER = 3
) (
    input logic clk,

    // Free stimulus
    input logic                     job_pending_in,
    input logic [             31:0] budget_in,
    input logic                     abort_in,
    input logic                     rd_err_in,
    input logic                     wr_err_in,
    input logic                     cmd_ready_in,
    input logic                     map_row_ack_in,
    input logic                     scan_done_in,
    input logic                     frame_done_in,
    input logic                     intf_done_in,
    input logic [              7:0] idle_in,
    input logic                     alias_in,
    input logic [`ANM_TENTRY_W-1:0] table_data_in,

    // Job fields, sampled at job_start
    input logic [ 2:0] looks_in,
    input logic [ 3:0] est_in,
    input logic [ 2:0] fuse_k_in,
    input logic        pooled_in,
    input logic [ 9:0] range_in,
    input logic [ 8:0] doppler_in,
    input logic [ 5:0] tr_in,
    input logic [ 2:0] gr_in,
    input logic [ 3:0] td_in,
    input logic [ 1:0] gd_in,
    input logic [ 6:0] osk_in,
    input logic [12:0] cap_in,
    input logic [ 7:0] stride_in,
    input logic        misaligned_in,
    input logic [ 2:0] cm_mode_in,
    input logic [ 3:0] cm_shift_in,
    input logic [ 3:0] cm_in_misaligned_in,
    input logic [ 3:0] cm_out_misaligned_in,
    input logic [ 1:0] imode_in,
    input logic        mask_misaligned_in,
    input logic        stagger_in
);

  localparam int LOOKS = `ANM_MAX_LOOKS;

  // Table copy lengths of the proof build: a threshold row of 32 entries and
  // a pooled region of 64, so both outlast the 81 k' entries when pooled
  localparam int TROW_ENTRIES = 32;
  localparam int POOL_ENTRIES = 64;
  localparam int KP_ENTRIES = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_TD + 1;

  // Environment latencies in cycles
  localparam int D_AXI = 4;
  localparam int CMD_WAIT = 2;
  localparam int ACK_WAIT = 4;
  localparam int DONE_WAIT = 4;
  // The column tests end within T_TEST = L*R + TEST_SLACK cycles of the last
  // pass-1 word, which comes before the last map row ack
  localparam int TEST_SLACK = 26;
  // The fold check of a stagger job ends this many cycles after job_clear
  localparam int FOLD_CYCLES = `ANM_ST_CHECK_CYCLES;

  // Bounds under proof. After an abort or bus error the job ends within
  // DRAIN cycles, where a stop in the load cycle is the slowest by one. With
  // a budget B the job ends within B + D_AXI + 3 cycles of job_start, which
  // is WATCHDOG_DRAIN cycles after the budget runs out.
  localparam int DRAIN = D_AXI + 3;
  localparam int WATCHDOG_DRAIN = D_AXI + 2;

  // Reset in the first cycle only. Every register of the sequencer that has
  // no reset starts from any value.
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Job shadow: new fields appear the cycle after job_start and hold until
  // the next job_start
  logic [2:0] looks_reg;
  logic [3:0] est_reg;
  logic [2:0] fuse_k_reg;
  logic pooled_reg;
  logic [9:0] range_reg;
  logic [8:0] doppler_reg;
  logic [5:0] tr_reg;
  logic [2:0] gr_reg;
  logic [3:0] td_reg;
  logic [1:0] gd_reg;
  logic [6:0] osk_reg;
  logic [12:0] cap_reg;
  logic [7:0] stride_reg;
  logic misaligned_reg;
  logic [2:0] cm_mode_reg;
  logic [3:0] cm_shift_reg;
  logic [3:0] cm_in_misaligned_reg;
  logic [3:0] cm_out_misaligned_reg;
  logic [1:0] imode_reg;
  logic mask_misaligned_reg;
  logic stagger_reg;

  wire job_start;

  always_ff @(posedge clk) begin
    if (job_start) begin
      looks_reg             <= looks_in;
      est_reg               <= est_in;
      fuse_k_reg            <= fuse_k_in;
      pooled_reg            <= pooled_in;
      range_reg             <= range_in;
      doppler_reg           <= doppler_in;
      tr_reg                <= tr_in;
      gr_reg                <= gr_in;
      td_reg                <= td_in;
      gd_reg                <= gd_in;
      osk_reg               <= osk_in;
      cap_reg               <= cap_in;
      stride_reg            <= stride_in;
      misaligned_reg        <= misaligned_in;
      cm_mode_reg           <= cm_mode_in;
      cm_shift_reg          <= cm_shift_in;
      cm_in_misaligned_reg  <= cm_in_misaligned_in;
      cm_out_misaligned_reg <= cm_out_misaligned_in;
      imode_reg             <= imode_in;
      mask_misaligned_reg   <= mask_misaligned_in;
      stagger_reg           <= stagger_in;
    end
  end

  // Addresses play no part in the sequencing, so the bases are zero and only
  // the range stride of each look is chosen: packed (768), one run per cell
  // (1024) or too short (32). The misaligned flag sets bit 0 of the record base.
  // A clutter base is 32 (aligned) or 48 (misaligned by its highest checked bit).
  // The mask base is 64 (aligned) or 96 (misaligned by its highest checked bit).
  function automatic logic [31:0] range_stride(input logic [1:0] choice);
    case (choice)
      2'd0:    range_stride = 32'd768;
      2'd2:    range_stride = 32'd32;
      default: range_stride = 32'd1024;
    endcase
  endfunction

  logic [`ANM_JOB_W-1:0] job_cfg;

  always_comb begin
    job_cfg = '0;
    job_cfg[`ANM_JOB_LOOKS] = looks_reg;
    job_cfg[`ANM_JOB_EST] = est_reg;
    job_cfg[`ANM_JOB_FUSE_K] = fuse_k_reg;
    job_cfg[`ANM_JOB_POOLED] = pooled_reg;
    job_cfg[`ANM_JOB_RANGE] = range_reg;
    job_cfg[`ANM_JOB_DOPPLER] = doppler_reg;
    job_cfg[`ANM_JOB_TR] = tr_reg;
    job_cfg[`ANM_JOB_GR] = gr_reg;
    job_cfg[`ANM_JOB_TD] = td_reg;
    job_cfg[`ANM_JOB_GD] = gd_reg;
    job_cfg[`ANM_JOB_OSK] = osk_reg;
    job_cfg[`ANM_JOB_CAP] = cap_reg;
    job_cfg[`ANM_JOB_REC_BASE] = {39'd0, misaligned_reg};
    for (int l = 0; l < LOOKS; l++) begin
      job_cfg[`ANM_JOB_DSTRIDE_LSB(l)+:32] = 32'd4096;
      job_cfg[`ANM_JOB_RSTRIDE_LSB(l)+:32] = range_stride(stride_reg[2*l+:2]);
      job_cfg[`ANM_JOB_CM_IN_LSB(l)+:40]   = {34'd0, 1'b1, cm_in_misaligned_reg[l], 4'd0};
      job_cfg[`ANM_JOB_CM_OUT_LSB(l)+:40]  = {34'd0, 1'b1, cm_out_misaligned_reg[l], 4'd0};
    end
    job_cfg[`ANM_JOB_CM_MODE]  = cm_mode_reg;
    job_cfg[`ANM_JOB_CM_SHIFT] = cm_shift_reg;
    job_cfg[`ANM_JOB_IF_MODE]  = imode_reg;
    job_cfg[`ANM_JOB_IF_MASK]  = {33'd0, 1'b1, mask_misaligned_reg, 5'd0};
    job_cfg[`ANM_JOB_ST_MODE]  = stagger_reg;
  end

  // dres fold check: done exactly FOLD_CYCLES cycles after job_clear and
  // until the next one, with a free verdict
  logic [4:0] fold_wait_reg;
  wire job_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fold_wait_reg <= '0;
    end else if (job_clear) begin
      fold_wait_reg <= 5'd1;
    end else if (fold_wait_reg != '0 && fold_wait_reg != 5'(FOLD_CYCLES)) begin
      fold_wait_reg <= fold_wait_reg + 1'b1;
    end
  end

  wire st_check_done = (fold_wait_reg == 5'(FOLD_CYCLES));

  // Design
  wire unwind;
  wire job_end;
  wire [`ANM_RES_W-1:0] end_status;
  wire [`ANM_CFGERR_W-1:0] cfg_err;
  wire timeout;
  wire ctl_busy;
  wire ctl_unwinding;
  wire job_run;
  wire table_busy;
  wire tbl_rd_en;
  wire [`ANM_TADDR_W-1:0] tbl_rd_addr;
  wire sh_wr_en;
  wire sh_wr_pooled;
  wire [8:0] sh_wr_addr;
  wire [`ANM_TENTRY_W-1:0] sh_wr_data;
  wire kp_wr_en;
  wire [`ANM_KP_ADDR_W-1:0] kp_wr_addr;
  wire [`ANM_KP_W-1:0] kp_wr_data;
  wire rd0_cmd_valid;
  wire [`ANM_ADDR_W-1:0] rd0_cmd_addr;
  wire [`ANM_BEATS_W-1:0] rd0_cmd_beats;
  wire [`ANM_RTAG_W-1:0] rd0_cmd_tag;

  anm_ctl #(
      .MAX_RANGE   (MAX_RANGE),
      .MAX_DOPPLER (MAX_DOPPLER),
      .TROW_ENTRIES(TROW_ENTRIES),
      .POOL_ENTRIES(POOL_ENTRIES)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_cfg        (job_cfg),
      .job_pending    (job_pending_in),
      .watchdog_budget(budget_in),
      .abort_req      (abort_in),
      .job_start      (job_start),
      .job_clear      (job_clear),
      .unwind         (unwind),
      .job_end        (job_end),
      .end_status     (end_status),
      .cfg_err        (cfg_err),
      .timeout        (timeout),
      .ctl_busy       (ctl_busy),
      .ctl_unwinding  (ctl_unwinding),
      .job_run        (job_run),
      .table_busy     (table_busy),
      .tbl_rd_en      (tbl_rd_en),
      .tbl_rd_addr    (tbl_rd_addr),
      .tbl_rd_data    (table_data_in),
      .sh_wr_en       (sh_wr_en),
      .sh_wr_pooled   (sh_wr_pooled),
      .sh_wr_addr     (sh_wr_addr),
      .sh_wr_data     (sh_wr_data),
      .kp_wr_en       (kp_wr_en),
      .kp_wr_addr     (kp_wr_addr),
      .kp_wr_data     (kp_wr_data),
      .rd0_cmd_valid  (rd0_cmd_valid),
      .rd0_cmd_ready  (cmd_ready_in),
      .rd0_cmd_addr   (rd0_cmd_addr),
      .rd0_cmd_beats  (rd0_cmd_beats),
      .rd0_cmd_tag    (rd0_cmd_tag),
      .map_row_ack    (map_row_ack_in),
      .scan_done      (scan_done_in),
      .frame_done     (frame_done_in),
      .rd_err_valid   (rd_err_in),
      .wr_err_valid   (wr_err_in),
      .rd_idle        (idle_in[0]),
      .wr_idle        (idle_in[1]),
      .int_idle       (idle_in[2]),
      .rb_idle        (idle_in[3]),
      .gth_idle       (idle_in[4]),
      .cm_idle        (idle_in[5]),
      .intf_done      (intf_done_in),
      .intf_idle      (idle_in[6]),
      .st_check_done  (st_check_done),
      .st_alias       (alias_in),
      .dres_idle      (idle_in[7])
  );

  // Job bookkeeping. A job is open from the cycle after job_start up to and
  // including its job_end cycle. Our watchdog copy counts down in step
  // with the design's own, so the induction can tie the two bit for bit.
  logic job_open_reg;
  logic [2:0] job_age_reg;
  logic [15:0] age_reg;
  logic [31:0] budget_reg;
  logic budget_set_reg;
  logic [31:0] watch_reg;
  logic [3:0] overrun_reg;
  logic command_seen_reg;
  logic run_seen_reg;
  logic stop_seen_reg;
  logic [3:0] stop_age_reg;
  logic [2:0] unwind_age_reg;

  // An abort or bus error in the job_start cycle belongs to no running job
  wire stop_event = job_open_reg && (abort_in || rd_err_in || wr_err_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg <= 1'b0;
      job_age_reg <= '0;
      age_reg <= '0;
      budget_set_reg <= 1'b0;
      watch_reg <= '0;
      overrun_reg <= '0;
      command_seen_reg <= 1'b0;
      run_seen_reg <= 1'b0;
      stop_seen_reg <= 1'b0;
      stop_age_reg <= '0;
      unwind_age_reg <= '0;
    end else begin
      if (job_start) begin
        job_open_reg <= 1'b1;
      end else if (job_end) begin
        job_open_reg <= 1'b0;
      end

      if (job_start) begin
        job_age_reg <= 3'd1;
      end else if (job_open_reg && job_age_reg != 3'd7) begin
        job_age_reg <= job_age_reg + 1'b1;
      end

      if (job_start) begin
        age_reg <= 16'd1;
        budget_reg <= budget_in;
      end else if (job_open_reg && age_reg != 16'hFFFF) begin
        age_reg <= age_reg + 1'b1;
      end

      // watch_reg reaches zero B cycles after the first cycle of the job
      if (job_start) begin
        budget_set_reg <= (budget_in != '0);
        watch_reg <= budget_in;
        overrun_reg <= '0;
      end else if (job_open_reg) begin
        if (watch_reg != '0) begin
          watch_reg <= watch_reg - 1'b1;
        end else if (overrun_reg != 4'hF) begin
          overrun_reg <= overrun_reg + 1'b1;
        end
      end

      if (job_start) begin
        command_seen_reg <= 1'b0;
      end else if (rd0_cmd_valid) begin
        command_seen_reg <= 1'b1;
      end

      if (job_start) begin
        run_seen_reg <= 1'b0;
      end else if (job_run) begin
        run_seen_reg <= 1'b1;
      end

      if (job_start) begin
        stop_seen_reg <= 1'b0;
        stop_age_reg  <= '0;
      end else if (stop_event && !stop_seen_reg) begin
        stop_seen_reg <= 1'b1;
        stop_age_reg  <= 4'd1;
      end else if (stop_seen_reg && stop_age_reg != 4'hF) begin
        stop_age_reg <= stop_age_reg + 1'b1;
      end

      if (!unwind) begin
        unwind_age_reg <= '0;
      end else if (unwind_age_reg != 3'd7) begin
        unwind_age_reg <= unwind_age_reg + 1'b1;
      end
    end
  end

  // Conditions of the previous cycle for the one-cycle rules
  logic spent_prev_reg;
  logic drained_prev_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spent_prev_reg   <= 1'b0;
      drained_prev_reg <= 1'b0;
    end else begin
      spent_prev_reg   <= job_open_reg && budget_set_reg && watch_reg == '0;
      drained_prev_reg <= unwind && unwind_age_reg >= 3'd3 && (&idle_in);
    end
  end

  // Environment on every path
  //   Drain: once unwind has been high for D_AXI cycles, every unit is idle.
  //   This is the AXI peer answering each outstanding burst within its
  //   latency, and integ, rowbuf and gather stopping as they are told.
  wire all_idle = &idle_in;

  always_comb begin
    if (unwind && unwind_age_reg >= 3'(D_AXI)) begin
      assume (all_idle);
    end
  end

  // Environment on the normal path (PROGRESS = 1)
  //   A command is accepted after at most CMD_WAIT cycles of waiting.
  //   map_row_ack comes only for a cube look row already issued, and an
  //   owed ack comes within ACK_WAIT cycles.
  //   Within DONE_WAIT cycles of the last read-back command, scan_done,
  //   frame_done and every idle are high and stay high.
  //   In a blanking job intf_done is high T_TEST cycles after the last of
  //   the L*D map row acks of pass 1 at the latest.
  logic [3:0] cmd_wait_reg;
  logic [6:0] acks_owed_reg;
  logic [3:0] ack_wait_reg;
  logic [5:0] readback_rows_reg;
  logic [3:0] done_wait_reg;
  logic [6:0] acks_seen_reg;
  logic [8:0] test_wait_reg;
  logic intf_done_seen_reg;

  wire cmd_fire = rd0_cmd_valid && cmd_ready_in;
  wire cmd_mapbk = (rd0_cmd_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK);
  wire cmd_row_end = rd0_cmd_tag[`ANM_RTAG_ROW_END];
  wire [1:0] cmd_look = rd0_cmd_tag[`ANM_RTAG_LOOK];
  wire cube_row_issued = cmd_fire && !cmd_mapbk && cmd_row_end;
  wire last_look_readback = cmd_fire && cmd_mapbk && ({1'b0, cmd_look} == looks_reg - 3'd1);
  wire [4:0] half_sum = {1'b0, td_reg} + {3'd0, gd_reg};
  wire [4:0] window_rows = (half_sum == 5'd0) ? 5'd1 : half_sum;
  wire blank_job = (imode_reg != 2'd0);
  wire [5:0] readback_total = blank_job ? 6'(doppler_reg) + {window_rows, 1'b0} :
      {window_rows, 1'b0};
  wire commands_done = (readback_rows_reg == readback_total);

  // Pass 1 rows and the test time, exact for the sizes where the progress
  // rules apply (R at most 16, D at most 17)
  wire [6:0] pass1_rows = 7'({2'd0, looks_reg} * doppler_reg[4:0]);
  wire [9:0] test_time = 10'({2'd0, looks_reg} * range_reg[4:0]) + 10'(TEST_SLACK);
  wire acks_saturated = (acks_seen_reg == 7'h7F);
  wire pass1_acked = blank_job && (acks_seen_reg == pass1_rows);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      cmd_wait_reg <= '0;
      acks_owed_reg <= '0;
      ack_wait_reg <= '0;
      readback_rows_reg <= '0;
      done_wait_reg <= '0;
      acks_seen_reg <= '0;
      test_wait_reg <= '0;
      intf_done_seen_reg <= 1'b0;
    end else begin
      cmd_wait_reg  <= (rd0_cmd_valid && !cmd_ready_in) ? cmd_wait_reg + 1'b1 : '0;

      acks_owed_reg <= acks_owed_reg + {6'd0, cube_row_issued} - {6'd0, map_row_ack_in};
      ack_wait_reg  <= (acks_owed_reg != '0 && !map_row_ack_in) ? ack_wait_reg + 1'b1 : '0;

      if (last_look_readback && !commands_done) begin
        readback_rows_reg <= readback_rows_reg + 1'b1;
      end
      if (commands_done && done_wait_reg != 4'hF) begin
        done_wait_reg <= done_wait_reg + 1'b1;
      end

      if (map_row_ack_in && !acks_saturated) begin
        acks_seen_reg <= acks_seen_reg + 1'b1;
      end
      if (pass1_acked && test_wait_reg != 9'h1FF) begin
        test_wait_reg <= test_wait_reg + 1'b1;
      end
      if (job_open_reg && intf_done_in) begin
        intf_done_seen_reg <= 1'b1;
      end
    end
  end

  // intf_done is a level: once high in a job it stays high to the job end
  always_comb begin
    if (job_open_reg && intf_done_seen_reg) begin
      assume (intf_done_in);
    end
  end

  generate
    if (PROGRESS != 0) begin : g_progress
      always_comb begin
        if (cmd_wait_reg >= 4'(CMD_WAIT)) begin
          assume (cmd_ready_in);
        end
        if (acks_owed_reg == '0) begin
          assume (!map_row_ack_in);
        end
        if (ack_wait_reg >= 4'(ACK_WAIT)) begin
          assume (map_row_ack_in);
        end
        if (commands_done && done_wait_reg >= 4'(DONE_WAIT)) begin
          assume (scan_done_in && frame_done_in && all_idle);
        end
        if (pass1_acked && {1'b0, test_wait_reg} + 10'd1 >= test_time) begin
          assume (intf_done_in);
        end
      end
    end
  endgenerate

  // Config errors the wrapper can see for itself: looks, sizes, cap,
  // estimators 9 to 15, an OS rank out of 1 to N, a short stride on a used
  // look, the misaligned record base, and the clutter mode, shift and base
  // alignment
  logic short_stride;
  logic cm_misaligned;

  wire  cm_reads = (cm_mode_reg >= 3'd2) && (cm_mode_reg <= 3'd4);
  wire  cm_writes = (cm_mode_reg >= 3'd1) && (cm_mode_reg <= 3'd4);

  always_comb begin
    short_stride  = 1'b0;
    cm_misaligned = 1'b0;
    for (int l = 0; l < LOOKS; l++) begin
      if (l < looks_reg && stride_reg[2*l+:2] == 2'd2) short_stride = 1'b1;
      if (l < looks_reg && ((cm_reads && cm_in_misaligned_reg[l]) ||
                            (cm_writes && cm_out_misaligned_reg[l]))) begin
        cm_misaligned = 1'b1;
      end
    end
  end

  wire cm_bad = (cm_mode_reg > 3'd4) || (cm_reads && (cm_shift_reg == '0 || cm_shift_reg > 4'd8)) ||
      cm_misaligned;

  // OS rank: N is 2*Tr, or 2*Tr+2*Td for OS2D and CMLD2D
  wire rank_job = (est_reg >= 4'd5) && (est_reg <= 4'd8);
  wire two_d_job = (est_reg == 4'd7) || (est_reg == 4'd8);
  wire [7:0] rank_span = {1'b0, tr_reg, 1'b0} + (two_d_job ? {3'd0, td_reg, 1'b0} : 8'd0);
  wire osk_bad = rank_job && (osk_reg == '0 || {1'b0, osk_reg} > rank_span);

  // Blanking: mode 3, Cross with one look, WCA or a pooled rank or GO/SO
  // estimator, and a misaligned mask base
  wire blank_bad = (imode_reg == 2'd3) || (imode_reg == 2'd2 && looks_reg < 3'd2) ||
      (blank_job && (est_reg == 4'd3 || (pooled_reg && est_reg != 4'd0 && est_reg != 4'd4))) ||
      (blank_job && mask_misaligned_reg);

  // Stagger: fewer than two looks or pooled fusion
  wire stagger_bad = stagger_reg && ((looks_reg < 3'd2) || pooled_reg);

  wire job_bad = (looks_reg == 3'd0) || (looks_reg > 3'(LOOKS)) || (range_reg == '0) ||
      (range_reg > 10'(MAX_RANGE)) || (doppler_reg == '0) || (doppler_reg > 9'(MAX_DOPPLER)) ||
      (cap_reg == '0) || (cap_reg > 13'(`ANM_MAX_CAP)) || (est_reg > 4'd8) || short_stride ||
      misaligned_reg || cm_bad || osk_bad || blank_bad || stagger_bad;

  wire config_end = job_end && (end_status == `ANM_RES_CONFIG);

  // Bound of a job that nothing stops, from the job fields and the latencies
  // above: the start, the longer of the table copy and the k' table, every
  // read command, the map row acks that the read-back waits for, the column
  // tests of a blanking job and the frame drain. Narrow widths keep the sums
  // cheap for the solver.
  localparam int BOUND_W = 12;

  // Narrow product, to keep the multipliers small for the solver. Every
  // factor fits: R and the commands of a row are at most 16, D at most 3
  // and L at most 4.
  function automatic logic [BOUND_W-1:0] times(input logic [4:0] a, input logic [4:0] b);
    logic [9:0] product;
    product = a * b;
    times   = BOUND_W'(product);
  endfunction

  logic [BOUND_W-1:0] copy_cycles;
  logic [BOUND_W-1:0] row_commands;
  logic [BOUND_W-1:0] commands;
  logic [BOUND_W-1:0] ack_rows;
  logic [BOUND_W-1:0] done_bound;

  // A stagger job starts its copy FOLD_CYCLES later
  wire  [BOUND_W-1:0] fold_delay = stagger_reg ? BOUND_W'(FOLD_CYCLES) : '0;
  wire  [BOUND_W-1:0] copy_origin = BOUND_W'(3) + fold_delay;

  always_comb begin
    copy_cycles = BOUND_W'(TROW_ENTRIES + 3) + (pooled_reg ? BOUND_W'(POOL_ENTRIES) : '0);
    if (copy_cycles < BOUND_W'(KP_ENTRIES + 1)) copy_cycles = BOUND_W'(KP_ENTRIES + 1);
    copy_cycles  = copy_cycles + fold_delay;
    row_commands = '0;
    for (int l = 0; l < LOOKS; l++) begin
      if (3'(l) < looks_reg) begin
        row_commands = row_commands + ((stride_reg[2*l+:2] == 2'd0) ? BOUND_W'(1) : BOUND_W'(range_reg));
      end
    end
    commands = times(row_commands[4:0], doppler_reg[4:0]) +
        times(readback_total[4:0], {2'd0, looks_reg});
    ack_rows = (BOUND_W'({window_rows, 1'b0}) < BOUND_W'(doppler_reg)) ?
        BOUND_W'({window_rows, 1'b0}) : BOUND_W'(doppler_reg);
    if (blank_job) ack_rows = BOUND_W'(doppler_reg);
    done_bound = BOUND_W'(4) + copy_cycles + BOUND_W'(CMD_WAIT + 1) * commands +
        BOUND_W'(ACK_WAIT + 1) * times({2'd0, looks_reg}, ack_rows[4:0]) +
        (blank_job ? BOUND_W'(test_time) : '0) + BOUND_W'(DONE_WAIT + 3);
  end

  wire budget_late = !budget_set_reg || budget_reg >= 32'(done_bound);

  // A job over the proof size fails its config check and ends at age 3
  wire sized_job = (looks_reg <= 3'(LOOKS)) && (range_reg <= 10'(MAX_RANGE)) &&
      (doppler_reg <= 9'(MAX_DOPPLER)) && (window_rows <= 5'(`ANM_MAX_TD + `ANM_MAX_GD));

  // Properties
  always_comb begin
    if (rst_n && REACH == 0) begin
      // 0. A job that no abort, bus error or watchdog stops ends in its bound
      if (PROGRESS != 0) begin
        p_done_bound :
        assert (!job_open_reg || !sized_job || stop_seen_reg || !budget_late ||
                age_reg <= 16'(done_bound));
      end

      // 1. With a budget, the job ends within the budget and the drain
      p_watchdog_bound :
      assert (!job_open_reg || !budget_set_reg || overrun_reg <= 4'(WATCHDOG_DRAIN));

      // 2. After an abort or a bus error, the job ends within the drain
      p_stop_bound : assert (!job_open_reg || !stop_seen_reg || stop_age_reg <= 4'(DRAIN));

      // The sequencer's own share of 1 and 2, as the bound checker states it
      p_watchdog_unwind : assert (!spent_prev_reg || unwind || job_end || !job_open_reg);
      p_stop_unwind :
      assert (!job_open_reg || !stop_seen_reg || stop_age_reg < 4'd2 || unwind || job_end);
      p_drain_end : assert (!drained_prev_reg || job_end);

      // 3. One job_end per job_start, and job_start only when a job is pending
      p_start_pending : assert (!job_start || job_pending_in);
      p_start_closed : assert (!job_start || !job_open_reg);
      p_end_open : assert (!job_end || job_open_reg);
      p_end_status : assert (!job_end || end_status != `ANM_RES_NONE);

      // 4. A config error ends the job at the check, with no read command
      p_config_quiet : assert (!config_end || (!command_seen_reg && !rd0_cmd_valid));
      p_config_early :
      assert (!config_end || (stagger_reg ? age_reg == 16'(3 + FOLD_CYCLES) : job_age_reg == 3'd3));
      p_bad_job_quiet : assert (!job_open_reg || !job_bad || !rd0_cmd_valid);
      p_bad_job_not_done :
      assert (!job_open_reg || !job_bad || !job_end || end_status != `ANM_RES_DONE);

      // 5. The run state comes after the check and the copy, and never while unwinding
      p_run_quiet :
      assert (!job_run || (job_open_reg && !unwind && !table_busy && !sh_wr_en && !kp_wr_en &&
                           !job_end));
      p_config_no_run : assert (!config_end || (!run_seen_reg && !job_run));
      p_bad_job_no_run : assert (!job_open_reg || !job_bad || !job_run);
      p_cmd_in_run : assert (!rd0_cmd_valid || job_run);

      // 7. A read-back of a blanking job comes after the column tests and
      // every map row ack of pass 1
      p_pass2_gate :
      assert (!(rd0_cmd_valid && cmd_mapbk && blank_job) ||
              (intf_done_seen_reg && acks_seen_reg >= pass1_rows));
    end
  end

  // Inductive strengthening. These hold in every reachable state and let
  // k-induction close without walking the 131-cycle table copy.
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_CHECK = 3'd2;
  localparam [2:0] S_COPY = 3'd3;
  localparam [2:0] S_RUN = 3'd4;
  localparam [2:0] S_UNWIND = 3'd5;
  localparam [2:0] S_END = 3'd6;
  localparam [2:0] S_FOLD = 3'd7;

  wire [2:0] state = u_ctl.state_reg;
  wire [`ANM_RES_W-1:0] cause = u_ctl.cause_reg;
  wire cause_none = (cause == `ANM_RES_NONE);
  wire live = (state == S_LOAD) || (state == S_CHECK) || (state == S_FOLD) || (state == S_COPY) ||
      (state == S_RUN);
  wire copy_idle = !u_ctl.copy_issue_reg && !u_ctl.pipe_valid_reg && !u_ctl.sh_wr_en_reg;
  wire cfg_clean = (u_ctl.cfg_err_reg == '0);
  // The alias bit joins the config errors at the fold verdict
  localparam [`ANM_CFGERR_W-1:0] ALIAS_BIT = `ANM_CFGERR_W'(1) << `ANM_CFGERR_SALIAS;
  wire [`ANM_CFGERR_W-1:0] cfg_err_early = u_ctl.cfg_err_reg & ~ALIAS_BIT;
  wire status_config = (u_ctl.status_reg == `ANM_RES_CONFIG);

  always_comb begin
    if (rst_n && REACH == 0) begin
      h_state : assert (state <= S_FOLD);
      h_open : assert (job_open_reg == (state != S_IDLE));
      h_age_load : assert (state != S_LOAD || job_age_reg == 3'd1);
      h_age_check : assert (state != S_CHECK || job_age_reg == 3'd2);
      h_fold_stagger : assert (state != S_FOLD || stagger_reg);
      h_fold_age :
      assert (state != S_FOLD || (fold_wait_reg != '0 && fold_wait_reg <= 5'(FOLD_CYCLES) &&
                                  age_reg == 16'(fold_wait_reg) + 16'd2));
      h_fold_busy :
      assert (state != S_FOLD || (u_ctl.table_busy_reg && !u_ctl.kp_active_reg &&
                                  !u_ctl.kp_wr_en_reg));
      h_fold_alias :
      assert (!(state == S_CHECK || state == S_FOLD || state == S_COPY || state == S_RUN) ||
              !u_ctl.cfg_err_reg[`ANM_CFGERR_SALIAS]);
      h_cause_load : assert (state != S_LOAD || cause_none);
      h_cause_run : assert (!(state == S_FOLD || state == S_COPY || state == S_RUN) || cause_none);
      h_cause_unwind : assert (state != S_UNWIND || !cause_none);
      h_cause_kind :
      assert (cause_none || cause == `ANM_RES_BUS || cause == `ANM_RES_TIMEOUT ||
                             cause == `ANM_RES_ABORTED);

      // Watchdog copy
      h_wd_enabled : assert (!live || !cause_none || u_ctl.wd_enabled_reg == budget_set_reg);
      h_wd_count :
      assert (!live || !cause_none || !budget_set_reg || u_ctl.wd_remaining_reg == watch_reg);
      h_wd_expired :
      assert (!live || !cause_none || u_ctl.wd_expired_reg == (budget_set_reg && watch_reg == '0));
      h_wd_overrun : assert (!live || !cause_none || !budget_set_reg || overrun_reg == '0);
      h_wd_check : assert (state != S_CHECK || !budget_set_reg || overrun_reg == '0);
      h_wd_unwind :
      assert (state != S_UNWIND || !budget_set_reg ||
              {1'b0, overrun_reg} <= {2'd0, unwind_age_reg} + 5'd1);

      // Stop and drain
      h_stop_live :
      assert (!stop_seen_reg ||
              !(state == S_LOAD || state == S_FOLD || state == S_COPY || state == S_RUN));
      h_stop_check :
      assert (!stop_seen_reg || state != S_CHECK || (stop_age_reg == 4'd1 && !cause_none));
      h_stop_unwind :
      assert (!stop_seen_reg || state != S_UNWIND ||
              {1'b0, stop_age_reg} <= {2'd0, unwind_age_reg} + 5'd2);
      h_unwind_age : assert (state != S_UNWIND || unwind_age_reg <= 3'd4);
      h_unwind_issue : assert (state != S_UNWIND || !u_ctl.copy_issue_reg);
      h_unwind_pipe : assert (state != S_UNWIND || unwind_age_reg < 3'd1 || !u_ctl.pipe_valid_reg);
      h_unwind_write : assert (state != S_UNWIND || unwind_age_reg < 3'd2 || !u_ctl.sh_wr_en_reg);
      h_unwind_table : assert (state != S_UNWIND || unwind_age_reg < 3'd3 || !u_ctl.table_busy_reg);
      h_copy_busy : assert (state != S_COPY || u_ctl.table_busy_reg || copy_idle);
      h_copy_idle :
      assert (!(state == S_IDLE || state == S_LOAD || state == S_CHECK || state == S_FOLD ||
                              state == S_RUN || state == S_END) || copy_idle);

      // Commands and config errors
      h_cmd_run : assert (!rd0_cmd_valid || state == S_RUN);
      h_cmd_early :
      assert (!(state == S_LOAD || state == S_CHECK || state == S_FOLD || state == S_COPY) ||
              !command_seen_reg);
      h_cmd_clean : assert (!command_seen_reg || cfg_clean);
      h_run_early :
      assert (!(state == S_LOAD || state == S_CHECK || state == S_FOLD || state == S_COPY) ||
              !run_seen_reg);
      h_run_clean : assert (!run_seen_reg || cfg_clean);
      h_run_table : assert (state != S_RUN || !u_ctl.table_busy_reg);
      h_run_kp : assert (state != S_RUN || (!u_ctl.kp_active_reg && !u_ctl.kp_wr_en_reg));
      h_row_last :
      assert (!(state == S_FOLD || state == S_COPY || state == S_RUN) ||
              u_ctl.gen_row_last_reg == (u_ctl.gen_row_reg == u_ctl.last_row_reg));
      h_cfg_run : assert (!(state == S_COPY || state == S_RUN) || cfg_clean);
      h_cfg_bad : assert (!job_bad || state == S_IDLE || state == S_LOAD || !cfg_clean);
      h_end_config :
      assert (state != S_END || !status_config ||
              ((stagger_reg ? age_reg == 16'(3 + FOLD_CYCLES) : job_age_reg == 3'd3) &&
               !command_seen_reg && !run_seen_reg));
      h_end_clean : assert (state != S_END || u_ctl.status_reg != `ANM_RES_DONE || cfg_clean);

      // Blanking
      h_blank_reg : assert (!job_open_reg || state == S_LOAD || u_ctl.blank_reg == blank_job);
      h_blank_need :
      assert (!((state == S_FOLD && cfg_clean) || state == S_COPY || state == S_RUN) || !blank_job ||
              (u_ctl.ack_need_reg == u_ctl.ack_total_reg &&
               u_ctl.ack_total_reg == 11'(pass1_rows)));
      h_blank_acks :
      assert (!(state == S_COPY || state == S_RUN) || acks_saturated ||
              u_ctl.ack_count_reg <= 11'(acks_seen_reg));
    end
  end

  // 6. The k' table: entries n = 0 to 80 in order, all of them before the run
  // state, and for an OS rank estimator each one k' = ceil(K*n/N), that is
  // (k'-1)*N < K*n <= k'*N. Because K <= N, k' grows by 0 or 1 an entry, so
  // we keep K*n and k'*N by adding K and N and need no multiplier.
  logic [7:0] kp_count_reg;
  logic [15:0] kp_product_reg;
  logic [15:0] kp_top_reg;
  logic [6:0] kp_last_reg;

  wire [7:0] kp_step = ({1'b0, osk_reg} > rank_span) ? rank_span : {1'b0, osk_reg};
  wire kp_grown = (kp_wr_data != kp_last_reg);
  wire [15:0] kp_top = kp_top_reg + (kp_grown ? {8'd0, rank_span} : 16'd0);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      kp_count_reg <= '0;
      kp_product_reg <= '0;
      kp_top_reg <= '0;
      kp_last_reg <= '0;
    end else if (kp_wr_en && kp_count_reg != 8'hFF) begin
      kp_count_reg <= kp_count_reg + 1'b1;
      kp_product_reg <= kp_product_reg + {8'd0, kp_step};
      kp_top_reg <= kp_top;
      kp_last_reg <= kp_wr_data;
    end
  end

  // The sequencer's accumulator, K*n = q*N + rem, with both products kept
  // here by addition
  logic [15:0] kp_n_product_reg;
  logic [15:0] kp_q_product_reg;

  always_ff @(posedge clk) begin
    if (!u_ctl.kp_active_reg) begin
      kp_n_product_reg <= '0;
      kp_q_product_reg <= '0;
    end else begin
      kp_n_product_reg <= kp_n_product_reg + {8'd0, u_ctl.kp_step_reg};
      kp_q_product_reg <= kp_q_product_reg + (u_ctl.kp_wrap ? {8'd0, u_ctl.kp_span_reg} : 16'd0);
    end
  end

  wire kp_loaded = job_open_reg && state != S_LOAD;
  wire [15:0] kp_max = 16'(KP_ENTRIES - 1);
  wire [6:0] kp_quot = u_ctl.kp_quot_reg;

  always_comb begin
    if (rst_n && REACH == 0) begin
      p_kp_order : assert (!kp_wr_en || {1'b0, kp_wr_addr} == kp_count_reg);
      p_kp_value :
      assert (!kp_wr_en || !rank_job ||
              ((kp_wr_addr != '0 || kp_wr_data == '0) &&
               (kp_wr_data == kp_last_reg || kp_wr_data == kp_last_reg + 1'b1) &&
               kp_product_reg <= kp_top && kp_product_reg + {8'd0, rank_span} > kp_top));
      p_kp_length : assert (!job_run || kp_count_reg == 8'(KP_ENTRIES));

      h_kp_check : assert (!kp_loaded || cfg_err_early == u_ctl.check);
      h_kp_span :
      assert (!kp_loaded || !rank_job ||
              (u_ctl.kp_span_reg == rank_span && u_ctl.kp_step_reg == kp_step));
      h_kp_copy : assert (!(u_ctl.kp_active_reg || kp_wr_en) || state == S_COPY);
      h_kp_count :
      assert (!u_ctl.kp_active_reg ||
              ({1'b0, u_ctl.kp_n_reg} == kp_count_reg + {7'd0, kp_wr_en} &&
               u_ctl.kp_n_reg <= 7'(KP_ENTRIES - 1)));
      h_kp_done :
      assert (state != S_COPY || u_ctl.kp_active_reg ||
              kp_count_reg + {7'd0, kp_wr_en} == 8'(KP_ENTRIES));
      h_kp_run : assert (state != S_RUN || kp_count_reg == 8'(KP_ENTRIES));
      h_kp_first :
      assert (!u_ctl.kp_active_reg || kp_wr_en ||
              (u_ctl.kp_n_reg == '0 && kp_quot == '0 && u_ctl.kp_rem_reg == '0 &&
               kp_n_product_reg == '0 && kp_q_product_reg == '0 && kp_product_reg == '0 &&
               kp_top_reg == '0 && kp_last_reg == '0));
      // Bounds that keep the sums far from wrapping, as K and N are at most 80
      h_kp_bound :
      assert (!rank_job || (kp_count_reg <= 8'(KP_ENTRIES) && kp_last_reg <= kp_count_reg[6:0] &&
                            kp_product_reg <= kp_max * 16'(kp_count_reg) &&
                            kp_top_reg <= kp_max * 16'(kp_last_reg)));
      h_kp_design_bound :
      assert (!u_ctl.kp_active_reg || !rank_job ||
              (kp_quot <= u_ctl.kp_n_reg && kp_n_product_reg <= kp_max * 16'(u_ctl.kp_n_reg) &&
               kp_q_product_reg <= kp_max * 16'(kp_quot)));
      if (u_ctl.kp_active_reg && kp_wr_en && rank_job) begin
        h_kp_product : assert (kp_n_product_reg == kp_product_reg + {8'd0, kp_step});
        h_kp_rem :
        assert (kp_q_product_reg + {8'd0, u_ctl.kp_rem_reg} == kp_n_product_reg &&
                u_ctl.kp_rem_reg < u_ctl.kp_span_reg);
        h_kp_quot :
        assert ((kp_quot + 1'b1 == kp_wr_data && kp_q_product_reg + {8'd0, rank_span} == kp_top) ||
                (kp_quot == kp_wr_data && kp_q_product_reg == kp_top) ||
                (kp_quot == kp_wr_data + 1'b1 && kp_q_product_reg == kp_top + {8'd0, rank_span}));
      end
    end
  end

  // Strengthening of the DONE bound (PROGRESS = 1). In the copy the age is
  // tied to the copy counters, which run one entry a cycle. In the run we
  // bound the cycles still to come by a ranking that drops by at least one
  // every cycle: (C+1) per read command not yet issued plus what is left of
  // the one waiting, (A+1) per map row ack the read-back still needs less
  // the ack wait so far, what is left of the column tests before pass 2 of
  // a blanking job, and the frame drain.
  localparam [1:0] P_CUBE = 2'd0;
  localparam [1:0] P_MAPBK = 2'd1;
  localparam [1:0] P_DONE = 2'd2;

  wire [1:0] gen_phase = u_ctl.gen_phase_reg;
  wire [1:0] gen_look = u_ctl.gen_look_reg;
  wire [BOUND_W-1:0] gen_fill = BOUND_W'(u_ctl.gen_fill_reg);
  wire [BOUND_W-1:0] gen_cell = BOUND_W'(u_ctl.gen_cell_reg);
  wire [BOUND_W-1:0] table_entries = BOUND_W'(TROW_ENTRIES) +
      (pooled_reg ? BOUND_W'(POOL_ENTRIES) : '0);
  wire [BOUND_W-1:0] look_count = BOUND_W'(looks_reg);
  wire [BOUND_W-1:0] readback_rows = BOUND_W'(readback_total);
  wire [BOUND_W-1:0] ack_goal = times(look_count[4:0], ack_rows[4:0]);
  wire [BOUND_W-1:0] ack_count = BOUND_W'(u_ctl.ack_count_reg);
  wire [BOUND_W-1:0] acks_owed = BOUND_W'(acks_owed_reg);
  wire cmd_cube = !cmd_mapbk;

  logic [3:0] packed_looks;
  logic [BOUND_W-1:0] looks_before;
  logic [BOUND_W-1:0] this_look;

  always_comb begin
    looks_before = '0;
    this_look = '0;
    for (int l = 0; l < LOOKS; l++) begin
      packed_looks[l] = (stride_reg[2*l+:2] == 2'd0);
      if (2'(l) < gen_look) looks_before += packed_looks[l] ? BOUND_W'(1) : BOUND_W'(range_reg);
      if (2'(l) == gen_look) this_look = packed_looks[l] ? BOUND_W'(1) : BOUND_W'(range_reg);
    end
  end

  // Commands issued so far and look rows issued so far, from the generator
  logic [BOUND_W-1:0] issued;
  logic [BOUND_W-1:0] rows_issued;
  wire  [BOUND_W-1:0] cube_total = times(row_commands[4:0], doppler_reg[4:0]);
  wire  [BOUND_W-1:0] row_total = times(look_count[4:0], doppler_reg[4:0]);

  always_comb begin
    case (gen_phase)
      P_CUBE: begin
        issued = times(gen_fill[4:0], row_commands[4:0]) + looks_before + gen_cell;
        rows_issued = times(gen_fill[4:0], look_count[4:0]) + BOUND_W'(gen_look);
      end
      P_MAPBK: begin
        issued = cube_total + times(gen_fill[4:0], look_count[4:0]) + BOUND_W'(gen_look);
        rows_issued = row_total;
      end
      default: begin
        issued = commands;
        rows_issued = row_total;
      end
    endcase
  end

  wire pending_row_end = rd0_cmd_valid && cmd_cube && cmd_row_end;
  wire pending_last_readback = rd0_cmd_valid && cmd_mapbk && ({1'b0, cmd_look} == looks_reg - 3'd1);
  wire [BOUND_W-1:0] acks_missing = (ack_goal > ack_count) ? ack_goal - ack_count : '0;
  wire pass2_started = blank_job && (issued > cube_total);

  logic [BOUND_W-1:0] command_rank;
  logic [BOUND_W-1:0] ack_rank;
  logic [BOUND_W-1:0] test_rank;
  logic [BOUND_W-1:0] drain_rank;

  always_comb begin
    command_rank = BOUND_W'(CMD_WAIT + 1) * (commands - issued);
    if (rd0_cmd_valid) command_rank += BOUND_W'(CMD_WAIT + 1) - BOUND_W'(cmd_wait_reg);
    else if (issued != commands) command_rank += BOUND_W'(1);
    ack_rank = '0;
    if (acks_missing != '0) begin
      ack_rank = BOUND_W'(ACK_WAIT + 1) * acks_missing;
      if (acks_owed == '0) ack_rank += BOUND_W'(1);
      else ack_rank -= BOUND_W'(ack_wait_reg);
    end
    test_rank = '0;
    if (blank_job && !pass2_started) begin
      test_rank = pass1_acked ? BOUND_W'(test_time) - BOUND_W'(1) - BOUND_W'(test_wait_reg) :
          BOUND_W'(test_time);
    end
    drain_rank = BOUND_W'(DONE_WAIT + 1);
    if (commands_done) begin
      drain_rank -= (done_wait_reg > 4'(DONE_WAIT)) ? BOUND_W'(DONE_WAIT) : BOUND_W'(done_wait_reg);
    end
  end

  wire [15:0] age = age_reg;
  wire run_bound = sized_job && !stop_seen_reg && budget_late && cause_none && cfg_clean;

  generate
    if (PROGRESS != 0) begin : g_done_strengthen
      always_comb begin
        if (rst_n && REACH == 0 && job_open_reg && sized_job) begin
          // Job values held by the sequencer
          if (state != S_LOAD) begin
            assert (u_ctl.pooled_reg == pooled_reg && u_ctl.looks_reg == looks_reg);
            assert (u_ctl.packed_reg == packed_looks);
            assert (u_ctl.last_look_reg == 2'(looks_reg - 3'd1));
            assert (u_ctl.last_cell_reg == range_reg - 10'd1);
            assert (u_ctl.last_row_reg == doppler_reg - 9'd1);
            assert (BOUND_W'(u_ctl.readback_last_reg) == readback_rows - 1'b1);
            assert (looks_reg == '0 || BOUND_W'(u_ctl.ack_total_reg) == row_total);
            assert (u_ctl.blank_reg == blank_job);
          end
          assert (age != '0);
          assert (!budget_set_reg || age > 16'(done_bound) ||
                  {16'd0, age_reg} + watch_reg == budget_reg + 32'd1 ||
                  (watch_reg == '0 && {16'd0, age_reg} > budget_reg));
          assert (!live || cfg_clean || state == S_LOAD || state == S_CHECK || state == S_FOLD);
          assert (state == S_LOAD || cfg_err_early == u_ctl.check);
          assert (stop_seen_reg || !budget_late || age > 16'(done_bound) || cause_none);

          if (run_bound) begin
            // Copy
            if (state == S_COPY) begin
              assert (gen_phase == P_CUBE && gen_look == '0 && gen_fill == '0 && gen_cell == '0);
              assert (u_ctl.ack_count_reg == '0 && acks_owed_reg == '0 && !rd0_cmd_valid);
              assert (readback_rows_reg == '0 && done_wait_reg == '0 && cmd_wait_reg == '0);
              assert (BOUND_W'(u_ctl.ack_need_reg) == (blank_job ? row_total : look_count));
              assert (acks_seen_reg == '0 && test_wait_reg == '0);
              assert (!u_ctl.kp_active_reg || (u_ctl.kp_n_reg <= 7'(KP_ENTRIES - 1) &&
                      age == copy_origin + BOUND_W'(u_ctl.kp_n_reg)));
              assert (u_ctl.kp_active_reg || !u_ctl.kp_wr_en_reg ||
                      age == copy_origin + BOUND_W'(KP_ENTRIES));
              assert (u_ctl.kp_active_reg || u_ctl.kp_wr_en_reg ||
                      age > copy_origin + BOUND_W'(KP_ENTRIES));
              assert (!u_ctl.init_active_reg || (u_ctl.init_step_reg <= 4'd9 &&
                      age == copy_origin + BOUND_W'(u_ctl.init_step_reg)));
              assert (u_ctl.init_active_reg || age > copy_origin + BOUND_W'(9));
              assert (!u_ctl.copy_issue_reg || (!u_ctl.copy_pooled_reg || pooled_reg));
              assert (!u_ctl.copy_issue_reg ||
                      (u_ctl.copy_pooled_reg ? u_ctl.copy_index_reg <= 9'(POOL_ENTRIES - 1) :
                                               u_ctl.copy_index_reg <= 9'(TROW_ENTRIES - 1)));
              assert (!u_ctl.copy_issue_reg ||
                      age == copy_origin + BOUND_W'(u_ctl.copy_index_reg) +
                             (u_ctl.copy_pooled_reg ? BOUND_W'(TROW_ENTRIES) : '0));
              assert (u_ctl.copy_issue_reg || !u_ctl.pipe_valid_reg ||
                      age == copy_origin + table_entries);
              assert (u_ctl.pipe_valid_reg || !u_ctl.sh_wr_en_reg ||
                      age == copy_origin + BOUND_W'(1) + table_entries);
              assert (!u_ctl.table_busy_reg || !copy_idle ||
                      age == copy_origin + BOUND_W'(2) + table_entries);
              assert (u_ctl.table_busy_reg || age > copy_origin + BOUND_W'(2) + table_entries);
              assert (u_ctl.table_busy_reg || copy_idle);
              assert (age <= BOUND_W'(3) + copy_cycles);
            end

            // Run
            if (state == S_RUN) begin
              assert (gen_phase != 2'd3);
              assert ({1'b0, gen_look} < looks_reg && gen_cell < this_look);
              assert (gen_phase != P_CUBE || gen_fill < BOUND_W'(doppler_reg));
              assert (gen_phase != P_MAPBK || (gen_fill < readback_rows && gen_cell == '0));
              assert (gen_phase != P_DONE || (gen_look == '0 && gen_cell == '0));
              assert (gen_phase == P_DONE || u_ctl.ack_need_reg <= 11'(ack_goal));
              assert (!blank_job || BOUND_W'(u_ctl.ack_need_reg) == row_total);
              assert (blank_job || gen_phase != P_CUBE ||
                      BOUND_W'(u_ctl.ack_need_reg) == look_count);
              assert (blank_job || gen_phase != P_MAPBK || BOUND_W'(u_ctl.ack_need_reg) == times(
                  look_count[4:0],
                  (gen_fill + 1'b1 < BOUND_W'(doppler_reg)) ?
                                                      gen_fill[4:0] + 5'd1 : doppler_reg[4:0]
              ));
              // Column tests
              assert (BOUND_W'(acks_seen_reg) == ack_count);
              assert (pass1_acked || test_wait_reg == '0);
              assert (!blank_job || pass2_started || !pass1_acked ||
                      {1'b0, test_wait_reg} + 10'd1 <= test_time);
              assert (!pass2_started || (intf_done_seen_reg && pass1_acked));
              assert (issued <= commands && (issued != '0 || !rd0_cmd_valid));
              assert (acks_owed + ack_count == rows_issued - BOUND_W'(pending_row_end));
              assert (acks_owed_reg < 7'd64 && ack_wait_reg <= 4'(ACK_WAIT));
              assert (acks_owed != '0 || ack_wait_reg == '0);
              assert (rd0_cmd_valid || cmd_wait_reg == '0);
              assert (cmd_wait_reg <= 4'(CMD_WAIT));
              assert (!rd0_cmd_valid || gen_phase != P_CUBE ||
                      (cmd_cube && cmd_row_end == (gen_cell == '0)));
              assert (!rd0_cmd_valid || gen_phase != P_MAPBK ||
                      ((gen_fill == '0 && gen_look == '0) ? (cmd_cube && cmd_row_end) :
                       (cmd_mapbk && cmd_look == ((gen_look == '0) ? 2'(looks_reg - 3'd1) :
                                                                    gen_look - 2'd1))));
              assert (!rd0_cmd_valid || gen_phase != P_DONE || pending_last_readback);
              assert (BOUND_W'(readback_rows_reg) ==
                      ((gen_phase == P_CUBE) ? '0 :
                       (gen_phase == P_MAPBK) ? gen_fill - BOUND_W'(pending_last_readback) :
                       readback_rows - BOUND_W'(pending_last_readback)));
              assert (commands_done || done_wait_reg == '0);
              assert (age + command_rank + ack_rank + test_rank + drain_rank <= done_bound);
            end
          end
        end
      end
    end
  endgenerate

  // The fold check wait of a stagger job holds what S_CHECK set up for the
  // copy and the run, which k-induction cannot see across its 16 cycles
  always_comb begin
    if (rst_n && REACH == 0 && state == S_FOLD) begin
      h_fold_gen :
      assert (gen_phase == P_CUBE && gen_look == '0 && gen_fill == '0 && gen_cell == '0 &&
              !rd0_cmd_valid && u_ctl.from_row_base_reg);
      h_fold_need :
      assert (u_ctl.ack_need_reg == (u_ctl.blank_reg ? u_ctl.ack_total_reg : 11'(looks_reg)));
      h_fold_acks : assert (acks_saturated || u_ctl.ack_count_reg <= 11'(acks_seen_reg));
      h_fold_kp :
      assert (kp_count_reg == '0 && kp_product_reg == '0 && kp_top_reg == '0 && kp_last_reg == '0);
      if (PROGRESS != 0 && sized_job && run_bound) begin
        h_fold_progress :
        assert (u_ctl.ack_count_reg == '0 && acks_owed_reg == '0 && readback_rows_reg == '0 &&
                done_wait_reg == '0 && cmd_wait_reg == '0 && acks_seen_reg == '0 &&
                test_wait_reg == '0 && ack_wait_reg == '0);
      end
    end
  end

  // Reach goals, run as BMC tasks that expect a failure: a frame that
  // completes, a config error, a timeout, an abort and a bus error each
  // after the first read command, a config error with the clutter shift
  // and base bits both set, and a completed OS2D or CMLD2D frame with a rank
  // above 2*Tr
  wire reach_config = job_end && end_status == `ANM_RES_CONFIG;
  wire reach_done = job_end && end_status == `ANM_RES_DONE;
  wire reach_timeout = job_end && end_status == `ANM_RES_TIMEOUT && command_seen_reg;
  wire reach_abort = job_end && end_status == `ANM_RES_ABORTED && command_seen_reg;
  wire reach_bus = job_end && end_status == `ANM_RES_BUS && command_seen_reg;
  wire reach_cm_config = reach_config && cfg_err[`ANM_CFGERR_CSHIFT] && cfg_err[`ANM_CFGERR_CALIGN];
  wire reach_two_d = reach_done && two_d_job && ({1'b0, osk_reg} > {1'b0, tr_reg, 1'b0});
  wire reach_blank = reach_done && blank_job;
  wire reach_stagger = reach_done && stagger_reg;
  wire reach_alias = reach_config && cfg_err[`ANM_CFGERR_SALIAS] && stagger_reg;

  // A blanking job stopped between its passes
  logic between_stop_reg;
  wire between_passes = (state == S_RUN) && blank_job && (gen_phase == P_MAPBK) &&
      (gen_fill == '0) && (gen_look == '0);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      between_stop_reg <= 1'b0;
    end else if (stop_event && between_passes) begin
      between_stop_reg <= 1'b1;
    end
  end

  wire reach_blank_stop = job_end && between_stop_reg;

  always_comb begin
    if (rst_n) begin
      case (REACH)
        1: r_done : assert (!reach_done);
        2: r_timeout : assert (!reach_timeout);
        3: r_config : assert (!reach_config);
        4: r_abort : assert (!reach_abort);
        5: r_bus : assert (!reach_bus);
        6: r_cm_config : assert (!reach_cm_config);
        7: r_two_d : assert (!reach_two_d);
        8: r_blank : assert (!reach_blank);
        9: r_blank_stop : assert (!reach_blank_stop);
        10: r_stagger : assert (!reach_stagger);
        11: r_alias : assert (!reach_alias);
        default: ;
      endcase
    end
  end

endmodule
