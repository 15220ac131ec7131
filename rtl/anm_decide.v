// Detection decisions
//
// Each look turns its window sums into a noise estimate and runs the
// division-free test CUT*m*2^16 >= T[n]*Z against its own copy of the job's
// threshold row. The per-look decisions then take the clutter tests and the
// blanking, and are fused by k-of-L or replaced by one test of the pooled
// estimate. The SNR sums of the looks that took part go out beside the
// decisions, and everything runs at a fixed latency, one cell a cycle.

`include "anm_defs.vh"

module anm_decide (
    input  wire                                     clk,
    input  wire                                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the estimator, window, weight, fusion and stagger mode fields are used here
    input  wire [                   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                     job_clear,
    input  wire                                     sh_wr_en,
    input  wire                                     sh_wr_pooled,
    input  wire [                  `ANM_PIDX_W-1:0] sh_wr_addr,
    input  wire [                `ANM_TENTRY_W-1:0] sh_wr_data,
    input  wire                                     ws_valid,
    input  wire [               `ANM_DOPPLER_W-1:0] ws_row,
    input  wire [                 `ANM_RANGE_W-1:0] ws_col,
    input  wire                                     ws_row_last,
    input  wire                                     ws_frame_last,
    input  wire [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look,
    input  wire [                 `ANM_FUSED_W-1:0] ws_fp_prev,
    input  wire [                 `ANM_FUSED_W-1:0] ws_fp_cur,
    input  wire [                 `ANM_FUSED_W-1:0] ws_fp_next,
    input  wire                                     ws_fp_valid,
    input  wire [              `ANM_LOOK_BUS_W-1:0] ws_lp_prev,
    input  wire [              `ANM_LOOK_BUS_W-1:0] ws_lp_cur,
    input  wire [              `ANM_LOOK_BUS_W-1:0] ws_lp_next,
    input  wire [               `ANM_MAX_LOOKS-1:0] ws_blank,
    input  wire [               `ANM_MAX_LOOKS-1:0] ws_fp_blank,
    input  wire [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look,
    input  wire [               `ANM_MAX_LOOKS-1:0] cm_look_pass,
    input  wire                                     cm_pool_pass,
    output reg                                      dc_valid,
    output reg  [               `ANM_DOPPLER_W-1:0] dc_row,
    output reg  [                 `ANM_RANGE_W-1:0] dc_col,
    output reg                                      dc_row_last,
    output reg                                      dc_frame_last,
    output reg  [               `ANM_MAX_LOOKS-1:0] dc_mask,
    output reg                                      dc_fused,
    output reg  [              `ANM_LOOK_BUS_W-1:0] dc_cut,
    output reg  [                 `ANM_FUSED_W-1:0] dc_fp_prev,
    output reg  [                 `ANM_FUSED_W-1:0] dc_fp_cur,
    output reg  [                 `ANM_FUSED_W-1:0] dc_fp_next,
    output reg                                      dc_fp_valid,
    output reg  [              `ANM_LOOK_BUS_W-1:0] dc_lp_prev,
    output reg  [              `ANM_LOOK_BUS_W-1:0] dc_lp_cur,
    output reg  [              `ANM_LOOK_BUS_W-1:0] dc_lp_next,
    output reg  [               `ANM_MAX_LOOKS-1:0] dc_blank,
    output reg  [               `ANM_MAX_LOOKS-1:0] dc_fp_blank,
    output reg  [                 `ANM_SNR_P_W-1:0] dc_snr_p,
    output reg  [                 `ANM_SNR_N_W-1:0] dc_snr_n,
    output reg  [                 `ANM_SNR_Z_W-1:0] dc_snr_z,
    output reg  [                 `ANM_NLOOK_W-1:0] dc_snr_l
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam WORD_W = `ANM_POWER_W;
  localparam T_W = `ANM_TENTRY_W;
  localparam IDX_W = `ANM_NIDX_W;
  localparam PIDX_W = `ANM_PIDX_W;
  localparam Z_W = 55;
  localparam CA_W = 39;
  localparam POOL_Z_W = Z_W + 2;
  localparam Z_LOW_W = 28;
  localparam Z_HIGH_W = Z_W - Z_LOW_W;
  localparam POOL_CUT_W = WORD_W + 2;

  // Stage plan (cycles after ws_valid): estimates in 6, per-look tests in
  // 7..12, pooled sums in 7..9, pooled table read in 9, pooled test in
  // 10..15, clutter tests in at 12 and registered in 13, clutter gating and
  // blanking of the per-look decisions in 14, fusion and the SNR pair sums in 16, and
  // the outputs in 17.
  localparam EST_STAGE = 6;
  localparam POOL_SUM_STAGE = EST_STAGE + 2;
  localparam POOL_TEST_STAGE = EST_STAGE + 4;
  localparam MULCMP_LATENCY = 5;
  localparam LOOK_DECIDE_STAGE = EST_STAGE + 1 + MULCMP_LATENCY;
  localparam POOL_DECIDE_STAGE = POOL_TEST_STAGE + MULCMP_LATENCY;
  localparam CM_IN_STAGE = `ANM_CM_PASS_LATENCY + 1;
  localparam CM_GATE_STAGE = CM_IN_STAGE + 1;
  localparam LATENCY = 17;
  localparam SIDE_W = 1 + 1 + `ANM_DOPPLER_W + `ANM_RANGE_W + 3 * `ANM_FUSED_W + 1 + LOOKS;
  localparam LOOK_SIDE_W = WORD_W + CA_W + IDX_W;
  localparam LOOK_SIDE_DELAY = POOL_DECIDE_STAGE - EST_STAGE;

  // Per-look powers go through one small RAM a row, each below the size that
  // the RAM wrapper builds from macros, read two cycles ahead of the outputs
  localparam RAW_W = `ANM_LOOK_BUS_W;
  localparam RAW_ROWS = 3;
  localparam RAW_DEPTH = 16;
  localparam RAW_ADDR_W = 4;
  localparam RAW_READ_LEAD = RAW_DEPTH - (LATENCY - 2);

  integer                    look;
  integer                    stage;

  // Job settings
  reg     [  `ANM_EST_W-1:0] est_reg;
  reg     [             5:0] tr_reg;
  reg     [             3:0] td_reg;
  reg     [            15:0] weight_a_reg;
  reg     [            15:0] weight_b_reg;
  reg     [       LOOKS-1:0] look_en_reg;
  reg     [`ANM_NLOOK_W-1:0] fuse_k_reg;
  reg                        pooled_reg;
  reg                        cm_detect_reg;
  reg                        cm_alone_reg;
  reg                        stagger_reg;

  wire    [`ANM_NLOOK_W-1:0] job_looks = job_cfg[`ANM_JOB_LOOKS];

  always @(posedge clk) begin
    if (!rst_n) begin
      est_reg       <= `ANM_EST_CA;
      tr_reg        <= 6'd0;
      td_reg        <= 4'd0;
      weight_a_reg  <= 16'd0;
      weight_b_reg  <= 16'd0;
      look_en_reg   <= {LOOKS{1'b0}};
      fuse_k_reg    <= 3'd0;
      pooled_reg    <= 1'b0;
      cm_detect_reg <= 1'b0;
      cm_alone_reg  <= 1'b0;
      stagger_reg   <= 1'b0;
    end else if (job_clear) begin
      est_reg      <= job_cfg[`ANM_JOB_EST];
      tr_reg       <= job_cfg[`ANM_JOB_TR];
      td_reg       <= job_cfg[`ANM_JOB_TD];
      weight_a_reg <= job_cfg[`ANM_JOB_WA];
      weight_b_reg <= job_cfg[`ANM_JOB_WB];
      for (look = 0; look < LOOKS; look = look + 1) begin
        look_en_reg[look] <= ({29'd0, job_looks} > look);
      end
      fuse_k_reg <= job_cfg[`ANM_JOB_FUSE_K];
      pooled_reg <= job_cfg[`ANM_JOB_POOLED];
      cm_detect_reg <= (job_cfg[`ANM_JOB_CM_MODE] == `ANM_CM_DETECT);
      cm_alone_reg <= (job_cfg[`ANM_JOB_CM_MODE] == `ANM_CM_ALONE);
      stagger_reg <= job_cfg[`ANM_JOB_ST_MODE];
    end
  end

  // Cell valid
  reg [LATENCY-1:1] valid_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      valid_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      valid_reg <= {valid_reg[LATENCY-2:1], ws_valid};
    end
  end

  // Per-look threshold row, read by all four looks at once
  reg [T_W-1:0] shadow_reg[0:`ANM_TROW_ENTRIES-1];

  always @(posedge clk) begin
    if (sh_wr_en && !sh_wr_pooled) begin
      shadow_reg[sh_wr_addr[IDX_W-1:0]] <= sh_wr_data;
    end
  end

  // Estimates and per-look tests
  wire [   Z_W-1:0] est_z        [0:LOOKS-1];
  wire [ IDX_W-1:0] est_m        [0:LOOKS-1];
  wire [ IDX_W-1:0] est_n        [0:LOOKS-1];
  wire              est_ok       [0:LOOKS-1];
  wire [WORD_W-1:0] est_cut      [0:LOOKS-1];
  wire [  CA_W-1:0] est_ca_z     [0:LOOKS-1];
  wire [ IDX_W-1:0] est_ca_n     [0:LOOKS-1];
  wire [ LOOKS-1:0] look_declare;

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      reg [   T_W-1:0] t_reg;
      reg [   Z_W-1:0] z_reg;
      reg [ IDX_W-1:0] m_reg;
      reg              ok_reg;
      reg [WORD_W-1:0] cut_reg;

      anm_decide_est #(
          .Z_W (Z_W),
          .CA_W(CA_W)
      ) u_est (
          .clk     (clk),
          .est     (est_reg),
          .tr      (tr_reg),
          .td      (td_reg),
          .weight_a(weight_a_reg),
          .weight_b(weight_b_reg),
          .enable  (look_en_reg[g]),
          .valid   (ws_valid),
          .ws      (ws_look[g*`ANM_WS_LOOK_W+:`ANM_WS_LOOK_W]),
          .os      (os_look[g*`ANM_OS_LOOK_W+:`ANM_OS_LOOK_W]),
          .z_reg   (est_z[g]),
          .m_reg   (est_m[g]),
          .n_reg   (est_n[g]),
          .ok_reg  (est_ok[g]),
          .cut_reg (est_cut[g]),
          .ca_z_reg(est_ca_z[g]),
          .ca_n_reg(est_ca_n[g])
      );

      // Table read
      always @(posedge clk) begin
        t_reg   <= shadow_reg[est_n[g]];
        z_reg   <= est_z[g];
        m_reg   <= est_m[g];
        ok_reg  <= est_ok[g];
        cut_reg <= est_cut[g];
      end

      anm_mulcmp #(
          .CUT_W(WORD_W),
          .M_W  (IDX_W),
          .Z_W  (Z_W),
          .T_W  (T_W)
      ) u_mulcmp (
          .clk        (clk),
          .cut        (cut_reg),
          .m          (m_reg),
          .t          (t_reg),
          .z          (z_reg),
          .weighted   (est_reg == `ANM_EST_WCA),
          .enable     (ok_reg),
          .declare_reg(look_declare[g])
      );
    end
  endgenerate

  // Looks that take part in the pooled estimate
  reg [   Z_W-1:0] used_z  [0:LOOKS-1];
  reg [ IDX_W-1:0] used_m  [0:LOOKS-1];
  reg [ IDX_W-1:0] used_n  [0:LOOKS-1];
  reg [WORD_W-1:0] used_cut[0:LOOKS-1];

  always @* begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      used_z[look]   = look_en_reg[look] ? est_z[look] : {Z_W{1'b0}};
      used_m[look]   = look_en_reg[look] ? est_m[look] : {IDX_W{1'b0}};
      used_n[look]   = look_en_reg[look] ? est_n[look] : {IDX_W{1'b0}};
      used_cut[look] = look_en_reg[look] ? est_cut[look] : {WORD_W{1'b0}};
    end
  end

  // Pooled sums. Z is summed as two halves that meet only in the last stage,
  // to keep every carry chain near 30 bits.
  reg  [     Z_LOW_W:0] pool_z_low_pair_reg [0:1];
  reg  [    Z_HIGH_W:0] pool_z_high_pair_reg[0:1];
  reg  [       IDX_W:0] pool_m_pair_reg     [0:1];
  reg  [       IDX_W:0] pool_n_pair_reg     [0:1];
  reg  [POOL_CUT_W-1:0] pool_cut_pair_reg   [0:1];
  reg                   pool_ok_pair_reg;
  wire                  pool_load;

  // The pairs load only on the cells of a pooled job, so the pooled sums and
  // test are quiet in the other jobs
  assign pool_load = pooled_reg && valid_reg[EST_STAGE];

  integer pair;
  always @(posedge clk) begin
    if (pool_load) begin
      for (pair = 0; pair < 2; pair = pair + 1) begin
        pool_z_low_pair_reg[pair] <= {1'b0, used_z[2*pair][Z_LOW_W-1:0]}
                                   + {1'b0, used_z[2*pair+1][Z_LOW_W-1:0]};
        pool_z_high_pair_reg[pair] <= {1'b0, used_z[2*pair][Z_W-1:Z_LOW_W]}
                                    + {1'b0, used_z[2*pair+1][Z_W-1:Z_LOW_W]};
        pool_m_pair_reg[pair] <= {1'b0, used_m[2*pair]} + {1'b0, used_m[2*pair+1]};
        pool_n_pair_reg[pair] <= {1'b0, used_n[2*pair]} + {1'b0, used_n[2*pair+1]};
        pool_cut_pair_reg[pair] <= {2'd0, used_cut[2*pair]} + {2'd0, used_cut[2*pair+1]};
      end
      pool_ok_pair_reg <= est_ok[0] || est_ok[1] || est_ok[2] || est_ok[3];
    end
  end

  reg [   Z_LOW_W+1:0] pool_z_low_reg;
  reg [  Z_HIGH_W+1:0] pool_z_high_reg;
  reg [    PIDX_W-1:0] pool_m_reg;
  reg [    PIDX_W-1:0] pool_n_reg;
  reg [POOL_CUT_W-1:0] pool_cut_reg;
  reg                  pool_ok_reg;

  always @(posedge clk) begin
    pool_z_low_reg  <= {1'b0, pool_z_low_pair_reg[0]} + {1'b0, pool_z_low_pair_reg[1]};
    pool_z_high_reg <= {1'b0, pool_z_high_pair_reg[0]} + {1'b0, pool_z_high_pair_reg[1]};
    pool_m_reg      <= {1'b0, pool_m_pair_reg[0]} + {1'b0, pool_m_pair_reg[1]};
    pool_n_reg      <= {1'b0, pool_n_pair_reg[0]} + {1'b0, pool_n_pair_reg[1]};
    pool_cut_reg    <= pool_cut_pair_reg[0] + pool_cut_pair_reg[1];
    pool_ok_reg     <= pool_ok_pair_reg && (pool_m_pair_reg[0] != 0 || pool_m_pair_reg[1] != 0);
  end

  // Pooled threshold region. The copy at job start owns the port, then
  // every cycle of a pooled job reads the entry of the pooled index. The
  // read data is registered in pooled jobs alone, because the macros do not
  // hold their output between reads.
  wire           pool_ram_write = sh_wr_en && sh_wr_pooled;
  wire           pool_ram_read = pooled_reg;
  wire [T_W-1:0] pool_ram_rdata;

  anm_ram_sp #(
      .WIDTH (T_W),
      .DEPTH (`ANM_POOL_ENTRIES),
      .ADDR_W(PIDX_W)
  ) u_pool_shadow (
      .clk  (clk),
      .en   (pool_ram_write || pool_ram_read),
      .we   (pool_ram_write),
      .addr (pool_ram_write ? sh_wr_addr : pool_n_reg),
      .wdata(sh_wr_data),
      .rdata(pool_ram_rdata)
  );

  reg [  POOL_Z_W-1:0] pool_z_reg;
  reg [  POOL_Z_W-1:0] pool_z_wait_reg;
  reg [    PIDX_W-1:0] pool_m_wait_reg  [POOL_SUM_STAGE+1:POOL_TEST_STAGE];
  reg [POOL_CUT_W-1:0] pool_cut_wait_reg[POOL_SUM_STAGE+1:POOL_TEST_STAGE];
  reg                  pool_ok_wait_reg [POOL_SUM_STAGE+1:POOL_TEST_STAGE];
  reg [       T_W-1:0] pool_t_reg;

  always @(posedge clk) begin
    pool_z_reg <= {pool_z_high_reg, {Z_LOW_W{1'b0}}}
                + {{(POOL_Z_W - Z_LOW_W - 2) {1'b0}}, pool_z_low_reg};
  end

  always @(posedge clk) begin
    pool_m_wait_reg[POOL_SUM_STAGE+1]   <= pool_m_reg;
    pool_cut_wait_reg[POOL_SUM_STAGE+1] <= pool_cut_reg;
    pool_ok_wait_reg[POOL_SUM_STAGE+1]  <= pool_ok_reg;
    pool_m_wait_reg[POOL_TEST_STAGE]    <= pool_m_wait_reg[POOL_SUM_STAGE+1];
    pool_cut_wait_reg[POOL_TEST_STAGE]  <= pool_cut_wait_reg[POOL_SUM_STAGE+1];
    pool_ok_wait_reg[POOL_TEST_STAGE]   <= pool_ok_wait_reg[POOL_SUM_STAGE+1];
    pool_z_wait_reg                     <= pool_z_reg;
  end

  always @(posedge clk) begin
    if (pool_ram_read) begin
      pool_t_reg <= pool_ram_rdata;
    end
  end

  wire pool_declare;

  anm_mulcmp #(
      .CUT_W(POOL_CUT_W),
      .M_W  (PIDX_W),
      .Z_W  (POOL_Z_W),
      .T_W  (T_W)
  ) u_pool_mulcmp (
      .clk        (clk),
      .cut        (pool_cut_wait_reg[POOL_TEST_STAGE]),
      .m          (pool_m_wait_reg[POOL_TEST_STAGE]),
      .t          (pool_t_reg),
      .z          (pool_z_wait_reg),
      .weighted   (est_reg == `ANM_EST_WCA),
      .enable     (pool_ok_wait_reg[POOL_TEST_STAGE]),
      .declare_reg(pool_declare)
  );

  // Clutter tests are registered as they arrive from cmap, and the pooled
  // one waits for the pooled spatial test
  reg [LOOKS-1:0] cm_look_pass_reg;
  reg cm_pool_wait_reg[CM_IN_STAGE:POOL_DECIDE_STAGE];

  always @(posedge clk) begin
    cm_look_pass_reg <= cm_look_pass;
    cm_pool_wait_reg[CM_IN_STAGE] <= cm_pool_pass;
    for (stage = CM_IN_STAGE + 1; stage <= POOL_DECIDE_STAGE; stage = stage + 1) begin
      cm_pool_wait_reg[stage] <= cm_pool_wait_reg[stage-1];
    end
  end

  // Blanked looks of the CUT column
  reg [LOOKS-1:0] blank_reg[1:LATENCY-1];
  reg pool_blank_reg[1:POOL_DECIDE_STAGE];

  always @(posedge clk) begin
    blank_reg[1] <= ws_blank & look_en_reg;
    pool_blank_reg[1] <= |(ws_blank & look_en_reg);
    for (stage = 2; stage < LATENCY; stage = stage + 1) begin
      blank_reg[stage] <= blank_reg[stage-1];
    end
    for (stage = 2; stage <= POOL_DECIDE_STAGE; stage = stage + 1) begin
      pool_blank_reg[stage] <= pool_blank_reg[stage-1];
    end
  end

  // Per-look decisions take their clutter gating and their blanking, and
  // then wait for the pooled test. Detect ANDs the clutter test in and Alone
  // puts it in place of the spatial one. A look at or above L never declares.
  reg [LOOKS-1:0] mask_wait_reg[LOOK_DECIDE_STAGE+1:POOL_DECIDE_STAGE];
  wire [LOOKS-1:0] spatial_mask = mask_wait_reg[CM_GATE_STAGE-1];
  wire [LOOKS-1:0] clutter_mask = cm_alone_reg ? (cm_look_pass_reg & look_en_reg) :
      cm_detect_reg ? (spatial_mask & cm_look_pass_reg) : spatial_mask;
  wire [LOOKS-1:0] gated_mask = clutter_mask & ~blank_reg[CM_GATE_STAGE-1];

  always @(posedge clk) begin
    mask_wait_reg[LOOK_DECIDE_STAGE+1] <= look_declare;
    mask_wait_reg[CM_GATE_STAGE] <= gated_mask;
    for (stage = CM_GATE_STAGE + 1; stage <= POOL_DECIDE_STAGE; stage = stage + 1) begin
      mask_wait_reg[stage] <= mask_wait_reg[stage-1];
    end
  end

  // Pooled decision, which a blanked look in the job vetoes
  wire pool_clutter = cm_pool_wait_reg[POOL_DECIDE_STAGE];
  wire pool_tested = cm_alone_reg ? pool_clutter : cm_detect_reg ? (pool_declare && pool_clutter) :
      pool_declare;
  wire pool_fused = pool_tested && !pool_blank_reg[POOL_DECIDE_STAGE];

  // Cell position and fused powers pass through
  reg [SIDE_W-1:0] side_reg[1:LATENCY-1];

  always @(posedge clk) begin
    side_reg[1] <= {
      ws_row_last,
      ws_frame_last,
      ws_row,
      ws_col,
      ws_fp_prev,
      ws_fp_cur,
      ws_fp_next,
      ws_fp_valid,
      ws_fp_blank & look_en_reg
    };
    for (stage = 2; stage < LATENCY; stage = stage + 1) begin
      side_reg[stage] <= side_reg[stage-1];
    end
  end

  // Per-look powers, delayed exactly like the fused ones
  reg  [    RAW_ADDR_W-1:0] raw_wr_addr_reg;
  wire [RAW_ROWS*RAW_W-1:0] raw_written = {ws_lp_next, ws_lp_cur, ws_lp_prev};
  wire [RAW_ROWS*RAW_W-1:0] raw_delayed;

  always @(posedge clk) begin
    if (!rst_n) begin
      raw_wr_addr_reg <= {RAW_ADDR_W{1'b0}};
    end else begin
      raw_wr_addr_reg <= raw_wr_addr_reg + 1'b1;
    end
  end

  genvar row;
  generate
    for (row = 0; row < RAW_ROWS; row = row + 1) begin : g_raw
      anm_ram_1r1w #(
          .WIDTH (RAW_W),
          .DEPTH (RAW_DEPTH),
          .ADDR_W(RAW_ADDR_W)
      ) u_raw_delay (
          .clk    (clk),
          .wr_en  (1'b1),
          .wr_addr(raw_wr_addr_reg),
          .wr_data(raw_written[row*RAW_W+:RAW_W]),
          .rd_en  (1'b1),
          .rd_addr(raw_wr_addr_reg + RAW_READ_LEAD[RAW_ADDR_W-1:0]),
          .rd_data(raw_delayed[row*RAW_W+:RAW_W])
      );
    end
  endgenerate

  // CUT and CA sums of each look for the SNR
  reg [LOOK_SIDE_W-1:0] look_side_reg[0:LOOKS-1][1:LOOK_SIDE_DELAY];

  always @(posedge clk) begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      look_side_reg[look][1] <= {est_cut[look], est_ca_z[look], est_ca_n[look]};
      for (stage = 2; stage <= LOOK_SIDE_DELAY; stage = stage + 1) begin
        look_side_reg[look][stage] <= look_side_reg[look][stage-1];
      end
    end
  end

  // Fusion, or look 0's decision alone in stagger mode
  reg [       LOOKS-1:0] mask_reg;
  reg                    fused_reg;
  reg [`ANM_NLOOK_W-1:0] declare_count;

  always @* begin
    declare_count = 3'd0;
    for (look = 0; look < LOOKS; look = look + 1) begin
      declare_count = declare_count + {2'd0, mask_wait_reg[POOL_DECIDE_STAGE][look]};
    end
  end

  always @(posedge clk) begin
    mask_reg <= mask_wait_reg[POOL_DECIDE_STAGE];
    if (stagger_reg) begin
      fused_reg <= mask_wait_reg[POOL_DECIDE_STAGE][0];
    end else if (pooled_reg) begin
      fused_reg <= pool_fused;
    end else begin
      fused_reg <= (declare_count >= fuse_k_reg);
    end
  end

  // SNR sums over the looks that took part, in pairs ahead of the outputs,
  // which in stagger mode is look 0 alone. The set of looks is registered a
  // stage early, so that the wide masks below start from a register of their
  // own.
  reg [LOOKS-1:0] part_reg;

  always @(posedge clk) begin
    if (stagger_reg) begin
      part_reg <= {{(LOOKS - 1) {1'b0}}, mask_wait_reg[POOL_DECIDE_STAGE-1][0]};
    end else if (pooled_reg) begin
      part_reg <= look_en_reg;
    end else begin
      part_reg <= mask_wait_reg[POOL_DECIDE_STAGE-1];
    end
  end

  reg [`ANM_SNR_P_W-1:0] part_p[0:LOOKS-1];
  reg [`ANM_SNR_N_W-1:0] part_n[0:LOOKS-1];
  reg [`ANM_SNR_Z_W-1:0] part_z[0:LOOKS-1];
  reg [`ANM_NLOOK_W-1:0] part_l[0:LOOKS-1];
  reg [LOOK_SIDE_W-1:0] look_side;

  always @* begin
    for (look = 0; look < LOOKS; look = look + 1) begin
      look_side = look_side_reg[look][LOOK_SIDE_DELAY];
      part_p[look] = part_reg[look] ? {2'd0, look_side[LOOK_SIDE_W-1-:WORD_W]} : {`ANM_SNR_P_W{1'b0}};
      part_z[look] = part_reg[look] ? {2'd0, look_side[IDX_W+:CA_W]} : {`ANM_SNR_Z_W{1'b0}};
      part_n[look] = part_reg[look] ? {2'd0, look_side[0+:IDX_W]} : {`ANM_SNR_N_W{1'b0}};
      part_l[look] = {2'd0, part_reg[look]};
    end
  end

  reg [`ANM_SNR_P_W-1:0] snr_p_pair_reg[      0:1];
  reg [`ANM_SNR_N_W-1:0] snr_n_pair_reg[      0:1];
  reg [`ANM_SNR_Z_W-1:0] snr_z_pair_reg[      0:1];
  reg [`ANM_NLOOK_W-1:0] snr_l_pair_reg[      0:1];
  reg [      WORD_W-1:0] look_cut_reg  [0:LOOKS-1];

  always @(posedge clk) begin
    for (pair = 0; pair < 2; pair = pair + 1) begin
      snr_p_pair_reg[pair] <= part_p[2*pair] + part_p[2*pair+1];
      snr_n_pair_reg[pair] <= part_n[2*pair] + part_n[2*pair+1];
      snr_z_pair_reg[pair] <= part_z[2*pair] + part_z[2*pair+1];
      snr_l_pair_reg[pair] <= part_l[2*pair] + part_l[2*pair+1];
    end
    for (look = 0; look < LOOKS; look = look + 1) begin
      look_cut_reg[look] <= look_side_reg[look][LOOK_SIDE_DELAY][LOOK_SIDE_W-1-:WORD_W];
    end
  end

  // Outputs
  wire [SIDE_W-1:0] side = side_reg[LATENCY-1];

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      dc_valid <= 1'b0;
    end else begin
      dc_valid <= valid_reg[LATENCY-1];
    end
  end

  always @(posedge clk) begin
    {dc_row_last, dc_frame_last, dc_row, dc_col, dc_fp_prev, dc_fp_cur, dc_fp_next,
     dc_fp_valid, dc_fp_blank} <= side;
    {dc_lp_next, dc_lp_cur, dc_lp_prev} <= raw_delayed;
    dc_blank <= blank_reg[LATENCY-1];
    dc_mask <= mask_reg;
    dc_fused <= fused_reg;
    for (look = 0; look < LOOKS; look = look + 1) begin
      dc_cut[look*WORD_W+:WORD_W] <= look_cut_reg[look];
    end
    dc_snr_p <= snr_p_pair_reg[0] + snr_p_pair_reg[1];
    dc_snr_n <= snr_n_pair_reg[0] + snr_n_pair_reg[1];
    dc_snr_z <= snr_z_pair_reg[0] + snr_z_pair_reg[1];
    dc_snr_l <= snr_l_pair_reg[0] + snr_l_pair_reg[1];
  end

endmodule
