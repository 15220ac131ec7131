// Register file and APB slave rules

`include "anm_defs.vh"

module anm_regs_chk #(
    localparam int QUEUE_DEPTH = `ANM_QUEUE_DEPTH,
    localparam int QPTR_W = $clog2(QUEUE_DEPTH),
    localparam int QCOUNT_W = QPTR_W + 1,
    localparam logic [QCOUNT_W-1:0] QUEUE_FULL = QCOUNT_W'(QUEUE_DEPTH)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic [`ANM_APB_ADDR_W-1:0] paddr,
    input logic                       pwrite,
    input logic [`ANM_APB_DATA_W-1:0] pwdata,
    input logic [                3:0] pstrb,
    input logic [`ANM_APB_DATA_W-1:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic [     `ANM_IRQ_W-1:0] irq_status,
    input logic [     `ANM_IRQ_W-1:0] irq_en,
    input logic [       QCOUNT_W-1:0] jobq_count,
    input logic [       QCOUNT_W-1:0] resq_count,
    input logic                       job_start,
    input logic                       job_end,
    input logic                       abort_req,
    input logic                       table_busy,
    input logic                       tbl_rd_en,
    input logic                       table_rd_pending,
    input logic                       rd_err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] rd_err_source,
    input logic                       wr_err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] wr_err_source,
    input logic                       err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] err_source,
    input logic [     `ANM_RES_W-1:0] end_status,
    input logic                       blank_tested,
    input logic [  `ANM_NBLANK_W-1:0] blank_count,
    input logic                       result_blank,
    input logic [  `ANM_NBLANK_W-1:0] result_nblank,
    input logic                       table_overflow,
    input logic                       result_tovf
);

  // The STATUS fields hold the counts
  localparam logic [`ANM_APB_DATA_W-1:0] STATUS_ONES = '1;
  localparam int STATUS_JOBQ_W = $bits(STATUS_ONES[`ANM_STATUS_JOBQ]);
  localparam int STATUS_RESQ_W = $bits(STATUS_ONES[`ANM_STATUS_RESQ]);

  initial begin
    a_jobq_fits_status :
    assert (QCOUNT_W <= STATUS_JOBQ_W)
    else $error("job queue count of %0d bits does not fit STATUS.JOBQ", QCOUNT_W);
    a_resq_fits_status :
    assert (QCOUNT_W <= STATUS_RESQ_W)
    else $error("result queue count of %0d bits does not fit STATUS.RESQ", QCOUNT_W);
  end

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("PREADY high in reset");

  a_pready_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !$isunknown(pready))
  else $error("PREADY unknown");

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      pslverr |-> pready && psel && penable)
  else $error("PSLVERR outside a completing access");

  a_table_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      psel && penable && paddr == `ANM_REG_TABLE_DATA && table_busy && !table_rd_pending
      |-> !pready)
  else $error("TABLE_DATA answered while the sequencer owns the table");

  a_other_no_wait :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      psel && penable && paddr != `ANM_REG_TABLE_DATA |-> pready)
  else $error("wait state on a register other than TABLE_DATA");

  // Queues
  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) jobq_count <= QUEUE_FULL)
  else $error("job queue count above its depth");

  a_resq_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) resq_count <= QUEUE_FULL)
  else $error("result queue count above its depth");

  a_start_nonempty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> jobq_count != 0)
  else $error("job_start with an empty job queue");

  a_result_reserved :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> resq_count < QUEUE_FULL)
  else $error("job ended into a full result queue");

  a_abort_empties :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) abort_req |-> jobq_count <= 1)
  else $error("job queue not emptied by abort");

  // Error capture: the first error of a job, the read side when both fail
  // at once, with the source code as the unit gave it
  a_err_source_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && !err_valid && rd_err_valid |=> err_valid && err_source == $past(
      rd_err_source
  ))
  else $error("read error source not captured");

  a_err_source_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && !err_valid && !rd_err_valid && wr_err_valid |=>
        err_valid && err_source == $past(
      wr_err_source
  ))
  else $error("write error source not captured");

  a_err_source_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && err_valid |=> err_valid && $stable(
      err_source
  ))
  else $error("captured error replaced before the next job");

  a_err_source_code :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      err_valid |-> err_source <= `ANM_ERR_SRC_MASK)
  else $error("error source code out of range");

  // Interference and stagger staging registers: a model of each, reset to 0
  // and written by every completed full-strobe write, against every read
  localparam int IF_REGS = 13;
  logic [31:0] if_addr [IF_REGS];
  logic [31:0] if_mask [IF_REGS];
  logic [31:0] if_model[IF_REGS];

  always_comb begin
    if_addr[0] = 32'(`ANM_REG_JOB_INTF);
    if_mask[0] = 32'h0000_0003;
    if_addr[1] = 32'(`ANM_REG_JOB_INTF_TI);
    if_mask[1] = 32'h00FF_FFFF;
    if_addr[2] = 32'(`ANM_REG_JOB_INTF_PC);
    if_mask[2] = 32'hFFFF_FFFF;
    if_addr[3] = 32'(`ANM_REG_MASK_BASE_LO);
    if_mask[3] = 32'hFFFF_FFFF;
    if_addr[4] = 32'(`ANM_REG_MASK_BASE_HI);
    if_mask[4] = 32'h0000_00FF;
    for (int l = 0; l < 4; l++) begin
      if_addr[5+l] = 32'(`ANM_REG_LOOK0) + 32'(l) * 32'h20 + 32'(`ANM_REG_LOOK_NFLOOR);
      if_mask[5+l] = 32'hFFFF_FFFF;
    end
    if_addr[9] = 32'(`ANM_REG_JOB_STAGGER);
    if_mask[9] = 32'h00FF_0701;
    for (int l = 0; l < 3; l++) begin
      if_addr[10+l] = 32'(`ANM_REG_JOB_RHO1) + 32'(l) * 32'h4;
      if_mask[10+l] = 32'h0003_FFFF;
    end
  end

  wire apb_done = psel && penable && pready;
  wire apb_write_ok = apb_done && pwrite && !pslverr && pstrb == 4'hF;
  wire apb_read_ok = apb_done && !pwrite && !pslverr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < IF_REGS; i++) if_model[i] <= '0;
    end else if (apb_write_ok) begin
      for (int i = 0; i < IF_REGS; i++) begin
        if (32'(paddr) == if_addr[i]) if_model[i] <= pwdata & if_mask[i];
      end
    end
  end

  for (genvar i = 0; i < IF_REGS; i++) begin : g_if_reg
    a_if_readback :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        apb_read_ok && 32'(paddr) == if_addr[i] |-> prdata == if_model[i])
    else $error("register %h read %h, expected %h", paddr, prdata, if_model[i]);

    a_if_writable :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n))
        apb_done && 32'(paddr) == if_addr[i] |-> !pslverr || (pwrite && pstrb != 4'hF))
    else $error("full write or read of register %h answered PSLVERR", paddr);
  end

  a_look_word7_unmapped :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      apb_done && paddr[15:7] == 9'(`ANM_REG_LOOK0 >> 7) && paddr[4:0] == 5'h1C |-> pslverr)
  else $error("offset 0x1C of a look block answered without PSLVERR");

  a_stagger_gap_unmapped :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      apb_done && paddr == 16'h017C |-> pslverr)
  else $error("offset 0x17C answered without PSLVERR");

  // Match table overflow, sampled at job end and never for a CONFIG result
  a_result_tovf :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> result_tovf == (table_overflow && end_status != `ANM_RES_CONFIG))
  else $error("result TOVF is not the table overflow sampled at job end");

  // Result blanking fields, sampled at job end
  a_result_blank :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> result_blank == (blank_tested && end_status != `ANM_RES_CONFIG) &&
          result_nblank == (result_blank ? blank_count : '0))
  else $error("result blank fields are not those sampled at job end");

  // Interrupt and table port
  a_irq_level :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_en)
  ))
  else $error("irq does not follow IRQ_STATUS and IRQ_EN");

  a_table_owned :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) tbl_rd_en |-> table_busy)
  else $error("sequencer table read without table_busy");

