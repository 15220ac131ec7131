// Ordered-statistic window
//
// For every CUT we keep the range span of each look sorted and rank its
// training cells, which gives decide the k'-th smallest word, the sum of the
// k' smallest, n and k'. The 2D estimators also rank the Doppler words of the
// CUT column, which a sorting network orders while the window steps. The
// bundle waits at the output, where it is narrow, to meet winsum's at the
// fixed cell latency.

`include "anm_defs.vh"

module anm_os #(
    parameter MAX_TR = `ANM_MAX_TR,
    parameter MAX_GR = `ANM_MAX_GR
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, range, estimator and look count fields are used here
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                     job_clear,
    input  wire                                     kp_wr_en,
    input  wire [               `ANM_KP_ADDR_W-1:0] kp_wr_addr,
    input  wire [                    `ANM_KP_W-1:0] kp_wr_data,
    input  wire                                     sc_valid,
    input  wire                                     sc_first,
    /* verilator lint_off UNUSEDSIGNAL */
    // A row ends where the next one starts, so the window has no use for it
    input  wire                                     sc_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                   `ANM_COL_W-1:0] sc_lead_col,
    input  wire                                     sc_lead_valid,
    input  wire [              `ANM_LOOK_BUS_W-1:0] sc_lead_data,
    input  wire [               `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input  wire [              `ANM_SCAN_BUS_W-1:0] sc_col_data,
    input  wire [                   `ANM_SLOTS-1:0] sc_arm_a_mask,
    input  wire [                   `ANM_SLOTS-1:0] sc_arm_b_mask,
    output wire [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_POWER_W;
  localparam COL_W = `ANM_COL_W;
  localparam CNT_W = `ANM_KP_W;
  localparam SUM_W = `ANM_CMLD_W;
  localparam LOOK_W = `ANM_OS_LOOK_W;
  localparam SLOTS = 2 * MAX_TR + 2 * MAX_GR + 1;
  localparam MAX_T = 2 * `ANM_MAX_TD;
  localparam T_W = $clog2(MAX_T + 1);
  localparam N_MAX = 2 * MAX_TR + MAX_T;
  localparam INDEX_W = $clog2(N_MAX);
  localparam REL_W = COL_W + 1;
  localparam ROWS = `ANM_SLOTS;
  localparam KEY_W = WORD_W + 1;
  localparam AGE_W = 7;

  // Tags are columns modulo 128, which tells apart every cell of a span of at
  // most 73
  localparam TAG_W = 7;

  // Four entry stages and the seven of the select come ahead of the output
  // delay. The Doppler column is registered in stage 1 and rotated into
  // stage 2, and the sort then takes its ten layers two a stage up to the
  // select's stage 2.
  localparam SORT_STAGES = 5;
  localparam OUT_DELAY = `ANM_CELL_LATENCY - 11;

  // Lead bundle of one look: first, lead valid, column, data
  localparam LEAD_W = 2 + COL_W + WORD_W;

  genvar look;
  genvar word;
  integer item;

  // Job settings
  reg [TAG_W-1:0] span_reg;
  reg [COL_W-1:0] cut_start_reg;
  reg [COL_W-1:0] lead_start_reg;
  reg [COL_W-1:0] lag_end_reg;
  reg [CNT_W-1:0] arm_max_reg;
  reg [T_W-1:0] doppler_count_reg;
  reg [AGE_W-1:0] lead_out_age_reg;
  reg [AGE_W-1:0] lag_in_age_reg;
  reg [AGE_W-1:0] lag_out_age_reg;

  // Paths the job reads: the range side of a look in the ranked estimators
  // below L, its Doppler side in the 2D ones with Doppler words
  reg [LOOKS-1:0] look_rank_reg;
  reg [LOOKS-1:0] look_doppler_reg;

  wire [5:0] job_tr = job_cfg[`ANM_JOB_TR];
  wire [2:0] job_gr = job_cfg[`ANM_JOB_GR];
  wire [`ANM_RANGE_W-1:0] job_range = job_cfg[`ANM_JOB_RANGE];
  wire [TAG_W-1:0] job_tr_tag = {1'b0, job_tr};
  wire [TAG_W-1:0] job_gr_tag = {4'd0, job_gr};
  wire [COL_W-1:0] job_tr_col = {5'd0, job_tr};
  wire [COL_W-1:0] job_gr_col = {8'd0, job_gr};
  wire [`ANM_EST_W-1:0] job_est = job_cfg[`ANM_JOB_EST];
  wire [3:0] job_td = job_cfg[`ANM_JOB_TD];
  wire job_two_d = (job_est == `ANM_EST_OS2D) || (job_est == `ANM_EST_CMLD2D);
  wire job_rank = job_two_d || (job_est == `ANM_EST_OS) || (job_est == `ANM_EST_CMLD);
  wire [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      span_reg          <= {TAG_W{1'b0}};
      cut_start_reg     <= {COL_W{1'b0}};
      lead_start_reg    <= {COL_W{1'b0}};
      lag_end_reg       <= {COL_W{1'b0}};
      arm_max_reg       <= {CNT_W{1'b0}};
      doppler_count_reg <= {T_W{1'b0}};
      lead_out_age_reg  <= {AGE_W{1'b0}};
      lag_in_age_reg    <= {AGE_W{1'b0}};
      lag_out_age_reg   <= {AGE_W{1'b0}};
      look_rank_reg     <= {LOOKS{1'b0}};
      look_doppler_reg  <= {LOOKS{1'b0}};
    end else if (job_clear) begin
      span_reg          <= (job_tr_tag << 1) + (job_gr_tag << 1) + 7'd1;
      cut_start_reg     <= job_tr_col + job_gr_col;
      lead_start_reg    <= job_tr_col + (job_gr_col << 1);
      lag_end_reg       <= {1'b0, job_range} - 11'd1 + job_tr_col;
      arm_max_reg       <= {1'b0, job_tr};
      doppler_count_reg <= job_two_d ? {job_td, 1'b0} : {T_W{1'b0}};
      lead_out_age_reg  <= job_tr_tag - 7'd1;
      lag_in_age_reg    <= job_tr_tag + (job_gr_tag << 1);
      lag_out_age_reg   <= (job_tr_tag << 1) + (job_gr_tag << 1);
      for (item = 0; item < LOOKS; item = item + 1) begin
        look_rank_reg[item] <= job_rank && ({{(32 - `ANM_NLOOK_W) {1'b0}}, job_looks} > item);
        look_doppler_reg[item] <= job_two_d && (job_td != 4'd0) &&
            ({{(32 - `ANM_NLOOK_W) {1'b0}}, job_looks} > item);
      end
    end
  end

  // k' table. We keep n = 1 to N_MAX at n-1, because n = 0 always gives 0.
  wire [INDEX_W-1:0] one_index = {{(INDEX_W - 1) {1'b0}}, 1'b1};
  wire [INDEX_W-1:0] kp_wr_index = kp_wr_addr[INDEX_W-1:0] - one_index;
  wire kp_wr_used = (kp_wr_addr != {`ANM_KP_ADDR_W{1'b0}}) &&
      ({{(32 - `ANM_KP_ADDR_W) {1'b0}}, kp_wr_addr} <= N_MAX);

  reg [CNT_W-1:0] kp_table_reg[0:N_MAX-1];

  always @(posedge clk) begin
    if (kp_wr_en && kp_wr_used) begin
      kp_table_reg[kp_wr_index] <= kp_wr_data;
    end
  end

  // Stage 1: scan inputs. Each look keeps its own copy of the step, taken
  // only when the job ranks that look, and the stages that all looks share
  // read look 0's, which every ranked job has. The window takes the word of
  // a lead cell outside the map or blanked as zero, so the word is only
  // taken for the others.
  reg              s1_valid_reg;
  reg [LEAD_W-1:0] s1_lead_reg  [0:LOOKS-1];
  reg [ LOOKS-1:0] s1_blank_reg;

  always @(posedge clk) begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      if (sc_valid && look_rank_reg[item]) begin
        s1_lead_reg[item][LEAD_W-1:WORD_W] <= {sc_first, sc_lead_valid, sc_lead_col};
        s1_blank_reg[item] <= sc_lead_valid & sc_lead_blank[item];
        if (sc_lead_valid && !sc_lead_blank[item]) begin
          s1_lead_reg[item][WORD_W-1:0] <= sc_lead_data[item*WORD_W+:WORD_W];
        end
      end
    end
  end

  // Blanked cells in the arms after each step, ready in stage 2, which give
  // each look its own n. We keep the flags of the last span of lead cells per
  // look and count those at ages 0 to Tr-1 (leading arm) and Tr+2Gr+1 to
  // 2Tr+2Gr (lagging arm). Each step adds the new cell and the cell entering
  // the lagging arm and drops the cells leaving both arms, read at ages fixed
  // for the job.
  localparam HISTORY = 2 * MAX_TR + 2 * MAX_GR + 1;

  reg     [    HISTORY-1:0] blank_history_reg[0:LOOKS-1];
  reg     [LOOKS*CNT_W-1:0] blank_count_reg;
  reg     [      LOOKS-1:0] blank_lead_out;
  reg     [      LOOKS-1:0] blank_lag_in;
  reg     [      LOOKS-1:0] blank_lag_out;
  integer                   age;

  always @* begin
    blank_lead_out = {LOOKS{1'b0}};
    blank_lag_in   = {LOOKS{1'b0}};
    blank_lag_out  = {LOOKS{1'b0}};
    for (item = 0; item < LOOKS; item = item + 1) begin
      for (age = 0; age < HISTORY; age = age + 1) begin
        if (lead_out_age_reg == age[AGE_W-1:0]) begin
          blank_lead_out[item] = blank_history_reg[item][age];
        end
        if (lag_in_age_reg == age[AGE_W-1:0]) begin
          blank_lag_in[item] = blank_history_reg[item][age];
        end
        if (lag_out_age_reg == age[AGE_W-1:0]) begin
          blank_lag_out[item] = blank_history_reg[item][age];
        end
      end
    end
  end

  always @(posedge clk) begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      if (s1_valid_reg && look_rank_reg[item]) begin
        blank_history_reg[item] <= s1_lead_reg[item][LEAD_W-1] ?
            {{(HISTORY - 1) {1'b0}}, s1_blank_reg[item]} :
            {blank_history_reg[item][HISTORY-2:0], s1_blank_reg[item]};
        blank_count_reg[item*CNT_W+:CNT_W] <= s1_lead_reg[item][LEAD_W-1] ?
            {{(CNT_W - 1) {1'b0}}, s1_blank_reg[item]} :
            blank_count_reg[item*CNT_W+:CNT_W] + {{(CNT_W - 1) {1'b0}}, s1_blank_reg[item]} +
            {{(CNT_W - 1) {1'b0}}, blank_lag_in[item]} -
            {{(CNT_W - 1) {1'b0}}, blank_lead_out[item]} -
            {{(CNT_W - 1) {1'b0}}, blank_lag_out[item]};
      end
    end
  end

  // Stage 2: distances of the CUT from the arm ends
  wire [ COL_W-1:0] s1_col = s1_lead_reg[0][WORD_W+:COL_W];

  reg               s2_valid_reg;
  reg  [LEAD_W-1:0] s2_lead_reg                            [0:LOOKS-1];
  reg               s2_cut_reg;
  reg  [ REL_W-1:0] s2_lead_rel_reg;
  reg  [ REL_W-1:0] s2_lag_rel_reg;
  reg  [ LOOKS-1:0] s2_use_reg;

  // A look's window takes the lead cell only where it is unblanked
  always @(posedge clk) begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      s2_lead_reg[item] <= s1_lead_reg[item];
      s2_use_reg[item]  <= s1_lead_reg[item][WORD_W+COL_W] & ~s1_blank_reg[item];
    end
    s2_cut_reg      <= (s1_col >= cut_start_reg);
    s2_lead_rel_reg <= {1'b0, s1_col} - {1'b0, lead_start_reg};
    s2_lag_rel_reg  <= {1'b0, lag_end_reg} - {1'b0, s1_col};
  end

  // Stage 3: n, the range cells of both arms inside the map and the Doppler
  // words of the 2D estimators
  wire s2_lead_none = s2_lead_rel_reg[REL_W-1];
  wire s2_lag_none = s2_lag_rel_reg[REL_W-1];
  wire s2_lead_full = (s2_lead_rel_reg >= {5'd0, arm_max_reg});
  wire s2_lag_full = (s2_lag_rel_reg >= {5'd0, arm_max_reg});
  wire [CNT_W-1:0] s2_lead_count =
      s2_lead_none ? {CNT_W{1'b0}} : s2_lead_full ? arm_max_reg : s2_lead_rel_reg[CNT_W-1:0];
  wire [CNT_W-1:0] s2_lag_count =
      s2_lag_none ? {CNT_W{1'b0}} : s2_lag_full ? arm_max_reg : s2_lag_rel_reg[CNT_W-1:0];
  wire [CNT_W-1:0] s2_count = {{(CNT_W - T_W) {1'b0}}, doppler_count_reg};
  wire [TAG_W-1:0] s2_tag = s2_lead_reg[0][WORD_W+:TAG_W];

  reg s3_valid_reg;
  reg [TAG_W-1:0] s3_tag_reg;
  reg s3_cut_reg;
  reg [CNT_W-1:0] s3_n_reg[0:LOOKS-1];
  reg [CNT_W-1:0] s3_range_n_reg[0:LOOKS-1];
  reg [INDEX_W-1:0] s3_index_reg[0:LOOKS-1];

  // The counts of a look that the job does not rank hold, although the
  // shared arm counts go on
  always @(posedge clk) begin
    s3_tag_reg <= s2_tag;
    s3_cut_reg <= s2_cut_reg;
    for (item = 0; item < LOOKS; item = item + 1) begin
      if (look_rank_reg[item]) begin
        s3_n_reg[item] <= s2_lead_count + s2_lag_count + s2_count - blank_count_reg[item*CNT_W+:CNT_W];
        s3_range_n_reg[item] <= s2_lead_count + s2_lag_count - blank_count_reg[item*CNT_W+:CNT_W];
        s3_index_reg[item] <= s2_lead_count[INDEX_W-1:0] + s2_lag_count[INDEX_W-1:0] +
            s2_count[INDEX_W-1:0] - blank_count_reg[item*CNT_W+:INDEX_W] - one_index;
      end
    end
  end

  // Stage 4: k' lookup, one read a look. The table is not a power of two
  // long, so the read decodes the entries it has rather than index past the
  // end.
  reg     [CNT_W-1:0] kp_read[0:LOOKS-1];
  integer             entry;

  always @* begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      kp_read[item] = {CNT_W{1'b0}};
      for (entry = 0; entry < N_MAX; entry = entry + 1) begin
        if ({{(32 - INDEX_W) {1'b0}}, s3_index_reg[item]} == entry) begin
          kp_read[item] = kp_table_reg[entry];
        end
      end
    end
  end

  // Each look has its own copy of the CUT's tag, and its k' holds when the
  // table is written in a job that does not rank the look
  reg             s4_valid_reg;
  reg [TAG_W-1:0] s4_tag_reg    [0:LOOKS-1];
  reg [CNT_W-1:0] s4_n_reg      [0:LOOKS-1];
  reg [CNT_W-1:0] s4_range_n_reg[0:LOOKS-1];
  reg [CNT_W-1:0] s4_kp_reg     [0:LOOKS-1];

  always @(posedge clk) begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      if (look_rank_reg[item]) begin
        s4_tag_reg[item]     <= s3_tag_reg;
        s4_n_reg[item]       <= s3_n_reg[item];
        s4_range_n_reg[item] <= s3_range_n_reg[item];
        s4_kp_reg[item]      <= (s3_n_reg[item] == {CNT_W{1'b0}}) ? {CNT_W{1'b0}} : kp_read[item];
      end
    end
  end

  // Steps of a job that ranks nothing go no further than the scan inputs.
  // Every ranked job ranks look 0, so its flag stands for the job.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= sc_valid & look_rank_reg[0];
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg & s3_cut_reg;
    end
  end

  // Window steps, in the looks the job ranks
  wire    [      LOOKS-1:0] win_step = {LOOKS{s2_valid_reg}} & look_rank_reg;

  // Doppler column of each look, taken only in the 2D jobs that read the
  // look, and only in the slots of the arms: the others give dead lanes,
  // whose words the sort and split never read. Each step brings column r+1,
  // so the CUT of the next step sorts the copy held here while the new
  // column replaces it.
  reg     [ROWS*WORD_W-1:0] col_reg                                          [0:LOOKS-1];
  reg     [       ROWS-1:0] arm_a_mask_reg                                   [0:LOOKS-1];
  reg     [       ROWS-1:0] arm_b_mask_reg                                   [0:LOOKS-1];
  integer                   row;

  always @(posedge clk) begin
    for (item = 0; item < LOOKS; item = item + 1) begin
      if (sc_valid && look_doppler_reg[item]) begin
        for (row = 0; row < ROWS; row = row + 1) begin
          if (sc_arm_a_mask[row] || sc_arm_b_mask[row]) begin
            col_reg[item][row*WORD_W+:WORD_W] <= sc_col_data[(row*LOOKS+item)*WORD_W+:WORD_W];
          end
        end
        arm_a_mask_reg[item] <= sc_arm_a_mask;
        arm_b_mask_reg[item] <= sc_arm_b_mask;
      end
    end
  end

  // Per look
  wire [LOOKS-1:0] select_valid;
  wire [LOOKS*LOOK_W-1:0] select_look;

  generate
    for (look = 0; look < LOOKS; look = look + 1) begin : g_look
      wire [SLOTS*WORD_W-1:0] value_flat;
      wire [ SLOTS*TAG_W-1:0] tag_flat;
      wire [       SLOTS-1:0] live;
      wire [ MAX_T*KEY_W-1:0] doppler_in;
      wire [ MAX_T*KEY_W-1:0] doppler_sorted;
      wire [      WORD_W-1:0] kth;
      wire [       CNT_W-1:0] n;
      wire [       CNT_W-1:0] kp;
      wire [       SUM_W-1:0] sum;
      wire [MAX_T*WORD_W-1:0] arm_data;
      wire [       MAX_T-1:0] arm_live;
      reg  [MAX_T*WORD_W-1:0] arm_data_reg;
      reg  [       MAX_T-1:0] arm_live_reg;

      anm_os_window #(
          .DATA_W(WORD_W),
          .SLOTS (SLOTS),
          .TAG_W (TAG_W),
          .COL_W (COL_W)
      ) u_window (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (job_clear),
          .span      (span_reg),
          .step      (win_step[look]),
          .first     (s2_lead_reg[look][LEAD_W-1]),
          .lead_valid(s2_use_reg[look]),
          .col       (s2_lead_reg[look][WORD_W+:COL_W]),
          .data      (s2_lead_reg[look][WORD_W-1:0]),
          .value_flat(value_flat),
          .tag_flat  (tag_flat),
          .live      (live)
      );

      // Arm rotation of the registered column, in its own stage ahead of
      // the sorting network
      anm_os_arms #(
          .SLOTS (ROWS),
          .SLOT_W(WORD_W),
          .MAX_TD(`ANM_MAX_TD)
      ) u_arms (
          .col_data  (col_reg[look]),
          .arm_a_mask(arm_a_mask_reg[look]),
          .arm_b_mask(arm_b_mask_reg[look]),
          .lane_data (arm_data),
          .lane_live (arm_live)
      );

      always @(posedge clk) begin
        arm_data_reg <= arm_data;
        arm_live_reg <= arm_live;
      end

      // A dead lane sorts above every word
      for (word = 0; word < MAX_T; word = word + 1) begin : g_key
        assign doppler_in[word*KEY_W+:KEY_W] = {
          ~arm_live_reg[word], arm_data_reg[word*WORD_W+:WORD_W]
        };
      end

      anm_os_sort #(
          .KEY_W (KEY_W),
          .COUNT (MAX_T),
          .STAGES(SORT_STAGES)
      ) u_sort (
          .clk     (clk),
          .in_flat (doppler_in),
          .out_flat(doppler_sorted)
      );

      // The select's training and guard ends, Tr and Tr+2Gr, are the values
      // that arm_max_reg and lag_in_age_reg already hold
      anm_os_select #(
          .DATA_W(WORD_W),
          .SLOTS (SLOTS),
          .TAG_W (TAG_W),
          .CNT_W (CNT_W),
          .SUM_W (SUM_W),
          .MAX_T (MAX_T),
          .T_W   (T_W)
      ) u_select (
          .clk             (clk),
          .rst_n           (rst_n),
          .clear           (job_clear),
          .two_d           (look_doppler_reg[look]),
          .in_valid        (s4_valid_reg & look_rank_reg[look]),
          .in_tag          (s4_tag_reg[look]),
          .in_n            (s4_n_reg[look]),
          .in_range_n      (s4_range_n_reg[look]),
          .in_kp           (s4_kp_reg[look]),
          .in_doppler_count(doppler_count_reg),
          .train_end       (arm_max_reg),
          .guard_end       (lag_in_age_reg),
          .value_flat      (value_flat),
          .tag_flat        (tag_flat),
          .live            (live),
          .doppler_flat    (doppler_sorted),
          .out_valid_reg   (select_valid[look]),
          .kth_reg         (kth),
          .n_reg           (n),
          .kp_reg          (kp),
          .sum_reg         (sum)
      );

      assign select_look[look*LOOK_W+:LOOK_W] = {sum, kp, n, kth};
    end
  endgenerate

  // Output delay to the cell latency
  /* verilator lint_off UNUSEDSIGNAL */
  // Bundle strobes are read by the bound checker only
  wire    [       LOOKS-1:0] look_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  reg     [       LOOKS-1:0] out_valid_reg[0:OUT_DELAY-1];
  reg     [LOOKS*LOOK_W-1:0] out_look_reg [0:OUT_DELAY-1];
  integer                    stage;

  always @(posedge clk) begin
    for (stage = 0; stage < OUT_DELAY; stage = stage + 1) begin
      if (!rst_n || job_clear) begin
        out_valid_reg[stage] <= {LOOKS{1'b0}};
      end else if (stage == 0) begin
        out_valid_reg[stage] <= select_valid;
      end else begin
        out_valid_reg[stage] <= out_valid_reg[stage-1];
      end
    end
  end

  always @(posedge clk) begin
    out_look_reg[0] <= select_look;
    for (stage = 1; stage < OUT_DELAY; stage = stage + 1) begin
      out_look_reg[stage] <= out_look_reg[stage-1];
    end
  end

  assign look_valid = out_valid_reg[OUT_DELAY-1];
  assign os_look    = out_look_reg[OUT_DELAY-1];

endmodule
