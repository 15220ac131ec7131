// Running sums of one look against the recomputed window

`include "anm_defs.vh"

module anm_winsum_formal #(
    // REACH = 1 swaps the properties for a reach goal
    parameter int REACH = 0
) (
    input logic       clk,
    input logic       step_in,
    input logic [1:0] lead_data,
    input logic       lead_keep
);

  localparam int DATA_W = 2;
  localparam int SUM_W = 3;
  localparam int CNT_W = 2;
  localparam int MAX_TR = 2;
  localparam int MAX_GR = 1;
  localparam int LEN_W = 2;
  localparam int MAX_R = 8;
  localparam int SPAN = 2 * MAX_TR + 2 * MAX_GR + 1;

  // Window and row size: registers with no initial value that hold, so the
  // solver picks them once for the whole run
  logic [1:0] tr_reg;
  logic [1:0] gr_reg;
  logic [3:0] range_size_reg;

  // Blank flag of each column, free but fixed for the job like the range
  logic [MAX_R-1:0] col_blank_reg;

  always_ff @(posedge clk) begin
    tr_reg         <= tr_reg;
    gr_reg         <= gr_reg;
    range_size_reg <= range_size_reg;
    col_blank_reg  <= col_blank_reg;
  end

  always_comb begin
    assume (tr_reg >= 2'd1 && tr_reg <= 2'(MAX_TR));
    assume (gr_reg <= 2'(MAX_GR));
    assume (range_size_reg >= 4'(2 * (tr_reg + gr_reg) + 1) && range_size_reg <= 4'(MAX_R));
  end

  // Lead column of the row, restarting after the last step
  logic [4:0] col_reg = '0;
  logic       step;
  logic       first;
  logic       last;
  logic       in_map;
  logic       lead_blank;
  logic       lead_valid;
  logic [1:0] lead_word;

  // As in the unit, a blanked cell is not valid but keeps its word for the
  // CUT, and a cell outside the map has the word 0
  assign step       = step_in;
  assign first      = (col_reg == '0);
  assign last       = (col_reg == 5'(range_size_reg) - 5'd1 + 5'(gr_reg) + 5'(tr_reg));
  assign in_map     = (col_reg < 5'(range_size_reg));
  assign lead_blank = in_map && col_blank_reg[col_reg[2:0]];
  assign lead_valid = in_map && !lead_blank;
  assign lead_word  = in_map ? lead_data : '0;

  always_ff @(posedge clk) begin
    if (step) begin
      col_reg <= last ? '0 : col_reg + 5'd1;
    end
  end

  logic [DATA_W-1:0] cut;
  logic [DATA_W-1:0] next;
  logic [SUM_W-1:0] u, v, uc, vc;
  logic [CNT_W-1:0] nu, nv, ncu, ncv;

  anm_winsum_look #(
      .DATA_W(DATA_W),
      .SUM_W (SUM_W),
      .CNT_W (CNT_W),
      .MAX_TR(MAX_TR),
      .MAX_GR(MAX_GR),
      .LEN_W (LEN_W)
  ) dut (
      .clk       (clk),
      .step      (step),
      .first     (first),
      .len_front (tr_reg + gr_reg - 2'd1),
      .len_guard (gr_reg + 2'd1),
      .len_train (tr_reg),
      .tap_lag   (gr_reg - 2'd1),
      .lag_at_cut(gr_reg == 2'd0),
      .lead_data (lead_word),
      .lead_term (lead_valid ? lead_data : '0),
      .lead_valid(lead_valid),
      .lead_keep (lead_keep),
      .cut_reg   (cut),
      .next_reg  (next),
      .u_reg     (u),
      .v_reg     (v),
      .uc_reg    (uc),
      .vc_reg    (vc),
      .nu_reg    (nu),
      .nv_reg    (nv),
      .ncu_reg   (ncu),
      .ncv_reg   (ncv)
  );

  // Our own copy of the row: cell q-i at index i, its map word, the value
  // it adds to the sums and its flags
  logic [DATA_W-1:0] word_reg  [SPAN];
  logic [DATA_W-1:0] value_reg [SPAN];
  logic              valid_reg [SPAN];
  logic              keep_reg  [SPAN];
  logic [  SPAN-1:0] blank_reg;
  logic [DATA_W-1:0] word      [SPAN];
  logic [DATA_W-1:0] value     [SPAN];
  logic              valid     [SPAN];
  logic              keep      [SPAN];
  logic [  SPAN-1:0] blanked;

  always_comb begin
    word[0]    = lead_word;
    value[0]   = lead_valid ? lead_data : '0;
    valid[0]   = lead_valid;
    keep[0]    = lead_valid && lead_keep;
    blanked[0] = lead_blank;
    for (int i = 1; i < SPAN; i++) begin
      word[i]    = first ? '0 : word_reg[i-1];
      blanked[i] = first ? 1'b0 : blank_reg[i-1];
      value[i] = first ? '0 : value_reg[i-1];
      valid[i] = first ? 1'b0 : valid_reg[i-1];
      keep[i]  = first ? 1'b0 : keep_reg[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < SPAN; i++) begin
        word_reg[i]  <= word[i];
        blank_reg[i] <= blanked[i];
        value_reg[i] <= value[i];
        valid_reg[i] <= valid[i];
        keep_reg[i]  <= keep[i];
      end
    end
  end

  // Window sums after this step
  logic [SUM_W-1:0] exp_u, exp_v, exp_uc, exp_vc;
  logic [CNT_W-1:0] exp_nu, exp_nv, exp_ncu, exp_ncv;
  logic [DATA_W-1:0] exp_cut;
  logic exp_cut_blank;

  always_comb begin
    exp_u = '0;
    exp_v = '0;
    exp_uc = '0;
    exp_vc = '0;
    exp_nu = '0;
    exp_nv = '0;
    exp_ncu = '0;
    exp_ncv = '0;
    exp_cut = '0;
    exp_cut_blank = 1'b0;
    for (int i = 0; i < SPAN; i++) begin
      if (i < int'(tr_reg)) begin
        exp_v   = exp_v + SUM_W'(value[i]);
        exp_nv  = exp_nv + CNT_W'(valid[i]);
        exp_vc  = exp_vc + (keep[i] ? SUM_W'(value[i]) : '0);
        exp_ncv = exp_ncv + CNT_W'(keep[i]);
      end
      if (i == int'(tr_reg) + int'(gr_reg)) begin
        exp_cut       = word[i];
        exp_cut_blank = blanked[i];
      end
      if (i > int'(tr_reg) + 2 * int'(gr_reg) && i <= 2 * int'(tr_reg) + 2 * int'(gr_reg)) begin
        exp_u   = exp_u + SUM_W'(value[i]);
        exp_nu  = exp_nu + CNT_W'(valid[i]);
        exp_uc  = exp_uc + (keep[i] ? SUM_W'(value[i]) : '0);
        exp_ncu = exp_ncu + CNT_W'(keep[i]);
      end
    end
  end

  logic checked_reg = 1'b0;
  logic [SUM_W-1:0] want_u_reg, want_v_reg, want_uc_reg, want_vc_reg;
  logic [CNT_W-1:0] want_nu_reg, want_nv_reg, want_ncu_reg, want_ncv_reg;
  logic [DATA_W-1:0] want_cut_reg;
  logic want_cut_blank_reg;

  always_ff @(posedge clk) begin
    checked_reg <= step;
    if (step) begin
      want_u_reg <= exp_u;
      want_v_reg <= exp_v;
      want_uc_reg <= exp_uc;
      want_vc_reg <= exp_vc;
      want_nu_reg <= exp_nu;
      want_nv_reg <= exp_nv;
      want_ncu_reg <= exp_ncu;
      want_ncv_reg <= exp_ncv;
      want_cut_reg <= exp_cut;
      want_cut_blank_reg <= exp_cut_blank;
    end
  end

  always_ff @(posedge clk) begin
    if (checked_reg && REACH == 0) begin
      assert (u == want_u_reg);
      assert (v == want_v_reg);
      assert (uc == want_uc_reg);
      assert (vc == want_vc_reg);
      assert (nu == want_nu_reg);
      assert (nv == want_nv_reg);
      assert (ncu == want_ncu_reg);
      assert (ncv == want_ncv_reg);
      assert (cut == want_cut_reg);
    end
  end

  // Reach goal, run as a bounded check that expects to fail: a step of a
  // widest-window row of 8 cells with the lagging arm full and a censored
  // cell in it, one blanked cell in the leading arm and a blanked CUT that
  // still shows its word
  always_ff @(posedge clk) begin
    if (REACH == 1) begin
      r_row :
      assert (!(checked_reg && tr_reg == 2'(MAX_TR) && gr_reg == 2'(MAX_GR) &&
                        range_size_reg == 4'(MAX_R) && nu == CNT_W'(MAX_TR) &&
                        nv == CNT_W'(MAX_TR - 1) && ncu != nu && u != '0 &&
                        want_cut_blank_reg && cut != '0));
    end
  end

endmodule
