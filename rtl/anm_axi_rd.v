// AXI4 read master for two clients
//
// Client 0 (cube and map read-back runs, ARID 0) and client 1 (snapshots,
// ARID 1) each have a splitter that cuts runs into bursts and a pool that
// holds their read data. A burst is offered to the AR channel only once its
// beats are claimed in its client's pool, so R is never stalled and neither
// client waits behind the other. Grants alternate when both are ready.

`include "anm_defs.vh"

module anm_axi_rd #(
    parameter RD0_POOL_BEATS  = `ANM_RD0_POOL_BEATS,
    parameter RD1_POOL_BEATS  = `ANM_RD1_POOL_BEATS,
    parameter MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING,
    parameter RD0_RUNS        = 16,
    parameter RD1_RUNS        = 4,
    parameter CELL_BEATS      = `ANM_CELL_BEATS,
    parameter BURST_BEATS     = `ANM_BURST_BEATS,
    parameter DATA_W          = `ANM_DATA_W
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    job_clear,
    input  wire                    unwind,
    // Client 0 commands
    input  wire                    rd0_cmd_valid,
    output wire                    rd0_cmd_ready,
    input  wire [ `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input  wire [`ANM_BEATS_W-1:0] rd0_cmd_beats,
    input  wire [ `ANM_RTAG_W-1:0] rd0_cmd_tag,
    // Client 1 commands
    input  wire                    rd1_cmd_valid,
    output wire                    rd1_cmd_ready,
    input  wire [ `ANM_ADDR_W-1:0] rd1_cmd_addr,
    input  wire [`ANM_BEATS_W-1:0] rd1_cmd_beats,
    // Client 0 data, cube sink
    output wire                    cube_valid,
    input  wire                    cube_ready,
    output wire [      DATA_W-1:0] cube_data,
    output wire [ `ANM_RTAG_W-1:0] cube_tag,
    output wire                    cube_last,
    // Client 0 data, map read-back sink
    output wire                    mapbk_valid,
    input  wire                    mapbk_ready,
    output wire [      DATA_W-1:0] mapbk_data,
    output wire [ `ANM_RTAG_W-1:0] mapbk_tag,
    output wire                    mapbk_last,
    // Client 1 data
    output wire                    snap_valid,
    input  wire                    snap_ready,
    output wire [      DATA_W-1:0] snap_data,
    output wire                    snap_last,
    // AXI read address
    output wire                    m_axi_arvalid,
    input  wire                    m_axi_arready,
    output wire [   `ANM_ID_W-1:0] m_axi_arid,
    output wire [ `ANM_ADDR_W-1:0] m_axi_araddr,
    output wire [  `ANM_LEN_W-1:0] m_axi_arlen,
    output wire [             2:0] m_axi_arsize,
    output wire [             1:0] m_axi_arburst,
    output wire [             3:0] m_axi_arcache,
    output wire [             2:0] m_axi_arprot,
    // AXI read data
    input  wire                    m_axi_rvalid,
    output wire                    m_axi_rready,
    input  wire [   `ANM_ID_W-1:0] m_axi_rid,
    input  wire [      DATA_W-1:0] m_axi_rdata,
    input  wire [             1:0] m_axi_rresp,
    input  wire                    m_axi_rlast,
    // Status
    output wire                    err_valid,
    output wire [             1:0] err_resp,
    output wire [ `ANM_ADDR_W-1:0] err_addr,
    output wire                    err_source,
    output wire [ `ANM_OUTS_W-1:0] outstanding,
    output wire                    idle
);

  localparam LEN_W = 5;
  localparam ADDR_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam [31:0] MAX_WORD = MAX_OUTSTANDING;
  localparam [`ANM_OUTS_W-1:0] OUTS_LIMIT = MAX_WORD[`ANM_OUTS_W-1:0];
  localparam [`ANM_OUTS_W-1:0] OUTS_ONE = 1;

  // Flush on unwind as well as on job_clear. Beats still on R are then
  // dropped, and only the completion count and error capture go on.
  wire flush = job_clear || unwind;

  // Command side
  wire s0_cmd_ready;
  wire s0_valid;
  wire s0_take;
  wire [`ANM_ADDR_W-1:0] s0_addr;
  wire [LEN_W-1:0] s0_beats;
  wire p0_run_ready;
  wire p0_room;
  wire p0_empty;

  wire s1_cmd_ready;
  wire s1_valid;
  wire s1_take;
  wire [`ANM_ADDR_W-1:0] s1_addr;
  wire [LEN_W-1:0] s1_beats;
  wire p1_run_ready;
  wire p1_room;
  wire p1_empty;

  // The pools mark run ends themselves
  /* verilator lint_off UNUSEDSIGNAL */
  wire s0_last;
  wire s1_last;
  /* verilator lint_on UNUSEDSIGNAL */

  reg live_reg;

  wire cmd0_ok = rd0_cmd_valid && live_reg && !unwind;
  wire cmd1_ok = rd1_cmd_valid && live_reg && !unwind;

  // Commands that arrive while unwinding are taken and dropped. Nothing is
  // taken in reset or in the job_clear cycle, which would lose it.
  assign rd0_cmd_ready = live_reg && !job_clear && (unwind || (s0_cmd_ready && p0_run_ready));
  assign rd1_cmd_ready = live_reg && !job_clear && (unwind || (s1_cmd_ready && p1_run_ready));

  anm_axi_split #(
      .SINGLE_MAX(CELL_BEATS),
      .MAX_BEATS (BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .cmd_valid  (cmd0_ok && p0_run_ready),
      .cmd_ready  (s0_cmd_ready),
      .cmd_addr   (rd0_cmd_addr),
      .cmd_beats  (rd0_cmd_beats),
      .burst_valid(s0_valid),
      .burst_take (s0_take),
      .burst_addr (s0_addr),
      .burst_beats(s0_beats),
      .burst_last (s0_last)
  );

  anm_axi_split #(
      .SINGLE_MAX(CELL_BEATS),
      .MAX_BEATS (BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .cmd_valid  (cmd1_ok && p1_run_ready),
      .cmd_ready  (s1_cmd_ready),
      .cmd_addr   (rd1_cmd_addr),
      .cmd_beats  (rd1_cmd_beats),
      .burst_valid(s1_valid),
      .burst_take (s1_take),
      .burst_addr (s1_addr),
      .burst_beats(s1_beats),
      .burst_last (s1_last)
  );

  // AR arbitration
  reg                    arvalid_reg;
  reg  [  `ANM_ID_W-1:0] arid_reg;
  reg  [`ANM_ADDR_W-1:0] araddr_reg;
  reg  [ `ANM_LEN_W-1:0] arlen_reg;
  reg                    prefer1_reg;
  reg  [`ANM_OUTS_W-1:0] granted_reg;
  reg  [`ANM_OUTS_W-1:0] outstanding_reg;

  wire                   ar_fire = arvalid_reg && m_axi_arready;
  wire                   ar_free = !arvalid_reg || m_axi_arready;
  wire                   can_issue = ar_free && (granted_reg < OUTS_LIMIT) && !unwind;
  wire                   want0 = s0_valid && p0_room;
  wire                   want1 = s1_valid && p1_room;
  wire                   grant1 = can_issue && want1 && (prefer1_reg || !want0);
  wire                   grant0 = can_issue && want0 && !grant1;
  wire                   grant = grant0 || grant1;
  wire [`ANM_ADDR_W-1:0] grant_addr = grant1 ? s1_addr : s0_addr;
  wire [      LEN_W-1:0] grant_beats = grant1 ? s1_beats : s0_beats;

  assign s0_take = grant0;
  assign s1_take = grant1;

  // R completion
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_id0 = (m_axi_rid == `ANM_ARID_CUBE);
  wire r_id1 = (m_axi_rid == `ANM_ARID_SNAP);
  wire r_done = r_fire && m_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      arvalid_reg     <= 1'b0;
      prefer1_reg     <= 1'b0;
      granted_reg     <= {`ANM_OUTS_W{1'b0}};
      outstanding_reg <= {`ANM_OUTS_W{1'b0}};
    end else begin
      if (grant) begin
        arvalid_reg <= 1'b1;
        prefer1_reg <= grant0;
      end else if (m_axi_arready) begin
        arvalid_reg <= 1'b0;
      end
      granted_reg <= granted_reg + (grant ? OUTS_ONE : {`ANM_OUTS_W{1'b0}}) -
                     (r_done ? OUTS_ONE : {`ANM_OUTS_W{1'b0}});
      outstanding_reg <= outstanding_reg + (ar_fire ? OUTS_ONE : {`ANM_OUTS_W{1'b0}}) -
                         (r_done ? OUTS_ONE : {`ANM_OUTS_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      arid_reg   <= grant1 ? `ANM_ARID_SNAP : `ANM_ARID_CUBE;
      araddr_reg <= grant_addr;
      arlen_reg  <= {{(`ANM_LEN_W - LEN_W) {1'b0}}, grant_beats - 1'b1};
    end
  end

  // Burst addresses per ID, for error reports
  wire                    addr0_valid;
  wire                    addr1_valid;
  wire [ `ANM_ADDR_W-1:0] addr0_head;
  wire [ `ANM_ADDR_W-1:0] addr1_head;
  // Each queue holds every burst that may be outstanding, so it never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    addr0_in_ready;
  wire                    addr1_in_ready;
  wire [ADDR_COUNT_W-1:0] addr0_count;
  wire [ADDR_COUNT_W-1:0] addr1_count;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (`ANM_ADDR_W),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(ADDR_COUNT_W)
  ) u_addr0 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (grant0),
      .in_ready (addr0_in_ready),
      .in_data  (s0_addr),
      .out_valid(addr0_valid),
      .out_ready(r_done && r_id0),
      .out_data (addr0_head),
      .count    (addr0_count)
  );

  anm_fifo #(
      .WIDTH  (`ANM_ADDR_W),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(ADDR_COUNT_W)
  ) u_addr1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (grant1),
      .in_ready (addr1_in_ready),
      .in_data  (s1_addr),
      .out_valid(addr1_valid),
      .out_ready(r_done && r_id1),
      .out_data (addr1_head),
      .count    (addr1_count)
  );

  // Error capture, first bad beat of each burst
  reg                    err_seen0_reg;
  reg                    err_seen1_reg;
  reg                    err_valid_reg;
  reg  [            1:0] err_resp_reg;
  reg  [`ANM_ADDR_W-1:0] err_addr_reg;
  reg                    err_source_reg;

  // EXOKAY counts as an error because we never ask for exclusive access
  wire                   r_bad = r_fire && (m_axi_rresp != `ANM_RESP_OKAY);
  wire                   r_report0 = r_bad && r_id0 && !err_seen0_reg && addr0_valid;
  wire                   r_report1 = r_bad && r_id1 && !err_seen1_reg && addr1_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      err_seen0_reg <= 1'b0;
      err_seen1_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= r_report0 || r_report1;
      if (r_fire && r_id0) begin
        err_seen0_reg <= !m_axi_rlast && (err_seen0_reg || r_bad);
      end
      if (r_fire && r_id1) begin
        err_seen1_reg <= !m_axi_rlast && (err_seen1_reg || r_bad);
      end
    end
  end

  always @(posedge clk) begin
    if (r_report0 || r_report1) begin
      err_resp_reg   <= m_axi_rresp;
      err_addr_reg   <= r_report1 ? addr1_head : addr0_head;
      err_source_reg <= r_report1;
    end
  end

  // R data stage
  reg              r_valid_reg;
  reg              r_pool1_reg;
  reg [DATA_W-1:0] r_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_fire && (r_id0 || r_id1);
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r_pool1_reg <= r_id1;
      r_data_reg  <= m_axi_rdata;
    end
  end

  // Pools
  wire                   p0_valid;
  wire                   p0_ready;
  wire [     DATA_W-1:0] p0_data;
  wire [`ANM_RTAG_W-1:0] p0_tag;
  wire                   p0_last;
  wire                   p0_mapbk = (p0_tag[`ANM_RTAG_SINK] == `ANM_SINK_MAPBK);
  wire                   p1_valid;
  // Client 1 runs carry no tag
  /* verilator lint_off UNUSEDSIGNAL */
  wire                   p1_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_axi_rd_buf #(
      .POOL_BEATS(RD0_POOL_BEATS),
      .RUN_DEPTH (RD0_RUNS),
      .TAG_W     (`ANM_RTAG_W),
      .LEN_W     (LEN_W),
      .DATA_W    (DATA_W)
  ) u_buf0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .claim_beats(s0_beats),
      .claim_room (p0_room),
      .claim_en   (grant0),
      .run_valid  (cmd0_ok && s0_cmd_ready),
      .run_ready  (p0_run_ready),
      .run_tag    (rd0_cmd_tag),
      .run_beats  (rd0_cmd_beats),
      .wr_en      (r_valid_reg && !r_pool1_reg),
      .wr_data    (r_data_reg),
      .out_valid  (p0_valid),
      .out_ready  (p0_ready),
      .out_data   (p0_data),
      .out_tag    (p0_tag),
      .out_last   (p0_last),
      .empty      (p0_empty)
  );

  anm_axi_rd_buf #(
      .POOL_BEATS(RD1_POOL_BEATS),
      .RUN_DEPTH (RD1_RUNS),
      .TAG_W     (1),
      .LEN_W     (LEN_W),
      .DATA_W    (DATA_W)
  ) u_buf1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .claim_beats(s1_beats),
      .claim_room (p1_room),
      .claim_en   (grant1),
      .run_valid  (cmd1_ok && s1_cmd_ready),
      .run_ready  (p1_run_ready),
      .run_tag    (1'b0),
      .run_beats  (rd1_cmd_beats),
      .wr_en      (r_valid_reg && r_pool1_reg),
      .wr_data    (r_data_reg),
      .out_valid  (p1_valid),
      .out_ready  (snap_ready),
      .out_data   (snap_data),
      .out_tag    (p1_tag),
      .out_last   (snap_last),
      .empty      (p1_empty)
  );

  // Sinks
  assign cube_valid = p0_valid && !p0_mapbk && !unwind;
  assign mapbk_valid = p0_valid && p0_mapbk && !unwind;
  assign p0_ready = p0_mapbk ? mapbk_ready : cube_ready;
  assign cube_data = p0_data;
  assign cube_tag = p0_tag;
  assign cube_last = p0_last;
  assign mapbk_data = p0_data;
  assign mapbk_tag = p0_tag;
  assign mapbk_last = p0_last;
  assign snap_valid = p1_valid && !unwind;

  // AXI outputs
  // Gated by the reset itself, so nothing is offered in the first reset cycle
  assign m_axi_arvalid = arvalid_reg && rst_n;
  assign m_axi_arid = arid_reg;
  assign m_axi_araddr = araddr_reg;
  assign m_axi_arlen = arlen_reg;
  assign m_axi_arsize = `ANM_AXI_SIZE_32B;
  assign m_axi_arburst = `ANM_AXI_BURST_INCR;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot = 3'b000;
  assign m_axi_rready = live_reg && rst_n;

  // Status
  assign err_valid = err_valid_reg;
  assign err_resp = err_resp_reg;
  assign err_addr = err_addr_reg;
  assign err_source = err_source_reg;
  assign outstanding = outstanding_reg;
  assign idle = !arvalid_reg && (granted_reg == {`ANM_OUTS_W{1'b0}}) && !s0_valid && !s1_valid &&
                !r_valid_reg && p0_empty && p1_empty;

endmodule
