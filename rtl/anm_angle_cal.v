// Angle calibration unit
//
// We turn each look of a record into its Na x Ne grid. The phasors of the next
// look are formed while the channels of the current one flow, one a cycle,
// through the compensation and coefficient multiplies into a read-modify-write
// of a grid buffer. Looks take the two buffers in turn and are offered to the
// transform in the order they were filled.

`include "anm_angle_defs.vh"

module anm_angle_cal (
    input  wire                        clk,
    input  wire                        rst_n,
    // Only the compensation and grid fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `ANG_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        job_clear,
    input  wire                        unwind,
    input  wire                        cd_valid,
    output wire                        cd_ready,
    input  wire [    `ANG_LMASK_W-1:0] cd_looks,
    input  wire [        `ANG_D_W-1:0] cd_doppler,
    input  wire [     `ANG_DOFF_W-1:0] cd_doff,
    input  wire [     `ANG_FOLD_W-1:0] cd_fold,
    input  wire                        snap_valid,
    output wire                        snap_ready,
    input  wire [     `ANM_DATA_W-1:0] snap_data,
    // Beats are counted here, so the flag is only checked
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                        snap_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                        cal_chan_en,
    output wire [       `ANG_CH_W-1:0] cal_chan_index,
    input  wire [     `ANG_CHAN_W-1:0] cal_chan_entry,
    output wire                        cal_coef_en,
    output wire [ `ANG_COEF_IDX_W-1:0] cal_coef_index,
    input  wire [   2*`ANG_COEF_W-1:0] cal_coef,
    output wire                        look_valid,
    input  wire                        look_ready,
    output wire                        look_buf,
    output wire                        look_last,
    input  wire                        buf_free,
    input  wire                        buf_free_id,
    input  wire                        gr_en,
    input  wire                        gr_buf,
    input  wire [       `ANG_EL_W-1:0] gr_row,
    input  wire [     `ANG_PAIR_W-1:0] gr_pair,
    output wire [`ANG_GRID_CPLX_W-1:0] gr_data0,
    output wire [`ANG_GRID_CPLX_W-1:0] gr_data1,
    output wire                        idle
);

  localparam LANE_W = 3;
  localparam BEAT_W = 5;
  localparam CH_W = `ANG_CH_W;
  localparam COEF_IDX_W = `ANG_COEF_IDX_W;
  localparam LOOK_W = `ANG_LOOK_W;
  localparam SAMPLE_BITS = 2 * `ANG_SAMPLE_W;
  localparam [BEAT_W-1:0] LAST_BEAT = `ANG_SNAP_BEATS - 1;
  localparam [LANE_W-1:0] LAST_LANE = {LANE_W{1'b1}};

  // Buffer states
  localparam STATE_W = 2;
  localparam [STATE_W-1:0] B_FREE = 2'd0;
  localparam [STATE_W-1:0] B_FILL = 2'd1;
  localparam [STATE_W-1:0] B_READY = 2'd2;
  localparam [STATE_W-1:0] B_FFT = 2'd3;

  // unwind drops every look, beat and descriptor in the cycle it is first
  // seen, so idle is high from the second cycle of unwind on
  wire flush = job_clear || unwind;

  // Job values
  wire comp = job_cfg[`ANG_JOB_COMP];
  wire [`ANG_LOG2_W-1:0] na_log2 = job_cfg[`ANG_JOB_NA_LOG2];

  // Phasors
  wire next_valid;
  wire [LOOK_W-1:0] next_look;
  wire next_last;
  wire look_start;
  wire [`ANG_SLOT_W-1:0] slot;
  wire [`ANG_PHASOR_W-1:0] cosine;
  wire [`ANG_PHASOR_W-1:0] sine;
  wire phasor_idle;

  anm_angle_cal_phasor u_phasor (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (flush),
      .comp      (comp),
      .dsize     (job_cfg[`ANG_JOB_DSIZE]),
      .scale     (job_cfg[`ANG_JOB_SCALE]),
      .rho1      (job_cfg[`ANG_JOB_RHO1]),
      .rho2      (job_cfg[`ANG_JOB_RHO2]),
      .rho3      (job_cfg[`ANG_JOB_RHO3]),
      .cd_valid  (cd_valid),
      .cd_ready  (cd_ready),
      .cd_looks  (cd_looks),
      .cd_doppler(cd_doppler),
      .cd_doff   (cd_doff),
      .cd_fold   (cd_fold),
      .next_valid(next_valid),
      .next_look (next_look),
      .next_last (next_last),
      .start     (look_start),
      .slot      (slot),
      .cosine    (cosine),
      .sine      (sine),
      .idle      (phasor_idle)
  );

  // Buffer ownership
  reg [STATE_W-1:0] buf_state_reg[0:1];
  reg [1:0] buf_last_reg;
  reg fill_ptr_reg;
  reg offer_ptr_reg;
  wire grid_done;
  wire grid_done_buf;

  assign look_valid = (buf_state_reg[offer_ptr_reg] == B_READY) && !flush;
  assign look_buf   = offer_ptr_reg;
  assign look_last  = buf_last_reg[offer_ptr_reg];
  wire look_take = look_valid && look_ready;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buf
      localparam [0:0] BUF_ID = b;
      wire start_here = look_start && (fill_ptr_reg == BUF_ID);
      wire done_here = grid_done && (grid_done_buf == BUF_ID);
      wire take_here = look_take && (offer_ptr_reg == BUF_ID);
      wire free_here = buf_free && (buf_free_id == BUF_ID) && (buf_state_reg[b] == B_FFT);

      always @(posedge clk) begin
        if (!rst_n || job_clear) begin
          buf_state_reg[b] <= B_FREE;
        end else if (unwind) begin
          if (buf_state_reg[b] != B_FFT || free_here) begin
            buf_state_reg[b] <= B_FREE;
          end
        end else if (start_here) begin
          buf_state_reg[b] <= B_FILL;
        end else if (done_here) begin
          buf_state_reg[b] <= B_READY;
        end else if (take_here) begin
          buf_state_reg[b] <= B_FFT;
        end else if (free_here) begin
          buf_state_reg[b] <= B_FREE;
        end
      end

      always @(posedge clk) begin
        if (start_here) begin
          buf_last_reg[b] <= next_last;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      fill_ptr_reg  <= 1'b0;
      offer_ptr_reg <= 1'b0;
    end else begin
      if (look_start) begin
        fill_ptr_reg <= !fill_ptr_reg;
      end
      if (look_take) begin
        offer_ptr_reg <= !offer_ptr_reg;
      end
    end
  end

  // Snapshot beat
  reg beat_full_reg;
  reg [`ANM_DATA_W-1:0] beat_data_reg;
  reg look_active_reg;
  reg [LANE_W-1:0] lane_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [CH_W-1:0] channel_reg;
  reg [COEF_IDX_W-1:0] coef_index_reg;
  reg look_buf_reg;

  wire issue = look_active_reg && beat_full_reg && !flush;
  wire beat_done = issue && (lane_reg == LAST_LANE);
  wire look_end = beat_done && (beat_reg == LAST_BEAT);
  assign snap_ready = flush || !beat_full_reg || beat_done;
  wire beat_take = snap_valid && snap_ready && !flush;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_full_reg <= 1'b0;
    end else if (beat_take) begin
      beat_full_reg <= 1'b1;
    end else if (beat_done) begin
      beat_full_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (beat_take) begin
      beat_data_reg <= snap_data;
    end
  end

  // Look sequence
  assign look_start = !look_active_reg && next_valid &&
      (buf_state_reg[fill_ptr_reg] == B_FREE) && !flush;
  wire [COEF_IDX_W-1:0] look_base = {1'b0, next_look, 7'd0} + {2'b0, next_look, 6'd0};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      look_active_reg <= 1'b0;
    end else if (look_start) begin
      look_active_reg <= 1'b1;
    end else if (look_end) begin
      look_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (look_start) begin
      lane_reg       <= {LANE_W{1'b0}};
      beat_reg       <= {BEAT_W{1'b0}};
      channel_reg    <= {CH_W{1'b0}};
      coef_index_reg <= look_base;
      look_buf_reg   <= fill_ptr_reg;
    end else if (issue) begin
      lane_reg       <= lane_reg + 1'b1;
      channel_reg    <= channel_reg + 1'b1;
      coef_index_reg <= coef_index_reg + 1'b1;
      if (beat_done) begin
        beat_reg <= beat_reg + 1'b1;
      end
    end
  end

  // Channel reads and datapath
  assign cal_chan_en = issue;
  assign cal_chan_index = channel_reg;
  assign cal_coef_en = issue;
  assign cal_coef_index = coef_index_reg;

  wire [SAMPLE_BITS-1:0] sample = beat_data_reg[lane_reg*SAMPLE_BITS+:SAMPLE_BITS];

  wire acc_valid;
  wire acc_en;
  wire acc_buf;
  wire acc_half;
  wire [`ANG_EL_W-1:0] acc_row;
  wire [`ANG_PAIR_W-1:0] acc_pair;
  wire [`ANG_Y_W-1:0] acc_re;
  wire [`ANG_Y_W-1:0] acc_im;
  wire acc_end;
  wire channel_busy;

  anm_angle_cal_channel u_channel (
      .clk         (clk),
      .rst_n       (rst_n),
      .flush       (flush),
      .na_log2     (na_log2),
      .issue       (issue),
      .issue_sample(sample),
      .issue_end   (look_end),
      .issue_buf   (look_buf_reg),
      .chan_entry  (cal_chan_entry),
      .slot        (slot),
      .cosine      (cosine),
      .sine        (sine),
      .coef        (cal_coef),
      .acc_valid   (acc_valid),
      .acc_en      (acc_en),
      .acc_buf     (acc_buf),
      .acc_half    (acc_half),
      .acc_row     (acc_row),
      .acc_pair    (acc_pair),
      .acc_re      (acc_re),
      .acc_im      (acc_im),
      .acc_end     (acc_end),
      .busy        (channel_busy)
  );

  // Grid buffers
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] buf_write;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */
  wire grid_busy;

  anm_angle_cal_grid u_grid (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .clear    (look_start),
      .clear_buf(fill_ptr_reg),
      .acc_valid(acc_valid),
      .acc_en   (acc_en),
      .acc_buf  (acc_buf),
      .acc_half (acc_half),
      .acc_row  (acc_row),
      .acc_pair (acc_pair),
      .acc_re   (acc_re),
      .acc_im   (acc_im),
      .acc_end  (acc_end),
      .done     (grid_done),
      .done_buf (grid_done_buf),
      .gr_en    (gr_en),
      .gr_buf   (gr_buf),
      .gr_row   (gr_row),
      .gr_pair  (gr_pair),
      .gr_data0 (gr_data0),
      .gr_data1 (gr_data1),
      .buf_write(buf_write),
      .busy     (grid_busy)
  );

  // Buffers the transform holds count only outside unwind, because the
  // transform may drop its looks there without freeing them
  wire holds_look = (buf_state_reg[0] == B_FILL) || (buf_state_reg[0] == B_READY) ||
      (buf_state_reg[1] == B_FILL) || (buf_state_reg[1] == B_READY);
  wire fft_holds = (buf_state_reg[0] == B_FFT) || (buf_state_reg[1] == B_FFT);

  assign idle = phasor_idle && !look_active_reg && !beat_full_reg && !channel_busy &&
      !grid_busy && !holds_look && (!fft_holds || unwind);

endmodule
