// Proof harness of the AXI read master at a small size

`include "anm_defs.vh"

module anm_axi_rd_formal #(
    parameter int POOL0  = 8,
    parameter int POOL1  = 4,
    parameter int MAXO   = 4,
    parameter int RUNS0  = 4,
    parameter int RUNS1  = 2,
    parameter int CELL   = 4,
    parameter int BURST  = 2,
    parameter int RUNMAX = 7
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
    input logic                   any_cmd2,
    input logic [`ANM_ADDR_W-1:0] any_addr2,
    input logic [            2:0] any_beats2,
    input logic                   any_cube_ready,
    input logic                   any_mapbk_ready,
    input logic                   any_snap_ready,
    input logic                   any_arready,
    input logic                   any_r_valid,
    input logic [            1:0] any_r_id,
    input logic [            1:0] any_r_resp,
    input logic                   any_mark,
    input logic                   any_run_mark,
    input logic                   any_unwind,
    input logic                   any_end,
    input logic                   any_clear
);

  localparam int Clients = 3;
  localparam int DataW = 1;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  localparam int AddrW = 14;
  localparam int OutDepth = 4;
  localparam int SlotW = (MAXO > 1) ? $clog2(MAXO) : 1;
  localparam int BurstW = $clog2(2 * MAXO + 1);
  localparam int PoolTop = (POOL0 > POOL1) ? POOL0 : POOL1;
  localparam int CntW = $clog2(PoolTop + OutDepth + 2 + MAXO * CELL + CELL + RUNMAX);
  localparam logic [CntW-1:0] Store0 = CntW'(POOL0 + OutDepth);
  localparam logic [CntW-1:0] Store1 = CntW'(POOL1 + OutDepth);
  // Longest burst of each client: pieces of up to CELL beats for the
  // pooled clients, up to BURST beats for client 2
  localparam int BurstMax[Clients] = '{CELL, CELL, BURST};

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
  wire                     flush = unwind || job_clear;

  // Commands held until taken, or withdrawn while unwinding. Runs of 1 to
  // RUNMAX beats start in the low 8 KB.
  logic                    rd0_cmd_valid;
  logic                    rd0_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd0_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd0_cmd_beats;
  logic [ `ANM_RTAG_W-1:0] rd0_cmd_tag;
  logic                    rd1_cmd_valid;
  logic                    rd1_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd1_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd1_cmd_beats;
  logic                    rd2_cmd_valid;
  logic                    rd2_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd2_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd2_cmd_beats;

  always_comb begin
    assume (!rd0_cmd_valid || (rd0_cmd_beats != '0 && 32'(rd0_cmd_beats) <= RUNMAX &&
                               rd0_cmd_addr[`ANM_ADDR_W-1:AddrW-1] == '0 &&
                               rd0_cmd_addr[4:0] == '0));
    assume (!rd1_cmd_valid || (rd1_cmd_beats != '0 && 32'(rd1_cmd_beats) <= RUNMAX &&
                               rd1_cmd_addr[`ANM_ADDR_W-1:AddrW-1] == '0 &&
                               rd1_cmd_addr[4:0] == '0));
    assume (!rd2_cmd_valid || (rd2_cmd_beats != '0 && 32'(rd2_cmd_beats) <= RUNMAX &&
                               rd2_cmd_addr[`ANM_ADDR_W-1:AddrW-1] == '0 &&
                               rd2_cmd_addr[4:0] == '0));
    assume (any_r_id != 2'd3);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd0_cmd_valid <= 1'b0;
      rd1_cmd_valid <= 1'b0;
      rd2_cmd_valid <= 1'b0;
    end else begin
      if (!rd0_cmd_valid || rd0_cmd_ready || unwind) begin
        rd0_cmd_valid <= any_cmd0;
        rd0_cmd_addr  <= any_addr0;
        rd0_cmd_beats <= `ANM_BEATS_W'(any_beats0);
        rd0_cmd_tag   <= any_tag0;
      end
      if (!rd1_cmd_valid || rd1_cmd_ready || unwind) begin
        rd1_cmd_valid <= any_cmd1;
        rd1_cmd_addr  <= any_addr1;
        rd1_cmd_beats <= `ANM_BEATS_W'(any_beats1);
      end
      if (!rd2_cmd_valid || rd2_cmd_ready || unwind) begin
        rd2_cmd_valid <= any_cmd2;
        rd2_cmd_addr  <= any_addr2;
        rd2_cmd_beats <= `ANM_BEATS_W'(any_beats2);
      end
    end
  end

  // DUT
  logic                      cube_valid;
  logic [         DataW-1:0] cube_data;
  logic [   `ANM_RTAG_W-1:0] cube_tag;
  logic                      cube_last;
  logic                      mapbk_valid;
  logic [         DataW-1:0] mapbk_data;
  logic [   `ANM_RTAG_W-1:0] mapbk_tag;
  logic                      mapbk_last;
  logic                      snap_valid;
  logic [         DataW-1:0] snap_data;
  logic                      snap_last;
  logic                      cmrd_valid;
  logic [         DataW-1:0] cmrd_data;
  logic                      arvalid;
  logic [     `ANM_ID_W-1:0] arid;
  logic [   `ANM_ADDR_W-1:0] araddr;
  logic [    `ANM_LEN_W-1:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic                      rvalid;
  logic                      rready;
  logic [     `ANM_ID_W-1:0] rid;
  logic [         DataW-1:0] rdata;
  logic [               1:0] rresp;
  logic                      rlast;
  logic                      err_valid;
  logic [               1:0] err_resp;
  logic [   `ANM_ADDR_W-1:0] err_addr;
  logic [`ANM_ERR_SRC_W-1:0] err_source;
  logic [   `ANM_OUTS_W-1:0] outstanding;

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
      .rd2_cmd_valid(rd2_cmd_valid),
      .rd2_cmd_ready(rd2_cmd_ready),
      .rd2_cmd_addr (rd2_cmd_addr),
      .rd2_cmd_beats(rd2_cmd_beats),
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
      .cmrd_valid   (cmrd_valid),
      .cmrd_data    (cmrd_data),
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
  logic [       2:0]             slave_len    [Clients][MAXO];
  logic [ AddrW-1:0]             slave_addr   [Clients][MAXO];
  logic [       2:0][ SlotW-1:0] slave_head;
  logic [       2:0][ SlotW-1:0] slave_tail;
  logic [       2:0][BurstW-1:0] slave_count;
  logic [       2:0][       2:0] slave_beat;
  logic [       2:0][  CntW-1:0] slave_owed;
  logic [       2:0]             slave_bad;
  logic [BurstW-1:0]             slave_bursts;

  // Client of an ARID, and the ARID of a client
  function automatic logic [1:0] client_of(logic [`ANM_ID_W-1:0] id);
    if (id == `ANM_ARID_CMAP) return 2'd2;
    if (id == `ANM_ARID_SNAP) return 2'd1;
    return 2'd0;
  endfunction

  function automatic logic [`ANM_ID_W-1:0] id_of(logic [1:0] client);
    if (client == 2'd2) return `ANM_ARID_CMAP;
    if (client == 2'd1) return `ANM_ARID_SNAP;
    return `ANM_ARID_CUBE;
  endfunction

  function automatic logic [`ANM_ERR_SRC_W-1:0] source_of(logic [1:0] client);
    if (client == 2'd2) return `ANM_ERR_SRC_CM_RD;
    if (client == 2'd1) return `ANM_ERR_SRC_SNAP;
    return `ANM_ERR_SRC_CUBE;
  endfunction

  wire             ar_fire = arvalid && any_arready;
  wire [      1:0] ar_id = client_of(arid);
  wire [ CntW-1:0] ar_beats = CntW'(arlen) + 1'b1;
  wire [      1:0] r_pick = any_r_id;
  wire             r_fire = rvalid && rready;
  wire [      2:0] r_len = slave_len[r_pick][slave_head[r_pick]];
  wire [AddrW-1:0] r_addr = slave_addr[r_pick][slave_head[r_pick]];
  wire             r_bad = (rresp != `ANM_RESP_OKAY);

  assign rvalid = rst_n && any_r_valid && (slave_count[r_pick] != '0);
  assign rid    = id_of(r_pick);
  assign rlast  = (slave_beat[r_pick] == r_len);
  assign rresp  = any_r_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < Clients; id++) begin
        slave_head[id]  <= '0;
        slave_tail[id]  <= '0;
        slave_count[id] <= '0;
        slave_beat[id]  <= '0;
        slave_owed[id]  <= '0;
        slave_bad[id]   <= 1'b0;
      end
      slave_bursts <= '0;
    end else begin
      for (int id = 0; id < Clients; id++) begin
        logic push;
        logic pop;
        logic beat;
        push = ar_fire && (ar_id == id[1:0]);
        beat = r_fire && (r_pick == id[1:0]);
        pop  = beat && rlast;
        if (push) begin
          slave_len[id][slave_tail[id]] <= arlen[2:0];
          slave_addr[id][slave_tail[id]] <= araddr[AddrW-1:0];
          slave_tail[id] <= (32'(slave_tail[id]) == MAXO - 1) ? '0 : slave_tail[id] + 1'b1;
        end
        if (pop) slave_head[id] <= (32'(slave_head[id]) == MAXO - 1) ? '0 : slave_head[id] + 1'b1;
        if (beat) begin
          slave_beat[id] <= rlast ? '0 : slave_beat[id] + 3'd1;
          slave_bad[id]  <= !rlast && (slave_bad[id] || r_bad);
        end
        slave_count[id] <= slave_count[id] + BurstW'(push) - BurstW'(pop);
        slave_owed[id]  <= slave_owed[id] + (push ? ar_beats : '0) - CntW'(beat);
      end
      slave_bursts <= slave_bursts + BurstW'(ar_fire) - BurstW'(r_fire && rlast);
    end
  end

  // Client side
  logic [2:0] out_fire;
  logic [2:0] out_data;
  logic [1:0] out_last;
  logic [2:0] cmd_fire;
  logic [2:0][2:0] cmd_beats;
  logic [2:0][AddrW-1:0] cmd_addr;
  logic [2:0] ar_take;
  logic [2:0] r_take;
  logic [2:0] mark;

  always_comb begin
    out_fire[0]  = (cube_valid && any_cube_ready) || (mapbk_valid && any_mapbk_ready);
    out_fire[1]  = snap_valid && any_snap_ready;
    out_fire[2]  = cmrd_valid;
    out_data[0]  = mapbk_valid ? mapbk_data[0] : cube_data[0];
    out_data[1]  = snap_data[0];
    out_data[2]  = cmrd_data[0];
    out_last[0]  = mapbk_valid ? mapbk_last : cube_last;
    out_last[1]  = snap_last;
    cmd_fire[0]  = rd0_cmd_valid && rd0_cmd_ready && !unwind;
    cmd_fire[1]  = rd1_cmd_valid && rd1_cmd_ready && !unwind;
    cmd_fire[2]  = rd2_cmd_valid && rd2_cmd_ready && !unwind;
    cmd_beats[0] = rd0_cmd_beats[2:0];
    cmd_beats[1] = rd1_cmd_beats[2:0];
    cmd_beats[2] = rd2_cmd_beats[2:0];
    cmd_addr[0]  = rd0_cmd_addr[AddrW-1:0];
    cmd_addr[1]  = rd1_cmd_addr[AddrW-1:0];
    cmd_addr[2]  = rd2_cmd_addr[AddrW-1:0];
    for (int c = 0; c < Clients; c++) begin
      ar_take[c] = ar_fire && (ar_id == c[1:0]) && !unwind;
      r_take[c]  = r_fire && (r_pick == c[1:0]) && !flush;
    end
  end

  // Marked beat per client. Data is one bit wide, and the environment may mark
  // one R beat of each client at a time with a 1. We count the beats ahead of
  // it, and since the mark is free the order check covers every beat.
  logic [2:0][CntW-1:0] held;
  logic [2:0] beat_marked;
  logic [2:0][CntW-1:0] beat_ahead;

  always_comb begin
    for (int c = 0; c < Clients; c++) mark[c] = any_mark && !beat_marked[c] && r_take[c];
  end
  assign rdata = mark[r_pick];

  always_ff @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      if (!rst_n || flush) begin
        held[c] <= '0;
        beat_marked[c] <= 1'b0;
      end else begin
        held[c] <= held[c] + CntW'(r_take[c]) - CntW'(out_fire[c]);
        if (mark[c]) begin
          beat_marked[c] <= 1'b1;
          beat_ahead[c]  <= held[c] - CntW'(out_fire[c]);
        end else if (beat_marked[c] && out_fire[c]) begin
          if (beat_ahead[c] == '0) beat_marked[c] <= 1'b0;
          else beat_ahead[c] <= beat_ahead[c] - 1'b1;
        end
      end
    end
  end

  // Marked run per client, followed to the client and on AR. Positions
  // count beats: run_ahead beats of the client stream lie ahead of the run's
  // first beat, and ar_ahead beats of the AR stream.
  logic [2:0][CntW-1:0] ar_owed;
  logic [2:0][CntW-1:0] owed;
  logic [2:0] run_marked;
  logic [2:0] run_on_ar;
  logic [2:0][CntW-1:0] run_ahead;
  logic [2:0][CntW-1:0] ar_ahead;
  logic [2:0][2:0] run_beats;
  logic [2:0][2:0] run_done;
  logic [2:0][2:0] ar_issued;
  logic [2:0][AddrW-1:0] run_addr;
  logic [`ANM_RTAG_W-1:0] run_tag;
  logic [2:0] run_mark;

  always_comb begin
    for (int c = 0; c < Clients; c++) begin
      owed[c] = held[c] + slave_owed[c] + ar_owed[c];
      run_mark[c] = any_run_mark && cmd_fire[c] && !run_marked[c] && !run_on_ar[c];
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      if (!rst_n || flush) begin
        ar_owed[c] <= '0;
        run_marked[c]    <= 1'b0;
        run_on_ar[c]    <= 1'b0;
      end else begin
        ar_owed[c] <= ar_owed[c] + (cmd_fire[c] ? CntW'(cmd_beats[c]) : '0) -
                      (ar_take[c] ? ar_beats : '0);
        if (run_mark[c]) begin
          run_marked[c] <= 1'b1;
          run_on_ar[c]  <= 1'b1;
          run_ahead[c]  <= owed[c] - CntW'(out_fire[c]);
          ar_ahead[c]   <= ar_owed[c] - (ar_take[c] ? ar_beats : '0);
          run_beats[c]  <= cmd_beats[c];
          run_addr[c]   <= cmd_addr[c];
          run_done[c]   <= '0;
          ar_issued[c]  <= '0;
          if (c == 0) run_tag <= rd0_cmd_tag;
        end else begin
          if (run_marked[c] && out_fire[c]) begin
            if (run_ahead[c] != '0) begin
              run_ahead[c] <= run_ahead[c] - 1'b1;
            end else if (run_done[c] + 3'd1 == run_beats[c]) begin
              run_marked[c] <= 1'b0;
            end else begin
              run_done[c] <= run_done[c] + 3'd1;
            end
          end
          if (run_on_ar[c] && ar_take[c]) begin
            if (ar_ahead[c] != '0) begin
              ar_ahead[c] <= ar_ahead[c] - ar_beats;
            end else begin
              ar_issued[c] <= ar_issued[c] + ar_beats[2:0];
              if (CntW'(ar_issued[c]) + ar_beats == CntW'(run_beats[c])) run_on_ar[c] <= 1'b0;
            end
          end
        end
      end
    end
  end

  // Round robin: grants to the others while a client waits with a burst
  // ready, at most one to each
  logic [2:0] want;
  logic [2:0] grant;
  logic [2:0][1:0] passed_over;

  always_comb begin
    want  = {u_dut.want2, u_dut.want1, u_dut.want0};
    grant = {u_dut.grant2, u_dut.grant1, u_dut.grant0};
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < Clients; c++) begin
      if (!rst_n || flush || !want[c] || grant[c]) passed_over[c] <= '0;
      else if (grant != '0) passed_over[c] <= passed_over[c] + 2'd1;
    end
  end

  // Expected error report: the first bad beat of each burst, one cycle later
  logic                      exp_err;
  logic [               1:0] exp_resp;
  logic [         AddrW-1:0] exp_addr;
  logic [`ANM_ERR_SRC_W-1:0] exp_source;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      exp_err <= 1'b0;
    end else begin
      exp_err <= r_fire && r_bad && !slave_bad[r_pick];
    end
    if (r_fire) begin
      exp_resp   <= rresp;
      exp_addr   <= r_addr;
      exp_source <= source_of(r_pick);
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

  logic [AddrW-1:0] ar_expect;

  always_comb begin
    ar_expect = run_addr[ar_id] + AddrW'(32'(ar_issued[ar_id]) * BeatBytes);
  end

  // Beats reach each client in R order, none lost, duplicated or invented
  p_beat_order0 :
  assert property (@(posedge clk) !rst_n || !out_fire[0] ||
                   (held[0] != '0 && out_data[0] == (beat_marked[0] && beat_ahead[0] == '0)));

  p_beat_order1 :
  assert property (@(posedge clk) !rst_n || !out_fire[1] ||
                   (held[1] != '0 && out_data[1] == (beat_marked[1] && beat_ahead[1] == '0)));

  p_beat_order2 :
  assert property (@(posedge clk) !rst_n || !out_fire[2] ||
                   (held[2] != '0 && out_data[2] == (beat_marked[2] && beat_ahead[2] == '0)));

  // Client 2 takes no stall, so a beat taken from R must be offered in the
  // next cycle unless the job is flushing
  p_prompt2 :
  assert property (@(posedge clk) !rst_n || flush || held[2] == '0 || out_fire[2]);

  // Run ends and tags follow the commands, client 0 beats go to their sink
  p_run0 :
  assert property (@(posedge clk) !rst_n || !out_fire[0] || !run_marked[0] || run_ahead[0] != '0 ||
                   (out_last[0] == (run_done[0] + 3'd1 == run_beats[0]) &&
                    (mapbk_valid ? mapbk_tag : cube_tag) == run_tag));

  p_run1 :
  assert property (@(posedge clk) !rst_n || !out_fire[1] || !run_marked[1] || run_ahead[1] != '0 ||
                   snap_last == (run_done[1] + 3'd1 == run_beats[1]));

  p_sink :
  assert property (@(posedge clk) !rst_n || (!(cube_valid && mapbk_valid) &&
                   (!cube_valid || cube_tag[`ANM_RTAG_SINK] == `ANM_SINK_CUBE) &&
                   (!mapbk_valid || mapbk_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK)));

  // Bursts cover each client's runs in order, with no gap or overlap
  p_ar_covers :
  assert property (@(posedge clk) !rst_n || !ar_fire || unwind ||
                   (araddr[`ANM_ADDR_W-1:AddrW] == '0 && ar_beats <= ar_owed[ar_id] &&
                    (!run_on_ar[ar_id] || (ar_ahead[ar_id] != '0 ? ar_beats <= ar_ahead[ar_id] :
                     (araddr[AddrW-1:0] == ar_expect &&
                      CntW'(ar_issued[ar_id]) + ar_beats <= CntW'(run_beats[ar_id]))))));

  // No burst crosses a 4 KB page or is longer than its client allows, fixed
  // attributes
  p_ar_shape :
  assert property (@(posedge clk) !rst_n || !arvalid ||
                   (32'(araddr[11:0]) + (32'(arlen) + 1) * BeatBytes <= `ANM_PAGE_BYTES &&
                    32'(arlen) < CELL && araddr[4:0] == '0 &&
                    (arid == `ANM_ARID_CUBE || arid == `ANM_ARID_SNAP ||
                     (arid == `ANM_ARID_CMAP && 32'(arlen) < BURST)) &&
                    arsize == `ANM_AXI_SIZE_32B && arburst == `ANM_AXI_BURST_INCR &&
                    arcache == 4'b0011 && arprot == 3'b000));

  // AR held with its payload until taken
  p_ar_hold :
  assert property (@(posedge clk) !rst_n || !arvalid_prev || arready_prev ||
                   (arvalid && {arid, araddr, arlen} == ar_prev));

  // Burst limit over all three IDs, as counted by the DUT and by the slave
  p_outstanding :
  assert property (@(posedge clk) !rst_n ||
                   (32'(outstanding) <= MAXO && outstanding == `ANM_OUTS_W'(slave_bursts)));

  // A burst goes out only with room for all its beats: what a pooled client
  // has asked for and not yet taken fits its pool and output queue
  p_reserved :
  assert property (@(posedge clk) !rst_n || unwind ||
                   (slave_owed[0] + held[0] <= Store0 && slave_owed[1] + held[1] <= Store1));

  p_rready :
  assert property (@(posedge clk) !rst_n || !rst_prev || rready);

  // Round robin: one grant at a time, only to a client that wants, and a
  // waiting client passed over at most once by each other client
  p_fair :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - 3'd1)) == '0 && (grant & ~want) == '0 &&
                   passed_over[0] <= 2'd2 && passed_over[1] <= 2'd2 && passed_over[2] <= 2'd2));

  // The first bad beat of each burst is reported with its burst address
  p_error :
  assert property (@(posedge clk) !rst_n || (err_valid == exp_err && (!err_valid ||
                   (err_resp == exp_resp && err_source == exp_source &&
                    err_addr == `ANM_ADDR_W'(exp_addr)))));

  // Unwinding: nothing reaches a client, no new burst, and idle once the
  // last outstanding beat has been taken
  p_unwind_quiet :
  assert property (@(posedge clk) !rst_n || !unwind ||
                   (!cube_valid && !mapbk_valid && !snap_valid && !cmrd_valid &&
                    (!arvalid || arvalid_prev || !unwind_prev)));

  p_unwind_drain :
  assert property (@(posedge clk) !rst_n || !unwind || !unwind_prev || arvalid ||
                   slave_bursts != '0 || idle);

  // Idle means every commanded beat was delivered and nothing is outstanding
  p_idle :
  assert property (@(posedge clk) !rst_n || !idle ||
                   (slave_bursts == '0 && !arvalid && owed[0] == '0 && owed[1] == '0 &&
                    owed[2] == '0));

  // Invariants for induction. They tie the DUT's queues, pools and counts
  // to the slave, the marks and the counts of this harness.
  localparam int Pool[2] = '{POOL0, POOL1};
  localparam int Runs[2] = '{RUNS0, RUNS1};
  localparam int PoolMax = (POOL0 > POOL1) ? POOL0 : POOL1;
  localparam int AddrEnd = (1 << (AddrW - 1)) + (RUNMAX - 1) * BeatBytes;
  localparam int RunsMax = (RUNS0 > RUNS1) ? RUNS0 : RUNS1;

  // DUT state, pulled out by hierarchical name: pools of clients 0 and 1,
  // splitters, address queues and error flags of all three
  logic [1:0][`ANM_OUTS_W-1:0] dut_free;
  logic [1:0][7:0] dut_filled;
  logic [1:0] dut_pend;
  logic [1:0] dut_pend_bank;
  logic [1:0] dut_pend_last;
  logic [`ANM_RTAG_W-1:0] dut_pend_tag;
  logic [1:0][1:0] dut_pend_data;
  logic [1:0][`ANM_BEATS_W-1:0] dut_run_count;
  logic [1:0][7:0] dut_read_slot;
  logic [1:0][7:0] dut_write_slot;
  logic [1:0][PoolMax-1:0] dut_ring;
  logic [1:0][3:0] dut_out_count;
  logic [1:0][1:0] dut_out_rd;
  logic [1:0][1:0] dut_out_wr;
  logic [1:0][3:0][`ANM_RTAG_W+1:0] dut_out_mem;
  logic [1:0][7:0] dut_run_fill;
  logic [1:0][7:0] dut_run_rd;
  logic [1:0][7:0] dut_run_wr;
  logic [1:0][RunsMax-1:0][`ANM_RTAG_W+`ANM_BEATS_W-1:0] dut_run_mem;
  logic [2:0] dut_split_busy;
  logic [2:0][`ANM_ADDR_W-1:0] dut_split_addr;
  logic [2:0][`ANM_BEATS_W-1:0] dut_split_left;
  logic [2:0][4:0] dut_split_len;
  logic [2:0] dut_split_last;
  logic [2:0][7:0] dut_addr_count;
  logic [2:0][7:0] dut_addr_rd;
  logic [2:0][7:0] dut_addr_wr;
  logic [2:0][MAXO-1:0][`ANM_ADDR_W-1:0] dut_addr_mem;
  logic [2:0] dut_err_seen;

  always_comb begin
    dut_free[0] = `ANM_OUTS_W'(u_dut.u_buf0.free_reg);
    dut_free[1] = `ANM_OUTS_W'(u_dut.u_buf1.free_reg);
    dut_filled[0] = 8'(u_dut.u_buf0.filled_reg);
    dut_filled[1] = 8'(u_dut.u_buf1.filled_reg);
    dut_pend[0] = u_dut.u_buf0.pend_reg;
    dut_pend[1] = u_dut.u_buf1.pend_reg;
    dut_pend_bank[0] = u_dut.u_buf0.pend_bank_reg;
    dut_pend_bank[1] = u_dut.u_buf1.pend_bank_reg;
    dut_pend_last[0] = u_dut.u_buf0.pend_last_reg;
    dut_pend_last[1] = u_dut.u_buf1.pend_last_reg;
    dut_pend_tag = u_dut.u_buf0.pend_tag_reg;
    dut_pend_data[0] = {
      u_dut.u_buf0.g_bank[1].u_ram.g_flops.rdata_reg[0],
      u_dut.u_buf0.g_bank[0].u_ram.g_flops.rdata_reg[0]
    };
    dut_pend_data[1] = {
      u_dut.u_buf1.g_bank[1].u_ram.g_flops.rdata_reg[0],
      u_dut.u_buf1.g_bank[0].u_ram.g_flops.rdata_reg[0]
    };
    dut_run_count[0] = u_dut.u_buf0.run_count_reg;
    dut_run_count[1] = u_dut.u_buf1.run_count_reg;
    dut_read_slot[0] = 8'(u_dut.u_buf0.rd_row_reg) * 8'd2 + 8'(u_dut.u_buf0.rd_bank_reg);
    dut_read_slot[1] = 8'(u_dut.u_buf1.rd_row_reg) * 8'd2 + 8'(u_dut.u_buf1.rd_bank_reg);
    dut_write_slot[0] = 8'(u_dut.u_buf0.wr_row_reg) * 8'd2 + 8'(u_dut.u_buf0.wr_bank_reg);
    dut_write_slot[1] = 8'(u_dut.u_buf1.wr_row_reg) * 8'd2 + 8'(u_dut.u_buf1.wr_bank_reg);
    dut_ring = '0;
    for (int k = 0; k < POOL0; k++) begin
      dut_ring[0][k] = (k % 2 == 0) ? u_dut.u_buf0.g_bank[0].u_ram.g_flops.mem[k/2][0] :
                                     u_dut.u_buf0.g_bank[1].u_ram.g_flops.mem[k/2][0];
    end
    for (int k = 0; k < POOL1; k++) begin
      dut_ring[1][k] = (k % 2 == 0) ? u_dut.u_buf1.g_bank[0].u_ram.g_flops.mem[k/2][0] :
                                     u_dut.u_buf1.g_bank[1].u_ram.g_flops.mem[k/2][0];
    end
    dut_out_count[0] = 4'(u_dut.u_buf0.u_out.g_flops.count_reg);
    dut_out_count[1] = 4'(u_dut.u_buf1.u_out.g_flops.count_reg);
    dut_out_rd[0]    = 2'(u_dut.u_buf0.u_out.g_flops.rd_ptr_reg);
    dut_out_rd[1]    = 2'(u_dut.u_buf1.u_out.g_flops.rd_ptr_reg);
    dut_out_wr[0]    = 2'(u_dut.u_buf0.u_out.g_flops.wr_ptr_reg);
    dut_out_wr[1]    = 2'(u_dut.u_buf1.u_out.g_flops.wr_ptr_reg);
    for (int j = 0; j < 4; j++) begin
      dut_out_mem[0][j] = u_dut.u_buf0.u_out.g_flops.mem[j];
      dut_out_mem[1][j] = {4'd0, u_dut.u_buf1.u_out.g_flops.mem[j][1:0]};
    end
    dut_run_fill[0] = 8'(u_dut.u_buf0.u_runs.g_flops.count_reg);
    dut_run_fill[1] = 8'(u_dut.u_buf1.u_runs.g_flops.count_reg);
    dut_run_rd[0]   = 8'(u_dut.u_buf0.u_runs.g_flops.rd_ptr_reg);
    dut_run_rd[1]   = 8'(u_dut.u_buf1.u_runs.g_flops.rd_ptr_reg);
    dut_run_wr[0]   = 8'(u_dut.u_buf0.u_runs.g_flops.wr_ptr_reg);
    dut_run_wr[1]   = 8'(u_dut.u_buf1.u_runs.g_flops.wr_ptr_reg);
    dut_run_mem     = '0;
    for (int j = 0; j < RUNS0; j++) dut_run_mem[0][j] = u_dut.u_buf0.u_runs.g_flops.mem[j];
    for (int j = 0; j < RUNS1; j++) begin
      dut_run_mem[1][j] = {3'd0, u_dut.u_buf1.u_runs.g_flops.mem[j]};
    end
    dut_split_busy[0] = u_dut.u_split0.busy_reg;
    dut_split_busy[1] = u_dut.u_split1.busy_reg;
    dut_split_busy[2] = u_dut.u_split2.busy_reg;
    dut_split_addr[0] = u_dut.u_split0.addr_reg;
    dut_split_addr[1] = u_dut.u_split1.addr_reg;
    dut_split_addr[2] = u_dut.u_split2.addr_reg;
    dut_split_left[0] = u_dut.u_split0.left_reg;
    dut_split_left[1] = u_dut.u_split1.left_reg;
    dut_split_left[2] = u_dut.u_split2.left_reg;
    dut_split_len[0]  = u_dut.u_split0.len_reg;
    dut_split_len[1]  = u_dut.u_split1.len_reg;
    dut_split_len[2]  = u_dut.u_split2.len_reg;
    dut_split_last[0] = u_dut.u_split0.last_reg;
    dut_split_last[1] = u_dut.u_split1.last_reg;
    dut_split_last[2] = u_dut.u_split2.last_reg;
    dut_addr_count[0] = 8'(u_dut.u_addr0.g_flops.count_reg);
    dut_addr_count[1] = 8'(u_dut.u_addr1.g_flops.count_reg);
    dut_addr_count[2] = 8'(u_dut.u_addr2.g_flops.count_reg);
    dut_addr_rd[0]    = 8'(u_dut.u_addr0.g_flops.rd_ptr_reg);
    dut_addr_rd[1]    = 8'(u_dut.u_addr1.g_flops.rd_ptr_reg);
    dut_addr_rd[2]    = 8'(u_dut.u_addr2.g_flops.rd_ptr_reg);
    dut_addr_wr[0]    = 8'(u_dut.u_addr0.g_flops.wr_ptr_reg);
    dut_addr_wr[1]    = 8'(u_dut.u_addr1.g_flops.wr_ptr_reg);
    dut_addr_wr[2]    = 8'(u_dut.u_addr2.g_flops.wr_ptr_reg);
    for (int j = 0; j < MAXO; j++) begin
      dut_addr_mem[0][j] = u_dut.u_addr0.g_flops.mem[j];
      dut_addr_mem[1][j] = u_dut.u_addr1.g_flops.mem[j];
      dut_addr_mem[2][j] = u_dut.u_addr2.g_flops.mem[j];
    end
    dut_err_seen[0] = u_dut.err_seen0_reg;
    dut_err_seen[1] = u_dut.err_seen1_reg;
    dut_err_seen[2] = u_dut.err_seen2_reg;
  end

  wire steady = !(unwind && unwind_prev);
  wire av = u_dut.arvalid_reg;
  wire [1:0] av_client = client_of(u_dut.arid_reg);
  wire [CntW-1:0] av_beats = CntW'(u_dut.arlen_reg) + 1'b1;
  wire [1:0] last_grant = u_dut.last_grant_reg;

  always_comb begin
    if (rst_n) begin
      assert (u_dut.live_reg || !rst_prev);
      assert (!end_clear || (idle && !unwind && unwind_prev));
      assert (!arvalid_prev || rst_prev);
      assert (u_dut.outstanding_reg == `ANM_OUTS_W'(slave_bursts));
      assert (u_dut.granted_reg == `ANM_OUTS_W'(slave_bursts) + `ANM_OUTS_W'(av));
      assert (32'(u_dut.granted_reg) <= MAXO);
      assert (32'(slave_bursts) == 32'(slave_count[0]) + 32'(slave_count[1]) + 32'(slave_count[2]));
      assert (!av || (u_dut.arid_reg == `ANM_ARID_CUBE || u_dut.arid_reg == `ANM_ARID_SNAP ||
                      u_dut.arid_reg == `ANM_ARID_CMAP));
      assert (!av || (32'(u_dut.arlen_reg) < BurstMax[av_client] &&
                      u_dut.araddr_reg[4:0] == '0 &&
                      u_dut.araddr_reg[`ANM_ADDR_W-1:AddrW] == '0 &&
                      32'(u_dut.araddr_reg[11:5]) + 32'(av_beats) <= 128 &&
                      32'(u_dut.araddr_reg[AddrW-1:0]) + 32'(av_beats) * BeatBytes <= AddrEnd));
      assert (!u_dut.r_valid_reg || u_dut.r_client_reg != 2'd3);
      assert (!exp_err || exp_resp != `ANM_RESP_OKAY);
      assert (u_dut.err_valid_reg == exp_err);
      assert (!exp_err || (u_dut.err_resp_reg == exp_resp &&
                           u_dut.err_source_reg == exp_source &&
                           u_dut.err_addr_reg == `ANM_ADDR_W'(exp_addr)));

      // Round robin: the last grant is a client, and a client passed over
      // twice comes first for the next grant
      assert (last_grant != 2'd3);
      for (int c = 0; c < Clients; c++) begin
        assert (passed_over[c] <= 2'd2);
        assert (passed_over[c] == '0 || (want[c] && last_grant != c[1:0]));
        assert (passed_over[c] != 2'd2 || last_grant == 2'((c + 2) % 3));
      end

      for (int c = 0; c < Clients; c++) begin
        logic avc;
        logic rvc;
        int   sum;
        int   ahead;
        int   pos;
        int   start;
        int   q;
        logic found;
        avc = av && (av_client == c[1:0]);
        rvc = u_dut.r_valid_reg && (u_dut.r_client_reg == c[1:0]);

        // Slave queue and the DUT's address queue
        assert (32'(slave_count[c]) <= MAXO && 32'(slave_head[c]) < MAXO);
        assert (32'(slave_tail[c]) == (32'(slave_head[c]) + 32'(slave_count[c])) % MAXO);
        assert (32'(dut_addr_count[c]) <= MAXO && 32'(dut_addr_rd[c]) < MAXO);
        assert (32'(dut_addr_wr[c]) == (32'(dut_addr_rd[c]) + 32'(dut_addr_count[c])) % MAXO);
        assert (32'(dut_addr_count[c]) == 32'(slave_count[c]) + 32'(avc));
        sum = 0;
        for (int i = 0; i < MAXO; i++) begin
          if (i < 32'(slave_count[c])) begin
            assert (dut_addr_mem[c][(32'(dut_addr_rd[c]) + i) % MAXO] ==
                    `ANM_ADDR_W'(slave_addr[c][(32'(slave_head[c]) + i) % MAXO]));
            assert (32'(slave_len[c][(32'(slave_head[c])+i)%MAXO]) < BurstMax[c]);
            sum += 32'(slave_len[c][(32'(slave_head[c])+i)%MAXO]) + 1;
          end
        end
        if (avc) begin
          assert (dut_addr_mem[c][(32'(dut_addr_rd[c]) + 32'(slave_count[c])) % MAXO] ==
                  u_dut.araddr_reg);
        end
        assert (32'(slave_owed[c]) == sum - 32'(slave_beat[c]));
        assert (slave_count[c] != '0 || (slave_beat[c] == '0 && !slave_bad[c]));
        assert (slave_count[c] == '0 || slave_beat[c] <= slave_len[c][slave_head[c]]);
        assert (dut_err_seen[c] == slave_bad[c]);

        // Splitter
        if (dut_split_busy[c]) begin
          assert (dut_split_len[c] != '0 && 14'(dut_split_len[c]) <= dut_split_left[c]);
          assert (dut_split_last[c] == (dut_split_left[c] == 14'(dut_split_len[c])));
          assert (32'(dut_split_len[c]) <= BurstMax[c] && 32'(dut_split_left[c]) <= RUNMAX);
          assert (dut_split_addr[c][4:0] == '0 && dut_split_addr[c][`ANM_ADDR_W-1:AddrW] == '0);
          assert (32'(dut_split_addr[c][11:5]) + 32'(dut_split_len[c]) <= 128);
          assert (32'(dut_split_addr[c][AddrW-1:0]) + 32'(dut_split_left[c]) * BeatBytes <= AddrEnd);
          if (c < 2) assert (dut_run_fill[c] != '0);
        end

        if (!steady) begin
          assert (!rvc && !dut_split_busy[c]);
        end else begin
          assert (32'(ar_owed[c]) == (dut_split_busy[c] ? 32'(dut_split_left[c]) : 0) +
                  (avc ? 32'(av_beats) : 0));
        end

        // Client 2 holds a beat only in the R stage, marked as it should be
        if (c == 2) begin
          assert (32'(held[2]) == 32'(rvc));
          assert (!beat_marked[2] || beat_ahead[2] < held[2]);
          if (rvc) assert (u_dut.r_data_reg[0] == (beat_marked[2] && beat_ahead[2] == '0));
        end
      end

      for (int c = 0; c < 2; c++) begin
        logic avc;
        logic rvc;
        int   sum;
        int   ahead;
        int   pos;
        int   start;
        int   q;
        logic found;
        avc = av && (av_client == c[1:0]);
        rvc = u_dut.r_valid_reg && (u_dut.r_client_reg == c[1:0]);

        // Queues of the pool
        assert (32'(dut_out_count[c]) + 32'(dut_pend[c]) <= 4);
        assert (32'(dut_out_wr[c]) == (32'(dut_out_rd[c]) + 32'(dut_out_count[c])) % 4);
        assert (32'(dut_run_fill[c]) <= Runs[c] && 32'(dut_run_rd[c]) < Runs[c]);
        assert (32'(dut_run_wr[c]) == (32'(dut_run_rd[c]) + 32'(dut_run_fill[c])) % Runs[c]);
        assert (32'(dut_filled[c]) <= Pool[c] && 32'(dut_free[c]) <= Pool[c]);
        assert (32'(dut_read_slot[c]) < Pool[c]);
        assert (32'(dut_write_slot[c]) == (32'(dut_read_slot[c]) + 32'(dut_filled[c])) % Pool[c]);
        assert (32'(held[c]) == 32'(rvc) + 32'(dut_filled[c]) + 32'(dut_pend[c]) +
                32'(dut_out_count[c]));

        if (!steady) begin
          assert (32'(dut_free[c]) == Pool[c] && dut_filled[c] == '0 && !dut_pend[c] &&
                  dut_out_count[c] == '0 && dut_run_fill[c] == '0 && dut_run_count[c] == '0);
        end else begin
          // Claimed space covers every beat asked for and not yet read out
          assert (Pool[c] - 32'(dut_free[c]) == 32'(slave_owed[c]) + (avc ? 32'(av_beats) : 0) +
                  32'(rvc) + 32'(dut_filled[c]));
        end

        // Marked beat: every buffered beat carries 1 exactly at its position
        assert (!beat_marked[c] || beat_ahead[c] < held[c]);
        for (int j = 0; j < 4; j++) begin
          if (j < 32'(dut_out_count[c])) begin
            assert (dut_out_mem[c][(32'(dut_out_rd[c]) + j) % 4][0] ==
                    (beat_marked[c] && 32'(beat_ahead[c]) == j));
          end
        end
        pos = 32'(dut_out_count[c]);
        if (dut_pend[c]) begin
          assert (dut_pend_data[c][dut_pend_bank[c]] == (beat_marked[c] && 32'(beat_ahead[c]) == pos));
          pos += 1;
        end
        for (int i = 0; i < PoolMax; i++) begin
          if (i < 32'(dut_filled[c])) begin
            assert (dut_ring[c][(32'(dut_read_slot[c]) + i) % Pool[c]] ==
                    (beat_marked[c] && 32'(beat_ahead[c]) == pos + i));
          end
        end
        if (rvc) begin
          assert (u_dut.r_data_reg[0] == (beat_marked[c] && 32'(beat_ahead[c]) == pos + 32'(dut_filled[c])));
        end

        // Runs: lengths in the run queue cover every beat not yet read out
        // of the ring, and the marked run sits where its position says
        q   = 32'(dut_out_count[c]) + 32'(dut_pend[c]);
        sum = 0;
        for (int k = 0; k < RunsMax; k++) begin
          if (k < 32'(dut_run_fill[c])) begin
            assert (32'(dut_run_mem[c][(32'(dut_run_rd[c])+k)%Runs[c]][`ANM_BEATS_W-1:0]) < RUNMAX);
            sum += 32'(dut_run_mem[c][(32'(dut_run_rd[c])+k)%Runs[c]][`ANM_BEATS_W-1:0]) + 1;
          end
        end
        if (dut_run_fill[c] == '0) begin
          assert (dut_run_count[c] == '0);
        end else begin
          assert (dut_run_count[c] <= dut_run_mem[c][dut_run_rd[c]][`ANM_BEATS_W-1:0]);
        end
        if (steady) begin
          assert (sum - 32'(dut_run_count[c]) == 32'(dut_filled[c]) + 32'(rvc) +
                  32'(slave_owed[c]) + 32'(ar_owed[c]));
        end
        if (run_marked[c]) begin
          start = 32'(run_ahead[c]) - 32'(run_done[c]);
          for (int j = 0; j < 4; j++) begin
            if (j < 32'(dut_out_count[c]) && j >= start && j < start + 32'(run_beats[c])) begin
              assert (dut_out_mem[c][(32'(dut_out_rd[c]) + j) % 4][1] ==
                      (j == start + 32'(run_beats[c]) - 1));
              if (c == 0) assert (dut_out_mem[0][(32'(dut_out_rd[0])+j)%4][5:2] == run_tag);
            end
          end
          if (dut_pend[c] && q - 1 >= start && q - 1 < start + 32'(run_beats[c])) begin
            assert (dut_pend_last[c] == (q - 1 == start + 32'(run_beats[c]) - 1));
            if (c == 0) assert (dut_pend_tag == run_tag);
          end
          if (start + 32'(run_beats[c]) > q) begin
            ahead = q - 32'(dut_run_count[c]);
            found = 1'b0;
            for (int k = 0; k < RunsMax; k++) begin
              if (k < 32'(dut_run_fill[c]) && ahead == start) begin
                found = 1'b1;
                assert (32'(dut_run_mem[c][(32'(dut_run_rd[c]) + k) % Runs[c]][`ANM_BEATS_W-1:0]) ==
                        32'(run_beats[c]) - 1);
                if (c == 0) begin
                  assert (dut_run_mem[0][(32'(dut_run_rd[0]) + k) % Runs[0]][`ANM_BEATS_W+:`ANM_RTAG_W] == run_tag);
                end
              end
              if (k < 32'(dut_run_fill[c])) begin
                ahead += 32'(dut_run_mem[c][(32'(dut_run_rd[c])+k)%Runs[c]][`ANM_BEATS_W-1:0]) + 1;
              end
            end
            assert (found);
          end
        end
      end

      // Marked runs of every client: their place on AR and on the client side
      for (int c = 0; c < Clients; c++) begin
        logic avc;
        avc = av && (av_client == c[1:0]);
        if (run_marked[c]) begin
          assert (run_done[c] < run_beats[c] && run_beats[c] != '0 && 32'(run_beats[c]) <= RUNMAX);
          assert (run_ahead[c] == '0 || run_done[c] == '0);
          assert (32'(owed[c]) >= 32'(run_ahead[c]) + 32'(run_beats[c]) - 32'(run_done[c]));
        end

        // Marked run on AR: in the pending AR, in the splitter, or done
        if (run_on_ar[c]) begin
          int a;
          int pend_beats;
          a = 32'(ar_ahead[c]) - 32'(ar_issued[c]);
          pend_beats = avc ? 32'(av_beats) : 0;
          assert (32'(ar_issued[c]) < 32'(run_beats[c]) && run_beats[c] != '0);
          assert (ar_ahead[c] == '0 || ar_issued[c] == '0);
          assert (a <= pend_beats);
          if (pend_beats > 0 && a <= 0) begin
            assert (u_dut.araddr_reg[AddrW-1:0] == run_addr[c] + AddrW'((0 - a) * BeatBytes));
            assert (pend_beats - a <= 32'(run_beats[c]));
            if (32'(run_beats[c]) + a - pend_beats != 0) begin
              assert (dut_split_busy[c] && 32'(dut_split_left[c]) == 32'(run_beats[c]) + a - pend_beats);
              assert (dut_split_addr[c][AddrW-1:0] ==
                      run_addr[c] + AddrW'((pend_beats - a) * BeatBytes));
            end
          end else begin
            assert (a <= 0 || a == pend_beats);
            assert (dut_split_busy[c] && 32'(dut_split_left[c]) == 32'(run_beats[c]) + a - pend_beats);
            assert (dut_split_addr[c][AddrW-1:0] == run_addr[c] + AddrW'((pend_beats - a) * BeatBytes));
          end
        end
        assert (run_marked[c] || !run_on_ar[c]);
        if (run_marked[c]) begin
          int client_start;
          int ar_start;
          client_start = 32'(run_ahead[c]) - 32'(run_done[c]);
          ar_start = 32'(ar_ahead[c]) - 32'(ar_issued[c]);
          if (run_on_ar[c]) begin
            assert (client_start == ar_start + 32'(held[c]) + 32'(slave_owed[c]));
          end else begin
            assert (client_start + 32'(run_beats[c]) <= 32'(held[c]) + 32'(slave_owed[c]));
          end
        end
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      c_limit_both : cover (32'(outstanding) == MAXO && out_fire[0] && out_fire[1]);
      c_limit_all :
      cover (32'(outstanding) == MAXO && slave_count[0] != '0 && slave_count[1] != '0 &&
                           slave_count[2] != '0 && out_fire[2]);
      c_passed_twice : cover (passed_over[2] == 2'd2 && grant[2]);
      c_page :
      cover (ar_take[0] && run_on_ar[0] && ar_ahead[0] == '0 && ar_issued[0] != '0 &&
                      araddr[11:0] == 12'h000);
      c_cut :
      cover (ar_take[0] && run_on_ar[0] && ar_ahead[0] == '0 && ar_issued[0] != '0 &&
                     araddr[11:0] != 12'h000);
      c_page2 :
      cover (ar_take[2] && run_on_ar[2] && ar_ahead[2] == '0 && ar_issued[2] != '0 &&
                       araddr[11:0] == 12'h000);
      c_unwind_error : cover (unwind && err_valid && err_resp == `ANM_RESP_EXOKAY);
      c_slverr : cover (err_valid && err_resp == `ANM_RESP_SLVERR);
      c_decerr : cover (err_valid && err_resp == `ANM_RESP_DECERR);
      c_cmap_error : cover (err_valid && err_source == `ANM_ERR_SRC_CM_RD);
      c_drained : cover (end_clear && dropped);
      c_both_marked : cover (out_fire[0] && out_data[0] && out_fire[1] && out_data[1]);
      c_cmap_marked : cover (out_fire[2] && out_data[2] && run_marked[2] && run_ahead[2] == '0);
    end
  end

endmodule
