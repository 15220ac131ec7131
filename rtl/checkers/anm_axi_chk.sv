// AXI4 master port rules of anm_cfar

`include "anm_defs.vh"

module anm_axi_chk (
    input logic clk,
    input logic rst_n,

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

    input logic                 m_axi_bvalid,
    input logic                 m_axi_bready,
    input logic [`ANM_ID_W-1:0] m_axi_bid,
    input logic [          1:0] m_axi_bresp,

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
    input logic [  `ANM_ID_W-1:0] m_axi_rid,
    input logic [`ANM_DATA_W-1:0] m_axi_rdata,
    input logic [            1:0] m_axi_rresp,
    input logic                   m_axi_rlast
);

  localparam int IDS = 1 << `ANM_ID_W;
  localparam int MAX_READ_BEATS = 24;
  localparam int MAX_CMAP_READ_BEATS = 16;
  localparam int MAX_WRITE_BEATS = 16;
  localparam [3:0] CACHE = 4'b0011;
  localparam int QUEUE_DEPTH = 64;
  localparam int QUEUE_PTR_W = 6;
  localparam int ID_DEPTH = 32;
  localparam int ID_PTR_W = 5;
  localparam int BEATS_W = `ANM_LEN_W + 1;
  localparam int PAGE_W = 14;

  int unsigned failures = 0;

  // Payloads held while stalled
  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  wire [`ANM_DATA_W+`ANM_STRB_W:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};
  wire [`ANM_ID_W+`ANM_DATA_W+2:0] r_payload = {m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast};
  wire [`ANM_ID_W+1:0] b_payload = {m_axi_bid, m_axi_bresp};

  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;

  // Burst end offsets within the 4 KB page
  wire [PAGE_W-1:0] aw_end = {2'b00, m_axi_awaddr[11:0]} + ((PAGE_W'(m_axi_awlen) + 1'b1) << 5);
  wire [PAGE_W-1:0] ar_end = {2'b00, m_axi_araddr[11:0]} + ((PAGE_W'(m_axi_arlen) + 1'b1) << 5);

  // Write bursts: AW lengths waiting for their W beats, and W bursts that
  // ended before their AW arrived
  logic [BEATS_W-1:0] aw_beats_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] aw_head;
  logic [QUEUE_PTR_W-1:0] aw_tail;
  logic [QUEUE_PTR_W:0] aw_count;
  logic [BEATS_W-1:0] early_beats_q[QUEUE_DEPTH];
  logic [QUEUE_PTR_W-1:0] early_head;
  logic [QUEUE_PTR_W-1:0] early_tail;
  logic [QUEUE_PTR_W:0] early_count;
  logic [BEATS_W-1:0] w_beat;
  logic [QUEUE_PTR_W+1:0] b_owed;

  // Read bursts per ID
  logic [BEATS_W-1:0] r_beats_q[IDS][ID_DEPTH];
  logic [ID_PTR_W-1:0] r_head[IDS];
  logic [ID_PTR_W-1:0] r_tail[IDS];
  logic [ID_PTR_W:0] r_count[IDS];
  logic [BEATS_W-1:0] r_beat[IDS];
  logic [ID_PTR_W+4:0] reads_outstanding;

  wire w_end = w_fire && m_axi_wlast;
  wire aw_pending = (aw_count != 0);
  wire early_pending = (early_count != 0);
  wire w_takes_new_aw = w_end && !aw_pending && aw_fire && !early_pending;
  wire w_len_known = aw_pending || (aw_fire && !early_pending);
  wire [BEATS_W-1:0] w_len = aw_pending ? aw_beats_q[aw_head] : BEATS_W'(m_axi_awlen) + 1'b1;
  wire [BEATS_W-1:0] early_len = early_beats_q[early_head];
  wire [ID_PTR_W:0] r_count_now = r_count[m_axi_rid];
  wire [BEATS_W-1:0] r_len = r_beats_q[m_axi_rid][r_head[m_axi_rid]];
  wire [BEATS_W-1:0] r_beat_now = r_beat[m_axi_rid];

  // Whole words from byte 0 on a burst's last beat: four-byte map words, or
  // eight-byte clutter words, which the same patterns cover
  function automatic logic strobe_ok(logic [`ANM_STRB_W-1:0] strobe, logic last);
    logic ok = (strobe == {`ANM_STRB_W{1'b1}});
    for (int word = 1; word < 8; word++) begin
      if (last && strobe == `ANM_STRB_W'((64'd1 << (4 * word)) - 1)) ok = 1'b1;
    end
    return ok;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      aw_count <= '0;
      early_head <= '0;
      early_tail <= '0;
      early_count <= '0;
      w_beat <= '0;
      b_owed <= '0;
    end else begin
      if (w_fire) w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;

      // The ending W burst belongs to the oldest AW still waiting for data
      if (w_end && aw_pending) aw_head <= aw_head + 1'b1;
      if (w_end && !aw_pending && !w_takes_new_aw) begin
        early_beats_q[early_tail] <= w_beat + 1'b1;
        early_tail <= early_tail + 1'b1;
      end
      if (aw_fire && early_pending) early_head <= early_head + 1'b1;
      if (aw_fire && !early_pending && !w_takes_new_aw) begin
        aw_beats_q[aw_tail] <= BEATS_W'(m_axi_awlen) + 1'b1;
        aw_tail <= aw_tail + 1'b1;
      end
      aw_count <= aw_count + (aw_fire && !early_pending && !w_takes_new_aw) - (w_end && aw_pending);
      early_count <= early_count + (w_end && !aw_pending && !w_takes_new_aw) -
          (aw_fire && early_pending);
      b_owed <= b_owed + (w_end && (aw_pending || w_takes_new_aw)) + (aw_fire && early_pending) -
          b_fire;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reads_outstanding <= '0;
      for (int id = 0; id < IDS; id++) begin
        r_head[id]  <= '0;
        r_tail[id]  <= '0;
        r_count[id] <= '0;
        r_beat[id]  <= '0;
      end
    end else begin
      reads_outstanding <= reads_outstanding + ar_fire - (r_fire && m_axi_rlast);
      if (ar_fire) begin
        r_beats_q[m_axi_arid][r_tail[m_axi_arid]] <= BEATS_W'(m_axi_arlen) + 1'b1;
        r_tail[m_axi_arid] <= r_tail[m_axi_arid] + 1'b1;
      end
      if (r_fire) begin
        r_beat[m_axi_rid] <= m_axi_rlast ? '0 : r_beat[m_axi_rid] + 1'b1;
        if (m_axi_rlast) r_head[m_axi_rid] <= r_head[m_axi_rid] + 1'b1;
      end
      for (int id = 0; id < IDS; id++) begin
        r_count[id] <= r_count[id] + (ar_fire && m_axi_arid == `ANM_ID_W'(id)) -
            (r_fire && m_axi_rlast && m_axi_rid == `ANM_ID_W'(id));
      end
    end
  end

  // Reset
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |->
      !(m_axi_awvalid || m_axi_wvalid || m_axi_arvalid || m_axi_rready || m_axi_bready))
  else begin
    failures++;
    $error("AXI valid or ready high in reset");
  end

  a_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(
      {m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_rready, m_axi_bready}
  ))
  else begin
    failures++;
    $error("AXI valid or ready unknown");
  end

  // Handshakes on every channel
  a_aw_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_awvalid && !m_axi_awready |=>
      m_axi_awvalid && $stable(
      aw_payload
  ))
  else begin
    failures++;
    $error("AW dropped or changed before AWREADY");
  end

  a_w_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid && !m_axi_wready |=>
      m_axi_wvalid && $stable(
      w_payload
  ))
  else begin
    failures++;
    $error("W dropped or changed before WREADY");
  end

  a_ar_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid && !m_axi_arready |=>
      m_axi_arvalid && $stable(
      ar_payload
  ))
  else begin
    failures++;
    $error("AR dropped or changed before ARREADY");
  end

  a_r_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_rvalid && !m_axi_rready |=>
      m_axi_rvalid && $stable(
      r_payload
  ))
  else begin
    failures++;
    $error("R dropped or changed before RREADY");
  end

  a_b_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_bvalid && !m_axi_bready |=>
      m_axi_bvalid && $stable(
      b_payload
  ))
  else begin
    failures++;
    $error("B dropped or changed before BREADY");
  end

  // Address channels
  a_aw_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_awvalid |->
      m_axi_awsize == `ANM_AXI_SIZE_32B && m_axi_awburst == `ANM_AXI_BURST_INCR &&
      m_axi_awaddr[4:0] == 5'd0 && m_axi_awlen < `ANM_LEN_W'(MAX_WRITE_BEATS) &&
      m_axi_awid == `ANM_AWID && m_axi_awcache == CACHE && m_axi_awprot == 3'b000)
  else begin
    failures++;
    $error("AW burst form: addr %h len %0d size %0d burst %0d id %0d cache %b prot %b",
           $sampled(m_axi_awaddr), $sampled(m_axi_awlen), $sampled(m_axi_awsize),
           $sampled(m_axi_awburst), $sampled(m_axi_awid), $sampled(m_axi_awcache),
           $sampled(m_axi_awprot));
  end

  a_ar_form :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid |->
      m_axi_arsize == `ANM_AXI_SIZE_32B && m_axi_arburst == `ANM_AXI_BURST_INCR &&
      m_axi_araddr[4:0] == 5'd0 && m_axi_arlen < `ANM_LEN_W'(MAX_READ_BEATS) &&
      m_axi_arcache == CACHE && m_axi_arprot == 3'b000 &&
      (m_axi_arid == `ANM_ARID_CUBE || m_axi_arid == `ANM_ARID_SNAP ||
       (m_axi_arid == `ANM_ARID_CMAP && m_axi_arlen < `ANM_LEN_W'(MAX_CMAP_READ_BEATS))))
  else begin
    failures++;
    $error("AR burst form: addr %h len %0d size %0d burst %0d id %0d cache %b prot %b",
           $sampled(m_axi_araddr), $sampled(m_axi_arlen), $sampled(m_axi_arsize),
           $sampled(m_axi_arburst), $sampled(m_axi_arid), $sampled(m_axi_arcache),
           $sampled(m_axi_arprot));
  end

  a_aw_page :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_awvalid |-> aw_end <= `ANM_PAGE_BYTES)
  else begin
    failures++;
    $error("AW burst at %h of %0d beats crosses 4 KB", $sampled(m_axi_awaddr), $sampled
           (m_axi_awlen) + 1);
  end

  a_ar_page :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_arvalid |-> ar_end <= `ANM_PAGE_BYTES)
  else begin
    failures++;
    $error("AR burst at %h of %0d beats crosses 4 KB", $sampled(m_axi_araddr), $sampled
           (m_axi_arlen) + 1);
  end

  // Write data
  a_wlast :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid && w_len_known |->
      m_axi_wlast == (w_beat + 1'b1 == w_len))
  else begin
    failures++;
    $error("WLAST %b on beat %0d of a %0d-beat burst", $sampled(m_axi_wlast), $sampled(w_beat) + 1,
           $sampled(w_len));
  end

  a_early_w_length :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) aw_fire && early_pending |->
      BEATS_W'(m_axi_awlen) + 1'b1 == early_len)
  else begin
    failures++;
    $error("AW of %0d beats for a W burst of %0d beats", $sampled(m_axi_awlen) + 1,
           $sampled(early_len));
  end

  a_wstrb :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid |-> strobe_ok(
      m_axi_wstrb, m_axi_wlast
  ))
  else begin
    failures++;
    $error("WSTRB %h (WLAST %b) is not full words from byte 0", $sampled(m_axi_wstrb),
           $sampled(m_axi_wlast));
  end

  a_b_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_bvalid |-> b_owed != 0)
  else begin
    failures++;
    $error("B response with no completed write burst");
  end

  // Read data
  a_r_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_rvalid |-> r_count_now != 0)
  else begin
    failures++;
    $error("R beat for ID %0d with no burst outstanding", $sampled(m_axi_rid));
  end

  a_rlast :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      m_axi_rvalid && r_count_now != 0 |->
      m_axi_rlast == (r_beat_now + 1'b1 == r_len))
  else begin
    failures++;
    $error("RLAST %b on beat %0d of a %0d-beat burst (ID %0d)", $sampled(m_axi_rlast), $sampled
           (r_beat_now) + 1, $sampled(r_len), $sampled(m_axi_rid));
  end

  a_reads_outstanding :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reads_outstanding <= `ANM_MAX_OUTSTANDING)
  else begin
    failures++;
    $error("%0d read bursts outstanding", $sampled(reads_outstanding));
  end

endmodule

bind anm_cfar anm_axi_chk u_axi_chk (
    .clk          (clk),
    .rst_n        (rst_n),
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
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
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
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rlast  (m_axi_rlast)
);
