// Formal wrapper of the Doppler sort and rank select

`include "anm_defs.vh"

module anm_os_select_formal #(
    parameter int DATA_W = 3,
    // Tr up to 2 with Gr up to 1
    parameter int SLOTS  = 7,
    parameter int TAG_W  = 4,
    // Td up to 2
    parameter int MAX_T  = 4,
    parameter int T_W    = 3,
    parameter int CNT_W  = 4,
    parameter int SUM_W  = 7,
    // Properties: 1 the rank and counts, 2 the sum, 0 both
    parameter int CHECK  = 0
) (
    input logic                        clk,
    input logic                        clear_in,
    input logic                        two_d_in,
    input logic                        valid_in,
    input logic [           TAG_W-1:0] tag_in,
    input logic [           TAG_W-1:0] train_end_in,
    input logic [           TAG_W-1:0] guard_end_in,
    input logic [    SLOTS*DATA_W-1:0] value_in,
    input logic [     SLOTS*TAG_W-1:0] slot_tag_in,
    input logic [           SLOTS-1:0] live_in,
    input logic [           CNT_W-1:0] kp_in,
    input logic [             T_W-1:0] count_in,
    input logic [MAX_T*(DATA_W+1)-1:0] doppler_in
);

  localparam int KEY_W = DATA_W + 1;
  localparam int SORT_STAGES = 2;
  localparam int DEPTH = 7;
  localparam int WORDS = SLOTS + MAX_T;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Training words of the CUT, as the select defines them from the tags
  logic [SLOTS-1:0] train;
  logic [CNT_W-1:0] range_n;
  logic [T_W-1:0] live_count;
  logic sorted_in;

  always_comb begin
    logic [ TAG_W-1:0] offset;
    logic              seen;
    logic [DATA_W-1:0] last;
    range_n    = '0;
    live_count = '0;
    sorted_in  = 1'b1;
    seen       = 1'b0;
    last       = '0;
    for (int i = 0; i < SLOTS; i++) begin
      offset   = tag_in - slot_tag_in[i*TAG_W+:TAG_W];
      train[i] = live_in[i] && (offset < train_end_in || offset > guard_end_in);
      if (train[i]) begin
        range_n = range_n + 1'b1;
        if (seen && value_in[i*DATA_W+:DATA_W] < last) sorted_in = 1'b0;
        seen = 1'b1;
        last = value_in[i*DATA_W+:DATA_W];
      end
    end
    for (int t = 0; t < MAX_T; t++) begin
      if (!doppler_in[t*KEY_W+DATA_W]) live_count = live_count + 1'b1;
    end
  end

  // The window keeps its training entries in order, and the arms give
  // exactly T live lanes in any position
  always_comb begin
    if (valid_in) begin
      assume (sorted_in);
      assume (count_in <= T_W'(MAX_T));
      assume (live_count == count_in);
      assume (kp_in <= range_n + CNT_W'(count_in));
    end
  end

  // Whether the job has Doppler words is fixed for the run. Without them
  // the count is zero and the held arms give the sort the same keys.
  logic                        two_d_reg;
  logic [MAX_T*(DATA_W+1)-1:0] doppler_reg;
  logic                        started_reg = 1'b0;

  always_ff @(posedge clk) begin
    started_reg <= 1'b1;
    two_d_reg   <= two_d_in;
    doppler_reg <= doppler_in;
  end

  always_comb begin
    if (started_reg) begin
      assume (two_d_in == two_d_reg);
      if (!two_d_in) assume (doppler_in == doppler_reg);
    end
    if (!two_d_in) assume (count_in == '0);
  end

  // Design: the sort feeds the select two cycles after its input stage, as
  // in the full build
  logic [MAX_T*KEY_W-1:0] sorted;
  logic                   out_valid;
  logic [     DATA_W-1:0] kth;
  logic [      CNT_W-1:0] n_out;
  logic [      CNT_W-1:0] kp_out;
  logic [      SUM_W-1:0] sum_out;

  anm_os_sort #(
      .KEY_W (KEY_W),
      .COUNT (MAX_T),
      .STAGES(SORT_STAGES)
  ) u_sort (
      .clk     (clk),
      .in_flat (doppler_in),
      .out_flat(sorted)
  );

  anm_os_select #(
      .DATA_W(DATA_W),
      .SLOTS (SLOTS),
      .TAG_W (TAG_W),
      .CNT_W (CNT_W),
      .SUM_W (SUM_W),
      .MAX_T (MAX_T),
      .T_W   (T_W)
  ) u_select (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear_in),
      .two_d           (two_d_in),
      .in_valid        (valid_in),
      .in_tag          (tag_in),
      .in_n            (range_n + CNT_W'(count_in)),
      .in_range_n      (range_n),
      .in_kp           (kp_in),
      .in_doppler_count(count_in),
      .train_end       (train_end_in),
      .guard_end       (guard_end_in),
      .value_flat      (value_in),
      .tag_flat        (slot_tag_in),
      .live            (live_in),
      .doppler_flat    (sorted),
      .out_valid_reg   (out_valid),
      .kth_reg         (kth),
      .n_reg           (n_out),
      .kp_reg          (kp_out),
      .sum_reg         (sum_out)
  );

  // Reference: the CUT's words, unsorted, with a taken mask, carried to the
  // select output
  logic [DEPTH-1:0]                         ref_valid_reg;
  logic [DEPTH-1:0][ WORDS-1:0][DATA_W-1:0] ref_word_reg;
  logic [DEPTH-1:0][ WORDS-1:0]             ref_used_reg;
  logic [DEPTH-1:0][ CNT_W-1:0]             ref_n_reg;
  logic [DEPTH-1:0][ CNT_W-1:0]             ref_kp_reg;
  logic [DEPTH-1:0][ CNT_W-1:0]             ref_range_n_reg;
  logic [CNT_W-1:0]                         ref_n;
  logic [WORDS-1:0][DATA_W-1:0]             word_in;
  logic [WORDS-1:0]                         used_in;

  always_comb begin
    for (int i = 0; i < SLOTS; i++) begin
      word_in[i] = value_in[i*DATA_W+:DATA_W];
      used_in[i] = train[i];
    end
    for (int t = 0; t < MAX_T; t++) begin
      word_in[SLOTS+t] = doppler_in[t*KEY_W+:DATA_W];
      used_in[SLOTS+t] = !doppler_in[t*KEY_W+DATA_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_in) begin
      ref_valid_reg <= '0;
    end else begin
      ref_valid_reg <= {ref_valid_reg[DEPTH-2:0], valid_in};
    end
    ref_word_reg <= {ref_word_reg[DEPTH-2:0], word_in};
    ref_used_reg <= {ref_used_reg[DEPTH-2:0], used_in};
    ref_n_reg    <= {ref_n_reg[DEPTH-2:0], range_n + CNT_W'(count_in)};
    ref_kp_reg   <= {ref_kp_reg[DEPTH-2:0], kp_in};
    ref_range_n_reg <= {ref_range_n_reg[DEPTH-2:0], range_n};
  end

  // Count the words below and at the answer. The reference k'-th smallest
  // is the word value v with fewer than k' words below it and at least k'
  // at or below it, and the k' smallest add up to the words below v plus
  // copies of v for the rest.
  logic [CNT_W-1:0] below;
  logic [CNT_W-1:0] at_most;
  logic [SUM_W-1:0] ref_sum;
  logic [CNT_W-1:0] ref_kp;

  assign ref_kp = ref_kp_reg[DEPTH-1];
  assign ref_n  = ref_n_reg[DEPTH-1];

  always_comb begin
    logic [WORDS-1:0][DATA_W-1:0] word;
    logic [WORDS-1:0]             used;
    logic [CNT_W-1:0]             value_below;
    logic [CNT_W-1:0]             value_at_most;
    logic [SUM_W-1:0]             sum_below;
    word    = ref_word_reg[DEPTH-1];
    used    = ref_used_reg[DEPTH-1];
    below   = '0;
    at_most = '0;
    ref_sum = '0;
    for (int i = 0; i < WORDS; i++) begin
      if (used[i] && word[i] < kth) below = below + 1'b1;
      if (used[i] && word[i] <= kth) at_most = at_most + 1'b1;
    end
    for (int v = 0; v < (1 << DATA_W); v++) begin
      value_below   = '0;
      value_at_most = '0;
      sum_below     = '0;
      for (int i = 0; i < WORDS; i++) begin
        if (used[i] && word[i] < DATA_W'(v)) begin
          value_below = value_below + 1'b1;
          sum_below   = sum_below + SUM_W'(word[i]);
        end
        if (used[i] && word[i] <= DATA_W'(v)) value_at_most = value_at_most + 1'b1;
      end
      if (value_below < ref_kp && ref_kp <= value_at_most) begin
        ref_sum = sum_below + SUM_W'(ref_kp - value_below) * SUM_W'(v);
      end
    end
  end

  // Sort: ordered, and the same keys as went in
  localparam int COUNT_W = $clog2(MAX_T + 1);

  logic [SORT_STAGES-1:0][MAX_T*KEY_W-1:0] sort_in_reg;
  logic sort_ordered;
  logic sort_same;

  always_ff @(posedge clk) begin
    sort_in_reg <= {sort_in_reg[SORT_STAGES-2:0], doppler_in};
  end

  always_comb begin
    logic [COUNT_W-1:0] count_a;
    logic [COUNT_W-1:0] count_b;
    sort_ordered = 1'b1;
    sort_same    = 1'b1;
    for (int t = 0; t + 1 < MAX_T; t++) begin
      if (sorted[t*KEY_W+:KEY_W] > sorted[(t+1)*KEY_W+:KEY_W]) sort_ordered = 1'b0;
    end
    for (int key = 0; key < (1 << KEY_W); key++) begin
      count_a = '0;
      count_b = '0;
      for (int t = 0; t < MAX_T; t++) begin
        if (sort_in_reg[SORT_STAGES-1][t*KEY_W+:KEY_W] == KEY_W'(key)) count_a = count_a + 1'b1;
        if (sorted[t*KEY_W+:KEY_W] == KEY_W'(key)) count_b = count_b + 1'b1;
      end
      if (count_a != count_b) sort_same = 1'b0;
    end
  end

  logic sorted_ready_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sorted_ready_reg <= 1'b0;
    end else begin
      sorted_ready_reg <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (out_valid == ref_valid_reg[DEPTH-1]);
      if (sorted_ready_reg) begin
        assert (sort_ordered);
        assert (sort_same);
      end
      if (ref_valid_reg[DEPTH-1]) begin
        assert (n_out == ref_n);
        assert (kp_out == ref_kp);
        if (CHECK != 1) assert (sum_out == ref_sum);
        if (ref_kp != '0 && CHECK != 2) begin
          assert (below < ref_kp);
          assert (ref_kp <= at_most);
        end
      end
    end
  end

  // Held Doppler side: the lanes past the first and the split's words and
  // sums at zero a cycle on, its candidates past split 0 and Doppler words
  // steady once the sort has passed the held keys
  logic [SORT_STAGES+2:0] held_reg = '0;

  always_ff @(posedge clk) begin
    held_reg <= {held_reg[SORT_STAGES+1:0], started_reg && !two_d_in};
  end

  logic [MAX_T*DATA_W-1:0] candidate_was_reg;
  logic [MAX_T*DATA_W-1:0] split_doppler_was_reg;

  always_ff @(posedge clk) begin
    candidate_was_reg     <= u_select.u_split.s3_candidate_reg[MAX_T*DATA_W+DATA_W-1:DATA_W];
    split_doppler_was_reg <= u_select.u_split.s3_doppler_reg;
  end

  always_comb begin
    if (held_reg[0]) begin
      assert (u_select.s2_lane_reg[(MAX_T+1)*DATA_W-1:DATA_W] == '0);
    end
    if (held_reg[1]) begin
      assert (u_select.u_split.s3_seen_reg == '0);
      assert (!u_select.u_split.s3_any_reg);
      assert (u_select.u_split.s3_range_reg == '0);
      assert (u_select.u_split.s3_count_reg == '0);
    end
    if (held_reg[4]) begin
      assert (u_select.u_split.sum_reg == '0);
      assert (u_select.u_split.carry_reg == '0);
    end
    if (held_reg[SORT_STAGES+2]) begin
      assert (u_select.u_split.s3_candidate_reg[MAX_T*DATA_W+DATA_W-1:DATA_W] == candidate_was_reg);
      assert (u_select.u_split.s3_doppler_reg == split_doppler_was_reg);
    end
  end

  // Reach: the top split taken, every word of a full window taken, and a
  // CUT whose range words run out before k'
  always_comb begin
    if (rst_n) begin
      cover (u_select.s3_valid_reg && u_select.u_split.s3_first_reg[MAX_T]);
      cover (ref_valid_reg[DEPTH-1] && ref_kp == ref_n && ref_n == CNT_W'(SLOTS + MAX_T));
      cover (ref_valid_reg[DEPTH-1] && ref_range_n_reg[DEPTH-1] != '0 &&
             ref_kp > ref_range_n_reg[DEPTH-1] && kth == '1 && below == ref_kp - 1'b1);
    end
  end

endmodule
