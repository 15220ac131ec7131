// Job-end bound proof harness for anm_angle_ctl

`include "anm_angle_defs.vh"

module anm_angle_ctl_formal #(
    // PROGRESS = 0 keeps only the drain rule, so the read port, the units and
    // the writes may stall for ever and only a stop ends the job. PROGRESS = 1
    // adds the response times of the normal path and the DONE bound.
    parameter int PROGRESS = 0,
    // REACH picks one reach goal and turns the properties off
    parameter int REACH    = 0
) (
    input logic clk,

    // Free stimulus
    input logic                   head_valid_in,
    input logic [           31:0] budget_in,
    input logic                   abort_in,
    input logic                   rd_err_in,
    input logic                   wr_err_in,
    input logic [`ANG_CHAN_W-1:0] chk_entry_in,
    input logic                   rd0_ready_in,
    input logic                   rd1_ready_in,
    input logic                   cube_valid_in,
    input logic [           95:0] cube_word_in,
    input logic                   pd_ready_in,
    input logic                   cd_ready_in,
    input logic                   rec_ack_in,
    input logic [            4:0] idle_in,

    // Job fields of the queue head
    input logic [`ANG_COUNT_W-1:0] count_in,
    input logic [             2:0] looks_in,
    input logic [             3:0] mask_in,
    input logic                    stagger_in,
    input logic                    comp_in,
    input logic [             2:0] na_log2_in,
    input logic [             2:0] ne_log2_in,
    input logic [             4:0] slots_in,
    input logic [             8:0] dsize_in,
    input logic [             2:0] misaligned_in
);

  // Job-end bound
  localparam int T_CHK = 192;
  localparam int MARGIN = 32;

  // Proof size: up to MAX_J records. A longer legal job is allowed and only
  // the DONE bound leaves it out.
  localparam int MAX_J = 3;

  // Response times of the neighbours, in cycles. R and W are the longest read
  // and write latencies, T_LOOK and T_REC the unit times of one look and one
  // record, and DRAIN the drain time, max(R, W, 8).
  localparam int R = 2;
  localparam int W = 2;
  localparam int T_LOOK = 3;
  localparam int T_REC = 3;
  localparam int DRAIN = 8;
  localparam int CMD_WAIT = 1;
  localparam int DESC_WAIT = 1;
  localparam int DONE_WAIT = 2;

  localparam int AGE_W = 12;

  // Reset in the first cycle only
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Queue head. Bases are 0 or misaligned by one byte, and the record count
  // is either small or above the limit.
  logic [`ANG_JOB_W-1:0] head_job;

  always_comb begin
    head_job = '0;
    head_job[`ANG_JOB_COUNT] = count_in;
    head_job[`ANG_JOB_LOOKS] = looks_in;
    head_job[`ANG_JOB_MASK] = mask_in;
    head_job[`ANG_JOB_STAGGER] = stagger_in;
    head_job[`ANG_JOB_COMP] = comp_in;
    head_job[`ANG_JOB_NA_LOG2] = na_log2_in;
    head_job[`ANG_JOB_NE_LOG2] = ne_log2_in;
    head_job[`ANG_JOB_SLOTS] = slots_in;
    head_job[`ANG_JOB_DSIZE] = dsize_in;
    head_job[`ANG_JOB_RBASE] = {39'd0, misaligned_in[0]};
    head_job[`ANG_JOB_SBASE] = {39'd0, misaligned_in[1]};
    head_job[`ANG_JOB_ABASE] = {39'd0, misaligned_in[2]};
  end

  always_comb begin
    assume (count_in <= `ANG_COUNT_W'(MAX_J) || count_in > `ANG_COUNT_W'(`ANG_MAX_RECORDS));
  end

  // Design
  wire job_start;
  wire job_end;
  wire [`ANG_CODE_W-1:0] end_code;
  wire [`ANG_COUNT_W-1:0] end_records;
  wire [`ANG_CFG_W-1:0] end_cfg;
  wire wd_expire;
  wire ctl_checking;
  wire ctl_unwinding;
  wire [`ANG_JOB_W-1:0] job_cfg;
  wire job_clear;
  wire unwind;
  wire chk_en;
  wire [`ANG_CH_W-1:0] chk_index;
  wire rd0_cmd_valid;
  wire rd1_cmd_valid;
  wire cube_ready;
  wire pd_valid;
  wire cd_valid;
  wire [`ANG_LMASK_W-1:0] pd_looks;

  anm_angle_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid_in),
      .head_job     (head_job),
      .wd_budget    (budget_in),
      .abort_req    (abort_in),
      .job_start    (job_start),
      .job_end      (job_end),
      .end_code     (end_code),
      .end_records  (end_records),
      .end_cfg      (end_cfg),
      .wd_expire    (wd_expire),
      .ctl_checking (ctl_checking),
      .ctl_unwinding(ctl_unwinding),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .chk_en       (chk_en),
      .chk_index    (chk_index),
      .chk_entry    (chk_entry_in),
      .rd0_cmd_valid(rd0_cmd_valid),
      .rd0_cmd_ready(rd0_ready_in),
      .rd0_cmd_addr (),
      .rd0_cmd_beats(),
      .rd0_cmd_tag  (),
      .cube_valid   (cube_valid_in),
      .cube_ready   (cube_ready),
      .cube_data    ({160'd0, cube_word_in}),
      .rd1_cmd_valid(rd1_cmd_valid),
      .rd1_cmd_ready(rd1_ready_in),
      .rd1_cmd_addr (),
      .rd1_cmd_beats(),
      .pd_valid     (pd_valid),
      .pd_ready     (pd_ready_in),
      .pd_index     (),
      .pd_looks     (pd_looks),
      .pd_cword0    (),
      .pd_cword1    (),
      .cd_valid     (cd_valid),
      .cd_ready     (cd_ready_in),
      .cd_looks     (),
      .cd_doppler   (),
      .cd_doff      (),
      .cd_fold      (),
      .rec_ack      (rec_ack_in),
      .rd_err_valid (rd_err_in),
      .wr_err_valid (wr_err_in),
      .rd_idle      (idle_in[0]),
      .wr_idle      (idle_in[1]),
      .cal_idle     (idle_in[2]),
      .fft_idle     (idle_in[3]),
      .peak_idle    (idle_in[4])
  );

  // Our copy of the job, taken at job_start
  logic [`ANG_COUNT_W-1:0] count_reg;
  logic [2:0] looks_reg;
  logic [3:0] mask_reg;
  logic comp_reg;
  logic [2:0] na_log2_reg;
  logic [2:0] ne_log2_reg;
  logic [4:0] slots_reg;
  logic [8:0] dsize_reg;
  logic [2:0] misaligned_reg;

  always_ff @(posedge clk) begin
    if (job_start) begin
      count_reg      <= count_in;
      looks_reg      <= looks_in;
      mask_reg       <= mask_in;
      comp_reg       <= comp_in;
      na_log2_reg    <= na_log2_in;
      ne_log2_reg    <= ne_log2_in;
      slots_reg      <= slots_in;
      dsize_reg      <= dsize_in;
      misaligned_reg <= misaligned_in;
    end
  end

  // Job bookkeeping. A job is open from the cycle after job_start up to and
  // including its job_end cycle, and age counts its cycles from 0 in the
  // job_start cycle. The watchdog copy reaches zero in cycle B + 1.
  logic job_open_reg;
  logic [AGE_W-1:0] age_reg;
  logic budget_set_reg;
  logic [31:0] watch_reg;
  logic [3:0] overrun_reg;
  logic stopped_reg;
  logic [3:0] since_stop_reg;
  logic cmd_seen_reg;
  logic read_seen_reg;
  logic write_seen_reg;
  logic pos_bad_reg;
  logic entry_due_reg;

  // A stop cause reaches the sequencer while the job runs and before it ends
  wire stop_event = job_open_reg && !job_end && !stopped_reg && (abort_in || rd_err_in ||
                                                                  wr_err_in || wd_expire);

  wire entry_bad = chk_entry_in[`ANG_CHAN_EN] &&
      ((chk_entry_in[`ANG_CHAN_APOS] >> na_log2_reg) != '0 ||
       (chk_entry_in[`ANG_CHAN_EPOS] >> ne_log2_reg) != '0 ||
       (comp_reg && {1'b0, chk_entry_in[`ANG_CHAN_SLOT]} >= slots_reg));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open_reg <= 1'b0;
      age_reg <= '0;
      budget_set_reg <= 1'b0;
      watch_reg <= '0;
      overrun_reg <= '0;
      stopped_reg <= 1'b0;
      since_stop_reg <= '0;
      cmd_seen_reg <= 1'b0;
      read_seen_reg <= 1'b0;
      write_seen_reg <= 1'b0;
      pos_bad_reg <= 1'b0;
      entry_due_reg <= 1'b0;
    end else if (job_start) begin
      job_open_reg <= 1'b1;
      age_reg <= AGE_W'(1);
      budget_set_reg <= (budget_in != '0);
      watch_reg <= budget_in;
      overrun_reg <= '0;
      stopped_reg <= 1'b0;
      since_stop_reg <= '0;
      cmd_seen_reg <= 1'b0;
      read_seen_reg <= 1'b0;
      write_seen_reg <= 1'b0;
      pos_bad_reg <= 1'b0;
      entry_due_reg <= 1'b0;
    end else begin
      if (job_end) job_open_reg <= 1'b0;
      if (job_open_reg && age_reg != '1) age_reg <= age_reg + 1'b1;
      if (job_open_reg) begin
        if (watch_reg != '0) begin
          watch_reg <= watch_reg - 1'b1;
        end else if (overrun_reg != '1) begin
          overrun_reg <= overrun_reg + 1'b1;
        end
      end
      if (stop_event) begin
        stopped_reg <= 1'b1;
        since_stop_reg <= 4'd1;
      end else if (stopped_reg && since_stop_reg != '1) begin
        since_stop_reg <= since_stop_reg + 1'b1;
      end
      if (rd0_cmd_valid || rd1_cmd_valid) cmd_seen_reg <= 1'b1;
      if ((rd0_cmd_valid && rd0_ready_in) || (rd1_cmd_valid && rd1_ready_in)) begin
        read_seen_reg <= 1'b1;
      end
      if (pd_valid && pd_ready_in) write_seen_reg <= 1'b1;
      entry_due_reg <= chk_en;
      if (entry_due_reg && entry_bad) pos_bad_reg <= 1'b1;
    end
  end

  // Config check failures from the raw fields and the entries read
  logic [`ANG_CFG_W-1:0] expect_cfg;
  logic [3:0] span;

  always_comb begin
    case (looks_reg)
      3'd0: span = 4'b0000;
      3'd1: span = 4'b0001;
      3'd2: span = 4'b0011;
      3'd3: span = 4'b0111;
      default: span = 4'b1111;
    endcase
    expect_cfg = '0;
    expect_cfg[`ANG_CFG_COUNT] = (count_reg == '0) || (count_reg > `ANG_COUNT_W'(`ANG_MAX_RECORDS));
    expect_cfg[`ANG_CFG_LOOKS] = (looks_reg == 3'd0) || (looks_reg > 3'd4);
    expect_cfg[`ANG_CFG_MASK] = (mask_reg & ~span) != '0;
    expect_cfg[`ANG_CFG_GRID] = (na_log2_reg < 3'd4) || (ne_log2_reg > 3'd3);
    expect_cfg[`ANG_CFG_COMP] = comp_reg && (slots_reg == '0 || slots_reg > 5'd16 ||
                                             dsize_reg == '0 || dsize_reg > 9'd256);
    expect_cfg[`ANG_CFG_ALIGN] = (misaligned_reg != '0);
    expect_cfg[`ANG_CFG_POS] = pos_bad_reg;
  end

  wire config_end = job_end && (end_code == `ANG_CODE_CONFIG);

  // Environment on every path
  //   No bus error before the job has a read accepted or a record sent to
  //   peak, because nothing of the job is outstanding before.
  //   A record beat comes only for a record read accepted and not yet
  //   delivered, and stays offered until it is taken.
  //   rec_ack comes only for a record that has retired, whose last snapshot
  //   read has been accepted and that is not yet acknowledged.
  //   Drain: from the DRAIN-th cycle of unwind on, every unit is idle.
  logic [2:0] beats_owed_reg;
  logic cube_wait_reg;
  logic [2:0] ready_records_reg;
  logic [4:0] unwind_age_reg;
  logic [`ANG_COUNT_W-1:0] acks_reg;

  wire rd0_fire = rd0_cmd_valid && rd0_ready_in;
  wire cube_take = cube_valid_in && cube_ready;

  // A record is ready for its acknowledge once it has retired and its last
  // snapshot read has been accepted. An empty record retired behind a
  // snapshot read waits for it too, since records are written in order.
  logic [2:0] retire_wait_reg;

  wire rd1_fire = rd1_cmd_valid && rd1_ready_in;
  wire retire_open = u_ctl.rec_retire && rd1_cmd_valid && !rd1_ready_in;
  wire [2:0] records_ready = 3'(u_ctl.rec_retire && !retire_open) + (rd1_fire ? retire_wait_reg : '0);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      beats_owed_reg <= '0;
      cube_wait_reg <= 1'b0;
      ready_records_reg <= '0;
      acks_reg <= '0;
      retire_wait_reg <= '0;
    end else begin
      if (rd1_fire || unwind) begin
        retire_wait_reg <= '0;
      end else if (retire_open) begin
        retire_wait_reg <= retire_wait_reg + 1'b1;
      end
      if (rec_ack_in) acks_reg <= acks_reg + 1'b1;
      beats_owed_reg <= beats_owed_reg + 3'(rd0_fire && !unwind) - 3'(cube_take);
      cube_wait_reg <= cube_valid_in && !cube_ready && !unwind;
      ready_records_reg <= ready_records_reg + records_ready - 3'(rec_ack_in);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !unwind) begin
      unwind_age_reg <= '0;
    end else if (unwind_age_reg != '1) begin
      unwind_age_reg <= unwind_age_reg + 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!rd_err_in || read_seen_reg);
      assume (!wr_err_in || write_seen_reg);
      assume (!cube_valid_in || beats_owed_reg != '0);
      assume (!cube_wait_reg || cube_valid_in || unwind);
      assume (!rec_ack_in || ready_records_reg != '0);
      if (unwind && unwind_age_reg >= 5'(DRAIN - 1)) assume (idle_in == '1);
    end
  end

  // Environment on the normal path (PROGRESS = 1)
  //   Read commands and descriptors wait at most CMD_WAIT and DESC_WAIT
  //   cycles.
  //   The oldest owed record beat comes within R cycles of the later of its
  //   read's acceptance and the previous beat's take.
  //   The oldest ready record is acknowledged within n (R + T_LOOK) + T_REC +
  //   W cycles of the later of its readiness and the previous acknowledge,
  //   with n the looks in MASK.
  //   Once every record is acknowledged, the units are idle within
  //   DONE_WAIT cycles.
  logic [1:0] rd0_wait_reg;
  logic [1:0] rd1_wait_reg;
  logic [1:0] pd_wait_reg;
  logic [1:0] cd_wait_reg;
  logic [3:0] beat_wait_reg;
  logic [7:0] ack_wait_reg;
  logic [2:0] done_wait_reg;

  wire [2:0] looks_n = 3'(mask_reg[0]) + 3'(mask_reg[1]) + 3'(mask_reg[2]) + 3'(mask_reg[3]);
  wire [7:0] ack_time = 8'(looks_n) * 8'(R + T_LOOK) + 8'(T_REC + W);
  wire all_acked = (u_ctl.done_count_reg == count_reg);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      rd0_wait_reg  <= '0;
      rd1_wait_reg  <= '0;
      pd_wait_reg   <= '0;
      cd_wait_reg   <= '0;
      beat_wait_reg <= '0;
      ack_wait_reg  <= '0;
      done_wait_reg <= '0;
    end else begin
      rd0_wait_reg <= (rd0_cmd_valid && !rd0_ready_in && rd0_wait_reg != '1) ? rd0_wait_reg + 1'b1 :
          '0;
      rd1_wait_reg <= (rd1_cmd_valid && !rd1_ready_in && rd1_wait_reg != '1) ? rd1_wait_reg + 1'b1 :
          '0;
      pd_wait_reg <= (pd_valid && !pd_ready_in && pd_wait_reg != '1) ? pd_wait_reg + 1'b1 : '0;
      cd_wait_reg <= (cd_valid && !cd_ready_in && cd_wait_reg != '1) ? cd_wait_reg + 1'b1 : '0;
      beat_wait_reg <= (beats_owed_reg != '0 && !cube_valid_in && beat_wait_reg != '1) ?
          beat_wait_reg + 1'b1 : '0;
      ack_wait_reg <= (ready_records_reg != '0 && !rec_ack_in && ack_wait_reg != '1) ?
          ack_wait_reg + 1'b1 : '0;
      done_wait_reg <= (job_open_reg && all_acked && !unwind && done_wait_reg != '1) ?
          done_wait_reg + 1'b1 : '0;
    end
  end

  generate
    if (PROGRESS != 0) begin : g_progress
      always_comb begin
        if (rst_n) begin
          if (rd0_wait_reg >= 2'(CMD_WAIT)) assume (rd0_ready_in);
          if (rd1_wait_reg >= 2'(CMD_WAIT)) assume (rd1_ready_in);
          if (pd_wait_reg >= 2'(DESC_WAIT)) assume (pd_ready_in);
          if (cd_wait_reg >= 2'(DESC_WAIT)) assume (cd_ready_in);
          if (beat_wait_reg >= 4'(R)) assume (cube_valid_in || unwind);
          if (ack_wait_reg >= ack_time) assume (rec_ack_in);
          if (done_wait_reg >= 3'(DONE_WAIT)) assume (idle_in == '1);
        end
      end
    end
  endgenerate

  // DONE bound: T_chk + 3 + J ((n + 5) R + n T_LOOK + T_REC + W + 32)
  wire [AGE_W-1:0] per_record = AGE_W'(looks_n) * AGE_W'(R + T_LOOK) +
      AGE_W'(5 * R + T_REC + W + MARGIN);
  wire [AGE_W-1:0] done_bound = AGE_W'(T_CHK + 3) + AGE_W'(count_reg[1:0]) * per_record;
  wire sized_job = (count_reg <= `ANG_COUNT_W'(MAX_J));

  // Properties
  always_comb begin
    if (rst_n && REACH == 0) begin
      // A job that fails its config check ends in cycle T_chk + 3 with the
      // failing checks, and issues no read command or descriptor
      p_config_when :
      assert (!config_end || (age_reg == AGE_W'(T_CHK + 3) && expect_cfg != '0 &&
                              end_cfg == expect_cfg && !cmd_seen_reg));
      p_config_due :
      assert (!(job_open_reg && !stopped_reg && age_reg == AGE_W'(T_CHK + 3) && expect_cfg != '0) ||
              config_end);
      p_config_quiet :
      assert (!job_open_reg || expect_cfg == '0 ||
              !(rd0_cmd_valid || rd1_cmd_valid || pd_valid || cd_valid));

      // The config check reads entry c in cycle c + 1
      p_check_reads :
      assert (!chk_en || (job_open_reg && age_reg >= AGE_W'(1) && age_reg <= AGE_W'(T_CHK) &&
                          age_reg == AGE_W'(chk_index) + 1'b1));
      p_check_all :
      assert (!(job_open_reg && !stopped_reg && age_reg >= AGE_W'(1) && age_reg <= AGE_W'(T_CHK)) ||
              chk_en);

      // An abort, a bus error or the watchdog ends the job within DRAIN + 3
      // cycles of reaching the sequencer, with its code
      p_stop_bound : assert (!job_open_reg || !stopped_reg || since_stop_reg <= 4'(DRAIN + 3));

      // The watchdog expires in cycle B + 1 unless the job stopped or ended,
      // so a TIMEOUT job ends by cycle B + DRAIN + 4
      p_watchdog_due :
      assert (!(job_open_reg && budget_set_reg && !stopped_reg && !job_end && watch_reg == '0 &&
                overrun_reg == '0) || wd_expire);
      p_watchdog_early :
      assert (!wd_expire || (budget_set_reg && watch_reg == '0 && overrun_reg == '0));
      p_watchdog_bound : assert (!job_open_reg || !budget_set_reg || overrun_reg <= 4'(DRAIN + 3));

      // No read command and no descriptor while unwinding
      p_unwind_quiet :
      assert (!unwind || !(rd0_cmd_valid || rd1_cmd_valid || pd_valid || cd_valid));

      // One job_end per job_start
      p_start_closed : assert (!job_start || (!job_open_reg && head_valid_in && !abort_in));
      p_end_open : assert (!job_end || job_open_reg);
      p_end_code :
      assert (!job_end || (end_code >= `ANG_CODE_DONE && end_code <= `ANG_CODE_ABORTED));
      p_stop_code : assert (!job_end || !stopped_reg || end_code != `ANG_CODE_DONE);
      p_done_code : assert (!job_end || stopped_reg || end_code == `ANG_CODE_DONE || config_end);

      // A job that nothing stops ends DONE in its bound
      if (PROGRESS != 0) begin
        p_done_bound :
        assert (!job_open_reg || !sized_job || stopped_reg || expect_cfg != '0 ||
                age_reg <= done_bound);
      end
    end
  end

  // Inductive strengthening. These hold in every reachable state and let
  // k-induction close without walking the 195-cycle config check.
  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_CHECK = 3'd1;
  localparam [2:0] S_VERDICT = 3'd2;
  localparam [2:0] S_RUN = 3'd3;
  localparam [2:0] S_UNWIND = 3'd4;
  localparam [2:0] S_END = 3'd5;

  wire [2:0] state = u_ctl.state_reg;
  wire [`ANG_CODE_W-1:0] cause = u_ctl.cause_reg;
  wire cause_none = (cause == 3'd0);
  wire [`ANG_CFG_W-1:0] field_expect = expect_cfg & ~(`ANG_CFG_W'(1) << `ANG_CFG_POS);

  always_comb begin
    if (rst_n && REACH == 0) begin
      h_state : assert (state <= S_END);
      h_open : assert (job_open_reg == (state != S_IDLE));
      h_age : assert (!job_open_reg || age_reg != '0);

      // Job word and the values the check forms from it
      if (job_open_reg) begin
        h_job_count : assert (u_ctl.job_count == count_reg && u_ctl.job_looks == looks_reg);
        h_job_mask : assert (u_ctl.job_mask == mask_reg && u_ctl.job_comp == comp_reg);
        h_job_grid : assert (u_ctl.job_na_log2 == na_log2_reg && u_ctl.job_ne_log2 == ne_log2_reg);
        h_job_comp : assert (u_ctl.job_slots == slots_reg && u_ctl.job_dsize == dsize_reg);
        h_job_base :
        assert (u_ctl.job_rbase == {39'd0, misaligned_reg[0]} &&
                u_ctl.job_sbase == {39'd0, misaligned_reg[1]} &&
                u_ctl.job_abase == {39'd0, misaligned_reg[2]});
      end
      if (job_open_reg && age_reg >= AGE_W'(2)) begin
        h_fields : assert (u_ctl.field_err_reg == field_expect);
        h_pos_limits :
        assert (u_ctl.apos_bad_reg == (7'h7F << na_log2_reg) &&
                u_ctl.epos_bad_reg == (3'h7 << ne_log2_reg) && u_ctl.slot_check_reg == comp_reg &&
                u_ctl.slots_reg == slots_reg);
        h_pos :
        assert (pos_bad_reg == (u_ctl.pos_err_reg || (u_ctl.entry_valid_reg && u_ctl.entry_bad)));
      end

      // Check
      if (state == S_CHECK) begin
        h_check_age :
        assert (age_reg == AGE_W'(u_ctl.check_count_reg) + 1'b1 && age_reg <= AGE_W'(T_CHK + 2));
        h_check_entries :
        assert (u_ctl.entry_due_reg == (age_reg >= AGE_W'(2) && age_reg <= AGE_W'(T_CHK + 1)) &&
                u_ctl.entry_valid_reg == (age_reg >= AGE_W'(3) && age_reg <= AGE_W'(T_CHK + 2)));
        h_check_due : assert (entry_due_reg == u_ctl.entry_due_reg);
        h_check_pos : assert (age_reg >= AGE_W'(2) || (!pos_bad_reg && !u_ctl.pos_err_reg));
      end
      if (state == S_VERDICT) begin
        h_verdict_age : assert (age_reg == AGE_W'(T_CHK + 3) && !u_ctl.entry_valid_reg);
      end
      if (state == S_CHECK || state == S_VERDICT) begin
        h_check_quiet : assert (!cmd_seen_reg && !read_seen_reg && !write_seen_reg);
      end
      if (state == S_RUN) begin
        h_run_age : assert (age_reg > AGE_W'(T_CHK + 3) && expect_cfg == '0);
      end

      // Records in the run: read, taken, retired and acknowledged
      if (state == S_CHECK || state == S_VERDICT || state == S_RUN) begin
        h_records_issued :
        assert (16'(u_ctl.issued_reg) == 16'(u_ctl.rec_index_reg) + 16'(u_ctl.rec_busy_reg) +
                16'(beats_owed_reg) + 16'(u_ctl.rd0_valid_reg));
        h_records_limit : assert (u_ctl.issued_reg <= count_reg);
        h_records_ready :
        assert (16'(u_ctl.rec_index_reg) ==
                16'(acks_reg) + 16'(retire_wait_reg) + 16'(ready_records_reg));
        h_records_snap :
        assert ((retire_wait_reg == '0 || u_ctl.rd1_valid_reg) &&
                (!u_ctl.rd1_valid_reg || retire_wait_reg != '0 || u_ctl.rec_busy_reg));
        h_records_ahead : assert (16'(u_ctl.ahead_reg) + 16'(acks_reg) == 16'(u_ctl.issued_reg));
        h_records_acked : assert (u_ctl.done_count_reg == acks_reg && !u_ctl.wr_err_seen_reg);
        h_records_busy :
        assert (u_ctl.rec_busy_reg || (!u_ctl.pd_pending_reg && !u_ctl.cd_pending_reg &&
                                       u_ctl.snap_left_reg == '0));
        h_records_wait : assert (!cube_wait_reg || beats_owed_reg != '0);
        h_records_window : assert (u_ctl.ahead_reg <= 3'd5);
        h_records_start :
        assert (state == S_RUN || (u_ctl.issued_reg == '0 && acks_reg == '0 &&
                                   !u_ctl.rec_busy_reg && beats_owed_reg == '0 &&
                                   u_ctl.rec_index_reg == '0));
      end

      // Commands and descriptors only in the run
      if (state != S_RUN) begin
        h_quiet :
        assert (!u_ctl.rd0_valid_reg && !u_ctl.rd1_valid_reg && !u_ctl.pd_pending_reg &&
                !u_ctl.cd_pending_reg);
      end

      // Stop causes
      h_cause_kind :
      assert (cause_none || cause == `ANG_CODE_BUS || cause == `ANG_CODE_TIMEOUT ||
              cause == `ANG_CODE_ABORTED);
      if (state == S_CHECK || state == S_VERDICT || state == S_RUN) begin
        h_live : assert (!stopped_reg && cause_none);
      end
      if (state == S_UNWIND) begin
        h_unwind :
        assert (stopped_reg && !cause_none && since_stop_reg >= 4'd1 &&
                since_stop_reg <= 4'(DRAIN) && unwind_age_reg == 5'(since_stop_reg) - 5'd1 &&
                u_ctl.unwind_seen_reg == (since_stop_reg >= 4'd2));
      end
      if (state == S_END) begin
        h_end_stop :
        assert (!stopped_reg || (!cause_none && u_ctl.code_reg == cause &&
                                 since_stop_reg <= 4'(DRAIN + 1)));
        h_end_done : assert (stopped_reg || u_ctl.code_reg == `ANG_CODE_DONE);
      end

      // Watchdog copy
      if (state == S_CHECK || state == S_VERDICT || state == S_RUN) begin
        h_wd_on : assert (u_ctl.wd_on_reg == budget_set_reg);
        h_wd_left : assert (u_ctl.wd_left_reg == watch_reg);
        h_wd_hit :
        assert (u_ctl.wd_hit_reg == (budget_set_reg && watch_reg == '0 && overrun_reg == '0));
        h_wd_run : assert (!budget_set_reg || overrun_reg == '0);
      end
      h_wd_zero : assert (!job_open_reg || budget_set_reg || watch_reg == '0);
      h_wd_over :
      assert (!job_open_reg || !budget_set_reg || overrun_reg == '0 ||
              (stopped_reg && since_stop_reg >= overrun_reg));
    end
  end

  // Progress ranks of the normal path: an upper bound on the cycles to the
  // next acknowledge from the unit state and the wait counters. Each rank
  // falls by at least one a cycle, and an acknowledge raises it by less
  // than one record's share of the bound.
  localparam int RANK_W = 10;
  localparam int T_SEND = CMD_WAIT + 2 + R;
  localparam int T_END = DONE_WAIT + 1;

  logic [RANK_W-1:0] snap_rank;
  logic [RANK_W-1:0] dispatch_rank;
  logic [RANK_W-1:0] fetch_rank;
  logic [RANK_W-1:0] ack_rank;
  logic [RANK_W-1:0] rank;

  wire [2:0] snaps_left = 3'(u_ctl.snap_left_reg[0]) + 3'(u_ctl.snap_left_reg[1]) +
      3'(u_ctl.snap_left_reg[2]) + 3'(u_ctl.snap_left_reg[3]);
  wire [RANK_W-1:0] ack_full = RANK_W'(ack_time);
  wire [RANK_W-1:0] dispatch_max = RANK_W'(looks_n) * RANK_W'(2) + RANK_W'(3);
  wire last_record = (acks_reg + 1'b1 == count_reg);

  always_comb begin
    snap_rank = '0;
    if (snaps_left != '0) begin
      snap_rank = RANK_W'(snaps_left) * RANK_W'(2) - RANK_W'(1);
      if (u_ctl.rd1_valid_reg) snap_rank = snap_rank + RANK_W'(CMD_WAIT) - RANK_W'(rd1_wait_reg);
    end
    dispatch_rank = snap_rank;
    if (u_ctl.pd_pending_reg)
      dispatch_rank = dispatch_rank + RANK_W'(DESC_WAIT + 1) - RANK_W'(pd_wait_reg);
    if (u_ctl.cd_pending_reg)
      dispatch_rank = dispatch_rank + RANK_W'(DESC_WAIT + 1) - RANK_W'(cd_wait_reg);

    if (cube_valid_in) fetch_rank = '0;
    else if (beats_owed_reg != '0) fetch_rank = RANK_W'(R) - RANK_W'(beat_wait_reg);
    else if (u_ctl.rd0_valid_reg) fetch_rank = RANK_W'(CMD_WAIT + 1 + R) - RANK_W'(rd0_wait_reg);
    else fetch_rank = RANK_W'(T_SEND);

    if (ready_records_reg != '0) begin
      ack_rank = ack_full - RANK_W'(ack_wait_reg);
    end else if (retire_wait_reg != '0) begin
      ack_rank = RANK_W'(CMD_WAIT + 1) - RANK_W'(rd1_wait_reg) + ack_full;
    end else if (u_ctl.rec_busy_reg) begin
      ack_rank = dispatch_rank + RANK_W'(3) + ack_full;
    end else begin
      ack_rank = fetch_rank + RANK_W'(1) + dispatch_max + RANK_W'(3) + ack_full;
    end

    if (acks_reg == count_reg) rank = RANK_W'(T_END) - RANK_W'(done_wait_reg);
    else rank = ack_rank + (last_record ? RANK_W'(T_END + 1) : '0);
  end

  wire [AGE_W-1:0] share = (acks_reg == count_reg) ? AGE_W'(count_reg[1:0]) :
      AGE_W'(acks_reg[1:0]) + AGE_W'(1);
  wire progress_on = job_open_reg && sized_job && !stopped_reg && expect_cfg == '0;

  generate
    if (PROGRESS != 0) begin : g_rank
      always_comb begin
        if (rst_n && REACH == 0) begin
          if (progress_on && (state == S_CHECK || state == S_VERDICT || state == S_RUN)) begin
            // Wait counters
            h_wait_cmd :
            assert (rd0_wait_reg <= 2'(CMD_WAIT) && (u_ctl.rd0_valid_reg || rd0_wait_reg == '0) &&
                    rd1_wait_reg <= 2'(CMD_WAIT) && (u_ctl.rd1_valid_reg || rd1_wait_reg == '0));
            h_wait_desc :
            assert (pd_wait_reg <= 2'(DESC_WAIT) && (u_ctl.pd_pending_reg || pd_wait_reg == '0) &&
                    cd_wait_reg <= 2'(DESC_WAIT) && (u_ctl.cd_pending_reg || cd_wait_reg == '0));
            h_wait_beat :
            assert (beat_wait_reg <= 4'(R) && (beats_owed_reg != '0 || beat_wait_reg == '0));
            h_wait_ack :
            assert (ack_wait_reg <= ack_time && (ready_records_reg != '0 || ack_wait_reg == '0));

            h_run_setup :
            assert (age_reg < AGE_W'(2) || (u_ctl.mask_reg == mask_reg &&
                                             u_ctl.look_span_reg == span));
            h_run_snaps : assert ((u_ctl.snap_left_reg & ~mask_reg) == '0);
            h_run_acks : assert (acks_reg <= count_reg && count_reg != '0);
            h_run_done_wait : assert (acks_reg == count_reg || done_wait_reg == '0);
            h_run_end_wait : assert (done_wait_reg <= 3'(DONE_WAIT));
            h_run_fresh :
            assert (state == S_RUN || (rd0_wait_reg == '0 && rd1_wait_reg == '0 &&
                                       pd_wait_reg == '0 && cd_wait_reg == '0 &&
                                       beat_wait_reg == '0 && ack_wait_reg == '0 &&
                                       ready_records_reg == '0 && retire_wait_reg == '0));
            h_rank :
            assert (state != S_RUN ||
                    age_reg + AGE_W'(rank) <= AGE_W'(T_CHK + 3) + share * per_record);
          end
        end
      end
    end
  endgenerate

  // Reach goals, run as bounded checks that expect to fail: a DONE job of
  // three records with two looks each, a config error found by a channel
  // position, and an abort, a bus error and a watchdog expiry each after the
  // first read command. The neighbours answer at once, which keeps the
  // search short.
  wire reach_done = job_end && end_code == `ANG_CODE_DONE && count_reg == 13'd3 &&
      end_records == 13'd3 && mask_reg == 4'b0011;
  wire reach_config = config_end && end_cfg == (`ANG_CFG_W'(1) << `ANG_CFG_POS);
  wire reach_abort = job_end && end_code == `ANG_CODE_ABORTED && cmd_seen_reg;
  wire reach_bus = job_end && end_code == `ANG_CODE_BUS && cmd_seen_reg;
  wire reach_timeout = job_end && end_code == `ANG_CODE_TIMEOUT && cmd_seen_reg;

  always_comb begin
    if (REACH != 0) begin
      assume (count_in == 13'd3 && looks_in == 3'd2 && mask_in == 4'b0011 && !stagger_in);
      assume (!comp_in && na_log2_in == 3'd4 && ne_log2_in == 3'd0 && misaligned_in == '0);
      assume (budget_in == ((REACH == 5) ? 32'd200 : 32'd0));
      assume (!abort_in || REACH == 3);
      assume (!rd_err_in || REACH == 4);
      assume (!wr_err_in);
      assume (chk_entry_in == ((REACH == 2) ? 15'h4010 : 15'h0000));
      assume (rd0_ready_in && rd1_ready_in && pd_ready_in && cd_ready_in);
      assume (cube_valid_in == (beats_owed_reg != '0) && cube_word_in == '0);
      assume (rec_ack_in == (ready_records_reg != '0 && REACH == 1));
      assume (idle_in == ((REACH == 1 || unwind) ? 5'h1F : 5'h00));
    end
  end

  always_comb begin
    if (rst_n) begin
      case (REACH)
        1: r_done : assert (!reach_done);
        2: r_config : assert (!reach_config);
        3: r_abort : assert (!reach_abort);
        4: r_bus : assert (!reach_bus);
        5: r_timeout : assert (!reach_timeout);
        default: ;
      endcase
    end
  end

endmodule
