// Look-0 list and match tables of the resolve unit
//
// During the scan every look-0 detection below the cap is appended to the
// list, and every detection of looks 1 to 3 takes the next of eight slots of
// its range in that look's table. The slot counts sit in flops banked by
// r mod 3, so ranges r-1, r and r+1 are read in one cycle, and each stored
// detection's d and CUT go to single-port RAMs at {range, slot}. In the
// resolve pass the fetch reads the valid slots of an entry's three ranges
// one a cycle per look into the candidate buffer.

`include "anm_defs.vh"

module anm_dres_store #(
    parameter MAX_RANGE   = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER,
    parameter MAX_CAP     = `ANM_MAX_CAP,
    parameter ENTRY_W     = 109
) (
    input wire clk,
    input wire rst_n,
    input wire job_clear,
    input wire [`ANM_RECCNT_W-1:0] cap,

    // Detections of the scan
    input wire                                 ins_valid,
    input wire [           `ANM_MAX_LOOKS-1:0] ins_det,
    /* verilator lint_off UNUSEDSIGNAL */
    // Rows and ranges are below the job limits
    input wire [           `ANM_DOPPLER_W-1:0] ins_row,
    input wire [             `ANM_RANGE_W-1:0] ins_col,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [                  ENTRY_W-1:0] ins_entry,
    input wire [`ANM_ST_LOOKS*`ANM_WORD_W-1:0] ins_cut,

    output wire [`ANM_RECCNT_W-1:0] list_count,
    output wire                     list_overflow,
    output wire                     table_overflow,
    output wire                     busy,

    // List read, data in the next cycle
    input  wire                       list_rd_en,
    input  wire [$clog2(MAX_CAP)-1:0] list_rd_addr,
    output wire [        ENTRY_W-1:0] list_rd_data,

    // Count read of one range a bank and look, counts in the next cycle
    input  wire                                                                    table_rd_en,
    input  wire [`ANM_ST_NEAR*$clog2((MAX_RANGE+`ANM_ST_NEAR-1)/`ANM_ST_NEAR)-1:0] table_rd_addr,
    output wire [                  `ANM_ST_LOOKS*`ANM_ST_NEAR*`ANM_ST_COUNT_W-1:0] table_rd_count,

    // Candidate fetch of one entry, counts of r-1, r and r+1 a look
    input  wire                                                       fetch_clear,
    input  wire                                                       fetch_load,
    input  wire                                                       fetch_release,
    input  wire [                              $clog2(MAX_RANGE)-1:0] fetch_col,
    input  wire [     `ANM_ST_LOOKS*`ANM_ST_NEAR*`ANM_ST_COUNT_W-1:0] fetch_count,
    output wire                                                       fetch_busy,
    output wire                                                       fetch_ready,
    output wire [`ANM_ST_LOOKS*`ANM_ST_CANDS*$clog2(MAX_DOPPLER)-1:0] fetch_d,
    output wire [                    `ANM_ST_LOOKS*`ANM_ST_CANDS-1:0] fetch_valid,

    // CUT read of one matched cell a look, data in the next cycle
    input  wire [                                   `ANM_ST_LOOKS-1:0] cut_rd_en,
    input  wire [`ANM_ST_LOOKS*($clog2(MAX_RANGE)+`ANM_ST_SLOT_W)-1:0] cut_rd_addr,
    output wire [                       `ANM_ST_LOOKS*`ANM_WORD_W-1:0] cut_rd_data
);

  localparam LOOKS = `ANM_ST_LOOKS;
  localparam BANKS = `ANM_ST_NEAR;
  localparam D_W = $clog2(MAX_DOPPLER);
  localparam SLOTS = `ANM_TABLE_SLOTS;
  localparam SLOT_W = `ANM_ST_SLOT_W;
  localparam COUNT_W = `ANM_ST_COUNT_W;
  localparam [COUNT_W-1:0] FULL_COUNT = SLOTS;
  localparam BANK_DEPTH = (MAX_RANGE + BANKS - 1) / BANKS;
  localparam BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam INDEX_W = $clog2(MAX_RANGE);
  localparam CUT_DEPTH = MAX_RANGE * SLOTS;
  localparam CUT_ADDR_W = INDEX_W + SLOT_W;
  localparam LIST_ADDR_W = $clog2(MAX_CAP);
  localparam [31:0] LIST_ENTRIES = MAX_CAP;
  localparam [`ANM_RECCNT_W-1:0] LIST_DEPTH = LIST_ENTRIES[`ANM_RECCNT_W-1:0];
  localparam WORD_W = `ANM_WORD_W;
  localparam NEAR = `ANM_ST_NEAR;
  localparam CANDS = `ANM_ST_CANDS;
  localparam CAND_W = $clog2(CANDS);
  localparam STEP_W = $clog2(CANDS + 1);

  // The list word is split over macros of at most 39 bits
  localparam PART_LIMIT = 39;
  localparam PARTS = (ENTRY_W + PART_LIMIT - 1) / PART_LIMIT;
  localparam PART_W = (ENTRY_W + PARTS - 1) / PARTS;

  // r/3 as (r*683)>>11 is exact for r < 1024
  localparam [`ANM_RANGE_W-1:0] THIRD_MUL = 10'd683;
  localparam THIRD_SHIFT = 11;

  // Insert stage 1, range split
  reg ins1_valid_reg;
  reg [`ANM_MAX_LOOKS-1:0] ins1_det_reg;
  reg [D_W-1:0] ins1_row_reg;
  reg [INDEX_W-1:0] ins1_col_reg;
  reg [ENTRY_W-1:0] ins1_entry_reg;
  reg [LOOKS*WORD_W-1:0] ins1_cut_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ins1_valid_reg <= 1'b0;
    end else begin
      ins1_valid_reg <= ins_valid;
    end
  end

  always @(posedge clk) begin
    if (ins_valid) begin
      ins1_det_reg   <= ins_det;
      ins1_row_reg   <= ins_row[D_W-1:0];
      ins1_col_reg   <= ins_col[INDEX_W-1:0];
      ins1_entry_reg <= ins_entry;
      ins1_cut_reg   <= ins_cut;
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the quotient bits of the product are used, and the remainder is below 3
  wire [2*`ANM_RANGE_W-1:0] third_product = {{(`ANM_RANGE_W - INDEX_W) {1'b0}}, ins1_col_reg} *
                                            THIRD_MUL;
  wire [BANK_ADDR_W-1:0] ins1_third = third_product[THIRD_SHIFT+:BANK_ADDR_W];
  wire [INDEX_W+1:0] ins1_three_third = {1'b0, ins1_third, 1'b0} + {2'b00, ins1_third};
  wire [INDEX_W+1:0] ins1_rest = {2'b00, ins1_col_reg} - ins1_three_third;
  /* verilator lint_on UNUSEDSIGNAL */

  // Insert stage 2, range select. The counts of the range are read here and
  // written back in stage 3. The same range comes back no sooner than a scan
  // row later (at least three cells), so the read never misses a write.
  reg ins2_valid_reg;
  reg [`ANM_MAX_LOOKS-1:0] ins2_det_reg;
  reg [D_W-1:0] ins2_row_reg;
  reg [INDEX_W-1:0] ins2_col_reg;
  reg [BANK_ADDR_W-1:0] ins2_third_reg;
  reg [1:0] ins2_bank_reg;
  reg [ENTRY_W-1:0] ins2_entry_reg;
  reg [LOOKS*WORD_W-1:0] ins2_cut_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ins2_valid_reg <= 1'b0;
    end else begin
      ins2_valid_reg <= ins1_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ins1_valid_reg) begin
      ins2_det_reg   <= ins1_det_reg;
      ins2_row_reg   <= ins1_row_reg;
      ins2_col_reg   <= ins1_col_reg;
      ins2_third_reg <= ins1_third;
      ins2_bank_reg  <= ins1_rest[1:0];
      ins2_entry_reg <= ins1_entry_reg;
      ins2_cut_reg   <= ins1_cut_reg;
    end
  end

  // One-hot select of the range within its bank
  reg [BANK_DEPTH-1:0] ins2_select;
  integer i;

  always @(*) begin
    for (i = 0; i < BANK_DEPTH; i = i + 1) begin
      ins2_select[i] = (ins2_third_reg == i[BANK_ADDR_W-1:0]);
    end
  end

  // Insert stage 3, counts and writes
  reg ins3_valid_reg;
  reg [`ANM_MAX_LOOKS-1:0] ins3_det_reg;
  reg [D_W-1:0] ins3_row_reg;
  reg [INDEX_W-1:0] ins3_col_reg;
  reg [BANKS-1:0] ins3_bank_reg;
  reg [BANK_DEPTH-1:0] ins3_select_reg;
  reg [ENTRY_W-1:0] ins3_entry_reg;
  reg [LOOKS*WORD_W-1:0] ins3_cut_reg;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      ins3_valid_reg <= 1'b0;
    end else begin
      ins3_valid_reg <= ins2_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (ins2_valid_reg) begin
      ins3_det_reg    <= ins2_det_reg;
      ins3_row_reg    <= ins2_row_reg;
      ins3_col_reg    <= ins2_col_reg;
      ins3_bank_reg   <= {ins2_bank_reg == 2'd2, ins2_bank_reg == 2'd1, ins2_bank_reg == 2'd0};
      ins3_select_reg <= ins2_select;
      ins3_entry_reg  <= ins2_entry_reg;
      ins3_cut_reg    <= ins2_cut_reg;
    end
  end

  // Look-0 list
  reg [`ANM_RECCNT_W-1:0] list_count_reg;
  reg list_overflow_reg;
  wire list_room = (list_count_reg != cap) && (list_count_reg != LIST_DEPTH);
  wire list_write = ins3_valid_reg && ins3_det_reg[0] && list_room;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      list_count_reg    <= {`ANM_RECCNT_W{1'b0}};
      list_overflow_reg <= 1'b0;
    end else if (ins3_valid_reg && ins3_det_reg[0]) begin
      if (list_room) begin
        list_count_reg <= list_count_reg + 1'b1;
      end else begin
        list_overflow_reg <= 1'b1;
      end
    end
  end

  wire [ LIST_ADDR_W-1:0] list_addr = list_write ? list_count_reg[LIST_ADDR_W-1:0] : list_rd_addr;
  wire [PARTS*PART_W-1:0] list_wdata = {{(PARTS * PART_W - ENTRY_W) {1'b0}}, ins3_entry_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  // Pad bits of the last part are never read
  wire [PARTS*PART_W-1:0] list_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar p;
  generate
    for (p = 0; p < PARTS; p = p + 1) begin : g_list
      anm_ram_sp #(
          .WIDTH (PART_W),
          .DEPTH (MAX_CAP),
          .ADDR_W(LIST_ADDR_W)
      ) u_list_ram (
          .clk  (clk),
          .en   (list_write || list_rd_en),
          .we   (list_write),
          .addr (list_addr),
          .wdata(list_wdata[p*PART_W+:PART_W]),
          .rdata(list_rdata[p*PART_W+:PART_W])
      );
    end
  endgenerate

  assign list_rd_data = list_rdata[ENTRY_W-1:0];

  // Match tables of looks 1 to 3
  reg table_overflow_reg;
  wire [LOOKS-1:0] slot_full;
  wire [LOOKS-1:0] slot_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // The checker reads the slot of each write
  wire [LOOKS*SLOT_W-1:0] write_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      table_overflow_reg <= 1'b0;
    end else if (ins3_valid_reg && (|slot_full)) begin
      table_overflow_reg <= 1'b1;
    end
  end

  // Candidate fetch. Step t of a look reads candidate t in the order r-1,
  // r, r+1 and slot order within a range, then the data lands in the buffer
  // at index 8n + slot for near range n.
  reg fetch_busy_reg;
  reg [STEP_W-1:0] fetch_step_reg;
  reg [STEP_W-1:0] fetch_len_reg;
  reg [INDEX_W-1:0] fetch_col_reg;
  reg [COUNT_W-1:0] fetch_count_reg[0:LOOKS*NEAR-1];
  reg [STEP_W-1:0] fetch_end_reg[0:LOOKS*NEAR-1];
  reg [LOOKS-1:0] read_valid_reg;
  reg [LOOKS-1:0] land_valid_reg;
  reg [CAND_W-1:0] read_index_reg[0:LOOKS-1];
  reg [CAND_W-1:0] land_index_reg[0:LOOKS-1];
  reg [CUT_ADDR_W-1:0] read_addr_reg[0:LOOKS-1];
  reg [D_W-1:0] cand_reg[0:LOOKS*CANDS-1];
  wire [LOOKS*D_W-1:0] d_rd_data;

  // Ends of the three ranges within a look's candidates, and the fetch length
  reg [STEP_W-1:0] load_end[0:LOOKS*NEAR-1];
  reg [STEP_W-1:0] load_len;
  integer n;
  always @(*) begin
    load_len = {STEP_W{1'b0}};
    for (i = 0; i < LOOKS; i = i + 1) begin
      for (n = 0; n < NEAR; n = n + 1) begin
        load_end[i*NEAR+n] = ((n == 0) ? {STEP_W{1'b0}} : load_end[i*NEAR+n-1]) +
                             {{(STEP_W - COUNT_W) {1'b0}}, fetch_count[(i*NEAR+n)*COUNT_W+:COUNT_W]};
      end
      if (load_end[i*NEAR+NEAR-1] > load_len) begin
        load_len = load_end[i*NEAR+NEAR-1];
      end
    end
  end

  wire fetch_stepping = fetch_busy_reg && (fetch_step_reg != fetch_len_reg);

  always @(posedge clk) begin
    if (!rst_n || fetch_clear) begin
      fetch_busy_reg <= 1'b0;
      fetch_step_reg <= {STEP_W{1'b0}};
      fetch_len_reg  <= {STEP_W{1'b0}};
    end else if (fetch_load) begin
      fetch_busy_reg <= 1'b1;
      fetch_step_reg <= {STEP_W{1'b0}};
      fetch_len_reg  <= load_len;
    end else if (fetch_release) begin
      fetch_busy_reg <= 1'b0;
    end else if (fetch_stepping) begin
      fetch_step_reg <= fetch_step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (fetch_load) begin
      fetch_col_reg <= fetch_col;
      for (i = 0; i < LOOKS * NEAR; i = i + 1) begin
        fetch_count_reg[i] <= fetch_count[i*COUNT_W+:COUNT_W];
        fetch_end_reg[i]   <= load_end[i];
      end
    end
  end

  // Step to near range, slot and address
  reg [1:0] step_near[0:LOOKS-1];
  reg [STEP_W-1:0] step_slot[0:LOOKS-1];
  reg [INDEX_W-1:0] step_range[0:LOOKS-1];
  reg [LOOKS-1:0] step_read;
  always @(*) begin
    for (i = 0; i < LOOKS; i = i + 1) begin
      if (fetch_step_reg < fetch_end_reg[i*NEAR]) begin
        step_near[i] = 2'd0;
        step_slot[i] = fetch_step_reg;
      end else if (fetch_step_reg < fetch_end_reg[i*NEAR+1]) begin
        step_near[i] = 2'd1;
        step_slot[i] = fetch_step_reg - fetch_end_reg[i*NEAR];
      end else begin
        step_near[i] = 2'd2;
        step_slot[i] = fetch_step_reg - fetch_end_reg[i*NEAR+1];
      end
      step_read[i]  = fetch_stepping && (fetch_step_reg < fetch_end_reg[i*NEAR+NEAR-1]);
      // The range r-1 is read only when it exists, so r = 0 never wraps here
      step_range[i] = fetch_col_reg + {{(INDEX_W - 2) {1'b0}}, step_near[i]} - 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || fetch_clear) begin
      read_valid_reg <= {LOOKS{1'b0}};
      land_valid_reg <= {LOOKS{1'b0}};
    end else begin
      read_valid_reg <= step_read;
      land_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < LOOKS; i = i + 1) begin
      if (step_read[i]) begin
        read_index_reg[i] <= {step_near[i], step_slot[i][SLOT_W-1:0]};
        read_addr_reg[i]  <= {step_range[i], step_slot[i][SLOT_W-1:0]};
      end
      if (read_valid_reg[i]) begin
        land_index_reg[i] <= read_index_reg[i];
      end
    end
  end

  // Candidate buffer, held until the entry's candidates are taken
  integer c;
  always @(posedge clk) begin
    for (i = 0; i < LOOKS; i = i + 1) begin
      for (c = 0; c < CANDS; c = c + 1) begin
        if (land_valid_reg[i] && (land_index_reg[i] == c[CAND_W-1:0])) begin
          cand_reg[i*CANDS+c] <= d_rd_data[i*D_W+:D_W];
        end
      end
    end
  end

  genvar g;
  genvar b;
  genvar k;
  generate
    for (g = 0; g < LOOKS; g = g + 1) begin : g_look
      wire [COUNT_W-1:0] read_count_bank[0:BANKS-1];
      wire [COUNT_W-1:0] read_count = (ins2_bank_reg == 2'd0) ? read_count_bank[0] :
                                      (ins2_bank_reg == 2'd1) ? read_count_bank[1] :
                                      read_count_bank[2];
      reg [COUNT_W-1:0] ins_count_reg;
      wire has_det = ins3_valid_reg && ins3_det_reg[g+1];
      wire [SLOT_W-1:0] ins_slot = ins_count_reg[SLOT_W-1:0];
      wire [COUNT_W-1:0] next_count = ins_count_reg + 1'b1;

      always @(posedge clk) begin
        if (ins2_valid_reg) begin
          ins_count_reg <= read_count;
        end
      end

      assign write_slot[g*SLOT_W+:SLOT_W] = ins_slot;
      assign slot_full[g] = has_det && (ins_count_reg == FULL_COUNT);
      assign slot_write[g] = has_det && (ins_count_reg != FULL_COUNT);

      for (b = 0; b < BANKS; b = b + 1) begin : g_bank
        reg [COUNT_W-1:0] count_reg[0:BANK_DEPTH-1];
        reg [COUNT_W-1:0] rd_count_reg;
        wire bank_write = slot_write[g] && ins3_bank_reg[b];
        wire [BANK_ADDR_W-1:0] rd_addr = table_rd_addr[b*BANK_ADDR_W+:BANK_ADDR_W];
        reg [COUNT_W-1:0] ins_value;
        reg [COUNT_W-1:0] rd_value;
        integer a;

        // Reads as AND-OR trees, so no address can pass the last range
        always @(*) begin
          ins_value = {COUNT_W{1'b0}};
          rd_value  = {COUNT_W{1'b0}};
          for (a = 0; a < BANK_DEPTH; a = a + 1) begin
            ins_value = ins_value | ({COUNT_W{ins2_select[a]}} & count_reg[a]);
            rd_value  = rd_value | ({COUNT_W{rd_addr == a[BANK_ADDR_W-1:0]}} & count_reg[a]);
          end
        end

        assign read_count_bank[b] = ins_value;

        always @(posedge clk) begin
          if (!rst_n || job_clear) begin
            for (a = 0; a < BANK_DEPTH; a = a + 1) begin
              count_reg[a] <= {COUNT_W{1'b0}};
            end
          end else if (bank_write) begin
            for (a = 0; a < BANK_DEPTH; a = a + 1) begin
              if (ins3_select_reg[a]) begin
                count_reg[a] <= next_count;
              end
            end
          end
        end

        always @(posedge clk) begin
          if (!rst_n) begin
            rd_count_reg <= {COUNT_W{1'b0}};
          end else if (table_rd_en) begin
            rd_count_reg <= rd_value;
          end
        end

        assign table_rd_count[(g*BANKS+b)*COUNT_W+:COUNT_W] = rd_count_reg;
      end

      // d and CUT of each stored detection, at {range, slot}. The RAMs are
      // written only during the scan and read only after it, so a write never
      // meets a read.
      wire [CUT_ADDR_W-1:0] ins_addr = {ins3_col_reg, ins_slot};
      wire d_rd = read_valid_reg[g];
      wire [CUT_ADDR_W-1:0] d_addr = slot_write[g] ? ins_addr : read_addr_reg[g];
      wire cut_rd = cut_rd_en[g];
      wire [CUT_ADDR_W-1:0] cut_addr = slot_write[g] ? ins_addr :
                                                       cut_rd_addr[g*CUT_ADDR_W+:CUT_ADDR_W];

      anm_ram_sp #(
          .WIDTH (D_W),
          .DEPTH (CUT_DEPTH),
          .ADDR_W(CUT_ADDR_W)
      ) u_d_ram (
          .clk  (clk),
          .en   (slot_write[g] || d_rd),
          .we   (slot_write[g]),
          .addr (d_addr),
          .wdata(ins3_row_reg),
          .rdata(d_rd_data[g*D_W+:D_W])
      );

      anm_ram_sp #(
          .WIDTH (WORD_W),
          .DEPTH (CUT_DEPTH),
          .ADDR_W(CUT_ADDR_W)
      ) u_cut_ram (
          .clk  (clk),
          .en   (slot_write[g] || cut_rd),
          .we   (slot_write[g]),
          .addr (cut_addr),
          .wdata(ins3_cut_reg[g*WORD_W+:WORD_W]),
          .rdata(cut_rd_data[g*WORD_W+:WORD_W])
      );

      // Buffer and valid bits of the look
      for (k = 0; k < CANDS; k = k + 1) begin : g_cand
        localparam integer SLOT_INDEX = k % SLOTS;
        localparam [COUNT_W-1:0] SLOT_ID = SLOT_INDEX[COUNT_W-1:0];
        assign fetch_d[(g*CANDS+k)*D_W+:D_W] = cand_reg[g*CANDS+k];
        assign fetch_valid[g*CANDS+k] = (SLOT_ID < fetch_count_reg[g*NEAR+k/SLOTS]);
      end
    end
  endgenerate

  assign fetch_busy = fetch_busy_reg;
  assign fetch_ready    = fetch_busy_reg && !fetch_stepping && !(|read_valid_reg) &&
                          !(|land_valid_reg);

  assign list_count = list_count_reg;
  assign list_overflow = list_overflow_reg;
  assign table_overflow = table_overflow_reg;
  assign busy = ins1_valid_reg || ins2_valid_reg || ins3_valid_reg;

endmodule
