// Register file and APB slave rules

`include "anm_defs.vh"

module anm_regs_chk (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       psel,
    input logic                       penable,
    input logic [`ANM_APB_ADDR_W-1:0] paddr,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic [     `ANM_IRQ_W-1:0] irq_status,
    input logic [     `ANM_IRQ_W-1:0] irq_en,
    input logic [                2:0] jobq_count,
    input logic [                2:0] resq_count,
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
    input logic [ `ANM_ERR_SRC_W-1:0] err_source
);

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("PREADY high in reset");

  a_pready_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(pready))
  else $error("PREADY unknown");

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready && psel && penable)
  else $error("PSLVERR outside a completing access");

  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && paddr == `ANM_REG_TABLE_DATA && table_busy && !table_rd_pending
      |-> !pready)
  else $error("TABLE_DATA answered while the sequencer owns the table");

  a_other_no_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      psel && penable && paddr != `ANM_REG_TABLE_DATA |-> pready)
  else $error("wait state on a register other than TABLE_DATA");

  // Queues
  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) jobq_count <= `ANM_QUEUE_DEPTH)
  else $error("job queue count above its depth");

  a_resq_bound :
  assert property (@(posedge clk) disable iff (!rst_n) resq_count <= `ANM_QUEUE_DEPTH)
  else $error("result queue count above its depth");

  a_start_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) job_start |-> jobq_count != 0)
  else $error("job_start with an empty job queue");

  a_result_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) job_end |-> resq_count < `ANM_QUEUE_DEPTH)
  else $error("job ended into a full result queue");

  a_abort_empties :
  assert property (@(posedge clk) disable iff (!rst_n) abort_req |-> jobq_count <= 1)
  else $error("job queue not emptied by abort");

  // Error capture: the first error of a job, the read side when both fail
  // at once, with the source code as the unit gave it
  a_err_source_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_start && !err_valid && rd_err_valid |=> err_valid && err_source == $past(
      rd_err_source
  ))
  else $error("read error source not captured");

  a_err_source_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_start && !err_valid && !rd_err_valid && wr_err_valid |=>
        err_valid && err_source == $past(
      wr_err_source
  ))
  else $error("write error source not captured");

  a_err_source_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      !job_start && err_valid |=> err_valid && $stable(
      err_source
  ))
  else $error("captured error replaced before the next job");

  a_err_source_code :
  assert property (@(posedge clk) disable iff (!rst_n) err_valid |-> err_source <= `ANM_ERR_SRC_CM_WR)
  else $error("error source code out of range");

  // Interrupt and table port
  a_irq_level :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_en)
  ))
  else $error("irq does not follow IRQ_STATUS and IRQ_EN");

  a_table_owned :
  assert property (@(posedge clk) disable iff (!rst_n) tbl_rd_en |-> table_busy)
  else $error("sequencer table read without table_busy");

endmodule

bind anm_regs anm_regs_chk u_regs_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (s_apb_psel),
    .penable         (s_apb_penable),
    .paddr           (s_apb_paddr),
    .pready          (s_apb_pready),
    .pslverr         (s_apb_pslverr),
    .irq             (irq),
    .irq_status      (irq_status_reg),
    .irq_en          (irq_en_reg),
    .jobq_count      (jobq_count_reg),
    .resq_count      (resq_count_reg),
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
    .err_valid       (err_valid_reg),
    .err_source      (err_source_reg)
);
