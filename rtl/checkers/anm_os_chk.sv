// os checks

`include "anm_defs.vh"

module anm_os_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, estimator, range and look count fields are checked
    input logic [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     job_clear,
    input logic                                     sc_valid,
    input logic                                     sc_first,
    input logic                                     sc_last,
    input logic [                   `ANM_COL_W-1:0] sc_lead_col,
    input logic                                     sc_lead_valid,
    input logic [               `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input logic [               `ANM_MAX_LOOKS-1:0] window_step,
    input logic [               `ANM_MAX_LOOKS-1:0] window_lead_valid,
    input logic [               `ANM_MAX_LOOKS-1:0] look_valid,
    input logic [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look
);

  localparam int LATENCY = `ANM_CELL_LATENCY;
  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int LOOK_W = `ANM_OS_LOOK_W;

  int range_size;
  int tr;
  int doppler_words;
  int span;
  int col;
  logic ranked;
  logic [LOOKS-1:0] look_mask;

  // Looks whose bundle decide reads: those below L in the ranked estimators
  assign ranked = job_cfg[`ANM_JOB_EST] == `ANM_EST_OS || job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD ||
      job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D || job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D;

  always_comb begin
    for (int l = 0; l < LOOKS; l++) look_mask[l] = ranked && int'(job_cfg[`ANM_JOB_LOOKS]) > l;
  end

  assign range_size = int'(job_cfg[`ANM_JOB_RANGE]);
  assign tr = int'(job_cfg[`ANM_JOB_TR]);
  assign doppler_words = (job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D ||
      job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D) ? 2 * int'(job_cfg[`ANM_JOB_TD]) : 0;
  assign span = tr + int'(job_cfg[`ANM_JOB_GR]);
  assign col = int'(sc_lead_col);

  // Cycles since reset or job_clear, which drop the bundles in flight
  logic [4:0] quiet_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      quiet_reg <= '0;
    end else if (quiet_reg != 5'(LATENCY)) begin
      quiet_reg <= quiet_reg + 5'd1;
    end
  end

  // Previous step of the row
  logic                  open_reg;
  logic [`ANM_COL_W-1:0] prev_col_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      open_reg <= 1'b0;
    end else if (sc_valid) begin
      open_reg     <= !sc_last;
      prev_col_reg <= sc_lead_col;
    end
  end

  // Step layout
  a_first_col :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid |-> sc_first == (sc_lead_col == '0))
  else $error("os: sc_first not on lead column 0");

  a_last_col :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid |-> sc_last == (col == range_size - 1 + span))
  else $error("os: sc_last not on the last lead column");

  a_lead_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid |-> sc_lead_valid == (col < range_size))
  else $error("os: sc_lead_valid does not match the lead column");

  a_col_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid && !sc_first |-> open_reg && sc_lead_col == prev_col_reg + 1'b1)
  else $error("os: lead column does not follow the previous step");

  a_no_step_at_clear :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(sc_valid && job_clear))
  else $error("os: scan step during job_clear");

  // Fixed latency, in the jobs that read the bundle
  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      quiet_reg == 5'(LATENCY) |-> look_valid[0] == $past(
      sc_valid && col >= span && look_mask[0], LATENCY
  ))
  else $error("os: bundle not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

  // A step reaches the windows of the looks the job ranks and no others
  a_window_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $past(rst_n, 2) && quiet_reg != '0 |-> window_step == ($past(
      sc_valid, 2
  ) ? look_mask : '0))
  else $error("os: a window steps in a look the job does not rank, or misses a step");

  // A look's window takes the lead cell only when it is in the map and not
  // blanked for that look
  a_window_blank :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $past(rst_n, 2) && window_step != '0 |-> ((window_lead_valid ^ $past(
      sc_lead_valid ? ~sc_lead_blank : '0, 2
  )) & window_step) == '0)
  else $error("os: window takes a blanked or missing lead cell, or drops a valid one");

  a_looks_together :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid == '0 || look_valid == look_mask)
  else
    $error("os: looks deliver their bundles in different cycles, or a look the job does not read");

  // Counts. Blanked cells give each look its own n, and looks with the same
  // n read the same k'.
  logic counts_ok;

  // Only the count fields of each bundle are compared
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    counts_ok = 1'b1;
    for (int l = 0; l < LOOKS; l++) begin
      logic [LOOK_W-1:0] bundle;
      logic [LOOK_W-1:0] other;
      bundle = os_look[l*LOOK_W+:LOOK_W];
      if (!look_mask[l]) continue;
      if (bundle[`ANM_OS_KP] > bundle[`ANM_OS_N]) counts_ok = 1'b0;
      if (int'(bundle[`ANM_OS_N]) > 2 * tr + doppler_words) counts_ok = 1'b0;
      if (int'(bundle[`ANM_OS_N]) < doppler_words) counts_ok = 1'b0;
      for (int m = 0; m < LOOKS; m++) begin
        other = os_look[m*LOOK_W+:LOOK_W];
        if (look_mask[m] && bundle[`ANM_OS_N] == other[`ANM_OS_N] &&
            bundle[`ANM_OS_KP] != other[`ANM_OS_KP]) begin
          counts_ok = 1'b0;
        end
      end
    end
  end
  /* verilator lint_on UNUSEDSIGNAL */

  a_counts :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) look_valid[0] |-> counts_ok)
  else $error("os: n or k' out of range, or k' different for the same n");

endmodule

