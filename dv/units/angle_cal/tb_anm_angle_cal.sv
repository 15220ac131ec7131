// Unit testbench of anm_angle_cal against the model's grids

`include "anm_angle_defs.vh"

module tb_anm_angle_cal;

  localparam int CHANNELS = `ANG_CHANNELS;
  localparam int COEFS = `ANG_COEFS;
  localparam int BEATS = `ANG_SNAP_BEATS;
  localparam int LANES = `ANM_LANES;
  localparam int MAX_CELLS = `ANG_MAX_NA * `ANG_MAX_NE;
  localparam int MAX_LOOKS = 64;
  localparam int MAX_RECORDS = 32;
  localparam int GRID_W = `ANG_GRID_W;
  localparam int LOOK_BUDGET = 250;
  // idle must be high from this cycle of unwind on (the first is cycle 1)
  localparam int UNWIND_BOUND = 2;
  localparam int UNWIND_CYCLES = 40;
  localparam int END_WAIT = 20;
  localparam int SETTLE = 1;

  logic                        clk;
  logic                        rst_n = 1'b0;
  logic [      `ANG_JOB_W-1:0] job_cfg = '0;
  logic                        job_clear = 1'b0;
  logic                        unwind = 1'b0;
  logic                        cd_valid = 1'b0;
  logic                        cd_ready;
  logic [    `ANG_LMASK_W-1:0] cd_looks = '0;
  logic [        `ANG_D_W-1:0] cd_doppler = '0;
  logic [     `ANG_DOFF_W-1:0] cd_doff = '0;
  logic [     `ANG_FOLD_W-1:0] cd_fold = '0;
  logic                        snap_valid = 1'b0;
  logic                        snap_ready;
  logic [     `ANM_DATA_W-1:0] snap_data = '0;
  logic                        snap_last = 1'b0;
  logic                        cal_chan_en;
  logic [       `ANG_CH_W-1:0] cal_chan_index;
  logic [     `ANG_CHAN_W-1:0] cal_chan_entry;
  logic                        cal_coef_en;
  logic [ `ANG_COEF_IDX_W-1:0] cal_coef_index;
  logic [   2*`ANG_COEF_W-1:0] cal_coef;
  logic                        look_valid;
  logic                        look_ready = 1'b0;
  logic                        look_buf;
  logic                        look_last;
  logic                        buf_free = 1'b0;
  logic                        buf_free_id = 1'b0;
  logic                        gr_en = 1'b0;
  logic                        gr_buf = 1'b0;
  logic [       `ANG_EL_W-1:0] gr_row = '0;
  logic [     `ANG_PAIR_W-1:0] gr_pair = '0;
  logic [`ANG_GRID_CPLX_W-1:0] gr_data0;
  logic [`ANG_GRID_CPLX_W-1:0] gr_data1;
  logic                        idle;

  anm_angle_cal dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_cfg       (job_cfg),
      .job_clear     (job_clear),
      .unwind        (unwind),
      .cd_valid      (cd_valid),
      .cd_ready      (cd_ready),
      .cd_looks      (cd_looks),
      .cd_doppler    (cd_doppler),
      .cd_doff       (cd_doff),
      .cd_fold       (cd_fold),
      .snap_valid    (snap_valid),
      .snap_ready    (snap_ready),
      .snap_data     (snap_data),
      .snap_last     (snap_last),
      .cal_chan_en   (cal_chan_en),
      .cal_chan_index(cal_chan_index),
      .cal_chan_entry(cal_chan_entry),
      .cal_coef_en   (cal_coef_en),
      .cal_coef_index(cal_coef_index),
      .cal_coef      (cal_coef),
      .look_valid    (look_valid),
      .look_ready    (look_ready),
      .look_buf      (look_buf),
      .look_last     (look_last),
      .buf_free      (buf_free),
      .buf_free_id   (buf_free_id),
      .gr_en         (gr_en),
      .gr_buf        (gr_buf),
      .gr_row        (gr_row),
      .gr_pair       (gr_pair),
      .gr_data0      (gr_data0),
      .gr_data1      (gr_data1),
      .idle          (idle)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  int unsigned cycle = 0;
  int failed = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > 3_000_000) $fatal(1, "tb_anm_angle_cal: watchdog expired");
  end

  function automatic void fail(string message);
    failed++;
    if (failed <= 20) $display("FAIL: cycle %0d %s", cycle, message);
  endfunction

  // Job
  int job_number = 0;
  int comp, na_log2, ne_log2, slots, dsize, rho1, rho2, rho3;
  logic [31:0] scale;
  int snap_stall, take_wait, free_wait, read_gap, unwind_beat, unwind_wait, unwind_free, measure;
  int na, ne;
  logic [31:0] chan_words[CHANNELS];
  logic [31:0] coef_words[COEFS];
  int num_records;
  int rec_looks[MAX_RECORDS];
  int rec_doppler[MAX_RECORDS];
  int rec_doff[MAX_RECORDS];
  int rec_fold[MAX_RECORDS];
  int num_looks;
  bit look_last_want[MAX_LOOKS];
  logic [31:0] samples[MAX_LOOKS][CHANNELS];
  int grid_re[MAX_LOOKS][MAX_CELLS];
  int grid_im[MAX_LOOKS][MAX_CELLS];

  // Vector file
  int fd;

  function automatic bit read_word(output string word);
    return $fscanf(fd, "%s", word) == 1;
  endfunction

  function automatic int read_int();
    int value;
    if ($fscanf(fd, "%d", value) != 1) begin
      fail("vector file: number expected");
      return 0;
    end
    return value;
  endfunction

  function automatic logic [31:0] read_hex();
    logic [31:0] value;
    if ($fscanf(fd, "%h", value) != 1) begin
      fail("vector file: hex word expected");
      return '0;
    end
    return value;
  endfunction

  // 1 when a job was read, 0 at the end of the file
  function automatic int read_job();
    string word;
    int record = -1;
    int look_n = -1;
    if (!read_word(word) || word == "done") return 0;
    if (word != "job") begin
      fail($sformatf("vector file: job expected, got %s", word));
      return 0;
    end
    comp = read_int();
    na_log2 = read_int();
    ne_log2 = read_int();
    slots = read_int();
    dsize = read_int();
    scale = read_hex();
    rho1 = read_int();
    rho2 = read_int();
    rho3 = read_int();
    snap_stall = read_int();
    take_wait = read_int();
    free_wait = read_int();
    read_gap = read_int();
    unwind_beat = read_int();
    unwind_wait = read_int();
    unwind_free = read_int();
    measure = read_int();
    na = 1 << na_log2;
    ne = 1 << ne_log2;
    num_records = 0;
    num_looks = 0;
    forever begin
      if (!read_word(word)) begin
        fail("vector file: end of job missing");
        return 0;
      end
      if (word == "end") break;
      case (word)
        "chan": for (int c = 0; c < CHANNELS; c++) chan_words[c] = read_hex();
        "coef": for (int c = 0; c < COEFS; c++) coef_words[c] = read_hex();
        "desc": begin
          record = num_records++;
          rec_looks[record] = read_int();
          rec_doppler[record] = read_int();
          rec_doff[record] = read_int();
          rec_fold[record] = read_int();
        end
        "look": begin
          look_n = num_looks++;
          void'(read_int());
          look_last_want[look_n] = read_int() != 0;
        end
        "s": for (int c = 0; c < CHANNELS; c++) samples[look_n][c] = read_hex();
        "g": begin
          for (int i = 0; i < na * ne; i++) begin
            grid_re[look_n][i] = read_int();
            grid_im[look_n][i] = read_int();
          end
        end
        default: begin
          fail($sformatf("vector file: unknown line %s", word));
          return 0;
        end
      endcase
    end
    return 1;
  endfunction

  // Table ports: channel entries one cycle, coefficients two cycles after the read
  logic [`ANG_CHAN_W-1:0] chan_entry_reg;
  logic [31:0] coef_stage_reg;
  logic [31:0] coef_reg;

  function automatic logic [`ANG_CHAN_W-1:0] entry_of(logic [31:0] word);
    logic [`ANG_CHAN_W-1:0] entry;
    entry = '0;
    entry[`ANG_CHAN_APOS] = word[6:0];
    entry[`ANG_CHAN_EPOS] = word[10:8];
    entry[`ANG_CHAN_SLOT] = word[19:16];
    entry[`ANG_CHAN_EN] = word[31];
    return entry;
  endfunction

  always @(posedge clk) begin
    if (cal_chan_en) begin
      if (cal_chan_index >= CHANNELS) fail($sformatf("channel index %0d", cal_chan_index));
      chan_entry_reg <= entry_of(chan_words[cal_chan_index]);
    end else begin
      chan_entry_reg <= `ANG_CHAN_W'($urandom);
    end
    if (cal_coef_en) begin
      if (cal_coef_index >= COEFS) fail($sformatf("coefficient index %0d", cal_coef_index));
      coef_stage_reg <= coef_words[cal_coef_index];
    end else begin
      coef_stage_reg <= $urandom;
    end
    coef_reg <= coef_stage_reg;
  end

  assign cal_chan_entry = chan_entry_reg;
  assign cal_coef = coef_reg;

  // Job progress
  bit job_over;
  bit unwinding;
  int beats_sent;
  int looks_taken;
  int looks_freed;
  int values_checked;
  int look_valid_cycle[MAX_LOOKS];
  int first_beat_cycle[MAX_LOOKS];
  int last_beat_cycle [MAX_LOOKS];

  typedef struct {
    bit buffer;
    int look;
  } held_t;
  held_t held[$];

  // The tasks below drive and sample between clock edges: inputs change on
  // the falling edge, and a transfer is judged SETTLE after it, so that it
  // takes place at the next rising edge whatever order the processes of
  // that edge run in.

  // Descriptors
  task automatic drive_cd();
    bit fired;
    for (int r = 0; r < num_records && !job_over; r++) begin
      repeat ($urandom_range(0, 3)) @(negedge clk);
      cd_valid   = 1'b1;
      cd_looks   = rec_looks[r][`ANG_LMASK_W-1:0];
      cd_doppler = rec_doppler[r][`ANG_D_W-1:0];
      cd_doff    = rec_doff[r][`ANG_DOFF_W-1:0];
      cd_fold    = rec_fold[r][`ANG_FOLD_W-1:0];
      do begin
        #SETTLE;
        fired = cd_ready;
        @(negedge clk);
      end while (!fired && !job_over);
      cd_valid = 1'b0;
    end
  endtask

  // Snapshot beats, channel c of beat b in lane c mod 8
  task automatic drive_snap();
    bit fired;
    for (int n = 0; n < num_looks && !job_over; n++) begin
      for (int b = 0; b < BEATS && !job_over; b++) begin
        if ($urandom_range(0, 99) < snap_stall) begin
          snap_valid = 1'b0;
          repeat ($urandom_range(1, 8)) @(negedge clk);
        end
        snap_valid = 1'b1;
        snap_last  = (b == BEATS - 1);
        for (int lane = 0; lane < LANES; lane++) begin
          snap_data[32*lane+:32] = samples[n][LANES*b+lane];
        end
        do begin
          #SETTLE;
          fired = snap_ready;
          if (fired && b == 0) first_beat_cycle[n] = cycle;
          if (fired && b == BEATS - 1) last_beat_cycle[n] = cycle;
          @(negedge clk);
        end while (!fired && !job_over);
        beats_sent++;
      end
    end
    snap_valid = 1'b0;
  endtask

  // Transform side: takes looks
  task automatic take_looks();
    while (!job_over) begin
      look_ready = ($urandom_range(0, take_wait) == 0);
      #SETTLE;
      if (look_valid && unwind) fail("look offered during unwind");
      if (look_valid && looks_taken < num_looks && look_valid_cycle[looks_taken] < 0) begin
        look_valid_cycle[looks_taken] = cycle;
      end
      if (look_valid && look_ready && !unwind) begin
        if (looks_taken >= num_looks) begin
          fail("look offered beyond the job's looks");
        end else begin
          if (look_last != look_last_want[looks_taken]) begin
            fail($sformatf("look %0d look_last %0d", looks_taken, look_last));
          end
          foreach (held[i]) begin
            if (held[i].buffer == look_buf) fail($sformatf("buffer %0d offered twice", look_buf));
          end
          held.push_back('{buffer: look_buf, look: looks_taken});
          looks_taken++;
        end
      end
      @(negedge clk);
    end
    look_ready = 1'b0;
  endtask

  // Transform side: reads each taken grid in a random order, then frees it
  int gr_look = 0;
  int order[MAX_CELLS/2];

  task automatic read_looks();
    int pairs;
    while (!job_over) begin
      if (held.size() == 0 || unwinding) begin
        @(negedge clk);
        continue;
      end
      pairs = ne * na / 2;
      for (int i = 0; i < pairs; i++) order[i] = i;
      for (int i = pairs - 1; i > 0; i--) begin
        int j = $urandom_range(0, i);
        int t = order[i];
        order[i] = order[j];
        order[j] = t;
      end
      for (int i = 0; i < pairs + 4 && !unwinding; i++) begin
        int index = (i < pairs) ? order[i] : order[$urandom_range(0, pairs-1)];
        if ($urandom_range(0, 99) < read_gap) begin
          gr_en = 1'b0;
          repeat ($urandom_range(1, 3)) @(negedge clk);
        end
        gr_en   = 1'b1;
        gr_buf  = held[0].buffer;
        gr_row  = `ANG_EL_W'(index / (na / 2));
        gr_pair = `ANG_PAIR_W'(index % (na / 2));
        gr_look = held[0].look;
        @(negedge clk);
      end
      gr_en = 1'b0;
      if (unwinding) continue;
      repeat (2 + $urandom_range(0, free_wait)) @(negedge clk);
      if (unwinding) continue;
      buf_free    = 1'b1;
      buf_free_id = held[0].buffer;
      @(negedge clk);
      buf_free = 1'b0;
      void'(held.pop_front());
      looks_freed++;
      if (looks_freed == num_looks) job_over = 1'b1;
    end
  endtask

  // Grid data two cycles after gr_en
  logic read_valid_1 = 1'b0;
  logic read_valid_2 = 1'b0;
  logic [`ANG_EL_W-1:0] read_row_1, read_row_2;
  logic [`ANG_PAIR_W-1:0] read_pair_1, read_pair_2;
  int read_look_1, read_look_2;

  function automatic logic [`ANG_GRID_CPLX_W-1:0] want_value(int look, int e, int a);
    logic [GRID_W-1:0] re = GRID_W'(grid_re[look][e*na+a]);
    logic [GRID_W-1:0] im = GRID_W'(grid_im[look][e*na+a]);
    return {im, re};
  endfunction

  always @(posedge clk) begin
    read_valid_1 <= gr_en && rst_n;
    read_row_1   <= gr_row;
    read_pair_1  <= gr_pair;
    read_look_1  <= gr_look;
    read_valid_2 <= read_valid_1;
    read_row_2   <= read_row_1;
    read_pair_2  <= read_pair_1;
    read_look_2  <= read_look_1;
    if (read_valid_2) begin
      logic [`ANG_GRID_CPLX_W-1:0] want0, want1;
      want0 = want_value(read_look_2, int'(read_row_2), int'(read_pair_2));
      want1 = want_value(read_look_2, int'(read_row_2), int'(read_pair_2) + na / 2);
      if (gr_data0 !== want0 || gr_data1 !== want1) begin
        fail($sformatf(
             "job %0d look %0d row %0d pair %0d got %h %h, want %h %h",
             job_number,
             read_look_2,
             read_row_2,
             read_pair_2,
             gr_data0,
             gr_data1,
             want0,
             want1
             ));
      end else begin
        values_checked += 2;
      end
    end
  end

  // Unwind after a given beat: everything must be accepted and dropped, and
  // the unit idle within the bound
  task automatic run_unwind();
    while (beats_sent < unwind_beat) @(negedge clk);
    repeat (unwind_wait) @(negedge clk);
    unwinding = 1'b1;
    unwind = 1'b1;
    for (int k = 1; k <= UNWIND_CYCLES; k++) begin
      // The transform may free its grids while unwinding, or leave them to job_clear
      if (unwind_free && k >= 3 && held.size() != 0) begin
        buf_free    = 1'b1;
        buf_free_id = held[0].buffer;
        void'(held.pop_front());
      end else begin
        buf_free = 1'b0;
      end
      #SETTLE;
      if (!cd_ready || !snap_ready) fail("input not accepted during unwind");
      if (k >= UNWIND_BOUND && !idle) fail($sformatf("not idle in cycle %0d of unwind", k));
      @(negedge clk);
    end
    buf_free = 1'b0;
    unwind   = 1'b0;
    job_over = 1'b1;
  endtask

  // While the transform holds a grid outside unwind the unit is not idle
  always @(posedge clk) begin
    if (rst_n && !unwind && held.size() != 0 && idle) fail("idle while a buffer is held");
  end

  int look_max = 0;
  int latency_max = 0;

  task automatic run_job();
    @(negedge clk);
    job_cfg = '0;
    job_cfg[`ANG_JOB_COMP] = comp[0];
    job_cfg[`ANG_JOB_NA_LOG2] = na_log2[2:0];
    job_cfg[`ANG_JOB_NE_LOG2] = ne_log2[2:0];
    job_cfg[`ANG_JOB_SLOTS] = slots[4:0];
    job_cfg[`ANG_JOB_DSIZE] = dsize[8:0];
    job_cfg[`ANG_JOB_SCALE] = scale;
    job_cfg[`ANG_JOB_RHO1] = rho1[17:0];
    job_cfg[`ANG_JOB_RHO2] = rho2[17:0];
    job_cfg[`ANG_JOB_RHO3] = rho3[17:0];
    job_clear = 1'b1;
    job_over = 1'b0;
    unwinding = 1'b0;
    beats_sent = 0;
    looks_taken = 0;
    looks_freed = 0;
    held.delete();
    for (int n = 0; n < MAX_LOOKS; n++) look_valid_cycle[n] = -1;
    @(negedge clk);
    job_clear = 1'b0;
    if (unwind_beat >= 0) begin
      fork
        drive_cd();
        drive_snap();
        take_looks();
        read_looks();
        run_unwind();
      join
    end else begin
      fork
        drive_cd();
        drive_snap();
        take_looks();
        read_looks();
      join
      repeat (END_WAIT) @(negedge clk);
      if (!idle) fail($sformatf("job %0d: not idle at its end", job_number));
    end
    cd_valid   = 1'b0;
    snap_valid = 1'b0;
    gr_en      = 1'b0;
    buf_free   = 1'b0;
    held.delete();

    if (measure) begin
      for (int n = 0; n < num_looks; n++) begin
        int latency = look_valid_cycle[n] - last_beat_cycle[n];
        if (latency > latency_max) latency_max = latency;
        if (n > 0) begin
          int interval = look_valid_cycle[n] - look_valid_cycle[n-1];
          if (interval > look_max) look_max = interval;
        end
      end
      $display("RATE cal_cycles_per_look %0d", look_max);
      $display("RATE cal_last_beat_to_look_valid %0d", latency_max);
      if (look_max > LOOK_BUDGET) fail($sformatf("a look took %0d cycles", look_max));
    end
    $display("job %0d: %0d looks, %0d taken, %0d freed, %s", job_number, num_looks, looks_taken,
             looks_freed, (unwind_beat >= 0) ? "unwound" : "ended");
  endtask

  initial begin
    string path;
    if (!$value$plusargs("vectors=%s", path)) begin
      $fatal(1, "tb_anm_angle_cal: no +vectors=FILE given");
    end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "tb_anm_angle_cal: cannot open %s", path);

    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);

    while (read_job()) begin
      run_job();
      job_number++;
    end
    $fclose(fd);

    if (job_number == 0 || values_checked == 0) fail("no job run");
    $display("%0d jobs, %0d grid values matched", job_number, values_checked);
    $display("%0d passed, %0d failed", values_checked, failed);
    if (failed != 0) $fatal(1, "tb_anm_angle_cal failed");
    $display("PASS");
    $finish;
  end

endmodule
