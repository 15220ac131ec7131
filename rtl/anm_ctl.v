// Job sequencer
//
// We start the head job, check its configuration, copy its threshold rows into
// decide's shadows and write the k' table. Then we send axi_rd every cube row in
// fill order and the map rows read back for the wrapped Doppler window, and the
// job ends once every unit has drained. An AXI error, an abort or the watchdog
// unwinds the job instead, and we clear the units and report the cause once
// nothing is outstanding.

`include "anm_defs.vh"

module anm_ctl #(
    parameter MAX_RANGE    = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER  = `ANM_MAX_DOPPLER,
    // Copy lengths, shortened only by the job-end proof
    parameter TROW_ENTRIES = `ANM_TROW_ENTRIES,
    parameter POOL_ENTRIES = `ANM_POOL_ENTRIES
) (
    input wire clk,
    input wire rst_n,

    // Job control
    // ctl reads only the fields it checks and sequences
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     job_pending,
    input  wire [             31:0] watchdog_budget,
    input  wire                     abort_req,
    output wire                     job_start,
    output wire                     job_clear,
    output wire                     unwind,
    output wire                     job_end,
    output wire [   `ANM_RES_W-1:0] end_status,
    output wire [`ANM_CFGERR_W-1:0] cfg_err,
    output wire                     timeout,
    output wire                     ctl_busy,
    output wire                     ctl_unwinding,
    output wire                     job_run,

    // Threshold table copy
    output wire                      table_busy,
    output wire                      tbl_rd_en,
    output wire [  `ANM_TADDR_W-1:0] tbl_rd_addr,
    input  wire [ `ANM_TENTRY_W-1:0] tbl_rd_data,
    output wire                      sh_wr_en,
    output wire                      sh_wr_pooled,
    output wire [               8:0] sh_wr_addr,
    output wire [ `ANM_TENTRY_W-1:0] sh_wr_data,
    output wire                      kp_wr_en,
    output wire [`ANM_KP_ADDR_W-1:0] kp_wr_addr,
    output wire [     `ANM_KP_W-1:0] kp_wr_data,

    // Read runs to axi_rd
    output wire                    rd0_cmd_valid,
    input  wire                    rd0_cmd_ready,
    output wire [ `ANM_ADDR_W-1:0] rd0_cmd_addr,
    output wire [`ANM_BEATS_W-1:0] rd0_cmd_beats,
    output wire [ `ANM_RTAG_W-1:0] rd0_cmd_tag,

    // Progress and drain
    input wire map_row_ack,
    input wire scan_done,
    input wire frame_done,
    input wire rd_err_valid,
    input wire wr_err_valid,
    input wire rd_idle,
    input wire wr_idle,
    input wire int_idle,
    input wire rb_idle,
    input wire gth_idle,
    input wire cm_idle,

    // Interference tests
    input wire intf_done,
    input wire intf_idle,

    // Fold check and resolve pass
    input wire st_check_done,
    input wire st_alias,
    input wire dres_idle
);

  localparam ADDR_W = `ANM_ADDR_W;
  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam RANGE_W = `ANM_RANGE_W;
  localparam ROW_W = `ANM_DOPPLER_W;
  localparam FILL_W = `ANM_FILL_W;
  localparam ACK_W = 11;
  localparam KP_W = `ANM_KP_W;
  localparam SPAN_W = 8;
  localparam COPY_W = 9;
  localparam INIT_STEPS = ROW_W + 1;
  localparam [`ANM_BEATS_W-1:0] CELL_BEATS = `ANM_CELL_BEATS;
  localparam [COPY_W-1:0] ROW_LAST = TROW_ENTRIES - 1;
  localparam [31:0] POOL_ENTRIES_WORD = POOL_ENTRIES - 1;
  localparam [COPY_W-1:0] POOL_LAST = POOL_ENTRIES_WORD[COPY_W-1:0];
  localparam [KP_W-1:0] KP_LAST = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_TD;
  localparam [31:0] MAX_RANGE_WORD = MAX_RANGE;
  localparam [31:0] MAX_DOPPLER_WORD = MAX_DOPPLER;

  // States
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_LOAD = 3'd1;
  localparam [2:0] S_CHECK = 3'd2;
  localparam [2:0] S_COPY = 3'd3;
  localparam [2:0] S_RUN = 3'd4;
  localparam [2:0] S_UNWIND = 3'd5;
  localparam [2:0] S_END = 3'd6;
  localparam [2:0] S_FOLD = 3'd7;

  // Run phases
  localparam [1:0] P_CUBE = 2'd0;
  localparam [1:0] P_MAPBK = 2'd1;
  localparam [1:0] P_DONE = 2'd2;

  reg [2:0] state_reg;
  reg [2:0] state_next;
  reg [`ANM_RES_W-1:0] cause_reg;
  reg [`ANM_RES_W-1:0] status_reg;
  reg end_clear_reg;
  reg timeout_reg;
  reg table_busy_reg;

  // Job fields
  wire [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire [`ANM_EST_W-1:0] job_est = job_cfg[`ANM_JOB_EST];
  wire [2:0] job_fuse_k = job_cfg[`ANM_JOB_FUSE_K];
  wire job_pooled = job_cfg[`ANM_JOB_POOLED];
  wire [RANGE_W-1:0] job_range = job_cfg[`ANM_JOB_RANGE];
  wire [ROW_W-1:0] job_doppler = job_cfg[`ANM_JOB_DOPPLER];
  wire [5:0] job_tr = job_cfg[`ANM_JOB_TR];
  wire [2:0] job_gr = job_cfg[`ANM_JOB_GR];
  wire [3:0] job_td = job_cfg[`ANM_JOB_TD];
  wire [1:0] job_gd = job_cfg[`ANM_JOB_GD];
  wire [6:0] job_osk = job_cfg[`ANM_JOB_OSK];
  wire [12:0] job_cap = job_cfg[`ANM_JOB_CAP];
  wire [4:0] job_trow = job_cfg[`ANM_JOB_TROW];
  wire [2:0] job_pregion = job_cfg[`ANM_JOB_PREGION];
  // Only the alignment of the record and snapshot bases is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] job_rec_base = job_cfg[`ANM_JOB_REC_BASE];
  wire [ADDR_W-1:0] job_snap_base = job_cfg[`ANM_JOB_SNAP_BASE];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`ANM_CM_MODE_W-1:0] job_cm_mode = job_cfg[`ANM_JOB_CM_MODE];
  wire [`ANM_CM_SHIFT_W-1:0] job_cm_shift = job_cfg[`ANM_JOB_CM_SHIFT];
  wire cm_reads = (job_cm_mode == `ANM_CM_LEARN) || (job_cm_mode == `ANM_CM_DETECT) ||
      (job_cm_mode == `ANM_CM_ALONE);
  wire cm_writes = (job_cm_mode == `ANM_CM_INIT) || cm_reads;
  wire [`ANM_IF_MODE_W-1:0] job_imode = job_cfg[`ANM_JOB_IF_MODE];
  // Only the alignment of the mask base is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] job_mask_base = job_cfg[`ANM_JOB_IF_MASK];
  /* verilator lint_on UNUSEDSIGNAL */
  wire job_blank = (job_imode != `ANM_IF_OFF);
  wire job_stagger = job_cfg[`ANM_JOB_ST_MODE];

  wire [ADDR_W-1:0] cube_base[0:LOOKS-1];
  wire [ADDR_W-1:0] map_base[0:LOOKS-1];
  wire [ADDR_W-1:0] dstride[0:LOOKS-1];
  wire [ADDR_W-1:0] rstride[0:LOOKS-1];
  wire [LOOKS-1:0] look_used;
  wire [LOOKS-1:0] look_misaligned;
  wire [LOOKS-1:0] look_short_stride;
  wire [LOOKS-1:0] look_packed;
  wire [LOOKS-1:0] look_cm_misaligned;

  genvar l;
  generate
    for (l = 0; l < LOOKS; l = l + 1) begin : g_fields
      wire [`ANM_STRIDE_W-1:0] look_dstride = job_cfg[`ANM_JOB_DSTRIDE_LSB(l)+:`ANM_STRIDE_W];
      wire [`ANM_STRIDE_W-1:0] look_rstride = job_cfg[`ANM_JOB_RSTRIDE_LSB(l)+:`ANM_STRIDE_W];
      assign cube_base[l] = job_cfg[`ANM_JOB_CUBE_BASE_LSB(l)+:ADDR_W];
      assign map_base[l] = job_cfg[`ANM_JOB_MAP_BASE_LSB(l)+:ADDR_W];
      assign dstride[l] = {{(ADDR_W - `ANM_STRIDE_W) {1'b0}}, look_dstride};
      assign rstride[l] = {{(ADDR_W - `ANM_STRIDE_W) {1'b0}}, look_rstride};
      assign look_used[l] = (l < job_looks);
      assign look_misaligned[l] = look_used[l] && (|{cube_base[l][4:0], look_dstride[4:0],
                                                      look_rstride[4:0], map_base[l][4:0]});
      assign look_short_stride[l] = look_used[l] && (look_rstride < `ANM_CELL_BYTES);
      assign look_packed[l] = (look_rstride == `ANM_CELL_BYTES);

      // Only the low five bits of the clutter bases are checked
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ADDR_W-1:0] cm_in_base = job_cfg[`ANM_JOB_CM_IN_LSB(l)+:ADDR_W];
      wire [ADDR_W-1:0] cm_out_base = job_cfg[`ANM_JOB_CM_OUT_LSB(l)+:ADDR_W];
      /* verilator lint_on UNUSEDSIGNAL */
      assign look_cm_misaligned[l] = look_used[l] &&
          ((cm_writes && (|cm_out_base[4:0])) || (cm_reads && (|cm_in_base[4:0])));
    end
  endgenerate

  // Configuration check
  wire [7:0] range_span = {1'b0, job_tr, 1'b0} + {4'd0, job_gr, 1'b0} + 8'd1;
  wire [5:0] doppler_span = {1'b0, job_td, 1'b0} + {3'd0, job_gd, 1'b0} + 6'd1;
  wire two_d = (job_est == `ANM_EST_OS2D) || (job_est == `ANM_EST_CMLD2D);
  wire os_rank_used = (job_est == `ANM_EST_OS) || (job_est == `ANM_EST_CMLD) || two_d;
  wire [SPAN_W-1:0] range_train = {1'b0, job_tr, 1'b0};
  wire [SPAN_W-1:0] doppler_train = two_d ? {3'd0, job_td, 1'b0} : {SPAN_W{1'b0}};
  wire [SPAN_W-1:0] os_span = range_train + doppler_train;
  wire [`ANM_CFGERR_W-1:0] check;

  assign check[`ANM_CFGERR_LOOKS] = (job_looks == 3'd0) || (job_looks > LOOKS);
  assign check[`ANM_CFGERR_RANGE] = (job_range == {RANGE_W{1'b0}}) ||
      ({22'd0, job_range} > MAX_RANGE_WORD);
  assign check[`ANM_CFGERR_DOPPLER] = (job_doppler == {ROW_W{1'b0}}) ||
      ({23'd0, job_doppler} > MAX_DOPPLER_WORD);
  // The Gd field is two bits wide, so it cannot exceed its limit of 3
  assign check[`ANM_CFGERR_WINDOW] = (job_tr == 6'd0) || (job_tr > `ANM_MAX_TR) ||
      (job_gr > `ANM_MAX_GR) || (job_td > `ANM_MAX_TD);
  assign check[`ANM_CFGERR_RSPAN] = ({2'd0, range_span} > job_range);
  assign check[`ANM_CFGERR_DSPAN] = ({3'd0, doppler_span} > job_doppler);
  assign check[`ANM_CFGERR_EST] = (job_est > `ANM_EST_CMLD2D);
  assign check[`ANM_CFGERR_FUSE] = !job_pooled && !job_stagger &&
      ((job_fuse_k == 3'd0) || (job_fuse_k > job_looks));
  assign check[`ANM_CFGERR_OSK] = os_rank_used && ((job_osk == 7'd0) || ({1'b0, job_osk} > os_span));
  assign check[`ANM_CFGERR_CAP] = (job_cap == 13'd0) || (job_cap > `ANM_MAX_CAP);
  assign check[`ANM_CFGERR_ALIGN] = (|look_misaligned) || (|job_rec_base[4:0]) ||
      (|job_snap_base[4:0]);
  assign check[`ANM_CFGERR_STRIDE] = |look_short_stride;
  assign check[`ANM_CFGERR_CMODE] = (job_cm_mode > `ANM_CM_ALONE);
  assign check[`ANM_CFGERR_CSHIFT] = cm_reads && ((job_cm_shift == {`ANM_CM_SHIFT_W{1'b0}}) ||
      (job_cm_shift > `ANM_CM_SHIFT_MAX));
  assign check[`ANM_CFGERR_CALIGN] = |look_cm_misaligned;
  assign check[`ANM_CFGERR_IMODE] = (job_imode > `ANM_IF_CROSS);
  assign check[`ANM_CFGERR_ICROSS] = (job_imode == `ANM_IF_CROSS) && (job_looks < 3'd2);
  assign check[`ANM_CFGERR_IEST] = job_blank && ((job_est == `ANM_EST_WCA) ||
      (job_pooled && (job_est != `ANM_EST_CA) && (job_est != `ANM_EST_CC)));
  assign check[`ANM_CFGERR_IALIGN] = job_blank && (|job_mask_base[5:0]);
  assign check[`ANM_CFGERR_SLOOKS] = job_stagger && (job_looks < 3'd2);
  assign check[`ANM_CFGERR_SPOOL] = job_stagger && job_pooled;
  // The fold check verdict comes from dres once its constants are formed
  assign check[`ANM_CFGERR_SALIAS] = 1'b0;

  // Frame geometry, registered at load
  wire [4:0] window_sum = {1'b0, job_td} + {3'd0, job_gd};
  wire [4:0] window_rows = (window_sum == 5'd0) ? 5'd1 : window_sum;
  wire [`ANM_BEATS_W-1:0] range_ext = {{(`ANM_BEATS_W - RANGE_W) {1'b0}}, job_range};
  wire [FILL_W-1:0] window_fill = {{(FILL_W - 6) {1'b0}}, window_rows, 1'b0};
  wire [FILL_W-1:0] doppler_fill = {{(FILL_W - ROW_W) {1'b0}}, job_doppler};

  reg [`ANM_CFGERR_W-1:0] cfg_err_reg;
  reg [`ANM_LOOK_W-1:0] last_look_reg;
  reg [RANGE_W-1:0] last_cell_reg;
  reg [ROW_W-1:0] last_row_reg;
  reg [ROW_W-1:0] start_row_reg;
  reg [FILL_W-1:0] readback_last_reg;
  reg [`ANM_BEATS_W-1:0] row_beats_reg;
  reg [`ANM_BEATS_W-1:0] map_beats_reg;
  reg [LOOKS-1:0] packed_reg;
  reg [ACK_W-1:0] ack_total_reg;
  reg [`ANM_NLOOK_W-1:0] looks_reg;
  reg pooled_reg;
  reg [4:0] trow_reg;
  reg [2:0] pregion_reg;
  reg [SPAN_W-1:0] kp_span_reg;
  reg [SPAN_W-1:0] kp_step_reg;
  reg blank_reg;
  reg stagger_reg;

  // Verdict of the config check: at once, or for a stagger job once the fold
  // check is done
  wire fold_verdict = (state_reg == S_FOLD) && st_check_done;
  wire verdict = ((state_reg == S_CHECK) && !stagger_reg) || fold_verdict;
  wire alias_error = fold_verdict && st_alias;
  wire cfg_clean = (cfg_err_reg == {`ANM_CFGERR_W{1'b0}}) && !alias_error;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_err_reg <= {`ANM_CFGERR_W{1'b0}};
    end else if (state_reg == S_LOAD) begin
      cfg_err_reg <= check;
    end else if (alias_error) begin
      cfg_err_reg[`ANM_CFGERR_SALIAS] <= 1'b1;
    end
  end

  // Geometry is qualified by the state, so it needs no reset
  always @(posedge clk) begin
    if (state_reg == S_LOAD) begin
      last_look_reg <= job_looks[1:0] - 2'd1;
      last_cell_reg <= job_range - 1'b1;
      last_row_reg <= job_doppler - 1'b1;
      start_row_reg <= job_doppler - {4'd0, window_rows};
      readback_last_reg <= (job_blank ? doppler_fill + window_fill : window_fill) -
          {{(FILL_W - 1) {1'b0}}, 1'b1};
      row_beats_reg <= (range_ext << 4) + (range_ext << 3);
      map_beats_reg <= (range_ext + 7) >> 3;
      packed_reg <= look_packed;
      ack_total_reg <= ({2'd0, job_doppler} << (job_looks[2] ? 2 : job_looks[1] ? 1 : 0)) +
          ((job_looks == 3'd3) ? {2'd0, job_doppler} : {ACK_W{1'b0}});
      looks_reg <= job_looks;
      pooled_reg <= job_pooled;
      trow_reg <= job_trow;
      pregion_reg <= job_pregion;
      kp_span_reg <= os_span;
      kp_step_reg <= ({1'b0, job_osk} > os_span) ? os_span : {1'b0, job_osk};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      blank_reg   <= 1'b0;
      stagger_reg <= 1'b0;
    end else if (state_reg == S_LOAD) begin
      blank_reg   <= job_blank;
      stagger_reg <= job_stagger;
    end
  end

  // Stop causes, the first one wins
  wire job_live = (state_reg == S_LOAD) || (state_reg == S_CHECK) || (state_reg == S_FOLD) ||
      (state_reg == S_COPY) || (state_reg == S_RUN);
  reg wd_enabled_reg;
  reg [31:0] wd_remaining_reg;
  reg wd_expired_reg;
  wire bus_error = rd_err_valid || wr_err_valid;
  wire [`ANM_RES_W-1:0] new_cause = abort_req ? `ANM_RES_ABORTED :
      bus_error ? `ANM_RES_BUS : wd_expired_reg ? `ANM_RES_TIMEOUT : `ANM_RES_NONE;
  wire stop_now = job_live && (cause_reg == `ANM_RES_NONE) && (new_cause != `ANM_RES_NONE);
  wire stopping = (cause_reg != `ANM_RES_NONE) || stop_now;

  always @(posedge clk) begin
    if (!rst_n) begin
      cause_reg   <= `ANM_RES_NONE;
      timeout_reg <= 1'b0;
    end else begin
      if (job_start) begin
        cause_reg <= `ANM_RES_NONE;
      end else if (stop_now) begin
        cause_reg <= new_cause;
      end
      timeout_reg <= stop_now && (new_cause == `ANM_RES_TIMEOUT);
    end
  end

  // Watchdog: expires once more cycles than the budget have passed since job_start
  always @(posedge clk) begin
    if (!rst_n) begin
      wd_enabled_reg   <= 1'b0;
      wd_remaining_reg <= 32'd0;
      wd_expired_reg   <= 1'b0;
    end else if (job_start) begin
      wd_enabled_reg   <= (watchdog_budget != 32'd0);
      wd_remaining_reg <= watchdog_budget;
      wd_expired_reg   <= 1'b0;
    end else if (job_live && (cause_reg == `ANM_RES_NONE)) begin
      if (wd_remaining_reg != 32'd0) begin
        wd_remaining_reg <= wd_remaining_reg - 32'd1;
      end
      wd_expired_reg <= wd_enabled_reg && (wd_remaining_reg == 32'd1);
    end else begin
      wd_expired_reg <= 1'b0;
    end
  end

  // Table copy: the job's row, then the pooled region
  reg copy_issue_reg;
  reg copy_pooled_reg;
  reg [COPY_W-1:0] copy_index_reg;
  reg pipe_valid_reg;
  reg pipe_pooled_reg;
  reg [COPY_W-1:0] pipe_addr_reg;
  reg sh_wr_en_reg;
  reg sh_wr_pooled_reg;
  reg [COPY_W-1:0] sh_wr_addr_reg;
  reg [`ANM_TENTRY_W-1:0] sh_wr_data_reg;
  wire copy_start = verdict && !stopping && cfg_clean;
  wire copy_last = copy_pooled_reg ? (copy_index_reg == POOL_LAST) : (copy_index_reg == ROW_LAST);
  wire copy_idle = !copy_issue_reg && !pipe_valid_reg && !sh_wr_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy_issue_reg <= 1'b0;
      copy_pooled_reg <= 1'b0;
      copy_index_reg <= {COPY_W{1'b0}};
      pipe_valid_reg <= 1'b0;
      sh_wr_en_reg <= 1'b0;
    end else begin
      if (copy_start) begin
        copy_issue_reg  <= 1'b1;
        copy_pooled_reg <= 1'b0;
        copy_index_reg  <= {COPY_W{1'b0}};
      end else if (copy_issue_reg) begin
        if (stop_now) begin
          copy_issue_reg <= 1'b0;
        end else if (copy_last) begin
          copy_index_reg <= {COPY_W{1'b0}};
          if (pooled_reg && !copy_pooled_reg) begin
            copy_pooled_reg <= 1'b1;
          end else begin
            copy_issue_reg <= 1'b0;
          end
        end else begin
          copy_index_reg <= copy_index_reg + 1'b1;
        end
      end
      pipe_valid_reg <= copy_issue_reg;
      sh_wr_en_reg   <= pipe_valid_reg;
    end
  end

  always @(posedge clk) begin
    pipe_pooled_reg <= copy_pooled_reg;
    pipe_addr_reg <= copy_index_reg;
    sh_wr_pooled_reg <= pipe_pooled_reg;
    sh_wr_addr_reg <= pipe_addr_reg;
    sh_wr_data_reg <= tbl_rd_data;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_busy_reg <= 1'b0;
    end else if (job_start) begin
      table_busy_reg <= 1'b1;
    end else if (verdict && !copy_start) begin
      table_busy_reg <= 1'b0;
    end else if (((state_reg == S_COPY) || (state_reg == S_UNWIND)) && copy_idle) begin
      table_busy_reg <= 1'b0;
    end
  end

  // k' table: k' = ceil(k*n/N) for n = 0..80, with N = 2*Tr, or 2*Tr+2*Td for the
  // 2D estimators. We step k*n = q*N + rem by adding k each entry, which needs
  // one subtraction because k is capped at N. The table runs only for a job that
  // passed its checks, so N <= 80 and rem+k stays below 160.
  reg kp_active_reg;
  reg [KP_W-1:0] kp_n_reg;
  reg [KP_W-1:0] kp_quot_reg;
  reg [SPAN_W-1:0] kp_rem_reg;
  reg kp_wr_en_reg;
  reg [KP_W-1:0] kp_wr_addr_reg;
  reg [KP_W-1:0] kp_wr_data_reg;
  wire [SPAN_W-1:0] kp_sum = kp_rem_reg + kp_step_reg;
  wire kp_wrap = (kp_sum >= kp_span_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      kp_active_reg <= 1'b0;
      kp_wr_en_reg  <= 1'b0;
    end else begin
      if (copy_start) begin
        kp_active_reg <= 1'b1;
      end else if (stop_now || (kp_n_reg == KP_LAST)) begin
        kp_active_reg <= 1'b0;
      end
      kp_wr_en_reg <= kp_active_reg && !stop_now;
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      kp_n_reg <= {KP_W{1'b0}};
      kp_quot_reg <= {KP_W{1'b0}};
      kp_rem_reg <= {SPAN_W{1'b0}};
    end else if (kp_active_reg) begin
      kp_n_reg <= kp_n_reg + 1'b1;
      kp_quot_reg <= kp_quot_reg + {{(KP_W - 1) {1'b0}}, kp_wrap};
      kp_rem_reg <= kp_wrap ? kp_sum - kp_span_reg : kp_sum;
    end
    kp_wr_addr_reg <= kp_n_reg;
    kp_wr_data_reg <= kp_quot_reg + {{(KP_W - 1) {1'b0}}, (kp_rem_reg != {SPAN_W{1'b0}})};
  end

  // Row base addresses. During the copy each look's first fill row base,
  // cube_base + (D-W)*dstride, is built by shift and add, one multiplier bit a cycle.
  reg init_active_reg;
  reg [3:0] init_step_reg;
  reg [ROW_W-1:0] init_multiplier_reg;
  // The phase flags are registered because they steer the operands of all
  // four 40-bit row adders
  reg init_multiply_reg;
  reg init_add_base_reg;
  wire init_multiply = init_multiply_reg;
  wire init_add_base = init_add_base_reg;
  wire [3:0] init_step_next = init_step_reg + 4'd1;
  wire init_bit = init_multiplier_reg[ROW_W-1];
  wire init_done = !init_active_reg && !copy_start;

  always @(posedge clk) begin
    if (!rst_n) begin
      init_active_reg   <= 1'b0;
      init_step_reg     <= 4'd0;
      init_multiply_reg <= 1'b0;
      init_add_base_reg <= 1'b0;
    end else if (copy_start) begin
      init_active_reg   <= 1'b1;
      init_step_reg     <= 4'd0;
      init_multiply_reg <= 1'b1;
      init_add_base_reg <= 1'b0;
    end else if (init_active_reg) begin
      init_step_reg     <= init_step_next;
      init_multiply_reg <= (init_step_next < ROW_W);
      init_add_base_reg <= (init_step_next == ROW_W);
      if (init_step_reg == INIT_STEPS - 1) begin
        init_active_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (copy_start) begin
      init_multiplier_reg <= start_row_reg;
    end else if (init_active_reg) begin
      init_multiplier_reg <= {init_multiplier_reg[ROW_W-2:0], 1'b0};
    end
  end

  // Run command generator
  reg [1:0] gen_phase_reg;
  reg [`ANM_LOOK_W-1:0] gen_look_reg;
  reg [RANGE_W-1:0] gen_cell_reg;
  reg [ROW_W-1:0] gen_row_reg;
  reg gen_row_last_reg;
  reg [FILL_W-1:0] gen_fill_reg;
  reg [ADDR_W-1:0] cell_addr_reg;
  reg [ADDR_W-1:0] look_rstride_reg;
  reg from_row_base_reg;
  reg [ADDR_W-1:0] row_addr_reg[0:LOOKS-1];
  reg [ACK_W-1:0] ack_count_reg;
  reg [ACK_W-1:0] ack_need_reg;
  reg cmd_valid_reg;
  reg [ADDR_W-1:0] cmd_addr_reg;
  reg [`ANM_BEATS_W-1:0] cmd_beats_reg;
  reg [`ANM_RTAG_W-1:0] cmd_tag_reg;

  wire gen_cube = (gen_phase_reg == P_CUBE);
  wire gen_mapbk = (gen_phase_reg == P_MAPBK);
  wire look_packed_now = packed_reg[gen_look_reg];
  wire last_cell = (gen_cell_reg == last_cell_reg);
  wire last_look = (gen_look_reg == last_look_reg);
  wire last_row = gen_row_last_reg;
  wire cube_fill_last = (gen_fill_reg == {1'b0, last_row_reg});
  wire readback_fill_last = (gen_fill_reg == readback_last_reg);
  wire look_row_done = gen_mapbk || look_packed_now || last_cell;
  // Pass 2 also waits for the column tests. intf_done stays high to the end
  // of the job, so it gates every read-back run, not only the first.
  wire readback_ready = (ack_count_reg >= ack_need_reg) && (intf_done || !blank_reg);
  wire [ACK_W-1:0] ack_need_step = ack_need_reg + {{(ACK_W - 3) {1'b0}}, looks_reg};

  // Map rows read back from row d of each look, 2 KB apart
  wire [ADDR_W-1:0] map_row_offset = {{(ADDR_W - ROW_W - 11) {1'b0}}, gen_row_reg, 11'd0};
  wire [ADDR_W-1:0] cube_addr = from_row_base_reg ? row_addr_reg[gen_look_reg] : cell_addr_reg;
  wire [ADDR_W-1:0] readback_addr = map_base[gen_look_reg] + map_row_offset;
  wire [`ANM_RTAG_W-1:0] gen_tag;
  assign gen_tag[`ANM_RTAG_SINK] = gen_mapbk ? `ANM_SINK_MAPBK : `ANM_SINK_CUBE;
  assign gen_tag[`ANM_RTAG_LOOK] = gen_look_reg;
  assign gen_tag[`ANM_RTAG_ROW_END] = look_row_done;

  wire gen_fire = (state_reg == S_RUN) && !stopping && (gen_cube || (gen_mapbk && readback_ready))
      && (!cmd_valid_reg || rd0_cmd_ready);
  wire look_advance = gen_fire && look_row_done;
  wire row_advance = look_advance && last_look;
  wire [`ANM_LOOK_W-1:0] next_look = last_look ? 2'd0 : gen_look_reg + 2'd1;

  always @(posedge clk) begin
    if (!rst_n) begin
      gen_phase_reg <= P_CUBE;
      gen_look_reg  <= 2'd0;
      gen_cell_reg  <= {RANGE_W{1'b0}};
      gen_fill_reg  <= {FILL_W{1'b0}};
    end else if (state_reg == S_CHECK) begin
      gen_phase_reg <= P_CUBE;
      gen_look_reg  <= 2'd0;
      gen_cell_reg  <= {RANGE_W{1'b0}};
      gen_fill_reg  <= {FILL_W{1'b0}};
    end else if (gen_fire) begin
      if (!look_row_done) begin
        gen_cell_reg <= gen_cell_reg + 1'b1;
      end else begin
        gen_cell_reg <= {RANGE_W{1'b0}};
        gen_look_reg <= next_look;
      end
      if (row_advance) begin
        if (gen_cube && cube_fill_last) begin
          gen_phase_reg <= P_MAPBK;
          gen_fill_reg  <= {FILL_W{1'b0}};
        end else if (gen_mapbk && readback_fill_last) begin
          gen_phase_reg <= P_DONE;
        end else begin
          gen_fill_reg <= gen_fill_reg + 1'b1;
        end
      end
    end
  end

  // After D rows the Doppler row has come round to D-W again, where the read-back starts.
  // The last-row flag is registered with the row, because it selects the
  // base of all four 40-bit row adders.
  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      gen_row_reg <= start_row_reg;
      gen_row_last_reg <= (start_row_reg == last_row_reg);
    end else if (row_advance) begin
      gen_row_reg <= last_row ? {ROW_W{1'b0}} : gen_row_reg + 1'b1;
      gen_row_last_reg <= last_row ? (last_row_reg == {ROW_W{1'b0}}) :
          (gen_row_reg + 1'b1 == last_row_reg);
    end
    if (gen_fire) begin
      cell_addr_reg <= cube_addr + look_rstride_reg;
    end
  end

  // The next command's stride and its choice of base (a packed look or the
  // first cell of a row) are registered with the look and cell they belong
  // to, which keeps both selects out of the address add. Every command of a
  // packed look ends its row, so the choice is the last look_row_done.
  always @(posedge clk) begin
    if (!rst_n) begin
      from_row_base_reg <= 1'b1;
    end else if (state_reg == S_CHECK) begin
      from_row_base_reg <= 1'b1;
    end else if (gen_fire) begin
      from_row_base_reg <= look_row_done;
    end
  end

  always @(posedge clk) begin
    if (state_reg == S_CHECK) begin
      look_rstride_reg <= rstride[0];
    end else if (look_advance) begin
      look_rstride_reg <= rstride[next_look];
    end
  end

  // The read-back of fill index D+j waits for the map write acks of fill index j.
  // With D = 1 there is one cube row, so the need is capped at L*D. Pass 2 of a
  // blanking job waits for all L*D acks before its first run.
  always @(posedge clk) begin
    if (!rst_n) begin
      ack_count_reg <= {ACK_W{1'b0}};
      ack_need_reg  <= {ACK_W{1'b0}};
    end else if (state_reg == S_CHECK) begin
      ack_count_reg <= {ACK_W{1'b0}};
      ack_need_reg  <= blank_reg ? ack_total_reg : {{(ACK_W - 3) {1'b0}}, looks_reg};
    end else begin
      if (map_row_ack) begin
        ack_count_reg <= ack_count_reg + 1'b1;
      end
      if (row_advance && gen_mapbk) begin
        ack_need_reg <= (ack_need_step > ack_total_reg) ? ack_total_reg : ack_need_step;
      end
    end
  end

  generate
    for (l = 0; l < LOOKS; l = l + 1) begin : g_row_addr
      wire [ADDR_W-1:0] augend = init_multiply ? {row_addr_reg[l][ADDR_W-2:0], 1'b0} :
          row_addr_reg[l];
      wire [ADDR_W-1:0] addend = init_multiply ? (init_bit ? dstride[l] : {ADDR_W{1'b0}}) :
          init_add_base ? cube_base[l] : dstride[l];
      wire [ADDR_W-1:0] sum = augend + addend;
      wire advance = look_advance && gen_cube && (gen_look_reg == l);

      // The bases restart with the copy. A stagger job waits for the fold
      // check between S_CHECK and the copy, and the shift-add of a job that
      // unwound during its copy may still be running then.
      always @(posedge clk) begin
        if (copy_start) begin
          row_addr_reg[l] <= {ADDR_W{1'b0}};
        end else if (init_active_reg) begin
          row_addr_reg[l] <= sum;
        end else if (advance) begin
          row_addr_reg[l] <= last_row ? cube_base[l] : sum;
        end
      end
    end
  endgenerate

  // Command register. A command still waiting when the job stops is withdrawn.
  always @(posedge clk) begin
    if (!rst_n) begin
      cmd_valid_reg <= 1'b0;
    end else if (stopping) begin
      cmd_valid_reg <= 1'b0;
    end else if (gen_fire) begin
      cmd_valid_reg <= 1'b1;
    end else if (rd0_cmd_ready) begin
      cmd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (gen_fire) begin
      cmd_addr_reg  <= gen_mapbk ? readback_addr : cube_addr;
      cmd_beats_reg <= gen_mapbk ? map_beats_reg : look_packed_now ? row_beats_reg : CELL_BEATS;
      cmd_tag_reg   <= gen_tag;
    end
  end

  // Sequencer
  wire units_idle = rd_idle && wr_idle && int_idle && rb_idle && gth_idle && cm_idle && intf_idle &&
      dres_idle;
  wire frame_complete = (gen_phase_reg == P_DONE) && !cmd_valid_reg && scan_done && frame_done &&
      units_idle;
  wire copy_complete = !table_busy_reg && !kp_active_reg && !kp_wr_en_reg && init_done;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (job_pending) begin
          state_next = S_LOAD;
        end
      end
      S_LOAD:  state_next = S_CHECK;
      S_CHECK: begin
        if (stopping) begin
          state_next = S_UNWIND;
        end else if (stagger_reg) begin
          state_next = S_FOLD;
        end else if (!cfg_clean) begin
          state_next = S_END;
        end else begin
          state_next = S_COPY;
        end
      end
      S_FOLD: begin
        if (stopping) begin
          state_next = S_UNWIND;
        end else if (!st_check_done) begin
          state_next = S_FOLD;
        end else if (!cfg_clean) begin
          state_next = S_END;
        end else begin
          state_next = S_COPY;
        end
      end
      S_COPY: begin
        if (stopping) begin
          state_next = S_UNWIND;
        end else if (copy_complete) begin
          state_next = S_RUN;
        end
      end
      S_RUN: begin
        if (stopping) begin
          state_next = S_UNWIND;
        end else if (frame_complete) begin
          state_next = S_END;
        end
      end
      S_UNWIND: begin
        if (units_idle && copy_idle && !table_busy_reg) begin
          state_next = S_END;
        end
      end
      S_END:   state_next = S_IDLE;
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      status_reg <= `ANM_RES_NONE;
      end_clear_reg <= 1'b0;
    end else begin
      state_reg <= state_next;
      if (state_next == S_END && state_reg != S_END) begin
        end_clear_reg <= (state_reg == S_UNWIND);
        if (state_reg == S_UNWIND) begin
          status_reg <= cause_reg;
        end else if ((state_reg == S_CHECK) || (state_reg == S_FOLD)) begin
          status_reg <= `ANM_RES_CONFIG;
        end else begin
          status_reg <= `ANM_RES_DONE;
        end
      end
    end
  end

  // Outputs
  wire ending = (state_reg == S_END);

  assign job_start = (state_reg == S_IDLE) && job_pending;
  assign job_clear = (state_reg == S_CHECK) || (ending && end_clear_reg);
  assign unwind = (state_reg == S_UNWIND);
  assign job_end = ending;
  assign end_status = ending ? status_reg : `ANM_RES_NONE;
  assign cfg_err = (ending && (status_reg == `ANM_RES_CONFIG)) ? cfg_err_reg :
      {`ANM_CFGERR_W{1'b0}};
  assign timeout = timeout_reg;
  assign ctl_busy = (state_reg != S_IDLE);
  assign ctl_unwinding = unwind;
  assign job_run = (state_reg == S_RUN);

  assign table_busy = table_busy_reg;
  assign tbl_rd_en = copy_issue_reg;
  assign tbl_rd_addr = copy_pooled_reg ? {pregion_reg, copy_index_reg} :
      {trow_reg, copy_index_reg[6:0]};
  assign sh_wr_en = sh_wr_en_reg;
  assign sh_wr_pooled = sh_wr_pooled_reg;
  assign sh_wr_addr = sh_wr_addr_reg;
  assign sh_wr_data = sh_wr_data_reg;
  assign kp_wr_en = kp_wr_en_reg;
  assign kp_wr_addr = kp_wr_addr_reg;
  assign kp_wr_data = kp_wr_data_reg;

  assign rd0_cmd_valid = cmd_valid_reg;
  assign rd0_cmd_addr = cmd_addr_reg;
  assign rd0_cmd_beats = cmd_beats_reg;
  assign rd0_cmd_tag = cmd_tag_reg;

endmodule
