// Hypothesis pipeline of the resolve pass
//
// One fold hypothesis enters a cycle, for all three looks at once. Its
// predicted position is compared with the 24 candidates of each look, the
// smallest circular distance is found by a registered tree that keeps the
// first candidate on a tie, and the last stage keeps the best accepted
// hypothesis of the entry.

`include "anm_defs.vh"

module anm_dres_match #(
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER
) (
    input wire clk,
    input wire rst_n,
    input wire flush,

    // Job values
    input wire [                                              $clog2(MAX_DOPPLER):0] doppler,
    input wire [                                                  `ANM_TAU_W+11-1:0] accept_limit,
    input wire [                                                  `ANM_ST_HYP_W-1:0] last_hyp,
    input wire [                                                  `ANM_ST_LOOKS-1:0] look_on,
    input wire [`ANM_ST_LOOKS*`ANM_ST_HYPS*($clog2(MAX_DOPPLER)+`ANM_ST_FRAC_W)-1:0] k_table,

    // Entry start, then its candidates in the next cycle
    input wire                                                          start,
    input wire [`ANM_ST_LOOKS*($clog2(MAX_DOPPLER)+`ANM_ST_FRAC_W)-1:0] start_base,
    input wire [                                     `ANM_ST_LOOKS-1:0] start_part,
    input wire                                                          cand_load,
    input wire [   `ANM_ST_LOOKS*`ANM_ST_CANDS*$clog2(MAX_DOPPLER)-1:0] cand_d,
    input wire [                       `ANM_ST_LOOKS*`ANM_ST_CANDS-1:0] cand_valid,

    // Result of the entry
    output wire                                         fin_valid,
    output wire [                  `ANM_ST_STATE_W-1:0] fin_state,
    output wire [                      `ANM_NACC_W-1:0] fin_nacc,
    output wire [                      `ANM_FOLD_W-1:0] fin_fold,
    output wire [                    `ANM_ST_LOOKS-1:0] fin_matched,
    output wire [`ANM_ST_LOOKS*$clog2(MAX_DOPPLER)-1:0] fin_match_d,
    output wire [        `ANM_ST_LOOKS*`ANM_STEP_W-1:0] fin_match_step,
    output wire [     `ANM_ST_LOOKS*`ANM_ST_SLOT_W-1:0] fin_match_slot
);

  localparam LOOKS = `ANM_ST_LOOKS;
  localparam CANDS = `ANM_ST_CANDS;
  localparam HYPS = `ANM_ST_HYPS;
  localparam D_W = $clog2(MAX_DOPPLER);
  localparam DV_W = D_W + 1;
  localparam FRAC_W = `ANM_ST_FRAC_W;
  localparam POS_W = D_W + FRAC_W;
  localparam Q_W = POS_W + 1;
  localparam LIMIT_W = `ANM_TAU_W + 11;
  localparam SCORE_W = POS_W + $clog2(LOOKS + 1);
  localparam IDX_W = $clog2(CANDS);
  localparam HYP_W = `ANM_ST_HYP_W;
  localparam SLOT_W = `ANM_ST_SLOT_W;
  localparam FOLD_W = `ANM_FOLD_W;

  // Tree node: valid, distance, candidate index, candidate d
  localparam NODE_W = 1 + POS_W + IDX_W + D_W;
  localparam N_D_LSB = 0;
  localparam N_IDX_LSB = D_W;
  localparam N_DIST_LSB = D_W + IDX_W;
  localparam N_VALID = NODE_W - 1;

  // Pipeline stages after the hypothesis is issued
  localparam STAGES = 6;
  localparam ST_MIN = 5;
  localparam ST_SCORE = 6;

  integer l;
  integer c;

  // Later node b replaces earlier node a only when strictly closer
  function [NODE_W-1:0] closer;
    input [NODE_W-1:0] a;
    input [NODE_W-1:0] b;
    begin
      if (b[N_VALID] && (!a[N_VALID] || (b[N_DIST_LSB+:POS_W] < a[N_DIST_LSB+:POS_W]))) begin
        closer = b;
      end else begin
        closer = a;
      end
    end
  endfunction

  wire [Q_W-1:0] q_value = {doppler, {FRAC_W{1'b0}}};

  // Hypothesis issue. A start restarts the count, so the next entry must
  // wait until the previous one has issued all of its hypotheses.
  reg active_reg;
  reg [HYP_W-1:0] hyp_reg;
  reg [POS_W-1:0] base_reg[0:LOOKS-1];
  reg [LOOKS-1:0] part_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      active_reg <= 1'b0;
      hyp_reg    <= {HYP_W{1'b0}};
    end else if (start) begin
      active_reg <= 1'b1;
      hyp_reg    <= {HYP_W{1'b0}};
    end else if (active_reg) begin
      if (hyp_reg == last_hyp) begin
        active_reg <= 1'b0;
      end else begin
        hyp_reg <= hyp_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        base_reg[l] <= start_base[l*POS_W+:POS_W];
      end
      part_reg <= start_part;
    end
  end

  // Hypothesis order 0, 1, -1, 2, -2 and so on
  wire [FOLD_W-1:0] hyp_half = {1'b0, hyp_reg[HYP_W-1:1]};
  wire [FOLD_W-1:0] hyp_fold = hyp_reg[0] ? hyp_half + 1'b1 : -hyp_half;

  // Prediction p = (base + K(m)) mod Q. The table is padded to 16
  // hypotheses so the four-bit index stays inside it.
  reg [POS_W-1:0] k_entry[0:LOOKS-1][0:(1<<HYP_W)-1];
  reg [Q_W-1:0] predict_sum[0:LOOKS-1];
  reg [POS_W-1:0] predict[0:LOOKS-1];
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      for (c = 0; c < (1 << HYP_W); c = c + 1) begin
        k_entry[l][c] = (c < HYPS) ? k_table[(l*HYPS+c)*POS_W+:POS_W] : {POS_W{1'b0}};
      end
      predict_sum[l] = {1'b0, base_reg[l]} + {1'b0, k_entry[l][hyp_reg]};
      predict[l] = (predict_sum[l] >= q_value) ? predict_sum[l][POS_W-1:0] - q_value[POS_W-1:0] :
                                                 predict_sum[l][POS_W-1:0];
    end
  end

  // Control travelling with each hypothesis
  reg [STAGES:1] valid_reg;
  reg [STAGES:1] first_reg;
  reg [STAGES:1] last_reg;
  reg [FOLD_W-1:0] fold_reg[1:STAGES];
  reg [LOOKS-1:0] part_pipe_reg[1:STAGES];

  integer s;
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_reg <= {STAGES{1'b0}};
    end else begin
      valid_reg <= {valid_reg[STAGES-1:1], active_reg};
    end
  end

  always @(posedge clk) begin
    first_reg[1] <= (hyp_reg == {HYP_W{1'b0}});
    last_reg[1] <= (hyp_reg == last_hyp);
    fold_reg[1] <= hyp_fold;
    part_pipe_reg[1] <= part_reg;
    for (s = 2; s <= STAGES; s = s + 1) begin
      first_reg[s] <= first_reg[s-1];
      last_reg[s] <= last_reg[s-1];
      fold_reg[s] <= fold_reg[s-1];
      part_pipe_reg[s] <= part_pipe_reg[s-1];
    end
  end

  reg [POS_W-1:0] predict_reg[0:LOOKS-1];
  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (look_on[l]) begin
        predict_reg[l] <= predict[l];
      end
    end
  end

  // Candidates of the entry, held while its hypotheses pass the distance stage
  reg [D_W-1:0] cand_d_reg[0:LOOKS*CANDS-1];
  reg [LOOKS*CANDS-1:0] cand_valid_reg;
  always @(posedge clk) begin
    if (cand_load) begin
      for (c = 0; c < LOOKS * CANDS; c = c + 1) begin
        cand_d_reg[c] <= cand_d[c*D_W+:D_W];
      end
      cand_valid_reg <= cand_valid;
    end
  end

  // Circular distance to each candidate. The candidate sits on a whole bin,
  // so only the bin parts are subtracted and the fraction is shared.
  reg [NODE_W-1:0] leaf[0:LOOKS*CANDS-1];
  reg [D_W-1:0] pred_bin;
  reg [FRAC_W-1:0] pred_frac;
  reg [FRAC_W-1:0] back_frac;
  reg frac_carry;
  reg frac_forward;
  reg [DV_W-1:0] fwd_bin;
  reg [DV_W-1:0] back_bin;
  reg [DV_W:0] bin_diff;
  reg take_forward;
  reg [IDX_W-1:0] cand_index;
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      pred_bin = predict_reg[l][FRAC_W+:D_W];
      pred_frac = predict_reg[l][FRAC_W-1:0];
      back_frac = -pred_frac;
      frac_carry = (pred_frac != {FRAC_W{1'b0}});
      frac_forward = (pred_frac <= back_frac);
      for (c = 0; c < CANDS; c = c + 1) begin
        bin_diff = {2'b00, pred_bin} - {2'b00, cand_d_reg[l*CANDS+c]};
        fwd_bin = bin_diff[DV_W] ? bin_diff[DV_W-1:0] + doppler : bin_diff[DV_W-1:0];
        back_bin = doppler - fwd_bin - {{(DV_W - 1) {1'b0}}, frac_carry};
        take_forward = (fwd_bin < back_bin) || ((fwd_bin == back_bin) && frac_forward);
        cand_index = c[IDX_W-1:0];
        leaf[l*CANDS+c] = {
          cand_valid_reg[l*CANDS+c],
          take_forward ? {fwd_bin[D_W-1:0], pred_frac} : {back_bin[D_W-1:0], back_frac},
          cand_index,
          cand_d_reg[l*CANDS+c]
        };
      end
    end
  end

  reg [NODE_W-1:0] leaf_reg[0:LOOKS*CANDS-1];
  always @(posedge clk) begin
    for (c = 0; c < LOOKS * CANDS; c = c + 1) begin
      leaf_reg[c] <= leaf[c];
    end
  end

  // Minimum tree, 24 to 6, then 6 to 2, then 2 to 1
  reg [NODE_W-1:0] level12[0:LOOKS*12-1];
  reg [NODE_W-1:0] level6 [ 0:LOOKS*6-1];
  always @(*) begin
    for (c = 0; c < LOOKS * 12; c = c + 1) begin
      level12[c] = closer(leaf_reg[2*c], leaf_reg[2*c+1]);
    end
    for (c = 0; c < LOOKS * 6; c = c + 1) begin
      level6[c] = closer(level12[2*c], level12[2*c+1]);
    end
  end

  reg [NODE_W-1:0] level6_reg[0:LOOKS*6-1];
  always @(posedge clk) begin
    for (c = 0; c < LOOKS * 6; c = c + 1) begin
      level6_reg[c] <= level6[c];
    end
  end

  reg [NODE_W-1:0] level3[0:LOOKS*3-1];
  reg [NODE_W-1:0] level2[0:LOOKS*2-1];
  always @(*) begin
    for (c = 0; c < LOOKS * 3; c = c + 1) begin
      level3[c] = closer(level6_reg[2*c], level6_reg[2*c+1]);
    end
    for (l = 0; l < LOOKS; l = l + 1) begin
      level2[2*l]   = closer(level3[3*l], level3[3*l+1]);
      level2[2*l+1] = level3[3*l+2];
    end
  end

  reg [NODE_W-1:0] level2_reg[0:LOOKS*2-1];
  always @(posedge clk) begin
    for (c = 0; c < LOOKS * 2; c = c + 1) begin
      level2_reg[c] <= level2[c];
    end
  end

  reg [NODE_W-1:0] nearest_reg[0:LOOKS-1];
  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      nearest_reg[l] <= closer(level2_reg[2*l], level2_reg[2*l+1]);
    end
  end

  // Acceptance and score
  reg [  LOOKS-1:0] look_accepts;
  reg [SCORE_W-1:0] score;
  always @(*) begin
    score = {SCORE_W{1'b0}};
    for (l = 0; l < LOOKS; l = l + 1) begin
      look_accepts[l] = !part_pipe_reg[ST_MIN][l] ||
                        (nearest_reg[l][N_VALID] &&
                         (nearest_reg[l][N_DIST_LSB+:POS_W] <=
                          {{(POS_W - LIMIT_W) {1'b0}}, accept_limit}));
      if (part_pipe_reg[ST_MIN][l]) begin
        score = score + {{(SCORE_W - POS_W) {1'b0}}, nearest_reg[l][N_DIST_LSB+:POS_W]};
      end
    end
  end

  reg accept_reg;
  reg [SCORE_W-1:0] score_reg;
  reg [IDX_W+D_W-1:0] pick_reg[0:LOOKS-1];
  always @(posedge clk) begin
    accept_reg <= &look_accepts;
    score_reg  <= score;
    for (l = 0; l < LOOKS; l = l + 1) begin
      pick_reg[l] <= nearest_reg[l][N_D_LSB+:IDX_W+D_W];
    end
  end

  // Best accepted hypothesis of the entry, strictly smaller score replaces
  reg best_valid_reg;
  reg [SCORE_W-1:0] best_score_reg;
  reg [FOLD_W-1:0] best_fold_reg;
  reg [IDX_W+D_W-1:0] best_pick_reg[0:LOOKS-1];
  reg [`ANM_NACC_W-1:0] nacc_reg;

  wire choose_valid = valid_reg[ST_SCORE];
  wire choose_first = first_reg[ST_SCORE];
  wire choose_last = last_reg[ST_SCORE];
  wire [LOOKS-1:0] choose_part = part_pipe_reg[ST_SCORE];
  wire prior_valid = !choose_first && best_valid_reg;
  wire better = accept_reg && (!prior_valid || (score_reg < best_score_reg));
  wire [`ANM_NACC_W-1:0] nacc_next = (choose_first ? {`ANM_NACC_W{1'b0}} : nacc_reg) +
                                     {{(`ANM_NACC_W - 1) {1'b0}}, accept_reg};
  wire [FOLD_W-1:0] fold_next = better ? fold_reg[ST_SCORE] : best_fold_reg;

  reg [IDX_W+D_W-1:0] pick_next[0:LOOKS-1];
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      pick_next[l] = better ? pick_reg[l] : best_pick_reg[l];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      best_valid_reg <= 1'b0;
      nacc_reg       <= {`ANM_NACC_W{1'b0}};
    end else if (choose_valid) begin
      best_valid_reg <= prior_valid || better;
      nacc_reg       <= nacc_next;
    end
  end

  always @(posedge clk) begin
    if (choose_valid && better) begin
      best_score_reg <= score_reg;
      best_fold_reg  <= fold_reg[ST_SCORE];
      for (l = 0; l < LOOKS; l = l + 1) begin
        best_pick_reg[l] <= pick_reg[l];
      end
    end
  end

  // Entry result
  wire any_part = |choose_part;
  wire found = any_part && (nacc_next != {`ANM_NACC_W{1'b0}});
  wire [`ANM_ST_STATE_W-1:0] state_next =
      !found ? `ANM_ST_UNRESOLVED :
      (nacc_next == {{(`ANM_NACC_W - 1) {1'b0}}, 1'b1}) ? `ANM_ST_RESOLVED : `ANM_ST_AMBIGUOUS;

  reg fin_valid_reg;
  reg [`ANM_ST_STATE_W-1:0] fin_state_reg;
  reg [`ANM_NACC_W-1:0] fin_nacc_reg;
  reg [FOLD_W-1:0] fin_fold_reg;
  reg [LOOKS-1:0] fin_matched_reg;
  reg [D_W-1:0] fin_d_reg[0:LOOKS-1];
  reg [`ANM_STEP_W-1:0] fin_step_reg[0:LOOKS-1];
  reg [SLOT_W-1:0] fin_slot_reg[0:LOOKS-1];

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fin_valid_reg <= 1'b0;
    end else begin
      fin_valid_reg <= choose_valid && choose_last;
    end
  end

  // The candidate index counts 0 to 7 at r-1, 8 to 15 at r and 16 to 23 at r+1
  always @(posedge clk) begin
    if (choose_valid && choose_last) begin
      fin_state_reg <= state_next;
      fin_nacc_reg  <= any_part ? nacc_next : {`ANM_NACC_W{1'b0}};
      fin_fold_reg  <= found ? fold_next : {FOLD_W{1'b0}};
      for (l = 0; l < LOOKS; l = l + 1) begin
        fin_matched_reg[l] <= found && choose_part[l];
        if (found && choose_part[l]) begin
          fin_d_reg[l]    <= pick_next[l][N_D_LSB+:D_W];
          fin_step_reg[l] <= pick_next[l][N_IDX_LSB+SLOT_W+:`ANM_STEP_W] - 1'b1;
          fin_slot_reg[l] <= pick_next[l][N_IDX_LSB+:SLOT_W];
        end else begin
          fin_d_reg[l]    <= {D_W{1'b0}};
          fin_step_reg[l] <= {`ANM_STEP_W{1'b0}};
          fin_slot_reg[l] <= {SLOT_W{1'b0}};
        end
      end
    end
  end

  genvar gl;
  generate
    for (gl = 0; gl < LOOKS; gl = gl + 1) begin : g_out
      assign fin_match_d[gl*D_W+:D_W] = fin_d_reg[gl];
      assign fin_match_step[gl*`ANM_STEP_W+:`ANM_STEP_W] = fin_step_reg[gl];
      assign fin_match_slot[gl*SLOT_W+:SLOT_W] = fin_slot_reg[gl];
    end
  endgenerate

  assign fin_valid   = fin_valid_reg;
  assign fin_state   = fin_state_reg;
  assign fin_nacc    = fin_nacc_reg;
  assign fin_fold    = fin_fold_reg;
  assign fin_matched = fin_matched_reg;

endmodule
