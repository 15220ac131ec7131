// Streaming local-maximum search over the summed power of a record
//
// The last look's sums enter a delay line two bins a push, and each pair is
// tested at the middle tap, where its 3x3 neighbourhood sits at fixed ages.
// Azimuth wraps, so we push the first two columns again after the stream.
// Local maxima merge two a cycle into the best two by power.

`include "anm_angle_defs.vh"

module anm_angle_peak_search (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    drop,
    input  wire [             1:0] ne_log2,
    input  wire [   `ANG_AZ_W-1:0] na_last,
    input  wire                    sum_valid,
    input  wire [`ANG_POWER_W-1:0] sum0,
    input  wire [`ANG_POWER_W-1:0] sum1,
    input  wire                    sum_end,
    input  wire                    release_result,
    output wire                    done,
    output wire                    second_valid,
    output wire [`ANG_POWER_W-1:0] first_power,
    output wire [`ANG_POWER_W-1:0] first_left,
    output wire [`ANG_POWER_W-1:0] first_right,
    output wire [`ANG_POWER_W-1:0] first_up,
    output wire [`ANG_POWER_W-1:0] first_down,
    output wire [  `ANG_BIN_W-1:0] first_bin,
    output wire [`ANG_POWER_W-1:0] second_power,
    output wire [`ANG_POWER_W-1:0] second_left,
    output wire [`ANG_POWER_W-1:0] second_right,
    output wire [`ANG_POWER_W-1:0] second_up,
    output wire [`ANG_POWER_W-1:0] second_down,
    output wire [  `ANG_BIN_W-1:0] second_bin,
    output wire                    busy
);

  localparam POWER_W = `ANG_POWER_W;
  localparam BIN_W = `ANG_BIN_W;
  localparam PAIR_W = `ANG_BIN_W - 1;
  localparam EL_W = `ANG_EL_W;
  localparam [BIN_W-1:0] ODD = 1;

  // Delay line in pairs; the tested pair sits at TAP, its odd bin at age
  // 2*TAP and its even bin at 2*TAP+1. TAP = 7 leaves room for the furthest
  // later neighbour (2*Ne-1 bins on) at Ne = 8.
  localparam PAIRS = 15;
  localparam AGES = 2 * PAIRS;
  localparam TAP = 7;

  // Replay store: the first two columns, Ne pairs (one pair at Ne = 1)
  localparam STORE = `ANG_MAX_NE;
  localparam STORE_W = 3;
  localparam FLUSH_W = 4;
  localparam FILLER = TAP;

  // Candidate fields: power, left, right, up, down and bin
  localparam CAND_W = 5 * POWER_W + BIN_W;

  integer k;

  // Elevation size
  wire ne_one = (ne_log2 == 2'd0);
  wire [EL_W-1:0] el_mask = ~({EL_W{1'b1}} << ne_log2);
  wire [STORE_W:0] replay_pairs = ne_one ? 4'd1 : (4'd1 << ne_log2);
  wire [STORE_W:0] first_column_pairs = ne_one ? 4'd1 : (4'd1 << (ne_log2 - 2'd1));
  wire [FLUSH_W-1:0] flush_pushes = first_column_pairs + FILLER[FLUSH_W-1:0];

  // Stream and flush control. After the stream we push the stored columns
  // again, then fillers that carry the last test to the tap.
  reg [PAIR_W-1:0] pair_reg;
  reg flush_reg;
  reg [FLUSH_W-1:0] flush_count_reg;
  reg fresh_reg;

  wire flush_last = (flush_count_reg == flush_pushes - 1'b1);
  wire push = sum_valid || flush_reg;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      pair_reg        <= {PAIR_W{1'b0}};
      flush_reg       <= 1'b0;
      flush_count_reg <= {FLUSH_W{1'b0}};
      fresh_reg       <= 1'b0;
    end else begin
      fresh_reg <= push;
      if (sum_valid) begin
        pair_reg <= sum_end ? {PAIR_W{1'b0}} : pair_reg + 1'b1;
      end
      if (sum_valid && sum_end) begin
        flush_reg <= 1'b1;
      end else if (flush_reg && flush_last) begin
        flush_reg <= 1'b0;
      end
      if (flush_reg) begin
        flush_count_reg <= flush_last ? {FLUSH_W{1'b0}} : flush_count_reg + 1'b1;
      end
    end
  end

  // First two columns for the replay
  reg [POWER_W-1:0] store0_reg[0:STORE-1];
  reg [POWER_W-1:0] store1_reg[0:STORE-1];
  wire [STORE_W-1:0] store_index = pair_reg[STORE_W-1:0];
  wire [STORE_W-1:0] replay_index = flush_count_reg[STORE_W-1:0];
  wire replaying = flush_reg && ({1'b0, flush_count_reg} < {1'b0, replay_pairs});

  always @(posedge clk) begin
    if (sum_valid && (pair_reg < {{(PAIR_W - STORE_W - 1) {1'b0}}, replay_pairs})) begin
      store0_reg[store_index] <= sum0;
      store1_reg[store_index] <= sum1;
    end
  end

  // Pair entering the line and its tags. A bin is tested once, in columns
  // 1 to Na-1 of the stream and in column 0 of the replay.
  reg [POWER_W-1:0] in_even;
  reg [POWER_W-1:0] in_odd;
  reg [BIN_W-1:0] in_bin;
  reg in_test_even;
  reg in_test_odd;
  reg in_end;

  wire [BIN_W-1:0] stream_bin = {pair_reg, 1'b0};
  wire [BIN_W-1:0] replay_bin = {{(BIN_W - STORE_W - 1) {1'b0}}, replay_index, 1'b0};
  wire [BIN_W-1:0] replay_odd_bin = replay_bin | ODD;
  wire [BIN_W-1:0] stream_odd_bin = stream_bin | ODD;

  always @(*) begin
    in_even      = {POWER_W{1'b0}};
    in_odd       = {POWER_W{1'b0}};
    in_bin       = replay_bin;
    in_test_even = 1'b0;
    in_test_odd  = 1'b0;
    in_end       = 1'b0;
    if (sum_valid) begin
      in_even      = sum0;
      in_odd       = sum1;
      in_bin       = stream_bin;
      in_test_even = (stream_bin >> ne_log2) != {BIN_W{1'b0}};
      in_test_odd  = (stream_odd_bin >> ne_log2) != {BIN_W{1'b0}};
    end else if (replaying) begin
      in_even      = store0_reg[replay_index];
      in_odd       = store1_reg[replay_index];
      in_test_even = (replay_bin >> ne_log2) == {BIN_W{1'b0}};
      in_test_odd  = (replay_odd_bin >> ne_log2) == {BIN_W{1'b0}};
      in_end       = ({1'b0, replay_index} == first_column_pairs - 1'b1);
    end
  end

  // Where the pair sits in the grid: the even bin in the top row, the odd
  // bin in the bottom row, and each bin off column 0 or in column Na-1. These
  // ride along the line as tags, because formed at the tap they would put the
  // shift by the elevation size in front of the wide neighbour choice.
  wire [BIN_W-1:0] in_odd_bin = in_bin | ODD;
  wire [BIN_W-1:0] in_even_column = in_bin >> ne_log2;
  wire [BIN_W-1:0] in_odd_column = in_odd_bin >> ne_log2;
  wire in_top = ((in_bin[EL_W-1:0] & el_mask) == {EL_W{1'b0}});
  wire in_bottom = ((in_odd_bin[EL_W-1:0] & el_mask) == el_mask);
  wire in_even_left = (in_even_column != {BIN_W{1'b0}});
  wire in_even_right = (in_even_column[`ANG_AZ_W-1:0] == na_last);
  wire in_odd_left = (in_odd_column != {BIN_W{1'b0}});
  wire in_odd_right = (in_odd_column[`ANG_AZ_W-1:0] == na_last);

  // Delay line
  reg [POWER_W-1:0] even_reg[0:PAIRS-1];
  reg [POWER_W-1:0] odd_reg[0:PAIRS-1];
  reg [BIN_W-1:0] tag_bin_reg[0:TAP];
  reg [TAP:0] tag_even_reg;
  reg [TAP:0] tag_odd_reg;
  reg [TAP:0] tag_end_reg;
  reg [TAP:0] tag_top_reg;
  reg [TAP:0] tag_bottom_reg;
  reg [TAP:0] tag_even_left_reg;
  reg [TAP:0] tag_even_right_reg;
  reg [TAP:0] tag_odd_left_reg;
  reg [TAP:0] tag_odd_right_reg;

  always @(posedge clk) begin
    if (push) begin
      even_reg[0]        <= in_even;
      odd_reg[0]         <= in_odd;
      tag_bin_reg[0]     <= in_bin;
      tag_top_reg        <= {tag_top_reg[TAP-1:0], in_top};
      tag_bottom_reg     <= {tag_bottom_reg[TAP-1:0], in_bottom};
      tag_even_left_reg  <= {tag_even_left_reg[TAP-1:0], in_even_left};
      tag_even_right_reg <= {tag_even_right_reg[TAP-1:0], in_even_right};
      tag_odd_left_reg   <= {tag_odd_left_reg[TAP-1:0], in_odd_left};
      tag_odd_right_reg  <= {tag_odd_right_reg[TAP-1:0], in_odd_right};
      for (k = 1; k < PAIRS; k = k + 1) begin
        even_reg[k] <= even_reg[k-1];
        odd_reg[k]  <= odd_reg[k-1];
      end
      for (k = 1; k <= TAP; k = k + 1) begin
        tag_bin_reg[k] <= tag_bin_reg[k-1];
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      tag_even_reg <= {(TAP + 1) {1'b0}};
      tag_odd_reg  <= {(TAP + 1) {1'b0}};
      tag_end_reg  <= {(TAP + 1) {1'b0}};
    end else if (push) begin
      tag_even_reg <= {tag_even_reg[TAP-1:0], in_test_even};
      tag_odd_reg  <= {tag_odd_reg[TAP-1:0], in_test_odd};
      tag_end_reg  <= {tag_end_reg[TAP-1:0], in_end};
    end
  end

  // Bins by age, age 0 the newest
  wire [POWER_W-1:0] age[0:AGES-1];
  genvar g;
  generate
    for (g = 0; g < PAIRS; g = g + 1) begin : g_age
      assign age[2*g]   = odd_reg[g];
      assign age[2*g+1] = even_reg[g];
    end
  endgenerate

  // Tested pair: even bin (a, e) at age 15, odd bin at age 14
  wire [BIN_W-1:0] even_bin = tag_bin_reg[TAP];
  wire [BIN_W-1:0] odd_bin = even_bin | ODD;
  wire even_top = tag_top_reg[TAP];
  wire odd_bottom = tag_bottom_reg[TAP];

  // Each neighbour that moves with the elevation size chooses with its own
  // copy of the size. The size is static for a job, so the copy a cycle late
  // is harmless, and keep stops synthesis from joining the copies into one
  // register whose load would cost over a nanosecond.
  localparam SIZED = 7;

  (* keep *) reg [2*SIZED-1:0] even_size_reg;
  (* keep *) reg [2*SIZED-1:0] odd_size_reg;

  always @(posedge clk) begin
    even_size_reg <= {SIZED{ne_log2}};
    odd_size_reg  <= {SIZED{ne_log2}};
  end

  // Age of a neighbour for Ne = 1, 2, 4 and 8
  function [POWER_W-1:0] by_size;
    input [1:0] size;
    input [POWER_W-1:0] ne1;
    input [POWER_W-1:0] ne2;
    input [POWER_W-1:0] ne4;
    input [POWER_W-1:0] ne8;
    begin
      case (size)
        2'd0: by_size = ne1;
        2'd1: by_size = ne2;
        2'd2: by_size = ne4;
        default: by_size = ne8;
      endcase
    end
  endfunction

  // Neighbours of the even bin. Its row is even, so its lower neighbour
  // never wraps.
  wire [POWER_W-1:0] even_left = by_size(even_size_reg[1:0], age[16], age[17], age[19], age[23]);
  wire [POWER_W-1:0] even_right = by_size(even_size_reg[3:2], age[14], age[13], age[11], age[7]);
  wire [POWER_W-1:0] even_up = by_size(
      even_size_reg[5:4],
      age[16],
      age[14],
      even_top ? age[12] : age[16],
      even_top ? age[8] : age[16]
  );
  wire [POWER_W-1:0] even_down = age[14];
  wire [POWER_W-1:0] even_up_left = by_size(
      even_size_reg[7:6],
      age[16],
      age[16],
      even_top ? age[16] : age[20],
      even_top ? age[16] : age[24]
  );
  wire [POWER_W-1:0] even_up_right = by_size(
      even_size_reg[9:8], age[14], age[12], even_top ? age[8] : age[12], even_top ? age[0] : age[8]
  );
  wire [POWER_W-1:0] even_down_left = by_size(
      even_size_reg[11:10], age[16], age[16], age[18], age[22]
  );
  wire [POWER_W-1:0] even_down_right = by_size(
      even_size_reg[13:12], age[14], age[12], age[10], age[6]
  );

  // Neighbours of the odd bin. Its row is odd, so its upper neighbour never
  // wraps.
  wire [POWER_W-1:0] odd_left = by_size(odd_size_reg[1:0], age[15], age[16], age[18], age[22]);
  wire [POWER_W-1:0] odd_right = by_size(odd_size_reg[3:2], age[13], age[12], age[10], age[6]);
  wire [POWER_W-1:0] odd_up = age[15];
  wire [POWER_W-1:0] odd_down = by_size(
      odd_size_reg[5:4],
      age[13],
      age[15],
      odd_bottom ? age[17] : age[13],
      odd_bottom ? age[21] : age[13]
  );
  wire [POWER_W-1:0] odd_up_left = by_size(odd_size_reg[7:6], age[15], age[17], age[19], age[23]);
  wire [POWER_W-1:0] odd_up_right = by_size(odd_size_reg[9:8], age[13], age[13], age[11], age[7]);
  wire [POWER_W-1:0] odd_down_left = by_size(
      odd_size_reg[11:10],
      age[15],
      age[17],
      odd_bottom ? age[21] : age[17],
      odd_bottom ? age[29] : age[21]
  );
  wire [POWER_W-1:0] odd_down_right = by_size(
      odd_size_reg[13:12],
      age[13],
      age[13],
      odd_bottom ? age[13] : age[9],
      odd_bottom ? age[13] : age[5]
  );

  // Neighbour rule: a neighbour that comes earlier in bin order wins a tie.
  // The left column is earlier except at a = 0, the right column only at
  // a = Na-1, where it wraps to column 0. With Ne = 1 the bin has its two
  // azimuth neighbours alone, and with Ne = 2 the upper and lower neighbours
  // are one bin, which the rule may compare twice.
  localparam NEIGHBOURS = 8;
  localparam [NEIGHBOURS-1:0] AZIMUTH_ONLY = 8'b0000_0011;

  wire even_left_earlier = tag_even_left_reg[TAP];
  wire even_right_earlier = tag_even_right_reg[TAP];
  wire odd_left_earlier = tag_odd_left_reg[TAP];
  wire odd_right_earlier = tag_odd_right_reg[TAP];
  wire [POWER_W-1:0] even_centre = age[2*TAP+1];
  wire [POWER_W-1:0] odd_centre = age[2*TAP];
  wire [NEIGHBOURS-1:0] present = ne_one ? AZIMUTH_ONLY : {NEIGHBOURS{1'b1}};

  // Order: left, right, up, down, up-left, up-right, down-left, down-right
  wire [NEIGHBOURS*POWER_W-1:0] even_around = {
    even_down_right,
    even_down_left,
    even_up_right,
    even_up_left,
    even_down,
    even_up,
    even_right,
    even_left
  };
  wire [NEIGHBOURS*POWER_W-1:0] odd_around = {
    odd_down_right, odd_down_left, odd_up_right, odd_up_left, odd_down, odd_up, odd_right, odd_left
  };
  wire [NEIGHBOURS-1:0] even_earlier = {
    even_right_earlier,
    even_left_earlier,
    even_right_earlier,
    even_left_earlier,
    1'b0,
    !even_top,
    even_right_earlier,
    even_left_earlier
  };
  wire [NEIGHBOURS-1:0] odd_earlier = {
    odd_right_earlier,
    odd_left_earlier,
    odd_right_earlier,
    odd_left_earlier,
    odd_bottom,
    1'b1,
    odd_right_earlier,
    odd_left_earlier
  };

  reg [NEIGHBOURS-1:0] even_beaten;
  reg [NEIGHBOURS-1:0] odd_beaten;
  reg [POWER_W-1:0] even_other;
  reg [POWER_W-1:0] odd_other;

  always @(*) begin
    for (k = 0; k < NEIGHBOURS; k = k + 1) begin
      even_other = even_around[k*POWER_W+:POWER_W];
      odd_other = odd_around[k*POWER_W+:POWER_W];
      even_beaten[k] = present[k] &&
          (even_earlier[k] ? (even_other >= even_centre) : (even_other > even_centre));
      odd_beaten[k] = present[k] &&
          (odd_earlier[k] ? (odd_other >= odd_centre) : (odd_other > odd_centre));
    end
  end

  wire even_peak = tag_even_reg[TAP] && (even_beaten == {NEIGHBOURS{1'b0}});
  wire odd_peak = tag_odd_reg[TAP] && (odd_beaten == {NEIGHBOURS{1'b0}});

  // Stage 1: local maxima of the tested pair
  reg s1_valid_reg;
  reg s1_end_reg;
  reg s1_even_peak_reg;
  reg s1_odd_peak_reg;
  reg s1_odd_first_reg;
  reg [CAND_W-1:0] s1_even_reg;
  reg [CAND_W-1:0] s1_odd_reg;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      s1_valid_reg <= 1'b0;
    end else begin
      s1_valid_reg <= fresh_reg;
    end
  end

  always @(posedge clk) begin
    s1_end_reg       <= tag_end_reg[TAP];
    s1_even_peak_reg <= even_peak;
    s1_odd_peak_reg  <= odd_peak;
    s1_odd_first_reg <= (odd_centre > even_centre);
    s1_even_reg      <= {even_centre, even_left, even_right, even_up, even_down, even_bin};
    s1_odd_reg       <= {odd_centre, odd_left, odd_right, odd_up, odd_down, odd_bin};
  end

  // Stage 2: merge into the best two, the earlier bin winning a tie
  function beats;
    input [POWER_W-1:0] challenger_power;
    input [BIN_W-1:0] challenger_bin;
    input [POWER_W-1:0] holder_power;
    input [BIN_W-1:0] holder_bin;
    begin
      beats = (challenger_power > holder_power) ||
          ((challenger_power == holder_power) && (challenger_bin < holder_bin));
    end
  endfunction

  reg first_valid_reg;
  reg second_valid_reg;
  reg done_reg;
  reg [CAND_W-1:0] first_reg;
  reg [CAND_W-1:0] second_reg;

  wire odd_leads = s1_odd_peak_reg && (!s1_even_peak_reg || s1_odd_first_reg);
  wire lead_valid = s1_valid_reg && (s1_even_peak_reg || s1_odd_peak_reg);
  wire trail_valid = s1_valid_reg && s1_even_peak_reg && s1_odd_peak_reg;
  wire [CAND_W-1:0] lead = odd_leads ? s1_odd_reg : s1_even_reg;
  wire [CAND_W-1:0] trail = odd_leads ? s1_even_reg : s1_odd_reg;

  wire [POWER_W-1:0] lead_power = lead[CAND_W-1-:POWER_W];
  wire [POWER_W-1:0] trail_power = trail[CAND_W-1-:POWER_W];
  wire [POWER_W-1:0] held_first_power = first_reg[CAND_W-1-:POWER_W];
  wire [POWER_W-1:0] held_second_power = second_reg[CAND_W-1-:POWER_W];
  wire [BIN_W-1:0] lead_bin = lead[BIN_W-1:0];
  wire [BIN_W-1:0] trail_bin = trail[BIN_W-1:0];
  wire [BIN_W-1:0] held_first_bin = first_reg[BIN_W-1:0];
  wire [BIN_W-1:0] held_second_bin = second_reg[BIN_W-1:0];

  wire lead_takes_first = lead_valid && (!first_valid_reg || beats(
      lead_power, lead_bin, held_first_power, held_first_bin
  ));
  wire trail_over_first = trail_valid && (!first_valid_reg || beats(
      trail_power, trail_bin, held_first_power, held_first_bin
  ));
  wire lead_over_second = lead_valid && (!second_valid_reg || beats(
      lead_power, lead_bin, held_second_power, held_second_bin
  ));

  always @(posedge clk) begin
    if (!rst_n || drop || release_result) begin
      first_valid_reg  <= 1'b0;
      second_valid_reg <= 1'b0;
      done_reg         <= 1'b0;
    end else if (s1_valid_reg) begin
      if (lead_takes_first) begin
        first_valid_reg  <= 1'b1;
        second_valid_reg <= first_valid_reg || trail_valid;
      end else if (lead_over_second) begin
        second_valid_reg <= 1'b1;
      end
      if (s1_end_reg) begin
        done_reg <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (s1_valid_reg) begin
      if (lead_takes_first) begin
        first_reg  <= lead;
        second_reg <= trail_over_first ? trail : first_reg;
      end else if (lead_over_second) begin
        second_reg <= lead;
      end
    end
  end

  assign done = done_reg;
  assign second_valid = second_valid_reg;
  assign {first_power, first_left, first_right, first_up, first_down, first_bin} = first_reg;
  assign {second_power, second_left, second_right, second_up, second_down, second_bin} = second_reg;
  assign busy = flush_reg || fresh_reg || s1_valid_reg || first_valid_reg || done_reg ||
      (pair_reg != {PAIR_W{1'b0}});

endmodule
