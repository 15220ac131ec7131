// Range running sums of one look
//
// The lead stream of the CUT row enters a delay line split at the taps the
// window needs: the lagging arm leaves at Tr steps, the CUT sits at Tr+Gr, the
// leading arm enters at Tr+2Gr+1 and leaves at 2Tr+2Gr+1. Each running sum
// closes in one three-input add per step, with the arm terms loaded a step
// ahead, and restarts on the first step of a row.

`include "anm_defs.vh"

module anm_winsum_look #(
    parameter DATA_W = `ANM_POWER_W,
    parameter SUM_W  = `ANM_RSUM_W,
    parameter CNT_W  = `ANM_RCNT_W,
    parameter MAX_TR = `ANM_MAX_TR,
    parameter MAX_GR = `ANM_MAX_GR,
    parameter LEN_W  = 6
) (
    input  wire              clk,
    input  wire              step,
    input  wire              first,
    input  wire [ LEN_W-1:0] len_front,
    input  wire [ LEN_W-1:0] len_guard,
    input  wire [ LEN_W-1:0] len_train,
    input  wire [ LEN_W-1:0] tap_lag,
    input  wire              lag_at_cut,
    input  wire [DATA_W-1:0] lead_data,
    // The lead word as the sums take it, zero where lead_valid is low
    input  wire [DATA_W-1:0] lead_term,
    input  wire              lead_valid,
    input  wire              lead_keep,
    output reg  [DATA_W-1:0] cut_reg,
    output reg  [DATA_W-1:0] next_reg,
    output reg  [ SUM_W-1:0] u_reg,
    output reg  [ SUM_W-1:0] v_reg,
    output reg  [ SUM_W-1:0] uc_reg,
    output reg  [ SUM_W-1:0] vc_reg,
    output reg  [ CNT_W-1:0] nu_reg,
    output reg  [ CNT_W-1:0] nv_reg,
    output reg  [ CNT_W-1:0] ncu_reg,
    output reg  [ CNT_W-1:0] ncv_reg
);

  // Entry: valid, censor keep, value
  localparam ENTRY_W = DATA_W + 2;
  localparam VALID_BIT = DATA_W + 1;
  localparam KEEP_BIT = DATA_W;
  localparam FRONT_DEPTH = MAX_TR + MAX_GR - 1;
  localparam GUARD_DEPTH = MAX_GR + 1;

  wire [ENTRY_W-1:0] lead_entry;
  wire [ENTRY_W-1:0] front_out;
  wire [ENTRY_W-1:0] front_tap_next;
  reg  [ENTRY_W-1:0] cut_entry_reg;
  wire [ENTRY_W-1:0] cut_entry;
  wire [ENTRY_W-1:0] guard_out;
  wire [ENTRY_W-1:0] arm_in_next;
  wire [ENTRY_W-1:0] arm_out_next;

  /* verilator lint_off UNUSEDSIGNAL */
  // Each segment has every output, and only some are read here
  wire [ENTRY_W-1:0] front_out_next;
  wire [ENTRY_W-1:0] guard_tap_next;
  wire [ENTRY_W-1:0] train_out;
  wire [ENTRY_W-1:0] train_tap_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // The lagging arm leaves Tr steps after the lead
  wire [  LEN_W-1:0] lag_age = len_front - tap_lag;

  // The word travels unmasked, because a blanked CUT still reports its map
  // word. Only the sum terms below are masked with the valid bit.
  assign lead_entry = {lead_valid, lead_valid & lead_keep, lead_data};

  // Lead to cell r+1
  anm_winsum_delay #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (FRONT_DEPTH),
      .LEN_W      (LEN_W),
      .ZERO_LENGTH(1)
  ) u_front (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_front),
      .tap_age (lag_age),
      .in_data (lead_entry),
      .out_data(front_out),
      .out_next(front_out_next),
      .tap_next(front_tap_next)
  );

  // Cell r+1 to the CUT
  always @(posedge clk) begin
    if (step) begin
      cut_entry_reg <= front_out;
    end
  end

  assign cut_entry = first ? {ENTRY_W{1'b0}} : cut_entry_reg;

  // CUT to the inner end of the leading arm
  // The guard and training segments are never empty (Gr+1 and Tr, where the
  // configuration check refuses Tr of 0), so they are built without the
  // zero-length bypass.
  anm_winsum_delay #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (GUARD_DEPTH),
      .LEN_W      (LEN_W),
      .ZERO_LENGTH(0)
  ) u_guard (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_guard),
      .tap_age ({LEN_W{1'b0}}),
      .in_data (cut_entry),
      .out_data(guard_out),
      .out_next(arm_in_next),
      .tap_next(guard_tap_next)
  );

  // Across the leading arm
  anm_winsum_delay #(
      .WIDTH      (ENTRY_W),
      .DEPTH      (MAX_TR),
      .LEN_W      (LEN_W),
      .ZERO_LENGTH(0)
  ) u_train (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_train),
      .tap_age ({LEN_W{1'b0}}),
      .in_data (guard_out),
      .out_data(train_out),
      .out_next(arm_out_next),
      .tap_next(train_tap_next)
  );

  // Arm cells of the next step
  // We load the cells that the next step adds and drops, with their censored
  // copies, on this step, so the tap mux and the keep masks stay out of the
  // running sums. With no guard the cell leaving the lagging arm is the next
  // CUT. Every term reads as zero on the first step of a row, which also
  // covers a stale tap after tap_lag changes at a job start.
  wire [ENTRY_W-1:0] lag_next = lag_at_cut ? front_out : front_tap_next;
  reg  [ENTRY_W-1:0] lag_entry_reg;
  reg  [ENTRY_W-1:0] arm_in_entry_reg;
  reg  [ENTRY_W-1:0] arm_out_entry_reg;
  reg  [ DATA_W-1:0] lag_kept_reg;
  reg  [ DATA_W-1:0] arm_in_kept_reg;
  reg  [ DATA_W-1:0] arm_out_kept_reg;

  function [ENTRY_W-1:0] used;
    input [ENTRY_W-1:0] entry;
    begin
      used = {entry[ENTRY_W-1:DATA_W], entry[VALID_BIT] ? entry[DATA_W-1:0] : {DATA_W{1'b0}}};
    end
  endfunction

  always @(posedge clk) begin
    if (step) begin
      lag_entry_reg     <= used(lag_next);
      arm_in_entry_reg  <= used(arm_in_next);
      arm_out_entry_reg <= used(arm_out_next);
      lag_kept_reg      <= lag_next[KEEP_BIT] ? lag_next[DATA_W-1:0] : {DATA_W{1'b0}};
      arm_in_kept_reg   <= arm_in_next[KEEP_BIT] ? arm_in_next[DATA_W-1:0] : {DATA_W{1'b0}};
      arm_out_kept_reg  <= arm_out_next[KEEP_BIT] ? arm_out_next[DATA_W-1:0] : {DATA_W{1'b0}};
    end
  end

  // Sum terms
  // Synthesis folds a select after the add back into an operand mask, so we
  // mask the lead operands directly. The lead term comes masked from its own
  // register, because the valid bit also masks the tap entries of a short
  // window, and that load in front of the carry chain broke timing. The kept
  // term masks the lead term with the raw keep bit.
  wire [SUM_W-1:0] lead_value = {{(SUM_W - DATA_W) {1'b0}}, lead_term};
  wire [SUM_W-1:0] lead_kept = lead_keep ? lead_value : {SUM_W{1'b0}};
  wire [SUM_W-1:0] lag_value = {{(SUM_W - DATA_W) {1'b0}}, lag_entry_reg[DATA_W-1:0]};
  wire [SUM_W-1:0] lag_kept = {{(SUM_W - DATA_W) {1'b0}}, lag_kept_reg};
  wire [SUM_W-1:0] arm_in_value = {{(SUM_W - DATA_W) {1'b0}}, arm_in_entry_reg[DATA_W-1:0]};
  wire [SUM_W-1:0] arm_in_kept = {{(SUM_W - DATA_W) {1'b0}}, arm_in_kept_reg};
  wire [SUM_W-1:0] arm_out_value = {{(SUM_W - DATA_W) {1'b0}}, arm_out_entry_reg[DATA_W-1:0]};
  wire [SUM_W-1:0] arm_out_kept = {{(SUM_W - DATA_W) {1'b0}}, arm_out_kept_reg};
  wire [CNT_W-1:0] lead_valid_count = {{(CNT_W - 1) {1'b0}}, lead_entry[VALID_BIT]};
  wire [CNT_W-1:0] lead_keep_count = {{(CNT_W - 1) {1'b0}}, lead_entry[KEEP_BIT]};
  wire [CNT_W-1:0] lag_valid_count = {{(CNT_W - 1) {1'b0}}, lag_entry_reg[VALID_BIT]};
  wire [CNT_W-1:0] lag_keep_count = {{(CNT_W - 1) {1'b0}}, lag_entry_reg[KEEP_BIT]};
  wire [CNT_W-1:0] arm_in_valid_count = {{(CNT_W - 1) {1'b0}}, arm_in_entry_reg[VALID_BIT]};
  wire [CNT_W-1:0] arm_in_keep_count = {{(CNT_W - 1) {1'b0}}, arm_in_entry_reg[KEEP_BIT]};
  wire [CNT_W-1:0] arm_out_valid_count = {{(CNT_W - 1) {1'b0}}, arm_out_entry_reg[VALID_BIT]};
  wire [CNT_W-1:0] arm_out_keep_count = {{(CNT_W - 1) {1'b0}}, arm_out_entry_reg[KEEP_BIT]};

  // Running sums
  always @(posedge clk) begin
    if (step) begin
      v_reg  <= first ? lead_value : v_reg + lead_value - lag_value;
      vc_reg <= first ? lead_kept : vc_reg + lead_kept - lag_kept;
      u_reg  <= first ? {SUM_W{1'b0}} : u_reg + arm_in_value - arm_out_value;
      uc_reg <= first ? {SUM_W{1'b0}} : uc_reg + arm_in_kept - arm_out_kept;
    end
  end

  // Running counts
  always @(posedge clk) begin
    if (step) begin
      nv_reg  <= first ? lead_valid_count : nv_reg + lead_valid_count - lag_valid_count;
      ncv_reg <= first ? lead_keep_count : ncv_reg + lead_keep_count - lag_keep_count;
      nu_reg  <= first ? {CNT_W{1'b0}} : nu_reg + arm_in_valid_count - arm_out_valid_count;
      ncu_reg <= first ? {CNT_W{1'b0}} : ncu_reg + arm_in_keep_count - arm_out_keep_count;
    end
  end

  // CUT and cell r+1 of this step
  always @(posedge clk) begin
    if (step) begin
      cut_reg  <= cut_entry[DATA_W-1:0];
      next_reg <= front_out[DATA_W-1:0];
    end
  end

endmodule
