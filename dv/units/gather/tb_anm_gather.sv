// Gather unit testbench

`include "anm_defs.vh"

module tb_anm_gather;
  logic clk = 0;
  always #1 clk = ~clk;
  logic rst_n = 0;
  logic [`ANM_JOB_BASE_W-1:0] job_cfg = '0;
  logic job_clear = 0, unwind = 0;
  logic pk_valid = 0, pk_frame_end = 0, pk_noise_zero = 0, pk_cut_zero = 0;
  logic [8:0] pk_row = 0;
  logic [9:0] pk_col = 0;
  logic [3:0] pk_mask = 0;
  logic [2:0] pk_npart = 0;
  logic [3:0] pk_blank = 0;
  logic [15:0] pk_snr = 0, pk_roff = 0, pk_doff = 0;
  logic [33:0] pk_fp = 0;
  logic [127:0] pk_cut = 0;
  // Stagger mode inputs: resolve fields of a look-0 entry
  logic job_stagger = 0;
  logic [1:0] pk_state = 0;
  logic [3:0] pk_fold = 0, pk_nacc = 0;
  logic [2:0] pk_matched = 0;
  logic [23:0] pk_match_d = 0;
  logic [5:0] pk_match_step = 0;
  wire det_room;
  wire rd_cmd_valid;
  logic rd_cmd_ready = 0;
  wire [39:0] rd_cmd_addr;
  wire [13:0] rd_cmd_beats;
  logic snap_valid = 0;
  wire snap_ready;
  logic [255:0] snap_data = 0;
  logic snap_last = 0;
  wire wr_req_valid;
  logic wr_req_ready = 0;
  wire [39:0] wr_req_addr;
  wire [13:0] wr_req_beats;
  wire wr_data_valid;
  logic wr_data_ready = 0;
  wire [255:0] wr_data;
  logic wr_ack = 0;
  wire [12:0] record_count;
  wire overflow, frame_done, idle;

  anm_gather dut (.*);

  // Handshake rules on the unit's outputs, as in the bound checker
  anm_handshake_chk #(54) c_rd (
      .clk(clk),
      .rst_n(rst_n && !unwind),
      .valid(rd_cmd_valid),
      .ready(rd_cmd_ready),
      .payload({rd_cmd_addr, rd_cmd_beats})
  );
  anm_handshake_chk #(54) c_wq (
      .clk(clk),
      .rst_n(rst_n && !unwind),
      .valid(wr_req_valid),
      .ready(wr_req_ready),
      .payload({wr_req_addr, wr_req_beats})
  );
  anm_handshake_chk #(256) c_wd (
      .clk(clk),
      .rst_n(rst_n),
      .valid(wr_data_valid),
      .ready(wr_data_ready),
      .payload(wr_data)
  );

  int pass = 0, fail = 0;
  task automatic check(bit ok, string what);
    if (ok) pass++;
    else begin
      fail++;
      if (fail < 30) $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  function automatic logic [255:0] cube_beat(logic [39:0] a);
    logic [255:0] v;
    for (int i = 0; i < 8; i++) v[32*i+:32] = a[39:8] ^ (32'h9E3779B9 * (a[31:0] + i));
    return v;
  endfunction

  // Job under test
  int L, cap, stall, acklat_max;
  logic [39:0] cube_base[4];
  logic [31:0] dstride[4], rstride[4];
  logic [39:0] snap_base, rec_base;

  // Read model: commands queue, beats returned in order after a latency
  typedef struct {
    logic [39:0] addr;
    longint t;
  } rcmd_t;
  rcmd_t rq[$];
  int rd_cmds = 0;
  always @(posedge clk) begin
    if (rd_cmd_valid && rd_cmd_ready) begin
      rcmd_t c;
      c.addr = rd_cmd_addr;
      c.t = $time + 2 * $urandom_range(40, 5);
      check(rd_cmd_beats == 24, "read beats 24");
      check(!unwind, "no read accepted in unwind");
      rq.push_back(c);
      rd_cmds++;
    end
    rd_cmd_ready <= ($urandom_range(99, 0) >= stall);
  end
  int rbeat = 0;
  always @(posedge clk) begin
    if (snap_valid && snap_ready) begin
      if (rbeat == 23) begin
        void'(rq.pop_front());
        rbeat = 0;
      end else rbeat++;
      snap_valid <= 0;
    end
    if (!unwind && rq.size() > 0 && rq[0].t <= $time && (!snap_valid || snap_ready) && $urandom_range(
            99, 0
        ) >= stall) begin
      snap_valid <= 1;
      snap_data  <= cube_beat(rq[0].addr + 32 * rbeat);
      snap_last  <= (rbeat == 23);
    end else if (snap_valid && snap_ready) snap_valid <= 0;
  end

  // Write model: requests, data in request order, acks in order after a latency
  typedef struct {
    logic [39:0] addr;
    int beats;
    int got;
  } wreq_t;
  wreq_t          wq  [$];  // requests waiting for data
  longint         ackt[$];  // completion times of requests in order
  logic   [255:0] mem [logic                                         [39:0]];
  int wr_reqs = 0, acks = 0, writes_in_unwind = 0;
  always @(posedge clk) begin
    if (wr_req_valid && wr_req_ready) begin
      wreq_t w;
      w.addr  = wr_req_addr;
      w.beats = wr_req_beats;
      w.got   = 0;
      check(w.beats == 24 || w.beats == 1, "write beats 24 or 1");
      check(!unwind, "no write request accepted in unwind");
      wq.push_back(w);
      wr_reqs++;
    end
    if (wr_data_valid && wr_data_ready) begin
      if (wq.size() == 0) check(0, "write data without a request");
      else begin
        logic [39:0] a;
        a = wq[0].addr + 32 * wq[0].got;
        if (unwind) writes_in_unwind++;
        else begin
          check(!mem.exists(a), $sformatf("address %0h written once", a));
          mem[a] = wr_data;
        end
        wq[0].got++;
        if (wq[0].got == wq[0].beats) begin
          void'(wq.pop_front());
          ackt.push_back($time + 2 * $urandom_range(acklat_max, 1));
        end
      end
    end
    wr_req_ready  <= !req_hold && ($urandom_range(99, 0) >= stall);
    wr_data_ready <= ($urandom_range(99, 0) >= stall);
  end
  always @(posedge clk) begin
    wr_ack <= 0;
    if (ackt.size() > 0 && ackt[0] <= $time) begin
      void'(ackt.pop_front());
      wr_ack <= 1;
      acks++;
    end
  end

  // Long holds of the write request port, so snapshot and record data are
  // ready well before their requests can be taken
  bit hold_mode = 0;
  bit req_hold = 0;
  initial begin
    forever begin
      repeat ($urandom_range(800, 200)) @(posedge clk);
      if (hold_mode) begin
        req_hold = 1;
        repeat ($urandom_range(600, 300)) @(posedge clk);
        req_hold = 0;
      end
    end
  end

  // Record count follows the acks, and never passes the cap
  int acks_seen = 0;
  always @(posedge clk) if (wr_ack) acks_seen++;
  bit checking = 0;
  always @(negedge clk)
    if (checking && !unwind) begin
      check(record_count == acks_seen / (L + 1), $sformatf(
            "record_count %0d after %0d acks", record_count, acks));
      check(record_count <= cap, "record_count within cap");
    end

  typedef struct {
    int d;
    int r;
    logic [255:0] rec;
    int cd[4];
    int cr[4];
  } det_t;
  det_t dets[$];

  function automatic logic [255:0] make_record(
      int d, int r, logic [3:0] mask, logic [2:0] np, logic [15:0] snr, bit nz, bit cz,
      logic [33:0] fp, logic [15:0] ro, logic [15:0] dof, logic [127:0] cut, logic [3:0] blank);
    logic [255:0] v = '0;
    v[9:0]   = r;
    v[24:16] = d;
    v[47:32] = snr;
    // BLANK in word 0 bits 31:28, looks below L only
    for (int l = 0; l < 4; l++) if (l < L) v[28+l] = blank[l];
    for (int l = 0; l < 4; l++) if (l < L) v[48+l] = mask[l];
    v[54:52] = np;
    v[56] = nz;
    v[57] = cz;
    v[61:60] = fp[33:32];
    v[79:64] = ro;
    v[95:80] = dof;
    v[127:96] = fp[31:0];
    for (int l = 0; l < L; l++) v[128+32*l+:32] = cut[32*l+:32];
    return v;
  endfunction

  // Stagger record: NACC and MATCHED in word 0, NPART 1, STATE and FOLD in
  // word 1 where FP_HI was, and the matched cells in word 3 where FP_LO was
  function automatic logic [255:0] make_stagger_record(
      int d, int r, logic [3:0] mask, logic [15:0] snr, bit nz, bit cz, logic [15:0] ro,
      logic [15:0] dof, logic [127:0] cut, logic [3:0] blank, logic [1:0] state, logic [3:0] fold,
      logic [3:0] nacc, logic [2:0] matched, logic [23:0] md, logic [5:0] ms);
    logic [255:0] v = '0;
    v[9:0]   = r;
    v[24:16] = d;
    v[47:32] = snr;
    v[13:10] = nacc;
    v[27:25] = matched;
    for (int l = 0; l < 4; l++) if (l < L) v[28+l] = blank[l];
    for (int l = 0; l < 4; l++) if (l < L) v[48+l] = mask[l];
    v[54:52] = 1;
    v[56] = nz;
    v[57] = cz;
    v[59:58] = state;
    v[63:60] = fold;
    v[79:64] = ro;
    v[95:80] = dof;
    for (int l = 0; l < 3; l++)
    if (matched[l]) begin
      v[96+10*l+:8]  = md[8*l+:8];
      v[104+10*l+:2] = ms[2*l+:2];
    end
    for (int l = 0; l < L; l++) v[128+32*l+:32] = cut[32*l+:32];
    return v;
  endfunction

  task automatic run_job(int jl, int jcap, int ndet, int jstall, int jack, int unwind_after,
                         bit stagger = 0);
    int sent = 0;
    checking = 0;
    job_stagger = stagger;
    L = jl;
    cap = jcap;
    stall = jstall;
    acklat_max = jack;
    job_cfg = '0;
    job_cfg[`ANM_JOB_LOOKS] = L;
    job_cfg[`ANM_JOB_CAP] = cap;
    job_cfg[`ANM_JOB_RANGE] = 512;
    job_cfg[`ANM_JOB_DOPPLER] = 256;
    snap_base = {$urandom, $urandom} & 40'hFF_FFFF_FFE0;
    if ($urandom_range(1, 0))
      snap_base = 40'hFF_FFFF_F000 - 32 * $urandom_range(200, 0);  // wraps past 2^40
    rec_base = {$urandom, $urandom} & 40'hFF_FFFF_FFE0;
    job_cfg[`ANM_JOB_SNAP_BASE] = snap_base;
    job_cfg[`ANM_JOB_REC_BASE] = rec_base;
    for (int l = 0; l < 4; l++) begin
      cube_base[l] = {$urandom, $urandom} & 40'hFF_FFFF_FFE0;
      dstride[l] = $urandom & 32'hFFFF_FFE0;
      rstride[l] = ($urandom_range(1, 0)) ? 768 : ($urandom & 32'h00FF_FFE0) + 768;
      job_cfg[`ANM_JOB_CUBE_BASE_LSB(l)+:40] = cube_base[l];
      job_cfg[`ANM_JOB_DSTRIDE_LSB(l)+:32] = dstride[l];
      job_cfg[`ANM_JOB_RSTRIDE_LSB(l)+:32] = rstride[l];
    end
    mem.delete();
    dets.delete();
    acks = 0;
    acks_seen = 0;
    wr_reqs = 0;
    rd_cmds = 0;
    writes_in_unwind = 0;
    @(posedge clk);
    job_clear <= 1;
    @(posedge clk);
    job_clear <= 0;
    @(posedge clk);
    checking = 1;
    check(record_count == 0 && !overflow && !frame_done, "job_clear clears counts");
    // detections in scan order
    @(negedge clk);
    begin
      int d = 0, r = 0;
      while (sent < ndet) begin
        det_t e;
        logic [3:0] m, bl;
        logic [2:0] np;
        logic [15:0] s, ro, dof;
        logic [ 33:0] fp;
        logic [127:0] cut;
        bit nz, cz;
        if (unwind_after >= 0 && sent == unwind_after) break;
        r += $urandom_range(3, 1);
        if (r >= 512) begin
          r = r % 512;
          d++;
        end
        if ($urandom_range(9, 0) == 0) begin
          d++;
          r = $urandom_range(511, 0);
        end
        if (d > 255) d = 255;
        m  = $urandom;
        np = $urandom;
        bl = $urandom;
        if (blank_looks_only) bl &= 4'((1 << L) - 1);
        s   = $urandom;
        ro  = $urandom;
        dof = $urandom;
        fp  = {$urandom, $urandom};
        cut = {$urandom, $urandom, $urandom, $urandom};
        nz  = $urandom;
        cz  = $urandom;
        // wait for room, as the scan does, then allow up to a few cycles of lag
        while (!det_room && !$test$plusargs("flood")) @(negedge clk);
        pk_valid = 1;
        pk_row = d;
        pk_col = r;
        pk_mask = m;
        pk_npart = np;
        pk_snr = s;
        pk_noise_zero = nz;
        pk_cut_zero = cz;
        pk_fp = fp;
        pk_roff = ro;
        pk_doff = dof;
        pk_cut = cut;
        pk_blank = bl;
        if (bl != 0) blank_records++;
        pk_frame_end = (sent == ndet - 1);
        e.d = d;
        e.r = r;
        e.rec = make_record(d, r, m, np, s, nz, cz, fp, ro, dof, cut, bl);
        for (int l = 0; l < 4; l++) begin
          e.cd[l] = d;
          e.cr[l] = r;
        end
        if (stagger) begin
          logic [1:0] st;
          logic [3:0] fo, na;
          logic [ 2:0] mt;
          logic [23:0] md;
          logic [ 5:0] ms;
          st = $urandom_range(2, 0);
          fo = $urandom;
          na = $urandom;
          md = '0;
          ms = '0;
          mt = (st == 0) ? 3'b000 : 3'($urandom) & 3'((1 << (L - 1)) - 1);
          for (int l = 1; l < L; l++)
          if (mt[l-1]) begin
            int step;
            step = $urandom_range(2, 0) - 1;
            if (r + step < 0 || r + step > 511) step = 0;
            md[8*(l-1)+:8] = $urandom_range(255, 0);
            ms[2*(l-1)+:2] = 2'(step);
            e.cd[l] = md[8*(l-1)+:8];
            e.cr[l] = r + step;
            matched_snaps++;
          end
          pk_state = st;
          pk_fold = fo;
          pk_nacc = na;
          pk_matched = mt;
          pk_match_d = md;
          pk_match_step = ms;
          e.rec = make_stagger_record(d, r, m, s, nz, cz, ro, dof, cut, bl, st, fo, na, mt, md, ms);
        end
        dets.push_back(e);
        @(negedge clk);
        pk_valid = 0;
        pk_frame_end = 0;
        if (!det_room) room_waits++;
        sent++;
        repeat ($urandom_range(3, 0)) @(negedge clk);
      end
      if (ndet == 0) begin
        @(negedge clk);
        pk_frame_end = 1;
        @(negedge clk);
        pk_frame_end = 0;
      end
    end
    if (unwind_after >= 0) begin
      int rd_at, wq_at;
      repeat ($urandom_range(400, 0)) @(posedge clk);
      unwind <= 1;
      @(posedge clk);
      rd_at = rd_cmds;
      wq_at = wr_reqs;
      begin
        int n = 0;
        while (!idle && n < 20000) begin
          @(posedge clk);
          n++;
        end
      end
      check(idle, "idle during unwind");
      check(wq.size() == 0, $sformatf(
            "every accepted write request got its beats in unwind (%0d left)", wq.size()));
      repeat (100) @(posedge clk);
      check(rd_cmds == rd_at && wr_reqs == wq_at, "nothing issued after unwind");
      while (ackt.size() > 0) @(posedge clk);
      checking = 0;
      repeat (3) @(posedge clk);
      unwind <= 0;
      rq.delete();
      rbeat = 0;
      @(posedge clk);
      job_clear <= 1;
      @(posedge clk);
      job_clear <= 0;
      @(posedge clk);
      check(record_count == 0 && !overflow && idle, "cleared after unwind");
      $display("job L=%0d unwind after %0d sent: %0d filler beats", L, unwind_after,
               writes_in_unwind);
      return;
    end
    // wait for the frame
    begin
      int n = 0;
      while (!frame_done && n < 200000) begin
        @(posedge clk);
        n++;
      end
    end
    check(frame_done, "frame_done");
    check(idle, "idle at frame end");
    begin
      int kept = (ndet < cap) ? ndet : cap;
      check(record_count == kept, $sformatf("record_count %0d, expected %0d", record_count, kept));
      check(overflow == (ndet > cap), $sformatf(
            "overflow %0d with %0d detections, cap %0d", overflow, ndet, cap));
      // memory contents
      for (int j = 0; j < kept; j++) begin
        logic [39:0] ra = rec_base + 32 * j;
        check(mem.exists(ra) && mem[ra] == dets[j].rec, $sformatf("record %0d", j));
        for (int l = 0; l < L; l++) begin
          logic [39:0] ca = cube_base[l] + dets[j].cd[l] * dstride[l] + dets[j].cr[l] * rstride[l];
          logic [39:0] sa = snap_base + 768 * (j * L + l);
          bit ok = 1;
          for (int b = 0; b < 24; b++)
          ok &= mem.exists(sa + 32 * b) && mem[sa+32*b] == cube_beat(ca + 32 * b);
          check(ok, $sformatf("snapshot %0d look %0d", j, l));
        end
      end
      check(mem.num() == kept * (24 * L + 1), $sformatf(
            "%0d beats written, expected %0d", mem.num(), kept * (24 * L + 1)));
    end
    $display("job L=%0d cap=%0d detections=%0d stall=%0d acklat<=%0d stagger=%0d done", L, cap,
             ndet, stall, acklat_max, stagger);
  endtask

  int crossings, room_waits, blank_records, matched_snaps;
  // With this set, the blank bits above L are left clear as the peak unit sends them
  bit blank_looks_only = 0;
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    check(det_room, "room after reset");
    run_job(1, 5, 5, 0, 3, -1);  // cap reached exactly
    run_job(2, 5, 9, 20, 50, -1);  // cap exceeded
    run_job(4, 4096, 40, 10, 200, -1);  // acks late
    run_job(3, 100, 60, 0, 1, -1);
    run_job(4, 3, 0, 0, 1, -1);  // empty frame
    run_job(1, 4096, 200, 0, 400, -1);  // acks very late, queue fills
    for (int i = 0; i < 12; i++)
    run_job($urandom_range(4, 1), $urandom_range(30, 1), $urandom_range(40, 0), $urandom_range(40, 0
            ), $urandom_range(300, 1), -1);
    for (int i = 0; i < 6; i++)
    run_job($urandom_range(4, 1), 4096, 30, $urandom_range(40, 0), $urandom_range(100, 1),
            $urandom_range(20, 0));
    run_job(2, 7, 7, 10, 20, -1);  // normal job after unwinds
    hold_mode = 1;
    run_job(2, 4096, 40, 10, 50, -1);  // requests held back for hundreds of cycles
    run_job(4, 4096, 20, 0, 20, -1);
    hold_mode = 0;
    blank_looks_only = 1;
    for (int i = 0; i < 4; i++) run_job(i + 1, 4096, 30, 5, 20, -1);
    check(blank_records > 0, "records with blanked looks sent");
    // Stagger records and snapshots of matched cells, also past the cap and unwound
    for (int i = 0; i < 6; i++)
    run_job($urandom_range(4, 2), 4096, 40, $urandom_range(30, 0), $urandom_range(100, 1), -1, 1);
    run_job(3, 9, 20, 10, 30, -1, 1);
    run_job(4, 4096, 30, 10, 50, 12, 1);
    run_job(2, 5, 5, 0, 3, -1, 0);  // a normal job after stagger jobs
    check(matched_snaps > 0, "snapshots taken at matched cells");
    $display("%0d passed, %0d failed", pass, fail);
    if (fail) $fatal(1, "gather mismatches");
    $finish;
  end

  // Snapshot writes crossing 4 KB are counted to show the case is covered
  always @(posedge clk)
    if (wr_req_valid && wr_req_ready && wr_req_beats == 24 && (wr_req_addr[11:0] + 768) > 4096)
      crossings++;
  final $display("%0d snapshot writes cross 4 KB, det_room low %0d times", crossings, room_waits);
endmodule