// The per-look window checker sits with the unit checker
/* verilator lint_off DECLFILENAME */
module anm_os_window_chk #(
    parameter int DATA_W = 32,
    parameter int SLOTS  = 73,
    parameter int TAG_W  = 7,
    parameter int COL_W  = 11
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    clear,
    input logic [       TAG_W-1:0] span,
    input logic                    step,
    input logic                    first,
    input logic                    lead_valid,
    input logic [       COL_W-1:0] col,
    input logic [      DATA_W-1:0] data,
    input logic [SLOTS*DATA_W-1:0] value_flat,
    input logic [ SLOTS*TAG_W-1:0] tag_flat,
    input logic [       SLOTS-1:0] empty_reg,
    input logic [       SLOTS-1:0] void_reg,
    input logic                    pend_valid_reg,
    input logic                    pend_first_reg,
    input logic                    pend_void_reg,
    input logic [       TAG_W-1:0] pend_tag_reg,
    input logic [      DATA_W-1:0] pend_value_reg,
    input logic [       SLOTS-1:0] lower_reg,
    input logic [       SLOTS-1:0] removed_reg
);

  // We keep our own copy of the span, newest cell first, and update it in the
  // cycle the window applies a step
  logic                          want_pend_valid_reg;
  logic                          want_pend_first_reg;
  logic [ COL_W-1:0]             want_pend_col_reg;
  logic                          want_pend_void_reg;
  logic [DATA_W-1:0]             want_pend_value_reg;
  logic [ COL_W-1:0]             want_col_reg;
  int                            want_count_reg;
  logic [ SLOTS-1:0][DATA_W-1:0] cell_value_reg;
  logic [ SLOTS-1:0]             cell_void_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      want_pend_valid_reg <= 1'b0;
      want_count_reg      <= 0;
    end else begin
      want_pend_valid_reg <= step;
      if (want_pend_valid_reg) begin
        want_col_reg <= want_pend_col_reg;
        if (want_pend_first_reg) begin
          want_count_reg <= 1;
        end else if (want_count_reg < int'(span)) begin
          want_count_reg <= want_count_reg + 1;
        end
      end
    end
    if (step) begin
      want_pend_first_reg <= first;
      want_pend_col_reg   <= col;
      want_pend_void_reg  <= !lead_valid;
      want_pend_value_reg <= lead_valid ? data : '0;
    end
    if (want_pend_valid_reg) begin
      cell_value_reg <= {cell_value_reg[SLOTS-2:0], want_pend_value_reg};
      cell_void_reg  <= {cell_void_reg[SLOTS-2:0], want_pend_void_reg};
    end
  end

  // Sorted, empty slots on top
  logic sorted_ok;

  always_comb begin
    sorted_ok = 1'b1;
    for (int i = 0; i + 1 < SLOTS; i++) begin
      if (empty_reg[i] && !empty_reg[i+1]) sorted_ok = 1'b0;
      if (!empty_reg[i+1] && value_flat[i*DATA_W+:DATA_W] > value_flat[(i+1)*DATA_W+:DATA_W]) begin
        sorted_ok = 1'b0;
      end
    end
  end

  // Every cell of the span exactly once, with its value, and nothing else.
  // A slot's tag names the cell by its distance from the newest one.
  logic content_ok;

  always_comb begin
    logic [SLOTS-1:0] seen;
    logic [TAG_W-1:0] offset;
    int               held;
    int               expected;
    seen       = '0;
    offset     = '0;
    held       = 0;
    expected   = 0;
    content_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      if (!empty_reg[i]) begin
        held++;
        offset = want_col_reg[TAG_W-1:0] - tag_flat[i*TAG_W+:TAG_W];
        if (int'(offset) >= want_count_reg || seen[offset]) begin
          content_ok = 1'b0;
        end else begin
          seen[offset] = 1'b1;
          if (value_flat[i*DATA_W+:DATA_W] != cell_value_reg[offset]) content_ok = 1'b0;
          if (void_reg[i] != cell_void_reg[offset]) content_ok = 1'b0;
        end
      end
    end
    expected = (int'(want_col_reg) + 1 < int'(span)) ? int'(want_col_reg) + 1 : int'(span);
    if (held != want_count_reg) content_ok = 1'b0;
    if (want_count_reg != 0 && want_count_reg != expected) content_ok = 1'b0;
  end

  // Live slots are exactly the cells of the span taken as valid, so no
  // blanked cell or cell outside the map reaches the select
  logic live_ok;

  always_comb begin
    int live_held;
    int live_want;
    live_held = 0;
    live_want = 0;
    for (int i = 0; i < SLOTS; i++) begin
      if (!empty_reg[i] && !void_reg[i]) live_held++;
      if (i < want_count_reg && !cell_void_reg[i]) live_want++;
    end
    live_ok = (live_held == live_want);
  end

  // Pending step and its compare bits against the slots it will meet
  logic pending_ok;
  logic lower_ok;
  logic removed_ok;

  always_comb begin
    logic [TAG_W-1:0] leave_tag;
    logic             leaves;
    logic             found;
    pending_ok = (pend_valid_reg == want_pend_valid_reg);
    if (want_pend_valid_reg) begin
      pending_ok = pending_ok && pend_first_reg == want_pend_first_reg &&
          pend_value_reg == want_pend_value_reg && pend_void_reg == want_pend_void_reg &&
          pend_tag_reg == want_pend_col_reg[TAG_W-1:0];
    end
    lower_ok   = 1'b1;
    removed_ok = 1'b1;
    leave_tag  = want_pend_col_reg[TAG_W-1:0] - span;
    leaves     = (want_pend_col_reg >= COL_W'(span));
    found      = 1'b0;
    if (want_pend_valid_reg && !want_pend_first_reg) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (lower_reg[i] != (!empty_reg[i] && value_flat[i*DATA_W+:DATA_W] <= want_pend_value_reg)) begin
          lower_ok = 1'b0;
        end
        if (leaves && !empty_reg[i] && tag_flat[i*TAG_W+:TAG_W] == leave_tag) found = 1'b1;
        if (removed_reg[i] != found) removed_ok = 1'b0;
      end
      if (leaves && !found) removed_ok = 1'b0;
    end
  end

  a_sorted :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) sorted_ok)
  else $error("os window: slots out of order");

  a_content :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) content_ok)
  else $error("os window: slots do not hold exactly the span");

  a_live :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) live_ok)
  else $error("os window: live slots are not the valid cells of the span");

  a_pending :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pending_ok)
  else $error("os window: pending step lost or changed");

  a_lower :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) lower_ok)
  else $error("os window: insert compare does not match the slots");

  a_removed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) removed_ok)
  else $error("os window: oldest cell not found where the removal expects it");

endmodule
/* verilator lint_on DECLFILENAME */

// Split checks of one look
/* verilator lint_off DECLFILENAME */
module anm_os_select_chk #(
    parameter int CNT_W  = 7,
    parameter int SPLITS = 17
) (
    input logic              clk,
    input logic              rst_n,
    input logic              s3_valid_reg,
    input logic [ CNT_W-1:0] s3_n_reg,
    input logic [ CNT_W-1:0] s3_kp_reg,
    input logic              split_any,
    input logic [SPLITS-1:0] split_first
);

  a_split_found :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    s3_valid_reg && s3_kp_reg <= s3_n_reg |-> split_any)
  else $error("os select: no split of k' between the range and Doppler words is right");

  a_split_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      s3_valid_reg |-> $onehot0(split_first))
  else $error("os select: more than one split taken");

endmodule
/* verilator lint_on DECLFILENAME */

