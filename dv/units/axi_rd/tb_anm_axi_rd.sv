// Unit testbench for the AXI read master

`timescale 1ns / 1ps
`include "anm_defs.vh"

module tb_anm_axi_rd;

  localparam int MaxOutstanding = `ANM_MAX_OUTSTANDING;
  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  localparam longint CycleLimit = 2_000_000;

  // Error windows of the slave, inclusive byte ranges
  localparam logic [39:0] SlvErrLo = 40'h00_5000_0000;
  localparam logic [39:0] SlvErrHi = 40'h00_5000_0fff;
  localparam logic [39:0] DecErrLo = 40'h00_6000_1000;
  localparam logic [39:0] DecErrHi = 40'h00_6000_17ff;
  localparam logic [39:0] ExOkayLo = 40'h00_7000_0000;
  localparam logic [39:0] ExOkayHi = 40'h00_7000_0fff;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  // DUT signals
  logic                      job_clear = 1'b0;
  logic                      unwind = 1'b0;
  logic                      rd0_cmd_valid = 1'b0;
  logic                      rd0_cmd_ready;
  logic [   `ANM_ADDR_W-1:0] rd0_cmd_addr = '0;
  logic [  `ANM_BEATS_W-1:0] rd0_cmd_beats = '0;
  logic [   `ANM_RTAG_W-1:0] rd0_cmd_tag = '0;
  logic                      rd1_cmd_valid = 1'b0;
  logic                      rd1_cmd_ready;
  logic [   `ANM_ADDR_W-1:0] rd1_cmd_addr = '0;
  logic [  `ANM_BEATS_W-1:0] rd1_cmd_beats = '0;
  logic                      rd2_cmd_valid = 1'b0;
  logic                      rd2_cmd_ready;
  logic [   `ANM_ADDR_W-1:0] rd2_cmd_addr = '0;
  logic [  `ANM_BEATS_W-1:0] rd2_cmd_beats = '0;
  logic                      cube_valid;
  logic                      cube_ready = 1'b0;
  logic [   `ANM_DATA_W-1:0] cube_data;
  logic [   `ANM_RTAG_W-1:0] cube_tag;
  logic                      cube_last;
  logic                      mapbk_valid;
  logic                      mapbk_ready = 1'b0;
  logic [   `ANM_DATA_W-1:0] mapbk_data;
  logic [   `ANM_RTAG_W-1:0] mapbk_tag;
  logic                      mapbk_last;
  logic                      snap_valid;
  logic                      snap_ready = 1'b0;
  logic [   `ANM_DATA_W-1:0] snap_data;
  logic                      snap_last;
  logic                      cmrd_valid;
  logic [   `ANM_DATA_W-1:0] cmrd_data;
  logic                      arvalid;
  logic                      arready = 1'b0;
  logic [     `ANM_ID_W-1:0] arid;
  logic [   `ANM_ADDR_W-1:0] araddr;
  logic [    `ANM_LEN_W-1:0] arlen;
  logic [               2:0] arsize;
  logic [               1:0] arburst;
  logic [               3:0] arcache;
  logic [               2:0] arprot;
  logic                      rvalid = 1'b0;
  logic                      rready;
  logic [     `ANM_ID_W-1:0] rid = '0;
  logic [   `ANM_DATA_W-1:0] rdata = '0;
  logic [               1:0] rresp = '0;
  logic                      rlast = 1'b0;
  logic                      err_valid;
  logic [               1:0] err_resp;
  logic [   `ANM_ADDR_W-1:0] err_addr;
  logic [`ANM_ERR_SRC_W-1:0] err_source;
  logic [   `ANM_OUTS_W-1:0] outstanding;
  logic                      idle;

  anm_axi_rd u_dut (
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
      .m_axi_arvalid(arvalid),
      .m_axi_arready(arready),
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

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      // Only the first failures are printed, the count stays exact
      failed++;
      if (failed <= 50) $error("FAIL %s", what);
    end
  endfunction

  // Beat contents are a function of the byte address
  function automatic logic [`ANM_DATA_W-1:0] beat_data(logic [39:0] addr);
    logic [`ANM_DATA_W-1:0] data;
    for (int k = 0; k < 8; k++) begin
      data[32*k+:32] = addr[31:0] ^ {k[3:0], 20'h0, addr[39:32]} ^ 32'h5a00_0000;
    end
    return data;
  endfunction

  function automatic logic [1:0] beat_resp(logic [39:0] addr);
    if (addr >= SlvErrLo && addr <= SlvErrHi) return `ANM_RESP_SLVERR;
    if (addr >= DecErrLo && addr <= DecErrHi) return `ANM_RESP_DECERR;
    if (addr >= ExOkayLo && addr <= ExOkayHi) return `ANM_RESP_EXOKAY;
    return `ANM_RESP_OKAY;
  endfunction

  // Reference split of a run into bursts, written from the rule: cut at
  // every page boundary, send a piece of up to 24 beats (16 for clutter
  // reads) whole, cut a longer piece into 16-beat bursts
  typedef struct packed {
    logic [39:0] addr;
    int          beats;
  } burst_t;

  function automatic void split_run(logic [39:0] addr, int beats, int whole_max,
                                    ref burst_t out[$]);
    logic [39:0] at = addr;
    int left = beats;
    while (left > 0) begin
      int to_page = (PageBytes - int'(at % 40'(PageBytes))) / BeatBytes;
      int piece = (left < to_page) ? left : to_page;
      if (piece <= whole_max) begin
        out.push_back('{addr: at, beats: piece});
        at += piece * BeatBytes;
      end else begin
        int rest = piece;
        while (rest > 0) begin
          int len = (rest < 16) ? rest : 16;
          out.push_back('{addr: at, beats: len});
          at += len * BeatBytes;
          rest -= len;
        end
      end
      left -= piece;
    end
  endfunction

  // Test settings
  int lat_min = 20;
  int lat_max = 60;
  int ar_stall = 10;
  int r_stall = 20;
  bit r_one_in_ten = 0;
  bit interleave = 1;
  int sink_stall = 30;
  bit run_traffic = 0;

  // Command lists and scoreboards
  typedef struct packed {
    logic [39:0] addr;
    int          beats;
    logic [3:0]  tag;
  } cmd_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [3:0]  tag;
    logic        last;
  } beat_t;

  typedef struct packed {
    logic [39:0]               addr;
    logic [1:0]                resp;
    logic [`ANM_ERR_SRC_W-1:0] source;
  } err_t;

  cmd_t cmds0[$];
  cmd_t cmds1[$];
  cmd_t cmds2[$];
  beat_t expect0[$];
  beat_t expect1[$];
  beat_t expect2[$];
  burst_t ar_expect[3][$];
  err_t err_expect[$];
  longint cycle = 0;

  // Slave state
  typedef struct packed {
    logic [39:0] addr;
    int          beats;
    longint      due;
  } slave_burst_t;

  slave_burst_t slave_q[3][$];
  int slave_beat[3];
  int r_cur = -1;
  int ar_count = 0;
  int r_done_count = 0;
  int stall_slot = 0;
  longint r_pres_cycle = 0;

  // Throughput window
  longint win_lo = -1;
  longint win_hi = -1;
  longint first_r = -1;
  longint last_r = -1;
  longint r_log[$];
  int errors_seen = 0;
  int exokay_seen = 0;
  int errors_cmap = 0;
  int cmrd_beats = 0;
  int limit_all_seen = 0;
  int ar_ids[3] = '{0, 0, 0};
  int id_switches = 0;
  int last_pick = 0;

  function automatic void push_expect0(cmd_t c);
    burst_t parts[$];
    for (int i = 0; i < c.beats; i++) begin
      expect0.push_back('{addr: c.addr + 40'(i * BeatBytes), tag: c.tag, last: (i == c.beats - 1)
                        });
    end
    split_run(c.addr, c.beats, `ANM_CELL_BEATS, parts);
    foreach (parts[i]) ar_expect[0].push_back(parts[i]);
  endfunction

  function automatic void push_expect1(cmd_t c);
    burst_t parts[$];
    for (int i = 0; i < c.beats; i++) begin
      expect1.push_back('{addr: c.addr + 40'(i * BeatBytes), tag: 4'h0, last: (i == c.beats - 1)
                        });
    end
    split_run(c.addr, c.beats, `ANM_CELL_BEATS, parts);
    foreach (parts[i]) ar_expect[1].push_back(parts[i]);
  endfunction

  function automatic void push_expect2(cmd_t c);
    burst_t parts[$];
    for (int i = 0; i < c.beats; i++) begin
      expect2.push_back('{addr: c.addr + 40'(i * BeatBytes), tag: 4'h0, last: (i == c.beats - 1)
                        });
    end
    split_run(c.addr, c.beats, `ANM_BURST_BEATS, parts);
    foreach (parts[i]) ar_expect[2].push_back(parts[i]);
  endfunction

  function automatic void flush_expect();
    expect0.delete();
    expect1.delete();
    expect2.delete();
    ar_expect[0].delete();
    ar_expect[1].delete();
    ar_expect[2].delete();
    cmds0.delete();
    cmds1.delete();
    cmds2.delete();
  endfunction

  function automatic logic [`ANM_ERR_SRC_W-1:0] source_code(int id);
    if (id == 2) return `ANM_ERR_SRC_CM_RD;
    if (id == 1) return `ANM_ERR_SRC_SNAP;
    return `ANM_ERR_SRC_CUBE;
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  // Commands, all three clients
  logic in_reset = 1'b0;
  int   cmd2_chance = 60;

  always @(posedge clk) begin
    in_reset <= !rst_n;
    if (!rst_n) begin
      rd0_cmd_valid <= 1'b0;
      rd1_cmd_valid <= 1'b0;
      rd2_cmd_valid <= 1'b0;
      if (in_reset) begin
        check(!(rd0_cmd_ready || rd1_cmd_ready || rd2_cmd_ready), "command ready in reset");
      end
    end else begin
      if (rd0_cmd_valid && rd0_cmd_ready && cmds0.size() > 0) begin
        if (!unwind) push_expect0(cmds0.pop_front());
        else void'(cmds0.pop_front());
      end
      if (rd1_cmd_valid && rd1_cmd_ready && cmds1.size() > 0) begin
        if (!unwind) push_expect1(cmds1.pop_front());
        else void'(cmds1.pop_front());
      end
      if (rd2_cmd_valid && rd2_cmd_ready && cmds2.size() > 0) begin
        if (!unwind) push_expect2(cmds2.pop_front());
        else void'(cmds2.pop_front());
      end
      // The queue head is the command on offer
      if (!rd0_cmd_valid || rd0_cmd_ready) begin
        if (run_traffic && cmds0.size() > 0 && chance(70)) begin
          rd0_cmd_valid <= 1'b1;
          rd0_cmd_addr  <= cmds0[0].addr;
          rd0_cmd_beats <= `ANM_BEATS_W'(cmds0[0].beats);
          rd0_cmd_tag   <= cmds0[0].tag;
        end else begin
          rd0_cmd_valid <= 1'b0;
        end
      end
      if (!rd1_cmd_valid || rd1_cmd_ready) begin
        if (run_traffic && cmds1.size() > 0 && chance(50)) begin
          rd1_cmd_valid <= 1'b1;
          rd1_cmd_addr  <= cmds1[0].addr;
          rd1_cmd_beats <= `ANM_BEATS_W'(cmds1[0].beats);
        end else begin
          rd1_cmd_valid <= 1'b0;
        end
      end
      if (!rd2_cmd_valid || rd2_cmd_ready) begin
        if (run_traffic && cmds2.size() > 0 && chance(cmd2_chance)) begin
          rd2_cmd_valid <= 1'b1;
          rd2_cmd_addr  <= cmds2[0].addr;
          rd2_cmd_beats <= `ANM_BEATS_W'(cmds2[0].beats);
        end else begin
          rd2_cmd_valid <= 1'b0;
        end
      end
    end
  end

  // Sinks and scoreboard
  always @(posedge clk) begin
    if (!rst_n) begin
      cube_ready  <= 1'b0;
      mapbk_ready <= 1'b0;
      snap_ready  <= 1'b0;
    end else begin
      if (unwind || job_clear) begin
        check(!(cube_valid || mapbk_valid || snap_valid || cmrd_valid), "delivery while unwinding");
      end
      if ((cube_valid && cube_ready) || (mapbk_valid && mapbk_ready)) begin
        beat_t e;
        logic sink_mapbk;
        logic [`ANM_DATA_W-1:0] data;
        logic [3:0] tag;
        logic last;
        sink_mapbk = mapbk_valid;
        data = sink_mapbk ? mapbk_data : cube_data;
        tag = sink_mapbk ? mapbk_tag : cube_tag;
        last = sink_mapbk ? mapbk_last : cube_last;
        check(!(cube_valid && mapbk_valid), "both client 0 sinks valid");
        if (expect0.size() == 0) begin
          check(0, "client 0 beat with nothing expected");
        end else begin
          e = expect0.pop_front();
          check(data == beat_data(e.addr), $sformatf("client 0 data at %h", e.addr));
          check(tag == e.tag && last == e.last, $sformatf("client 0 tag/last at %h", e.addr));
          check(sink_mapbk == e.tag[`ANM_RTAG_SINK], $sformatf("client 0 sink at %h", e.addr));
        end
      end
      if (snap_valid && snap_ready) begin
        beat_t e;
        if (expect1.size() == 0) begin
          check(0, "client 1 beat with nothing expected");
        end else begin
          e = expect1.pop_front();
          check(snap_data == beat_data(e.addr), $sformatf("client 1 data at %h", e.addr));
          check(snap_last == e.last, $sformatf("client 1 last at %h", e.addr));
        end
      end
      // Client 2 has no ready and takes every beat it is offered
      if (cmrd_valid) begin
        beat_t e;
        if (expect2.size() == 0) begin
          check(0, "client 2 beat with nothing expected");
        end else begin
          e = expect2.pop_front();
          check(cmrd_data == beat_data(e.addr), $sformatf("client 2 data at %h", e.addr));
          cmrd_beats++;
        end
      end
      cube_ready  <= !chance(sink_stall);
      mapbk_ready <= !chance(sink_stall);
      snap_ready  <= !chance(sink_stall);
    end
  end

  // AXI slave
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      for (int id = 0; id < 3; id++) begin
        slave_q[id].delete();
        slave_beat[id] = 0;
      end
      r_cur = -1;
      ar_count <= 0;
      r_done_count <= 0;
    end else begin
      // AR
      if (arvalid && arready) begin
        int id;
        burst_t e;
        int beats;
        logic first_bad;
        logic [1:0] resp;
        id = int'(arid);
        beats = int'(arlen) + 1;
        first_bad = 1'b0;
        check(
            arsize == `ANM_AXI_SIZE_32B && arburst == `ANM_AXI_BURST_INCR &&
              arcache == 4'b0011 && arprot == 3'b000,
            "AR attributes");
        check(araddr[4:0] == 5'd0, "AR alignment");
        check((araddr % 40'(PageBytes)) + 40'(beats * BeatBytes) <= 40'(PageBytes), $sformatf(
              "AR at %h crosses 4 KB", araddr));
        if (id > 2) begin
          check(0, $sformatf("ARID %0d", id));
        end else begin
          if (ar_expect[id].size() == 0) begin
            // The AR on offer when unwinding began still goes out after its
            // expectation was dropped
            check(unwind, $sformatf("unexpected AR id %0d at %h", id, araddr));
          end else begin
            e = ar_expect[id].pop_front();
            check(e.addr == araddr && e.beats == beats, $sformatf(
                  "AR id %0d at %h len %0d, expected %h len %0d", id, araddr, beats, e.addr, e.beats
                  ));
          end
          slave_q[id].push_back('{addr: araddr, beats: beats,
                                due: cycle + longint'($urandom_range(lat_min, lat_max))});
          // First bad beat of the burst
          for (int i = 0; i < beats; i++) begin
            resp = beat_resp(araddr + 40'(i * BeatBytes));
            if (resp != `ANM_RESP_OKAY && !first_bad) begin
              first_bad = 1'b1;
              err_expect.push_back('{addr: araddr, resp: resp, source: source_code(id)});
            end
          end
        end
        ar_count <= ar_count + 1;
        ar_ids[id]++;
      end
      arready <= !chance(ar_stall);

      // R accepted
      if (rvalid && rready) begin
        int id;
        id = int'(rid);
        if (first_r < 0) first_r = r_pres_cycle;
        last_r = r_pres_cycle;
        slave_beat[id]++;
        if (slave_beat[id] == slave_q[id][0].beats) begin
          void'(slave_q[id].pop_front());
          slave_beat[id] = 0;
          r_done_count <= r_done_count + 1;
          if (r_cur == id) r_cur = -1;
        end
      end

      // Next R beat
      if (!(rvalid && !rready)) begin
        bit stall;
        int pick;
        pick = -1;
        if (cycle % 10 == 0) stall_slot = $urandom_range(0, 9);
        stall = r_one_in_ten ? (int'(cycle % 10) == stall_slot) : chance(r_stall);
        if (!interleave && r_cur >= 0) begin
          pick = r_cur;
        end else begin
          int first;
          int id;
          first = $urandom_range(0, 2);
          for (int k = 0; k < 3; k++) begin
            id = (first + k) % 3;
            if (pick < 0 && slave_q[id].size() > 0 && slave_q[id][0].due <= cycle) pick = id;
          end
        end
        if (pick >= 0 && slave_q[pick][0].due > cycle) pick = -1;
        if (stall || pick < 0) begin
          rvalid <= 1'b0;
        end else begin
          logic [39:0] a;
          a = slave_q[pick][0].addr + 40'(slave_beat[pick] * BeatBytes);
          rvalid <= 1'b1;
          rid <= `ANM_ID_W'(pick);
          rdata <= beat_data(a);
          rresp <= beat_resp(a);
          rlast <= (slave_beat[pick] == slave_q[pick][0].beats - 1);
          if (pick != last_pick && slave_beat[last_pick] > 0) id_switches++;
          last_pick = pick;
          r_cur = pick;
          r_pres_cycle <= cycle;
        end
      end
    end
  end

  // Outstanding count and error reports
  always @(posedge clk) begin
    if (rst_n) begin
      if (int'(outstanding) == MaxOutstanding && slave_q[0].size() > 0 && slave_q[1].size() > 0 &&
          slave_q[2].size() > 0) begin
        limit_all_seen++;
      end
      check(int'(outstanding) == ar_count - r_done_count, $sformatf(
            "outstanding %0d, slave sees %0d", outstanding, ar_count - r_done_count));
      check(int'(outstanding) <= MaxOutstanding, "outstanding over the limit");
      if (err_valid) begin
        int found;
        found = -1;
        foreach (err_expect[i]) begin
          if (found < 0 && err_expect[i].addr == err_addr && err_expect[i].resp == err_resp &&
              err_expect[i].source == err_source)
            found = i;
        end
        check(found >= 0, $sformatf(
              "unexpected error report %h resp %0d source %0d", err_addr, err_resp, err_source));
        if (found >= 0) begin
          err_expect.delete(found);
          errors_seen++;
          if (err_source == `ANM_ERR_SRC_CM_RD) errors_cmap++;
          if (err_resp == `ANM_RESP_EXOKAY) exokay_seen++;
        end
      end
    end
  end

  // Stimulus
  function automatic logic [39:0] pick_addr();
    logic [39:0] base;
    int roll = $urandom_range(0, 99);
    if (roll < 8) base = SlvErrLo - 40'h800;
    else if (roll < 14) base = DecErrLo - 40'h400;
    else if (roll < 20) base = ExOkayLo - 40'h800;
    else if (roll < 24) base = 40'h12_3400_0000 + 40'($urandom_range(0, 63)) * 40'h1000;
    else base = 40'h00_1000_0000 + 40'($urandom_range(0, 255)) * 40'h1000;
    // Offsets near the page end make many runs cross 4 KB
    if (chance(50)) return base + 40'(PageBytes - BeatBytes * $urandom_range(1, 40));
    return base + 40'(BeatBytes * $urandom_range(0, 127));
  endfunction

  function automatic int pick_beats0();
    int roll = $urandom_range(0, 99);
    if (roll < 25) return $urandom_range(1, 24);
    if (roll < 45) return 24;
    if (roll < 75) return $urandom_range(25, 64);
    return $urandom_range(65, 300);
  endfunction

  // Clutter reads: chunks of a row as the map lays them out, or any run of
  // up to 16 beats, which may cross 4 KB
  function automatic logic [39:0] pick_addr2(int beats);
    logic [39:0] row;
    int chunk;
    int offset;
    if (chance(50)) return pick_addr();
    row = 40'h00_4000_0000 + 40'($urandom_range(0, 1023)) * 40'h1000;
    chunk = $urandom_range(0, 7);
    offset = chunk * 512;
    // A short chunk may also end where a full one would
    if (beats < 16 && chance(50)) offset += (16 - beats) * BeatBytes;
    return row + 40'(offset);
  endfunction

  task automatic make_random(int n0, int n1, int n2);
    int beats;
    for (int i = 0; i < n0; i++) begin
      cmds0.push_back('{addr: pick_addr(), beats: pick_beats0(), tag: 4'($urandom_range(0, 15))
                      });
    end
    for (int i = 0; i < n1; i++) begin
      cmds1.push_back('{addr: pick_addr(), beats: chance(70) ? 24 : $urandom_range(1, 24),
                      tag: 4'h0});
    end
    for (int i = 0; i < n2; i++) begin
      beats = chance(60) ? 16 : $urandom_range(1, 16);
      cmds2.push_back('{addr: pick_addr2(beats), beats: beats, tag: 4'h0});
    end
  endtask

  task automatic wait_drained(string name, int limit);
    int waited = 0;
    while (!(cmds0.size() == 0 && cmds1.size() == 0 && cmds2.size() == 0 && expect0.size() == 0 &&
             expect1.size() == 0 && expect2.size() == 0 && idle && !rd0_cmd_valid &&
             !rd1_cmd_valid && !rd2_cmd_valid) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(waited < limit, $sformatf("%s drains", name));
    repeat (4) @(posedge clk);
    check(idle && outstanding == 0, $sformatf("%s ends idle", name));
    check(ar_expect[0].size() == 0 && ar_expect[1].size() == 0 && ar_expect[2].size() == 0,
          $sformatf("%s issued every burst", name));
    check(err_expect.size() == 0, $sformatf("%s reported every error", name));
    err_expect.delete();
  endtask

  task automatic do_reset(int cycles);
    rst_n <= 1'b0;
    repeat (cycles) @(posedge clk);
    flush_expect();
    err_expect.delete();
    rst_n <= 1'b1;
  endtask

  // Throughput of one stream of runs, counted over whole stall periods
  task automatic measure(string name, int min_milli);
    longint t0;
    int periods;
    first_r = -1;
    r_log.delete();
    run_traffic = 1;
    wait (first_r >= 0);
    t0 = ((first_r + 20) / 10 + 1) * 10;
    wait_drained(name, 200000);
    periods = int'((last_r - t0) / 10) - 1;
    win_lo  = t0;
    win_hi  = t0 + 10 * periods;
    $display("RATE %s %0d beats in %0d cycles = %0.4f beat/cycle", name, win_beats_closed(),
             10 * periods, real'(win_beats_closed()) / real'(10 * periods));
    if (min_milli > 0) begin
      check(win_beats_closed() * 1000 >= min_milli * 10 * periods, $sformatf(
            "%s reaches %0d.%03d beat/cycle", name, min_milli / 1000, min_milli % 1000));
    end
  endtask

  always @(posedge clk) if (rst_n && rvalid && rready) r_log.push_back(r_pres_cycle);

  function automatic int win_beats_closed();
    int n = 0;
    foreach (r_log[i]) if (r_log[i] >= win_lo && r_log[i] < win_hi) n++;
    return n;
  endfunction

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    // Random traffic on all clients, errors, interleaving
    $display("MARK random traffic");
    make_random(60, 30, 120);
    run_traffic = 1;
    wait_drained("random traffic", 400000);
    check(errors_seen > 0, "random traffic met SLVERR and DECERR windows");
    check(exokay_seen > 0, "random traffic met the EXOKAY window");
    check(errors_cmap > 0, "random traffic met an error on a clutter read");
    check(id_switches > 0, "random traffic interleaved the IDs within a burst");
    check(cmrd_beats > 0, "random traffic delivered clutter beats");
    $display(
        "MARK %0d error reports (%0d clutter), %0d ID switches within a burst, %0d clutter beats",
        errors_seen, errors_cmap, id_switches, cmrd_beats);

    // Long 16-beat stream at 200 cycles and one stall in ten
    $display("MARK throughput, packed rows");
    lat_min = 200;
    lat_max = 200;
    ar_stall = 0;
    r_one_in_ten = 1;
    sink_stall = 0;
    interleave = 0;
    for (int i = 0; i < 4; i++) begin
      cmds0.push_back('{addr: 40'h00_2000_0000 + 40'(i) * 40'h10_0000, beats: 12288, tag: 4'h0});
    end
    measure("packed rows", 900);

    // One 24-beat run a cell, no cell crossing 4 KB
    $display("MARK throughput, one run a cell");
    for (int i = 0; i < 1200; i++) begin
      cmds0.push_back('{addr: 40'h00_3000_0000 + 40'(i) * 40'd1024, beats: 24, tag: 4'h0});
    end
    measure("cell runs", 900);

    // Every cell crossing 4 KB is measured and reported only
    $display("MARK throughput, every cell crossing 4 KB");
    for (int i = 0; i < 800; i++) begin
      cmds0.push_back('{addr: 40'h00_3800_0000 + 40'(i) * 40'h1000 + 40'h1000 - 40'd384,
                      beats: 24, tag: 4'h0});
    end
    measure("crossing cell runs", 0);

    // All three clients at the burst limit. Client 0 has far more work than
    // client 2, so client 2 must finish first unless the arbiter starves it.
    $display("MARK three clients at the limit");
    lat_min = 200;
    lat_max = 200;
    ar_stall = 0;
    r_one_in_ten = 0;
    r_stall = 0;
    sink_stall = 0;
    interleave = 1;
    cmd2_chance = 100;
    limit_all_seen = 0;
    for (int i = 0; i < 4; i++) begin
      cmds0.push_back('{addr: 40'h00_2800_0000 + 40'(i) * 40'h10_0000, beats: 3072, tag: 4'h0});
    end
    for (int i = 0; i < 40; i++) begin
      cmds1.push_back('{addr: 40'h00_2c00_0000 + 40'(i) * 40'd768, beats: 24, tag: 4'h0});
    end
    for (int i = 0; i < 60; i++) begin
      cmds2.push_back('{addr: 40'h00_4800_0000 + 40'(i / 8) * 40'h1000 + 40'(i % 8) * 40'd512,
                      beats: 16, tag: 4'h0});
    end
    begin
      int start2;
      int waited;
      start2 = ar_ids[2];
      waited = 0;
      run_traffic = 1;
      while (!(cmds2.size() == 0 && expect2.size() == 0 && !rd2_cmd_valid) && waited < 200000) begin
        @(posedge clk);
        waited++;
      end
      check(ar_ids[2] - start2 == 60, "client 2 issued one burst per chunk");
      check(cmds0.size() > 0 || expect0.size() > 512, $sformatf(
            "client 2 finished ahead of the long client 0 stream (%0d beats left)", expect0.size()
            ));
    end
    wait_drained("three clients", 400000);
    check(limit_all_seen > 0, "all three IDs outstanding at the burst limit");
    $display("MARK %0d cycles at the limit with all three IDs", limit_all_seen);
    cmd2_chance = 60;

    // Unwind in mid-traffic, then clean traffic
    $display("MARK unwind");
    lat_min = 20;
    lat_max = 120;
    ar_stall = 20;
    r_one_in_ten = 0;
    r_stall = 20;
    sink_stall = 30;
    interleave = 1;
    make_random(40, 20, 80);
    run_traffic = 1;
    repeat ($urandom_range(300, 900)) @(posedge clk);
    // Unwind in the cycle after a clutter beat is taken from R, which must
    // then be dropped rather than offered
    begin
      int waited;
      waited = 0;
      do begin
        @(posedge clk);
        waited++;
      end while (!(rvalid && rready && rid == `ANM_ARID_CMAP) && waited < 20000);
      check(waited < 20000, "clutter beat on R before the unwind");
    end
    unwind <= 1'b1;
    run_traffic = 0;
    @(posedge clk);
    flush_expect();
    begin
      int waited;
      waited = 0;
      while (!(idle && outstanding == 0) && waited < 20000) begin
        @(posedge clk);
        waited++;
      end
      check(waited < 20000, "unwind reaches idle");
    end
    job_clear <= 1'b1;
    @(posedge clk);
    job_clear <= 1'b0;
    unwind <= 1'b0;
    check(err_expect.size() == 0, "unwind reported every error");
    err_expect.delete();
    make_random(20, 10, 40);
    run_traffic = 1;
    wait_drained("after unwind", 200000);

    // Reset in mid-traffic, then clean traffic from the first cycle
    $display("MARK reset");
    make_random(30, 15, 60);
    repeat ($urandom_range(200, 600)) @(posedge clk);
    do_reset(3);
    make_random(20, 10, 40);
    wait_drained("after reset", 200000);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi_rd unit test failed");
    $finish;
  end

  initial begin
    wait (cycle > CycleLimit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "axi_rd unit test watchdog");
  end

endmodule
