// Window sum checks

`include "anm_defs.vh"

module anm_winsum_chk #(
    parameter int LEAD_W = `ANM_MAX_LOOKS * (`ANM_POWER_W + 2) + 5 + `ANM_DOPPLER_W + `ANM_RANGE_W
) (
    input logic                                     clk,
    input logic                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, size, estimator, censor and fusion fields are checked
    input logic [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                     job_clear,
    input logic                                     sc_valid,
    input logic                                     sc_first,
    input logic                                     sc_last,
    input logic [                   `ANM_COL_W-1:0] sc_lead_col,
    input logic                                     sc_lead_valid,
    input logic [              `ANM_LOOK_BUS_W-1:0] sc_lead_data,
    input logic [               `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input logic                                     sc_col_valid,
    input logic [                   `ANM_SLOTS-1:0] sc_arm_a_mask,
    input logic [                   `ANM_SLOTS-1:0] sc_arm_b_mask,
    input logic [                   `ANM_SLOTS-1:0] sc_prev_mask,
    input logic [                   `ANM_SLOTS-1:0] sc_next_mask,
    input logic [                   `ANM_SLOTS-1:0] cut_slot_reg,
    input logic                                     ws_valid,
    input logic [                 `ANM_RANGE_W-1:0] ws_col,
    input logic [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look,
    input logic [               `ANM_MAX_LOOKS-1:0] ws_blank,
    input logic [               `ANM_MAX_LOOKS-1:0] ws_fp_blank,
    input logic                                     ws_fp_valid,
    input logic [                 `ANM_FUSED_W-1:0] ws_fp_prev,
    input logic [                 `ANM_FUSED_W-1:0] ws_fp_cur,
    input logic [                 `ANM_FUSED_W-1:0] ws_fp_next,
    input logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_prev,
    input logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_cur,
    input logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_next,
    input logic [    `ANM_SLOTS*`ANM_MAX_LOOKS-1:0] p1_col_keep_reg,
    input logic [                       LEAD_W-1:0] p1_lead_reg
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
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid |-> sc_first == (sc_lead_col == '0))
  else $error("winsum: sc_first not on lead column 0");

  a_last_col :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid |-> sc_last == (int'(sc_lead_col) == range_size - 1 + span))
  else $error("winsum: sc_last not on the last lead column");

  a_lead_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid |-> sc_lead_valid == (int'(sc_lead_col) < range_size))
  else $error("winsum: sc_lead_valid does not match the lead column");

  a_col_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid |-> sc_col_valid == (col >= 0 && col < range_size))
  else $error("winsum: sc_col_valid does not match column r+1");

  a_no_step_at_clear :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(sc_valid && job_clear))
  else $error("winsum: scan step during job_clear");

  // Masks
  a_neighbour_onehot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) sc_valid |-> $onehot0(
      sc_prev_mask
  ) && $onehot0(
      sc_next_mask
  ))
  else $error("winsum: neighbour mask names more than one slot");

  a_arm_size :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) sc_valid |-> $countones(
      sc_arm_a_mask
  ) == td && $countones(
      sc_arm_b_mask
  ) == td)
  else $error("winsum: arm mask does not name Td slots");

  a_arm_not_cut :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    sc_valid |-> ((sc_arm_a_mask | sc_arm_b_mask) & cut_slot_reg) == '0)
  else $error("winsum: arm mask names the CUT slot");

  // Fixed latency
  // The fixed latency is the property, so the long $past is intended
  /* verilator lint_off TICKCOUNT */
  a_latency :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      age_reg == 5'(LATENCY) |-> ws_valid == $past(
      sc_valid && int'(sc_lead_col) >= span, LATENCY
  ))
  else $error("winsum: bundle not at the fixed latency");
  /* verilator lint_on TICKCOUNT */

  // Range arms and blank flags recomputed from the lead stream
  // We keep the words and flags of the row so far by column, add up the arms
  // of each CUT when its step comes in, and carry the result to the bundle.
  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int WORD_W = `ANM_POWER_W;
  localparam int LOOK_W = `ANM_WS_LOOK_W;
  localparam int COLUMNS = 1 << `ANM_COL_W;

  typedef struct packed {
    logic [`ANM_RANGE_W-1:0] col;
    logic [LOOKS-1:0] blank;
    logic [LOOKS-1:0] fp_blank;
    logic [LOOKS-1:0][WORD_W-1:0] cut;
    logic [LOOKS-1:0][`ANM_RSUM_W-1:0] u;
    logic [LOOKS-1:0][`ANM_RSUM_W-1:0] v;
    logic [LOOKS-1:0][`ANM_RSUM_W-1:0] uc;
    logic [LOOKS-1:0][`ANM_RSUM_W-1:0] vc;
    logic [LOOKS-1:0][`ANM_RCNT_W-1:0] nu;
    logic [LOOKS-1:0][`ANM_RCNT_W-1:0] nv;
    logic [LOOKS-1:0][`ANM_RCNT_W-1:0] ncu;
    logic [LOOKS-1:0][`ANM_RCNT_W-1:0] ncv;
  } arms_t;

  int gr;
  int tr;
  int looks;
  logic [WORD_W-1:0] censor;
  logic censored;
  logic [WORD_W-1:0] row_word_reg[LOOKS][COLUMNS];
  logic row_blank_reg[LOOKS][COLUMNS];
  logic job_blank_reg[LOOKS][COLUMNS];
  logic job_seen_reg[COLUMNS];
  arms_t arms_pipe_reg[LATENCY];
  arms_t arms_now;
  logic arms_valid_reg[LATENCY];

  assign gr = int'(job_cfg[`ANM_JOB_GR]);
  assign tr = int'(job_cfg[`ANM_JOB_TR]);
  assign looks = int'(job_cfg[`ANM_JOB_LOOKS]);
  assign censor = job_cfg[`ANM_JOB_CENSOR];
  assign censored = (job_cfg[`ANM_JOB_EST] == `ANM_EST_CC);

  // Word and flag of column j of the row with this step's lead applied
  function automatic logic [WORD_W-1:0] row_word(int l, int j);
    if (j == int'(sc_lead_col)) return sc_lead_data[l*WORD_W+:WORD_W];
    return row_word_reg[l][j];
  endfunction

  function automatic logic row_blank(int l, int j);
    if (l >= looks) return 1'b0;
    if (j == int'(sc_lead_col)) return sc_lead_blank[l];
    return row_blank_reg[l][j];
  endfunction

  always_comb begin
    int cut;
    logic [WORD_W-1:0] x;
    arms_now = '0;
    x = '0;
    cut = int'(sc_lead_col) - span;
    arms_now.col = `ANM_RANGE_W'(cut);
    for (int l = 0; l < LOOKS; l++) begin
      if (l < looks && cut >= 0) begin
        arms_now.blank[l] = row_blank(l, cut);
        if (cut + 1 < range_size) arms_now.fp_blank[l] = row_blank(l, cut + 1);
        arms_now.cut[l] = row_word(l, cut);
        for (int j = cut - gr - tr; j <= cut + gr + tr; j++) begin
          if (j >= 0 && j < range_size && (j < cut - gr || j > cut + gr) && !row_blank(l, j)) begin
            x = row_word(l, j);
            if (j < cut) begin
              arms_now.u[l] += `ANM_RSUM_W'(x);
              arms_now.nu[l] += 1'b1;
              if (censored && x <= censor) begin
                arms_now.uc[l] += `ANM_RSUM_W'(x);
                arms_now.ncu[l] += 1'b1;
              end
            end else begin
              arms_now.v[l] += `ANM_RSUM_W'(x);
              arms_now.nv[l] += 1'b1;
              if (censored && x <= censor) begin
                arms_now.vc[l] += `ANM_RSUM_W'(x);
                arms_now.ncv[l] += 1'b1;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sc_valid && sc_lead_valid) begin
      for (int l = 0; l < LOOKS; l++) begin
        row_word_reg[l][sc_lead_col]  <= sc_lead_data[l*WORD_W+:WORD_W];
        row_blank_reg[l][sc_lead_col] <= sc_lead_blank[l];
      end
    end
    for (int i = 0; i < LATENCY; i++) begin
      if (!rst_n || job_clear) begin
        arms_valid_reg[i] <= 1'b0;
      end else begin
        arms_valid_reg[i] <= (i == 0) ? sc_valid && int'(sc_lead_col) >= span : arms_valid_reg[i-1];
      end
      arms_pipe_reg[i] <= (i == 0) ? arms_now : arms_pipe_reg[i-1];
    end
  end

  // Flags are fixed for the job: the first row records them
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (int j = 0; j < COLUMNS; j++) job_seen_reg[j] <= 1'b0;
    end else if (sc_valid && sc_lead_valid) begin
      job_seen_reg[sc_lead_col] <= 1'b1;
      for (int l = 0; l < LOOKS; l++)
      job_blank_reg[l][sc_lead_col] <= row_blank(l, int'(sc_lead_col));
    end
  end

  logic flags_fixed;

  always_comb begin
    flags_fixed = 1'b1;
    if (sc_valid && sc_lead_valid && job_seen_reg[sc_lead_col]) begin
      for (int l = 0; l < LOOKS; l++) begin
        if (row_blank(l, int'(sc_lead_col)) != job_blank_reg[l][sc_lead_col]) flags_fixed = 1'b0;
      end
    end
  end

  a_blank_fixed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) flags_fixed)
  else $error("winsum: blank flags of a column change within the job");

  // Bundle against the recomputed arms
  arms_t want;
  logic  range_ok;

  assign want = arms_pipe_reg[LATENCY-1];

  always_comb begin
    logic [LOOK_W-1:0] bundle;
    range_ok = 1'b1;
    for (int l = 0; l < LOOKS; l++) begin
      bundle = ws_look[l*LOOK_W+:LOOK_W];
      if (bundle[`ANM_WS_CUT] != want.cut[l]) range_ok = 1'b0;
      if (bundle[`ANM_WS_U] != want.u[l] || bundle[`ANM_WS_V] != want.v[l]) range_ok = 1'b0;
      if (bundle[`ANM_WS_UC] != want.uc[l] || bundle[`ANM_WS_VC] != want.vc[l]) range_ok = 1'b0;
      if (bundle[`ANM_WS_NU] != want.nu[l] || bundle[`ANM_WS_NV] != want.nv[l]) range_ok = 1'b0;
      if (bundle[`ANM_WS_NCU] != want.ncu[l] || bundle[`ANM_WS_NCV] != want.ncv[l]) range_ok = 1'b0;
    end
  end

  a_range_recompute :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_valid && arms_valid_reg[LATENCY-1] |-> range_ok && ws_col == want.col)
  else $error("winsum: range arms differ from the unblanked cells of the row");

  a_blank_cut :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_valid && arms_valid_reg[LATENCY-1] |-> ws_blank == want.blank)
  else $error("winsum: ws_blank is not the set of the CUT column");

  a_blank_fused :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_valid && ws_fp_valid && arms_valid_reg[LATENCY-1] |-> ws_fp_blank == want.fp_blank)
  else $error("winsum: ws_fp_blank is not the set of column r+1");

  // Per-look powers against the fused ones, in stagger jobs, which alone
  // read them. The fused power there is look 0's word.
  logic stagger;
  logic job_known_reg;
  logic [`ANM_MAX_LOOKS-1:0] look_set;
  logic [`ANM_MAX_LOOKS-1:0] fuse_set;
  logic [`ANM_LOOK_BUS_W-1:0] beyond_words;

  assign stagger  = job_cfg[`ANM_JOB_ST_MODE];
  assign look_set = `ANM_MAX_LOOKS'((5'd1 << job_cfg[`ANM_JOB_LOOKS]) - 5'd1);

  // The job settings are known from the first job_clear on
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_known_reg <= 1'b0;
    end else if (job_clear) begin
      job_known_reg <= 1'b1;
    end
  end
  assign fuse_set = (stagger ? `ANM_MAX_LOOKS'(1) : look_set) & ~ws_fp_blank;

  always_comb begin
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      beyond_words[l*`ANM_POWER_W+:`ANM_POWER_W] = {`ANM_POWER_W{!look_set[l]}};
    end
  end

  function automatic logic [`ANM_FUSED_W-1:0] look_sum(input logic [`ANM_LOOK_BUS_W-1:0] words,
                                                       input logic [`ANM_MAX_LOOKS-1:0] set);
    look_sum = '0;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      if (set[l]) look_sum += `ANM_FUSED_W'(words[l*`ANM_POWER_W+:`ANM_POWER_W]);
    end
  endfunction

  a_lp_looks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_fp_valid && job_known_reg && stagger |-> ((ws_lp_prev | ws_lp_cur | ws_lp_next) & beyond_words) == '0)
  else $error("winsum: per-look power of a look beyond L");

  a_lp_fused :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_fp_valid && job_known_reg && stagger |-> ws_fp_prev == look_sum(
      ws_lp_prev, fuse_set
  ) && ws_fp_cur == look_sum(
      ws_lp_cur, fuse_set
  ) && ws_fp_next == look_sum(
      ws_lp_next, fuse_set
  ))
  else $error("winsum: fused powers are not the sum of the per-look powers");

  c_stagger_look0_blanked :
  cover property (@(posedge clk) disable iff (!$sampled(rst_n))
    ws_fp_valid && stagger && ws_fp_blank[0] && ws_lp_cur[`ANM_POWER_W-1:0] != '0);

  // Held paths
  // A job that does not read a path must leave its first registers alone.
  // The settings are taken at job_clear here, apart from the unit's own
  // copies, and the two cycles after job_clear may still load words of the
  // old job.
  logic censored_job_reg;
  logic [`ANM_LOOK_BUS_W-1:0] lp_words_reg;
  logic [`ANM_MAX_LOOKS-1:0] lead_keep;
  wire held_active = job_known_reg && age_reg >= 5'd2;

  always_ff @(posedge clk) begin
    if (job_clear) begin
      censored_job_reg <= (job_cfg[`ANM_JOB_EST] == `ANM_EST_CC);
      for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
        lp_words_reg[l*`ANM_POWER_W+:`ANM_POWER_W] <=
            {`ANM_POWER_W{job_cfg[`ANM_JOB_ST_MODE] && l < int'(job_cfg[`ANM_JOB_LOOKS])}};
      end
    end
  end

  always_comb begin
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      lead_keep[l] = p1_lead_reg[LEAD_W-`ANM_MAX_LOOKS*(WORD_W+2)+l*(WORD_W+2)+WORD_W];
    end
  end

  wire [`ANM_SLOTS*`ANM_MAX_LOOKS+`ANM_MAX_LOOKS-1:0] keep_bits = {p1_col_keep_reg, lead_keep};
  wire [3*`ANM_LOOK_BUS_W-1:0] lp_unused = {ws_lp_next, ws_lp_cur, ws_lp_prev} & ~{3{lp_words_reg}};

  a_censor_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      held_active && !censored_job_reg |-> $stable(
      keep_bits
  ))
  else $error("winsum: censor keep bits change in a job without CC");

  a_lp_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) held_active |-> $stable(lp_unused))
  else $error("winsum: per-look row bus of an unused look changes outside its stagger job");

endmodule

// The per-look running sum checker sits with the unit checker
/* verilator lint_off DECLFILENAME */
module anm_winsum_look_chk #(
    parameter int DATA_W = `ANM_POWER_W,
    parameter int SUM_W  = `ANM_RSUM_W,
    parameter int CNT_W  = `ANM_RCNT_W,
    parameter int MAX_TR = `ANM_MAX_TR,
    parameter int MAX_GR = `ANM_MAX_GR,
    parameter int LEN_W  = 6
) (
    input logic              clk,
    input logic              rst_n,
    input logic              step,
    input logic              first,
    input logic [ LEN_W-1:0] len_guard,
    input logic [ LEN_W-1:0] len_train,
    input logic [DATA_W-1:0] lead_data,
    input logic [DATA_W-1:0] lead_term,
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

  // A cell that is not valid (outside the map or blanked) adds nothing, but
  // its word still reaches the CUT
  logic [DATA_W-1:0] word_reg [SPAN];
  logic [DATA_W-1:0] value_reg[SPAN];
  logic              valid_reg[SPAN];
  logic              keep_reg [SPAN];
  logic [DATA_W-1:0] word     [SPAN];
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
    word[0]  = lead_data;
    value[0] = lead_valid ? lead_data : '0;
    valid[0] = lead_valid;
    keep[0]  = lead_valid && lead_keep;
    for (int i = 1; i < SPAN; i++) begin
      word[i]  = first ? '0 : word_reg[i-1];
      value[i] = first ? '0 : value_reg[i-1];
      valid[i] = first ? 1'b0 : valid_reg[i-1];
      keep[i]  = first ? 1'b0 : keep_reg[i-1];
    end
  end

  always_ff @(posedge clk) begin
    if (step) begin
      for (int i = 0; i < SPAN; i++) begin
        word_reg[i]  <= word[i];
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
      if (i == tr + gr) exp_cut = word[i];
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

  a_lead_term :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
    step |-> lead_term == (lead_valid ? lead_data : '0))
  else $error("winsum: lead term is not the valid-masked lead word");

  a_lag_sum :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step |=> v_reg == $past(
      exp_v
  ) && vc_reg == $past(
      exp_vc
  ))
  else $error("winsum: lagging running sum differs from the window sum");

  a_lag_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step |=> nv_reg == $past(
      exp_nv
  ) && ncv_reg == $past(
      exp_ncv
  ))
  else $error("winsum: lagging count differs from the window count");

  a_lead_sum :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step |=> u_reg == $past(
      exp_u
  ) && uc_reg == $past(
      exp_uc
  ))
  else $error("winsum: leading running sum differs from the window sum");

  a_lead_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step |=> nu_reg == $past(
      exp_nu
  ) && ncu_reg == $past(
      exp_ncu
  ))
  else $error("winsum: leading count differs from the window count");

  a_cut :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step |=> cut_reg == $past(exp_cut))
  else $error("winsum: CUT delay differs from the lead stream");

endmodule
/* verilator lint_on DECLFILENAME */

bind anm_winsum anm_winsum_chk u_winsum_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .job_cfg        (job_cfg),
    .job_clear      (job_clear),
    .sc_valid       (sc_valid),
    .sc_first       (sc_first),
    .sc_last        (sc_last),
    .sc_lead_col    (sc_lead_col),
    .sc_lead_valid  (sc_lead_valid),
    .sc_lead_data   (sc_lead_data),
    .sc_lead_blank  (sc_lead_blank),
    .sc_col_valid   (sc_col_valid),
    .sc_arm_a_mask  (sc_arm_a_mask),
    .sc_arm_b_mask  (sc_arm_b_mask),
    .sc_prev_mask   (sc_prev_mask),
    .sc_next_mask   (sc_next_mask),
    .cut_slot_reg   (cut_slot_reg),
    .ws_valid       (ws_valid),
    .ws_col         (ws_col),
    .ws_look        (ws_look),
    .ws_blank       (ws_blank),
    .ws_fp_blank    (ws_fp_blank),
    .ws_fp_valid    (ws_fp_valid),
    .ws_fp_prev     (ws_fp_prev),
    .ws_fp_cur      (ws_fp_cur),
    .ws_fp_next     (ws_fp_next),
    .ws_lp_prev     (ws_lp_prev),
    .ws_lp_cur      (ws_lp_cur),
    .ws_lp_next     (ws_lp_next),
    .p1_col_keep_reg(p1_col_keep_reg),
    .p1_lead_reg    (p1_lead_reg)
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
    .lead_term (lead_term),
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
