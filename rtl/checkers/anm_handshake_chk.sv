// Valid/ready handshake rules

module anm_handshake_chk #(
    parameter WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] payload
);

  // disable iff reads rst_n after the clock edge, when a one-cycle reset has
  // already been released, so the rules take its value sampled at the edge
  a_valid_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(valid))
  else $error("handshake valid unknown");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) valid && !ready |=> valid)
  else $error("handshake valid dropped before ready");

  a_payload_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      valid && !ready |=> $stable(payload))
  else $error("handshake payload changed while stalled");

endmodule
