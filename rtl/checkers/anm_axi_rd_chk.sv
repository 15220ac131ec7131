// Checker for the AXI read master, bound into every instance

`include "anm_defs.vh"

module anm_axi_rd_chk #(
    parameter int MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING,
    parameter int RD0_POOL_BEATS  = `ANM_RD0_POOL_BEATS,
    parameter int RD1_POOL_BEATS  = `ANM_RD1_POOL_BEATS,
    parameter int CELL_BEATS      = `ANM_CELL_BEATS
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    job_clear,
    input logic                    unwind,
    input logic                    rd0_cmd_valid,
    input logic                    rd0_cmd_ready,
    input logic [ `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input logic [`ANM_BEATS_W-1:0] rd0_cmd_beats,
    input logic [ `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                    rd1_cmd_valid,
    input logic                    rd1_cmd_ready,
    input logic [ `ANM_ADDR_W-1:0] rd1_cmd_addr,
    input logic [`ANM_BEATS_W-1:0] rd1_cmd_beats,
    input logic                    cube_valid,
    input logic                    cube_ready,
    input logic [ `ANM_DATA_W-1:0] cube_data,
    input logic [ `ANM_RTAG_W-1:0] cube_tag,
    input logic                    cube_last,
    input logic                    mapbk_valid,
    input logic                    mapbk_ready,
    input logic [ `ANM_DATA_W-1:0] mapbk_data,
    input logic [ `ANM_RTAG_W-1:0] mapbk_tag,
    input logic                    mapbk_last,
    input logic                    snap_valid,
    input logic                    snap_ready,
    input logic [ `ANM_DATA_W-1:0] snap_data,
    input logic                    snap_last,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [   `ANM_ID_W-1:0] m_axi_arid,
    input logic [ `ANM_ADDR_W-1:0] m_axi_araddr,
    input logic [  `ANM_LEN_W-1:0] m_axi_arlen,
    input logic [             2:0] m_axi_arsize,
    input logic [             1:0] m_axi_arburst,
    input logic [             3:0] m_axi_arcache,
    input logic [             2:0] m_axi_arprot,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic [   `ANM_ID_W-1:0] m_axi_rid,
    input logic [ `ANM_DATA_W-1:0] m_axi_rdata,
    input logic [             1:0] m_axi_rresp,
    input logic                    m_axi_rlast,
    input logic                    err_valid,
    input logic [             1:0] err_resp,
    input logic [ `ANM_ADDR_W-1:0] err_addr,
    input logic                    err_source,
    input logic [ `ANM_OUTS_W-1:0] outstanding,
    input logic                    idle
);

  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  // Each pool also holds up to four beats in its output queue
  localparam int Store0 = RD0_POOL_BEATS + 4;
  localparam int Store1 = RD1_POOL_BEATS + 4;

  // Handshakes. Commands may be withdrawn and client outputs stop at once on
  // unwind, so their rules hold only outside it.
  wire live_out = rst_n && !unwind && !job_clear;

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W + `ANM_RTAG_W)
  ) u_cmd0 (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (rd0_cmd_valid),
      .ready  (rd0_cmd_ready),
      .payload({rd0_cmd_addr, rd0_cmd_beats, rd0_cmd_tag})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_cmd1 (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (rd1_cmd_valid),
      .ready  (rd1_cmd_ready),
      .payload({rd1_cmd_addr, rd1_cmd_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + `ANM_RTAG_W + 1)
  ) u_cube (
      .clk    (clk),
      .rst_n  (live_out),
      .valid  (cube_valid),
      .ready  (cube_ready),
      .payload({cube_data, cube_tag, cube_last})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + `ANM_RTAG_W + 1)
  ) u_mapbk (
      .clk    (clk),
      .rst_n  (live_out),
      .valid  (mapbk_valid),
      .ready  (mapbk_ready),
      .payload({mapbk_data, mapbk_tag, mapbk_last})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + 1)
  ) u_snap (
      .clk    (clk),
      .rst_n  (live_out),
      .valid  (snap_valid),
      .ready  (snap_ready),
      .payload({snap_data, snap_last})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ID_W + `ANM_ADDR_W + `ANM_LEN_W)
  ) u_ar (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_arvalid),
      .ready  (m_axi_arready),
      .payload({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  a_cmd_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!rd0_cmd_valid || rd0_cmd_beats != '0) && (!rd1_cmd_valid || rd1_cmd_beats != '0))
  else $error("read command of zero beats");

  // Burst shape
  wire [12:0] ar_end = {1'b0, m_axi_araddr[11:0]} + 13'((int'(m_axi_arlen) + 1) * BeatBytes);

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      m_axi_arsize == `ANM_AXI_SIZE_32B && m_axi_arburst == `ANM_AXI_BURST_INCR &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[4:0] == 5'd0)
  else $error("AR attributes");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      (m_axi_arid == `ANM_ARID_CUBE || m_axi_arid == `ANM_ARID_SNAP))
  else $error("ARID outside the two clients");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |->
      ar_end <= 13'(PageBytes) && int'(m_axi_arlen) < CELL_BEATS)
  else $error("AR crosses 4 KB or is longer than a cell");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) <= MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", MAX_OUTSTANDING);

  a_rready :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready)
  else $error("R stalled");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) job_clear |->
      outstanding == '0 && !m_axi_arvalid)
  else $error("job_clear with bursts outstanding");

  a_err_resp :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_resp != `ANM_RESP_OKAY)
  else $error("error report with an OKAY response");

  // Unwinding stops client beats and new bursts, and ends in idle once the
  // last outstanding beat has been taken
  a_unwind_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) unwind |->
      !cube_valid && !mapbk_valid && !snap_valid)
  else $error("client beat while unwinding");

  a_unwind_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      unwind
  ) && m_axi_arvalid |-> $past(
      m_axi_arvalid
  ))
  else $error("new AR while unwinding");

  // Reference of what each client must see: ID c returns client c's beats in
  // AR order, so the client stream must equal the R stream of its ID, and
  // the tags and run ends must follow the commands.
  logic [`ANM_DATA_W-1:0] r_stream[2][$];
  int run_beats[2][$];
  logic [`ANM_RTAG_W-1:0] run_tag[$];
  int run_done[2];
  int bursts[2];
  int beats_owed[2];
  logic unwound;

  wire cmd0_fire = rd0_cmd_valid && rd0_cmd_ready && !unwind;
  wire cmd1_fire = rd1_cmd_valid && rd1_cmd_ready && !unwind;
  wire out0_fire = (cube_valid && cube_ready) || (mapbk_valid && mapbk_ready);
  wire out1_fire = snap_valid && snap_ready;
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_id1 = (m_axi_rid == `ANM_ARID_SNAP);

  logic [`ANM_DATA_W-1:0] out0_data;
  logic [`ANM_RTAG_W-1:0] out0_tag;
  logic out0_last;
  logic [`ANM_DATA_W-1:0] head0_data;
  logic [`ANM_DATA_W-1:0] head1_data;
  logic [`ANM_RTAG_W-1:0] head0_tag;
  logic head0_last;
  logic head1_last;
  int r_level0;
  int r_level1;

  always_comb begin
    out0_data  = mapbk_valid ? mapbk_data : cube_data;
    out0_tag   = mapbk_valid ? mapbk_tag : cube_tag;
    out0_last  = mapbk_valid ? mapbk_last : cube_last;
    r_level0   = r_stream[0].size();
    r_level1   = r_stream[1].size();
    head0_data = (r_level0 > 0) ? r_stream[0][0] : '0;
    head1_data = (r_level1 > 0) ? r_stream[1][0] : '0;
    head0_tag  = (run_tag.size() > 0) ? run_tag[0] : '0;
    head0_last = (run_beats[0].size() > 0) && (run_done[0] + 1 == run_beats[0][0]);
    head1_last = (run_beats[1].size() > 0) && (run_done[1] + 1 == run_beats[1][0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      r_stream[0].delete();
      r_stream[1].delete();
      run_beats[0].delete();
      run_beats[1].delete();
      run_tag.delete();
      run_done[0]   <= 0;
      run_done[1]   <= 0;
      beats_owed[0] <= 0;
      beats_owed[1] <= 0;
    end else begin
      if (cmd0_fire) begin
        run_beats[0].push_back(int'(rd0_cmd_beats));
        run_tag.push_back(rd0_cmd_tag);
      end
      if (cmd1_fire) run_beats[1].push_back(int'(rd1_cmd_beats));
      if (r_fire && !r_id1) r_stream[0].push_back(m_axi_rdata);
      if (r_fire && r_id1) r_stream[1].push_back(m_axi_rdata);
      if (out0_fire && r_level0 > 0) void'(r_stream[0].pop_front());
      if (out1_fire && r_level1 > 0) void'(r_stream[1].pop_front());
      if (out0_fire && run_beats[0].size() > 0) begin
        if (head0_last) begin
          void'(run_beats[0].pop_front());
          void'(run_tag.pop_front());
          run_done[0] <= 0;
        end else begin
          run_done[0] <= run_done[0] + 1;
        end
      end
      if (out1_fire && run_beats[1].size() > 0) begin
        if (head1_last) begin
          void'(run_beats[1].pop_front());
          run_done[1] <= 0;
        end else begin
          run_done[1] <= run_done[1] + 1;
        end
      end
      beats_owed[0] <= beats_owed[0] + (cmd0_fire ? int'(rd0_cmd_beats) : 0) - (out0_fire ? 1 : 0);
      beats_owed[1] <= beats_owed[1] + (cmd1_fire ? int'(rd1_cmd_beats) : 0) - (out1_fire ? 1 : 0);
    end
  end

  // Bursts outstanding per ID, for R beats without an AR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts[0] <= 0;
      bursts[1] <= 0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        bursts[id] <= bursts[id] + ((ar_fire && int'(m_axi_arid) == id) ? 1 : 0) -
                      ((r_fire && m_axi_rlast && int'(m_axi_rid) == id) ? 1 : 0);
      end
    end
  end

  // Runs cut short by an unwind are owed nothing
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) unwound <= 1'b0;
    else if (unwind) unwound <= 1'b1;
  end

  // Burst addresses per ID in AR order, and the error report each burst
  // owes: its first bad beat, one cycle later
  logic [`ANM_ADDR_W-1:0] burst_addr[2][$];
  logic bad_seen[2];
  logic exp_err;
  logic [1:0] exp_resp;
  logic [`ANM_ADDR_W-1:0] exp_addr;
  logic exp_source;
  int ar_beats_owed[2];
  wire ar_snap = (m_axi_arid == `ANM_ARID_SNAP);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      burst_addr[0].delete();
      burst_addr[1].delete();
      bad_seen[0] <= 1'b0;
      bad_seen[1] <= 1'b0;
      exp_err <= 1'b0;
      ar_beats_owed[0] <= 0;
      ar_beats_owed[1] <= 0;
    end else begin
      exp_err <= !job_clear && r_fire && m_axi_rresp != `ANM_RESP_OKAY && !bad_seen[r_id1];
      if (r_fire) begin
        exp_resp <= m_axi_rresp;
        exp_addr <= (burst_addr[r_id1].size() > 0) ? burst_addr[r_id1][0] : '0;
        exp_source <= r_id1;
        bad_seen[r_id1] <= !m_axi_rlast && (bad_seen[r_id1] || m_axi_rresp != `ANM_RESP_OKAY);
        if (m_axi_rlast && burst_addr[r_id1].size() > 0) void'(burst_addr[r_id1].pop_front());
      end
      if (ar_fire) burst_addr[ar_snap].push_back(m_axi_araddr);
      for (int id = 0; id < 2; id++) begin
        ar_beats_owed[id] <= ar_beats_owed[id] +
                             ((ar_fire && int'(ar_snap) == id) ? int'(m_axi_arlen) + 1 : 0) -
                             ((r_fire && int'(r_id1) == id) ? 1 : 0);
      end
    end
  end

  a_err_report :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid == exp_err &&
      (!err_valid || (err_resp == exp_resp && err_addr == exp_addr && err_source == exp_source)))
  else $error("error report differs from the first bad beat of its burst");

  // A burst goes out only with room for all its beats: what a client has
  // asked for on AR and not yet taken fits its pool and output queue
  a_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || unwind)
      ar_beats_owed[0] + r_level0 <= Store0 && ar_beats_owed[1] + r_level1 <= Store1)
  else $error("burst issued without room in its pool");

  a_unwind_drain :
  assert property (@(posedge clk) disable iff (!rst_n) unwind && $past(
      unwind
  ) && !m_axi_arvalid && bursts[0] == 0 && bursts[1] == 0 |-> idle)
  else $error("unwinding with nothing outstanding but not idle");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) idle |->
      bursts[0] == 0 && bursts[1] == 0 && !m_axi_arvalid)
  else $error("idle with a burst outstanding");

  a_outstanding_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(outstanding) == bursts[0] + bursts[1])
  else $error("outstanding count differs from AR and R traffic");

  // Bursts must cover each client's runs in order, with no gap or overlap
  logic [`ANM_ADDR_W-1:0] ar_run_addr [2] [$];
  int                     ar_run_beats[2] [$];
  int                     ar_issued   [2];
  logic                   ar_id;
  int                     ar_beats;
  logic                   ar_ok;

  always_comb begin
    ar_id = (m_axi_arid == `ANM_ARID_SNAP);
    ar_beats = int'(m_axi_arlen) + 1;
    ar_ok = (ar_run_beats[ar_id].size() > 0) &&
        (m_axi_araddr == ar_run_addr[ar_id][0] + `ANM_ADDR_W'(ar_issued[ar_id] * BeatBytes)) &&
        (ar_issued[ar_id] + ar_beats <= ar_run_beats[ar_id][0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      ar_run_addr[0].delete();
      ar_run_addr[1].delete();
      ar_run_beats[0].delete();
      ar_run_beats[1].delete();
      ar_issued[0] <= 0;
      ar_issued[1] <= 0;
    end else begin
      if (cmd0_fire) begin
        ar_run_addr[0].push_back(rd0_cmd_addr);
        ar_run_beats[0].push_back(int'(rd0_cmd_beats));
      end
      if (cmd1_fire) begin
        ar_run_addr[1].push_back(rd1_cmd_addr);
        ar_run_beats[1].push_back(int'(rd1_cmd_beats));
      end
      if (ar_fire && ar_ok) begin
        if (ar_issued[ar_id] + ar_beats == ar_run_beats[ar_id][0]) begin
          void'(ar_run_addr[ar_id].pop_front());
          void'(ar_run_beats[ar_id].pop_front());
          ar_issued[ar_id] <= 0;
        end else begin
          ar_issued[ar_id] <= ar_issued[ar_id] + ar_beats;
        end
      end
    end
  end

  a_ar_covers :
  assert property (@(posedge clk) disable iff (!rst_n || unwound) ar_fire |-> ar_ok)
  else $error("AR does not continue its client's oldest run");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |->
      (m_axi_rid == `ANM_ARID_CUBE && bursts[0] > 0) ||
      (m_axi_rid == `ANM_ARID_SNAP && bursts[1] > 0))
  else $error("R beat for an ID with no burst outstanding");

  a_client0_order :
  assert property (@(posedge clk) disable iff (!live_out) out0_fire |->
      r_level0 > 0 && out0_data == head0_data)
  else $error("client 0 beat out of R order, duplicated or invented");

  a_client1_order :
  assert property (@(posedge clk) disable iff (!live_out) out1_fire |->
      r_level1 > 0 && snap_data == head1_data)
  else $error("client 1 beat out of R order, duplicated or invented");

  a_client0_run :
  assert property (@(posedge clk) disable iff (!live_out) out0_fire |->
      out0_tag == head0_tag && out0_last == head0_last)
  else $error("client 0 tag or run end wrong");

  a_client0_sink :
  assert property (@(posedge clk) disable iff (!live_out) !(cube_valid && mapbk_valid) &&
      (!cube_valid || cube_tag[`ANM_RTAG_SINK] == `ANM_SINK_CUBE) &&
      (!mapbk_valid || mapbk_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK))
  else $error("client 0 beat on the wrong sink");

  a_client1_run :
  assert property (@(posedge clk) disable iff (!live_out) out1_fire |-> snap_last == head1_last)
  else $error("client 1 run end wrong");

  a_idle_delivered :
  assert property (@(posedge clk) disable iff (!rst_n || unwound) idle |->
      beats_owed[0] == 0 && beats_owed[1] == 0 && r_level0 == 0 && r_level1 == 0)
  else $error("idle with beats still owed to a client");

  a_delivered_once :
  assert property (@(posedge clk) disable iff (!rst_n || unwound)
      beats_owed[0] >= 0 && beats_owed[1] >= 0)
  else $error("more beats delivered than commanded");

endmodule

bind anm_axi_rd anm_axi_rd_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .RD0_POOL_BEATS (RD0_POOL_BEATS),
    .RD1_POOL_BEATS (RD1_POOL_BEATS),
    .CELL_BEATS     (CELL_BEATS)
) u_anm_axi_rd_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .job_clear    (job_clear),
    .unwind       (unwind),
    .rd0_cmd_valid(rd0_cmd_valid),
    .rd0_cmd_ready(rd0_cmd_ready),
    .rd0_cmd_addr (rd0_cmd_addr),
    .rd0_cmd_beats(rd0_cmd_beats),
    .rd0_cmd_tag  (rd0_cmd_tag),
    .rd1_cmd_valid(rd1_cmd_valid),
    .rd1_cmd_ready(rd1_cmd_ready),
    .rd1_cmd_addr (rd1_cmd_addr),
    .rd1_cmd_beats(rd1_cmd_beats),
    .cube_valid   (cube_valid),
    .cube_ready   (cube_ready),
    .cube_data    (cube_data),
    .cube_tag     (cube_tag),
    .cube_last    (cube_last),
    .mapbk_valid  (mapbk_valid),
    .mapbk_ready  (mapbk_ready),
    .mapbk_data   (mapbk_data),
    .mapbk_tag    (mapbk_tag),
    .mapbk_last   (mapbk_last),
    .snap_valid   (snap_valid),
    .snap_ready   (snap_ready),
    .snap_data    (snap_data),
    .snap_last    (snap_last),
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
    .m_axi_rlast  (m_axi_rlast),
    .err_valid    (err_valid),
    .err_resp     (err_resp),
    .err_addr     (err_addr),
    .err_source   (err_source),
    .outstanding  (outstanding),
    .idle         (idle)
);
