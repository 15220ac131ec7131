// Two-dimensional FFT of the angle grids, two samples a cycle
//
// The azimuth pass reads a look's grid a pair a cycle through seven pipelined
// DIF stages, of which the last log2(Na) are used, into one of two transpose
// buffers. The elevation pass reads the other buffer column by column through
// three more stages and a column reorder into the output FIFO. A column starts
// only when the FIFO has room for all of it, so fo_ready can stall at any time.

`include "anm_angle_defs.vh"

module anm_angle_fft (
    input  wire                        clk,
    input  wire                        rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the grid sizes are used here
    input  wire [      `ANG_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        job_clear,
    input  wire                        unwind,
    input  wire                        look_valid,
    output wire                        look_ready,
    input  wire                        look_buf,
    input  wire                        look_last,
    output wire                        buf_free,
    output wire                        buf_free_id,
    output wire                        gr_en,
    output wire                        gr_buf,
    output wire [       `ANG_EL_W-1:0] gr_row,
    output wire [     `ANG_PAIR_W-1:0] gr_pair,
    input  wire [`ANG_GRID_CPLX_W-1:0] gr_data0,
    input  wire [`ANG_GRID_CPLX_W-1:0] gr_data1,
    output wire                        fo_valid,
    input  wire                        fo_ready,
    output wire [       `ANG_AZ_W-1:0] fo_az0,
    output wire [       `ANG_EL_W-1:0] fo_el0,
    output wire [      `ANG_FFT_W-1:0] fo_re0,
    output wire [      `ANG_FFT_W-1:0] fo_im0,
    output wire [       `ANG_AZ_W-1:0] fo_az1,
    output wire [       `ANG_EL_W-1:0] fo_el1,
    output wire [      `ANG_FFT_W-1:0] fo_re1,
    output wire [      `ANG_FFT_W-1:0] fo_im1,
    output wire                        fo_last,
    output wire                        fo_look_last,
    output wire                        fft_idle
);

  localparam W = `ANG_FFT_W;
  localparam CW = `ANG_FFT_CPLX_W;
  localparam GW = `ANG_GRID_W;
  localparam AZ_W = `ANG_AZ_W;
  localparam EL_W = `ANG_EL_W;
  localparam PAIR_W = `ANG_PAIR_W;
  localparam AZ_STAGES = 7;
  localparam EL_STAGES = 3;

  // Tags travel with the data: bit 0 valid, bit 1 look_last
  localparam TAG_W = 2;
  localparam TAG_VALID = 0;
  localparam TAG_LAST = 1;

  // Transpose buffers: two RAMs, each with both buffers, 512 words a buffer
  localparam TB_ADDR_W = 1 + EL_W + PAIR_W;
  localparam TB_DEPTH = 1 << TB_ADDR_W;

  // Output FIFO, one entry a transfer: {look_last, lane 1, lane 0}
  localparam FIFO_DEPTH = 32;
  localparam FIFO_COUNT_W = 6;
  localparam FIFO_W = 2 * CW + 1;
  localparam [FIFO_COUNT_W-1:0] FIFO_FULL_CREDIT = FIFO_DEPTH;

  wire clear = job_clear || unwind;
  wire one_row;

  // Job settings, registered every cycle; job_cfg is stable through the job
  wire [`ANG_LOG2_W-1:0] job_na_log2 = job_cfg[`ANG_JOB_NA_LOG2];
  wire [`ANG_LOG2_W-1:0] job_ne_log2 = job_cfg[`ANG_JOB_NE_LOG2];

  reg [`ANG_LOG2_W-1:0] na_log2_reg;
  reg [1:0] ne_log2_reg;
  reg [PAIR_W-1:0] pair_last_reg;
  reg [EL_W-1:0] row_last_reg;
  reg [AZ_STAGES-1:0] az_first_reg;
  reg [EL_STAGES-1:0] el_first_reg;
  reg [AZ_W-1:0] col_last_reg;
  reg [1:0] sub_last_reg;
  reg [EL_W-1:0] half_rows_reg;
  reg [FIFO_COUNT_W-1:0] col_credit_reg;
  reg reorder_reg;
  reg eight_reg;

  assign one_row = (ne_log2_reg == 2'd0);

  integer stage;

  // Each last index is a power of two less one. At the largest size the
  // shift leaves zero and the subtraction still gives all ones.
  always @(posedge clk) begin
    na_log2_reg   <= job_na_log2;
    ne_log2_reg   <= job_ne_log2[1:0];
    pair_last_reg <= (6'd1 << (job_na_log2 - 3'd1)) - 6'd1;
    row_last_reg  <= (3'd1 << job_ne_log2[1:0]) - 3'd1;
    for (stage = 0; stage < AZ_STAGES; stage = stage + 1) begin
      az_first_reg[stage] <= (stage[2:0] == 3'd7 - job_na_log2);
    end
    for (stage = 0; stage < EL_STAGES; stage = stage + 1) begin
      el_first_reg[stage] <= (job_ne_log2 != 3'd0) && (stage[2:0] == 3'd3 - job_ne_log2);
    end
    if (job_ne_log2 == 3'd0) begin
      col_last_reg   <= (7'd1 << (job_na_log2 - 3'd1)) - 7'd1;
      sub_last_reg   <= 2'd0;
      col_credit_reg <= 6'd1;
      half_rows_reg  <= 3'd0;
    end else begin
      col_last_reg   <= (7'd1 << job_na_log2) - 7'd1;
      sub_last_reg   <= (2'd1 << (job_ne_log2[1:0] - 2'd1)) - 2'd1;
      col_credit_reg <= 6'd1 << (job_ne_log2[1:0] - 2'd1);
      half_rows_reg  <= 3'd1 << (job_ne_log2[1:0] - 2'd1);
    end
    reorder_reg <= job_ne_log2[1];
    eight_reg   <= job_ne_log2[1] && job_ne_log2[0];
  end

  // Grid buffer ownership. A buffer is ours from its look transfer until
  // buf_free. The normal free comes in the cycle the last read data arrives;
  // in unwind we free what we own, one buffer a cycle.
  reg [1:0] owned_reg;
  reg [1:0] free_valid_reg;
  reg [1:0] free_id_reg;

  wire look_take = look_valid && look_ready;
  wire normal_free = free_valid_reg[1];
  wire unwind_free = unwind && (owned_reg != 2'b00);
  wire free_id = unwind ? !owned_reg[0] : free_id_reg[1];

  assign buf_free    = unwind ? unwind_free : normal_free;
  assign buf_free_id = free_id;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      owned_reg <= 2'b00;
    end else begin
      if (buf_free) begin
        owned_reg[free_id] <= 1'b0;
      end
      if (look_take) begin
        owned_reg[look_buf] <= 1'b1;
      end
    end
  end

  // Grid reads of the azimuth pass
  reg rd_active_reg;
  reg rd_buf_reg;
  reg rd_look_last_reg;
  reg [EL_W-1:0] rd_row_reg;
  reg [PAIR_W-1:0] rd_pair_reg;
  reg az_tb_ptr_reg;
  reg [1:0] tb_busy_reg;
  reg [1:0] tb_full_reg;
  reg [1:0] tb_last_reg;

  wire rd_row_end = (rd_pair_reg == pair_last_reg);
  wire rd_last = rd_active_reg && rd_row_end && (rd_row_reg == row_last_reg);
  wire el_done;
  wire el_ptr;
  wire tb_free = !tb_busy_reg[az_tb_ptr_reg] || (el_done && (el_ptr == az_tb_ptr_reg));
  wire az_take = look_take && !unwind;

  assign look_ready = unwind || ((!rd_active_reg || rd_last) && tb_free);

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      rd_active_reg <= 1'b0;
      rd_row_reg    <= {EL_W{1'b0}};
      rd_pair_reg   <= {PAIR_W{1'b0}};
      az_tb_ptr_reg <= 1'b0;
    end else if (az_take) begin
      rd_active_reg <= 1'b1;
      rd_row_reg    <= {EL_W{1'b0}};
      rd_pair_reg   <= {PAIR_W{1'b0}};
      az_tb_ptr_reg <= !az_tb_ptr_reg;
    end else if (rd_active_reg) begin
      rd_active_reg <= !rd_last;
      rd_pair_reg   <= rd_row_end ? {PAIR_W{1'b0}} : rd_pair_reg + 1'b1;
      if (rd_row_end) begin
        rd_row_reg <= rd_row_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (az_take) begin
      rd_buf_reg       <= look_buf;
      rd_look_last_reg <= look_last;
    end
  end

  assign gr_en   = rd_active_reg && !clear;
  assign gr_buf  = rd_buf_reg;
  assign gr_row  = rd_row_reg;
  assign gr_pair = rd_pair_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      free_valid_reg <= 2'b00;
    end else begin
      free_valid_reg <= {free_valid_reg[0], rd_last};
    end
    free_id_reg <= {free_id_reg[0], rd_buf_reg};
  end

  // Grid data, ANG_GRID_LAT cycles after the read, then a feed register
  reg [TAG_W-1:0] rd_tag_reg[0:`ANG_GRID_LAT-1];
  reg [TAG_W-1:0] az_feed_tag_reg;
  reg [CW-1:0] az_feed0_reg;
  reg [CW-1:0] az_feed1_reg;

  integer delay;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      for (delay = 0; delay < `ANG_GRID_LAT; delay = delay + 1) begin
        rd_tag_reg[delay] <= {TAG_W{1'b0}};
      end
      az_feed_tag_reg <= {TAG_W{1'b0}};
    end else begin
      rd_tag_reg[0] <= {rd_look_last_reg, gr_en};
      for (delay = 1; delay < `ANG_GRID_LAT; delay = delay + 1) begin
        rd_tag_reg[delay] <= rd_tag_reg[delay-1];
      end
      az_feed_tag_reg <= rd_tag_reg[`ANG_GRID_LAT-1];
    end
  end

  always @(posedge clk) begin
    az_feed0_reg <= {
      {(W - GW) {gr_data0[2*GW-1]}},
      gr_data0[2*GW-1:GW],
      {(W - GW) {gr_data0[GW-1]}},
      gr_data0[GW-1:0]
    };
    az_feed1_reg <= {
      {(W - GW) {gr_data1[2*GW-1]}},
      gr_data1[2*GW-1:GW],
      {(W - GW) {gr_data1[GW-1]}},
      gr_data1[GW-1:0]
    };
  end

  // Azimuth stages, halves 64 down to 1
  wire [TAG_W-1:0] az_tag[0:AZ_STAGES];
  wire [CW-1:0] az_data0[0:AZ_STAGES];
  wire [CW-1:0] az_data1[0:AZ_STAGES];

  assign az_tag[0]   = {TAG_W{1'b0}};
  assign az_data0[0] = {CW{1'b0}};
  assign az_data1[0] = {CW{1'b0}};

  genvar s;
  generate
    for (s = 0; s < AZ_STAGES; s = s + 1) begin : g_az
      anm_angle_fft_stage #(
          .HALF   (64 >> s),
          .COMMUTE(s != 0),
          .TAG_W  (TAG_W)
      ) u_stage (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .use_feed  (az_first_reg[s]),
          .feed_tag  (az_feed_tag_reg),
          .feed_data0(az_feed0_reg),
          .feed_data1(az_feed1_reg),
          .in_tag    (az_tag[s]),
          .in_data0  (az_data0[s]),
          .in_data1  (az_data1[s]),
          .out_tag   (az_tag[s+1]),
          .out_data0 (az_data0[s+1]),
          .out_data1 (az_data1[s+1])
      );
    end
  endgenerate

  // Transpose writes. Row e leaves as pairs (rev(m), rev(m) + Na/2), and
  // bin (e, a) sits in RAM a[n-1] ^ e[ne-1] (a[n-1] ^ a[0] for Ne = 1) at
  // {buffer, e, a mod Na/2}, so both the writes of a cycle and the reads of
  // a cycle meet different RAMs.
  wire [TAG_W-1:0] az_out_tag = az_tag[AZ_STAGES];
  wire az_out_valid = az_out_tag[TAG_VALID];

  reg [PAIR_W-1:0] wr_pair_reg;
  reg [EL_W-1:0] wr_row_reg;
  reg wr_ptr_reg;

  wire wr_row_end = (wr_pair_reg == pair_last_reg);
  wire wr_look_end = wr_row_end && (wr_row_reg == row_last_reg);
  wire [PAIR_W-1:0] wr_pair_reversed;
  wire [PAIR_W-1:0] wr_bin = wr_pair_reversed >> (3'd7 - na_log2_reg);
  wire wr_swap = one_row ? wr_bin[0] : ((wr_row_reg & half_rows_reg) != {EL_W{1'b0}});

  genvar b;
  generate
    for (b = 0; b < PAIR_W; b = b + 1) begin : g_reverse
      assign wr_pair_reversed[b] = wr_pair_reg[PAIR_W-1-b];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      wr_pair_reg <= {PAIR_W{1'b0}};
      wr_row_reg  <= {EL_W{1'b0}};
      wr_ptr_reg  <= 1'b0;
    end else if (az_out_valid) begin
      wr_pair_reg <= wr_row_end ? {PAIR_W{1'b0}} : wr_pair_reg + 1'b1;
      if (wr_row_end) begin
        wr_row_reg <= wr_look_end ? {EL_W{1'b0}} : wr_row_reg + 1'b1;
      end
      if (wr_look_end) begin
        wr_ptr_reg <= !wr_ptr_reg;
      end
    end
  end

  reg tw_en_reg;
  reg tw_end_reg;
  reg tw_ptr_reg;
  reg tw_last_reg;
  reg [TB_ADDR_W-1:0] tw_addr_reg;
  reg [CW-1:0] tw_data0_reg;
  reg [CW-1:0] tw_data1_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tw_en_reg  <= 1'b0;
      tw_end_reg <= 1'b0;
    end else begin
      tw_en_reg  <= az_out_valid;
      tw_end_reg <= az_out_valid && wr_look_end;
    end
    tw_ptr_reg   <= wr_ptr_reg;
    tw_last_reg  <= az_out_tag[TAG_LAST];
    tw_addr_reg  <= {wr_ptr_reg, wr_row_reg, wr_bin};
    tw_data0_reg <= wr_swap ? az_data1[AZ_STAGES] : az_data0[AZ_STAGES];
    tw_data1_reg <= wr_swap ? az_data0[AZ_STAGES] : az_data1[AZ_STAGES];
  end

  // Transpose buffer states: busy from the azimuth start until the last
  // elevation read, full from the last transpose write until the elevation
  // start
  wire el_start;
  wire [1:0] el_ptr_mask = el_ptr ? 2'b10 : 2'b01;
  wire [1:0] az_ptr_mask = az_tb_ptr_reg ? 2'b10 : 2'b01;
  wire [1:0] tw_ptr_mask = tw_ptr_reg ? 2'b10 : 2'b01;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      tb_busy_reg <= 2'b00;
      tb_full_reg <= 2'b00;
    end else begin
      tb_busy_reg <= (tb_busy_reg & ~(el_done ? el_ptr_mask : 2'b00)) |
          (az_take ? az_ptr_mask : 2'b00);
      tb_full_reg <= (tb_full_reg & ~(el_start ? el_ptr_mask : 2'b00)) |
          (tw_end_reg ? tw_ptr_mask : 2'b00);
    end
    if (tw_end_reg) begin
      tb_last_reg[tw_ptr_reg] <= tw_last_reg;
    end
  end

  // Elevation reads, a column of Ne/2 pairs (e, e + Ne/2) at a time, or for
  // Ne = 1 the pairs (2t, 2t+1) of row 0. A column starts only with FIFO
  // credit for all of it, and then runs without a gap.
  reg el_active_reg;
  reg el_ptr_reg;
  reg [AZ_W-1:0] el_col_reg;
  reg [1:0] el_sub_reg;
  reg [FIFO_COUNT_W-1:0] credit_reg;

  wire col_open = (el_sub_reg != 2'd0);
  wire credit_ok = (credit_reg >= col_credit_reg);
  wire col_start = !col_open && (el_active_reg || tb_full_reg[el_ptr_reg]) && credit_ok && !unwind;
  wire el_issue = (col_open && !unwind) || col_start;
  wire sub_end = (el_sub_reg == sub_last_reg);
  wire col_end = (el_col_reg == col_last_reg);

  assign el_ptr   = el_ptr_reg;
  assign el_start = col_start && !el_active_reg;
  assign el_done  = el_issue && sub_end && col_end;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      el_active_reg <= 1'b0;
      el_ptr_reg    <= 1'b0;
      el_col_reg    <= {AZ_W{1'b0}};
      el_sub_reg    <= 2'd0;
    end else if (el_issue) begin
      el_active_reg <= !el_done;
      el_sub_reg    <= sub_end ? 2'd0 : el_sub_reg + 2'd1;
      if (sub_end) begin
        el_col_reg <= col_end ? {AZ_W{1'b0}} : el_col_reg + 1'b1;
      end
      if (el_done) begin
        el_ptr_reg <= !el_ptr_reg;
      end
    end
  end

  // Read addresses of both lanes, and which RAM holds lane 0
  wire [AZ_W-1:0] el_bin0 = one_row ? {el_col_reg[AZ_W-2:0], 1'b0} : el_col_reg;
  wire [PAIR_W-1:0] el_low0 = el_bin0[PAIR_W-1:0] & pair_last_reg;
  wire [PAIR_W-1:0] el_low1 = one_row ? el_low0 + 1'b1 : el_low0;
  wire [EL_W-1:0] el_row0 = {1'b0, el_sub_reg};
  wire [EL_W-1:0] el_row1 = {1'b0, el_sub_reg} + half_rows_reg;
  wire el_swap = (el_bin0 >> (na_log2_reg - 3'd1)) != {AZ_W{1'b0}};
  wire [TB_ADDR_W-1:0] el_addr0 = {el_ptr_reg, el_row0, el_low0};
  wire [TB_ADDR_W-1:0] el_addr1 = {el_ptr_reg, el_row1, el_low1};

  wire [CW-1:0] tb_rd_data0;
  wire [CW-1:0] tb_rd_data1;

  anm_ram_1r1w #(
      .WIDTH (CW),
      .DEPTH (TB_DEPTH),
      .ADDR_W(TB_ADDR_W)
  ) u_transpose0 (
      .clk    (clk),
      .wr_en  (tw_en_reg),
      .wr_addr(tw_addr_reg),
      .wr_data(tw_data0_reg),
      .rd_en  (el_issue),
      .rd_addr(el_swap ? el_addr1 : el_addr0),
      .rd_data(tb_rd_data0)
  );

  anm_ram_1r1w #(
      .WIDTH (CW),
      .DEPTH (TB_DEPTH),
      .ADDR_W(TB_ADDR_W)
  ) u_transpose1 (
      .clk    (clk),
      .wr_en  (tw_en_reg),
      .wr_addr(tw_addr_reg),
      .wr_data(tw_data1_reg),
      .rd_en  (el_issue),
      .rd_addr(el_swap ? el_addr0 : el_addr1),
      .rd_data(tb_rd_data1)
  );

  // Elevation feed
  reg [TAG_W-1:0] el_rd_tag_reg;
  reg el_rd_swap_reg;
  reg [TAG_W-1:0] el_feed_tag_reg;
  reg [CW-1:0] el_feed0_reg;
  reg [CW-1:0] el_feed1_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      el_rd_tag_reg   <= {TAG_W{1'b0}};
      el_feed_tag_reg <= {TAG_W{1'b0}};
    end else begin
      el_rd_tag_reg   <= {tb_last_reg[el_ptr_reg], el_issue};
      el_feed_tag_reg <= el_rd_tag_reg;
    end
    el_rd_swap_reg <= el_swap;
    el_feed0_reg   <= el_rd_swap_reg ? tb_rd_data1 : tb_rd_data0;
    el_feed1_reg   <= el_rd_swap_reg ? tb_rd_data0 : tb_rd_data1;
  end

  // Elevation stages, halves 4 down to 1
  wire [TAG_W-1:0] el_tag[0:EL_STAGES];
  wire [CW-1:0] el_data0[0:EL_STAGES];
  wire [CW-1:0] el_data1[0:EL_STAGES];

  assign el_tag[0]   = {TAG_W{1'b0}};
  assign el_data0[0] = {CW{1'b0}};
  assign el_data1[0] = {CW{1'b0}};

  generate
    for (s = 0; s < EL_STAGES; s = s + 1) begin : g_el
      anm_angle_fft_stage #(
          .HALF   (4 >> s),
          .COMMUTE(s != 0),
          .TAG_W  (TAG_W)
      ) u_stage (
          .clk       (clk),
          .rst_n     (rst_n),
          .clear     (clear),
          .use_feed  (el_first_reg[s]),
          .feed_tag  (el_feed_tag_reg),
          .feed_data0(el_feed0_reg),
          .feed_data1(el_feed1_reg),
          .in_tag    (el_tag[s]),
          .in_data0  (el_data0[s]),
          .in_data1  (el_data1[s]),
          .out_tag   (el_tag[s+1]),
          .out_data0 (el_data0[s+1]),
          .out_data1 (el_data1[s+1])
      );
    end
  endgenerate

  // Column reorder for Ne = 4 and 8
  wire [TAG_W-1:0] ro_tag;
  wire [CW-1:0] ro_data0;
  wire [CW-1:0] ro_data1;

  anm_angle_fft_reorder #(
      .TAG_W(TAG_W)
  ) u_reorder (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .eight    (eight_reg),
      .in_tag   (reorder_reg ? el_tag[EL_STAGES] : {TAG_W{1'b0}}),
      .in_data0 (el_data0[EL_STAGES]),
      .in_data1 (el_data1[EL_STAGES]),
      .out_tag  (ro_tag),
      .out_data0(ro_data0),
      .out_data1(ro_data1)
  );

  // Output FIFO
  wire [TAG_W-1:0] push_tag = reorder_reg ? ro_tag : one_row ? el_feed_tag_reg : el_tag[EL_STAGES];
  wire [CW-1:0] push_data0 = reorder_reg ? ro_data0 : one_row ? el_feed0_reg : el_data0[EL_STAGES];
  wire [CW-1:0] push_data1 = reorder_reg ? ro_data1 : one_row ? el_feed1_reg : el_data1[EL_STAGES];

  wire fifo_valid;
  wire [FIFO_W-1:0] fifo_data;

  /* verilator lint_off UNUSEDSIGNAL */
  // Credit keeps the FIFO from overflowing; the checker watches in_ready
  wire fifo_ready;
  wire [FIFO_COUNT_W-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */
  reg fo_held_reg;

  // In unwind only a transfer already offered may complete, and the FIFO
  // empties once it has
  wire fo_take = fo_valid && fo_ready;
  wire out_clear = job_clear || (unwind && !(fo_valid && !fo_ready));

  anm_fifo #(
      .WIDTH  (FIFO_W),
      .DEPTH  (FIFO_DEPTH),
      .COUNT_W(FIFO_COUNT_W)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (out_clear),
      .in_valid (push_tag[TAG_VALID] && !unwind),
      .in_ready (fifo_ready),
      .in_data  ({push_tag[TAG_LAST], push_data1, push_data0}),
      .out_valid(fifo_valid),
      .out_ready(fo_take),
      .out_data (fifo_data),
      .count    (fifo_count)
  );

  assign fo_valid = fifo_valid && !job_clear && (!unwind || fo_held_reg);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      fo_held_reg <= 1'b0;
    end else begin
      fo_held_reg <= fo_valid && !fo_ready;
    end
  end

  // Credit: FIFO entries not yet promised to a column
  always @(posedge clk) begin
    if (!rst_n || clear) begin
      credit_reg <= FIFO_FULL_CREDIT;
    end else begin
      credit_reg <= credit_reg - (col_start ? col_credit_reg : {FIFO_COUNT_W{1'b0}}) +
          {{(FIFO_COUNT_W - 1) {1'b0}}, fo_take};
    end
  end

  // Bins of a transfer, counted as the elevation reads were
  reg [AZ_W-1:0] out_col_reg;
  reg [1:0] out_sub_reg;

  wire out_sub_end = (out_sub_reg == sub_last_reg);

  always @(posedge clk) begin
    if (!rst_n || out_clear) begin
      out_col_reg <= {AZ_W{1'b0}};
      out_sub_reg <= 2'd0;
    end else if (fo_take) begin
      out_sub_reg <= out_sub_end ? 2'd0 : out_sub_reg + 2'd1;
      if (out_sub_end) begin
        out_col_reg <= fo_last ? {AZ_W{1'b0}} : out_col_reg + 1'b1;
      end
    end
  end

  assign fo_last = out_sub_end && (out_col_reg == col_last_reg);
  assign fo_look_last = fifo_data[FIFO_W-1];
  assign fo_az0 = one_row ? {out_col_reg[AZ_W-2:0], 1'b0} : out_col_reg;
  assign fo_az1 = one_row ? {out_col_reg[AZ_W-2:0], 1'b1} : out_col_reg;
  assign fo_el0 = {out_sub_reg, 1'b0};
  assign fo_el1 = {out_sub_reg, !one_row};
  assign fo_re0 = fifo_data[W-1:0];
  assign fo_im0 = fifo_data[CW-1:W];
  assign fo_re1 = fifo_data[CW+W-1:CW];
  assign fo_im1 = fifo_data[2*CW-1:CW+W];

  // Looks taken and not yet out, for fft_idle
  reg [3:0] looks_reg;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      looks_reg <= 4'd0;
    end else begin
      looks_reg <= looks_reg + {3'd0, az_take} - {3'd0, fo_take && fo_last};
    end
  end

  // Unwind drops all in flight in its first cycle and frees the buffers we
  // own one a cycle, so fft_idle is high by the fourth cycle of unwind. Each
  // look cal hands over in unwind and each cycle peak holds back an offered
  // transfer adds a cycle.
  assign fft_idle = (looks_reg == 4'd0) && (owned_reg == 2'b00) && (free_valid_reg == 2'b00) &&
      !fifo_valid;

endmodule
