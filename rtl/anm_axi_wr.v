// AXI4 write master for four sources
//
// Map rows, gather requests, clutter rows and blanking mask writes each have
// a splitter and a beat buffer. A burst is offered to AW only when every one of
// its beats is already in its source buffer, so W never waits for data once
// AW is out. AW grants go round robin over the four sources. W follows AW
// order, and since there is one AWID the B responses come back in that order
// too, which lets one queue tell each B its address, its source and whether
// it ends a request.

`include "anm_defs.vh"

module anm_axi_wr #(
    parameter MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING,
    parameter BUF_BEATS       = 32,
    parameter REQ_DEPTH       = 4,
    // Mask requests are two beats, so a small buffer holds a whole burst
    parameter MASK_BUF_BEATS  = 4
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire [     `ANM_JOB_W-1:0] job_cfg,
    input  wire                       job_clear,
    input  wire                       unwind,
    // Map words from integ
    input  wire                       map_valid,
    output wire                       map_ready,
    input  wire [    `ANM_WORD_W-1:0] map_word,
    input  wire [    `ANM_LOOK_W-1:0] map_look,
    input  wire                       map_row_end,
    output wire                       map_row_ack,
    // Gather writes
    input  wire                       gw_req_valid,
    output wire                       gw_req_ready,
    input  wire [    `ANM_ADDR_W-1:0] gw_req_addr,
    input  wire [   `ANM_BEATS_W-1:0] gw_req_beats,
    input  wire                       gw_data_valid,
    output wire                       gw_data_ready,
    input  wire [    `ANM_DATA_W-1:0] gw_data,
    output wire                       gw_ack,
    // Clutter map writes
    input  wire                       cw_req_valid,
    output wire                       cw_req_ready,
    input  wire [    `ANM_ADDR_W-1:0] cw_req_addr,
    input  wire [   `ANM_BEATS_W-1:0] cw_req_beats,
    input  wire [`ANM_CM_WORDS_W-1:0] cw_req_last_words,
    input  wire                       cw_data_valid,
    output wire                       cw_data_ready,
    input  wire [    `ANM_DATA_W-1:0] cw_data,
    output wire                       cw_ack,
    // Mask writes
    input  wire                       iw_req_valid,
    output wire                       iw_req_ready,
    input  wire [    `ANM_ADDR_W-1:0] iw_req_addr,
    input  wire [   `ANM_BEATS_W-1:0] iw_req_beats,
    input  wire                       iw_data_valid,
    output wire                       iw_data_ready,
    input  wire [    `ANM_DATA_W-1:0] iw_data,
    output wire                       iw_ack,
    // AXI write address
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [      `ANM_ID_W-1:0] m_axi_awid,
    output wire [    `ANM_ADDR_W-1:0] m_axi_awaddr,
    output wire [     `ANM_LEN_W-1:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    // AXI write data
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    output wire [    `ANM_DATA_W-1:0] m_axi_wdata,
    output wire [    `ANM_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    // AXI write response
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    input  wire [      `ANM_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    // Status
    output wire                       err_valid,
    output wire [                1:0] err_resp,
    output wire [    `ANM_ADDR_W-1:0] err_addr,
    output wire [ `ANM_ERR_SRC_W-1:0] err_source,
    output wire [    `ANM_OUTS_W-1:0] outstanding,
    output wire                       idle
);

  localparam LEN_W = 5;
  localparam SRC_W = 2;
  localparam [SRC_W-1:0] SRC_MAP = 2'd0;
  localparam [SRC_W-1:0] SRC_GATHER = 2'd1;
  localparam [SRC_W-1:0] SRC_CMAP = 2'd2;
  localparam [SRC_W-1:0] SRC_MASK = 2'd3;
  localparam WORDS_W = `ANM_CM_WORDS_W;
  localparam [WORDS_W-1:0] WORDS_FULL = 3'd4;
  localparam BUF_COUNT_W = $clog2(BUF_BEATS + 4);
  localparam MASK_COUNT_W = $clog2(MASK_BUF_BEATS + 1);
  localparam REQ_COUNT_W = $clog2(REQ_DEPTH + 1);
  localparam QUEUE_COUNT_W = $clog2(MAX_OUTSTANDING + 1);
  localparam REQ_W = `ANM_ADDR_W + `ANM_BEATS_W;
  localparam CREQ_W = REQ_W + WORDS_W;
  localparam MAP_W = `ANM_DATA_W + 3;
  localparam WQ_W = SRC_W + WORDS_W + LEN_W;
  localparam BQ_W = `ANM_ADDR_W + SRC_W + 1;
  localparam AVAIL_W = BUF_COUNT_W + 1;
  localparam [31:0] MAX_WORD = MAX_OUTSTANDING;
  localparam [`ANM_OUTS_W-1:0] OUTS_LIMIT = MAX_WORD[`ANM_OUTS_W-1:0];
  localparam [`ANM_OUTS_W-1:0] OUTS_ONE = 1;

  reg live_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg <= 1'b0;
    end else begin
      live_reg <= 1'b1;
    end
  end

  // Queued requests and splitters go at once on unwind. Buffered beats stay
  // until every burst already granted has sent its W beats.
  wire wq_valid;
  wire flush_req = job_clear || unwind;
  wire flush_data = job_clear || (unwind && !wq_valid);
  wire take_in = live_reg && !job_clear;

  // Map packer
  wire mp_req_valid;
  wire mp_req_ready;
  wire [`ANM_ADDR_W-1:0] mp_req_addr;
  wire [`ANM_BEATS_W-1:0] mp_req_beats;
  wire mp_beat_valid;
  wire mp_beat_ready;
  wire [`ANM_DATA_W-1:0] mp_beat_data;
  wire [2:0] mp_beat_words;
  wire mp_busy;
  wire pack_ready;

  assign map_ready = take_in && pack_ready;

  anm_map_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .job_cfg    (job_cfg),
      .job_clear  (job_clear),
      .flush      (unwind),
      .drop       (unwind || !take_in),
      .map_valid  (map_valid && take_in),
      .map_ready  (pack_ready),
      .map_word   (map_word),
      .map_row_end(map_row_end),
      .req_valid  (mp_req_valid),
      .req_ready  (mp_req_ready),
      .req_addr   (mp_req_addr),
      .req_beats  (mp_req_beats),
      .beat_valid (mp_beat_valid),
      .beat_ready (mp_beat_ready),
      .beat_data  (mp_beat_data),
      .beat_words (mp_beat_words),
      .busy       (mp_busy)
  );

  // The look tag is checked against the packer's own count
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ANM_LOOK_W-1:0] look_tag = map_look;
  /* verilator lint_on UNUSEDSIGNAL */

  // Request queues
  wire mq_valid;
  wire [REQ_W-1:0] mq_head;
  wire gq_valid;
  wire [REQ_W-1:0] gq_head;
  wire gq_in_ready;
  wire cq_valid;
  wire [CREQ_W-1:0] cq_head;
  wire cq_in_ready;
  wire iq_valid;
  wire [REQ_W-1:0] iq_head;
  wire iq_in_ready;
  wire sm_cmd_ready;
  wire sg_cmd_ready;
  wire sc_cmd_ready;
  wire si_cmd_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [REQ_COUNT_W-1:0] mq_count;
  wire [REQ_COUNT_W-1:0] gq_count;
  wire [REQ_COUNT_W-1:0] cq_count;
  wire [REQ_COUNT_W-1:0] iq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (REQ_DEPTH),
      .COUNT_W(REQ_COUNT_W)
  ) u_map_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_req),
      .in_valid (mp_req_valid),
      .in_ready (mp_req_ready),
      .in_data  ({mp_req_addr, mp_req_beats}),
      .out_valid(mq_valid),
      .out_ready(sm_cmd_ready),
      .out_data (mq_head),
      .count    (mq_count)
  );

  // Gather, clutter and mask requests are taken and dropped while unwinding
  assign gw_req_ready = take_in && (unwind || gq_in_ready);
  assign cw_req_ready = take_in && (unwind || cq_in_ready);
  assign iw_req_ready = take_in && (unwind || iq_in_ready);

  anm_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (REQ_DEPTH),
      .COUNT_W(REQ_COUNT_W)
  ) u_gather_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_req),
      .in_valid (gw_req_valid && take_in && !unwind),
      .in_ready (gq_in_ready),
      .in_data  ({gw_req_addr, gw_req_beats}),
      .out_valid(gq_valid),
      .out_ready(sg_cmd_ready),
      .out_data (gq_head),
      .count    (gq_count)
  );

  anm_fifo #(
      .WIDTH  (CREQ_W),
      .DEPTH  (REQ_DEPTH),
      .COUNT_W(REQ_COUNT_W)
  ) u_cmap_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_req),
      .in_valid (cw_req_valid && take_in && !unwind),
      .in_ready (cq_in_ready),
      .in_data  ({cw_req_addr, cw_req_beats, cw_req_last_words}),
      .out_valid(cq_valid),
      .out_ready(sc_cmd_ready),
      .out_data (cq_head),
      .count    (cq_count)
  );

  anm_fifo #(
      .WIDTH  (REQ_W),
      .DEPTH  (REQ_DEPTH),
      .COUNT_W(REQ_COUNT_W)
  ) u_mask_req (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_req),
      .in_valid (iw_req_valid && take_in && !unwind),
      .in_ready (iq_in_ready),
      .in_data  ({iw_req_addr, iw_req_beats}),
      .out_valid(iq_valid),
      .out_ready(si_cmd_ready),
      .out_data (iq_head),
      .count    (iq_count)
  );

  // Splitters
  wire sm_valid;
  wire sm_take;
  wire [`ANM_ADDR_W-1:0] sm_addr;
  wire [LEN_W-1:0] sm_beats;
  wire sm_last;
  wire sg_valid;
  wire sg_take;
  wire [`ANM_ADDR_W-1:0] sg_addr;
  wire [LEN_W-1:0] sg_beats;
  wire sg_last;
  wire sc_valid;
  wire sc_take;
  wire [`ANM_ADDR_W-1:0] sc_addr;
  wire [LEN_W-1:0] sc_beats;
  wire sc_last;
  wire si_valid;
  wire si_take;
  wire [`ANM_ADDR_W-1:0] si_addr;
  wire [LEN_W-1:0] si_beats;
  wire si_last;

  anm_axi_split #(
      .SINGLE_MAX(`ANM_BURST_BEATS),
      .MAX_BEATS (`ANM_BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split_map (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush_req),
      .cmd_valid  (mq_valid),
      .cmd_ready  (sm_cmd_ready),
      .cmd_addr   (mq_head[`ANM_BEATS_W+:`ANM_ADDR_W]),
      .cmd_beats  (mq_head[`ANM_BEATS_W-1:0]),
      .burst_valid(sm_valid),
      .burst_take (sm_take),
      .burst_addr (sm_addr),
      .burst_beats(sm_beats),
      .burst_last (sm_last)
  );

  anm_axi_split #(
      .SINGLE_MAX(`ANM_BURST_BEATS),
      .MAX_BEATS (`ANM_BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split_gather (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush_req),
      .cmd_valid  (gq_valid),
      .cmd_ready  (sg_cmd_ready),
      .cmd_addr   (gq_head[`ANM_BEATS_W+:`ANM_ADDR_W]),
      .cmd_beats  (gq_head[`ANM_BEATS_W-1:0]),
      .burst_valid(sg_valid),
      .burst_take (sg_take),
      .burst_addr (sg_addr),
      .burst_beats(sg_beats),
      .burst_last (sg_last)
  );

  anm_axi_split #(
      .SINGLE_MAX(`ANM_BURST_BEATS),
      .MAX_BEATS (`ANM_BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split_cmap (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush_req),
      .cmd_valid  (cq_valid),
      .cmd_ready  (sc_cmd_ready),
      .cmd_addr   (cq_head[(`ANM_BEATS_W+WORDS_W)+:`ANM_ADDR_W]),
      .cmd_beats  (cq_head[WORDS_W+:`ANM_BEATS_W]),
      .burst_valid(sc_valid),
      .burst_take (sc_take),
      .burst_addr (sc_addr),
      .burst_beats(sc_beats),
      .burst_last (sc_last)
  );

  anm_axi_split #(
      .SINGLE_MAX(`ANM_BURST_BEATS),
      .MAX_BEATS (`ANM_BURST_BEATS),
      .LEN_W     (LEN_W)
  ) u_split_mask (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (flush_req),
      .cmd_valid  (iq_valid),
      .cmd_ready  (si_cmd_ready),
      .cmd_addr   (iq_head[`ANM_BEATS_W+:`ANM_ADDR_W]),
      .cmd_beats  (iq_head[`ANM_BEATS_W-1:0]),
      .burst_valid(si_valid),
      .burst_take (si_take),
      .burst_addr (si_addr),
      .burst_beats(si_beats),
      .burst_last (si_last)
  );

  // Words in the last beat of the clutter request in the splitter
  reg [WORDS_W-1:0] cmap_words_reg;

  always @(posedge clk) begin
    if (cq_valid && sc_cmd_ready) begin
      cmap_words_reg <= cq_head[WORDS_W-1:0];
    end
  end

  // Beat buffers
  wire mb_out_valid;
  wire mb_pop;
  wire [MAP_W-1:0] mb_head;
  wire gb_in_ready;
  wire gb_out_valid;
  wire gb_pop;
  wire [`ANM_DATA_W-1:0] gb_head;
  wire cb_in_ready;
  wire cb_out_valid;
  wire cb_pop;
  wire [`ANM_DATA_W-1:0] cb_head;
  wire ib_in_ready;
  wire ib_out_valid;
  wire ib_pop;
  wire [`ANM_DATA_W-1:0] ib_head;
  wire [MASK_COUNT_W-1:0] ib_count;
  wire [BUF_COUNT_W-1:0] mb_count;
  wire [BUF_COUNT_W-1:0] gb_count;
  wire [BUF_COUNT_W-1:0] cb_count;

  anm_fifo #(
      .WIDTH  (MAP_W),
      .DEPTH  (BUF_BEATS),
      .COUNT_W(BUF_COUNT_W)
  ) u_map_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_data),
      .in_valid (mp_beat_valid),
      .in_ready (mp_beat_ready),
      .in_data  ({mp_beat_words, mp_beat_data}),
      .out_valid(mb_out_valid),
      .out_ready(mb_pop),
      .out_data (mb_head),
      .count    (mb_count)
  );

  assign gw_data_ready = take_in && (unwind || gb_in_ready);
  assign cw_data_ready = take_in && (unwind || cb_in_ready);
  assign iw_data_ready = take_in && (unwind || ib_in_ready);

  anm_fifo #(
      .WIDTH  (`ANM_DATA_W),
      .DEPTH  (BUF_BEATS),
      .COUNT_W(BUF_COUNT_W)
  ) u_gather_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_data),
      .in_valid (gw_data_valid && take_in && !unwind),
      .in_ready (gb_in_ready),
      .in_data  (gw_data),
      .out_valid(gb_out_valid),
      .out_ready(gb_pop),
      .out_data (gb_head),
      .count    (gb_count)
  );

  anm_fifo #(
      .WIDTH  (`ANM_DATA_W),
      .DEPTH  (BUF_BEATS),
      .COUNT_W(BUF_COUNT_W)
  ) u_cmap_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_data),
      .in_valid (cw_data_valid && take_in && !unwind),
      .in_ready (cb_in_ready),
      .in_data  (cw_data),
      .out_valid(cb_out_valid),
      .out_ready(cb_pop),
      .out_data (cb_head),
      .count    (cb_count)
  );

  anm_fifo #(
      .WIDTH  (`ANM_DATA_W),
      .DEPTH  (MASK_BUF_BEATS),
      .COUNT_W(MASK_COUNT_W)
  ) u_mask_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush_data),
      .in_valid (iw_data_valid && take_in && !unwind),
      .in_ready (ib_in_ready),
      .in_data  (iw_data),
      .out_valid(ib_out_valid),
      .out_ready(ib_pop),
      .out_data (ib_head),
      .count    (ib_count)
  );

  wire mb_push = mp_beat_valid && mp_beat_ready;
  wire gb_push = gw_data_valid && take_in && !unwind && gb_in_ready;
  wire cb_push = cw_data_valid && take_in && !unwind && cb_in_ready;
  wire ib_push = iw_data_valid && take_in && !unwind && ib_in_ready;

  // AW arbitration, beats buffered but not yet granted
  reg [AVAIL_W-1:0] map_avail_reg;
  reg [AVAIL_W-1:0] gather_avail_reg;
  reg [AVAIL_W-1:0] cmap_avail_reg;
  reg [AVAIL_W-1:0] mask_avail_reg;
  reg awvalid_reg;
  reg [`ANM_ADDR_W-1:0] awaddr_reg;
  reg [`ANM_LEN_W-1:0] awlen_reg;
  reg [SRC_W-1:0] last_grant_reg;
  reg [`ANM_OUTS_W-1:0] granted_reg;
  reg [`ANM_OUTS_W-1:0] outstanding_reg;

  wire aw_fire = awvalid_reg && m_axi_awready;
  wire aw_free = !awvalid_reg || m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire can_issue = aw_free && (granted_reg < OUTS_LIMIT) && !unwind;
  wire [AVAIL_W-1:0] sm_need = {{(AVAIL_W - LEN_W) {1'b0}}, sm_beats};
  wire [AVAIL_W-1:0] sg_need = {{(AVAIL_W - LEN_W) {1'b0}}, sg_beats};
  wire [AVAIL_W-1:0] sc_need = {{(AVAIL_W - LEN_W) {1'b0}}, sc_beats};
  wire [AVAIL_W-1:0] si_need = {{(AVAIL_W - LEN_W) {1'b0}}, si_beats};
  wire want_map = sm_valid && (map_avail_reg >= sm_need);
  wire want_gather = sg_valid && (gather_avail_reg >= sg_need);
  wire want_cmap = sc_valid && (cmap_avail_reg >= sc_need);
  wire want_mask = si_valid && (mask_avail_reg >= si_need);

  // Round robin: the source after the last one granted goes first, so a
  // source with a burst ready waits for at most three grants to the others
  reg pick_map;
  reg pick_gather;
  reg pick_cmap;
  reg pick_mask;

  always @(*) begin
    case (last_grant_reg)
      SRC_MAP: begin
        pick_gather = want_gather;
        pick_cmap   = want_cmap && !want_gather;
        pick_mask   = want_mask && !want_gather && !want_cmap;
        pick_map    = want_map && !want_gather && !want_cmap && !want_mask;
      end
      SRC_GATHER: begin
        pick_cmap   = want_cmap;
        pick_mask   = want_mask && !want_cmap;
        pick_map    = want_map && !want_cmap && !want_mask;
        pick_gather = want_gather && !want_cmap && !want_mask && !want_map;
      end
      SRC_CMAP: begin
        pick_mask   = want_mask;
        pick_map    = want_map && !want_mask;
        pick_gather = want_gather && !want_mask && !want_map;
        pick_cmap   = want_cmap && !want_mask && !want_map && !want_gather;
      end
      default: begin
        pick_map    = want_map;
        pick_gather = want_gather && !want_map;
        pick_cmap   = want_cmap && !want_map && !want_gather;
        pick_mask   = want_mask && !want_map && !want_gather && !want_cmap;
      end
    endcase
  end

  wire grant_map = can_issue && pick_map;
  wire grant_gather = can_issue && pick_gather;
  wire grant_cmap = can_issue && pick_cmap;
  wire grant_mask = can_issue && pick_mask;
  wire grant = grant_map || grant_gather || grant_cmap || grant_mask;

  reg [SRC_W-1:0] grant_src;
  reg [`ANM_ADDR_W-1:0] grant_addr;
  reg [LEN_W-1:0] grant_beats;
  reg grant_last;
  reg [WORDS_W-1:0] grant_words;

  always @(*) begin
    grant_words = WORDS_FULL;
    if (pick_cmap) begin
      grant_src   = SRC_CMAP;
      grant_addr  = sc_addr;
      grant_beats = sc_beats;
      grant_last  = sc_last;
      if (sc_last) begin
        grant_words = cmap_words_reg;
      end
    end else if (pick_gather) begin
      grant_src   = SRC_GATHER;
      grant_addr  = sg_addr;
      grant_beats = sg_beats;
      grant_last  = sg_last;
    end else if (pick_mask) begin
      grant_src   = SRC_MASK;
      grant_addr  = si_addr;
      grant_beats = si_beats;
      grant_last  = si_last;
    end else begin
      grant_src   = SRC_MAP;
      grant_addr  = sm_addr;
      grant_beats = sm_beats;
      grant_last  = sm_last;
    end
  end

  assign sm_take = grant_map;
  assign sg_take = grant_gather;
  assign sc_take = grant_cmap;
  assign si_take = grant_mask;

  always @(posedge clk) begin
    if (!rst_n || flush_data) begin
      map_avail_reg    <= {AVAIL_W{1'b0}};
      gather_avail_reg <= {AVAIL_W{1'b0}};
      cmap_avail_reg   <= {AVAIL_W{1'b0}};
      mask_avail_reg   <= {AVAIL_W{1'b0}};
    end else begin
      map_avail_reg <= map_avail_reg + {{(AVAIL_W - 1) {1'b0}}, mb_push} -
                       (grant_map ? sm_need : {AVAIL_W{1'b0}});
      gather_avail_reg <= gather_avail_reg + {{(AVAIL_W - 1) {1'b0}}, gb_push} -
                          (grant_gather ? sg_need : {AVAIL_W{1'b0}});
      cmap_avail_reg <= cmap_avail_reg + {{(AVAIL_W - 1) {1'b0}}, cb_push} -
                        (grant_cmap ? sc_need : {AVAIL_W{1'b0}});
      mask_avail_reg <= mask_avail_reg + {{(AVAIL_W - 1) {1'b0}}, ib_push} -
                        (grant_mask ? si_need : {AVAIL_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      awvalid_reg     <= 1'b0;
      last_grant_reg  <= SRC_MASK;
      granted_reg     <= {`ANM_OUTS_W{1'b0}};
      outstanding_reg <= {`ANM_OUTS_W{1'b0}};
    end else begin
      if (grant) begin
        awvalid_reg    <= 1'b1;
        last_grant_reg <= grant_src;
      end else if (m_axi_awready) begin
        awvalid_reg <= 1'b0;
      end
      granted_reg <= granted_reg + (grant ? OUTS_ONE : {`ANM_OUTS_W{1'b0}}) -
                     (b_fire ? OUTS_ONE : {`ANM_OUTS_W{1'b0}});
      outstanding_reg <= outstanding_reg + (aw_fire ? OUTS_ONE : {`ANM_OUTS_W{1'b0}}) -
                         (b_fire ? OUTS_ONE : {`ANM_OUTS_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (grant) begin
      awaddr_reg <= grant_addr;
      awlen_reg  <= {{(`ANM_LEN_W - LEN_W) {1'b0}}, grant_beats - 1'b1};
    end
  end

  // W order and B order queues, both in grant order
  wire [         WQ_W-1:0] wq_head;
  wire                     wq_pop;
  wire                     bq_valid;
  wire [         BQ_W-1:0] bq_head;
  // Both queues hold every granted burst, so neither ever refuses a push
  /* verilator lint_off UNUSEDSIGNAL */
  wire                     wq_in_ready;
  wire                     bq_in_ready;
  wire [QUEUE_COUNT_W-1:0] wq_count;
  wire [QUEUE_COUNT_W-1:0] bq_count;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (WQ_W),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_w_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (grant),
      .in_ready (wq_in_ready),
      .in_data  ({grant_src, grant_words, grant_beats}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  anm_fifo #(
      .WIDTH  (BQ_W),
      .DEPTH  (MAX_OUTSTANDING),
      .COUNT_W(QUEUE_COUNT_W)
  ) u_b_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (job_clear),
      .in_valid (grant),
      .in_ready (bq_in_ready),
      .in_data  ({grant_src, grant_last, grant_addr}),
      .out_valid(bq_valid),
      .out_ready(b_fire),
      .out_data (bq_head),
      .count    (bq_count)
  );

  // W channel
  reg wvalid_reg;
  reg [`ANM_DATA_W-1:0] wdata_reg;
  reg [`ANM_STRB_W-1:0] wstrb_reg;
  reg wlast_reg;
  reg [LEN_W-1:0] wbeat_reg;

  wire [SRC_W-1:0] w_src = wq_head[(WORDS_W+LEN_W)+:SRC_W];
  wire [WORDS_W-1:0] w_words = wq_head[LEN_W+:WORDS_W];
  wire [LEN_W-1:0] w_len = wq_head[LEN_W-1:0];
  wire w_gather = (w_src == SRC_GATHER);
  wire w_cmap = (w_src == SRC_CMAP);
  wire w_mask = (w_src == SRC_MASK);
  wire w_map = (w_src == SRC_MAP);
  wire w_src_valid = w_cmap ? cb_out_valid : (w_gather ? gb_out_valid :
                                             (w_mask ? ib_out_valid : mb_out_valid));
  // A burst's beats go out from the cycle its AW is presented, without
  // waiting for AWREADY, because a slave may hold AWREADY until it sees W
  wire w_go = wq_valid && w_src_valid && (!wvalid_reg || m_axi_wready);
  wire w_end = (wbeat_reg + 1'b1 == w_len);
  wire [2:0] map_words = mb_head[`ANM_DATA_W+:3];

  // Strobes of a map beat cover the words present, four bytes each
  reg [`ANM_STRB_W-1:0] map_strb;
  integer lane;
  always @(*) begin
    for (lane = 0; lane < `ANM_LANES; lane = lane + 1) begin
      map_strb[4*lane+:4] = ((map_words == 3'd0) || (lane < map_words)) ? 4'hF : 4'h0;
    end
  end

  // Strobes of a clutter beat, eight bytes a word. Only the last beat of a
  // request has fewer than four words, and its burst carries the count.
  reg [`ANM_STRB_W-1:0] cmap_strb;
  integer word;
  always @(*) begin
    for (word = 0; word < 4; word = word + 1) begin
      cmap_strb[8*word+:8] = (!w_end || (word < w_words)) ? 8'hFF : 8'h00;
    end
  end

  assign mb_pop = w_go && w_map;
  assign gb_pop = w_go && w_gather;
  assign cb_pop = w_go && w_cmap;
  assign ib_pop = w_go && w_mask;
  assign wq_pop = w_go && w_end;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      wvalid_reg <= 1'b0;
      wbeat_reg  <= {LEN_W{1'b0}};
    end else begin
      if (w_go) begin
        wvalid_reg <= 1'b1;
        wbeat_reg  <= w_end ? {LEN_W{1'b0}} : wbeat_reg + 1'b1;
      end else if (m_axi_wready) begin
        wvalid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (w_go) begin
      if (w_cmap) begin
        wdata_reg <= cb_head;
        wstrb_reg <= cmap_strb;
      end else if (w_gather) begin
        wdata_reg <= gb_head;
        wstrb_reg <= {`ANM_STRB_W{1'b1}};
      end else if (w_mask) begin
        wdata_reg <= ib_head;
        wstrb_reg <= {`ANM_STRB_W{1'b1}};
      end else begin
        wdata_reg <= mb_head[`ANM_DATA_W-1:0];
        wstrb_reg <= map_strb;
      end
      wlast_reg <= w_end;
    end
  end

  // B responses, acknowledgements and errors
  reg                       map_ack_reg;
  reg                       gather_ack_reg;
  reg                       cmap_ack_reg;
  reg                       mask_ack_reg;
  reg                       err_valid_reg;
  reg  [               1:0] err_resp_reg;
  reg  [   `ANM_ADDR_W-1:0] err_addr_reg;
  reg  [`ANM_ERR_SRC_W-1:0] err_source_reg;

  wire [         SRC_W-1:0] b_src = bq_head[(`ANM_ADDR_W+1)+:SRC_W];
  wire                      b_last = bq_head[`ANM_ADDR_W];
  wire                      b_done = b_fire && bq_valid && b_last;
  // EXOKAY counts as an error because we never ask for exclusive access
  wire                      b_bad = b_fire && bq_valid && (m_axi_bresp != `ANM_RESP_OKAY);

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      map_ack_reg    <= 1'b0;
      gather_ack_reg <= 1'b0;
      cmap_ack_reg   <= 1'b0;
      mask_ack_reg   <= 1'b0;
      err_valid_reg  <= 1'b0;
    end else begin
      map_ack_reg    <= b_done && (b_src == SRC_MAP);
      gather_ack_reg <= b_done && (b_src == SRC_GATHER);
      cmap_ack_reg   <= b_done && (b_src == SRC_CMAP);
      mask_ack_reg   <= b_done && (b_src == SRC_MASK);
      err_valid_reg  <= b_bad;
    end
  end

  always @(posedge clk) begin
    if (b_bad) begin
      err_resp_reg <= m_axi_bresp;
      err_addr_reg <= bq_head[`ANM_ADDR_W-1:0];
      case (b_src)
        SRC_GATHER: err_source_reg <= `ANM_ERR_SRC_GATHER;
        SRC_CMAP: err_source_reg <= `ANM_ERR_SRC_CM_WR;
        SRC_MASK: err_source_reg <= `ANM_ERR_SRC_MASK;
        default: err_source_reg <= `ANM_ERR_SRC_MAP;
      endcase
    end
  end

  // The single AWID makes BID carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`ANM_ID_W-1:0] bid_unused = m_axi_bid;
  /* verilator lint_on UNUSEDSIGNAL */

  // Outputs
  assign map_row_ack = map_ack_reg;
  assign gw_ack = gather_ack_reg;
  assign cw_ack = cmap_ack_reg;
  assign iw_ack = mask_ack_reg;

  // Gated by the reset itself, so nothing is offered in the first reset cycle
  assign m_axi_awvalid = awvalid_reg && rst_n;
  assign m_axi_awid = `ANM_AWID;
  assign m_axi_awaddr = awaddr_reg;
  assign m_axi_awlen = awlen_reg;
  assign m_axi_awsize = `ANM_AXI_SIZE_32B;
  assign m_axi_awburst = `ANM_AXI_BURST_INCR;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = 3'b000;
  assign m_axi_wvalid = wvalid_reg && rst_n;
  assign m_axi_wdata = wdata_reg;
  assign m_axi_wstrb = wstrb_reg;
  assign m_axi_wlast = wlast_reg;
  assign m_axi_bready = live_reg && rst_n;

  assign err_valid = err_valid_reg;
  assign err_resp = err_resp_reg;
  assign err_addr = err_addr_reg;
  assign err_source = err_source_reg;
  assign outstanding = outstanding_reg;
  assign idle = !awvalid_reg && (granted_reg == {`ANM_OUTS_W{1'b0}}) && !wq_valid &&
                !wvalid_reg && !mq_valid && !gq_valid && !cq_valid && !iq_valid && !sm_valid &&
                !sg_valid && !sc_valid && !si_valid && (mb_count == {BUF_COUNT_W{1'b0}}) &&
                (gb_count == {BUF_COUNT_W{1'b0}}) && (cb_count == {BUF_COUNT_W{1'b0}}) &&
                (ib_count == {MASK_COUNT_W{1'b0}}) && (map_avail_reg == {AVAIL_W{1'b0}}) &&
                (gather_avail_reg == {AVAIL_W{1'b0}}) && (cmap_avail_reg == {AVAIL_W{1'b0}}) &&
                (mask_avail_reg == {AVAIL_W{1'b0}}) && !mp_busy;

endmodule
