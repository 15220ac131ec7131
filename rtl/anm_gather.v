// Detection records and snapshot copies
//
// Detections below the cap wait in the detection queue. The issuer takes one
// at a time, forms each look's cube cell address with a shift-add, and asks
// for the snapshot write and the cube read, then the record write. The data
// path forwards snapshot beats to the writer in request order and appends
// each record beat, so the issuer can run a few detections ahead of the
// data. In stagger mode the detections are the resolved look-0 entries from
// dres, and a matched look takes its snapshot from its own matched cell.

`include "anm_defs.vh"

module anm_gather (
    input  wire                                         clk,
    input  wire                                         rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the look, cap, base and stride fields are used here
    input  wire [                  `ANM_JOB_BASE_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                                         job_stagger,
    input  wire                                         job_clear,
    input  wire                                         unwind,
    input  wire                                         pk_valid,
    input  wire                                         pk_frame_end,
    input  wire [                   `ANM_DOPPLER_W-1:0] pk_row,
    input  wire [                     `ANM_RANGE_W-1:0] pk_col,
    input  wire [                   `ANM_MAX_LOOKS-1:0] pk_mask,
    input  wire [                     `ANM_NLOOK_W-1:0] pk_npart,
    input  wire [                       `ANM_SNR_W-1:0] pk_snr,
    input  wire                                         pk_noise_zero,
    input  wire                                         pk_cut_zero,
    input  wire [                     `ANM_FUSED_W-1:0] pk_fp,
    input  wire [                    `ANM_OFFSET_W-1:0] pk_roff,
    input  wire [                    `ANM_OFFSET_W-1:0] pk_doff,
    input  wire [                  `ANM_LOOK_BUS_W-1:0] pk_cut,
    input  wire [                   `ANM_MAX_LOOKS-1:0] pk_blank,
    input  wire [                  `ANM_ST_STATE_W-1:0] pk_state,
    input  wire [                      `ANM_FOLD_W-1:0] pk_fold,
    input  wire [                      `ANM_NACC_W-1:0] pk_nacc,
    input  wire [                   `ANM_MAX_LOOKS-2:0] pk_matched,
    input  wire [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] pk_match_d,
    input  wire [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] pk_match_step,
    output wire                                         det_room,
    output wire                                         rd_cmd_valid,
    input  wire                                         rd_cmd_ready,
    output wire [                      `ANM_ADDR_W-1:0] rd_cmd_addr,
    output wire [                     `ANM_BEATS_W-1:0] rd_cmd_beats,
    input  wire                                         snap_valid,
    output wire                                         snap_ready,
    input  wire [                      `ANM_DATA_W-1:0] snap_data,
    /* verilator lint_off UNUSEDSIGNAL */
    // Snapshot runs are counted in beats, the checker compares the marker
    input  wire                                         snap_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                                         wr_req_valid,
    input  wire                                         wr_req_ready,
    output wire [                      `ANM_ADDR_W-1:0] wr_req_addr,
    output wire [                     `ANM_BEATS_W-1:0] wr_req_beats,
    output wire                                         wr_data_valid,
    input  wire                                         wr_data_ready,
    output wire [                      `ANM_DATA_W-1:0] wr_data,
    input  wire                                         wr_ack,
    output wire [                    `ANM_RECCNT_W-1:0] record_count,
    output wire                                         overflow,
    output wire                                         frame_done,
    output wire                                         idle
);

  // Detection fields, packed in this order
  localparam MATCH_LOOKS = `ANM_MAX_LOOKS - 1;
  localparam MATCH_D_W = MATCH_LOOKS * `ANM_MATCH_D_W;
  localparam MATCH_STEP_W = MATCH_LOOKS * `ANM_STEP_W;
  localparam STAGGER_W = `ANM_ST_STATE_W + `ANM_FOLD_W + `ANM_NACC_W + MATCH_LOOKS + MATCH_D_W +
                         MATCH_STEP_W;
  // The stagger fields share the bits of the fused power, which a stagger
  // record does not carry, so an entry fits four register-file columns
  localparam VARIANT_W = (STAGGER_W > `ANM_FUSED_W) ? STAGGER_W : `ANM_FUSED_W;
  localparam DET_W = `ANM_DOPPLER_W + `ANM_RANGE_W + 2 * `ANM_MAX_LOOKS + `ANM_NLOOK_W + `ANM_SNR_W +
                     2 + 2 * `ANM_OFFSET_W + `ANM_LOOK_BUS_W + VARIANT_W;
  localparam DET_COL_LSB = DET_W - `ANM_DOPPLER_W - `ANM_RANGE_W;
  localparam DET_MATCHED_LSB = MATCH_D_W + MATCH_STEP_W;
  localparam REC_MATCH_LSB = 3 * `ANM_WORD_W;

  localparam DETQ_DEPTH = `ANM_DETQ_DEPTH;
  localparam DETQ_COUNT_W = $clog2(DETQ_DEPTH + 4);
  localparam RECQ_DEPTH = 4;
  localparam RECQ_COUNT_W = 3;
  localparam [DETQ_COUNT_W-1:0] ROOM_LIMIT = DETQ_DEPTH - `ANM_PIPE_MAX - 4;

  localparam ITEM_W = 8;
  localparam BEAT_W = 5;
  localparam [BEAT_W-1:0] LAST_BEAT = `ANM_CELL_BEATS - 1;
  localparam [`ANM_BEATS_W-1:0] SNAP_BEATS = `ANM_CELL_BEATS;
  localparam [`ANM_BEATS_W-1:0] RECORD_BEATS = 1;
  localparam [`ANM_ADDR_W-1:0] SNAP_STEP = `ANM_CELL_BYTES;
  localparam [`ANM_ADDR_W-1:0] RECORD_STEP = `ANM_RECORD_BYTES;
  localparam [`ANM_NLOOK_W-1:0] ONE_LOOK = 1;

  // Issuer states
  localparam ISS_W = 3;
  localparam [ISS_W-1:0] ISS_IDLE = 3'd0;
  localparam [ISS_W-1:0] ISS_ADDR = 3'd1;
  localparam [ISS_W-1:0] ISS_WREQ = 3'd2;
  localparam [ISS_W-1:0] ISS_RCMD = 3'd3;
  localparam [ISS_W-1:0] ISS_REC = 3'd4;

  integer l;

  // Job values
  reg [`ANM_NLOOK_W-1:0] looks_reg;
  reg [`ANM_RECCNT_W-1:0] cap_reg;
  reg stagger_reg;
  always @(posedge clk) begin
    if (!rst_n) begin
      looks_reg   <= ONE_LOOK;
      cap_reg     <= {`ANM_RECCNT_W{1'b0}};
      stagger_reg <= 1'b0;
    end else if (job_clear) begin
      looks_reg   <= job_cfg[`ANM_JOB_LOOKS];
      cap_reg     <= job_cfg[`ANM_JOB_CAP];
      stagger_reg <= job_stagger;
    end
  end

  // Cap and detection queue
  reg [`ANM_RECCNT_W-1:0] kept_count_reg;
  reg overflow_reg;
  reg frame_end_seen_reg;
  reg det_room_reg;

  wire at_cap = (kept_count_reg == cap_reg);
  wire detq_in_valid = pk_valid && !unwind && !at_cap;
  /* verilator lint_off UNUSEDSIGNAL */
  // det_room keeps the queue from filling, and the checker asserts it
  wire detq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STAGGER_W-1:0] stagger_in = {
    pk_state, pk_fold, pk_nacc, pk_matched, pk_match_d, pk_match_step
  };
  wire [VARIANT_W-1:0] variant_in = stagger_reg ? {{(VARIANT_W - STAGGER_W) {1'b0}}, stagger_in} :
                                                  {{(VARIANT_W - `ANM_FUSED_W) {1'b0}}, pk_fp};
  wire [DET_W-1:0] detq_in_data = {
    pk_row,
    pk_col,
    pk_blank,
    pk_mask,
    pk_npart,
    pk_snr,
    pk_noise_zero,
    pk_cut_zero,
    pk_roff,
    pk_doff,
    pk_cut,
    variant_in
  };
  wire detq_out_valid;
  wire detq_out_ready;
  wire [DET_W-1:0] detq_out_data;
  wire [DETQ_COUNT_W-1:0] detq_count;

  anm_fifo #(
      .WIDTH  (DET_W),
      .DEPTH  (DETQ_DEPTH),
      .COUNT_W(DETQ_COUNT_W)
  ) u_detq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (detq_in_valid),
      .in_ready (detq_in_ready),
      .in_data  (detq_in_data),
      .out_valid(detq_out_valid),
      .out_ready(detq_out_ready),
      .out_data (detq_out_data),
      .count    (detq_count)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      kept_count_reg     <= {`ANM_RECCNT_W{1'b0}};
      overflow_reg       <= 1'b0;
      frame_end_seen_reg <= 1'b0;
      det_room_reg       <= 1'b0;
    end else begin
      if (detq_in_valid) begin
        kept_count_reg <= kept_count_reg + 1'b1;
      end
      if (pk_valid && !unwind && at_cap) begin
        overflow_reg <= 1'b1;
      end
      if (pk_frame_end) begin
        frame_end_seen_reg <= 1'b1;
      end
      det_room_reg <= (detq_count <= ROOM_LIMIT);
    end
  end

  // Record queue, one entry per detection the issuer has started
  wire recq_in_valid;
  wire recq_in_ready;
  wire recq_out_valid;
  wire recq_out_ready;
  wire [DET_W-1:0] recq_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  // The issuer looks only at in_ready
  wire [RECQ_COUNT_W-1:0] recq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (DET_W),
      .DEPTH  (RECQ_DEPTH),
      .COUNT_W(RECQ_COUNT_W)
  ) u_recq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (recq_in_valid),
      .in_ready (recq_in_ready),
      .in_data  (detq_out_data),
      .out_valid(recq_out_valid),
      .out_ready(recq_out_ready),
      .out_data (recq_out_data),
      .count    (recq_count)
  );

  // Issuer
  reg [ISS_W-1:0] iss_state_reg;
  reg [`ANM_LOOK_W-1:0] look_reg;
  reg [`ANM_DOPPLER_W-1:0] row_reg;
  reg [`ANM_RANGE_W-1:0] col_reg;
  reg [`ANM_DOPPLER_W-1:0] row_shift_reg;
  reg [`ANM_RANGE_W-1:0] col_shift_reg;
  reg [`ANM_ADDR_W-1:0] cell_addr_reg;
  reg [`ANM_ADDR_W-1:0] row_step_reg;
  reg [`ANM_ADDR_W-1:0] col_step_reg;
  reg [`ANM_ADDR_W-1:0] snap_addr_reg;
  reg [`ANM_ADDR_W-1:0] rec_addr_reg;
  reg [MATCH_LOOKS-1:0] matched_reg;
  reg [MATCH_D_W-1:0] match_d_reg;
  reg [MATCH_STEP_W-1:0] match_step_reg;

  wire start = (iss_state_reg == ISS_IDLE) && !unwind && detq_out_valid && recq_in_ready;
  assign detq_out_ready = start;
  assign recq_in_valid  = start;

  wire [`ANM_DOPPLER_W-1:0] start_row = detq_out_data[DET_W-1-:`ANM_DOPPLER_W];
  wire [`ANM_RANGE_W-1:0] start_col = detq_out_data[DET_COL_LSB+:`ANM_RANGE_W];
  wire [MATCH_LOOKS-1:0] start_matched = detq_out_data[DET_MATCHED_LSB+:MATCH_LOOKS];
  wire [MATCH_D_W-1:0] start_match_d = detq_out_data[MATCH_STEP_W+:MATCH_D_W];
  wire [MATCH_STEP_W-1:0] start_match_step = detq_out_data[MATCH_STEP_W-1:0];
  wire [`ANM_NLOOK_W-1:0] look_count = {1'b0, look_reg} + 1'b1;
  wire last_look = (look_count == looks_reg);
  wire [`ANM_LOOK_W-1:0] look_select = start ? {`ANM_LOOK_W{1'b0}} : look_reg + 1'b1;

  assign wr_req_valid = ((iss_state_reg == ISS_WREQ) || (iss_state_reg == ISS_REC)) && !unwind;
  assign wr_req_addr  = (iss_state_reg == ISS_REC) ? rec_addr_reg : snap_addr_reg;
  assign wr_req_beats = (iss_state_reg == ISS_REC) ? RECORD_BEATS : SNAP_BEATS;
  assign rd_cmd_valid = (iss_state_reg == ISS_RCMD) && !unwind;
  assign rd_cmd_addr  = cell_addr_reg;
  assign rd_cmd_beats = SNAP_BEATS;

  wire wr_req_fire = wr_req_valid && wr_req_ready;
  wire rd_cmd_fire = rd_cmd_valid && rd_cmd_ready;

  // Base and strides of the look the issuer starts next
  reg [`ANM_ADDR_W-1:0] look_base;
  reg [`ANM_STRIDE_W-1:0] look_row_stride;
  reg [`ANM_STRIDE_W-1:0] look_col_stride;
  always @(*) begin
    look_base       = job_cfg[`ANM_JOB_CUBE_BASE_LSB(0)+:`ANM_ADDR_W];
    look_row_stride = job_cfg[`ANM_JOB_DSTRIDE_LSB(0)+:`ANM_STRIDE_W];
    look_col_stride = job_cfg[`ANM_JOB_RSTRIDE_LSB(0)+:`ANM_STRIDE_W];
    for (l = 1; l < `ANM_MAX_LOOKS; l = l + 1) begin
      if (look_select == l[`ANM_LOOK_W-1:0]) begin
        look_base       = job_cfg[`ANM_JOB_CUBE_BASE_LSB(l)+:`ANM_ADDR_W];
        look_row_stride = job_cfg[`ANM_JOB_DSTRIDE_LSB(l)+:`ANM_STRIDE_W];
        look_col_stride = job_cfg[`ANM_JOB_RSTRIDE_LSB(l)+:`ANM_STRIDE_W];
      end
    end
  end

  // Cell of the look the issuer starts next. A later look of a stagger entry
  // uses its matched cell when it has one.
  reg look_matched;
  reg [`ANM_DOPPLER_W-1:0] look_row;
  reg [`ANM_RANGE_W-1:0] look_col;
  always @(*) begin
    look_matched = 1'b0;
    look_row = {1'b0, match_d_reg[0+:`ANM_MATCH_D_W]};
    look_col = col_reg + {{(`ANM_RANGE_W - `ANM_STEP_W) {match_step_reg[`ANM_STEP_W-1]}},
                          match_step_reg[0+:`ANM_STEP_W]};
    for (l = 1; l < `ANM_MAX_LOOKS; l = l + 1) begin
      if (look_select == l[`ANM_LOOK_W-1:0]) begin
        look_matched = stagger_reg && matched_reg[l-1];
        look_row = {1'b0, match_d_reg[(l-1)*`ANM_MATCH_D_W+:`ANM_MATCH_D_W]};
        look_col = col_reg + {{(`ANM_RANGE_W - `ANM_STEP_W) {match_step_reg[l*`ANM_STEP_W-1]}},
                              match_step_reg[(l-1)*`ANM_STEP_W+:`ANM_STEP_W]};
      end
    end
  end

  // Cell address, one bit of the row and column indices a cycle
  wire [`ANM_ADDR_W-1:0] row_term = row_shift_reg[0] ? row_step_reg : {`ANM_ADDR_W{1'b0}};
  wire [`ANM_ADDR_W-1:0] col_term = col_shift_reg[0] ? col_step_reg : {`ANM_ADDR_W{1'b0}};
  wire addr_done = (row_shift_reg == {`ANM_DOPPLER_W{1'b0}}) &&
                   (col_shift_reg == {`ANM_RANGE_W{1'b0}});
  wire load_look = start || ((iss_state_reg == ISS_RCMD) && rd_cmd_fire && !last_look);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      iss_state_reg <= ISS_IDLE;
      look_reg      <= {`ANM_LOOK_W{1'b0}};
    end else if (unwind) begin
      iss_state_reg <= ISS_IDLE;
    end else begin
      case (iss_state_reg)
        ISS_IDLE: begin
          if (start) begin
            iss_state_reg <= ISS_ADDR;
            look_reg      <= {`ANM_LOOK_W{1'b0}};
          end
        end
        ISS_ADDR: begin
          if (addr_done) begin
            iss_state_reg <= ISS_WREQ;
          end
        end
        ISS_WREQ: begin
          if (wr_req_fire) begin
            iss_state_reg <= ISS_RCMD;
          end
        end
        ISS_RCMD: begin
          if (rd_cmd_fire) begin
            if (last_look) begin
              iss_state_reg <= ISS_REC;
            end else begin
              iss_state_reg <= ISS_ADDR;
              look_reg      <= look_reg + 1'b1;
            end
          end
        end
        ISS_REC: begin
          if (wr_req_fire) begin
            iss_state_reg <= ISS_IDLE;
          end
        end
        default: begin
          iss_state_reg <= ISS_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (start) begin
      row_reg <= start_row;
      col_reg <= start_col;
    end
    if (start && stagger_reg) begin
      matched_reg <= start_matched;
      match_d_reg <= start_match_d;
      match_step_reg <= start_match_step;
    end
    if (load_look) begin
      row_shift_reg <= start ? start_row : look_matched ? look_row : row_reg;
      col_shift_reg <= start ? start_col : look_matched ? look_col : col_reg;
      cell_addr_reg <= look_base;
      row_step_reg  <= {{(`ANM_ADDR_W - `ANM_STRIDE_W) {1'b0}}, look_row_stride};
      col_step_reg  <= {{(`ANM_ADDR_W - `ANM_STRIDE_W) {1'b0}}, look_col_stride};
    end else if ((iss_state_reg == ISS_ADDR) && !addr_done) begin
      cell_addr_reg <= cell_addr_reg + row_term + col_term;
      row_step_reg  <= {row_step_reg[`ANM_ADDR_W-2:0], 1'b0};
      col_step_reg  <= {col_step_reg[`ANM_ADDR_W-2:0], 1'b0};
      row_shift_reg <= {1'b0, row_shift_reg[`ANM_DOPPLER_W-1:1]};
      col_shift_reg <= {1'b0, col_shift_reg[`ANM_RANGE_W-1:1]};
    end
  end

  // Write addresses run on from the job's bases
  always @(posedge clk) begin
    if (!rst_n) begin
      snap_addr_reg <= {`ANM_ADDR_W{1'b0}};
      rec_addr_reg  <= {`ANM_ADDR_W{1'b0}};
    end else if (job_clear) begin
      snap_addr_reg <= job_cfg[`ANM_JOB_SNAP_BASE];
      rec_addr_reg  <= job_cfg[`ANM_JOB_REC_BASE];
    end else if (wr_req_fire) begin
      if (iss_state_reg == ISS_REC) begin
        rec_addr_reg <= rec_addr_reg + RECORD_STEP;
      end else begin
        snap_addr_reg <= snap_addr_reg + SNAP_STEP;
      end
    end
  end

  // Record beat of the oldest started detection
  wire [`ANM_DOPPLER_W-1:0] rec_row;
  wire [`ANM_RANGE_W-1:0] rec_col;
  wire [`ANM_MAX_LOOKS-1:0] rec_blank;
  wire [`ANM_MAX_LOOKS-1:0] rec_mask;
  wire [`ANM_NLOOK_W-1:0] rec_npart;
  wire [`ANM_SNR_W-1:0] rec_snr;
  wire rec_noise_zero;
  wire rec_cut_zero;
  wire [`ANM_FUSED_W-1:0] rec_fp;
  wire [VARIANT_W-1:0] rec_variant;
  wire [`ANM_OFFSET_W-1:0] rec_roff;
  wire [`ANM_OFFSET_W-1:0] rec_doff;
  wire [`ANM_LOOK_BUS_W-1:0] rec_cut;
  wire [`ANM_ST_STATE_W-1:0] rec_state;
  wire [`ANM_FOLD_W-1:0] rec_fold;
  wire [`ANM_NACC_W-1:0] rec_nacc;
  wire [MATCH_LOOKS-1:0] rec_matched;
  wire [MATCH_D_W-1:0] rec_match_d;
  wire [MATCH_STEP_W-1:0] rec_match_step;
  assign {rec_row, rec_col, rec_blank, rec_mask, rec_npart, rec_snr, rec_noise_zero, rec_cut_zero,
          rec_roff, rec_doff, rec_cut, rec_variant} = recq_out_data;
  assign rec_fp = rec_variant[`ANM_FUSED_W-1:0];
  assign {rec_state, rec_fold, rec_nacc, rec_matched, rec_match_d, rec_match_step} =
      rec_variant[STAGGER_W-1:0];

  reg [`ANM_MAX_LOOKS-1:0] look_used;
  reg [`ANM_DATA_W-1:0] record;
  always @(*) begin
    for (l = 0; l < `ANM_MAX_LOOKS; l = l + 1) begin
      look_used[l] = (l < looks_reg);
    end
    record = {`ANM_DATA_W{1'b0}};
    record[`ANM_REC_RANGE] = rec_col;
    record[`ANM_REC_DOPPLER] = rec_row;
    record[`ANM_REC_BLANK] = rec_blank & look_used;
    record[`ANM_REC_SNR] = rec_snr;
    record[`ANM_REC_MASK] = rec_mask & look_used;
    record[`ANM_REC_NPART] = rec_npart;
    record[`ANM_REC_NOISE_ZERO] = rec_noise_zero;
    record[`ANM_REC_CUT_ZERO] = rec_cut_zero;
    record[`ANM_REC_FP_HI] = rec_fp[`ANM_FUSED_W-1:`ANM_WORD_W];
    record[`ANM_REC_ROFF] = rec_roff;
    record[`ANM_REC_DOFF] = rec_doff;
    record[`ANM_REC_FP_LO] = rec_fp[`ANM_WORD_W-1:0];
    // Stagger fields replace the fused power
    if (stagger_reg) begin
      record[`ANM_REC_NACC] = rec_nacc;
      record[`ANM_REC_MATCHED] = rec_matched;
      record[`ANM_REC_NPART] = ONE_LOOK;
      record[`ANM_REC_STATE] = rec_state;
      record[`ANM_REC_FOLD] = rec_fold;
      record[`ANM_REC_MATCH] = {`ANM_WORD_W{1'b0}};
      for (l = 0; l < MATCH_LOOKS; l = l + 1) begin
        if (rec_matched[l]) begin
          record[REC_MATCH_LSB+l*`ANM_REC_MATCH_W+:`ANM_MATCH_D_W] =
              rec_match_d[l*`ANM_MATCH_D_W+:`ANM_MATCH_D_W];
          record[REC_MATCH_LSB+l*`ANM_REC_MATCH_W+`ANM_MATCH_D_W+:`ANM_STEP_W] =
              rec_match_step[l*`ANM_STEP_W+:`ANM_STEP_W];
        end
      end
    end
    for (l = 0; l < `ANM_MAX_LOOKS; l = l + 1) begin
      if (look_used[l]) begin
        record[`ANM_REC_CUT_LSB+l*`ANM_WORD_W+:`ANM_WORD_W] = rec_cut[l*`ANM_WORD_W+:`ANM_WORD_W];
      end
    end
  end

  // Write data. Items are the snapshots and records in request order, and
  // an item's beats go out only after its request was taken. During unwind
  // the writer still needs the beats of requests it took, so we send zero
  // beats for them.
  reg wd_valid_reg;
  reg [`ANM_DATA_W-1:0] wd_data_reg;
  reg [`ANM_NLOOK_W-1:0] dm_look_reg;
  reg [BEAT_W-1:0] dm_beat_reg;
  reg [ITEM_W-1:0] items_req_reg;
  reg [ITEM_W-1:0] items_done_reg;

  wire item_pending = (items_req_reg != items_done_reg);
  wire load_ok = !wd_valid_reg || wr_data_ready;
  wire record_phase = (dm_look_reg == looks_reg);
  wire beat_source = unwind || snap_valid;
  wire take_beat = load_ok && item_pending && !record_phase && beat_source;
  wire take_record = load_ok && item_pending && record_phase && recq_out_valid;
  wire item_end = take_record || (take_beat && (dm_beat_reg == LAST_BEAT));

  assign snap_ready = unwind || (load_ok && item_pending && !record_phase);
  assign recq_out_ready = take_record;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      wd_valid_reg   <= 1'b0;
      dm_look_reg    <= {`ANM_NLOOK_W{1'b0}};
      dm_beat_reg    <= {BEAT_W{1'b0}};
      items_req_reg  <= {ITEM_W{1'b0}};
      items_done_reg <= {ITEM_W{1'b0}};
    end else begin
      if (wr_req_fire) begin
        items_req_reg <= items_req_reg + 1'b1;
      end
      if (item_end) begin
        items_done_reg <= items_done_reg + 1'b1;
      end
      if (take_record) begin
        dm_look_reg <= {`ANM_NLOOK_W{1'b0}};
      end else if (take_beat) begin
        if (dm_beat_reg == LAST_BEAT) begin
          dm_beat_reg <= {BEAT_W{1'b0}};
          dm_look_reg <= dm_look_reg + 1'b1;
        end else begin
          dm_beat_reg <= dm_beat_reg + 1'b1;
        end
      end
      if (take_beat || take_record) begin
        wd_valid_reg <= 1'b1;
      end else if (wr_data_ready) begin
        wd_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (take_record) begin
      wd_data_reg <= record;
    end else if (take_beat) begin
      wd_data_reg <= unwind ? {`ANM_DATA_W{1'b0}} : snap_data;
    end
  end

  assign wr_data_valid = wd_valid_reg;
  assign wr_data = wd_data_reg;

  // Completion count. A detection counts once all of its write acks are
  // back, and they return in request order.
  reg [ `ANM_NLOOK_W-1:0] ack_look_reg;
  reg [`ANM_RECCNT_W-1:0] record_count_reg;
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ack_look_reg     <= {`ANM_NLOOK_W{1'b0}};
      record_count_reg <= {`ANM_RECCNT_W{1'b0}};
    end else if (wr_ack) begin
      if (ack_look_reg == looks_reg) begin
        ack_look_reg     <= {`ANM_NLOOK_W{1'b0}};
        record_count_reg <= record_count_reg + 1'b1;
      end else begin
        ack_look_reg <= ack_look_reg + 1'b1;
      end
    end
  end

  wire all_counted = (kept_count_reg == record_count_reg);
  wire quiet = (iss_state_reg == ISS_IDLE) && !item_pending && !wd_valid_reg;

  assign det_room = det_room_reg;
  assign record_count = record_count_reg;
  assign overflow = overflow_reg;
  assign frame_done = frame_end_seen_reg && all_counted;
  assign idle = unwind ? quiet : all_counted;

endmodule
