// Pipelined sorting network
//
// Batcher's odd-even merge sort of COUNT keys (a power of two), smallest at
// key 0. Its layers of compare-and-swap are spread evenly over STAGES
// register stages, so the result leaves STAGES cycles after the keys enter.
// The network runs every cycle and carries no valid of its own.

`include "anm_defs.vh"

module anm_os_sort #(
    parameter KEY_W  = `ANM_POWER_W + 1,
    parameter COUNT  = 2 * `ANM_MAX_TD,
    parameter STAGES = 5
) (
    input  wire                   clk,
    input  wire [COUNT*KEY_W-1:0] in_flat,
    output wire [COUNT*KEY_W-1:0] out_flat
);

  localparam LOG = $clog2(COUNT);
  localparam LAYERS = LOG * (LOG + 1) / 2;

  // Layer of merge step a (runs of 2^a merged) and distance 2^b
  function integer layer_of;
    input integer a;
    input integer b;
    begin
      layer_of = a * (a + 1) / 2 + (a - b);
    end
  endfunction

  // Key x is the low end of a compare in that layer, its partner x + 2^b
  function integer is_low;
    input integer x;
    input integer a;
    input integer b;
    integer p;
    integer k;
    integer first;
    begin
      p = 1 << a;
      k = 1 << b;
      first = k % p;
      if ((x >= first) && (((x - first) % (2 * k)) < k) && (x + k < COUNT) &&
          ((x / (2 * p)) == ((x + k) / (2 * p)))) begin
        is_low = 1;
      end else begin
        is_low = 0;
      end
    end
  endfunction

  // A register follows layer l when the even spread moves to the next stage
  function integer stage_end;
    input integer l;
    begin
      if ((((l + 1) * STAGES) / LAYERS) != ((l * STAGES) / LAYERS)) begin
        stage_end = 1;
      end else begin
        stage_end = 0;
      end
    end
  endfunction

  // Key compare as a tree of four-bit groups. A plain compare maps to a
  // ripple chain that leaves no room for two layers in a cycle.
  localparam GROUPS = (KEY_W + 3) / 4;
  localparam GROUP_W = 4 * GROUPS;

  function above;
    input [KEY_W-1:0] a;
    input [KEY_W-1:0] b;
    reg [GROUP_W-1:0] wide_a;
    reg [GROUP_W-1:0] wide_b;
    reg [GROUPS-1:0] greater;
    reg [GROUPS-1:0] equal;
    integer g;
    integer span;
    begin
      wide_a = {{(GROUP_W - KEY_W) {1'b0}}, a};
      wide_b = {{(GROUP_W - KEY_W) {1'b0}}, b};
      for (g = 0; g < GROUPS; g = g + 1) begin
        greater[g] = (wide_a[4*g+:4] > wide_b[4*g+:4]);
        equal[g]   = (wide_a[4*g+:4] == wide_b[4*g+:4]);
      end
      for (span = 1; span < GROUPS; span = span * 2) begin
        for (g = 0; g + span < GROUPS; g = g + 2 * span) begin
          greater[g] = greater[g+span] | (equal[g+span] & greater[g]);
          equal[g]   = equal[g+span] & equal[g];
        end
      end
      above = greater[0];
    end
  endfunction

  wire [(LAYERS+1)*COUNT*KEY_W-1:0] layer_in;

  assign layer_in[0+:COUNT*KEY_W] = in_flat;

  genvar a;
  genvar step;
  genvar x;

  generate
    for (a = 0; a < LOG; a = a + 1) begin : g_merge
      for (step = 0; step <= a; step = step + 1) begin : g_step
        localparam B = a - step;
        localparam L = layer_of(a, B);
        localparam K = 1 << B;
        wire [COUNT*KEY_W-1:0] keys = layer_in[L*COUNT*KEY_W+:COUNT*KEY_W];
        wire [COUNT*KEY_W-1:0] sorted;

        for (x = 0; x < COUNT; x = x + 1) begin : g_key
          if (is_low(x, a, B) != 0) begin : g_low
            wire [KEY_W-1:0] low = keys[x*KEY_W+:KEY_W];
            wire [KEY_W-1:0] high = keys[(x+K)*KEY_W+:KEY_W];
            wire swap = above(low, high);
            assign sorted[x*KEY_W+:KEY_W] = swap ? high : low;
            assign sorted[(x+K)*KEY_W+:KEY_W] = swap ? low : high;
          end else if (!(x >= K && is_low(x - K, a, B) != 0)) begin : g_pass
            assign sorted[x*KEY_W+:KEY_W] = keys[x*KEY_W+:KEY_W];
          end
        end

        if (stage_end(L) != 0) begin : g_reg
          reg [COUNT*KEY_W-1:0] stage_reg;

          always @(posedge clk) begin
            stage_reg <= sorted;
          end

          assign layer_in[(L+1)*COUNT*KEY_W+:COUNT*KEY_W] = stage_reg;
        end else begin : g_wire
          assign layer_in[(L+1)*COUNT*KEY_W+:COUNT*KEY_W] = sorted;
        end
      end
    end
  endgenerate

  assign out_flat = layer_in[LAYERS*COUNT*KEY_W+:COUNT*KEY_W];

endmodule
