// anm_winsum unit testbench

`include "anm_defs.vh"

// Map indices are plain ints, only their low bits reach an array
/* verilator lint_off UNUSEDSIGNAL */
module tb_anm_winsum;

  localparam int LOOKS = `ANM_MAX_LOOKS;
  localparam int SLOTS = `ANM_SLOTS;
  localparam int MAX_D = 24;
  localparam int MAX_R = 128;
  localparam int LATENCY = `ANM_CELL_LATENCY;
  localparam int LOOK_W = `ANM_WS_LOOK_W;

  logic                                     clk;
  logic                                     rst_n = 1'b0;
  logic [                   `ANM_JOB_W-1:0] job_cfg = '0;
  logic                                     job_clear = 1'b0;
  logic                                     sc_valid = 1'b0;
  logic                                     sc_first = 1'b0;
  logic                                     sc_last = 1'b0;
  logic                                     sc_frame_last = 1'b0;
  logic [               `ANM_DOPPLER_W-1:0] sc_row = '0;
  logic [                   `ANM_COL_W-1:0] sc_lead_col = '0;
  logic                                     sc_lead_valid = 1'b0;
  logic [              `ANM_LOOK_BUS_W-1:0] sc_lead_data = '0;
  logic [               `ANM_MAX_LOOKS-1:0] sc_lead_blank = '0;
  logic                                     sc_col_valid = 1'b0;
  logic [              `ANM_SCAN_BUS_W-1:0] sc_col_data = '0;
  logic [                   `ANM_SLOTS-1:0] sc_arm_a_mask = '0;
  logic [                   `ANM_SLOTS-1:0] sc_arm_b_mask = '0;
  logic [                   `ANM_SLOTS-1:0] sc_prev_mask = '0;
  logic [                   `ANM_SLOTS-1:0] sc_next_mask = '0;
  logic                                     ws_valid;
  logic [               `ANM_DOPPLER_W-1:0] ws_row;
  logic [                 `ANM_RANGE_W-1:0] ws_col;
  logic                                     ws_row_last;
  logic                                     ws_frame_last;
  logic [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look;
  logic [               `ANM_MAX_LOOKS-1:0] ws_blank;
  logic [               `ANM_MAX_LOOKS-1:0] ws_fp_blank;
  logic [                 `ANM_FUSED_W-1:0] ws_fp_prev;
  logic [                 `ANM_FUSED_W-1:0] ws_fp_cur;
  logic [                 `ANM_FUSED_W-1:0] ws_fp_next;
  logic                                     ws_fp_valid;
  logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_prev;
  logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_cur;
  logic [              `ANM_LOOK_BUS_W-1:0] ws_lp_next;

  anm_winsum dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_frame_last(sc_frame_last),
      .sc_row       (sc_row),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_lead_blank(sc_lead_blank),
      .sc_col_valid (sc_col_valid),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .sc_prev_mask (sc_prev_mask),
      .sc_next_mask (sc_next_mask),
      .ws_valid     (ws_valid),
      .ws_row       (ws_row),
      .ws_col       (ws_col),
      .ws_row_last  (ws_row_last),
      .ws_frame_last(ws_frame_last),
      .ws_look      (ws_look),
      .ws_blank     (ws_blank),
      .ws_fp_prev   (ws_fp_prev),
      .ws_fp_cur    (ws_fp_cur),
      .ws_fp_next   (ws_fp_next),
      .ws_fp_blank  (ws_fp_blank),
      .ws_fp_valid  (ws_fp_valid),
      .ws_lp_prev   (ws_lp_prev),
      .ws_lp_cur    (ws_lp_cur),
      .ws_lp_next   (ws_lp_next)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Job
  int num_looks, range_size, doppler_size, tr, gr, td, gd;
  bit [31:0] censor;
  bit censored;
  bit [`ANM_EST_W-1:0] estimator;
  bit alias_neighbours;
  bit stagger;
  bit [31:0] power_map[LOOKS][MAX_D][MAX_R];
  bit blank_map[LOOKS][MAX_R];
  int blanked_cells;

  // Expected bundles in issue order
  typedef struct {
    longint unsigned due;
    int row;
    int col;
    bit [`ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] looks;
    bit row_last;
    bit frame_last;
    bit [LOOKS-1:0] blank;
    bit [LOOKS-1:0] fp_blank;
    bit fp_valid;
    bit [`ANM_FUSED_W-1:0] fp_prev;
    bit [`ANM_FUSED_W-1:0] fp_cur;
    bit [`ANM_FUSED_W-1:0] fp_next;
    bit [`ANM_LOOK_BUS_W-1:0] lp_prev;
    bit [`ANM_LOOK_BUS_W-1:0] lp_cur;
    bit [`ANM_LOOK_BUS_W-1:0] lp_next;
  } cell_t;

  cell_t expected[$];
  longint unsigned cycle;
  int passed;
  int failed;
  int cells_seen;

  initial begin
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle = cycle + 1;
      if (cycle > 64'd5_000_000) $fatal(1, "watchdog expired");
    end
  end

  function automatic int wrap(int row);
    return ((row % doppler_size) + doppler_size) % doppler_size;
  endfunction

  function automatic bit [31:0] random_word();
    int kind = $urandom_range(0, 9);
    case (kind)
      0, 1: return 32'($urandom_range(0, 15));
      2: return 32'hFFFF_FFFF;
      3, 4: return censor + 32'($urandom_range(0, 2)) - 32'd1;
      default: return $urandom();
    endcase
  endfunction

  // Direct window sums of one look
  function automatic bit [LOOK_W-1:0] window(int look, int row, int col);
    bit [LOOK_W-1:0] f = '0;
    longint unsigned u = 0, v = 0, uc = 0, vc = 0, a = 0, b = 0, ac = 0, bc = 0;
    int nu = 0, nv = 0, ncu = 0, ncv = 0, nca = 0, ncb = 0;
    bit [31:0] x;
    if (look >= num_looks) return '0;
    for (int j = col - gr - tr; j <= col - gr - 1; j++) begin
      if (j >= 0 && j < range_size && !blank_map[look][j]) begin
        x = power_map[look][row][j];
        u += 64'(x);
        nu++;
        if (censored && x <= censor) begin
          uc += 64'(x);
          ncu++;
        end
      end
    end
    for (int j = col + gr + 1; j <= col + gr + tr; j++) begin
      if (j >= 0 && j < range_size && !blank_map[look][j]) begin
        x = power_map[look][row][j];
        v += 64'(x);
        nv++;
        if (censored && x <= censor) begin
          vc += 64'(x);
          ncv++;
        end
      end
    end
    for (int k = 1; k <= td; k++) begin
      x = power_map[look][wrap(row-gd-k)][col];
      a += 64'(x);
      if (censored && x <= censor) begin
        ac += 64'(x);
        nca++;
      end
      x = power_map[look][wrap(row+gd+k)][col];
      b += 64'(x);
      if (censored && x <= censor) begin
        bc += 64'(x);
        ncb++;
      end
    end
    f[`ANM_WS_CUT] = power_map[look][row][col];
    f[`ANM_WS_U]   = u[36:0];
    f[`ANM_WS_V]   = v[36:0];
    f[`ANM_WS_A]   = a[34:0];
    f[`ANM_WS_B]   = b[34:0];
    f[`ANM_WS_NU]  = 6'(nu);
    f[`ANM_WS_NV]  = 6'(nv);
    f[`ANM_WS_UC]  = uc[36:0];
    f[`ANM_WS_VC]  = vc[36:0];
    f[`ANM_WS_AC]  = ac[34:0];
    f[`ANM_WS_BC]  = bc[34:0];
    f[`ANM_WS_NCU] = 6'(ncu);
    f[`ANM_WS_NCV] = 6'(ncv);
    f[`ANM_WS_NCA] = 4'(nca);
    f[`ANM_WS_NCB] = 4'(ncb);
    return f;
  endfunction

  function automatic bit [`ANM_FUSED_W-1:0] fused(int row, int col);
    bit [`ANM_FUSED_W-1:0] sum = '0;
    for (int l = 0; l < num_looks; l++) begin
      if (stagger && l != 0) continue;
      if (!blank_map[l][col]) sum += {2'b00, power_map[l][row][col]};
    end
    return sum;
  endfunction

  // Raw words of every look, blanked or not
  function automatic bit [`ANM_LOOK_BUS_W-1:0] look_words(int row, int col);
    bit [`ANM_LOOK_BUS_W-1:0] words = '0;
    for (int l = 0; l < num_looks; l++) words[l*32+:32] = power_map[l][row][col];
    return words;
  endfunction

  function automatic bit [LOOKS-1:0] blanked(int col);
    bit [LOOKS-1:0] flags = '0;
    for (int l = 0; l < num_looks; l++) flags[l] = blank_map[l][col];
    return flags;
  endfunction

  function automatic cell_t expect_cell(int row, int col);
    cell_t e;
    e.row = row;
    e.col = col;
    for (int l = 0; l < LOOKS; l++) e.looks[l*LOOK_W+:LOOK_W] = window(l, row, col);
    e.row_last   = (col == range_size - 1);
    e.frame_last = e.row_last && (row == doppler_size - 1);
    e.fp_valid   = (col + 1 < range_size);
    e.blank      = blanked(col);
    if (e.fp_valid) begin
      e.fp_blank = blanked(col + 1);
      e.fp_prev  = fused(wrap(row - 1), col + 1);
      e.fp_cur   = fused(row, col + 1);
      e.fp_next  = fused(wrap(row + 1), col + 1);
      e.lp_prev  = look_words(wrap(row - 1), col + 1);
      e.lp_cur   = look_words(row, col + 1);
      e.lp_next  = look_words(wrap(row + 1), col + 1);
    end
    return e;
  endfunction

  task automatic check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // Output monitor
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) continue;
      if (expected.size() > 0 && expected[0].due < cycle) begin
        check(1'b0, $sformatf("no bundle for row %0d col %0d", expected[0].row, expected[0].col));
        void'(expected.pop_front());
      end
      if (ws_valid) begin
        cell_t e;
        cells_seen++;
        if (expected.size() == 0) begin
          check(1'b0, "bundle with no step");
        end else begin
          e = expected.pop_front();
          check(
              e.due == cycle, $sformatf(
              "row %0d col %0d latency off by %0d", e.row, e.col, longint'(cycle) - longint'(e.due)
              ));
          check(
              ws_row == 9'(e.row) && ws_col == 10'(e.col) && ws_row_last == e.row_last &&
                ws_frame_last == e.frame_last && ws_fp_valid == e.fp_valid,
              $sformatf(
              "row %0d col %0d: position %0d/%0d flags %b%b%b",
              e.row,
              e.col,
              ws_row,
              ws_col,
              ws_row_last,
              ws_frame_last,
              ws_fp_valid
              ));
          for (int l = 0; l < LOOKS; l++) begin
            check(ws_look[l*LOOK_W+:LOOK_W] == e.looks[l*LOOK_W+:LOOK_W], $sformatf(
                  "row %0d col %0d look %0d: got %h want %h",
                  e.row,
                  e.col,
                  l,
                  ws_look[l*LOOK_W+:LOOK_W],
                  e.looks[l*LOOK_W+:LOOK_W]
                  ));
          end
          check(ws_blank == e.blank, $sformatf(
                "row %0d col %0d: blank %b want %b", e.row, e.col, ws_blank, e.blank));
          if (e.fp_valid && stagger) begin
            check(ws_lp_prev == e.lp_prev && ws_lp_cur == e.lp_cur && ws_lp_next == e.lp_next,
                  $sformatf(
                  "row %0d col %0d: per-look %h %h %h want %h %h %h",
                  e.row,
                  e.col,
                  ws_lp_prev,
                  ws_lp_cur,
                  ws_lp_next,
                  e.lp_prev,
                  e.lp_cur,
                  e.lp_next
                  ));
          end
          if (e.fp_valid) begin
            check(ws_fp_blank == e.fp_blank, $sformatf(
                  "row %0d col %0d: fused blank %b want %b", e.row, e.col, ws_fp_blank, e.fp_blank
                  ));
            check(ws_fp_prev == e.fp_prev && ws_fp_cur == e.fp_cur && ws_fp_next == e.fp_next,
                  $sformatf(
                  "row %0d col %0d: fused %h %h %h want %h %h %h",
                  e.row,
                  e.col,
                  ws_fp_prev,
                  ws_fp_cur,
                  ws_fp_next,
                  e.fp_prev,
                  e.fp_cur,
                  e.fp_next
                  ));
          end
        end
      end
    end
  end

  // Scan stimulus as rowbuf lays it out
  task automatic drive_idle();
    sc_valid      = 1'b0;
    sc_first      = 1'($urandom());
    sc_last       = 1'($urandom());
    sc_frame_last = 1'($urandom());
    sc_lead_col   = 11'($urandom());
    sc_lead_data  = {4{$urandom()}};
    sc_lead_blank = 4'($urandom());
    sc_col_data   = {96{$urandom()}};
  endtask

  task automatic run_row(int row, int gap_percent);
    int w = (td + gd == 0) ? 1 : td + gd;
    int cut_slot = (row + w) % SLOTS;
    int slot_row[SLOTS];
    bit in_window[SLOTS];
    bit [SLOTS-1:0] arm_a = '0, arm_b = '0, prev = '0, next = '0;
    for (int s = 0; s < SLOTS; s++) in_window[s] = 1'b0;
    for (int k = 0; k <= 2 * w; k++) begin
      int s = (row + k) % SLOTS;
      slot_row[s]  = wrap(row - w + k);
      in_window[s] = (k != w);
      if (k >= w - gd - td && k <= w - gd - 1) arm_a[s] = 1'b1;
      if (k >= w + gd + 1 && k <= w + gd + td) arm_b[s] = 1'b1;
      if (k == w - 1) prev[s] = 1'b1;
      if (k == w + 1) next[s] = 1'b1;
    end
    if (alias_neighbours) begin
      prev = '0;
      next = '0;
      prev[cut_slot] = 1'b1;
      next[cut_slot] = 1'b1;
    end
    for (int q = 0; q <= range_size - 1 + gr + tr; q++) begin
      int col = q - gr - tr + 1;
      while ($urandom_range(
          0, 99
      ) < gap_percent) begin
        @(negedge clk);
        drive_idle();
      end
      @(negedge clk);
      sc_valid      = 1'b1;
      sc_first      = (q == 0);
      sc_last       = (q == range_size - 1 + gr + tr);
      sc_frame_last = sc_last && (row == doppler_size - 1);
      sc_row        = 9'(row);
      sc_lead_col   = 11'(q);
      sc_lead_valid = (q < range_size);
      sc_col_valid  = (col >= 0 && col < range_size);
      sc_arm_a_mask = arm_a;
      sc_arm_b_mask = arm_b;
      sc_prev_mask  = prev;
      sc_next_mask  = next;
      sc_lead_data  = {4{$urandom()}};
      sc_lead_blank = 4'($urandom());
      sc_col_data   = {96{$urandom()}};
      for (int l = 0; l < LOOKS; l++) begin
        if (q < range_size) begin
          sc_lead_data[l*32+:32] = (l < num_looks) ? power_map[l][row][q] : 32'd0;
          sc_lead_blank[l] = blank_map[l][q];
        end
        if (sc_col_valid) begin
          for (int s = 0; s < SLOTS; s++) begin
            if (in_window[s]) begin
              sc_col_data[s*128+l*32+:32] = (l < num_looks) ? power_map[l][slot_row[s]][col] : 32'd0;
            end
          end
        end
      end
      if (q >= gr + tr) begin
        cell_t e = expect_cell(row, q - gr - tr);
        e.due = cycle + 64'(LATENCY);
        expected.push_back(e);
      end
    end
    @(negedge clk);
    drive_idle();
  endtask

  // Blank flags per look and column: none, every cell, random, the first and
  // last column, or one whole look
  task automatic make_blanks(int blank_kind);
    int density = $urandom_range(10, 60);
    int whole = $urandom_range(0, num_looks - 1);
    blanked_cells = 0;
    for (int l = 0; l < LOOKS; l++) begin
      for (int r = 0; r < MAX_R; r++) begin
        bit flag;
        case (blank_kind)
          0: flag = 1'b0;
          1: flag = 1'b1;
          2: flag = ($urandom_range(0, 99) < density);
          3: flag = (r == 0 || r == range_size - 1) ? 1'($urandom()) : ($urandom_range(0, 9) == 0);
          default: flag = (l == whole);
        endcase
        if (l >= num_looks) flag = 1'($urandom());
        blank_map[l][r] = (r < range_size) ? flag : 1'b0;
        if (l >= num_looks) continue;
        if (blank_map[l][r]) blanked_cells++;
      end
    end
  endtask

  task automatic run_job(int job, int looks_in, int r_in, int d_in, int tr_in, int gr_in, int td_in,
                         int gd_in, int censor_kind, int gap_percent, int blank_kind = 0,
                         bit stagger_in = 1'b0);
    num_looks = looks_in;
    range_size = r_in;
    doppler_size = d_in;
    tr = tr_in;
    gr = gr_in;
    td = td_in;
    gd = gd_in;
    case (censor_kind)
      0: censor = 32'hFFFF_FFFF;
      1: censor = 32'd7;
      2: censor = 32'd0;
      default: censor = $urandom();
    endcase
    stagger = stagger_in;
    // Censored sums are formed for CC alone and read as zero otherwise
    case ($urandom_range(
        0, 5
    ))
      0: estimator = `ANM_EST_CA;
      1: estimator = `ANM_EST_GO;
      2: estimator = `ANM_EST_OS;
      default: estimator = `ANM_EST_CC;
    endcase
    censored = (estimator == `ANM_EST_CC);
    alias_neighbours = (doppler_size == 1) && ($urandom_range(0, 1) == 1);
    make_blanks(blank_kind);
    for (int l = 0; l < LOOKS; l++)
      for (int d = 0; d < MAX_D; d++)
        for (int r = 0; r < MAX_R; r++)
          power_map[l][d][r] = (l < num_looks) ? random_word() : 32'd0;
    $display(
        "job %0d: L=%0d R=%0d D=%0d Tr=%0d Gr=%0d Td=%0d Gd=%0d est=%0d censor=%h gaps=%0d%%%s blank %0d (%0d)%s",
        job, num_looks, range_size, doppler_size, tr, gr, td, gd, estimator, censor, gap_percent,
        alias_neighbours ? " aliased" : "", blank_kind, blanked_cells, stagger ? " stagger" : "");

    @(negedge clk);
    job_cfg = {`ANM_JOB_W{1'b1}};
    job_cfg[`ANM_JOB_LOOKS] = 3'(num_looks);
    job_cfg[`ANM_JOB_RANGE] = 10'(range_size);
    job_cfg[`ANM_JOB_DOPPLER] = 9'(doppler_size);
    job_cfg[`ANM_JOB_TR] = 6'(tr);
    job_cfg[`ANM_JOB_GR] = 3'(gr);
    job_cfg[`ANM_JOB_TD] = 4'(td);
    job_cfg[`ANM_JOB_GD] = 2'(gd);
    job_cfg[`ANM_JOB_EST] = estimator;
    job_cfg[`ANM_JOB_CENSOR] = censor;
    job_cfg[`ANM_JOB_ST_MODE] = stagger;
    job_clear = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);

    for (int row = 0; row < doppler_size; row++) begin
      run_row(row, gap_percent);
    end
    repeat (LATENCY + 2) @(negedge clk);
    check(expected.size() == 0, $sformatf("job %0d: %0d bundles missing", job, expected.size()));
    expected.delete();
  endtask

  initial begin
    int jobs;
    if (!$value$plusargs("jobs=%d", jobs)) jobs = 40;
    drive_idle();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Edges of the window settings
    run_job(0, 1, 3, 1, 1, 0, 0, 0, 0, 0);
    run_job(1, 2, 3, 2, 1, 0, 0, 0, 3, 30);
    run_job(2, 4, 80, 3, 32, 4, 0, 1, 3, 10);
    run_job(3, 4, 20, 17, 2, 1, 8, 0, 1, 20);
    run_job(4, 3, 13, 7, 3, 3, 3, 0, 3, 0);
    run_job(5, 2, 11, 15, 1, 4, 4, 3, 2, 50);
    run_job(6, 4, 9, 1, 4, 0, 0, 0, 3, 0);

    // Blanking: every cell, random, edge columns, one whole look
    run_job(7, 2, 12, 3, 2, 1, 1, 0, 3, 10, 1);
    run_job(8, 4, 40, 5, 8, 2, 2, 0, 3, 20, 2);
    run_job(9, 3, 15, 4, 3, 0, 1, 1, 1, 0, 3);
    run_job(10, 4, 3, 2, 1, 0, 0, 0, 3, 30, 3);
    run_job(11, 2, 20, 1, 4, 2, 0, 0, 3, 0, 4);
    run_job(12, 1, 9, 3, 2, 1, 1, 0, 3, 10, 2);

    // Stagger mode: look 0 alone in the fused powers
    run_job(13, 2, 12, 3, 2, 1, 1, 0, 3, 10, 2, 1'b1);
    run_job(14, 4, 30, 5, 4, 2, 2, 1, 3, 20, 3, 1'b1);
    run_job(15, 3, 9, 1, 2, 0, 0, 0, 3, 0, 4, 1'b1);

    // Random settings
    for (int job = 16; job < jobs; job++) begin
      automatic int l = $urandom_range(1, 4);
      automatic int t = $urandom_range(1, 6);
      automatic int g = $urandom_range(0, 4);
      automatic int dt = $urandom_range(0, 3);
      automatic int dg = $urandom_range(0, 3);
      automatic int r = 2 * (t + g) + 1 + $urandom_range(0, 12);
      automatic int d = 2 * (dt + dg) + 1 + $urandom_range(0, 4);
      if ($urandom_range(0, 5) == 0) begin
        dt = 0;
        dg = 0;
        d  = $urandom_range(1, 2);
      end
      run_job(job, l, r, d, t, g, dt, dg, $urandom_range(0, 3), $urandom_range(0, 3) * 15,
              $urandom_range(0, 4), (l >= 2) && ($urandom_range(0, 3) == 0));
    end

    check(cells_seen > 0, "no bundles seen");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "anm_winsum unit test failed");
    $finish;
  end


endmodule
/* verilator lint_on UNUSEDSIGNAL */
