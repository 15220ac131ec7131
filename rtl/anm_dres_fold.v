// Fold constants and the alias check of a stagger job
//
// In the cycle after job_clear we form each look's fold step
// S = D*(rho mod 2^16), which is D*rho mod Q, and then add it once a cycle to
// walk K(h) = h*S mod Q for h = 0 to 2M. K(1) to K(7) and their negatives are
// kept as the hypothesis table in the order m = 0, 1, -1, 2, -2 and so on. The
// alias verdict collects every h whose K lies within 2*tau of 0 in all other looks.

`include "anm_defs.vh"

module anm_dres_fold #(
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER
) (
    input  wire                                                                       clk,
    input  wire                                                                       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the look count, Doppler size and stagger fields are used here
    input  wire [                                                     `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                                                       job_clear,
    output wire                                                                       check_done,
    output wire                                                                       alias_found,
    output wire [`ANM_ST_LOOKS*`ANM_ST_HYPS*($clog2(MAX_DOPPLER)+`ANM_ST_FRAC_W)-1:0] k_table
);

  localparam D_W = $clog2(MAX_DOPPLER);
  localparam FRAC_W = `ANM_ST_FRAC_W;
  localparam POS_W = D_W + FRAC_W;

  // The walk takes D at the full field width, so the alias verdict is exact
  // also in a job that fails its Doppler check
  localparam WALK_W = `ANM_DOPPLER_W + FRAC_W;
  localparam Q_W = WALK_W + 1;
  localparam LOOKS = `ANM_ST_LOOKS;
  localparam MAX_FOLDS = `ANM_ST_MAX_FOLDS;
  localparam HYPS = `ANM_ST_HYPS;
  localparam THR_W = `ANM_TAU_W + 12;
  localparam CHECK_CYCLES = `ANM_ST_CHECK_CYCLES;
  localparam STEP_W = 4;
  localparam [31:0] LAST_INDEX = CHECK_CYCLES - 1;
  localparam [31:0] DONE_INDEX = CHECK_CYCLES - 2;
  localparam [STEP_W-1:0] LAST_STEP = LAST_INDEX[STEP_W-1:0];
  localparam [STEP_W-1:0] DONE_STEP = DONE_INDEX[STEP_W-1:0];

  integer l;
  integer h;

  // Job values
  reg smode_reg;
  reg [`ANM_NLOOK_W-1:0] looks_reg;
  reg [`ANM_FOLDS_W-1:0] folds_reg;
  reg [THR_W-1:0] alias_limit_reg;
  reg [Q_W-1:0] q_reg;
  reg [WALK_W-1:0] fold_step_reg[0:LOOKS-1];

  wire [`ANM_DOPPLER_W-1:0] doppler = job_cfg[`ANM_JOB_DOPPLER];
  wire other_looks = (job_cfg[`ANM_JOB_LOOKS] >= 3'd2);

  always @(posedge clk) begin
    if (!rst_n) begin
      smode_reg <= 1'b0;
    end else if (job_clear) begin
      smode_reg <= job_cfg[`ANM_JOB_ST_MODE] && other_looks;
    end
  end

  // Read only while smode_reg is set, so they need no reset
  always @(posedge clk) begin
    if (job_clear) begin
      looks_reg <= job_cfg[`ANM_JOB_LOOKS];
      folds_reg <= job_cfg[`ANM_JOB_ST_FOLDS];
    end
  end

  // S = D*rho mod Q. Since Q = D*2^16 only the fraction of rho matters, and
  // D times the fraction is already below Q. The product is formed in the
  // cycle after job_clear from registered fields.
  reg [`ANM_DOPPLER_W-1:0] doppler_reg;
  reg [FRAC_W-1:0] rho_fraction_reg[0:LOOKS-1];
  reg [WALK_W-1:0] product[0:LOOKS-1];

  always @(posedge clk) begin
    if (job_clear) begin
      alias_limit_reg <= {job_cfg[`ANM_JOB_ST_TAU], 12'd0};
      q_reg <= {1'b0, doppler, {FRAC_W{1'b0}}};
      doppler_reg <= doppler;
      for (l = 0; l < LOOKS; l = l + 1) begin
        rho_fraction_reg[l] <= job_cfg[`ANM_JOB_ST_RHO(l+1)+:FRAC_W];
      end
    end
  end

  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      product[l] = doppler_reg * rho_fraction_reg[l];
    end
  end

  // Walk of K(h), one addition a cycle
  reg [STEP_W-1:0] step_reg;
  reg done_reg;
  reg alias_reg;
  reg [WALK_W-1:0] walk_reg[0:LOOKS-1];

  wire [`ANM_FOLDS_W:0] two_folds = {folds_reg, 1'b0};
  wire walk_on = (step_reg != LAST_STEP);
  wire in_alias_range = (step_reg != {STEP_W{1'b0}}) && ({1'b0, step_reg} <= {1'b0, two_folds});

  reg [LOOKS-1:0] near_zero;
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      near_zero[l] = (l + 1 >= looks_reg) ||
                     ({1'b0, walk_reg[l]} <= {{(Q_W - THR_W) {1'b0}}, alias_limit_reg}) ||
                     ({1'b0, walk_reg[l]} + {{(Q_W + 1 - THR_W) {1'b0}}, alias_limit_reg} >= {1'b0, q_reg});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      step_reg  <= {STEP_W{1'b0}};
      done_reg  <= 1'b0;
      alias_reg <= 1'b0;
    end else begin
      if (walk_on) begin
        step_reg <= step_reg + 1'b1;
      end
      if (step_reg == DONE_STEP) begin
        done_reg <= 1'b1;
      end
      if (smode_reg && in_alias_range && (&near_zero)) begin
        alias_reg <= 1'b1;
      end
    end
  end

  reg [Q_W-1:0] walk_sum[0:LOOKS-1];
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      walk_sum[l] = {1'b0, walk_reg[l]} + {1'b0, fold_step_reg[l]};
    end
  end

  // K(1) = S is taken straight from the product
  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (job_clear) begin
        walk_reg[l] <= {WALK_W{1'b0}};
      end else if (step_reg == {STEP_W{1'b0}}) begin
        fold_step_reg[l] <= product[l];
        walk_reg[l] <= product[l];
      end else if (walk_on) begin
        walk_reg[l] <= (walk_sum[l] >= q_reg) ? walk_sum[l][WALK_W-1:0] - q_reg[WALK_W-1:0] :
                                                walk_sum[l][WALK_W-1:0];
      end
    end
  end

  // Hypothesis table, K(m) and K(-m) for m = 1 to 7
  reg [ POS_W-1:0] k_plus_reg [0:LOOKS-1] [1:MAX_FOLDS];
  reg [ POS_W-1:0] k_minus_reg[0:LOOKS-1] [1:MAX_FOLDS];

  // Only jobs with D up to MAX_DOPPLER reach the resolve pass, so the
  // table keeps the low bits
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WALK_W-1:0] walk_minus [0:LOOKS-1];
  /* verilator lint_on UNUSEDSIGNAL */
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      walk_minus[l] = (walk_reg[l] == {WALK_W{1'b0}}) ? {WALK_W{1'b0}} :
                                                        q_reg[WALK_W-1:0] - walk_reg[l];
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      for (h = 1; h <= MAX_FOLDS; h = h + 1) begin
        if (step_reg == h[STEP_W-1:0]) begin
          k_plus_reg[l][h]  <= walk_reg[l][POS_W-1:0];
          k_minus_reg[l][h] <= walk_minus[l][POS_W-1:0];
        end
      end
    end
  end

  genvar gl;
  genvar gh;
  generate
    for (gl = 0; gl < LOOKS; gl = gl + 1) begin : g_look
      assign k_table[(gl*HYPS)*POS_W+:POS_W] = {POS_W{1'b0}};
      for (gh = 1; gh <= MAX_FOLDS; gh = gh + 1) begin : g_fold
        assign k_table[(gl*HYPS+2*gh-1)*POS_W+:POS_W] = k_plus_reg[gl][gh];
        assign k_table[(gl*HYPS+2*gh)*POS_W+:POS_W]   = k_minus_reg[gl][gh];
      end
    end
  endgenerate

  assign check_done  = done_reg;
  assign alias_found = alias_reg;

endmodule