endmodule

bind anm_regs anm_regs_chk u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (s_apb_psel),
    .penable         (s_apb_penable),
    .paddr           (s_apb_paddr),
    .pwrite          (s_apb_pwrite),
    .pwdata          (s_apb_pwdata),
    .pstrb           (s_apb_pstrb),
    .prdata          (s_apb_prdata),
    .pready          (s_apb_pready),
    .pslverr         (s_apb_pslverr),
    .irq             (irq),
    .irq_status      (u_front.irq_status_reg),
    .irq_en          (u_front.irq_en_reg),
    .jobq_count      (jobq_count),
    .resq_count      (resq_count),
    .job_start       (job_start),
    .job_end         (job_end),
    .abort_req       (abort_req),
    .table_busy      (table_busy),
    .tbl_rd_en       (tbl_rd_en),
    .table_rd_pending(table_rd_pending_reg),
    .rd_err_valid    (rd_err_valid),
    .rd_err_source   (rd_err_source),
    .wr_err_valid    (wr_err_valid),
    .wr_err_source   (wr_err_source),
    .err_valid       (u_front.err_valid_reg),
    .err_source      (u_front.err_source_reg),
    .end_status      (end_status),
    .blank_tested    (blank_tested),
    .blank_count     (blank_count),
    .result_blank    (result_blank),
    .result_nblank   (result_nblank),
    .table_overflow  (table_overflow),
    .result_tovf     (result_tovf)
);
