// Bound checks of the angle register file

`include "anm_angle_defs.vh"

module anm_angle_regs_chk #(
    localparam int QUEUE_DEPTH = `ANG_QUEUE_DEPTH,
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
    input logic [`ANM_APB_STRB_W-1:0] pstrb,
    input logic [`ANM_APB_DATA_W-1:0] prdata,
    input logic                       pready,
    input logic                       pslverr,
    input logic                       irq,
    input logic [                2:0] irq_status,
    input logic [                2:0] irq_en,
    input logic [       QCOUNT_W-1:0] jobq_count,
    input logic [       QCOUNT_W-1:0] resq_count,
    input logic                       head_valid,
    input logic                       job_start,
    input logic                       job_end,
    input logic [    `ANG_CODE_W-1:0] end_code,
    input logic [     `ANG_CFG_W-1:0] end_cfg,
    input logic                       wd_expire,
    input logic                       abort_req,
    input logic                       running,
    input logic                       halted,
    input logic [                1:0] bank_use,
    input logic [                1:0] table_state,
    input logic                       table_bank,
    input logic                       table_write_go,
    input logic                       table_read_go,
    input logic                       reader_bank,
    input logic                       chk_en,
    input logic [      `ANG_CH_W-1:0] chk_index,
    input logic                       cal_chan_en,
    input logic [      `ANG_CH_W-1:0] cal_chan_index,
    input logic                       cal_coef_en,
    input logic [`ANG_COEF_IDX_W-1:0] cal_coef_index,
    input logic                       rd_err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] rd_err_source,
    input logic                       wr_err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] wr_err_source,
    input logic                       err_valid,
    input logic [ `ANM_ERR_SRC_W-1:0] err_source,
    input logic [     `ANG_CFG_W-1:0] cfg_err,
    input logic [                3:0] reset_flags
);

  localparam int IRQ_JOB_END = 0;
  localparam int IRQ_ERROR = 1;
  localparam int IRQ_TIMEOUT = 2;

  // The front end decodes the angle block with the CFAR block's names, so
  // every offset, IRQ bit and end code it uses must be the same in the angle
  // map, and CFG_ERR must fit in one APB word
  initial begin
    a_map_ctrl :
    assert (`ANG_REG_CTRL == `ANM_REG_CTRL)
    else $error("ANG_REG_CTRL differs from ANM_REG_CTRL");
    a_map_irq_en :
    assert (`ANG_REG_IRQ_EN == `ANM_REG_IRQ_EN)
    else $error("ANG_REG_IRQ_EN differs from ANM_REG_IRQ_EN");
    a_map_irq_status :
    assert (`ANG_REG_IRQ_STATUS == `ANM_REG_IRQ_STATUS)
    else $error("ANG_REG_IRQ_STATUS differs from ANM_REG_IRQ_STATUS");
    a_map_watchdog :
    assert (`ANG_REG_WATCHDOG == `ANM_REG_WATCHDOG)
    else $error("ANG_REG_WATCHDOG differs from ANM_REG_WATCHDOG");
    a_map_err_info :
    assert (`ANG_REG_ERR_INFO == `ANM_REG_ERR_INFO)
    else $error("ANG_REG_ERR_INFO differs from ANM_REG_ERR_INFO");
    a_map_err_lo :
    assert (`ANG_REG_ERR_LO == `ANM_REG_ERR_ADDR_LO)
    else $error("ANG_REG_ERR_LO differs from ANM_REG_ERR_ADDR_LO");
    a_map_err_hi :
    assert (`ANG_REG_ERR_HI == `ANM_REG_ERR_ADDR_HI)
    else $error("ANG_REG_ERR_HI differs from ANM_REG_ERR_ADDR_HI");
    a_map_outstanding :
    assert (`ANG_REG_OUTST == `ANM_REG_OUTSTANDING)
    else $error("ANG_REG_OUTST differs from ANM_REG_OUTSTANDING");
    a_map_cfg_err :
    assert (`ANG_REG_CFG_ERR == `ANM_REG_CFG_ERR)
    else $error("ANG_REG_CFG_ERR differs from ANM_REG_CFG_ERR");
    a_map_code_width :
    assert (`ANG_CODE_W == `ANM_RES_W)
    else $error("ANG_CODE_W differs from ANM_RES_W");
    a_map_code_config :
    assert (`ANG_CODE_CONFIG == `ANM_RES_CONFIG)
    else $error("ANG_CODE_CONFIG differs from ANM_RES_CONFIG");
    a_map_code_bus :
    assert (`ANG_CODE_BUS == `ANM_RES_BUS)
    else $error("ANG_CODE_BUS differs from ANM_RES_BUS");
    a_map_code_timeout :
    assert (`ANG_CODE_TIMEOUT == `ANM_RES_TIMEOUT)
    else $error("ANG_CODE_TIMEOUT differs from ANM_RES_TIMEOUT");
    a_map_irq_bits :
    assert (IRQ_JOB_END == `ANM_IRQ_JOB_END && IRQ_ERROR == `ANM_IRQ_ERROR &&
        IRQ_TIMEOUT == `ANM_IRQ_TIMEOUT)
    else $error("angle IRQ_STATUS bits differ from ANM_IRQ_*");
    a_map_cfg_width :
    assert (`ANG_CFG_W <= `ANM_APB_DATA_W)
    else $error("ANG_CFG_W exceeds the APB data width");
  end

  wire access = psel && penable;
  wire done = access && pready;
  wire table_access = access && paddr == `ANG_REG_TBL_DATA;
  wire reader_reads = chk_en || cal_chan_en || cal_coef_en;
  wire end_error = job_end && (end_code == `ANG_CODE_CONFIG || end_code == `ANG_CODE_BUS);
  wire irq_clear_write = done && pwrite && !pslverr && paddr == `ANG_REG_IRQ_STATUS;

  // APB
  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready)
  else $error("PREADY high in reset");

  a_pready_known :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) access |-> !$isunknown(pready))
  else $error("PREADY unknown in an access phase");

  a_pslverr_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) pslverr |-> done)
  else $error("PSLVERR outside a completing access");

  a_error_reads_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && pslverr && !pwrite |-> prdata == '0)
  else $error("refused read returned data");

  a_other_no_wait :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) access && !table_access |-> pready)
  else $error("wait state on a register other than TABLE_DATA");

  // TABLE_DATA: one wait state, then an answer or one more for a read
  a_table_first_waits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && table_access && !$past(access) |-> !pready)
  else $error("TABLE_DATA answered without a wait state");

  a_table_two_waits :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      table_access && !pready ##1 table_access && !pready |=> table_access && pready)
  else $error("TABLE_DATA took more than two wait states");

  a_table_write_one_wait :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      table_access && pwrite && !pready |=> pready)
  else $error("TABLE_DATA write took more than one wait state");

  a_table_state_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && table_state != 2'd0 |-> $past(table_access))
  else $error("TABLE_DATA phase without an access");

  // Banks: no APB access reaches a bank in use, and no reader meets the APB
  a_table_free_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      table_write_go |-> !bank_use[table_bank])
  else $error("TABLE_DATA write to bank %0d in use", table_bank);

  a_table_free_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      table_read_go |-> !bank_use[table_bank])
  else $error("TABLE_DATA read of bank %0d in use", table_bank);

  a_table_refused_in_use :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      done && table_access && table_state == 2'd1 && bank_use[table_bank] |-> pslverr)
  else $error("TABLE_DATA access to a bank in use answered OKAY");

  a_port_not_shared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (table_write_go || table_read_go) && reader_reads |-> table_bank != reader_bank)
  else $error("APB and a table reader on one bank");

  a_reader_bank_in_use :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reader_reads |-> bank_use[reader_bank])
  else $error("table read of a bank that no job holds");

  a_reader_running :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reader_reads |-> running || job_start)
  else $error("table read with no job running");

  a_readers_apart :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(chk_en && cal_chan_en))
  else $error("chk_en and cal_chan_en in one cycle");

  a_reader_index :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (!chk_en || chk_index < `ANG_CHANNELS) && (!cal_chan_en || cal_chan_index < `ANG_CHANNELS)
      && (!cal_coef_en || cal_coef_index < `ANG_COEFS))
  else $error("table read index out of range");

  // Queues and job start
  a_jobq_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) jobq_count <= QUEUE_FULL)
  else $error("job queue count above its depth");

  a_resq_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) resq_count <= QUEUE_FULL)
  else $error("result queue count above its depth");

  a_start_head_valid :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> head_valid)
  else $error("job_start without head_valid");

  a_head_valid_rule :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      head_valid |-> jobq_count != 0 && !halted && resq_count < QUEUE_FULL && !running)
  else $error("head_valid outside its rule");

  a_end_running :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> running && !job_start)
  else $error("job_end with no job running");

  a_result_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |-> resq_count < QUEUE_FULL)
  else $error("job ended into a full result queue");

  a_abort_empties :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      abort_req |-> jobq_count <= 1 && !head_valid)
  else $error("job queue not emptied by abort");

  a_cfg_only_config :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code != `ANG_CODE_CONFIG |-> end_cfg == '0)
  else $error("config failures reported with a status other than CONFIG");

  a_cfg_cleared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |=> cfg_err == '0)
  else $error("CFG_ERR not cleared at job start");

  // Error capture
  a_err_cleared :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |=> !err_valid)
  else $error("ERR_INFO not cleared at job start");

  a_err_read_first :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && !err_valid && rd_err_valid |=> err_valid && err_source == $past(
      rd_err_source
  ))
  else $error("read error not captured");

  a_err_write :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && !err_valid && !rd_err_valid && wr_err_valid |=>
        err_valid && err_source == $past(
      wr_err_source
  ))
  else $error("write error not captured");

  a_err_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_start && err_valid |=> err_valid && $stable(
      err_source
  ))
  else $error("captured error replaced before the next job");

  // Interrupts
  a_irq_level :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_en)
  ))
  else $error("irq does not follow IRQ_STATUS and IRQ_EN");

  a_irq_job_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end |=> irq_status[IRQ_JOB_END])
  else $error("JOB_END not set by a job end");

  a_irq_error :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      end_error |=> irq_status[IRQ_ERROR])
  else $error("ERROR not set by a CONFIG or BUS end");

  a_irq_timeout :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      wd_expire |=> irq_status[IRQ_TIMEOUT])
  else $error("TIMEOUT not set by the watchdog");

  // Each IRQ_STATUS bit rises only with its cause and falls only when a
  // write of one clears it
  wire [2:0] irq_cause = {wd_expire, end_error, job_end};

  for (genvar i = 0; i < 3; i++) begin : g_irq_bit
    a_irq_rise_cause :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
        rst_n
    ) && irq_status[i] && !$past(
        irq_status[i]
    ) |-> $past(
        irq_cause[i]
    ))
    else $error("IRQ_STATUS bit %0d set without its cause", i);

    a_irq_fall_cleared :
    assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(
        rst_n
    ) && !irq_status[i] && $past(
        irq_status[i]
    ) |-> $past(
        irq_clear_write && pwdata[i]
    ) && !$past(
        irq_cause[i]
    ))
    else $error("IRQ_STATUS bit %0d cleared without a write of one", i);
  end

  // Reset values: queues empty, no job, no halt, interrupts and captures
  // clear, staging and TABLE_ADDR zero (reset_flags gathers the wide ones)
  a_reset_values :
  assert property (@(posedge clk) !$past(
      rst_n
  ) && rst_n |-> jobq_count == 0 && resq_count == 0 && !running && !halted && irq_status == 0 &&
      irq_en == 0 && !irq && !abort_req && !err_valid && cfg_err == 0 && table_state == 2'd0 &&
      reset_flags == 4'hF)
  else $error("register not at its reset value after reset");

endmodule

bind anm_angle_regs anm_angle_regs_chk u_angle_regs_chk (
    .clk(clk),
    .rst_n(rst_n),
    .psel(s_apb_psel),
    .penable(s_apb_penable),
    .paddr(s_apb_paddr),
    .pwrite(s_apb_pwrite),
    .pwdata(s_apb_pwdata),
    .pstrb(s_apb_pstrb),
    .prdata(s_apb_prdata),
    .pready(s_apb_pready),
    .pslverr(s_apb_pslverr),
    .irq(irq),
    .irq_status(u_front.irq_status_reg),
    .irq_en(u_front.irq_en_reg),
    .jobq_count(jobq_count),
    .resq_count(resq_count),
    .head_valid(head_valid),
    .job_start(job_start),
    .job_end(job_end),
    .end_code(end_code),
    .end_cfg(end_cfg),
    .wd_expire(wd_expire),
    .abort_req(abort_req),
    .running(running_reg),
    .halted(halted),
    .bank_use(bank_use),
    .table_state(table_state_reg),
    .table_bank(table_bank_reg),
    .table_write_go(table_write_go),
    .table_read_go(table_read_go),
    .reader_bank(reader_bank),
    .chk_en(chk_en),
    .chk_index(chk_index),
    .cal_chan_en(cal_chan_en),
    .cal_chan_index(cal_chan_index),
    .cal_coef_en(cal_coef_en),
    .cal_coef_index(cal_coef_index),
    .rd_err_valid(rd_err_valid),
    .rd_err_source(rd_err_source),
    .wr_err_valid(wr_err_valid),
    .wr_err_source(wr_err_source),
    .err_valid(u_front.err_valid_reg),
    .err_source(u_front.err_source_reg),
    .cfg_err(u_front.cfg_err_reg),
    .reset_flags({
      staging_reg == '0,
      u_front.watchdog_reg == 32'd0,
      {table_index_reg, table_kind_reg, table_bank_reg} == '0,
      u_front.err_addr_reg == '0
    })
);
