// Cube integrator
//
// We square the eight channels of every cube beat, add them in a pipelined
// tree and accumulate 24 beats into an exact 39-bit cell sum, which is then
// rounded once (shift, round half to even, clamp to 32 bits). Each word is
// queued and offered to rowbuf and to the map writer at the same time. A
// cell reserves its queue entry with its first beat, so the pipeline never
// stalls and cube_ready comes from registers only. In a blanking job rowbuf
// reads the maps back instead, so words go to the map writer alone.

`include "anm_defs.vh"

module anm_integ (
    input  wire                     clk,
    input  wire                     rst_n,
    // Only the mask, shift and interference mode fields are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     job_clear,
    input  wire                     unwind,
    input  wire                     cube_valid,
    output wire                     cube_ready,
    input  wire [  `ANM_DATA_W-1:0] cube_data,
    // The sink bit is checked, not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `ANM_RTAG_W-1:0] cube_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     cube_last,
    output wire                     rb_valid,
    input  wire                     rb_ready,
    output wire                     mw_valid,
    input  wire                     mw_ready,
    output wire [  `ANM_WORD_W-1:0] word,
    output wire [  `ANM_LOOK_W-1:0] word_look,
    output wire                     word_row_end,
    output wire [`ANM_SATCNT_W-1:0] sat_count,
    output wire                     idle
);

  localparam LANES = `ANM_LANES;
  localparam SAMPLE_W = `ANM_SAMPLE_W;
  localparam SQUARE_W = 2 * SAMPLE_W - 1;
  localparam POWER_W = `ANM_POWER_W;
  localparam PAIR_W = POWER_W + 1;
  localparam QUAD_W = POWER_W + 2;
  localparam BEAT_SUM_W = POWER_W + 3;
  localparam CELL_SUM_W = `ANM_CELLSUM_W;
  localparam WORD_W = `ANM_WORD_W;
  localparam SHIFT_W = 5;
  localparam BEAT_W = 5;
  localparam [BEAT_W-1:0] LAST_BEAT = `ANM_CELL_BEATS - 1;

  // Output queue, one entry a cell
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_COUNT_W = 3;
  localparam ENTRY_W = WORD_W + `ANM_LOOK_W + 1;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;

  wire flush = job_clear || unwind;

  // Job values
  // Padded to 32 beats so the beat-indexed select never leaves the vector
  wire [32*LANES-1:0] channel_mask = {
    {(32 * LANES - `ANM_CHANNELS) {1'b0}}, job_cfg[`ANM_JOB_CHMASK]
  };
  wire [SHIFT_W-1:0] shift = job_cfg[`ANM_JOB_SHIFT];
  wire blank = (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);

  reg [SHIFT_W-1:0] shift_reg;
  reg [CELL_SUM_W-1:0] guard_mask_reg;
  reg [CELL_SUM_W-1:0] sticky_mask_reg;
  reg blank_reg;

  wire [CELL_SUM_W-1:0] shift_unit = {{(CELL_SUM_W - 1) {1'b0}}, 1'b1} << shift;

  always @(posedge clk) begin
    if (!rst_n) begin
      shift_reg       <= {SHIFT_W{1'b0}};
      guard_mask_reg  <= {CELL_SUM_W{1'b0}};
      sticky_mask_reg <= {CELL_SUM_W{1'b0}};
      blank_reg       <= 1'b0;
    end else if (job_clear) begin
      shift_reg       <= shift;
      guard_mask_reg  <= shift_unit >> 1;
      sticky_mask_reg <= (shift_unit - 1'b1) >> 1;
      blank_reg       <= blank;
    end
  end

  // Beat acceptance and cell reservation
  reg [BEAT_W-1:0] beat_reg;
  reg [QUEUE_COUNT_W-1:0] reserved_reg;
  wire retire;

  wire cell_start = (beat_reg == {BEAT_W{1'b0}});
  wire cell_end = (beat_reg == LAST_BEAT);
  assign cube_ready = !flush && (!cell_start || (reserved_reg != QUEUE_FULL));
  wire beat_fire = cube_valid && cube_ready;
  wire reserve = beat_fire && cell_start;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_reg     <= {BEAT_W{1'b0}};
      reserved_reg <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (beat_fire) begin
        beat_reg <= cell_end ? {BEAT_W{1'b0}} : beat_reg + 1'b1;
      end
      reserved_reg <= reserved_reg + {{(QUEUE_COUNT_W - 1) {1'b0}}, reserve} -
                      {{(QUEUE_COUNT_W - 1) {1'b0}}, retire};
    end
  end

  // Stage 1: input register
  reg in_valid_reg;
  reg in_first_reg;
  reg in_last_reg;
  reg [`ANM_LOOK_W-1:0] in_look_reg;
  reg in_row_end_reg;
  reg [LANES-1:0] in_mask_reg;
  reg [`ANM_DATA_W-1:0] in_data_reg;


  always @(posedge clk) begin
    if (!rst_n || flush) begin
      in_valid_reg <= 1'b0;
    end else begin
      in_valid_reg <= beat_fire;
    end
  end

  always @(posedge clk) begin
    if (beat_fire) begin
      in_first_reg   <= cell_start;
      in_last_reg    <= cell_end;
      in_look_reg    <= cube_tag[`ANM_RTAG_LOOK];
      in_row_end_reg <= cube_tag[`ANM_RTAG_ROW_END] && cube_last;
      in_mask_reg    <= channel_mask[beat_reg*LANES+:LANES];
      in_data_reg    <= cube_data;
    end
  end

  // Stage 2: squares
  reg sq_valid_reg;
  reg sq_first_reg;
  reg sq_last_reg;
  reg [`ANM_LOOK_W-1:0] sq_look_reg;
  reg sq_row_end_reg;
  reg [LANES*SQUARE_W-1:0] sq_i_reg;
  reg [LANES*SQUARE_W-1:0] sq_q_reg;

  wire [LANES*SQUARE_W-1:0] sq_i_next;
  wire [LANES*SQUARE_W-1:0] sq_q_next;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire signed [SAMPLE_W-1:0] sample_i = in_mask_reg[lane] ? in_data_reg[32*lane+:SAMPLE_W] : {SAMPLE_W{1'b0}};
      wire signed [SAMPLE_W-1:0] sample_q = in_mask_reg[lane] ? in_data_reg[32*lane+SAMPLE_W+:SAMPLE_W] : {SAMPLE_W{1'b0}};
      wire signed [2*SAMPLE_W-1:0] product_i = sample_i * sample_i;
      wire signed [2*SAMPLE_W-1:0] product_q = sample_q * sample_q;

      // A square is at most 2^30, so the sign bit is always zero
      assign sq_i_next[lane*SQUARE_W+:SQUARE_W] = product_i[SQUARE_W-1:0];
      assign sq_q_next[lane*SQUARE_W+:SQUARE_W] = product_q[SQUARE_W-1:0];

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_sign = product_i[2*SAMPLE_W-1] ^ product_q[2*SAMPLE_W-1];
      /* verilator lint_on UNUSEDSIGNAL */
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sq_valid_reg <= 1'b0;
    end else begin
      sq_valid_reg <= in_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (in_valid_reg) begin
      sq_first_reg   <= in_first_reg;
      sq_last_reg    <= in_last_reg;
      sq_look_reg    <= in_look_reg;
      sq_row_end_reg <= in_row_end_reg;
      sq_i_reg       <= sq_i_next;
      sq_q_reg       <= sq_q_next;
    end
  end

  // Stage 3: lane powers and pair sums
  reg pair_valid_reg;
  reg pair_first_reg;
  reg pair_last_reg;
  reg [`ANM_LOOK_W-1:0] pair_look_reg;
  reg pair_row_end_reg;
  reg [(LANES/2)*PAIR_W-1:0] pair_sum_reg;

  wire [(LANES/2)*PAIR_W-1:0] pair_sum_next;

  genvar pair;
  generate
    for (pair = 0; pair < LANES / 2; pair = pair + 1) begin : g_pair
      wire [POWER_W-1:0] power_even = {1'b0, sq_i_reg[(2*pair)*SQUARE_W+:SQUARE_W]} +
                                      {1'b0, sq_q_reg[(2*pair)*SQUARE_W+:SQUARE_W]};
      wire [POWER_W-1:0] power_odd = {1'b0, sq_i_reg[(2*pair+1)*SQUARE_W+:SQUARE_W]} +
                                     {1'b0, sq_q_reg[(2*pair+1)*SQUARE_W+:SQUARE_W]};
      assign pair_sum_next[pair*PAIR_W+:PAIR_W] = {1'b0, power_even} + {1'b0, power_odd};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      pair_valid_reg <= 1'b0;
    end else begin
      pair_valid_reg <= sq_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (sq_valid_reg) begin
      pair_first_reg   <= sq_first_reg;
      pair_last_reg    <= sq_last_reg;
      pair_look_reg    <= sq_look_reg;
      pair_row_end_reg <= sq_row_end_reg;
      pair_sum_reg     <= pair_sum_next;
    end
  end

  // Stage 4: beat sum
  reg beat_valid_reg;
  reg beat_first_reg;
  reg beat_last_reg;
  reg [`ANM_LOOK_W-1:0] beat_look_reg;
  reg beat_row_end_reg;
  reg [BEAT_SUM_W-1:0] beat_sum_reg;

  wire [QUAD_W-1:0] quad_low = {1'b0, pair_sum_reg[0*PAIR_W+:PAIR_W]} +
                               {1'b0, pair_sum_reg[1*PAIR_W+:PAIR_W]};
  wire [QUAD_W-1:0] quad_high = {1'b0, pair_sum_reg[2*PAIR_W+:PAIR_W]} +
                                {1'b0, pair_sum_reg[3*PAIR_W+:PAIR_W]};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      beat_valid_reg <= 1'b0;
    end else begin
      beat_valid_reg <= pair_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (pair_valid_reg) begin
      beat_first_reg   <= pair_first_reg;
      beat_last_reg    <= pair_last_reg;
      beat_look_reg    <= pair_look_reg;
      beat_row_end_reg <= pair_row_end_reg;
      beat_sum_reg     <= {1'b0, quad_low} + {1'b0, quad_high};
    end
  end

  // Stage 5: cell accumulator
  reg sum_valid_reg;
  reg [`ANM_LOOK_W-1:0] sum_look_reg;
  reg sum_row_end_reg;
  reg [CELL_SUM_W-1:0] acc_reg;

  wire [CELL_SUM_W-1:0] acc_base = beat_first_reg ? {CELL_SUM_W{1'b0}} : acc_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= beat_valid_reg && beat_last_reg;
    end
  end

  always @(posedge clk) begin
    if (beat_valid_reg) begin
      acc_reg <= acc_base + {{(CELL_SUM_W - BEAT_SUM_W) {1'b0}}, beat_sum_reg};
    end
    if (beat_valid_reg && beat_last_reg) begin
      sum_look_reg    <= beat_look_reg;
      sum_row_end_reg <= beat_row_end_reg;
    end
  end

  // Stage 6: shift and rounding decision
  reg round_valid_reg;
  reg [`ANM_LOOK_W-1:0] round_look_reg;
  reg round_row_end_reg;
  reg [CELL_SUM_W-1:0] quotient_reg;
  reg round_up_reg;

  wire [CELL_SUM_W-1:0] quotient = acc_reg >> shift_reg;
  wire guard_bit = |(acc_reg & guard_mask_reg);
  wire sticky_bit = |(acc_reg & sticky_mask_reg);

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      round_valid_reg <= 1'b0;
    end else begin
      round_valid_reg <= sum_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (sum_valid_reg) begin
      round_look_reg    <= sum_look_reg;
      round_row_end_reg <= sum_row_end_reg;
      quotient_reg      <= quotient;
      round_up_reg      <= guard_bit && (sticky_bit || quotient[0]);
    end
  end

  // Stage 7: increment, clamp and queue
  wire [CELL_SUM_W:0] rounded = {1'b0, quotient_reg} + {{CELL_SUM_W{1'b0}}, round_up_reg};
  wire clamped = |rounded[CELL_SUM_W:WORD_W];
  wire [WORD_W-1:0] word_next = clamped ? {WORD_W{1'b1}} : rounded[WORD_W-1:0];

  reg [`ANM_SATCNT_W-1:0] sat_count_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      sat_count_reg <= {`ANM_SATCNT_W{1'b0}};
    end else if (round_valid_reg && clamped && !unwind) begin
      sat_count_reg <= sat_count_reg + 1'b1;
    end
  end

  assign sat_count = sat_count_reg;

  // Output fork
  // The reservation keeps the queue from filling, and the checker asserts it
  /* verilator lint_off UNUSEDSIGNAL */
  wire queue_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire queue_out_valid;
  wire [ENTRY_W-1:0] queue_out_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [QUEUE_COUNT_W-1:0] queue_count;  // checker only
  /* verilator lint_on UNUSEDSIGNAL */

  reg rb_taken_reg;
  reg mw_taken_reg;

  wire rb_done = blank_reg || rb_taken_reg || (rb_valid && rb_ready);
  wire mw_done = mw_taken_reg || (mw_valid && mw_ready);
  assign retire = queue_out_valid && rb_done && mw_done;

  anm_fifo #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (QUEUE_DEPTH),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush),
      .in_valid (round_valid_reg && !flush),
      .in_ready (queue_in_ready),
      .in_data  ({round_row_end_reg, round_look_reg, word_next}),
      .out_valid(queue_out_valid),
      .out_ready(retire),
      .out_data (queue_out_data),
      .count    (queue_count)
  );

  always @(posedge clk) begin
    if (!rst_n || flush || retire) begin
      rb_taken_reg <= 1'b0;
      mw_taken_reg <= 1'b0;
    end else begin
      if (rb_valid && rb_ready) begin
        rb_taken_reg <= 1'b1;
      end
      if (mw_valid && mw_ready) begin
        mw_taken_reg <= 1'b1;
      end
    end
  end

  assign rb_valid = queue_out_valid && !rb_taken_reg && !blank_reg;
  assign mw_valid = queue_out_valid && !mw_taken_reg;
  assign word = queue_out_data[WORD_W-1:0];
  assign word_look = queue_out_data[WORD_W+:`ANM_LOOK_W];
  assign word_row_end = queue_out_data[ENTRY_W-1];

  assign idle = !in_valid_reg && !sq_valid_reg && !pair_valid_reg && !beat_valid_reg &&
                !sum_valid_reg && !round_valid_reg && (reserved_reg == {QUEUE_COUNT_W{1'b0}});

endmodule
