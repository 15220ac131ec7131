// Unit testbench of the angle block register file

`include "anm_angle_defs.vh"

// Expected values are kept in 32-bit words and indices in int, so fields are
// widened and narrowed on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */

module tb_anm_angle_regs;

  localparam CLK_HALF = 5;
  localparam int QUEUE_DEPTH = `ANG_QUEUE_DEPTH;
  localparam int QPTR_W = $clog2(QUEUE_DEPTH);
  localparam int QCOUNT_W = QPTR_W + 1;
  localparam int CHANNELS = 192;
  localparam int COEFS = 768;

  // Values from the register map
  localparam logic [31:0] ID_VALUE = 32'h414E_4701;
  localparam logic [31:0] TABLE_ADDR_MASK = 32'h0000_33FF;
  localparam logic [31:0] ENTRY_MASK = 32'h800F_077F;
  localparam int STATUS_JOBQ_LSB = 4;
  localparam int STATUS_RESQ_LSB = 8;
  localparam int STATUS_BANK_LSB = 12;
  localparam logic [31:0] IRQ_MASK = 32'h0000_0007;
  localparam logic [31:0] CTRL_PUSH = 32'h1;
  localparam logic [31:0] CTRL_ABORT = 32'h2;
  localparam logic [31:0] CTRL_RESUME = 32'h4;
  localparam logic [31:0] CTRL_POP = 32'h8;
  localparam logic [31:0] TABLE_COEF = 32'h1000;
  localparam logic [31:0] TABLE_BANK1 = 32'h2000;
  localparam logic [31:0] JOB_BANK1 = 32'h0200_0000;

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

  // Sequencer and table readers, played by the testbench
  wire irq;
  wire head_valid;
  wire [`ANG_JOB_W-1:0] head_job;
  wire [31:0] wd_budget;
  wire abort_req;
  logic job_start = 1'b0;
  logic job_end = 1'b0;
  logic [`ANG_CODE_W-1:0] end_code = '0;
  logic [`ANG_COUNT_W-1:0] end_records = '0;
  logic [`ANG_CFG_W-1:0] end_cfg = '0;
  logic wd_expire = 1'b0;
  logic ctl_checking = 1'b0;
  logic ctl_unwinding = 1'b0;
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
  logic chk_en = 1'b0;
  logic [`ANG_CH_W-1:0] chk_index = '0;
  wire [`ANG_CHAN_W-1:0] chk_entry;
  logic cal_chan_en = 1'b0;
  logic [`ANG_CH_W-1:0] cal_chan_index = '0;
  wire [`ANG_CHAN_W-1:0] cal_chan_entry;
  logic cal_coef_en = 1'b0;
  logic [`ANG_COEF_IDX_W-1:0] cal_coef_index = '0;
  wire [31:0] cal_coef;

  anm_angle_regs dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (psel),
      .s_apb_penable (penable),
      .s_apb_pwrite  (pwrite),
      .s_apb_paddr   (paddr),
      .s_apb_pwdata  (pwdata),
      .s_apb_pstrb   (pstrb),
      .s_apb_pprot   (pprot),
      .s_apb_prdata  (prdata),
      .s_apb_pready  (pready),
      .s_apb_pslverr (pslverr),
      .irq           (irq),
      .head_valid    (head_valid),
      .head_job      (head_job),
      .job_start     (job_start),
      .wd_budget     (wd_budget),
      .abort_req     (abort_req),
      .job_end       (job_end),
      .end_code      (end_code),
      .end_records   (end_records),
      .end_cfg       (end_cfg),
      .wd_expire     (wd_expire),
      .ctl_checking  (ctl_checking),
      .ctl_unwinding (ctl_unwinding),
      .rd_err_valid  (rd_err_valid),
      .rd_err_resp   (rd_err_resp),
      .rd_err_addr   (rd_err_addr),
      .rd_err_source (rd_err_source),
      .wr_err_valid  (wr_err_valid),
      .wr_err_resp   (wr_err_resp),
      .wr_err_addr   (wr_err_addr),
      .wr_err_source (wr_err_source),
      .rd_outstanding(rd_outstanding),
      .wr_outstanding(wr_outstanding),
      .chk_en        (chk_en),
      .chk_index     (chk_index),
      .chk_entry     (chk_entry),
      .cal_chan_en   (cal_chan_en),
      .cal_chan_index(cal_chan_index),
      .cal_chan_entry(cal_chan_entry),
      .cal_coef_en   (cal_coef_en),
      .cal_coef_index(cal_coef_index),
      .cal_coef      (cal_coef)
  );

  // Results
  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t: %s", $time, what);
    end
  endfunction

  // Scoreboard of registers, queues and tables

  typedef struct packed {
    logic [2:0]  code;
    logic [12:0] records;
    logic [15:0] tag;
  } result_t;

  logic [31:0] m_reg[int];
  logic [31:0] m_mask[int];
  logic [`ANG_JOB_W-1:0] m_jobq[$];
  result_t m_resq[$];
  bit m_running;
  logic [`ANG_JOB_W-1:0] m_job;
  bit m_halted;
  logic [2:0] m_irq_en;
  logic [2:0] m_irq_status;
  bit m_err_valid;
  logic [1:0] m_err_resp;
  logic [39:0] m_err_addr;
  logic [2:0] m_err_source;
  logic [6:0] m_cfg_err;
  bit m_abort;
  logic [31:0] m_chan[2][CHANNELS];
  bit m_chan_known[2][CHANNELS];
  logic [31:0] m_coef[2][COEFS];
  bit m_coef_known[2][COEFS];

  // Read-write registers and their bits
  function automatic void build_masks();
    m_mask.delete();
    m_mask[`ANG_REG_IRQ_EN] = IRQ_MASK;
    m_mask[`ANG_REG_WATCHDOG] = 32'hFFFF_FFFF;
    m_mask[`ANG_REG_TBL_ADDR] = TABLE_ADDR_MASK;
    m_mask[`ANG_REG_JOB_CTRL] = 32'h07F7_1FFF;
    m_mask[`ANG_REG_JOB_GRID] = 32'h0000_0077;
    m_mask[`ANG_REG_JOB_COMP] = 32'h01FF_001F;
    m_mask[`ANG_REG_JOB_SCALE] = 32'hFFFF_FFFF;
    m_mask[`ANG_REG_JOB_THRESH] = 32'h0000_FFFF;
    m_mask[`ANG_REG_JOB_TAG] = 32'h0000_FFFF;
    m_mask[`ANG_REG_JOB_RHO1] = 32'h0003_FFFF;
    m_mask[`ANG_REG_JOB_RHO2] = 32'h0003_FFFF;
    m_mask[`ANG_REG_JOB_RHO3] = 32'h0003_FFFF;
    m_mask[`ANG_REG_RBASE_LO] = 32'hFFFF_FFFF;
    m_mask[`ANG_REG_RBASE_HI] = 32'h0000_00FF;
    m_mask[`ANG_REG_SBASE_LO] = 32'hFFFF_FFFF;
    m_mask[`ANG_REG_SBASE_HI] = 32'h0000_00FF;
    m_mask[`ANG_REG_ABASE_LO] = 32'hFFFF_FFFF;
    m_mask[`ANG_REG_ABASE_HI] = 32'h0000_00FF;
  endfunction

  function automatic bit is_read_only(input logic [15:0] a);
    return a == `ANG_REG_ID || a == `ANG_REG_STATUS || a == `ANG_REG_ERR_INFO ||
        a == `ANG_REG_ERR_LO || a == `ANG_REG_ERR_HI || a == `ANG_REG_OUTST ||
        a == `ANG_REG_RES_TAG || a == `ANG_REG_RES_STATUS || a == `ANG_REG_RES_RECS ||
        (a == `ANG_REG_CFG_ERR);
  endfunction

  function automatic bit is_mapped(input logic [15:0] a);
    return is_read_only(a) || m_mask.exists(a) || a == `ANG_REG_CTRL || a == `ANG_REG_IRQ_STATUS ||
        a == `ANG_REG_TBL_DATA;
  endfunction

  function automatic void model_reset();
    foreach (m_mask[a]) m_reg[a] = 32'h0;
    m_jobq.delete();
    m_resq.delete();
    m_running = 1'b0;
    m_job = '0;
    m_halted = 1'b0;
    m_irq_en = '0;
    m_irq_status = '0;
    m_err_valid = 1'b0;
    m_err_resp = '0;
    m_err_addr = '0;
    m_err_source = '0;
    m_cfg_err = '0;
    m_abort = 1'b0;
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < CHANNELS; i++) m_chan_known[b][i] = 1'b0;
      for (int i = 0; i < COEFS; i++) m_coef_known[b][i] = 1'b0;
    end
  endfunction

  // Job word of the staging registers, in the layout of the job fields
  function automatic logic [`ANG_JOB_W-1:0] staged_job();
    logic [`ANG_JOB_W-1:0] w = '0;
    logic [31:0] ctrl = m_reg[`ANG_REG_JOB_CTRL];
    w[`ANG_JOB_COUNT] = ctrl[12:0];
    w[`ANG_JOB_LOOKS] = ctrl[18:16];
    w[`ANG_JOB_MASK] = ctrl[23:20];
    w[`ANG_JOB_STAGGER] = ctrl[24];
    w[`ANG_JOB_BANK] = ctrl[25];
    w[`ANG_JOB_COMP] = ctrl[26];
    w[`ANG_JOB_NA_LOG2] = m_reg[`ANG_REG_JOB_GRID][2:0];
    w[`ANG_JOB_NE_LOG2] = m_reg[`ANG_REG_JOB_GRID][6:4];
    w[`ANG_JOB_SLOTS] = m_reg[`ANG_REG_JOB_COMP][4:0];
    w[`ANG_JOB_DSIZE] = m_reg[`ANG_REG_JOB_COMP][24:16];
    w[`ANG_JOB_SCALE] = m_reg[`ANG_REG_JOB_SCALE];
    w[`ANG_JOB_THR] = m_reg[`ANG_REG_JOB_THRESH][15:0];
    w[`ANG_JOB_TAG] = m_reg[`ANG_REG_JOB_TAG][15:0];
    w[`ANG_JOB_RHO1] = m_reg[`ANG_REG_JOB_RHO1][17:0];
    w[`ANG_JOB_RHO2] = m_reg[`ANG_REG_JOB_RHO2][17:0];
    w[`ANG_JOB_RHO3] = m_reg[`ANG_REG_JOB_RHO3][17:0];
    w[`ANG_JOB_RBASE] = {m_reg[`ANG_REG_RBASE_HI][7:0], m_reg[`ANG_REG_RBASE_LO]};
    w[`ANG_JOB_SBASE] = {m_reg[`ANG_REG_SBASE_HI][7:0], m_reg[`ANG_REG_SBASE_LO]};
    w[`ANG_JOB_ABASE] = {m_reg[`ANG_REG_ABASE_HI][7:0], m_reg[`ANG_REG_ABASE_LO]};
    return w;
  endfunction

  function automatic bit bank_in_use(input int bank);
    bit used = m_running && m_job[`ANG_JOB_BANK] == bank;
    foreach (m_jobq[i]) used |= (m_jobq[i][`ANG_JOB_BANK] == bank);
    return used;
  endfunction

  function automatic bit model_head_valid();
    return m_jobq.size() != 0 && !m_halted && m_resq.size() < QUEUE_DEPTH && !m_running && !m_abort;
  endfunction

  function automatic logic [31:0] status_word();
    logic [31:0] s = '0;
    s[0] = m_running;
    s[1] = m_halted;
    s[2] = ctl_checking;
    s[3] = ctl_unwinding;
    s[STATUS_JOBQ_LSB+:QCOUNT_W] = m_jobq.size();
    s[STATUS_RESQ_LSB+:QCOUNT_W] = m_resq.size();
    s[STATUS_BANK_LSB] = bank_in_use(0);
    s[STATUS_BANK_LSB+1] = bank_in_use(1);
    return s;
  endfunction

  function automatic logic [31:0] read_value(input logic [15:0] a);
    result_t head = m_resq.size() != 0 ? m_resq[0] : '0;
    if (a == `ANG_REG_ID) return ID_VALUE;
    else if (a == `ANG_REG_CTRL) return 32'h0;
    else if (a == `ANG_REG_STATUS) return status_word();
    else if (a == `ANG_REG_IRQ_STATUS) return {29'h0, m_irq_status};
    else if (a == `ANG_REG_ERR_INFO) return {25'h0, m_err_source, 1'b0, m_err_resp, m_err_valid};
    else if (a == `ANG_REG_ERR_LO) return m_err_addr[31:0];
    else if (a == `ANG_REG_ERR_HI) return {24'h0, m_err_addr[39:32]};
    else if (a == `ANG_REG_OUTST) return {11'h0, wr_outstanding, 11'h0, rd_outstanding};
    else if (a == `ANG_REG_RES_TAG) return {16'h0, head.tag};
    else if (a == `ANG_REG_RES_STATUS) return {m_resq.size() != 0, 28'h0, head.code};
    else if (a == `ANG_REG_RES_RECS) return {19'h0, head.records};
    else if (a == `ANG_REG_CFG_ERR) return {25'h0, m_cfg_err};
    else if (a == `ANG_REG_IRQ_EN) return {29'h0, m_irq_en};
    return m_reg[a];
  endfunction

  // Outcome of one access, judged on the state before its cycle
  typedef struct {
    bit err;
    logic [31:0] rdata;
    bit rdata_known;
    int waits;
    bit push_ok;
    bit pop_ok;
    bit table_go;
  } verdict_t;

  function automatic verdict_t judge(input bit w, input logic [15:0] a, input logic [31:0] d,
                                     input logic [3:0] s);
    verdict_t v = '{default: 0};
    logic [31:0] taddr = m_reg[`ANG_REG_TBL_ADDR];
    int index = taddr[9:0];
    int kind = taddr[12];
    int bank = taddr[13];
    if (a == `ANG_REG_TBL_DATA) begin
      v.waits = 1;
      if (w && s != 4'hF) begin
        v.err = 1'b1;
      end else if (bank_in_use(bank) || index >= (kind ? COEFS : CHANNELS)) begin
        v.err = 1'b1;
      end else begin
        v.table_go = 1'b1;
        if (!w) begin
          v.waits = 2;
          v.rdata = kind ? m_coef[bank][index] : m_chan[bank][index];
          v.rdata_known = kind ? m_coef_known[bank][index] : m_chan_known[bank][index];
        end
      end
    end else if (!is_mapped(a)) begin
      v.err = 1'b1;
    end else if (w) begin
      if (is_read_only(a) || s != 4'hF) begin
        v.err = 1'b1;
      end else if (a == `ANG_REG_CTRL) begin
        if (d[3]) begin
          v.pop_ok = m_resq.size() != 0;
          v.err |= !v.pop_ok;
        end
        if (d[0]) begin
          v.push_ok = m_jobq.size() < QUEUE_DEPTH || d[1];
          v.err |= !v.push_ok;
        end
      end
    end else begin
      v.rdata = read_value(a);
      v.rdata_known = 1'b1;
    end
    if (v.err && !w) begin
      v.rdata = 32'h0;
      v.rdata_known = 1'b1;
    end
    return v;
  endfunction

  function automatic void table_step();
    logic [31:0] taddr = m_reg[`ANG_REG_TBL_ADDR];
    int last = taddr[12] ? COEFS - 1 : CHANNELS - 1;
    taddr[9:0] = (taddr[9:0] == last) ? 10'd0 : taddr[9:0] + 10'd1;
    m_reg[`ANG_REG_TBL_ADDR] = taddr;
  endfunction

  function automatic void apply(input verdict_t v, input bit w, input logic [15:0] a,
                                input logic [31:0] d, input logic [3:0] s);
    logic [31:0] taddr = m_reg[`ANG_REG_TBL_ADDR];
    int index = taddr[9:0];
    int bank = taddr[13];
    if (a == `ANG_REG_CTRL && w && s == 4'hF) begin
      if (d[1]) begin
        m_jobq.delete();
        m_abort = 1'b1;
      end
      if (d[2]) m_halted = 1'b0;
      if (v.pop_ok) void'(m_resq.pop_front());
      if (v.push_ok) m_jobq.push_back(staged_job());
    end else if (v.table_go) begin
      if (w && taddr[12]) begin
        m_coef[bank][index] = d;
        m_coef_known[bank][index] = 1'b1;
      end else if (w) begin
        m_chan[bank][index] = d & ENTRY_MASK;
        m_chan_known[bank][index] = 1'b1;
      end
      table_step();
    end else if (!v.err && w) begin
      if (a == `ANG_REG_IRQ_STATUS) m_irq_status &= ~d[2:0];
      else if (a == `ANG_REG_IRQ_EN) m_irq_en = d[2:0];
      else if (m_mask.exists(a)) m_reg[a] = d & m_mask[a];
    end
  endfunction

  // Sequencer events of one cycle
  typedef struct {
    bit start;
    bit fin;
    logic [2:0] code;
    logic [12:0] records;
    logic [6:0] cfg;
    bit wd;
    bit rd_err;
    logic [1:0] rd_resp;
    logic [39:0] rd_addr;
    logic [2:0] rd_source;
    bit wr_err;
    logic [1:0] wr_resp;
    logic [39:0] wr_addr;
    logic [2:0] wr_source;
  } ev_t;

  localparam ev_t NO_EV = '{default: 0};

  function automatic void apply_events(input ev_t e);
    if (e.start) begin
      check(model_head_valid(), "testbench started a job without a valid head");
      m_job = m_jobq.pop_front();
      m_running = 1'b1;
      m_err_valid = 1'b0;
      m_err_resp = '0;
      m_err_addr = '0;
      m_err_source = '0;
      m_cfg_err = '0;
    end
  endfunction

  function automatic void apply_late_events(input ev_t e);
    if (e.fin) begin
      m_resq.push_back('{code: e.code, records: e.records, tag: m_job[`ANG_JOB_TAG]});
      m_irq_status[0] = 1'b1;
      if (e.code == `ANG_CODE_CONFIG || e.code == `ANG_CODE_BUS) m_irq_status[1] = 1'b1;
      if (e.code == `ANG_CODE_CONFIG || e.code == `ANG_CODE_BUS || e.code == `ANG_CODE_TIMEOUT)
        m_halted = 1'b1;
      if (e.code == `ANG_CODE_CONFIG) m_cfg_err = e.cfg;
      m_running = 1'b0;
    end
    if (e.wd) m_irq_status[2] = 1'b1;
    if (!e.start && !m_err_valid && (e.rd_err || e.wr_err)) begin
      m_err_valid  = 1'b1;
      m_err_resp   = e.rd_err ? e.rd_resp : e.wr_resp;
      m_err_addr   = e.rd_err ? e.rd_addr : e.wr_addr;
      m_err_source = e.rd_err ? e.rd_source : e.wr_source;
    end
  endfunction

  function automatic verdict_t model_cycle(input bit apb, input bit w, input logic [15:0] a,
                                           input logic [31:0] d, input logic [3:0] s, input ev_t e);
    verdict_t v = '{default: 0};
    bit error_before = m_err_valid;
    if (apb) v = judge(w, a, d, s);
    apply_events(e);
    if (apb) apply(v, w, a, d, s);
    if (error_before) begin
      ev_t late = e;
      late.rd_err = 1'b0;
      late.wr_err = 1'b0;
      apply_late_events(late);
    end else begin
      apply_late_events(e);
    end
    return v;
  endfunction

  // Drivers

  task automatic drive_events(input ev_t e);
    job_start = e.start;
    job_end = e.fin;
    end_code = e.code;
    end_records = e.records;
    end_cfg = e.cfg;
    wd_expire = e.wd;
    rd_err_valid = e.rd_err;
    rd_err_resp = e.rd_resp;
    rd_err_addr = e.rd_addr;
    rd_err_source = e.rd_source;
    wr_err_valid = e.wr_err;
    wr_err_resp = e.wr_resp;
    wr_err_addr = e.wr_addr;
    wr_err_source = e.wr_source;
  endtask

  // An event of the sequencer in one cycle without an APB access
  task automatic ctl_cycle(input ev_t e);
    verdict_t v;
    @(negedge clk);
    drive_events(e);
    @(posedge clk);
    v = model_cycle(1'b0, 1'b0, 16'h0, 32'h0, 4'h0, e);
    #1;
    drive_events(NO_EV);
  endtask

  // APB access, checked against the scoreboard. hook_event is driven in
  // access cycle hook_at (1 is the first access cycle) or, with -1, in the
  // cycle in which the access completes.
  ev_t hook_event = NO_EV;
  int  hook_at = 0;
  int  last_waits;
  bit  release_with_setup = 1'b0;

  task automatic access (input bit w, input logic [15:0] a, input logic [31:0] d,
                         input logic [3:0] s, output logic [31:0] rdata, output bit err);
    ev_t e = hook_event;
    int at = hook_at;
    int cycle = 1;
    verdict_t v;
    hook_at = 0;
    hook_event = NO_EV;
    @(negedge clk);
    if (release_with_setup) rst_n = 1'b1;
    release_with_setup = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = w;
    paddr = a;
    pwdata = d;
    pstrb = s;
    @(negedge clk);
    penable = 1'b1;
    last_waits = 0;
    forever begin
      #1;
      if (pready === 1'b1) begin
        rdata = prdata;
        err   = pslverr;
        if (at == -1 || at == cycle) drive_events(e);
        @(posedge clk);
        v = model_cycle(1'b1, w, a, d, s, (at == -1 || at == cycle) ? e : NO_EV);
        break;
      end
      if (at == cycle) drive_events(e);
      @(posedge clk);
      if (at == cycle) void'(model_cycle(1'b0, 1'b0, 16'h0, 32'h0, 4'h0, e));
      @(negedge clk);
      drive_events(NO_EV);
      cycle++;
      last_waits++;
      if (last_waits > 8) begin
        check(1'b0, $sformatf("access to %h never completed", a));
        break;
      end
    end
    #1;
    drive_events(NO_EV);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    check(err === v.err, $sformatf(
          "%s %h data %h strobe %h: PSLVERR %b, expected %b",
          w ? "write" : "read",
          a,
          d,
          s,
          err,
          v.err
          ));
    if (!w && v.rdata_known)
      check(rdata === v.rdata, $sformatf("read %h: %h, expected %h", a, rdata, v.rdata));
    check(last_waits == v.waits, $sformatf(
          "%s %h: %0d wait states, expected %0d", w ? "write" : "read", a, last_waits, v.waits));
  endtask

  logic [31:0] rdata_unused;
  bit err_unused;

  task automatic wr(input logic [15:0] a, input logic [31:0] d);
    access (1'b1, a, d, 4'hF, rdata_unused, err_unused);
  endtask

  task automatic rd(input logic [15:0] a);
    access (1'b0, a, $urandom, 4'h0, rdata_unused, err_unused);
  endtask

  // Write expecting the given PSLVERR
  task automatic wr_expect(input logic [15:0] a, input logic [31:0] d, input bit error,
                           input string what);
    bit err;
    access (1'b1, a, d, 4'hF, rdata_unused, err);
    check(err == error, what);
  endtask

  task automatic rd_expect(input logic [15:0] a, input logic [31:0] value, input string what);
    logic [31:0] data;
    bit err;
    access (1'b0, a, 32'h0, 4'h0, data, err);
    check(!err && data === value, $sformatf("%s: read %h, expected %h", what, data, value));
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic do_reset(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Reset held until the setup phase of the next access, which then falls
  // in the first cycle after reset
  task automatic reset_until_access(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    repeat (cycles - 1) @(negedge clk);
    release_with_setup = 1'b1;
  endtask

  // Sequencer helpers
  task automatic start_job();
    ev_t e = NO_EV;
    e.start = 1'b1;
    check(head_valid === 1'b1, "head_valid before a job start");
    ctl_cycle(e);
  endtask

  task automatic end_job(input logic [2:0] code, input logic [12:0] records, input logic [6:0] cfg);
    ev_t e = NO_EV;
    e.fin = 1'b1;
    e.code = code;
    e.records = records;
    e.cfg = cfg;
    ctl_cycle(e);
  endtask

  task automatic stage_job(input logic [15:0] tag, input bit bank);
    wr(`ANG_REG_JOB_TAG, {16'h0, tag});
    wr(`ANG_REG_JOB_CTRL, {$urandom} & ~JOB_BANK1 | (bank ? JOB_BANK1 : 32'h0));
  endtask

  task automatic push_job(input logic [15:0] tag, input bit bank);
    stage_job(tag, bank);
    wr(`ANG_REG_CTRL, CTRL_PUSH);
  endtask

  // Per-cycle checks of the sequencer outputs and irq
  bit irq_expected = 1'b0;

  always @(negedge clk) begin
    #2;
    if (!rst_n) begin
      irq_expected = 1'b0;
      m_abort = 1'b0;
    end else begin
      check(head_valid === model_head_valid(), $sformatf(
            "head_valid %b, expected %b", head_valid, model_head_valid()));
      if (model_head_valid())
        check(head_job === m_jobq[0], $sformatf("head_job %h, expected %h", head_job, m_jobq[0]));
      check(wd_budget === m_reg[`ANG_REG_WATCHDOG], "wd_budget is not WATCHDOG");
      check(abort_req === m_abort, $sformatf("abort_req %b, expected %b", abort_req, m_abort));
      check(irq === irq_expected, $sformatf("irq %b, expected %b", irq, irq_expected));
      irq_expected = |(m_irq_status & m_irq_en);
      m_abort = 1'b0;
    end
  end

  // Table readers on the bank of the running job. A channel entry comes one
  // cycle after its read and a coefficient two.
  function automatic logic [`ANG_CHAN_W-1:0] stored_entry(input logic [31:0] word);
    logic [`ANG_CHAN_W-1:0] e;
    e[`ANG_CHAN_APOS] = word[6:0];
    e[`ANG_CHAN_EPOS] = word[10:8];
    e[`ANG_CHAN_SLOT] = word[19:16];
    e[`ANG_CHAN_EN]   = word[31];
    return e;
  endfunction

  int reader_checks;

  task automatic run_readers(input int bank, input int cycles, input bit checking);
    int chan_last = -1;
    int chan_by_chk = 0;
    int coef_last = -1;
    int coef_before = -1;
    for (int c = 0; c <= cycles + 2; c++) begin
      @(negedge clk);
      if (chan_last >= 0 && m_chan_known[bank][chan_last]) begin
        logic [`ANG_CHAN_W-1:0] got = chan_by_chk ? chk_entry : cal_chan_entry;
        check(got === stored_entry(m_chan[bank][chan_last]), $sformatf(
              "bank %0d channel %0d read %h", bank, chan_last, got));
        reader_checks++;
      end
      if (coef_before >= 0 && m_coef_known[bank][coef_before]) begin
        check(cal_coef === m_coef[bank][coef_before], $sformatf(
              "bank %0d coefficient %0d read %h", bank, coef_before, cal_coef));
        reader_checks++;
      end
      coef_before = coef_last;
      chan_last = -1;
      coef_last = -1;
      chk_en = 1'b0;
      cal_chan_en = 1'b0;
      cal_coef_en = 1'b0;
      if (c < cycles) begin
        if (checking) begin
          chk_en = ($urandom_range(0, 3) != 0);
          chk_index = $urandom_range(0, CHANNELS - 1);
          if (chk_en) chan_last = chk_index;
          chan_by_chk = 1;
        end else begin
          cal_chan_en = ($urandom_range(0, 2) != 0);
          cal_chan_index = $urandom_range(0, CHANNELS - 1);
          cal_coef_en = ($urandom_range(0, 2) != 0);
          cal_coef_index = $urandom_range(0, COEFS - 1);
          if (cal_chan_en) chan_last = cal_chan_index;
          if (cal_coef_en) coef_last = cal_coef_index;
          chan_by_chk = 0;
        end
      end
    end
  endtask

  // A config check read in the cycle the job starts reads the new job's bank
  task automatic start_job_reading(input int index);
    ev_t e = NO_EV;
    int  bank = m_jobq[0][`ANG_JOB_BANK];
    e.start = 1'b1;
    check(head_valid === 1'b1, "head_valid before a job start");
    @(negedge clk);
    drive_events(e);
    chk_en = 1'b1;
    chk_index = index;
    @(posedge clk);
    void'(model_cycle(1'b0, 1'b0, 16'h0, 32'h0, 4'h0, e));
    #1;
    drive_events(NO_EV);
    chk_en = 1'b0;
    @(negedge clk);
    check(chk_entry === stored_entry(m_chan[bank][index]), $sformatf(
          "bank %0d channel %0d read in the start cycle: %h", bank, index, chk_entry));
  endtask

  // Fill a whole bank through TABLE_DATA
  task automatic fill_bank(input int bank);
    wr(`ANG_REG_TBL_ADDR, bank ? TABLE_BANK1 : 32'h0);
    for (int i = 0; i < CHANNELS; i++) wr(`ANG_REG_TBL_DATA, $urandom);
    wr(`ANG_REG_TBL_ADDR, (bank ? TABLE_BANK1 : 32'h0) | TABLE_COEF);
    for (int i = 0; i < COEFS; i++) wr(`ANG_REG_TBL_DATA, $urandom);
  endtask

  // Tests

  // Every register after reset, then writes and read-back of every
  // read-write register and refused writes of the read-only ones
  task automatic test_registers();
    logic [15:0] ro[$];
    for (int a = 0; a < 'h200; a += 4) if (is_read_only(a)) ro.push_back(a);
    $display("reset values and access types");
    check(ro.size() == 10, "ten read-only registers");
    rd_expect(`ANG_REG_ID, ID_VALUE, "ID");
    foreach (ro[i]) if (ro[i] != `ANG_REG_ID) rd_expect(ro[i], 32'h0, "read-only reset value");
    foreach (m_mask[a]) rd_expect(a, 32'h0, "read-write reset value");
    rd_expect(`ANG_REG_CTRL, 32'h0, "CTRL reads 0");
    rd_expect(`ANG_REG_IRQ_STATUS, 32'h0, "IRQ_STATUS reset value");
    check(irq === 1'b0 && head_valid === 1'b0 && abort_req === 1'b0, "outputs after reset");

    for (int pass = 0; pass < 3; pass++) begin
      foreach (m_mask[a]) begin
        logic [31:0] value = pass == 0 ? 32'hFFFF_FFFF : pass == 1 ? 32'h0 : $urandom;
        wr(a, value);
        rd_expect(a, value & m_mask[a], "read-back under the register's bits");
      end
    end
    foreach (ro[i]) begin
      wr_expect(ro[i], 32'hFFFF_FFFF, 1'b1, "write of a read-only register answers PSLVERR");
      rd(ro[i]);
    end
    wr(`ANG_REG_WATCHDOG, 32'h0);
    wr(`ANG_REG_TBL_ADDR, 32'h0);
    wr(`ANG_REG_IRQ_EN, 32'h0);
  endtask

  // Partial strobes refuse writes, and reads ignore the strobe
  task automatic test_strobes();
    logic [31:0] data;
    bit err;
    $display("partial strobes");
    foreach (m_mask[a]) begin
      wr(a, 32'h0000_0001 & m_mask[a]);
      for (int s = 0; s < 15; s++) begin
        access (1'b1, a, 32'hFFFF_FFFF, s[3:0], data, err);
        check(err, $sformatf("partial strobe %h to %h answers PSLVERR", s, a));
      end
      rd_expect(a, 32'h0000_0001 & m_mask[a], "register unchanged by partial strobes");
      access (1'b0, a, 32'h0, 4'h5, data, err);
      check(!err, "read with a strobe answers OKAY");
    end
    push_job(16'h0101, 1'b0);
    access (1'b1, `ANG_REG_CTRL, CTRL_ABORT | CTRL_PUSH, 4'h7, data, err);
    check(err && m_jobq.size() == 1, "CTRL with a partial strobe does nothing");
    access (1'b1, `ANG_REG_IRQ_STATUS, 32'h7, 4'h1, data, err);
    access (1'b1, `ANG_REG_TBL_DATA, 32'h1234, 4'h3, data, err);
    check(err, "TABLE_DATA partial strobe answers PSLVERR");
    rd_expect(`ANG_REG_TBL_ADDR, 32'h1, "INDEX stays after a refused TABLE_DATA write");
    wr(`ANG_REG_CTRL, CTRL_ABORT);
    foreach (m_mask[a]) wr(a, 32'h0);
  endtask

  // Addresses outside the map, including unaligned ones
  task automatic test_unmapped();
    logic [15:0] holes[$] = '{
        16'h0034,
        16'h0044,
        16'h0048,
        16'h00FC,
        16'h0124,
        16'h0140,
        16'h0200,
        16'h8000,
        16'hFFFC,
        16'h0001,
        16'h0002,
        16'h0003,
        16'h0105,
        16'h013E,
        16'h003D,
        16'h003F
    };
    $display("unmapped addresses");
    wr(`ANG_REG_JOB_SCALE, 32'h1234_5678);
    foreach (holes[i]) begin
      wr_expect(holes[i], 32'hFFFF_FFFF, 1'b1, $sformatf("write %h answers PSLVERR", holes[i]));
      rd(holes[i]);
    end
    for (int i = 0; i < 20; i++) begin
      logic [15:0] a = $urandom;
      if (!is_mapped(a)) begin
        wr_expect(a, $urandom, 1'b1, $sformatf("write %h answers PSLVERR", a));
        rd(a);
      end
    end
    rd_expect(`ANG_REG_JOB_SCALE, 32'h1234_5678, "no unmapped write reached a register");
    wr(`ANG_REG_JOB_SCALE, 32'h0);
  endtask

  // A full queue of jobs, the job words in order and the results
  task automatic test_job_queue();
    logic [31:0] data;
    bit err;
    ev_t e;
    $display("job queue");
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      wr(`ANG_REG_JOB_GRID, $urandom);
      wr(`ANG_REG_JOB_COMP, $urandom);
      wr(`ANG_REG_JOB_SCALE, $urandom);
      wr(`ANG_REG_JOB_THRESH, $urandom);
      wr(`ANG_REG_JOB_RHO1, $urandom);
      wr(`ANG_REG_JOB_RHO2, $urandom);
      wr(`ANG_REG_JOB_RHO3, $urandom);
      wr(`ANG_REG_RBASE_LO, $urandom);
      wr(`ANG_REG_RBASE_HI, $urandom);
      wr(`ANG_REG_SBASE_LO, $urandom);
      wr(`ANG_REG_SBASE_HI, $urandom);
      wr(`ANG_REG_ABASE_LO, $urandom);
      wr(`ANG_REG_ABASE_HI, $urandom);
      push_job(16'h1000 + j, j[0]);
      rd(`ANG_REG_STATUS);
    end
    wr_expect(`ANG_REG_CTRL, CTRL_PUSH, 1'b1, "PUSH to a full queue answers PSLVERR");
    check(m_jobq.size() == QUEUE_DEPTH, "queue unchanged by a refused PUSH");

    // Staging writes leave queued jobs alone
    wr(`ANG_REG_JOB_TAG, 32'hFFFF);
    wr(`ANG_REG_JOB_CTRL, 32'hFFFF_FFFF);

    // PUSH to a full queue in the cycle its head starts
    e = NO_EV;
    e.start = 1'b1;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_CTRL, CTRL_PUSH, 4'hF, data, err);
    check(err && m_jobq.size() == QUEUE_DEPTH - 1, "PUSH in the cycle the head starts is refused");
    rd(`ANG_REG_STATUS);
    end_job(`ANG_CODE_DONE, 13'd7, 7'h0);
    for (int j = 1; j < QUEUE_DEPTH; j++) begin
      start_job();
      rd(`ANG_REG_STATUS);
      end_job(j == 2 ? `ANG_CODE_ABORTED : `ANG_CODE_DONE, 13'(j * 100), 7'h0);
    end
    check(m_resq.size() == QUEUE_DEPTH && !head_valid, "a full result queue held");
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      rd(`ANG_REG_RES_TAG);
      check(rdata_unused[15:0] == 16'h1000 + j, "results in job order");
      rd(`ANG_REG_RES_STATUS);
      rd(`ANG_REG_RES_RECS);
      wr(`ANG_REG_CTRL, CTRL_POP);
    end
    rd_expect(`ANG_REG_RES_STATUS, 32'h0, "empty result queue reads 0");
    rd_expect(`ANG_REG_RES_TAG, 32'h0, "empty result tag reads 0");
    rd_expect(`ANG_REG_RES_RECS, 32'h0, "empty result count reads 0");
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
  endtask

  // CTRL combinations and their PSLVERR cases
  task automatic test_ctrl();
    logic [31:0] data;
    bit err;
    ev_t e;
    $display("CTRL combinations");
    wr_expect(`ANG_REG_CTRL, CTRL_POP, 1'b1, "POP of an empty result queue");
    wr_expect(`ANG_REG_CTRL, 32'h0, 1'b0, "CTRL write of 0");
    wr_expect(`ANG_REG_CTRL, CTRL_RESUME, 1'b0, "RESUME alone");
    wr_expect(`ANG_REG_CTRL, 32'hFFFF_FFF0, 1'b0, "CTRL unused bits");

    // ABORT with no job running empties the queue
    push_job(16'h2001, 1'b0);
    push_job(16'h2002, 1'b1);
    wr_expect(`ANG_REG_CTRL, CTRL_ABORT, 1'b0, "ABORT with no job running");
    check(m_jobq.size() == 0 && m_resq.size() == 0, "ABORT empties the queue, no result");
    rd_expect(`ANG_REG_STATUS, 32'h0, "STATUS after ABORT");

    // ABORT and PUSH in one write, also with a full queue
    for (int j = 0; j < QUEUE_DEPTH; j++) push_job(16'h2010 + j, 1'b0);
    stage_job(16'h2020, 1'b1);
    wr_expect(`ANG_REG_CTRL, CTRL_ABORT | CTRL_PUSH, 1'b0, "ABORT and PUSH on a full queue");
    check(m_jobq.size() == 1, "queue holds the new job alone");
    idle(2);
    start_job();

    // PUSH and POP refused together, ABORT of the running job
    for (int j = 0; j < QUEUE_DEPTH; j++) push_job(16'h2030 + j, 1'b0);
    wr_expect(`ANG_REG_CTRL, CTRL_PUSH | CTRL_POP, 1'b1, "PUSH full and POP empty");
    wr_expect(`ANG_REG_CTRL, CTRL_ABORT | CTRL_RESUME | CTRL_POP, 1'b1,
              "ABORT with a refused POP still aborts");
    check(m_jobq.size() == 0, "refused POP left ABORT in effect");
    end_job(`ANG_CODE_ABORTED, 13'd3, 7'h0);

    // A POP refused with a PUSH accepted, then POP with PUSH refused
    stage_job(16'h2040, 1'b0);
    wr(`ANG_REG_CTRL, CTRL_POP);
    wr_expect(`ANG_REG_CTRL, CTRL_POP | CTRL_PUSH, 1'b1, "POP empty with a PUSH");
    check(m_jobq.size() == 1, "PUSH took effect beside a refused POP");
    start_job();
    end_job(`ANG_CODE_DONE, 13'd1, 7'h0);
    for (int j = 0; j < QUEUE_DEPTH; j++) push_job(16'h2050 + j, 1'b0);
    wr_expect(`ANG_REG_CTRL, CTRL_POP | CTRL_PUSH, 1'b1, "POP with a PUSH to a full queue");
    check(m_resq.size() == 0, "POP took effect beside a refused PUSH");

    // ABORT in the cycle a job starts: the job runs and is aborted
    e = NO_EV;
    e.start = 1'b1;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_CTRL, CTRL_ABORT, 4'hF, data, err);
    check(!err && m_jobq.size() == 0 && m_running, "ABORT in the start cycle");
    end_job(`ANG_CODE_ABORTED, 13'd0, 7'h0);

    // POP of an empty result queue in the cycle a result arrives
    wr(`ANG_REG_CTRL, CTRL_POP);
    push_job(16'h2060, 1'b1);
    start_job();
    e = NO_EV;
    e.fin = 1'b1;
    e.code = `ANG_CODE_DONE;
    e.records = 13'd4096;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_CTRL, CTRL_POP, 4'hF, data, err);
    check(err && m_resq.size() == 1, "POP in the cycle a result arrives is refused");

    // A read in the cycle an event updates it shows the state before
    push_job(16'h2061, 1'b0);
    e = NO_EV;
    e.start = 1'b1;
    hook_event = e;
    hook_at = -1;
    access (1'b0, `ANG_REG_STATUS, 32'h0, 4'h0, data, err);
    check(data[STATUS_JOBQ_LSB+:QCOUNT_W] == 1 && !data[0], "STATUS read in the start cycle");
    wr(`ANG_REG_CTRL, CTRL_POP);
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
    e = NO_EV;
    e.fin = 1'b1;
    e.code = `ANG_CODE_DONE;
    hook_event = e;
    hook_at = -1;
    access (1'b0, `ANG_REG_RES_STATUS, 32'h0, 4'h0, data, err);
    check(data == 32'h0, "RESULT_STATUS read in the cycle a result arrives");
    wr(`ANG_REG_CTRL, CTRL_POP);
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
  endtask

  // Halt and the result queue limit keep the head from starting
  task automatic test_start_rules();
    logic [2:0] codes[5] = '{
        `ANG_CODE_CONFIG,
        `ANG_CODE_BUS,
        `ANG_CODE_TIMEOUT,
        `ANG_CODE_ABORTED,
        (`ANG_CODE_DONE)
    };
    $display("job start rules");
    foreach (codes[i]) begin
      push_job(16'h3000 + i, 1'b0);
      push_job(16'h3100 + i, 1'b1);
      start_job();
      end_job(codes[i], 13'd5, codes[i] == `ANG_CODE_CONFIG ? 7'h55 : 7'h0);
      idle(2);
      rd(`ANG_REG_STATUS);
      rd(`ANG_REG_CFG_ERR);
      if (i < 3) begin
        check(m_halted && !head_valid, "CONFIG, BUS and TIMEOUT halt the queue");
        wr(`ANG_REG_CTRL, CTRL_RESUME);
      end
      check(head_valid, "queue runs again");
      start_job();
      end_job(`ANG_CODE_DONE, 13'd9, 7'h0);
      rd(`ANG_REG_CFG_ERR);
      wr(`ANG_REG_CTRL, CTRL_POP);
      wr(`ANG_REG_CTRL, CTRL_POP);
    end

    // With the result queue full the head waits for a POP
    for (int j = 0; j < QUEUE_DEPTH; j++) begin
      push_job(16'h3200 + j, 1'b0);
      start_job();
      end_job(`ANG_CODE_DONE, 13'(j), 7'h0);
    end
    push_job(16'h3300, 1'b1);
    idle(3);
    check(!head_valid, "no start with a full result queue");
    wr(`ANG_REG_CTRL, CTRL_POP);
    check(head_valid, "start after a POP");
    start_job();
    end_job(`ANG_CODE_DONE, 13'd1, 7'h0);
    for (int j = 0; j < QUEUE_DEPTH; j++) wr(`ANG_REG_CTRL, CTRL_POP);
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
  endtask

  // Interrupt causes, the level output and W1C against a same-cycle event
  task automatic test_irq();
    logic [31:0] data;
    bit err;
    ev_t e;
    $display("interrupts");
    wr(`ANG_REG_IRQ_EN, 32'h7);
    push_job(16'h4000, 1'b0);
    start_job();
    e = NO_EV;
    e.wd = 1'b1;
    ctl_cycle(e);
    idle(2);
    check(irq === 1'b1, "TIMEOUT raises irq");
    end_job(`ANG_CODE_TIMEOUT, 13'd2, 7'h0);
    rd(`ANG_REG_IRQ_STATUS);
    wr(`ANG_REG_IRQ_STATUS, 32'h5);
    idle(2);
    check(irq === 1'b0, "irq low once the causes are cleared");
    wr(`ANG_REG_CTRL, CTRL_RESUME | CTRL_POP);

    // Each cause alone against each enable
    for (int c = 0; c < 3; c++) begin
      wr(`ANG_REG_IRQ_EN, 32'h1 << c);
      push_job(16'h4010 + c, 1'b1);
      start_job();
      if (c == 2) begin
        e = NO_EV;
        e.wd = 1'b1;
        ctl_cycle(e);
      end
      end_job(c == 1 ? `ANG_CODE_BUS : `ANG_CODE_DONE, 13'd1, 7'h0);
      idle(3);
      wr(`ANG_REG_IRQ_EN, 32'h0);
      idle(2);
      wr(`ANG_REG_IRQ_EN, 32'h7);
      wr(`ANG_REG_IRQ_STATUS, 32'h7);
      wr(`ANG_REG_CTRL, CTRL_RESUME | CTRL_POP);
    end

    // W1C in the cycle the same cause is set leaves it set
    push_job(16'h4020, 1'b0);
    start_job();
    e = NO_EV;
    e.wd = 1'b1;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_IRQ_STATUS, 32'h7, 4'hF, data, err);
    check(m_irq_status == 3'b100, "TIMEOUT stays set beside its W1C");
    rd(`ANG_REG_IRQ_STATUS);
    e = NO_EV;
    e.fin = 1'b1;
    e.code = `ANG_CODE_CONFIG;
    e.cfg = 7'h7F;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_IRQ_STATUS, 32'h7, 4'hF, data, err);
    check(m_irq_status == 3'b011, "JOB_END and ERROR stay set beside their W1C");
    rd(`ANG_REG_IRQ_STATUS);
    rd(`ANG_REG_CFG_ERR);
    idle(2);
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
    wr(`ANG_REG_IRQ_EN, 32'h0);
    wr(`ANG_REG_CTRL, CTRL_RESUME | CTRL_POP);
  endtask

  // First error of a job, the read one when both come, cleared at start
  task automatic test_errors();
    ev_t e;
    $display("error capture");
    push_job(16'h5000, 1'b0);
    start_job();
    rd(`ANG_REG_ERR_INFO);
    e = NO_EV;
    e.rd_err = 1'b1;
    e.rd_resp = 2'd2;
    e.rd_addr = 40'hA5_1234_5678;
    e.rd_source = 3'd1;
    e.wr_err = 1'b1;
    e.wr_resp = 2'd3;
    e.wr_addr = 40'h5A_8765_4321;
    e.wr_source = 3'd3;
    ctl_cycle(e);
    e.rd_err = 1'b0;
    ctl_cycle(e);
    rd(`ANG_REG_ERR_INFO);
    rd(`ANG_REG_ERR_LO);
    rd(`ANG_REG_ERR_HI);
    check(m_err_source == 3'd1 && m_err_resp == 2'd2, "read error wins");
    end_job(`ANG_CODE_BUS, 13'd11, 7'h0);
    rd(`ANG_REG_ERR_INFO);

    // A write error alone, after a start that clears the capture
    wr(`ANG_REG_CTRL, CTRL_RESUME | CTRL_POP);
    push_job(16'h5001, 1'b1);
    start_job();
    rd(`ANG_REG_ERR_INFO);
    rd(`ANG_REG_ERR_LO);
    e = NO_EV;
    e.wr_err = 1'b1;
    e.wr_resp = 2'd1;
    e.wr_addr = 40'hFF_FFFF_FFE0;
    e.wr_source = 3'd3;
    ctl_cycle(e);
    e.wr_err  = 1'b0;
    e.rd_err  = 1'b1;
    e.rd_resp = 2'd3;
    e.rd_addr = 40'h1;
    ctl_cycle(e);
    rd(`ANG_REG_ERR_INFO);
    rd(`ANG_REG_ERR_LO);
    rd(`ANG_REG_ERR_HI);
    end_job(`ANG_CODE_ABORTED, 13'd0, 7'h0);
    wr(`ANG_REG_CTRL, CTRL_POP);

    // Status inputs
    for (int i = 0; i < 4; i++) begin
      rd_outstanding = $urandom;
      wr_outstanding = $urandom;
      ctl_checking   = $urandom;
      ctl_unwinding  = $urandom;
      rd(`ANG_REG_OUTST);
      rd(`ANG_REG_STATUS);
    end
    rd_outstanding = '0;
    wr_outstanding = '0;
    ctl_checking   = 1'b0;
    ctl_unwinding  = 1'b0;
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
  endtask

  // TABLE_DATA to both banks and kinds, index increment and wrap, read-back
  task automatic test_tables();
    logic [31:0] data;
    bit err;
    $display("table banks");
    fill_bank(0);
    fill_bank(1);
    for (int b = 0; b < 2; b++) begin
      wr(`ANG_REG_TBL_ADDR, b ? TABLE_BANK1 : 32'h0);
      for (int i = 0; i < CHANNELS; i++) rd(`ANG_REG_TBL_DATA);
      rd_expect(`ANG_REG_TBL_ADDR, b ? TABLE_BANK1 : 32'h0, "channel INDEX wrapped to 0");
      wr(`ANG_REG_TBL_ADDR, (b ? TABLE_BANK1 : 32'h0) | TABLE_COEF);
      for (int i = 0; i < COEFS; i++) rd(`ANG_REG_TBL_DATA);
      rd_expect(`ANG_REG_TBL_ADDR, (b ? TABLE_BANK1 : 32'h0) | TABLE_COEF,
                "coefficient INDEX wrapped to 0");
    end

    // Wrap in mid-stream, and indices past the end
    wr(`ANG_REG_TBL_ADDR, 32'd190);
    for (int i = 0; i < 4; i++) wr(`ANG_REG_TBL_DATA, $urandom);
    rd_expect(`ANG_REG_TBL_ADDR, 32'd2, "channel index 190 plus four");
    wr(`ANG_REG_TBL_ADDR, TABLE_BANK1 | TABLE_COEF | 32'd766);
    for (int i = 0; i < 3; i++) rd(`ANG_REG_TBL_DATA);
    rd_expect(`ANG_REG_TBL_ADDR, TABLE_BANK1 | TABLE_COEF | 32'd1, "coefficient 766 plus three");
    foreach (m_chan[b, i])
      if (i < 4 || i > 188) begin
        wr(`ANG_REG_TBL_ADDR, (b ? TABLE_BANK1 : 32'h0) | i);
        rd(`ANG_REG_TBL_DATA);
      end
    wr(`ANG_REG_TBL_ADDR, 32'd192);
    wr_expect(`ANG_REG_TBL_DATA, 32'h1, 1'b1, "channel index 192 answers PSLVERR");
    rd(`ANG_REG_TBL_DATA);
    wr(`ANG_REG_TBL_ADDR, TABLE_BANK1 | 32'd1023);
    rd(`ANG_REG_TBL_DATA);
    wr(`ANG_REG_TBL_ADDR, TABLE_COEF | 32'd768);
    wr_expect(`ANG_REG_TBL_DATA, 32'h1, 1'b1, "coefficient index 768 answers PSLVERR");
    wr(`ANG_REG_TBL_ADDR, TABLE_COEF | 32'd1023);
    rd(`ANG_REG_TBL_DATA);
    rd_expect(`ANG_REG_TBL_ADDR, TABLE_COEF | 32'd1023, "INDEX stays on a refused access");
    access (1'b1, `ANG_REG_TBL_ADDR, 32'hFFFF_FFFF, 4'hF, data, err);
    rd_expect(`ANG_REG_TBL_ADDR, TABLE_ADDR_MASK, "TABLE_ADDR bits");
  endtask

  // Banks in use: running job, queued job, the cycle a job ends, a PUSH that
  // names the bank, and the readers of one bank beside APB on the other
  task automatic table_access_on(input int bank, input int kind, input int index);
    wr(`ANG_REG_TBL_ADDR, (bank ? TABLE_BANK1 : 32'h0) | (kind ? TABLE_COEF : 32'h0) | index);
  endtask

  task automatic test_banks_in_use();
    logic [31:0] data;
    bit err;
    ev_t e;
    $display("banks in use");
    push_job(16'h6000, 1'b0);
    for (int k = 0; k < 2; k++) begin
      table_access_on(0, k, 5);
      wr_expect(`ANG_REG_TBL_DATA, 32'h1, 1'b1, "write to a queued job's bank");
      rd(`ANG_REG_TBL_DATA);
      rd_expect(`ANG_REG_TBL_ADDR, k ? TABLE_COEF | 32'd5 : 32'd5, "INDEX stays");
    end
    start_job();
    for (int k = 0; k < 2; k++) begin
      table_access_on(0, k, 7);
      wr_expect(`ANG_REG_TBL_DATA, 32'h1, 1'b1, "write to the running job's bank");
      rd(`ANG_REG_TBL_DATA);
      table_access_on(1, k, 7);
      wr_expect(`ANG_REG_TBL_DATA, $urandom, 1'b0, "write to the other bank");
      rd(`ANG_REG_TBL_DATA);
    end
    rd(`ANG_REG_STATUS);

    // Readers on bank 0 beside APB traffic on bank 1
    reader_checks = 0;
    fork
      begin
        run_readers(0, 200, 1'b1);
        run_readers(0, 600, 1'b0);
      end
      begin
        for (int i = 0; i < 60; i++) begin
          table_access_on(1, i % 2, $urandom_range(0, 191));
          if ($urandom_range(0, 1)) wr(`ANG_REG_TBL_DATA, $urandom);
          else rd(`ANG_REG_TBL_DATA);
        end
      end
    join
    check(reader_checks > 500, $sformatf("%0d table reads checked", reader_checks));

    // A PUSH that names bank 1 takes it at once
    push_job(16'h6001, 1'b1);
    table_access_on(1, 1, 9);
    wr_expect(`ANG_REG_TBL_DATA, 32'h1, 1'b1, "write after a PUSH naming the bank");
    rd(`ANG_REG_STATUS);

    // Access in the cycle the job holding bank 0 ends
    wr(`ANG_REG_CTRL, CTRL_ABORT);
    table_access_on(0, 0, 11);
    e = NO_EV;
    e.fin = 1'b1;
    e.code = `ANG_CODE_ABORTED;
    hook_event = e;
    hook_at = -1;
    access (1'b1, `ANG_REG_TBL_DATA, 32'h8000_0001, 4'hF, data, err);
    check(err, "write in the cycle the job ends");
    rd_expect(`ANG_REG_TBL_ADDR, 32'd11, "INDEX stays");
    wr(`ANG_REG_CTRL, CTRL_POP);

    // Read refused in the cycle the job ends, and a read and a write that
    // complete after a job end in their first wait state
    push_job(16'h6002, 1'b0);
    start_job();
    hook_event = e;
    hook_at = -1;
    access (1'b0, `ANG_REG_TBL_DATA, 32'h0, 4'h0, data, err);
    check(err && last_waits == 1, "read in the cycle the job ends");
    wr(`ANG_REG_CTRL, CTRL_POP);
    push_job(16'h6003, 1'b0);
    start_job();
    hook_event = e;
    hook_at = 1;
    access (1'b1, `ANG_REG_TBL_DATA, 32'h0007_0505, 4'hF, data, err);
    check(!err, "write after the job ended in its wait state");
    wr(`ANG_REG_CTRL, CTRL_POP);
    push_job(16'h6004, 1'b0);
    start_job();
    table_access_on(0, 0, 11);
    hook_event = e;
    hook_at = 1;
    access (1'b0, `ANG_REG_TBL_DATA, 32'h0, 4'h0, data, err);
    check(!err && data == 32'h0007_0505 && last_waits == 2,
          "read after the job ended in its wait state");
    wr(`ANG_REG_CTRL, CTRL_POP);

    // Queued jobs on both banks with different grids
    wr(`ANG_REG_JOB_GRID, 32'h0000_0034);
    push_job(16'h6005, 1'b0);
    wr(`ANG_REG_JOB_GRID, 32'h0000_0007);
    push_job(16'h6006, 1'b1);
    rd(`ANG_REG_STATUS);
    start_job();
    run_readers(0, 100, 1'b0);
    end_job(`ANG_CODE_DONE, 13'd1, 7'h0);
    table_access_on(0, 1, 0);
    wr_expect(`ANG_REG_TBL_DATA, 32'hCAFE_F00D, 1'b0, "bank 0 free again");
    start_job_reading(17);
    run_readers(1, 100, 1'b1);
    end_job(`ANG_CODE_DONE, 13'd1, 7'h0);
    rd(`ANG_REG_STATUS);
    wr(`ANG_REG_CTRL, CTRL_POP);
    wr(`ANG_REG_CTRL, CTRL_POP);
    wr(`ANG_REG_IRQ_STATUS, 32'h7);
  endtask

  // Random accesses with sequencer events in random cycles of them, every
  // answer checked against the scoreboard
  task automatic test_random(input int accesses);
    logic [15:0] map[$];
    logic [31:0] data;
    bit err;
    int starts = 0;
    int ends = 0;
    int refused = 0;
    int table_done = 0;
    $display("random traffic");
    foreach (m_mask[a]) map.push_back(a);
    map.push_back(`ANG_REG_ID);
    map.push_back(`ANG_REG_STATUS);
    map.push_back(`ANG_REG_IRQ_STATUS);
    map.push_back(`ANG_REG_ERR_INFO);
    map.push_back(`ANG_REG_ERR_LO);
    map.push_back(`ANG_REG_ERR_HI);
    map.push_back(`ANG_REG_OUTST);
    map.push_back(`ANG_REG_RES_TAG);
    map.push_back(`ANG_REG_RES_STATUS);
    map.push_back(`ANG_REG_RES_RECS);
    map.push_back(`ANG_REG_CFG_ERR);
    for (int n = 0; n < accesses; n++) begin
      ev_t e = NO_EV;
      logic [15:0] a;
      logic [31:0] d = $urandom;
      logic [3:0] strobe = ($urandom_range(0, 9) == 0) ? 4'($urandom) : 4'hF;
      bit w = $urandom_range(0, 1);
      int pick = $urandom_range(0, 99);
      if (pick < 25) begin
        a = `ANG_REG_CTRL;
        d = $urandom_range(0, 15);
        if ($urandom_range(0, 3) != 0) d[1] = 1'b0;
        if ($urandom_range(0, 2) != 0) d[0] = 1'b0;
        w = 1'b1;
      end else if (pick < 45) begin
        a = `ANG_REG_TBL_DATA;
      end else if (pick < 50) begin
        a = `ANG_REG_TBL_ADDR;
        d = '0;
        d[12] = $urandom_range(0, 1);
        d[13] = $urandom_range(0, 1);
        d[9:0] = $urandom_range(0, d[12] ? COEFS + 7 : CHANNELS + 7);
      end else if (pick < 52) begin
        a = $urandom & 16'h01FF;
      end else begin
        a = map[$urandom_range(0, map.size()-1)];
      end
      if (a == `ANG_REG_JOB_CTRL) d[12:0] = $urandom_range(1, 4096);
      if (m_running) begin
        e.fin = ($urandom_range(0, 5) == 0);
        e.code = $urandom_range(1, 5);
        e.records = $urandom;
        e.cfg = (e.code == `ANG_CODE_CONFIG) ? 7'($urandom) : 7'h0;
        e.wd = ($urandom_range(0, 15) == 0);
        e.rd_err = ($urandom_range(0, 7) == 0);
        e.wr_err = ($urandom_range(0, 7) == 0);
        e.rd_resp = $urandom_range(1, 3);
        e.wr_resp = $urandom_range(1, 3);
        e.rd_addr = {$urandom, $urandom};
        e.wr_addr = {$urandom, $urandom};
        e.rd_source = $urandom_range(0, 1);
        e.wr_source = 3'd3;
      end else begin
        e.start = model_head_valid() && $urandom_range(0, 1);
      end
      ctl_checking = $urandom;
      ctl_unwinding = $urandom;
      rd_outstanding = $urandom;
      wr_outstanding = $urandom;
      hook_event = e;
      hook_at = ($urandom_range(0, 2) == 0) ? 1 : -1;
      access (w, a, d, strobe, data, err);
      starts += e.start;
      ends += e.fin;
      refused += err;
      table_done += (a == `ANG_REG_TBL_DATA) && !err;
    end
    $display("%0d starts, %0d ends, %0d refused, %0d TABLE_DATA accesses", starts, ends, refused,
             table_done);
    check(starts > 100 && ends > 100 && table_done > 100, "random traffic reached its cases");
    ctl_checking   = 1'b0;
    ctl_unwinding  = 1'b0;
    rd_outstanding = '0;
    wr_outstanding = '0;
    do_reset(2);
  endtask

  // Reset in mid-traffic, and accesses in the first cycle after reset
  task automatic test_reset();
    $display("reset in mid-traffic and the first cycle after reset");
    wr(`ANG_REG_IRQ_EN, 32'h7);
    wr(`ANG_REG_WATCHDOG, 32'h1234);
    // The third push waits for the first start, so a two-entry queue takes it
    push_job(16'h7000, 1'b1);
    push_job(16'h7001, 1'b0);
    start_job();
    push_job(16'h7002, 1'b1);
    end_job(`ANG_CODE_CONFIG, 13'd0, 7'h3);
    wr(`ANG_REG_CTRL, CTRL_RESUME);
    start_job();
    table_access_on(0, 1, 3);
    idle(2);
    check(irq === 1'b1 && m_running && m_jobq.size() == 1 && m_resq.size() == 1,
          "state before reset");

    // Reset asserted in the wait state of a table read
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = `ANG_REG_TBL_DATA;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b0, "table read waits");
    @(negedge clk);
    rst_n = 1'b0;
    model_reset();
    #1;
    check(pready === 1'b0, "PREADY low as soon as reset is asserted");
    repeat (3) begin
      @(negedge clk);
      #1;
      check(pready === 1'b0 && irq === 1'b0, "PREADY and irq low in reset");
    end

    // Reset asserted in the access phase of a register read
    rst_n = 1'b1;
    paddr = `ANG_REG_ID;
    #1;
    check(pready === 1'b1, "register read answers outside reset");
    rst_n = 1'b0;
    #1;
    check(pready === 1'b0, "PREADY drops with reset, before any clock edge");
    psel = 1'b0;
    penable = 1'b0;

    // Setup phase in the first cycle after reset
    @(negedge clk);
    rst_n  = 1'b1;
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = `ANG_REG_ID;
    @(negedge clk);
    penable = 1'b1;
    #1;
    check(pready === 1'b1 && pslverr === 1'b0 && prdata === ID_VALUE, "ID right after reset");
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
    rd(`ANG_REG_STATUS);
    foreach (m_mask[a]) rd(a);
    rd(`ANG_REG_IRQ_STATUS);
    rd(`ANG_REG_CFG_ERR);
    rd(`ANG_REG_RES_STATUS);
    check(!head_valid && !irq, "no job and no interrupt after reset");

    // A table write and a CTRL write in the first cycle after reset
    reset_until_access(2);
    wr(`ANG_REG_TBL_ADDR, TABLE_BANK1 | 32'd4);
    reset_until_access(2);
    access (1'b1, `ANG_REG_TBL_DATA, 32'h8001_0203, 4'hF, rdata_unused, err_unused);
    check(!err_unused, "TABLE_DATA write right after reset");
    rd(`ANG_REG_TBL_ADDR);
    wr(`ANG_REG_TBL_ADDR, 32'h0);
    rd(`ANG_REG_TBL_DATA);
    reset_until_access(3);
    rd(`ANG_REG_TBL_DATA);
    stage_job(16'h7003, 1'b0);
    reset_until_access(1);
    wr(`ANG_REG_CTRL, CTRL_PUSH);
    check(head_valid, "PUSH right after reset");
    do_reset(1);
  endtask

  initial begin
    build_masks();
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // The counts must fit their STATUS fields
    check(STATUS_JOBQ_LSB + QCOUNT_W <= STATUS_RESQ_LSB, "job queue count fits STATUS");
    check(STATUS_RESQ_LSB + QCOUNT_W <= STATUS_BANK_LSB, "result queue count fits STATUS");

    test_registers();
    test_strobes();
    test_unmapped();
    test_job_queue();
    test_ctrl();
    test_start_rules();
    test_irq();
    test_errors();
    test_tables();
    test_banks_in_use();
    test_random(4000);
    test_reset();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "angle register file test failed");
    $finish;
  end

  initial begin
    repeat (400000) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "angle register file test timed out");
  end

endmodule
