// Slot ownership proof harness for anm_rowbuf

`include "anm_defs.vh"

module anm_rowbuf_formal #(
    parameter int SLOTS       = 8,
    parameter int MAX_W       = 3,
    parameter int MAX_TR      = 4,
    parameter int MAX_GR      = 2,
    parameter int MAX_R       = 16,
    parameter int MAX_D       = 12,
    parameter int MAX_L       = 4,
    // REACH picks one reach goal and turns the properties off
    parameter int REACH       = 0,
    // STRENGTHEN adds the invariants that k-induction needs
    parameter int STRENGTHEN  = 1
) (
    input logic clk,

    // Free stimulus
    input logic job_clear_in,
    input logic unwind_in,
    input logic fill_valid_in,
    input logic mapbk_valid_in,
    input logic det_room_in,
    input logic cm_room_in,
    input logic [`ANM_MAX_LOOKS-1:0] bl_flags_in,

    // Job fields, used at job_clear only
    input logic [`ANM_NLOOK_W-1:0] looks_in,
    input logic [`ANM_RANGE_W-1:0] range_in,
    input logic [`ANM_DOPPLER_W-1:0] doppler_in,
    input logic [5:0] tr_in,
    input logic [2:0] gr_in,
    input logic [3:0] td_in,
    input logic [1:0] gd_in,
    input logic [1:0] imode_in
);

  localparam int FILL_W = $clog2(MAX_D + 2 * (`ANM_MAX_TD + `ANM_MAX_GD) + 2);
  localparam int ROW_W = `ANM_DOPPLER_W;
  localparam int COL_W = `ANM_COL_W;

  // Reset in the first cycle
  logic rst_n = 1'b0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
  end

  // Legal jobs at the reduced size. The sequencer clears the unit for a job
  // only after its config check passed, and for a config error it issues no
  // read, so no fill word ever arrives for an illegal job.
  wire [4:0] half_sum = {1'b0, td_in} + {3'd0, gd_in};
  wire [8:0] doppler_span = {4'd0, half_sum, 1'b0} + 9'd1;
  wire [9:0] range_span = {3'd0, tr_in, 1'b0} + {6'd0, gr_in, 1'b0} + 10'd1;

  wire job_clear = job_clear_in;

  always_comb begin
    if (job_clear) begin
      assume (looks_in >= 3'd1 && looks_in <= 3'(MAX_L));
      assume (tr_in >= 6'd1 && tr_in <= 6'(MAX_TR));
      assume (gr_in <= 3'(MAX_GR));
      assume (half_sum <= 5'(MAX_W));
      assume (range_in >= range_span && range_in <= 10'(MAX_R));
      assume (doppler_in >= doppler_span && doppler_in <= 9'(MAX_D));
      assume (imode_in <= 2'd2);
    end
  end

  // Unwind rises at any time and holds until the job_clear that ends it
  logic unwind_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      unwind_reg <= 1'b0;
    end else if (unwind_in) begin
      unwind_reg <= 1'b1;
    end
  end

  wire unwind = unwind_reg;

  logic [`ANM_JOB_W-1:0] job_cfg;

  always_comb begin
    job_cfg = '0;
    job_cfg[`ANM_JOB_LOOKS] = looks_in;
    job_cfg[`ANM_JOB_RANGE] = range_in;
    job_cfg[`ANM_JOB_DOPPLER] = doppler_in;
    job_cfg[`ANM_JOB_TR] = tr_in;
    job_cfg[`ANM_JOB_GR] = gr_in;
    job_cfg[`ANM_JOB_TD] = td_in;
    job_cfg[`ANM_JOB_GD] = gd_in;
    job_cfg[`ANM_JOB_IF_MODE] = imode_in;
  end

  // Our copy of the job
  logic job_reg;
  logic [`ANM_NLOOK_W-1:0] looks_reg;
  logic [`ANM_RANGE_W-1:0] range_reg;
  logic [`ANM_DOPPLER_W-1:0] doppler_reg;
  logic [5:0] tr_reg;
  logic [2:0] gr_reg;
  logic [4:0] half_reg;
  logic blank_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_reg <= 1'b0;
    end else if (job_clear) begin
      job_reg     <= 1'b1;
      looks_reg   <= looks_in;
      range_reg   <= range_in;
      doppler_reg <= doppler_in;
      tr_reg      <= tr_in;
      gr_reg      <= gr_in;
      half_reg    <= (half_sum == 5'd0) ? 5'd1 : half_sum;
      blank_reg   <= (imode_in != 2'd0);
    end
  end

  // Design. The sources offer words at will: the unit counts its own cells
  // and takes no more than a frame holds. The blanking flags are free.
  wire fill_ready;
  wire sc_valid;
  wire sc_lead_valid;
  wire [3:0] sc_lead_blank;
  wire mapbk_ready;
  wire scan_done;
  wire slots_free;
  wire idle;

  anm_rowbuf #(
      .MAX_RANGE  (MAX_R),
      .MAX_DOPPLER(MAX_D),
      .SLOTS      (SLOTS)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .fill_valid   (fill_valid_in),
      .fill_ready   (fill_ready),
      .fill_word    ('0),
      .fill_look    ('0),
      .fill_row_end (1'b0),
      .mapbk_valid  (mapbk_valid_in),
      .mapbk_ready  (mapbk_ready),
      .mapbk_data   ('0),
      .mapbk_tag    ('0),
      .mapbk_last   (1'b0),
      .det_room     (det_room_in),
      .cm_room      (cm_room_in),
      .bl_col       (),
      .bl_flags     (bl_flags_in),
      .cm_step      (),
      .sc_valid     (sc_valid),
      .sc_first     (),
      .sc_last      (),
      .sc_frame_last(),
      .sc_row       (),
      .sc_lead_col  (),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (),
      .sc_lead_blank(sc_lead_blank),
      .sc_col_valid (),
      .sc_col_data  (),
      .sc_arm_a_mask(),
      .sc_arm_b_mask(),
      .sc_prev_mask (),
      .sc_next_mask (),
      .scan_done    (scan_done),
      .slots_free   (slots_free),
      .idle         (idle)
  );

  // Slot traffic seen at the RAM ports
  wire [SLOTS-1:0] slot_write;
  wire [SLOTS-1:0] fill_port;
  wire [SLOTS-1:0] scan_port;
  wire [SLOTS-1:0] slot_full = dut.slot_is_full;
  wire [FILL_W-1:0] fill_index = dut.fill_index_reg;
  wire step = dut.step_fire;

  for (genvar s = 0; s < SLOTS; s++) begin : g_port
    assign fill_port[s]  = dut.g_slot[s].fill_owns;
    assign scan_port[s]  = dut.g_slot[s].scan_reads;
    assign slot_write[s] = fill_port[s] && dut.write_phase_reg;
  end

  // Scan position from the spec: R+Tr+Gr steps a row, D rows a frame
  logic [ROW_W-1:0] row_reg;
  logic [COL_W-1:0] step_reg;
  wire [COL_W-1:0] last_step = COL_W'(range_reg) + COL_W'(tr_reg) + COL_W'(gr_reg) - 1'b1;
  wire row_end = step && (step_reg == last_step);

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      row_reg  <= '0;
      step_reg <= '0;
    end else if (step) begin
      if (row_end) begin
        row_reg  <= row_reg + 1'b1;
        step_reg <= '0;
      end else begin
        step_reg <= step_reg + 1'b1;
      end
    end
  end

  // Fill index that each slot last took a write from
  logic [SLOTS-1:0] owned_reg;
  logic [FILL_W-1:0] owner_reg[SLOTS];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      if (!rst_n || job_clear) begin
        owned_reg[s] <= 1'b0;
      end else if (slot_write[s]) begin
        owned_reg[s] <= 1'b1;
        owner_reg[s] <= fill_index;
      end
    end
  end

  // A fill index is in use until the scan of its own row (or the last row)
  // has ended
  function automatic logic in_use(input logic [FILL_W-1:0] index);
    in_use = ({{(ROW_W + 1 - FILL_W) {1'b0}}, index} >= {1'b0, row_reg}) &&
        (row_reg < ROW_W'(doppler_reg));
  endfunction

  function automatic int slot_of(input int index);
    slot_of = index % SLOTS;
  endfunction

  wire [FILL_W-1:0] need = FILL_W'(row_reg) + FILL_W'({half_reg, 1'b0});
  wire [FILL_W-1:0] fill_total = FILL_W'(doppler_reg) + FILL_W'({half_reg, 1'b0});
  // A blanking job takes every fill index from read-back
  wire [FILL_W-1:0] cube_total = blank_reg ? '0 : FILL_W'(doppler_reg);

  // The slots that the window of the current row reads
  logic [SLOTS-1:0] window_slots;
  logic [SLOTS-1:0] cut_slot;

  always_comb begin
    window_slots = '0;
    cut_slot = '0;
    for (int k = 0; k <= 2 * MAX_W; k++) begin
      if (k <= 2 * half_reg) window_slots[slot_of(row_reg + k)] = 1'b1;
    end
    cut_slot[slot_of(row_reg + half_reg)] = 1'b1;
  end

  // Properties
  always_comb begin
    if (rst_n && REACH == 0) begin
      // A write never lands in a slot whose fill index is still in use
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_write[s] && owned_reg[s] && owner_reg[s] != fill_index) begin
          assert (!in_use(owner_reg[s]));
        end
      end

      // A step reads only its own window, once all of it is written, and
      // every slot of the window still holds its fill index
      if (step) begin
        p_step_window : assert ((scan_port & ~window_slots) == '0);
        p_step_ready : assert (fill_index > need);
        p_step_row : assert (row_reg < ROW_W'(doppler_reg));
        for (int k = 0; k <= 2 * MAX_W; k++) begin
          if (k <= 2 * half_reg) begin
            assert (owned_reg[slot_of(row_reg + k)] &&
                    owner_reg[slot_of(row_reg + k)] == FILL_W'(row_reg + k));
          end
        end
      end

      // The fill and the scan never meet on a slot port
      p_port_exclusive : assert ((fill_port & scan_port) == '0);

      // Held slots and free slots
      p_write_not_held : assert ((slot_write & slot_full) == '0);
      p_step_held : assert (!step || (window_slots & ~slot_full) == '0);
      p_frame_free : assert (!job_reg || row_reg != ROW_W'(doppler_reg) || slots_free);
      p_frame_filled : assert (!job_reg || row_reg != ROW_W'(doppler_reg) || fill_index == fill_total);
      p_scan_done : assert (!job_reg || scan_done == (row_reg == ROW_W'(doppler_reg)));

      // A blanking job takes no integ word, and a lead column outside the
      // map or a job without blanking shows no flags
      p_blank_no_fill : assert (!job_reg || !blank_reg || !fill_ready);
      p_blank_outside : assert (!sc_valid || sc_lead_valid || sc_lead_blank == '0);
      p_blank_off : assert (!job_reg || blank_reg || !sc_valid || sc_lead_blank == '0);
    end
  end

  // Inductive strengthening. These hold in every reachable state and let
  // k-induction close without walking a frame.
  localparam [1:0] SLOT_FILL = 2'd1;
  localparam [1:0] SLOT_FULL = 2'd2;

  wire [COL_W:0] col_start = (COL_W + 1)'(1) - (COL_W + 1)'(tr_reg) - (COL_W + 1)'(gr_reg);
  wire [1:0] fill_state = dut.slot_state_reg[2*slot_of(fill_index)+:2];
  wire back_phase = fill_index >= cube_total && fill_index < fill_total;

  always_comb begin
    if (rst_n && REACH == 0 && STRENGTHEN != 0) begin
      if (!job_reg) begin
        assert (fill_index == '0 && dut.fill_total_reg == '0 && dut.cube_total_reg == '0);
        assert (&dut.scan_need_reg && !dut.write_phase_reg && !dut.beat_valid_reg);
        assert (slots_free && !scan_done && owned_reg == '0 && row_reg == '0);
        assert (dut.fill_slot_reg == SLOTS'(1));
      end else begin
        // Job values
        assert (looks_reg >= 3'd1 && looks_reg <= 3'(MAX_L));
        assert (tr_reg >= 6'd1 && tr_reg <= 6'(MAX_TR) && gr_reg <= 3'(MAX_GR));
        assert (half_reg >= 5'd1 && half_reg <= 5'(MAX_W));
        assert (range_reg >= {3'd0, tr_reg, 1'b0} + {6'd0, gr_reg, 1'b0} + 10'd1);
        assert (range_reg <= 10'(MAX_R));
        assert (doppler_reg >= 9'd1 && doppler_reg <= 9'(MAX_D));
        assert (half_reg == 5'd1 || doppler_reg >= {3'd0, half_reg, 1'b0} + 9'd1);
        assert (dut.last_look_reg == looks_reg - 1'b1);
        assert (dut.range_reg == range_reg);
        assert (dut.last_row_reg == doppler_reg - 1'b1);
        assert (dut.cube_total_reg == cube_total && dut.blank_reg == blank_reg);
        assert (dut.fill_total_reg == fill_total);
        assert (dut.last_step_reg == last_step);
        assert (dut.col_start_reg == col_start);

        // Fill position
        assert (fill_index <= fill_total);
        assert (int'(fill_index) <= int'(row_reg) + SLOTS);
        assert (row_reg <= ROW_W'(fill_index));
        assert (dut.fill_slot_reg == SLOTS'(1) << slot_of(fill_index));
        assert ({1'b0, dut.fill_look_reg} <= looks_reg - 1'b1);
        assert (dut.fill_col_reg < range_reg);
        assert (!dut.write_phase_reg || fill_index < fill_total);
        assert (!dut.write_phase_reg || dut.op_cube_reg == (fill_index < cube_total));
        assert (!dut.beat_valid_reg || back_phase);
        assert (!back_phase || !dut.fill_col_reg[0]);
        assert (unwind_reg || !back_phase || dut.beat_valid_reg || dut.fill_col_reg[2:0] == 3'd0);
        assert (!dut.beat_valid_reg || dut.fill_col_reg[2:1] == dut.beat_pair_reg);

        // Scan position
        assert (dut.scan_row_reg == row_reg && dut.lead_col_reg == step_reg);
        assert (row_reg <= ROW_W'(doppler_reg) && step_reg <= last_step);
        assert (row_reg != ROW_W'(doppler_reg) || step_reg == '0);
        assert (dut.scan_need_reg == need + 1'b1);
        assert (dut.col_reg == (COL_W + 1)'(step_reg) + col_start);
        assert (dut.base_rot_reg == SLOTS'(1) << slot_of(row_reg));
        assert (dut.window_rot_reg == window_slots && dut.cut_rot_reg == cut_slot);

        // Slot states and owners. Fill indices row to fill_index-1 are held
        // while the frame runs, and a slot being filled is the fill slot.
        for (int s = 0; s < SLOTS; s++) begin
          int latest;
          logic held;
          latest = int'(fill_index) - 1 - ((int'(fill_index) - 1 - s + SLOTS) % SLOTS);
          held = (latest >= int'(row_reg)) && (row_reg < ROW_W'(doppler_reg));
          assert (dut.slot_state_reg[2*s+:2] != 2'd3);
          assert ((dut.slot_state_reg[2*s+:2] == SLOT_FULL) == held);
          assert (dut.slot_state_reg[2*s+:2] != SLOT_FILL || slot_of(fill_index) == s);
          if (latest >= 0) begin
            assert (owned_reg[s]);
            assert (owner_reg[s] == FILL_W'(latest) ||
                    (slot_of(fill_index) == s && owner_reg[s] == fill_index));
          end else begin
            assert (!owned_reg[s] || (slot_of(fill_index) == s && owner_reg[s] == fill_index));
          end
        end
        assert (!owned_reg[slot_of(fill_index)] || owner_reg[slot_of(fill_index)] != fill_index ||
                fill_state == SLOT_FILL);
        assert (fill_state != SLOT_FILL || fill_index < fill_total);
      end
    end
  end

  // Reach goals, run as bounded checks that expect to fail: a frame of the
  // widest window that reuses slots and ends with every slot free, the same
  // after a job cleared mid-frame, and the same for a blanking job, whose
  // frame is read back from its first fill index
  logic restarted_reg;
  logic reused_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted_reg <= 1'b0;
      reused_reg    <= 1'b0;
    end else begin
      if (job_clear && job_reg && !scan_done && owned_reg != '0) restarted_reg <= 1'b1;
      if (job_clear) begin
        reused_reg <= 1'b0;
      end else if ((slot_write & owned_reg) != '0 && fill_index >= FILL_W'(SLOTS)) begin
        reused_reg <= 1'b1;
      end
    end
  end

  wire frame_free = job_reg && scan_done && slots_free && reused_reg;

  // Reach runs fix one job of the widest window (W = 3 over 7 rows of 3
  // cells, Tr = 1, Gr = 0, one look) and keep the sources and the detector
  // ready, which keeps the search short
  always_comb begin
    if (REACH != 0) begin
      assume (det_room_in && cm_room_in && fill_valid_in && mapbk_valid_in && !unwind_in);
      assume (looks_in == 3'd1 && range_in == 10'd3 && doppler_in == 9'd7);
      assume (tr_in == 6'd1 && gr_in == 3'd0 && td_in == 4'd2 && gd_in == 2'd1);
      assume (imode_in == ((REACH == 3) ? 2'd1 : 2'd0));
    end
  end

  generate
    if (REACH == 1) begin : g_reach_frame
      always_comb if (rst_n) r_frame : assert (!(frame_free && half_reg == 5'(MAX_W)));
    end else if (REACH == 2) begin : g_reach_restart
      always_comb if (rst_n) r_restart : assert (!(frame_free && restarted_reg));
    end else if (REACH == 3) begin : g_reach_blank
      always_comb if (rst_n) r_blank : assert (!(frame_free && blank_reg && half_reg == 5'(MAX_W)));
    end
  endgenerate

endmodule
