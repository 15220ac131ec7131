// Integrator checks

`include "anm_defs.vh"

module anm_integ_chk (
    input logic                     clk,
    input logic                     rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the interference mode is checked
    input logic [   `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     job_clear,
    input logic                     unwind,
    input logic                     cube_valid,
    input logic                     cube_ready,
    input logic [  `ANM_RTAG_W-1:0] cube_tag,
    input logic                     cube_last,
    input logic                     rb_valid,
    input logic                     rb_ready,
    input logic                     mw_valid,
    input logic                     mw_ready,
    input logic [  `ANM_WORD_W-1:0] word,
    input logic [  `ANM_LOOK_W-1:0] word_look,
    input logic                     word_row_end,
    input logic [`ANM_SATCNT_W-1:0] sat_count,
    input logic                     idle,
    input logic [              4:0] beat_reg,
    input logic [              2:0] reserved_reg,
    input logic [              2:0] queue_count,
    input logic                     queue_in_ready,
    input logic                     round_valid_reg,
    input logic                     retire
);

  // Both flushes drop the queue, so the fork rules pause around them
  logic flush_seen_reg;
  always_ff @(posedge clk) flush_seen_reg <= rst_n && (job_clear || unwind);
  wire fork_rst_n = rst_n && !job_clear && !unwind && !flush_seen_reg;

  anm_handshake_chk #(
      .WIDTH(`ANM_WORD_W + `ANM_LOOK_W + 1)
  ) u_rb_chk (
      .clk    (clk),
      .rst_n  (fork_rst_n),
      .valid  (rb_valid),
      .ready  (rb_ready),
      .payload({word_row_end, word_look, word})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_WORD_W + `ANM_LOOK_W + 1)
  ) u_mw_chk (
      .clk    (clk),
      .rst_n  (fork_rst_n),
      .valid  (mw_valid),
      .ready  (mw_ready),
      .payload({word_row_end, word_look, word})
  );

  // Queue reservation
  a_queue_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) round_valid_reg |-> queue_in_ready)
  else $error("integ word arrived at a full queue");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reserved_reg <= 3'd4 && queue_count <= reserved_reg)
  else $error("integ reservation count out of range");

  // Word retires only once both consumers have it
  a_retire_both :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      retire |-> (!rb_valid || rb_ready) && (!mw_valid || mw_ready))
  else $error("integ word retired before both consumers took it");

  // Input stream
  a_cube_sink :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cube_valid |-> cube_tag[`ANM_RTAG_SINK] == `ANM_SINK_CUBE)
  else $error("integ got a beat not tagged for the cube sink");

  a_run_whole_cells :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cube_valid && cube_ready && cube_last |-> beat_reg == 5'd23)
  else $error("integ run ended inside a cell");

  a_no_accept_unwind :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) unwind |-> !cube_ready)
  else $error("integ accepted a beat during unwind");

  a_idle_empty :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) idle |-> !rb_valid && !mw_valid)
  else $error("integ idle with a word pending");

  // Blanking job: rowbuf reads the maps back, so the words go to the map
  // writer alone and retire as soon as it takes them
  logic blank_job_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank_job_reg <= 1'b0;
    end else if (job_clear) begin
      blank_job_reg <= (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);
    end
  end

  a_blank_no_rb :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blank_job_reg |-> !rb_valid)
  else $error("integ offered a word to rowbuf in a blanking job");

  a_blank_retire :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      blank_job_reg && mw_valid && mw_ready |-> retire)
  else $error("integ word of a blanking job waited after the map writer took it");

  // Saturation count
  a_sat_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && !$past(job_clear) |->
        sat_count == $past(sat_count) || sat_count == $past(sat_count) + 1'b1)
  else $error("integ saturation count jumped");

  a_sat_clear :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear |=> sat_count == '0)
  else $error("integ saturation count not cleared");

endmodule

bind anm_integ anm_integ_chk u_integ_chk (.*);
