// Unit testbench of anm_angle_fft against the model's transforms

`include "anm_angle_defs.vh"

module tb_anm_angle_fft;

  localparam int GW = `ANG_GRID_W;
  localparam int FW = `ANG_FFT_W;
  localparam int GRID_WORDS = 1 << 21;
  localparam int EXPECT_WORDS = 1 << 20;
  localparam int MAX_JOBS = 256;
  localparam int STALL_LIMIT = 200000;
  localparam int UNWIND_BOUND = 3;

  // Ready and fill patterns, stop kinds, as the vector generator writes them
  localparam int FO_FULL = 0, FO_RANDOM_HIGH = 1, FO_RANDOM_LOW = 2, FO_LONG = 3;
  localparam int CAL_AT_ONCE = 0, CAL_RANDOM = 1, CAL_SLOW = 2;
  localparam int STOP_NONE = 0, STOP_UNWIND = 1, STOP_CLEAR = 2;

  logic                        clk = 1'b0;
  logic                        rst_n = 1'b0;
  logic [      `ANG_JOB_W-1:0] job_cfg = '0;
  logic                        job_clear = 1'b0;
  logic                        unwind = 1'b0;
  logic                        look_valid = 1'b0;
  logic                        look_ready;
  logic                        look_buf = 1'b0;
  logic                        look_last = 1'b0;
  logic                        buf_free;
  logic                        buf_free_id;
  logic                        gr_en;
  logic                        gr_buf;
  logic [       `ANG_EL_W-1:0] gr_row;
  logic [     `ANG_PAIR_W-1:0] gr_pair;
  logic [`ANG_GRID_CPLX_W-1:0] gr_data0 = '0;
  logic [`ANG_GRID_CPLX_W-1:0] gr_data1 = '0;
  logic                        fo_valid;
  logic                        fo_ready = 1'b0;
  logic [       `ANG_AZ_W-1:0] fo_az0;
  logic [       `ANG_EL_W-1:0] fo_el0;
  logic [      `ANG_FFT_W-1:0] fo_re0;
  logic [      `ANG_FFT_W-1:0] fo_im0;
  logic [       `ANG_AZ_W-1:0] fo_az1;
  logic [       `ANG_EL_W-1:0] fo_el1;
  logic [      `ANG_FFT_W-1:0] fo_re1;
  logic [      `ANG_FFT_W-1:0] fo_im1;
  logic                        fo_last;
  logic                        fo_look_last;
  logic                        fft_idle;

  anm_angle_fft dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_cfg     (job_cfg),
      .job_clear   (job_clear),
      .unwind      (unwind),
      .look_valid  (look_valid),
      .look_ready  (look_ready),
      .look_buf    (look_buf),
      .look_last   (look_last),
      .buf_free    (buf_free),
      .buf_free_id (buf_free_id),
      .gr_en       (gr_en),
      .gr_buf      (gr_buf),
      .gr_row      (gr_row),
      .gr_pair     (gr_pair),
      .gr_data0    (gr_data0),
      .gr_data1    (gr_data1),
      .fo_valid    (fo_valid),
      .fo_ready    (fo_ready),
      .fo_az0      (fo_az0),
      .fo_el0      (fo_el0),
      .fo_re0      (fo_re0),
      .fo_im0      (fo_im0),
      .fo_az1      (fo_az1),
      .fo_el1      (fo_el1),
      .fo_re1      (fo_re1),
      .fo_im1      (fo_im1),
      .fo_last     (fo_last),
      .fo_look_last(fo_look_last),
      .fft_idle    (fft_idle)
  );

  always #5 clk = ~clk;

  // Vectors
  logic [2*GW-1:0] grid_mem[GRID_WORDS];
  logic [4*FW-1:0] expect_mem[EXPECT_WORDS];

  int jobs;
  int job_na_log2[MAX_JOBS], job_ne_log2[MAX_JOBS], job_looks[MAX_JOBS], job_fo[MAX_JOBS];
  int job_cal[MAX_JOBS], job_per_record[MAX_JOBS], job_stop[MAX_JOBS], job_stop_cycle[MAX_JOBS];
  string job_tag[MAX_JOBS];
  int job_grid_base[MAX_JOBS], job_expect_base[MAX_JOBS];

  int errors = 0;
  longint cycle = 0;

  task automatic fail(string what);
    errors++;
    if (errors <= 30) $display("FAIL t=%0d: %s", cycle, what);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Running job, set by the sequencer between clock edges
  int job = -1;
  int na = 16, ne = 1, looks = 0, per_record = 1, fo_mode = FO_FULL, cal_mode = CAL_AT_ONCE;
  int grid_base = 0, expect_base = 0;
  bit running = 1'b0;

  function automatic bit is_record_end(int look);
    return (look % per_record == per_record - 1) || (look == looks - 1);
  endfunction

  // Cal side: two buffers, each holding a look once filled, offered in look
  // order, taken back on buf_free
  bit fft_owns[2];
  int buffer_look[2];
  longint buffer_ready[2];
  int next_assign = 0, next_offer = 0, looks_taken = 0;
  longint take_cycle[$];

  // Peak side
  int out_look = 0, out_index = 0, transfers = 0;
  bit fo_offered = 1'b0;
  int long_left = 0;
  bit long_ready = 1'b1;

  // Measurements of the full-rate jobs
  longint first_take = -1, first_out = -1, look_end_first = -1, look_end_last = -1;
  int latency_first = -1, latency_max = 0;

  function automatic int fill_delay();
    case (cal_mode)
      CAL_RANDOM: return $urandom_range(400, 0);
      CAL_SLOW:   return 250;
      default:    return 0;
    endcase
  endfunction

  function automatic logic [2*GW-1:0] grid_word(int look, int e, int a);
    return grid_mem[grid_base+look*na*ne+e*na+a];
  endfunction

  logic [2*GW-1:0] read_data0, read_data1;

  always @(posedge clk) begin
    logic [2*GW-1:0] data0, data1;

    // Grid reads, answered ANG_GRID_LAT cycles after gr_en
    data0 = {$urandom, $urandom};
    data1 = {$urandom, $urandom};
    if (rst_n && gr_en) begin
      if (!fft_owns[gr_buf]) fail($sformatf("grid read of buffer %0d, which cal owns", gr_buf));
      if (gr_row >= ne || gr_pair >= na / 2) begin
        fail($sformatf("grid read outside the grid: row %0d pair %0d", gr_row, gr_pair));
      end else if (running) begin
        data0 = grid_word(buffer_look[gr_buf], gr_row, gr_pair);
        data1 = grid_word(buffer_look[gr_buf], gr_row, gr_pair + na / 2);
      end
    end
    gr_data0   <= read_data0;
    gr_data1   <= read_data1;
    read_data0 <= data0;
    read_data1 <= data1;

    // Buffer returns
    if (rst_n && buf_free) begin
      if (!fft_owns[buf_free_id])
        fail($sformatf("buf_free of buffer %0d, which cal owns", buf_free_id));
      fft_owns[buf_free_id] = 1'b0;
      buffer_look[buf_free_id] = -1;
    end

    // Look offers
    if (rst_n && look_valid && look_ready) begin
      fft_owns[look_buf] = 1'b1;
      looks_taken++;
      take_cycle.push_back(cycle);
      if (first_take < 0) first_take = cycle;
      look_valid <= 1'b0;
    end
    if (running && !unwind) begin
      for (int b = 0; b < 2; b++) begin
        if (!fft_owns[b] && buffer_look[b] < 0 && next_assign < looks) begin
          buffer_look[b]  = next_assign;
          buffer_ready[b] = cycle + fill_delay();
          next_assign++;
        end
      end
      if (!look_valid || look_ready) begin
        for (int b = 0; b < 2; b++) begin
          if (!fft_owns[b] && buffer_look[b] == next_offer && buffer_look[b] >= 0 &&
              buffer_ready[b] <= cycle) begin
            look_valid <= 1'b1;
            look_buf   <= b[0];
            look_last  <= is_record_end(next_offer);
            next_offer++;
            break;
          end
        end
      end
    end

    // Output checks
    if (rst_n && fo_valid && fo_ready) begin
      if (unwind && !fo_offered) fail("fo transfer started in unwind");
      if (!running || out_look >= looks) begin
        fail("fo transfer with no look pending");
      end else if (!unwind) begin
        check_transfer();
      end
    end
    fo_offered <= fo_valid && !fo_ready;

    // Peak's ready, high throughout unwind
    if (long_left == 0) begin
      long_ready = !long_ready;
      long_left  = long_ready ? $urandom_range(500, 50) : $urandom_range(1500, 100);
    end
    long_left--;
    case (fo_mode)
      FO_RANDOM_HIGH: fo_ready <= unwind || ($urandom_range(99, 0) < 70);
      FO_RANDOM_LOW:  fo_ready <= unwind || ($urandom_range(99, 0) < 30);
      FO_LONG:        fo_ready <= unwind || long_ready;
      default:        fo_ready <= 1'b1;
    endcase
  end

  task automatic check_transfer();
    logic [4*FW-1:0] want;
    int look_size, a0, e0, a1, e1;
    look_size = na * ne / 2;
    want = expect_mem[expect_base+out_look*look_size+out_index];
    if (ne == 1) begin
      a0 = 2 * out_index;
      e0 = 0;
      a1 = a0 + 1;
      e1 = 0;
    end else begin
      a0 = out_index / (ne / 2);
      e0 = 2 * (out_index % (ne / 2));
      a1 = a0;
      e1 = e0 + 1;
    end
    if (fo_az0 != a0 || fo_el0 != e0 || fo_az1 != a1 || fo_el1 != e1) begin
      fail($sformatf(
           "look %0d transfer %0d: bins (%0d,%0d) (%0d,%0d), want (%0d,%0d) (%0d,%0d)",
           out_look,
           out_index,
           fo_az0,
           fo_el0,
           fo_az1,
           fo_el1,
           a0,
           e0,
           a1,
           e1
           ));
    end
    if ({fo_im1, fo_re1, fo_im0, fo_re0} != want) begin
      fail($sformatf(
           "look %0d bin (%0d,%0d): (%0d,%0d) (%0d,%0d): (%0d,%0d), want (%0d,%0d) (%0d,%0d)",
           out_look,
           a0,
           e0,
           $signed(
               fo_re0
           ),
           $signed(
               fo_im0
           ),
           a1,
           e1,
           $signed(
               fo_re1
           ),
           $signed(
               fo_im1
           ),
           $signed(
               want[FW-1:0]
           ),
           $signed(
               want[2*FW-1:FW]
           ),
           $signed(
               want[3*FW-1:2*FW]
           ),
           $signed(
               want[4*FW-1:3*FW]
           )
           ));
    end
    if (fo_last != (out_index == look_size - 1))
      fail($sformatf("fo_last wrong at transfer %0d", out_index));
    if (fo_look_last != is_record_end(out_look))
      fail($sformatf("fo_look_last wrong in look %0d", out_look));
    transfers++;
    if (out_look == 0 && out_index == 0) begin
      first_out = cycle;
      latency_first = int'(cycle - first_take);
    end
    if (out_index == look_size - 1) begin
      longint taken = take_cycle.pop_front();
      if (int'(cycle - taken) > latency_max) latency_max = int'(cycle - taken);
      if (out_look == 0) look_end_first = cycle;
      look_end_last = cycle;
      out_index = 0;
      out_look++;
    end else begin
      out_index++;
    end
  endtask

  // Sequencer, between clock edges
  task automatic start_job(int j);
    job = j;
    na = 1 << job_na_log2[j];
    ne = 1 << job_ne_log2[j];
    looks = job_looks[j];
    per_record = job_per_record[j];
    fo_mode = job_fo[j];
    cal_mode = job_cal[j];
    grid_base = job_grid_base[j];
    expect_base = job_expect_base[j];
    next_assign = 0;
    next_offer = 0;
    looks_taken = 0;
    out_look = 0;
    out_index = 0;
    first_take = -1;
    first_out = -1;
    look_end_first = -1;
    look_end_last = -1;
    latency_max = 0;
    take_cycle.delete();
    for (int b = 0; b < 2; b++) begin
      fft_owns[b] = 1'b0;
      buffer_look[b] = -1;
    end
    // Other job fields are random, the unit reads only the grid sizes
    for (int w = 0; w < `ANG_JOB_W; w += 32) job_cfg[w+:32] = $urandom;
    job_cfg[`ANG_JOB_NA_LOG2] = job_na_log2[j];
    job_cfg[`ANG_JOB_NE_LOG2] = job_ne_log2[j];
    look_valid = 1'b0;
    job_clear = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    running   = 1'b1;
  endtask

  task automatic run_job(int j);
    longint start, last_progress;
    int progress;
    start = cycle;
    last_progress = cycle;
    progress = 0;
    while (out_look < looks) begin
      @(negedge clk);
      if (transfers + looks_taken != progress) begin
        progress = transfers + looks_taken;
        last_progress = cycle;
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        fail($sformatf("job %0d (%s) stalled after %0d looks out", j, job_tag[j], out_look));
        return;
      end
      if (job_stop[j] == STOP_UNWIND && cycle - start == job_stop_cycle[j]) begin
        int wait_cycles = 0;
        unwind = 1'b1;
        while (!fft_idle || wait_cycles == 0) begin
          @(negedge clk);
          wait_cycles++;
          if (wait_cycles > 100) break;
        end
        if (wait_cycles > UNWIND_BOUND)
          fail($sformatf("idle %0d cycles after unwind", wait_cycles));
        if (fft_owns[0] || fft_owns[1]) fail("a buffer still owned after unwind");
        $display("job %0d (%s): unwound after %0d looks out, idle after %0d cycles", j, job_tag[j],
                 out_look, wait_cycles);
        unwind  = 1'b0;
        running = 1'b0;
        return;
      end
      if (job_stop[j] == STOP_CLEAR && cycle - start == job_stop_cycle[j]) begin
        $display("job %0d (%s): cleared after %0d looks out", j, job_tag[j], out_look);
        running = 1'b0;
        return;
      end
    end
    running = 1'b0;
    if (job_stop[j] != STOP_NONE) fail($sformatf("job %0d ended before its stop", j));
    // Wait for the unit to return the last buffer and empty
    for (int wait_cycles = 0; !fft_idle; wait_cycles++) begin
      @(negedge clk);
      if (wait_cycles > 100) begin
        fail($sformatf("job %0d (%s): not idle after its last transfer", j, job_tag[j]));
        break;
      end
    end
    if (fft_owns[0] || fft_owns[1]) fail($sformatf("job %0d: a buffer still owned at the end", j));
    if (job_fo[j] == FO_FULL && job_cal[j] == CAL_AT_ONCE && looks > 1) begin
      $display(
          "job %0d (%s) %0dx%0d: %0d looks, %0d cycles a look, first look in %0d cycles, longest look %0d cycles",
          j, job_tag[j], na, ne, looks, (look_end_last - look_end_first) / (looks - 1),
          latency_first, latency_max);
      if (na == 128 && ne == 8 && (look_end_last - look_end_first) / (looks - 1) > 600) begin
        fail("a 128 x 8 look takes more than 600 cycles at full rate");
      end
    end else begin
      $display("job %0d (%s) %0dx%0d: %0d looks in %0d cycles", j, job_tag[j], na, ne, looks,
               cycle - start);
    end
    // A look of the transform must stay within the job-end bound's T_look
    if (job_fo[j] == FO_FULL && latency_max > 2 * na * ne + 400) begin
      fail($sformatf("job %0d: a look took %0d cycles through the transform", j, latency_max));
    end
  endtask

  initial begin
    string folder;
    int fd, grid_words, expect_words;
    if (!$value$plusargs("vectors=%s", folder))
      $fatal(1, "tb_anm_angle_fft: no +vectors=FOLDER given");
    fd = $fopen({folder, "/jobs.txt"}, "r");
    if (fd == 0) $fatal(1, "tb_anm_angle_fft: cannot open %s/jobs.txt", folder);
    jobs = 0;
    grid_words = 0;
    expect_words = 0;
    while (jobs < MAX_JOBS && $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d %s\n",
        job_na_log2[jobs],
        job_ne_log2[jobs],
        job_looks[jobs],
        job_fo[jobs],
        job_cal[jobs],
        job_per_record[jobs],
        job_stop[jobs],
        job_stop_cycle[jobs],
        job_tag[jobs]
    ) == 9) begin
      job_grid_base[jobs]   = grid_words;
      job_expect_base[jobs] = expect_words;
      grid_words += job_looks[jobs] << (job_na_log2[jobs] + job_ne_log2[jobs]);
      expect_words += job_looks[jobs] << (job_na_log2[jobs] + job_ne_log2[jobs] - 1);
      jobs++;
    end
    $fclose(fd);
    if (jobs == 0 || grid_words > GRID_WORDS || expect_words > EXPECT_WORDS) begin
      $fatal(1, "tb_anm_angle_fft: %0d jobs, %0d grid words, %0d expected words", jobs, grid_words,
             expect_words);
    end
    $readmemh({folder, "/grid.hex"}, grid_mem, 0, grid_words - 1);
    $readmemh({folder, "/expect.hex"}, expect_mem, 0, expect_words - 1);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int j = 0; j < jobs; j++) begin
      start_job(j);
      run_job(j);
    end

    if (transfers == 0) fail("no transfer checked");
    $display("%0d jobs, %0d transfers checked", jobs, transfers);
    $display("%0d passed, %0d failed", transfers, errors);
    if (errors != 0) $fatal(1, "tb_anm_angle_fft: %0d errors", errors);
    $finish;
  end

endmodule
