// Resolve unit testbench

`include "anm_defs.vh"

module tb_anm_dres;
  logic clk = 0;
  always #1 clk = ~clk;
  logic rst_n = 0;
  logic [`ANM_JOB_W-1:0] job_cfg = '0;
  logic job_clear = 0, unwind = 0;
  wire st_check_done, st_alias;
  logic pk_valid = 0, pk_frame_end = 0, pk_noise_zero = 0, pk_cut_zero = 0;
  logic [8:0] pk_row = 0;
  logic [9:0] pk_col = 0;
  logic [3:0] pk_det = 0, pk_mask = 0, pk_blank = 0;
  logic [15:0] pk_snr = 0, pk_roff = 0, pk_doff = 0;
  logic [127:0] pk_cut = 0;
  logic det_room = 1;
  wire dr_valid, dr_frame_end, dr_noise_zero, dr_cut_zero;
  wire [8:0] dr_row;
  wire [9:0] dr_col;
  wire [3:0] dr_mask, dr_blank;
  wire [2:0] dr_npart;
  wire [15:0] dr_snr, dr_roff, dr_doff;
  wire [127:0] dr_cut;
  wire [  1:0] dr_state;
  wire [3:0] dr_fold, dr_nacc;
  wire [ 2:0] dr_matched;
  wire [23:0] dr_match_d;
  wire [ 5:0] dr_match_step;
  wire list_overflow, table_overflow, idle;

  anm_dres dut (.*);

  int pass = 0, fail = 0;
  task automatic check(bit ok, string what);
    if (ok) pass++;
    else begin
      fail++;
      if (fail < 40) $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  longint cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // Job
  int L, D, R, M, tau, cap, smode;
  longint rho[4];

  // Scene: per-look detections, CUT words and blanked columns
  bit det[4][256][512];
  logic [31:0] cutw[4][256][512];
  logic [3:0] blank[512];

  // Expected list entries and records
  typedef struct {
    int d, r;
    logic [3:0] mask, blank;
    logic [15:0] snr, roff, doff;
    logic nz, cz;
    logic [31:0] cut0;
  } entry_t;
  typedef struct {int d, r, s;} cand_t;
  typedef struct {
    entry_t e;
    int state, fold, nacc;
    logic [2:0] matched;
    int md[4], ms[4];
    logic [31:0] mcut[4];
  } rec_t;

  entry_t list[$];
  int tcount[4][512];
  int tdet[4][512][8];
  bit exp_lovf, exp_tovf;
  rec_t exp_q[$];

  function automatic longint cdist(longint x, longint y, longint q);
    longint a = ((x - y) % q + q) % q;
    longint b = ((y - x) % q + q) % q;
    return (a < b) ? a : b;
  endfunction

  function automatic longint kval(int l, int m);
    longint q = longint'(D) << 16;
    longint s = (longint'(D) * rho[l]) % q;
    longint k = (longint'(m < 0 ? -m : m) * s) % q;
    if (m < 0) k = (q - k) % q;
    return k;
  endfunction

  function automatic bit alias_expected();
    longint q = longint'(D) << 16;
    if (L < 2) return 0;
    for (int h = 1; h <= 2 * M; h++) begin
      bit all = 1;
      for (int l = 1; l < L; l++) if (cdist(kval(l, h), 0, q) > (longint'(tau) << 12)) all = 0;
      if (all) return 1;
    end
    return 0;
  endfunction

  function automatic rec_t resolve(entry_t e);
    rec_t x;
    longint q = longint'(D) << 16;
    bit part[4];
    bit any = 0;
    cand_t cands[4][$];
    longint best_score = -1;
    int best_m = 0, nacc = 0;
    int best_c[4];
    x.e = e;
    x.matched = 0;
    for (int l = 0; l < 4; l++) begin
      x.md[l]   = 0;
      x.ms[l]   = 0;
      x.mcut[l] = 0;
      best_c[l] = -1;
    end
    for (int l = 1; l < L; l++) begin
      part[l] = !e.blank[l];
      any |= part[l];
      for (int s = -1; s <= 1; s++) begin
        int rr = e.r + s;
        if (rr < 0 || rr >= R) continue;
        for (int k = 0; k < tcount[l][rr]; k++) begin
          cand_t c;
          c.d = tdet[l][rr][k];
          c.r = rr;
          c.s = s;
          cands[l].push_back(c);
        end
      end
    end
    for (int i = 0; i <= 2 * M; i++) begin
      int m = (i == 0) ? 0 : (i % 2) ? (i + 1) / 2 : -(i / 2);
      bit ok = 1;
      longint score = 0;
      int pick[4];
      for (int l = 1; l < L; l++) begin
        longint p, e_best;
        if (!part[l]) continue;
        p = (((longint'(e.d) * rho[l]) % q) + kval(l, m)) % q;
        e_best = -1;
        pick[l] = -1;
        for (int c = 0; c < cands[l].size(); c++) begin
          longint dd = cdist(p, longint'(cands[l][c].d) << 16, q);
          if (e_best < 0 || dd < e_best) begin
            e_best  = dd;
            pick[l] = c;
          end
        end
        if (e_best < 0 || e_best > (longint'(tau) << 11)) ok = 0;
        else score += e_best;
      end
      if (ok) begin
        nacc++;
        if (best_score < 0 || score < best_score) begin
          best_score = score;
          best_m = m;
          for (int l = 1; l < L; l++) best_c[l] = part[l] ? pick[l] : -1;
        end
      end
    end
    if (!any || nacc == 0) begin
      x.state = `ANM_ST_UNRESOLVED;
      x.fold  = 0;
      x.nacc  = any ? nacc : 0;
    end else begin
      x.state = (nacc == 1) ? `ANM_ST_RESOLVED : `ANM_ST_AMBIGUOUS;
      x.fold  = best_m;
      x.nacc  = nacc;
      for (int l = 1; l < L; l++)
      if (part[l]) begin
        cand_t c = cands[l][best_c[l]];
        x.matched[l-1] = 1;
        x.md[l] = c.d;
        x.ms[l] = c.s;
        x.mcut[l] = cutw[l][c.d][c.r];
      end
    end
    return x;
  endfunction

  // Monitors
  int got = 0, frame_ends = 0, since_fall = 0, tres_count = 0, worst_cost = 0;
  longint last_room = 0, clear_cycle = -100;
  bit tres_on = 0, in_job = 0;
  int
      cov_alias,
      cov_clean,
      cov_state[3],
      cov_pos_fold,
      cov_neg_fold,
      cov_step_lo,
      cov_step_hi,
      cov_unpart,
      cov_tovf,
      cov_lovf;

  always @(posedge clk) begin
    if (job_clear) clear_cycle <= cycle;
    if (rst_n && cycle > clear_cycle && clear_cycle >= 0) begin
      if (cycle - clear_cycle < 16) check(!st_check_done, "check not done before 16 cycles");
      else check(st_check_done, "check done from 16 cycles");
      if (cycle - clear_cycle == 16) begin
        check(st_alias == (smode && alias_expected()), $sformatf(
              "alias verdict L=%0d D=%0d M=%0d tau=%0d", L, D, M, tau));
        if (st_alias) cov_alias++;
        else if (smode) cov_clean++;
      end
    end
    if (det_room) begin
      last_room  <= cycle;
      since_fall <= 0;
    end
    if (rst_n && dr_valid) begin
      check(cycle - last_room <= 60, "record within 60 cycles of room");
      if (!det_room) begin
        since_fall <= since_fall + 1;
        check(since_fall < 60, "at most 60 records after room fell");
      end
      check(!unwind && smode, "record only in stagger mode outside unwind");
      if (got >= exp_q.size()) check(0, "record beyond the list");
      else begin
        rec_t x;
        logic [127:0] cut;
        logic [23:0] md;
        logic [5:0] ms;
        bit ok;
        x = exp_q[got];
        cut = {x.mcut[3], x.mcut[2], x.mcut[1], x.e.cut0};
        md = {8'(x.md[3]), 8'(x.md[2]), 8'(x.md[1])};
        ms = {2'(x.ms[3]), 2'(x.ms[2]), 2'(x.ms[1])};
        ok = (dr_row == x.e.d) && (dr_col == x.e.r) && (dr_mask == x.e.mask) && (dr_blank == x.e.blank) &&
                 (dr_snr == x.e.snr) && (dr_roff == x.e.roff) && (dr_doff == x.e.doff) &&
                 (dr_noise_zero == x.e.nz) && (dr_cut_zero == x.e.cz) && (dr_npart == 1);
        check(ok, $sformatf("record %0d position and fields", got));
        check(dr_state == x.state && $signed(dr_fold) == x.fold && dr_nacc == x.nacc, $sformatf(
              "record %0d (%0d,%0d) state %0d/%0d fold %0d/%0d nacc %0d/%0d",
              got,
              x.e.d,
              x.e.r,
              dr_state,
              x.state,
              $signed(
                  dr_fold
              ),
              x.fold,
              dr_nacc,
              x.nacc
              ));
        check(dr_matched == x.matched && dr_match_d == md && dr_match_step == ms, $sformatf(
              "record %0d matches %b/%b d %h/%h s %b/%b",
              got,
              dr_matched,
              x.matched,
              dr_match_d,
              md,
              dr_match_step,
              ms
              ));
        check(dr_cut == cut, $sformatf("record %0d CUT words", got));
        cov_state[x.state]++;
        if (x.fold > 0) cov_pos_fold++;
        if (x.fold < 0) cov_neg_fold++;
        for (int l = 1; l < 4; l++)
        if (x.matched[l-1]) begin
          if (x.ms[l] < 0) cov_step_lo++;
          if (x.ms[l] > 0) cov_step_hi++;
        end
        for (int l = 1; l < L; l++) if (x.e.blank[l]) cov_unpart++;
      end
      got <= got + 1;
    end
    if (rst_n && dr_frame_end) begin
      check(!unwind && smode, "frame end only in stagger mode outside unwind");
      check(got + dr_valid == exp_q.size(), $sformatf(
            "frame end after all %0d records (got %0d)", exp_q.size(), got));
      check(frame_ends == 0, "one frame end");
      check(
          tres_count <= exp_q.size() * (2 * M + 32) + 32, $sformatf(
          "resolve pass within bound (%0d cycles, %0d entries, M=%0d)", tres_count, exp_q.size(), M
          ));
      if (exp_q.size() > 0 && tres_count > 32 && (tres_count - 32) / exp_q.size() > worst_cost)
        worst_cost = (tres_count - 32) / exp_q.size();
      frame_ends <= frame_ends + 1;
      tres_on <= 0;
    end
    if (tres_on && det_room) tres_count <= tres_count + 1;
    if (pk_frame_end && smode && !unwind) begin
      tres_on <= 1;
      tres_count <= 0;
    end
    if (rst_n && !smode) check(idle, "idle outside stagger mode");
  end

  // Unit drive
  int room_mode = 0;
  always @(posedge clk) begin
    case (room_mode)
      0: det_room <= 1;
      1: det_room <= ($urandom_range(99, 0) < 70);
      default: det_room <= ((cycle % 300) < 120);
    endcase
  end

  task automatic start_job();
    job_cfg = '0;
    job_cfg[`ANM_JOB_LOOKS] = L;
    job_cfg[`ANM_JOB_DOPPLER] = D;
    job_cfg[`ANM_JOB_RANGE] = R;
    job_cfg[`ANM_JOB_CAP] = cap;
    job_cfg[`ANM_JOB_ST_MODE] = smode;
    job_cfg[`ANM_JOB_ST_FOLDS] = M;
    job_cfg[`ANM_JOB_ST_TAU] = tau;
    for (int l = 1; l < 4; l++) job_cfg[`ANM_JOB_ST_RHO(l)+:`ANM_RHO_W] = rho[l];
    @(posedge clk);
    job_clear <= 1;
    @(posedge clk);
    job_clear <= 0;
    got = 0;
    frame_ends = 0;
    exp_q.delete();
    list.delete();
  endtask

  // Targets with a true fold in every look plus random detections
  task automatic make_scene(int targets, int noise, int crowd, int blank_pct);
    for (int l = 0; l < 4; l++)
      for (int d = 0; d < D; d++)
        for (int r = 0; r < R; r++) begin
          det[l][d][r]  = 0;
          cutw[l][d][r] = $urandom;
        end
    for (int r = 0; r < R; r++) begin
      blank[r] = 0;
      if ($urandom_range(99, 0) < blank_pct)
        blank[r] = 4'($urandom_range(15, 0)) & 4'((1 << L) - 1);
    end
    for (int t = 0; t < targets; t++) begin
      int
          d0 = $urandom_range(D - 1, 0),
          r = $urandom_range(R - 1, 0),
          m = $urandom_range(2 * M, 0) - M;
      longint u = (longint'(d0) + longint'(m) * D) * 65536 + $urandom_range(65535, 0) - 32768;
      det[0][d0][r] = !blank[r][0];
      for (int l = 1; l < L; l++) begin
        longint pos = u * rho[l];
        longint bin = ((pos + (longint'(1) << 31)) >>> 32);
        int rr = r + (($urandom_range(3, 0) == 0) ? $urandom_range(2, 0) - 1 : 0);
        bin = ((bin % D) + D) % D;
        if (rr < 0 || rr >= R) rr = r;
        if (!blank[rr][l]) det[l][bin][rr] = 1;
      end
    end
    for (int n = 0; n < noise; n++) begin
      int l = $urandom_range(L - 1, 0), d = $urandom_range(D - 1, 0), r = $urandom_range(R - 1, 0);
      if (!blank[r][l]) det[l][d][r] = 1;
    end
    for (int c = 0; c < crowd; c++) begin
      int r = $urandom_range(R - 1, 0), l = $urandom_range(L - 1, 1);
      for (int k = 0; k < 11; k++) det[l][$urandom_range(D-1, 0)][r] = !blank[r][l];
    end
  endtask

  // Cells go out from a queue, one a cycle, so no signal is written twice in a time step
  typedef struct {
    bit valid, frame_end, nz, cz;
    logic [3:0] det, mask, blank;
    int d, r;
    logic [15:0] snr, roff, doff;
    logic [127:0] cut;
  } cell_t;
  cell_t stim[$];

  always @(posedge clk) begin
    cell_t c;
    if (stim.size() > 0) begin
      c = stim.pop_front();
      pk_valid <= c.valid;
      pk_frame_end <= c.frame_end;
      pk_det <= c.det;
      pk_row <= c.d;
      pk_col <= c.r;
      pk_blank <= c.blank;
      pk_mask <= c.mask;
      pk_snr <= c.snr;
      pk_roff <= c.roff;
      pk_doff <= c.doff;
      pk_noise_zero <= c.nz;
      pk_cut_zero <= c.cz;
      pk_cut <= c.cut;
    end else begin
      pk_valid <= 0;
      pk_frame_end <= 0;
      pk_det <= 0;
    end
  end

  task automatic idle_cells(int n);
    cell_t c;
    c.valid = 0;
    c.frame_end = 0;
    c.det = 0;
    repeat (n) stim.push_back(c);
  endtask

  // Scan in order, building the expected list and tables as it goes. As in
  // the scan, a range comes back no sooner than three cells later.
  task automatic scan(int gap_max, int unwind_at);
    int sent = 0;
    int pushed = 0;
    int last_at[int];
    for (int l = 0; l < 4; l++) for (int r = 0; r < R; r++) tcount[l][r] = 0;
    exp_lovf = 0;
    exp_tovf = 0;
    for (int d = 0; d < D; d++)
      for (int r = 0; r < R; r++) begin
        cell_t c;
        logic [3:0] dv = 0;
        bit last = (d == D - 1) && (r == R - 1);
        for (int l = 0; l < L; l++) dv[l] = det[l][d][r];
        if (dv == 0 && !last) continue;
        if (unwind_at >= 0 && sent == unwind_at) break;
        begin
          int gap = $urandom_range(gap_max, 0);
          if (last_at.exists(r) && pushed + gap - last_at[r] < 3) gap = last_at[r] + 3 - pushed;
          idle_cells(gap);
          pushed += gap;
        end
        c.valid = (dv != 0);
        c.frame_end = last;
        c.det = dv;
        c.d = d;
        c.r = r;
        c.blank = blank[r];
        c.mask = dv | 4'($urandom_range(15, 0));
        c.snr = $urandom;
        c.roff = $urandom;
        c.doff = $urandom;
        c.nz = $urandom;
        c.cz = $urandom;
        c.cut = {cutw[3][d][r], cutw[2][d][r], cutw[1][d][r], cutw[0][d][r]};
        stim.push_back(c);
        last_at[r] = pushed;
        pushed++;
        if (dv[0]) begin
          if (list.size() < cap) begin
            entry_t e;
            e.d = d;
            e.r = r;
            e.mask = c.mask;
            e.blank = blank[r];
            e.snr = c.snr;
            e.roff = c.roff;
            e.doff = c.doff;
            e.nz = c.nz;
            e.cz = c.cz;
            e.cut0 = cutw[0][d][r];
            list.push_back(e);
          end else exp_lovf = 1;
        end
        for (int l = 1; l < L; l++)
        if (dv[l]) begin
          if (tcount[l][r] < 8) begin
            tdet[l][r][tcount[l][r]] = d;
            tcount[l][r]++;
          end else exp_tovf = 1;
        end
        sent++;
      end
    foreach (list[j]) exp_q.push_back(resolve(list[j]));
    while (stim.size() > 0) @(posedge clk);
    @(posedge clk);
  endtask

  task automatic run_stagger(int targets, int noise, int crowd, int blank_pct, int gap_max,
                             int unwind_at);
    smode = 1;
    start_job();
    repeat (20) @(posedge clk);
    make_scene(targets, noise, crowd, blank_pct);
    scan(gap_max, unwind_at);
    if (unwind_at >= 0) begin
      int wait_cycles = $urandom_range(40, 0);
      repeat (wait_cycles) @(posedge clk);
      unwind <= 1;
      repeat (3) @(posedge clk);
      check(idle, "idle within three cycles of unwind");
      repeat ($urandom_range(
          20, 1
      )) begin
        @(posedge clk);
        check(idle, "idle while unwinding");
      end
      unwind <= 0;
      job_clear <= 1;
      @(posedge clk);
      job_clear <= 0;
      repeat (5) @(posedge clk);
      return;
    end
    fork
      begin
        int budget = 200000;
        while (frame_ends == 0 && budget > 0) begin
          @(posedge clk);
          budget--;
        end
        check(budget > 0, "resolve pass finished");
      end
    join
    repeat (3) @(posedge clk);
    check(idle, "idle after the pass");
    check(got == exp_q.size(), $sformatf("record count %0d of %0d", got, exp_q.size()));
    check(list_overflow == exp_lovf, "list overflow flag");
    check(table_overflow == exp_tovf, "table overflow flag");
    if (exp_tovf) cov_tovf++;
    if (exp_lovf) cov_lovf++;
  endtask

  task automatic run_normal();
    smode = 0;
    start_job();
    repeat (20) @(posedge clk);
    for (int i = 0; i < 30; i++) begin
      cell_t c;
      c.valid = 1;
      c.det = 1;
      c.d = i;
      c.r = i;
      c.frame_end = (i == 29);
      c.blank = 0;
      c.mask = 1;
      c.snr = 0;
      c.roff = 0;
      c.doff = 0;
      c.nz = 0;
      c.cz = 0;
      c.cut = 0;
      stim.push_back(c);
    end
    while (stim.size() > 0) @(posedge clk);
    repeat (50) @(posedge clk);
    check(got == 0 && frame_ends == 0, "nothing leaves outside stagger mode");
    check(!list_overflow && !table_overflow && !st_alias, "no flags outside stagger mode");
  endtask

  task automatic pick(int looks, int dop, int rng, int folds, int tol, int capv);
    L   = looks;
    D   = dop;
    R   = rng;
    M   = folds;
    tau = tol;
    cap = capv;
    for (int l = 1; l < 4; l++) rho[l] = 65536 + $urandom_range(16384, 0) - 4096;
  endtask

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    check(idle, "idle after reset");
    // Worked example of doc/interface.rst, Resolve pass: rho 17/16, M 7, tau 1.25
    pick(2, 256, 8, 7, 40, 4096);
    rho[1] = 69632;
    run_stagger(6, 0, 0, 0, 2, -1);
    // Alias cases: rho 9/8 aliases at h = 8
    pick(2, 256, 4, 4, 0, 4096);
    rho[1] = 73728;
    run_stagger(1, 0, 0, 0, 0, -1);
    pick(2, 256, 4, 3, 255, 4096);
    rho[1] = 73728;
    run_stagger(1, 0, 0, 0, 0, -1);
    run_normal();
    // Verdicts alone, also for a size past the Doppler limit and for one look
    for (int i = 0; i < 12; i++) begin
      pick((i % 6 == 0) ? 1 : $urandom_range(4, 2), (i % 3 == 0) ? $urandom_range(511, 257
           ) : $urandom_range(256, 1), 1, $urandom_range(7, 0), $urandom_range(255, 0), 4096);
      if (i % 2)
        for (int l = 1; l < 4; l++)
        rho[l] = (i % 4 == 1) ? 65536 + 8192 : $urandom_range(262143, 0);
      smode = 1;
      start_job();
      repeat (20) @(posedge clk);
    end
    // Random scenes
    for (int i = 0; i < 24; i++) begin
      room_mode = i % 3;
      pick($urandom_range(4, 2), (i % 4 == 0) ? 256 : $urandom_range(256, 4), $urandom_range(40, 1),
           $urandom_range(7, 0), $urandom_range(64, 0), (i % 5 == 0) ? $urandom_range(10, 1
           ) : 4096);
      run_stagger($urandom_range(30, 0), $urandom_range(60, 0), (i % 4 == 1), (i % 3 == 0) ? 20 : 0,
                  (i % 2) ? 0 : 3, -1);
    end
    // Back-to-back cells, full range, many folds, and the empty list
    room_mode = 0;
    pick(3, 64, 512, 7, 20, 4096);
    run_stagger(80, 200, 2, 5, 0, -1);
    pick(4, 16, 3, 0, 10, 4096);
    run_stagger(20, 20, 1, 0, 0, -1);
    pick(2, 32, 5, 2, 10, 4096);
    run_stagger(0, 0, 0, 0, 0, -1);
    // Unwinds during the scan and during the pass, then a clean job
    for (int i = 0; i < 4; i++) begin
      pick(3, 64, 20, 5, 30, 4096);
      run_stagger(20, 40, 0, 0, 1, (i < 2) ? $urandom_range(10, 0) : 100000);
    end
    pick(3, 64, 20, 5, 30, 4096);
    run_stagger(20, 40, 0, 0, 1, -1);
    run_normal();
    $display(
        "states %0d/%0d/%0d, folds +%0d -%0d, steps -1:%0d +1:%0d, blanked looks %0d, tovf %0d, lovf %0d",
        cov_state[0], cov_state[1], cov_state[2], cov_pos_fold, cov_neg_fold, cov_step_lo,
        cov_step_hi, cov_unpart, cov_tovf, cov_lovf);
    check(cov_state[0] > 0 && cov_state[1] > 0 && cov_state[2] > 0, "every state seen");
    check(cov_pos_fold > 0 && cov_neg_fold > 0 && cov_step_lo > 0 && cov_step_hi > 0,
          "folds and steps seen");
    check(cov_tovf > 0 && cov_lovf > 0 && cov_unpart > 0, "overflows and blanked looks seen");
    check(cov_alias > 0 && cov_clean > 0, $sformatf(
          "both verdicts seen (%0d alias, %0d clean)", cov_alias, cov_clean));
    $display("largest resolve cost %0d cycles an entry beyond the 32-cycle start", worst_cost);
    $display("%0d passed, %0d failed", pass, fail);
    if (fail) $fatal(1, "dres mismatches");
    $finish;
  end
endmodule
