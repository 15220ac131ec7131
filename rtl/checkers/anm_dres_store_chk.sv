// Resolve list and match table checks

`include "anm_defs.vh"

module anm_dres_store_chk #(
    parameter MAX_RANGE = `ANM_MAX_RANGE
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                job_clear,
    input logic [                           `ANM_RECCNT_W-1:0] cap,
    input logic [                           `ANM_RECCNT_W-1:0] list_count,
    input logic                                                list_write,
    input logic                                                list_rd_en,
    input logic [                          `ANM_MAX_LOOKS-2:0] slot_write,
    input logic [                    (`ANM_MAX_LOOKS-1)*3-1:0] write_slot,
    input logic [                          `ANM_MAX_LOOKS-2:0] cut_rd_en,
    input logic [(`ANM_MAX_LOOKS-1)*($clog2(MAX_RANGE)+3)-1:0] cut_rd_addr,
    input logic [                          `ANM_MAX_LOOKS-2:0] d_rd_en,
    input logic [(`ANM_MAX_LOOKS-1)*($clog2(MAX_RANGE)+3)-1:0] d_rd_addr,
    input logic                                                fetch_load,
    input logic                                                fetch_release,
    input logic                                                fetch_ready,
    input logic                                                fetch_busy,
    input logic                                                table_rd_en,
    input logic                                                ins2_valid_reg,
    input logic [                       $clog2(MAX_RANGE)-1:0] ins2_col_reg,
    input logic                                                ins3_valid_reg,
    input logic [                       $clog2(MAX_RANGE)-1:0] ins3_col_reg
);

  localparam int LOOKS = `ANM_MAX_LOOKS - 1;
  localparam int SLOTS = `ANM_TABLE_SLOTS;

  logic [SLOTS-1:0] written_reg[LOOKS][MAX_RANGE];
  logic [LOOKS-1:0] twice;

  always_comb begin
    for (int l = 0; l < LOOKS; l++) begin
      twice[l] = slot_write[l] && written_reg[l][ins3_col_reg][write_slot[3*l+:3]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      for (int l = 0; l < LOOKS; l++) begin
        for (int r = 0; r < MAX_RANGE; r++) written_reg[l][r] <= '0;
      end
    end else begin
      for (int l = 0; l < LOOKS; l++) begin
        if (slot_write[l]) written_reg[l][ins3_col_reg][write_slot[3*l+:3]] <= 1'b1;
      end
    end
  end

  a_slot_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !job_clear |-> twice == '0)
  else $error("resolve table slot written twice in one job");

  // The counts are read a cycle before they are written back
  a_range_spacing :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   ins2_valid_reg && ins3_valid_reg |-> ins2_col_reg != ins3_col_reg)
  else $error("resolve table range inserted in two consecutive cells");

  a_list_within_cap :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) list_count <= cap)
  else $error("resolve list holds more entries than the cap");

  a_list_one_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !(list_write && list_rd_en))
  else $error("resolve list written and read in one cycle");

  a_d_one_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (slot_write & d_rd_en) == '0)
  else $error("resolve d RAM written and read in one cycle");

  // Reads of d and CUT hit slots that hold a detection of this job
  localparam int ADDR_W = $clog2(MAX_RANGE) + 3;
  logic [LOOKS-1:0] d_unwritten;
  logic [LOOKS-1:0] cut_unwritten;
  always_comb begin
    for (int l = 0; l < LOOKS; l++) begin
      d_unwritten[l] = d_rd_en[l] &&
          !written_reg[l][d_rd_addr[ADDR_W*l+3+:ADDR_W-3]][d_rd_addr[ADDR_W*l+:3]];
      cut_unwritten[l] = cut_rd_en[l] &&
          !written_reg[l][cut_rd_addr[ADDR_W*l+3+:ADDR_W-3]][cut_rd_addr[ADDR_W*l+:3]];
    end
  end

  a_d_read_written :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !job_clear |-> d_unwritten == '0)
  else $error("resolve fetch read a slot with no detection");

  a_cut_read_written :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) !job_clear |-> cut_unwritten == '0)
  else $error("resolve CUT read of a slot with no detection");

  // Each slot is read at most once in an entry's fetch
  logic [SLOTS-1:0] fetched_reg[LOOKS][MAX_RANGE];
  logic [LOOKS-1:0] fetched_twice;
  always_comb begin
    for (int l = 0; l < LOOKS; l++) begin
      fetched_twice[l] = d_rd_en[l] &&
          fetched_reg[l][d_rd_addr[ADDR_W*l+3+:ADDR_W-3]][d_rd_addr[ADDR_W*l+:3]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || fetch_load) begin
      for (int l = 0; l < LOOKS; l++) begin
        for (int r = 0; r < MAX_RANGE; r++) fetched_reg[l][r] <= '0;
      end
    end else begin
      for (int l = 0; l < LOOKS; l++) begin
        if (d_rd_en[l])
          fetched_reg[l][d_rd_addr[ADDR_W*l+3+:ADDR_W-3]][d_rd_addr[ADDR_W*l+:3]] <= 1'b1;
      end
    end
  end

  a_fetch_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fetched_twice == '0)
  else $error("resolve fetch read one slot twice for an entry");

  // The tables are read only after the scan's inserts
  a_read_after_inserts :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
                   (table_rd_en || (d_rd_en != '0)) |-> !ins3_valid_reg && (slot_write == '0))
  else $error("resolve table read while an insert is in flight");

  a_fetch_load_free :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      fetch_load |-> !fetch_busy || fetch_release)
  else $error("resolve fetch loaded while holding an unstarted entry");

  a_release_ready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) fetch_release |-> fetch_ready)
  else $error("resolve candidates taken before the fetch ended");

  a_cut_one_user :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) (slot_write & cut_rd_en) == '0)
  else $error("resolve CUT RAM written and read in one cycle");

endmodule

bind anm_dres_store anm_dres_store_chk #(
    .MAX_RANGE(MAX_RANGE)
) u_anm_dres_store_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .job_clear     (job_clear),
    .cap           (cap),
    .list_count    (list_count_reg),
    .list_write    (list_write),
    .list_rd_en    (list_rd_en),
    .slot_write    (slot_write),
    .write_slot    (write_slot),
    .cut_rd_en     (cut_rd_en),
    .cut_rd_addr   (cut_rd_addr),
    .d_rd_en       (read_valid_reg),
    .d_rd_addr     ({read_addr_reg[2], read_addr_reg[1], read_addr_reg[0]}),
    .fetch_load    (fetch_load),
    .fetch_release (fetch_release),
    .fetch_ready   (fetch_ready),
    .fetch_busy    (fetch_busy_reg),
    .table_rd_en   (table_rd_en),
    .ins2_valid_reg(ins2_valid_reg),
    .ins2_col_reg  (ins2_col_reg),
    .ins3_valid_reg(ins3_valid_reg),
    .ins3_col_reg  (ins3_col_reg)
);
