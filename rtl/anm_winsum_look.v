// Range running sums of one look
//
// The lead stream of the CUT row enters a delay line split at the taps the
// window needs: the lagging arm leaves at Tr steps, the CUT sits at Tr+Gr, the
// leading arm enters at Tr+2Gr+1 and leaves at 2Tr+2Gr+1. Each running sum
// closes in one three-input add per step and restarts on the first step of a
// row, when the delay line reads as empty.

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
  wire [ENTRY_W-1:0] front_tap;
  reg  [ENTRY_W-1:0] cut_entry_reg;
  wire [ENTRY_W-1:0] cut_entry;
  wire [ENTRY_W-1:0] lead_arm_in;
  wire [ENTRY_W-1:0] lead_arm_out;
  wire [ENTRY_W-1:0] lag_out;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the front segment has a tap in use
  wire [ENTRY_W-1:0] guard_tap;
  wire [ENTRY_W-1:0] train_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lead_entry = {lead_valid, lead_valid & lead_keep, lead_valid ? lead_data : {DATA_W{1'b0}}};

  // Lead to cell r+1
  anm_winsum_delay #(
      .WIDTH(ENTRY_W),
      .DEPTH(FRONT_DEPTH),
      .LEN_W(LEN_W)
  ) u_front (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_front),
      .tap_sel (tap_lag),
      .in_data (lead_entry),
      .out_data(front_out),
      .tap_data(front_tap)
  );

  // Cell r+1 to the CUT
  always @(posedge clk) begin
    if (step) begin
      cut_entry_reg <= front_out;
    end
  end

  assign cut_entry = first ? {ENTRY_W{1'b0}} : cut_entry_reg;

  // CUT to the inner end of the leading arm
  anm_winsum_delay #(
      .WIDTH(ENTRY_W),
      .DEPTH(GUARD_DEPTH),
      .LEN_W(LEN_W)
  ) u_guard (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_guard),
      .tap_sel ({LEN_W{1'b0}}),
      .in_data (cut_entry),
      .out_data(lead_arm_in),
      .tap_data(guard_tap)
  );

  // Across the leading arm
  anm_winsum_delay #(
      .WIDTH(ENTRY_W),
      .DEPTH(MAX_TR),
      .LEN_W(LEN_W)
  ) u_train (
      .clk     (clk),
      .step    (step),
      .clear   (first),
      .len     (len_train),
      .tap_sel ({LEN_W{1'b0}}),
      .in_data (lead_arm_in),
      .out_data(lead_arm_out),
      .tap_data(train_tap)
  );

  // With no guard the cell leaving the lagging arm is the next CUT
  assign lag_out = lag_at_cut ? cut_entry : front_tap;

  // Running sums
  always @(posedge clk) begin
    if (step) begin
      v_reg <= (first ? {SUM_W{1'b0}} : v_reg)
             + {{(SUM_W-DATA_W){1'b0}}, lead_entry[DATA_W-1:0]}
             - {{(SUM_W-DATA_W){1'b0}}, lag_out[DATA_W-1:0]};
      vc_reg <= (first ? {SUM_W{1'b0}} : vc_reg)
              + (lead_entry[KEEP_BIT] ? {{(SUM_W-DATA_W){1'b0}}, lead_entry[DATA_W-1:0]} : {SUM_W{1'b0}})
              - (lag_out[KEEP_BIT] ? {{(SUM_W-DATA_W){1'b0}}, lag_out[DATA_W-1:0]} : {SUM_W{1'b0}});
      u_reg <= (first ? {SUM_W{1'b0}} : u_reg)
             + {{(SUM_W-DATA_W){1'b0}}, lead_arm_in[DATA_W-1:0]}
             - {{(SUM_W-DATA_W){1'b0}}, lead_arm_out[DATA_W-1:0]};
      uc_reg <= (first ? {SUM_W{1'b0}} : uc_reg)
              + (lead_arm_in[KEEP_BIT] ? {{(SUM_W-DATA_W){1'b0}}, lead_arm_in[DATA_W-1:0]} : {SUM_W{1'b0}})
              - (lead_arm_out[KEEP_BIT] ? {{(SUM_W-DATA_W){1'b0}}, lead_arm_out[DATA_W-1:0]} : {SUM_W{1'b0}});
    end
  end

  // Running counts
  always @(posedge clk) begin
    if (step) begin
      nv_reg <= (first ? {CNT_W{1'b0}} : nv_reg)
              + {{(CNT_W-1){1'b0}}, lead_entry[VALID_BIT]}
              - {{(CNT_W-1){1'b0}}, lag_out[VALID_BIT]};
      ncv_reg <= (first ? {CNT_W{1'b0}} : ncv_reg)
               + {{(CNT_W-1){1'b0}}, lead_entry[KEEP_BIT]}
               - {{(CNT_W-1){1'b0}}, lag_out[KEEP_BIT]};
      nu_reg <= (first ? {CNT_W{1'b0}} : nu_reg)
              + {{(CNT_W-1){1'b0}}, lead_arm_in[VALID_BIT]}
              - {{(CNT_W-1){1'b0}}, lead_arm_out[VALID_BIT]};
      ncu_reg <= (first ? {CNT_W{1'b0}} : ncu_reg)
               + {{(CNT_W-1){1'b0}}, lead_arm_in[KEEP_BIT]}
               - {{(CNT_W-1){1'b0}}, lead_arm_out[KEEP_BIT]};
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
