// AXI4 memory model and port checker for the top-level testbench

`include "anm_defs.vh"

module anm_axi_mem
  import anm_tb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                   m_axi_awvalid,
    output logic                   m_axi_awready,
    input  logic [  `ANM_ID_W-1:0] m_axi_awid,
    input  logic [`ANM_ADDR_W-1:0] m_axi_awaddr,
    input  logic [ `ANM_LEN_W-1:0] m_axi_awlen,
    input  logic [            2:0] m_axi_awsize,
    input  logic [            1:0] m_axi_awburst,
    input  logic [            3:0] m_axi_awcache,
    input  logic [            2:0] m_axi_awprot,

    input  logic                   m_axi_wvalid,
    output logic                   m_axi_wready,
    input  logic [`ANM_DATA_W-1:0] m_axi_wdata,
    input  logic [`ANM_STRB_W-1:0] m_axi_wstrb,
    input  logic                   m_axi_wlast,

    output logic                 m_axi_bvalid,
    input  logic                 m_axi_bready,
    output logic [`ANM_ID_W-1:0] m_axi_bid,
    output logic [          1:0] m_axi_bresp,

    input  logic                   m_axi_arvalid,
    output logic                   m_axi_arready,
    input  logic [  `ANM_ID_W-1:0] m_axi_arid,
    input  logic [`ANM_ADDR_W-1:0] m_axi_araddr,
    input  logic [ `ANM_LEN_W-1:0] m_axi_arlen,
    input  logic [            2:0] m_axi_arsize,
    input  logic [            1:0] m_axi_arburst,
    input  logic [            3:0] m_axi_arcache,
    input  logic [            2:0] m_axi_arprot,

    output logic                   m_axi_rvalid,
    input  logic                   m_axi_rready,
    output logic [  `ANM_ID_W-1:0] m_axi_rid,
    output logic [`ANM_DATA_W-1:0] m_axi_rdata,
    output logic [            1:0] m_axi_rresp,
    output logic                   m_axi_rlast
);

  localparam int MAX_READ_BEATS = 24;
  localparam int MAX_WRITE_BEATS = 16;

  typedef logic [`ANM_ID_W-1:0] axi_id_t;
  typedef logic [`ANM_ADDR_W-1:0] axi_addr_t;

  typedef struct {
    int unsigned serial;
    axi_id_t id;
    axi_addr_t addr;
    int beats;
    int sent;
    longint unsigned due;
    logic [1:0] resp;
  } read_burst_t;

  typedef struct {
    axi_id_t id;
    axi_addr_t addr;
    int beats;
    int taken;
    logic [1:0] resp;
  } write_burst_t;

  typedef struct {
    logic [`ANM_DATA_W-1:0] data;
    logic [`ANM_STRB_W-1:0] strobe;
    logic last;
  } write_beat_t;

  typedef struct {
    axi_id_t id;
    logic [1:0] resp;
    longint unsigned due;
    bit held;
  } write_response_t;

  typedef struct {
    bit on_write;
    longint unsigned low;
    longint unsigned high;
    logic [1:0] resp;
    longint left;
    bit unlimited;
    int read_id;
    longint skip;
  } error_rule_t;

  typedef struct {
    longint unsigned low;
    longint unsigned high;
    longint unsigned extra;
    int read_id;
  } slow_rule_t;

  anm_mem_image image = new();

  // Settings (CFG lines)
  int read_latency = 200;
  int write_latency = 20;
  int r_stall = 0;
  int w_stall = 0;
  int aw_stall = 0;
  int ar_stall = 0;
  int b_stall = 0;
  bit reorder = 1'b0;  // interleave read bursts of different IDs

  // Transaction state
  read_burst_t reads[$];
  write_burst_t writes[$];
  write_beat_t early_beats[$];
  write_response_t responses[$];
  error_rule_t rules[$];
  slow_rule_t slow_rules[$];

  // Address watch and unwinding checks (WAITADDR, NOAR)
  bit watch_on_write = 1'b0;
  int watch_id = -1;
  longint unsigned watch_low = 0;
  longint unsigned watch_high = 0;
  int unsigned watch_hits = 0;
  bit no_new_reads = 1'b0;
  int unsigned new_reads_unwinding = 0;

  // Cycles in which the block took its first error read beat and first
  // error write response since ERRMARK, or -1
  longint first_error_read = -1;
  longint first_error_write = -1;
  longint hold_left = 0;
  longint unsigned hold_low[$];
  longint unsigned hold_high[$];
  int unsigned next_serial = 0;
  int unsigned read_serial = 0;
  longint unsigned cycle;
  longint unsigned cycles_out_of_reset;

  // Statistics
  longint unsigned read_beats = 0;
  longint unsigned write_beats = 0;
  int unsigned read_bursts = 0;
  int unsigned write_bursts = 0;
  int unsigned read_bursts_of_id[1 << `ANM_ID_W];
  int unsigned error_bursts = 0;

  // Protocol rules and their violation counts
  string rule_names[] = '{
      "quiet in reset",
      "valid held until ready",
      "payload stable while stalled",
      "32-byte beats",
      "INCR bursts",
      "beat-aligned address",
      "burst length",
      "no 4 KB crossing",
      "at most 16 reads outstanding",
      "AWID and ARID values",
      "WLAST at AWLEN",
      "write strobes",
      "no unknown values"
  };
  int violations[string];

  logic arready_reg;
  logic awready_reg;
  logic wready_reg;
  logic rvalid_reg;
  logic bvalid_reg;

  // Stall bookkeeping of the block's channels
  logic ar_waiting;
  logic aw_waiting;
  logic w_waiting;
  logic [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] ar_held;
  logic [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] aw_held;
  logic [`ANM_DATA_W+`ANM_STRB_W:0] w_held;

  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] ar_payload = {
    m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst, m_axi_arcache, m_axi_arprot
  };
  wire [`ANM_ID_W+`ANM_ADDR_W+`ANM_LEN_W+12-1:0] aw_payload = {
    m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst, m_axi_awcache, m_axi_awprot
  };
  wire [`ANM_DATA_W+`ANM_STRB_W:0] w_payload = {m_axi_wdata, m_axi_wstrb, m_axi_wlast};

  // Nothing is offered or taken while the block is in reset
  assign m_axi_arready = arready_reg && rst_n;
  assign m_axi_awready = awready_reg && rst_n;
  assign m_axi_wready  = wready_reg && rst_n;
  assign m_axi_rvalid  = rvalid_reg && rst_n;
  assign m_axi_bvalid  = bvalid_reg && rst_n;

  initial begin
    cycle = 0;
    cycles_out_of_reset = 0;
    arready_reg = 1'b0;
    awready_reg = 1'b0;
    wready_reg = 1'b0;
    rvalid_reg = 1'b0;
    bvalid_reg = 1'b0;
    ar_waiting = 1'b0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    m_axi_rid = '0;
    m_axi_rdata = '0;
    m_axi_rresp = '0;
    m_axi_rlast = 1'b0;
    m_axi_bid = '0;
    m_axi_bresp = '0;
    foreach (read_bursts_of_id[i]) read_bursts_of_id[i] = 0;
  end

  function automatic void violate(string rule, string detail);
    if (violations.exists(rule)) violations[rule]++;
    else violations[rule] = 1;
    fail($sformatf("AXI %s: %s (cycle %0d)", rule, detail, cycle));
  endfunction

  // One pass per rule that held throughout, once the port has been in use
  function automatic void tally();
    if (cycles_out_of_reset != 0) begin
      foreach (rule_names[i]) begin
        if (!violations.exists(rule_names[i])) passed++;
      end
    end
    $display(
        "AXI model: %0d read bursts (%0d beats), %0d write bursts (%0d beats), %0d error bursts",
        read_bursts, read_beats, write_bursts, write_beats, error_bursts);
    $display("AXI model: read bursts by ARID 0, 1, 2: %0d, %0d, %0d", read_bursts_of_id[0],
             read_bursts_of_id[1], read_bursts_of_id[2]);
  endfunction

  // Script controls

  function automatic bit configure(string key, longint value);
    case (key)
      "rd_lat": read_latency = (value < 1) ? 1 : int'(value);
      "wr_lat": write_latency = (value < 1) ? 1 : int'(value);
      "r_stall": r_stall = int'(value);
      "w_stall": w_stall = int'(value);
      "aw_stall": aw_stall = int'(value);
      "ar_stall": ar_stall = int'(value);
      "b_stall": b_stall = int'(value);
      "reorder": reorder = (value != 0);
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic void add_error(bit on_write, longint unsigned low, longint unsigned high,
                                    logic [1:0] resp, longint count);
    rules.push_back('{on_write, low, high, resp, count, count == 0, -1, 0});
  endfunction

  // Error on the bursts of one stream after skipping the first skip of them.
  // A read_id of -1 takes reads of any ID.
  function automatic void add_error_at(bit on_write, int read_id, longint unsigned low,
                                       longint unsigned high, logic [1:0] resp, longint skip,
                                       longint count);
    rules.push_back('{on_write, low, high, resp, count, count == 0, read_id, skip});
  endfunction

  function automatic void add_slow(longint unsigned low, longint unsigned high,
                                   longint unsigned extra, int read_id);
    slow_rules.push_back('{low, high, extra, read_id});
  endfunction

  function automatic void clear_rules();
    rules.delete();
    slow_rules.delete();
  endfunction

  function automatic void watch(bit on_write, longint unsigned low, longint unsigned high,
                                int read_id);
    watch_on_write = on_write;
    watch_id = read_id;
    watch_low = low;
    watch_high = high;
    watch_hits = 0;
  endfunction

  // Every held or slowed response is offered at once: read data of the
  // oldest burst of each ID and the oldest write response in the same cycle
  function automatic void release_all();
    foreach (reads[i]) if (reads[i].due > cycle) reads[i].due = cycle;
    foreach (responses[i]) begin
      responses[i].held = 1'b0;
      if (responses[i].due > cycle) responses[i].due = cycle;
    end
    hold_left = 0;
    hold_low.delete();
    hold_high.delete();
  endfunction

  function automatic void mark_errors();
    first_error_read  = -1;
    first_error_write = -1;
  endfunction

  function automatic void forbid_reads(bit on);
    no_new_reads = on;
  endfunction

  // Transactions the model still holds: reads not fully returned, writes
  // without all their beats or without their response
  function automatic int unsigned pending();
    return reads.size() + writes.size() + early_beats.size() + responses.size();
  endfunction

  function automatic bit pending_read_in(longint unsigned low, longint unsigned high,
                                        int read_id);
    foreach (reads[i]) begin
      if (longint'(reads[i].addr) >= low && longint'(reads[i].addr) <= high &&
          (read_id < 0 || read_id == int'(reads[i].id)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic longint unsigned slow_extra(axi_id_t id, axi_addr_t addr);
    foreach (slow_rules[i]) begin
      if (longint'(addr) >= slow_rules[i].low && longint'(addr) <= slow_rules[i].high &&
          (slow_rules[i].read_id < 0 || slow_rules[i].read_id == int'(id)))
        return slow_rules[i].extra;
    end
    return 0;
  endfunction

  function automatic void hold_responses(longint count);
    hold_left = count;
  endfunction

  // Responses of write bursts that start in the range are held (HOLDBAT)
  function automatic void hold_range(longint unsigned low, longint unsigned high);
    hold_low.push_back(low);
    hold_high.push_back(high);
  endfunction

  function automatic bit held_address(axi_addr_t addr);
    foreach (hold_low[i]) begin
      if (longint'(addr) >= hold_low[i] && longint'(addr) <= hold_high[i]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void release_responses();
    hold_left = 0;
    hold_low.delete();
    hold_high.delete();
    foreach (responses[i]) responses[i].held = 1'b0;
  endfunction

  function automatic logic [1:0] response_for(bit on_write, axi_id_t id, axi_addr_t addr);
    longint unsigned byte_addr = longint'(addr);
    logic [1:0] resp = `ANM_RESP_OKAY;
    bit taken = 1'b0;
    foreach (rules[i]) begin
      if (rules[i].on_write == on_write && byte_addr >= rules[i].low &&
          byte_addr <= rules[i].high && (on_write || rules[i].read_id < 0 ||
          rules[i].read_id == int'(id)) && (rules[i].unlimited || rules[i].left > 0)) begin
        if (rules[i].skip > 0) begin
          rules[i].skip--;
        end else if (!taken) begin
          if (!rules[i].unlimited) rules[i].left--;
          error_bursts++;
          resp  = rules[i].resp;
          taken = 1'b1;
        end
      end
    end
    return resp;
  endfunction

  function automatic bit stalled(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // Address channel rules shared by AR and AW
  function automatic void check_address(string channel, axi_id_t id, axi_addr_t addr,
                                        logic [`ANM_LEN_W-1:0] len, logic [2:0] size,
                                        logic [1:0] burst);
    longint unsigned end_offset = longint'(addr[11:0]) + (longint'(len) + 1) * BEAT_BYTES;
    if (size !== `ANM_AXI_SIZE_32B)
      violate("32-byte beats", $sformatf("%s size %0d", channel, size));
    if (burst !== `ANM_AXI_BURST_INCR)
      violate("INCR bursts", $sformatf("%s burst %0d", channel, burst));
    if (addr[4:0] !== 5'd0)
      violate("beat-aligned address", $sformatf("%s address %010h", channel, addr));
    if (int'(len) >= (channel == "AW" ? MAX_WRITE_BEATS : MAX_READ_BEATS))
      violate("burst length", $sformatf("%s length %0d", channel, len + 1));
    if (end_offset > `ANM_PAGE_BYTES) begin
      violate("no 4 KB crossing", $sformatf("%s %010h + %0d beats", channel, addr, len + 1));
    end
    if (channel == "AW" && id !== `ANM_AWID)
      violate("AWID and ARID values", $sformatf("AWID %0d", id));
    if (channel == "AR" && id !== `ANM_ARID_CUBE && id !== `ANM_ARID_SNAP &&
        id !== `ANM_ARID_CMAP) begin
      violate("AWID and ARID values", $sformatf("ARID %0d", id));
    end
  endfunction

  // A partial strobe is only allowed on the last beat, and only as whole low words
  function automatic bit strobe_ok(logic [`ANM_STRB_W-1:0] strobe, logic last);
    if (strobe === '1) return 1'b1;
    if (!last || strobe === '0) return 1'b0;
    for (int word = 1; word < 8; word++) begin
      if (strobe === `ANM_STRB_W'((64'd1 << (4 * word)) - 1)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic void clear_transactions();
    reads.delete();
    writes.delete();
    early_beats.delete();
    responses.delete();
    hold_left = 0;
    hold_low.delete();
    hold_high.delete();
  endfunction

  // Oldest burst of its ID, so bursts of one ID return in order
  function automatic bit first_of_id(int index);
    for (int i = 0; i < index; i++) begin
      if (reads[i].id == reads[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int find_read(int unsigned serial);
    foreach (reads[i]) if (reads[i].serial == serial) return i;
    return -1;
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0 ||
          m_axi_rready !== 1'b0 || m_axi_bready !== 1'b0) begin
        violate("quiet in reset", $sformatf(
                "arvalid %b awvalid %b wvalid %b rready %b bready %b",
                m_axi_arvalid,
                m_axi_awvalid,
                m_axi_wvalid,
                m_axi_rready,
                m_axi_bready
                ));
      end
      clear_transactions();
      no_new_reads = 1'b0;
      arready_reg <= 1'b0;
      awready_reg <= 1'b0;
      wready_reg  <= 1'b0;
      rvalid_reg  <= 1'b0;
      bvalid_reg  <= 1'b0;
      ar_waiting  <= 1'b0;
      aw_waiting  <= 1'b0;
      w_waiting   <= 1'b0;
    end else begin
      cycles_out_of_reset <= cycles_out_of_reset + 1;
      serve();
    end
  end

  task automatic serve();
    bit ar_fire;
    bit aw_fire;
    bit w_fire;
    bit r_fire;
    bit b_fire;
    bit r_busy;
    bit b_busy;
    int index;
    int choices[$];
    write_beat_t beat;
    write_burst_t burst;
    longint unsigned due;

    if ($isunknown({m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready})) begin
      violate("no unknown values", "valid or ready unknown");
    end

    ar_fire = m_axi_arvalid && arready_reg;
    aw_fire = m_axi_awvalid && awready_reg;
    w_fire  = m_axi_wvalid && wready_reg;
    r_fire  = rvalid_reg && m_axi_rready;
    b_fire  = bvalid_reg && m_axi_bready;

    // Stalled transfers must wait unchanged
    if (ar_waiting && !m_axi_arvalid) violate("valid held until ready", "ARVALID dropped");
    if (ar_waiting && m_axi_arvalid && ar_payload !== ar_held) begin
      violate("payload stable while stalled", "AR payload changed");
    end
    if (aw_waiting && !m_axi_awvalid) violate("valid held until ready", "AWVALID dropped");
    if (aw_waiting && m_axi_awvalid && aw_payload !== aw_held) begin
      violate("payload stable while stalled", "AW payload changed");
    end
    if (w_waiting && !m_axi_wvalid) violate("valid held until ready", "WVALID dropped");
    if (w_waiting && m_axi_wvalid && w_payload !== w_held) begin
      violate("payload stable while stalled", "W payload changed");
    end
    ar_waiting <= m_axi_arvalid && !arready_reg;
    aw_waiting <= m_axi_awvalid && !awready_reg;
    w_waiting <= m_axi_wvalid && !wready_reg;
    ar_held <= ar_payload;
    aw_held <= aw_payload;
    w_held <= w_payload;

    // Address watch
    if (ar_fire && !watch_on_write && longint'(m_axi_araddr) >= watch_low &&
        longint'(m_axi_araddr) <= watch_high && (watch_id < 0 || watch_id == int'(m_axi_arid)))
    begin
      watch_hits++;
    end
    if (aw_fire && watch_on_write && longint'(m_axi_awaddr) >= watch_low &&
        longint'(m_axi_awaddr) <= watch_high) begin
      watch_hits++;
    end

    // No read burst may start once the block is known to unwind
    if (no_new_reads && m_axi_arvalid && !ar_waiting) begin
      new_reads_unwinding++;
      fail($sformatf("AXI read burst at %010h started while unwinding (cycle %0d)", m_axi_araddr,
                     cycle));
    end

    // Read address
    if (ar_fire) begin
      check_address("AR", m_axi_arid, m_axi_araddr, m_axi_arlen, m_axi_arsize, m_axi_arburst);
      if (reads.size() >= `ANM_MAX_OUTSTANDING) begin
        violate("at most 16 reads outstanding", $sformatf(
                "AR to %010h with %0d outstanding", m_axi_araddr, reads.size()));
      end
      reads.push_back('{next_serial, m_axi_arid, m_axi_araddr, int'(m_axi_arlen) + 1, 0,
                      cycle + longint'(read_latency) - 1 + slow_extra(m_axi_arid, m_axi_araddr),
                      response_for(1'b0, m_axi_arid, m_axi_araddr)});
      next_serial++;
      read_bursts++;
      read_bursts_of_id[m_axi_arid]++;
    end

    // Read data
    r_busy = rvalid_reg;
    if (r_fire && m_axi_rresp != `ANM_RESP_OKAY && first_error_read < 0) begin
      first_error_read = longint'(cycle);
    end
    if (b_fire && m_axi_bresp != `ANM_RESP_OKAY && first_error_write < 0) begin
      first_error_write = longint'(cycle);
    end
    if (r_fire) begin
      index = find_read(read_serial);
      read_beats++;
      reads[index].sent++;
      if (reads[index].sent == reads[index].beats) reads.delete(index);
      r_busy = 1'b0;
    end
    if (!r_busy) begin
      foreach (reads[i]) begin
        if (reads[i].due <= cycle && first_of_id(i) && (reorder || i == 0)) choices.push_back(i);
      end
      if (choices.size() > 0 && !stalled(r_stall)) begin
        index = choices[reorder?$urandom_range(choices.size()-1) : 0];
        read_serial = reads[index].serial;
        m_axi_rid <= reads[index].id;
        m_axi_rdata <= image.read((longint'(reads[index].addr) >> 5) + longint'(reads[index].sent));
        m_axi_rresp <= reads[index].resp;
        m_axi_rlast <= (reads[index].sent == reads[index].beats - 1);
        r_busy = 1'b1;
      end
    end
    rvalid_reg <= r_busy;

    // Write address and data; W beats may come ahead of their AW
    if (aw_fire) begin
      check_address("AW", m_axi_awid, m_axi_awaddr, m_axi_awlen, m_axi_awsize, m_axi_awburst);
      writes.push_back('{m_axi_awid, m_axi_awaddr, int'(m_axi_awlen) + 1, 0,
                       response_for(1'b1, m_axi_awid, m_axi_awaddr)});
      write_bursts++;
    end
    if (w_fire) begin
      early_beats.push_back('{m_axi_wdata, m_axi_wstrb, m_axi_wlast});
      write_beats++;
    end
    while (early_beats.size() > 0 && writes.size() > 0) begin
      beat  = early_beats.pop_front();
      burst = writes[0];
      if (beat.last !== (burst.taken == burst.beats - 1)) begin
        violate("WLAST at AWLEN", $sformatf(
                "beat %0d of %0d at %010h has WLAST %b",
                burst.taken + 1,
                burst.beats,
                burst.addr,
                beat.last
                ));
      end
      if (!strobe_ok(beat.strobe, burst.taken == burst.beats - 1)) begin
        violate("write strobes", $sformatf(
                "beat %0d of %0d at %010h has WSTRB %08h",
                burst.taken + 1,
                burst.beats,
                burst.addr,
                beat.strobe
                ));
      end
      if ($isunknown(beat.strobe))
        violate("no unknown values", $sformatf("WSTRB %08h", beat.strobe));

      // A write answered with an error leaves memory unchanged
      if (burst.resp == `ANM_RESP_OKAY) begin
        image.write((longint'(burst.addr) >> 5) + longint'(burst.taken), beat.data, beat.strobe);
      end
      burst.taken++;
      writes[0] = burst;
      if (burst.taken == burst.beats) begin
        due = cycle + longint'(write_latency) - 1;
        responses.push_back('{burst.id, burst.resp, due,
                              hold_left > 0 || held_address(burst.addr)});
        if (hold_left > 0) hold_left--;
        void'(writes.pop_front());
      end
    end

    // Write response
    b_busy = bvalid_reg;
    if (b_fire) begin
      void'(responses.pop_front());
      b_busy = 1'b0;
    end
    if (!b_busy && responses.size() > 0 && responses[0].due <= cycle && !responses[0].held &&
        !stalled(
            b_stall
        )) begin
      m_axi_bid   <= responses[0].id;
      m_axi_bresp <= responses[0].resp;
      b_busy = 1'b1;
    end
    bvalid_reg  <= b_busy;

    arready_reg <= !stalled(ar_stall);
    awready_reg <= !stalled(aw_stall);
    wready_reg  <= !stalled(w_stall);
  endtask

endmodule
