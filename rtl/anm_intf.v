// Interference detector
//
// In a blanking job each pass-1 map word is clipped to Pc and added into its
// column sum with a read-modify-write of one RAM word that holds the four
// looks of the column, and the first row of the job writes its sums instead.
// Once the last row is in, the tests read one column a cycle and test every
// look at once. The flags are held for the job, looked up by rowbuf, and
// written out as a two-beat mask a look.

`include "anm_defs.vh"

module anm_intf #(
    parameter MAX_RANGE = `ANM_MAX_RANGE
) (
    input  wire                      clk,
    input  wire                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the range, Doppler, look and interference fields are used here
    input  wire [    `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      job_clear,
    input  wire                      unwind,
    // Map words seen between integ and the writer
    input  wire                      mw_fire,
    input  wire [   `ANM_WORD_W-1:0] mw_word,
    /* verilator lint_off UNUSEDSIGNAL */
    // The position comes from our own count, the checker compares the tags
    input  wire [   `ANM_LOOK_W-1:0] mw_look,
    input  wire                      mw_row_end,
    /* verilator lint_on UNUSEDSIGNAL */
    // Flag lookup
    input  wire [  `ANM_RANGE_W-1:0] bl_col,
    output wire [`ANM_MAX_LOOKS-1:0] bl_flags,
    // Mask writes
    output wire                      iw_req_valid,
    input  wire                      iw_req_ready,
    output wire [   `ANM_ADDR_W-1:0] iw_req_addr,
    output wire [  `ANM_BEATS_W-1:0] iw_req_beats,
    output wire                      iw_data_valid,
    input  wire                      iw_data_ready,
    output wire [   `ANM_DATA_W-1:0] iw_data,
    input  wire                      iw_ack,
    // Status
    output wire                      intf_done,
    output wire                      intf_idle,
    output wire [ `ANM_NBLANK_W-1:0] blank_count
);

  localparam LOOKS = `ANM_MAX_LOOKS;
  localparam SUM_W = `ANM_IF_SUM_W;
  localparam WORD_W = `ANM_WORD_W;
  localparam LOOK_W = `ANM_LOOK_W;
  localparam NLOOK_W = `ANM_NLOOK_W;
  localparam RANGE_W = `ANM_RANGE_W;
  localparam DOPPLER_W = `ANM_DOPPLER_W;
  localparam COL_W = (MAX_RANGE > 1) ? $clog2(MAX_RANGE) : 1;
  localparam RAM_W = LOOKS * SUM_W;
  localparam FLOOR_W = SUM_W + 1;
  localparam MASK_BITS = 8 * `ANM_IF_MASK_BYTES;
  localparam MASK_SHIFT = $clog2(`ANM_IF_MASK_BYTES);
  localparam BEAT_COUNT_W = NLOOK_W + 1;
  localparam LIMIT_W = 32;
  localparam [LIMIT_W-1:0] RANGE_LIMIT = MAX_RANGE;
  localparam [`ANM_BEATS_W-1:0] MASK_BEATS = `ANM_IF_MASK_BEATS;
  localparam [NLOOK_W-1:0] ONE_LOOK = 1;

  // Integ releases at most five words back to back after a writer stall and
  // forms one every 24 cycles at best, while a word takes three cycles here,
  // so the queue never holds more than five and eight leaves margin
  localparam INQ_DEPTH = 8;
  localparam INQ_COUNT_W = 4;
  localparam INQ_W = 1 + LOOK_W + COL_W + WORD_W;

  localparam RMW_W = 2;
  localparam [RMW_W-1:0] RMW_IDLE = 2'd0;
  localparam [RMW_W-1:0] RMW_MERGE = 2'd1;
  localparam [RMW_W-1:0] RMW_WRITE = 2'd2;

  integer l;

  // Job values
  reg [`ANM_IF_MODE_W-1:0] mode_reg;
  reg [NLOOK_W-1:0] looks_reg;
  reg [RANGE_W-1:0] range_reg;
  reg [DOPPLER_W-1:0] doppler_reg;
  reg stopped_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_reg    <= `ANM_IF_OFF;
      looks_reg   <= ONE_LOOK;
      range_reg   <= {RANGE_W{1'b0}};
      doppler_reg <= {DOPPLER_W{1'b0}};
      stopped_reg <= 1'b0;
    end else if (job_clear) begin
      mode_reg    <= job_cfg[`ANM_JOB_IF_MODE];
      looks_reg   <= job_cfg[`ANM_JOB_LOOKS];
      range_reg   <= job_cfg[`ANM_JOB_RANGE];
      doppler_reg <= job_cfg[`ANM_JOB_DOPPLER];
      stopped_reg <= 1'b0;
    end else if (unwind) begin
      stopped_reg <= 1'b1;
    end
  end

  wire active = (mode_reg != `ANM_IF_OFF);
  wire live = active && !stopped_reg && !unwind && !job_clear;
  wire cross_mode = (mode_reg == `ANM_IF_CROSS);
  wire [WORD_W-1:0] clip_level = job_cfg[`ANM_JOB_IF_PC];
  wire [`ANM_IF_TI_W-1:0] ti = job_cfg[`ANM_JOB_IF_TI];
  wire [`ANM_ADDR_W-1:0] mask_base = job_cfg[`ANM_JOB_IF_MASK];

  reg [LOOKS-1:0] look_used;

  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      look_used[l] = (l < looks_reg);
    end
  end

  // Nf*D of every look, one bit of D a cycle after the clear, Absolute only
  reg [DOPPLER_W-1:0] floor_bits_reg;
  reg [FLOOR_W-1:0] floor_step_reg[0:LOOKS-1];
  reg [FLOOR_W-1:0] floor_reg[0:LOOKS-1];
  wire floor_ready = (floor_bits_reg == {DOPPLER_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      floor_bits_reg <= {DOPPLER_W{1'b0}};
    end else if (job_clear) begin
      floor_bits_reg <= (job_cfg[`ANM_JOB_IF_MODE] == `ANM_IF_ABSOLUTE) ? job_cfg[`ANM_JOB_DOPPLER] : {DOPPLER_W{1'b0}};
    end else begin
      floor_bits_reg <= {1'b0, floor_bits_reg[DOPPLER_W-1:1]};
    end
  end

  always @(posedge clk) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (job_clear) begin
        floor_step_reg[l] <= {{(FLOOR_W - WORD_W) {1'b0}}, job_cfg[`ANM_JOB_IF_NF(l)+:WORD_W]};
        floor_reg[l]      <= {FLOOR_W{1'b0}};
      end else if (!floor_ready) begin
        floor_step_reg[l] <= {floor_step_reg[l][FLOOR_W-2:0], 1'b0};
        if (floor_bits_reg[0]) begin
          floor_reg[l] <= floor_reg[l] + floor_step_reg[l];
        end
      end
    end
  end

  reg [LOOKS*FLOOR_W-1:0] floors;

  always @(*) begin
    for (l = 0; l < LOOKS; l = l + 1) begin
      floors[l*FLOOR_W+:FLOOR_W] = floor_reg[l];
    end
  end

  // Position of the next word in fill order
  reg [RANGE_W-1:0] in_col_reg;
  reg [LOOK_W-1:0] in_look_reg;
  reg [DOPPLER_W-1:0] in_fill_reg;
  reg pass_done_reg;

  wire take_word = mw_fire && live && !pass_done_reg;
  wire in_row_end = (in_col_reg + 1'b1 == range_reg);
  wire in_last_look = ({1'b0, in_look_reg} + 1'b1 == looks_reg);
  wire in_last_fill = (in_fill_reg + 1'b1 == doppler_reg);
  wire in_first = (in_fill_reg == {DOPPLER_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      in_col_reg    <= {RANGE_W{1'b0}};
      in_look_reg   <= {LOOK_W{1'b0}};
      in_fill_reg   <= {DOPPLER_W{1'b0}};
      pass_done_reg <= 1'b0;
    end else if (take_word) begin
      if (in_row_end) begin
        in_col_reg <= {RANGE_W{1'b0}};
        if (in_last_look) begin
          in_look_reg <= {LOOK_W{1'b0}};
          in_fill_reg <= in_fill_reg + 1'b1;
          if (in_last_fill) begin
            pass_done_reg <= 1'b1;
          end
        end else begin
          in_look_reg <= in_look_reg + 1'b1;
        end
      end else begin
        in_col_reg <= in_col_reg + 1'b1;
      end
    end
  end

  // Word queue
  wire inq_valid;
  wire inq_pop;
  wire [INQ_W-1:0] inq_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker asserts that the queue never refuses a word
  wire inq_in_ready;
  wire [INQ_COUNT_W-1:0] inq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (INQ_W),
      .DEPTH  (INQ_DEPTH),
      .COUNT_W(INQ_COUNT_W)
  ) u_inq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear || unwind),
      .in_valid (take_word),
      .in_ready (inq_in_ready),
      .in_data  ({in_first, in_look_reg, in_col_reg[COL_W-1:0], mw_word}),
      .out_valid(inq_valid),
      .out_ready(inq_pop),
      .out_data (inq_head),
      .count    (inq_count)
  );

  wire head_first = inq_head[INQ_W-1];
  wire [LOOK_W-1:0] head_look = inq_head[(COL_W+WORD_W)+:LOOK_W];
  wire [COL_W-1:0] head_col = inq_head[WORD_W+:COL_W];
  wire [WORD_W-1:0] head_word = inq_head[WORD_W-1:0];
  wire [WORD_W-1:0] head_clip = (head_word < clip_level) ? head_word : clip_level;

  // Column sum RAM, one read-modify-write a map word
  reg [RMW_W-1:0] rmw_state_reg;
  reg rmw_first_reg;
  reg [LOOK_W-1:0] rmw_look_reg;
  reg [COL_W-1:0] rmw_col_reg;
  reg [WORD_W-1:0] rmw_clip_reg;
  reg [RAM_W-1:0] rmw_data_reg;

  reg test_run_reg;
  reg [RANGE_W-1:0] test_col_reg;

  wire rmw_start = (rmw_state_reg == RMW_IDLE) && inq_valid && live;
  wire rmw_write = (rmw_state_reg == RMW_WRITE);
  assign inq_pop = rmw_start;

  wire ram_en = rmw_start || rmw_write || test_run_reg;
  wire [COL_W-1:0] ram_addr = rmw_write ? rmw_col_reg :
                              (test_run_reg ? test_col_reg[COL_W-1:0] : head_col);
  wire [RAM_W-1:0] ram_rdata;

  anm_ram_sp #(
      .WIDTH (RAM_W),
      .DEPTH (MAX_RANGE),
      .ADDR_W(COL_W)
  ) u_sums (
      .clk  (clk),
      .en   (ram_en),
      .we   (rmw_write),
      .addr (ram_addr),
      .wdata(rmw_data_reg),
      .rdata(ram_rdata)
  );

  always @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      rmw_state_reg <= RMW_IDLE;
    end else begin
      case (rmw_state_reg)
        RMW_IDLE: begin
          if (rmw_start) begin
            rmw_state_reg <= RMW_MERGE;
          end
        end
        RMW_MERGE: rmw_state_reg <= RMW_WRITE;
        default:   rmw_state_reg <= RMW_IDLE;
      endcase
    end
  end

  // Every look's sum is formed, so no look select sits ahead of the adder
  reg  [RAM_W-1:0] merged;
  wire [SUM_W-1:0] clip_wide = {{(SUM_W - WORD_W) {1'b0}}, rmw_clip_reg};

  always @(*) begin
    merged = ram_rdata;
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (rmw_look_reg == l[LOOK_W-1:0]) begin
        merged[l*SUM_W+:SUM_W] = rmw_first_reg ? clip_wide : ram_rdata[l*SUM_W+:SUM_W] + clip_wide;
      end
    end
  end

  always @(posedge clk) begin
    if (rmw_start) begin
      rmw_first_reg <= head_first;
      rmw_look_reg  <= head_look;
      rmw_col_reg   <= head_col;
      rmw_clip_reg  <= head_clip;
    end
    if (rmw_state_reg == RMW_MERGE) begin
      rmw_data_reg <= merged;
    end
  end

  // Column tests, started once the last word is in its sum
  reg test_started_reg;
  reg test_read_reg;
  reg [COL_W-1:0] test_read_col_reg;
  reg test_read_last_reg;
  reg done_reg;
  reg [MAX_RANGE-1:0] flags_reg[0:LOOKS-1];
  reg [`ANM_NBLANK_W-1:0] blank_count_reg;

  wire test_start = live && pass_done_reg && !test_started_reg && !inq_valid &&
                    (rmw_state_reg == RMW_IDLE) && floor_ready;
  wire test_last = (test_col_reg + 1'b1 == range_reg);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      test_started_reg <= 1'b0;
      test_run_reg     <= 1'b0;
      test_col_reg     <= {RANGE_W{1'b0}};
      test_read_reg    <= 1'b0;
    end else begin
      test_read_reg <= test_run_reg && live;
      if (!live) begin
        test_run_reg <= 1'b0;
      end else if (test_start) begin
        test_started_reg <= 1'b1;
        test_run_reg     <= 1'b1;
      end else if (test_run_reg) begin
        test_col_reg <= test_col_reg + 1'b1;
        if (test_last) begin
          test_run_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    test_read_col_reg  <= test_col_reg[COL_W-1:0];
    test_read_last_reg <= test_last;
  end

  wire result_valid;
  wire [COL_W-1:0] result_col;
  wire result_last;
  wire [LOOKS-1:0] result_blank;

  anm_intf_test #(
      .COL_W(COL_W)
  ) u_test (
      .clk         (clk),
      .rst_n       (rst_n),
      .kill        (!live),
      .cross_mode  (cross_mode),
      .look_used   (look_used),
      .ti          (ti),
      .look_floor  (floors),
      .col_valid   (test_read_reg),
      .col         (test_read_col_reg),
      .col_last    (test_read_last_reg),
      .sums        (ram_rdata),
      .result_valid(result_valid),
      .result_col  (result_col),
      .result_last (result_last),
      .result_blank(result_blank)
  );

  // Flags and their count
  wire result_take = result_valid && live;
  reg [NLOOK_W-1:0] result_ones;

  always @(*) begin
    result_ones = {NLOOK_W{1'b0}};
    for (l = 0; l < LOOKS; l = l + 1) begin
      result_ones = result_ones + {{(NLOOK_W - 1) {1'b0}}, result_blank[l]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        flags_reg[l] <= {MAX_RANGE{1'b0}};
      end
      blank_count_reg <= {`ANM_NBLANK_W{1'b0}};
      done_reg        <= 1'b0;
    end else if (result_take) begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        flags_reg[l][result_col] <= result_blank[l];
      end
      blank_count_reg <= blank_count_reg + {{(`ANM_NBLANK_W - NLOOK_W) {1'b0}}, result_ones};
      if (result_last) begin
        done_reg <= 1'b1;
      end
    end
  end

  // Flag lookup, one cycle late
  reg [LOOKS-1:0] bl_flags_reg;
  wire bl_in_map = active && (bl_col < range_reg) &&
                   ({{(LIMIT_W - RANGE_W) {1'b0}}, bl_col} < RANGE_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) begin
      bl_flags_reg <= {LOOKS{1'b0}};
    end else begin
      for (l = 0; l < LOOKS; l = l + 1) begin
        bl_flags_reg[l] <= bl_in_map && look_used[l] && flags_reg[l][bl_col[COL_W-1:0]];
      end
    end
  end

  // Mask writes. Beats follow their requests, and the beats of requests
  // taken before an unwind still go out, since the writer takes and drops
  // them at once.
  reg [NLOOK_W-1:0] mask_req_reg;
  reg [BEAT_COUNT_W-1:0] mask_beat_reg;
  reg [NLOOK_W-1:0] mask_ack_reg;
  reg wd_valid_reg;
  reg [`ANM_DATA_W-1:0] wd_data_reg;

  wire mask_owed = done_reg && (mask_req_reg != looks_reg);
  wire [BEAT_COUNT_W-1:0] beats_owed = {mask_req_reg, 1'b0};
  wire beat_load = (!wd_valid_reg || iw_data_ready) && (mask_beat_reg != beats_owed);
  wire [LOOK_W-1:0] beat_look = mask_beat_reg[LOOK_W:1];

  assign iw_req_valid = mask_owed && !stopped_reg && !unwind;
  assign iw_req_addr  = mask_base + {{(`ANM_ADDR_W - LOOK_W - MASK_SHIFT) {1'b0}},
                                     mask_req_reg[LOOK_W-1:0], {MASK_SHIFT{1'b0}}};
  assign iw_req_beats = MASK_BEATS;

  reg [MASK_BITS-1:0] look_mask;

  always @(*) begin
    look_mask = {MASK_BITS{1'b0}};
    for (l = 0; l < LOOKS; l = l + 1) begin
      if (beat_look == l[LOOK_W-1:0]) begin
        look_mask[MAX_RANGE-1:0] = flags_reg[l];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      mask_req_reg  <= {NLOOK_W{1'b0}};
      mask_beat_reg <= {BEAT_COUNT_W{1'b0}};
      mask_ack_reg  <= {NLOOK_W{1'b0}};
      wd_valid_reg  <= 1'b0;
    end else begin
      if (iw_req_valid && iw_req_ready) begin
        mask_req_reg <= mask_req_reg + 1'b1;
      end
      if (beat_load) begin
        mask_beat_reg <= mask_beat_reg + 1'b1;
        wd_valid_reg  <= 1'b1;
      end else if (iw_data_ready) begin
        wd_valid_reg <= 1'b0;
      end
      if (iw_ack) begin
        mask_ack_reg <= mask_ack_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_load) begin
      wd_data_reg <= mask_beat_reg[0] ? look_mask[MASK_BITS-1:`ANM_DATA_W] :
                                        look_mask[`ANM_DATA_W-1:0];
    end
  end

  // Status
  wire testing = pass_done_reg && !done_reg && !stopped_reg && !unwind;
  wire mask_quiet = !iw_req_valid && (mask_beat_reg == beats_owed) && !wd_valid_reg;
  wire acked = (mask_ack_reg == mask_req_reg);

  assign bl_flags      = bl_flags_reg;
  assign iw_data_valid = wd_valid_reg;
  assign iw_data       = wd_data_reg;
  assign intf_done     = done_reg;
  assign intf_idle     = !testing && mask_quiet && (acked || stopped_reg || unwind);
  assign blank_count   = blank_count_reg;

endmodule
