// anm_os unit testbench

`include "anm_defs.vh"

// Look and column indices are plain ints, only their low bits reach an array
/* verilator lint_off UNUSEDSIGNAL */
module tb_anm_os;

  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int LATENCY = `ANM_CELL_LATENCY;
  localparam int LOOK_W = `ANM_OS_LOOK_W;
  localparam int MAX_N = 2 * `ANM_MAX_TR + 2 * `ANM_MAX_TD;
  localparam int MAX_R = 96;
  localparam int ROWS = `ANM_SLOTS;
  localparam int MAX_T = 2 * `ANM_MAX_TD;

  logic                                     clk;
  logic                                     rst_n = 1'b0;
  logic [                   `ANM_JOB_W-1:0] job_cfg = '0;
  logic                                     job_clear = 1'b0;
  logic                                     kp_wr_en = 1'b0;
  logic [               `ANM_KP_ADDR_W-1:0] kp_wr_addr = '0;
  logic [                    `ANM_KP_W-1:0] kp_wr_data = '0;
  logic                                     sc_valid = 1'b0;
  logic                                     sc_first = 1'b0;
  logic                                     sc_last = 1'b0;
  logic [                   `ANM_COL_W-1:0] sc_lead_col = '0;
  logic                                     sc_lead_valid = 1'b0;
  logic [              `ANM_LOOK_BUS_W-1:0] sc_lead_data = '0;
  logic [               `ANM_MAX_LOOKS-1:0] sc_lead_blank = '0;
  logic [              `ANM_SCAN_BUS_W-1:0] sc_col_data = '0;
  logic [                   `ANM_SLOTS-1:0] sc_arm_a_mask = '0;
  logic [                   `ANM_SLOTS-1:0] sc_arm_b_mask = '0;
  logic [`ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look;

  anm_os dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .kp_wr_en     (kp_wr_en),
      .kp_wr_addr   (kp_wr_addr),
      .kp_wr_data   (kp_wr_data),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_lead_blank(sc_lead_blank),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .os_look      (os_look)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Cycle count and watchdog
  int unsigned cycle;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > 2_000_000) $fatal(1, "tb_anm_os: watchdog expired");
    end
  end

  // Job and row. The Doppler words of column c are doppler_map[l][c][0..2Td-1],
  // the lower arm first, and the row's arms start at slot arm_start.
  int num_looks, range_size, tr, gr, td, gd, rank_k;
  bit two_d;
  int gap_percent;
  int arm_start;
  bit [31:0] row_map[LOOKS][MAX_R];
  bit blank_map[LOOKS][MAX_R];
  int blank_kind;
  int blanked_cells;
  bit [31:0] doppler_map[LOOKS][MAX_R][MAX_T];

  // Expected bundles in order of their cycle
  typedef struct packed {
    logic [31:0]             due;
    logic [2:0]              looks;
    logic [LOOKS*LOOK_W-1:0] bundle;
  } expect_t;

  expect_t expect_q    [$];
  expect_t held;
  bit      have_held;

  int      passed;
  int      failed;
  int      bundles;
  int      hold_checks;

  // Reference: sort the training cells of CUT r, with its Doppler words for
  // the 2D estimators
  function automatic logic [LOOK_W-1:0] reference(int look, int r);
    longint unsigned cells[$];
    longint unsigned sum;
    bit [31:0] kth;
    int n, kp;
    logic [LOOK_W-1:0] result;
    for (int c = r - gr - tr; c <= r - gr - 1; c++) begin
      if (c >= 0 && !blank_map[look][c]) cells.push_back(longint'(row_map[look][c]));
    end
    for (int c = r + gr + 1; c <= r + gr + tr; c++) begin
      if (c < range_size && !blank_map[look][c]) cells.push_back(longint'(row_map[look][c]));
    end
    if (two_d) begin
      for (int k = 0; k < 2 * td; k++) cells.push_back(longint'(doppler_map[look][r][k]));
    end
    cells.sort();
    n   = cells.size();
    kp  = kprime(n);
    sum = 0;
    kth = 0;
    for (int i = 0; i < kp; i++) sum += cells[i];
    if (kp > 0) kth = cells[kp-1][31:0];
    result = '0;
    result[`ANM_OS_KTH] = kth;
    result[`ANM_OS_N] = 7'(n);
    result[`ANM_OS_KP] = 7'(kp);
    result[`ANM_OS_SUM] = sum[38:0];
    return result;
  endfunction

  // k' = ceil(k*n/N), N = 2*Tr, or 2*Tr+2*Td for the 2D estimators
  function automatic int kprime(int n);
    int span;
    span = 2 * tr + (two_d ? 2 * td : 0);
    return (rank_k * n + span - 1) / span;
  endfunction

  // Word draws: 0 full range, 1 small values with many ties, 2 the extremes,
  // 3 a mix of those per word, 4 a saturated map and 5 one value per row
  bit [31:0] row_value;

  function automatic bit [31:0] draw(int mode);
    int pick;
    pick = (mode == 3) ? $urandom_range(0, 2) : mode;
    case (pick)
      0: return $urandom();
      1: return 32'($urandom_range(0, 3));
      4: return 32'hFFFF_FFFF;
      5: return row_value;
      default: begin
        case ($urandom_range(
            0, 3
        ))
          0: return 32'h0000_0000;
          1: return 32'h0000_0001;
          2: return 32'hFFFF_FFFE;
          default: return 32'hFFFF_FFFF;
        endcase
      end
    endcase
  endfunction

  // Checks at the falling edge, the bundle of a step in cycle c is due in
  // cycle c+LATENCY and must hold until the next one
  function automatic bit same_looks(logic [2:0] looks, logic [LOOKS*LOOK_W-1:0] bundle);
    for (int l = 0; l < int'(looks); l++) begin
      if (os_look[l*LOOK_W+:LOOK_W] !== bundle[l*LOOK_W+:LOOK_W]) return 1'b0;
    end
    return 1'b1;
  endfunction

  initial begin
    forever begin
      @(negedge clk);
      if (rst_n) check_cycle();
    end
  end

  task automatic check_cycle();
    begin
      if (expect_q.size() > 0 && expect_q[0].due < cycle) begin
        $display("FAIL: bundle due in cycle %0d never checked", expect_q[0].due);
        failed++;
        void'(expect_q.pop_front());
      end
      if (expect_q.size() > 0 && expect_q[0].due == cycle) begin
        expect_t e;
        e = expect_q.pop_front();
        bundles++;
        for (int l = 0; l < int'(e.looks); l++) begin
          logic [LOOK_W-1:0] got, want;
          got  = os_look[l*LOOK_W+:LOOK_W];
          want = e.bundle[l*LOOK_W+:LOOK_W];
          if (got === want) begin
            passed++;
          end else begin
            failed++;
            if (failed <= 20) begin
              $display(
                  "FAIL: cycle %0d look %0d got kth %0d n %0d kp %0d sum %0d, want kth %0d n %0d kp %0d sum %0d",
                  cycle, l, got[`ANM_OS_KTH], got[`ANM_OS_N], got[`ANM_OS_KP], got[`ANM_OS_SUM],
                  want[`ANM_OS_KTH], want[`ANM_OS_N], want[`ANM_OS_KP], want[`ANM_OS_SUM]);
            end
          end
        end
        held      = e;
        have_held = 1'b1;
      end else if (have_held) begin
        hold_checks++;
        if (same_looks(held.looks, held.bundle)) begin
          passed++;
        end else begin
          failed++;
          if (failed <= 20) $display("FAIL: cycle %0d bundle changed between CUTs", cycle);
        end
      end
    end
  endtask

  // Stimulus, driven at the falling edge
  task automatic idle(int cycles);
    repeat (cycles) begin
      @(negedge clk);
      sc_valid  = 1'b0;
      kp_wr_en  = 1'b0;
      job_clear = 1'b0;
    end
  endtask

  // The estimator only tells os whether to rank at all and whether to rank
  // the Doppler words, so the jobs of each kind take its two codes in turn.
  // other_est, when set, gives a job one of the estimators that do not read
  // os, whose bundles are not checked: os holds them, which the hold checks
  // see, and the bound checker sees its paths hold.
  int jobs_started = 0;
  int other_est = -1;
  bit ranked_job = 1'b1;
  int other_jobs = 0;

  // Blank flags per look and column, fixed for the job: none, every cell,
  // random, the first and last column, or one whole look
  task automatic make_blanks(int kind);
    int density = $urandom_range(10, 60);
    int whole = $urandom_range(0, num_looks - 1);
    blank_kind    = kind;
    blanked_cells = 0;
    for (int l = 0; l < LOOKS; l++) begin
      for (int c = 0; c < MAX_R; c++) begin
        bit flag;
        case (kind)
          0: flag = 1'b0;
          1: flag = 1'b1;
          2: flag = ($urandom_range(0, 99) < density);
          3: flag = (c == 0 || c == range_size - 1) ? 1'($urandom()) : ($urandom_range(0, 9) == 0);
          default: flag = (l == whole);
        endcase
        if (l >= num_looks) flag = 1'($urandom());
        blank_map[l][c] = (c < range_size) ? flag : 1'b0;
        if (l >= num_looks) continue;
        if (blank_map[l][c]) blanked_cells++;
      end
    end
  endtask

  task automatic start_job(int looks, int range_in, int tr_in, int gr_in, int k_in, bit two_d_in,
                           int td_in, int blank_in = 0);
    num_looks  = looks;
    range_size = range_in;
    tr         = tr_in;
    gr         = gr_in;
    rank_k     = k_in;
    two_d      = two_d_in;
    td         = td_in;
    gd         = $urandom_range(0, 3);
    make_blanks(blank_in);
    @(negedge clk);
    sc_valid                = 1'b0;
    job_cfg                 = '0;
    job_cfg[`ANM_JOB_LOOKS] = 3'(looks);
    if (other_est >= 0) begin
      job_cfg[`ANM_JOB_EST] = 4'(other_est);
      other_jobs++;
    end else if (two_d_in) begin
      job_cfg[`ANM_JOB_EST] = (jobs_started % 2 == 0) ? `ANM_EST_OS2D : `ANM_EST_CMLD2D;
    end else begin
      job_cfg[`ANM_JOB_EST] = (jobs_started % 2 == 0) ? `ANM_EST_OS : `ANM_EST_CMLD;
    end
    ranked_job = (other_est < 0);
    jobs_started++;
    job_cfg[`ANM_JOB_RANGE]  = 10'(range_in);
    job_cfg[`ANM_JOB_TR]     = 6'(tr_in);
    job_cfg[`ANM_JOB_GR]     = 3'(gr_in);
    job_cfg[`ANM_JOB_OSK]    = 7'(k_in);
    job_cfg[`ANM_JOB_TD]     = 4'(td_in);
    job_cfg[`ANM_JOB_GD]     = 2'(gd);
    job_cfg[`ANM_JOB_CENSOR] = $urandom();
    job_clear                = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    // Most jobs write only the entries up to their own N, which saves about
    // a third of the run, and every fourth writes all of them as ctl does
    for (int n = 0; n <= ((jobs_started % 4 == 1) ? MAX_N : 2 * tr_in + 2 * td_in); n++) begin
      kp_wr_en   = 1'b1;
      kp_wr_addr = 7'(n);
      kp_wr_data = 7'(kprime(n));
      @(negedge clk);
    end
    kp_wr_en = 1'b0;
    idle($urandom_range(0, 4));
  endtask

  // Column data of a step whose window column is c. The arm slots hold the
  // column's Doppler words and every other slot holds noise, which os must
  // not read.
  task automatic drive_column(int c);
    int b_start;
    b_start = arm_start + td + 2 * gd + 1;
    sc_arm_a_mask = '0;
    sc_arm_b_mask = '0;
    for (int s = 0; s < ROWS; s++) begin
      for (int l = 0; l < LOOKS; l++) sc_col_data[(s*LOOKS+l)*32+:32] = $urandom();
    end
    for (int k = 0; k < td; k++) begin
      int slot_a, slot_b;
      slot_a = (arm_start + k) % ROWS;
      slot_b = (b_start + k) % ROWS;
      sc_arm_a_mask[slot_a] = 1'b1;
      sc_arm_b_mask[slot_b] = 1'b1;
      for (int l = 0; l < LOOKS; l++) begin
        if (c >= 0 && c < range_size) begin
          sc_col_data[(slot_a*LOOKS+l)*32+:32] = doppler_map[l][c][k];
          sc_col_data[(slot_b*LOOKS+l)*32+:32] = doppler_map[l][c][td+k];
        end
      end
    end
  endtask

  // One row. Stops after stop_at steps when stop_at is not negative.
  task automatic run_row(int mode, int stop_at);
    int last;
    last      = range_size - 1 + gr + tr;
    arm_start = $urandom_range(0, ROWS - 1);
    row_value = draw($urandom_range(0, 2));
    for (int l = 0; l < LOOKS; l++) begin
      for (int c = 0; c < MAX_R; c++) begin
        row_map[l][c] = (l < num_looks && c < range_size) ? draw(mode) : 32'd0;
        for (int k = 0; k < MAX_T; k++) doppler_map[l][c][k] = draw(mode);
      end
    end
    for (int q = 0; q <= last; q++) begin
      if (stop_at >= 0 && q == stop_at) break;
      if (int'($urandom_range(0, 99)) < gap_percent) idle($urandom_range(1, 3));
      @(negedge clk);
      sc_valid      = 1'b1;
      sc_first      = (q == 0);
      sc_last       = (q == last);
      sc_lead_col   = 11'(q);
      sc_lead_valid = (q < range_size);
      for (int l = 0; l < LOOKS; l++) begin
        sc_lead_data[l*32+:32] = (q < range_size) ? row_map[l][q] : $urandom();
        sc_lead_blank[l] = (q < range_size) ? blank_map[l][q] : 1'($urandom());
      end
      drive_column(q - gr - tr + 1);
      if (q >= gr + tr && ranked_job) begin
        expect_t e;
        e.due = cycle + LATENCY;
        e.looks = 3'(num_looks);
        e.bundle = '0;
        for (int l = 0; l < num_looks; l++) e.bundle[l*LOOK_W+:LOOK_W] = reference(l, q - gr - tr);
        expect_q.push_back(e);
      end
    end
    @(negedge clk);
    sc_valid = 1'b0;
  endtask

  // Bundles in flight are dropped by job_clear, which only comes when quiet
  task automatic drain();
    idle(LATENCY + 4);
    if (expect_q.size() != 0) begin
      $display("FAIL: %0d bundles still expected", expect_q.size());
      failed++;
      expect_q.delete();
    end
  endtask

  // Row draws, the saturated and constant rows one in ten each
  function automatic int row_mode();
    int pick;
    pick = $urandom_range(0, 19);
    if (pick < 2) return 4;
    if (pick < 4) return 5;
    return pick % 4;
  endfunction

  task automatic run_job(int looks, int range_in, int tr_in, int gr_in, int k_in, int rows,
                         bit two_d_in = 1'b0, int td_in = -1, int mode_in = -1, int blank_in = 0);
    start_job(looks, range_in, tr_in, gr_in, k_in, two_d_in, (td_in < 0) ? $urandom_range(0, 8
              ) : td_in, blank_in);
    for (int row = 0; row < rows; row++) begin
      run_row((mode_in < 0) ? row_mode() : mode_in, -1);
      idle($urandom_range(0, 3));
    end
    drain();
  endtask

  // Smallest range that holds the window, plus a few cells
  function automatic int short_range(int t, int g);
    return 2 * (t + g) + 1 + $urandom_range(0, 8);
  endfunction

  task automatic random_job(int rows, bit two_d_in);
    int t, g, d, low, high;
    t    = $urandom_range(1, 32);
    g    = $urandom_range(0, 4);
    d    = $urandom_range(0, 8);
    low  = 2 * (t + g) + 1;
    high = (low > 64) ? low + 8 : 64;
    run_job($urandom_range(1, 4), $urandom_range(low, high), t, g, $urandom_range(
            1, 2 * t + (two_d_in ? 2 * d : 0)), rows, two_d_in, d, -1, $urandom_range(0, 4));
  endtask

  initial begin
    passed      = 0;
    failed      = 0;
    bundles     = 0;
    hold_checks = 0;
    have_held   = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Range-only estimators, back to back steps, then gaps
    gap_percent = 0;
    run_job(4, 73, 32, 4, 64, 2);
    run_job(4, 80, 32, 4, 1, 2);
    run_job(2, 65, 32, 0, 32, 2);
    run_job(1, 3, 1, 0, 1, 3);
    run_job(3, 3, 1, 0, 2, 3);
    run_job(4, 11, 1, 4, 2, 2);
    run_job(4, 37, 16, 2, 24, 2);
    gap_percent = 30;
    run_job(4, 73, 32, 4, 37, 2);
    run_job(4, 64, 8, 3, 5, 3);
    for (int job = 0; job < 20; job++) begin
      gap_percent = (job % 3 == 0) ? 0 : 25;
      random_job($urandom_range(1, 3), 1'b0);
    end

    // 2D at the range edges where ranks are missing: Tr = 6, Td = 2 and
    // K = 12 or 14, so k' passes the range words the map holds
    for (int rep = 0; rep < 4; rep++) begin
      gap_percent = (rep % 2 == 0) ? 0 : 25;
      run_job(4, 13, 6, 0, 12, 2, 1'b1, 2);
      run_job(4, 13, 6, 0, 14, 2, 1'b1, 2);
      run_job(4, 20, 6, 1, 12, 1, 1'b1, 2);
      run_job(4, 20, 6, 1, 14, 1, 1'b1, 2);
    end

    // Full and fullest 2D windows
    gap_percent = 0;
    run_job(4, 73, 32, 4, 80, 2, 1'b1, 8);
    run_job(4, 73, 32, 4, 1, 2, 1'b1, 8);
    run_job(4, 80, 32, 4, 41, 2, 1'b1, 8);
    run_job(4, 3, 1, 0, 18, 3, 1'b1, 8);
    run_job(4, 3, 1, 0, 1, 3, 1'b1, 8);

    // Saturated maps, where the sum of 80 words needs all 39 bits
    run_job(4, 73, 32, 4, 80, 1, 1'b1, 8, 4);
    run_job(4, 80, 32, 4, 41, 1, 1'b1, 8, 4);
    run_job(4, 73, 32, 4, 64, 1, 1'b0, 8, 4);
    run_job(4, 20, 6, 1, 14, 1, 1'b1, 2, 4);

    // Every Tr with every Td, K at random
    for (int t = 1; t <= 32; t++) begin
      for (int d = 0; d <= 8; d++) begin
        int g;
        g = $urandom_range(0, 4);
        gap_percent = ((t + d) % 3 == 0) ? 25 : 0;
        run_job($urandom_range(1, 4), short_range(t, g), t, g, $urandom_range(1, 2 * t + 2 * d), 1,
                1'b1, d);
      end
    end

    // Every K for a few windows
    begin
      automatic int sweep_tr[5] = '{1, 6, 32, 3, 16};
      automatic int sweep_td[5] = '{8, 2, 8, 5, 0};
      for (int w = 0; w < 5; w++) begin
        for (int k = 1; k <= 2 * (sweep_tr[w] + sweep_td[w]); k++) begin
          int g;
          g = $urandom_range(0, 4);
          gap_percent = (k % 4 == 0) ? 25 : 0;
          run_job($urandom_range(1, 4), short_range(sweep_tr[w], g), sweep_tr[w], g, k, 1, 1'b1,
                  sweep_td[w]);
        end
      end
    end

    // Every K at Tr = 2 for every Td, so K passes 2*Tr inside the map
    for (int d = 0; d <= 8; d++) begin
      for (int k = 1; k <= 4 + 2 * d; k++) begin
        int g;
        g = $urandom_range(0, 1);
        gap_percent = (k % 3 == 0) ? 25 : 0;
        run_job($urandom_range(1, 4), short_range(2, g), 2, g, k, 1, 1'b1, d);
      end
    end

    // Random 2D jobs
    for (int job = 0; job < 30; job++) begin
      gap_percent = (job % 3 == 0) ? 0 : 25;
      random_job($urandom_range(1, 3), 1'b1);
    end
    drain();

    // Blanking: every cell, random, edge columns, one whole look, with the
    // range-only and 2D estimators
    gap_percent = 15;
    run_job(4, 73, 32, 4, 64, 2, 1'b0, 0, -1, 1);
    run_job(3, 40, 8, 2, 12, 2, 1'b1, 3, -1, 1);
    run_job(4, 73, 32, 4, 37, 2, 1'b0, 0, -1, 2);
    run_job(4, 73, 32, 4, 80, 2, 1'b1, 8, -1, 2);
    run_job(2, 20, 6, 1, 14, 2, 1'b1, 2, -1, 3);
    run_job(4, 11, 1, 4, 2, 3, 1'b0, 0, -1, 3);
    run_job(4, 3, 1, 0, 1, 3, 1'b0, 0, -1, 3);
    run_job(2, 30, 5, 0, 7, 2, 1'b0, 0, -1, 4);
    run_job(3, 30, 5, 2, 9, 2, 1'b1, 4, -1, 4);
    run_job(1, 16, 4, 1, 5, 2, 1'b1, 1, -1, 2);
    drain();

    // Jobs of the estimators that do not read os, CA, GO, SO, WCA and CC,
    // between ranked ones, which must start from clean windows
    for (int job = 0; job < 10; job++) begin
      gap_percent = (job % 2 == 0) ? 0 : 20;
      other_est   = job % 5;
      random_job($urandom_range(1, 2), job % 2 == 1);
      other_est = -1;
      random_job(1, job % 3 == 0);
    end

    // Rows abandoned mid-way, followed by a new row and by a cleared job
    gap_percent = 10;
    start_job(4, 50, 12, 2, 7, 1'b1, 6);
    run_row(3, 30);
    drain();
    run_row(1, -1);
    drain();
    run_row(2, 20);
    drain();
    run_job(4, 50, 12, 2, 7, 2, 1'b1, 6);
    drain();

    // Reset in mid-row, then a new job straight away
    start_job(4, 64, 20, 3, 40, 1'b1, 3);
    run_row(0, 35);
    idle(3);
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    have_held = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    run_job(4, 64, 20, 3, 40, 2, 1'b1, 3);
    run_job(4, 64, 20, 3, 40, 2);
    drain();

    $display("%0d bundles and %0d hold checks, %0d jobs that do not rank", bundles, hold_checks,
             other_jobs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || bundles == 0 || other_jobs == 0) $fatal(1, "tb_anm_os failed");
    $finish;
  end

endmodule
