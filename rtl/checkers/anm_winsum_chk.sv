// Window sum checks: scan bundle rules, fixed latency, running sums

`include "anm_defs.vh"

module anm_winsum_chk (
    input logic                  clk,
    input logic                  rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, size and fusion fields are checked
    input logic [`ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  job_clear,
    input logic                  sc_valid,
    input logic                  sc_first,
    input logic                  sc_last,
    input logic [`ANM_COL_W-1:0] sc_lead_col,
    input logic                  sc_lead_valid,
    input logic                  sc_col_valid,
    input logic [`ANM_SLOTS-1:0] sc_arm_a_mask,
    input logic [`ANM_SLOTS-1:0] sc_arm_b_mask,
    input logic [`ANM_SLOTS-1:0] sc_prev_mask,
    input logic [`ANM_SLOTS-1:0] sc_next_mask,
    input logic [`ANM_SLOTS-1:0] cut_slot_reg,
    input logic                  ws_valid
);

  localparam int LATENCY = `ANM_CELL_LATENCY;

  int range_size;
  int span;
  int td;
  int col;

  assign range_size = int'(job_cfg[`ANM_JOB_RANGE]);
  assign span = int'(job_cfg[`ANM_JOB_TR]) + int'(job_cfg[`ANM_JOB_GR]);
  assign td = int'(job_cfg[`ANM_JOB_TD]);
  assign col = int'(sc_lead_col) - span + 1;

  // Cycles since reset or job_clear, which drop the bundles in flight
  logic [4:0] age_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      age_reg <= '0;
    end else if (age_reg != 5'(LATENCY)) begin
      age_reg <= age_reg + 5'd1;
    end
  end

  // Step layout
  a_first_col :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> sc_first == (sc_lead_col == '0))
  else $error("winsum: sc_first not on lead column 0");

  a_last_col :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid |-> sc_last == (int'(sc_lead_col) == range_size - 1 + span))
  else $error("winsum: sc_last not on the last lead column");

  a_lead_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid |-> sc_lead_valid == (int'(sc_lead_col) < range_size))
  else $error("winsum: sc_lead_valid does not match the lead column");

  a_col_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid |-> sc_col_valid == (col >= 0 && col < range_size))
  else $error("winsum: sc_col_valid does not match column r+1");

  a_no_step_at_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(sc_valid && job_clear))
  else $error("winsum: scan step during job_clear");

  // Masks
  a_neighbour_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> $onehot0(
      sc_prev_mask
  ) && $onehot0(
      sc_next_mask
  ))
  else $error("winsum: neighbour mask names more than one slot");

  a_arm_size :
  assert property (@(posedge clk) disable iff (!rst_n) sc_valid |-> $countones(
      sc_arm_a_mask
  ) == td && $countones(
      sc_arm_b_mask
  ) == td)
  else $error("winsum: arm mask does not name Td slots");

  a_arm_not_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    sc_valid |-> ((sc_arm_a_mask | sc_arm_b_mask) & cut_slot_reg) == '0)
  else $error("winsum: arm mask names the CUT slot");

  // Fixed latency
  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) age_reg == 5'(LATENCY) |-> ws_valid == $past(
      sc_valid && int'(sc_lead_col) >= span, LATENCY
  ))
  else $error("winsum: bundle not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

endmodule

// The per-look running sum checker sits with the unit checker
/* verilator lint_off DECLFILENAME */
module anm_winsum_look_chk #(
    parameter int DATA_W = 32,
    parameter int SUM_W  = 37,
    parameter int CNT_W  = 6,
    parameter int MAX_TR = 32,
    parameter int MAX_GR = 4,
    parameter int LEN_W  = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              step,
    input logic              first,
    input logic [ LEN_W-1:0] len_guard,
    input logic [ LEN_W-1:0] len_train,
    input logic [DATA_W-1:0] lead_data,
    input logic              lead_valid,
    input logic              lead_keep,
    input logic [DATA_W-1:0] cut_reg,
    input logic [ SUM_W-1:0] u_reg,
    input logic [ SUM_W-1:0] v_reg,
    input logic [ SUM_W-1:0] uc_reg,
    input logic [ SUM_W-1:0] vc_reg,
    input logic [ CNT_W-1:0] nu_reg,
    input logic [ CNT_W-1:0] nv_reg,
    input logic [ CNT_W-1:0] ncu_reg,
    input logic [ CNT_W-1:0] ncv_reg
);

  // We keep our own copy of the row so far and add the window up directly
  localparam int SPAN = 2 * MAX_TR + 2 * MAX_GR + 1;

  logic [DATA_W-1:0] value_reg[SPAN];
  logic              valid_reg[SPAN];
  logic              keep_reg [SPAN];
  logic [DATA_W-1:0] value    [SPAN];
  logic              valid    [SPAN];
  logic              keep     [SPAN];

  int                tr;
  int                gr;
  logic [SUM_W-1:0] exp_u, exp_v, exp_uc, exp_vc;
  logic [CNT_W-1:0] exp_nu, exp_nv, exp_ncu, exp_ncv;
  logic [DATA_W-1:0] exp_cut;

  assign tr = int'(len_train);
  assign gr = int'(len_guard) - 1;

  // Cell q-i of the row at this step
  always_comb begin
    value[0] = lead_valid ? lead_data : '0;
    valid[0] = lead_valid;
    keep[0]  = lead_valid && lead_keep;
    for (int i = 1; i < SPAN; i++) begin
      value[i] = first ? '0 : value_reg[i-1];
      valid[i] = first ? 1'b0 : valid_reg[i-1];
      keep[i]  = first ? 1'b0 : keep_reg[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < SPAN; i++) begin
        value_reg[i] <= value[i];
        valid_reg[i] <= valid[i];
        keep_reg[i]  <= keep[i];
      end
    end
  end

  always_comb begin
    exp_u   = '0;
    exp_v   = '0;
    exp_uc  = '0;
    exp_vc  = '0;
    exp_nu  = '0;
    exp_nv  = '0;
    exp_ncu = '0;
    exp_ncv = '0;
    exp_cut = '0;
    for (int i = 0; i < SPAN; i++) begin
      if (i < tr) begin
        exp_v += SUM_W'(value[i]);
        exp_nv += CNT_W'(valid[i]);
        if (keep[i]) begin
          exp_vc += SUM_W'(value[i]);
          exp_ncv += 1'b1;
        end
      end
      if (i == tr + gr) exp_cut = value[i];
      if (i > tr + 2 * gr && i <= 2 * tr + 2 * gr) begin
        exp_u += SUM_W'(value[i]);
        exp_nu += CNT_W'(valid[i]);
        if (keep[i]) begin
          exp_uc += SUM_W'(value[i]);
          exp_ncu += 1'b1;
        end
      end
    end
  end

  a_lag_sum :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> v_reg == $past(
      exp_v
  ) && vc_reg == $past(
      exp_vc
  ))
  else $error("winsum: lagging running sum differs from the window sum");

  a_lag_count :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> nv_reg == $past(
      exp_nv
  ) && ncv_reg == $past(
      exp_ncv
  ))
  else $error("winsum: lagging count differs from the window count");

  a_lead_sum :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> u_reg == $past(
      exp_u
  ) && uc_reg == $past(
      exp_uc
  ))
  else $error("winsum: leading running sum differs from the window sum");

  a_lead_count :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> nu_reg == $past(
      exp_nu
  ) && ncu_reg == $past(
      exp_ncu
  ))
  else $error("winsum: leading count differs from the window count");

  a_cut :
  assert property (@(posedge clk) disable iff (!rst_n) step |=> cut_reg == $past(exp_cut))
  else $error("winsum: CUT delay differs from the lead stream");

