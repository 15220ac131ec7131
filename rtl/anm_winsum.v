// Window sums
//
// For every CUT we form the range arm sums U and V, the Doppler arm sums A and
// B, their censored copies and counts, and the fused power of rows c-1, c and
// c+1 at column r+1. The range sums run in one small engine per look on the
// lead stream, and the Doppler sums come from pipelined adder trees over the
// slots. Both meet at a fixed latency from the scan step that carries lead
// column r+Gr+Tr.

`include "anm_defs.vh"

module anm_winsum (
    input  wire                                     clk,
    input  wire                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the window, looks, estimator, censor and stagger mode fields are used here
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                     job_clear,
    input  wire                                     sc_valid,
    input  wire                                     sc_first,
    input  wire                                     sc_last,
    input  wire                                     sc_frame_last,
    input  wire [               `ANM_DOPPLER_W-1:0] sc_row,
    input  wire [                   `ANM_COL_W-1:0] sc_lead_col,
    input  wire                                     sc_lead_valid,
    input  wire [              `ANM_LOOK_BUS_W-1:0] sc_lead_data,
    input  wire [               `ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input  wire                                     sc_col_valid,
    input  wire [              `ANM_SCAN_BUS_W-1:0] sc_col_data,
    input  wire [                   `ANM_SLOTS-1:0] sc_arm_a_mask,
    input  wire [                   `ANM_SLOTS-1:0] sc_arm_b_mask,
    input  wire [                   `ANM_SLOTS-1:0] sc_prev_mask,
    input  wire [                   `ANM_SLOTS-1:0] sc_next_mask,
    output reg                                      ws_valid,
    output reg  [               `ANM_DOPPLER_W-1:0] ws_row,
    output reg  [                 `ANM_RANGE_W-1:0] ws_col,
    output reg                                      ws_row_last,
    output reg                                      ws_frame_last,
    output reg  [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look,
    output reg  [               `ANM_MAX_LOOKS-1:0] ws_blank,
    output reg  [                 `ANM_FUSED_W-1:0] ws_fp_prev,
    output reg  [                 `ANM_FUSED_W-1:0] ws_fp_cur,
    output reg  [                 `ANM_FUSED_W-1:0] ws_fp_next,
    output reg  [               `ANM_MAX_LOOKS-1:0] ws_fp_blank,
    output reg                                      ws_fp_valid,
    output reg  [              `ANM_LOOK_BUS_W-1:0] ws_lp_prev,
    output reg  [              `ANM_LOOK_BUS_W-1:0] ws_lp_cur,
    output reg  [              `ANM_LOOK_BUS_W-1:0] ws_lp_next
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam SLOTS = `ANM_SLOTS;
  localparam WORD_W = `ANM_POWER_W;
  localparam SLOT_W = `ANM_LOOK_BUS_W;
  localparam LEN_W = 6;
  localparam FRONT_DEPTH = `ANM_MAX_TR + `ANM_MAX_GR - 1;
  localparam SPAN_W = 7;

  // Stage plan: inputs registered in stage 1, column sums of column r+1 in
  // stage 4, column r in stage 5, the range engines step on stage
  // ENGINE_STAGE, and the bundle leaves in stage LATENCY.
  localparam LATENCY = `ANM_CELL_LATENCY;
  localparam ENGINE_STAGE = LATENCY - 2;
  localparam LEAD_DELAY = ENGINE_STAGE - 1;
  localparam COL_STAGE = 5;
  localparam COL_DELAY = LATENCY - 1 - COL_STAGE;

  // Lead bundle fields
  localparam LEAD_LOOK_W = WORD_W + 2;
  localparam LEAD_CTL_W = 5 + `ANM_DOPPLER_W + `ANM_RANGE_W;
  localparam LEAD_W = LOOKS * LEAD_LOOK_W + LEAD_CTL_W;

  // Column bundle fields per look
  localparam ARM_SUM_W = `ANM_DSUM_W;
  localparam ARM_CNT_W = `ANM_DCNT_W;
  localparam ARM_W = 4 * ARM_SUM_W + 2 * ARM_CNT_W;
  localparam FP_W = `ANM_FUSED_W;
  localparam NEIGH_W = 2 * FP_W + 2 + 2 * LOOKS;

  // Raw neighbour words wait in a small RAM from stage 2 to the output
  // stage, read one cycle ahead of use
  localparam RAW_W = 2 * LOOKS * WORD_W;
  localparam RAW_DEPTH = 16;
  localparam RAW_ADDR_W = 4;
  localparam RAW_AGE = COL_STAGE + COL_DELAY - 3;
  localparam RAW_READ_LEAD = RAW_DEPTH - RAW_AGE;

  integer                    look;
  integer                    slot;

  // Job settings
  reg     [       LOOKS-1:0] look_en_reg;
  reg     [       LOOKS-1:0] fuse_en_reg;
  reg     [      WORD_W-1:0] censor_reg;
  reg                        censor_used_reg;
  reg                        stagger_reg;
  reg     [       LEN_W-1:0] len_front_reg;
  reg     [       LEN_W-1:0] len_guard_reg;
  reg     [       LEN_W-1:0] len_train_reg;
  reg     [       LEN_W-1:0] tap_lag_reg;
  reg                        lag_at_cut_reg;
  reg     [      SPAN_W-1:0] span_reg;
  reg     [       SLOTS-1:0] cut_slot_reg;

  wire    [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];
  wire    [             5:0] job_tr = job_cfg[`ANM_JOB_TR];
  wire    [             2:0] job_gr = job_cfg[`ANM_JOB_GR];
  wire    [             3:0] job_td = job_cfg[`ANM_JOB_TD];
  wire    [             1:0] job_gd = job_cfg[`ANM_JOB_GD];
  wire    [             3:0] job_half_rows = job_td + {2'd0, job_gd};
  wire    [             3:0] job_w = (job_half_rows == 4'd0) ? 4'd1 : job_half_rows;

  // Only CC reads the censored sums. Other jobs compare all-ones cells with a
  // zero threshold, so every keep bit is a constant zero.
  wire                       job_censored = (job_cfg[`ANM_JOB_EST] == `ANM_EST_CC);

  always @(posedge clk) begin
    if (!rst_n) begin
      look_en_reg     <= {LOOKS{1'b0}};
      fuse_en_reg     <= {LOOKS{1'b0}};
      censor_reg      <= {WORD_W{1'b0}};
      censor_used_reg <= 1'b0;
      stagger_reg     <= 1'b0;
      len_front_reg   <= {LEN_W{1'b0}};
      len_guard_reg   <= {LEN_W{1'b0}};
      len_train_reg   <= {LEN_W{1'b0}};
      tap_lag_reg     <= {LEN_W{1'b0}};
      lag_at_cut_reg  <= 1'b0;
      span_reg        <= {SPAN_W{1'b0}};
    end else if (job_clear) begin
      for (look = 0; look < LOOKS; look = look + 1) begin
        look_en_reg[look] <= ({29'd0, job_looks} > look);
        fuse_en_reg[look] <= ({29'd0, job_looks} > look) && (look == 0 || !job_cfg[`ANM_JOB_ST_MODE]);
      end
      censor_reg      <= job_censored ? job_cfg[`ANM_JOB_CENSOR] : {WORD_W{1'b0}};
      censor_used_reg <= job_censored;
      stagger_reg     <= job_cfg[`ANM_JOB_ST_MODE];
      len_front_reg   <= job_tr + {3'd0, job_gr} - 6'd1;
      len_guard_reg   <= {3'd0, job_gr} + 6'd1;
      len_train_reg   <= job_tr;
      tap_lag_reg     <= {3'd0, job_gr} - 6'd1;
      lag_at_cut_reg  <= (job_gr == 3'd0);
      span_reg        <= {1'b0, job_tr} + {4'd0, job_gr};
    end
  end

  // The CUT row sits W slots after the first window slot, and the scan moves
  // one slot a row. Its own column entry is not driven, so a neighbour mask
  // naming it (D of 1) takes the CUT row power from the lead stream instead.
  always @(posedge clk) begin
    if (!rst_n) begin
      cut_slot_reg <= {SLOTS{1'b0}};
    end else if (job_clear) begin
      cut_slot_reg <= {{(SLOTS - 1) {1'b0}}, 1'b1} << job_w;
    end else if (sc_valid && sc_last) begin
      cut_slot_reg <= {cut_slot_reg[SLOTS-2:0], cut_slot_reg[SLOTS-1]};
    end
  end

  // Stage 1 inputs
  reg                          p1_valid_reg;
  reg  [           LEAD_W-1:0] p1_lead_reg;
  reg  [  `ANM_SCAN_BUS_W-1:0] p1_col_data_reg;
  reg  [      SLOTS*LOOKS-1:0] p1_col_keep_reg;
  reg  [            SLOTS-1:0] p1_arm_a_reg;
  reg  [            SLOTS-1:0] p1_arm_b_reg;
  reg  [            SLOTS-1:0] p1_prev_mask_reg;
  reg  [            SLOTS-1:0] p1_next_mask_reg;
  reg                          p1_prev_is_cut_reg;
  reg                          p1_next_is_cut_reg;
  reg  [            LOOKS-1:0] p1_blank_reg;

  wire                         cut_in_range = (sc_lead_col >= {4'd0, span_reg});
  /* verilator lint_off UNUSEDSIGNAL */
  // The CUT index is below the range size, so the top bit is always zero
  wire [       `ANM_COL_W-1:0] cut_col = sc_lead_col - {4'd0, span_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  reg  [LOOKS*LEAD_LOOK_W-1:0] lead_looks;
  reg  [      SLOTS*LOOKS-1:0] col_keep;

  reg  [            LOOKS-1:0] lead_blank;
  wire [           WORD_W-1:0] censor_block = {WORD_W{!censor_used_reg}};

  // Every look carries its own lead valid, low for a look outside the job or
  // blanked in this column, because one shared bit would fan out to all four
  // range engines. The word itself is kept for the CUT.
  always @* begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      lead_blank[look] = sc_lead_valid && look_en_reg[look] && sc_lead_blank[look];
      lead_looks[look*LEAD_LOOK_W+:LEAD_LOOK_W] = {
        sc_lead_valid && look_en_reg[look] && !sc_lead_blank[look],
        (sc_lead_data[look*WORD_W+:WORD_W] | censor_block) <= censor_reg,
        (sc_lead_valid && look_en_reg[look]) ? sc_lead_data[look*WORD_W+:WORD_W] : {WORD_W{1'b0}}
      };
    end
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      for (look = 0; look < LOOKS; look = look + 1) begin
        col_keep[slot*LOOKS+look] =
            (sc_col_data[slot*SLOT_W+look*WORD_W+:WORD_W] | censor_block) <= censor_reg;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      p1_valid_reg <= 1'b0;
    end else begin
      p1_valid_reg <= sc_valid;
    end
  end

  always @(posedge clk) begin
    p1_lead_reg <= {
      lead_looks,
      sc_first,
      sc_last,
      sc_frame_last,
      sc_col_valid,
      cut_in_range,
      sc_row,
      cut_col[`ANM_RANGE_W-1:0]
    };
    p1_col_data_reg <= sc_col_data;
    p1_col_keep_reg <= col_keep;
    p1_arm_a_reg <= sc_arm_a_mask;
    p1_arm_b_reg <= sc_arm_b_mask;
    p1_prev_mask_reg <= sc_prev_mask & ~cut_slot_reg;
    p1_next_mask_reg <= sc_next_mask & ~cut_slot_reg;
    p1_prev_is_cut_reg <= |(sc_prev_mask & cut_slot_reg);
    p1_next_is_cut_reg <= |(sc_next_mask & cut_slot_reg);
    p1_blank_reg <= lead_blank;
  end

  // Blanked looks of column r+1 and of the CUT column. The flags run through
  // their own copy of the engines' front delay in stage 1, because the column
  // path fuses column r+1 in stage 3, long before the engines hold that cell.
  wire             p1_first = p1_lead_reg[LEAD_CTL_W-1];
  wire [LOOKS-1:0] blank_front;
  reg  [LOOKS-1:0] blank_cut_reg;
  reg  [LOOKS-1:0] p2_blank_next_reg;
  reg  [LOOKS-1:0] p2_blank_cut_reg;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the segment output is read
  wire [LOOKS-1:0] blank_front_next;
  wire [LOOKS-1:0] blank_front_tap;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_winsum_delay #(
      .WIDTH      (LOOKS),
      .DEPTH      (FRONT_DEPTH),
      .LEN_W      (LEN_W),
      .ZERO_LENGTH(1)
  ) u_blank_front (
      .clk     (clk),
      .step    (p1_valid_reg),
      .clear   (p1_first),
      .len     (len_front_reg),
      .tap_age ({LEN_W{1'b0}}),
      .in_data (p1_blank_reg),
      .out_data(blank_front),
      .out_next(blank_front_next),
      .tap_next(blank_front_tap)
  );

  always @(posedge clk) begin
    if (p1_valid_reg) begin
      blank_cut_reg <= blank_front;
    end
  end

  always @(posedge clk) begin
    p2_blank_next_reg <= blank_front;
    p2_blank_cut_reg  <= p1_first ? {LOOKS{1'b0}} : blank_cut_reg;
  end

  // Column path valid
  reg [COL_STAGE-1:2] col_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      col_valid_reg <= {(COL_STAGE - 2) {1'b0}};
    end else begin
      col_valid_reg <= {col_valid_reg[COL_STAGE-2:2], p1_valid_reg};
    end
  end

  // Neighbour rows of column r+1
  reg [LOOKS*WORD_W-1:0] p2_prev_reg;
  reg [LOOKS*WORD_W-1:0] p2_next_reg;
  reg [LOOKS*WORD_W-1:0] prev_pick;
  reg [LOOKS*WORD_W-1:0] next_pick;
  reg [        FP_W-1:0] p3_prev_reg;
  reg [        FP_W-1:0] p3_next_reg;
  reg [        FP_W-1:0] p4_prev_reg;
  reg [        FP_W-1:0] p4_next_reg;
  reg [             1:0] neigh_cut_reg  [2:4];
  reg [     2*LOOKS-1:0] neigh_blank_reg[3:4];

  always @* begin
    prev_pick = {LOOKS * WORD_W{1'b0}};
    next_pick = {LOOKS * WORD_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      prev_pick = prev_pick | ({LOOKS * WORD_W{p1_prev_mask_reg[slot]}} & p1_col_data_reg[slot*SLOT_W+:SLOT_W]);
      next_pick = next_pick | ({LOOKS * WORD_W{p1_next_mask_reg[slot]}} & p1_col_data_reg[slot*SLOT_W+:SLOT_W]);
    end
  end

  // Fused power over the enabled looks, which in stagger mode is look 0 alone
  function [FP_W-1:0] fuse;
    input [LOOKS*WORD_W-1:0] words;
    input [LOOKS-1:0] enable;
    reg [FP_W-1:0] pair0;
    reg [FP_W-1:0] pair1;
    begin
      pair0 = (enable[0] ? {2'd0, words[0+:WORD_W]} : {FP_W{1'b0}})
            + (enable[1] ? {2'd0, words[WORD_W+:WORD_W]} : {FP_W{1'b0}});
      pair1 = (enable[2] ? {2'd0, words[2*WORD_W+:WORD_W]} : {FP_W{1'b0}})
            + (enable[3] ? {2'd0, words[3*WORD_W+:WORD_W]} : {FP_W{1'b0}});
      fuse = pair0 + pair1;
    end
  endfunction

  always @(posedge clk) begin
    p2_prev_reg        <= prev_pick;
    p2_next_reg        <= next_pick;
    neigh_cut_reg[2]   <= {p1_prev_is_cut_reg, p1_next_is_cut_reg};
    p3_prev_reg        <= fuse(p2_prev_reg, fuse_en_reg & ~p2_blank_next_reg);
    p3_next_reg        <= fuse(p2_next_reg, fuse_en_reg & ~p2_blank_next_reg);
    neigh_cut_reg[3]   <= neigh_cut_reg[2];
    neigh_blank_reg[3] <= {p2_blank_cut_reg, p2_blank_next_reg};
    neigh_blank_reg[4] <= neigh_blank_reg[3];
    p4_prev_reg        <= p3_prev_reg;
    p4_next_reg        <= p3_next_reg;
    neigh_cut_reg[4]   <= neigh_cut_reg[3];
  end

  // Raw neighbour words of the looks in the job. Only stagger jobs read the
  // per-look row buses, so other jobs hold them at zero and write zeros to
  // the delay.
  wire                    lp_load = stagger_reg;
  reg  [LOOKS*WORD_W-1:0] look_word_mask;
  reg  [  RAW_ADDR_W-1:0] raw_wr_addr_reg;
  wire [       RAW_W-1:0] raw_delayed;

  always @* begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      look_word_mask[look*WORD_W+:WORD_W] = {WORD_W{look_en_reg[look] && lp_load}};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_wr_addr_reg <= {RAW_ADDR_W{1'b0}};
    end else begin
      raw_wr_addr_reg <= raw_wr_addr_reg + 1'b1;
    end
  end

  anm_ram_1r1w #(
      .WIDTH (RAW_W),
      .DEPTH (RAW_DEPTH),
      .ADDR_W(RAW_ADDR_W)
  ) u_raw_delay (
      .clk    (clk),
      .wr_en  (1'b1),
      .wr_addr(raw_wr_addr_reg),
      .wr_data({p2_next_reg & look_word_mask, p2_prev_reg & look_word_mask}),
      .rd_en  (1'b1),
      .rd_addr(raw_wr_addr_reg + RAW_READ_LEAD[RAW_ADDR_W-1:0]),
      .rd_data(raw_delayed)
  );

  // Doppler arms, one tree per look. Each step leaves the sums of column
  // r+1, so the CUT of the next step takes them from a held copy.
  wire [ARM_W-1:0] arm_sums    [0:LOOKS-1];
  reg  [ARM_W-1:0] arm_held_reg[0:LOOKS-1];
  reg  [ARM_W-1:0] p5_arm_reg  [0:LOOKS-1];

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_arm
      wire [SLOTS*WORD_W-1:0] look_col;
      wire [       SLOTS-1:0] look_keep;
      wire [   ARM_SUM_W-1:0] a_sum;
      wire [   ARM_SUM_W-1:0] b_sum;
      wire [   ARM_SUM_W-1:0] ac_sum;
      wire [   ARM_SUM_W-1:0] bc_sum;
      wire [   ARM_CNT_W-1:0] nca;
      wire [   ARM_CNT_W-1:0] ncb;
      genvar s;

      for (s = 0; s < SLOTS; s = s + 1) begin : g_slot
        assign look_col[s*WORD_W+:WORD_W] = p1_col_data_reg[s*SLOT_W+g*WORD_W+:WORD_W];
        assign look_keep[s] = p1_col_keep_reg[s*LOOKS+g];
      end

      anm_winsum_arm u_arm (
          .clk       (clk),
          .col_data  (look_col),
          .col_keep  (look_keep),
          .arm_a_mask(p1_arm_a_reg),
          .arm_b_mask(p1_arm_b_reg),
          .a_sum     (a_sum),
          .b_sum     (b_sum),
          .ac_sum    (ac_sum),
          .bc_sum    (bc_sum),
          .nca_reg   (nca),
          .ncb_reg   (ncb)
      );

      assign arm_sums[g] = {ncb, nca, bc_sum, ac_sum, b_sum, a_sum};

      always @(posedge clk) begin
        if (col_valid_reg[4]) begin
          arm_held_reg[g] <= arm_sums[g];
        end
        p5_arm_reg[g] <= arm_held_reg[g];
      end
    end
  endgenerate

  reg [NEIGH_W-1:0] p5_neigh_reg;

  always @(posedge clk) begin
    p5_neigh_reg <= {neigh_blank_reg[4], neigh_cut_reg[4], p4_next_reg, p4_prev_reg};
  end

  // Column results wait for the range engines
  reg [ARM_W-1:0] arm_pipe_reg[0:LOOKS-1][0:COL_DELAY-1];
  reg [NEIGH_W-1:0] neigh_pipe_reg[0:COL_DELAY-1];
  integer stage;

  always @(posedge clk) begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      arm_pipe_reg[look][0] <= p5_arm_reg[look];
      for (stage = 1; stage < COL_DELAY; stage = stage + 1) begin
        arm_pipe_reg[look][stage] <= arm_pipe_reg[look][stage-1];
      end
    end
    neigh_pipe_reg[0] <= p5_neigh_reg;
    for (stage = 1; stage < COL_DELAY; stage = stage + 1) begin
      neigh_pipe_reg[stage] <= neigh_pipe_reg[stage-1];
    end
  end

  // Lead stream waits for the column trees
  reg [LEAD_W-1:0] lead_pipe_reg[0:LEAD_DELAY-1];
  reg [LEAD_DELAY-1:0] lead_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      lead_valid_reg <= {LEAD_DELAY{1'b0}};
    end else begin
      lead_valid_reg <= {lead_valid_reg[LEAD_DELAY-2:0], p1_valid_reg};
    end
  end

  always @(posedge clk) begin
    lead_pipe_reg[0] <= p1_lead_reg;
    for (stage = 1; stage < LEAD_DELAY; stage = stage + 1) begin
      lead_pipe_reg[stage] <= lead_pipe_reg[stage-1];
    end
  end

  // Lead words masked for the running sums, registered apart from the lead
  // stream so the sums take them straight from a flop
  reg [LOOKS*WORD_W-1:0] engine_term_reg;

  always @(posedge clk) begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      engine_term_reg[look*WORD_W+:WORD_W] <=
          lead_pipe_reg[LEAD_DELAY-2][LEAD_CTL_W+look*LEAD_LOOK_W+WORD_W+1] ?
          lead_pipe_reg[LEAD_DELAY-2][LEAD_CTL_W+look*LEAD_LOOK_W+:WORD_W] : {WORD_W{1'b0}};
    end
  end

  // Engine stage fields
  wire [LEAD_W-1:0] engine_lead = lead_pipe_reg[LEAD_DELAY-1];
  wire engine_step = lead_valid_reg[LEAD_DELAY-1];
  wire engine_first = engine_lead[LEAD_CTL_W-1];
  wire engine_row_last = engine_lead[LEAD_CTL_W-2];
  wire engine_frame_last = engine_lead[LEAD_CTL_W-3];
  wire engine_col_valid = engine_lead[LEAD_CTL_W-4];
  wire engine_cut_valid = engine_lead[LEAD_CTL_W-5];
  wire [`ANM_DOPPLER_W-1:0] engine_row = engine_lead[`ANM_RANGE_W+:`ANM_DOPPLER_W];
  wire [`ANM_RANGE_W-1:0] engine_col = engine_lead[0+:`ANM_RANGE_W];

  // Range engines
  wire [`ANM_WS_LOOK_W-1:0] range_fields[0:LOOKS-1];
  wire [LOOKS*WORD_W-1:0] next_words;

  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      wire [LEAD_LOOK_W-1:0] lead = engine_lead[LEAD_CTL_W+g*LEAD_LOOK_W+:LEAD_LOOK_W];
      wire [     WORD_W-1:0] cut;
      wire [     WORD_W-1:0] next;
      wire [`ANM_RSUM_W-1:0] u;
      wire [`ANM_RSUM_W-1:0] v;
      wire [`ANM_RSUM_W-1:0] uc;
      wire [`ANM_RSUM_W-1:0] vc;
      wire [`ANM_RCNT_W-1:0] nu;
      wire [`ANM_RCNT_W-1:0] nv;
      wire [`ANM_RCNT_W-1:0] ncu;
      wire [`ANM_RCNT_W-1:0] ncv;

      anm_winsum_look u_look (
          .clk       (clk),
          .step      (engine_step),
          .first     (engine_first),
          .len_front (len_front_reg),
          .len_guard (len_guard_reg),
          .len_train (len_train_reg),
          .tap_lag   (tap_lag_reg),
          .lag_at_cut(lag_at_cut_reg),
          .lead_data (lead[WORD_W-1:0]),
          .lead_term (engine_term_reg[g*WORD_W+:WORD_W]),
          .lead_valid(lead[WORD_W+1]),
          .lead_keep (lead[WORD_W]),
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

      assign next_words[g*WORD_W+:WORD_W] = next;

      // Range fields of the bundle, arm fields added at the output
      assign range_fields[g] = {
        8'd0, ncv, ncu, {2 * ARM_SUM_W{1'b0}}, vc, uc, nv, nu, {2 * ARM_SUM_W{1'b0}}, v, u, cut
      };
    end
  endgenerate

  // Stage after the engine step
  reg                      out_valid_reg;
  reg                      out_row_last_reg;
  reg                      out_frame_last_reg;
  reg                      out_fp_valid_reg;
  reg [`ANM_DOPPLER_W-1:0] out_row_reg;
  reg [  `ANM_RANGE_W-1:0] out_col_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      out_valid_reg    <= 1'b0;
      out_fp_valid_reg <= 1'b0;
    end else begin
      out_valid_reg    <= engine_step && engine_cut_valid;
      out_fp_valid_reg <= engine_step && engine_col_valid;
    end
  end

  always @(posedge clk) begin
    out_row_last_reg   <= engine_row_last;
    out_frame_last_reg <= engine_frame_last;
    out_row_reg        <= engine_row;
    out_col_reg        <= engine_col;
  end

  // Output stage
  wire [NEIGH_W-1:0] neigh = neigh_pipe_reg[COL_DELAY-1];
  wire [LOOKS-1:0] blank_next = neigh[2*FP_W+2+:LOOKS];
  wire [LOOKS-1:0] blank_cut = neigh[2*FP_W+2+LOOKS+:LOOKS];
  wire [FP_W-1:0] fp_cur = fuse(next_words, fuse_en_reg & ~blank_next);
  wire [FP_W-1:0] fp_prev = neigh[2*FP_W+1] ? fp_cur : neigh[0+:FP_W];
  wire [FP_W-1:0] fp_next = neigh[2*FP_W] ? fp_cur : neigh[FP_W+:FP_W];
  wire [LOOKS*WORD_W-1:0] raw_prev = neigh[2*FP_W+1] ? next_words : raw_delayed[0+:LOOKS*WORD_W];
  wire [LOOKS*WORD_W-1:0] raw_next = neigh[2*FP_W] ? next_words : raw_delayed[LOOKS*WORD_W+:LOOKS*WORD_W];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ws_valid    <= 1'b0;
      ws_fp_valid <= 1'b0;
    end else begin
      ws_valid    <= out_valid_reg;
      ws_fp_valid <= out_fp_valid_reg;
    end
  end

  // Per-look row buses, zero from job_clear on in a job that does not read them
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ws_lp_prev <= {SLOT_W{1'b0}};
      ws_lp_cur  <= {SLOT_W{1'b0}};
      ws_lp_next <= {SLOT_W{1'b0}};
    end else if (lp_load) begin
      ws_lp_prev <= out_fp_valid_reg ? raw_prev : {SLOT_W{1'b0}};
      ws_lp_cur  <= out_fp_valid_reg ? next_words : {SLOT_W{1'b0}};
      ws_lp_next <= out_fp_valid_reg ? raw_next : {SLOT_W{1'b0}};
    end
  end

  always @(posedge clk) begin
    ws_row        <= out_row_reg;
    ws_col        <= out_col_reg;
    ws_row_last   <= out_row_last_reg;
    ws_frame_last <= out_frame_last_reg;
    ws_blank      <= blank_cut;
    ws_fp_blank   <= blank_next;
    ws_fp_prev    <= out_fp_valid_reg ? fp_prev : {FP_W{1'b0}};
    ws_fp_cur     <= out_fp_valid_reg ? fp_cur : {FP_W{1'b0}};
    ws_fp_next    <= out_fp_valid_reg ? fp_next : {FP_W{1'b0}};
    for (look = 0; look < LOOKS; look = look + 1) begin
      ws_look[look*`ANM_WS_LOOK_W+:`ANM_WS_LOOK_W] <= look_en_reg[look] ? (range_fields[look] | {
        arm_pipe_reg[look][COL_DELAY-1][4*ARM_SUM_W+:2*ARM_CNT_W],
        {2 * `ANM_RCNT_W{1'b0}},
        arm_pipe_reg[look][COL_DELAY-1][2*ARM_SUM_W+:2*ARM_SUM_W],
        {2 * `ANM_RCNT_W + 2 * `ANM_RSUM_W{1'b0}},
        arm_pipe_reg[look][COL_DELAY-1][0+:2*ARM_SUM_W],
        {2 * `ANM_RSUM_W + `ANM_POWER_W{1'b0}}
      }) : {`ANM_WS_LOOK_W{1'b0}};
    end
  end

endmodule
