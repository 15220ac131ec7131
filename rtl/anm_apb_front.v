// APB front end of both register files
//
// The register file hands in its own decode, its read word and the wait of a
// TABLE_DATA access, and we answer the APB transfer. The control registers,
// the queue pointers, the interrupt, the error capture and the result queue
// live here, while the job words stay in the register file.

`include "anm_defs.vh"

module anm_apb_front #(
    // The queues hold 1 << QPTR_W entries and the pointers wrap there, so the
    // register file's queue depth must be a power of two
    parameter QPTR_W = 2,
    parameter RESULT_W = 32,
    // CFG_ERR is read as one APB word, so CFG_W must not exceed DATA_W
    parameter CFG_W = `ANM_CFGERR_W
) (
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

    // The register file's own registers and its table
    input  wire                       own_read_only,
    input  wire                       own_writable,
    input  wire [`ANM_APB_DATA_W-1:0] own_word,
    input  wire                       table_wait,
    input  wire                       table_error,
    input  wire                       table_data_valid,
    input  wire [`ANM_APB_DATA_W-1:0] table_data,
    output wire                       apb_done,
    output wire                       full_strobe,
    output wire                       reg_write,

    // Job queue pointers and the result queue
    input  wire                  job_start,
    output wire                  job_taken,
    output wire                  job_ready,
    output wire                  jobq_push,
    output wire [    QPTR_W-1:0] jobq_wr_ptr,
    output wire [    QPTR_W-1:0] jobq_rd_ptr,
    output wire [      QPTR_W:0] jobq_count,
    input  wire                  job_end,
    input  wire [`ANM_RES_W-1:0] end_code,
    input  wire [  RESULT_W-1:0] result_entry,
    output wire [  RESULT_W-1:0] result_head,
    output wire [      QPTR_W:0] resq_count,

    // Halt, abort, watchdog budget and the job's errors
    output wire                       halted,
    output wire                       abort_req,
    output wire [`ANM_APB_DATA_W-1:0] watchdog_budget,
    input  wire                       timeout,
    input  wire                       error_clear,
    input  wire                       cfg_load,
    input  wire [          CFG_W-1:0] cfg_err,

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
    input wire [   `ANM_OUTS_W-1:0] wr_outstanding
);

  localparam DATA_W = `ANM_APB_DATA_W;
  localparam STRB_W = `ANM_APB_STRB_W;
  localparam [STRB_W-1:0] FULL_STROBE = {STRB_W{1'b1}};
  localparam ADDR_HI_W = `ANM_ADDR_W - DATA_W;
  localparam QUEUE_DEPTH = 1 << QPTR_W;
  localparam QCOUNT_W = QPTR_W + 1;
  localparam [QCOUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH;
  localparam [QCOUNT_W-1:0] QUEUE_EMPTY = 0;

  // Registers
  reg [QPTR_W-1:0] jobq_wr_ptr_reg;
  reg [QPTR_W-1:0] jobq_rd_ptr_reg;
  reg [QCOUNT_W-1:0] jobq_count_reg;
  reg [RESULT_W-1:0] resq_mem[0:QUEUE_DEPTH-1];
  reg [QPTR_W-1:0] resq_wr_ptr_reg;
  reg [QPTR_W-1:0] resq_rd_ptr_reg;
  reg [QCOUNT_W-1:0] resq_count_reg;
  reg halted_reg;
  reg abort_req_reg;
  reg [`ANM_IRQ_W-1:0] irq_en_reg;
  reg [`ANM_IRQ_W-1:0] irq_status_reg;
  reg irq_reg;
  reg [DATA_W-1:0] watchdog_reg;
  reg err_valid_reg;
  reg [1:0] err_resp_reg;
  reg [`ANM_ADDR_W-1:0] err_addr_reg;
  reg [`ANM_ERR_SRC_W-1:0] err_source_reg;
  reg [CFG_W-1:0] cfg_err_reg;

  // Address decode
  wire sel_ctrl = (s_apb_paddr == `ANM_REG_CTRL);
  wire sel_irq_en = (s_apb_paddr == `ANM_REG_IRQ_EN);
  wire sel_irq_status = (s_apb_paddr == `ANM_REG_IRQ_STATUS);
  wire sel_watchdog = (s_apb_paddr == `ANM_REG_WATCHDOG);
  wire sel_err_info = (s_apb_paddr == `ANM_REG_ERR_INFO);
  wire sel_err_addr_lo = (s_apb_paddr == `ANM_REG_ERR_ADDR_LO);
  wire sel_err_addr_hi = (s_apb_paddr == `ANM_REG_ERR_ADDR_HI);
  wire sel_outstanding = (s_apb_paddr == `ANM_REG_OUTSTANDING);
  wire sel_cfg_err = (s_apb_paddr == `ANM_REG_CFG_ERR);

  wire sel_read_only = own_read_only || sel_err_info || sel_err_addr_lo || sel_err_addr_hi ||
      sel_outstanding || sel_cfg_err;
  wire sel_writable = own_writable || sel_ctrl || sel_irq_en || sel_irq_status || sel_watchdog;
  wire mapped = sel_read_only || sel_writable;

  // Transfer and its response
  wire apb_access = s_apb_psel && s_apb_penable;
  assign full_strobe = (s_apb_pstrb == FULL_STROBE);
  wire jobq_full = (jobq_count_reg == QUEUE_FULL);
  wire jobq_empty = (jobq_count_reg == QUEUE_EMPTY);
  wire resq_full = (resq_count_reg == QUEUE_FULL);
  wire resq_empty = (resq_count_reg == QUEUE_EMPTY);

  wire apb_ready = rst_n && !table_wait;
  assign apb_done = apb_access && apb_ready;

  wire ctrl_write = s_apb_pwrite && sel_ctrl && full_strobe;
  wire ctrl_abort = ctrl_write && s_apb_pwdata[`ANM_CTRL_ABORT];
  wire push_refused = ctrl_write && s_apb_pwdata[`ANM_CTRL_PUSH] && jobq_full && !ctrl_abort;
  wire pop_refused = ctrl_write && s_apb_pwdata[`ANM_CTRL_POP] && resq_empty;

  wire apb_error = !mapped || (s_apb_pwrite && sel_read_only) ||
      (s_apb_pwrite && sel_writable && !full_strobe) || push_refused || pop_refused ||
      table_error;

  // A refused PUSH or POP leaves the other actions of its write in effect
  assign reg_write = apb_done && s_apb_pwrite && sel_writable && full_strobe;

  // Actions, in the order abort, resume, pop, push
  wire do_abort = reg_write && sel_ctrl && s_apb_pwdata[`ANM_CTRL_ABORT];
  wire do_resume = reg_write && sel_ctrl && s_apb_pwdata[`ANM_CTRL_RESUME];
  wire do_pop = reg_write && sel_ctrl && s_apb_pwdata[`ANM_CTRL_POP] && !resq_empty;
  wire do_push = reg_write && sel_ctrl && s_apb_pwdata[`ANM_CTRL_PUSH] && (!jobq_full || do_abort);

  assign job_taken = job_start && !jobq_empty;

  // Job queue pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      jobq_wr_ptr_reg <= {QPTR_W{1'b0}};
      jobq_rd_ptr_reg <= {QPTR_W{1'b0}};
      jobq_count_reg  <= QUEUE_EMPTY;
    end else begin
      if (do_push) begin
        jobq_wr_ptr_reg <= jobq_wr_ptr_reg + 1'b1;
      end

      // Abort empties the queue, including a job started in the same cycle,
      // and a push of the same write lands after it
      if (do_abort) begin
        jobq_rd_ptr_reg <= jobq_wr_ptr_reg;
        jobq_count_reg  <= {{(QCOUNT_W - 1) {1'b0}}, do_push};
      end else begin
        if (job_taken) begin
          jobq_rd_ptr_reg <= jobq_rd_ptr_reg + 1'b1;
        end
        jobq_count_reg <= jobq_count_reg + {{(QCOUNT_W - 1) {1'b0}}, do_push} -
            {{(QCOUNT_W - 1) {1'b0}}, job_taken};
      end
    end
  end

  // Result queue
  wire result_push = job_end && !resq_full;

  always @(posedge clk) begin
    if (result_push) begin
      resq_mem[resq_wr_ptr_reg] <= result_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      resq_wr_ptr_reg <= {QPTR_W{1'b0}};
      resq_rd_ptr_reg <= {QPTR_W{1'b0}};
      resq_count_reg  <= QUEUE_EMPTY;
    end else begin
      if (result_push) begin
        resq_wr_ptr_reg <= resq_wr_ptr_reg + 1'b1;
      end
      if (do_pop) begin
        resq_rd_ptr_reg <= resq_rd_ptr_reg + 1'b1;
      end
      resq_count_reg <= resq_count_reg + {{(QCOUNT_W - 1) {1'b0}}, result_push} -
          {{(QCOUNT_W - 1) {1'b0}}, do_pop};
    end
  end

  // Halt, abort, watchdog budget
  wire end_config = (end_code == `ANM_RES_CONFIG);
  wire end_bus = (end_code == `ANM_RES_BUS);
  wire end_timeout = (end_code == `ANM_RES_TIMEOUT);
  wire end_halts = job_end && (end_config || end_bus || end_timeout);
  wire end_error = job_end && (end_config || end_bus);

  always @(posedge clk) begin
    if (!rst_n) begin
      halted_reg <= 1'b0;
      abort_req_reg <= 1'b0;
      watchdog_reg <= {DATA_W{1'b0}};
    end else begin
      if (end_halts) begin
        halted_reg <= 1'b1;
      end else if (do_resume) begin
        halted_reg <= 1'b0;
      end
      abort_req_reg <= do_abort;
      if (reg_write && sel_watchdog) begin
        watchdog_reg <= s_apb_pwdata;
      end
    end
  end

  // Interrupt
  wire [`ANM_IRQ_W-1:0] irq_set;
  assign irq_set[`ANM_IRQ_JOB_END] = job_end;
  assign irq_set[`ANM_IRQ_ERROR]   = end_error;
  assign irq_set[`ANM_IRQ_TIMEOUT] = timeout;
  wire [`ANM_IRQ_W-1:0] irq_clear = (reg_write && sel_irq_status) ?
      s_apb_pwdata[`ANM_IRQ_W-1:0] : {`ANM_IRQ_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_en_reg <= {`ANM_IRQ_W{1'b0}};
      irq_status_reg <= {`ANM_IRQ_W{1'b0}};
      irq_reg <= 1'b0;
    end else begin
      if (reg_write && sel_irq_en) begin
        irq_en_reg <= s_apb_pwdata[`ANM_IRQ_W-1:0];
      end
      irq_status_reg <= (irq_status_reg & ~irq_clear) | irq_set;
      irq_reg <= |(irq_status_reg & irq_en_reg);
    end
  end

  // Error capture, the first error of a job, the read one when both come
  always @(posedge clk) begin
    if (!rst_n) begin
      err_valid_reg <= 1'b0;
      err_resp_reg <= 2'b00;
      err_addr_reg <= {`ANM_ADDR_W{1'b0}};
      err_source_reg <= {`ANM_ERR_SRC_W{1'b0}};
      cfg_err_reg <= {CFG_W{1'b0}};
    end else begin
      if (error_clear) begin
        err_valid_reg  <= 1'b0;
        err_resp_reg   <= 2'b00;
        err_addr_reg   <= {`ANM_ADDR_W{1'b0}};
        err_source_reg <= {`ANM_ERR_SRC_W{1'b0}};
      end else if (!err_valid_reg && rd_err_valid) begin
        err_valid_reg  <= 1'b1;
        err_resp_reg   <= rd_err_resp;
        err_addr_reg   <= rd_err_addr;
        err_source_reg <= rd_err_source;
      end else if (!err_valid_reg && wr_err_valid) begin
        err_valid_reg  <= 1'b1;
        err_resp_reg   <= wr_err_resp;
        err_addr_reg   <= wr_err_addr;
        err_source_reg <= wr_err_source;
      end

      if (error_clear) begin
        cfg_err_reg <= {CFG_W{1'b0}};
      end else if (cfg_load) begin
        cfg_err_reg <= cfg_err;
      end
    end
  end

  // Read data, on top of the register file's own word, which is zero at
  // these addresses
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = own_word;
    if (sel_irq_en) begin
      read_word[`ANM_IRQ_W-1:0] = irq_en_reg;
    end
    if (sel_irq_status) begin
      read_word[`ANM_IRQ_W-1:0] = irq_status_reg;
    end
    if (sel_watchdog) begin
      read_word = watchdog_reg;
    end
    if (sel_err_info) begin
      read_word[`ANM_ERR_VALID]  = err_valid_reg;
      read_word[`ANM_ERR_RESP]   = err_resp_reg;
      read_word[`ANM_ERR_SOURCE] = err_source_reg;
    end
    if (sel_err_addr_lo) begin
      read_word = err_addr_reg[DATA_W-1:0];
    end
    if (sel_err_addr_hi) begin
      read_word[ADDR_HI_W-1:0] = err_addr_reg[`ANM_ADDR_W-1:DATA_W];
    end
    if (sel_outstanding) begin
      read_word[`ANM_OUTS_RD] = rd_outstanding;
      read_word[`ANM_OUTS_WR] = wr_outstanding;
    end
    if (sel_cfg_err) begin
      read_word[CFG_W-1:0] = cfg_err_reg;
    end
  end

  // TABLE_DATA reads return the RAM output in the cycle after the read
  wire read_ok = apb_done && !s_apb_pwrite && !apb_error;

  assign s_apb_prdata = !read_ok ? {DATA_W{1'b0}} : table_data_valid ? table_data : read_word;
  assign s_apb_pready = apb_ready;
  assign s_apb_pslverr = apb_done && apb_error;

  assign irq = irq_reg;
  assign job_ready = !jobq_empty && !halted_reg && !resq_full;
  assign jobq_push = do_push;
  assign jobq_wr_ptr = jobq_wr_ptr_reg;
  assign jobq_rd_ptr = jobq_rd_ptr_reg;
  assign jobq_count = jobq_count_reg;
  assign result_head = resq_empty ? {RESULT_W{1'b0}} : resq_mem[resq_rd_ptr_reg];
  assign resq_count = resq_count_reg;
  assign halted = halted_reg;
  assign abort_req = abort_req_reg;
  assign watchdog_budget = watchdog_reg;

  // Accesses are not filtered by privilege, so PPROT is ignored
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_pprot = |s_apb_pprot;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
