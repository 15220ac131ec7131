// One level of a pairwise adder tree

`include "anm_defs.vh"

module anm_os_pair_sum #(
    parameter IN_COUNT  = 2,
    parameter IN_W      = `ANM_POWER_W,
    parameter OUT_W     = `ANM_POWER_W + 1,
    parameter OUT_COUNT = (IN_COUNT + 1) / 2
) (
    input  wire [  IN_COUNT*IN_W-1:0] in_flat,
    output wire [OUT_COUNT*OUT_W-1:0] out_flat
);

  localparam PAD_W = (OUT_W > IN_W) ? OUT_W - IN_W : 1;

  wire [IN_COUNT*OUT_W-1:0] wide_flat;

  genvar i;

  // Widen every term first
  generate
    for (i = 0; i < IN_COUNT; i = i + 1) begin : g_wide
      if (OUT_W > IN_W) begin : g_pad
        assign wide_flat[i*OUT_W+:OUT_W] = {{PAD_W{1'b0}}, in_flat[i*IN_W+:IN_W]};
      end else begin : g_same
        assign wide_flat[i*OUT_W+:OUT_W] = in_flat[i*IN_W+:OUT_W];
      end
    end
  endgenerate

  generate
    for (i = 0; i < IN_COUNT / 2; i = i + 1) begin : g_pair
      assign out_flat[i*OUT_W+:OUT_W] = wide_flat[2*i*OUT_W+:OUT_W] + wide_flat[(2*i+1)*OUT_W+:OUT_W];
    end
    if (IN_COUNT % 2 == 1) begin : g_odd
      assign out_flat[(OUT_COUNT-1)*OUT_W+:OUT_W] = wide_flat[(IN_COUNT-1)*OUT_W+:OUT_W];
    end
  endgenerate

endmodule