// Rank of every CUT against its own training words
/* verilator lint_off DECLFILENAME */
module anm_os_rank_chk #(
    parameter int MAX_TR = 32,
    parameter int MAX_GR = 4,
    parameter int SLOTS  = 2 * MAX_TR + 2 * MAX_GR + 1,
    parameter int MAX_T  = 2 * `ANM_MAX_TD
) (
    input logic                                         clk,
    input logic                                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, range and estimator fields are read
    input logic [                       `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                         job_clear,
    input logic                                         sc_valid,
    input logic [                       `ANM_COL_W-1:0] sc_lead_col,
    input logic                                         sc_lead_valid,
    input logic [                   `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input logic [                  `ANM_SCAN_BUS_W-1:0] sc_col_data,
    input logic [                       `ANM_SLOTS-1:0] sc_arm_a_mask,
    input logic [                       `ANM_SLOTS-1:0] sc_arm_b_mask,
    input logic [`ANM_MAX_LOOKS*SLOTS*`ANM_POWER_W-1:0] window_value,
    input logic [           `ANM_MAX_LOOKS*SLOTS*7-1:0] window_tag,
    input logic [             `ANM_MAX_LOOKS*SLOTS-1:0] window_empty,
    input logic [             `ANM_MAX_LOOKS*SLOTS-1:0] window_void,
    input logic                                         split_valid,
    input logic [           (MAX_T+1)*`ANM_POWER_W-1:0] split_lane,
    input logic [           MAX_T*(`ANM_POWER_W+1)-1:0] split_doppler,
    input logic [                                  4:0] split_count,
    input logic [                        `ANM_KP_W-1:0] split_kp,
    input logic [                        `ANM_KP_W-1:0] split_range_n,
    input logic [                              MAX_T:0] split_ok,
    input logic                                         taken_valid,
    input logic [         `ANM_MAX_LOOKS*(MAX_T+1)-1:0] taken,
    input logic [                   `ANM_MAX_LOOKS-1:0] look_valid,
    input logic [    `ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look
);

  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int WORD_W = `ANM_POWER_W;
  localparam int LOOK_W = `ANM_OS_LOOK_W;
  localparam int ROWS = `ANM_SLOTS;
  localparam int TAG_W = 7;
  localparam int MAX_N = 2 * MAX_TR + MAX_T;
  localparam int DEPTH = 16;

  // The select reads the window four cycles after the step, and the split
  // tests run two cycles after that
  localparam int SELECT_DELAY = 4;
  localparam int SPLIT_DELAY = 6;

  typedef logic [WORD_W-1:0] word_t;

  // Job fields
  int   range_size;
  int   tr;
  int   gr;
  int   td;
  int   rank_k;
  int   looks;
  logic ranked;
  logic two_d;

  assign range_size = int'(job_cfg[`ANM_JOB_RANGE]);
  assign tr = int'(job_cfg[`ANM_JOB_TR]);
  assign gr = int'(job_cfg[`ANM_JOB_GR]);
  assign td = int'(job_cfg[`ANM_JOB_TD]);
  assign rank_k = int'(job_cfg[`ANM_JOB_OSK]);
  assign looks = int'(job_cfg[`ANM_JOB_LOOKS]);
  assign two_d = job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D || job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D;
  assign ranked = two_d || job_cfg[`ANM_JOB_EST] == `ANM_EST_OS ||
      job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD;

  // Doppler words of the column each step brings, held for the next step
  word_t doppler_hold_reg[LOOKS][MAX_T];
  int arm_a_count;
  int arm_b_count;

  always_comb begin
    arm_a_count = 0;
    arm_b_count = 0;
    for (int s = 0; s < ROWS; s++) begin
      if (sc_arm_a_mask[s]) arm_a_count++;
      if (sc_arm_b_mask[s]) arm_b_count++;
    end
  end

  always_ff @(posedge clk) begin
    if (sc_valid) begin
      int count;
      count = 0;
      for (int s = 0; s < ROWS; s++) begin
        if ((sc_arm_a_mask[s] || sc_arm_b_mask[s]) && count < MAX_T) begin
          for (int l = 0; l < LOOKS; l++) begin
            doppler_hold_reg[l][count] <= sc_col_data[(s*LOOKS+l)*WORD_W+:WORD_W];
          end
          count++;
        end
      end
    end
  end

  // Blank flags of the row by column, as the lead steps give them
  localparam int COLUMNS = 1 << `ANM_COL_W;

  logic column_blank_reg[LOOKS][COLUMNS];

  always_ff @(posedge clk) begin
    if (sc_valid && sc_lead_valid) begin
      for (int l = 0; l < LOOKS; l++) column_blank_reg[l][sc_lead_col] <= sc_lead_blank[l];
    end
  end

  // CUT of each step, carried to the select input and the split tests
  logic step_valid_reg[1:SPLIT_DELAY];
  int step_cut_reg[1:SPLIT_DELAY];
  word_t step_doppler_reg[1:SELECT_DELAY][LOOKS][MAX_T];

  always_ff @(posedge clk) begin
    for (int d = 1; d <= SPLIT_DELAY; d++) begin
      if (!rst_n || job_clear) begin
        step_valid_reg[d] <= 1'b0;
      end else if (d == 1) begin
        step_valid_reg[d] <= sc_valid && int'(sc_lead_col) >= tr + gr;
      end else begin
        step_valid_reg[d] <= step_valid_reg[d-1];
      end
      step_cut_reg[d] <= (d == 1) ? int'(sc_lead_col) - tr - gr : step_cut_reg[d-1];
    end
    step_doppler_reg[1] <= doppler_hold_reg;
    for (int d = 2; d <= SELECT_DELAY; d++) step_doppler_reg[d] <= step_doppler_reg[d-1];
  end

  // Training words of the CUT at the select input, each range column taken
  // once, then the ring that carries them to the bundle. We judge the bundle
  // by counting and sorting these words, never by the design's ranks or
  // splits.
  word_t ring_word_reg[DEPTH][LOOKS][MAX_N];
  int ring_n_reg[DEPTH][LOOKS];
  int ring_kp_reg[DEPTH][LOOKS];
  longint unsigned ring_sum_reg[DEPTH][LOOKS];
  int ring_looks_reg[DEPTH];
  logic [3:0] write_reg;
  logic [3:0] read_reg;
  int fill_reg;
  logic window_ok;
  logic blank_ok;

  function automatic int kprime(int n);
    int span;
    span = 2 * tr + (two_d ? 2 * td : 0);
    if (n == 0 || span == 0) return 0;
    return (rank_k * n + span - 1) / span;
  endfunction

  // Sum of the k' smallest by a plain sort
  function automatic longint unsigned smallest_sum(word_t words[MAX_N], int n, int kp);
    longint unsigned cells[$];
    longint unsigned sum;
    for (int i = 0; i < n; i++) cells.push_back(longint'(words[i]));
    cells.sort();
    sum = 0;
    for (int i = 0; i < kp && i < n; i++) sum += cells[i];
    return sum;
  endfunction

  // Range column c is a training cell of CUT r
  function automatic bit training(int column, int cut);
    return column >= 0 && column < range_size &&
        ((column < cut - gr && column >= cut - gr - tr) ||
         (column > cut + gr && column <= cut + gr + tr));
  endfunction

  // Column of a window entry, from its tag and the lead column
  function automatic int entry_column(int lead, logic [TAG_W-1:0] tag);
    logic [TAG_W-1:0] offset;
    offset = TAG_W'(lead) - tag;
    return lead - int'(offset);
  endfunction

  always_comb begin
    int cut;
    int lead;
    int want;
    int found;
    int column;
    int arm_index;
    logic [2*MAX_TR-1:0] seen;
    window_ok = 1'b1;
    blank_ok  = 1'b1;
    cut       = step_cut_reg[SELECT_DELAY];
    lead      = cut + tr + gr;
    want      = 0;
    found     = 0;
    column    = 0;
    arm_index = 0;
    seen      = '0;
    for (int c = cut - gr - tr; c <= cut + gr + tr; c++) begin
      if (training(c, cut)) want++;
    end
    if (step_valid_reg[SELECT_DELAY] && ranked) begin
      for (int l = 0; l < LOOKS && l < looks; l++) begin
        seen  = '0;
        found = 0;
        for (int s = 0; s < SLOTS; s++) begin
          column = entry_column(lead, window_tag[(l*SLOTS+s)*TAG_W+:TAG_W]);
          arm_index = (column < cut) ? column - (cut - gr - tr) : column - (cut + gr + 1) + tr;
          if (!window_empty[l*SLOTS+s] && training(column, cut)) begin
            if (window_void[l*SLOTS+s] != column_blank_reg[l][column]) blank_ok = 1'b0;
            if (seen[arm_index]) window_ok = 1'b0;
            seen[arm_index] = 1'b1;
            found++;
          end
        end
        if (found != want) window_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      write_reg <= '0;
      read_reg  <= '0;
      fill_reg  <= 0;
    end else begin
      if (step_valid_reg[SELECT_DELAY] && ranked) write_reg <= write_reg + 1'b1;
      if (look_valid[0] && fill_reg != 0) read_reg <= read_reg + 1'b1;
      fill_reg <= fill_reg + int'(step_valid_reg[SELECT_DELAY] && ranked) -
          int'(look_valid[0] && fill_reg != 0);
    end
    if (step_valid_reg[SELECT_DELAY] && ranked) begin
      ring_looks_reg[write_reg] <= looks;
      begin
        int cut;
        int lead;
        cut  = step_cut_reg[SELECT_DELAY];
        lead = cut + tr + gr;
        for (int l = 0; l < LOOKS && l < looks; l++) begin
          word_t words[MAX_N];
          int n;
          int column;
          n = 0;
          words = '{default: '0};
          for (int s = 0; s < SLOTS; s++) begin
            column = entry_column(lead, window_tag[(l*SLOTS+s)*TAG_W+:TAG_W]);
            if (!window_empty[l*SLOTS+s] && n < MAX_N && training(
                    column, cut
                ) && !column_blank_reg[l][column]) begin
              words[n] = window_value[(l*SLOTS+s)*WORD_W+:WORD_W];
              n++;
            end
          end
          if (two_d) begin
            for (int t = 0; t < 2 * td && t < MAX_T && n < MAX_N; t++) begin
              words[n] = step_doppler_reg[SELECT_DELAY][l][t];
              n++;
            end
          end
          ring_word_reg[write_reg][l] <= words;
          ring_n_reg[write_reg][l]    <= n;
          ring_sum_reg[write_reg][l]  <= smallest_sum(words, n, kprime(n));
          ring_kp_reg[write_reg][l] <= kprime(n);
        end
      end
    end
  end

  // Bundle against the words: n, k', the k'-th smallest by counting, and the
  // sum of the k' smallest
  logic head_ranked;
  logic n_ok;
  logic kp_ok;
  logic kth_ok;
  logic sum_ok;

  assign head_ranked = fill_reg != 0;

  always_comb begin
    n_ok   = 1'b1;
    kp_ok  = 1'b1;
    kth_ok = 1'b1;
    sum_ok = 1'b1;
    for (int l = 0; l < LOOKS; l++) begin
      logic [LOOK_W-1:0] bundle;
      word_t kth;
      int kp;
      int below;
      int at_most;
      bundle  = os_look[l*LOOK_W+:LOOK_W];
      kth     = bundle[`ANM_OS_KTH];
      kp      = ring_kp_reg[read_reg][l];
      below   = 0;
      at_most = 0;
      if (l >= ring_looks_reg[read_reg]) continue;
      if (head_ranked) begin
        for (int i = 0; i < ring_n_reg[read_reg][l]; i++) begin
          if (ring_word_reg[read_reg][l][i] < kth) below++;
          if (ring_word_reg[read_reg][l][i] <= kth) at_most++;
        end
      end
      if (int'(bundle[`ANM_OS_N]) != ring_n_reg[read_reg][l]) n_ok = 1'b0;
      if (int'(bundle[`ANM_OS_KP]) != kp) kp_ok = 1'b0;
      if (kp > 0 && !(below < kp && kp <= at_most)) kth_ok = 1'b0;
      if (longint'(bundle[`ANM_OS_SUM]) != ring_sum_reg[read_reg][l]) sum_ok = 1'b0;
    end
  end

  a_rank_arms :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid && two_d |->
        arm_a_count == td && arm_b_count == td && (sc_arm_a_mask & sc_arm_b_mask) == '0)
  else $error("os rank: Doppler arm masks do not hold Td slots each");

  a_rank_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) window_ok)
  else $error("os rank: window does not hold each training column of the CUT once");

  a_rank_blank :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blank_ok)
  else $error("os rank: a blanked training cell is live or an unblanked one is void");

  a_rank_bundle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) look_valid[0] |-> fill_reg != 0)
  else $error("os rank: bundle with no CUT behind it");

  a_rank_depth :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fill_reg < DEPTH)
  else $error("os rank: more CUTs in flight than the cell latency allows");

  a_rank_n :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid[0] && head_ranked |-> n_ok)
  else $error("os rank: n is not the number of training words");

  a_rank_kp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid[0] && head_ranked |-> kp_ok)
  else $error("os rank: k' is not ceil(K*n/N)");

  a_rank_kth :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid[0] && head_ranked |-> kth_ok)
  else $error("os rank: k'-th smallest does not split the training words at k'");

  a_rank_sum :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      look_valid[0] && head_ranked |-> sum_ok)
  else $error("os rank: sum is not the sum of the k' smallest training words");

  // Split tests of look 0 as the split sees them. A list's plus-infinity
  // decides a test when the words alone would fail it.
  int cover_cut;
  logic lag_cut;
  logic lead_cut;
  logic plus_range;
  logic plus_saturated;
  logic plus_doppler;
  logic dead_over_saturated;
  logic minus_range;
  int right_splits;
  logic [16:0] taken_any;

  assign cover_cut = step_cut_reg[SPLIT_DELAY];
  assign lag_cut   = cover_cut < gr + tr;
  assign lead_cut  = cover_cut + gr + tr > range_size - 1;

  always_comb begin
    int kp;
    int nr;
    int count;
    word_t doppler;
    kp                  = int'(split_kp);
    nr                  = int'(split_range_n);
    count               = int'(split_count);
    plus_range          = 1'b0;
    plus_saturated      = 1'b0;
    plus_doppler        = 1'b0;
    dead_over_saturated = 1'b0;
    minus_range         = 1'b0;
    right_splits        = 0;
    for (int j = 0; j <= MAX_T; j++) begin
      if (split_ok[j]) right_splits++;
    end

    // Range list past its end: test D_j <= R_(k'-j+1) of a possible split
    for (int j = 1; j <= MAX_T; j++) begin
      doppler = split_doppler[(j-1)*(WORD_W+1)+:WORD_W];
      if (j <= count && j <= kp && kp - j <= nr && kp - j + 1 > nr &&
          doppler > split_lane[(j-1)*WORD_W+:WORD_W]) begin
        plus_range = 1'b1;
        if (doppler == '1) plus_saturated = 1'b1;
      end
    end

    // Doppler list past its end: test R_(k'-T) <= D_(T+1) of split T
    if (count > 0 && count < MAX_T && count <= kp && kp - count <= nr && kp - count >= 1 &&
        split_lane[count*WORD_W+:WORD_W] > split_doppler[count*(WORD_W+1)+:WORD_W]) begin
      plus_doppler = 1'b1;
    end
    if (count > 0 && count < MAX_T) begin
      if (split_doppler[(count-1)*(WORD_W+1)+:WORD_W+1] == {1'b0, {WORD_W{1'b1}}}) begin
        dead_over_saturated = 1'b1;
      end
    end

    // Split k' takes every word from the Doppler list and is right, so its
    // test R_0 <= D_(k'+1) reads the minus-infinity rank
    if (kp >= 1 && kp < count) begin
      doppler = split_doppler[(kp-1)*(WORD_W+1)+:WORD_W];
      if (nr == 0 || doppler <= split_lane[(kp-1)*WORD_W+:WORD_W]) minus_range = 1'b1;
    end
  end

  always_comb begin
    taken_any = '0;
    for (int l = 0; l < LOOKS; l++) begin
      for (int j = 0; j <= MAX_T; j++) begin
        if (taken[l*(MAX_T+1)+j]) taken_any[j] = 1'b1;
      end
    end
  end

  // Split taken, by position
  c_split_00 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[0]);
  c_split_01 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[1]);
  c_split_02 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[2]);
  c_split_03 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[3]);
  c_split_04 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[4]);
  c_split_05 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[5]);
  c_split_06 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[6]);
  c_split_07 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[7]);
  c_split_08 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[8]);
  c_split_09 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[9]);
  c_split_10 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[10]);
  c_split_11 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[11]);
  c_split_12 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[12]);
  c_split_13 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[13]);
  c_split_14 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[14]);
  c_split_15 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[15]);
  c_split_16 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) taken_valid && taken_any[16]);

  // Infinite ranks
  c_plus_range_lag_edge :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    split_valid && plus_range && lag_cut && !lead_cut);
  c_plus_range_lead_edge :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    split_valid && plus_range && lead_cut && !lag_cut);
  c_plus_range_inside :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    split_valid && plus_range && !lag_cut && !lead_cut);
  c_plus_range_saturated :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) split_valid && plus_saturated);
  c_plus_doppler_end :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) split_valid && plus_doppler);
  c_plus_doppler_sort :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) split_valid && dead_over_saturated);
  c_minus_range :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) split_valid && minus_range);
  c_split_tie :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n)) split_valid && right_splits > 1);

  // 2D estimators with and without Doppler words
  c_os2d_td0 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    look_valid[0] && job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D && td == 0);
  c_os2d_td :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    look_valid[0] && job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D && td > 0);
  c_cmld2d_td0 :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    look_valid[0] && job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D && td == 0);
  c_cmld2d_td :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    look_valid[0] && job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D && td > 0);

