// Register file, job words and threshold table
//
// Software stages a job in the JOB_* registers and pushes it onto the job
// queue, whose words we keep. When the sequencer starts a job we move the head
// into the active shadow (job_cfg) that every unit reads, and when the job
// ends we hand its result entry to the front end. The threshold table is a
// one-port RAM behind TABLE_ADDR and TABLE_DATA, lent to the sequencer while
// it copies a job's rows.

`include "anm_defs.vh"

module anm_regs (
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

    // Job control
    output wire [     `ANM_JOB_W-1:0] job_cfg,
    output wire                       job_pending,
    output wire [`ANM_APB_DATA_W-1:0] watchdog_budget,
    output wire                       abort_req,
    input  wire                       job_start,
    input  wire                       job_end,
    input  wire [     `ANM_RES_W-1:0] end_status,
    input  wire [  `ANM_CFGERR_W-1:0] cfg_err,
    input  wire                       timeout,
    input  wire                       ctl_busy,
    input  wire                       ctl_unwinding,

    // Table port lent to the sequencer
    input  wire                     table_busy,
    input  wire                     tbl_rd_en,
    input  wire [ `ANM_TADDR_W-1:0] tbl_rd_addr,
    output wire [`ANM_TENTRY_W-1:0] tbl_rd_data,

    // Job results
    input wire [`ANM_RECCNT_W-1:0] record_count,
    input wire                     overflow,
    input wire [`ANM_SATCNT_W-1:0] sat_count,
    input wire                     blank_tested,
    input wire [`ANM_NBLANK_W-1:0] blank_count,
    input wire                     table_overflow,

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
  localparam ADDR_HI_W = `ANM_ADDR_W - 32;
  localparam QUEUE_DEPTH = `ANM_QUEUE_DEPTH;
  localparam QPTR_W = $clog2(QUEUE_DEPTH);
  localparam QCOUNT_W = QPTR_W + 1;
  localparam CHMASK_W = `ANM_CHANNELS;
  localparam CHMASK_PAD_W = 256;

  // The clutter map, interference and stagger fields close the job word
  localparam TAIL_FIELDS_LSB = `ANM_JOB_LOOK_LSB + `ANM_MAX_LOOKS * `ANM_JOB_LOOK_STRIDE;
  localparam TAIL_FIELDS_W = `ANM_JOB_W - TAIL_FIELDS_LSB;

  // Result entry fields
  localparam TAG_W = 16;
  localparam RES_TAG_LSB = 0;
  localparam RES_CODE_LSB = RES_TAG_LSB + TAG_W;
  localparam RES_RECORDS_LSB = RES_CODE_LSB + `ANM_RES_W;
  localparam RES_OVF_BIT = RES_RECORDS_LSB + `ANM_RECCNT_W;
  localparam RES_SAT_LSB = RES_OVF_BIT + 1;
  localparam RES_BLANK_BIT = RES_SAT_LSB + `ANM_SATCNT_W;
  localparam RES_NBLANK_LSB = RES_BLANK_BIT + 1;
  localparam RES_TOVF_BIT = RES_NBLANK_LSB + `ANM_NBLANK_W;
  localparam RESULT_W = RES_TOVF_BIT + 1;

  // Per-look register offsets inside a look block
  localparam [`ANM_APB_ADDR_W-1:0] CUBE_LO_OFFSET = `ANM_REG_LOOK_CUBE_LO;
  localparam [`ANM_APB_ADDR_W-1:0] CUBE_HI_OFFSET = `ANM_REG_LOOK_CUBE_HI;
  localparam [`ANM_APB_ADDR_W-1:0] DSTRIDE_OFFSET = `ANM_REG_LOOK_DSTRIDE;
  localparam [`ANM_APB_ADDR_W-1:0] RSTRIDE_OFFSET = `ANM_REG_LOOK_RSTRIDE;
  localparam [`ANM_APB_ADDR_W-1:0] MAP_LO_OFFSET = `ANM_REG_LOOK_MAP_LO;
  localparam [`ANM_APB_ADDR_W-1:0] MAP_HI_OFFSET = `ANM_REG_LOOK_MAP_HI;
  localparam [`ANM_APB_ADDR_W-1:0] NFLOOR_OFFSET = `ANM_REG_LOOK_NFLOOR;
  localparam [2:0] LOOK_CUBE_LO = CUBE_LO_OFFSET[4:2];
  localparam [2:0] LOOK_CUBE_HI = CUBE_HI_OFFSET[4:2];
  localparam [2:0] LOOK_DSTRIDE = DSTRIDE_OFFSET[4:2];
  localparam [2:0] LOOK_RSTRIDE = RSTRIDE_OFFSET[4:2];
  localparam [2:0] LOOK_MAP_LO = MAP_LO_OFFSET[4:2];
  localparam [2:0] LOOK_MAP_HI = MAP_HI_OFFSET[4:2];
  localparam [2:0] LOOK_NFLOOR = NFLOOR_OFFSET[4:2];
  localparam [2:0] CHMASK_WORDS = 6;
  localparam [2:0] LOOK_WORDS = 7;
  localparam [`ANM_APB_ADDR_W-1:0] CHMASK_ADDR = `ANM_REG_CHMASK0;
  localparam [`ANM_APB_ADDR_W-1:0] LOOK_ADDR = `ANM_REG_LOOK0;

  // Register offsets inside a clutter map block
  localparam [`ANM_APB_ADDR_W-1:0] CMAP_IN_LO_OFFSET = `ANM_REG_CMAP_IN_LO;
  localparam [`ANM_APB_ADDR_W-1:0] CMAP_IN_HI_OFFSET = `ANM_REG_CMAP_IN_HI;
  localparam [`ANM_APB_ADDR_W-1:0] CMAP_OUT_LO_OFFSET = `ANM_REG_CMAP_OUT_LO;
  localparam [`ANM_APB_ADDR_W-1:0] CMAP_OUT_HI_OFFSET = `ANM_REG_CMAP_OUT_HI;
  localparam [1:0] CMAP_IN_LO = CMAP_IN_LO_OFFSET[3:2];
  localparam [1:0] CMAP_IN_HI = CMAP_IN_HI_OFFSET[3:2];
  localparam [1:0] CMAP_OUT_LO = CMAP_OUT_LO_OFFSET[3:2];
  localparam [1:0] CMAP_OUT_HI = CMAP_OUT_HI_OFFSET[3:2];
  localparam [`ANM_APB_ADDR_W-1:0] CMAP_ADDR = `ANM_REG_CMAP0;

  // Registers
  reg [`ANM_JOB_W-1:0] staging_reg;
  reg [`ANM_JOB_W-1:0] staging_next;
  reg [`ANM_JOB_W-1:0] job_cfg_reg;
  // The clutter map, interference and stagger fields are queued in an array
  // of their own. Synthesis refuses a flop array of more than 4,096 bits
  // outside the RAM wrappers, and four job words are 6,600 bits. Behind the wrapper they
  // would take 25 register file macros.
  reg [TAIL_FIELDS_LSB-1:0] jobq_mem[0:QUEUE_DEPTH-1];
  reg [TAIL_FIELDS_W-1:0] jobq_tail_mem[0:QUEUE_DEPTH-1];
  reg [`ANM_TADDR_W-1:0] table_addr_reg;
  reg table_rd_pending_reg;

  // Front end outputs
  wire apb_done;
  wire reg_write;
  wire job_taken;
  wire jobq_push;
  wire [QPTR_W-1:0] jobq_wr_ptr;
  wire [QPTR_W-1:0] jobq_rd_ptr;
  wire [QCOUNT_W-1:0] jobq_count;
  wire [QCOUNT_W-1:0] resq_count;
  wire [RESULT_W-1:0] result_head;
  wire halted;
  // Every write here takes the strobe rule through reg_write
  /* verilator lint_off UNUSEDSIGNAL */
  wire full_strobe;
  /* verilator lint_on UNUSEDSIGNAL */

  // Address decode
  wire [`ANM_APB_ADDR_W-1:0] addr = s_apb_paddr;
  wire word_aligned = (addr[1:0] == 2'b00);
  wire sel_id = (addr == `ANM_REG_ID);
  wire sel_status = (addr == `ANM_REG_STATUS);
  wire sel_result_tag = (addr == `ANM_REG_RESULT_TAG);
  wire sel_result_status = (addr == `ANM_REG_RESULT_STATUS);
  wire sel_result_records = (addr == `ANM_REG_RESULT_RECORDS);
  wire sel_result_sat = (addr == `ANM_REG_RESULT_SAT);
  wire sel_table_addr = (addr == `ANM_REG_TABLE_ADDR);
  wire sel_table_data = (addr == `ANM_REG_TABLE_DATA);
  wire sel_job_ctrl = (addr == `ANM_REG_JOB_CTRL);
  wire sel_job_size = (addr == `ANM_REG_JOB_SIZE);
  wire sel_job_window = (addr == `ANM_REG_JOB_WINDOW);
  wire sel_job_integ = (addr == `ANM_REG_JOB_INTEG);
  wire sel_job_censor = (addr == `ANM_REG_JOB_CENSOR);
  wire sel_job_osrank = (addr == `ANM_REG_JOB_OSRANK);
  wire sel_job_weights = (addr == `ANM_REG_JOB_WEIGHTS);
  wire sel_job_cap = (addr == `ANM_REG_JOB_CAP);
  wire sel_job_trows = (addr == `ANM_REG_JOB_TROWS);
  wire sel_job_tag = (addr == `ANM_REG_JOB_TAG);
  wire sel_rec_base_lo = (addr == `ANM_REG_REC_BASE_LO);
  wire sel_rec_base_hi = (addr == `ANM_REG_REC_BASE_HI);
  wire sel_snap_base_lo = (addr == `ANM_REG_SNAP_BASE_LO);
  wire sel_snap_base_hi = (addr == `ANM_REG_SNAP_BASE_HI);
  wire sel_job_cmap = (addr == `ANM_REG_JOB_CMAP);
  wire sel_job_cmap_tc = (addr == `ANM_REG_JOB_CMAP_TC);
  wire sel_job_intf = (addr == `ANM_REG_JOB_INTF);
  wire sel_job_intf_ti = (addr == `ANM_REG_JOB_INTF_TI);
  wire sel_job_intf_pc = (addr == `ANM_REG_JOB_INTF_PC);
  wire sel_mask_base_lo = (addr == `ANM_REG_MASK_BASE_LO);
  wire sel_mask_base_hi = (addr == `ANM_REG_MASK_BASE_HI);
  wire sel_job_stagger = (addr == `ANM_REG_JOB_STAGGER);
  wire sel_job_rho1 = (addr == `ANM_REG_JOB_RHO1);
  wire sel_job_rho2 = (addr == `ANM_REG_JOB_RHO2);
  wire sel_job_rho3 = (addr == `ANM_REG_JOB_RHO3);
  wire [2:0] block_word = addr[4:2];
  wire sel_chmask = (addr[`ANM_APB_ADDR_W-1:5] == CHMASK_ADDR[`ANM_APB_ADDR_W-1:5]) &&
      (block_word < CHMASK_WORDS) && word_aligned;
  wire sel_look = (addr[`ANM_APB_ADDR_W-1:7] == LOOK_ADDR[`ANM_APB_ADDR_W-1:7]) &&
      (block_word < LOOK_WORDS) && word_aligned;
  wire [`ANM_LOOK_W-1:0] look_index = addr[6:5];
  wire sel_cmap = (addr[`ANM_APB_ADDR_W-1:6] == CMAP_ADDR[`ANM_APB_ADDR_W-1:6]) && word_aligned;
  wire [1:0] cmap_word = addr[3:2];
  wire [`ANM_LOOK_W-1:0] cmap_look = addr[5:4];

  wire sel_read_only = sel_id || sel_status || sel_result_tag || sel_result_status ||
      sel_result_records || sel_result_sat;
  wire sel_staging = sel_job_ctrl || sel_job_size || sel_job_window || sel_job_integ ||
      sel_job_censor || sel_job_osrank || sel_job_weights || sel_job_cap || sel_job_trows ||
      sel_job_tag || sel_rec_base_lo || sel_rec_base_hi || sel_snap_base_lo ||
      sel_snap_base_hi || sel_job_cmap || sel_job_cmap_tc || sel_job_intf || sel_job_intf_ti ||
      sel_job_intf_pc || sel_mask_base_lo || sel_mask_base_hi || sel_job_stagger || sel_job_rho1 ||
      sel_job_rho2 || sel_job_rho3 || sel_chmask || sel_look || sel_cmap;
  wire sel_writable = sel_table_addr || sel_table_data || sel_staging;

  // A TABLE_DATA access waits while the sequencer holds the RAM, and a read
  // waits one cycle more for the RAM data.
  wire table_access = s_apb_psel && s_apb_penable && sel_table_data;
  wire table_wait = table_access && !table_rd_pending_reg && (table_busy || !s_apb_pwrite);

  // Table RAM port
  wire apb_table_read = table_access && !s_apb_pwrite && !table_busy && !table_rd_pending_reg &&
      rst_n;
  wire apb_table_write = reg_write && sel_table_data;
  wire apb_table_done = apb_done && table_rd_pending_reg;
  wire table_step = apb_table_write || apb_table_done;
  wire [`ANM_TENTRY_W-1:0] table_rdata;
  wire [DATA_W-1:0] table_word = {{(DATA_W - `ANM_TENTRY_W) {1'b0}}, table_rdata};

  anm_ram_sp #(
      .WIDTH (`ANM_TENTRY_W),
      .DEPTH (1 << `ANM_TADDR_W),
      .ADDR_W(`ANM_TADDR_W)
  ) u_table (
      .clk  (clk),
      .en   (table_busy ? tbl_rd_en : (apb_table_read || apb_table_write)),
      .we   (!table_busy && apb_table_write),
      .addr (table_busy ? tbl_rd_addr : table_addr_reg),
      .wdata(s_apb_pwdata[`ANM_TENTRY_W-1:0]),
      .rdata(table_rdata)
  );

  assign tbl_rd_data = table_rdata;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_rd_pending_reg <= 1'b0;
      table_addr_reg <= {`ANM_TADDR_W{1'b0}};
    end else begin
      table_rd_pending_reg <= apb_table_read;
      if (reg_write && sel_table_addr) begin
        table_addr_reg <= s_apb_pwdata[`ANM_TADDR_W-1:0];
      end else if (table_step) begin
        table_addr_reg <= table_addr_reg + 1'b1;
      end
    end
  end

  // Staging fields
  wire [CHMASK_W-1:0] chmask = staging_reg[`ANM_JOB_CHMASK];
  wire [`ANM_ADDR_W-1:0] rec_base = staging_reg[`ANM_JOB_REC_BASE];
  wire [`ANM_ADDR_W-1:0] snap_base = staging_reg[`ANM_JOB_SNAP_BASE];
  wire [`ANM_ADDR_W-1:0] mask_base = staging_reg[`ANM_JOB_IF_MASK];
  // Padding past the 192 channels keeps every word index in range and is dropped
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CHMASK_PAD_W-1:0] chmask_next;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CHMASK_PAD_W-1:0] chmask_padded = {{(CHMASK_PAD_W - CHMASK_W) {1'b0}}, chmask};
  reg [`ANM_ADDR_W-1:0] look_cube;
  reg [`ANM_ADDR_W-1:0] look_map;
  reg [`ANM_STRIDE_W-1:0] look_dstride;
  reg [`ANM_STRIDE_W-1:0] look_rstride;
  reg [`ANM_WORD_W-1:0] look_nfloor;
  reg [`ANM_ADDR_W-1:0] cmap_in;
  reg [`ANM_ADDR_W-1:0] cmap_out;

  always @(*) begin
    look_cube = staging_reg[`ANM_JOB_CUBE_BASE_LSB(look_index)+:`ANM_ADDR_W];
    look_dstride = staging_reg[`ANM_JOB_DSTRIDE_LSB(look_index)+:`ANM_STRIDE_W];
    look_rstride = staging_reg[`ANM_JOB_RSTRIDE_LSB(look_index)+:`ANM_STRIDE_W];
    look_map = staging_reg[`ANM_JOB_MAP_BASE_LSB(look_index)+:`ANM_ADDR_W];
    look_nfloor = staging_reg[`ANM_JOB_IF_NF(look_index)+:`ANM_WORD_W];
    cmap_in = staging_reg[`ANM_JOB_CM_IN_LSB(cmap_look)+:`ANM_ADDR_W];
    cmap_out = staging_reg[`ANM_JOB_CM_OUT_LSB(cmap_look)+:`ANM_ADDR_W];
  end

  always @(*) begin
    chmask_next = chmask_padded;
    chmask_next[32*block_word+:32] = s_apb_pwdata;
  end

  always @(*) begin
    staging_next = staging_reg;
    if (reg_write) begin
      if (sel_job_ctrl) begin
        staging_next[`ANM_JOB_LOOKS] = s_apb_pwdata[`ANM_JC_LOOKS];
        staging_next[`ANM_JOB_EST] = s_apb_pwdata[`ANM_JC_EST];
        staging_next[`ANM_JOB_FUSE_K] = s_apb_pwdata[`ANM_JC_FUSE_K];
        staging_next[`ANM_JOB_POOLED] = s_apb_pwdata[`ANM_JC_POOLED];
        staging_next[`ANM_JOB_FILTER] = s_apb_pwdata[`ANM_JC_FILTER];
      end
      if (sel_job_size) begin
        staging_next[`ANM_JOB_RANGE]   = s_apb_pwdata[`ANM_JS_RANGE];
        staging_next[`ANM_JOB_DOPPLER] = s_apb_pwdata[`ANM_JS_DOPPLER];
      end
      if (sel_job_window) begin
        staging_next[`ANM_JOB_TR] = s_apb_pwdata[`ANM_JW_TR];
        staging_next[`ANM_JOB_GR] = s_apb_pwdata[`ANM_JW_GR];
        staging_next[`ANM_JOB_TD] = s_apb_pwdata[`ANM_JW_TD];
        staging_next[`ANM_JOB_GD] = s_apb_pwdata[`ANM_JW_GD];
      end
      if (sel_job_integ) begin
        staging_next[`ANM_JOB_SHIFT] = s_apb_pwdata[`ANM_JI_SHIFT];
      end
      if (sel_job_censor) begin
        staging_next[`ANM_JOB_CENSOR] = s_apb_pwdata;
      end
      if (sel_job_osrank) begin
        staging_next[`ANM_JOB_OSK] = s_apb_pwdata[`ANM_JO_K];
      end
      if (sel_job_weights) begin
        staging_next[`ANM_JOB_WA] = s_apb_pwdata[`ANM_JWT_A];
        staging_next[`ANM_JOB_WB] = s_apb_pwdata[`ANM_JWT_B];
      end
      if (sel_job_cap) begin
        staging_next[`ANM_JOB_CAP] = s_apb_pwdata[`ANM_JCAP_CAP];
      end
      if (sel_job_trows) begin
        staging_next[`ANM_JOB_TROW] = s_apb_pwdata[`ANM_JT_ROW];
        staging_next[`ANM_JOB_PREGION] = s_apb_pwdata[`ANM_JT_PREGION];
      end
      if (sel_job_tag) begin
        staging_next[`ANM_JOB_TAG] = s_apb_pwdata[`ANM_JTAG_TAG];
      end
      if (sel_rec_base_lo) begin
        staging_next[`ANM_JOB_REC_BASE] = {rec_base[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_rec_base_hi) begin
        staging_next[`ANM_JOB_REC_BASE] = {s_apb_pwdata[ADDR_HI_W-1:0], rec_base[31:0]};
      end
      if (sel_snap_base_lo) begin
        staging_next[`ANM_JOB_SNAP_BASE] = {snap_base[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_snap_base_hi) begin
        staging_next[`ANM_JOB_SNAP_BASE] = {s_apb_pwdata[ADDR_HI_W-1:0], snap_base[31:0]};
      end
      if (sel_job_cmap) begin
        staging_next[`ANM_JOB_CM_MODE]  = s_apb_pwdata[`ANM_JCM_MODE];
        staging_next[`ANM_JOB_CM_SHIFT] = s_apb_pwdata[`ANM_JCM_SHIFT];
      end
      if (sel_job_cmap_tc) begin
        staging_next[`ANM_JOB_CM_TC] = s_apb_pwdata[`ANM_JTC_TC];
      end
      if (sel_job_intf) begin
        staging_next[`ANM_JOB_IF_MODE] = s_apb_pwdata[`ANM_JIF_MODE];
      end
      if (sel_job_intf_ti) begin
        staging_next[`ANM_JOB_IF_TI] = s_apb_pwdata[`ANM_JIF_TI];
      end
      if (sel_job_intf_pc) begin
        staging_next[`ANM_JOB_IF_PC] = s_apb_pwdata;
      end
      if (sel_mask_base_lo) begin
        staging_next[`ANM_JOB_IF_MASK] = {mask_base[`ANM_ADDR_W-1:32], s_apb_pwdata};
      end
      if (sel_mask_base_hi) begin
        staging_next[`ANM_JOB_IF_MASK] = {s_apb_pwdata[ADDR_HI_W-1:0], mask_base[31:0]};
      end
      if (sel_job_stagger) begin
        staging_next[`ANM_JOB_ST_MODE]  = s_apb_pwdata[`ANM_JST_MODE];
        staging_next[`ANM_JOB_ST_FOLDS] = s_apb_pwdata[`ANM_JST_FOLDS];
        staging_next[`ANM_JOB_ST_TAU]   = s_apb_pwdata[`ANM_JST_TAU];
      end
      if (sel_job_rho1) begin
        staging_next[`ANM_JOB_ST_RHO(1)+:`ANM_RHO_W] = s_apb_pwdata[`ANM_JRHO_RHO];
      end
      if (sel_job_rho2) begin
        staging_next[`ANM_JOB_ST_RHO(2)+:`ANM_RHO_W] = s_apb_pwdata[`ANM_JRHO_RHO];
      end
      if (sel_job_rho3) begin
        staging_next[`ANM_JOB_ST_RHO(3)+:`ANM_RHO_W] = s_apb_pwdata[`ANM_JRHO_RHO];
      end
      if (sel_chmask) begin
        staging_next[`ANM_JOB_CHMASK] = chmask_next[CHMASK_W-1:0];
      end
      if (sel_look) begin
        case (block_word)
          LOOK_CUBE_LO: staging_next[`ANM_JOB_CUBE_BASE_LSB(look_index)+:32] = s_apb_pwdata;
          LOOK_CUBE_HI:
          staging_next[
          `ANM_JOB_CUBE_BASE_LSB(look_index)
          +32+:ADDR_HI_W] = s_apb_pwdata[ADDR_HI_W-1:0];
          LOOK_DSTRIDE:
          staging_next[`ANM_JOB_DSTRIDE_LSB(look_index)+:`ANM_STRIDE_W] = s_apb_pwdata;
          LOOK_RSTRIDE:
          staging_next[`ANM_JOB_RSTRIDE_LSB(look_index)+:`ANM_STRIDE_W] = s_apb_pwdata;
          LOOK_MAP_LO: staging_next[`ANM_JOB_MAP_BASE_LSB(look_index)+:32] = s_apb_pwdata;
          LOOK_MAP_HI:
          staging_next[
          `ANM_JOB_MAP_BASE_LSB(look_index)
          +32+:ADDR_HI_W] = s_apb_pwdata[ADDR_HI_W-1:0];
          LOOK_NFLOOR: staging_next[`ANM_JOB_IF_NF(look_index)+:`ANM_WORD_W] = s_apb_pwdata;
          default: ;
        endcase
      end
      if (sel_cmap) begin
        case (cmap_word)
          CMAP_IN_LO: staging_next[`ANM_JOB_CM_IN_LSB(cmap_look)+:32] = s_apb_pwdata;
          CMAP_IN_HI:
          staging_next[`ANM_JOB_CM_IN_LSB(cmap_look)+32+:ADDR_HI_W] = s_apb_pwdata[ADDR_HI_W-1:0];
          CMAP_OUT_LO: staging_next[`ANM_JOB_CM_OUT_LSB(cmap_look)+:32] = s_apb_pwdata;
          CMAP_OUT_HI:
          staging_next[`ANM_JOB_CM_OUT_LSB(cmap_look)+32+:ADDR_HI_W] = s_apb_pwdata[ADDR_HI_W-1:0];
        endcase
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      staging_reg <= {`ANM_JOB_W{1'b0}};
    end else begin
      staging_reg <= staging_next;
    end
  end

  // Job queue and active shadow
  always @(posedge clk) begin
    if (jobq_push) begin
      jobq_mem[jobq_wr_ptr] <= staging_reg[TAIL_FIELDS_LSB-1:0];
      jobq_tail_mem[jobq_wr_ptr] <= staging_reg[`ANM_JOB_W-1:TAIL_FIELDS_LSB];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_cfg_reg <= {`ANM_JOB_W{1'b0}};
    end else if (job_taken) begin
      job_cfg_reg <= {jobq_tail_mem[jobq_rd_ptr], jobq_mem[jobq_rd_ptr]};
    end
  end

  // Result entry
  wire result_blank = blank_tested && (end_status != `ANM_RES_CONFIG);
  wire [`ANM_NBLANK_W-1:0] result_nblank = result_blank ? blank_count : {`ANM_NBLANK_W{1'b0}};
  wire result_tovf = table_overflow && (end_status != `ANM_RES_CONFIG);
  wire [RESULT_W-1:0] result_entry = {
    result_tovf,
    result_nblank,
    result_blank,
    sat_count,
    overflow,
    record_count,
    end_status,
    job_cfg_reg[`ANM_JOB_TAG]
  };

  // Read data
  reg [DATA_W-1:0] read_word;

  always @(*) begin
    read_word = {DATA_W{1'b0}};
    if (sel_id) begin
      read_word = `ANM_ID_VALUE;
    end
    if (sel_status) begin
      read_word[`ANM_STATUS_BUSY] = ctl_busy;
      read_word[`ANM_STATUS_HALTED] = halted;
      read_word[`ANM_STATUS_TABLE_BUSY] = table_busy;
      read_word[`ANM_STATUS_UNWINDING] = ctl_unwinding;
      read_word[`ANM_STATUS_JOBQ] = jobq_count;
      read_word[`ANM_STATUS_RESQ] = resq_count;
    end
    if (sel_result_tag) begin
      read_word[TAG_W-1:0] = result_head[RES_TAG_LSB+:TAG_W];
    end
    if (sel_result_status) begin
      read_word[`ANM_RESULT_CODE] = result_head[RES_CODE_LSB+:`ANM_RES_W];
      read_word[`ANM_RESULT_OVF] = result_head[RES_OVF_BIT];
      read_word[`ANM_RESULT_BLANK] = result_head[RES_BLANK_BIT];
      read_word[`ANM_RESULT_TOVF] = result_head[RES_TOVF_BIT];
      read_word[`ANM_RESULT_NBLANK] = result_head[RES_NBLANK_LSB+:`ANM_NBLANK_W];
      read_word[`ANM_RESULT_VALID] = |resq_count;
    end
    if (sel_result_records) begin
      read_word[`ANM_RECCNT_W-1:0] = result_head[RES_RECORDS_LSB+:`ANM_RECCNT_W];
    end
    if (sel_result_sat) begin
      read_word[`ANM_SATCNT_W-1:0] = result_head[RES_SAT_LSB+:`ANM_SATCNT_W];
    end
    if (sel_table_addr) begin
      read_word[`ANM_TADDR_W-1:0] = table_addr_reg;
    end
    if (sel_job_ctrl) begin
      read_word[`ANM_JC_LOOKS] = staging_reg[`ANM_JOB_LOOKS];
      read_word[`ANM_JC_EST] = staging_reg[`ANM_JOB_EST];
      read_word[`ANM_JC_FUSE_K] = staging_reg[`ANM_JOB_FUSE_K];
      read_word[`ANM_JC_POOLED] = staging_reg[`ANM_JOB_POOLED];
      read_word[`ANM_JC_FILTER] = staging_reg[`ANM_JOB_FILTER];
    end
    if (sel_job_size) begin
      read_word[`ANM_JS_RANGE]   = staging_reg[`ANM_JOB_RANGE];
      read_word[`ANM_JS_DOPPLER] = staging_reg[`ANM_JOB_DOPPLER];
    end
    if (sel_job_window) begin
      read_word[`ANM_JW_TR] = staging_reg[`ANM_JOB_TR];
      read_word[`ANM_JW_GR] = staging_reg[`ANM_JOB_GR];
      read_word[`ANM_JW_TD] = staging_reg[`ANM_JOB_TD];
      read_word[`ANM_JW_GD] = staging_reg[`ANM_JOB_GD];
    end
    if (sel_job_integ) begin
      read_word[`ANM_JI_SHIFT] = staging_reg[`ANM_JOB_SHIFT];
    end
    if (sel_job_censor) begin
      read_word = staging_reg[`ANM_JOB_CENSOR];
    end
    if (sel_job_osrank) begin
      read_word[`ANM_JO_K] = staging_reg[`ANM_JOB_OSK];
    end
    if (sel_job_weights) begin
      read_word[`ANM_JWT_A] = staging_reg[`ANM_JOB_WA];
      read_word[`ANM_JWT_B] = staging_reg[`ANM_JOB_WB];
    end
    if (sel_job_cap) begin
      read_word[`ANM_JCAP_CAP] = staging_reg[`ANM_JOB_CAP];
    end
    if (sel_job_trows) begin
      read_word[`ANM_JT_ROW] = staging_reg[`ANM_JOB_TROW];
      read_word[`ANM_JT_PREGION] = staging_reg[`ANM_JOB_PREGION];
    end
    if (sel_job_tag) begin
      read_word[`ANM_JTAG_TAG] = staging_reg[`ANM_JOB_TAG];
    end
    if (sel_rec_base_lo) begin
      read_word = rec_base[31:0];
    end
    if (sel_rec_base_hi) begin
      read_word[ADDR_HI_W-1:0] = rec_base[`ANM_ADDR_W-1:32];
    end
    if (sel_snap_base_lo) begin
      read_word = snap_base[31:0];
    end
    if (sel_snap_base_hi) begin
      read_word[ADDR_HI_W-1:0] = snap_base[`ANM_ADDR_W-1:32];
    end
    if (sel_job_cmap) begin
      read_word[`ANM_JCM_MODE]  = staging_reg[`ANM_JOB_CM_MODE];
      read_word[`ANM_JCM_SHIFT] = staging_reg[`ANM_JOB_CM_SHIFT];
    end
    if (sel_job_cmap_tc) begin
      read_word[`ANM_JTC_TC] = staging_reg[`ANM_JOB_CM_TC];
    end
    if (sel_job_intf) begin
      read_word[`ANM_JIF_MODE] = staging_reg[`ANM_JOB_IF_MODE];
    end
    if (sel_job_intf_ti) begin
      read_word[`ANM_JIF_TI] = staging_reg[`ANM_JOB_IF_TI];
    end
    if (sel_job_intf_pc) begin
      read_word = staging_reg[`ANM_JOB_IF_PC];
    end
    if (sel_mask_base_lo) begin
      read_word = mask_base[31:0];
    end
    if (sel_mask_base_hi) begin
      read_word[ADDR_HI_W-1:0] = mask_base[`ANM_ADDR_W-1:32];
    end
    if (sel_job_stagger) begin
      read_word[`ANM_JST_MODE]  = staging_reg[`ANM_JOB_ST_MODE];
      read_word[`ANM_JST_FOLDS] = staging_reg[`ANM_JOB_ST_FOLDS];
      read_word[`ANM_JST_TAU]   = staging_reg[`ANM_JOB_ST_TAU];
    end
    if (sel_job_rho1) begin
      read_word[`ANM_JRHO_RHO] = staging_reg[`ANM_JOB_ST_RHO(1)+:`ANM_RHO_W];
    end
    if (sel_job_rho2) begin
      read_word[`ANM_JRHO_RHO] = staging_reg[`ANM_JOB_ST_RHO(2)+:`ANM_RHO_W];
    end
    if (sel_job_rho3) begin
      read_word[`ANM_JRHO_RHO] = staging_reg[`ANM_JOB_ST_RHO(3)+:`ANM_RHO_W];
    end
    if (sel_chmask) begin
      read_word = chmask_padded[32*block_word+:32];
    end
    if (sel_look) begin
      case (block_word)
        LOOK_CUBE_LO: read_word = look_cube[31:0];
        LOOK_CUBE_HI: read_word[ADDR_HI_W-1:0] = look_cube[`ANM_ADDR_W-1:32];
        LOOK_DSTRIDE: read_word = look_dstride;
        LOOK_RSTRIDE: read_word = look_rstride;
        LOOK_MAP_LO: read_word = look_map[31:0];
        LOOK_MAP_HI: read_word[ADDR_HI_W-1:0] = look_map[`ANM_ADDR_W-1:32];
        LOOK_NFLOOR: read_word = look_nfloor;
        default: ;
      endcase
    end
    if (sel_cmap) begin
      case (cmap_word)
        CMAP_IN_LO:  read_word = cmap_in[31:0];
        CMAP_IN_HI:  read_word[ADDR_HI_W-1:0] = cmap_in[`ANM_ADDR_W-1:32];
        CMAP_OUT_LO: read_word = cmap_out[31:0];
        CMAP_OUT_HI: read_word[ADDR_HI_W-1:0] = cmap_out[`ANM_ADDR_W-1:32];
      endcase
    end
  end

  // APB front end
  anm_apb_front #(
      .QPTR_W  (QPTR_W),
      .RESULT_W(RESULT_W),
      .CFG_W   (`ANM_CFGERR_W)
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
      .table_error     (1'b0),
      .table_data_valid(table_rd_pending_reg),
      .table_data      (table_word),
      .apb_done        (apb_done),
      .full_strobe     (full_strobe),
      .reg_write       (reg_write),
      .job_start       (job_start),
      .job_taken       (job_taken),
      .job_ready       (job_pending),
      .jobq_push       (jobq_push),
      .jobq_wr_ptr     (jobq_wr_ptr),
      .jobq_rd_ptr     (jobq_rd_ptr),
      .jobq_count      (jobq_count),
      .job_end         (job_end),
      .end_code        (end_status),
      .result_entry    (result_entry),
      .result_head     (result_head),
      .resq_count      (resq_count),
      .halted          (halted),
      .abort_req       (abort_req),
      .watchdog_budget (watchdog_budget),
      .timeout         (timeout),
      .error_clear     (job_start),
      .cfg_load        (job_end),
      .cfg_err         (cfg_err),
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

  assign job_cfg = job_cfg_reg;

endmodule
