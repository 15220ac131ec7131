// APB4 slave port rules of anm_cfar

`include "anm_defs.vh"

module anm_apb_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`ANM_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`ANM_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [                3:0] s_apb_pstrb,
    input logic [                2:0] s_apb_pprot,
    input logic [`ANM_APB_DATA_W-1:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       irq
);

  // A table access may wait out the start-up copy of 640 entries
  localparam int TABLE_WAIT_LIMIT = 700;

  int unsigned failures = 0;
  int unsigned wait_cycles;

  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  wire table_access = (s_apb_paddr == `ANM_REG_TABLE_DATA);
  wire [`ANM_APB_ADDR_W+`ANM_APB_DATA_W+8-1:0] request = {
    s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot
  };

  // Set by an edge in reset. It starts at 0 rather than at a random value so
  // that the first edge is never taken for one.
  logic reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge clk) reset_edge_seen <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n || !access || s_apb_pready) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  // Reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else begin
    failures++;
    $error("APB PREADY high in reset");
  end

  // Phases
  a_enable_needs_select :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_apb_penable |-> s_apb_psel)
  else begin
    failures++;
    $error("APB PENABLE without PSEL");
  end

  a_access_after_setup :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      setup |=> access && $stable(request))
  else begin
    failures++;
    $error("APB setup phase not followed by its access phase");
  end

  a_access_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) access && !s_apb_pready |=>
      access && $stable(
      request
  ))
  else begin
    failures++;
    $error("APB access phase changed while waiting");
  end

  a_back_to_setup :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |=> !s_apb_penable)
  else begin
    failures++;
    $error("APB PENABLE held after a completed transfer");
  end

  // Answers
  a_ready_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      access |-> !$isunknown(s_apb_pready))
  else begin
    failures++;
    $error("APB PREADY unknown in an access phase");
  end

  a_response_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> !$isunknown(
      s_apb_pslverr
  ) && (s_apb_pwrite || !$isunknown(
      s_apb_prdata
  )))
  else begin
    failures++;
    $error("APB response unknown at PREADY");
  end

  // A refused access reads 0
  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && s_apb_pslverr && !s_apb_pwrite |->
      s_apb_prdata == '0)
  else begin
    failures++;
    $error("APB read of %04h answered PSLVERR with data %08h", $sampled(s_apb_paddr),
           $sampled(s_apb_prdata));
  end

  // irq comes from a flop, so it is low once an edge in reset has passed
  a_irq_low_in_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !irq)
  else begin
    failures++;
    $error("irq high in reset");
  end

  // Every register but TABLE_DATA answers without wait states
  a_no_wait_states :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      access && !table_access |-> s_apb_pready)
  else begin
    failures++;
    $error("APB wait state on %04h", $sampled(s_apb_paddr));
  end

  a_table_wait_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) wait_cycles < TABLE_WAIT_LIMIT)
  else begin
    failures++;
    $error("APB access to %04h waited %0d cycles", $sampled(s_apb_paddr), $sampled(wait_cycles));
  end

endmodule

bind anm_cfar anm_apb_chk u_apb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_apb_psel   (s_apb_psel),
    .s_apb_penable(s_apb_penable),
    .s_apb_pwrite (s_apb_pwrite),
    .s_apb_paddr  (s_apb_paddr),
    .s_apb_pwdata (s_apb_pwdata),
    .s_apb_pstrb  (s_apb_pstrb),
    .s_apb_pprot  (s_apb_pprot),
    .s_apb_prdata (s_apb_prdata),
    .s_apb_pready (s_apb_pready),
    .s_apb_pslverr(s_apb_pslverr),
    .irq          (irq)
);
