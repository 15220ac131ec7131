// Grid buffer ownership proof harness for anm_angle_cal

`include "anm_angle_defs.vh"

module anm_angle_cal_formal #(
    // REACH picks one reach goal and turns the properties off
    parameter int REACH      = 0,
    // STRENGTHEN adds the invariants that k-induction needs
    parameter int STRENGTHEN = 1
) (
    input logic clk,

    // Free stimulus
    input logic job_clear_in,
    input logic unwind_in,
    input logic cd_valid_in,
    input logic [`ANG_LMASK_W-1:0] cd_looks_in,
    input logic [`ANG_D_W-1:0] cd_doppler_in,
    input logic [`ANG_DOFF_W-1:0] cd_doff_in,
    input logic [`ANG_FOLD_W-1:0] cd_fold_in,
    input logic snap_valid_in,
    input logic [`ANM_DATA_W-1:0] snap_data_in,
    input logic [`ANG_CHAN_W-1:0] chan_entry_in,
    input logic [31:0] coef_in,
    input logic look_ready_in,
    input logic buf_free_in,
    input logic buf_free_id_in,
    input logic gr_en_in,
    input logic gr_buf_in,
    input logic [`ANG_EL_W-1:0] gr_row_in,
    input logic [`ANG_PAIR_W-1:0] gr_pair_in,

    // Job fields, used at job_clear only
    input logic comp_in,
    input logic [`ANG_LOG2_W-1:0] na_log2_in,
    input logic [`ANG_LOG2_W-1:0] ne_log2_in,
    input logic [`ANG_DSIZE_W-1:0] dsize_in,
    input logic [`ANG_SCALE_W-1:0] scale_in,
    input logic [`ANG_RHO_W-1:0] rho1_in,
    input logic [`ANG_RHO_W-1:0] rho2_in,
    input logic [`ANG_RHO_W-1:0] rho3_in
);

  localparam int CHANNELS = `ANG_CHANNELS;
  localparam int BEATS = `ANG_SNAP_BEATS;
  localparam int COUNT_W = 10;
  localparam int STAGES = 8;
  localparam int TAG_END = 3 + `ANG_EL_W + `ANG_PAIR_W;
  localparam int TAG_BUF = TAG_END - 1;
  localparam int INDEX_TOP = `ANG_EL_W + `ANG_PAIR_W + 1;

  // Buffer states as the harness sees them
  localparam logic [1:0] H_FREE = 2'd0;
  localparam logic [1:0] H_FILL = 2'd1;
  localparam logic [1:0] H_FULL = 2'd2;
  localparam logic [1:0] H_FFT = 2'd3;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  wire  job_clear = job_clear_in;

  // Unwind rises at any time and holds until the job_clear that ends it
  logic unwind_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      unwind_reg <= 1'b0;
    end else if (unwind_in) begin
      unwind_reg <= 1'b1;
    end
  end

  wire unwind = unwind_reg;

  // Job word: legal grids, any compensation settings, loaded at job_clear
  logic [`ANG_JOB_W-1:0] job_cfg;

  always_comb begin
    if (job_clear) begin
      assume (na_log2_in >= 3'd4 && na_log2_in <= 3'd7);
      assume (ne_log2_in <= 3'd3);
    end
  end

  // Reach runs take one job, Na = 16 and Ne = 1 without compensation
  if (REACH != 0) begin : g_reach_job
    always_comb begin
      job_cfg = '0;
      job_cfg[`ANG_JOB_NA_LOG2] = 3'd4;
    end
  end else begin : g_job
    always_ff @(posedge clk) begin
      if (job_clear) begin
        job_cfg <= '0;
        job_cfg[`ANG_JOB_COMP] <= comp_in;
        job_cfg[`ANG_JOB_NA_LOG2] <= na_log2_in;
        job_cfg[`ANG_JOB_NE_LOG2] <= ne_log2_in;
        job_cfg[`ANG_JOB_DSIZE] <= dsize_in;
        job_cfg[`ANG_JOB_SCALE] <= scale_in;
        job_cfg[`ANG_JOB_RHO1] <= rho1_in;
        job_cfg[`ANG_JOB_RHO2] <= rho2_in;
        job_cfg[`ANG_JOB_RHO3] <= rho3_in;
      end
    end
  end

  // Design
  wire  cd_ready;
  wire  snap_ready;
  wire  look_valid;
  wire  look_buf;
  wire  look_last;
  wire  idle;
  logic snap_last;

  anm_angle_cal dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_cfg       (job_cfg),
      .job_clear     (job_clear),
      .unwind        (unwind),
      .cd_valid      (cd_valid_in),
      .cd_ready      (cd_ready),
      .cd_looks      (cd_looks_in),
      .cd_doppler    (cd_doppler_in),
      .cd_doff       (cd_doff_in),
      .cd_fold       (cd_fold_in),
      .snap_valid    (snap_valid_in),
      .snap_ready    (snap_ready),
      .snap_data     (snap_data_in),
      .snap_last     (snap_last),
      .cal_chan_en   (),
      .cal_chan_index(),
      .cal_chan_entry(chan_entry_in),
      .cal_coef_en   (),
      .cal_coef_index(),
      .cal_coef      (coef_in),
      .look_valid    (look_valid),
      .look_ready    (look_ready_in),
      .look_buf      (look_buf),
      .look_last     (look_last),
      .buf_free      (buf_free_in),
      .buf_free_id   (buf_free_id_in),
      .gr_en         (gr_en_in),
      .gr_buf        (gr_buf_in),
      .gr_row        (gr_row_in),
      .gr_pair       (gr_pair_in),
      .gr_data0      (),
      .gr_data1      (),
      .idle          (idle)
  );

  // Handshake rules of the sources: an offer holds until it is taken, with
  // its payload. Descriptors name at least one look. snap_last marks every
  // 24th beat.
  logic cd_wait_reg;
  logic [`ANG_LMASK_W+`ANG_D_W+`ANG_DOFF_W+`ANG_FOLD_W-1:0] cd_held_reg;
  logic snap_wait_reg;
  logic [`ANM_DATA_W-1:0] snap_held_reg;
  logic [4:0] snap_beat_reg;

  wire [`ANG_LMASK_W+`ANG_D_W+`ANG_DOFF_W+`ANG_FOLD_W-1:0] cd_payload = {
    cd_looks_in, cd_doppler_in, cd_doff_in, cd_fold_in
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cd_wait_reg   <= 1'b0;
      snap_wait_reg <= 1'b0;
      snap_beat_reg <= '0;
    end else begin
      cd_wait_reg   <= cd_valid_in && !cd_ready;
      snap_wait_reg <= snap_valid_in && !snap_ready;
      if (snap_valid_in && snap_ready) begin
        snap_beat_reg <= snap_last ? 5'd0 : snap_beat_reg + 5'd1;
      end
    end
    cd_held_reg   <= cd_payload;
    snap_held_reg <= snap_data_in;
  end

  assign snap_last = (snap_beat_reg == 5'(BEATS - 1));

  always_comb begin
    if (rst_n) begin
      assume (!cd_valid_in || cd_looks_in != '0);
      assume (!cd_wait_reg || cd_valid_in);
      assume (!snap_wait_reg || snap_valid_in);
      if (REACH == 0) begin
        assume (!cd_wait_reg || cd_payload == cd_held_reg);
        assume (!snap_wait_reg || snap_data_in == snap_held_reg);
      end
    end
  end

  // Transform side: a buffer belongs to the transform from its look transfer
  // until its buf_free, and job_clear returns both. The transform frees and
  // reads only buffers it owns, and may drop them in unwind without a free.
  wire look_take = look_valid && look_ready_in;
  logic [1:0] fft_owns_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fft_owns_reg <= 2'b00;
    end else begin
      if (look_take) fft_owns_reg[look_buf] <= 1'b1;
      if (buf_free_in) fft_owns_reg[buf_free_id_in] <= 1'b0;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!buf_free_in || fft_owns_reg[buf_free_id_in]);
      assume (!gr_en_in || fft_owns_reg[gr_buf_in]);
    end
  end

  // Grid traffic seen at the RAMs and the written flags. RAM r holds buffer
  // r/2, azimuth half r%2.
  logic [3:0] ram_write;
  logic [3:0] ram_cal_read;
  logic [3:0] ram_fft_read;
  wire  [1:0] flag_write = dut.buf_write;
  wire  [1:0] flag_clear;

  for (genvar r = 0; r < 4; r++) begin : g_ram
    assign ram_write[r]    = dut.u_grid.g_ram[r].u_ram.wr_en;
    assign ram_cal_read[r] = dut.u_grid.g_ram[r].cal_read;
    assign ram_fft_read[r] = dut.u_grid.g_ram[r].fft_read;
  end

  for (genvar b = 0; b < 2; b++) begin : g_flag
    assign flag_clear[b] = dut.u_grid.g_flags[b].flag_clear;
  end

  wire [1:0] buf_ram_write = {|ram_write[3:2], |ram_write[1:0]};

  // Channel entries leaving the pipeline into the grid adder, one per
  // channel of the look, the last one marked
  wire entry = dut.u_grid.sum_valid_reg;
  wire entry_buf = dut.u_grid.sum_index_reg[INDEX_TOP];
  wire entry_end = dut.u_grid.sum_end_reg;

  // Buffer states: free after job_clear or the transform's free, filling
  // from the clear of a look start, full once all 192 channels of the look
  // have reached it, the transform's from its look transfer. unwind drops the
  // buffers cal holds.
  logic [1:0] state_reg[2];
  logic [COUNT_W-1:0] count_reg[2];

  for (genvar b = 0; b < 2; b++) begin : g_state
    wire entry_here = entry && (entry_buf == b);
    wire take_here = look_take && (look_buf == b);
    wire free_here = buf_free_in && (buf_free_id_in == b);

    always_ff @(posedge clk) begin
      if (!rst_n || job_clear) begin
        state_reg[b] <= H_FREE;
        count_reg[b] <= '0;
      end else if (unwind) begin
        if (state_reg[b] != H_FFT || free_here) state_reg[b] <= H_FREE;
      end else begin
        if (flag_clear[b]) begin
          state_reg[b] <= H_FILL;
          count_reg[b] <= '0;
        end
        if (entry_here) begin
          count_reg[b] <= count_reg[b] + 1'b1;
          if (entry_end) state_reg[b] <= H_FULL;
        end
        if (take_here) state_reg[b] <= H_FFT;
        if (free_here) state_reg[b] <= H_FREE;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n && REACH == 0) begin
      for (int b = 0; b < 2; b++) begin
        // Nothing is written to a buffer the transform owns
        assert (!(buf_ram_write[b] && fft_owns_reg[b]));
        assert (!(flag_write[b] && fft_owns_reg[b]));

        // Grid writes only while cal fills the buffer, and a clear only of
        // a free buffer
        assert (!buf_ram_write[b] || state_reg[b] == H_FILL);
        assert (!flag_write[b] || state_reg[b] == H_FILL ||
                (flag_clear[b] && state_reg[b] == H_FREE));
        assert (!flag_clear[b] || state_reg[b] == H_FREE);

        // Exactly 192 channels reach a buffer between its clear and its end
        if (entry && entry_buf == b) begin
          assert (state_reg[b] == H_FILL);
          assert (count_reg[b] < COUNT_W'(CHANNELS));
          assert (!entry_end || count_reg[b] == COUNT_W'(CHANNELS - 1));
        end
      end

      // A look is offered only in a buffer filled since its last release
      if (look_valid) begin
        assert (state_reg[look_buf] == H_FULL);
        assert (!fft_owns_reg[look_buf]);
      end
      assert (!unwind || !look_valid);

      // The transform's reads never share a RAM port with the fill
      assert ((ram_cal_read & ram_fft_read) == 4'd0);
    end
  end

  // Inductive strengthening. These hold in every reachable state and tie our
  // buffer states and channel counts to the unit's pipeline.
  logic [STAGES-1:0] stage_valid;
  logic [STAGES-1:0] stage_buf;
  logic [STAGES-1:0] stage_end;

  // Stage 0 is the youngest, stage 7 the grid adder
  assign stage_valid = {
    dut.u_grid.sum_valid_reg,
    dut.u_grid.rd_valid_reg,
    dut.u_channel.s6_valid_reg,
    dut.u_channel.s5_valid_reg,
    dut.u_channel.s4_valid_reg,
    dut.u_channel.s3_valid_reg,
    dut.u_channel.s2_valid_reg,
    dut.u_channel.s1_valid_reg
  };
  assign stage_buf = {
    dut.u_grid.sum_index_reg[INDEX_TOP],
    dut.u_grid.rd_index_reg[INDEX_TOP],
    dut.u_channel.s6_tag_reg[TAG_BUF],
    dut.u_channel.s5_tag_reg[TAG_BUF],
    dut.u_channel.s4_tag_reg[TAG_BUF],
    dut.u_channel.s3_tag_reg[TAG_BUF],
    dut.u_channel.s2_tag_reg[TAG_BUF],
    dut.u_channel.s1_buf_reg
  };
  assign stage_end = {
    dut.u_grid.sum_end_reg,
    dut.u_grid.rd_end_reg,
    dut.u_channel.s6_tag_reg[TAG_END],
    dut.u_channel.s5_tag_reg[TAG_END],
    dut.u_channel.s4_tag_reg[TAG_END],
    dut.u_channel.s3_tag_reg[TAG_END],
    dut.u_channel.s2_tag_reg[TAG_END],
    dut.u_channel.s1_end_reg
  };

  wire look_active = dut.look_active_reg;
  wire active_buf = dut.look_buf_reg;
  wire [COUNT_W-1:0] issued_now = {dut.beat_reg, 3'd0} + COUNT_W'(dut.lane_reg);

  always_comb begin
    if (rst_n && REACH == 0 && STRENGTHEN != 0) begin
      assert (!look_active || state_reg[active_buf] == H_FILL);
      assert (!look_active || dut.beat_reg < 5'(BEATS));

      for (int b = 0; b < 2; b++) begin
        logic [COUNT_W-1:0] in_flight;
        logic [COUNT_W-1:0] issued;
        logic end_seen;
        logic issuing;

        assert (dut.buf_state_reg[b] == state_reg[b]);
        assert (fft_owns_reg[b] == (state_reg[b] == H_FFT));

        issuing = look_active && active_buf == b;
        issued = issuing ? issued_now : COUNT_W'(CHANNELS);
        in_flight = '0;
        end_seen = 1'b0;
        for (int k = STAGES - 1; k >= 0; k--) begin
          if (stage_valid[k] && stage_buf[k] == b) begin
            in_flight = in_flight + 1'b1;
            assert (state_reg[b] == H_FILL);
            // The end entry of a look is its youngest
            assert (!end_seen);
            if (stage_end[k]) end_seen = 1'b1;
          end
        end

        if (state_reg[b] == H_FILL) begin
          assert (count_reg[b] <= issued && count_reg[b] + in_flight == issued);
          assert (end_seen == !issuing);
        end
      end
    end
  end

  // Reach goals, run as bounded checks that expect to fail
  logic [1:0] freed_reg;
  logic owned_unwind_reg;
  logic restarted_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      freed_reg <= 2'b00;
      owned_unwind_reg <= 1'b0;
      restarted_reg <= 1'b0;
    end else begin
      if (job_clear) begin
        freed_reg <= 2'b00;
      end else if (buf_free_in) begin
        freed_reg[buf_free_id_in] <= 1'b1;
      end
      if (unwind_in && !unwind && (fft_owns_reg != 2'b00) && look_active) begin
        owned_unwind_reg <= 1'b1;
      end
      if (job_clear && owned_unwind_reg) begin
        restarted_reg <= 1'b1;
      end
    end
  end

  // A buffer refilled after its free is offered while the transform holds
  // the other one; a write to one buffer while the transform reads the
  // other; after an unwind that found a buffer owned and a look filling, a
  // look of the next job is offered
  wire reach_reuse = look_take && freed_reg[look_buf] && fft_owns_reg[!look_buf];
  wire reach_overlap = gr_en_in && buf_ram_write[!gr_buf_in];
  wire reach_restart = look_take && restarted_reg;

  always_comb begin
    if (REACH != 0) begin
      assume (snap_valid_in && look_ready_in && cd_valid_in);
      assume (!gr_en_in || REACH == 2);
      assume (!buf_free_in || REACH == 1);
      assume (cd_looks_in == 4'b1111 && chan_entry_in == 15'h4000);
      assume (job_clear_in == (REACH == 3 && unwind));
      // The unwind of the restart goal comes as soon as the transform owns a
      // buffer while a look fills, which keeps the search short
      assume (unwind_in == (REACH == 3 && !owned_unwind_reg && !unwind &&
                            fft_owns_reg != 2'b00 && look_active));
    end
  end

  always_comb begin
    if (rst_n) begin
      case (REACH)
        1: r_reuse : assert (!reach_reuse);
        2: r_overlap : assert (!reach_overlap);
        3: r_restart : assert (!reach_restart);
        default: ;
      endcase
    end
  end

endmodule
