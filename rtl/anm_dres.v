// Doppler ambiguity resolution of stagger jobs
//
// During the scan we list the look-0 detections and sort the other looks'
// detections into per-range match tables. Once the frame's last cell has
// passed, the resolve pass reads the list in order, fetches each entry's
// candidates from ranges r-1, r and r+1, tries the fold hypotheses one a
// cycle and sends the entry to gather as a record. The next entry's fetch
// runs during the current entry's hypotheses.

`include "anm_defs.vh"

module anm_dres #(
    parameter MAX_RANGE   = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER,
    parameter MAX_CAP     = `ANM_MAX_CAP
) (
    input wire clk,
    input wire rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the look, size, cap and stagger fields are used here
    input wire [`ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire job_clear,
    input wire unwind,

    // Fold check
    output wire st_check_done,
    output wire st_alias,

    // Detections from peak
    input wire                       pk_valid,
    input wire                       pk_frame_end,
    input wire [ `ANM_DOPPLER_W-1:0] pk_row,
    input wire [   `ANM_RANGE_W-1:0] pk_col,
    input wire [ `ANM_MAX_LOOKS-1:0] pk_det,
    input wire [ `ANM_MAX_LOOKS-1:0] pk_mask,
    input wire [ `ANM_MAX_LOOKS-1:0] pk_blank,
    input wire [     `ANM_SNR_W-1:0] pk_snr,
    input wire                       pk_noise_zero,
    input wire                       pk_cut_zero,
    input wire [  `ANM_OFFSET_W-1:0] pk_roff,
    input wire [  `ANM_OFFSET_W-1:0] pk_doff,
    input wire [`ANM_LOOK_BUS_W-1:0] pk_cut,

    // Records to gather
    input  wire                                         det_room,
    output wire                                         dr_valid,
    output wire                                         dr_frame_end,
    output wire [                   `ANM_DOPPLER_W-1:0] dr_row,
    output wire [                     `ANM_RANGE_W-1:0] dr_col,
    output wire [                   `ANM_MAX_LOOKS-1:0] dr_mask,
    output wire [                   `ANM_MAX_LOOKS-1:0] dr_blank,
    output wire [                     `ANM_NLOOK_W-1:0] dr_npart,
    output wire [                       `ANM_SNR_W-1:0] dr_snr,
    output wire                                         dr_noise_zero,
    output wire                                         dr_cut_zero,
    output wire [                    `ANM_OFFSET_W-1:0] dr_roff,
    output wire [                    `ANM_OFFSET_W-1:0] dr_doff,
    output wire [                  `ANM_LOOK_BUS_W-1:0] dr_cut,
    output wire [                  `ANM_ST_STATE_W-1:0] dr_state,
    output wire [                      `ANM_FOLD_W-1:0] dr_fold,
    output wire [                      `ANM_NACC_W-1:0] dr_nacc,
    output wire [                   `ANM_MAX_LOOKS-2:0] dr_matched,
    output wire [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] dr_match_d,
    output wire [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] dr_match_step,

    output wire list_overflow,
    output wire table_overflow,
    output wire idle
);

  localparam LOOKS = `ANM_ST_LOOKS;
  localparam NEAR = `ANM_ST_NEAR;
  localparam CANDS = `ANM_ST_CANDS;
  localparam SLOT_W = `ANM_ST_SLOT_W;
  localparam HYPS = `ANM_ST_HYPS;
  localparam HYP_W = `ANM_ST_HYP_W;
  localparam D_W = $clog2(MAX_DOPPLER);
  localparam DV_W = D_W + 1;
  localparam FRAC_W = `ANM_ST_FRAC_W;
  localparam POS_W = D_W + FRAC_W;
  localparam Q_W = POS_W + 1;
  localparam PROD_W = D_W + `ANM_RHO_W;
  localparam DIFF_W = PROD_W + 1;
  localparam LIMIT_W = `ANM_TAU_W + 11;
  localparam INDEX_W = $clog2(MAX_RANGE);
  localparam BANK_DEPTH = (MAX_RANGE + NEAR - 1) / NEAR;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam LIST_ADDR_W = $clog2(MAX_CAP);
  localparam CUT_ADDR_W = INDEX_W + SLOT_W;
  localparam WORD_W = `ANM_WORD_W;
  localparam COUNT_W = `ANM_ST_COUNT_W;
  localparam K_TABLE_W = LOOKS * HYPS * POS_W;

  // List entry fields
  localparam E_CUT_LSB = 0;
  localparam E_CUT_ZERO = E_CUT_LSB + WORD_W;
  localparam E_NOISE_ZERO = E_CUT_ZERO + 1;
  localparam E_BLANK_LSB = E_NOISE_ZERO + 1;
  localparam E_MASK_LSB = E_BLANK_LSB + `ANM_MAX_LOOKS;
  localparam E_SNR_LSB = E_MASK_LSB + `ANM_MAX_LOOKS;
  localparam E_DOFF_LSB = E_SNR_LSB + `ANM_SNR_W;
  localparam E_ROFF_LSB = E_DOFF_LSB + `ANM_OFFSET_W;
  localparam E_COL_LSB = E_ROFF_LSB + `ANM_OFFSET_W;
  localparam E_ROW_LSB = E_COL_LSB + `ANM_RANGE_W;
  localparam ENTRY_W = E_ROW_LSB + `ANM_DOPPLER_W;

  // Entries between the list read and the output, at one cycle an entry
  localparam ENTRYQ_DEPTH = 16;
  localparam ENTRYQ_COUNT_W = 5;
  localparam FLIGHT_W = 6;

  // Entries read from the list and not yet started, one fetching and one behind
  localparam FRONT_W = 2;
  localparam [FRONT_W-1:0] FRONT_LIMIT = 2'd2;

  // Resolve pass states
  localparam PASS_W = 3;
  localparam [PASS_W-1:0] PASS_SCAN = 3'd0;
  localparam [PASS_W-1:0] PASS_SETTLE = 3'd1;
  localparam [PASS_W-1:0] PASS_ISSUE = 3'd2;
  localparam [PASS_W-1:0] PASS_DRAIN = 3'd3;
  localparam [PASS_W-1:0] PASS_END = 3'd4;
  localparam [PASS_W-1:0] PASS_DONE = 3'd5;

  // r/3 as (r*683)>>11 is exact for r < 1024
  localparam [`ANM_RANGE_W-1:0] THIRD_MUL = 10'd683;
  localparam THIRD_SHIFT = 11;

  integer l;
  integer b;
  integer k;

  // Job values
  reg smode_reg;
  reg [`ANM_NLOOK_W-1:0] looks_reg;
  reg [`ANM_RANGE_W-1:0] range_reg;
  reg [`ANM_FOLDS_W-1:0] folds_reg;
  reg [`ANM_RECCNT_W-1:0] cap_reg;
  reg [DV_W-1:0] doppler_reg;
  reg [LIMIT_W-1:0] accept_limit_reg;
  reg [`ANM_RHO_W-1:0] rho_reg[0:LOOKS-1];

  // Looks from the job's look count up are not resolved, so their products
  // and predictions are held for the whole job
  reg [LOOKS-1:0] look_on_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      smode_reg <= 1'b0;
      looks_reg <= {`ANM_NLOOK_W{1'b0}};
      range_reg <= {`ANM_RANGE_W{1'b0}};
      folds_reg <= {`ANM_FOLDS_W{1'b0}};
      cap_reg <= {`ANM_RECCNT_W{1'b0}};
      look_on_reg <= {LOOKS{1'b0}};
    end else if (job_clear) begin
      smode_reg <= job_cfg[`ANM_JOB_ST_MODE];
      looks_reg <= job_cfg[`ANM_JOB_LOOKS];
      range_reg <= job_cfg[`ANM_JOB_RANGE];
      folds_reg <= job_cfg[`ANM_JOB_ST_FOLDS];
      cap_reg   <= job_cfg[`ANM_JOB_CAP];
      for (l = 0; l < LOOKS; l = l + 1) begin
        look_on_reg[l] <= (l + 1 < job_cfg[`ANM_JOB_LOOKS]);
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // D is at most MAX_DOPPLER in a job that passed its checks
  wire [`ANM_DOPPLER_W-1:0] doppler_field = job_cfg[`ANM_JOB_DOPPLER];
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (job_clear) begin
      doppler_reg <= doppler_field[DV_W-1:0];
      accept_limit_reg <= {job_cfg[`ANM_JOB_ST_TAU], 11'd0};
      for (l = 0; l < LOOKS; l = l + 1) begin
        rho_reg[l] <= job_cfg[`ANM_JOB_ST_RHO(l+1)+:`ANM_RHO_W];
      end
    end
  end

  wire [HYP_W-1:0] last_hyp = {folds_reg, 1'b0};
  wire [DIFF_W-1:0] q_value = {{(DIFF_W - Q_W) {1'b0}}, doppler_reg, {FRAC_W{1'b0}}};
  wire [DIFF_W-1:0] q_double = {q_value[DIFF_W-2:0], 1'b0};
  wire [DIFF_W-1:0] q_triple = q_double + q_value;

  // Fold constants
  wire [K_TABLE_W-1:0] k_table;

  anm_dres_fold #(
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_fold (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_cfg    (job_cfg),
      .job_clear  (job_clear),
      .check_done (st_check_done),
      .alias_found(st_alias),
      .k_table    (k_table)
  );

  // Resolve pass control
  reg [PASS_W-1:0] pass_reg;
  reg [`ANM_RECCNT_W-1:0] entry_reg;
  reg [HYP_W-1:0] gap_reg;
  reg [FLIGHT_W-1:0] flight_reg;
  reg [FRONT_W-1:0] front_reg;

  wire [`ANM_RECCNT_W-1:0] list_count;
  wire store_busy;
  wire dr_out;
  wire fetch_busy;
  wire fetch_ready;
  wire flush = job_clear || unwind;
  wire scanning = smode_reg && (pass_reg == PASS_SCAN) && !unwind;
  wire issue = (pass_reg == PASS_ISSUE) && !unwind && (entry_reg != list_count) && det_room &&
               (front_reg != FRONT_LIMIT);
  // An entry starts only while gather has room, and its record reaches gather
  // within 30 cycles of the start, well inside the margin of det_room
  wire start = fetch_ready && (gap_reg == {HYP_W{1'b0}}) && det_room && !unwind;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      pass_reg <= PASS_SCAN;
    end else if (unwind) begin
      pass_reg <= PASS_DONE;
    end else begin
      case (pass_reg)
        PASS_SCAN: begin
          if (smode_reg && pk_frame_end) begin
            pass_reg <= PASS_SETTLE;
          end
        end
        // The frame's last cell is in the insert stages from the next cycle
        PASS_SETTLE: begin
          if (!store_busy) begin
            pass_reg <= PASS_ISSUE;
          end
        end
        PASS_ISSUE: begin
          if (entry_reg == list_count) begin
            pass_reg <= PASS_DRAIN;
          end
        end
        PASS_DRAIN: begin
          if (flight_reg == {FLIGHT_W{1'b0}}) begin
            pass_reg <= PASS_END;
          end
        end
        PASS_END: pass_reg <= PASS_DONE;
        default:  pass_reg <= pass_reg;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      entry_reg  <= {`ANM_RECCNT_W{1'b0}};
      gap_reg    <= {HYP_W{1'b0}};
      flight_reg <= {FLIGHT_W{1'b0}};
      front_reg  <= {FRONT_W{1'b0}};
    end else begin
      if (issue) begin
        entry_reg <= entry_reg + 1'b1;
      end
      if (start) begin
        gap_reg <= last_hyp;
      end else if (gap_reg != {HYP_W{1'b0}}) begin
        gap_reg <= gap_reg - 1'b1;
      end
      flight_reg <= flight_reg + {{(FLIGHT_W - 1) {1'b0}}, issue} -
                    {{(FLIGHT_W - 1) {1'b0}}, dr_out};
      front_reg <= front_reg + {{(FRONT_W - 1) {1'b0}}, issue} - {{(FRONT_W - 1) {1'b0}}, start};
    end
  end

  // Tables
  wire [ENTRY_W-1:0] list_rd_data;
  wire table_rd_en;
  wire [NEAR*BANK_ADDR_W-1:0] table_rd_addr;
  wire [LOOKS*NEAR*COUNT_W-1:0] table_rd_count;
  wire fetch_load;
  wire [INDEX_W-1:0] fetch_col;
  wire [LOOKS*NEAR*COUNT_W-1:0] fetch_count;
  wire [LOOKS*CANDS*D_W-1:0] fetch_d;
  wire [LOOKS*CANDS-1:0] fetch_valid;
  wire [LOOKS-1:0] cut_rd_en;
  wire [LOOKS*CUT_ADDR_W-1:0] cut_rd_addr;
  wire [LOOKS*WORD_W-1:0] cut_rd_data;

  wire [ENTRY_W-1:0] pk_entry = {
    pk_row,
    pk_col,
    pk_roff,
    pk_doff,
    pk_snr,
    pk_mask,
    pk_blank,
    pk_noise_zero,
    pk_cut_zero,
    pk_cut[WORD_W-1:0]
  };

  anm_dres_store #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER),
      .MAX_CAP    (MAX_CAP),
      .ENTRY_W    (ENTRY_W)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .cap           (cap_reg),
      .ins_valid     (pk_valid && scanning),
      .ins_det       (pk_det),
      .ins_row       (pk_row),
      .ins_col       (pk_col),
      .ins_entry     (pk_entry),
      .ins_cut       (pk_cut[`ANM_LOOK_BUS_W-1:WORD_W]),
      .list_count    (list_count),
      .list_overflow (list_overflow),
      .table_overflow(table_overflow),
      .busy          (store_busy),
      .list_rd_en    (issue),
      .list_rd_addr  (entry_reg[LIST_ADDR_W-1:0]),
      .list_rd_data  (list_rd_data),
      .table_rd_en   (table_rd_en),
      .table_rd_addr (table_rd_addr),
      .table_rd_count(table_rd_count),
      .fetch_clear   (flush),
      .fetch_load    (fetch_load),
      .fetch_release (start),
      .fetch_col     (fetch_col),
      .fetch_count   (fetch_count),
      .fetch_busy    (fetch_busy),
      .fetch_ready   (fetch_ready),
      .fetch_d       (fetch_d),
      .fetch_valid   (fetch_valid),
      .cut_rd_en     (cut_rd_en),
      .cut_rd_addr   (cut_rd_addr),
      .cut_rd_data   (cut_rd_data)
  );

  // Entry queue, list words waiting for their result
  wire entryq_out_valid;
  wire [ENTRY_W-1:0] entryq_out_data;
  wire fin_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  // The queue never fills, the checker asserts it
  wire entryq_in_ready;
  wire [ENTRYQ_COUNT_W-1:0] entryq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  reg s1_valid_reg;

  anm_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (ENTRYQ_DEPTH),
      .COUNT_W(ENTRYQ_COUNT_W)
  ) u_entryq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (s1_valid_reg),
      .in_ready (entryq_in_ready),
      .in_data  (list_rd_data),
      .out_valid(entryq_out_valid),
      .out_ready(fin_valid),
      .out_data (entryq_out_data),
      .count    (entryq_count)
  );

  // Front stages: list read, r/3 and d0*rho, then r mod 3 and the base
  // positions, then the count reads, then the wait for the fetch
  reg s2_valid_reg;
  reg s3_valid_reg;
  reg s4_valid_reg;
  reg s5_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      s1_valid_reg <= 1'b0;
      s2_valid_reg <= 1'b0;
      s3_valid_reg <= 1'b0;
      s4_valid_reg <= 1'b0;
      s5_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= issue;
      s2_valid_reg <= s1_valid_reg;
      s3_valid_reg <= s2_valid_reg;
      s4_valid_reg <= s3_valid_reg;
      if (s4_valid_reg) begin
        s5_valid_reg <= 1'b1;
      end else if (fetch_load) begin
        s5_valid_reg <= 1'b0;
      end
    end
  end

  reg [D_W-1:0] s2_row_reg;
  reg [INDEX_W-1:0] s2_col_reg;
  reg [LOOKS-1:0] s2_part_reg;

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      s2_row_reg <= list_rd_data[E_ROW_LSB+:D_W];
      s2_col_reg <= list_rd_data[E_COL_LSB+:INDEX_W];
      for (l = 0; l < LOOKS; l = l + 1) begin
        s2_part_reg[l] <= (l + 1 < looks_reg) && !list_rd_data[E_BLANK_LSB+l+1];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the quotient bits of the product are used
  wire [2*`ANM_RANGE_W-1:0] third_product = {{(`ANM_RANGE_W - INDEX_W) {1'b0}}, s2_col_reg} *
                                            THIRD_MUL;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [INDEX_W-1:0] s3_col_reg;
  reg [BANK_ADDR_W-1:0] s3_third_reg;
  reg [LOOKS-1:0] s3_part_reg;
  reg [PROD_W-1:0] s3_prod_reg[0:LOOKS-1];

  always @(posedge clk) begin
    if (s2_valid_reg) begin
      s3_col_reg   <= s2_col_reg;
      s3_third_reg <= third_product[THIRD_SHIFT+:BANK_ADDR_W];
      s3_part_reg  <= s2_part_reg;
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (s2_valid_reg && look_on_reg[l]) begin
        s3_prod_reg[l] <= s2_row_reg * rho_reg[l];
      end
    end
  end

  // d0*rho is below 4Q, so the base is one of four differences
  wire [INDEX_W+1:0] s3_three_third = {1'b0, s3_third_reg, 1'b0} + {2'b00, s3_third_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  // The remainder is below 3
  wire [INDEX_W+1:0] s3_rest = {2'b00, s3_col_reg} - s3_three_third;
  /* verilator lint_on UNUSEDSIGNAL */

  reg [DIFF_W-1:0] diff_one[0:LOOKS-1];
  reg [DIFF_W-1:0] diff_two[0:LOOKS-1];
  reg [DIFF_W-1:0] diff_three[0:LOOKS-1];
  reg [POS_W-1:0] base[0:LOOKS-1];
  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      diff_one[l]   = {1'b0, s3_prod_reg[l]} - q_value;
      diff_two[l]   = {1'b0, s3_prod_reg[l]} - q_double;
      diff_three[l] = {1'b0, s3_prod_reg[l]} - q_triple;
      if (!diff_three[l][PROD_W]) begin
        base[l] = diff_three[l][POS_W-1:0];
      end else if (!diff_two[l][PROD_W]) begin
        base[l] = diff_two[l][POS_W-1:0];
      end else if (!diff_one[l][PROD_W]) begin
        base[l] = diff_one[l][POS_W-1:0];
      end else begin
        base[l] = s3_prod_reg[l][POS_W-1:0];
      end
    end
  end

  reg [1:0] s4_bank_reg;
  reg [BANK_ADDR_W-1:0] s4_third_reg;
  reg s4_has_prev_reg;
  reg s4_has_next_reg;
  reg [LOOKS-1:0] s4_part_reg;
  reg [LOOKS*POS_W-1:0] s4_base_reg;

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_bank_reg <= s3_rest[1:0];
      s4_third_reg <= s3_third_reg;
      s4_has_prev_reg <= (s3_col_reg != {INDEX_W{1'b0}});
      s4_has_next_reg <= ({{(`ANM_RANGE_W + 1 - INDEX_W) {1'b0}}, s3_col_reg} + 1'b1 <
                          {1'b0, range_reg});
      s4_part_reg <= s3_part_reg;
      for (l = 0; l < LOOKS; l = l + 1) begin
        s4_base_reg[l*POS_W+:POS_W] <= base[l];
      end
    end
  end

  // Bank b holds the one range of r-1, r and r+1 with that remainder
  reg [BANK_ADDR_W-1:0] bank_addr[0:NEAR-1];
  reg [NEAR-1:0] bank_in_map;
  wire [1:0] s4_next_bank = (s4_bank_reg == 2'd2) ? 2'd0 : s4_bank_reg + 1'b1;
  always @(*) begin
    for (b = 0; b < NEAR; b = b + 1) begin
      if (b[1:0] == s4_bank_reg) begin
        bank_in_map[b] = 1'b1;
        bank_addr[b]   = s4_third_reg;
      end else if (b[1:0] == s4_next_bank) begin
        bank_in_map[b] = s4_has_next_reg;
        bank_addr[b]   = (s4_bank_reg == 2'd2) ? s4_third_reg + 1'b1 : s4_third_reg;
      end else begin
        bank_in_map[b] = s4_has_prev_reg;
        bank_addr[b]   = (s4_bank_reg == 2'd0) ? s4_third_reg - 1'b1 : s4_third_reg;
      end
      if (!bank_in_map[b]) begin
        bank_addr[b] = {BANK_ADDR_W{1'b0}};
      end
    end
  end

  assign table_rd_en   = s4_valid_reg;
  assign table_rd_addr = {bank_addr[2], bank_addr[1], bank_addr[0]};

  // Entry waiting for the fetch, with its counts of r-1, r and r+1
  reg [1:0] s5_bank_reg;
  reg [NEAR-1:0] s5_in_map_reg;
  reg [INDEX_W-1:0] s5_col_reg;
  reg [LOOKS-1:0] s5_part_reg;
  reg [LOOKS*POS_W-1:0] s5_base_reg;
  reg [INDEX_W-1:0] s4_col_reg;

  always @(posedge clk) begin
    if (s3_valid_reg) begin
      s4_col_reg <= s3_col_reg;
    end
  end

  always @(posedge clk) begin
    if (s4_valid_reg) begin
      s5_bank_reg   <= s4_bank_reg;
      s5_in_map_reg <= {s4_has_next_reg, 1'b1, s4_has_prev_reg};
      s5_col_reg    <= s4_col_reg;
      s5_part_reg   <= s4_part_reg;
      s5_base_reg   <= s4_base_reg;
    end
  end

  // Counts in range order r-1, r, r+1, none for a look that takes no part
  reg [1:0] pos_bank[0:NEAR-1];
  reg [COUNT_W-1:0] pos_count;
  reg [LOOKS*NEAR*COUNT_W-1:0] near_count;
  always @(*) begin
    pos_bank[0] = (s5_bank_reg == 2'd0) ? 2'd2 : s5_bank_reg - 1'b1;
    pos_bank[1] = s5_bank_reg;
    pos_bank[2] = (s5_bank_reg == 2'd2) ? 2'd0 : s5_bank_reg + 1'b1;
    for (l = 0; l < LOOKS; l = l + 1) begin
      for (b = 0; b < NEAR; b = b + 1) begin
        case (pos_bank[b])
          2'd0:    pos_count = table_rd_count[(l*NEAR)*COUNT_W+:COUNT_W];
          2'd1:    pos_count = table_rd_count[(l*NEAR+1)*COUNT_W+:COUNT_W];
          default: pos_count = table_rd_count[(l*NEAR+2)*COUNT_W+:COUNT_W];
        endcase
        near_count[(l*NEAR+b)*COUNT_W+:COUNT_W] = (s5_in_map_reg[b] && s5_part_reg[l]) ? pos_count :
                                                                                       {COUNT_W{1'b0}};
      end
    end
  end

  // The fetch takes the waiting entry when it is free or its entry starts
  assign fetch_load  = s5_valid_reg && (!fetch_busy || start);
  assign fetch_col   = s5_col_reg;
  assign fetch_count = near_count;

  reg [LOOKS-1:0] fetch_part_reg;
  reg [LOOKS*POS_W-1:0] fetch_base_reg;

  always @(posedge clk) begin
    if (fetch_load) begin
      fetch_part_reg <= s5_part_reg;
      fetch_base_reg <= s5_base_reg;
    end
  end

  // The buffer holds the started entry's candidates for three more cycles,
  // so they are taken in the next cycle with the valid bits kept here
  reg cand_load_reg;
  reg [LOOKS*CANDS-1:0] cand_valid_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      cand_load_reg <= 1'b0;
    end else begin
      cand_load_reg <= start;
    end
  end

  always @(posedge clk) begin
    if (start) begin
      cand_valid_reg <= fetch_valid;
    end
  end

  reg [LOOKS*CANDS*D_W-1:0] cand_d;
  always @(*) begin
    for (k = 0; k < LOOKS * CANDS; k = k + 1) begin
      cand_d[k*D_W+:D_W] = cand_valid_reg[k] ? fetch_d[k*D_W+:D_W] : {D_W{1'b0}};
    end
  end

  // Hypotheses
  wire [`ANM_ST_STATE_W-1:0] fin_state;
  wire [`ANM_NACC_W-1:0] fin_nacc;
  wire [`ANM_FOLD_W-1:0] fin_fold;
  wire [LOOKS-1:0] fin_matched;
  wire [LOOKS*D_W-1:0] fin_match_d;
  wire [LOOKS*`ANM_STEP_W-1:0] fin_match_step;
  wire [LOOKS*SLOT_W-1:0] fin_match_slot;

  anm_dres_match #(
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_match (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .doppler       (doppler_reg),
      .accept_limit  (accept_limit_reg),
      .last_hyp      (last_hyp),
      .look_on       (look_on_reg),
      .k_table       (k_table),
      .start         (start),
      .start_base    (fetch_base_reg),
      .start_part    (fetch_part_reg),
      .cand_load     (cand_load_reg),
      .cand_d        (cand_d),
      .cand_valid    (cand_valid_reg),
      .fin_valid     (fin_valid),
      .fin_state     (fin_state),
      .fin_nacc      (fin_nacc),
      .fin_fold      (fin_fold),
      .fin_matched   (fin_matched),
      .fin_match_d   (fin_match_d),
      .fin_match_step(fin_match_step),
      .fin_match_slot(fin_match_slot)
  );

  // Matched CUT reads at {r + step, slot}
  wire [INDEX_W-1:0] out_col = entryq_out_data[E_COL_LSB+:INDEX_W];

  genvar g;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_cut
      wire [`ANM_STEP_W-1:0] step = fin_match_step[g*`ANM_STEP_W+:`ANM_STEP_W];
      wire [INDEX_W-1:0] cell_col = out_col + {{(INDEX_W - `ANM_STEP_W) {step[`ANM_STEP_W-1]}}, step};
      assign cut_rd_en[g] = fin_valid && fin_matched[g];
      assign cut_rd_addr[g*CUT_ADDR_W+:CUT_ADDR_W] = {cell_col, fin_match_slot[g*SLOT_W+:SLOT_W]};
    end
  endgenerate

  // Output stages
  reg o1_valid_reg;
  reg [ENTRY_W-1:0] o1_entry_reg;
  reg [`ANM_ST_STATE_W-1:0] o1_state_reg;
  reg [`ANM_NACC_W-1:0] o1_nacc_reg;
  reg [`ANM_FOLD_W-1:0] o1_fold_reg;
  reg [LOOKS-1:0] o1_matched_reg;
  reg [LOOKS*D_W-1:0] o1_match_d_reg;
  reg [LOOKS*`ANM_STEP_W-1:0] o1_match_step_reg;

  reg out_valid_reg;
  reg [ENTRY_W-1:0] out_entry_reg;
  reg [`ANM_ST_STATE_W-1:0] out_state_reg;
  reg [`ANM_NACC_W-1:0] out_nacc_reg;
  reg [`ANM_FOLD_W-1:0] out_fold_reg;
  reg [LOOKS-1:0] out_matched_reg;
  reg [LOOKS*`ANM_MATCH_D_W-1:0] out_match_d_reg;
  reg [LOOKS*`ANM_STEP_W-1:0] out_match_step_reg;
  reg [LOOKS*WORD_W-1:0] out_cut_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      o1_valid_reg  <= 1'b0;
      out_valid_reg <= 1'b0;
    end else begin
      o1_valid_reg  <= fin_valid && entryq_out_valid;
      out_valid_reg <= o1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (fin_valid) begin
      o1_entry_reg      <= entryq_out_data;
      o1_state_reg      <= fin_state;
      o1_nacc_reg       <= fin_nacc;
      o1_fold_reg       <= fin_fold;
      o1_matched_reg    <= fin_matched;
      o1_match_d_reg    <= fin_match_d;
      o1_match_step_reg <= fin_match_step;
    end
  end

  always @(posedge clk) begin
    if (o1_valid_reg) begin
      out_entry_reg      <= o1_entry_reg;
      out_state_reg      <= o1_state_reg;
      out_nacc_reg       <= o1_nacc_reg;
      out_fold_reg       <= o1_fold_reg;
      out_matched_reg    <= o1_matched_reg;
      out_match_step_reg <= o1_match_step_reg;
      for (l = 0; l < LOOKS; l = l + 1) begin
        out_match_d_reg[l*`ANM_MATCH_D_W+:`ANM_MATCH_D_W] <= {
          {(`ANM_MATCH_D_W - D_W) {1'b0}}, o1_match_d_reg[l*D_W+:D_W]
        };
        out_cut_reg[l*WORD_W+:WORD_W] <= o1_matched_reg[l] ? cut_rd_data[l*WORD_W+:WORD_W] : {WORD_W{1'b0}};
      end
    end
  end

  assign dr_out = out_valid_reg;

  assign dr_valid = out_valid_reg && !unwind;
  assign dr_frame_end = (pass_reg == PASS_END) && !unwind;
  assign dr_row = out_entry_reg[E_ROW_LSB+:`ANM_DOPPLER_W];
  assign dr_col = out_entry_reg[E_COL_LSB+:`ANM_RANGE_W];
  assign dr_mask = out_entry_reg[E_MASK_LSB+:`ANM_MAX_LOOKS];
  assign dr_blank = out_entry_reg[E_BLANK_LSB+:`ANM_MAX_LOOKS];
  assign dr_npart = {{(`ANM_NLOOK_W - 1) {1'b0}}, 1'b1};
  assign dr_snr = out_entry_reg[E_SNR_LSB+:`ANM_SNR_W];
  assign dr_noise_zero = out_entry_reg[E_NOISE_ZERO];
  assign dr_cut_zero = out_entry_reg[E_CUT_ZERO];
  assign dr_roff = out_entry_reg[E_ROFF_LSB+:`ANM_OFFSET_W];
  assign dr_doff = out_entry_reg[E_DOFF_LSB+:`ANM_OFFSET_W];
  assign dr_cut = {out_cut_reg, out_entry_reg[E_CUT_LSB+:WORD_W]};
  assign dr_state = out_state_reg;
  assign dr_fold = out_fold_reg;
  assign dr_nacc = out_nacc_reg;
  assign dr_matched = out_matched_reg;
  assign dr_match_d = out_match_d_reg;
  assign dr_match_step = out_match_step_reg;

  assign idle = ((pass_reg == PASS_SCAN) || (pass_reg == PASS_DONE)) &&
                (flight_reg == {FLIGHT_W{1'b0}});

endmodule
