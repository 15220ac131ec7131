// AXI write master checks

`include "anm_defs.vh"

module anm_axi_wr_chk #(
    parameter int MAX_OUTSTANDING = `ANM_MAX_OUTSTANDING,
    parameter int MASK_BUF_BEATS  = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       job_clear,
    input logic                       unwind,
    input logic                       map_valid,
    input logic                       map_ready,
    input logic [    `ANM_WORD_W-1:0] map_word,
    input logic [    `ANM_LOOK_W-1:0] map_look,
    input logic                       map_row_end,
    input logic                       gw_req_valid,
    input logic                       gw_req_ready,
    input logic [    `ANM_ADDR_W-1:0] gw_req_addr,
    input logic [   `ANM_BEATS_W-1:0] gw_req_beats,
    input logic                       gw_data_valid,
    input logic                       gw_data_ready,
    input logic [    `ANM_DATA_W-1:0] gw_data,
    input logic                       gw_ack,
    input logic                       cw_req_valid,
    input logic                       cw_req_ready,
    input logic [    `ANM_ADDR_W-1:0] cw_req_addr,
    input logic [   `ANM_BEATS_W-1:0] cw_req_beats,
    input logic [`ANM_CM_WORDS_W-1:0] cw_req_last_words,
    input logic                       cw_data_valid,
    input logic                       cw_data_ready,
    input logic [    `ANM_DATA_W-1:0] cw_data,
    input logic                       cw_ack,
    input logic                       iw_req_valid,
    input logic                       iw_req_ready,
    input logic [    `ANM_ADDR_W-1:0] iw_req_addr,
    input logic [   `ANM_BEATS_W-1:0] iw_req_beats,
    input logic                       iw_data_valid,
    input logic                       iw_data_ready,
    input logic [    `ANM_DATA_W-1:0] iw_data,
    input logic                       iw_ack,
    input logic                       map_row_ack,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic [    `ANM_ADDR_W-1:0] m_axi_awaddr,
    input logic [     `ANM_LEN_W-1:0] m_axi_awlen,
    input logic [                2:0] m_axi_awsize,
    input logic [                1:0] m_axi_awburst,
    input logic [                3:0] m_axi_awcache,
    input logic [                2:0] m_axi_awprot,
    input logic [      `ANM_ID_W-1:0] m_axi_awid,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic [    `ANM_DATA_W-1:0] m_axi_wdata,
    input logic [    `ANM_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic [                1:0] m_axi_bresp,
    input logic [    `ANM_OUTS_W-1:0] outstanding,
    input logic                       err_valid,
    input logic [                1:0] err_resp,
    input logic [    `ANM_ADDR_W-1:0] err_addr,
    input logic [ `ANM_ERR_SRC_W-1:0] err_source,
    input logic                       idle,
    // Internal state
    input logic [    `ANM_LOOK_W-1:0] pack_look,
    input logic                       grant_map,
    input logic                       grant_gather,
    input logic                       grant_cmap,
    input logic                       grant_mask,
    input logic [                4:0] grant_beats,
    input logic [    `ANM_ADDR_W-1:0] grant_addr,
    input logic                       map_last,
    input logic [                3:0] want,
    input logic                       map_pop,
    input logic                       gather_pop,
    input logic                       cmap_pop,
    input logic                       mask_pop,
    input logic [                5:0] map_count,
    input logic [                5:0] gather_count,
    input logic [                5:0] cmap_count,
    input logic [                5:0] mask_count
);

  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;

  // Handshakes. Producers may withdraw words and requests on unwind.
  anm_handshake_chk #(
      .WIDTH(`ANM_WORD_W + `ANM_LOOK_W + 1)
  ) u_map (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (map_valid),
      .ready  (map_ready),
      .payload({map_word, map_look, map_row_end})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_gw_req (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (gw_req_valid),
      .ready  (gw_req_ready),
      .payload({gw_req_addr, gw_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_gw_data (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (gw_data_valid),
      .ready  (gw_data_ready),
      .payload(gw_data)
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W + `ANM_CM_WORDS_W)
  ) u_cw_req (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (cw_req_valid),
      .ready  (cw_req_ready),
      .payload({cw_req_addr, cw_req_beats, cw_req_last_words})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_cw_data (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (cw_data_valid),
      .ready  (cw_data_ready),
      .payload(cw_data)
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_BEATS_W)
  ) u_iw_req (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (iw_req_valid),
      .ready  (iw_req_ready),
      .payload({iw_req_addr, iw_req_beats})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W)
  ) u_iw_data (
      .clk    (clk),
      .rst_n  (rst_n && !unwind && !job_clear),
      .valid  (iw_data_valid),
      .ready  (iw_data_ready),
      .payload(iw_data)
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_ADDR_W + `ANM_LEN_W)
  ) u_aw (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_awvalid),
      .ready  (m_axi_awready),
      .payload({m_axi_awaddr, m_axi_awlen})
  );

  anm_handshake_chk #(
      .WIDTH(`ANM_DATA_W + `ANM_STRB_W + 1)
  ) u_w (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (m_axi_wvalid),
      .ready  (m_axi_wready),
      .payload({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  a_gw_req_beats :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) gw_req_valid |->
      gw_req_beats != '0 && gw_req_beats <= `ANM_BEATS_W'(`ANM_CELL_BEATS))
  else $error("gather write request outside 1 to 24 beats");

  a_cw_req_shape :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) cw_req_valid |->
      cw_req_beats != '0 && cw_req_beats <= `ANM_BEATS_W'(`ANM_BURST_BEATS) &&
      cw_req_last_words != '0 && cw_req_last_words <= `ANM_CM_WORDS_W'(4))
  else $error("clutter write request outside 1 to 16 beats or 1 to 4 words");

  // Store and forward needs a whole mask burst in the mask buffer
  a_iw_req_beats :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) iw_req_valid |->
      iw_req_beats != '0 && int'(iw_req_beats) <= MASK_BUF_BEATS)
  else $error("mask write request outside 1 to %0d beats", MASK_BUF_BEATS);

  // Burst shape
  wire [12:0] aw_end = {1'b0, m_axi_awaddr[11:0]} + 13'((int'(m_axi_awlen) + 1) * BeatBytes);

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_awvalid |->
      m_axi_awsize == `ANM_AXI_SIZE_32B && m_axi_awburst == `ANM_AXI_BURST_INCR &&
      m_axi_awcache == 4'b0011 && m_axi_awprot == 3'b000 && m_axi_awid == `ANM_AWID &&
      m_axi_awaddr[4:0] == 5'd0)
  else $error("AW attributes");

  a_aw_page :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_awvalid |->
      aw_end <= 13'(PageBytes) && m_axi_awlen < `ANM_LEN_W'(`ANM_BURST_BEATS))
  else $error("AW crosses 4 KB or is longer than 16 beats");

  a_outstanding_limit :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(outstanding) <= MAX_OUTSTANDING)
  else $error("more than %0d bursts outstanding", MAX_OUTSTANDING);

  a_err_resp :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      err_valid |-> err_resp != `ANM_RESP_OKAY)
  else $error("error report with an OKAY response");

  a_map_look :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      map_valid && map_ready |->
      map_look == pack_look)
  else $error("map word of another look than the packer counts");

  // Store and forward: beats granted to AW but not yet sent on W must all
  // be in their source buffer, so W never waits for data
  int owed_map;
  int owed_gather;
  int owed_cmap;
  int owed_mask;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      owed_map    <= 0;
      owed_gather <= 0;
      owed_cmap   <= 0;
      owed_mask   <= 0;
    end else begin
      owed_map <= owed_map + (grant_map ? int'(grant_beats) : 0) - (map_pop ? 1 : 0);
      owed_gather <= owed_gather + (grant_gather ? int'(grant_beats) : 0) - (gather_pop ? 1 : 0);
      owed_cmap <= owed_cmap + (grant_cmap ? int'(grant_beats) : 0) - (cmap_pop ? 1 : 0);
      owed_mask <= owed_mask + (grant_mask ? int'(grant_beats) : 0) - (mask_pop ? 1 : 0);
    end
  end

  a_store_forward :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      int'(map_count) >= owed_map && int'(gather_count) >= owed_gather &&
      int'(cmap_count) >= owed_cmap && int'(mask_count) >= owed_mask)
  else $error("burst granted before all its beats were buffered");

  // Round robin over map, gather, clutter and mask. A source whose burst is
  // ready keeps it ready until it is granted, and meanwhile sees at most one
  // grant to each other source.
  localparam int Sources = 4;
  localparam int FairGrants = Sources - 1;
  wire [3:0] grant = {grant_mask, grant_cmap, grant_gather, grant_map};
  wire flush = unwind || job_clear;
  int passed_over[Sources];

  always_ff @(posedge clk) begin
    for (int k = 0; k < Sources; k++) begin
      if (!rst_n || flush || !want[k] || grant[k]) passed_over[k] <= 0;
      else if (grant != '0) passed_over[k] <= passed_over[k] + 1;
    end
  end

  a_grant_one :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $onehot0(grant) && ((grant & ~want) == '0))
  else $error("AW grant to several sources or to one without a burst");

  a_want_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      (want & ~grant) != '0 && !flush |=> (($past(
      want & ~grant
  ) & ~want) == '0))
  else $error("ready write burst withdrawn before its grant");

  a_fair :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      passed_over[0] <= FairGrants && passed_over[1] <= FairGrants &&
      passed_over[2] <= FairGrants && passed_over[3] <= FairGrants)
  else $error("AW round robin passed a waiting source over more than %0d times", FairGrants);

  // Reference of the gather, clutter and mask requests: bursts cut each
  // request in order, the last beat of a clutter request has strobes for its
  // words only, and each request is acknowledged once, after the B of its
  // last burst. Requests taken while unwinding are dropped.
  typedef struct packed {
    logic [`ANM_ADDR_W-1:0] addr;
    int                     beats;
    int                     words;
  } req_t;

  typedef struct packed {
    int                     source;
    int                     beats;
    logic [`ANM_ADDR_W-1:0] addr;
    logic                   req_last;
    int                     words;
  } burst_t;

  localparam int SrcMap = 0;
  localparam int SrcGather = 1;
  localparam int SrcCmap = 2;
  localparam int SrcMask = 3;

  req_t requests[3][$];
  int req_issued[3];
  burst_t aw_q[$];
  burst_t w_q[$];
  burst_t b_q[$];
  logic [`ANM_DATA_W-1:0] cw_stream[$];
  logic [`ANM_DATA_W-1:0] iw_stream[$];
  int w_beat;
  int grant_source;
  int grant_queue;
  burst_t grant_expect;
  logic grant_ok;
  logic exp_cw_ack;
  logic exp_gw_ack;
  logic exp_map_ack;
  logic exp_iw_ack;
  logic exp_err;
  logic [1:0] exp_resp;
  logic [`ANM_ADDR_W-1:0] exp_addr;
  logic [`ANM_ERR_SRC_W-1:0] exp_source;
  int cw_taken;
  int cw_acked;
  int gw_taken;
  int gw_acked;
  int iw_taken;
  int iw_acked;
  logic unwound;

  wire gw_req_fire = gw_req_valid && gw_req_ready && !unwind && !job_clear;
  wire cw_req_fire = cw_req_valid && cw_req_ready && !unwind && !job_clear;
  wire cw_data_fire = cw_data_valid && cw_data_ready && !unwind && !job_clear;
  wire iw_req_fire = iw_req_valid && iw_req_ready && !unwind && !job_clear;
  wire iw_data_fire = iw_data_valid && iw_data_ready && !unwind && !job_clear;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire w_fire = m_axi_wvalid && m_axi_wready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire grant_any = grant_map || grant_gather || grant_cmap || grant_mask;

  function automatic logic [`ANM_STRB_W-1:0] cmap_strobe(int words);
    logic [`ANM_STRB_W-1:0] strobe = '0;
    for (int byte_index = 0; byte_index < `ANM_STRB_W; byte_index++) begin
      strobe[byte_index] = (byte_index < 8 * words);
    end
    return strobe;
  endfunction

  always_comb begin
    grant_source = grant_mask ? SrcMask :
        (grant_cmap ? SrcCmap : (grant_gather ? SrcGather : SrcMap));
    grant_queue = (grant_source == SrcMask) ? 2 : ((grant_source == SrcCmap) ? 1 : 0);
    grant_expect = '{
        source: grant_source,
        beats: int'(grant_beats),
        addr: grant_addr,
        req_last: map_last,
        words: 4
    };
    grant_ok = 1'b1;
    if (grant_source != SrcMap) begin
      if (requests[grant_queue].size() == 0) begin
        grant_ok = 1'b0;
      end else begin
        grant_ok = (grant_addr == requests[grant_queue][0].addr +
                    `ANM_ADDR_W'(req_issued[grant_queue] * BeatBytes)) &&
            (req_issued[grant_queue] + int'(grant_beats) <= requests[grant_queue][0].beats);
        grant_expect.req_last = (req_issued[grant_queue] + int'(grant_beats) ==
                                 requests[grant_queue][0].beats);
        if (grant_expect.req_last && grant_source == SrcCmap) begin
          grant_expect.words = requests[grant_queue][0].words;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      unwound <= 1'b0;
    end else if (unwind) begin
      unwound <= 1'b1;
    end
  end

  // Requests and clutter beats, dropped at once on unwind except for the
  // beats of bursts already granted
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear || unwind) begin
      requests[0].delete();
      requests[1].delete();
      requests[2].delete();
      req_issued[0] <= 0;
      req_issued[1] <= 0;
      req_issued[2] <= 0;
    end else begin
      if (gw_req_fire) begin
        requests[0].push_back('{addr: gw_req_addr, beats: int'(gw_req_beats), words: 4});
      end
      if (cw_req_fire) begin
        requests[1].push_back('{addr: cw_req_addr, beats: int'(cw_req_beats),
                              words: int'(cw_req_last_words)});
      end
      if (iw_req_fire) begin
        requests[2].push_back('{addr: iw_req_addr, beats: int'(iw_req_beats), words: 4});
      end
      if (grant_any && grant_source != SrcMap && requests[grant_queue].size() > 0) begin
        if (grant_expect.req_last) begin
          void'(requests[grant_queue].pop_front());
          req_issued[grant_queue] <= 0;
        end else begin
          req_issued[grant_queue] <= req_issued[grant_queue] + int'(grant_beats);
        end
      end
    end
  end

  // Clutter and mask beats out of the buffer and not yet taken on W, at most
  // one
  int   cw_on_w;
  int   iw_on_w;
  logic unwind_prev;
  logic cw_w_fire;
  logic iw_w_fire;

  always_comb cw_w_fire = w_fire && w_q.size() > 0 && w_q[0].source == SrcCmap;
  always_comb iw_w_fire = w_fire && w_q.size() > 0 && w_q[0].source == SrcMask;

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cw_on_w <= 0;
      iw_on_w <= 0;
      unwind_prev <= 1'b0;
    end else begin
      cw_on_w <= cw_on_w + (cmap_pop ? 1 : 0) - (cw_w_fire ? 1 : 0);
      iw_on_w <= iw_on_w + (mask_pop ? 1 : 0) - (iw_w_fire ? 1 : 0);
      unwind_prev <= unwind;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cw_stream.delete();
      iw_stream.delete();
    end else begin
      if (cw_data_fire) cw_stream.push_back(cw_data);
      if (iw_data_fire) iw_stream.push_back(iw_data);
      if (unwind && !unwind_prev) begin
        while (cw_stream.size() > owed_cmap + cw_on_w) void'(cw_stream.pop_back());
        while (iw_stream.size() > owed_mask + iw_on_w) void'(iw_stream.pop_back());
      end
      if (cw_w_fire && cw_stream.size() > 0) void'(cw_stream.pop_front());
      if (iw_w_fire && iw_stream.size() > 0) void'(iw_stream.pop_front());
    end
  end

  a_grant_request :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) grant_any |-> grant_ok)
  else $error("write burst does not continue its source's oldest request");

  // Bursts in grant order, followed through AW, W and B
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      w_beat <= 0;
      exp_cw_ack <= 1'b0;
      exp_gw_ack <= 1'b0;
      exp_map_ack <= 1'b0;
      exp_iw_ack <= 1'b0;
      exp_err <= 1'b0;
    end else begin
      if (grant_any) begin
        aw_q.push_back(grant_expect);
        w_q.push_back(grant_expect);
        b_q.push_back(grant_expect);
      end
      if (aw_fire && aw_q.size() > 0) void'(aw_q.pop_front());
      if (w_fire && w_q.size() > 0) begin
        if (w_beat + 1 == w_q[0].beats) begin
          void'(w_q.pop_front());
          w_beat <= 0;
        end else begin
          w_beat <= w_beat + 1;
        end
      end
      exp_cw_ack <= b_fire && b_q.size() > 0 && b_q[0].source == SrcCmap && b_q[0].req_last;
      exp_gw_ack <= b_fire && b_q.size() > 0 && b_q[0].source == SrcGather && b_q[0].req_last;
      exp_map_ack <= b_fire && b_q.size() > 0 && b_q[0].source == SrcMap && b_q[0].req_last;
      exp_iw_ack <= b_fire && b_q.size() > 0 && b_q[0].source == SrcMask && b_q[0].req_last;
      exp_err <= b_fire && b_q.size() > 0 && m_axi_bresp != `ANM_RESP_OKAY;
      if (b_fire && b_q.size() > 0) begin
        exp_resp <= m_axi_bresp;
        exp_addr <= b_q[0].addr;
        exp_source <= (b_q[0].source == SrcMask) ? `ANM_ERR_SRC_MASK :
            ((b_q[0].source == SrcCmap) ? `ANM_ERR_SRC_CM_WR :
            ((b_q[0].source == SrcGather) ? `ANM_ERR_SRC_GATHER : `ANM_ERR_SRC_MAP));
        void'(b_q.pop_front());
      end
    end
  end

  // Requests taken and acknowledged since the job began
  always_ff @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cw_taken <= 0;
      cw_acked <= 0;
      gw_taken <= 0;
      gw_acked <= 0;
      iw_taken <= 0;
      iw_acked <= 0;
    end else begin
      cw_taken <= cw_taken + (cw_req_fire ? 1 : 0);
      cw_acked <= cw_acked + (cw_ack ? 1 : 0);
      gw_taken <= gw_taken + (gw_req_fire ? 1 : 0);
      gw_acked <= gw_acked + (gw_ack ? 1 : 0);
      iw_taken <= iw_taken + (iw_req_fire ? 1 : 0);
      iw_acked <= iw_acked + (iw_ack ? 1 : 0);
    end
  end

  a_aw_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) aw_fire |->
      aw_q.size() > 0 && m_axi_awaddr == aw_q[0].addr &&
      int'(m_axi_awlen) + 1 == aw_q[0].beats)
  else $error("AW out of grant order");

  a_w_strobe :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid && w_q.size() > 0 &&
      w_q[0].source != SrcMap |->
      m_axi_wstrb == ((w_q[0].req_last && w_beat + 1 == w_q[0].beats) ?
                      cmap_strobe(
      w_q[0].words
  ) : {`ANM_STRB_W{1'b1}}))
  else $error("gather, clutter or mask strobes wrong");

  a_cw_data :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) w_fire && w_q.size() > 0 &&
      w_q[0].source == SrcCmap |-> cw_stream.size() > 0 && m_axi_wdata == cw_stream[0])
  else $error("clutter beat lost, duplicated or reordered on W");

  a_iw_data :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) w_fire && w_q.size() > 0 &&
      w_q[0].source == SrcMask |-> iw_stream.size() > 0 && m_axi_wdata == iw_stream[0])
  else $error("mask beat lost, duplicated or reordered on W");

  a_acks :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      cw_ack == exp_cw_ack && gw_ack == exp_gw_ack && map_row_ack == exp_map_ack &&
      iw_ack == exp_iw_ack)
  else $error("request acknowledged out of step with the B of its last burst");

  // An acknowledgement leaves the cycle after the last response, when the
  // master may already be idle
  a_requests_acked :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwound)
      idle && !unwind && !job_clear |->
      cw_acked + int'(cw_ack) == cw_taken && gw_acked + int'(gw_ack) == gw_taken &&
      iw_acked + int'(iw_ack) == iw_taken)
  else $error("idle with clutter, gather or mask requests not acknowledged");

  a_err_report :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) err_valid == exp_err &&
      (!err_valid || (err_resp == exp_resp && err_addr == exp_addr && err_source == exp_source)))
  else $error("write error report differs from the B response of its burst");

  // WLAST on the last beat of each burst. W follows grant order, which
  // a_aw_order ties to AW order, and may run ahead of its AW.
  a_wlast :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) w_fire |->
      w_q.size() > 0 && m_axi_wlast == (w_beat + 1 == w_q[0].beats))
  else $error("W beat outside a granted burst, or WLAST not on its last beat");

  // A burst's first W beat comes no earlier than its AW is presented
  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) m_axi_wvalid |->
      w_q.size() > aw_q.size() || (w_q.size() == aw_q.size() && m_axi_awvalid))
  else $error("W beat ahead of the AW of its burst");

  a_bready :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) $past(rst_n) |-> m_axi_bready)
  else $error("B stalled");

  a_clear_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear |->
      outstanding == '0 && !m_axi_awvalid && !m_axi_wvalid)
  else $error("job_clear with bursts outstanding");

endmodule

bind anm_axi_wr anm_axi_wr_chk #(
    .MAX_OUTSTANDING(MAX_OUTSTANDING),
    .MASK_BUF_BEATS (MASK_BUF_BEATS)
) u_anm_axi_wr_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .job_clear        (job_clear),
    .unwind           (unwind),
    .map_valid        (map_valid),
    .map_ready        (map_ready),
    .map_word         (map_word),
    .map_look         (map_look),
    .map_row_end      (map_row_end),
    .gw_req_valid     (gw_req_valid),
    .gw_req_ready     (gw_req_ready),
    .gw_req_addr      (gw_req_addr),
    .gw_req_beats     (gw_req_beats),
    .gw_data_valid    (gw_data_valid),
    .gw_data_ready    (gw_data_ready),
    .gw_data          (gw_data),
    .gw_ack           (gw_ack),
    .cw_req_valid     (cw_req_valid),
    .cw_req_ready     (cw_req_ready),
    .cw_req_addr      (cw_req_addr),
    .cw_req_beats     (cw_req_beats),
    .cw_req_last_words(cw_req_last_words),
    .cw_data_valid    (cw_data_valid),
    .cw_data_ready    (cw_data_ready),
    .cw_data          (cw_data),
    .cw_ack           (cw_ack),
    .iw_req_valid     (iw_req_valid),
    .iw_req_ready     (iw_req_ready),
    .iw_req_addr      (iw_req_addr),
    .iw_req_beats     (iw_req_beats),
    .iw_data_valid    (iw_data_valid),
    .iw_data_ready    (iw_data_ready),
    .iw_data          (iw_data),
    .iw_ack           (iw_ack),
    .map_row_ack      (map_row_ack),
    .m_axi_awvalid    (m_axi_awvalid),
    .m_axi_awready    (m_axi_awready),
    .m_axi_awaddr     (m_axi_awaddr),
    .m_axi_awlen      (m_axi_awlen),
    .m_axi_awsize     (m_axi_awsize),
    .m_axi_awburst    (m_axi_awburst),
    .m_axi_awcache    (m_axi_awcache),
    .m_axi_awprot     (m_axi_awprot),
    .m_axi_awid       (m_axi_awid),
    .m_axi_wvalid     (m_axi_wvalid),
    .m_axi_wready     (m_axi_wready),
    .m_axi_wdata      (m_axi_wdata),
    .m_axi_wstrb      (m_axi_wstrb),
    .m_axi_wlast      (m_axi_wlast),
    .m_axi_bvalid     (m_axi_bvalid),
    .m_axi_bready     (m_axi_bready),
    .m_axi_bresp      (m_axi_bresp),
    .outstanding      (outstanding),
    .err_valid        (err_valid),
    .err_resp         (err_resp),
    .err_addr         (err_addr),
    .err_source       (err_source),
    .idle             (idle),
    .pack_look        (u_pack.look_reg),
    .grant_map        (grant_map),
    .grant_gather     (grant_gather),
    .grant_cmap       (grant_cmap),
    .grant_mask       (grant_mask),
    .grant_beats      (grant_beats),
    .grant_addr       (grant_addr),
    .map_last         (sm_last),
    .want             ({want_mask, want_cmap, want_gather, want_map}),
    .map_pop          (mb_pop),
    .gather_pop       (gb_pop),
    .cmap_pop         (cb_pop),
    .mask_pop         (ib_pop),
    .map_count        (6'(mb_count)),
    .gather_count     (6'(gb_count)),
    .cmap_count       (6'(cb_count)),
    .mask_count       (6'(ib_count))
);
