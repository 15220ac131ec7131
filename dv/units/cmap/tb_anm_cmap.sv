// Clutter map unit testbench

`include "anm_defs.vh"

module tb_anm_cmap;
  logic clk = 0;
  always #1 clk = ~clk;
  logic rst_n = 0;
  logic [`ANM_JOB_W-1:0] job_cfg = '0;
  logic job_clear = 0, job_run = 0, unwind = 0;
  wire rd_cmd_valid;
  logic rd_cmd_ready = 0;
  wire [39:0] rd_cmd_addr;
  wire [13:0] rd_cmd_beats;
  logic rd_valid = 0;
  logic [255:0] rd_data = 0;
  wire cm_room;
  logic cm_step = 0;
  logic ws_valid = 0, ws_row_last = 0, ws_frame_last = 0;
  logic [8:0] ws_row = 0;
  logic [9:0] ws_col = 0;
  logic [4*`ANM_WS_LOOK_W-1:0] ws_look = '0;
  logic [3:0] ws_blank = '0;
  wire [3:0] cm_look_pass;
  wire cm_pool_pass;
  wire wr_req_valid;
  logic wr_req_ready = 0;
  wire [39:0] wr_req_addr;
  wire [13:0] wr_req_beats;
  wire [2:0] wr_req_last_words;
  wire wr_data_valid;
  logic wr_data_ready = 0;
  wire [255:0] wr_data;
  logic wr_ack = 0;
  wire idle;

  anm_cmap dut (.*);

  int pass = 0, fail = 0;
  task automatic check(bit ok, string what);
    if (ok) pass++;
    else begin
      fail++;
      if (fail < 30) $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  longint cyc = 0;
  always @(posedge clk) cyc <= cyc + 1;

  // Memory of 64-bit words; a word never written reads as a hash of its address
  logic [63:0] mem[logic [39:0]];
  int wcount[logic [39:0]];
  function automatic logic [63:0] rd_word(logic [39:0] a);
    if (mem.exists(a)) return mem[a];
    return {a[39:8] ^ 32'h5bd1e995, 32'h9E3779B9 * a[31:0]};
  endfunction

  // Job under test
  int mode, L, R, D, s, stall, acklat_max, rlat_min, rlat_max, rgap, throttle;
  logic [23:0] tc;
  logic [39:0] cin[4], cout[4];
  logic [63:0] ref_c[4][256][512];
  logic [31:0] cut_of[4][256][512];
  // Blanked columns of each look, and the percentage of columns blanked
  bit blanked[4][512];
  int blank_pct = 0;
  int blank_cells = 0;
  function automatic bit reads_mode();
    return mode >= 2 && mode <= 4;
  endfunction
  function automatic bit writes_mode();
    return mode >= 1 && mode <= 4;
  endfunction

  // Independent reference: C' = C + floor((CUT*2^32 - C) / 2^s), with the
  // negative case rounded as minus the ceiling of the magnitude
  function automatic logic [63:0] ref_update(logic [63:0] c, logic [31:0] cut);
    logic [127:0] x, mag, q;
    if (mode == 1) return {cut, 32'd0};
    x = {64'd0, cut, 32'd0};
    if (x >= {64'd0, c}) begin
      q = (x - {64'd0, c}) >> s;
      return c + q[63:0];
    end
    mag = {64'd0, c} - x;
    q   = (mag + (128'd1 << s) - 1) >> s;
    return c - q[63:0];
  endfunction

  // Read model: commands queue, beats returned in order after a latency,
  // nothing delivered or kept while unwinding
  typedef struct {
    logic [39:0] addr;
    int beats;
    longint t;
  } rcmd_t;
  rcmd_t rq[$];
  int rd_cmds = 0, rd_unwind = 0, rbeat = 0;
  always @(posedge clk) begin
    if (rd_cmd_valid && rd_cmd_ready) begin
      rcmd_t c;
      c.addr = rd_cmd_addr;
      c.beats = rd_cmd_beats;
      c.t = cyc + $urandom_range(rlat_max, rlat_min);
      check(!unwind, "no read accepted in unwind");
      check(c.beats >= 1 && c.beats <= 16, "read beats 1..16");
      check(c.addr[4:0] == 0, "read address aligned");
      rq.push_back(c);
      rd_cmds++;
    end
    rd_cmd_ready <= ($urandom_range(99, 0) >= stall);
    rd_valid <= 0;
    if (unwind) begin
      rq.delete();
      rbeat = 0;
    end else if (rq.size() > 0 && rq[0].t <= cyc && $urandom_range(99, 0) >= rgap) begin
      logic [39:0] a;
      a = rq[0].addr + 40'(32 * rbeat);
      for (int i = 0; i < 4; i++) rd_data[64*i+:64] <= rd_word(a + 40'(8 * i));
      rd_valid <= 1;
      if (rbeat == rq[0].beats - 1) begin
        void'(rq.pop_front());
        rbeat = 0;
      end else rbeat++;
    end
  end

  // Write model: requests, data in request order with strobes on the last
  // beat, acks in order after a latency
  typedef struct {
    logic [39:0] addr;
    int beats;
    int words;
    int got;
  } wreq_t;
  wreq_t  wq  [$];
  longint ackt[$];
  int wr_reqs = 0, acks = 0, wbeats = 0;
  bit sink_hold = 0;
  always @(posedge clk) begin
    if (wr_req_valid && wr_req_ready) begin
      wreq_t w;
      w.addr  = wr_req_addr;
      w.beats = wr_req_beats;
      w.words = wr_req_last_words;
      w.got   = 0;
      check(!unwind, "no write request accepted in unwind");
      check(w.beats >= 1 && w.beats <= 16 && w.words >= 1 && w.words <= 4,
            "write beats and words in range");
      check(w.addr[4:0] == 0, "write address aligned");
      wq.push_back(w);
      wr_reqs++;
    end
    if (wr_data_valid && wr_data_ready) begin
      wbeats++;
      if (wq.size() == 0) check(0, "write data without a request");
      else begin
        int n;
        n = (wq[0].got == wq[0].beats - 1) ? wq[0].words : 4;
        for (int i = 0; i < n; i++) begin
          logic [39:0] a;
          a = wq[0].addr + 40'(32 * wq[0].got + 8 * i);
          mem[a] = wr_data[64*i+:64];
          wcount[a] = wcount.exists(a) ? wcount[a] + 1 : 1;
        end
        wq[0].got++;
        if (wq[0].got == wq[0].beats) begin
          void'(wq.pop_front());
          ackt.push_back(cyc + $urandom_range(acklat_max, 1));
        end
      end
    end
    if (unwind) begin
      wq.delete();
      ackt.delete();
    end
    wr_req_ready  <= !sink_hold && ($urandom_range(99, 0) >= stall);
    wr_data_ready <= !sink_hold && ($urandom_range(99, 0) >= stall);
  end
  always @(posedge clk) begin
    wr_ack <= 0;
    if (!unwind && ackt.size() > 0 && ackt[0] <= cyc) begin
      void'(ackt.pop_front());
      wr_ack <= 1;
      acks++;
    end
  end

  // Scan model: a step whose CUT is in the map issues only with cm_room, and
  // its cell arrives 18 cycles later, after the two stages of the row buffer
  // read. Pass bits are checked 12 cycles after that.
  typedef struct {
    longint due;
    int d;
    int r;
  } cell_t;
  cell_t cells[$];
  typedef struct {
    longint due;
    logic [3:0] look;
    bit pool;
    int d;
    int r;
  } pass_t;
  pass_t passes[$];
  int step_d, step_r, steps_left;
  bit scanning = 0;
  int room_low = 0, pass_checked = 0, pass_seen_low = 0, pass_seen_high = 0;

  function automatic logic [31:0] pick_cut(logic [63:0] c);
    case ($urandom_range(
        7, 0
    ))
      0: return 32'd0;
      1: return 32'hFFFF_FFFF;
      2, 3: return c[63:32] + 32'($urandom_range(2, 0)) - 32'd1;
      default: return $urandom;
    endcase
  endfunction

  always @(negedge clk) begin
    cm_step  <= 0;
    ws_valid <= 0;
    if (scanning && steps_left > 0 && !unwind && $urandom_range(99, 0) < throttle) begin
      if (!cm_room) room_low++;
      else begin
        cell_t c;
        c.due = cyc + `ANM_CELL_LATENCY + 2;
        c.d   = step_d;
        c.r   = step_r;
        cm_step <= 1;
        for (int l = 0; l < 4; l++) cut_of[l][step_d][step_r] = pick_cut(ref_c[l][step_d][step_r]);
        cells.push_back(c);
        steps_left--;
        if (step_r == R - 1) begin
          step_r = 0;
          step_d++;
        end else step_r++;
      end
    end
    if (cells.size() > 0 && cells[0].due == cyc) begin
      cell_t c;
      logic [127:0] cut_sum, z_sum;
      pass_t p;
      c = cells.pop_front();
      cut_sum = 0;
      z_sum = 0;
      ws_valid <= 1;
      ws_row <= c.d;
      ws_col <= c.r;
      ws_row_last <= (c.r == R - 1);
      ws_frame_last <= (c.r == R - 1 && c.d == D - 1);
      ws_look <= {4 * `ANM_WS_LOOK_W{1'b1}};
      for (int l = 0; l < 4; l++) ws_blank[l] <= (l < L) && blanked[l][c.r];
      for (int l = 0; l < 4; l++) begin
        logic [63:0] cl;
        logic [31:0] cu;
        cl = reads_mode() ? ref_c[l][c.d][c.r] : 64'd0;
        cu = cut_of[l][c.d][c.r];
        ws_look[l*`ANM_WS_LOOK_W+:32] <= cu;
        p.look[l] = ({64'd0, cu, 32'd0} >= 128'(tc) * 128'(cl >> 16));
        if (l < L) begin
          cut_sum += 128'(cu);
          z_sum += 128'(cl >> 16);
        end
      end
      p.pool = ((cut_sum << 32) >= 128'(tc) * z_sum);
      p.due = cyc + `ANM_CM_PASS_LATENCY;
      p.d = c.d;
      p.r = c.r;
      if (!unwind) passes.push_back(p);
    end else begin
      if (cells.size() > 0 && cells[0].due < cyc) begin
        check(0, "scan model lost a cell");
        void'(cells.pop_front());
      end
      // Between cells the blank lines carry noise
      ws_blank <= 4'($urandom);
    end
    if (passes.size() > 0 && passes[0].due == cyc) begin
      pass_t p;
      p = passes.pop_front();
      if (mode == 3 || mode == 4) begin
        logic [3:0] m;
        m = 4'((1 << L) - 1);
        // The clutter test of a blanked look is not used
        for (int l = 0; l < L; l++) if (blanked[l][p.r]) m[l] = 1'b0;
        check(((cm_look_pass ^ p.look) & m) == 0, $sformatf(
              "look pass %b, expected %b at (%0d, %0d)", cm_look_pass & m, p.look & m, p.d, p.r));
        check(cm_pool_pass == p.pool, $sformatf(
              "pooled pass %b, expected %b at (%0d, %0d)", cm_pool_pass, p.pool, p.d, p.r));
        pass_checked++;
        if ((p.look & m) != m || !p.pool) pass_seen_low++;
        if ((p.look & m) != 0 || p.pool) pass_seen_high++;
      end
    end
  end

  // Nothing is offered while unwinding, and reads and writes only in their modes
  always @(posedge clk)
    if (rst_n) begin
      if (unwind)
        check(!rd_cmd_valid && !wr_req_valid && !wr_data_valid, "nothing offered in unwind");
      if (job_run && !reads_mode() && rd_cmd_valid)
        check(0, "read request in a mode that does not read");
      if (job_run && !writes_mode() && wr_req_valid)
        check(0, "write request in a mode that does not write");
      if (job_run && mode == 0) check(cm_room && idle, "map off: room and idle");
    end

  task automatic set_job(int jmode, int jl, int jr, int jd, int js, logic [23:0] jtc, int inplace);
    mode = jmode;
    L = jl;
    R = jr;
    D = jd;
    s = js;
    tc = jtc;
    // Fields the unit does not use are random
    job_cfg = '0;
    for (int b = 0; b + 32 <= `ANM_JOB_CM_LSB; b += 32) job_cfg[b+:32] = $urandom;
    job_cfg[`ANM_JOB_LOOKS] = L;
    job_cfg[`ANM_JOB_RANGE] = R;
    job_cfg[`ANM_JOB_DOPPLER] = D;
    job_cfg[`ANM_JOB_CM_MODE] = mode;
    job_cfg[`ANM_JOB_CM_SHIFT] = s;
    job_cfg[`ANM_JOB_CM_TC] = tc;
    for (int l = 0; l < 4; l++) begin
      // Looks sit in separate quarters of the address space, and a look may
      // sit at its top so that its rows wrap past 2^40
      logic [39:0] region = 40'({$urandom_range(1023, 2), 20'd0}) + 40'(l) * 40'h40_0000_0000;
      cin[l] = region + 40'(32 * $urandom_range(127, 0));
      if ($urandom_range(5, 0) == 0)
        cin[l] = 40'hFF_FFFF_F000 - 40'(32 * $urandom_range(64, 0)) - 40'(l) * 40'h10_0000;
      cout[l] = (inplace == 1 || (inplace == 2 && l % 2 == 0)) ? cin[l] : cin[l] + 40'h8_0000 + 40'(32 * $urandom_range(
          127, 0));
      job_cfg[`ANM_JOB_CM_IN_LSB(l)+:40] = cin[l];
      job_cfg[`ANM_JOB_CM_OUT_LSB(l)+:40] = cout[l];
    end
  endtask

  function automatic logic [63:0] pick_c();
    case ($urandom_range(
        6, 0
    ))
      0: return 64'd0;
      1: return 64'hFFFF_FFFF_FFFF_FFFF;
      2: return {32'($urandom_range(255, 0)), $urandom};
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic run_job(int jmode, int jl, int jr, int jd, int js, logic [23:0] jtc, int inplace,
                         int unwind_at);
    int timeout;
    set_job(jmode, jl, jr, jd, js, jtc, inplace);
    mem.delete();
    wcount.delete();
    for (int l = 0; l < 4; l++)
      for (int r = 0; r < 512; r++) blanked[l][r] = ($urandom_range(99, 0) < blank_pct);
    // Input map, kept as the reference because an in-place job overwrites it
    for (int l = 0; l < L; l++)
      for (int d = 0; d < D; d++)
        for (int r = 0; r < R; r++) begin
          ref_c[l][d][r] = pick_c();
          mem[cin[l]+40'(4096*d+8*r)] = ref_c[l][d][r];
        end
    rd_cmds = 0;
    wr_reqs = 0;
    acks = 0;
    wbeats = 0;
    room_low = 0;
    pass_checked = 0;
    @(negedge clk);
    job_clear = 1;
    @(negedge clk);
    job_clear = 0;
    repeat ($urandom_range(5, 1)) @(negedge clk);
    check(idle, "idle before the run state");
    job_run = 1;
    step_d = 0;
    step_r = 0;
    steps_left = R * D;
    scanning = 1;
    if (unwind_at >= R * D) unwind_at = R * D / 2;
    if (unwind_at >= 0) begin
      int n = 0;
      while (R * D - steps_left < unwind_at && n < 400000) begin
        @(negedge clk);
        n++;
      end
      repeat ($urandom_range(30, 0)) @(negedge clk);
      scanning = 0;
      unwind   = 1;
      job_run  = 0;
      repeat (2) @(negedge clk);
      check(idle, "idle within two cycles of unwind");
      repeat (25) @(negedge clk);
      check(idle, "idle while unwinding");
      unwind = 0;
      job_clear = 1;
      @(negedge clk);
      job_clear = 0;
      cells.delete();
      passes.delete();
      repeat (3) @(negedge clk);
      check(idle, "idle after the unwound job is cleared");
      $display(
          "mode %0d L=%0d R=%0d D=%0d unwound after %0d cells, %0d reads and %0d writes issued",
          mode, L, R, D, R * D - steps_left, rd_cmds, wr_reqs);
      return;
    end
    // Idle while running means the frame is written and acknowledged
    timeout = 0;
    while (!(idle && steps_left == 0 && cells.size() == 0) && timeout < 2000000) begin
      @(negedge clk);
      timeout++;
      if (idle && writes_mode())
        check(steps_left == 0 && cells.size() == 0 && acks == wr_reqs,
              "idle in the run state before the frame is done");
    end
    check(idle, $sformatf("mode %0d job completes", mode));
    repeat (16) @(negedge clk);
    scanning = 0;
    job_run  = 0;
    check(passes.size() == 0, "every pass bit checked");
    // Every word of the output map, written exactly once, and nothing else
    if (writes_mode()) begin
      int bad = 0, extra = 0;
      for (int l = 0; l < L; l++)
      for (int d = 0; d < D; d++)
      for (int r = 0; r < R; r++) begin
        logic [39:0] a = cout[l] + 40'(4096 * d + 8 * r);
        logic [63:0] c_in = reads_mode() ? ref_c[l][d][r] : 64'd0;
        // A blanked cell keeps its level, and Init writes it as zero
        logic [63:0] e = blanked[l][r] ? ((mode == 1) ? 64'd0 : c_in) : ref_update(
            c_in, cut_of[l][d][r]
        );
        if (blanked[l][r]) blank_cells++;
        if (!wcount.exists(a) || wcount[a] != 1 || mem[a] != e) begin
          bad++;
          if (bad < 5)
            $display(
                "  look %0d (%0d, %0d): %h written %0d times, expected %h",
                l,
                d,
                r,
                mem[a],
                wcount.exists(
                    a
                ) ? wcount[a] : 0,
                e
            );
        end
      end
      extra = wcount.num() - L * D * R;
      check(bad == 0, $sformatf("mode %0d: %0d clutter words wrong", mode, bad));
      check(extra == 0, $sformatf("mode %0d: %0d words written outside the map", mode, extra));
      check(acks == wr_reqs && wr_reqs == L * D * ((R + 63) / 64),
            "one request and one ack per chunk and look");
    end else begin
      check(wr_reqs == 0 && wcount.num() == 0, "nothing written with the map off");
    end
    if (reads_mode())
      check(rd_cmds == L * D * ((R + 63) / 64), $sformatf(
            "%0d read requests, expected %0d", rd_cmds, L * D * ((R + 63) / 64)));
    else check(rd_cmds == 0, "no reads outside Learn, Detect and Alone");
    $display(
        "mode %0d L=%0d R=%0d D=%0d s=%0d Tc=%h inplace=%0d stall=%0d blank=%0d%%: %0d reads, %0d writes, room low %0d, %0d cells tested",
        mode, L, R, D, s, tc, inplace, stall, blank_pct, rd_cmds, wr_reqs, room_low, pass_checked);
    repeat (4) @(negedge clk);
  endtask

  task automatic traffic(int jstall, int jack, int lmin, int lmax, int gap, int thr);
    stall = jstall;
    acklat_max = jack;
    rlat_min = lmin;
    rlat_max = lmax;
    rgap = gap;
    throttle = thr;
  endtask

  initial begin
    traffic(0, 10, 2, 20, 0, 100);
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    check(cm_room && idle, "room and idle after reset");
    // Every mode, shifts 1 and 8, Tc 0, 1.0 and the maximum
    run_job(0, 2, 37, 3, 1, 24'h01_0000, 0, -1);
    run_job(1, 3, 70, 3, 1, 24'h01_0000, 0, -1);
    run_job(2, 4, 131, 2, 1, 24'h01_0000, 0, -1);
    run_job(3, 2, 250, 2, 8, 24'h01_0000, 0, -1);
    run_job(4, 1, 65, 4, 8, 24'h01_0000, 0, -1);
    run_job(3, 4, 99, 2, 1, 24'h00_0000, 0, -1);
    run_job(4, 3, 45, 3, 8, 24'hFF_FFFF, 0, -1);
    run_job(3, 1, 5, 6, 3, 24'hFF_FFFF, 0, -1);
    run_job(4, 4, 512, 2, 4, 24'h00_8000, 0, -1);
    run_job(3, 2, 128, 2, 2, 24'h02_0000, 0, -1);
    // In place, all looks and every other look
    run_job(2, 4, 77, 3, 8, 24'h01_0000, 1, -1);
    run_job(3, 3, 191, 2, 1, 24'h01_8000, 2, -1);
    run_job(1, 2, 63, 2, 1, 24'h0, 1, -1);
    // Slow reads, stalls and late acks
    traffic(30, 100, 100, 250, 20, 100);
    run_job(3, 4, 150, 2, 5, 24'h01_0000, 0, -1);
    traffic(60, 300, 5, 40, 10, 100);
    run_job(4, 2, 201, 2, 7, 24'h03_0000, 1, -1);
    traffic(10, 30, 2, 30, 5, 40);
    run_job(2, 3, 66, 3, 6, 24'h01_0000, 0, -1);
    // Held write sink, so the staging fills
    traffic(0, 10, 2, 10, 0, 100);
    fork
      begin
        repeat (300) @(posedge clk);
        sink_hold = 1;
        repeat (600) @(posedge clk);
        sink_hold = 0;
      end
      run_job(1, 4, 300, 2, 1, 24'h0, 0, -1);
    join
    // Unwind in mid-frame with traffic outstanding, then clean jobs
    traffic(20, 200, 50, 150, 10, 100);
    run_job(3, 4, 200, 3, 2, 24'h01_0000, 0, 250);
    traffic(0, 20, 2, 20, 0, 100);
    run_job(3, 4, 93, 2, 1, 24'h01_0000, 1, -1);
    traffic(20, 100, 20, 100, 10, 100);
    run_job(1, 2, 150, 2, 1, 24'h0, 0, 40);
    run_job(2, 2, 150, 2, 8, 24'h0, 0, -1);
    // Blanked columns in every mode, all blanked, and an unwind
    traffic(0, 10, 2, 20, 0, 100);
    for (int jmode = 0; jmode <= 4; jmode++) begin
      blank_pct = 30;
      run_job(jmode, 4, 97, 3, 3, 24'h01_0000, 0, -1);
      blank_pct = 100;
      run_job(jmode, 2, 40, 2, 1, 24'h00_8000, jmode % 2, -1);
    end
    blank_pct = 50;
    traffic(20, 100, 20, 100, 10, 100);
    run_job(3, 3, 120, 2, 2, 24'h01_0000, 1, 100);
    run_job(2, 3, 120, 2, 8, 24'h01_0000, 1, -1);
    check(blank_cells > 0, "blanked cells written");
    // Random jobs
    for (int i = 0; i < 10; i++) begin
      blank_pct = ($urandom_range(2, 0) == 0) ? 0 : $urandom_range(100, 0);
      traffic($urandom_range(40, 0), $urandom_range(200, 1), 2, $urandom_range(200, 3),
              $urandom_range(30, 0), $urandom_range(100, 30));
      run_job($urandom_range(4, 0), $urandom_range(4, 1), $urandom_range(300, 1), $urandom_range(
              3, 1), $urandom_range(8, 1), $urandom_range(2, 0) == 0 ? 24'($urandom) : 24'h01_0000,
              $urandom_range(2, 0), ($urandom_range(4, 0) == 0) ? $urandom_range(200, 0) : -1);
    end
    check(pass_seen_low > 0 && pass_seen_high > 0, "tests both passed and failed");
    $display("%0d passed, %0d failed", pass, fail);
    if (fail) $fatal(1, "anm_cmap unit test failed");
    $finish;
  end
endmodule
