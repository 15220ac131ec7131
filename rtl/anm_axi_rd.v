// AXI4 read master for three clients
//
// Client 0 (cube and map read-back runs, ARID 0) and client 1 (snapshots,
// ARID 1) each have a splitter that cuts runs into bursts and a pool that
// holds their read data. A burst is offered to the AR channel only once its
// beats are claimed in its client's pool, so R is never stalled and no
// client waits behind another. Client 2 (clutter map, ARID 2) reserves room
// in its own FIFOs before it sends a command, so its beats skip the pools
// and leave straight from the R stage. AR grants go round robin.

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
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      job_clear,
    input  wire                      unwind,
    // Client 0 commands
    input  wire                      rd0_cmd_valid,
    output wire                      rd0_cmd_ready,
    input  wire [   `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input  wire [  `ANM_BEATS_W-1:0] rd0_cmd_beats,
    input  wire [   `ANM_RTAG_W-1:0] rd0_cmd_tag,
    // Client 1 commands
    input  wire                      rd1_cmd_valid,
    output wire                      rd1_cmd_ready,
    input  wire [   `ANM_ADDR_W-1:0] rd1_cmd_addr,
    input  wire [  `ANM_BEATS_W-1:0] rd1_cmd_beats,
    // Client 2 commands
    input  wire                      rd2_cmd_valid,
    output wire                      rd2_cmd_ready,
    input  wire [   `ANM_ADDR_W-1:0] rd2_cmd_addr,
    input  wire [  `ANM_BEATS_W-1:0] rd2_cmd_beats,
    // Client 0 data, cube sink
    output wire                      cube_valid,
    input  wire                      cube_ready,
    output wire [        DATA_W-1:0] cube_data,
    output wire [   `ANM_RTAG_W-1:0] cube_tag,
    output wire                      cube_last,
    // Client 0 data, map read-back sink
    output wire                      mapbk_valid,
    input  wire                      mapbk_ready,
    output wire [        DATA_W-1:0] mapbk_data,
    output wire [   `ANM_RTAG_W-1:0] mapbk_tag,
    output wire                      mapbk_last,
    // Client 1 data
    output wire                      snap_valid,
    input  wire                      snap_ready,
    output wire [        DATA_W-1:0] snap_data,
    output wire                      snap_last,
    // Client 2 data, taken in the cycle it is offered
    output wire                      cmrd_valid,
    output wire [        DATA_W-1:0] cmrd_data,
    // AXI read address
    output wire                      m_axi_arvalid,
    input  wire                      m_axi_arready,
    output wire [     `ANM_ID_W-1:0] m_axi_arid,
    output wire [   `ANM_ADDR_W-1:0] m_axi_araddr,
    output wire [    `ANM_LEN_W-1:0] m_axi_arlen,
    output wire [               2:0] m_axi_arsize,
    output wire [               1:0] m_axi_arburst,
    output wire [               3:0] m_axi_arcache,
    output wire [               2:0] m_axi_arprot,
    // AXI read data
    input  wire                      m_axi_rvalid,
    output wire                      m_axi_rready,
    input  wire [     `ANM_ID_W-1:0] m_axi_rid,
    input  wire [        DATA_W-1:0] m_axi_rdata,
    input  wire [               1:0] m_axi_rresp,
    input  wire                      m_axi_rlast,
    // Status
    output wire                      err_valid,
    output wire [               1:0] err_resp,
    output wire [   `ANM_ADDR_W-1:0] err_addr,
    output wire [`ANM_ERR_SRC_W-1:0] err_source,
    output wire [   `ANM_OUTS_W-1:0] outstanding,
    output wire                      idle
);

  localparam LEN_W = 5;
  localparam ADDR_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam [31:0] MAX_WORD = MAX_OUTSTANDING;
  localparam [`ANM_OUTS_W-1:0] OUTS_LIMIT = MAX_WORD[`ANM_OUTS_W-1:0];
  localparam [`ANM_OUTS_W-1:0] OUTS_ONE = 1;

  // Clients, also the order of the round robin
  localparam CLIENT_W = 2;
  localparam [CLIENT_W-1:0] CLIENT_CUBE = 2'd0;
  localparam [CLIENT_W-1:0] CLIENT_SNAP = 2'd1;
  localparam [CLIENT_W-1:0] CLIENT_CMAP = 2'd2;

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

  wire s2_cmd_ready;
  wire s2_valid;
  wire s2_take;
  wire [`ANM_ADDR_W-1:0] s2_addr;
  wire [LEN_W-1:0] s2_beats;

  // The pools mark run ends themselves, and client 2 needs none
  /* verilator lint_off UNUSEDSIGNAL */
  wire s0_last;
  wire s1_last;
  wire s2_last;
  /* verilator lint_on UNUSEDSIGNAL */

  reg live_reg;

  wire cmd0_ok = rd0_cmd_valid && live_reg && !unwind;
  wire cmd1_ok = rd1_cmd_valid && live_reg && !unwind;
  wire cmd2_ok = rd2_cmd_valid && live_reg && !unwind;

  // Commands that arrive while unwinding are taken and dropped. Nothing is
  // taken in reset or in the job_clear cycle, which would lose it.
  assign rd0_cmd_ready = live_reg && !job_clear && (unwind || (s0_cmd_ready && p0_run_ready));
  assign rd1_cmd_ready = live_reg && !job_clear && (unwind || (s1_cmd_ready && p1_run_ready));
  assign rd2_cmd_ready = live_reg && !job_clear && (unwind || s2_cmd_ready);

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

  anm_axi_split #(
      .SINGLE_MAX(BURST_BEATS),
      .MAX_BEATS (BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split2 (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush),
      .cmd_valid  (cmd2_ok),
      .cmd_ready  (s2_cmd_ready),
      .cmd_addr   (rd2_cmd_addr),
      .cmd_beats  (rd2_cmd_beats),
      .burst_valid(s2_valid),
      .burst_take (s2_take),
      .burst_addr (s2_addr),
      .burst_beats(s2_beats),
      .burst_last (s2_last)
  );

  // AR arbitration
  reg                    arvalid_reg;
  reg  [  `ANM_ID_W-1:0] arid_reg;
  reg  [`ANM_ADDR_W-1:0] araddr_reg;
  reg  [ `ANM_LEN_W-1:0] arlen_reg;
  reg  [   CLIENT_W-1:0] last_grant_reg;
  reg  [`ANM_OUTS_W-1:0] granted_reg;
  reg  [`ANM_OUTS_W-1:0] outstanding_reg;

  wire                   ar_fire = arvalid_reg && m_axi_arready;
  wire                   ar_free = !arvalid_reg || m_axi_arready;
  wire                   can_issue = ar_free && (granted_reg < OUTS_LIMIT) && !unwind;
  wire                   want0 = s0_valid && p0_room;
  wire                   want1 = s1_valid && p1_room;
  wire                   want2 = s2_valid;

  // Round robin: the client after the last one granted goes first, so a
  // client that wants the bus waits for at most two grants to the others
  reg                    pick0;
  reg                    pick1;
  reg                    pick2;

  always @(*) begin
    case (last_grant_reg)
      CLIENT_CUBE: begin
        pick1 = want1;
        pick2 = want2 && !want1;
        pick0 = want0 && !want1 && !want2;
      end
      CLIENT_SNAP: begin
        pick2 = want2;
        pick0 = want0 && !want2;
        pick1 = want1 && !want2 && !want0;
      end
      default: begin
        pick0 = want0;
        pick1 = want1 && !want0;
        pick2 = want2 && !want0 && !want1;
      end
    endcase
  end

  wire grant0 = can_issue && pick0;
  wire grant1 = can_issue && pick1;
  wire grant2 = can_issue && pick2;
  wire grant = grant0 || grant1 || grant2;

  reg [`ANM_ADDR_W-1:0] grant_addr;
  reg [LEN_W-1:0] grant_beats;
  reg [`ANM_ID_W-1:0] grant_id;

  always @(*) begin
    if (pick2) begin
      grant_addr  = s2_addr;
      grant_beats = s2_beats;
      grant_id    = `ANM_ARID_CMAP;
    end else if (pick1) begin
      grant_addr  = s1_addr;
      grant_beats = s1_beats;
      grant_id    = `ANM_ARID_SNAP;
    end else begin
      grant_addr  = s0_addr;
      grant_beats = s0_beats;
      grant_id    = `ANM_ARID_CUBE;
    end
  end

  assign s0_take = grant0;
  assign s1_take = grant1;
  assign s2_take = grant2;

  // R completion
  wire r_fire = m_axi_rvalid && m_axi_rready;
  wire r_id0 = (m_axi_rid == `ANM_ARID_CUBE);
  wire r_id1 = (m_axi_rid == `ANM_ARID_SNAP);
  wire r_id2 = (m_axi_rid == `ANM_ARID_CMAP);
  wire r_done = r_fire && m_axi_rlast;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      arvalid_reg     <= 1'b0;
      last_grant_reg  <= CLIENT_CMAP;
      granted_reg     <= {`ANM_OUTS_W{1'b0}};
      outstanding_reg <= {`ANM_OUTS_W{1'b0}};
    end else begin
      if (grant) begin
        arvalid_reg <= 1'b1;
        last_grant_reg <= grant2 ? CLIENT_CMAP : (grant1 ? CLIENT_SNAP : CLIENT_CUBE);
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
      arid_reg   <= grant_id;
      araddr_reg <= grant_addr;
      arlen_reg  <= {{(`ANM_LEN_W - LEN_W) {1'b0}}, grant_beats - 1'b1};
    end
  end

  // Burst addresses per ID, for error reports
  wire                    addr0_valid;
  wire                    addr1_valid;
  wire                    addr2_valid;
  wire [ `ANM_ADDR_W-1:0] addr0_head;
  wire [ `ANM_ADDR_W-1:0] addr1_head;
  wire [ `ANM_ADDR_W-1:0] addr2_head;
  // Each queue holds every burst that may be outstanding, so it never fills
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    addr0_in_ready;
  wire                    addr1_in_ready;
  wire                    addr2_in_ready;
  wire [ADDR_COUNT_W-1:0] addr0_count;
  wire [ADDR_COUNT_W-1:0] addr1_count;
  wire [ADDR_COUNT_W-1:0] addr2_count;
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

  anm_fifo #(
      .WIDTH  (`ANM_ADDR_W),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(ADDR_COUNT_W)
  ) u_addr2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (grant2),
      .in_ready (addr2_in_ready),
      .in_data  (s2_addr),
      .out_valid(addr2_valid),
      .out_ready(r_done && r_id2),
      .out_data (addr2_head),
      .count    (addr2_count)
  );

  // Error capture, first bad beat of each burst
  reg                       err_seen0_reg;
  reg                       err_seen1_reg;
  reg                       err_seen2_reg;
  reg                       err_valid_reg;
  reg  [               1:0] err_resp_reg;
  reg  [   `ANM_ADDR_W-1:0] err_addr_reg;
  reg  [`ANM_ERR_SRC_W-1:0] err_source_reg;

  // EXOKAY counts as an error because we never ask for exclusive access
  wire                      r_bad = r_fire && (m_axi_rresp != `ANM_RESP_OKAY);
  wire                      r_report0 = r_bad && r_id0 && !err_seen0_reg && addr0_valid;
  wire                      r_report1 = r_bad && r_id1 && !err_seen1_reg && addr1_valid;
  wire                      r_report2 = r_bad && r_id2 && !err_seen2_reg && addr2_valid;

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
      err_seen2_reg <= 1'b0;
      err_valid_reg <= 1'b0;
    end else begin
      err_valid_reg <= r_report0 || r_report1 || r_report2;
      if (r_fire && r_id0) begin
        err_seen0_reg <= !m_axi_rlast && (err_seen0_reg || r_bad);
      end
      if (r_fire && r_id1) begin
        err_seen1_reg <= !m_axi_rlast && (err_seen1_reg || r_bad);
      end
      if (r_fire && r_id2) begin
        err_seen2_reg <= !m_axi_rlast && (err_seen2_reg || r_bad);
      end
    end
  end

  // R carries one beat a cycle, so two IDs never report in the same cycle.
  // Should they, the higher ID wins (clutter, then snapshot, then cube).
  always @(posedge clk) begin
    if (r_report0 || r_report1 || r_report2) begin
      err_resp_reg <= m_axi_rresp;
      if (r_report2) begin
        err_addr_reg   <= addr2_head;
        err_source_reg <= `ANM_ERR_SRC_CM_RD;
      end else if (r_report1) begin
        err_addr_reg   <= addr1_head;
        err_source_reg <= `ANM_ERR_SRC_SNAP;
      end else begin
        err_addr_reg   <= addr0_head;
        err_source_reg <= `ANM_ERR_SRC_CUBE;
      end
    end
  end

  // R data stage
  reg                r_valid_reg;
  reg [CLIENT_W-1:0] r_client_reg;
  reg [  DATA_W-1:0] r_data_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      r_valid_reg <= 1'b0;
    end else begin
      r_valid_reg <= r_fire && (r_id0 || r_id1 || r_id2);
    end
  end

  always @(posedge clk) begin
    if (r_fire) begin
      r_client_reg <= r_id2 ? CLIENT_CMAP : (r_id1 ? CLIENT_SNAP : CLIENT_CUBE);
      r_data_reg   <= m_axi_rdata;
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
      .wr_en      (r_valid_reg && (r_client_reg == CLIENT_CUBE)),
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
      .wr_en      (r_valid_reg && (r_client_reg == CLIENT_SNAP)),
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
  assign cmrd_valid = r_valid_reg && (r_client_reg == CLIENT_CMAP) && !flush;
  assign cmrd_data = r_data_reg;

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
                !s2_valid && !r_valid_reg && p0_empty && p1_empty;

endmodule