endmodule
/* verilator lint_on DECLFILENAME */

bind anm_winsum anm_winsum_chk u_winsum_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_cfg      (job_cfg),
    .job_clear    (job_clear),
    .sc_valid     (sc_valid),
    .sc_first     (sc_first),
    .sc_last      (sc_last),
    .sc_lead_col  (sc_lead_col),
    .sc_lead_valid(sc_lead_valid),
    .sc_col_valid (sc_col_valid),
    .sc_arm_a_mask(sc_arm_a_mask),
    .sc_arm_b_mask(sc_arm_b_mask),
    .sc_prev_mask (sc_prev_mask),
    .sc_next_mask (sc_next_mask),
    .cut_slot_reg (cut_slot_reg),
    .ws_valid     (ws_valid)
);

bind anm_winsum_look anm_winsum_look_chk #(
    .DATA_W(DATA_W),
    .SUM_W (SUM_W),
    .CNT_W (CNT_W),
    .MAX_TR(MAX_TR),
    .MAX_GR(MAX_GR),
    .LEN_W (LEN_W)
) u_look_chk (
    .clk       (clk),
    .rst_n     (anm_winsum.rst_n),
    .step      (step),
    .first     (first),
    .len_guard (len_guard),
    .len_train (len_train),
    .lead_data (lead_data),
    .lead_valid(lead_valid),
    .lead_keep (lead_keep),
    .cut_reg   (cut_reg),
    .u_reg     (u_reg),
    .v_reg     (v_reg),
    .uc_reg    (uc_reg),
    .vc_reg    (vc_reg),
    .nu_reg    (nu_reg),
    .nv_reg    (nv_reg),
    .ncu_reg   (ncu_reg),
    .ncv_reg   (ncv_reg)
);
