// Port checks of the angle block

`include "anm_angle_defs.vh"

module anm_angle_chk (
    input logic clk,
    input logic rst_n,

    input logic                       s_apb_psel,
    input logic                       s_apb_penable,
    input logic                       s_apb_pwrite,
    input logic [`ANM_APB_ADDR_W-1:0] s_apb_paddr,
    input logic [`ANM_APB_DATA_W-1:0] s_apb_pwdata,
    input logic [`ANM_APB_STRB_W-1:0] s_apb_pstrb,
    input logic [                2:0] s_apb_pprot,
    input logic [`ANM_APB_DATA_W-1:0] s_apb_prdata,
    input logic                       s_apb_pready,
    input logic                       s_apb_pslverr,
    input logic                       irq,

    input logic                   m_axi_awvalid,
    input logic                   m_axi_awready,
    input logic [  `ANM_ID_W-1:0] m_axi_awid,
    input logic [`ANM_ADDR_W-1:0] m_axi_awaddr,
    input logic [ `ANM_LEN_W-1:0] m_axi_awlen,
    input logic [            2:0] m_axi_awsize,
    input logic [            1:0] m_axi_awburst,
    input logic [            3:0] m_axi_awcache,
    input logic [            2:0] m_axi_awprot,
    input logic                   m_axi_wvalid,
    input logic                   m_axi_wready,
    input logic [`ANM_DATA_W-1:0] m_axi_wdata,
    input logic [`ANM_STRB_W-1:0] m_axi_wstrb,
    input logic                   m_axi_wlast,
    input logic                   m_axi_bvalid,
    input logic                   m_axi_bready,
    input logic                   m_axi_arvalid,
    input logic                   m_axi_arready,
    input logic [  `ANM_ID_W-1:0] m_axi_arid,
    input logic [`ANM_ADDR_W-1:0] m_axi_araddr,
    input logic [ `ANM_LEN_W-1:0] m_axi_arlen,
    input logic [            2:0] m_axi_arsize,
    input logic [            1:0] m_axi_arburst,
    input logic [            3:0] m_axi_arcache,
    input logic [            2:0] m_axi_arprot,
    input logic                   m_axi_rvalid,
    input logic                   m_axi_rready,
    input logic                   m_axi_rlast
);

  localparam int MAX_READ_BEATS = `ANG_SNAP_BEATS;
  localparam int TABLE_WAITS = 2;
  localparam [3:0] CACHE = 4'b0011;

  // APB
  wire setup = s_apb_psel && !s_apb_penable;
  wire access = s_apb_psel && s_apb_penable;
  wire done = access && s_apb_pready;
  wire table_access = (s_apb_paddr == `ANG_REG_TBL_DATA);
  wire [`ANM_APB_ADDR_W+`ANM_APB_DATA_W+8-1:0] request = {
    s_apb_pwrite, s_apb_paddr, s_apb_pwdata, s_apb_pstrb, s_apb_pprot
  };
  int wait_cycles;

  // Set by an edge in reset, from 0 so that the first edge is not taken for one
  logic reset_edge_seen;
  initial reset_edge_seen = 1'b0;
  always @(posedge clk) reset_edge_seen <= !rst_n;

  always @(posedge clk) begin
    if (!rst_n || !access || s_apb_pready) wait_cycles <= 0;
    else wait_cycles <= wait_cycles + 1;
  end

  a_apb_reset :
  assert property (@(posedge clk) !rst_n |-> !s_apb_pready)
  else $error("APB PREADY high in reset");

  a_apb_enable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) s_apb_penable |-> s_apb_psel)
  else $error("APB PENABLE without PSEL");

  a_apb_setup :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      setup |=> access && $stable(request))
  else $error("APB setup phase not followed by its access phase");

  a_apb_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      access && !s_apb_pready |=> access && $stable(
      request
  ))
  else $error("APB access phase changed while waiting");

  a_apb_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      access |-> !$isunknown(s_apb_pready))
  else $error("APB PREADY unknown in an access phase");

  a_apb_response :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) done |-> !$isunknown(
      s_apb_pslverr
  ) && (s_apb_pwrite || !$isunknown(
      s_apb_prdata
  )))
  else $error("APB response unknown at PREADY");

  a_apb_error_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && s_apb_pslverr && !s_apb_pwrite |-> s_apb_prdata == '0)
  else
    $error(
        "APB read of %04h refused with data %08h", $sampled(s_apb_paddr), $sampled(s_apb_prdata)
    );

  a_apb_waits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      access |-> wait_cycles <= (table_access ? TABLE_WAITS : 0))
  else $error("APB access to %04h waited %0d cycles", $sampled(s_apb_paddr), $sampled(wait_cycles));

  a_irq_reset :
  assert property (@(posedge clk) !rst_n && reset_edge_seen |-> !irq)
  else $error("irq high after an edge in reset");

  // AXI
  wire [13:0] aw_end = {2'b00, m_axi_awaddr[11:0]} + ((14'(m_axi_awlen) + 1'b1) << 5);
  wire [13:0] ar_end = {2'b00, m_axi_araddr[11:0]} + ((14'(m_axi_arlen) + 1'b1) << 5);
  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  wire [`ANM_DATA_W+`ANM_STRB_W:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  int reads_open;
  int writes_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  <= 0;
      writes_open <= 0;
    end else begin
      reads_open <= reads_open + int'(m_axi_arvalid && m_axi_arready) -
          int'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      writes_open <= writes_open + int'(m_axi_awvalid && m_axi_awready) -
          int'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_axi_reset :
  assert property (@(posedge clk) !rst_n |->
      !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready))
  else $error("AXI valid or ready high in reset");

  a_axi_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready}
  ))
  else $error("AXI valid or ready unknown");

  a_aw_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      aw_payload
  ))
  else $error("AW dropped or changed before AWREADY");

  a_w_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      w_payload
  ))
  else $error("W dropped or changed before WREADY");

  a_ar_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      ar_payload
  ))
  else $error("AR dropped or changed before ARREADY");

  a_aw_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_awvalid |->
      m_axi_awid == '0 && m_axi_awlen == '0 && m_axi_awsize == `ANM_AXI_SIZE_32B &&
        m_axi_awburst == `ANM_AXI_BURST_INCR && m_axi_awcache == CACHE &&
        m_axi_awprot == 3'b000 && m_axi_awaddr[4:0] == 5'd0)
  else
    $error(
        "AW form: addr %h len %0d id %0d",
        $sampled(
            m_axi_awaddr
        ),
        $sampled(
            m_axi_awlen
        ),
        $sampled(
            m_axi_awid
        )
    );

  a_w_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid |->
      m_axi_wlast && m_axi_wstrb == {`ANM_STRB_W{1'b1}})
  else $error("W beat without WLAST or with a partial strobe");

  a_ar_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid |->
      (m_axi_arid == `ANM_ARID_CUBE || m_axi_arid == `ANM_ARID_SNAP) &&
        int'(m_axi_arlen) < MAX_READ_BEATS && m_axi_arsize == `ANM_AXI_SIZE_32B &&
        m_axi_arburst == `ANM_AXI_BURST_INCR && m_axi_arcache == CACHE &&
        m_axi_arprot == 3'b000 && m_axi_araddr[4:0] == 5'd0 && ar_end <= `ANM_PAGE_BYTES &&
        (m_axi_arid == `ANM_ARID_SNAP || m_axi_arlen == '0))
  else
    $error(
        "AR form: addr %h len %0d id %0d",
        $sampled(
            m_axi_araddr
        ),
        $sampled(
            m_axi_arlen
        ),
        $sampled(
            m_axi_arid
        )
    );

  a_aw_page :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> aw_end <= `ANM_PAGE_BYTES)
  else $error("AW crosses 4 KB");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reads_open <= `ANM_MAX_OUTSTANDING && writes_open <= `ANM_MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", `ANM_MAX_OUTSTANDING);

endmodule

bind anm_angle anm_angle_chk u_angle_chk (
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
    .irq          (irq),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arsize (m_axi_arsize),
    .m_axi_arburst(m_axi_arburst),
    .m_axi_arcache(m_axi_arcache),
    .m_axi_arprot (m_axi_arprot),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);
