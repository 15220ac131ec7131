// Formal wrapper of the sorted window

`include "anm_defs.vh"

module anm_os_formal (
    input logic        clk,
    input logic        step_in,
    input logic        first_in,
    input logic        clear_in,
    input logic        in_map_in,
    input logic [ 2:0] data_in,
    input logic [31:0] blank_in
);

  localparam int DATA_W = 3;
  localparam int MAX_TR = 3;
  localparam int MAX_GR = 1;
  localparam int SLOTS = 2 * MAX_TR + 2 * MAX_GR + 1;
  localparam int TAG_W = 4;
  localparam int COL_W = 5;
  localparam int CNT_W = 4;

  // Window size: registers with no initial value that hold, so the solver
  // picks them once for the whole run
  logic [1:0] tr_reg;
  logic [1:0] gr_reg;
  logic [TAG_W-1:0] span;

  always_ff @(posedge clk) begin
    tr_reg <= tr_reg;
    gr_reg <= gr_reg;
  end

  assign span = TAG_W'(2 * tr_reg + 2 * gr_reg + 1);

  // Blank flag of each column, free at a job start and fixed until the next
  logic [31:0] blank_reg;

  always_ff @(posedge clk) begin
    if (clear_in) blank_reg <= blank_in;
  end

  always_comb begin
    assume (tr_reg >= 2'd1 && tr_reg <= 2'(MAX_TR));
    assume (gr_reg <= 2'(MAX_GR));
  end

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Our copy of the window, updated in the cycle the design applies a step:
  // the step waits a cycle as pending, like the design's
  logic                          pend_valid_reg;
  logic                          pend_first_reg;
  logic [ COL_W-1:0]             pend_col_reg;
  logic                          pend_void_reg;
  logic                          pend_map_reg;
  logic [DATA_W-1:0]             pend_value_reg;
  logic [ COL_W-1:0]             col_reg;
  logic [ CNT_W-1:0]             count_reg;
  logic [ SLOTS-1:0][DATA_W-1:0] cell_value_reg;
  logic [ SLOTS-1:0]             cell_void_reg;

  // Columns run from 0 after a first step, and a row never runs past the
  // column counter
  logic                          started;
  logic [ COL_W-1:0]             next_col;
  logic [ COL_W-1:0]             col;
  logic                          step;

  assign started  = pend_valid_reg || count_reg != '0;
  assign next_col = pend_valid_reg ? pend_col_reg + 1'b1 : col_reg + 1'b1;
  assign col      = first_in ? '0 : next_col;
  assign step     = step_in && !clear_in && rst_n;

  // The window takes a cell only where it is in the map and unblanked
  logic lead_valid;

  assign lead_valid = in_map_in && !blank_reg[col];

  always_comb begin
    if (step_in && !first_in) begin
      assume (started);
      assume (next_col != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_in) begin
      pend_valid_reg <= 1'b0;
      count_reg      <= '0;
    end else begin
      pend_valid_reg <= step;
      if (pend_valid_reg) begin
        col_reg <= pend_col_reg;
        if (pend_first_reg) begin
          count_reg <= CNT_W'(1);
        end else if (count_reg < CNT_W'(span)) begin
          count_reg <= count_reg + 1'b1;
        end
      end
    end
    if (step) begin
      pend_first_reg <= first_in;
      pend_col_reg   <= col;
      pend_void_reg  <= !lead_valid;
      pend_map_reg   <= in_map_in;
      pend_value_reg <= lead_valid ? data_in : '0;
    end
    if (pend_valid_reg) begin
      cell_value_reg <= {cell_value_reg[SLOTS-2:0], pend_value_reg};
      cell_void_reg  <= {cell_void_reg[SLOTS-2:0], pend_void_reg};
    end
  end

  // Design
  logic [SLOTS*DATA_W-1:0] value_flat;
  logic [ SLOTS*TAG_W-1:0] tag_flat;
  logic [       SLOTS-1:0] live;

  anm_os_window #(
      .DATA_W(DATA_W),
      .SLOTS (SLOTS),
      .TAG_W (TAG_W),
      .COL_W (COL_W)
  ) u_window (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear_in),
      .span      (span),
      .step      (step_in && rst_n),
      .first     (first_in),
      .lead_valid(lead_valid),
      .col       (col),
      .data      (data_in),
      .value_flat(value_flat),
      .tag_flat  (tag_flat),
      .live      (live)
  );

  logic [SLOTS-1:0] empty;
  logic [SLOTS-1:0] void_flag;

  assign empty = u_window.empty_reg;
  assign void_flag = u_window.void_reg;

  // Properties
  logic sorted_ok;
  logic content_ok;
  logic count_ok;
  logic pending_ok;
  logic lower_ok;
  logic removed_ok;
  logic order_ok;
  logic live_ok;

  always_comb begin
    sorted_ok = 1'b1;
    for (int i = 0; i + 1 < SLOTS; i++) begin
      if (empty[i] && !empty[i+1]) sorted_ok = 1'b0;
      if (!empty[i+1] && value_flat[i*DATA_W+:DATA_W] > value_flat[(i+1)*DATA_W+:DATA_W]) begin
        sorted_ok = 1'b0;
      end
    end
  end

  // Each slot's tag names its cell by the distance from the newest one
  always_comb begin
    logic [SLOTS-1:0] seen;
    logic [TAG_W-1:0] offset;
    logic [CNT_W-1:0] held;
    logic [  COL_W:0] upto;
    logic [  COL_W:0] expected;
    seen       = '0;
    offset     = '0;
    held       = '0;
    content_ok = 1'b1;
    for (int i = 0; i < SLOTS; i++) begin
      if (!empty[i]) begin
        held   = held + 1'b1;
        offset = col_reg[TAG_W-1:0] - tag_flat[i*TAG_W+:TAG_W];
        if (CNT_W'(offset) >= count_reg || seen[offset]) begin
          content_ok = 1'b0;
        end else begin
          seen[offset] = 1'b1;
          if (value_flat[i*DATA_W+:DATA_W] != cell_value_reg[offset]) content_ok = 1'b0;
          if (void_flag[i] != cell_void_reg[offset]) content_ok = 1'b0;
        end
      end
    end
    live_ok = 1'b1;
    begin
      logic [CNT_W-1:0] live_held;
      logic [CNT_W-1:0] live_want;
      live_held = '0;
      live_want = '0;
      for (int i = 0; i < SLOTS; i++) begin
        if (live[i]) live_held = live_held + 1'b1;
        if (CNT_W'(i) < count_reg && !cell_void_reg[i]) live_want = live_want + 1'b1;
      end
      live_ok = (live_held == live_want);
    end
    upto     = {1'b0, col_reg} + 1'b1;
    expected = (upto < (COL_W + 1)'(span)) ? upto : (COL_W + 1)'(span);
    count_ok = (held == count_reg) && (count_reg == '0 || (COL_W + 1)'(count_reg) == expected);
  end

  // Our own copy follows the column order
  always_comb begin
    order_ok = (count_reg <= CNT_W'(span));
    if (pend_valid_reg && pend_first_reg && pend_col_reg != '0) order_ok = 1'b0;
    if (pend_valid_reg && !pend_first_reg) begin
      if (count_reg == '0 || pend_col_reg != col_reg + 1'b1) order_ok = 1'b0;
    end
  end

  // Pending step and its compare bits agree with the slots
  always_comb begin
    logic [TAG_W-1:0] leave_tag;
    logic             leaves;
    logic             seen;
    pending_ok = (u_window.pend_valid_reg == pend_valid_reg);
    if (pend_valid_reg) begin
      pending_ok = pending_ok && u_window.pend_first_reg == pend_first_reg &&
          u_window.pend_value_reg == pend_value_reg && u_window.pend_void_reg == pend_void_reg &&
          u_window.pend_tag_reg == pend_col_reg[TAG_W-1:0];
    end
    lower_ok   = 1'b1;
    removed_ok = 1'b1;
    leave_tag  = pend_col_reg[TAG_W-1:0] - span;
    leaves     = (pend_col_reg >= COL_W'(span));
    seen       = 1'b0;
    if (pend_valid_reg && !pend_first_reg) begin
      for (int i = 0; i < SLOTS; i++) begin
        if (u_window.lower_reg[i] !=
            (!empty[i] && value_flat[i*DATA_W+:DATA_W] <= pend_value_reg)) begin
          lower_ok = 1'b0;
        end
        if (leaves && !empty[i] && tag_flat[i*TAG_W+:TAG_W] == leave_tag) seen = 1'b1;
        if (u_window.removed_reg[i] != seen) removed_ok = 1'b0;
      end
    end
  end

  // Reach: a full window at the largest span taking a step, holding equal
  // values and a void cell, and one holding a blanked cell of the map
  logic tie;
  logic blanked_held;

  // A void cell in the map, which only a blank flag makes. Cells at columns
  // up to the newest are in the map here when in_map_in was high for them.
  logic [SLOTS-1:0] map_reg;

  always_ff @(posedge clk) begin
    if (pend_valid_reg) map_reg <= {map_reg[SLOTS-2:0], pend_map_reg};
  end

  always_comb begin
    blanked_held = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (CNT_W'(i) < count_reg && map_reg[i] && cell_void_reg[i]) blanked_held = 1'b1;
    end
  end

  always_comb begin
    tie = 1'b0;
    for (int i = 0; i + 1 < SLOTS; i++) begin
      if (!empty[i+1] && value_flat[i*DATA_W+:DATA_W] == value_flat[(i+1)*DATA_W+:DATA_W])
        tie = 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (count_reg == CNT_W'(SLOTS) && pend_valid_reg && !pend_first_reg);
      cover (count_reg == CNT_W'(SLOTS) && tie && (void_flag & ~empty) != '0);
      cover (count_reg == CNT_W'(SLOTS) && pend_valid_reg && !pend_first_reg && blanked_held);
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (order_ok);
      assert (sorted_ok);
      assert (count_ok);
      assert (content_ok);
      assert (live_ok);
      assert (pending_ok);
      assert (lower_ok);
      assert (removed_ok);
    end
  end

endmodule