endmodule
/* verilator lint_on DECLFILENAME */

// Held paths of the jobs and looks that do not read them
/* verilator lint_off DECLFILENAME */
module anm_os_hold_chk #(
    parameter int MAX_TR = 32,
    parameter int MAX_GR = 4,
    localparam int LOOKS = `ANM_MAX_LOOKS,
    localparam int WORD_W = `ANM_POWER_W,
    localparam int COL_W = `ANM_COL_W,
    localparam int CNT_W = `ANM_KP_W,
    localparam int SUM_W = `ANM_CMLD_W,
    localparam int LOOK_W = `ANM_OS_LOOK_W,
    localparam int ROWS = `ANM_SLOTS,
    localparam int TAG_W = 7,
    localparam int MAX_T = 2 * `ANM_MAX_TD,
    localparam int SLOTS = 2 * MAX_TR + 2 * MAX_GR + 1,
    localparam int SPLITS = MAX_T + 1,
    localparam int KEY_W = WORD_W + 1,
    localparam int INDEX_W = $clog2(2 * MAX_TR + MAX_T),
    localparam int REL_W = COL_W + 1,
    localparam int LEAD_W = 2 + COL_W + WORD_W,
    localparam int SHARED_W = 4 + 1 + 2 * REL_W + TAG_W + 1 + LOOKS,
    localparam int COUNTS_W = 6 * CNT_W + INDEX_W + TAG_W,
    localparam int PEND_W = 3 + TAG_W + WORD_W,
    localparam int SELECT_W = 2 + 3 * WORD_W + 2 * SUM_W + 2 * CNT_W + SPLITS,
    localparam int COLUMN_W = ROWS * WORD_W + 2 * ROWS,
    localparam int SPLIT_WORDS_W = 3 * MAX_T * WORD_W + MAX_T + 1,
    localparam int TERMS = 2 * MAX_T,
    localparam int C1 = (TERMS + 1) / 2,
    localparam int C3 = ((C1 + 1) / 2 + 1) / 2,
    localparam int SPLIT_SUMS_W = C1 * (WORD_W + 1) + C3 * (WORD_W + 3) + 2 * SUM_W
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the estimator, look count and Td fields are read
    input logic [`ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic job_clear,
    // Stages that all looks share
    input logic [SHARED_W-1:0] shared,
    // Range side of each look
    input logic [LOOKS-1:0][LEAD_W-1:0] lead,
    input logic [LOOKS-1:0][LEAD_W-1:0] lead_late,
    input logic [LOOKS-1:0] lead_blank,
    input logic [LOOKS-1:0] lead_use,
    input logic [LOOKS-1:0][SLOTS-1:0] history,
    input logic [LOOKS-1:0][COUNTS_W-1:0] counts,
    input logic [LOOKS-1:0][SLOTS*WORD_W-1:0] window_value,
    input logic [LOOKS-1:0][SLOTS*TAG_W-1:0] window_tag,
    input logic [LOOKS-1:0][4*SLOTS-1:0] window_flags,
    input logic [LOOKS-1:0][PEND_W-1:0] window_pend,
    input logic [LOOKS-1:0][2*SLOTS*WORD_W-1:0] select_value,
    input logic [LOOKS-1:0][SLOTS*(CNT_W+1)-1:0] select_rank,
    input logic [LOOKS-1:0][SELECT_W-1:0] select_out,
    input logic [LOOKS*LOOK_W-1:0] os_look,
    // Doppler side of each look
    input logic [LOOKS-1:0][COLUMN_W-1:0] column,
    input logic [LOOKS-1:0][MAX_T*KEY_W-1:0] arms,
    input logic [LOOKS-1:0][MAX_T*KEY_W-1:0] sorted,
    input logic [LOOKS-1:0][MAX_T*WORD_W-1:0] lanes,
    input logic [LOOKS-1:0][SPLIT_WORDS_W-1:0] split_words,
    input logic [LOOKS-1:0][SPLIT_SUMS_W-1:0] split_sums
);

  // Every register the job's steps could move reaches its held value within
  // the cell latency of the last step, and a few cycles more cover the
  // clear itself
  localparam int SETTLE = `ANM_CELL_LATENCY + 8;

  logic [5:0] settle_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      settle_reg <= '0;
    end else if (settle_reg != 6'(SETTLE)) begin
      settle_reg <= settle_reg + 6'd1;
    end
  end

  // Paths the job reads, from the job settings rather than the design's own
  // enables
  logic settled;
  logic ranked;
  logic doppler;
  logic [LOOKS-1:0] look_used;

  assign settled = settle_reg == 6'(SETTLE);
  assign ranked = job_cfg[`ANM_JOB_EST] == `ANM_EST_OS || job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD ||
      job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D || job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D;
  assign doppler = (job_cfg[`ANM_JOB_EST] == `ANM_EST_OS2D ||
      job_cfg[`ANM_JOB_EST] == `ANM_EST_CMLD2D) && job_cfg[`ANM_JOB_TD] != '0;

  always_comb begin
    for (int l = 0; l < LOOKS; l++) look_used[l] = int'(job_cfg[`ANM_JOB_LOOKS]) > l;
  end

  // Each register group as it was in the cycle before
  logic [SHARED_W-1:0] shared_was_reg;
  logic [LOOKS-1:0][LEAD_W-1:0] lead_was_reg;
  logic [LOOKS-1:0][LEAD_W-1:0] lead_late_was_reg;
  logic [LOOKS-1:0] lead_blank_was_reg;
  logic [LOOKS-1:0] lead_use_was_reg;
  logic [LOOKS-1:0][SLOTS-1:0] history_was_reg;
  logic [LOOKS-1:0][COUNTS_W-1:0] counts_was_reg;
  logic [LOOKS-1:0][SLOTS*WORD_W-1:0] window_value_was_reg;
  logic [LOOKS-1:0][SLOTS*TAG_W-1:0] window_tag_was_reg;
  logic [LOOKS-1:0][4*SLOTS-1:0] window_flags_was_reg;
  logic [LOOKS-1:0][PEND_W-1:0] window_pend_was_reg;
  logic [LOOKS-1:0][2*SLOTS*WORD_W-1:0] select_value_was_reg;
  logic [LOOKS-1:0][SLOTS*(CNT_W+1)-1:0] select_rank_was_reg;
  logic [LOOKS-1:0][SELECT_W-1:0] select_out_was_reg;
  logic [LOOKS*LOOK_W-1:0] os_look_was_reg;
  logic [LOOKS-1:0][COLUMN_W-1:0] column_was_reg;
  logic [LOOKS-1:0][MAX_T*KEY_W-1:0] arms_was_reg;
  logic [LOOKS-1:0][MAX_T*KEY_W-1:0] sorted_was_reg;
  logic [LOOKS-1:0][MAX_T*WORD_W-1:0] lanes_was_reg;
  logic [LOOKS-1:0][SPLIT_WORDS_W-1:0] split_words_was_reg;
  logic [LOOKS-1:0][SPLIT_SUMS_W-1:0] split_sums_was_reg;

  always_ff @(posedge clk) begin
    shared_was_reg       <= shared;
    lead_was_reg         <= lead;
    lead_late_was_reg    <= lead_late;
    lead_blank_was_reg   <= lead_blank;
    lead_use_was_reg     <= lead_use;
    history_was_reg      <= history;
    counts_was_reg       <= counts;
    window_value_was_reg <= window_value;
    window_tag_was_reg   <= window_tag;
    window_flags_was_reg <= window_flags;
    window_pend_was_reg  <= window_pend;
    select_value_was_reg <= select_value;
    select_rank_was_reg  <= select_rank;
    select_out_was_reg   <= select_out;
    os_look_was_reg      <= os_look;
    column_was_reg       <= column;
    arms_was_reg         <= arms;
    sorted_was_reg       <= sorted;
    lanes_was_reg        <= lanes;
    split_words_was_reg  <= split_words;
    split_sums_was_reg   <= split_sums;
  end

  // Groups that moved, compared with === so that a held X counts as held
  logic shared_moved;
  logic [LOOKS-1:0] range_moved;
  logic [LOOKS-1:0] doppler_moved;

  always_comb begin
    shared_moved = shared !== shared_was_reg;
    for (int l = 0; l < LOOKS; l++) begin
      range_moved[l] = lead[l] !== lead_was_reg[l] || lead_late[l] !== lead_late_was_reg[l] ||
          lead_blank[l] !== lead_blank_was_reg[l] || lead_use[l] !== lead_use_was_reg[l] ||
          history[l] !== history_was_reg[l] || counts[l] !== counts_was_reg[l] ||
          window_value[l] !== window_value_was_reg[l] || window_tag[l] !== window_tag_was_reg[l] ||
          window_flags[l] !== window_flags_was_reg[l] || window_pend[l] !== window_pend_was_reg[l] ||
          select_value[l] !== select_value_was_reg[l] || select_rank[l] !== select_rank_was_reg[l] ||
          select_out[l] !== select_out_was_reg[l] ||
          os_look[l*LOOK_W+:LOOK_W] !== os_look_was_reg[l*LOOK_W+:LOOK_W];
      doppler_moved[l] = column[l] !== column_was_reg[l] || arms[l] !== arms_was_reg[l] ||
          sorted[l] !== sorted_was_reg[l] || lanes[l] !== lanes_was_reg[l] ||
          split_words[l] !== split_words_was_reg[l] || split_sums[l] !== split_sums_was_reg[l];
    end
  end

  a_hold_unranked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    settled && !ranked |-> !shared_moved && range_moved == '0)
  else $error("os hold: windows, select or stage registers move in a job that does not rank");

  a_hold_doppler :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      settled && !doppler |-> doppler_moved == '0)
  else
    $error(
        "os hold: Doppler column, arms, sort or split moves outside the 2D jobs with Doppler words"
    );

  a_hold_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    settled && ranked |-> ((range_moved | doppler_moved) & ~look_used) == '0)
  else $error("os hold: a look at or above the job's look count moves");

  // The held paths are seen held and the used ones seen moving
  c_hold_unranked :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      settled && !ranked && shared_was_reg != '0);
  c_hold_doppler_1d :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
      settled && ranked && !doppler && range_moved[0]);
  c_hold_looks :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    settled && doppler && !look_used[LOOKS-1] && doppler_moved[0]);

endmodule
/* verilator lint_on DECLFILENAME */

bind anm_os anm_os_chk u_os_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_cfg          (job_cfg),
    .job_clear        (job_clear),
    .sc_valid         (sc_valid),
    .sc_first         (sc_first),
    .sc_last          (sc_last),
    .sc_lead_col      (sc_lead_col),
    .sc_lead_valid    (sc_lead_valid),
    .sc_lead_blank    (sc_lead_blank),
    .window_step      (win_step),
    .window_lead_valid(s2_use_reg),
    .look_valid       (look_valid),
    .os_look          (os_look)
);

bind anm_os_window anm_os_window_chk #(
    .DATA_W(DATA_W),
    .SLOTS (SLOTS),
    .TAG_W (TAG_W),
    .COL_W (COL_W)
) u_window_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .span          (span),
    .step          (step),
    .first         (first),
    .lead_valid    (lead_valid),
    .col           (col),
    .data          (data),
    .value_flat    (value_flat),
    .tag_flat      (tag_flat),
    .empty_reg     (empty_reg),
    .void_reg      (void_reg),
    .pend_valid_reg(pend_valid_reg),
    .pend_first_reg(pend_first_reg),
    .pend_void_reg (pend_void_reg),
    .pend_tag_reg  (pend_tag_reg),
    .pend_value_reg(pend_value_reg),
    .lower_reg     (lower_reg),
    .removed_reg   (removed_reg)
);

