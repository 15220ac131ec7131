// Proof harness for the AXI read master at a small size
//
// Data is one bit wide. The environment may mark one R beat of each client
// at a time (data 1, every other beat 0) and one accepted run of each client
// at a time. We count what is ahead of the marked beat or run and check that
// it reaches the client exactly when everything ahead of it has, and that the
// marked run's bursts cover it without gap or overlap. Since the marks are
// free, this holds for every beat and every run.

`include "anm_defs.vh"

module anm_axi_rd_formal #(
    parameter int POOL0 = 4,
    parameter int POOL1 = 2,
    parameter int MAXO  = 2,
    parameter int RUNS0 = 2,
    parameter int RUNS1 = 2,
    parameter int CELL  = 3,
    parameter int BURST = 2,
    parameter int RUNMAX = 6
) (
    input logic                   clk,
    // Free choices of the environment
    input logic                   any_cmd0,
    input logic [`ANM_ADDR_W-1:0] any_addr0,
    input logic [            2:0] any_beats0,
    input logic [`ANM_RTAG_W-1:0] any_tag0,
    input logic                   any_cmd1,
    input logic [`ANM_ADDR_W-1:0] any_addr1,
    input logic [            2:0] any_beats1,
    input logic                   any_cube_ready,
    input logic                   any_mapbk_ready,
    input logic                   any_snap_ready,
    input logic                   any_arready,
    input logic                   any_r_go,
    input logic                   any_r_id,
    input logic [            1:0] any_r_resp,
    input logic                   any_mark,
    input logic                   any_run_mark,
    input logic                   any_unwind,
    input logic                   any_end,
    input logic                   any_clear
);

  localparam int DataW = 1;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  localparam int AddrW = 14;
  localparam int OutDepth = 4;
  localparam int CntW = 5;
  localparam logic [CntW-1:0] Store0 = CntW'(POOL0 + OutDepth);
  localparam logic [CntW-1:0] Store1 = CntW'(POOL1 + OutDepth);

  // One reset cycle, then free running
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Job control as the sequencer drives it. Unwinding ends only once the
  // read master is idle, and job_clear follows in the next cycle. A job
  // start clears an idle master.
  logic unwind;
  logic unwind_prev;
  logic end_clear;
  logic job_clear;
  logic idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unwind    <= 1'b0;
      end_clear <= 1'b0;
    end else begin
      end_clear <= unwind && idle && any_end;
      if (unwind) unwind <= !(idle && any_end);
      else unwind <= any_unwind && !job_clear;
    end
    unwind_prev <= rst_n && unwind;
  end

  assign job_clear = rst_n && (end_clear || (any_clear && idle && !unwind));
  wire flush = unwind || job_clear;

  // Commands held until taken, runs of 1 to RUNMAX beats in the low 8 KB
  logic                    rd0_cmd_valid;
  logic                    rd0_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd0_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd0_cmd_beats;
  logic [ `ANM_RTAG_W-1:0] rd0_cmd_tag;
  logic                    rd1_cmd_valid;
  logic                    rd1_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd1_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd1_cmd_beats;

  always_comb begin
    assume (!rd0_cmd_valid || (rd0_cmd_beats != '0 && 32'(rd0_cmd_beats) <= RUNMAX &&
                               rd0_cmd_addr[`ANM_ADDR_W-1:AddrW-1] == '0 &&
                               rd0_cmd_addr[4:0] == '0));
    assume (!rd1_cmd_valid || (rd1_cmd_beats != '0 && 32'(rd1_cmd_beats) <= RUNMAX &&
                               rd1_cmd_addr[`ANM_ADDR_W-1:AddrW-1] == '0 &&
                               rd1_cmd_addr[4:0] == '0));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd0_cmd_valid <= 1'b0;
      rd1_cmd_valid <= 1'b0;
    end else begin
      if (!rd0_cmd_valid || rd0_cmd_ready) begin
        rd0_cmd_valid <= any_cmd0;
        rd0_cmd_addr  <= any_addr0;
        rd0_cmd_beats <= `ANM_BEATS_W'(any_beats0);
        rd0_cmd_tag   <= any_tag0;
      end
      if (!rd1_cmd_valid || rd1_cmd_ready) begin
        rd1_cmd_valid <= any_cmd1;
        rd1_cmd_addr  <= any_addr1;
        rd1_cmd_beats <= `ANM_BEATS_W'(any_beats1);
      end
    end
  end

  // DUT
  logic                   cube_valid;
  logic [      DataW-1:0] cube_data;
  logic [`ANM_RTAG_W-1:0] cube_tag;
  logic                   cube_last;
  logic                   mapbk_valid;
  logic [      DataW-1:0] mapbk_data;
  logic [`ANM_RTAG_W-1:0] mapbk_tag;
  logic                   mapbk_last;
  logic                   snap_valid;
  logic [      DataW-1:0] snap_data;
  logic                   snap_last;
  logic                   arvalid;
  logic [  `ANM_ID_W-1:0] arid;
  logic [`ANM_ADDR_W-1:0] araddr;
  logic [ `ANM_LEN_W-1:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic                   rvalid;
  logic                   rready;
  logic [  `ANM_ID_W-1:0] rid;
  logic [      DataW-1:0] rdata;
  logic [            1:0] rresp;
  logic                   rlast;
  logic                   err_valid;
  logic [            1:0] err_resp;
  logic [`ANM_ADDR_W-1:0] err_addr;
  logic                   err_source;
  logic [`ANM_OUTS_W-1:0] outstanding;

  anm_axi_rd #(
      .RD0_POOL_BEATS (POOL0),
      .RD1_POOL_BEATS (POOL1),
      .MAX_OUTSTANDING(MAXO),
      .RD0_RUNS       (RUNS0),
      .RD1_RUNS       (RUNS1),
      .CELL_BEATS     (CELL),
      .BURST_BEATS    (BURST),
      .DATA_W         (DataW)
  ) u_dut (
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
      .cube_ready   (any_cube_ready),
      .cube_data    (cube_data),
      .cube_tag     (cube_tag),
      .cube_last    (cube_last),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (any_mapbk_ready),
      .mapbk_data   (mapbk_data),
      .mapbk_tag    (mapbk_tag),
      .mapbk_last   (mapbk_last),
      .snap_valid   (snap_valid),
      .snap_ready   (any_snap_ready),
      .snap_data    (snap_data),
      .snap_last    (snap_last),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(any_arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (rresp),
      .m_axi_rlast  (rlast),
      .err_valid    (err_valid),
      .err_resp     (err_resp),
      .err_addr     (err_addr),
      .err_source   (err_source),
      .outstanding  (outstanding),
      .idle         (idle)
  );

  // Slave: burst lengths and addresses per ID in AR order, IDs interleave
  // freely on R, any response on any beat
  logic [           2:0] sq_len  [2][MAXO];
  logic [     AddrW-1:0] sq_addr [2][MAXO];
  logic [1:0][           1:0] sq_head;
  logic [1:0][           1:0] sq_tail;
  logic [1:0][           2:0] sq_count;
  logic [1:0][           2:0] sq_beat;
  logic [1:0][      CntW-1:0] sq_owed;
  logic [1:0] sq_bad;
  logic [           2:0] slave_bursts;

  wire                   ar_fire = arvalid && any_arready;
  wire                   ar_id = (arid == `ANM_ARID_SNAP);
  wire  [      CntW-1:0] ar_beats = CntW'(arlen) + 1'b1;
  wire                   r_pick = any_r_id;
  wire                   r_fire = rvalid && rready;
  wire  [           2:0] r_len = sq_len[r_pick][sq_head[r_pick]];
  wire  [     AddrW-1:0] r_addr = sq_addr[r_pick][sq_head[r_pick]];
  wire                   r_bad = (rresp != `ANM_RESP_OKAY);

  assign rvalid = rst_n && any_r_go && (sq_count[r_pick] != 3'd0);
  assign rid    = r_pick ? `ANM_ARID_SNAP : `ANM_ARID_CUBE;
  assign rlast  = (sq_beat[r_pick] == r_len);
  assign rresp  = any_r_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 2; id++) begin
        sq_head[id]  <= '0;
        sq_tail[id]  <= '0;
        sq_count[id] <= '0;
        sq_beat[id]  <= '0;
        sq_owed[id]  <= '0;
        sq_bad[id]   <= 1'b0;
      end
      slave_bursts <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        logic push;
        logic pop;
        logic beat;
        push = ar_fire && (ar_id == id[0]);
        beat = r_fire && (r_pick == id[0]);
        pop  = beat && rlast;
        if (push) begin
          sq_len[id][sq_tail[id]]  <= arlen[2:0];
          sq_addr[id][sq_tail[id]] <= araddr[AddrW-1:0];
          sq_tail[id] <= (32'(sq_tail[id]) == MAXO - 1) ? '0 : sq_tail[id] + 2'd1;
        end
        if (pop) sq_head[id] <= (32'(sq_head[id]) == MAXO - 1) ? '0 : sq_head[id] + 2'd1;
        if (beat) begin
          sq_beat[id] <= rlast ? '0 : sq_beat[id] + 3'd1;
          sq_bad[id]  <= !rlast && (sq_bad[id] || r_bad);
        end
        sq_count[id] <= sq_count[id] + 3'(push) - 3'(pop);
        sq_owed[id]  <= sq_owed[id] + (push ? ar_beats : '0) - CntW'(beat);
      end
      slave_bursts <= slave_bursts + 3'(ar_fire) - 3'(r_fire && rlast);
    end
  end

  // Client side
  logic [1:0] out_fire;
  logic [1:0] out_data;
  logic [1:0] out_last;
  logic [1:0] cmd_fire;
  logic [1:0][2:0] cmd_beats;
  logic [1:0][AddrW-1:0] cmd_addr;
  logic [1:0] ar_take;
  logic [1:0] r_take;
  logic [1:0] mark;

  always_comb begin
    out_fire[0] = (cube_valid && any_cube_ready) || (mapbk_valid && any_mapbk_ready);
    out_fire[1] = snap_valid && any_snap_ready;
    out_data[0] = mapbk_valid ? mapbk_data[0] : cube_data[0];
    out_data[1] = snap_data[0];
    out_last[0] = mapbk_valid ? mapbk_last : cube_last;
    out_last[1] = snap_last;
    cmd_fire[0] = rd0_cmd_valid && rd0_cmd_ready && !unwind;
    cmd_fire[1] = rd1_cmd_valid && rd1_cmd_ready && !unwind;
    cmd_beats[0] = rd0_cmd_beats[2:0];
    cmd_beats[1] = rd1_cmd_beats[2:0];
    cmd_addr[0] = rd0_cmd_addr[AddrW-1:0];
    cmd_addr[1] = rd1_cmd_addr[AddrW-1:0];
    ar_take[0] = ar_fire && !ar_id && !unwind;
    ar_take[1] = ar_fire && ar_id && !unwind;
    r_take[0] = r_fire && !r_pick && !flush;
    r_take[1] = r_fire && r_pick && !flush;
  end

  // Marked beat per client
  logic [1:0][CntW-1:0] held;
  logic [1:0] btrk;
  logic [1:0][CntW-1:0] bahead;

  assign mark[0] = any_mark && !btrk[0] && r_take[0];
  assign mark[1] = any_mark && !btrk[1] && r_take[1];
  assign rdata   = mark[r_pick];

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || flush) begin
        held[c] <= '0;
        btrk[c] <= 1'b0;
      end else begin
        held[c] <= held[c] + CntW'(r_take[c]) - CntW'(out_fire[c]);
        if (mark[c]) begin
          btrk[c]   <= 1'b1;
          bahead[c] <= held[c] - CntW'(out_fire[c]);
        end else if (btrk[c] && out_fire[c]) begin
          if (bahead[c] == '0) btrk[c] <= 1'b0;
          else bahead[c] <= bahead[c] - 1'b1;
        end
      end
    end
  end

  // Marked run per client, followed to the client and on AR. Positions
  // count beats: rahead beats of the client stream lie ahead of the run's
  // first beat, and aahead beats of the AR stream.
  logic [1:0][CntW-1:0] ar_owed;
  logic [1:0][CntW-1:0] owed;
  logic [1:0] rtrk;
  logic [1:0] atrk;
  logic [1:0][CntW-1:0] rahead;
  logic [1:0][CntW-1:0] aahead;
  logic [1:0][2:0] rbeats;
  logic [1:0][2:0] rdone;
  logic [1:0][2:0] aissued;
  logic [1:0][AddrW-1:0] raddr;
  logic [`ANM_RTAG_W-1:0] rtag;
  logic [1:0] run_mark;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      owed[c] = held[c] + sq_owed[c] + ar_owed[c];
      run_mark[c] = any_run_mark && cmd_fire[c] && !rtrk[c] && !atrk[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || flush) begin
        ar_owed[c] <= '0;
        rtrk[c]    <= 1'b0;
        atrk[c]    <= 1'b0;
      end else begin
        ar_owed[c] <= ar_owed[c] + (cmd_fire[c] ? CntW'(cmd_beats[c]) : '0) -
                      (ar_take[c] ? ar_beats : '0);
        if (run_mark[c]) begin
          rtrk[c]    <= 1'b1;
          atrk[c]    <= 1'b1;
          rahead[c]  <= owed[c] - CntW'(out_fire[c]);
          aahead[c]  <= ar_owed[c] - (ar_take[c] ? ar_beats : '0);
          rbeats[c]  <= cmd_beats[c];
          raddr[c]   <= cmd_addr[c];
          rdone[c]   <= '0;
          aissued[c] <= '0;
          if (c == 0) rtag <= rd0_cmd_tag;
        end else begin
          if (rtrk[c] && out_fire[c]) begin
            if (rahead[c] != '0) begin
              rahead[c] <= rahead[c] - 1'b1;
            end else if (rdone[c] + 3'd1 == rbeats[c]) begin
              rtrk[c] <= 1'b0;
            end else begin
              rdone[c] <= rdone[c] + 3'd1;
            end
          end
          if (atrk[c] && ar_take[c]) begin
            if (aahead[c] != '0) begin
              aahead[c] <= aahead[c] - ar_beats;
            end else begin
              aissued[c] <= aissued[c] + ar_beats[2:0];
              if (CntW'(aissued[c]) + ar_beats == CntW'(rbeats[c])) atrk[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Expected error report: the first bad beat of each burst, one cycle later
  logic                   exp_err;
  logic [            1:0] exp_resp;
  logic [     AddrW-1:0] exp_addr;
  logic                   exp_source;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      exp_err <= 1'b0;
    end else begin
      exp_err <= r_fire && r_bad && !sq_bad[r_pick];
    end
    if (r_fire) begin
      exp_resp   <= rresp;
      exp_addr   <= r_addr;
      exp_source <= r_pick;
    end
  end

  logic rst_prev;
  logic dropped;
  logic arvalid_prev;
  logic arready_prev;
  logic [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W-1:0] ar_prev;

  always_ff @(posedge clk) begin
    rst_prev     <= rst_n;
    dropped      <= rst_n && !job_clear && (dropped || (r_fire && unwind));
    arvalid_prev <= rst_n && arvalid;
    arready_prev <= any_arready;
    ar_prev      <= {arid, araddr, arlen};
  end

  wire [AddrW-1:0] ar_expect0 = raddr[0] + AddrW'(32'(aissued[0]) * BeatBytes);
  wire [AddrW-1:0] ar_expect1 = raddr[1] + AddrW'(32'(aissued[1]) * BeatBytes);
  wire [AddrW-1:0] ar_expect = ar_id ? ar_expect1 : ar_expect0;

  // Beats reach each client in R order, none lost, duplicated or invented
  p_beat_order0 :
  assert property (@(posedge clk) !rst_n || !out_fire[0] ||
                   (held[0] != '0 && out_data[0] == (btrk[0] && bahead[0] == '0)));

  p_beat_order1 :
  assert property (@(posedge clk) !rst_n || !out_fire[1] ||
                   (held[1] != '0 && out_data[1] == (btrk[1] && bahead[1] == '0)));

  // Run ends and tags follow the commands, client 0 beats go to their sink
  p_run0 :
  assert property (@(posedge clk) !rst_n || !out_fire[0] || !rtrk[0] || rahead[0] != '0 ||
                   (out_last[0] == (rdone[0] + 3'd1 == rbeats[0]) &&
                    (mapbk_valid ? mapbk_tag : cube_tag) == rtag));

  p_run1 :
  assert property (@(posedge clk) !rst_n || !out_fire[1] || !rtrk[1] || rahead[1] != '0 ||
                   snap_last == (rdone[1] + 3'd1 == rbeats[1]));

  p_sink :
  assert property (@(posedge clk) !rst_n || (!(cube_valid && mapbk_valid) &&
                   (!cube_valid || cube_tag[`ANM_RTAG_SINK] == `ANM_SINK_CUBE) &&
                   (!mapbk_valid || mapbk_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK)));

  // Bursts cover each client's runs in order, with no gap or overlap
  p_ar_covers :
  assert property (@(posedge clk) !rst_n || !ar_fire || unwind ||
                   (araddr[`ANM_ADDR_W-1:AddrW] == '0 && ar_beats <= ar_owed[ar_id] &&
                    (!atrk[ar_id] || (aahead[ar_id] != '0 ? ar_beats <= aahead[ar_id] :
                     (araddr[AddrW-1:0] == ar_expect &&
                      CntW'(aissued[ar_id]) + ar_beats <= CntW'(rbeats[ar_id]))))));

  // No burst crosses a 4 KB page or is longer than a cell, fixed attributes
  p_ar_shape :
  assert property (@(posedge clk) !rst_n || !arvalid ||
                   (32'(araddr[11:0]) + (32'(arlen) + 1) * BeatBytes <= `ANM_PAGE_BYTES &&
                    32'(arlen) < CELL && araddr[4:0] == '0 &&
                    (arid == `ANM_ARID_CUBE || arid == `ANM_ARID_SNAP) &&
                    arsize == `ANM_AXI_SIZE_32B && arburst == `ANM_AXI_BURST_INCR &&
                    arcache == 4'b0011 && arprot == 3'b000));

  // AR held with its payload until taken
  p_ar_hold :
  assert property (@(posedge clk) !rst_n || !arvalid_prev || arready_prev ||
                   (arvalid && {arid, araddr, arlen} == ar_prev));

  // Burst limit, as counted by the DUT and by the slave
  p_outstanding :
  assert property (@(posedge clk) !rst_n ||
                   (32'(outstanding) <= MAXO && outstanding == `ANM_OUTS_W'(slave_bursts)));

  // A burst goes out only with room for all its beats: what a client has
  // asked for and not yet taken fits its pool and output queue
  p_reserved :
  assert property (@(posedge clk) !rst_n || unwind ||
                   (sq_owed[0] + held[0] <= Store0 && sq_owed[1] + held[1] <= Store1));

  p_rready :
  assert property (@(posedge clk) !rst_n || !rst_prev || rready);

  // The first bad beat of each burst is reported with its burst address
  p_error :
  assert property (@(posedge clk) !rst_n || (err_valid == exp_err && (!err_valid ||
                   (err_resp == exp_resp && err_source == exp_source &&
                    err_addr == `ANM_ADDR_W'(exp_addr)))));

  // Unwinding: nothing reaches a client, no new burst, and idle once the
  // last outstanding beat has been taken
  p_unwind_quiet :
  assert property (@(posedge clk) !rst_n || !unwind ||
                   (!cube_valid && !mapbk_valid && !snap_valid &&
                    (!arvalid || arvalid_prev || !unwind_prev)));

  p_unwind_drain :
  assert property (@(posedge clk) !rst_n || !unwind || !unwind_prev || arvalid ||
                   slave_bursts != '0 || idle);

  // Idle means every commanded beat was delivered and nothing is outstanding
  p_idle :
  assert property (@(posedge clk) !rst_n || !idle ||
                   (slave_bursts == '0 && !arvalid && owed[0] == '0 && owed[1] == '0));

  // Invariants for induction. They tie the DUT's queues, pools and counts
  // to the slave, the marks and the counts of this harness.
  localparam int Pool[2] = '{POOL0, POOL1};
  localparam int Runs[2] = '{RUNS0, RUNS1};
  localparam int PoolMax = (POOL0 > POOL1) ? POOL0 : POOL1;
  localparam int AddrEnd = (1 << (AddrW - 1)) + (RUNMAX - 1) * BeatBytes;
  localparam int RunsMax = (RUNS0 > RUNS1) ? RUNS0 : RUNS1;

  // DUT state per client, pulled out by hierarchical name
  logic [1:0][`ANM_OUTS_W-1:0] in_free;
  logic [1:0][7:0] in_filled;
  logic [1:0] in_pend;
  logic [1:0] in_pend_bank;
  logic [1:0] in_pend_last;
  logic [`ANM_RTAG_W-1:0] in_pend_tag;
  logic [1:0][1:0] in_pend_data;
  logic [1:0][`ANM_BEATS_W-1:0] in_run_count;
  logic [1:0][7:0] in_rd_lin;
  logic [1:0][7:0] in_wr_lin;
  logic [1:0][PoolMax-1:0] in_ring;
  logic [1:0][3:0] in_out_count;
  logic [1:0][1:0] in_out_rd;
  logic [1:0][1:0] in_out_wr;
  logic [1:0][3:0][`ANM_RTAG_W+1:0] in_out_mem;
  logic [1:0][3:0] in_run_fill;
  logic [1:0][1:0] in_run_rd;
  logic [1:0][1:0] in_run_wr;
  logic [1:0][RunsMax-1:0][`ANM_RTAG_W+`ANM_BEATS_W-1:0] in_run_mem;
  logic [1:0] in_busy;
  logic [1:0][`ANM_ADDR_W-1:0] in_sp_addr;
  logic [1:0][`ANM_BEATS_W-1:0] in_sp_left;
  logic [1:0][4:0] in_sp_len;
  logic [1:0] in_sp_last;
  logic [1:0][3:0] in_addr_count;
  logic [1:0][1:0] in_addr_rd;
  logic [1:0][1:0] in_addr_wr;
  logic [1:0][MAXO-1:0][`ANM_ADDR_W-1:0] in_addr_mem;
  logic [1:0] in_err_seen;

  always_comb begin
    in_free[0]      = `ANM_OUTS_W'(u_dut.u_buf0.free_reg);
    in_free[1]      = `ANM_OUTS_W'(u_dut.u_buf1.free_reg);
    in_filled[0]    = 8'(u_dut.u_buf0.filled_reg);
    in_filled[1]    = 8'(u_dut.u_buf1.filled_reg);
    in_pend[0]      = u_dut.u_buf0.pend_reg;
    in_pend[1]      = u_dut.u_buf1.pend_reg;
    in_pend_bank[0] = u_dut.u_buf0.pend_bank_reg;
    in_pend_bank[1] = u_dut.u_buf1.pend_bank_reg;
    in_pend_last[0] = u_dut.u_buf0.pend_last_reg;
    in_pend_last[1] = u_dut.u_buf1.pend_last_reg;
    in_pend_tag     = u_dut.u_buf0.pend_tag_reg;
    in_pend_data[0] = {u_dut.u_buf0.g_bank[1].u_ram.g_flops.rdata_reg[0],
                       u_dut.u_buf0.g_bank[0].u_ram.g_flops.rdata_reg[0]};
    in_pend_data[1] = {u_dut.u_buf1.g_bank[1].u_ram.g_flops.rdata_reg[0],
                       u_dut.u_buf1.g_bank[0].u_ram.g_flops.rdata_reg[0]};
    in_run_count[0] = u_dut.u_buf0.run_count_reg;
    in_run_count[1] = u_dut.u_buf1.run_count_reg;
    in_rd_lin[0]    = 8'(u_dut.u_buf0.rd_row_reg) * 8'd2 + 8'(u_dut.u_buf0.rd_bank_reg);
    in_rd_lin[1]    = 8'(u_dut.u_buf1.rd_row_reg) * 8'd2 + 8'(u_dut.u_buf1.rd_bank_reg);
    in_wr_lin[0]    = 8'(u_dut.u_buf0.wr_row_reg) * 8'd2 + 8'(u_dut.u_buf0.wr_bank_reg);
    in_wr_lin[1]    = 8'(u_dut.u_buf1.wr_row_reg) * 8'd2 + 8'(u_dut.u_buf1.wr_bank_reg);
    in_ring         = '0;
    for (int k = 0; k < POOL0; k++) begin
      in_ring[0][k] = (k % 2 == 0) ? u_dut.u_buf0.g_bank[0].u_ram.g_flops.mem[k/2][0] :
                                     u_dut.u_buf0.g_bank[1].u_ram.g_flops.mem[k/2][0];
    end
    for (int k = 0; k < POOL1; k++) begin
      in_ring[1][k] = (k % 2 == 0) ? u_dut.u_buf1.g_bank[0].u_ram.g_flops.mem[k/2][0] :
                                     u_dut.u_buf1.g_bank[1].u_ram.g_flops.mem[k/2][0];
    end
    in_out_count[0] = 4'(u_dut.u_buf0.u_out.g_flops.count_reg);
    in_out_count[1] = 4'(u_dut.u_buf1.u_out.g_flops.count_reg);
    in_out_rd[0]    = 2'(u_dut.u_buf0.u_out.g_flops.rd_ptr_reg);
    in_out_rd[1]    = 2'(u_dut.u_buf1.u_out.g_flops.rd_ptr_reg);
    in_out_wr[0]    = 2'(u_dut.u_buf0.u_out.g_flops.wr_ptr_reg);
    in_out_wr[1]    = 2'(u_dut.u_buf1.u_out.g_flops.wr_ptr_reg);
    for (int j = 0; j < 4; j++) begin
      in_out_mem[0][j] = u_dut.u_buf0.u_out.g_flops.mem[j];
      in_out_mem[1][j] = {4'd0, u_dut.u_buf1.u_out.g_flops.mem[j][1:0]};
    end
    in_run_fill[0]  = 4'(u_dut.u_buf0.u_runs.g_flops.count_reg);
    in_run_fill[1]  = 4'(u_dut.u_buf1.u_runs.g_flops.count_reg);
    in_run_rd[0]    = 2'(u_dut.u_buf0.u_runs.g_flops.rd_ptr_reg);
    in_run_rd[1]    = 2'(u_dut.u_buf1.u_runs.g_flops.rd_ptr_reg);
    in_run_wr[0]    = 2'(u_dut.u_buf0.u_runs.g_flops.wr_ptr_reg);
    in_run_wr[1]    = 2'(u_dut.u_buf1.u_runs.g_flops.wr_ptr_reg);
    in_run_mem      = '0;
    for (int j = 0; j < RUNS0; j++) in_run_mem[0][j] = u_dut.u_buf0.u_runs.g_flops.mem[j];
    for (int j = 0; j < RUNS1; j++) begin
      in_run_mem[1][j] = {3'd0, u_dut.u_buf1.u_runs.g_flops.mem[j]};
    end
    in_busy[0]      = u_dut.u_split0.busy_reg;
    in_busy[1]      = u_dut.u_split1.busy_reg;
    in_sp_addr[0]   = u_dut.u_split0.addr_reg;
    in_sp_addr[1]   = u_dut.u_split1.addr_reg;
    in_sp_left[0]   = u_dut.u_split0.left_reg;
    in_sp_left[1]   = u_dut.u_split1.left_reg;
    in_sp_len[0]    = u_dut.u_split0.len_reg;
    in_sp_len[1]    = u_dut.u_split1.len_reg;
    in_sp_last[0]   = u_dut.u_split0.last_reg;
    in_sp_last[1]   = u_dut.u_split1.last_reg;
    in_addr_count[0] = 4'(u_dut.u_addr0.g_flops.count_reg);
    in_addr_count[1] = 4'(u_dut.u_addr1.g_flops.count_reg);
    in_addr_rd[0]   = 2'(u_dut.u_addr0.g_flops.rd_ptr_reg);
    in_addr_rd[1]   = 2'(u_dut.u_addr1.g_flops.rd_ptr_reg);
    in_addr_wr[0]   = 2'(u_dut.u_addr0.g_flops.wr_ptr_reg);
    in_addr_wr[1]   = 2'(u_dut.u_addr1.g_flops.wr_ptr_reg);
    for (int j = 0; j < MAXO; j++) begin
      in_addr_mem[0][j] = u_dut.u_addr0.g_flops.mem[j];
      in_addr_mem[1][j] = u_dut.u_addr1.g_flops.mem[j];
    end
    in_err_seen[0]  = u_dut.err_seen0_reg;
    in_err_seen[1]  = u_dut.err_seen1_reg;
  end

  wire steady = !(unwind && unwind_prev);
  wire av = u_dut.arvalid_reg;
  wire av_id = (u_dut.arid_reg == `ANM_ARID_SNAP);
  wire [CntW-1:0] av_beats = CntW'(u_dut.arlen_reg) + 1'b1;

  always_comb begin
    if (rst_n) begin
      assert (u_dut.live_reg || !rst_prev);
      assert (!end_clear || (idle && !unwind && unwind_prev));
      assert (!arvalid_prev || rst_prev);
      assert (u_dut.outstanding_reg == `ANM_OUTS_W'(slave_bursts));
      assert (u_dut.granted_reg == `ANM_OUTS_W'(slave_bursts) + `ANM_OUTS_W'(av));
      assert (32'(u_dut.granted_reg) <= MAXO);
      assert (slave_bursts == sq_count[0] + sq_count[1]);
      assert (!av || (u_dut.arid_reg == `ANM_ARID_CUBE || u_dut.arid_reg == `ANM_ARID_SNAP));
      assert (!av || (32'(u_dut.arlen_reg) < CELL && u_dut.araddr_reg[4:0] == '0 &&
                      u_dut.araddr_reg[`ANM_ADDR_W-1:AddrW] == '0 &&
                      32'(u_dut.araddr_reg[11:5]) + 32'(av_beats) <= 128 &&
                      32'(u_dut.araddr_reg[AddrW-1:0]) + 32'(av_beats) * BeatBytes <= AddrEnd));
      assert (!exp_err || exp_resp != `ANM_RESP_OKAY);
      assert (u_dut.err_valid_reg == exp_err);
      assert (!exp_err || (u_dut.err_resp_reg == exp_resp &&
                           u_dut.err_source_reg == exp_source &&
                           u_dut.err_addr_reg == `ANM_ADDR_W'(exp_addr)));

      for (int c = 0; c < 2; c++) begin
        logic avc;
        logic rvc;
        int sum;
        int ahead;
        int pos;
        int start;
        int q;
        logic found;
        avc = av && (av_id == c[0]);
        rvc = u_dut.r_valid_reg && (u_dut.r_pool1_reg == c[0]);

        // Slave queue and the DUT's address queue
        assert (32'(sq_count[c]) <= MAXO && 32'(sq_head[c]) < MAXO);
        assert (32'(sq_tail[c]) == (32'(sq_head[c]) + 32'(sq_count[c])) % MAXO);
        assert (32'(in_addr_count[c]) <= MAXO);
        assert (32'(in_addr_wr[c]) == (32'(in_addr_rd[c]) + 32'(in_addr_count[c])) % MAXO);
        assert (in_addr_count[c] == 4'(sq_count[c]) + 4'(avc));
        sum = 0;
        for (int i = 0; i < MAXO; i++) begin
          if (i < 32'(sq_count[c])) begin
            assert (in_addr_mem[c][(32'(in_addr_rd[c]) + i) % MAXO] ==
                    `ANM_ADDR_W'(sq_addr[c][(32'(sq_head[c]) + i) % MAXO]));
            assert (32'(sq_len[c][(32'(sq_head[c]) + i) % MAXO]) < CELL);
            sum += 32'(sq_len[c][(32'(sq_head[c]) + i) % MAXO]) + 1;
          end
        end
        if (avc) begin
          assert (in_addr_mem[c][(32'(in_addr_rd[c]) + 32'(sq_count[c])) % MAXO] ==
                  u_dut.araddr_reg);
        end
        assert (32'(sq_owed[c]) == sum - 32'(sq_beat[c]));
        assert (sq_count[c] != '0 || (sq_beat[c] == '0 && !sq_bad[c]));
        assert (sq_count[c] == '0 || sq_beat[c] <= sq_len[c][sq_head[c]]);
        assert (in_err_seen[c] == sq_bad[c]);

        // Splitter
        if (in_busy[c]) begin
          assert (in_sp_len[c] != '0 && 14'(in_sp_len[c]) <= in_sp_left[c]);
          assert (in_sp_last[c] == (in_sp_left[c] == 14'(in_sp_len[c])));
          assert (32'(in_sp_len[c]) <= CELL && 32'(in_sp_left[c]) <= RUNMAX);
          assert (in_sp_addr[c][4:0] == '0 && in_sp_addr[c][`ANM_ADDR_W-1:AddrW] == '0);
          assert (32'(in_sp_addr[c][11:5]) + 32'(in_sp_len[c]) <= 128);
          assert (32'(in_sp_addr[c][AddrW-1:0]) + 32'(in_sp_left[c]) * BeatBytes <= AddrEnd);
          assert (in_run_fill[c] != '0);
        end

        // Queues of the pool
        assert (32'(in_out_count[c]) + 32'(in_pend[c]) <= 4);
        assert (32'(in_out_wr[c]) == (32'(in_out_rd[c]) + 32'(in_out_count[c])) % 4);
        assert (32'(in_run_fill[c]) <= Runs[c]);
        assert (32'(in_run_wr[c]) == (32'(in_run_rd[c]) + 32'(in_run_fill[c])) % Runs[c]);
        assert (32'(in_filled[c]) <= Pool[c] && 32'(in_free[c]) <= Pool[c]);
        assert (32'(in_rd_lin[c]) < Pool[c]);
        assert (32'(in_wr_lin[c]) == (32'(in_rd_lin[c]) + 32'(in_filled[c])) % Pool[c]);
        assert (32'(held[c]) == 32'(rvc) + 32'(in_filled[c]) + 32'(in_pend[c]) +
                32'(in_out_count[c]));

        if (!steady) begin
          assert (32'(in_free[c]) == Pool[c] && in_filled[c] == '0 && !rvc && !in_pend[c] &&
                  in_out_count[c] == '0 && in_run_fill[c] == '0 && !in_busy[c] &&
                  in_run_count[c] == '0);
        end else begin
          // Claimed space covers every beat asked for and not yet read out
          assert (Pool[c] - 32'(in_free[c]) == 32'(sq_owed[c]) + (avc ? 32'(av_beats) : 0) +
                  32'(rvc) + 32'(in_filled[c]));
          assert (32'(ar_owed[c]) == (in_busy[c] ? 32'(in_sp_left[c]) : 0) +
                  (avc ? 32'(av_beats) : 0));
        end

        // Marked beat: every buffered beat carries 1 exactly at its position
        assert (!btrk[c] || bahead[c] < held[c]);
        for (int j = 0; j < 4; j++) begin
          if (j < 32'(in_out_count[c])) begin
            assert (in_out_mem[c][(32'(in_out_rd[c]) + j) % 4][0] ==
                    (btrk[c] && 32'(bahead[c]) == j));
          end
        end
        pos = 32'(in_out_count[c]);
        if (in_pend[c]) begin
          assert (in_pend_data[c][in_pend_bank[c]] == (btrk[c] && 32'(bahead[c]) == pos));
          pos += 1;
        end
        for (int i = 0; i < PoolMax; i++) begin
          if (i < 32'(in_filled[c])) begin
            assert (in_ring[c][(32'(in_rd_lin[c]) + i) % Pool[c]] ==
                    (btrk[c] && 32'(bahead[c]) == pos + i));
          end
        end
        if (rvc) begin
          assert (u_dut.r_data_reg[0] == (btrk[c] && 32'(bahead[c]) == pos + 32'(in_filled[c])));
        end

        // Runs: lengths in the run queue cover every beat not yet read out
        // of the ring, and the marked run sits where its position says
        q = 32'(in_out_count[c]) + 32'(in_pend[c]);
        sum = 0;
        for (int k = 0; k < RunsMax; k++) begin
          if (k < 32'(in_run_fill[c])) begin
            assert (32'(in_run_mem[c][(32'(in_run_rd[c]) + k) % Runs[c]][`ANM_BEATS_W-1:0]) <
                    RUNMAX);
            sum += 32'(in_run_mem[c][(32'(in_run_rd[c]) + k) % Runs[c]][`ANM_BEATS_W-1:0]) + 1;
          end
        end
        if (in_run_fill[c] == '0) begin
          assert (in_run_count[c] == '0);
        end else begin
          assert (in_run_count[c] <= in_run_mem[c][in_run_rd[c]][`ANM_BEATS_W-1:0]);
        end
        if (steady) begin
          assert (sum - 32'(in_run_count[c]) == 32'(in_filled[c]) + 32'(rvc) +
                  32'(sq_owed[c]) + 32'(ar_owed[c]));
        end
        if (rtrk[c]) begin
          assert (rdone[c] < rbeats[c] && rbeats[c] != '0 && 32'(rbeats[c]) <= RUNMAX);
          assert (rahead[c] == '0 || rdone[c] == '0);
          assert (32'(owed[c]) >= 32'(rahead[c]) + 32'(rbeats[c]) - 32'(rdone[c]));
          start = 32'(rahead[c]) - 32'(rdone[c]);
          for (int j = 0; j < 4; j++) begin
            if (j < 32'(in_out_count[c]) && j >= start && j < start + 32'(rbeats[c])) begin
              assert (in_out_mem[c][(32'(in_out_rd[c]) + j) % 4][1] ==
                      (j == start + 32'(rbeats[c]) - 1));
              if (c == 0) assert (in_out_mem[0][(32'(in_out_rd[0]) + j) % 4][5:2] == rtag);
            end
          end
          if (in_pend[c] && q - 1 >= start && q - 1 < start + 32'(rbeats[c])) begin
            assert (in_pend_last[c] == (q - 1 == start + 32'(rbeats[c]) - 1));
            if (c == 0) assert (in_pend_tag == rtag);
          end
          if (start + 32'(rbeats[c]) > q) begin
            ahead = q - 32'(in_run_count[c]);
            found = 1'b0;
            for (int k = 0; k < RunsMax; k++) begin
              if (k < 32'(in_run_fill[c]) && ahead == start) begin
                found = 1'b1;
                assert (32'(in_run_mem[c][(32'(in_run_rd[c]) + k) % Runs[c]][`ANM_BEATS_W-1:0]) ==
                        32'(rbeats[c]) - 1);
                if (c == 0) begin
                  assert (in_run_mem[0][(32'(in_run_rd[0]) + k) % Runs[0]][`ANM_BEATS_W+:`ANM_RTAG_W] == rtag);
                end
              end
              if (k < 32'(in_run_fill[c])) begin
                ahead += 32'(in_run_mem[c][(32'(in_run_rd[c]) + k) % Runs[c]][`ANM_BEATS_W-1:0]) + 1;
              end
            end
            assert (found);
          end
        end

        // Marked run on AR: in the pending AR, in the splitter, or done
        if (atrk[c]) begin
          int a;
          int pend_beats;
          a = 32'(aahead[c]) - 32'(aissued[c]);
          pend_beats = avc ? 32'(av_beats) : 0;
          assert (32'(aissued[c]) < 32'(rbeats[c]) && rbeats[c] != '0);
          assert (aahead[c] == '0 || aissued[c] == '0);
          assert (a <= pend_beats);
          if (pend_beats > 0 && a <= 0) begin
            assert (u_dut.araddr_reg[AddrW-1:0] == raddr[c] + AddrW'((0 - a) * BeatBytes));
            assert (pend_beats - a <= 32'(rbeats[c]));
            if (32'(rbeats[c]) + a - pend_beats != 0) begin
              assert (in_busy[c] && 32'(in_sp_left[c]) == 32'(rbeats[c]) + a - pend_beats);
              assert (in_sp_addr[c][AddrW-1:0] ==
                      raddr[c] + AddrW'((pend_beats - a) * BeatBytes));
            end
          end else begin
            assert (a <= 0 || a == pend_beats);
            assert (in_busy[c] && 32'(in_sp_left[c]) == 32'(rbeats[c]) + a - pend_beats);
            assert (in_sp_addr[c][AddrW-1:0] == raddr[c] + AddrW'((pend_beats - a) * BeatBytes));
          end
        end
        assert (rtrk[c] || !atrk[c]);
        if (rtrk[c]) begin
          int client_start;
          int ar_start;
          client_start = 32'(rahead[c]) - 32'(rdone[c]);
          ar_start = 32'(aahead[c]) - 32'(aissued[c]);
          if (atrk[c]) begin
            assert (client_start == ar_start + 32'(held[c]) + 32'(sq_owed[c]));
          end else begin
            assert (client_start + 32'(rbeats[c]) <= 32'(held[c]) + 32'(sq_owed[c]));
          end
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_limit_both : cover (32'(outstanding) == MAXO && out_fire[0] && out_fire[1]);
      c_page : cover (ar_take[0] && atrk[0] && aahead[0] == '0 && aissued[0] != '0 &&
                      araddr[11:0] == 12'h000);
      c_unwind_error : cover (unwind && err_valid && err_resp == `ANM_RESP_EXOKAY);
      c_slverr : cover (err_valid && err_resp == `ANM_RESP_SLVERR);
      c_decerr : cover (err_valid && err_resp == `ANM_RESP_DECERR);
      c_drained : cover (end_clear && dropped);
      c_order : cover (out_fire[0] && out_data[0] && out_fire[1] && out_data[1]);
    end
  end

endmodule
