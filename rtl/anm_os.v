// Ordered-statistic window
//
// For every CUT of the scan we keep the range span around it sorted, one
// window per look, and rank its training cells to give the k'-th smallest
// value and the sum of the k' smallest, with n and k' for decide. The lead
// stream is delayed on entry, where it is narrow, so that the bundle meets the
// winsum bundle at the fixed cell latency.

`include "anm_defs.vh"

module anm_os #(
    parameter MAX_TR = `ANM_MAX_TR,
    parameter MAX_GR = `ANM_MAX_GR
) (
    input  wire                                     clk,
    input  wire                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window and range fields are used here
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
    output wire [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_POWER_W;
  localparam BUS_W = `ANM_LOOK_BUS_W;
  localparam COL_W = `ANM_COL_W;
  localparam CNT_W = `ANM_KP_W;
  localparam SUM_W = `ANM_CMLD_W;
  localparam LOOK_W = `ANM_OS_LOOK_W;
  localparam SLOTS = 2 * MAX_TR + 2 * MAX_GR + 1;
  localparam N_MAX = 2 * MAX_TR;
  localparam INDEX_W = $clog2(N_MAX);
  localparam REL_W = COL_W + 1;

  // Tags are columns modulo 128, which tells apart every cell of a span of at
  // most 73
  localparam TAG_W = 7;

  // Stage plan: four entry stages, DELAY stages, two in the window, six in
  // the select
  localparam DELAY = `ANM_CELL_LATENCY - 12;

  // Lead bundle: first, lead valid, column, data
  localparam LEAD_W = 2 + COL_W + BUS_W;

  genvar look;

  // Job settings
  reg  [       TAG_W-1:0] span_reg;
  reg  [       TAG_W-1:0] train_end_reg;
  reg  [       TAG_W-1:0] guard_end_reg;
  reg  [       COL_W-1:0] cut_start_reg;
  reg  [       COL_W-1:0] lead_start_reg;
  reg  [       COL_W-1:0] lag_end_reg;
  reg  [       CNT_W-1:0] arm_max_reg;

  wire [             5:0] job_tr = job_cfg[`ANM_JOB_TR];
  wire [             2:0] job_gr = job_cfg[`ANM_JOB_GR];
  wire [`ANM_RANGE_W-1:0] job_range = job_cfg[`ANM_JOB_RANGE];
  wire [       TAG_W-1:0] job_tr_tag = {1'b0, job_tr};
  wire [       TAG_W-1:0] job_gr_tag = {4'd0, job_gr};
  wire [       COL_W-1:0] job_tr_col = {5'd0, job_tr};
  wire [       COL_W-1:0] job_gr_col = {8'd0, job_gr};

  always @(posedge clk) begin
    if (!rst_n) begin
      span_reg       <= {TAG_W{1'b0}};
      train_end_reg  <= {TAG_W{1'b0}};
      guard_end_reg  <= {TAG_W{1'b0}};
      cut_start_reg  <= {COL_W{1'b0}};
      lead_start_reg <= {COL_W{1'b0}};
      lag_end_reg    <= {COL_W{1'b0}};
      arm_max_reg    <= {CNT_W{1'b0}};
    end else if (job_clear) begin
      span_reg       <= (job_tr_tag << 1) + (job_gr_tag << 1) + 7'd1;
      train_end_reg  <= job_tr_tag;
      guard_end_reg  <= job_tr_tag + (job_gr_tag << 1);
      cut_start_reg  <= job_tr_col + job_gr_col;
      lead_start_reg <= job_tr_col + (job_gr_col << 1);
      lag_end_reg    <= {1'b0, job_range} - 11'd1 + job_tr_col;
      arm_max_reg    <= {1'b0, job_tr};
    end
  end

  // k' table. We keep n = 1 to N_MAX at n-1, because n = 0 always gives 0 and
  // the table then has a power of two entries.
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

  // Stage 1: scan inputs
  reg              s1_valid_reg;
  reg [LEAD_W-1:0] s1_lead_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= sc_valid;
    end
  end

  always @(posedge clk) begin
    if (sc_valid) begin
      s1_lead_reg <= {sc_first, sc_lead_valid, sc_lead_col, sc_lead_data};
    end
  end

  // Stage 2: distances of the CUT from the arm ends
  wire [ COL_W-1:0] s1_col = s1_lead_reg[BUS_W+:COL_W];

  reg               s2_valid_reg;
  reg  [LEAD_W-1:0] s2_lead_reg;
  reg               s2_cut_reg;
  reg  [ REL_W-1:0] s2_lead_rel_reg;
  reg  [ REL_W-1:0] s2_lag_rel_reg;

  always @(posedge clk) begin
    s2_lead_reg     <= s1_lead_reg;
    s2_cut_reg      <= (s1_col >= cut_start_reg);
    s2_lead_rel_reg <= {1'b0, s1_col} - {1'b0, lead_start_reg};
    s2_lag_rel_reg  <= {1'b0, lag_end_reg} - {1'b0, s1_col};
  end

  // Stage 3: n, the cells of both arms inside the map
  wire s2_lead_none = s2_lead_rel_reg[REL_W-1];
  wire s2_lag_none = s2_lag_rel_reg[REL_W-1];
  wire s2_lead_full = (s2_lead_rel_reg >= {5'd0, arm_max_reg});
  wire s2_lag_full = (s2_lag_rel_reg >= {5'd0, arm_max_reg});
  wire [CNT_W-1:0] s2_lead_count =
      s2_lead_none ? {CNT_W{1'b0}} : s2_lead_full ? arm_max_reg : s2_lead_rel_reg[CNT_W-1:0];
  wire [CNT_W-1:0] s2_lag_count =
      s2_lag_none ? {CNT_W{1'b0}} : s2_lag_full ? arm_max_reg : s2_lag_rel_reg[CNT_W-1:0];

  reg s3_valid_reg;
  reg [LEAD_W-1:0] s3_lead_reg;
  reg s3_cut_reg;
  reg [CNT_W-1:0] s3_n_reg;
  reg [INDEX_W-1:0] s3_index_reg;

  always @(posedge clk) begin
    s3_lead_reg <= s2_lead_reg;
    s3_cut_reg  <= s2_cut_reg;
    s3_n_reg    <= s2_lead_count + s2_lag_count;
    s3_index_reg <= s2_lead_count[INDEX_W-1:0] + s2_lag_count[INDEX_W-1:0] - one_index;
  end

  // Stage 4: k' lookup
  reg              s4_valid_reg;
  reg [LEAD_W-1:0] s4_lead_reg;
  reg              s4_cut_reg;
  reg [ CNT_W-1:0] s4_n_reg;
  reg [ CNT_W-1:0] s4_kp_reg;

  always @(posedge clk) begin
    s4_lead_reg <= s3_lead_reg;
    s4_cut_reg  <= s3_cut_reg;
    s4_n_reg    <= s3_n_reg;
    s4_kp_reg   <= (s3_n_reg == {CNT_W{1'b0}}) ? {CNT_W{1'b0}} : kp_table_reg[s3_index_reg];
  end

  // Delay to the window
  localparam SIDE_W = 1 + 2 * CNT_W;
  localparam DELAY_W = LEAD_W + SIDE_W;

  reg     [  DELAY-1:0] delay_valid_reg;
  reg     [DELAY_W-1:0] delay_reg       [0:DELAY-1];
  integer               stage;

  always @(posedge clk) begin
    delay_reg[0] <= {s4_cut_reg, s4_n_reg, s4_kp_reg, s4_lead_reg};
    for (stage = 1; stage < DELAY; stage = stage + 1) begin
      delay_reg[stage] <= delay_reg[stage-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      s2_valid_reg    <= 1'b0;
      s3_valid_reg    <= 1'b0;
      s4_valid_reg    <= 1'b0;
      delay_valid_reg <= {DELAY{1'b0}};
    end else begin
      s2_valid_reg    <= s1_valid_reg;
      s3_valid_reg    <= s2_valid_reg;
      s4_valid_reg    <= s3_valid_reg;
      delay_valid_reg <= {delay_valid_reg[DELAY-2:0], s4_valid_reg};
    end
  end

  // Window step
  wire               win_step = delay_valid_reg[DELAY-1];
  wire [DELAY_W-1:0] win_bundle = delay_reg[DELAY-1];
  wire [  BUS_W-1:0] win_data = win_bundle[BUS_W-1:0];
  wire [  COL_W-1:0] win_col = win_bundle[BUS_W+:COL_W];
  wire               win_lead_valid = win_bundle[BUS_W+COL_W];
  wire               win_first = win_bundle[BUS_W+COL_W+1];
  wire [ SIDE_W-1:0] win_side = win_bundle[LEAD_W+:SIDE_W];

  // CUT data follows the window: a cycle pending, a cycle to update
  reg                side1_valid_reg;
  reg                side2_valid_reg;
  reg  [2*CNT_W-1:0] side1_reg;
  reg  [2*CNT_W-1:0] side2_reg;
  reg  [  TAG_W-1:0] side1_tag_reg;
  reg  [  TAG_W-1:0] side2_tag_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      side1_valid_reg <= 1'b0;
      side2_valid_reg <= 1'b0;
    end else begin
      side1_valid_reg <= win_step & win_side[SIDE_W-1];
      side2_valid_reg <= side1_valid_reg;
    end
  end

  always @(posedge clk) begin
    side1_reg     <= win_side[2*CNT_W-1:0];
    side2_reg     <= side1_reg;
    side1_tag_reg <= win_col[TAG_W-1:0];
    side2_tag_reg <= side1_tag_reg;
  end

  wire [CNT_W-1:0] cut_n = side2_reg[CNT_W+:CNT_W];
  wire [CNT_W-1:0] cut_kp = side2_reg[CNT_W-1:0];

  // Per look
  /* verilator lint_off UNUSEDSIGNAL */
  // Bundle strobes are read by the bound checker only
  wire [LOOKS-1:0] look_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (look = 0; look < LOOKS; look = look + 1) begin : g_look
      wire [SLOTS*WORD_W-1:0] value_flat;
      wire [ SLOTS*TAG_W-1:0] tag_flat;
      wire [       SLOTS-1:0] live;
      wire [      WORD_W-1:0] kth;
      wire [       CNT_W-1:0] n;
      wire [       CNT_W-1:0] kp;
      wire [       SUM_W-1:0] sum;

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
          .step      (win_step),
          .first     (win_first),
          .lead_valid(win_lead_valid),
          .col       (win_col),
          .data      (win_data[look*WORD_W+:WORD_W]),
          .value_flat(value_flat),
          .tag_flat  (tag_flat),
          .live      (live)
      );

      anm_os_select #(
          .DATA_W(WORD_W),
          .SLOTS (SLOTS),
          .TAG_W (TAG_W),
          .CNT_W (CNT_W),
          .SUM_W (SUM_W)
      ) u_select (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (job_clear),
          .in_valid     (side2_valid_reg),
          .in_tag       (side2_tag_reg),
          .in_n         (cut_n),
          .in_kp        (cut_kp),
          .train_end    (train_end_reg),
          .guard_end    (guard_end_reg),
          .value_flat   (value_flat),
          .tag_flat     (tag_flat),
          .live         (live),
          .out_valid_reg(look_valid[look]),
          .kth_reg      (kth),
          .n_reg        (n),
          .kp_reg       (kp),
          .sum_reg      (sum)
      );

      assign os_look[look*LOOK_W+:LOOK_W] = {sum, kp, n, kth};
    end
  endgenerate

endmodule
