// Unit testbench of anm_os against a sort of every window in the testbench

`include "anm_defs.vh"

// Look and column indices are plain ints, only their low bits reach an array
/* verilator lint_off UNUSEDSIGNAL */
module tb_anm_os;

  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int LATENCY = `ANM_CELL_LATENCY;
  localparam int LOOK_W = `ANM_OS_LOOK_W;
  localparam int MAX_N = 2 * `ANM_MAX_TR;
  localparam int MAX_R = 96;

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

  // Job and row
  int num_looks, range_size, tr, gr, rank_k;
  int gap_percent;
  bit [31:0] row_map[LOOKS][MAX_R];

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

  // Reference: sort the training cells of CUT r
  function automatic logic [LOOK_W-1:0] reference(int look, int r);
    longint unsigned cells[$];
    longint unsigned sum;
    bit [31:0] kth;
    int n, kp;
    logic [LOOK_W-1:0] result;
    for (int c = r - gr - tr; c <= r - gr - 1; c++) begin
      if (c >= 0) cells.push_back(longint'(row_map[look][c]));
    end
    for (int c = r + gr + 1; c <= r + gr + tr; c++) begin
      if (c < range_size) cells.push_back(longint'(row_map[look][c]));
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
    result[`ANM_OS_SUM] = sum[37:0];
    return result;
  endfunction

  // k' = ceil(k*n/(2*Tr))
  function automatic int kprime(int n);
    return (rank_k * n + 2 * tr - 1) / (2 * tr);
  endfunction

  function automatic bit [31:0] draw(int mode);
    int pick;
    pick = (mode == 3) ? $urandom_range(0, 2) : mode;
    case (pick)
      0: return $urandom();
      1: return 32'($urandom_range(0, 3));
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

  task automatic start_job(int looks, int range_in, int tr_in, int gr_in, int k_in);
    num_looks  = looks;
    range_size = range_in;
    tr         = tr_in;
    gr         = gr_in;
    rank_k     = k_in;
    @(negedge clk);
    sc_valid                 = 1'b0;
    job_cfg                  = '0;
    job_cfg[`ANM_JOB_LOOKS]  = 3'(looks);
    job_cfg[`ANM_JOB_EST]    = `ANM_EST_OS;
    job_cfg[`ANM_JOB_RANGE]  = 10'(range_in);
    job_cfg[`ANM_JOB_TR]     = 6'(tr_in);
    job_cfg[`ANM_JOB_GR]     = 3'(gr_in);
    job_cfg[`ANM_JOB_OSK]    = 7'(k_in);
    job_cfg[`ANM_JOB_TD]     = 4'($urandom_range(0, 8));
    job_cfg[`ANM_JOB_CENSOR] = $urandom();
    job_clear                = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    for (int n = 0; n <= MAX_N; n++) begin
      kp_wr_en   = 1'b1;
      kp_wr_addr = 7'(n);
      kp_wr_data = 7'(kprime(n));
      @(negedge clk);
    end
    kp_wr_en = 1'b0;
    idle($urandom_range(0, 4));
  endtask

  // One row. Stops after stop_at steps when stop_at is not negative.
  task automatic run_row(int mode, int stop_at);
    int last;
    last = range_size - 1 + gr + tr;
    for (int l = 0; l < LOOKS; l++) begin
      for (int c = 0; c < MAX_R; c++) begin
        row_map[l][c] = (l < num_looks && c < range_size) ? draw(mode) : 32'd0;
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
      end
      if (q >= gr + tr) begin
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

  task automatic run_job(int looks, int range_in, int tr_in, int gr_in, int k_in, int rows);
    start_job(looks, range_in, tr_in, gr_in, k_in);
    for (int row = 0; row < rows; row++) begin
      run_row($urandom_range(0, 3), -1);
      idle($urandom_range(0, 3));
    end
    drain();
  endtask

  task automatic random_job(int rows);
    int t, g, low, high;
    t    = $urandom_range(1, 32);
    g    = $urandom_range(0, 4);
    low  = 2 * (t + g) + 1;
    high = (low > 64) ? low + 8 : 64;
    run_job($urandom_range(1, 4), $urandom_range(low, high), t, g, $urandom_range(1, 2 * t), rows);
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

    // Back to back steps, then gaps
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

    // Random jobs
    for (int job = 0; job < 40; job++) begin
      gap_percent = (job % 3 == 0) ? 0 : 25;
      random_job($urandom_range(1, 3));
    end
    drain();

    // Rows abandoned mid-way, followed by a new row and by a cleared job
    gap_percent = 10;
    start_job(4, 50, 12, 2, 7);
    run_row(3, 30);
    drain();
    run_row(1, -1);
    drain();
    run_row(2, 20);
    drain();
    run_job(4, 50, 12, 2, 7, 2);
    drain();

    // Reset in mid-row, then a new job straight away
    start_job(4, 64, 20, 3, 40);
    run_row(0, 35);
    idle(3);
    @(negedge clk);
    rst_n = 1'b0;
    expect_q.delete();
    have_held = 1'b0;
    idle(3);
    @(negedge clk);
    rst_n = 1'b1;
    run_job(4, 64, 20, 3, 40, 2);
    drain();

    $display("%0d bundles and %0d hold checks", bundles, hold_checks);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0 || bundles == 0) $fatal(1, "tb_anm_os failed");
    $finish;
  end

endmodule
