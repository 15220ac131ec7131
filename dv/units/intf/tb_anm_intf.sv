// Interference detector unit testbench

`timescale 1ns / 1ps
`include "anm_defs.vh"

module tb_anm_intf;

  localparam int MaxRange = `ANM_MAX_RANGE;
  localparam int MaskBytes = `ANM_IF_MASK_BYTES;
  localparam longint CycleLimit = 20_000_000;

  logic clk = 1'b0;
  always #1 clk = ~clk;
  logic rst_n = 1'b0;

  logic [`ANM_JOB_W-1:0] job_cfg = '0;
  logic job_clear = 1'b0;
  logic unwind = 1'b0;
  logic mw_fire = 1'b0;
  logic [31:0] mw_word = '0;
  logic [1:0] mw_look = '0;
  logic mw_row_end = 1'b0;
  logic [9:0] bl_col = '0;
  wire [3:0] bl_flags;
  wire iw_req_valid;
  logic iw_req_ready = 1'b0;
  wire [39:0] iw_req_addr;
  wire [13:0] iw_req_beats;
  wire iw_data_valid;
  logic iw_data_ready = 1'b0;
  wire [255:0] iw_data;
  logic iw_ack = 1'b0;
  wire intf_done;
  wire intf_idle;
  wire [11:0] blank_count;

  anm_intf dut (.*);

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

  // Job under test and its reference
  int mode, L, R, D;
  logic [23:0] ti;
  logic [31:0] pc;
  logic [31:0] nf[4];
  logic [39:0] mask_base;
  logic [31:0] words[$];
  logic [63:0] col_sum[4][MaxRange];
  bit ref_blank[4][MaxRange];
  int ref_count;

  // Clipped column sums and the tests, straight from their definitions
  task automatic compute_reference();
    ref_count = 0;
    for (int l = 0; l < 4; l++) for (int r = 0; r < MaxRange; r++) col_sum[l][r] = 0;
    foreach (words[k]) begin
      int l = (k / R) % L;
      int r = k % R;
      col_sum[l][r] += 64'((words[k] < pc) ? words[k] : pc);
    end
    for (int l = 0; l < 4; l++) begin
      for (int r = 0; r < MaxRange; r++) begin
        logic [127:0] lhs, rhs, other;
        ref_blank[l][r] = 1'b0;
        if (mode == 0 || l >= L || r >= R) continue;
        lhs = 128'(col_sum[l][r]) << 16;
        if (mode == 1) begin
          rhs = 128'(ti) * 128'(nf[l]) * 128'(D);
        end else begin
          other = '1;
          for (int m = 0; m < L; m++)
          if (m != l && 128'(col_sum[m][r]) < other) other = 128'(col_sum[m][r]);
          rhs = 128'(ti) * other;
        end
        ref_blank[l][r] = (lhs >= rhs);
        if (ref_blank[l][r]) ref_count++;
      end
    end
  endtask

  // Word source, after integ: a word is formed every period cycles into a
  // queue of four plus an output register, and the map writer takes them
  // when it is ready, so a writer stall releases a burst
  int period, jitter, stall_pct, stall_max;
  bit feeding = 1'b0;
  int formed, sent, stall_left;
  int form_timer;
  longint last_fire;

  always @(negedge clk) begin
    mw_fire <= 1'b0;
    if (feeding && !unwind) begin
      if (form_timer > 0) form_timer--;
      else if (formed < words.size() && formed - sent < 5) begin
        formed++;
        form_timer = period + $urandom_range(jitter, 0);
      end
      if (stall_left > 0) stall_left--;
      else if ($urandom_range(99, 0) < stall_pct) stall_left = $urandom_range(stall_max, 1);
      else if (sent < formed) begin
        mw_fire    <= 1'b1;
        mw_word    <= words[sent];
        mw_look    <= 2'((sent / R) % L);
        mw_row_end <= (sent % R == R - 1);
        sent++;
      end
    end
  end

  // Mask write sink. While unwinding it takes and drops everything, and
  // acknowledges only requests whose beats were all in.
  typedef struct {
    logic [39:0] addr;
    int beats;
    int got;
  } req_t;
  req_t reqs[$];
  longint ack_due[$];
  logic [7:0] mem[logic [39:0]];
  int req_count, beat_count, ack_count, acklat_max, sink_stall;
  bit sink_hold = 1'b0;

  always @(posedge clk) begin
    if (rst_n && !job_clear) begin
      if (iw_req_valid && iw_req_ready) begin
        req_t q;
        q.addr  = iw_req_addr;
        q.beats = int'(iw_req_beats);
        q.got   = 0;
        check(!unwind, "no mask request while unwinding");
        check(mode != 0, "no mask request in an Off job");
        reqs.push_back(q);
        req_count++;
      end
      if (iw_data_valid && iw_data_ready) begin
        beat_count++;
        if (reqs.size() == 0) check(unwind, "mask beat without a request");
        else begin
          for (int k = 0; k < 32; k++) mem[reqs[0].addr+40'(32*reqs[0].got+k)] = iw_data[8*k+:8];
          reqs[0].got++;
          if (reqs[0].got == reqs[0].beats) begin
            void'(reqs.pop_front());
            ack_due.push_back(cyc + $urandom_range(acklat_max, 1));
          end
        end
      end
      if (unwind) reqs.delete();
    end
  end

  always @(negedge clk) begin
    iw_ack <= 1'b0;
    if (job_clear) ack_due.delete();
    else if (ack_due.size() > 0 && ack_due[0] <= cyc) begin
      void'(ack_due.pop_front());
      iw_ack <= 1'b1;
      ack_count++;
    end
    iw_req_ready  <= unwind || (!sink_hold && $urandom_range(99, 0) >= sink_stall);
    iw_data_ready <= unwind || (!sink_hold && $urandom_range(99, 0) >= sink_stall);
  end

  // Done latency from the last word, and idle while anything is open
  longint done_at;
  bit done_seen;
  longint worst_extra = 0;
  bit unwound = 1'b0;

  always @(posedge clk) begin
    if (mw_fire) last_fire = cyc;
    if (job_clear) done_seen = 1'b0;
    else if (intf_done && !done_seen) begin
      done_seen = 1'b1;
      done_at   = cyc;
    end
    if (rst_n && !job_clear && !unwound && intf_idle && intf_done) begin
      check(reqs.size() == 0 && ack_due.size() == 0 && ack_count == req_count,
            "idle with mask writes open");
    end
  end

  // Job setup, with random values in the fields the unit does not use
  task automatic set_job(int jmode, int jl, int jr, int jd, logic [23:0] jti, logic [31:0] jpc);
    mode = jmode;
    L = jl;
    R = jr;
    D = jd;
    ti = jti;
    pc = jpc;
    for (int b = 0; b + 32 <= `ANM_JOB_W; b += 32) job_cfg[b+:32] = $urandom;
    job_cfg[`ANM_JOB_LOOKS] = 3'(L);
    job_cfg[`ANM_JOB_RANGE] = 10'(R);
    job_cfg[`ANM_JOB_DOPPLER] = 9'(D);
    job_cfg[`ANM_JOB_IF_MODE] = 2'(mode);
    job_cfg[`ANM_JOB_IF_TI] = ti;
    job_cfg[`ANM_JOB_IF_PC] = pc;
    mask_base = {$urandom_range(255, 1), $urandom} & ~40'h3F;
    job_cfg[`ANM_JOB_IF_MASK] = mask_base;
    for (int l = 0; l < 4; l++) job_cfg[`ANM_JOB_IF_NF(l)+:32] = nf[l];
  endtask

  // Map words: a floor per look with spread, some columns raised in some
  // looks, and now and then the extremes
  logic [31:0] base[4];
  bit raised[4][MaxRange];
  int raise_pct;

  function automatic logic [31:0] pick_word(int l, int r);
    int kind = $urandom_range(99, 0);
    logic [63:0] w;
    if (kind < 2) return 32'd0;
    if (kind < 4) return 32'hFFFF_FFFF;
    w = 64'(base[l]) / 2 + 64'($urandom_range(base[l], 0));
    if (raised[l][r]) w = w * 64'($urandom_range(8, 2));
    return (w > 64'hFFFF_FFFF) ? 32'hFFFF_FFFF : 32'(w);
  endfunction

  task automatic make_words();
    words.delete();
    for (int l = 0; l < 4; l++) begin
      base[l] = $urandom_range(200000, 1000) << $urandom_range(12, 0);
      for (int r = 0; r < MaxRange; r++) raised[l][r] = ($urandom_range(99, 0) < raise_pct);
    end
    for (int i = 0; i < D; i++)
      for (int l = 0; l < L; l++) for (int r = 0; r < R; r++) words.push_back(pick_word(l, r));
  endtask

  // Words at exactly the Absolute threshold, one below and one above
  task automatic make_boundary_words();
    words.delete();
    for (int l = 0; l < 4; l++) nf[l] = $urandom_range(1000000, 2);
    for (int i = 0; i < D; i++)
      for (int l = 0; l < L; l++)
        for (int r = 0; r < R; r++) words.push_back(nf[l] + 32'(r % 3) - 32'd1);
  endtask

  // Flag lookup over every column and some beyond the map
  task automatic check_lookup(string name);
    int bad = 0;
    for (int k = 0; k < R + 40; k++) begin
      int col;
      logic [3:0] expected;
      col = (k < R + 8) ? k : $urandom_range(1023, 0);
      @(negedge clk);
      bl_col = 10'(col);
      @(negedge clk);
      for (int l = 0; l < 4; l++) expected[l] = (col < MaxRange) ? ref_blank[l][col] : 1'b0;
      if (bl_flags !== expected) begin
        bad++;
        if (bad < 4) $display("  column %0d flags %b, expected %b", col, bl_flags, expected);
      end
    end
    check(bad == 0, $sformatf("%s: flag lookup", name));
  endtask

  // Mask bytes of every look, and nothing else written
  task automatic check_mask(string name);
    int bad = 0;
    for (int l = 0; l < L; l++) begin
      for (int k = 0; k < MaskBytes; k++) begin
        logic [39:0] a = mask_base + 40'(MaskBytes * l + k);
        logic [ 7:0] e = '0;
        for (int b = 0; b < 8; b++) if (8 * k + b < MaxRange) e[b] = ref_blank[l][8*k+b];
        if (!mem.exists(a) || mem[a] !== e) begin
          bad++;
          if (bad < 4)
            $display(
                "  look %0d byte %0d: %h, expected %h", l, k, mem.exists(a) ? mem[a] : 8'hxx, e
            );
        end
      end
    end
    check(bad == 0, $sformatf("%s: mask bytes", name));
    check(mem.num() == MaskBytes * L, $sformatf(
          "%s: %0d mask bytes written, expected %0d", name, mem.num(), MaskBytes * L));
    check(req_count == L && ack_count == L, $sformatf(
          "%s: %0d requests, %0d acks", name, req_count, ack_count));
  endtask

  task automatic clear_job();
    @(negedge clk);
    job_clear = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    mem.delete();
    req_count = 0;
    beat_count = 0;
    ack_count = 0;
    formed = 0;
    sent = 0;
    stall_left = 0;
    form_timer = 0;
    unwound = 1'b0;
  endtask

  task automatic traffic(int jperiod, int jjitter, int jstall, int jstall_max, int jsink, int jack);
    period = jperiod;
    jitter = jjitter;
    stall_pct = jstall;
    stall_max = jstall_max;
    sink_stall = jsink;
    acklat_max = jack;
  endtask

  // unwind_at: -1 runs to the end, otherwise the number of words before an
  // unwind, or words.size() + k for an unwind k cycles after the last word
  int counts_none = 0, counts_all = 0, unwinds_open = 0;

  task automatic run_job(string name, int unwind_at);
    int waited;
    longint extra;
    int words_in;
    int requests;
    compute_reference();
    clear_job();
    check(intf_idle && !intf_done && !iw_req_valid && !iw_data_valid, $sformatf(
          "%s: quiet after the clear", name));
    repeat ($urandom_range(4, 1)) @(negedge clk);
    feeding = 1'b1;
    if (unwind_at >= 0) begin
      waited = 0;
      while (sent < words.size() && sent < unwind_at && waited < 4000000) begin
        @(negedge clk);
        waited++;
      end
      if (unwind_at > words.size()) repeat (unwind_at - words.size()) @(negedge clk);
      if (req_count != ack_count) unwinds_open++;
      feeding  = 1'b0;
      unwind   = 1'b1;
      unwound  = 1'b1;
      words_in = sent;
      requests = req_count;
      // Beats of requests already taken still go out, one a cycle
      repeat (2 * L + 3) @(negedge clk);
      check(intf_idle && !iw_req_valid, $sformatf(
            "%s: idle within %0d cycles of unwind", name, 2 * L + 3));
      repeat ($urandom_range(40, 5)) @(negedge clk);
      check(intf_idle && !iw_req_valid && !iw_data_valid, $sformatf("%s: idle while unwinding", name
            ));
      unwind = 1'b0;
      clear_job();
      repeat (2) @(negedge clk);
      check(intf_idle && !intf_done && bl_flags == 0, $sformatf("%s: clear after unwind", name));
      $display("%s: mode %0d L=%0d R=%0d D=%0d unwound after %0d of %0d words, %0d mask requests",
               name, mode, L, R, D, words_in, words.size(), requests);
      return;
    end
    waited = 0;
    while (!((intf_done || mode == 0) && sent == words.size()) && waited < 4000000) begin
      @(negedge clk);
      waited++;
      if (mode == 0)
        check(!intf_done && intf_idle && bl_flags == 0, $sformatf("%s: Off job stays idle", name));
    end
    feeding = 1'b0;
    if (mode == 0) begin
      repeat (200) @(negedge clk);
      check(!intf_done && intf_idle && req_count == 0, $sformatf("%s: Off job never tested", name));
      check_lookup(name);
      $display("%s: Off L=%0d R=%0d D=%0d, %0d words", name, L, R, D, words.size());
      return;
    end
    check(intf_done, $sformatf("%s: tests done", name));
    // The done edge is recorded at the next clock edge
    @(negedge clk);
    check(done_seen && done_at > last_fire, $sformatf("%s: done after the last word", name));
    // The queue holds at most four words ahead of the last, three cycles each
    check(done_at - last_fire <= longint'(R + 14 + 3 * 4), $sformatf(
          "%s: done %0d cycles after the last word", name, done_at - last_fire));
    extra = done_at - last_fire;
    extra -= R;
    if (extra > worst_extra) worst_extra = extra;
    check(int'(blank_count) == ref_count, $sformatf(
          "%s: blank count %0d, expected %0d", name, blank_count, ref_count));
    if (ref_count == 0) counts_none++;
    if (ref_count == L * R) counts_all++;
    waited = 0;
    while (!(intf_idle && ack_count == L) && waited < 400000) begin
      @(negedge clk);
      waited++;
    end
    check(intf_idle, $sformatf("%s: idle after the mask writes", name));
    check_mask(name);
    check_lookup(name);
    repeat (5) @(negedge clk);
    check(intf_done && int'(blank_count) == ref_count, $sformatf("%s: done and count held", name));
    $display(
        "%s: mode %0d L=%0d R=%0d D=%0d Ti=%h Pc=%h, %0d blanked, done %0d cycles after the last word",
        name, mode, L, R, D, ti, pc, ref_count, done_at - last_fire);
  endtask

  task automatic random_job(string name, int jmode, int jl, int jr, int jd, logic [23:0] jti,
                            bit clip, int unwind_at);
    raise_pct = $urandom_range(30, 0);
    L = jl;
    R = jr;
    D = jd;
    make_words();
    for (int l = 0; l < 4; l++) nf[l] = base[l];
    set_job(jmode, jl, jr, jd, jti, clip ? base[$urandom_range(jl-1, 0)] * 2 : 32'hFFFF_FFFF);
    run_job(name, unwind_at);
  endtask

  initial begin
    traffic(24, 8, 5, 60, 20, 30);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    check(intf_idle && !intf_done, "idle after reset");

    // Each mode and look count, with and without clipping
    random_job("off", 0, 2, 40, 4, 24'h02_0000, 1'b0, -1);
    random_job("absolute one look", 1, 1, 37, 5, 24'h02_0000, 1'b0, -1);
    random_job("absolute four looks clipped", 1, 4, 64, 3, 24'h01_8000, 1'b1, -1);
    random_job("cross two looks", 2, 2, 100, 4, 24'h02_0000, 1'b0, -1);
    random_job("cross three looks clipped", 2, 3, 29, 6, 24'h01_4000, 1'b1, -1);
    random_job("cross four looks", 2, 4, 50, 2, 24'h03_0000, 1'b0, -1);

    // Ti = 0 blanks every column, a huge Ti almost none
    random_job("absolute Ti zero", 1, 3, 21, 3, 24'h0, 1'b0, -1);
    random_job("cross Ti zero", 2, 2, 33, 2, 24'h0, 1'b1, -1);
    random_job("absolute Ti max", 1, 2, 45, 3, 24'hFF_FFFF, 1'b0, -1);
    random_job("cross Ti max", 2, 4, 19, 2, 24'hFF_FFFF, 1'b0, -1);

    // Exactly at the Absolute threshold
    L = 3;
    R = 30;
    D = 7;
    make_boundary_words();
    set_job(1, 3, 30, 7, 24'h01_0000, 32'hFFFF_FFFF);
    run_job("absolute boundary", -1);
    L = 2;
    R = 25;
    D = 4;
    make_boundary_words();
    set_job(2, 2, 25, 4, 24'h01_0000, 32'hFFFF_FFFF);
    run_job("cross boundary", -1);

    // One column, one row, and a whole range
    random_job("one column", 1, 2, 1, 3, 24'h01_8000, 1'b0, -1);
    random_job("one row", 2, 3, 40, 1, 24'h01_8000, 1'b0, -1);
    traffic(24, 0, 2, 200, 10, 20);
    random_job("full range", 2, 2, MaxRange, 2, 24'h02_0000, 1'b1, -1);

    // Bursts from a held writer at the fastest word rate, and a slow sink
    traffic(24, 0, 30, 300, 20, 30);
    random_job("bursts", 1, 4, 20, 3, 24'h01_8000, 1'b0, -1);
    random_job("bursts, last row", 2, 2, 6, 4, 24'h01_4000, 1'b0, -1);
    traffic(30, 20, 5, 60, 80, 200);
    random_job("slow sink", 2, 4, 70, 2, 24'h02_0000, 1'b0, -1);
    traffic(24, 8, 5, 60, 0, 5);
    fork
      begin
        sink_hold = 1'b1;
        repeat (3000) @(negedge clk);
        sink_hold = 1'b0;
      end
      random_job("held sink", 1, 3, 12, 2, 24'h01_0000, 1'b0, -1);
    join

    // Unwind in pass 1, between the last word and done, and with mask
    // writes open, each followed by a clean job on the left-over sums
    traffic(24, 8, 5, 60, 60, 300);
    random_job("unwind in pass 1", 1, 2, 50, 4, 24'h01_8000, 1'b0, 130);
    random_job("after unwind", 1, 2, 30, 2, 24'h01_8000, 1'b0, -1);
    random_job("unwind before done", 2, 3, 40, 2, 24'h01_8000, 1'b0, 240 + 3);
    random_job("unwind in the mask writes", 2, 4, 10, 2, 24'h0, 1'b0, 80 + 40);
    random_job("unwind in the mask writes, later", 1, 4, 5, 2, 24'h0, 1'b0, 40 + 22);
    traffic(24, 8, 5, 60, 20, 30);
    random_job("after unwinds", 2, 4, 33, 3, 24'h01_8000, 1'b1, -1);

    // Random jobs
    for (int i = 0; i < 12; i++) begin
      int jl;
      int jmode;
      jl = $urandom_range(4, 1);
      jmode = (jl == 1) ? $urandom_range(1, 0) : $urandom_range(2, 0);
      traffic(24 + $urandom_range(10, 0), $urandom_range(20, 0), $urandom_range(30, 0),
              $urandom_range(300, 1), $urandom_range(50, 0), $urandom_range(100, 1));
      random_job($sformatf("random %0d", i), jmode, jl, $urandom_range(80, 1), $urandom_range(5, 1),
                 ($urandom_range(5, 0) == 0) ? 24'($urandom) : 24'($urandom_range(
                 24'h03_0000, 24'h00_C000)), 1'($urandom_range(1, 0)), -1);
    end

    check(counts_none > 0 && counts_all > 0, "jobs with no column and with every column blanked");
    check(unwinds_open > 0, "an unwind with mask writes open");
    $display("done at most R + %0d cycles after the last word", worst_extra);
    $display("%0d passed, %0d failed", pass, fail);
    if (fail) $fatal(1, "anm_intf unit test failed");
    $finish;
  end

  initial begin
    wait (cyc > CycleLimit);
    $display("%0d passed, %0d failed", pass, fail + 1);
    $fatal(1, "anm_intf unit test watchdog");
  end

endmodule
