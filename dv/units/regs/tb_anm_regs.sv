// Unit testbench of the register file

`include "anm_defs.vh"

// Expected values are compared as 64-bit words and counts are passed as int,
// so fields are widened and narrowed on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_anm_regs;

  localparam CLK_HALF = 5;

  // Queue depth and count width as the register file derives them
  localparam int QUEUE_DEPTH = `ANM_QUEUE_DEPTH;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_W = QPTR_W + 1;
  localparam logic [31:0] STATUS_ONES = '1;
  localparam int STATUS_JOBQ_W = $bits(STATUS_ONES[`ANM_STATUS_JOBQ]);
  localparam int STATUS_RESQ_W = $bits(STATUS_ONES[`ANM_STATUS_RESQ]);

  // Version 5 of the block, the first with stagger mode
  localparam logic [31:0] ID_VALUE = 32'h414E_4D05;

  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #CLK_HALF clk = ~clk;
  end

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [`ANM_APB_ADDR_W-1:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = 4'h0;
  logic [2:0] pprot = 3'b000;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // Sequencer side, driven by the testbench
  wire irq;
  wire [`ANM_JOB_W-1:0] job_cfg;
  wire job_pending;
  wire [31:0] watchdog_budget;
  wire abort_req;
  logic job_start = 1'b0;
  logic job_end = 1'b0;
  logic [`ANM_RES_W-1:0] end_status = '0;
  logic [`ANM_CFGERR_W-1:0] cfg_err = '0;
  logic timeout = 1'b0;
  logic ctl_busy = 1'b0;
  logic ctl_unwinding = 1'b0;
  logic table_busy = 1'b0;
  logic tbl_rd_en = 1'b0;
  logic [`ANM_TADDR_W-1:0] tbl_rd_addr = '0;
  wire [`ANM_TENTRY_W-1:0] tbl_rd_data;
  logic [`ANM_RECCNT_W-1:0] record_count = '0;
  logic overflow = 1'b0;
  logic [`ANM_SATCNT_W-1:0] sat_count = '0;
  logic blank_tested = 1'b0;
  logic [11:0] blank_count = '0;
  logic table_overflow = 1'b0;
  logic rd_err_valid = 1'b0;
  logic [1:0] rd_err_resp = '0;
  logic [`ANM_ADDR_W-1:0] rd_err_addr = '0;
  logic [`ANM_ERR_SRC_W-1:0] rd_err_source = '0;
  logic wr_err_valid = 1'b0;
  logic [1:0] wr_err_resp = '0;
  logic [`ANM_ADDR_W-1:0] wr_err_addr = '0;
  logic [`ANM_ERR_SRC_W-1:0] wr_err_source = '0;
  logic [`ANM_OUTS_W-1:0] rd_outstanding = '0;
  logic [`ANM_OUTS_W-1:0] wr_outstanding = '0;

  anm_regs dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (psel),
      .s_apb_penable  (penable),
      .s_apb_pwrite   (pwrite),
      .s_apb_paddr    (paddr),
      .s_apb_pwdata   (pwdata),
      .s_apb_pstrb    (pstrb),
      .s_apb_pprot    (pprot),
      .s_apb_prdata   (prdata),
      .s_apb_pready   (pready),
      .s_apb_pslverr  (pslverr),
      .irq            (irq),
      .job_cfg        (job_cfg),
      .job_pending    (job_pending),
      .watchdog_budget(watchdog_budget),
      .abort_req      (abort_req),
      .job_start      (job_start),
      .job_end        (job_end),
      .end_status     (end_status),
      .cfg_err        (cfg_err),
      .timeout        (timeout),
      .ctl_busy       (ctl_busy),
      .ctl_unwinding  (ctl_unwinding),
      .table_busy     (table_busy),
      .tbl_rd_en      (tbl_rd_en),
      .tbl_rd_addr    (tbl_rd_addr),
      .tbl_rd_data    (tbl_rd_data),
      .record_count   (record_count),
      .overflow       (overflow),
      .sat_count      (sat_count),
      .blank_tested   (blank_tested),
      .blank_count    (blank_count),
      .table_overflow (table_overflow),
      .rd_err_valid   (rd_err_valid),
      .rd_err_resp    (rd_err_resp),
      .rd_err_addr    (rd_err_addr),
      .rd_err_source  (rd_err_source),
      .wr_err_valid   (wr_err_valid),
      .wr_err_resp    (wr_err_resp),
      .wr_err_addr    (wr_err_addr),
      .wr_err_source  (wr_err_source),
      .rd_outstanding (rd_outstanding),
      .wr_outstanding (wr_outstanding)
  );

  // Results
  int passed = 0;
  int failed = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endtask

  task automatic check_eq(input logic [63:0] got, input logic [63:0] expected, input string what);
    check(got === expected, $sformatf("%s: got %0h, expected %0h", what, got, expected));
  endtask

  // APB driver. Signals change at the falling edge, so the block samples
  // them settled at the rising edge. PREADY and PRDATA are looked at 1 ns
  // after the falling edge, once the block's outputs have settled.
  int apb_waits;

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic error);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? data : 32'h0;
    pstrb = write ? strb : 4'h0;
    @(negedge clk);
    penable   = 1'b1;
    apb_waits = 0;
    #1;
    while (pready !== 1'b1) begin
      @(negedge clk);
      #1;
      apb_waits++;
      if (apb_waits > 5000) begin
        check(1'b0, $sformatf("APB access to %h never completed", addr));
        break;
      end
    end
    rdata = prdata;
    error = pslverr;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // A write returns no read data
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic write_reg(input logic [15:0] addr, input logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, 4'hF, rdata, error);
    check(error === 1'b0, $sformatf("write %h answered PSLVERR", addr));
  endtask

  task automatic write_error(input logic [15:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, addr, data, strb, rdata, error);
    check(error === 1'b1, $sformatf("write %h strobe %h should answer PSLVERR", addr, strb));
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, data, error);
    check(error === 1'b0, $sformatf("read %h answered PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(data, expected, $sformatf("read %h", addr));
  endtask

  task automatic expect_field(input logic [15:0] addr, input logic [31:0] expected,
                              input logic [31:0] mask);
    logic [31:0] data;
    read_reg(addr, data);
    check_eq(data & mask, expected & mask, $sformatf("read %h under mask %h", addr, mask));
  endtask

  // Read data that comes with an error is not defined
  /* verilator lint_off UNUSEDSIGNAL */
  task automatic read_error(input logic [15:0] addr);
    logic [31:0] data;
    logic error;
    apb(1'b0, addr, 32'h0, 4'h0, data, error);
    check(error === 1'b1, $sformatf("read %h should answer PSLVERR", addr));
  endtask
  /* verilator lint_on UNUSEDSIGNAL */

  // Sequencer-side pulses, one cycle wide
  task automatic pulse_start();
    @(negedge clk);
    job_start = 1'b1;
    @(negedge clk);
    job_start = 1'b0;
  endtask

  // Blank test inputs presented at the next job end
  logic next_blank_tested = 1'b0;
  logic [11:0] next_blank_count = '0;
  logic next_table_overflow = 1'b0;

  task automatic pulse_end(input logic [`ANM_RES_W-1:0] status,
                           input logic [`ANM_CFGERR_W-1:0] cause,
                           input logic [`ANM_RECCNT_W-1:0] records, input logic ovf,
                           input logic [`ANM_SATCNT_W-1:0] sat);
    @(negedge clk);
    job_end = 1'b1;
    end_status = status;
    cfg_err = cause;
    record_count = records;
    overflow = ovf;
    sat_count = sat;
    blank_tested = next_blank_tested;
    blank_count = next_blank_count;
    table_overflow = next_table_overflow;
    @(negedge clk);
    job_end = 1'b0;
    end_status = '0;
    cfg_err = '0;
    record_count = '0;
    overflow = 1'b0;
    sat_count = '0;
    // The level inputs drop with the next job, and must not reach the entry
    blank_tested = 1'b0;
    blank_count = 12'hFFF;
    table_overflow = 1'b1;
  endtask

  task automatic settle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Register list and field masks, from the register map
  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
  } reg_t;

  reg_t staging[$];

  function automatic logic [31:0] mask_of(input int msb, input int lsb);
    logic [31:0] m = '0;
    for (int b = lsb; b <= msb; b++) m[b] = 1'b1;
    return m;
  endfunction

  task automatic build_staging_list();
    logic [31:0] m;
    staging.delete();
    m = '0;
    m[`ANM_JC_LOOKS] = '1;
    m[`ANM_JC_EST] = '1;
    m[`ANM_JC_FUSE_K] = '1;
    m[`ANM_JC_POOLED] = 1'b1;
    m[`ANM_JC_FILTER] = 1'b1;
    staging.push_back('{`ANM_REG_JOB_CTRL, m});
    m = '0;
    m[`ANM_JS_RANGE] = '1;
    m[`ANM_JS_DOPPLER] = '1;
    staging.push_back('{`ANM_REG_JOB_SIZE, m});
    m = '0;
    m[`ANM_JW_TR] = '1;
    m[`ANM_JW_GR] = '1;
    m[`ANM_JW_TD] = '1;
    m[`ANM_JW_GD] = '1;
    staging.push_back('{`ANM_REG_JOB_WINDOW, m});
    m = '0;
    m[`ANM_JI_SHIFT] = '1;
    staging.push_back('{`ANM_REG_JOB_INTEG, m});
    staging.push_back('{`ANM_REG_JOB_CENSOR, 32'hFFFF_FFFF});
    m = '0;
    m[`ANM_JO_K] = '1;
    staging.push_back('{`ANM_REG_JOB_OSRANK, m});
    staging.push_back('{`ANM_REG_JOB_WEIGHTS, 32'hFFFF_FFFF});
    m = '0;
    m[`ANM_JCAP_CAP] = '1;
    staging.push_back('{`ANM_REG_JOB_CAP, m});
    m = '0;
    m[`ANM_JT_ROW] = '1;
    m[`ANM_JT_PREGION] = '1;
    staging.push_back('{`ANM_REG_JOB_TROWS, m});
    m = '0;
    m[`ANM_JTAG_TAG] = '1;
    staging.push_back('{`ANM_REG_JOB_TAG, m});
    staging.push_back('{`ANM_REG_REC_BASE_LO, 32'hFFFF_FFFF});
    staging.push_back('{`ANM_REG_REC_BASE_HI, mask_of(`ANM_ADDR_W - 33, 0)});
    staging.push_back('{`ANM_REG_SNAP_BASE_LO, 32'hFFFF_FFFF});
    staging.push_back('{`ANM_REG_SNAP_BASE_HI, mask_of(`ANM_ADDR_W - 33, 0)});
    m = '0;
    m[`ANM_JCM_MODE] = '1;
    m[`ANM_JCM_SHIFT] = '1;
    staging.push_back('{`ANM_REG_JOB_CMAP, m});
    m = '0;
    m[`ANM_JTC_TC] = '1;
    staging.push_back('{`ANM_REG_JOB_CMAP_TC, m});
    // Interference registers, with the field widths of the register map
    staging.push_back('{16'h0158, mask_of(1, 0)});
    staging.push_back('{16'h015C, mask_of(23, 0)});
    staging.push_back('{16'h0160, 32'hFFFF_FFFF});
    staging.push_back('{16'h0164, 32'hFFFF_FFFF});
    staging.push_back('{16'h0168, mask_of(7, 0)});
    // Stagger registers
    m = '0;
    m[`ANM_JST_MODE] = 1'b1;
    m[`ANM_JST_FOLDS] = '1;
    m[`ANM_JST_TAU] = '1;
    staging.push_back('{16'h016C, m});
    staging.push_back('{16'h0170, mask_of(17, 0)});
    staging.push_back('{16'h0174, mask_of(17, 0)});
    staging.push_back('{16'h0178, mask_of(17, 0)});
    for (int k = 0; k < `ANM_REG_CHMASK_COUNT; k++) begin
      staging.push_back('{`ANM_REG_CHMASK0 + 16'(4 * k), 32'hFFFF_FFFF});
    end
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = `ANM_REG_LOOK0 + 16'(l * `ANM_REG_LOOK_STRIDE);
      staging.push_back('{base + `ANM_REG_LOOK_CUBE_LO, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_LOOK_CUBE_HI, mask_of(`ANM_ADDR_W - 33, 0)});
      staging.push_back('{base + `ANM_REG_LOOK_DSTRIDE, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_LOOK_RSTRIDE, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_LOOK_MAP_LO, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_LOOK_MAP_HI, mask_of(`ANM_ADDR_W - 33, 0)});
      staging.push_back('{base + 16'h0018, 32'hFFFF_FFFF});
    end
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = `ANM_REG_CMAP0 + 16'(l * `ANM_REG_CMAP_STRIDE);
      staging.push_back('{base + `ANM_REG_CMAP_IN_LO, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_CMAP_IN_HI, mask_of(`ANM_ADDR_W - 33, 0)});
      staging.push_back('{base + `ANM_REG_CMAP_OUT_LO, 32'hFFFF_FFFF});
      staging.push_back('{base + `ANM_REG_CMAP_OUT_HI, mask_of(`ANM_ADDR_W - 33, 0)});
    end
  endtask

  // Read-only registers and their reset values
  reg_t read_only[$];

  task automatic build_read_only_list();
    read_only.delete();
    read_only.push_back('{`ANM_REG_ID, ID_VALUE});
    read_only.push_back('{`ANM_REG_STATUS, 32'h0});
    read_only.push_back('{`ANM_REG_ERR_INFO, 32'h0});
    read_only.push_back('{`ANM_REG_ERR_ADDR_LO, 32'h0});
    read_only.push_back('{`ANM_REG_ERR_ADDR_HI, 32'h0});
    read_only.push_back('{`ANM_REG_OUTSTANDING, 32'h0});
    read_only.push_back('{`ANM_REG_RESULT_TAG, 32'h0});
    read_only.push_back('{`ANM_REG_RESULT_STATUS, 32'h0});
    read_only.push_back('{`ANM_REG_RESULT_RECORDS, 32'h0});
    read_only.push_back('{`ANM_REG_RESULT_SAT, 32'h0});
    read_only.push_back('{`ANM_REG_CFG_ERR, 32'h0});
  endtask

  // Expected job word, assembled from staged register values with the job field map
  logic [31:0] staged[logic [15:0]];

  function automatic logic [`ANM_JOB_W-1:0] expected_job();
    logic [`ANM_JOB_W-1:0] job = '0;
    logic [31:0] v;
    logic [191:0] mask = '0;
    v = staged[`ANM_REG_JOB_CTRL];
    job[`ANM_JOB_LOOKS] = v[`ANM_JC_LOOKS];
    job[`ANM_JOB_EST] = v[`ANM_JC_EST];
    job[`ANM_JOB_FUSE_K] = v[`ANM_JC_FUSE_K];
    job[`ANM_JOB_POOLED] = v[`ANM_JC_POOLED];
    job[`ANM_JOB_FILTER] = v[`ANM_JC_FILTER];
    v = staged[`ANM_REG_JOB_SIZE];
    job[`ANM_JOB_RANGE] = v[`ANM_JS_RANGE];
    job[`ANM_JOB_DOPPLER] = v[`ANM_JS_DOPPLER];
    v = staged[`ANM_REG_JOB_WINDOW];
    job[`ANM_JOB_TR] = v[`ANM_JW_TR];
    job[`ANM_JOB_GR] = v[`ANM_JW_GR];
    job[`ANM_JOB_TD] = v[`ANM_JW_TD];
    job[`ANM_JOB_GD] = v[`ANM_JW_GD];
    v = staged[`ANM_REG_JOB_INTEG];
    job[`ANM_JOB_SHIFT] = v[`ANM_JI_SHIFT];
    job[`ANM_JOB_CENSOR] = staged[`ANM_REG_JOB_CENSOR];
    v = staged[`ANM_REG_JOB_OSRANK];
    job[`ANM_JOB_OSK] = v[`ANM_JO_K];
    v = staged[`ANM_REG_JOB_WEIGHTS];
    job[`ANM_JOB_WA] = v[`ANM_JWT_A];
    job[`ANM_JOB_WB] = v[`ANM_JWT_B];
    v = staged[`ANM_REG_JOB_CAP];
    job[`ANM_JOB_CAP] = v[`ANM_JCAP_CAP];
    v = staged[`ANM_REG_JOB_TROWS];
    job[`ANM_JOB_TROW] = v[`ANM_JT_ROW];
    job[`ANM_JOB_PREGION] = v[`ANM_JT_PREGION];
    v = staged[`ANM_REG_JOB_TAG];
    job[`ANM_JOB_TAG] = v[`ANM_JTAG_TAG];
    job[`ANM_JOB_REC_BASE] = {
      staged[`ANM_REG_REC_BASE_HI][`ANM_ADDR_W-33:0], staged[`ANM_REG_REC_BASE_LO]
    };
    job[`ANM_JOB_SNAP_BASE] = {
      staged[`ANM_REG_SNAP_BASE_HI][`ANM_ADDR_W-33:0], staged[`ANM_REG_SNAP_BASE_LO]
    };
    v = staged[`ANM_REG_JOB_CMAP];
    job[`ANM_JOB_CM_MODE] = v[`ANM_JCM_MODE];
    job[`ANM_JOB_CM_SHIFT] = v[`ANM_JCM_SHIFT];
    v = staged[`ANM_REG_JOB_CMAP_TC];
    job[`ANM_JOB_CM_TC] = v[`ANM_JTC_TC];
    job[`ANM_JOB_IF_MODE] = staged[16'h0158][1:0];
    job[`ANM_JOB_IF_TI] = staged[16'h015C][23:0];
    job[`ANM_JOB_IF_PC] = staged[16'h0160];
    job[`ANM_JOB_IF_MASK] = {staged[16'h0168][7:0], staged[16'h0164]};
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      job[`ANM_JOB_IF_NF(l)+:32] = staged[16'h0198+16'(32*l)];
    end
    v = staged[16'h016C];
    job[`ANM_JOB_ST_MODE] = v[0];
    job[`ANM_JOB_ST_FOLDS] = v[10:8];
    job[`ANM_JOB_ST_TAU] = v[23:16];
    for (int l = 1; l < `ANM_MAX_LOOKS; l++) begin
      job[`ANM_JOB_ST_RHO(l)+:18] = staged[16'h0170+16'(4*(l-1))][17:0];
    end
    for (int k = 0; k < `ANM_REG_CHMASK_COUNT; k++) begin
      mask[32*k+:32] = staged[`ANM_REG_CHMASK0+16'(4*k)];
    end
    job[`ANM_JOB_CHMASK] = mask;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = `ANM_REG_LOOK0 + 16'(l * `ANM_REG_LOOK_STRIDE);
      job[
      `ANM_JOB_CUBE_BASE_LSB(l)
      +:`ANM_ADDR_W] = {
        staged[base+`ANM_REG_LOOK_CUBE_HI][`ANM_ADDR_W-33:0], staged[base+`ANM_REG_LOOK_CUBE_LO]
      };
      job[`ANM_JOB_DSTRIDE_LSB(l)+:`ANM_STRIDE_W] = staged[base+`ANM_REG_LOOK_DSTRIDE];
      job[`ANM_JOB_RSTRIDE_LSB(l)+:`ANM_STRIDE_W] = staged[base+`ANM_REG_LOOK_RSTRIDE];
      job[
      `ANM_JOB_MAP_BASE_LSB(l)
      +:`ANM_ADDR_W] = {
        staged[base+`ANM_REG_LOOK_MAP_HI][`ANM_ADDR_W-33:0], staged[base+`ANM_REG_LOOK_MAP_LO]
      };
    end
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = `ANM_REG_CMAP0 + 16'(l * `ANM_REG_CMAP_STRIDE);
      job[
      `ANM_JOB_CM_IN_LSB(l)
      +:`ANM_ADDR_W] = {
        staged[base+`ANM_REG_CMAP_IN_HI][`ANM_ADDR_W-33:0], staged[base+`ANM_REG_CMAP_IN_LO]
      };
      job[
      `ANM_JOB_CM_OUT_LSB(l)
      +:`ANM_ADDR_W] = {
        staged[base+`ANM_REG_CMAP_OUT_HI][`ANM_ADDR_W-33:0], staged[base+`ANM_REG_CMAP_OUT_LO]
      };
    end
    return job;
  endfunction

  // Write every staging register with random data and remember it
  task automatic stage_random_job(input logic [15:0] tag);
    foreach (staging[i]) begin
      logic [31:0] value = $urandom();
      if (staging[i].addr == `ANM_REG_JOB_TAG) value = {16'h0, tag};
      write_reg(staging[i].addr, value);
      staged[staging[i].addr] = value;
    end
  endtask

  task automatic stage_tag(input logic [15:0] tag);
    write_reg(`ANM_REG_JOB_TAG, {16'h0, tag});
    staged[`ANM_REG_JOB_TAG] = {16'h0, tag};
  endtask

  task automatic push_job();
    logic [31:0] ctrl = '0;
    ctrl[`ANM_CTRL_PUSH] = 1'b1;
    write_reg(`ANM_REG_CTRL, ctrl);
  endtask

  function automatic logic [31:0] ctrl_bits(input bit push, input bit abort, input bit resume,
                                            input bit pop);
    logic [31:0] ctrl = '0;
    ctrl[`ANM_CTRL_PUSH] = push;
    ctrl[`ANM_CTRL_ABORT] = abort;
    ctrl[`ANM_CTRL_RESUME] = resume;
    ctrl[`ANM_CTRL_POP] = pop;
    return ctrl;
  endfunction

  function automatic logic [31:0] status_word(input logic [QCOUNT_W-1:0] jobq,
                                              input logic [QCOUNT_W-1:0] resq, input bit halted);
    logic [31:0] s = '0;
    s[`ANM_STATUS_JOBQ]   = jobq;
    s[`ANM_STATUS_RESQ]   = resq;
    s[`ANM_STATUS_HALTED] = halted;
    return s;
  endfunction

  function automatic logic [31:0] result_status_word(input logic [`ANM_RES_W-1:0] code,
                                                     input bit ovf, input bit blank = 1'b0,
                                                     input logic [11:0] nblank = '0,
                                                     input bit tovf = 1'b0);
    logic [31:0] s = '0;
    s[`ANM_RESULT_CODE]  = code;
    s[`ANM_RESULT_OVF]   = ovf;
    s[`ANM_RESULT_VALID] = 1'b1;
    // BLANK in bit 9 and NBLANK in [27:16], as the register map gives them
    s[9] = blank;
    s[27:16] = nblank;
    s[10] = tovf;
    return s;
  endfunction

  // ERR_INFO layout of the register map: VALID in bit 0, RESP in [2:1] and
  // SOURCE in [6:4], written out here rather than taken from the shared fields
  function automatic logic [31:0] err_info_word(input logic [1:0] resp, input logic [2:0] source);
    logic [31:0] s = '0;
    s[0]   = 1'b1;
    s[2:1] = resp;
    s[6:4] = source;
    return s;
  endfunction

  function automatic logic [23:0] table_value(input int index);
    return 24'(index * 24'h9E37 + 24'h5A5A5) ^ 24'hC3C3C3;
  endfunction

  // Tests

  task automatic test_reset_values();
    logic [31:0] data;
    $display("reset values");
    check(job_pending === 1'b0, "job_pending after reset");
    check(irq === 1'b0, "irq after reset");
    check(abort_req === 1'b0, "abort_req after reset");
    check(job_cfg === '0, "job_cfg after reset");
    check(watchdog_budget === 32'h0, "watchdog_budget after reset");
    foreach (read_only[i]) expect_reg(read_only[i].addr, read_only[i].mask);
    foreach (staging[i]) expect_reg(staging[i].addr, 32'h0);
    expect_reg(`ANM_REG_CTRL, 32'h0);
    expect_reg(`ANM_REG_IRQ_EN, 32'h0);
    expect_reg(`ANM_REG_IRQ_STATUS, 32'h0);
    expect_reg(`ANM_REG_WATCHDOG, 32'h0);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h0);
    read_reg(`ANM_REG_ID, data);
    check_eq(data, ID_VALUE, "ID value");
  endtask

  task automatic test_read_write();
    logic [31:0] value;
    $display("read-write registers");
    foreach (staging[i]) begin
      value = $urandom();
      write_reg(staging[i].addr, value);
      staged[staging[i].addr] = value;
    end
    foreach (staging[i]) begin
      expect_reg(staging[i].addr, staged[staging[i].addr] & staging[i].mask);
    end
    write_reg(`ANM_REG_IRQ_EN, 32'hFFFF_FFFF);
    expect_reg(`ANM_REG_IRQ_EN, mask_of(`ANM_IRQ_W - 1, 0));
    write_reg(`ANM_REG_IRQ_EN, 32'h0);
    write_reg(`ANM_REG_WATCHDOG, 32'hDEAD_BEEF);
    expect_reg(`ANM_REG_WATCHDOG, 32'hDEAD_BEEF);
    check_eq(watchdog_budget, 32'hDEAD_BEEF, "watchdog_budget output");
    write_reg(`ANM_REG_WATCHDOG, 32'h0);
    write_reg(`ANM_REG_TABLE_ADDR, 32'hFFFF_F123);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h123);
    write_reg(`ANM_REG_CTRL, 32'h0);
    expect_reg(`ANM_REG_CTRL, 32'h0);
  endtask

  task automatic test_slave_errors();
    logic [15:0] unmapped [$];
    logic [31:0] original;
    $display("slave errors");

    // Read-only registers refuse writes and keep their value
    foreach (read_only[i]) begin
      write_error(read_only[i].addr, 32'hFFFF_FFFF, 4'hF);
      expect_reg(read_only[i].addr, read_only[i].mask);
    end

    // Addresses outside the map, in gaps and misaligned
    unmapped = '{
        16'h0044,
        16'h0048,
        16'h00FC,
        16'h017C,
        16'h019C,
        16'h01BC,
        16'h01DC,
        16'h01FC,
        16'h0166,
        16'h0240,
        16'h0244,
        16'h027C,
        16'h0280,
        16'h02FC,
        16'h0300,
        16'h0400,
        16'h1000,
        16'hFFFC,
        16'h0002,
        16'h0105,
        16'h0143,
        16'h0181,
        16'h013A,
        16'h0201,
        16'h0236
    };
    foreach (unmapped[i]) begin
      read_error(unmapped[i]);
      write_error(unmapped[i], 32'h1234_5678, 4'hF);
    end

    // Partial strobes change nothing
    read_reg(`ANM_REG_JOB_CENSOR, original);
    write_error(`ANM_REG_JOB_CENSOR, ~original, 4'h7);
    write_error(`ANM_REG_JOB_CENSOR, ~original, 4'h1);
    write_error(`ANM_REG_JOB_CENSOR, ~original, 4'h0);
    expect_reg(`ANM_REG_JOB_CENSOR, original);
    write_error(`ANM_REG_WATCHDOG, 32'h55, 4'hE);
    expect_reg(`ANM_REG_WATCHDOG, 32'h0);
    write_error(`ANM_REG_IRQ_EN, 32'h7, 4'h1);
    expect_reg(`ANM_REG_IRQ_EN, 32'h0);
    write_error(`ANM_REG_CTRL, ctrl_bits(1, 0, 0, 0), 4'h1);
    expect_field(`ANM_REG_STATUS, status_word(0, 0, 0), mask_of(10, 4));
    check(job_pending === 1'b0, "no push from a partial strobe");
    write_error(`ANM_REG_TABLE_ADDR, 32'h5, 4'h3);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h123);

    // POP on an empty result queue
    write_error(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1), 4'hF);
    expect_field(`ANM_REG_STATUS, status_word(0, 0, 0), mask_of(10, 4));
  endtask

  // Clutter map registers, with the field widths of the register map
  // written out: CMODE [2:0], CSHIFT [11:8], TC [23:0], HI halves [7:0]
  task automatic test_clutter_registers();
    logic [39:0] cin [`ANM_MAX_LOOKS];
    logic [39:0] cout[`ANM_MAX_LOOKS];
    $display("clutter map registers");
    write_reg(16'h0138, 32'hFFFF_FFFF);
    expect_reg(16'h0138, 32'h0000_0F07);
    write_reg(16'h013C, 32'hFFFF_FFFF);
    expect_reg(16'h013C, 32'h00FF_FFFF);
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = 16'h0200 + 16'(16 * l);
      for (int k = 0; k < 4; k++) begin
        write_reg(base + 16'(4 * k), 32'hFFFF_FFFF);
        expect_reg(base + 16'(4 * k), k[0] ? 32'h0000_00FF : 32'hFFFF_FFFF);
      end
    end

    // Distinct bases per look, checked in the registers and the job word
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      cin[l]  = {$urandom(), $urandom()};
      cout[l] = {$urandom(), $urandom()};
    end
    write_reg(16'h0138, 32'h0000_0604);
    write_reg(16'h013C, 32'h0012_3456);
    staged[`ANM_REG_JOB_CMAP] = 32'h0000_0604;
    staged[`ANM_REG_JOB_CMAP_TC] = 32'h0012_3456;
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = 16'h0200 + 16'(16 * l);
      write_reg(base + 16'h0, cin[l][31:0]);
      write_reg(base + 16'h4, {24'h0, cin[l][39:32]});
      write_reg(base + 16'h8, cout[l][31:0]);
      write_reg(base + 16'hC, {24'h0, cout[l][39:32]});
      staged[base+16'h0] = cin[l][31:0];
      staged[base+16'h4] = {24'h0, cin[l][39:32]};
      staged[base+16'h8] = cout[l][31:0];
      staged[base+16'hC] = {24'h0, cout[l][39:32]};
    end
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      logic [15:0] base = 16'h0200 + 16'(16 * l);
      expect_reg(base + 16'h0, cin[l][31:0]);
      expect_reg(base + 16'h4, {24'h0, cin[l][39:32]});
      expect_reg(base + 16'h8, cout[l][31:0]);
      expect_reg(base + 16'hC, {24'h0, cout[l][39:32]});
    end
    stage_tag(16'hC3A0);
    push_job();
    pulse_start();
    check(job_cfg === expected_job(), "job_cfg with clutter map fields");
    check_eq(job_cfg[`ANM_JOB_CM_MODE], 3'd4, "job CMODE");
    check_eq(job_cfg[`ANM_JOB_CM_SHIFT], 4'd6, "job CSHIFT");
    check_eq(job_cfg[`ANM_JOB_CM_TC], 24'h12_3456, "job TC");
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      check_eq(job_cfg[`ANM_JOB_CM_IN_LSB(l)+:40], cin[l], $sformatf("job cin of look %0d", l));
      check_eq(job_cfg[`ANM_JOB_CM_OUT_LSB(l)+:40], cout[l], $sformatf("job cout of look %0d", l));
    end

    // Staging may change under the running job
    write_reg(16'h0138, 32'h0);
    check_eq(job_cfg[`ANM_JOB_CM_MODE], 3'd4, "job CMODE kept while staging changes");
    staged[`ANM_REG_JOB_CMAP] = 32'h0;
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_job_queue();
    logic [`ANM_JOB_W-1:0] pushed[$];
    $display("job queue");

    // A full queue of jobs with every field random, in order
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      stage_random_job(16'hA000 + 16'(n));
      pushed.push_back(expected_job());
      push_job();
      expect_field(`ANM_REG_STATUS, status_word(n + 1, 0, 0), mask_of(10, 4));
      check(job_pending === 1'b1, "job_pending with queued jobs");
    end

    // Staging keeps its values after a push
    foreach (staging[i]) begin
      expect_reg(staging[i].addr, staged[staging[i].addr] & staging[i].mask);
    end

    // One more push is refused and changes nothing
    stage_tag(16'hBEEF);
    write_error(`ANM_REG_CTRL, ctrl_bits(1, 0, 0, 0), 4'hF);
    expect_field(`ANM_REG_STATUS, status_word(QUEUE_DEPTH, 0, 0), mask_of(10, 4));

    // Jobs leave in push order with every field in place
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      pulse_start();
      check(job_cfg === pushed[n], $sformatf("job_cfg of job %0d", n));
      check_eq(job_cfg[`ANM_JOB_TAG], 16'hA000 + 16'(n), $sformatf("tag of job %0d", n));
      expect_field(`ANM_REG_STATUS, status_word(QUEUE_DEPTH - 1 - n, n, 0), mask_of(10, 4));
      pulse_end(`ANM_RES_DONE, '0, 13'(n + 1), 1'b0, 20'(n));
      // the last result fills the queue, so job_pending stays low even after a push
    end
    check(job_pending === 1'b0, "job_pending with an empty job queue");

    // Drain the results
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      expect_reg(`ANM_REG_RESULT_TAG, 32'hA000 + n);
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
    end
    expect_reg(`ANM_REG_RESULT_STATUS, 32'h0);
    expect_field(`ANM_REG_STATUS, status_word(0, 0, 0), mask_of(10, 4));
  endtask

  task automatic test_result_queue();
    logic [`ANM_RES_W-1:0] codes[QUEUE_DEPTH];
    $display("result queue and job_pending");
    foreach (codes[n]) codes[n] = n[0] ? `ANM_RES_ABORTED : `ANM_RES_DONE;

    // A full queue of results with distinct fields; the tag comes from the job that ran
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      stage_tag(16'h7100 + 16'(n));
      push_job();
      pulse_start();
      pulse_end(codes[n], '0, 13'h1000 + 13'(n), n[0], 20'hF0000 + 20'(n));
    end
    expect_field(`ANM_REG_STATUS, status_word(0, QUEUE_DEPTH, 0), mask_of(10, 4));

    // A full result queue holds back the next job
    stage_tag(16'h7200);
    push_job();
    check(job_pending === 1'b0, "job_pending low with a full result queue");
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      expect_reg(`ANM_REG_RESULT_TAG, 32'h7100 + n);
      expect_reg(`ANM_REG_RESULT_STATUS, result_status_word(codes[n], n[0]));
      expect_reg(`ANM_REG_RESULT_RECORDS, 32'h1000 + n);
      expect_reg(`ANM_REG_RESULT_SAT, 32'hF0000 + n);
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
      check(job_pending === 1'b1, "job_pending once a result entry is free");
    end
    expect_reg(`ANM_REG_RESULT_TAG, 32'h0);
    expect_reg(`ANM_REG_RESULT_STATUS, 32'h0);
    expect_reg(`ANM_REG_RESULT_RECORDS, 32'h0);
    expect_reg(`ANM_REG_RESULT_SAT, 32'h0);
    write_error(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1), 4'hF);

    // Run the queued job to clear the queue
    pulse_start();
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
  endtask

  // Interference registers, their job fields, and the blank fields of results
  task automatic test_interference();
    logic [39:0] mask_base;
    logic [31:0] floor[`ANM_MAX_LOOKS];
    logic [31:0] other_floor;
    logic [`ANM_JOB_W-1:0] first_job;
    logic [`ANM_RES_W-1:0] codes[6];
    logic tested[6];
    logic [11:0] counts[6];
    $display("interference registers and result blank fields");
    write_reg(16'h0158, 32'hFFFF_FFFF);
    expect_reg(16'h0158, 32'h0000_0003);
    write_reg(16'h015C, 32'hFFFF_FFFF);
    expect_reg(16'h015C, 32'h00FF_FFFF);
    write_reg(16'h0168, 32'hFFFF_FFFF);
    expect_reg(16'h0168, 32'h0000_00FF);

    mask_base = {$urandom(), $urandom()};
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) floor[l] = $urandom();
    write_reg(16'h0158, 32'h0000_0002);
    write_reg(16'h015C, 32'hAB12_3456);
    write_reg(16'h0160, 32'hDEAD_BEEF);
    write_reg(16'h0164, mask_base[31:0]);
    write_reg(16'h0168, {24'h0, mask_base[39:32]});
    staged[16'h0158] = 32'h0000_0002;
    staged[16'h015C] = 32'h0012_3456;
    staged[16'h0160] = 32'hDEAD_BEEF;
    staged[16'h0164] = mask_base[31:0];
    staged[16'h0168] = {24'h0, mask_base[39:32]};
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      write_reg(16'h0198 + 16'(32 * l), floor[l]);
      staged[16'h0198+16'(32*l)] = floor[l];
    end
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) expect_reg(16'h0198 + 16'(32 * l), floor[l]);
    expect_reg(16'h015C, 32'h0012_3456);
    expect_reg(16'h0164, mask_base[31:0]);

    // Two jobs queued with different settings, each keeps its own
    stage_tag(16'h1F00);
    push_job();
    first_job = expected_job();
    other_floor = ~floor[0];
    write_reg(16'h0158, 32'h0000_0001);
    write_reg(16'h0198, other_floor);
    write_reg(16'h0168, 32'h0000_0000);
    stage_tag(16'h1F01);
    push_job();
    pulse_start();
    check(job_cfg === first_job, "job_cfg with interference fields");
    check_eq(job_cfg[`ANM_JOB_IF_MODE], 2'd2, "job IMODE");
    check_eq(job_cfg[`ANM_JOB_IF_TI], 24'h12_3456, "job TI");
    check_eq(job_cfg[`ANM_JOB_IF_PC], 32'hDEAD_BEEF, "job PC");
    check_eq(job_cfg[`ANM_JOB_IF_MASK], mask_base, "job mask base");
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
      check_eq(job_cfg[`ANM_JOB_IF_NF(l)+:32], floor[l], $sformatf("job floor of look %0d", l));
    end
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    staged[16'h0158] = 32'h0000_0001;
    staged[16'h0198] = other_floor;
    staged[16'h0168] = 32'h0;
    staged[`ANM_REG_JOB_TAG] = 32'h1F01;
    pulse_start();
    check(job_cfg === expected_job(), "second job with its own interference fields");
    check_eq(job_cfg[`ANM_JOB_IF_MODE], 2'd1, "second job IMODE");
    check_eq(job_cfg[`ANM_JOB_IF_NF(0)+:32], other_floor, "second job floor of look 0");
    check_eq(job_cfg[`ANM_JOB_IF_MASK], {8'h0, mask_base[31:0]}, "second job mask base");
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));

    // BLANK and NBLANK only for a tested job that did not fail its checks
    codes = '{`ANM_RES_DONE, `ANM_RES_CONFIG, `ANM_RES_ABORTED, `ANM_RES_DONE, `ANM_RES_TIMEOUT,
              `ANM_RES_BUS};
    tested = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1, 1'b0};
    counts = '{12'd2048, 12'd5, 12'd0, 12'd300, 12'd1, 12'd77};
    for (int n = 0; n < 6; n++) begin
      logic exp_blank;
      exp_blank = tested[n] && (codes[n] != `ANM_RES_CONFIG);
      stage_tag(16'h2000 + 16'(n));
      push_job();
      pulse_start();
      next_blank_tested = tested[n];
      next_blank_count = counts[n];
      pulse_end(codes[n], '0, 13'd0, 1'b0, 20'd0);
      next_blank_tested = 1'b0;
      next_blank_count = '0;
      settle(2);
      expect_reg(`ANM_REG_RESULT_STATUS,
                 result_status_word(codes[n], 1'b0, exp_blank, exp_blank ? counts[n] : 12'd0));
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
    end
    expect_reg(`ANM_REG_RESULT_STATUS, 32'h0);
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Leave the interference registers clear for the tests that follow
    foreach (staging[i]) begin
      if (staging[i].addr >= 16'h0158 && staging[i].addr <= 16'h0168 ||
          staging[i].addr[4:0] == 5'h18 && staging[i].addr[15:7] == 9'h3) begin
        write_reg(staging[i].addr, 32'h0);
        staged[staging[i].addr] = 32'h0;
      end
    end
  endtask

  // Stagger registers, their job fields, and TOVF of results
  task automatic test_stagger();
    logic [31:0] rho[3];
    logic [`ANM_JOB_W-1:0] first_job;
    logic [`ANM_RES_W-1:0] codes[5];
    logic tovf[5];
    $display("stagger registers and result TOVF");
    write_reg(16'h016C, 32'hFFFF_FFFF);
    expect_reg(16'h016C, 32'h00FF_0701);
    for (int l = 0; l < 3; l++) begin
      write_reg(16'h0170 + 16'(4 * l), 32'hFFFF_FFFF);
      expect_reg(16'h0170 + 16'(4 * l), 32'h0003_FFFF);
    end
    read_error(16'h017C);

    // Two jobs queued with different settings, each keeps its own
    write_reg(16'h016C, 32'h0028_0301);
    staged[16'h016C] = 32'h0028_0301;
    for (int l = 0; l < 3; l++) begin
      rho[l] = $urandom();
      write_reg(16'h0170 + 16'(4 * l), rho[l]);
      staged[16'h0170+16'(4*l)] = rho[l] & 32'h0003_FFFF;
    end
    stage_tag(16'h3F00);
    push_job();
    first_job = expected_job();
    write_reg(16'h016C, 32'h0000_0700);
    write_reg(16'h0174, 32'h0001_0000);
    stage_tag(16'h3F01);
    push_job();
    pulse_start();
    check(job_cfg === first_job, "job_cfg with stagger fields");
    check_eq(job_cfg[`ANM_JOB_ST_MODE], 1'b1, "job SMODE");
    check_eq(job_cfg[`ANM_JOB_ST_FOLDS], 3'd3, "job FOLDS");
    check_eq(job_cfg[`ANM_JOB_ST_TAU], 8'h28, "job TAU");
    for (int l = 1; l < 4; l++) begin
      check_eq(job_cfg[`ANM_JOB_ST_RHO(l)+:18], rho[l-1][17:0], $sformatf("job RHO of look %0d", l));
    end
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    staged[16'h016C] = 32'h0000_0700;
    staged[16'h0174] = 32'h0001_0000;
    staged[`ANM_REG_JOB_TAG] = 32'h3F01;
    pulse_start();
    check(job_cfg === expected_job(), "second job with its own stagger fields");
    check_eq(job_cfg[`ANM_JOB_ST_MODE], 1'b0, "second job SMODE");
    check_eq(job_cfg[`ANM_JOB_ST_FOLDS], 3'd7, "second job FOLDS");
    check_eq(job_cfg[`ANM_JOB_ST_RHO(2)+:18], 18'h1_0000, "second job RHO of look 2");
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));

    // TOVF is the level sampled at the job end, and never for CONFIG
    codes[0] = `ANM_RES_DONE;
    codes[1] = `ANM_RES_CONFIG;
    codes[2] = `ANM_RES_ABORTED;
    codes[3] = `ANM_RES_DONE;
    codes[4] = `ANM_RES_BUS;
    tovf = '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1};
    for (int n = 0; n < 5; n++) begin
      logic exp_tovf;
      exp_tovf = tovf[n] && (codes[n] != `ANM_RES_CONFIG);
      stage_tag(16'h4000 + 16'(n));
      push_job();
      pulse_start();
      next_table_overflow = tovf[n];
      pulse_end(codes[n], '0, 13'd0, 1'b0, 20'd0);
      next_table_overflow = 1'b0;
      settle(2);
      expect_reg(`ANM_REG_RESULT_STATUS,
                 result_status_word(codes[n], 1'b0, 1'b0, 12'd0, exp_tovf));
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
    end
    expect_reg(`ANM_REG_RESULT_STATUS, 32'h0);
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // The stagger CFG_ERR bits reach the register
    stage_tag(16'h4100);
    push_job();
    pulse_start();
    pulse_end(`ANM_RES_CONFIG, 22'h38_0000, 13'd0, 1'b0, 20'd0);
    settle(2);
    expect_reg(`ANM_REG_CFG_ERR, 32'h0038_0000);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);

    // Leave the stagger registers clear for the tests that follow
    for (int l = 0; l < 4; l++) begin
      write_reg(16'h016C + 16'(4 * l), 32'h0);
      staged[16'h016C+16'(4*l)] = 32'h0;
    end
  endtask

  task automatic test_halt_and_irq();
    logic [`ANM_RES_W-1:0] code;
    logic [31:0] irq_expected;
    $display("halt, interrupt, CFG_ERR");
    write_reg(`ANM_REG_IRQ_EN, 32'h0);

    // DONE sets JOB_END only, irq stays low while disabled
    stage_tag(16'h0D01);
    push_job();
    pulse_start();
    pulse_end(`ANM_RES_DONE, '0, 13'd3, 1'b0, 20'd0);
    settle(2);
    irq_expected = '0;
    irq_expected[`ANM_IRQ_JOB_END] = 1'b1;
    expect_reg(`ANM_REG_IRQ_STATUS, irq_expected);
    check(irq === 1'b0, "irq low while disabled");
    write_reg(`ANM_REG_IRQ_EN, 32'h1 << `ANM_IRQ_JOB_END);
    settle(2);
    check(irq === 1'b1, "irq high once JOB_END is enabled");
    write_error(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF, 4'h3);
    settle(2);
    check(irq === 1'b1, "partial strobe does not clear IRQ_STATUS");
    write_reg(`ANM_REG_IRQ_STATUS, 32'h1 << `ANM_IRQ_JOB_END);
    settle(2);
    check(irq === 1'b0, "irq low after W1C");
    expect_reg(`ANM_REG_IRQ_STATUS, 32'h0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));

    // CONFIG, BUS and TIMEOUT halt the queue, DONE and ABORTED do not
    for (int s = 0; s < 5; s++) begin
      logic halts;
      logic errors;
      logic [`ANM_CFGERR_W-1:0] cause;
      code = (s == 0) ? `ANM_RES_CONFIG : (s == 1) ? `ANM_RES_BUS : (s == 2) ? `ANM_RES_TIMEOUT :
          (s == 3) ? `ANM_RES_ABORTED : `ANM_RES_DONE;
      halts = (s < 3);
      errors = (s < 2);
      cause = (s == 0) ? 22'h3D_6A5A : '0;
      stage_tag(16'h0E00 + 16'(s));
      push_job();
      push_job();
      pulse_start();
      expect_reg(`ANM_REG_CFG_ERR, 32'h0);
      pulse_end(code, cause, 13'd0, 1'b0, 20'd0);
      settle(2);
      check(job_pending === !halts, $sformatf("job_pending after status %0d", code));
      expect_field(`ANM_REG_STATUS, status_word(1, 1, halts), mask_of(10, 0));
      expect_reg(`ANM_REG_CFG_ERR, {10'h0, cause});
      irq_expected = '0;
      irq_expected[`ANM_IRQ_JOB_END] = 1'b1;
      irq_expected[`ANM_IRQ_ERROR] = errors;
      expect_reg(`ANM_REG_IRQ_STATUS, irq_expected);
      write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
      settle(1);
      check(job_pending === 1'b1, "RESUME releases the queue");
      expect_field(`ANM_REG_STATUS, status_word(1, 0, 0), mask_of(10, 0));
      pulse_start();
      expect_reg(`ANM_REG_CFG_ERR, 32'h0);
      pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
      write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);
    end

    // Timeout raises its cause at once, and ERROR follows the enables
    write_reg(`ANM_REG_IRQ_EN, 32'h1 << `ANM_IRQ_TIMEOUT);
    @(negedge clk);
    timeout = 1'b1;
    @(negedge clk);
    timeout = 1'b0;
    settle(2);
    check(irq === 1'b1, "irq on TIMEOUT");
    expect_reg(`ANM_REG_IRQ_STATUS, 32'h1 << `ANM_IRQ_TIMEOUT);
    write_reg(`ANM_REG_IRQ_STATUS, 32'h1 << `ANM_IRQ_TIMEOUT);
    settle(2);
    check(irq === 1'b0, "irq low after clearing TIMEOUT");
    write_reg(`ANM_REG_IRQ_EN, 32'h1 << `ANM_IRQ_ERROR);
    stage_tag(16'h0E10);
    push_job();
    pulse_start();
    pulse_end(`ANM_RES_BUS, '0, 13'd0, 1'b0, 20'd0);
    settle(2);
    check(irq === 1'b1, "irq on ERROR");
    write_reg(`ANM_REG_IRQ_STATUS, 32'h1 << `ANM_IRQ_JOB_END);
    settle(2);
    check(irq === 1'b1, "clearing JOB_END leaves ERROR");
    write_reg(`ANM_REG_IRQ_STATUS, 32'h1 << `ANM_IRQ_ERROR);
    settle(2);
    check(irq === 1'b0, "irq low after clearing ERROR");
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
    write_reg(`ANM_REG_IRQ_EN, 32'h0);
  endtask

  // One error response on the read or write side, one cycle wide
  task automatic inject_error(input bit read, input logic [1:0] resp,
                              input logic [`ANM_ADDR_W-1:0] address,
                              input logic [`ANM_ERR_SRC_W-1:0] source);
    @(negedge clk);
    if (read) begin
      rd_err_valid  = 1'b1;
      rd_err_resp   = resp;
      rd_err_addr   = address;
      rd_err_source = source;
    end else begin
      wr_err_valid  = 1'b1;
      wr_err_resp   = resp;
      wr_err_addr   = address;
      wr_err_source = source;
    end
    @(negedge clk);
    rd_err_valid = 1'b0;
    wr_err_valid = 1'b0;
  endtask

  task automatic end_bus_job();
    pulse_end(`ANM_RES_BUS, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));
  endtask

  task automatic test_error_capture();
    $display("error capture");
    stage_tag(16'h0F01);
    push_job();
    pulse_start();
    expect_reg(`ANM_REG_ERR_INFO, 32'h0);

    // First error wins, a later one is not captured
    inject_error(1'b0, `ANM_RESP_SLVERR, 40'hAB_1234_5660, 3'd3);
    inject_error(1'b1, `ANM_RESP_DECERR, 40'h11_2222_3340, 3'd0);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_SLVERR, 3'd3));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h1234_5660);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'hAB);
    pulse_end(`ANM_RES_BUS, '0, 13'd0, 1'b0, 20'd0);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_SLVERR, 3'd3));
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 1, 1));

    // The next job start clears the capture; a read and a write error together keep the read
    stage_tag(16'h0F02);
    push_job();
    pulse_start();
    expect_reg(`ANM_REG_ERR_INFO, 32'h0);
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h0);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'h0);
    @(negedge clk);
    wr_err_valid  = 1'b1;
    wr_err_resp   = `ANM_RESP_SLVERR;
    wr_err_addr   = 40'h00_0000_1000;
    wr_err_source = 3'd2;
    rd_err_valid  = 1'b1;
    rd_err_resp   = `ANM_RESP_DECERR;
    rd_err_addr   = 40'hFE_DCBA_9860;
    rd_err_source = 3'd1;
    @(negedge clk);
    wr_err_valid = 1'b0;
    rd_err_valid = 1'b0;
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_DECERR, 3'd1));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'hDCBA_9860);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'hFE);
    end_bus_job();

    // Every other source alone: cube read, map write, clutter read, clutter write
    stage_tag(16'h0F03);
    push_job();
    pulse_start();
    inject_error(1'b1, `ANM_RESP_SLVERR, 40'h00_0000_2020, 3'd0);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_SLVERR, 3'd0));
    end_bus_job();
    stage_tag(16'h0F04);
    push_job();
    pulse_start();
    inject_error(1'b0, `ANM_RESP_DECERR, 40'h00_0000_3040, 3'd2);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_DECERR, 3'd2));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h3040);
    end_bus_job();
    stage_tag(16'h0F05);
    push_job();
    pulse_start();
    inject_error(1'b1, `ANM_RESP_EXOKAY, 40'h7F_8000_1FE0, 3'd4);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_EXOKAY, 3'd4));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h8000_1FE0);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'h7F);
    end_bus_job();
    stage_tag(16'h0F06);
    push_job();
    pulse_start();
    inject_error(1'b0, `ANM_RESP_SLVERR, 40'h80_0000_0E00, 3'd5);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_SLVERR, 3'd5));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h0000_0E00);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'h80);
    end_bus_job();

    // Mask write error, source 6
    stage_tag(16'h0F16);
    push_job();
    pulse_start();
    inject_error(1'b0, `ANM_RESP_DECERR, 40'hC1_2345_6740, 3'd6);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_DECERR, 3'd6));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h2345_6740);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'hC1);
    end_bus_job();

    // Clutter read and clutter write in one cycle keep the read, and a
    // clutter write error after a captured one changes nothing
    stage_tag(16'h0F07);
    push_job();
    pulse_start();
    @(negedge clk);
    wr_err_valid  = 1'b1;
    wr_err_resp   = `ANM_RESP_DECERR;
    wr_err_addr   = 40'h01_0000_0040;
    wr_err_source = 3'd5;
    rd_err_valid  = 1'b1;
    rd_err_resp   = `ANM_RESP_SLVERR;
    rd_err_addr   = 40'h02_0000_0060;
    rd_err_source = 3'd4;
    @(negedge clk);
    wr_err_valid = 1'b0;
    rd_err_valid = 1'b0;
    inject_error(1'b0, `ANM_RESP_DECERR, 40'h03_0000_0080, 3'd5);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_SLVERR, 3'd4));
    expect_reg(`ANM_REG_ERR_ADDR_LO, 32'h0000_0060);
    expect_reg(`ANM_REG_ERR_ADDR_HI, 32'h02);
    end_bus_job();

    // A snapshot read error (source 1) after a job whose capture had bit 2 set
    stage_tag(16'h0F08);
    push_job();
    pulse_start();
    inject_error(1'b1, `ANM_RESP_DECERR, 40'h00_0000_4000, 3'd1);
    expect_reg(`ANM_REG_ERR_INFO, err_info_word(`ANM_RESP_DECERR, 3'd1));
    end_bus_job();
    expect_field(`ANM_REG_STATUS, status_word(0, 0, 0), mask_of(10, 0));
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_status_inputs();
    logic [31:0] s;
    $display("status and outstanding");
    @(negedge clk);
    ctl_busy = 1'b1;
    ctl_unwinding = 1'b1;
    table_busy = 1'b1;
    rd_outstanding = 5'd16;
    wr_outstanding = 5'd31;
    s = '0;
    s[`ANM_STATUS_BUSY] = 1'b1;
    s[`ANM_STATUS_UNWINDING] = 1'b1;
    s[`ANM_STATUS_TABLE_BUSY] = 1'b1;
    expect_reg(`ANM_REG_STATUS, s);
    s = '0;
    s[`ANM_OUTS_RD] = 5'd16;
    s[`ANM_OUTS_WR] = 5'd31;
    expect_reg(`ANM_REG_OUTSTANDING, s);
    @(negedge clk);
    ctl_busy = 1'b0;
    ctl_unwinding = 1'b0;
    table_busy = 1'b0;
    rd_outstanding = 5'd0;
    wr_outstanding = 5'd0;
    expect_reg(`ANM_REG_STATUS, 32'h0);
    expect_reg(`ANM_REG_OUTSTANDING, 32'h0);
  endtask

  task automatic test_abort();
    int pulses;
    $display("abort");
    for (int n = 0; n < QUEUE_DEPTH - 1; n++) begin
      stage_tag(16'h0A00 + 16'(n));
      push_job();
    end
    expect_field(`ANM_REG_STATUS, status_word(QUEUE_DEPTH - 1, 0, 0), mask_of(10, 4));
    fork
      write_reg(`ANM_REG_CTRL, ctrl_bits(0, 1, 0, 0));
      begin
        pulses = 0;
        repeat (8) begin
          @(posedge clk);
          #1;
          if (abort_req === 1'b1) pulses++;
        end
      end
    join
    check(pulses == 1, $sformatf("abort_req pulsed %0d cycles", pulses));
    expect_field(`ANM_REG_STATUS, status_word(0, 0, 0), mask_of(10, 4));
    check(job_pending === 1'b0, "job_pending after abort");

    // Abort acts before push in one write, even with a full queue
    for (int n = 0; n < QUEUE_DEPTH; n++) begin
      stage_tag(16'h0B00 + 16'(n));
      push_job();
    end
    stage_tag(16'h0BFF);
    write_reg(`ANM_REG_CTRL, ctrl_bits(1, 1, 0, 0));
    expect_field(`ANM_REG_STATUS, status_word(1, 0, 0), mask_of(10, 4));
    pulse_start();
    check_eq(job_cfg[`ANM_JOB_TAG], 16'h0BFF, "job pushed with the abort");
    pulse_end(`ANM_RES_DONE, '0, 13'd0, 1'b0, 20'd0);
    write_reg(`ANM_REG_CTRL, ctrl_bits(0, 0, 0, 1));
    write_reg(`ANM_REG_IRQ_STATUS, 32'hFFFF_FFFF);
  endtask

  task automatic test_table();
    logic [31:0] data;
    logic [31:0] rdata;
    logic error;
    logic held_done;
    int waits;
    $display("threshold table");

    // Auto-increment wraps at the top of the table
    write_reg(`ANM_REG_TABLE_ADDR, 32'hFFC);
    for (int n = 0; n < 8; n++) begin
      write_reg(`ANM_REG_TABLE_DATA, {8'hEE, table_value(n)});
      check(apb_waits == 0, "TABLE_DATA write without wait states");
    end
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h004);
    write_reg(`ANM_REG_TABLE_ADDR, 32'hFFC);
    for (int n = 0; n < 8; n++) begin
      read_reg(`ANM_REG_TABLE_DATA, data);
      check_eq(data, {8'h00, table_value(n)}, $sformatf("table entry %0d", n));
      check(apb_waits >= 1 && apb_waits <= 2, $sformatf("TABLE_DATA read waited %0d", apb_waits));
    end
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h004);

    // Partial strobe: no write, no increment
    write_reg(`ANM_REG_TABLE_ADDR, 32'h100);
    write_reg(`ANM_REG_TABLE_DATA, 32'h00_1111);
    write_reg(`ANM_REG_TABLE_ADDR, 32'h100);
    write_error(`ANM_REG_TABLE_DATA, 32'h00_2222, 4'h3);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h100);
    read_reg(`ANM_REG_TABLE_DATA, data);
    check_eq(data, 32'h1111, "entry kept after a partial strobe");

    // A block of entries for the sequencer port
    write_reg(`ANM_REG_TABLE_ADDR, 32'h200);
    for (int n = 0; n < 16; n++) write_reg(`ANM_REG_TABLE_DATA, {8'h0, table_value(n + 100)});

    // While table_busy is high the sequencer reads the RAM, data one cycle later
    @(negedge clk);
    table_busy = 1'b1;
    for (int n = 0; n < 16; n++) begin
      tbl_rd_en   = 1'b1;
      tbl_rd_addr = 12'h200 + 12'(n);
      @(negedge clk);
      tbl_rd_en = 1'b0;
      check_eq(tbl_rd_data, table_value(n + 100), $sformatf("sequencer read %0d", n));
    end

    // An APB read of TABLE_DATA waits until table_busy drops, other registers answer
    write_reg(`ANM_REG_TABLE_ADDR, 32'h205);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h205);
    held_done = 1'b0;
    fork
      begin
        apb(1'b0, `ANM_REG_TABLE_DATA, 32'h0, 4'h0, rdata, error);
        waits = apb_waits;
        held_done = 1'b1;
      end
      begin
        repeat (30) begin
          @(negedge clk);
          tbl_rd_en   = 1'b1;
          tbl_rd_addr = 12'h20F;
        end
        @(posedge clk);
        #1;
        check(!held_done, "TABLE_DATA read completed while table_busy was high");
        tbl_rd_en  = 1'b0;
        table_busy = 1'b0;
      end
    join
    check(error === 1'b0, "held TABLE_DATA read answers OKAY");
    check_eq(rdata, {8'h0, table_value(105)}, "held TABLE_DATA read data");
    check(waits >= 28, $sformatf("held TABLE_DATA read waited %0d cycles", waits));
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h206);

    // A held write lands after the copy, not during it
    @(negedge clk);
    table_busy = 1'b1;
    held_done  = 1'b0;
    fork
      begin
        apb(1'b1, `ANM_REG_TABLE_DATA, 32'h00AB_CDEF, 4'hF, rdata, error);
        waits = apb_waits;
        held_done = 1'b1;
      end
      begin
        repeat (10) @(negedge clk);
        tbl_rd_en   = 1'b1;
        tbl_rd_addr = 12'h206;
        @(negedge clk);
        tbl_rd_en = 1'b0;
        check_eq(tbl_rd_data, table_value(106), "entry unchanged while the write is held");
        repeat (5) @(negedge clk);
        @(posedge clk);
        #1;
        check(!held_done, "TABLE_DATA write completed while table_busy was high");
        table_busy = 1'b0;
      end
    join
    check(error === 1'b0 && waits >= 14, $sformatf("held TABLE_DATA write waited %0d", waits));
    write_reg(`ANM_REG_TABLE_ADDR, 32'h206);
    expect_reg(`ANM_REG_TABLE_DATA, 32'h00AB_CDEF);
  endtask

  task automatic test_first_cycle_after_reset();
    logic [31:0] data;
    logic error;
    $display("reset in mid-traffic and the first cycle after reset");

    // Leave state everywhere, then reset
    stage_tag(16'h5555);
    push_job();
    push_job();
    write_reg(`ANM_REG_IRQ_EN, 32'h7);
    write_reg(`ANM_REG_WATCHDOG, 32'h1234);
    pulse_start();
    pulse_end(`ANM_RES_CONFIG, 12'h00F, 13'd7, 1'b1, 20'd9);
    settle(2);
    check(irq === 1'b1, "irq before reset");

    // PREADY stays low through reset even with an access in progress
    @(negedge clk);
    rst_n = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `ANM_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    repeat (4) begin
      @(negedge clk);
      #1;
      check(pready === 1'b0, "PREADY low in reset");
    end
    psel = 1'b0;
    penable = 1'b0;

    // Setup phase in the cycle reset is released, access phase right after
    @(negedge clk);
    rst_n = 1'b1;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `ANM_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1, "no wait state right after reset");
    check_eq(prdata, ID_VALUE, "ID read right after reset");
    check(pslverr === 1'b0, "no error right after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;

    foreach (read_only[i]) expect_reg(read_only[i].addr, read_only[i].mask);
    foreach (staging[i]) expect_reg(staging[i].addr, 32'h0);
    expect_reg(`ANM_REG_IRQ_EN, 32'h0);
    expect_reg(`ANM_REG_IRQ_STATUS, 32'h0);
    expect_reg(`ANM_REG_WATCHDOG, 32'h0);
    expect_reg(`ANM_REG_TABLE_ADDR, 32'h0);
    check(irq === 1'b0 && job_pending === 1'b0 && job_cfg === '0, "outputs after reset");

    // A write in the first cycle after reset
    do_reset(3);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = `ANM_REG_JOB_CENSOR;
    pwdata = 32'hCAFE_F00D;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1 && pslverr === 1'b0, "write right after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb(1'b0, `ANM_REG_JOB_CENSOR, 32'h0, 4'h0, data, error);
    check(error === 1'b0, "read-back answers OKAY");
    check_eq(data, 32'hCAFE_F00D, "register written right after reset");
    write_reg(`ANM_REG_JOB_CENSOR, 32'h0);
  endtask

  initial begin
    build_staging_list();
    build_read_only_list();
    foreach (staging[i]) staged[staging[i].addr] = 32'h0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The counts must fit their STATUS fields
    check(QCOUNT_W <= STATUS_JOBQ_W, "job queue count fits STATUS");
    check(QCOUNT_W <= STATUS_RESQ_W, "result queue count fits STATUS");

    test_reset_values();
    test_read_write();
    test_slave_errors();
    test_job_queue();
    test_clutter_registers();
    test_result_queue();
    test_interference();
    test_stagger();
    test_halt_and_irq();
    test_error_capture();
    test_status_inputs();
    test_abort();
    test_table();
    test_first_cycle_after_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "register file test failed");
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "register file test timed out");
  end

endmodule
