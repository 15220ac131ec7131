// AXI read master checks

`include "anm_defs.vh"

module anm_axi_rd_chk #(
    parameter int MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING,
    parameter int RD0_POOL_BEATS  = `ANM_RD0_POOL_BEATS,
    parameter int RD1_POOL_BEATS  = `ANM_RD1_POOL_BEATS,
    parameter int CELL_BEATS      = `ANM_CELL_BEATS,
    parameter int BURST_BEATS     = `ANM_BURST_BEATS
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      job_clear,
    input logic                      unwind,
    input logic                      rd0_cmd_valid,
    input logic                      rd0_cmd_ready,
    input logic [   `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input logic [  `ANM_BEATS_W-1:0] rd0_cmd_beats,
    input logic [   `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                      rd1_cmd_valid,
    input logic                      rd1_cmd_ready,
    input logic [   `ANM_ADDR_W-1:0] rd1_cmd_addr,
    input logic [  `ANM_BEATS_W-1:0] rd1_cmd_beats,
    input logic                      rd2_cmd_valid,
    input logic                      rd2_cmd_ready,
    input logic [   `ANM_ADDR_W-1:0] rd2_cmd_addr,
    input logic [  `ANM_BEATS_W-1:0] rd2_cmd_beats,
    input logic                      cube_valid,
    input logic                      cube_ready,
    input logic [   `ANM_DATA_W-1:0] cube_data,
    input logic [   `ANM_RTAG_W-1:0] cube_tag,
    input logic                      cube_last,
    input logic                      mapbk_valid,
    input logic                      mapbk_ready,
    input logic [   `ANM_DATA_W-1:0] mapbk_data,
    input logic [   `ANM_RTAG_W-1:0] mapbk_tag,
    input logic                      mapbk_last,
    input logic                      snap_valid,
    input logic                      snap_ready,
    input logic [   `ANM_DATA_W-1:0] snap_data,
    input logic                      snap_last,
    input logic                      cmrd_valid,
    input logic [   `ANM_DATA_W-1:0] cmrd_data,
    input logic                      m_axi_arvalid,
    input logic                      m_axi_arready,
    input logic [     `ANM_ID_W-1:0] m_axi_arid,
    input logic [   `ANM_ADDR_W-1:0] m_axi_araddr,
    input logic [    `ANM_LEN_W-1:0] m_axi_arlen,
    input logic [               2:0] m_axi_arsize,
    input logic [               1:0] m_axi_arburst,
    input logic [               3:0] m_axi_arcache,
    input logic [               2:0] m_axi_arprot,
    input logic                      m_axi_rvalid,
    input logic                      m_axi_rready,
    input logic [     `ANM_ID_W-1:0] m_axi_rid,
    input logic [   `ANM_DATA_W-1:0] m_axi_rdata,
    input logic [               1:0] m_axi_rresp,
    input logic                      m_axi_rlast,
    input logic                      err_valid,
    input logic [               1:0] err_resp,
    input logic [   `ANM_ADDR_W-1:0] err_addr,
    input logic [`ANM_ERR_SRC_W-1:0] err_source,
    input logic [   `ANM_OUTS_W-1:0] outstanding,
    input logic                      idle,
    // Internal state: bursts ready for AR and granted, per client
    input logic [               2:0] want,
    input logic [               2:0] grant
);

  localparam int Clients = 3;
  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  // Each pool also holds up to four beats in its output queue
  localparam int Store0 = RD0_POOL_BEATS + 4;
  localparam int Store1 = RD1_POOL_BEATS + 4;
  // A client that wants AR waits for at most one grant to each other client
  localparam int FairGrants = Clients - 1;

  // Client of an ID, cube for any ID the master never issues
  function automatic int client_of(logic [`ANM_ID_W-1:0] id);
    if (id == `ANM_ARID_CMAP) return 2;
    if (id == `ANM_ARID_SNAP) return 1;
    return 0;
  endfunction

  function automatic logic [`ANM_ERR_SRC_W-1:0] source_of(int client);
    if (client == 2) return `ANM_ERR_SRC_CM_RD;
    if (client == 1) return `ANM_ERR_SRC_SNAP;
    return `ANM_ERR_SRC_CUBE;
  endfunction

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
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_cmd2 (
      .clk    (clk),
      .rst_n  (rst_n && !unwind),
      .valid  (rd2_cmd_valid),
      .ready  (rd2_cmd_ready),
      .payload({rd2_cmd_addr, rd2_cmd_beats})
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
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (!rd0_cmd_valid || rd0_cmd_beats != '0) && (!rd1_cmd_valid || rd1_cmd_beats != '0) &&
      (!rd2_cmd_valid || (rd2_cmd_beats != '0 && int'(rd2_cmd_beats) <= BURST_BEATS)))
  else $error("read command of zero beats, or a clutter command over %0d", BURST_BEATS);

  // Burst shape
  wire [12:0] ar_end = {1'b0, m_axi_araddr[11:0]} + 13'((int'(m_axi_arlen) + 1) * BeatBytes);

  a_ar_fixed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid |->
      m_axi_arsize == `ANM_AXI_SIZE_32B && m_axi_arburst == `ANM_AXI_BURST_INCR &&
      m_axi_arcache == 4'b0011 && m_axi_arprot == 3'b000 && m_axi_araddr[4:0] == 5'd0)
  else $error("AR attributes");

  a_ar_id :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid |->
      (m_axi_arid == `ANM_ARID_CUBE || m_axi_arid == `ANM_ARID_SNAP ||
       m_axi_arid == `ANM_ARID_CMAP))
  else $error("ARID outside the three clients");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_arvalid |->
      ar_end <= 13'(PageBytes) && int'(m_axi_arlen) < CELL_BEATS &&
      (m_axi_arid != `ANM_ARID_CMAP || int'(m_axi_arlen) < BURST_BEATS))
  else $error("AR crosses 4 KB or is too long for its client");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(outstanding) <= MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", MAX_OUTSTANDING);

  a_rready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) |-> m_axi_rready)
  else $error("R stalled");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear |->
      outstanding == '0 && !m_axi_arvalid && !cmrd_valid)
  else $error("job_clear with bursts outstanding");

  a_err_resp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      err_valid |-> err_resp != `ANM_RESP_OKAY)
  else $error("error report with an OKAY response");

  // Unwinding stops client beats and new bursts, and ends in idle once the
  // last outstanding beat has been taken
  a_unwind_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |->
      !cube_valid && !mapbk_valid && !snap_valid && !cmrd_valid)
  else $error("client beat while unwinding");

  a_unwind_no_ar :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $past(unwind) && m_axi_arvalid |-> $past(m_axi_arvalid))
  else $error("new AR while unwinding");

  // Round robin. A client whose burst is ready keeps it ready until it is
  // granted, and meanwhile sees at most one grant to each other client.
  int passed_over[Clients];
  wire flush = unwind || job_clear;

  always_ff @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      if (!rst_n || flush || !want[c] || grant[c]) passed_over[c] <= 0;
      else if (grant != '0) passed_over[c] <= passed_over[c] + 1;
    end
  end

  a_grant_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $onehot0(grant) && ((grant & ~want) == '0))
  else $error("AR grant to several clients or to one without a burst");

  a_want_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (want & ~grant) != '0 && !flush |=> (($past(
      want & ~grant
  ) & ~want) == '0))
  else $error("ready burst withdrawn before its grant");

  a_fair :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      passed_over[0] <= FairGrants && passed_over[1] <= FairGrants &&
      passed_over[2] <= FairGrants)
  else $error("AR round robin passed a waiting client over more than %0d times", FairGrants);

  // Reference of what each client must see: ID c returns client c's beats in
  // AR order, so the client stream must equal the R stream of its ID, and
  // the tags and run ends must follow the commands. Client 2 has no run end,
  // but its beats are still counted against each command.
  logic [`ANM_DATA_W-1:0] r_stream[Clients][$];
  int run_beats[Clients][$];
  logic [`ANM_RTAG_W-1:0] run_tag[$];
  int run_done[Clients];
  int bursts[Clients];
  int beats_owed[Clients];
  logic unwound;

  logic [Clients-1:0] cmd_fire;
  logic [Clients-1:0] out_fire;
  int cmd_beats[Clients];
  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_fire = m_axi_rvalid && m_axi_rready;
  int r_client;
  int ar_client;

  logic [`ANM_DATA_W-1:0] out_data[Clients];
  logic [`ANM_DATA_W-1:0] head_data[Clients];
  logic head_last[Clients];
  int r_level[Clients];
  logic [`ANM_RTAG_W-1:0] out0_tag;
  logic out0_last;
  logic [`ANM_RTAG_W-1:0] head0_tag;

  always_comb begin
    cmd_fire[0] = rd0_cmd_valid && rd0_cmd_ready && !unwind;
    cmd_fire[1] = rd1_cmd_valid && rd1_cmd_ready && !unwind;
    cmd_fire[2] = rd2_cmd_valid && rd2_cmd_ready && !unwind;
    cmd_beats[0] = int'(rd0_cmd_beats);
    cmd_beats[1] = int'(rd1_cmd_beats);
    cmd_beats[2] = int'(rd2_cmd_beats);
    out_fire[0] = (cube_valid && cube_ready) || (mapbk_valid && mapbk_ready);
    out_fire[1] = snap_valid && snap_ready;
    out_fire[2] = cmrd_valid;
    out_data[0] = mapbk_valid ? mapbk_data : cube_data;
    out_data[1] = snap_data;
    out_data[2] = cmrd_data;
    out0_tag = mapbk_valid ? mapbk_tag : cube_tag;
    out0_last = mapbk_valid ? mapbk_last : cube_last;
    r_client = client_of(m_axi_rid);
    ar_client = client_of(m_axi_arid);
    for (int c = 0; c < Clients; c++) begin
      r_level[c]   = r_stream[c].size();
      head_data[c] = (r_level[c] > 0) ? r_stream[c][0] : '0;
      head_last[c] = (run_beats[c].size() > 0) && (run_done[c] + 1 == run_beats[c][0]);
    end
    head0_tag = (run_tag.size() > 0) ? run_tag[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      for (int c = 0; c < Clients; c++) begin
        r_stream[c].delete();
        run_beats[c].delete();
        run_done[c]   <= 0;
        beats_owed[c] <= 0;
      end
      run_tag.delete();
    end else begin
      if (cmd_fire[0]) run_tag.push_back(rd0_cmd_tag);
      if (r_fire) r_stream[r_client].push_back(m_axi_rdata);
      for (int c = 0; c < Clients; c++) begin
        if (cmd_fire[c]) run_beats[c].push_back(cmd_beats[c]);
        if (out_fire[c] && r_level[c] > 0) void'(r_stream[c].pop_front());
        if (out_fire[c] && run_beats[c].size() > 0) begin
          if (head_last[c]) begin
            void'(run_beats[c].pop_front());
            if (c == 0) void'(run_tag.pop_front());
            run_done[c] <= 0;
          end else begin
            run_done[c] <= run_done[c] + 1;
          end
        end
        beats_owed[c] <= beats_owed[c] + (cmd_fire[c] ? cmd_beats[c] : 0) - (out_fire[c] ? 1 : 0);
      end
    end
  end

  // Bursts outstanding per ID, for R beats without an AR
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Clients; c++) bursts[c] <= 0;
    end else begin
      for (int c = 0; c < Clients; c++) begin
        bursts[c] <= bursts[c] + ((ar_fire && ar_client == c) ? 1 : 0) -
                     ((r_fire && m_axi_rlast && r_client == c) ? 1 : 0);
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
  logic [`ANM_ADDR_W-1:0] burst_addr[Clients][$];
  logic bad_seen[Clients];
  logic exp_err;
  logic [1:0] exp_resp;
  logic [`ANM_ADDR_W-1:0] exp_addr;
  logic [`ANM_ERR_SRC_W-1:0] exp_source;
  int ar_beats_owed[Clients];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int c = 0; c < Clients; c++) begin
        burst_addr[c].delete();
        bad_seen[c] <= 1'b0;
        ar_beats_owed[c] <= 0;
      end
      exp_err <= 1'b0;
    end else begin
      exp_err <= !job_clear && r_fire && m_axi_rresp != `ANM_RESP_OKAY && !bad_seen[r_client];
      if (r_fire) begin
        exp_resp <= m_axi_rresp;
        exp_addr <= (burst_addr[r_client].size() > 0) ? burst_addr[r_client][0] : '0;
        exp_source <= source_of(r_client);
        bad_seen[r_client] <= !m_axi_rlast && (bad_seen[r_client] || m_axi_rresp != `ANM_RESP_OKAY);
        if (m_axi_rlast && burst_addr[r_client].size() > 0) begin
          void'(burst_addr[r_client].pop_front());
        end
      end
      if (ar_fire) burst_addr[ar_client].push_back(m_axi_araddr);
      for (int c = 0; c < Clients; c++) begin
        ar_beats_owed[c] <= ar_beats_owed[c] +
                            ((ar_fire && ar_client == c) ? int'(m_axi_arlen) + 1 : 0) -
                            ((r_fire && r_client == c) ? 1 : 0);
      end
    end
  end

  a_err_report :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) err_valid == exp_err &&
      (!err_valid || (err_resp == exp_resp && err_addr == exp_addr && err_source == exp_source)))
  else $error("error report differs from the first bad beat of its burst");

  // A burst goes out only with room for all its beats: what a client has
  // asked for on AR and not yet taken fits its pool and output queue
  a_reserved :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      ar_beats_owed[0] + r_level[0] <= Store0 && ar_beats_owed[1] + r_level[1] <= Store1)
  else $error("burst issued without room in its pool");

  a_unwind_drain :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind && $past(rst_n) && $past(unwind) && !m_axi_arvalid && bursts[0] == 0 &&
        bursts[1] == 0 && bursts[2] == 0 |-> idle)
  else $error("unwinding with nothing outstanding but not idle");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) idle |->
      bursts[0] == 0 && bursts[1] == 0 && bursts[2] == 0 && !m_axi_arvalid)
  else $error("idle with a burst outstanding");

  a_outstanding_count :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(outstanding) == bursts[0] + bursts[1] + bursts[2])
  else $error("outstanding count differs from AR and R traffic");

  // Bursts must cover each client's runs in order, with no gap or overlap
  logic [`ANM_ADDR_W-1:0] ar_run_addr [Clients] [$];
  int                     ar_run_beats[Clients] [$];
  int                     ar_issued   [Clients];
  int                     ar_beats;
  logic                   ar_ok;
  logic [`ANM_ADDR_W-1:0] cmd_addr    [Clients];

  always_comb begin
    cmd_addr[0] = rd0_cmd_addr;
    cmd_addr[1] = rd1_cmd_addr;
    cmd_addr[2] = rd2_cmd_addr;
    ar_beats = int'(m_axi_arlen) + 1;
    ar_ok = (ar_run_beats[ar_client].size() > 0) &&
        (m_axi_araddr == ar_run_addr[ar_client][0] +
         `ANM_ADDR_W'(ar_issued[ar_client] * BeatBytes)) &&
        (ar_issued[ar_client] + ar_beats <= ar_run_beats[ar_client][0]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      for (int c = 0; c < Clients; c++) begin
        ar_run_addr[c].delete();
        ar_run_beats[c].delete();
        ar_issued[c] <= 0;
      end
    end else begin
      for (int c = 0; c < Clients; c++) begin
        if (cmd_fire[c]) begin
          ar_run_addr[c].push_back(cmd_addr[c]);
          ar_run_beats[c].push_back(cmd_beats[c]);
        end
      end
      if (ar_fire && ar_ok) begin
        if (ar_issued[ar_client] + ar_beats == ar_run_beats[ar_client][0]) begin
          void'(ar_run_addr[ar_client].pop_front());
          void'(ar_run_beats[ar_client].pop_front());
          ar_issued[ar_client] <= 0;
        end else begin
          ar_issued[ar_client] <= ar_issued[ar_client] + ar_beats;
        end
      end
    end
  end

  a_ar_covers :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwound) ar_fire |-> ar_ok)
  else $error("AR does not continue its client's oldest run");

  // A clutter piece of up to BURST_BEATS beats goes out whole
  a_ar_cmap_whole :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwound)
      ar_fire && ar_client == 2 && ar_ok |->
      ar_issued[2] + ar_beats == ar_run_beats[2][0] || ar_end == 13'(PageBytes))
  else $error("clutter burst cut inside a page");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_rvalid |->
      (m_axi_rid == `ANM_ARID_CUBE && bursts[0] > 0) ||
      (m_axi_rid == `ANM_ARID_SNAP && bursts[1] > 0) ||
      (m_axi_rid == `ANM_ARID_CMAP && bursts[2] > 0))
  else $error("R beat for an ID with no burst outstanding");

  a_client0_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear) out_fire[0] |->
      r_level[0] > 0 && out_data[0] == head_data[0])
  else $error("client 0 beat out of R order, duplicated or invented");

  a_client1_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear) out_fire[1] |->
      r_level[1] > 0 && out_data[1] == head_data[1])
  else $error("client 1 beat out of R order, duplicated or invented");

  a_client2_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear) out_fire[2] |->
      r_level[2] > 0 && out_data[2] == head_data[2])
  else $error("client 2 beat out of R order, duplicated or invented");

  // Client 2 has no ready, so every beat taken on R must reach it in the
  // next cycle unless the job is flushing
  a_client2_prompt :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear)
      r_level[2] == 0 || out_fire[2])
  else $error("client 2 beat held back");

  a_client2_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear)
      out_fire[2] |-> run_beats[2].size() > 0)
  else $error("client 2 beat beyond its commands");

  a_client0_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear) out_fire[0] |->
      out0_tag == head0_tag && out0_last == head_last[0])
  else $error("client 0 tag or run end wrong");

  a_client0_sink :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear)
      !(cube_valid && mapbk_valid) &&
      (!cube_valid || cube_tag[`ANM_RTAG_SINK] == `ANM_SINK_CUBE) &&
      (!mapbk_valid || mapbk_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK))
  else $error("client 0 beat on the wrong sink");

  a_client1_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind || job_clear)
      out_fire[1] |-> snap_last == head_last[1])
  else $error("client 1 run end wrong");

  a_idle_delivered :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwound) idle |->
      beats_owed[0] == 0 && beats_owed[1] == 0 && beats_owed[2] == 0 && r_level[0] == 0 &&
      r_level[1] == 0 && r_level[2] == 0 && run_beats[2].size() == 0)
  else $error("idle with beats still owed to a client");

  a_delivered_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwound)
      beats_owed[0] >= 0 && beats_owed[1] >= 0 && beats_owed[2] >= 0)
  else $error("more beats delivered than commanded");

endmodule

bind anm_axi_rd anm_axi_rd_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .RD0_POOL_BEATS (RD0_POOL_BEATS),
    .RD1_POOL_BEATS (RD1_POOL_BEATS),
    .CELL_BEATS     (CELL_BEATS),
    .BURST_BEATS    (BURST_BEATS)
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
    .rd2_cmd_valid(rd2_cmd_valid),
    .rd2_cmd_ready(rd2_cmd_ready),
    .rd2_cmd_addr (rd2_cmd_addr),
    .rd2_cmd_beats(rd2_cmd_beats),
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
    .cmrd_valid   (cmrd_valid),
    .cmrd_data    (cmrd_data),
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
    .idle         (idle),
    .want         ({want2, want1, want0}),
    .grant        ({grant2, grant1, grant0})
);
