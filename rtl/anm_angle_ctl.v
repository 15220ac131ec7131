// Angle job sequencer
//
// We start the head job, check its fields and the channel entries of its bank,
// and then read its CFAR records a few ahead of the transform. Each record
// gives a descriptor to peak and, when it uses a look, one to cal and one
// snapshot read per look. The job ends when every angle record is
// acknowledged, or when the units are idle after a bus error, an abort or the
// watchdog.

`include "anm_angle_defs.vh"

module anm_angle_ctl (
    input wire clk,
    input wire rst_n,

    // Job queue and result
    input  wire                    head_valid,
    input  wire [  `ANG_JOB_W-1:0] head_job,
    input  wire [            31:0] wd_budget,
    input  wire                    abort_req,
    output wire                    job_start,
    output wire                    job_end,
    output wire [ `ANG_CODE_W-1:0] end_code,
    output wire [`ANG_COUNT_W-1:0] end_records,
    output wire [  `ANG_CFG_W-1:0] end_cfg,
    output wire                    wd_expire,
    output wire                    ctl_checking,
    output wire                    ctl_unwinding,

    // Job-wide controls
    output wire [`ANG_JOB_W-1:0] job_cfg,
    output wire                  job_clear,
    output wire                  unwind,

    // Channel entries of the running bank
    output wire                   chk_en,
    output wire [  `ANG_CH_W-1:0] chk_index,
    input  wire [`ANG_CHAN_W-1:0] chk_entry,

    // Record reads
    output wire                    rd0_cmd_valid,
    input  wire                    rd0_cmd_ready,
    output wire [ `ANM_ADDR_W-1:0] rd0_cmd_addr,
    output wire [`ANM_BEATS_W-1:0] rd0_cmd_beats,
    output wire [ `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input  wire                    cube_valid,
    output wire                    cube_ready,
    input  wire [ `ANM_DATA_W-1:0] cube_data,

    // Snapshot reads
    output wire                    rd1_cmd_valid,
    input  wire                    rd1_cmd_ready,
    output wire [ `ANM_ADDR_W-1:0] rd1_cmd_addr,
    output wire [`ANM_BEATS_W-1:0] rd1_cmd_beats,

    // Record descriptors to peak
    output wire                    pd_valid,
    input  wire                    pd_ready,
    output wire [`ANG_COUNT_W-1:0] pd_index,
    output wire [`ANG_LMASK_W-1:0] pd_looks,
    output wire [            31:0] pd_cword0,
    output wire [            31:0] pd_cword1,

    // Record descriptors to cal
    output wire                    cd_valid,
    input  wire                    cd_ready,
    output wire [`ANG_LMASK_W-1:0] cd_looks,
    output wire [    `ANG_D_W-1:0] cd_doppler,
    output wire [ `ANG_DOFF_W-1:0] cd_doff,
    output wire [ `ANG_FOLD_W-1:0] cd_fold,

    // Progress and drain
    input wire rec_ack,
    input wire rd_err_valid,
    input wire wr_err_valid,
    input wire rd_idle,
    input wire wr_idle,
    input wire cal_idle,
    input wire fft_idle,
    input wire peak_idle
);

  localparam ADDR_W = `ANM_ADDR_W;
  localparam COUNT_W = `ANG_COUNT_W;
  localparam LMASK_W = `ANG_LMASK_W;
  localparam CHAN_W = `ANG_CHAN_W;
  localparam CFG_W = `ANG_CFG_W;
  localparam CODE_W = `ANG_CODE_W;
  localparam STRIDE_W = 12;
  localparam AHEAD_W = 3;
  localparam CHECK_W = 8;
  localparam [CHECK_W-1:0] LAST_ENTRY = `ANG_CHANNELS - 1;
  // The entry reads take 192 cycles and the last entry is judged two cycles
  // later, so the verdict falls in cycle 195 after job_start
  localparam [CHECK_W-1:0] LAST_CHECK = `ANG_CHANNELS + 1;
  localparam [AHEAD_W-1:0] AHEAD_LIMIT = 3'd5;
  localparam [`ANM_BEATS_W-1:0] RECORD_BEATS = 1;
  localparam [`ANM_BEATS_W-1:0] SNAP_BEATS = `ANG_SNAP_BEATS;
  localparam [ADDR_W-1:0] RECORD_STEP = `ANG_RECORD_BYTES;
  localparam [CODE_W-1:0] CODE_NONE = 3'd0;

  // States
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CHECK = 3'd1;
  localparam [2:0] S_VERDICT = 3'd2;
  localparam [2:0] S_RUN = 3'd3;
  localparam [2:0] S_UNWIND = 3'd4;
  localparam [2:0] S_END = 3'd5;

  reg [2:0] state_reg;
  reg [2:0] state_next;

  // Job word, taken from the queue head in the start cycle so that every
  // unit sees the new job together with job_clear
  reg [`ANG_JOB_W-1:0] job_cfg_reg;
  wire [`ANG_JOB_W-1:0] job_now = job_start ? head_job : job_cfg_reg;

  // Reset as well, so that the units never see an unknown job word
  always @(posedge clk) begin
    if (!rst_n) begin
      job_cfg_reg <= {`ANG_JOB_W{1'b0}};
    end else if (job_start) begin
      job_cfg_reg <= head_job;
    end
  end

  // Fields of the running job. The sequencer reads only these.
  wire [COUNT_W-1:0] job_count = job_cfg_reg[`ANG_JOB_COUNT];
  wire [`ANM_NLOOK_W-1:0] job_looks = job_cfg_reg[`ANG_JOB_LOOKS];
  wire [LMASK_W-1:0] job_mask = job_cfg_reg[`ANG_JOB_MASK];
  wire job_stagger = job_cfg_reg[`ANG_JOB_STAGGER];
  wire job_comp = job_cfg_reg[`ANG_JOB_COMP];
  wire [`ANG_LOG2_W-1:0] job_na_log2 = job_cfg_reg[`ANG_JOB_NA_LOG2];
  wire [`ANG_LOG2_W-1:0] job_ne_log2 = job_cfg_reg[`ANG_JOB_NE_LOG2];
  wire [4:0] job_slots = job_cfg_reg[`ANG_JOB_SLOTS];
  wire [`ANG_DSIZE_W-1:0] job_dsize = job_cfg_reg[`ANG_JOB_DSIZE];
  wire [ADDR_W-1:0] job_rbase = job_cfg_reg[`ANG_JOB_RBASE];
  wire [ADDR_W-1:0] job_sbase = job_cfg_reg[`ANG_JOB_SBASE];
  // Only the alignment of the angle record base is checked here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ADDR_W-1:0] job_abase = job_cfg_reg[`ANG_JOB_ABASE];
  /* verilator lint_on UNUSEDSIGNAL */

  // Looks of the CFAR job, bit l for look l < L
  reg [LMASK_W-1:0] look_span;

  always @(*) begin
    case (job_looks)
      3'd0: look_span = 4'b0000;
      3'd1: look_span = 4'b0001;
      3'd2: look_span = 4'b0011;
      3'd3: look_span = 4'b0111;
      default: look_span = 4'b1111;
    endcase
  end

  // Field checks
  wire [CFG_W-1:0] field_check;

  assign field_check[`ANG_CFG_COUNT] = (job_count == {COUNT_W{1'b0}}) ||
      (job_count > `ANG_MAX_RECORDS);
  assign field_check[`ANG_CFG_LOOKS] = (job_looks == 3'd0) || (job_looks > `ANG_MAX_LOOKS);
  assign field_check[`ANG_CFG_MASK] = |(job_mask & ~look_span);
  assign field_check[`ANG_CFG_GRID] = (job_na_log2 < 3'd4) || (job_ne_log2 > 3'd3);
  assign field_check[`ANG_CFG_COMP] = job_comp && ((job_slots == 5'd0) ||
      (job_slots > `ANG_MAX_SLOTS) || (job_dsize == {`ANG_DSIZE_W{1'b0}}) ||
      (job_dsize > `ANM_MAX_DOPPLER));
  assign field_check[`ANG_CFG_ALIGN] = (|job_rbase[4:0]) || (|job_sbase[4:0]) || (|job_abase[4:0]);
  assign field_check[`ANG_CFG_POS] = 1'b0;

  // Position limits: a position fails when it has a bit at or above the
  // grid size, so each limit is a mask of the bits that must be clear
  wire [`ANG_AZ_W-1:0] apos_ones = {`ANG_AZ_W{1'b1}};
  wire [`ANG_EL_W-1:0] epos_ones = {`ANG_EL_W{1'b1}};

  reg [CFG_W-1:0] field_err_reg;
  reg [`ANG_AZ_W-1:0] apos_bad_reg;
  reg [`ANG_EL_W-1:0] epos_bad_reg;
  reg slot_check_reg;
  reg [4:0] slots_reg;

  always @(posedge clk) begin
    field_err_reg  <= field_check;
    apos_bad_reg   <= apos_ones << job_na_log2;
    epos_bad_reg   <= epos_ones << job_ne_log2;
    slot_check_reg <= job_comp;
    slots_reg      <= job_slots;
  end

  // Channel entry reads, one a cycle in cycles 1 to 192 of the job
  reg [CHECK_W-1:0] check_count_reg;
  reg entry_due_reg;
  reg entry_valid_reg;
  reg [CHAN_W-1:0] entry_reg;
  reg pos_err_reg;

  wire checking = (state_reg == S_CHECK);
  wire entry_read = checking && (check_count_reg <= LAST_ENTRY);
  wire [`ANG_AZ_W-1:0] entry_apos = entry_reg[`ANG_CHAN_APOS];
  wire [`ANG_EL_W-1:0] entry_epos = entry_reg[`ANG_CHAN_EPOS];
  wire [`ANG_SLOT_W-1:0] entry_slot = entry_reg[`ANG_CHAN_SLOT];
  wire entry_bad = entry_reg[`ANG_CHAN_EN] && ((|(entry_apos & apos_bad_reg)) ||
      (|(entry_epos & epos_bad_reg)) || (slot_check_reg && ({1'b0, entry_slot} >= slots_reg)));

  always @(posedge clk) begin
    if (!rst_n) begin
      check_count_reg <= {CHECK_W{1'b0}};
      entry_due_reg <= 1'b0;
      entry_valid_reg <= 1'b0;
      pos_err_reg <= 1'b0;
    end else if (job_start) begin
      check_count_reg <= {CHECK_W{1'b0}};
      entry_due_reg <= 1'b0;
      entry_valid_reg <= 1'b0;
      pos_err_reg <= 1'b0;
    end else begin
      if (checking) begin
        check_count_reg <= check_count_reg + 1'b1;
      end
      entry_due_reg   <= entry_read;
      entry_valid_reg <= entry_due_reg;
      if (entry_valid_reg && entry_bad) begin
        pos_err_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (entry_due_reg) begin
      entry_reg <= chk_entry;
    end
  end

  wire [CFG_W-1:0] cfg_err = field_err_reg | ({{(CFG_W - 1) {1'b0}}, pos_err_reg} << `ANG_CFG_POS);
  wire cfg_fail = |cfg_err;
  wire config_end = (state_reg == S_VERDICT) && cfg_fail;

  // Stop causes, the first one decides. In one cycle an abort goes before a
  // bus error, and a bus error before the watchdog.
  reg [CODE_W-1:0] cause_reg;
  reg wd_on_reg;
  reg [31:0] wd_left_reg;
  reg wd_hit_reg;
  reg wr_err_seen_reg;

  wire live = checking || ((state_reg == S_VERDICT) && !cfg_fail) || (state_reg == S_RUN);
  wire calm = live && (cause_reg == CODE_NONE);
  wire wd_fire = wd_hit_reg && calm;
  wire bus_error = rd_err_valid || wr_err_valid;
  wire [CODE_W-1:0] new_cause = abort_req ? `ANG_CODE_ABORTED : bus_error ? `ANG_CODE_BUS :
      wd_fire ? `ANG_CODE_TIMEOUT : CODE_NONE;
  wire stop_now = calm && (new_cause != CODE_NONE);

  always @(posedge clk) begin
    if (!rst_n) begin
      cause_reg <= CODE_NONE;
    end else if (job_start) begin
      cause_reg <= CODE_NONE;
    end else if (stop_now) begin
      cause_reg <= new_cause;
    end
  end

  // Watchdog: the budget is loaded in the start cycle and counted down in
  // every cycle the job runs, so it expires B+1 cycles after the start
  always @(posedge clk) begin
    if (!rst_n) begin
      wd_on_reg   <= 1'b0;
      wd_left_reg <= 32'd0;
      wd_hit_reg  <= 1'b0;
    end else if (job_start) begin
      wd_on_reg   <= (wd_budget != 32'd0);
      wd_left_reg <= wd_budget;
      wd_hit_reg  <= 1'b0;
    end else if (calm) begin
      if (wd_left_reg != 32'd0) begin
        wd_left_reg <= wd_left_reg - 32'd1;
      end
      wd_hit_reg <= wd_on_reg && (wd_left_reg == 32'd1);
    end else begin
      wd_hit_reg <= 1'b0;
    end
  end

  // Run setup, formed during the check
  reg [STRIDE_W-1:0] rec_stride_reg;
  reg [LMASK_W-1:0] look_span_reg;
  reg [LMASK_W-1:0] mask_reg;
  reg stagger_reg;

  always @(posedge clk) begin
    rec_stride_reg <= {job_looks, 9'd0} + {1'b0, job_looks, 8'd0};
    look_span_reg  <= look_span;
    mask_reg       <= job_mask;
    stagger_reg    <= job_stagger;
  end

  wire running = (state_reg == S_RUN);
  wire run_start = (state_reg == S_VERDICT) && !cfg_fail && !stop_now;
  wire quiet = stop_now || (state_reg == S_UNWIND);

  // Record reads, in order and at most AHEAD_LIMIT records past the oldest
  // angle record not yet acknowledged
  reg rd0_valid_reg;
  reg [ADDR_W-1:0] rd0_addr_reg;
  reg [ADDR_W-1:0] rd0_next_reg;
  reg [COUNT_W-1:0] issued_reg;
  reg [AHEAD_W-1:0] ahead_reg;

  wire rd0_free = !rd0_valid_reg || rd0_cmd_ready;
  wire rec_issue = running && !stop_now && (issued_reg != job_count) && (ahead_reg != AHEAD_LIMIT) &&
      rd0_free;

  always @(posedge clk) begin
    if (!rst_n) begin
      rd0_valid_reg <= 1'b0;
      issued_reg <= {COUNT_W{1'b0}};
      ahead_reg <= {AHEAD_W{1'b0}};
    end else if (job_start) begin
      rd0_valid_reg <= 1'b0;
      issued_reg <= {COUNT_W{1'b0}};
      ahead_reg <= {AHEAD_W{1'b0}};
    end else begin
      if (quiet) begin
        rd0_valid_reg <= 1'b0;
      end else if (rec_issue) begin
        rd0_valid_reg <= 1'b1;
      end else if (rd0_cmd_ready) begin
        rd0_valid_reg <= 1'b0;
      end
      if (rec_issue) begin
        issued_reg <= issued_reg + 1'b1;
      end
      ahead_reg <= ahead_reg + {{(AHEAD_W - 1) {1'b0}}, rec_issue} -
          {{(AHEAD_W - 1) {1'b0}}, rec_ack};
    end
  end

  always @(posedge clk) begin
    if (run_start) begin
      rd0_next_reg <= job_rbase;
    end else if (rec_issue) begin
      rd0_next_reg <= rd0_next_reg + RECORD_STEP;
    end
    if (rec_issue) begin
      rd0_addr_reg <= rd0_next_reg;
    end
  end

  // Record held for dispatch
  wire [31:0] word0 = cube_data[31:0];
  wire [31:0] word1 = cube_data[63:32];
  wire [`ANG_DOFF_W-1:0] word2_doff = cube_data[95:80];
  // The rest of the CFAR record carries nothing the angle block uses
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] word2_rest = cube_data[79:64];
  wire [`ANM_DATA_W-97:0] record_rest = cube_data[`ANM_DATA_W-1:96];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LMASK_W-1:0] rec_blank = word0[31:28];
  wire [2:0] rec_matched = word0[27:25];
  wire [`ANM_ST_STATE_W-1:0] rec_state = word1[27:26];
  wire rec_paired = (rec_state == `ANM_ST_RESOLVED) || (rec_state == `ANM_ST_AMBIGUOUS);
  wire [LMASK_W-1:0] stagger_keep = {rec_matched & {3{rec_paired}}, 1'b1};
  wire [LMASK_W-1:0] looks_open = mask_reg & ~rec_blank & look_span_reg;
  wire [LMASK_W-1:0] looks_used = stagger_reg ? (looks_open & stagger_keep) : looks_open;

  reg rec_busy_reg;
  reg pd_pending_reg;
  reg cd_pending_reg;
  reg [LMASK_W-1:0] snap_left_reg;
  reg [COUNT_W-1:0] rec_index_reg;
  reg [LMASK_W-1:0] rec_looks_reg;
  reg [31:0] rec_word0_reg;
  reg [31:0] rec_word1_reg;
  reg [`ANG_DOFF_W-1:0] rec_doff_reg;
  reg [`ANG_FOLD_W-1:0] rec_fold_reg;

  assign cube_ready = running && !rec_busy_reg;
  wire rec_take = cube_valid && cube_ready && !stop_now;
  wire rec_retire = rec_busy_reg && !pd_pending_reg && !cd_pending_reg &&
      (snap_left_reg == {LMASK_W{1'b0}});

  // Snapshot commands, lowest look first
  reg rd1_valid_reg;
  reg [ADDR_W-1:0] rd1_addr_reg;
  reg [ADDR_W-1:0] snap_base_reg;
  reg [STRIDE_W-1:0] look_offset;

  wire [LMASK_W-1:0] snap_pick = snap_left_reg & ~(snap_left_reg - 1'b1);
  wire snap_issue = rec_busy_reg && !quiet && (snap_left_reg != {LMASK_W{1'b0}}) &&
      (!rd1_valid_reg || rd1_cmd_ready);

  always @(*) begin
    case (snap_pick)
      4'b0010: look_offset = 12'd768;
      4'b0100: look_offset = 12'd1536;
      4'b1000: look_offset = 12'd2304;
      default: look_offset = 12'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_busy_reg   <= 1'b0;
      pd_pending_reg <= 1'b0;
      cd_pending_reg <= 1'b0;
      snap_left_reg  <= {LMASK_W{1'b0}};
      rec_index_reg  <= {COUNT_W{1'b0}};
      rd1_valid_reg  <= 1'b0;
    end else if (job_start) begin
      rec_busy_reg   <= 1'b0;
      pd_pending_reg <= 1'b0;
      cd_pending_reg <= 1'b0;
      snap_left_reg  <= {LMASK_W{1'b0}};
      rec_index_reg  <= {COUNT_W{1'b0}};
      rd1_valid_reg  <= 1'b0;
    end else if (quiet) begin
      rec_busy_reg   <= 1'b0;
      pd_pending_reg <= 1'b0;
      cd_pending_reg <= 1'b0;
      snap_left_reg  <= {LMASK_W{1'b0}};
      rd1_valid_reg  <= 1'b0;
    end else begin
      if (rec_take) begin
        rec_busy_reg   <= 1'b1;
        pd_pending_reg <= 1'b1;
        cd_pending_reg <= (looks_used != {LMASK_W{1'b0}});
        snap_left_reg  <= looks_used;
      end else begin
        if (rec_retire) begin
          rec_busy_reg  <= 1'b0;
          rec_index_reg <= rec_index_reg + 1'b1;
        end
        if (pd_ready) begin
          pd_pending_reg <= 1'b0;
        end
        if (cd_ready) begin
          cd_pending_reg <= 1'b0;
        end
        if (snap_issue) begin
          snap_left_reg <= snap_left_reg & ~snap_pick;
        end
      end
      if (snap_issue) begin
        rd1_valid_reg <= 1'b1;
      end else if (rd1_cmd_ready) begin
        rd1_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      rec_looks_reg <= looks_used;
      rec_word0_reg <= word0;
      rec_word1_reg <= word1;
      rec_doff_reg  <= word2_doff;
      rec_fold_reg  <= stagger_reg ? word1[31:28] : {`ANG_FOLD_W{1'b0}};
    end
    if (run_start) begin
      snap_base_reg <= job_sbase;
    end else if (rec_retire) begin
      snap_base_reg <= snap_base_reg + {{(ADDR_W - STRIDE_W) {1'b0}}, rec_stride_reg};
    end
    if (snap_issue) begin
      rd1_addr_reg <= snap_base_reg + {{(ADDR_W - STRIDE_W) {1'b0}}, look_offset};
    end
  end

  // Angle records written. A write error stops the count for the rest of the
  // job, because the records above the failing one are not valid.
  reg [COUNT_W-1:0] done_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      done_count_reg  <= {COUNT_W{1'b0}};
      wr_err_seen_reg <= 1'b0;
    end else if (job_start) begin
      done_count_reg  <= {COUNT_W{1'b0}};
      wr_err_seen_reg <= 1'b0;
    end else begin
      if (wr_err_valid) begin
        wr_err_seen_reg <= 1'b1;
      end
      if (rec_ack && !wr_err_valid && !wr_err_seen_reg) begin
        done_count_reg <= done_count_reg + 1'b1;
      end
    end
  end

  // Sequencer. An unwinding job waits one cycle before it trusts the idle
  // flags, so that a transfer taken in the stop cycle is seen.
  reg unwind_seen_reg;
  reg [CODE_W-1:0] code_reg;

  wire all_idle = rd_idle && wr_idle && cal_idle && fft_idle && peak_idle;
  wire run_done = (done_count_reg == job_count) && all_idle;
  wire unwind_done = unwind_seen_reg && all_idle;

  always @(*) begin
    state_next = state_reg;
    case (state_reg)
      S_IDLE: begin
        if (job_start) begin
          state_next = S_CHECK;
        end
      end
      S_CHECK: begin
        if (stop_now) begin
          state_next = S_UNWIND;
        end else if (check_count_reg == LAST_CHECK) begin
          state_next = S_VERDICT;
        end
      end
      S_VERDICT: begin
        if (cfg_fail) begin
          state_next = S_IDLE;
        end else if (stop_now) begin
          state_next = S_UNWIND;
        end else begin
          state_next = S_RUN;
        end
      end
      S_RUN: begin
        if (stop_now) begin
          state_next = S_UNWIND;
        end else if (run_done) begin
          state_next = S_END;
        end
      end
      S_UNWIND: begin
        if (unwind_done) begin
          state_next = S_END;
        end
      end
      default: state_next = S_IDLE;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= S_IDLE;
      unwind_seen_reg <= 1'b0;
      code_reg <= CODE_NONE;
    end else begin
      state_reg <= state_next;
      unwind_seen_reg <= (state_reg == S_UNWIND);
      if ((state_reg == S_RUN) && (state_next == S_END)) begin
        code_reg <= `ANG_CODE_DONE;
      end else if ((state_reg == S_UNWIND) && (state_next == S_END)) begin
        code_reg <= cause_reg;
      end
    end
  end

  // Outputs
  wire ending = (state_reg == S_END);

  assign job_start = (state_reg == S_IDLE) && head_valid && !abort_req;
  assign job_end = ending || config_end;
  assign end_code = config_end ? `ANG_CODE_CONFIG : (ending ? code_reg : CODE_NONE);
  assign end_records = done_count_reg;
  assign end_cfg = config_end ? cfg_err : {CFG_W{1'b0}};
  assign wd_expire = wd_fire;
  assign ctl_checking = checking;
  assign ctl_unwinding = (state_reg == S_UNWIND);

  assign job_cfg = job_now;
  assign job_clear = job_start;
  assign unwind = (state_reg == S_UNWIND);

  assign chk_en = entry_read;
  assign chk_index = check_count_reg;

  assign rd0_cmd_valid = rd0_valid_reg;
  assign rd0_cmd_addr = rd0_addr_reg;
  assign rd0_cmd_beats = RECORD_BEATS;
  assign rd0_cmd_tag = {`ANM_RTAG_W{1'b0}};

  assign rd1_cmd_valid = rd1_valid_reg;
  assign rd1_cmd_addr = rd1_addr_reg;
  assign rd1_cmd_beats = SNAP_BEATS;

  assign pd_valid = pd_pending_reg;
  assign pd_index = rec_index_reg;
  assign pd_looks = rec_looks_reg;
  assign pd_cword0 = rec_word0_reg;
  assign pd_cword1 = rec_word1_reg;

  assign cd_valid = cd_pending_reg;
  assign cd_looks = rec_looks_reg;
  assign cd_doppler = rec_word0_reg[24:16];
  assign cd_doff = rec_doff_reg;
  assign cd_fold = rec_fold_reg;

endmodule
