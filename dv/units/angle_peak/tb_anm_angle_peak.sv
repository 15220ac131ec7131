// Unit testbench of anm_angle_peak against the model's records

`include "anm_angle_defs.vh"

module tb_anm_angle_peak;
  logic clk = 0;
  always #1 clk = ~clk;
  logic rst_n = 0;
  logic [`ANG_JOB_W-1:0] job_cfg = '0;
  logic job_clear = 0, unwind = 0;
  wire peak_idle;
  logic pd_valid = 0;
  wire pd_ready;
  logic [`ANG_COUNT_W-1:0] pd_index;
  logic [`ANG_LMASK_W-1:0] pd_looks;
  logic [31:0] pd_cword0, pd_cword1;
  logic fo_valid = 0;
  wire  fo_ready;
  logic [`ANG_AZ_W-1:0] fo_az0, fo_az1;
  logic [`ANG_EL_W-1:0] fo_el0, fo_el1;
  logic [`ANG_FFT_W-1:0] fo_re0, fo_im0, fo_re1, fo_im1;
  logic fo_last, fo_look_last;
  wire gw_req_valid;
  wire gw_req_ready;
  wire [`ANM_ADDR_W-1:0] gw_req_addr;
  wire [`ANM_BEATS_W-1:0] gw_req_beats;
  wire gw_data_valid;
  wire gw_data_ready;
  wire [`ANM_DATA_W-1:0] gw_data;

  anm_angle_peak dut (.*);

  int pass = 0, fail = 0;
  task automatic check(bit ok, string what);
    if (ok) pass++;
    else begin
      fail++;
      if (fail < 30) $display("FAIL %s (t=%0t)", what, $time);
    end
  endtask

  // Job under test, loaded from the vector file
  typedef struct {
    logic [`ANG_COUNT_W-1:0] index;
    logic [`ANG_LMASK_W-1:0] looks;
    logic [31:0] cw0, cw1;
  } pd_t;
  typedef struct {
    logic [`ANG_FFT_W-1:0] re0, im0, re1, im1;
    logic [`ANG_AZ_W-1:0] az0, az1;
    logic [`ANG_EL_W-1:0] el0, el1;
    logic last, look_last;
  } fo_t;
  pd_t pds[$];
  fo_t fos[$];
  logic [`ANM_DATA_W-1:0] expect_rec[$];
  logic [`ANG_COUNT_W-1:0] expect_index[$];
  int na_log2, ne_log2, thr, fo_gap, gw_stall, pd_gap, unwind_at, measure, nrec;
  logic [`ANM_ADDR_W-1:0] abase;

  // Drivers: offers come with random gaps and hold until taken
  bit drive = 0, unwinding = 0;
  int pd_ptr, fo_ptr, cycle = 0, fo_stalls, fo_taken;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!drive) begin
      pd_valid <= 0;
      fo_valid <= 0;
    end else begin
      if (!pd_valid || pd_ready) begin
        if (pd_ptr < pds.size() && $urandom_range(99, 0) >= pd_gap) begin
          pd_valid <= 1;
          {pd_index, pd_looks, pd_cword0, pd_cword1} <= {
            pds[pd_ptr].index, pds[pd_ptr].looks, pds[pd_ptr].cw0, pds[pd_ptr].cw1
          };
          pd_ptr <= pd_ptr + 1;
        end else begin
          pd_valid <= 0;
          {pd_index, pd_looks, pd_cword0, pd_cword1} <= 'x;
        end
      end
      if (fo_valid && !fo_ready) fo_stalls <= fo_stalls + 1;
      if (fo_valid && fo_ready) fo_taken <= fo_taken + 1;
      if (!fo_valid || fo_ready) begin
        if (fo_ptr < fos.size() && $urandom_range(99, 0) >= fo_gap) begin
          fo_t f;
          f = fos[fo_ptr];
          fo_valid <= 1;
          {fo_re0, fo_im0, fo_re1, fo_im1, fo_az0, fo_el0, fo_az1, fo_el1, fo_last, fo_look_last} <=
              {
            f.re0, f.im0, f.re1, f.im1, f.az0, f.el0, f.az1, f.el1, f.last, f.look_last
          };
          fo_ptr <= fo_ptr + 1;
        end else begin
          fo_valid <= 0;
          {fo_re0, fo_im0, fo_re1, fo_im1, fo_az0, fo_el0, fo_az1, fo_el1, fo_last, fo_look_last} <= 'x;
        end
      end
    end
  end

  // Write sink: random ready stalls, always ready while unwinding as the write master is
  int received, requests;
  int last_fo_cycle[$], written_cycle[$], first_fo_cycle;
  logic req_open = 0, data_open = 0;
  assign gw_req_ready  = unwinding || req_open;
  assign gw_data_ready = unwinding || data_open;
  always @(posedge clk) begin
    req_open  <= ($urandom_range(99, 0) >= gw_stall);
    data_open <= ($urandom_range(99, 0) >= gw_stall);
    if (drive && fo_valid && fo_ready && !unwinding) begin
      if (fo_taken == 0) first_fo_cycle = cycle;
      if (fo_last && fo_look_last) last_fo_cycle.push_back(cycle);
    end
    if (unwinding) check(fo_ready && pd_ready, "inputs taken while unwinding");
    if (gw_req_valid && gw_req_ready) begin
      requests++;
      check(requests == received + 1, "request waits for the previous beat");
      check(expect_index.size() > received, "request for a record of the job");
      if (expect_index.size() > received) begin
        check(gw_req_addr == abase + 40'(expect_index[received]) * 32, $sformatf(
              "record %0d address %h", expect_index[received], gw_req_addr));
      end
      check(gw_req_beats == 1, "one beat a record");
    end
    if (gw_data_valid && gw_data_ready) begin
      check(requests == received + 1, "beat after its request");
      if (expect_rec.size() > received) begin
        if (gw_data !== expect_rec[received]) begin
          check(0, $sformatf(
                "record %0d\n  got    %h\n  expect %h",
                expect_index[received],
                gw_data,
                expect_rec[received]
                ));
        end else pass++;
      end else check(0, "record beyond the job");
      written_cycle.push_back(cycle);
      received++;
    end
  end

  // Vector file
  int fd;
  function automatic void load_job();
    string kw;
    int n, code, looks_left;
    fo_t f;
    pd_t p;
    logic [31:0] w[8];
    pds.delete();
    fos.delete();
    expect_rec.delete();
    expect_index.delete();
    code = $fscanf(fd, " %s", kw);
    if (kw != "job") $fatal(1, "vector file: job expected, got %s", kw);
    code = $fscanf(
        fd,
        " %d %d %d %h %d %d %d %d %d %d",
        na_log2,
        ne_log2,
        thr,
        abase,
        fo_gap,
        gw_stall,
        pd_gap,
        unwind_at,
        measure,
        nrec
    );
    forever begin
      code = $fscanf(fd, " %s", kw);
      if (kw == "end") break;
      if (kw == "pd") begin
        code = $fscanf(fd, " %d %d %h %h", p.index, p.looks, p.cw0, p.cw1);
        pds.push_back(p);
      end else if (kw == "look") begin
        int last_look;
        code = $fscanf(fd, " %d %d", n, last_look);
        for (int t = 0; t < n; t++) begin
          int re0, im0, re1, im1, b0;
          code = $fscanf(fd, " %d %d %d %d", re0, im0, re1, im1);
          f.re0 = re0;
          f.im0 = im0;
          f.re1 = re1;
          f.im1 = im1;
          b0 = 2 * t;
          f.az0 = b0 >> ne_log2;
          f.el0 = b0 & ((1 << ne_log2) - 1);
          f.az1 = (b0 + 1) >> ne_log2;
          f.el1 = (b0 + 1) & ((1 << ne_log2) - 1);
          f.last = (t == n - 1);
          f.look_last = last_look;
          fos.push_back(f);
        end
      end else if (kw == "rec") begin
        code =
            $fscanf(fd, " %h %h %h %h %h %h %h %h", w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7]);
        expect_rec.push_back({w[7], w[6], w[5], w[4], w[3], w[2], w[1], w[0]});
        expect_index.push_back(w[0][28:16]);
      end else $fatal(1, "vector file: unknown item %s", kw);
    end
  endfunction

  // One job: clear, drive to the last record or to the unwind, then check idle
  int jobs_run = 0, records_checked = 0, unwinds = 0;
  task automatic run_job();
    int start, limit;
    job_cfg = '0;
    job_cfg[`ANG_JOB_NA_LOG2] = na_log2;
    job_cfg[`ANG_JOB_NE_LOG2] = ne_log2;
    job_cfg[`ANG_JOB_THR] = thr;
    job_cfg[`ANG_JOB_ABASE] = abase;
    job_cfg[`ANG_JOB_TAG] = $urandom;
    job_cfg[`ANG_JOB_SCALE] = $urandom;
    @(negedge clk);
    job_clear = 1;
    @(negedge clk);
    job_clear = 0;
    pd_ptr = 0;
    fo_ptr = 0;
    received = 0;
    requests = 0;
    fo_stalls = 0;
    fo_taken = 0;
    last_fo_cycle.delete();
    written_cycle.delete();
    drive = 1;
    start = cycle;
    limit = 40 * fos.size() + 2000 * nrec + 2000;
    if (unwind_at < 0) begin
      while (received < nrec && cycle - start < limit) @(negedge clk);
      check(received == nrec, $sformatf("job %0d wrote %0d of %0d records", jobs_run, received, nrec
            ));
      check(pd_ptr == pds.size() && fo_ptr == fos.size(), "every descriptor and transfer taken");
      repeat (2) @(negedge clk);
      check(peak_idle, "idle after the last record");
      drive = 0;
      records_checked += received;
    end else begin
      while (cycle - start < unwind_at && received < nrec) @(negedge clk);
      unwinding = 1;
      unwind = 1;
      unwinds++;
      // Idle by the third cycle of unwind, inputs taken and dropped
      for (int c = 1; c <= 12; c++) begin
        if (c >= 3) check(peak_idle, $sformatf("idle in unwind cycle %0d", c));
        if (c >= 2) check(!gw_req_valid, "no new request while unwinding");
        @(negedge clk);
      end
      drive = 0;
      @(negedge clk);
      unwind = 0;
      unwinding = 0;
      records_checked += received;
      repeat (3) @(negedge clk);
    end
    if (measure != 0) report_rate();
    jobs_run++;
  endtask

  // Rate at full transform speed: cycles per record from the first transfer
  // to the last write, the unit's cycles after each record's last transfer,
  // and transform stalls
  task automatic report_rate();
    real per_record, after;
    after = 0;
    for (int i = 0; i < last_fo_cycle.size(); i++) after += written_cycle[i] - last_fo_cycle[i];
    after = after / last_fo_cycle.size();
    per_record = real'(written_cycle[$] - first_fo_cycle + 1) / nrec;
    $display(
        "rate %0d x %0d, %0d records: %.1f cycles a record, %.1f cycles from the last transfer to the record beat, %0d transform stall cycles, %0d transfers",
        1 << na_log2, 1 << ne_log2, nrec, per_record, after, fo_stalls, fo_taken);
    $display("RATE peak_%0dx%0d_cycles_per_record %.1f", 1 << na_log2, 1 << ne_log2, per_record);
    if (measure == 1) check(per_record <= 2900.0, "four-look 128 x 8 record within 2,900 cycles");
  endtask

  initial begin
    string path, kw;
    int njobs, code;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors= file given");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, " %s %d", kw, njobs);
    repeat (4) @(posedge clk);
    rst_n <= 1;
    repeat (2) @(posedge clk);
    for (int j = 0; j < njobs; j++) begin
      load_job();
      run_job();
    end
    check(jobs_run == njobs && njobs > 30, "every job run");
    $display("%0d jobs, %0d records checked, %0d unwinds", jobs_run, records_checked, unwinds);
    $display("%0d passed, %0d failed", pass, fail);
    if (fail) $fatal(1, "tb_anm_angle_peak failed");
    $finish;
  end

  initial begin
    #20_000_000;
    $fatal(1, "tb_anm_angle_peak: watchdog expired");
  end
endmodule
