// Register file of the angle block
//
// We keep the staged job words, the job queue, the running job's bank and tag,
// and the two table banks. TABLE_DATA only reaches a bank that neither the
// running job nor a queued job names. The APB rules, the control registers and
// the result queue are in anm_apb_front, shared with anm_regs.

`include "anm_angle_defs.vh"

module anm_angle_regs (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ANM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`ANM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`ANM_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`ANM_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    output wire irq,

    // Job queue head and the running job
    output wire                    head_valid,
    output wire [  `ANG_JOB_W-1:0] head_job,
    input  wire                    job_start,
    output wire [            31:0] wd_budget,
    output wire                    abort_req,
    input  wire                    job_end,
    input  wire [ `ANG_CODE_W-1:0] end_code,
    input  wire [`ANG_COUNT_W-1:0] end_records,
    input  wire [  `ANG_CFG_W-1:0] end_cfg,
    input  wire                    wd_expire,
    input  wire                    ctl_checking,
    input  wire                    ctl_unwinding,

    // AXI status
    input wire                      rd_err_valid,
    input wire [               1:0] rd_err_resp,
    input wire [   `ANM_ADDR_W-1:0] rd_err_addr,
    input wire [`ANM_ERR_SRC_W-1:0] rd_err_source,
    input wire                      wr_err_valid,
    input wire [               1:0] wr_err_resp,
    input wire [   `ANM_ADDR_W-1:0] wr_err_addr,
    input wire [`ANM_ERR_SRC_W-1:0] wr_err_source,
    input wire [   `ANM_OUTS_W-1:0] rd_outstanding,
    input wire [   `ANM_OUTS_W-1:0] wr_outstanding,

    // Table reads of the running job's bank
    input  wire                       chk_en,
    input  wire [      `ANG_CH_W-1:0] chk_index,
    output wire [    `ANG_CHAN_W-1:0] chk_entry,
    input  wire                       cal_chan_en,
    input  wire [      `ANG_CH_W-1:0] cal_chan_index,
    output wire [    `ANG_CHAN_W-1:0] cal_chan_entry,
    input  wire                       cal_coef_en,
    input  wire [`ANG_COEF_IDX_W-1:0] cal_coef_index,
    output wire [  2*`ANG_COEF_W-1:0] cal_coef
);

  localparam DATA_W = `ANM_APB_DATA_W;
  localparam ADDR_HI_W = `ANM_ADDR_W - 32;
  localparam QUEUE_DEPTH = `ANG_QUEUE_DEPTH;
  localparam QPTR_W = $clog2(QUEUE_DEPTH);
  localparam QCOUNT_W = QPTR_W + 1;
  localparam BANKS = 2;
  localparam COEF_W = 2 * `ANG_COEF_W;

  // STATUS
  localparam STATUS_BUSY = 0;
  localparam STATUS_HALTED = 1;
  localparam STATUS_CHECKING = 2;
  localparam STATUS_UNWINDING = 3;
  localparam STATUS_JOBQ_LSB = 4;
  localparam STATUS_RESQ_LSB = 8;
  localparam STATUS_BANK_USE_LSB = 12;

  // RESULT_STATUS
  localparam RESULT_VALID = 31;

  // TABLE_ADDR
  localparam TABLE_INDEX_W = `ANG_COEF_IDX_W;
  localparam TABLE_KIND = 12;
  localparam TABLE_BANK = 13;
  localparam [TABLE_INDEX_W-1:0] LAST_CHANNEL = `ANG_CHANNELS - 1;
  localparam [TABLE_INDEX_W-1:0] LAST_COEF = `ANG_COEFS - 1;
  localparam [TABLE_INDEX_W-1:0] CHANNEL_LIMIT = `ANG_CHANNELS;
  localparam [TABLE_INDEX_W-1:0] COEF_LIMIT = `ANG_COEFS;

  // Channel entry as seen in TABLE_DATA
  localparam ENTRY_APOS_LSB = 0;
  localparam ENTRY_EPOS_LSB = 8;
  localparam ENTRY_SLOT_LSB = 16;
  localparam ENTRY_EN = 31;

  // Staging register fields
  localparam JOB_LOOKS_W = 3;
  localparam JOB_SLOTS_W = 5;
  localparam TAG_W = 16;
  localparam JC_COUNT_LSB = 0;
  localparam JC_LOOKS_LSB = 16;
  localparam JC_MASK_LSB = 20;
  localparam JC_STAGGER = 24;
  localparam JC_BANK = 25;
  localparam JC_COMP = 26;
  localparam JG_NA_LSB = 0;
  localparam JG_NE_LSB = 4;
  localparam JP_SLOTS_LSB = 0;
  localparam JP_DSIZE_LSB = 16;

  // Result entry {code, records, tag}
  localparam RES_TAG_LSB = 0;
  localparam RES_RECORDS_LSB = RES_TAG_LSB + TAG_W;
  localparam RES_CODE_LSB = RES_RECORDS_LSB + `ANG_COUNT_W;
  localparam RESULT_W = RES_CODE_LSB + `ANG_CODE_W;

  // TABLE_DATA access phases
  localparam TABLE_W = 2;
  localparam [TABLE_W-1:0] TABLE_IDLE = 2'd0;
  localparam [TABLE_W-1:0] TABLE_DECIDE = 2'd1;
  localparam [TABLE_W-1:0] TABLE_READ = 2'd2;

  // Registers
  reg [`ANG_JOB_W-1:0] staging_reg;
  reg [`ANG_JOB_W-1:0] staging_next;
  reg [`ANG_JOB_W-1:0] jobq_mem[0:QUEUE_DEPTH-1];
  reg running_reg;
  reg running_bank_reg;
  reg [TAG_W-1:0] running_tag_reg;
  reg [TABLE_INDEX_W-1:0] table_index_reg;
  reg table_kind_reg;
  reg table_bank_reg;
  reg [TABLE_W-1:0] table_state_reg;
  reg [TABLE_W-1:0] table_state_next;
  reg chan_read_bank_reg;
  reg coef_read_bank_reg;
  reg [COEF_W-1:0] cal_coef_reg;

  // Front end outputs
  wire full_strobe;
  wire reg_write;
  wire job_taken;
  wire job_ready;
  wire jobq_push;
  wire [QPTR_W-1:0] jobq_wr_ptr;
  wire [QPTR_W-1:0] jobq_rd_ptr;
  wire [QCOUNT_W-1:0] jobq_count;
  wire [QCOUNT_W-1:0] resq_count;
  wire [RESULT_W-1:0] result_head;
  wire halted;
  // TABLE_DATA steps by its own access phases, so apb_done goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire apb_done;
  /* verilator lint_on UNUSEDSIGNAL */

  // Address decode
  wire [`ANM_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire sel_id = (addr == `ANG_REG_ID);
  wire sel_status = (addr == `ANG_REG_STATUS);
  wire sel_res_tag = (addr == `ANG_REG_RES_TAG);
  wire sel_res_status = (addr == `ANG_REG_RES_STATUS);
  wire sel_res_records = (addr == `ANG_REG_RES_RECS);
  wire sel_table_addr = (addr == `ANG_REG_TBL_ADDR);
  wire sel_table_data = (addr == `ANG_REG_TBL_DATA);
  wire sel_job_ctrl = (addr == `ANG_REG_JOB_CTRL);
  wire sel_job_grid = (addr == `ANG_REG_JOB_GRID);
  wire sel_job_comp = (addr == `ANG_REG_JOB_COMP);
  wire sel_job_scale = (addr == `ANG_REG_JOB_SCALE);
  wire sel_job_thresh = (addr == `ANG_REG_JOB_THRESH);
  wire sel_job_tag = (addr == `ANG_REG_JOB_TAG);
  wire sel_job_rho1 = (addr == `ANG_REG_JOB_RHO1);
  wire sel_job_rho2 = (addr == `ANG_REG_JOB_RHO2);
  wire sel_job_rho3 = (addr == `ANG_REG_JOB_RHO3);
  wire sel_rbase_lo = (addr == `ANG_REG_RBASE_LO);
  wire sel_rbase_hi = (addr == `ANG_REG_RBASE_HI);
  wire sel_sbase_lo = (addr == `ANG_REG_SBASE_LO);
  wire sel_sbase_hi = (addr == `ANG_REG_SBASE_HI);
  wire sel_abase_lo = (addr == `ANG_REG_ABASE_LO);
  wire sel_abase_hi = (addr == `ANG_REG_ABASE_HI);

  wire sel_read_only = sel_id || sel_status || sel_res_tag || sel_res_status || sel_res_records;
  wire sel_staging = sel_job_ctrl || sel_job_grid || sel_job_comp || sel_job_scale ||
      sel_job_thresh || sel_job_tag || sel_job_rho1 || sel_job_rho2 || sel_job_rho3 ||
      sel_rbase_lo || sel_rbase_hi || sel_sbase_lo || sel_sbase_hi || sel_abase_lo ||
      sel_abase_hi;
  wire sel_writable = sel_table_addr || sel_table_data || sel_staging;

  wire [`ANG_JOB_W-1:0] head_word = jobq_mem[jobq_rd_ptr];

  // Banks named by the running job and the queued jobs
  wire [QUEUE_DEPTH*BANKS-1:0] slot_bank_use;
  wire [BANKS-1:0] running_bank_use = {
    running_reg && running_bank_reg, running_reg && !running_bank_reg
  };

  genvar s;
  generate
    for (s = 0; s < QUEUE_DEPTH; s = s + 1) begin : g_slot
      localparam [QPTR_W-1:0] SLOT = s;
      wire [QPTR_W-1:0] age = SLOT - jobq_rd_ptr;
      wire queued = ({1'b0, age} < jobq_count);
      wire bank = jobq_mem[s][`ANG_JOB_BANK];
      assign slot_bank_use[s*BANKS+:BANKS] = {queued && bank, queued && !bank};
    end
  endgenerate

  reg [BANKS-1:0] queued_bank_use;
  integer slot;

  always @(*) begin
    queued_bank_use = {BANKS{1'b0}};
    for (slot = 0; slot < QUEUE_DEPTH; slot = slot + 1) begin
      queued_bank_use = queued_bank_use | slot_bank_use[slot*BANKS+:BANKS];
    end
  end

  wire [BANKS-1:0] bank_use = running_bank_use | queued_bank_use;

  // TABLE_DATA waits one cycle, then decides on the bank state of the cycle
  // in which it completes. A refused access or a write completes there, and
  // a read completes in the next cycle with the RAM data.
  wire table_access = s_apb_psel && s_apb_penable && sel_table_data;
  wire table_index_ok = table_index_reg < (table_kind_reg ? COEF_LIMIT : CHANNEL_LIMIT);
  wire table_refused = bank_use[table_bank_reg] || !table_index_ok;
  wire table_deciding = table_access && (table_state_reg == TABLE_DECIDE);
  wire table_read_go = table_deciding && !s_apb_pwrite && !table_refused;
  wire table_write_go = table_deciding && s_apb_pwrite && full_strobe && !table_refused;
  wire table_reading = table_access && (table_state_reg == TABLE_READ);
  wire table_wait = table_access && ((table_state_reg == TABLE_IDLE) || table_read_go);
  wire table_step = table_write_go || table_reading;
  wire table_error = table_deciding && table_refused;

  always @(*) begin
    table_state_next = TABLE_IDLE;
    if (table_access) begin
      case (table_state_reg)
        TABLE_IDLE:   table_state_next = TABLE_DECIDE;
        TABLE_DECIDE: table_state_next = table_read_go ? TABLE_READ : TABLE_IDLE;
        default:      table_state_next = TABLE_IDLE;
      endcase
    end
  end

  // Table address and access phase
  wire [TABLE_INDEX_W-1:0] table_last = table_kind_reg ? LAST_COEF : LAST_CHANNEL;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_state_reg <= TABLE_IDLE;
      table_index_reg <= {TABLE_INDEX_W{1'b0}};
      table_kind_reg  <= 1'b0;
      table_bank_reg  <= 1'b0;
    end else begin
      table_state_reg <= table_state_next;
      if (reg_write && sel_table_addr) begin
        table_index_reg <= s_apb_pwdata[TABLE_INDEX_W-1:0];
        table_kind_reg  <= s_apb_pwdata[TABLE_KIND];
        table_bank_reg  <= s_apb_pwdata[TABLE_BANK];
      end else if (table_step) begin
        table_index_reg <= (table_index_reg == table_last) ? {TABLE_INDEX_W{1'b0}} :
            table_index_reg + 1'b1;
      end
    end
  end

  // Table banks. The readers drive the port of the running job's bank (the
  // head job's bank in the cycle it starts), and an APB access reaches only
  // a bank that no job holds, so the two never meet on one port.
  wire reader_bank = running_reg ? running_bank_reg : head_word[`ANG_JOB_BANK];
  wire reader_chan_en = chk_en || cal_chan_en;
  wire [`ANG_CH_W-1:0] reader_chan_index = chk_en ? chk_index : cal_chan_index;
  wire apb_table_go = table_read_go || table_write_go;

  wire [`ANG_CHAN_W-1:0] entry_wdata;
  assign entry_wdata[`ANG_CHAN_APOS] = s_apb_pwdata[ENTRY_APOS_LSB+:`ANG_AZ_W];
  assign entry_wdata[`ANG_CHAN_EPOS] = s_apb_pwdata[ENTRY_EPOS_LSB+:`ANG_EL_W];
  assign entry_wdata[`ANG_CHAN_SLOT] = s_apb_pwdata[ENTRY_SLOT_LSB+:`ANG_SLOT_W];
  assign entry_wdata[`ANG_CHAN_EN]   = s_apb_pwdata[ENTRY_EN];

  wire [BANKS*`ANG_CHAN_W-1:0] chan_rdata;
  wire [BANKS*COEF_W-1:0] coef_rdata;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      localparam BANK_ID = b;
      wire apb_here = apb_table_go && (table_bank_reg == BANK_ID);
      wire reader_here = (reader_bank == BANK_ID);

      anm_angle_regs_bank u_bank (
          .clk       (clk),
          .chan_en   (apb_here ? !table_kind_reg : (reader_here && reader_chan_en)),
          .chan_we   (apb_here && s_apb_pwrite),
          .chan_index(apb_here ? table_index_reg[`ANG_CH_W-1:0] : reader_chan_index),
          .chan_wdata(entry_wdata),
          .chan_rdata(chan_rdata[b*`ANG_CHAN_W+:`ANG_CHAN_W]),
          .coef_en   (apb_here ? table_kind_reg : (reader_here && cal_coef_en)),
          .coef_we   (apb_here && s_apb_pwrite),
          .coef_index(apb_here ? table_index_reg : cal_coef_index),
          .coef_wdata(s_apb_pwdata[COEF_W-1:0]),
          .coef_rdata(coef_rdata[b*COEF_W+:COEF_W])
      );
    end
  endgenerate

  // Reader outputs, one cycle for a channel entry and two for a coefficient
  always @(posedge clk) begin
    if (reader_chan_en) begin
      chan_read_bank_reg <= reader_bank;
    end
    if (cal_coef_en) begin
      coef_read_bank_reg <= reader_bank;
    end
    cal_coef_reg <= coef_read_bank_reg ? coef_rdata[COEF_W+:COEF_W] : coef_rdata[0+:COEF_W];
  end

  wire [`ANG_CHAN_W-1:0] reader_entry = chan_read_bank_reg ?
      chan_rdata[`ANG_CHAN_W+:`ANG_CHAN_W] : chan_rdata[0+:`ANG_CHAN_W];

  assign chk_entry = reader_entry;
  assign cal_chan_entry = reader_entry;
  assign cal_coef = cal_coef_reg;

  // Staging registers
  wire [`ANM_ADDR_W-1:0] rbase = staging_reg[`ANG_JOB_RBASE];
  wire [`ANM_ADDR_W-1:0] sbase = staging_reg[`ANG_JOB_SBASE];
  wire [`ANM_ADDR_W-1:0] abase = staging_reg[`ANG_JOB_ABASE];

  always @(*) begin
    staging_next = staging_reg;
    if (reg_write) begin
      if (sel_job_ctrl) begin
        staging_next[`ANG_JOB_COUNT]   = s_apb_pwdata[JC_COUNT_LSB+:`ANG_COUNT_W];
        staging_next[`ANG_JOB_LOOKS]   = s_apb_pwdata[JC_LOOKS_LSB+:JOB_LOOKS_W];
        staging_next[`ANG_JOB_MASK]    = s_apb_pwdata[JC_MASK_LSB+:`ANG_LMASK_W];
        staging_next[`ANG_JOB_STAGGER] = s_apb_pwdata[JC_STAGGER];
        staging_next[`ANG_JOB_BANK]    = s_apb_pwdata[JC_BANK];
        staging_next[`ANG_JOB_COMP]    = s_apb_pwdata[JC_COMP];
      end
      if (sel_job_grid) begin
        staging_next[`ANG_JOB_NA_LOG2] = s_apb_pwdata[JG_NA_LSB+:`ANG_LOG2_W];
        staging_next[`ANG_JOB_NE_LOG2] = s_apb_pwdata[JG_NE_LSB+:`ANG_LOG2_W];
      end
      if (sel_job_comp) begin
        staging_next[`ANG_JOB_SLOTS] = s_apb_pwdata[JP_SLOTS_LSB+:JOB_SLOTS_W];
        staging_next[`ANG_JOB_DSIZE] = s_apb_pwdata[JP_DSIZE_LSB+:`ANG_DSIZE_W];
      end
      if (sel_job_scale) begin
        staging_next[`ANG_JOB_SCALE] = s_apb_pwdata[`ANG_SCALE_W-1:0];
      end
      if (sel_job_thresh) begin
        staging_next[`ANG_JOB_THR] = s_apb_pwdata[`ANG_THR_W-1:0];
      end
      if (sel_job_tag) begin
        staging_next[`ANG_JOB_TAG] = s_apb_pwdata[TAG_W-1:0];
      end
      if (sel_job_rho1) begin
        staging_next[`ANG_JOB_RHO1] = s_apb_pwdata[`ANG_RHO_W-1:0];
      end
      if (sel_job_rho2) begin
        staging_next[`ANG_JOB_RHO2] = s_apb_pwdata[`ANG_RHO_W-1:0];
      end
      if (sel_job_rho3) begin
        staging_next[`ANG_JOB_RHO3] = s_apb_pwdata[`ANG_RHO_W-1:0];
      end
      if (sel_rbase_lo) begin
        staging_next[`ANG_JOB_RBASE] = {rbase[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_rbase_hi) begin
        staging_next[`ANG_JOB_RBASE] = {s_apb_pwdata[ADDR_HI_W-1:0], rbase[31:0]};
      end
      if (sel_sbase_lo) begin
        staging_next[`ANG_JOB_SBASE] = {sbase[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_sbase_hi) begin
        staging_next[`ANG_JOB_SBASE] = {s_apb_pwdata[ADDR_HI_W-1:0], sbase[31:0]};
      end
      if (sel_abase_lo) begin
        staging_next[`ANG_JOB_ABASE] = {abase[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_abase_hi) begin
        staging_next[`ANG_JOB_ABASE] = {s_apb_pwdata[ADDR_HI_W-1:0], abase[31:0]};
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      staging_reg <= {`ANG_JOB_W{1'b0}};
    end else begin
      staging_reg <= staging_next;
    end
  end

  // Job queue
  always @(posedge clk) begin
    if (jobq_push) begin
      jobq_mem[jobq_wr_ptr] <= staging_reg;
    end
  end

  // Running job
  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg <= 1'b0;
      running_bank_reg <= 1'b0;
      running_tag_reg <= {TAG_W{1'b0}};
    end else begin
      if (job_taken) begin
        running_reg <= 1'b1;
        running_bank_reg <= head_word[`ANG_JOB_BANK];
        running_tag_reg <= head_word[`ANG_JOB_TAG];
      end else if (job_end) begin
        running_reg <= 1'b0;
      end
    end
  end

  // Read data
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {DATA_W{1'b0}};
    if (sel_id) begin
      read_word = `ANG_ID_VALUE;
    end
    if (sel_status) begin
      read_word[STATUS_BUSY] = running_reg;
      read_word[STATUS_HALTED] = halted;
      read_word[STATUS_CHECKING] = ctl_checking;
      read_word[STATUS_UNWINDING] = ctl_unwinding;
      read_word[STATUS_JOBQ_LSB+:QCOUNT_W] = jobq_count;
      read_word[STATUS_RESQ_LSB+:QCOUNT_W] = resq_count;
      read_word[STATUS_BANK_USE_LSB+:BANKS] = bank_use;
    end
    if (sel_res_tag) begin
      read_word[TAG_W-1:0] = result_head[RES_TAG_LSB+:TAG_W];
    end
    if (sel_res_status) begin
      read_word[`ANG_CODE_W-1:0] = result_head[RES_CODE_LSB+:`ANG_CODE_W];
      read_word[RESULT_VALID] = |resq_count;
    end
    if (sel_res_records) begin
      read_word[`ANG_COUNT_W-1:0] = result_head[RES_RECORDS_LSB+:`ANG_COUNT_W];
    end
    if (sel_table_addr) begin
      read_word[TABLE_INDEX_W-1:0] = table_index_reg;
      read_word[TABLE_KIND] = table_kind_reg;
      read_word[TABLE_BANK] = table_bank_reg;
    end
    if (sel_job_ctrl) begin
      read_word[JC_COUNT_LSB+:`ANG_COUNT_W] = staging_reg[`ANG_JOB_COUNT];
      read_word[JC_LOOKS_LSB+:JOB_LOOKS_W] = staging_reg[`ANG_JOB_LOOKS];
      read_word[JC_MASK_LSB+:`ANG_LMASK_W] = staging_reg[`ANG_JOB_MASK];
      read_word[JC_STAGGER] = staging_reg[`ANG_JOB_STAGGER];
      read_word[JC_BANK] = staging_reg[`ANG_JOB_BANK];
      read_word[JC_COMP] = staging_reg[`ANG_JOB_COMP];
    end
    if (sel_job_grid) begin
      read_word[JG_NA_LSB+:`ANG_LOG2_W] = staging_reg[`ANG_JOB_NA_LOG2];
      read_word[JG_NE_LSB+:`ANG_LOG2_W] = staging_reg[`ANG_JOB_NE_LOG2];
    end
    if (sel_job_comp) begin
      read_word[JP_SLOTS_LSB+:JOB_SLOTS_W]  = staging_reg[`ANG_JOB_SLOTS];
      read_word[JP_DSIZE_LSB+:`ANG_DSIZE_W] = staging_reg[`ANG_JOB_DSIZE];
    end
    if (sel_job_scale) begin
      read_word[`ANG_SCALE_W-1:0] = staging_reg[`ANG_JOB_SCALE];
    end
    if (sel_job_thresh) begin
      read_word[`ANG_THR_W-1:0] = staging_reg[`ANG_JOB_THR];
    end
    if (sel_job_tag) begin
      read_word[TAG_W-1:0] = staging_reg[`ANG_JOB_TAG];
    end
    if (sel_job_rho1) begin
      read_word[`ANG_RHO_W-1:0] = staging_reg[`ANG_JOB_RHO1];
    end
    if (sel_job_rho2) begin
      read_word[`ANG_RHO_W-1:0] = staging_reg[`ANG_JOB_RHO2];
    end
    if (sel_job_rho3) begin
      read_word[`ANG_RHO_W-1:0] = staging_reg[`ANG_JOB_RHO3];
    end
    if (sel_rbase_lo) begin
      read_word = rbase[31:0];
    end
    if (sel_rbase_hi) begin
      read_word[ADDR_HI_W-1:0] = rbase[`ANM_ADDR_W-1:32];
    end
    if (sel_sbase_lo) begin
      read_word = sbase[31:0];
    end
    if (sel_sbase_hi) begin
      read_word[ADDR_HI_W-1:0] = sbase[`ANM_ADDR_W-1:32];
    end
    if (sel_abase_lo) begin
      read_word = abase[31:0];
    end
    if (sel_abase_hi) begin
      read_word[ADDR_HI_W-1:0] = abase[`ANM_ADDR_W-1:32];
    end
  end

  // TABLE_DATA read word, from the RAM read in the cycle before
  wire [`ANG_CHAN_W-1:0] table_entry = table_bank_reg ?
      chan_rdata[`ANG_CHAN_W+:`ANG_CHAN_W] : chan_rdata[0+:`ANG_CHAN_W];
  wire [COEF_W-1:0] table_coef = table_bank_reg ?
      coef_rdata[COEF_W+:COEF_W] : coef_rdata[0+:COEF_W];
  reg [DATA_W-1:0] table_word;

  always @(*) begin
    table_word = {DATA_W{1'b0}};
    if (table_kind_reg) begin
      table_word = table_coef;
    end else begin
      table_word[ENTRY_APOS_LSB+:`ANG_AZ_W] = table_entry[`ANG_CHAN_APOS];
      table_word[ENTRY_EPOS_LSB+:`ANG_EL_W] = table_entry[`ANG_CHAN_EPOS];
      table_word[ENTRY_SLOT_LSB+:`ANG_SLOT_W] = table_entry[`ANG_CHAN_SLOT];
      table_word[ENTRY_EN] = table_entry[`ANG_CHAN_EN];
    end
  end

  // Result entry and CFG_ERR load
  wire [RESULT_W-1:0] result_entry = {end_code, end_records, running_tag_reg};
  wire cfg_load = job_end && (end_code == `ANG_CODE_CONFIG);

  // APB front end
  anm_apb_front #(
      .QPTR_W  (QPTR_W),
      .RESULT_W(RESULT_W),
      .CFG_W   (`ANG_CFG_W)
  ) u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_apb_psel      (s_apb_psel),
      .s_apb_penable   (s_apb_penable),
      .s_apb_pwrite    (s_apb_pwrite),
      .s_apb_paddr     (s_apb_paddr),
      .s_apb_pwdata    (s_apb_pwdata),
      .s_apb_pstrb     (s_apb_pstrb),
      .s_apb_pprot     (s_apb_pprot),
      .s_apb_prdata    (s_apb_prdata),
      .s_apb_pready    (s_apb_pready),
      .s_apb_pslverr   (s_apb_pslverr),
      .irq             (irq),
      .own_read_only   (sel_read_only),
      .own_writable    (sel_writable),
      .own_word        (read_word),
      .table_wait      (table_wait),
      .table_error     (table_error),
      .table_data_valid(table_reading),
      .table_data      (table_word),
      .apb_done        (apb_done),
      .full_strobe     (full_strobe),
      .reg_write       (reg_write),
      .job_start       (job_start),
      .job_taken       (job_taken),
      .job_ready       (job_ready),
      .jobq_push       (jobq_push),
      .jobq_wr_ptr     (jobq_wr_ptr),
      .jobq_rd_ptr     (jobq_rd_ptr),
      .jobq_count      (jobq_count),
      .job_end         (job_end),
      .end_code        (end_code),
      .result_entry    (result_entry),
      .result_head     (result_head),
      .resq_count      (resq_count),
      .halted          (halted),
      .abort_req       (abort_req),
      .watchdog_budget (wd_budget),
      .timeout         (wd_expire),
      .error_clear     (job_taken),
      .cfg_load        (cfg_load),
      .cfg_err         (end_cfg),
      .rd_err_valid    (rd_err_valid),
      .rd_err_resp     (rd_err_resp),
      .rd_err_addr     (rd_err_addr),
      .rd_err_source   (rd_err_source),
      .wr_err_valid    (wr_err_valid),
      .wr_err_resp     (wr_err_resp),
      .wr_err_addr     (wr_err_addr),
      .wr_err_source   (wr_err_source),
      .rd_outstanding  (rd_outstanding),
      .wr_outstanding  (wr_outstanding)
  );

  assign head_valid = job_ready && !running_reg && !abort_req;
  assign head_job   = head_word;

endmodule