bind anm_os_select anm_os_select_chk #(
    .CNT_W (CNT_W),
    .SPLITS(MAX_T + 1)
) u_select_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .s3_valid_reg(s3_valid_reg),
    .s3_n_reg    (s3_n_reg),
    .s3_kp_reg   (s3_kp_reg),
    .split_any   (|u_split.s3_first_reg),
    .split_first (u_split.s3_first_reg)
);

bind anm_os anm_os_rank_chk #(
    .MAX_TR(MAX_TR),
    .MAX_GR(MAX_GR)
) u_rank_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_cfg(job_cfg),
    .job_clear(job_clear),
    .sc_valid(sc_valid),
    .sc_lead_col(sc_lead_col),
    .sc_lead_valid(sc_lead_valid),
    .sc_lead_blank(sc_lead_blank),
    .sc_col_data(sc_col_data),
    .sc_arm_a_mask(sc_arm_a_mask),
    .sc_arm_b_mask(sc_arm_b_mask),
    .window_value({
      g_look[3].value_flat, g_look[2].value_flat, g_look[1].value_flat, g_look[0].value_flat
    }),
    .window_tag({g_look[3].tag_flat, g_look[2].tag_flat, g_look[1].tag_flat, g_look[0].tag_flat}),
    .window_empty({
      g_look[3].u_window.empty_reg,
      g_look[2].u_window.empty_reg,
      g_look[1].u_window.empty_reg,
      g_look[0].u_window.empty_reg
    }),
    .window_void({
      g_look[3].u_window.void_reg,
      g_look[2].u_window.void_reg,
      g_look[1].u_window.void_reg,
      g_look[0].u_window.void_reg
    }),
    .split_valid(g_look[0].u_select.s2_valid_reg),
    .split_lane(g_look[0].u_select.s2_lane_reg),
    .split_doppler(g_look[0].doppler_sorted),
    .split_count(g_look[0].u_select.s2_count_reg),
    .split_kp(g_look[0].u_select.s2_kp_reg),
    .split_range_n(g_look[0].u_select.s2_range_n_reg),
    .split_ok(g_look[0].u_select.u_split.split_ok),
    .taken_valid(g_look[0].u_select.s3_valid_reg),
    .taken({
      g_look[3].u_select.u_split.s3_first_reg,
      g_look[2].u_select.u_split.s3_first_reg,
      g_look[1].u_select.u_split.s3_first_reg,
      g_look[0].u_select.u_split.s3_first_reg
    }),
    .look_valid(look_valid),
    .os_look(os_look)
);

