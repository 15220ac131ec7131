// Sorted window checks: scan rules, fixed latency, sorted and exact windows

`include "anm_defs.vh"

module anm_os_chk (
    input logic                                     clk,
    input logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window and range fields are checked
    input logic [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     job_clear,
    input logic                                     sc_valid,
    input logic                                     sc_first,
    input logic                                     sc_last,
    input logic [                   `ANM_COL_W-1:0] sc_lead_col,
    input logic                                     sc_lead_valid,
    input logic [               `ANM_MAX_LOOKS-1:0] look_valid,
    input logic [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look
);

  localparam int LATENCY = `ANM_CELL_LATENCY;
  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int LOOK_W = `ANM_OS_LOOK_W;

  int range_size;
  int tr;
  int span;
  int col;

  assign range_size = int'(job_cfg[`ANM_JOB_RANGE]);
  assign tr = int'(job_cfg[`ANM_JOB_TR]);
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
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> sc_first == (sc_lead_col == '0))
  else $error("os: sc_first not on lead column 0");

  a_last_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid |-> sc_last == (col == range_size - 1 + span))
  else $error("os: sc_last not on the last lead column");

  a_lead_valid :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> sc_lead_valid == (col < range_size))
  else $error("os: sc_lead_valid does not match the lead column");

  a_col_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid && !sc_first |-> open_reg && sc_lead_col == prev_col_reg + 1'b1)
  else $error("os: lead column does not follow the previous step");

  a_no_step_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_valid && job_clear))
  else $error("os: scan step during job_clear");

  // Fixed latency
  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_reg == 5'(LATENCY) |-> look_valid[0] == $past(
      sc_valid && col >= span, LATENCY
  ))
  else $error("os: bundle not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

  a_looks_together :
  assert property (@(posedge clk) disable iff (!rst_n) look_valid == '0 || look_valid == '1)
  else $error("os: looks deliver their bundles in different cycles");

  // Counts
  logic counts_ok;

  // Only the count fields of each bundle are compared
  /* verilator lint_off UNUSEDSIGNAL */
  always_comb begin
    counts_ok = 1'b1;
    for (int l = 0; l < LOOKS; l++) begin
      logic [LOOK_W-1:0] bundle;
      bundle = os_look[l*LOOK_W+:LOOK_W];
      if (bundle[`ANM_OS_N] != os_look[`ANM_OS_N]) counts_ok = 1'b0;
      if (bundle[`ANM_OS_KP] != os_look[`ANM_OS_KP]) counts_ok = 1'b0;
    end
    if (os_look[`ANM_OS_KP] > os_look[`ANM_OS_N]) counts_ok = 1'b0;
    if (int'(os_look[`ANM_OS_N]) > 2 * tr) counts_ok = 1'b0;
  end
  /* verilator lint_on UNUSEDSIGNAL */

  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) look_valid[0] |-> counts_ok)
  else $error("os: n or k' out of range, or different between looks");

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
  assert property (@(posedge clk) disable iff (!rst_n) sorted_ok)
  else $error("os window: slots out of order");

  a_content :
  assert property (@(posedge clk) disable iff (!rst_n) content_ok)
  else $error("os window: slots do not hold exactly the span");

  a_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pending_ok)
  else $error("os window: pending step lost or changed");

  a_lower :
  assert property (@(posedge clk) disable iff (!rst_n) lower_ok)
  else $error("os window: insert compare does not match the slots");

  a_removed :
  assert property (@(posedge clk) disable iff (!rst_n) removed_ok)
  else $error("os window: oldest cell not found where the removal expects it");

endmodule
/* verilator lint_on DECLFILENAME */

bind anm_os anm_os_chk u_os_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_cfg      (job_cfg),
    .job_clear    (job_clear),
    .sc_valid     (sc_valid),
    .sc_first     (sc_first),
    .sc_last      (sc_last),
    .sc_lead_col  (sc_lead_col),
    .sc_lead_valid(sc_lead_valid),
    .look_valid   (look_valid),
    .os_look      (os_look)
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
