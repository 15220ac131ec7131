// Checker for the AXI write master, bound into every instance

`include "anm_defs.vh"

module anm_axi_wr_chk #(
    parameter int MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_clear,
    input logic                    unwind,
    input logic                    map_valid,
    input logic                    map_ready,
    input logic [ `ANM_WORD_W-1:0] map_word,
    input logic [ `ANM_LOOK_W-1:0] map_look,
    input logic                    map_row_end,
    input logic                    gw_req_valid,
    input logic                    gw_req_ready,
    input logic [ `ANM_ADDR_W-1:0] gw_req_addr,
    input logic [`ANM_BEATS_W-1:0] gw_req_beats,
    input logic                    gw_data_valid,
    input logic                    gw_data_ready,
    input logic [ `ANM_DATA_W-1:0] gw_data,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic [ `ANM_ADDR_W-1:0] m_axi_awaddr,
    input logic [  `ANM_LEN_W-1:0] m_axi_awlen,
    input logic [             2:0] m_axi_awsize,
    input logic [             1:0] m_axi_awburst,
    input logic [             3:0] m_axi_awcache,
    input logic [             2:0] m_axi_awprot,
    input logic [   `ANM_ID_W-1:0] m_axi_awid,
    input logic                    m_axi_wvalid,
    input logic                    m_axi_wready,
    input logic [ `ANM_DATA_W-1:0] m_axi_wdata,
    input logic [ `ANM_STRB_W-1:0] m_axi_wstrb,
    input logic                    m_axi_wlast,
    input logic                    m_axi_bready,
    input logic [ `ANM_OUTS_W-1:0] outstanding,
    input logic                    err_valid,
    input logic [             1:0] err_resp,
    // Internal state
    input logic [ `ANM_LOOK_W-1:0] pack_look,
    input logic                    grant_map,
    input logic                    grant_gather,
    input logic [             4:0] grant_beats,
    input logic                    map_pop,
    input logic                    gather_pop,
    input logic [             5:0] map_count,
    input logic [             5:0] gather_count
);

  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;

  // Handshakes. Producers may withdraw words and requests on unwind.
  anm_handshake_chk #(
      .WIDTH(`ANM_WORD_W + `ANM_LOOK_W + 1)
  ) u_map (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (map_valid),
      .ready  (map_ready),
      .payload({map_word, map_look, map_row_end})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_gw_req (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (gw_req_valid),
      .ready  (gw_req_ready),
      .payload({gw_req_addr, gw_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_gw_data (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (gw_data_valid),
      .ready  (gw_data_ready),
      .payload(gw_data)
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_LEN_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_awvalid),
      .ready  (m_axi_awready),
      .payload({m_axi_awaddr, m_axi_awlen})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + `ANM_STRB_W + 1)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_wvalid),
      .ready  (m_axi_wready),
      .payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  a_gw_req_beats :
  assert property (@(posedge clk) disable iff (!rst_n) gw_req_valid |->
      gw_req_beats != '0 && gw_req_beats <= `ANM_BEATS_W'(`ANM_CELL_BEATS))
  else $error("gather write request outside 1 to 24 beats");

  // Burst shape
  wire [12:0] aw_end = {1'b0, m_axi_awaddr[11:0]} + 13'((int'(m_axi_awlen) + 1) * BeatBytes);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      m_axi_awsize == `ANM_AXI_SIZE_32B && m_axi_awburst == `ANM_AXI_BURST_INCR &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awid == `ANM_AWID &&
      m_axi_awaddr[4:0] == 5'd0)
  else $error("AW attributes");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |->
      aw_end <= 13'(PageBytes) && m_axi_awlen < `ANM_LEN_W'(`ANM_BURST_BEATS))
  else $error("AW crosses 4 KB or is longer than 16 beats");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", MAX_OUTSTANDING);

  a_err_resp :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_resp != `ANM_RESP_OKAY)
  else $error("error report with an OKAY response");

  a_map_look :
  assert property (@(posedge clk) disable iff (!rst_n || unwind) map_valid && map_ready |->
      map_look == pack_look)
  else $error("map word of another look than the packer counts");

  // Store and forward: beats granted to AW but not yet sent on W must all
  // be in their source buffer, so W never waits for data
  int owed_map;
  int owed_gather;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      owed_map    <= 0;
      owed_gather <= 0;
    end else begin
      owed_map <= owed_map + (grant_map ? int'(grant_beats) : 0) - (map_pop ? 1 : 0);
      owed_gather <= owed_gather + (grant_gather ? int'(grant_beats) : 0) - (gather_pop ? 1 : 0);
    end
  end

  a_store_forward :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(map_count) >= owed_map && int'(gather_count) >= owed_gather)
  else $error("burst granted before all its beats were buffered");

  // WLAST on the AWLEN-th beat of each burst, bursts in AW order
  int aw_len  [$];
  int w_seen;
  int w_level;

  always_comb w_level = aw_len.size();

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_len.delete();
      w_seen <= 0;
    end else begin
      if (m_axi_awvalid && m_axi_awready) aw_len.push_back(int'(m_axi_awlen));
      if (m_axi_wvalid && m_axi_wready && w_level > 0) begin
        if (w_seen == aw_len[0]) begin
          void'(aw_len.pop_front());
          w_seen <= 0;
        end else begin
          w_seen <= w_seen + 1;
        end
      end
    end
  end

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && m_axi_wready && w_level > 0
      |-> m_axi_wlast == (w_seen == aw_len[0]))
  else $error("WLAST not on the AWLEN-th beat");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready)
  else $error("B stalled");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) job_clear |->
      outstanding == '0 && !m_axi_awvalid && !m_axi_wvalid)
  else $error("job_clear with bursts outstanding");

endmodule

bind anm_axi_wr anm_axi_wr_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING)
) u_anm_axi_wr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_clear    (job_clear),
    .unwind       (unwind),
    .map_valid    (map_valid),
    .map_ready    (map_ready),
    .map_word     (map_word),
    .map_look     (map_look),
    .map_row_end  (map_row_end),
    .gw_req_valid (gw_req_valid),
    .gw_req_ready (gw_req_ready),
    .gw_req_addr  (gw_req_addr),
    .gw_req_beats (gw_req_beats),
    .gw_data_valid(gw_data_valid),
    .gw_data_ready(gw_data_ready),
    .gw_data      (gw_data),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awsize (m_axi_awsize),
    .m_axi_awburst(m_axi_awburst),
    .m_axi_awcache(m_axi_awcache),
    .m_axi_awprot (m_axi_awprot),
    .m_axi_awid   (m_axi_awid),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_bready (m_axi_bready),
    .outstanding  (outstanding),
    .err_valid    (err_valid),
    .err_resp     (err_resp),
    .pack_look    (u_pack.look_reg),
    .grant_map    (grant_map),
    .grant_gather (grant_gather),
    .grant_beats  (grant_beats),
    .map_pop      (mb_pop),
    .gather_pop   (gb_pop),
    .map_count    (6'(mb_count)),
    .gather_count (6'(gb_count))
);
