// List and match table proof harness for anm_dres_store

`include "anm_defs.vh"

module anm_dres_store_formal #(
    parameter int MAX_RANGE   = 8,
    // Nine rows let one range see a ninth detection
    parameter int MAX_DOPPLER = 9,
    parameter int MAX_CAP     = 4,
    // The entry width of the resolve unit, row and column on top
    parameter int ENTRY_W     = 109,
    // REACH picks one reach goal and turns the properties off
    parameter int REACH       = 0,
    // STRENGTHEN adds the invariants that k-induction needs
    parameter int STRENGTHEN  = 1
) (
    input logic clk,

    // Free stimulus
    input logic rst_in,
    input logic job_clear_in,
    input logic [`ANM_RANGE_W-1:0] range_in,
    input logic [`ANM_RECCNT_W-1:0] cap_in,
    input logic advance_in,
    input logic ins_valid_in,
    input logic [`ANM_MAX_LOOKS-1:0] ins_det_in,
    input logic [`ANM_DOPPLER_W-1:0] ins_row_in,
    input logic [`ANM_RANGE_W-1:0] ins_col_in,
    input logic [ENTRY_W-`ANM_DOPPLER_W-`ANM_RANGE_W-1:0] payload_in,
    input logic [(`ANM_MAX_LOOKS-1)*`ANM_WORD_W-1:0] ins_cut_in,
    input logic list_rd_en_in,
    input logic [$clog2(MAX_CAP)-1:0] list_rd_addr_in,
    input logic table_rd_en_in,
    input logic [3*$clog2((MAX_RANGE+2)/3)-1:0] table_rd_addr_in,
    input logic fetch_clear_in,
    input logic fetch_load_in,
    input logic fetch_release_in,
    input logic [$clog2(MAX_RANGE)-1:0] fetch_col_in,
    input logic [9*4-1:0] fetch_count_in,
    input logic [`ANM_MAX_LOOKS-2:0] cut_rd_en_in,
    input logic [3*($clog2(MAX_RANGE)+3)-1:0] cut_rd_addr_in
);

  localparam int LOOKS = `ANM_MAX_LOOKS - 1;
  localparam int SLOTS = `ANM_TABLE_SLOTS;
  localparam int SLOT_W = $clog2(SLOTS);
  localparam int D_W = $clog2(MAX_DOPPLER);
  localparam int INDEX_W = $clog2(MAX_RANGE);
  localparam int BANK_DEPTH = (MAX_RANGE + 2) / 3;
  localparam int BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int LIST_ADDR_W = $clog2(MAX_CAP);
  localparam int PARTS = (ENTRY_W + 38) / 39;
  localparam int PART_W = (ENTRY_W + PARTS - 1) / PARTS;
  localparam int CAP_W = `ANM_RECCNT_W;
  localparam int ROW_W = `ANM_DOPPLER_W;
  localparam int COL_W = `ANM_RANGE_W;
  // Cell index in scan order, one past the last cell included
  localparam int CELL_W = $clog2(MAX_RANGE * MAX_DOPPLER + 1);
  // A legal job has R >= 2*(Tr+Gr)+1 with Tr >= 1
  localparam int MIN_RANGE = 3;
  // Look-0 detections are counted up to MAX_CAP+1, which tells an overflow
  localparam int N0_W = $clog2(MAX_CAP + 2);
  // Table inserts are counted up to 9, the ninth and later dropped
  localparam int CNT_W = 4;
  localparam [CNT_W-1:0] FULL = CNT_W'(SLOTS);
  localparam [CNT_W-1:0] OVER = CNT_W'(SLOTS + 1);

  // Reset in the first cycle and at will
  logic first_reg = 1'b1;

  always_ff @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire rst_n = !first_reg && !rst_in;
  wire job_clear = rst_n && job_clear_in;

  // Our copy of the job. The resolve unit takes the cap at job_clear.
  logic job_reg;
  logic [COL_W-1:0] range_reg;
  logic [CAP_W-1:0] cap_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_reg   <= 1'b0;
      range_reg <= COL_W'(MIN_RANGE);
      cap_reg   <= '0;
    end else if (job_clear) begin
      job_reg   <= 1'b1;
      range_reg <= range_in;
      cap_reg   <= cap_in;
    end
  end

  always_comb begin
    if (job_clear) begin
      assume (range_in >= COL_W'(MIN_RANGE) && range_in <= COL_W'(MAX_RANGE));
      assume (cap_in >= CAP_W'(1) && cap_in <= CAP_W'(MAX_CAP));
    end
  end

  // Scan cursor. The CFAR passes at most one cell a cycle and peak delays
  // every cell alike, so the cursor walks the map in scan order by at most
  // one cell a cycle, and an insert is the cursor's cell, after which the
  // cursor moves on. Rows run up to MAX_DOPPLER; a job of fewer rows stops
  // early. Two inserts of one range are then at least R >= 3 cycles apart,
  // which the unit's count pipeline relies on.
  logic [ROW_W-1:0] cur_row_reg;
  logic [COL_W-1:0] cur_col_reg;
  logic [CELL_W-1:0] cur_cell_reg;

  wire in_map = cur_row_reg < ROW_W'(MAX_DOPPLER);
  wire accept = rst_n && !job_clear && ins_valid_in;
  wire advance = job_reg && in_map && (advance_in || accept);

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cur_row_reg  <= '0;
      cur_col_reg  <= '0;
      cur_cell_reg <= '0;
    end else if (advance) begin
      cur_cell_reg <= cur_cell_reg + 1'b1;
      if (cur_col_reg == range_reg - 1'b1) begin
        cur_row_reg <= cur_row_reg + 1'b1;
        cur_col_reg <= '0;
      end else begin
        cur_col_reg <= cur_col_reg + 1'b1;
      end
    end
  end

  // Inserts come only inside a job. One offered with job_clear belongs to
  // no job and is dropped.
  always_comb begin
    if (ins_valid_in) begin
      assume (job_reg || job_clear);
      assume (ins_row_in < ROW_W'(MAX_DOPPLER) && ins_col_in < COL_W'(MAX_RANGE));
    end
    if (accept) begin
      assume (in_map && ins_row_in == cur_row_reg && ins_col_in == cur_col_reg);
    end
  end

  wire [ENTRY_W-1:0] ins_entry = {ins_row_in, ins_col_in, payload_in};

  // Design
  wire [CAP_W-1:0] list_count;
  wire list_overflow;
  wire table_overflow;
  wire busy;
  wire [ENTRY_W-1:0] list_rd_data;
  wire [9*CNT_W-1:0] table_rd_count;

  anm_dres_store #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER),
      .MAX_CAP    (MAX_CAP),
      .ENTRY_W    (ENTRY_W)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_clear     (job_clear),
      .cap           (cap_reg),
      .ins_valid     (ins_valid_in),
      .ins_det       (ins_det_in),
      .ins_row       (ins_row_in),
      .ins_col       (ins_col_in),
      .ins_entry     (ins_entry),
      .ins_cut       (ins_cut_in),
      .list_count    (list_count),
      .list_overflow (list_overflow),
      .table_overflow(table_overflow),
      .busy          (busy),
      .list_rd_en    (list_rd_en_in),
      .list_rd_addr  (list_rd_addr_in),
      .list_rd_data  (list_rd_data),
      .table_rd_en   (table_rd_en_in),
      .table_rd_addr (table_rd_addr_in),
      .table_rd_count(table_rd_count),
      .fetch_clear   (fetch_clear_in),
      .fetch_load    (fetch_load_in),
      .fetch_release (fetch_release_in),
      .fetch_col     (fetch_col_in),
      .fetch_count   (fetch_count_in),
      .fetch_busy    (),
      .fetch_ready   (),
      .fetch_d       (),
      .fetch_valid   (),
      .cut_rd_en     (cut_rd_en_in),
      .cut_rd_addr   (cut_rd_addr_in),
      .cut_rd_data   ()
  );

  // An insert lands three cycles after it is offered, and job_clear drops
  // the ones in flight. Stage k holds the insert offered k cycles ago.
  localparam int STAGES = 3;

  logic [STAGES:1] h_valid_reg;
  logic [STAGES:1][`ANM_MAX_LOOKS-1:0] h_det_reg;
  logic [STAGES:1][ROW_W-1:0] h_row_reg;
  logic [STAGES:1][COL_W-1:0] h_col_reg;
  logic [STAGES:1][CELL_W-1:0] h_cell_reg;
  logic [STAGES:1][ENTRY_W-1:0] h_entry_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      h_valid_reg <= '0;
    end else begin
      h_valid_reg <= {h_valid_reg[STAGES-1:1], accept};
    end
    h_det_reg[1]   <= ins_det_in;
    h_row_reg[1]   <= ins_row_in;
    h_col_reg[1]   <= ins_col_in;
    h_cell_reg[1]  <= cur_cell_reg;
    h_entry_reg[1] <= ins_entry;
    for (int k = 2; k <= STAGES; k++) begin
      h_det_reg[k]   <= h_det_reg[k-1];
      h_row_reg[k]   <= h_row_reg[k-1];
      h_col_reg[k]   <= h_col_reg[k-1];
      h_cell_reg[k]  <= h_cell_reg[k-1];
      h_entry_reg[k] <= h_entry_reg[k-1];
    end
  end

  wire idle = h_valid_reg == '0;
  wire land = h_valid_reg[STAGES];
  wire [`ANM_MAX_LOOKS-1:0] land_det = h_det_reg[STAGES];
  wire [ROW_W-1:0] land_row = h_row_reg[STAGES];
  wire [COL_W-1:0] land_col = h_col_reg[STAGES];
  wire [INDEX_W-1:0] land_index = land_col[INDEX_W-1:0];
  wire [ENTRY_W-1:0] land_entry = h_entry_reg[STAGES];

  // Reference model of the landed inserts: the look-0 count, the first CAP
  // look-0 entries, and the insert count of every look and range
  logic [N0_W-1:0] n0_reg;
  logic [MAX_CAP-1:0][ENTRY_W-1:0] exp_reg;
  logic [LOOKS-1:0][MAX_RANGE-1:0][CNT_W-1:0] cnt_reg;
  logic tovf_reg;

  wire [CAP_W-1:0] n0_wide = CAP_W'(n0_reg);
  wire [CAP_W-1:0] listed = (n0_wide < cap_reg) ? n0_wide : cap_reg;
  wire list_due = land && land_det[0] && (n0_wide < cap_reg);

  logic [LOOKS-1:0][CNT_W-1:0] land_cnt;
  logic [LOOKS-1:0] table_due;
  logic [LOOKS-1:0] table_ninth;

  always_comb begin
    for (int g = 0; g < LOOKS; g++) begin
      land_cnt[g] = '0;
      for (int r = 0; r < MAX_RANGE; r++) begin
        if (land_index == INDEX_W'(r)) land_cnt[g] = cnt_reg[g][r];
      end
      table_due[g]   = land && land_det[g+1] && (land_cnt[g] < FULL);
      table_ninth[g] = land && land_det[g+1] && (land_cnt[g] >= FULL);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      n0_reg   <= '0;
      tovf_reg <= 1'b0;
      cnt_reg  <= '0;
    end else if (land) begin
      if (land_det[0]) begin
        for (int j = 0; j < MAX_CAP; j++) begin
          if (list_due && n0_reg == N0_W'(j)) exp_reg[j] <= land_entry;
        end
        if (n0_reg != N0_W'(MAX_CAP + 1)) n0_reg <= n0_reg + 1'b1;
      end
      for (int g = 0; g < LOOKS; g++) begin
        if (land_det[g+1]) begin
          if (land_cnt[g] == FULL) tovf_reg <= 1'b1;
          for (int r = 0; r < MAX_RANGE; r++) begin
            if (land_index == INDEX_W'(r) && land_cnt[g] != OVER) begin
              cnt_reg[g][r] <= land_cnt[g] + 1'b1;
            end
          end
        end
      end
    end
  end

  // Writes at the RAM ports, taken from the nets that drive them
  wire list_we = dut.list_write;
  wire [LIST_ADDR_W-1:0] list_addr = dut.list_addr;
  wire [PARTS*PART_W-1:0] list_wdata = dut.list_wdata;
  wire [PARTS*PART_W-1:0] list_mem[MAX_CAP];

  for (genvar p = 0; p < PARTS; p++) begin : g_part
    for (genvar j = 0; j < MAX_CAP; j++) begin : g_word
      assign list_mem[j][p*PART_W+:PART_W] = dut.g_list[p].u_list_ram.mem_reg[j*PART_W+:PART_W];
    end
  end

  // A table slot is the word {range, slot} of the look's d RAM, written
  // with the row, and the CUT RAM takes the same address
  localparam int SLOT_ADDR_W = INDEX_W + SLOT_W;
  localparam int SLOT_WORDS = 1 << SLOT_ADDR_W;

  wire [LOOKS-1:0] table_we = dut.slot_write;
  wire [D_W-1:0] table_wdata = dut.ins3_row_reg;
  logic [SLOT_ADDR_W-1:0] table_addr[LOOKS];
  logic [SLOT_ADDR_W-1:0] cut_addr[LOOKS];
  logic [CNT_W-1:0] dut_count[LOOKS][3*BANK_DEPTH];
  logic [CNT_W-1:0] dut_ins_count[LOOKS];

  for (genvar g = 0; g < LOOKS; g++) begin : g_look
    for (genvar r = 0; r < 3 * BANK_DEPTH; r++) begin : g_range
      assign dut_count[g][r] = dut.g_look[g].g_bank[r%3].count_reg[r/3];
    end
    assign table_addr[g] = dut.g_look[g].d_addr;
    assign cut_addr[g] = dut.g_look[g].cut_addr;
    assign dut_ins_count[g] = dut.g_look[g].ins_count_reg;
  end

  // List entries and table slots written in this job
  logic [MAX_CAP-1:0] written0_reg;
  logic [LOOKS-1:0][SLOT_WORDS-1:0] written_reg;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      written0_reg <= '0;
      written_reg  <= '0;
    end else begin
      for (int j = 0; j < MAX_CAP; j++) begin
        if (list_we && list_addr == LIST_ADDR_W'(j)) written0_reg[j] <= 1'b1;
      end
      for (int g = 0; g < LOOKS; g++) begin
        for (int w = 0; w < SLOT_WORDS; w++) begin
          if (table_we[g] && table_addr[g] == SLOT_ADDR_W'(w)) written_reg[g][w] <= 1'b1;
        end
      end
    end
  end

  // List and count read-back once the inserts have landed
  logic rd_check_reg;
  logic [LIST_ADDR_W-1:0] rd_addr_reg;
  logic count_check_reg;
  logic [3*BANK_ADDR_W-1:0] count_addr_reg;

  always_ff @(posedge clk) begin
    rd_check_reg    <= rst_n && !job_clear && list_rd_en_in && idle &&
                       (CAP_W'(list_rd_addr_in) < listed);
    rd_addr_reg <= list_rd_addr_in;
    count_check_reg <= rst_n && !job_clear && table_rd_en_in && idle;
    count_addr_reg <= table_rd_addr_in;
  end

  // Selections as AND-OR trees, so no index can fall outside an array
  logic [ENTRY_W-1:0] rd_expect;
  logic [MAX_CAP-1:0] list_slot;
  logic [  LOOKS-1:0] table_written;
  logic [9*CNT_W-1:0] count_expect;

  always_comb begin
    rd_expect = '0;
    for (int j = 0; j < MAX_CAP; j++) begin
      list_slot[j] = (list_addr == LIST_ADDR_W'(j));
      if (rd_addr_reg == LIST_ADDR_W'(j)) rd_expect = exp_reg[j];
    end
    for (int g = 0; g < LOOKS; g++) begin
      table_written[g] = 1'b0;
      for (int w = 0; w < SLOT_WORDS; w++) begin
        if (table_addr[g] == SLOT_ADDR_W'(w)) table_written[g] = written_reg[g][w];
      end
    end

    // A count read of bank address a gives range 3a+b of bank b, and 0
    // past the last range
    count_expect = '0;
    for (int g = 0; g < LOOKS; g++) begin
      for (int b = 0; b < 3; b++) begin
        for (int r = 0; r < MAX_RANGE; r++) begin
          if (r % 3 == b && count_addr_reg[b*BANK_ADDR_W+:BANK_ADDR_W] == BANK_ADDR_W'(r / 3)) begin
            count_expect[(g*3+b)*CNT_W+:CNT_W] = (cnt_reg[g][r] > FULL) ? FULL : cnt_reg[g][r];
          end
        end
      end
    end
  end

  // Properties
  generate
    if (REACH == 0) begin : g_prop
      // The list holds min(N0, CAP) entries, OVF is set once a look-0
      // detection was dropped, and the store is busy exactly while inserts
      // are in flight
      p_list_count :
      assert property (@(posedge clk) !rst_n || list_count == listed);

      p_list_overflow :
      assert property (@(posedge clk) !rst_n || list_overflow == (n0_wide > cap_reg));

      p_busy :
      assert property (@(posedge clk) !rst_n || busy == !idle);

      // Look-0 detection j < CAP is written once, as entry j, with its own
      // entry word, and read back as such
      p_list_write :
      assert property (@(posedge clk) !rst_n || !list_we ||
                       (list_due && list_addr == n0_reg[LIST_ADDR_W-1:0] &&
                        list_wdata[ENTRY_W-1:0] == land_entry));

      p_list_write_due :
      assert property (@(posedge clk) !rst_n || !list_due || list_we);

      p_list_once :
      assert property (@(posedge clk) !rst_n || !list_we || (written0_reg & list_slot) == '0);

      p_list_read :
      assert property (@(posedge clk) !rst_n || !rd_check_reg || list_rd_data == rd_expect);

      // Table writes. Each write is the slot {range, k} of the insert's
      // range, the k-th insert of a look and range takes slot k with its
      // row, and a slot is never written twice in a job. A ninth insert
      // writes nothing and sets TOVF.
      for (genvar g = 0; g < LOOKS; g++) begin : g_look_prop
        p_table_write :
        assert property (@(posedge clk) !rst_n || !table_we[g] ||
                         (table_due[g] && table_addr[g] == {land_index, land_cnt[g][SLOT_W-1:0]} &&
                          table_wdata == land_row[D_W-1:0]));

        p_table_write_due :
        assert property (@(posedge clk) !rst_n || !table_due[g] || table_we[g]);

        p_table_once :
        assert property (@(posedge clk) !rst_n || !table_we[g] || !table_written[g]);

        p_cut_write :
        assert property (@(posedge clk) !rst_n || !table_we[g] || cut_addr[g] == table_addr[g]);

        p_table_ninth :
        assert property (@(posedge clk) !rst_n || !table_ninth[g] || !table_we[g]);
      end

      // The counts read back are the inserts of each range up to 8
      p_table_count :
      assert property (@(posedge clk) !rst_n || !count_check_reg || table_rd_count == count_expect);

      p_table_overflow :
      assert property (@(posedge clk) !rst_n || table_overflow == tovf_reg);

      // The unit reads a range's counts a cycle before it writes them back,
      // so two inserts in flight must not share a range
      p_range_spacing :
      assert property (@(posedge clk) !rst_n || !(h_valid_reg[2] && h_valid_reg[3]) ||
                       h_col_reg[2] != h_col_reg[3]);
    end
  endgenerate

  // Inductive strengthening. These hold in every reachable state and tie
  // the unit's pipeline, counts and list words to the model, which the
  // properties alone do not pin down in an arbitrary start state.
  always_comb begin
    if (rst_n && REACH == 0 && STRENGTHEN != 0) begin
      if (!job_reg) begin
        assert (idle && n0_reg == '0 && !tovf_reg && cap_reg == '0 && cur_cell_reg == '0);
      end else begin
        assert (cap_reg >= CAP_W'(1) && cap_reg <= CAP_W'(MAX_CAP));
      end
      assert (range_reg >= COL_W'(MIN_RANGE) && range_reg <= COL_W'(MAX_RANGE));
      assert (n0_reg <= N0_W'(MAX_CAP + 1));
      assert (dut.list_count_reg == listed && dut.list_overflow_reg == (n0_wide > cap_reg));

      // Cursor and the cells in flight, each offered k cycles ago
      assert (cur_col_reg < range_reg && cur_row_reg <= ROW_W'(MAX_DOPPLER));
      assert (cur_row_reg < ROW_W'(MAX_DOPPLER) || cur_col_reg == '0);
      assert (32'(cur_cell_reg) == 32'(cur_row_reg) * 32'(range_reg) + 32'(cur_col_reg));
      for (int k = 1; k <= STAGES; k++) begin
        if (h_valid_reg[k]) begin
          assert (h_row_reg[k] < ROW_W'(MAX_DOPPLER) && h_col_reg[k] < range_reg);
          assert (32'(h_cell_reg[k]) == 32'(h_row_reg[k]) * 32'(range_reg) + 32'(h_col_reg[k]));
          assert (h_cell_reg[k] < cur_cell_reg && 32'(h_cell_reg[k]) + k >= 32'(cur_cell_reg));
          assert (h_entry_reg[k][ENTRY_W-1-:ROW_W+COL_W] == {h_row_reg[k], h_col_reg[k]});
          if (k > 1 && h_valid_reg[k-1]) assert (h_cell_reg[k] < h_cell_reg[k-1]);
        end
      end

      // The unit's pipeline
      assert (dut.ins1_valid_reg == h_valid_reg[1]);
      assert (dut.ins2_valid_reg == h_valid_reg[2]);
      assert (dut.ins3_valid_reg == h_valid_reg[3]);
      if (h_valid_reg[1]) begin
        assert (dut.ins1_det_reg == h_det_reg[1] && dut.ins1_entry_reg == h_entry_reg[1]);
        assert (dut.ins1_row_reg == h_row_reg[1][D_W-1:0]);
        assert (dut.ins1_col_reg == h_col_reg[1][INDEX_W-1:0]);
      end
      if (h_valid_reg[2]) begin
        assert (dut.ins2_det_reg == h_det_reg[2] && dut.ins2_entry_reg == h_entry_reg[2]);
        assert (dut.ins2_row_reg == h_row_reg[2][D_W-1:0]);
        assert (dut.ins2_col_reg == h_col_reg[2][INDEX_W-1:0]);
        assert (int'(dut.ins2_third_reg) == int'(h_col_reg[2]) / 3);
        assert (int'(dut.ins2_bank_reg) == int'(h_col_reg[2]) % 3);
      end
      if (h_valid_reg[3]) begin
        assert (dut.ins3_det_reg == h_det_reg[3] && dut.ins3_entry_reg == h_entry_reg[3]);
        assert (dut.ins3_row_reg == h_row_reg[3][D_W-1:0]);
        assert (dut.ins3_col_reg == land_index);
        assert (dut.ins3_bank_reg == 3'(1 << (int'(land_index) % 3)));
        assert (dut.ins3_select_reg == BANK_DEPTH'(1 << (int'(land_index) / 3)));
        for (int g = 0; g < LOOKS; g++) begin
          assert (dut_ins_count[g] == ((land_cnt[g] > FULL) ? FULL : land_cnt[g]));
        end
      end

      // List words
      for (int j = 0; j < MAX_CAP; j++) begin
        assert (written0_reg[j] == (CAP_W'(j) < listed));
        if (CAP_W'(j) < listed) assert (list_mem[j][ENTRY_W-1:0] == exp_reg[j]);
      end

      // Counts and written slots
      for (int g = 0; g < LOOKS; g++) begin
        for (int r = 0; r < (1 << INDEX_W); r++) begin
          if (r < MAX_RANGE) begin
            assert (cnt_reg[g][r] <= OVER);
            assert (dut_count[g][r] == ((cnt_reg[g][r] > FULL) ? FULL : cnt_reg[g][r]));
            assert (written_reg[g][r*SLOTS+:SLOTS] == SLOTS'((1 << cnt_reg[g][r]) - 1));
          end else begin
            assert (written_reg[g][r*SLOTS+:SLOTS] == '0);
          end
        end
        for (int r = MAX_RANGE; r < 3 * BANK_DEPTH; r++) assert (dut_count[g][r] == '0);
      end
      assert (dut.table_overflow_reg == tovf_reg);
    end
  end

  // TOVF is set only by a ninth insert
  logic [LOOKS*MAX_RANGE-1:0] over_any;

  always_comb begin
    for (int g = 0; g < LOOKS; g++) begin
      for (int r = 0; r < MAX_RANGE; r++) over_any[g*MAX_RANGE+r] = (cnt_reg[g][r] == OVER);
    end
    if (rst_n && REACH == 0 && STRENGTHEN != 0) assert (tovf_reg == |over_any);
  end

  // Reach goals, run as bounded checks that expect to fail: a job started
  // while the last one had inserts in flight fills its list to CAP = MAX_CAP,
  // drops a look-0 detection and reads its last entry back; and look 3 fills
  // all eight slots of a range and drops a ninth detection there
  logic restarted_reg;
  logic read_last_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restarted_reg <= 1'b0;
    end else if (job_clear) begin
      restarted_reg <= !idle;
    end
    read_last_reg <= rd_check_reg && rd_addr_reg == LIST_ADDR_W'(MAX_CAP - 1) &&
                     list_rd_data == rd_expect;
  end

  logic [MAX_RANGE-1:0] range_over;

  always_comb begin
    for (int r = 0; r < MAX_RANGE; r++) begin
      range_over[r] = (cnt_reg[LOOKS-1][r] == OVER) && (written_reg[LOOKS-1][r*SLOTS+:SLOTS] == '1);
    end
  end

  generate
    if (REACH == 1) begin : g_reach_list
      always_comb begin
        if (rst_n) begin
          r_list :
          assert (!(restarted_reg && cap_reg == CAP_W'(MAX_CAP) &&
                             list_count == CAP_W'(MAX_CAP) && list_overflow && read_last_reg));
        end
      end
    end else if (REACH == 2) begin : g_reach_table
      always_comb begin
        if (rst_n) begin
          r_table : assert (!(table_overflow && range_over != '0));
        end
      end
    end
  endgenerate

endmodule
