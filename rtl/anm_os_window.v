// Sorted range-line window of one look
//
// The cells of the span around the CUT sit in slots sorted by value, with the
// empty slots on top and the low bits of its column as each cell's tag. A step
// removes the oldest cell, found by its tag, and inserts the lead cell, so each
// slot takes its own entry, a neighbour's or the new cell. We compare the next
// lead value and tag with the slots one cycle ahead and move those compare
// bits along with the entries, so the update cycle only decodes and moves.

`include "anm_defs.vh"

module anm_os_window #(
    parameter DATA_W = `ANM_POWER_W,
    parameter SLOTS  = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_GR + 1,
    parameter TAG_W  = 7,
    parameter COL_W  = `ANM_COL_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    clear,
    input  wire [       TAG_W-1:0] span,
    input  wire                    step,
    input  wire                    first,
    input  wire                    lead_valid,
    input  wire [       COL_W-1:0] col,
    input  wire [      DATA_W-1:0] data,
    output wire [SLOTS*DATA_W-1:0] value_flat,
    output wire [ SLOTS*TAG_W-1:0] tag_flat,
    output wire [       SLOTS-1:0] live
);

  localparam LEVELS = $clog2(SLOTS);
  localparam ENTRY_W = DATA_W + TAG_W + 1;

  integer slot;
  genvar i;
  genvar level;

  // Slots
  reg  [ SLOTS-1:0] empty_reg;
  reg  [ SLOTS-1:0] void_reg;
  reg  [ TAG_W-1:0] tag_reg                                   [0:SLOTS-1];
  reg  [DATA_W-1:0] value_reg                                 [0:SLOTS-1];

  // Pending step
  reg               pend_valid_reg;
  reg               pend_first_reg;
  reg               pend_void_reg;
  reg  [ TAG_W-1:0] pend_tag_reg;
  reg  [DATA_W-1:0] pend_value_reg;

  // Slot sorts at or below the pending value
  reg  [ SLOTS-1:0] lower_reg;

  // The cell leaving sits in this slot or below it
  reg  [ SLOTS-1:0] removed_reg;

  // Slot moves
  wire              apply = pend_valid_reg & ~pend_first_reg;
  wire              restart = pend_valid_reg & pend_first_reg;
  wire [ SLOTS+1:0] lower_ext = {1'b0, lower_reg, 1'b1};
  wire [   SLOTS:0] removed_ext = {removed_reg, 1'b0};
  wire [ SLOTS-1:0] take_above;
  wire [ SLOTS-1:0] take_new;
  wire [ SLOTS-1:0] take_below;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_move
      assign take_above[i] = apply & removed_ext[i+1] & lower_ext[i+2];
      assign take_new[i] = (restart & (i == 0)) |
          (apply & removed_ext[i+1] & lower_ext[i+1] & ~lower_ext[i+2]) |
          (apply & ~removed_ext[i] & lower_ext[i] & ~lower_ext[i+1]);
      assign take_below[i] = apply & ~removed_ext[i] & ~lower_ext[i];
    end
  endgenerate

  // Next slot contents, slot i at i+1 with a spare entry at each end
  wire [(SLOTS+2)*ENTRY_W-1:0] entry_ext;
  wire [            SLOTS+1:0] empty_ext = {1'b1, empty_reg, 1'b1};
  wire [          ENTRY_W-1:0] new_entry = {pend_void_reg, pend_tag_reg, pend_value_reg};
  wire [    SLOTS*ENTRY_W-1:0] entry_next;
  wire [            SLOTS-1:0] empty_next;

  assign entry_ext[ENTRY_W-1:0] = {ENTRY_W{1'b0}};
  assign entry_ext[(SLOTS+1)*ENTRY_W+:ENTRY_W] = {ENTRY_W{1'b0}};

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_next
      assign entry_ext[(i+1)*ENTRY_W+:ENTRY_W] = {void_reg[i], tag_reg[i], value_reg[i]};
      assign entry_next[i*ENTRY_W+:ENTRY_W] =
          take_above[i] ? entry_ext[(i+2)*ENTRY_W+:ENTRY_W] :
          take_new[i]   ? new_entry :
          take_below[i] ? entry_ext[i*ENTRY_W+:ENTRY_W] :
                          entry_ext[(i+1)*ENTRY_W+:ENTRY_W];
      assign empty_next[i] =
          take_above[i] ? empty_ext[i+2] :
          take_new[i]   ? 1'b0 :
          take_below[i] ? empty_ext[i] :
                          (restart | empty_reg[i]);
    end
  endgenerate

  // Incoming step
  wire [DATA_W-1:0] in_value = lead_valid ? data : {DATA_W{1'b0}};
  wire [ TAG_W-1:0] in_tag = col[TAG_W-1:0];
  wire              in_delete = (col >= {{(COL_W - TAG_W) {1'b0}}, span});
  wire [ TAG_W-1:0] in_delete_tag = in_tag - span;

  // Compare with the slots as they are now, then move the bits with the slots
  wire [ SLOTS+1:0] below_ext;
  wire [ SLOTS+1:0] match_ext;
  wire              new_below = (pend_value_reg <= in_value);
  wire              new_match = (pend_tag_reg == in_delete_tag);
  wire [ SLOTS-1:0] below_moved;
  wire [ SLOTS-1:0] match_moved;

  assign below_ext[0] = 1'b0;
  assign below_ext[SLOTS+1] = 1'b0;
  assign match_ext[0] = 1'b0;
  assign match_ext[SLOTS+1] = 1'b0;

  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_compare
      assign below_ext[i+1] = ~empty_reg[i] & (value_reg[i] <= in_value);
      assign match_ext[i+1] = ~empty_reg[i] & (tag_reg[i] == in_delete_tag);
      assign below_moved[i] =
          take_above[i] ? below_ext[i+2] :
          take_new[i]   ? new_below :
          take_below[i] ? below_ext[i] :
                          (~restart & below_ext[i+1]);
      assign match_moved[i] =
          take_above[i] ? match_ext[i+2] :
          take_new[i]   ? new_match :
          take_below[i] ? match_ext[i] :
                          (~restart & match_ext[i+1]);
    end
  endgenerate

  // Removal thermometer, prefix OR over the slots
  wire [(LEVELS+1)*SLOTS-1:0] reach;

  assign reach[SLOTS-1:0] = match_moved;

  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_reach
      for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
        if (i >= (1 << level)) begin : g_join
          assign reach[(level+1)*SLOTS+i] = reach[level*SLOTS+i] | reach[level*SLOTS+i-(1<<level)];
        end else begin : g_pass
          assign reach[(level+1)*SLOTS+i] = reach[level*SLOTS+i];
        end
      end
    end
  endgenerate

  wire [SLOTS-1:0] removed_next = in_delete ? reach[LEVELS*SLOTS+:SLOTS] : {SLOTS{1'b0}};

  // State
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_valid_reg <= 1'b0;
      empty_reg      <= {SLOTS{1'b1}};
    end else begin
      pend_valid_reg <= step;
      empty_reg      <= empty_next;
    end
  end

  always @(posedge clk) begin
    if (step) begin
      pend_first_reg <= first;
      pend_void_reg  <= ~lead_valid;
      pend_tag_reg   <= in_tag;
      pend_value_reg <= in_value;
      lower_reg      <= below_moved;
      removed_reg    <= removed_next;
    end
  end

  always @(posedge clk) begin
    if (pend_valid_reg) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        {void_reg[slot], tag_reg[slot], value_reg[slot]} <= entry_next[slot*ENTRY_W+:ENTRY_W];
      end
    end
  end

  // Outputs
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_out
      assign value_flat[i*DATA_W+:DATA_W] = value_reg[i];
      assign tag_flat[i*TAG_W+:TAG_W]     = tag_reg[i];
    end
  endgenerate

  assign live = ~empty_reg & ~void_reg;

endmodule
