// Proof harness for the AXI read master at a small size
//
// Data is one bit wide and marks a single tracked beat, the n-th R beat of
// one ID, with n and the ID chosen freely at reset. The tracked beat must be
// the n-th beat that client receives, so for every n and either client no
// beat is lost, duplicated or reordered between R and the client.

`include "anm_defs.vh"

module anm_axi_rd_formal #(
    parameter int POOL0 = 4,
    parameter int POOL1 = 2,
    parameter int MAXO  = 4,
    parameter int RUNS0 = 2,
    parameter int RUNS1 = 2
) (
    input logic                   clk,
    // Free choices of the environment
    input logic                   any_cmd0,
    input logic [`ANM_ADDR_W-1:0] any_addr0,
    input logic [            3:0] any_beats0,
    input logic [`ANM_RTAG_W-1:0] any_tag0,
    input logic                   any_cmd1,
    input logic [`ANM_ADDR_W-1:0] any_addr1,
    input logic [            3:0] any_beats1,
    input logic                   any_cube_ready,
    input logic                   any_mapbk_ready,
    input logic                   any_snap_ready,
    input logic                   any_arready,
    input logic                   any_r_go,
    input logic                   any_r_id,
    input logic [            1:0] any_r_resp,
    input logic                   any_track_id,
    input logic [            5:0] any_track_n
);

  localparam int DataW = 1;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  localparam int SbDepth = 16;
  localparam int AddrW = 14;

  // One reset cycle, then free running
  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Tracked beat, fixed at reset
  logic       track_id;
  logic [5:0] track_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_id <= any_track_id;
      track_n  <= any_track_n;
    end
  end

  // Commands held until taken, beats limited to what a pool can claim.
  // Runs start in the first two pages, enough for every page-crossing case.
  logic                    rd0_cmd_valid;
  logic                    rd0_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd0_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd0_cmd_beats;
  logic [ `ANM_RTAG_W-1:0] rd0_cmd_tag;
  logic                    rd1_cmd_valid;
  logic                    rd1_cmd_ready;
  logic [ `ANM_ADDR_W-1:0] rd1_cmd_addr;
  logic [`ANM_BEATS_W-1:0] rd1_cmd_beats;

  always_comb begin
    assume (any_beats0 >= 4'd1 && 32'(any_beats0) <= POOL0);
    assume (any_beats1 >= 4'd1 && 32'(any_beats1) <= POOL1);
    assume (any_addr0[`ANM_ADDR_W-1:AddrW-1] == '0 && any_addr0[4:0] == '0);
    assume (any_addr1[`ANM_ADDR_W-1:AddrW-1] == '0 && any_addr1[4:0] == '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd0_cmd_valid <= 1'b0;
      rd1_cmd_valid <= 1'b0;
    end else begin
      if (!rd0_cmd_valid || rd0_cmd_ready) begin
        rd0_cmd_valid <= any_cmd0;
        rd0_cmd_addr  <= any_addr0;
        rd0_cmd_beats <= `ANM_BEATS_W'(any_beats0);
        rd0_cmd_tag   <= any_tag0;
      end
      if (!rd1_cmd_valid || rd1_cmd_ready) begin
        rd1_cmd_valid <= any_cmd1;
        rd1_cmd_addr  <= any_addr1;
        rd1_cmd_beats <= `ANM_BEATS_W'(any_beats1);
      end
    end
  end

  // DUT
  logic                   cube_valid;
  logic [      DataW-1:0] cube_data;
  logic [`ANM_RTAG_W-1:0] cube_tag;
  logic                   cube_last;
  logic                   mapbk_valid;
  logic [      DataW-1:0] mapbk_data;
  logic [`ANM_RTAG_W-1:0] mapbk_tag;
  logic                   mapbk_last;
  logic                   snap_valid;
  logic [      DataW-1:0] snap_data;
  logic                   snap_last;
  logic                   arvalid;
  logic [  `ANM_ID_W-1:0] arid;
  logic [`ANM_ADDR_W-1:0] araddr;
  logic [ `ANM_LEN_W-1:0] arlen;
  logic [            2:0] arsize;
  logic [            1:0] arburst;
  logic [            3:0] arcache;
  logic [            2:0] arprot;
  logic                   rvalid;
  logic                   rready;
  logic [  `ANM_ID_W-1:0] rid;
  logic [      DataW-1:0] rdata;
  logic                   rlast;
  logic                   err_valid;
  logic [            1:0] err_resp;
  logic [`ANM_ADDR_W-1:0] err_addr;
  logic                   err_source;
  logic [`ANM_OUTS_W-1:0] outstanding;
  logic                   idle;

  anm_axi_rd #(
      .RD0_POOL_BEATS (POOL0),
      .RD1_POOL_BEATS (POOL1),
      .MAX_OUTSTANDING(MAXO),
      .RD0_RUNS       (RUNS0),
      .RD1_RUNS       (RUNS1),
      .DATA_W         (DataW)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (1'b0),
      .unwind       (1'b0),
      .rd0_cmd_valid(rd0_cmd_valid),
      .rd0_cmd_ready(rd0_cmd_ready),
      .rd0_cmd_addr (rd0_cmd_addr),
      .rd0_cmd_beats(rd0_cmd_beats),
      .rd0_cmd_tag  (rd0_cmd_tag),
      .rd1_cmd_valid(rd1_cmd_valid),
      .rd1_cmd_ready(rd1_cmd_ready),
      .rd1_cmd_addr (rd1_cmd_addr),
      .rd1_cmd_beats(rd1_cmd_beats),
      .cube_valid   (cube_valid),
      .cube_ready   (any_cube_ready),
      .cube_data    (cube_data),
      .cube_tag     (cube_tag),
      .cube_last    (cube_last),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (any_mapbk_ready),
      .mapbk_data   (mapbk_data),
      .mapbk_tag    (mapbk_tag),
      .mapbk_last   (mapbk_last),
      .snap_valid   (snap_valid),
      .snap_ready   (any_snap_ready),
      .snap_data    (snap_data),
      .snap_last    (snap_last),
      .m_axi_arvalid(arvalid),
      .m_axi_arready(any_arready),
      .m_axi_arid   (arid),
      .m_axi_araddr (araddr),
      .m_axi_arlen  (arlen),
      .m_axi_arsize (arsize),
      .m_axi_arburst(arburst),
      .m_axi_arcache(arcache),
      .m_axi_arprot (arprot),
      .m_axi_rvalid (rvalid),
      .m_axi_rready (rready),
      .m_axi_rid    (rid),
      .m_axi_rdata  (rdata),
      .m_axi_rresp  (any_r_resp),
      .m_axi_rlast  (rlast),
      .err_valid    (err_valid),
      .err_resp     (err_resp),
      .err_addr     (err_addr),
      .err_source   (err_source),
      .outstanding  (outstanding),
      .idle         (idle)
  );

  // Slave: burst lengths per ID in AR order, IDs interleave freely on R
  logic [`ANM_LEN_W-1:0] sq_len                                  [2] [MAXO];
  logic [           2:0] sq_head                                 [2];
  logic [           2:0] sq_tail                                 [2];
  logic [           3:0] sq_count                                [2];
  logic [`ANM_LEN_W-1:0] sq_beat                                 [2];
  logic [           5:0] r_sent                                  [2];
  logic [           3:0] slave_bursts;

  wire                   ar_fire = arvalid && any_arready;
  wire                   r_pick = any_r_id;
  wire                   r_fire = rvalid && rready;
  wire  [`ANM_LEN_W-1:0] r_len = sq_len[r_pick][sq_head[r_pick]];

  assign rvalid = rst_n && any_r_go && (sq_count[r_pick] != 4'd0);
  assign rid    = r_pick ? `ANM_ARID_SNAP : `ANM_ARID_CUBE;
  assign rdata  = (r_pick == track_id) && (r_sent[r_pick] == track_n);
  assign rlast  = (sq_beat[r_pick] == r_len);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int id = 0; id < 2; id++) begin
        sq_head[id]  <= '0;
        sq_tail[id]  <= '0;
        sq_count[id] <= '0;
        sq_beat[id]  <= '0;
        r_sent[id]   <= '0;
      end
      slave_bursts <= '0;
    end else begin
      for (int id = 0; id < 2; id++) begin
        logic push;
        logic pop;
        push = ar_fire && (arid[0] == id[0]);
        pop  = r_fire && rlast && (r_pick == id[0]);
        if (push) begin
          sq_len[id][sq_tail[id]] <= arlen;
          sq_tail[id] <= (32'(sq_tail[id]) == MAXO - 1) ? '0 : sq_tail[id] + 3'd1;
        end
        if (pop) sq_head[id] <= (32'(sq_head[id]) == MAXO - 1) ? '0 : sq_head[id] + 3'd1;
        if (r_fire && r_pick == id[0]) begin
          sq_beat[id] <= rlast ? '0 : sq_beat[id] + 1'b1;
          r_sent[id]  <= r_sent[id] + 6'd1;
        end
        sq_count[id] <= sq_count[id] + 4'(push) - 4'(pop);
      end
      slave_bursts <= slave_bursts + 4'(ar_fire) - 4'(r_fire && rlast);
    end
  end

  // Scoreboard of runs taken, for tags, run ends and the AR addresses. Runs
  // can still be on their way out after the DUT has freed their entry.
  logic [`ANM_ADDR_W-1:0] sb0_addr[SbDepth];
  logic [3:0] sb0_beats[SbDepth];
  logic [`ANM_RTAG_W-1:0] sb0_tag[SbDepth];
  logic [3:0] sb0_head;
  logic [3:0] sb0_tail;
  logic [3:0] sb0_ar;
  logic [4:0] sb0_count;
  logic [3:0] sb0_done;
  logic [3:0] sb0_issued;
  logic [`ANM_ADDR_W-1:0] sb1_addr[SbDepth];
  logic [3:0] sb1_beats[SbDepth];
  logic [3:0] sb1_head;
  logic [3:0] sb1_tail;
  logic [3:0] sb1_ar;
  logic [4:0] sb1_count;
  logic [3:0] sb1_done;
  logic [3:0] sb1_issued;
  logic [5:0] got0;
  logic [5:0] got1;

  wire cmd0_fire = rd0_cmd_valid && rd0_cmd_ready;
  wire cmd1_fire = rd1_cmd_valid && rd1_cmd_ready;
  wire out0_fire = (cube_valid && any_cube_ready) || (mapbk_valid && any_mapbk_ready);
  wire out1_fire = snap_valid && any_snap_ready;
  wire [DataW-1:0] out0_data = mapbk_valid ? mapbk_data : cube_data;
  wire [`ANM_RTAG_W-1:0] out0_tag = mapbk_valid ? mapbk_tag : cube_tag;
  wire out0_last = mapbk_valid ? mapbk_last : cube_last;

  wire [3:0] exp0_beats = sb0_beats[sb0_head];
  wire [`ANM_RTAG_W-1:0] exp0_tag = sb0_tag[sb0_head];
  wire exp0_last = (sb0_done + 4'd1 == exp0_beats);
  wire [3:0] exp1_beats = sb1_beats[sb1_head];
  wire exp1_last = (sb1_done + 4'd1 == exp1_beats);

  // Next AR of each client continues its oldest run not fully issued
  wire [3:0] ar0_run_beats = sb0_beats[sb0_ar];
  wire [3:0] ar1_run_beats = sb1_beats[sb1_ar];
  wire [AddrW-1:0] ar0_next = sb0_addr[sb0_ar] + AddrW'(32'(sb0_issued) * BeatBytes);
  wire [AddrW-1:0] ar1_next = sb1_addr[sb1_ar] + AddrW'(32'(sb1_issued) * BeatBytes);
  wire [3:0] ar_beats = 4'(arlen) + 4'd1;
  wire ar0_fire = ar_fire && (arid == `ANM_ARID_CUBE);
  wire ar1_fire = ar_fire && (arid == `ANM_ARID_SNAP);
  wire ar0_end = (sb0_issued + ar_beats == ar0_run_beats);
  wire ar1_end = (sb1_issued + ar_beats == ar1_run_beats);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sb0_head   <= '0;
      sb0_tail   <= '0;
      sb0_ar     <= '0;
      sb0_count  <= '0;
      sb0_done   <= '0;
      sb0_issued <= '0;
      sb1_head   <= '0;
      sb1_tail   <= '0;
      sb1_ar     <= '0;
      sb1_count  <= '0;
      sb1_done   <= '0;
      sb1_issued <= '0;
      got0       <= '0;
      got1       <= '0;
    end else begin
      if (cmd0_fire) begin
        sb0_addr[sb0_tail]  <= rd0_cmd_addr[AddrW-1:0];
        sb0_beats[sb0_tail] <= rd0_cmd_beats[3:0];
        sb0_tag[sb0_tail]   <= rd0_cmd_tag;
        sb0_tail            <= sb0_tail + 4'd1;
      end
      if (out0_fire) begin
        sb0_done <= exp0_last ? '0 : sb0_done + 4'd1;
        got0     <= got0 + 6'd1;
        if (exp0_last) sb0_head <= sb0_head + 4'd1;
      end
      if (ar0_fire) begin
        sb0_issued <= ar0_end ? '0 : sb0_issued + ar_beats;
        if (ar0_end) sb0_ar <= sb0_ar + 4'd1;
      end
      sb0_count <= sb0_count + 5'(cmd0_fire) - 5'(out0_fire && exp0_last);

      if (cmd1_fire) begin
        sb1_addr[sb1_tail]  <= rd1_cmd_addr[AddrW-1:0];
        sb1_beats[sb1_tail] <= rd1_cmd_beats[3:0];
        sb1_tail            <= sb1_tail + 4'd1;
      end
      if (out1_fire) begin
        sb1_done <= exp1_last ? '0 : sb1_done + 4'd1;
        got1     <= got1 + 6'd1;
        if (exp1_last) sb1_head <= sb1_head + 4'd1;
      end
      if (ar1_fire) begin
        sb1_issued <= ar1_end ? '0 : sb1_issued + ar_beats;
        if (ar1_end) sb1_ar <= sb1_ar + 4'd1;
      end
      sb1_count <= sb1_count + 5'(cmd1_fire) - 5'(out1_fire && exp1_last);
    end
  end

  // Harness sanity: the scoreboard never overflows
  always_comb begin
    if (rst_n) begin
      assert (32'(sb0_count) < SbDepth);
      assert (32'(sb1_count) < SbDepth);
    end
  end

  // The tracked beat arrives as exactly the n-th beat of its client
  p_client0_order :
  assert property (@(posedge clk) !rst_n || !out0_fire ||
                   (out0_data[0] == (track_id == 1'b0 && got0 == track_n)));

  p_client1_order :
  assert property (@(posedge clk) !rst_n || !out1_fire ||
                   (snap_data[0] == (track_id == 1'b1 && got1 == track_n)));

  // Tags and run ends follow the commands
  p_client0_run :
  assert property (@(posedge clk) !rst_n || !out0_fire ||
                   (sb0_count != 5'd0 && out0_tag == exp0_tag && out0_last == exp0_last &&
                    (mapbk_valid == exp0_tag[`ANM_RTAG_SINK])));

  p_client1_run :
  assert property (@(posedge clk) !rst_n || !out1_fire ||
                   (sb1_count != 5'd0 && snap_last == exp1_last));

  // Bursts cover each client's runs in order, with no gap or overlap
  p_ar_covers :
  assert property (@(posedge clk) !rst_n || !ar_fire ||
                   araddr[`ANM_ADDR_W-1:AddrW] == '0 && (arid == `ANM_ARID_CUBE ? (araddr[AddrW-1:0] == ar0_next &&
                    sb0_issued + ar_beats <= ar0_run_beats) : (araddr[AddrW-1:0] == ar1_next &&
                    sb1_issued + ar_beats <= ar1_run_beats)));

  // Idle means every commanded beat was delivered
  p_idle_complete :
  assert property (@(posedge clk) !rst_n || !idle ||
                   (sb0_count == 5'd0 && sb1_count == 5'd0 && slave_bursts == 4'd0));

  // Burst limit, as counted by the DUT and by the slave
  p_outstanding_limit :
  assert property (@(posedge clk) !rst_n ||
                   (32'(outstanding) <= MAXO && 32'(slave_bursts) <= MAXO));

  p_outstanding_count :
  assert property (@(posedge clk) !rst_n || (outstanding == `ANM_OUTS_W'(slave_bursts)));

  // No burst crosses a 4 KB page
  p_page :
  assert property (@(posedge clk) !rst_n || !arvalid ||
                   (32'(araddr[11:0]) + (32'(arlen) + 1) * BeatBytes <= `ANM_PAGE_BYTES));

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (out0_fire && out0_data[0] && got0 >= 6'd2);
      cover (out1_fire && snap_data[0] && out0_fire);
      cover (ar0_fire && araddr[11:0] == 12'h000 && sb0_issued != 4'd0);
      cover (32'(outstanding) == MAXO);
    end
  end

endmodule