bind anm_os anm_os_hold_chk #(
    .MAX_TR(MAX_TR),
    .MAX_GR(MAX_GR)
) u_hold_chk (
    .clk(clk),
    .rst_n(rst_n),
    .job_cfg(job_cfg),
    .job_clear(job_clear),
    .shared({
      s1_valid_reg,
      s2_valid_reg,
      s3_valid_reg,
      s4_valid_reg,
      s2_cut_reg,
      s2_lead_rel_reg,
      s2_lag_rel_reg,
      s3_tag_reg,
      s3_cut_reg,
      look_valid
    }),
    .lead({s1_lead_reg[3], s1_lead_reg[2], s1_lead_reg[1], s1_lead_reg[0]}),
    .lead_late({s2_lead_reg[3], s2_lead_reg[2], s2_lead_reg[1], s2_lead_reg[0]}),
    .lead_blank(s1_blank_reg),
    .lead_use(s2_use_reg),
    .history({
      blank_history_reg[3], blank_history_reg[2], blank_history_reg[1], blank_history_reg[0]
    }),
    .counts({
      {
        blank_count_reg[3*CNT_W+:CNT_W],
        s3_n_reg[3],
        s3_range_n_reg[3],
        s3_index_reg[3],
        s4_tag_reg[3],
        s4_n_reg[3],
        s4_range_n_reg[3],
        s4_kp_reg[3]
      },
      {
        blank_count_reg[2*CNT_W+:CNT_W],
        s3_n_reg[2],
        s3_range_n_reg[2],
        s3_index_reg[2],
        s4_tag_reg[2],
        s4_n_reg[2],
        s4_range_n_reg[2],
        s4_kp_reg[2]
      },
      {
        blank_count_reg[1*CNT_W+:CNT_W],
        s3_n_reg[1],
        s3_range_n_reg[1],
        s3_index_reg[1],
        s4_tag_reg[1],
        s4_n_reg[1],
        s4_range_n_reg[1],
        s4_kp_reg[1]
      },
      {
        blank_count_reg[0*CNT_W+:CNT_W],
        s3_n_reg[0],
        s3_range_n_reg[0],
        s3_index_reg[0],
        s4_tag_reg[0],
        s4_n_reg[0],
        s4_range_n_reg[0],
        s4_kp_reg[0]
      }
    }),
    .window_value({
      g_look[3].u_window.value_flat,
      g_look[2].u_window.value_flat,
      g_look[1].u_window.value_flat,
      g_look[0].u_window.value_flat
    }),
    .window_tag({
      g_look[3].u_window.tag_flat,
      g_look[2].u_window.tag_flat,
      g_look[1].u_window.tag_flat,
      g_look[0].u_window.tag_flat
    }),
    .window_flags({
      {
        g_look[3].u_window.empty_reg,
        g_look[3].u_window.void_reg,
        g_look[3].u_window.lower_reg,
        g_look[3].u_window.removed_reg
      },
      {
        g_look[2].u_window.empty_reg,
        g_look[2].u_window.void_reg,
        g_look[2].u_window.lower_reg,
        g_look[2].u_window.removed_reg
      },
      {
        g_look[1].u_window.empty_reg,
        g_look[1].u_window.void_reg,
        g_look[1].u_window.lower_reg,
        g_look[1].u_window.removed_reg
      },
      {
        g_look[0].u_window.empty_reg,
        g_look[0].u_window.void_reg,
        g_look[0].u_window.lower_reg,
        g_look[0].u_window.removed_reg
      }
    }),
    .window_pend({
      {
        g_look[3].u_window.pend_valid_reg,
        g_look[3].u_window.pend_first_reg,
        g_look[3].u_window.pend_void_reg,
        g_look[3].u_window.pend_tag_reg,
        g_look[3].u_window.pend_value_reg
      },
      {
        g_look[2].u_window.pend_valid_reg,
        g_look[2].u_window.pend_first_reg,
        g_look[2].u_window.pend_void_reg,
        g_look[2].u_window.pend_tag_reg,
        g_look[2].u_window.pend_value_reg
      },
      {
        g_look[1].u_window.pend_valid_reg,
        g_look[1].u_window.pend_first_reg,
        g_look[1].u_window.pend_void_reg,
        g_look[1].u_window.pend_tag_reg,
        g_look[1].u_window.pend_value_reg
      },
      {
        g_look[0].u_window.pend_valid_reg,
        g_look[0].u_window.pend_first_reg,
        g_look[0].u_window.pend_void_reg,
        g_look[0].u_window.pend_tag_reg,
        g_look[0].u_window.pend_value_reg
      }
    }),
    .select_value({
      {g_look[3].u_select.s1_value_reg, g_look[3].u_select.s2_kept_reg},
      {g_look[2].u_select.s1_value_reg, g_look[2].u_select.s2_kept_reg},
      {g_look[1].u_select.s1_value_reg, g_look[1].u_select.s2_kept_reg},
      {g_look[0].u_select.s1_value_reg, g_look[0].u_select.s2_kept_reg}
    }),
    .select_rank({
      {g_look[3].u_select.s1_rank_reg, g_look[3].u_select.s1_train_reg},
      {g_look[2].u_select.s1_rank_reg, g_look[2].u_select.s1_train_reg},
      {g_look[1].u_select.s1_rank_reg, g_look[1].u_select.s1_train_reg},
      {g_look[0].u_select.s1_rank_reg, g_look[0].u_select.s1_train_reg}
    }),
    .select_out({
      {
        g_look[3].u_select.s1_valid_reg,
        g_look[3].u_select.out_valid_reg,
        g_look[3].u_select.s2_lane_reg[WORD_W-1:0],
        g_look[3].u_select.s6_range_sum_reg,
        g_look[3].kth,
        g_look[3].n,
        g_look[3].kp,
        g_look[3].sum,
        g_look[3].u_select.u_split.s3_first_reg,
        g_look[3].u_select.u_split.s3_candidate_reg[WORD_W-1:0]
      },
      {
        g_look[2].u_select.s1_valid_reg,
        g_look[2].u_select.out_valid_reg,
        g_look[2].u_select.s2_lane_reg[WORD_W-1:0],
        g_look[2].u_select.s6_range_sum_reg,
        g_look[2].kth,
        g_look[2].n,
        g_look[2].kp,
        g_look[2].sum,
        g_look[2].u_select.u_split.s3_first_reg,
        g_look[2].u_select.u_split.s3_candidate_reg[WORD_W-1:0]
      },
      {
        g_look[1].u_select.s1_valid_reg,
        g_look[1].u_select.out_valid_reg,
        g_look[1].u_select.s2_lane_reg[WORD_W-1:0],
        g_look[1].u_select.s6_range_sum_reg,
        g_look[1].kth,
        g_look[1].n,
        g_look[1].kp,
        g_look[1].sum,
        g_look[1].u_select.u_split.s3_first_reg,
        g_look[1].u_select.u_split.s3_candidate_reg[WORD_W-1:0]
      },
      {
        g_look[0].u_select.s1_valid_reg,
        g_look[0].u_select.out_valid_reg,
        g_look[0].u_select.s2_lane_reg[WORD_W-1:0],
        g_look[0].u_select.s6_range_sum_reg,
        g_look[0].kth,
        g_look[0].n,
        g_look[0].kp,
        g_look[0].sum,
        g_look[0].u_select.u_split.s3_first_reg,
        g_look[0].u_select.u_split.s3_candidate_reg[WORD_W-1:0]
      }
    }),
    .os_look(os_look),
    .column({
      {col_reg[3], arm_a_mask_reg[3], arm_b_mask_reg[3]},
      {col_reg[2], arm_a_mask_reg[2], arm_b_mask_reg[2]},
      {col_reg[1], arm_a_mask_reg[1], arm_b_mask_reg[1]},
      {col_reg[0], arm_a_mask_reg[0], arm_b_mask_reg[0]}
    }),
    .arms({
      {g_look[3].arm_data_reg, g_look[3].arm_live_reg},
      {g_look[2].arm_data_reg, g_look[2].arm_live_reg},
      {g_look[1].arm_data_reg, g_look[1].arm_live_reg},
      {g_look[0].arm_data_reg, g_look[0].arm_live_reg}
    }),
    .sorted({
      g_look[3].doppler_sorted,
      g_look[2].doppler_sorted,
      g_look[1].doppler_sorted,
      g_look[0].doppler_sorted
    }),
    .lanes({
      g_look[3].u_select.s2_lane_reg[(MAX_T+1)*WORD_W-1:WORD_W],
      g_look[2].u_select.s2_lane_reg[(MAX_T+1)*WORD_W-1:WORD_W],
      g_look[1].u_select.s2_lane_reg[(MAX_T+1)*WORD_W-1:WORD_W],
      g_look[0].u_select.s2_lane_reg[(MAX_T+1)*WORD_W-1:WORD_W]
    }),
    .split_words({
      {
        g_look[3].u_select.u_split.s3_seen_reg,
        g_look[3].u_select.u_split.s3_any_reg,
        g_look[3].u_select.u_split.s3_range_reg,
        g_look[3].u_select.u_split.s3_doppler_reg,
        g_look[3].u_select.u_split.s3_candidate_reg[(MAX_T+1)*WORD_W-1:WORD_W]
      },
      {
        g_look[2].u_select.u_split.s3_seen_reg,
        g_look[2].u_select.u_split.s3_any_reg,
        g_look[2].u_select.u_split.s3_range_reg,
        g_look[2].u_select.u_split.s3_doppler_reg,
        g_look[2].u_select.u_split.s3_candidate_reg[(MAX_T+1)*WORD_W-1:WORD_W]
      },
      {
        g_look[1].u_select.u_split.s3_seen_reg,
        g_look[1].u_select.u_split.s3_any_reg,
        g_look[1].u_select.u_split.s3_range_reg,
        g_look[1].u_select.u_split.s3_doppler_reg,
        g_look[1].u_select.u_split.s3_candidate_reg[(MAX_T+1)*WORD_W-1:WORD_W]
      },
      {
        g_look[0].u_select.u_split.s3_seen_reg,
        g_look[0].u_select.u_split.s3_any_reg,
        g_look[0].u_select.u_split.s3_range_reg,
        g_look[0].u_select.u_split.s3_doppler_reg,
        g_look[0].u_select.u_split.s3_candidate_reg[(MAX_T+1)*WORD_W-1:WORD_W]
      }
    }),
    .split_sums({
      {
        g_look[3].u_select.u_split.s4_sum_reg,
        g_look[3].u_select.u_split.s5_sum_reg,
        g_look[3].u_select.u_split.sum_reg,
        g_look[3].u_select.u_split.carry_reg
      },
      {
        g_look[2].u_select.u_split.s4_sum_reg,
        g_look[2].u_select.u_split.s5_sum_reg,
        g_look[2].u_select.u_split.sum_reg,
        g_look[2].u_select.u_split.carry_reg
      },
      {
        g_look[1].u_select.u_split.s4_sum_reg,
        g_look[1].u_select.u_split.s5_sum_reg,
        g_look[1].u_select.u_split.sum_reg,
        g_look[1].u_select.u_split.carry_reg
      },
      {
        g_look[0].u_select.u_split.s4_sum_reg,
        g_look[0].u_select.u_split.s5_sum_reg,
        g_look[0].u_select.u_split.sum_reg,
        g_look[0].u_select.u_split.carry_reg
      }
    })
);
