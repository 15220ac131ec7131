// Row buffer checks

`include "anm_defs.vh"

module anm_rowbuf_chk #(
    parameter SLOTS  = `ANM_SLOTS,
    parameter FILL_W = 9
) (
    input logic                      clk,
    input logic                      rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the size, range window and interference mode fields are checked
    input logic [    `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      job_clear,
    input logic                      unwind,
    input logic                      fill_valid,
    input logic                      fill_ready,
    input logic [   `ANM_WORD_W-1:0] fill_word,
    input logic [   `ANM_LOOK_W-1:0] fill_look,
    input logic                      fill_row_end,
    input logic                      mapbk_valid,
    input logic                      mapbk_ready,
    input logic [   `ANM_DATA_W-1:0] mapbk_data,
    input logic [   `ANM_RTAG_W-1:0] mapbk_tag,
    input logic                      mapbk_last,
    input logic                      det_room,
    input logic                      cm_room,
    input logic                      cm_step,
    input logic                      sc_valid,
    input logic                      sc_first,
    input logic [         SLOTS-1:0] sc_arm_a_mask,
    input logic [         SLOTS-1:0] sc_arm_b_mask,
    input logic [         SLOTS-1:0] sc_prev_mask,
    input logic [         SLOTS-1:0] sc_next_mask,
    input logic [    `ANM_COL_W-1:0] sc_lead_col,
    input logic                      sc_lead_valid,
    input logic [`ANM_MAX_LOOKS-1:0] sc_lead_blank,
    input logic [  `ANM_RANGE_W-1:0] bl_col,
    input logic [`ANM_MAX_LOOKS-1:0] bl_flags,
    input logic                      scan_done,
    input logic                      slots_free,
    input logic                      idle,
    input logic [        FILL_W-1:0] fill_index_reg,
    input logic [        FILL_W-1:0] fill_total_reg,
    input logic [         SLOTS-1:0] fill_slot_reg,
    input logic [   `ANM_LOOK_W-1:0] fill_look_reg,
    input logic [  `ANM_RANGE_W-1:0] fill_col_reg,
    input logic [  `ANM_RANGE_W-1:0] range_reg,
    input logic [  `ANM_NLOOK_W-1:0] last_look_reg,
    input logic                      write_phase_reg,
    input logic                      fill_port_active,
    input logic [         SLOTS-1:0] slot_is_full,
    input logic [         SLOTS-1:0] window_rot_reg,
    input logic [         SLOTS-1:0] cut_rot_reg,
    input logic [         SLOTS-1:0] base_rot_reg,
    input logic                      step_fire,
    input logic                      step_last,
    input logic [    `ANM_COL_W-1:0] lead_col_reg,
    input logic                      lead_read,
    input logic                      col_read,
    input logic [`ANM_DOPPLER_W-1:0] scan_row_reg,
    input logic [`ANM_DOPPLER_W-1:0] last_row_reg,
    input logic [               3:0] job_half,
    input logic [SLOTS*`ANM_LOOK_BUS_W-1:0] sc_col_data,
    input logic [ `ANM_LOOK_BUS_W-1:0] sc_lead_data
);

  logic flush_seen_reg;
  always_ff @(posedge clk) flush_seen_reg <= rst_n && (job_clear || unwind);
  wire hs_rst_n = rst_n && !job_clear && !unwind && !flush_seen_reg;

  // Handshakes
  anm_handshake_chk #(
      .WIDTH(`ANM_WORD_W + `ANM_LOOK_W + 1)
  ) u_fill_chk (
      .clk    (clk),
      .rst_n  (hs_rst_n),
      .valid  (fill_valid),
      .ready  (fill_ready),
      .payload({fill_row_end, fill_look, fill_word})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + `ANM_RTAG_W + 1)
  ) u_mapbk_chk (
      .clk    (clk),
      .rst_n  (hs_rst_n),
      .valid  (mapbk_valid),
      .ready  (mapbk_ready),
      .payload({mapbk_last, mapbk_tag, mapbk_data})
  );

  // Tags agree with our own counts
  a_fill_tags :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      fill_valid && fill_ready |->
        fill_look == fill_look_reg && fill_row_end == (fill_col_reg + 1'b1 == range_reg))
  else $error("rowbuf fill word look or row end disagrees with the count");

  // Read-back beats are counted here, because a beat may be taken while
  // the previous one is still being written
  logic [`ANM_LOOK_W-1:0] back_look_reg;
  logic [`ANM_RANGE_W-1:0] back_col_reg;
  wire back_row_end = ({1'b0, back_col_reg} + 11'd8 >= {1'b0, range_reg});

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      back_look_reg <= '0;
      back_col_reg  <= '0;
    end else if (mapbk_valid && mapbk_ready) begin
      back_col_reg <= back_row_end ? '0 : back_col_reg + 10'd8;
      if (back_row_end)
        back_look_reg <= ({1'b0, back_look_reg} == last_look_reg) ? '0 : back_look_reg + 1'b1;
    end
  end

  a_mapbk_tags :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      mapbk_valid && mapbk_ready |->
        mapbk_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK &&
        mapbk_tag[`ANM_RTAG_LOOK] == back_look_reg && mapbk_last == back_row_end)
  else $error("rowbuf read-back beat tag or last disagrees with the count");

  a_one_source :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(fill_ready && mapbk_ready))
  else $error("rowbuf ready to both fill sources");

  // Slot ownership: writes go only to a slot that is not held, scans read
  // only held slots, and a slot never serves the fill and a scan at once
  a_write_not_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      fill_port_active |-> (fill_slot_reg & slot_is_full) == '0)
  else $error("rowbuf fill wrote a held slot");

  a_scan_reads_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      step_fire |-> (window_rot_reg & ~slot_is_full) == '0)
  else $error("rowbuf scan step with an incomplete window");

  a_port_exclusive :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      fill_port_active |->
        (fill_slot_reg & ((cut_rot_reg & {SLOTS{lead_read}}) |
                          (window_rot_reg & {SLOTS{col_read}}))) == '0)
  else $error("rowbuf slot port claimed by fill and scan");

  a_fill_slot_onehot :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $onehot(fill_slot_reg))
  else $error("rowbuf fill slot pointer not one-hot");

  // Independent owner record: the fill index that each slot last took a
  // write from. The functions below take every value as an argument, so
  // the assertions see sampled values only.
  logic [SLOTS*FILL_W-1:0] owner_reg;
  logic [SLOTS-1:0] owned_reg;
  wire [SLOTS-1:0] slot_write = fill_port_active && write_phase_reg ? fill_slot_reg : '0;

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || job_clear) begin
        owned_reg[s] <= 1'b0;
      end else if (slot_write[s]) begin
        owned_reg[s] <= 1'b1;
        owner_reg[s*FILL_W+:FILL_W] <= fill_index_reg;
      end
    end
  end

  // Every window slot of a scan step still holds the fill index that the
  // window expects there
  function automatic logic window_owned(input logic [`ANM_DOPPLER_W-1:0] row,
                                        input logic [SLOTS-1:0] window,
                                        input logic [SLOTS-1:0] base,
                                        input logic [SLOTS-1:0] owned,
                                        input logic [SLOTS*FILL_W-1:0] owner);
    int base_slot;
    int offset;
    base_slot = 0;
    for (int s = 0; s < SLOTS; s++) if (base[s]) base_slot = s;
    window_owned = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      offset = (s - base_slot + SLOTS) % SLOTS;
      if (window[s] && (!owned[s] || owner[s*FILL_W+:FILL_W] != FILL_W'(row + offset))) begin
        window_owned = 1'b0;
      end
    end
  endfunction

  a_no_overwrite :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step_fire |-> window_owned(
      scan_row_reg, window_rot_reg, base_rot_reg, owned_reg, owner_reg
  ))
  else $error("rowbuf window slot overwritten before its last scan");

  // A fill index stays in use until the scan of its own row has ended, and
  // no other index may write its slot before then
  function automatic logic reuse_safe(input logic [SLOTS-1:0] written,
                                      input logic [SLOTS-1:0] owned,
                                      input logic [SLOTS*FILL_W-1:0] owner,
                                      input logic [FILL_W-1:0] index,
                                      input logic [`ANM_DOPPLER_W-1:0] row, input logic done);
    logic [FILL_W-1:0] old;
    reuse_safe = 1'b1;
    for (int s = 0; s < SLOTS; s++) begin
      old = owner[s*FILL_W+:FILL_W];
      if (written[s] && owned[s] && old != index && !done &&
          {{(`ANM_DOPPLER_W + 1 - FILL_W) {1'b0}}, old} >= {1'b0, row}) begin
        reuse_safe = 1'b0;
      end
    end
  endfunction

  a_reuse_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      slot_write != '0 |-> reuse_safe(
      slot_write, owned_reg, owner_reg, fill_index_reg, scan_row_reg, scan_done
  ))
  else $error("rowbuf fill wrote a slot whose row is still in use");

  // A step waits for fill index row+2W and stays within the frame
  logic [FILL_W-1:0] window_span_reg;
  always_ff @(posedge clk) begin
    if (job_clear) window_span_reg <= FILL_W'({(job_half == 4'd0) ? 4'd1 : job_half, 1'b0});
  end

  a_step_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      step_fire |-> {1'b0, fill_index_reg} > {1'b0, FILL_W'(scan_row_reg)} + {1'b0, window_span_reg})
  else $error("rowbuf step before its window is filled");

  a_cut_in_window :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      step_fire |-> (cut_rot_reg & ~window_rot_reg) == '0)
  else $error("rowbuf CUT slot outside the window");

  a_done_row :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      scan_done |-> {1'b0, scan_row_reg} == {1'b0, last_row_reg} + 1'b1)
  else $error("rowbuf scan done before the last row");

  a_step_row :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      step_fire |-> scan_row_reg <= last_row_reg)
  else $error("rowbuf step past the last row");

  // Flow
  a_step_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) step_fire |-> det_room && !unwind)
  else $error("rowbuf step without room");

  a_end_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      scan_done |-> slots_free && fill_index_reg == fill_total_reg)
  else $error("rowbuf slots still held or fill short at frame end");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      idle |-> !sc_valid && !write_phase_reg)
  else $error("rowbuf idle with work in flight");

  // Clutter map steps. A step whose CUT column r = lead - Tr - Gr lies in
  // 0..R-1 takes a clutter word per look, so it issues only with cm_room,
  // and its cell reaches winsum two cycles later.
  int reach;
  int range_cells;
  int doppler;
  wire cut_in_map = int'(lead_col_reg) >= reach && int'(lead_col_reg) < range_cells + reach;
  wire cell_out = sc_valid && int'(sc_lead_col) >= reach;

  assign reach = int'(job_cfg[`ANM_JOB_TR]) + int'(job_cfg[`ANM_JOB_GR]);
  assign range_cells = int'(job_cfg[`ANM_JOB_RANGE]);
  assign doppler = int'(job_cfg[`ANM_JOB_DOPPLER]);

  a_cm_room :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      step_fire && cut_in_map |-> cm_room)
  else $error("rowbuf step with its CUT in the map issued without cm_room");

  a_cm_step :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cm_step == (step_fire && cut_in_map))
  else $error("rowbuf cm_step does not match the issued step");

  logic [1:0] clear_age_reg;
  logic [`ANM_COL_W-1:0] row_steps_reg;
  logic [31:0] frame_steps_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      clear_age_reg   <= '0;
      row_steps_reg   <= '0;
      frame_steps_reg <= '0;
    end else begin
      if (clear_age_reg != 2'd2) clear_age_reg <= clear_age_reg + 2'd1;
      if (step_fire && step_last) row_steps_reg <= '0;
      else if (cm_step) row_steps_reg <= row_steps_reg + 1'b1;
      if (cm_step) frame_steps_reg <= frame_steps_reg + 1;
    end
  end

  a_cm_steps_row :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      step_fire && step_last |-> int'(row_steps_reg) + int'(cm_step) == range_cells)
  else $error("rowbuf row with %0d clutter steps, not R", $sampled(row_steps_reg) + $sampled(cm_step));

  a_cm_steps_frame :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      $past(rst_n) && $rose(scan_done) |-> frame_steps_reg == 32'(range_cells * doppler))
  else $error("rowbuf frame with %0d clutter steps, not R*D", $sampled(frame_steps_reg));

  // Every cell that winsum passes on came from exactly one clutter step
  a_cm_step_cell :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      clear_age_reg == 2'd2 |-> cell_out == $past(cm_step, 2))
  else $error("rowbuf cell on the scan outputs without its clutter step");

  // Blanking. A blanking job reads every fill index back and takes no
  // integ word. A step's lead flags are those that intf returned for its
  // lead column, and none outside the map or in a job without blanking.
  logic blank_job_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank_job_reg <= 1'b0;
    end else if (job_clear) begin
      blank_job_reg <= (job_cfg[`ANM_JOB_IF_MODE] != `ANM_IF_OFF);
    end
  end

  a_blank_no_fill :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) blank_job_reg |-> !fill_ready)
  else $error("rowbuf ready for an integ word in a blanking job");

  a_blank_outside :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid && !sc_lead_valid |-> sc_lead_blank == '0)
  else $error("rowbuf lead flags %h for a lead column outside the map", $sampled(sc_lead_blank));

  a_blank_off :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid && !blank_job_reg |-> sc_lead_blank == '0)
  else $error("rowbuf lead flags %h in a job without blanking", $sampled(sc_lead_blank));

  a_blank_lookup :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      clear_age_reg == 2'd2 && sc_valid && sc_lead_valid && blank_job_reg |->
        sc_lead_blank == $past(bl_flags) && sc_lead_col == `ANM_COL_W'($past(bl_col, 2)))
  else $error("rowbuf lead flags not those of the lead column's lookup");

  // Masks stay put within a row
  logic [4*SLOTS-1:0] masks_reg;
  always_ff @(posedge clk) begin
    if (sc_valid) masks_reg <= {sc_arm_a_mask, sc_arm_b_mask, sc_prev_mask, sc_next_mask};
  end

  a_masks_static :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      sc_valid && !sc_first |-> {sc_arm_a_mask, sc_arm_b_mask, sc_prev_mask, sc_next_mask} == masks_reg)
  else $error("rowbuf masks changed within a row");

  // Looks outside the job. The look 0 write of a cell clears its other
  // looks, so from the first step of a job on the scan words of looks at or
  // above L stay zero and winsum and os see them still.
  logic [`ANM_LOOK_BUS_W-1:0] outside_words_reg;
  logic job_stepped_reg;
  logic [SLOTS*`ANM_LOOK_BUS_W-1:0] outside_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outside_words_reg <= '0;
      job_stepped_reg   <= 1'b0;
    end else if (job_clear) begin
      for (int l = 0; l < `ANM_MAX_LOOKS; l++) begin
        outside_words_reg[l*`ANM_WORD_W+:`ANM_WORD_W] <=
            {`ANM_WORD_W{l >= int'(job_cfg[`ANM_JOB_LOOKS])}};
      end
      job_stepped_reg <= 1'b0;
    end else if (sc_valid) begin
      job_stepped_reg <= 1'b1;
    end
  end

  assign outside_col = {SLOTS{outside_words_reg}};

  a_looks_outside_zero :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      sc_valid |-> (sc_lead_data & outside_words_reg) == '0 && (sc_col_data & outside_col) == '0)
  else $error("rowbuf scan word of a look outside the job is not zero");

  a_looks_outside_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || job_clear)
      job_stepped_reg |-> $stable(sc_lead_data & outside_words_reg) && $stable(sc_col_data & outside_col))
  else $error("rowbuf scan word of a look outside the job changes");

endmodule

bind anm_rowbuf anm_rowbuf_chk #(
    .SLOTS (SLOTS),
    .FILL_W(FILL_W)
) u_rowbuf_chk (.*);
