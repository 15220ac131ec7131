// Unit testbench for the AXI write master

`timescale 1ns / 1ps
`include "anm_defs.vh"

module tb_anm_axi_wr;

  localparam int PageBytes = `ANM_PAGE_BYTES;
  localparam int BeatBytes = `ANM_DATA_W / 8;
  localparam int BurstBeats = `ANM_BURST_BEATS;
  localparam int MapPitch = `ANM_MAP_PITCH;
  localparam int MapWordsPerBeat = `ANM_DATA_W / `ANM_WORD_W;
  localparam int ClutterPitch = `ANM_CM_PITCH;
  localparam int ClutterWordsPerBeat = `ANM_DATA_W / `ANM_CM_WORD_W;
  localparam int ChunkWords = `ANM_CM_CHUNK_CELLS;
  localparam int ChunkBytes = ChunkWords * `ANM_CM_WORD_W / 8;
  localparam int CellBeats = `ANM_CELL_BEATS;
  localparam int CellBytes = `ANM_CELL_BYTES;
  localparam int RecordBytes = `ANM_RECORD_BYTES;
  localparam int OutstandingFieldMax = 31;
  localparam longint CycleLimit = 2_000_000;

  localparam logic [1:0] RespOkay = `ANM_RESP_OKAY;

  localparam int SrcMap = 0;
  localparam int SrcGather = 1;
  localparam int SrcClutter = 2;
  localparam int SrcMask = 3;
  localparam int Sources = 4;
  localparam int MaskBeats = `ANM_IF_MASK_BEATS;
  localparam int MaskBytes = `ANM_IF_MASK_BYTES;

  localparam int ModeNormal = 0;
  localparam int ModeError = 1;
  localparam int ModeAbort = 2;
  localparam int ModeAbortError = 3;

  // Each source writes its own region, so an AW names its source
  localparam logic [39:0] MapRegion = 40'h01_0000_0000;
  localparam logic [39:0] GatherRegion = 40'h20_0000_0000;
  localparam logic [39:0] ClutterRegion = 40'h30_0000_0000;
  localparam logic [39:0] MaskRegion = 40'h40_0000_0000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.5625 clk = !clk;

  // DUT signals
  logic [     `ANM_JOB_W-1:0] job_cfg = '0;
  logic                       job_clear = 1'b0;
  logic                       unwind = 1'b0;
  logic                       map_offer = 1'b0;
  wire                        map_valid = map_offer && !unwind;
  wire                        map_ready;
  logic [    `ANM_WORD_W-1:0] map_word = '0;
  logic [    `ANM_LOOK_W-1:0] map_look = '0;
  logic                       map_row_end = 1'b0;
  wire                        map_row_ack;
  logic                       gw_req_offer = 1'b0;
  wire                        gw_req_valid = gw_req_offer && !unwind;
  wire                        gw_req_ready;
  logic [    `ANM_ADDR_W-1:0] gw_req_addr = '0;
  logic [   `ANM_BEATS_W-1:0] gw_req_beats = '0;
  logic                       gw_data_offer = 1'b0;
  wire                        gw_data_valid = gw_data_offer && !unwind;
  wire                        gw_data_ready;
  logic [    `ANM_DATA_W-1:0] gw_data = '0;
  wire                        gw_ack;
  logic                       cw_req_offer = 1'b0;
  wire                        cw_req_valid = cw_req_offer && !unwind;
  wire                        cw_req_ready;
  logic [    `ANM_ADDR_W-1:0] cw_req_addr = '0;
  logic [   `ANM_BEATS_W-1:0] cw_req_beats = '0;
  logic [`ANM_CM_WORDS_W-1:0] cw_req_last_words = '0;
  logic                       cw_data_offer = 1'b0;
  wire                        cw_data_valid = cw_data_offer && !unwind;
  wire                        cw_data_ready;
  logic [    `ANM_DATA_W-1:0] cw_data = '0;
  wire                        cw_ack;
  logic                       iw_req_offer = 1'b0;
  wire                        iw_req_valid = iw_req_offer && !unwind;
  wire                        iw_req_ready;
  logic [    `ANM_ADDR_W-1:0] iw_req_addr = '0;
  logic [   `ANM_BEATS_W-1:0] iw_req_beats = '0;
  logic                       iw_data_offer = 1'b0;
  wire                        iw_data_valid = iw_data_offer && !unwind;
  wire                        iw_data_ready;
  logic [    `ANM_DATA_W-1:0] iw_data = '0;
  wire                        iw_ack;
  wire                        awvalid;
  logic                       awready = 1'b0;
  wire  [      `ANM_ID_W-1:0] awid;
  wire  [    `ANM_ADDR_W-1:0] awaddr;
  wire  [     `ANM_LEN_W-1:0] awlen;
  wire  [                2:0] awsize;
  wire  [                1:0] awburst;
  wire  [                3:0] awcache;
  wire  [                2:0] awprot;
  wire                        wvalid;
  logic                       wready = 1'b0;
  wire  [    `ANM_DATA_W-1:0] wdata;
  wire  [    `ANM_STRB_W-1:0] wstrb;
  wire                        wlast;
  logic                       bvalid = 1'b0;
  wire                        bready;
  logic [      `ANM_ID_W-1:0] bid = '0;
  logic [                1:0] bresp = '0;
  wire                        err_valid;
  wire  [                1:0] err_resp;
  wire  [    `ANM_ADDR_W-1:0] err_addr;
  wire  [ `ANM_ERR_SRC_W-1:0] err_source;
  wire  [    `ANM_OUTS_W-1:0] outstanding;
  wire                        idle;

  anm_axi_wr u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_cfg          (job_cfg),
      .job_clear        (job_clear),
      .unwind           (unwind),
      .map_valid        (map_valid),
      .map_ready        (map_ready),
      .map_word         (map_word),
      .map_look         (map_look),
      .map_row_end      (map_row_end),
      .map_row_ack      (map_row_ack),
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
      .m_axi_awvalid    (awvalid),
      .m_axi_awready    (awready),
      .m_axi_awid       (awid),
      .m_axi_awaddr     (awaddr),
      .m_axi_awlen      (awlen),
      .m_axi_awsize     (awsize),
      .m_axi_awburst    (awburst),
      .m_axi_awcache    (awcache),
      .m_axi_awprot     (awprot),
      .m_axi_wvalid     (wvalid),
      .m_axi_wready     (wready),
      .m_axi_wdata      (wdata),
      .m_axi_wstrb      (wstrb),
      .m_axi_wlast      (wlast),
      .m_axi_bvalid     (bvalid),
      .m_axi_bready     (bready),
      .m_axi_bid        (bid),
      .m_axi_bresp      (bresp),
      .err_valid        (err_valid),
      .err_resp         (err_resp),
      .err_addr         (err_addr),
      .err_source       (err_source),
      .outstanding      (outstanding),
      .idle             (idle)
  );

  // Results
  int passed = 0;
  int failed = 0;
  longint cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      // Only the first failures are printed, the count stays exact
      failed++;
      if (failed <= 50) $display("FAIL %s (cycle %0d)", what, cycle);
    end
  endfunction

  function automatic bit chance(int percent);
    return ($urandom_range(0, 99) < percent);
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] data;
    for (int k = 0; k < 8; k++) data[32*k+:32] = $urandom;
    return data;
  endfunction

  function automatic logic [255:0] strobe_mask(logic [31:0] strb);
    logic [255:0] mask;
    for (int k = 0; k < 32; k++) mask[8*k+:8] = {8{strb[k]}};
    return mask;
  endfunction

  function automatic logic [`ANM_ERR_SRC_W-1:0] source_code(int source);
    if (source == SrcMap) return `ANM_ERR_SRC_MAP;
    if (source == SrcGather) return `ANM_ERR_SRC_GATHER;
    if (source == SrcMask) return `ANM_ERR_SRC_MASK;
    return `ANM_ERR_SRC_CM_WR;
  endfunction

  // Expected beats and bursts of each source, in the order the source
  // issues them
  typedef struct packed {
    logic [39:0]  addr;
    logic [255:0] data;
    logic [31:0]  strb;
    int           need;
  } beat_t;

  typedef struct packed {
    logic [39:0] addr;
    int          beats;
    int          first;
    int          request;
    bit          crosses;
  } burst_t;

  typedef struct packed {
    logic [39:0] addr;
    logic [31:0] word;
  } map_word_t;

  beat_t src_beats[Sources][$];
  burst_t src_bursts[Sources][$];
  int req_bursts[Sources][$];
  map_word_t map_expect[$];
  logic [255:0] exp_data[logic [39:0]];
  logic [31:0] exp_strb[logic [39:0]];

  // Source stimulus
  typedef struct packed {
    logic [31:0] word;
    logic [1:0]  look;
    logic        row_end;
  } map_in_t;

  typedef struct packed {
    logic [39:0] addr;
    int          beats;
    logic [2:0]  last_words;
  } req_in_t;

  map_in_t map_in[$];
  req_in_t gw_in[$];
  req_in_t cw_in[$];
  logic [255:0] gw_beats_in[$];
  logic [255:0] cw_beats_in[$];
  req_in_t iw_in[$];
  logic [255:0] iw_beats_in[$];

  // Reference split of a write run: cut at every page boundary, then into
  // bursts of 16 beats from the start of each piece
  function automatic void add_run(int source, logic [39:0] addr, ref logic [255:0] data[$],
                                  ref logic [31:0] strb[$], ref int need[$]);
    int first = src_beats[source].size();
    int request = req_bursts[source].size();
    int bursts = 0;
    int index = 0;
    int left = data.size();
    logic [39:0] at = addr;
    foreach (data[i]) begin
      logic [39:0] beat_addr;
      beat_addr = addr + 40'(i * BeatBytes);
      src_beats[source].push_back('{addr: beat_addr, data: data[i], strb: strb[i], need: need[i]
                                  });
      if (exp_strb.exists(beat_addr)) $fatal(1, "stimulus writes %h twice", beat_addr);
      exp_data[beat_addr] = data[i];
      exp_strb[beat_addr] = strb[i];
    end
    while (left > 0) begin
      int to_page = (PageBytes - int'(at % 40'(PageBytes))) / BeatBytes;
      int piece = (left < to_page) ? left : to_page;
      bit crosses = (left > to_page);
      while (piece > 0) begin
        int len = (piece < BurstBeats) ? piece : BurstBeats;
        src_bursts[source].push_back('{addr: at, beats: len, first: first + index,
                                     request: request, crosses: crosses});
        at += 40'(len * BeatBytes);
        index += len;
        piece -= len;
        left -= len;
        bursts++;
      end
    end
    req_bursts[source].push_back(bursts);
  endfunction

  // Map rows in fill order: fill index i is Doppler row (D-W+i) mod D, looks
  // in turn, word r of row d of look l at map_base[l] + 2048*d + 4*r
  function automatic void build_map(int looks, int range, int doppler, int td, int gd,
                                    logic [39:0] map_base[4]);
    int w = (td + gd > 1) ? td + gd : 1;
    int words_taken = map_in.size();
    for (int i = 0; i < doppler; i++) begin
      int d = (doppler - w + i) % doppler;
      for (int l = 0; l < looks; l++) begin
        logic [255:0] data[$];
        logic [31:0] strb[$];
        int need[$];
        logic [39:0] row = map_base[l] + 40'(d * MapPitch);
        for (int r = 0; r < range; r++) begin
          logic [31:0] word = $urandom;
          map_in.push_back('{word: word, look: 2'(l), row_end: (r == range - 1)});
          map_expect.push_back('{addr: row + 40'(4 * r), word: word});
          if (r % MapWordsPerBeat == 0) begin
            data.push_back('0);
            strb.push_back('0);
            need.push_back(0);
          end
          data[r/MapWordsPerBeat][32*(r%MapWordsPerBeat)+:32] = word;
          strb[r/MapWordsPerBeat][4*(r%MapWordsPerBeat)+:4] = 4'hf;
          need[r/MapWordsPerBeat] = words_taken + r + 1;
        end
        words_taken += range;
        add_run(SrcMap, row, data, strb, need);
      end
    end
  endfunction

  // Gather writes of each record: the snapshot of every look, then the record
  function automatic void build_gather(int looks, int records, logic [39:0] snap_base,
                                       logic [39:0] rec_base);
    for (int j = 0; j < records; j++) begin
      for (int l = 0; l <= looks; l++) begin
        logic [255:0] data[$];
        logic [31:0] strb[$];
        int need[$];
        logic [39:0] addr;
        int beats = (l < looks) ? CellBeats : 1;
        int slot = j * looks + l;
        if (l < looks) addr = snap_base + 40'(CellBytes * slot);
        else addr = rec_base + 40'(RecordBytes * j);
        for (int b = 0; b < beats; b++) begin
          data.push_back(random_beat());
          strb.push_back('1);
          need.push_back(gw_beats_in.size() + 1);
          gw_beats_in.push_back(data[b]);
        end
        gw_in.push_back('{addr: addr, beats: beats, last_words: 3'd0});
        add_run(SrcGather, addr, data, strb, need);
      end
    end
  endfunction

  // Clutter chunks for each row, chunk and look in turn. The last beat of a
  // row carries R mod 4 words when R is not a multiple of 4.
  function automatic void build_clutter(int looks, int range, int rows, logic [39:0] cout[4]);
    int chunks = (range + ChunkWords - 1) / ChunkWords;
    for (int d = 0; d < rows; d++) begin
      for (int k = 0; k < chunks; k++) begin
        for (int l = 0; l < looks; l++) begin
          logic [255:0] data[$];
          logic [31:0] strb[$];
          int need[$];
          logic [39:0] addr;
          int words = range - ChunkWords * k;
          int beats;
          int last_words;
          if (words > ChunkWords) words = ChunkWords;
          beats = (words + ClutterWordsPerBeat - 1) / ClutterWordsPerBeat;
          last_words = words - ClutterWordsPerBeat * (beats - 1);
          addr = cout[l] + 40'(ClutterPitch * d + ChunkBytes * k);
          for (int b = 0; b < beats; b++) begin
            data.push_back(random_beat());
            strb.push_back((b == beats - 1) ? 32'((64'd1 << (8 * last_words)) - 1) : '1);
            need.push_back(cw_beats_in.size() + 1);
            cw_beats_in.push_back(data[b]);
          end
          cw_in.push_back('{addr: addr, beats: beats, last_words: 3'(last_words)});
          add_run(SrcClutter, addr, data, strb, need);
        end
      end
    end
  endfunction

  // Mask writes, two beats a look at 64-byte steps. The writer takes any
  // beat address, so a base just short of a page end makes them cross 4 KB.
  function automatic void build_mask(int masks, logic [39:0] mask_base);
    for (int l = 0; l < masks; l++) begin
      logic [255:0] data[$];
      logic [31:0] strb[$];
      int need[$];
      logic [39:0] addr = mask_base + 40'(MaskBytes * l);
      for (int b = 0; b < MaskBeats; b++) begin
        data.push_back(random_beat());
        strb.push_back('1);
        need.push_back(iw_beats_in.size() + 1);
        iw_beats_in.push_back(data[b]);
      end
      iw_in.push_back('{addr: addr, beats: MaskBeats, last_words: 3'd0});
      add_run(SrcMask, addr, data, strb, need);
    end
  endfunction

  // Job word, with random values in the fields the writer does not use
  function automatic logic [`ANM_JOB_W-1:0] make_job(int looks, int range, int doppler, int td,
                                                     int gd, logic [39:0] map_base[4]);
    logic [`ANM_JOB_W-1:0] job;
    for (int b = 0; b + 32 <= `ANM_JOB_W; b += 32) job[b+:32] = $urandom;
    job[`ANM_JOB_W-1-:32] = $urandom;
    job[`ANM_JOB_LOOKS]   = 3'(looks);
    job[`ANM_JOB_RANGE]   = 10'(range);
    job[`ANM_JOB_DOPPLER] = 9'(doppler);
    job[`ANM_JOB_TD]      = 4'(td);
    job[`ANM_JOB_GD]      = 2'(gd);
    for (int l = 0; l < `ANM_MAX_LOOKS; l++) job[`ANM_JOB_MAP_BASE_LSB(l)+:40] = map_base[l];
    return job;
  endfunction

  // Timing settings
  int map_stall = 20;
  int gw_stall = 20;
  int cw_stall = 20;
  int iw_stall = 20;
  int aw_stall = 20;
  int w_stall = 20;
  int b_stall = 20;
  int b_lat_min = 1;
  int b_lat_max = 40;
  bit sources_on = 1'b0;
  bit aw_waits_for_w = 1'b0;
  bit w_waits_for_aw = 1'b0;
  int done_limit = 200000;

  // Sources
  int map_taken = 0;
  int gw_req_taken = 0;
  int gw_data_taken = 0;
  int gw_data_allowed = 0;
  int cw_req_taken = 0;
  int cw_data_taken = 0;
  int cw_data_allowed = 0;
  int iw_req_taken = 0;
  int iw_data_taken = 0;
  int iw_data_allowed = 0;

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      map_offer <= 1'b0;
      map_taken = 0;
    end else begin
      if (map_valid && map_ready) map_taken++;
      if (unwind) begin
        map_offer <= 1'b0;
      end else if (!map_offer || map_ready) begin
        if (sources_on && map_taken < map_in.size() && !chance(map_stall)) begin
          map_offer   <= 1'b1;
          map_word    <= map_in[map_taken].word;
          map_look    <= map_in[map_taken].look;
          map_row_end <= map_in[map_taken].row_end;
        end else begin
          map_offer <= 1'b0;
        end
      end
    end
  end

  // A request comes first, then its beats
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      gw_req_offer  <= 1'b0;
      gw_data_offer <= 1'b0;
      gw_req_taken = 0;
      gw_data_taken = 0;
      gw_data_allowed = 0;
    end else begin
      if (gw_req_valid && gw_req_ready) begin
        gw_data_allowed += gw_in[gw_req_taken].beats;
        gw_req_taken++;
      end
      if (gw_data_valid && gw_data_ready) gw_data_taken++;
      if (unwind) begin
        gw_req_offer  <= 1'b0;
        gw_data_offer <= 1'b0;
      end else begin
        if (!gw_req_offer || gw_req_ready) begin
          if (sources_on && gw_req_taken < gw_in.size() && !chance(gw_stall)) begin
            gw_req_offer <= 1'b1;
            gw_req_addr  <= gw_in[gw_req_taken].addr;
            gw_req_beats <= `ANM_BEATS_W'(gw_in[gw_req_taken].beats);
          end else begin
            gw_req_offer <= 1'b0;
          end
        end
        if (!gw_data_offer || gw_data_ready) begin
          if (sources_on && gw_data_taken < gw_data_allowed && !chance(gw_stall)) begin
            gw_data_offer <= 1'b1;
            gw_data       <= gw_beats_in[gw_data_taken];
          end else begin
            gw_data_offer <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      cw_req_offer  <= 1'b0;
      cw_data_offer <= 1'b0;
      cw_req_taken = 0;
      cw_data_taken = 0;
      cw_data_allowed = 0;
    end else begin
      if (cw_req_valid && cw_req_ready) begin
        cw_data_allowed += cw_in[cw_req_taken].beats;
        cw_req_taken++;
      end
      if (cw_data_valid && cw_data_ready) cw_data_taken++;
      if (unwind) begin
        cw_req_offer  <= 1'b0;
        cw_data_offer <= 1'b0;
      end else begin
        if (!cw_req_offer || cw_req_ready) begin
          if (sources_on && cw_req_taken < cw_in.size() && !chance(cw_stall)) begin
            cw_req_offer      <= 1'b1;
            cw_req_addr       <= cw_in[cw_req_taken].addr;
            cw_req_beats      <= `ANM_BEATS_W'(cw_in[cw_req_taken].beats);
            cw_req_last_words <= cw_in[cw_req_taken].last_words;
          end else begin
            cw_req_offer <= 1'b0;
          end
        end
        if (!cw_data_offer || cw_data_ready) begin
          if (sources_on && cw_data_taken < cw_data_allowed && !chance(cw_stall)) begin
            cw_data_offer <= 1'b1;
            cw_data       <= cw_beats_in[cw_data_taken];
          end else begin
            cw_data_offer <= 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      iw_req_offer  <= 1'b0;
      iw_data_offer <= 1'b0;
      iw_req_taken = 0;
      iw_data_taken = 0;
      iw_data_allowed = 0;
    end else begin
      if (iw_req_valid && iw_req_ready) begin
        iw_data_allowed += iw_in[iw_req_taken].beats;
        iw_req_taken++;
      end
      if (iw_data_valid && iw_data_ready) iw_data_taken++;
      if (unwind) begin
        iw_req_offer  <= 1'b0;
        iw_data_offer <= 1'b0;
      end else begin
        if (!iw_req_offer || iw_req_ready) begin
          if (sources_on && iw_req_taken < iw_in.size() && !chance(iw_stall)) begin
            iw_req_offer <= 1'b1;
            iw_req_addr  <= iw_in[iw_req_taken].addr;
            iw_req_beats <= `ANM_BEATS_W'(iw_in[iw_req_taken].beats);
          end else begin
            iw_req_offer <= 1'b0;
          end
        end
        if (!iw_data_offer || iw_data_ready) begin
          if (sources_on && iw_data_taken < iw_data_allowed && !chance(iw_stall)) begin
            iw_data_offer <= 1'b1;
            iw_data       <= iw_beats_in[iw_data_taken];
          end else begin
            iw_data_offer <= 1'b0;
          end
        end
      end
    end
  end

  // Slave and scoreboard state
  typedef struct packed {
    int          source;
    int          index;
    logic [39:0] addr;
    int          beats;
    int          taken;
    logic [1:0]  resp;
  } aw_entry_t;

  typedef struct packed {
    logic [255:0] data;
    logic [31:0]  strb;
    logic         last;
  } w_entry_t;

  typedef struct packed {
    int          source;
    int          request;
    logic [39:0] addr;
    logic [1:0]  resp;
    longint      due;
  } b_entry_t;

  aw_entry_t aw_q[$];
  w_entry_t w_q[$];
  b_entry_t b_q[$];
  int next_burst[Sources];
  int req_resps[Sources][$];
  int acks[Sources];
  int aw_count = 0;
  int b_count = 0;
  logic [255:0] act_data[logic [39:0]];
  logic [31:0] act_strb[logic [39:0]];

  // Planned error responses, by source and burst index
  int plan_source[2] = '{-1, -1};
  int plan_index[2] = '{0, 0};
  logic [1:0] plan_resp[2];
  bit fail_next_b = 1'b0;

  bit first_err_valid = 1'b0;
  logic [39:0] first_err_addr;
  logic [1:0] first_err_resp;
  logic [`ANM_ERR_SRC_W-1:0] first_err_source;
  int err_reports = 0;
  int later_reports = 0;

  typedef struct packed {
    logic [39:0]               addr;
    logic [1:0]                resp;
    logic [`ANM_ERR_SRC_W-1:0] source;
  } err_t;

  err_t err_log[$];

  // Source units taken before the unwind
  bit unwinding = 1'b0;
  int held[Sources];
  int aw_in_unwind = 0;

  // Coverage of the stimulus, checked at the end
  int total_beats = 0;
  int beats_of[Sources] = '{0, 0, 0, 0};
  int crossing_bursts[Sources] = '{0, 0, 0, 0};
  int partial_beats[Sources] = '{0, 0, 0, 0};
  int early_w = 0;
  int max_outstanding = 0;
  int errors_by_source[Sources] = '{0, 0, 0, 0};
  int errors_by_resp[4] = '{0, 0, 0, 0};
  int open_unwinds = 0;
  int held_dropped = 0;
  int second_errors = 0;

  function automatic void clear_scoreboard();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    for (int s = 0; s < Sources; s++) begin
      next_burst[s] = 0;
      req_resps[s].delete();
      acks[s] = 0;
    end
    aw_count = 0;
    b_count  = 0;
    act_data.delete();
    act_strb.delete();
    first_err_valid = 1'b0;
    err_reports = 0;
    err_log.delete();
    fail_next_b = 1'b0;
  endfunction

  function automatic void take_w(w_entry_t beat);
    aw_entry_t a = aw_q[0];
    bit last = (a.taken == a.beats - 1);
    check(beat.last == last, $sformatf(
          "WLAST %0d on beat %0d of %0d at %h", beat.last, a.taken + 1, a.beats, a.addr));
    if (a.source >= 0) begin
      beat_t e;
      logic [255:0] mask;
      logic [39:0] at;
      e = src_beats[a.source][src_bursts[a.source][a.index].first+a.taken];
      mask = strobe_mask(e.strb);
      at = a.addr + 40'(a.taken * BeatBytes);
      check(beat.strb == e.strb, $sformatf("WSTRB %h at %h, expected %h", beat.strb, at, e.strb));
      check((beat.data & mask) == (e.data & mask), $sformatf("WDATA at %h", at));
      if (act_strb.exists(at)) begin
        check((act_strb[at] & beat.strb) == 0, $sformatf("bytes at %h written twice", at));
        act_data[at] = (act_data[at] & ~strobe_mask(beat.strb)) |
            (beat.data & strobe_mask(beat.strb));
        act_strb[at] |= beat.strb;
      end else begin
        act_data[at] = beat.data & strobe_mask(beat.strb);
        act_strb[at] = beat.strb;
      end
      if (e.strb != '1) partial_beats[a.source]++;
      beats_of[a.source]++;
    end
    total_beats++;
    a.taken++;
    aw_q[0] = a;
    if (a.taken == a.beats) begin
      b_q.push_back('{source: a.source,
                    request: (a.source >= 0) ? src_bursts[a.source][a.index].request : 0,
                    addr: a.addr, resp: a.resp,
                    due: cycle + longint'($urandom_range(b_lat_min, b_lat_max))});
      void'(aw_q.pop_front());
    end
  endfunction

  // AXI slave, responses in AW order, and the port checks
  logic in_reset = 1'b0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    in_reset <= !rst_n;
    if (!rst_n) begin
      // The AXI valids and BREADY are gated by the reset itself, the source
      // readies only from the first edge in reset
      check(!awvalid && !wvalid && !bready, "AXI write port quiet in reset");
      if (in_reset) begin
        check(!map_ready && !gw_req_ready && !gw_data_ready && !cw_req_ready && !cw_data_ready &&
                !iw_req_ready && !iw_data_ready, "source ports refuse transfers in reset");
      end
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      clear_scoreboard();
    end else begin
      check(!$isunknown(
            {
              awvalid,
              wvalid,
              bready,
              map_ready,
              gw_req_ready,
              gw_data_ready,
              cw_req_ready,
              cw_data_ready,
              iw_req_ready,
              iw_data_ready,
              map_row_ack,
              gw_ack,
              cw_ack,
              iw_ack,
              err_valid,
              idle
            }
            ), "control outputs known");

      // Counts and idle, as they stood before this edge
      check(int'(outstanding) == aw_count - b_count, $sformatf(
            "outstanding %0d, slave sees %0d", outstanding, aw_count - b_count));
      check(int'(outstanding) <= OutstandingFieldMax, "outstanding within its field");
      if (int'(outstanding) > max_outstanding) max_outstanding = int'(outstanding);
      if (idle) check(aw_count == b_count && !awvalid && !wvalid, "idle with writes open");
      if (job_clear) clear_scoreboard();

      // AW
      if (awvalid && awready) begin
        aw_entry_t a;
        int beats;
        beats = int'(awlen) + 1;
        check(
            awid == `ANM_AWID && awsize == `ANM_AXI_SIZE_32B && awburst == `ANM_AXI_BURST_INCR &&
              awcache == 4'b0011 && awprot == 3'b000,
            "AW attributes");
        check(awaddr[4:0] == 5'd0, $sformatf("AW at %h aligned", awaddr));
        check(beats <= BurstBeats, $sformatf("AW at %h has %0d beats", awaddr, beats));
        check((awaddr % 40'(PageBytes)) + 40'(beats * BeatBytes) <= 40'(PageBytes), $sformatf(
              "AW at %h len %0d crosses 4 KB", awaddr, beats));
        a = '{source: -1, index: 0, addr: awaddr, beats: beats, taken: 0, resp: RespOkay};
        for (int s = 0; s < Sources; s++) begin
          if (a.source < 0 && next_burst[s] < src_bursts[s].size() &&
              src_bursts[s][next_burst[s]].addr == awaddr) begin
            a.source = s;
          end
        end
        if (a.source < 0) begin
          check(0, $sformatf("AW at %h is no source's next burst", awaddr));
        end else begin
          burst_t e;
          int s;
          s = a.source;
          a.index = next_burst[s];
          e = src_bursts[s][a.index];
          check(e.beats == beats, $sformatf(
                "AW at %h has %0d beats, expected %0d", awaddr, beats, e.beats));
          if (unwinding) begin
            check(src_beats[s][e.first+e.beats-1].need <= held[s], $sformatf(
                  "AW at %h in unwind for data that was not held", awaddr));
            aw_in_unwind++;
          end
          for (int p = 0; p < 2; p++) begin
            if (plan_source[p] == s && plan_index[p] == a.index) a.resp = plan_resp[p];
          end
          if (e.crosses) crossing_bursts[s]++;
          next_burst[s]++;
        end
        aw_q.push_back(a);
        aw_count++;
      end

      // W beats, which may come ahead of their AW
      if (wvalid && wready) begin
        w_q.push_back('{data: wdata, strb: wstrb, last: wlast});
      end
      while (aw_q.size() > 0 && w_q.size() > 0) take_w(w_q.pop_front());
      if (w_q.size() > 0 && wvalid && wready) early_w++;

      // B
      if (bvalid && bready) begin
        b_entry_t r;
        r = b_q.pop_front();
        check(b_count < aw_count, "B with no burst open");
        b_count++;
        if (r.source >= 0) begin
          while (req_resps[r.source].size() <= r.request) req_resps[r.source].push_back(0);
          req_resps[r.source][r.request]++;
        end
        if (r.resp != `ANM_RESP_OKAY) begin
          err_log.push_back('{addr: r.addr, resp: r.resp, source: source_code(r.source)});
          if (!first_err_valid) begin
            first_err_valid  = 1'b1;
            first_err_addr   = r.addr;
            first_err_resp   = r.resp;
            first_err_source = source_code(r.source);
            if (r.source >= 0) errors_by_source[r.source]++;
            errors_by_resp[r.resp]++;
          end else begin
            second_errors++;
          end
        end
      end
      if (!bvalid || bready) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle && !chance(b_stall)) begin
          if (fail_next_b) begin
            b_q[0].resp = `ANM_RESP_SLVERR;
            fail_next_b = 1'b0;
          end
          bvalid <= 1'b1;
          bid    <= '0;
          bresp  <= b_q[0].resp;
        end else begin
          bvalid <= 1'b0;
        end
      end

      // Error reports: the first one names the first error response of the
      // job, and every one names an error response already given
      if (err_valid && !job_clear) begin
        bit known;
        known = 1'b0;
        foreach (err_log[i]) begin
          if (err_log[i].addr == err_addr && err_log[i].resp == err_resp &&
              err_log[i].source == err_source)
            known = 1'b1;
        end
        check(known, $sformatf(
              "error report %h resp %0d source %0d matches an error response",
              err_addr,
              err_resp,
              err_source
              ));
        if (err_reports == 0 && first_err_valid) begin
          check(
              err_addr == first_err_addr && err_resp == first_err_resp &&
                err_source == first_err_source,
              $sformatf(
              "first error report %h resp %0d source %0d, first error was %h resp %0d source %0d",
              err_addr,
              err_resp,
              err_source,
              first_err_addr,
              first_err_resp,
              first_err_source
              ));
        end
        if (err_reports > 0 && (err_addr != first_err_addr || err_resp != first_err_resp ||
                                err_source != first_err_source))
          later_reports++;
        err_reports++;
      end

      // Acknowledges once per request, in order, when every response is in
      if (!unwinding && !job_clear) begin
        bit ack[Sources];
        ack[SrcMap] = map_row_ack;
        ack[SrcGather] = gw_ack;
        ack[SrcClutter] = cw_ack;
        ack[SrcMask] = iw_ack;
        for (int s = 0; s < Sources; s++) begin
          if (ack[s]) begin
            int k;
            k = acks[s];
            if (k >= req_bursts[s].size()) begin
              check(0, $sformatf("source %0d acknowledge %0d with no request", s, k));
            end else begin
              int got;
              got = (req_resps[s].size() > k) ? req_resps[s][k] : 0;
              check(got == req_bursts[s][k], $sformatf(
                    "source %0d acknowledge %0d after %0d of %0d responses",
                    s,
                    k,
                    got,
                    req_bursts[s][k]
                    ));
            end
            acks[s]++;
          end
        end
      end

      // A slave may hold AWREADY until it sees write data, or WREADY until
      // it sees the address
      awready <= !chance(aw_stall) && (!aw_waits_for_w || wvalid || w_q.size() > 0);
      wready  <= !chance(w_stall) && (!w_waits_for_aw || awvalid || aw_q.size() > 0);
    end
  end

  // Job plans
  typedef struct {
    int looks;
    int range;
    int doppler;
    int td;
    int gd;
    int records;
    int clutter_range;
    int clutter_rows;
    int masks;
    int mode;
    bit near_top;
  } job_t;

  function automatic job_t plain_job(int looks, int range, int doppler, int td, int gd, int records,
                                     int clutter_range, int clutter_rows);
    job_t j;
    j.looks = looks;
    j.range = range;
    j.doppler = doppler;
    j.td = td;
    j.gd = gd;
    j.records = records;
    j.clutter_range = clutter_range;
    j.clutter_rows = clutter_rows;
    j.masks = looks;
    j.mode = ModeNormal;
    j.near_top = 1'b0;
    return j;
  endfunction

  // Doppler training and guard that pass the DSPAN check 2*(Td+Gd)+1 <= D
  function automatic job_t random_job();
    job_t j;
    int   span;
    j.looks = $urandom_range(1, 4);
    j.range = chance(30) ? $urandom_range(1, 16) :
        (chance(70) ? $urandom_range(17, 200) : $urandom_range(201, `ANM_MAX_RANGE));
    j.doppler = $urandom_range(1, 8);
    span = (j.doppler - 1) / 2;
    j.gd = $urandom_range(0, (span < 3) ? span : 3);
    j.td = $urandom_range(0, (span - j.gd < 8) ? span - j.gd : 8);
    j.records = $urandom_range(0, 6);
    j.clutter_range = $urandom_range(1, 200);
    j.clutter_rows = $urandom_range(0, 2);
    j.masks = $urandom_range(0, j.looks);
    j.mode = ModeNormal;
    j.near_top = 1'b0;
    // Keep each job to a few thousand beats
    while (j.looks * j.doppler * ((j.range + 7) / 8) > 1500) j.doppler--;
    if (2 * (j.td + j.gd) + 1 > j.doppler) begin
      j.td = 0;
      j.gd = 0;
    end
    return j;
  endfunction

  function automatic logic [39:0] random_offset();
    // Offsets near the page end make many runs cross 4 KB
    if (chance(50)) return 40'(PageBytes - BeatBytes * $urandom_range(1, 24));
    return 40'(BeatBytes * $urandom_range(0, 127));
  endfunction

  task automatic build_job(job_t j);
    logic [39:0] map_base[4];
    logic [39:0] cout[4];
    logic [39:0] snap_base;
    logic [39:0] rec_base;
    logic [39:0] mask_base;
    for (int s = 0; s < Sources; s++) begin
      src_beats[s].delete();
      src_bursts[s].delete();
      req_bursts[s].delete();
    end
    map_expect.delete();
    exp_data.delete();
    exp_strb.delete();
    map_in.delete();
    gw_in.delete();
    cw_in.delete();
    gw_beats_in.delete();
    cw_beats_in.delete();
    iw_in.delete();
    iw_beats_in.delete();
    for (int l = 0; l < 4; l++) begin
      map_base[l] = MapRegion + 40'(l) * 40'h10_0000 + random_offset();
      cout[l] = ClutterRegion + 40'(l) * 40'h10_0000 + random_offset();
    end
    // Rows past the top of the address space wrap to address 0
    if (j.near_top) map_base[0] = 40'hFF_FFFF_F7E0;
    snap_base = GatherRegion + random_offset();
    rec_base  = GatherRegion + 40'h100_0000 + random_offset();
    mask_base = MaskRegion + (chance(50) ? 40'(PageBytes - BeatBytes * $urandom_range(1, 3)) :
                              40'(MaskBytes * $urandom_range(0, 63)));
    build_map(j.looks, j.range, j.doppler, j.td, j.gd, map_base);
    build_gather(j.looks, j.records, snap_base, rec_base);
    build_clutter(j.looks, j.clutter_range, j.clutter_rows, cout);
    build_mask(j.masks, mask_base);
    job_cfg = make_job(j.looks, j.range, j.doppler, j.td, j.gd, map_base);
  endtask

  function automatic bit all_issued();
    for (int s = 0; s < Sources; s++) if (next_burst[s] != src_bursts[s].size()) return 1'b0;
    return 1'b1;
  endfunction

  function automatic bit traffic_done();
    return map_taken == map_in.size() && gw_data_taken == gw_beats_in.size() &&
        cw_data_taken == cw_beats_in.size() && acks[SrcMap] == req_bursts[SrcMap].size() &&
        acks[SrcGather] == req_bursts[SrcGather].size() &&
        acks[SrcClutter] == req_bursts[SrcClutter].size() &&
        iw_data_taken == iw_beats_in.size() && acks[SrcMask] == req_bursts[SrcMask].size() &&
        all_issued() && aw_q.size() == 0 &&
        w_q.size() == 0 && b_q.size() == 0 && !bvalid && idle;
  endfunction

  function automatic bit drained();
    return aw_q.size() == 0 && w_q.size() == 0 && b_q.size() == 0 && !bvalid && idle &&
        !awvalid && !wvalid && aw_count == b_count;
  endfunction

  task automatic clear_job();
    @(negedge clk);
    job_clear = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    check(!err_valid && int'(outstanding) == 0, "job_clear leaves no error and nothing open");
  endtask

  // Every word of every map row at its address, and nothing else written
  task automatic check_memory(string name);
    int words_ok = 0;
    int beats_ok = 0;
    int written = act_strb.num();
    foreach (map_expect[i]) begin
      logic [39:0] at;
      int offset;
      at = {map_expect[i].addr[39:5], 5'd0};
      offset = int'(map_expect[i].addr[4:0]);
      if (act_strb.exists(at)) begin
        if (act_strb[at][offset+:4] == 4'hf && act_data[at][8*offset+:32] == map_expect[i].word)
          words_ok++;
      end
    end
    check(words_ok == map_expect.size(), $sformatf(
          "%s: %0d of %0d map words at their address", name, words_ok, map_expect.size()));
    foreach (exp_strb[at]) begin
      logic [255:0] mask;
      mask = strobe_mask(exp_strb[at]);
      if (act_strb.exists(at)) begin
        if (act_strb[at] == exp_strb[at] && (act_data[at] & mask) == (exp_data[at] & mask))
          beats_ok++;
      end
    end
    check(beats_ok == exp_strb.num() && written == exp_strb.num(), $sformatf(
          "%s: %0d of %0d beats as expected, %0d written", name, beats_ok, exp_strb.num(), written
          ));
  endtask

  task automatic wait_for(string name, int limit, output bit ok);
    int waited = 0;
    ok = 1'b0;
    while (waited < limit) begin
      @(negedge clk);
      waited++;
      if (name == "done" && traffic_done()) ok = 1'b1;
      if (name == "error" && err_reports > 0) ok = 1'b1;
      if (name == "drained" && drained()) ok = 1'b1;
      if (name == "open" && aw_count > b_count && !all_issued()) ok = 1'b1;
      if (ok) break;
    end
  endtask

  // With fail_later the next response to go out after the unwind is an error
  task automatic start_unwind(bit fail_later);
    @(negedge clk);
    held[SrcMap] = map_taken;
    held[SrcGather] = gw_data_taken;
    held[SrcClutter] = cw_data_taken;
    held[SrcMask] = iw_data_taken;
    unwinding = 1'b1;
    unwind = 1'b1;
    fail_next_b = fail_later;
  endtask

  // Every issued burst completes. A burst whose data was all taken before
  // the unwind but that had no AW yet is counted, not checked, because the
  // unwinding rules can be read either way for it.
  task automatic finish_unwind(string name);
    bit ok;
    wait_for("drained", 50000, ok);
    check(ok, $sformatf("%s: unwind drains", name));
    repeat (20) @(negedge clk);
    check(drained(), $sformatf("%s: stays drained", name));
    check(first_err_valid == (err_reports > 0), $sformatf(
          "%s: error reported when one was given", name));
    for (int s = 0; s < Sources; s++) begin
      for (int k = next_burst[s]; k < src_bursts[s].size(); k++) begin
        burst_t e;
        e = src_bursts[s][k];
        if (src_beats[s][e.first+e.beats-1].need <= held[s]) held_dropped++;
      end
    end
    @(negedge clk);
    job_clear = 1'b1;
    @(negedge clk);
    job_clear = 1'b0;
    unwind = 1'b0;
    unwinding = 1'b0;
    check(!err_valid && int'(outstanding) == 0, $sformatf("%s: job_clear after unwind", name));
  endtask

  task automatic run_job(string name, job_t j);
    bit ok;
    int start_beats = total_beats;
    @(negedge clk);
    sources_on = 1'b0;
    build_job(j);
    clear_job();
    sources_on = 1'b1;
    case (j.mode)
      ModeNormal: begin
        wait_for("done", done_limit, ok);
        check(ok, $sformatf("%s: every write done and acknowledged", name));
        if (!ok && aw_waits_for_w) begin
          // Let the job finish so that the jobs after it still run
          $display("MARK %s: stuck, AWREADY no longer waits for W", name);
          aw_waits_for_w = 1'b0;
          wait_for("done", done_limit, ok);
        end
        check(err_reports == 0 && !err_valid, $sformatf("%s: no error reported", name));
        check(idle && int'(outstanding) == 0, $sformatf("%s: ends idle", name));
        check_memory(name);
      end
      ModeError: begin
        wait_for("error", 200000, ok);
        check(ok, $sformatf("%s: error reported", name));
        repeat ($urandom_range(0, 30)) @(negedge clk);
        start_unwind(1'b0);
        finish_unwind(name);
      end
      ModeAbort, ModeAbortError: begin
        repeat ($urandom_range(10, 150)) @(negedge clk);
        wait_for("open", 20000, ok);
        check(ok, $sformatf("%s: writes open when unwinding", name));
        if (aw_count > b_count) open_unwinds++;
        start_unwind(j.mode == ModeAbortError);
        wait_for("drained", 50000, ok);
        if (j.mode == ModeAbortError) begin
          check(first_err_valid && err_reports > 0, $sformatf(
                "%s: error while unwinding captured", name));
        end else begin
          check(err_reports == 0, $sformatf("%s: no error reported", name));
        end
        finish_unwind(name);
      end
      default: ;
    endcase
    $display("MARK %s: L=%0d R=%0d D=%0d W=%0d records=%0d clutter %0dx%0d masks=%0d, %0d beats",
             name, j.looks, j.range, j.doppler, (j.td + j.gd > 1) ? j.td + j.gd : 1, j.records,
             j.clutter_range, j.clutter_rows, j.masks, total_beats - start_beats);
  endtask

  task automatic set_timing(int stall, int lat_min, int lat_max);
    map_stall = stall;
    gw_stall  = stall;
    cw_stall  = stall;
    iw_stall  = stall;
    aw_stall  = stall;
    w_stall   = stall;
    b_stall   = stall;
    b_lat_min = lat_min;
    b_lat_max = lat_max;
  endtask

  task automatic plan_errors(int source0, int index0, logic [1:0] resp0, int source1, int index1,
                             logic [1:0] resp1);
    plan_source[0] = source0;
    plan_index[0]  = index0;
    plan_resp[0]   = resp0;
    plan_source[1] = source1;
    plan_index[1]  = index1;
    plan_resp[1]   = resp1;
  endtask

  initial begin
    job_t j;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // Fixed shapes: whole and partial beats, rows crossing 4 KB, a wrap
    // past the top of the address space
    set_timing(20, 1, 40);
    run_job("one look", plain_job(1, 16, 4, 0, 0, 2, 64, 1));
    run_job("two looks W=3", plain_job(2, 100, 7, 2, 1, 4, 101, 2));
    set_timing(10, 1, 8);
    run_job("four looks full rows", plain_job(4, 509, 3, 0, 1, 3, 509, 1));
    set_timing(30, 1, 60);
    run_job("one word rows", plain_job(3, 1, 5, 1, 1, 2, 3, 2));
    j = plain_job(2, 512, 2, 0, 0, 1, 130, 1);
    j.near_top = 1'b1;
    run_job("wrap at the top", j);

    // Slow responses fill the outstanding count
    set_timing(0, 150, 250);
    run_job("slow responses", plain_job(2, 480, 4, 1, 0, 6, 256, 2));

    // Either ready may wait for the other channel's valid
    w_waits_for_aw = 1'b1;
    run_job("W waits for AW", plain_job(2, 100, 3, 0, 0, 2, 100, 1));
    w_waits_for_aw = 1'b0;
    aw_waits_for_w = 1'b1;
    done_limit = 20000;
    run_job("AW waits for W", plain_job(2, 100, 3, 0, 0, 2, 100, 1));
    aw_waits_for_w = 1'b0;
    done_limit = 200000;

    // Random shapes and timing
    for (int i = 0; i < 10; i++) begin
      set_timing($urandom_range(0, 50), 1, $urandom_range(1, 120));
      run_job($sformatf("random %0d", i), random_job());
    end

    // The first error of a job, and a later one on another burst
    set_timing(15, 1, 30);
    j = plain_job(2, 300, 5, 1, 1, 4, 200, 2);
    j.mode = ModeError;
    plan_errors(SrcMap, 6, `ANM_RESP_SLVERR, SrcGather, 4, `ANM_RESP_DECERR);
    run_job("map SLVERR", j);
    plan_errors(SrcGather, 3, `ANM_RESP_DECERR, SrcClutter, 2, `ANM_RESP_SLVERR);
    run_job("gather DECERR", j);
    plan_errors(SrcClutter, 5, `ANM_RESP_EXOKAY, SrcMap, 9, `ANM_RESP_DECERR);
    run_job("clutter EXOKAY", j);
    plan_errors(SrcMap, 2, `ANM_RESP_DECERR, SrcMap, 3, `ANM_RESP_SLVERR);
    run_job("two map errors", j);
    set_timing(0, 60, 120);
    plan_errors(SrcGather, 1, `ANM_RESP_EXOKAY, SrcClutter, 1, `ANM_RESP_EXOKAY);
    run_job("gather EXOKAY, slow responses", j);
    set_timing(15, 1, 30);
    plan_errors(SrcMask, 0, `ANM_RESP_SLVERR, -1, 0, `ANM_RESP_OKAY);
    run_job("mask SLVERR", j);
    plan_errors(SrcMask, 1, `ANM_RESP_DECERR, SrcClutter, 3, `ANM_RESP_SLVERR);
    run_job("mask DECERR", j);
    plan_errors(-1, 0, `ANM_RESP_OKAY, -1, 0, `ANM_RESP_OKAY);

    // Unwind with writes open, without and with an error while unwinding
    set_timing(20, 20, 80);
    j = plain_job(3, 200, 6, 0, 2, 5, 150, 2);
    j.mode = ModeAbort;
    run_job("abort", j);
    j = plain_job(1, 77, 8, 2, 0, 12, 64, 4);
    j.mode = ModeAbort;
    run_job("abort, short rows", j);
    j = plain_job(2, 260, 4, 0, 0, 4, 200, 2);
    j.mode = ModeAbortError;
    run_job("abort, error while unwinding", j);

    // A clean job after the unwinds
    set_timing(20, 1, 40);
    run_job("after unwinds", plain_job(4, 45, 5, 1, 1, 3, 70, 1));

    // Reset in mid-traffic. The next job is cleared in the first cycle after
    // reset and runs from the second.
    j = plain_job(2, 333, 6, 1, 1, 4, 200, 2);
    run_job_reset(j);

    check(total_beats >= 5000, $sformatf("%0d W beats in all", total_beats));
    for (int s = 0; s < Sources; s++) begin
      check(crossing_bursts[s] > 0, $sformatf("source %0d met a run crossing 4 KB", s));
      check(errors_by_source[s] > 0, $sformatf("source %0d met a captured error", s));
    end
    check(partial_beats[SrcMap] > 0 && partial_beats[SrcClutter] > 0, "partial strobes met");
    check(
        errors_by_resp[`ANM_RESP_SLVERR] > 0 && errors_by_resp[`ANM_RESP_DECERR] > 0 &&
          errors_by_resp[`ANM_RESP_EXOKAY] > 0,
        "every error response met");
    check(second_errors > 0, "a second error response met");
    check(open_unwinds > 0, "unwind with writes open");
    $display("MARK %0d beats (map %0d, gather %0d, clutter %0d, mask %0d), %0d early W beats",
             total_beats, beats_of[0], beats_of[1], beats_of[2], beats_of[3], early_w);
    $display("MARK crossing bursts %0d/%0d/%0d/%0d, partial beats %0d/%0d, max outstanding %0d",
             crossing_bursts[0], crossing_bursts[1], crossing_bursts[2], crossing_bursts[3],
             partial_beats[0], partial_beats[2], max_outstanding);
    $display("MARK %0d AW in unwind, %0d held bursts without AW dropped at unwind", aw_in_unwind,
             held_dropped);
    $display("MARK %0d later error responses, %0d reports of them, %0d unwinds with writes open",
             second_errors, later_reports, open_unwinds);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "axi_wr unit test failed");
    $finish;
  end

  task automatic run_job_reset(job_t j);
    bit ok;
    set_timing(20, 10, 60);
    @(negedge clk);
    build_job(j);
    clear_job();
    sources_on = 1'b1;
    repeat ($urandom_range(300, 900)) @(negedge clk);
    check(aw_count > b_count || !all_issued(), "reset with writes open");
    rst_n = 1'b0;
    sources_on = 1'b0;
    repeat (4) @(negedge clk);
    j = plain_job(3, 150, 5, 2, 0, 3, 100, 1);
    build_job(j);
    rst_n = 1'b1;
    job_clear = 1'b1;
    @(negedge clk);
    job_clear  = 1'b0;
    sources_on = 1'b1;
    wait_for("done", 200000, ok);
    check(ok, "after reset: every write done and acknowledged");
    check(err_reports == 0, "after reset: no error reported");
    check_memory("after reset");
    $display("MARK reset in mid-traffic, then L=%0d R=%0d D=%0d", j.looks, j.range, j.doppler);
  endtask

  initial begin
    wait (cycle > CycleLimit);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "axi_wr unit test watchdog");
  end

endmodule
