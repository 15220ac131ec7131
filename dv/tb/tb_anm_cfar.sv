// Top-level testbench: runs one case directory (mem.hex, apb.txt, expect.txt)

`timescale 1ns / 1ps

`include "anm_defs.vh"

`ifndef TB_MAX_RANGE
`define TB_MAX_RANGE `ANM_MAX_RANGE
`endif
`ifndef TB_MAX_DOPPLER
`define TB_MAX_DOPPLER `ANM_MAX_DOPPLER
`endif

module tb_anm_cfar
  import anm_tb_pkg::*;
#(
    parameter int MAX_RANGE   = `TB_MAX_RANGE,
    parameter int MAX_DOPPLER = `TB_MAX_DOPPLER
);

  localparam int START_RESET_CYCLES = 16;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  // 320 MHz
  always #1.5625 clk = ~clk;

  logic                       s_apb_psel;
  logic                       s_apb_penable;
  logic                       s_apb_pwrite;
  logic [`ANM_APB_ADDR_W-1:0] s_apb_paddr;
  logic [`ANM_APB_DATA_W-1:0] s_apb_pwdata;
  logic [                3:0] s_apb_pstrb;
  logic [                2:0] s_apb_pprot;
  logic [`ANM_APB_DATA_W-1:0] s_apb_prdata;
  logic                       s_apb_pready;
  logic                       s_apb_pslverr;

  logic                       m_axi_awvalid;
  logic                       m_axi_awready;
  logic [      `ANM_ID_W-1:0] m_axi_awid;
  logic [    `ANM_ADDR_W-1:0] m_axi_awaddr;
  logic [     `ANM_LEN_W-1:0] m_axi_awlen;
  logic [                2:0] m_axi_awsize;
  logic [                1:0] m_axi_awburst;
  logic [                3:0] m_axi_awcache;
  logic [                2:0] m_axi_awprot;
  logic                       m_axi_wvalid;
  logic                       m_axi_wready;
  logic [    `ANM_DATA_W-1:0] m_axi_wdata;
  logic [    `ANM_STRB_W-1:0] m_axi_wstrb;
  logic                       m_axi_wlast;
  logic                       m_axi_bvalid;
  logic                       m_axi_bready;
  logic [      `ANM_ID_W-1:0] m_axi_bid;
  logic [                1:0] m_axi_bresp;
  logic                       m_axi_arvalid;
  logic                       m_axi_arready;
  logic [      `ANM_ID_W-1:0] m_axi_arid;
  logic [    `ANM_ADDR_W-1:0] m_axi_araddr;
  logic [     `ANM_LEN_W-1:0] m_axi_arlen;
  logic [                2:0] m_axi_arsize;
  logic [                1:0] m_axi_arburst;
  logic [                3:0] m_axi_arcache;
  logic [                2:0] m_axi_arprot;
  logic                       m_axi_rvalid;
  logic                       m_axi_rready;
  logic [      `ANM_ID_W-1:0] m_axi_rid;
  logic [    `ANM_DATA_W-1:0] m_axi_rdata;
  logic [                1:0] m_axi_rresp;
  logic                       m_axi_rlast;
  logic                       irq;

  // Reset checks
  //
  // While rst_n is low, the handshake outputs must be low in every cycle, and
  // irq from the first rising edge in reset on. Once rst_n is high, no control
  // output may be unknown. We sample on the falling edge, where the block's
  // outputs and the testbench's requests have both settled.

  wire [5:0] reset_low_outputs = {
    s_apb_pready, m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, m_axi_bready, m_axi_rready
  };
  wire [7:0] control_outputs = {
    s_apb_pready,
    s_apb_pslverr,
    irq,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_arvalid,
    m_axi_bready,
    m_axi_rready
  };
  bit reset_edge_seen = 1'b0;
  longint unsigned reset_samples = 0;
  longint unsigned irq_reset_samples = 0;
  longint unsigned run_samples = 0;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  task automatic sample_control_outputs();
    if (rst_n === 1'b0) begin
      reset_samples++;
      if (reset_low_outputs !== 6'b0) begin
        fail($sformatf(
             "in reset: PREADY AWVALID WVALID ARVALID BREADY RREADY = %b, want all low",
             reset_low_outputs));
      end
      if (reset_edge_seen) begin
        irq_reset_samples++;
        if (irq !== 1'b0) fail($sformatf("in reset after a rising edge: irq = %b", irq));
      end
    end else if (rst_n === 1'b1) begin
      run_samples++;
      if ($isunknown(control_outputs)) begin
        fail($sformatf(
             "out of reset: PREADY PSLVERR irq AWVALID WVALID ARVALID BREADY RREADY = %b",
             control_outputs));
      end
    end
  endtask

  // The first sample falls ahead of the first rising edge, while every
  // register is still unknown. The change of clk at time 0 is a falling edge
  // only where clk starts unknown, so it is skipped.
  initial #1 sample_control_outputs();
  always @(negedge clk) if ($time > 0) sample_control_outputs();

  function automatic void tally_reset_checks();
    $display("reset checks: %0d cycles in reset (irq in %0d), %0d cycles out of reset",
             reset_samples, irq_reset_samples, run_samples);
    if (irq_reset_samples == 0 || run_samples == 0) fail("reset checks never sampled");
  endfunction

  // A netlist has no parameters
  anm_cfar
`ifndef TB_NETLIST
  #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER)
  )
`endif
  u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite (s_apb_pwrite),
      .s_apb_paddr  (s_apb_paddr),
      .s_apb_pwdata (s_apb_pwdata),
      .s_apb_pstrb  (s_apb_pstrb),
      .s_apb_pprot  (s_apb_pprot),
      .s_apb_prdata (s_apb_prdata),
      .s_apb_pready (s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .irq          (irq)
  );

  anm_apb_driver u_apb (
      .clk    (clk),
      .psel   (s_apb_psel),
      .penable(s_apb_penable),
      .pwrite (s_apb_pwrite),
      .paddr  (s_apb_paddr),
      .pwdata (s_apb_pwdata),
      .pstrb  (s_apb_pstrb),
      .pprot  (s_apb_pprot),
      .prdata (s_apb_prdata),
      .pready (s_apb_pready),
      .pslverr(s_apb_pslverr)
  );

  anm_axi_mem u_mem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast)
  );

  // Cycle count and watchdog

  longint unsigned cycle;
  longint unsigned watchdog = 64'd5_000_000;
  longint unsigned timer_start = 0;
  bit finished = 1'b0;
  anm_expect expected = new();
  string case_dir;
  int beat_count;
  int expect_count;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog && !finished) begin
      fail($sformatf("watchdog: test still running after %0d cycles", cycle));
      finish_test();
    end
  end

  function automatic void finish_test();
    int unsigned port_failures;
    finished = 1'b1;
    u_mem.tally();
    tally_reset_checks();

    // Count the failures of the bound port checkers, which print their own messages
    port_failures = 0;
`ifndef TB_NO_PORT_CHECKERS
    port_failures = u_dut.u_apb_chk.failures + u_dut.u_axi_chk.failures;
`endif
    if (port_failures != 0) fail($sformatf("%0d port checker assertions failed", port_failures));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "test failed");
    $finish;
  endfunction

  // Script operations

  words_t words;
  int line_number;
  string line_text;

  function automatic void not_understood();
    fail($sformatf("apb.txt line %0d not understood: %s", line_number, trim(line_text)));
  endfunction

  // Word i as hex that fits in width bits; parse_error is set otherwise
  function automatic longint unsigned arg_hex(int i, int width);
    logic [255:0] wide;
    if (i >= words.size()) begin
      parse_error = 1'b1;
      return 0;
    end
    wide = hex_value(words[i]);
    if (width < 256 && (wide >> width) != 0) parse_error = 1'b1;
    return wide[63:0];
  endfunction

  function automatic longint arg_decimal(int i);
    if (i >= words.size()) begin
      parse_error = 1'b1;
      return 0;
    end
    return decimal_value(words[i]);
  endfunction

  task automatic apb_write(bit want_error);
    longint unsigned addr;
    longint unsigned data;
    longint unsigned strobe;
    logic error;
    bit timed_out;

    strobe = 64'hF;

    parse_error = !(words.size() inside {3, 4});
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    data = arg_hex(2, `ANM_APB_DATA_W);
    if (words.size() == 4) strobe = arg_hex(3, 4);
    if (parse_error) begin
      not_understood();
      return;
    end
    u_apb.write(`ANM_APB_ADDR_W'(addr), `ANM_APB_DATA_W'(data), 4'(strobe), error, timed_out);
    if (timed_out) begin
      fail($sformatf("apb.txt line %0d: write to %04h never completed", line_number, addr));
      finish_test();
    end
    check(error === want_error, $sformatf(
          "apb.txt line %0d: write %04h = %08h (strobe %h) answered PSLVERR %b, want %b",
          line_number,
          addr,
          data,
          strobe,
          error,
          want_error
          ));
  endtask

  task automatic apb_read(bit want_error);
    longint unsigned addr;
    longint unsigned want;
    longint unsigned mask;
    logic [`ANM_APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;

    want = 0;
    mask = 0;

    parse_error = words.size() != (want_error ? 2 : 4);
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    if (!want_error) begin
      want = arg_hex(2, `ANM_APB_DATA_W);
      mask = arg_hex(3, `ANM_APB_DATA_W);
    end
    if (parse_error) begin
      not_understood();
      return;
    end
    u_apb.read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
    if (timed_out) begin
      fail($sformatf("apb.txt line %0d: read of %04h never completed", line_number, addr));
      finish_test();
    end
    if (want_error) begin
      check(error === 1'b1, $sformatf(
            "apb.txt line %0d: read %04h answered PSLVERR %b, want 1", line_number, addr, error));
    end else begin
      check(error === 1'b0 && (64'(data) & mask) === (want & mask), $sformatf(
            "apb.txt line %0d: read %04h = %08h PSLVERR %b, want %08h under mask %08h",
            line_number,
            addr,
            data,
            error,
            want,
            mask
            ));
    end
  endtask

  task automatic apb_poll();
    longint unsigned addr;
    longint unsigned want;
    longint unsigned mask;
    longint timeout;
    longint unsigned start;
    logic [`ANM_APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    bit matched;

    start = cycle;
    data = '0;
    error = 1'b0;
    matched = 1'b0;

    parse_error = words.size() != 5;
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    want = arg_hex(2, `ANM_APB_DATA_W);
    mask = arg_hex(3, `ANM_APB_DATA_W);
    timeout = arg_decimal(4);
    if (parse_error) begin
      not_understood();
      return;
    end
    while (!matched && cycle - start <= longint'(timeout)) begin
      u_apb.read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
      if (timed_out) begin
        fail($sformatf("apb.txt line %0d: read of %04h never completed", line_number, addr));
        finish_test();
      end
      matched = (error === 1'b0) && ((64'(data) & mask) === (want & mask));
    end
    check(matched, $sformatf(
          "apb.txt line %0d: %04h read %08h PSLVERR %b after %0d cycles, want %08h under mask %08h",
          line_number,
          addr,
          data,
          error,
          cycle - start,
          want,
          mask
          ));
  endtask

  task automatic wait_irq();
    longint level;
    longint timeout;
    longint waited;

    waited = 0;

    parse_error = words.size() != 3;
    level = arg_decimal(1);
    timeout = arg_decimal(2);
    if (parse_error || level > 1) begin
      not_understood();
      return;
    end
    while (irq !== 1'(level) && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    check(irq === 1'(level), $sformatf(
          "apb.txt line %0d: irq still %b after %0d cycles", line_number, irq, waited));
  endtask

  task automatic report_rate();
    longint samples;
    longint min_milli;
    longint unsigned cycles;
    real rate;

    cycles = cycle - timer_start;

    parse_error = words.size() != 4;
    samples = arg_decimal(2);
    min_milli = arg_decimal(3);
    if (parse_error) begin
      not_understood();
      return;
    end
    rate = (cycles == 0) ? 0.0 : real'(samples) / real'(cycles);
    $display("RATE %s %0.3f", words[1], rate);
    if (min_milli != 0) begin
      check(rate * 1000.0 >= real'(min_milli), $sformatf(
            "RATE %s is %0.3f samples a cycle over %0d cycles, below %0.3f",
            words[1],
            rate,
            cycles,
            real'(min_milli) / 1000.0
            ));
    end
  endtask

  task automatic inject_error();
    longint unsigned low;
    longint unsigned high;
    longint resp;
    longint count;

    parse_error = words.size() != 6;
    low = arg_hex(2, `ANM_ADDR_W);
    high = arg_hex(3, `ANM_ADDR_W);
    resp = arg_decimal(4);
    count = arg_decimal(5);
    if (parse_error || !(words[1] inside {"R", "B"}) || !(resp inside {1, 2, 3})) begin
      not_understood();
      return;
    end
    u_mem.add_error(words[1] == "B", low, high, 2'(resp), count);
  endtask

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
  endtask

  // Reset, with the outputs that must stay low checked in every reset cycle

  localparam realtime SETTLE = 0.5ns;

  function automatic void check_quiet_in_reset(string when, bit irq_too);
    check(s_apb_pready === 1'b0 && m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0 &&
              m_axi_arvalid === 1'b0 && m_axi_bready === 1'b0 && m_axi_rready === 1'b0 &&
              (!irq_too || irq === 1'b0),
          $sformatf(
          "apb.txt line %0d: %s: pready %b, AW %b, W %b, AR %b, B %b, R %b, irq %b",
          line_number,
          when,
          s_apb_pready,
          m_axi_awvalid,
          m_axi_wvalid,
          m_axi_arvalid,
          m_axi_bready,
          m_axi_rready,
          irq
          ));
  endfunction

  // Called just after a rising edge. Leaves rst_n rising at the last reset edge,
  // so an access started at once has its setup phase in the first cycle out
  // of reset. An access left hanging is dropped in the last reset cycle.
  task automatic reset_block(longint count, bit drop_access);
    rst_n <= 1'b0;
    #(SETTLE);
    check_quiet_in_reset("in the cycle reset is asserted", 1'b0);
    for (longint i = 0; i < count; i++) begin
      @(posedge clk);
      #(SETTLE);
      check_quiet_in_reset($sformatf("in reset cycle %0d", i + 1), 1'b1);
      if (drop_access && i == count - 2) u_apb.end_access();
    end
    @(posedge clk);
    rst_n <= 1'b1;
  endtask

  task automatic reset_line();
    longint value;
    parse_error = words.size() != 2;
    value = arg_decimal(1);
    if (parse_error || value < 1) begin
      not_understood();
      return;
    end
    // A reset of n cycles holds rst_n low over n rising edges
    reset_block(value - 1, 1'b0);
  endtask

  // RESETHOLD cycles addr wait: a read left in its access phase for wait
  // cycles, then abandoned by a reset
  task automatic reset_hold();
    longint value;
    longint unsigned addr;
    longint hold;
    parse_error = words.size() != 4;
    value = arg_decimal(1);
    addr = arg_hex(2, `ANM_APB_ADDR_W);
    hold = arg_decimal(3);
    if (parse_error || value < 3) begin
      not_understood();
      return;
    end
    u_apb.begin_access(1'b0, `ANM_APB_ADDR_W'(addr), '0);
    for (longint i = 0; i < hold; i++) begin
      @(posedge clk);
      #(SETTLE);
      check(s_apb_pready === 1'b0, $sformatf(
            "apb.txt line %0d: read of %04h answered in cycle %0d, before the reset", line_number,
            addr, i));
    end
    reset_block(value - 1, 1'b1);
  endtask

  // RESETAPB cycles R addr want mask, or RESETAPB cycles W addr data: the
  // access has its setup phase in the first cycle with rst_n high
  task automatic reset_then_access();
    longint value;
    longint unsigned addr;
    longint unsigned data;
    longint unsigned mask;
    logic [`ANM_APB_DATA_W-1:0] rdata;
    logic error;
    bit timed_out;
    bit is_write;

    is_write = words.size() > 2 && words[2] == "W";
    parse_error = words.size() != (is_write ? 5 : 6) || !(words[2] inside {"R", "W"});
    value = arg_decimal(1);
    addr = arg_hex(3, `ANM_APB_ADDR_W);
    data = arg_hex(4, `ANM_APB_DATA_W);
    mask = is_write ? 0 : arg_hex(5, `ANM_APB_DATA_W);
    if (parse_error || value < 1) begin
      not_understood();
      return;
    end
    reset_block(value - 1, 1'b0);
    if (is_write) begin
      u_apb.write(`ANM_APB_ADDR_W'(addr), `ANM_APB_DATA_W'(data), 4'hF, error, timed_out);
    end else begin
      u_apb.read(`ANM_APB_ADDR_W'(addr), rdata, error, timed_out);
    end
    check(!timed_out && error === 1'b0 && u_apb.last_waits == 0 &&
              (is_write || (64'(rdata) & mask) === (data & mask)),
          $sformatf(
          "apb.txt line %0d: first access after reset to %04h: data %08h PSLVERR %b, %0d waits",
          line_number,
          addr,
          rdata,
          error,
          u_apb.last_waits
          ));
  endtask

  // RLE addr mask max: a field that may be anything up to a bound
  task automatic read_at_most();
    longint unsigned addr;
    longint unsigned mask;
    longint unsigned limit;
    logic [`ANM_APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    parse_error = words.size() != 4;
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    mask = arg_hex(2, `ANM_APB_DATA_W);
    limit = arg_hex(3, `ANM_APB_DATA_W);
    if (parse_error) begin
      not_understood();
      return;
    end
    u_apb.read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
    check(!timed_out && error === 1'b0 && !$isunknown(data) && (64'(data) & mask) <= limit,
          $sformatf(
          "apb.txt line %0d: read %04h = %08h PSLVERR %b, want at most %0h under mask %08h",
          line_number,
          addr,
          data,
          error,
          limit,
          mask
          ));
  endtask

  // AXI traffic checks

  longint snap_reads;
  longint snap_writes;
  longint snap_reads_of_id[3];

  task automatic axi_quiet();
    longint value;
    parse_error = words.size() != 2;
    value = arg_decimal(1);
    if (parse_error) begin
      not_understood();
      return;
    end
    check(u_mem.pending() == 0, $sformatf(
          "apb.txt line %0d: %0d AXI transactions still open", line_number, u_mem.pending()));
    for (longint i = 0; i < value; i++) begin
      @(posedge clk);
      #(SETTLE);
      if (m_axi_arvalid !== 1'b0 || m_axi_awvalid !== 1'b0 || m_axi_wvalid !== 1'b0) begin
        fail($sformatf("apb.txt line %0d: AXI request %0d cycles after the result", line_number,
                       i + 1));
        break;
      end
    end
  endtask

  task automatic axi_new();
    longint max_reads;
    longint max_writes;
    parse_error = words.size() != 3;
    max_reads = arg_decimal(1);
    max_writes = arg_decimal(2);
    if (parse_error) begin
      not_understood();
      return;
    end
    check(longint'(u_mem.read_bursts) - snap_reads <= max_reads &&
              longint'(u_mem.write_bursts) - snap_writes <= max_writes,
          $sformatf(
          "apb.txt line %0d: %0d read and %0d write bursts since AXISNAP, want at most %0d and %0d",
          line_number,
          longint'(u_mem.read_bursts) - snap_reads,
          longint'(u_mem.write_bursts) - snap_writes,
          max_reads,
          max_writes
          ));
  endtask

  // AXICOUNT AR0|AR1|AR2|AW want: exactly this many bursts since AXISNAP
  task automatic axi_count();
    longint want;
    longint seen;
    parse_error = words.size() != 3;
    want = arg_decimal(2);
    if (parse_error || !(words[1] inside {"AR0", "AR1", "AR2", "AW"})) begin
      not_understood();
      return;
    end
    case (words[1])
      "AR0": seen = longint'(u_mem.read_bursts_of_id[0]) - snap_reads_of_id[0];
      "AR1": seen = longint'(u_mem.read_bursts_of_id[1]) - snap_reads_of_id[1];
      "AR2": seen = longint'(u_mem.read_bursts_of_id[2]) - snap_reads_of_id[2];
      default: seen = longint'(u_mem.write_bursts) - snap_writes;
    endcase
    check(seen == want, $sformatf(
          "apb.txt line %0d: %0d %s bursts since AXISNAP, want %0d", line_number, seen, words[1],
          want));
  endtask

  // CHECKFILE name: the beats and records of one more expect file in the case
  // folder, compared now without the stray-write check
  task automatic check_file();
    anm_expect part;
    parse_error = words.size() != 2;
    if (parse_error) begin
      not_understood();
      return;
    end
    part = new();
    if (part.load({case_dir, "/", words[1]}) < 0) return;
    part.compare(u_mem.image, $sformatf("CHECKFILE at apb.txt line %0d", line_number), 1'b0);
  endtask

  function automatic int read_id_of(string channel);
    case (channel)
      "AR0", "R0": return 0;
      "AR1", "R1": return 1;
      "AR2", "R2": return 2;
      default: return -1;
    endcase
  endfunction

  // WAITADDR AR|AR0|AR1|AR2|AW low high timeout [count]: wait for count
  // bursts (one by default) accepted in the range, of one read ID if given
  task automatic wait_address();
    longint unsigned low;
    longint unsigned high;
    longint timeout;
    longint waited;
    longint count;
    int read_id;
    parse_error = !(words.size() inside {5, 6});
    low = arg_hex(2, `ANM_ADDR_W);
    high = arg_hex(3, `ANM_ADDR_W);
    timeout = arg_decimal(4);
    count = (words.size() == 6) ? arg_decimal(5) : 1;
    if (parse_error || count < 1 || !(words[1] inside {"AR", "AR0", "AR1", "AR2", "AW"})) begin
      not_understood();
      return;
    end
    read_id = read_id_of(words[1]);
    u_mem.watch(words[1] == "AW", low, high, read_id);
    waited = 0;
    while (longint'(u_mem.watch_hits) < count && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    check(longint'(u_mem.watch_hits) >= count, $sformatf(
          "apb.txt line %0d: %0d of %0d %s bursts in %010h to %010h within %0d cycles",
          line_number, u_mem.watch_hits, count, words[1], low, high, timeout));
    @(posedge clk);
  endtask

  // HOLDBAT low high: responses of write bursts starting in the range are held
  // until RELEASEB
  task automatic hold_at_address();
    longint unsigned low;
    longint unsigned high;
    parse_error = words.size() != 3;
    low = arg_hex(1, `ANM_ADDR_W);
    high = arg_hex(2, `ANM_ADDR_W);
    if (parse_error) begin
      not_understood();
      return;
    end
    u_mem.hold_range(low, high);
  endtask

  // CYCLES name max [rows]: cycles since TIMER, at most max
  task automatic report_cycles();
    longint limit;
    longint rows;
    longint unsigned cycles;

    cycles = cycle - timer_start;

    parse_error = !(words.size() inside {3, 4});
    limit = arg_decimal(2);
    rows = (words.size() == 4) ? arg_decimal(3) : 0;
    if (parse_error || rows < 0) begin
      not_understood();
      return;
    end
    if (rows > 0) begin
      $display("CYCLES %s %0d, %0.1f a row over %0d rows, limit %0d", words[1], cycles,
               real'(cycles) / real'(rows), rows, limit);
    end else begin
      $display("CYCLES %s %0d, limit %0d", words[1], cycles, limit);
    end
    check(cycles <= longint'(limit), $sformatf(
          "apb.txt line %0d: CYCLES %s took %0d cycles, limit %0d", line_number, words[1], cycles,
          limit));
  endtask

  // PENDR low high want [id]: whether the model holds an open read in the range
  task automatic pending_read();
    longint unsigned low;
    longint unsigned high;
    longint want;
    longint read_id;
    bit open_read;
    parse_error = !(words.size() inside {4, 5});
    low = arg_hex(1, `ANM_ADDR_W);
    high = arg_hex(2, `ANM_ADDR_W);
    want = arg_decimal(3);
    read_id = (words.size() == 5) ? arg_decimal(4) : -1;
    if (parse_error) begin
      not_understood();
      return;
    end
    open_read = u_mem.pending_read_in(low, high, int'(read_id));
    check(open_read == 1'(want), $sformatf(
          "apb.txt line %0d: read pending in %010h to %010h is %b, want %0d", line_number, low,
          high, open_read, want));
  endtask

  // ERRAT R|R0|R1|R2|B low high resp skip count
  task automatic inject_error_at();
    longint unsigned low;
    longint unsigned high;
    longint resp;
    longint skip;
    longint count;
    int read_id;
    parse_error = words.size() != 7;
    low = arg_hex(2, `ANM_ADDR_W);
    high = arg_hex(3, `ANM_ADDR_W);
    resp = arg_decimal(4);
    skip = arg_decimal(5);
    count = arg_decimal(6);
    if (parse_error || !(words[1] inside {"R", "R0", "R1", "R2", "B"}) ||
        !(resp inside {1, 2, 3})) begin
      not_understood();
      return;
    end
    read_id = read_id_of(words[1]);
    u_mem.add_error_at(words[1] == "B", read_id, low, high, 2'(resp), skip, count);
  endtask

  // SLOWR low high extra [id]
  task automatic slow_reads();
    longint unsigned low;
    longint unsigned high;
    longint extra;
    longint read_id;
    parse_error = !(words.size() inside {4, 5});
    low = arg_hex(1, `ANM_ADDR_W);
    high = arg_hex(2, `ANM_ADDR_W);
    extra = arg_decimal(3);
    read_id = (words.size() == 5) ? arg_decimal(4) : -1;
    if (parse_error) begin
      not_understood();
      return;
    end
    u_mem.add_slow(low, high, extra, int'(read_id));
  endtask

  // Races against a result arriving. The irq flop rises one cycle after
  // IRQ_STATUS.JOB_END is set, which is the cycle the result entry is added,
  // so the edge of arrival is known from the port. A request whose access
  // phase ends at edge p judges the queues as they stood after edge p-1.

  longint irq_rise = -1;
  longint irq_fall = -1;
  bit irq_watch = 1'b0;

  always @(posedge clk) begin
    if (irq_watch) begin
      if (irq_rise < 0 && irq === 1'b1) irq_rise <= longint'(cycle);
      if (irq_rise >= 0 && irq_fall < 0 && irq === 1'b0) irq_fall <= longint'(cycle);
    end
  end

  // IRQLAT addr data: a register write, then the edge at which the irq flop
  // changes, which should be the next one
  longint irq_change = -1;
  logic irq_reference = 1'b0;
  bit irq_change_watch = 1'b0;

  always @(posedge clk) begin
    if (irq_change_watch && irq_change < 0 && irq !== irq_reference) irq_change <= longint'(cycle);
  end

  task automatic irq_latency();
    longint unsigned addr;
    longint unsigned data;
    logic error;
    bit timed_out;
    longint unsigned written;
    parse_error = words.size() != 3;
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    data = arg_hex(2, `ANM_APB_DATA_W);
    if (parse_error) begin
      not_understood();
      return;
    end
    irq_reference = irq;
    irq_change = -1;
    irq_change_watch = 1'b1;
    u_apb.write(`ANM_APB_ADDR_W'(addr), `ANM_APB_DATA_W'(data), 4'hF, error, timed_out);
    written = cycle;
    wait_cycles(6);
    irq_change_watch = 1'b0;
    check(!timed_out && error === 1'b0 && irq_change == longint'(written) + 1, $sformatf(
          "apb.txt line %0d: write %04h = %08h at edge %0d, irq left %b at edge %0d", line_number,
          addr, data, written, irq_reference, irq_change));
  endtask

  function automatic bit arm_irq_watch();
    irq_rise  = -1;
    irq_fall  = -1;
    irq_watch = 1'b1;
    if (irq !== 1'b0) begin
      fail($sformatf("apb.txt line %0d: irq is %b before the race", line_number, irq));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // RACE POP|PUSH|W1C|READ tries [addr want mask]: repeat the request back to
  // back until it takes effect (POP or PUSH accepted, the read matches, or for
  // W1C the irq has risen and one more write has followed)
  task automatic race();
    longint tries;
    longint unsigned addr;
    longint unsigned want;
    longint unsigned mask;
    longint unsigned edges[$];
    bit effects[$];
    logic [`ANM_APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    bit done;
    bit seen;
    bit hit;
    longint arrival;
    longint next_write;
    string kind;

    kind = (words.size() > 1) ? words[1] : "";
    parse_error = words.size() != ((kind == "READ") ? 6 : 3);
    tries = arg_decimal(2);
    if (kind == "READ") begin
      addr = arg_hex(3, `ANM_APB_ADDR_W);
      want = arg_hex(4, `ANM_APB_DATA_W);
      mask = arg_hex(5, `ANM_APB_DATA_W);
    end
    if (parse_error || !(kind inside {"POP", "PUSH", "W1C", "READ"})) begin
      not_understood();
      return;
    end
    if (kind != "PUSH" && !arm_irq_watch()) return;
    done = 1'b0;
    seen = 1'b0;
    for (longint i = 0; i < tries && !done; i++) begin
      case (kind)
        "POP":
        u_apb.write(`ANM_REG_CTRL, 32'h8, 4'hF, error, timed_out);
        "PUSH":
        u_apb.write(`ANM_REG_CTRL, 32'h1, 4'hF, error, timed_out);
        "W1C":
        u_apb.write(`ANM_REG_IRQ_STATUS, 32'h1, 4'hF, error, timed_out);
        default: u_apb.read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
      endcase
      if (timed_out) begin
        fail($sformatf("apb.txt line %0d: request never completed", line_number));
        finish_test();
      end
      edges.push_back(cycle);
      case (kind)
        "POP", "PUSH": effects.push_back(error === 1'b0);
        "W1C": begin
          check(error === 1'b0, $sformatf(
                "apb.txt line %0d: IRQ_STATUS write answered PSLVERR", line_number));
          effects.push_back(1'b0);
        end
        default:
        effects.push_back(error === 1'b0 && (64'(data) & mask) === (want & mask));
      endcase
      done = effects[$];
      if (kind == "W1C") begin
        done = seen;
        seen = seen || irq === 1'b1 || irq_rise >= 0;
      end
    end
    check(done, $sformatf(
          "apb.txt line %0d: RACE %s took no effect in %0d tries", line_number, kind, tries));
    if (kind == "PUSH") begin
      $display("RACE PUSH accepted after %0d refused (the start cycle is not visible at the ports)",
               edges.size() - 1);
      return;
    end
    wait_cycles(4);
    irq_watch = 1'b0;
    if (irq_rise < 0) begin
      fail($sformatf("apb.txt line %0d: RACE %s: irq never rose", line_number, kind));
      return;
    end
    arrival = irq_rise - 1;
    hit = 1'b0;
    next_write = -1;
    foreach (edges[i]) begin
      if (longint'(edges[i]) == arrival) hit = 1'b1;
      if (next_write < 0 && longint'(edges[i]) > arrival) next_write = longint'(edges[i]);
      if (kind != "W1C") begin
        check(effects[i] == (longint'(edges[i]) > arrival), $sformatf(
              "apb.txt line %0d: RACE %s at edge %0d took effect %b, result arrived at edge %0d",
              line_number,
              kind,
              edges[i],
              effects[i],
              arrival
              ));
      end
    end
    if (kind == "W1C") begin
      // JOB_END is set from the arrival edge until the first write after it
      check(next_write > 0 && irq_fall == next_write + 1, $sformatf(
            "apb.txt line %0d: RACE W1C: set at edge %0d, cleared at edge %0d, irq fell at %0d",
            line_number,
            arrival,
            next_write,
            irq_fall
            ));
    end
    $display("RACE %s result at edge %0d, requests at edges %0d to %0d, same cycle %s", kind,
             arrival, edges[0], edges[$], hit ? "hit" : "missed");
  endtask

  // Requests that meet a sequencer event

  // PUSHRACE tries: PUSH repeated back to back on a full job queue until one
  // is accepted, while the running job ends. Its result arrives at edge a and
  // irq rises at a+1. The head job can start in cycle a+1 at the earliest, and
  // a PUSH in its start cycle judges the queue as it stood before, so every
  // PUSH up to edge a+1 must be refused.
  task automatic push_race();
    longint tries;
    longint unsigned edges[$];
    logic error;
    bit timed_out;
    bit accepted;
    bit hit;
    longint start;

    parse_error = words.size() != 2;
    tries = arg_decimal(1);
    if (parse_error) begin
      not_understood();
      return;
    end
    if (!arm_irq_watch()) return;
    accepted = 1'b0;
    for (longint i = 0; i < tries && !accepted; i++) begin
      u_apb.write(`ANM_REG_CTRL, 32'h1, 4'hF, error, timed_out);
      if (timed_out) begin
        fail($sformatf("apb.txt line %0d: PUSH never completed", line_number));
        finish_test();
      end
      edges.push_back(cycle);
      check(!$isunknown(error), $sformatf(
            "apb.txt line %0d: PUSH at edge %0d answered PSLVERR %b", line_number, cycle, error));
      accepted = (error === 1'b0);
    end
    wait_cycles(4);
    irq_watch = 1'b0;
    check(accepted, $sformatf(
          "apb.txt line %0d: PUSHRACE not accepted in %0d tries", line_number, tries));
    if (irq_rise < 0) begin
      fail($sformatf("apb.txt line %0d: PUSHRACE: irq never rose", line_number));
      return;
    end
    start = irq_rise;
    hit   = 1'b0;
    foreach (edges[i]) if (longint'(edges[i]) == start) hit = 1'b1;
    check(longint'(edges[0]) < start && longint'(edges[$]) > start, $sformatf(
          "apb.txt line %0d: PUSHRACE from edge %0d, accepted at edge %0d, result at edge %0d",
          line_number,
          edges[0],
          edges[$],
          start - 1
          ));
    $display("PUSHRACE result at edge %0d, %0d refused, accepted at edge %0d, start cycle %s",
             start - 1, edges.size() - 1, edges[$], hit ? "hit" : "missed");
  endtask

  // IF addr want mask first second: read a register, then run the next first
  // lines of the script and skip the second lines after them when the read
  // matches, or skip the first lines and run the second ones when it does not.
  // It picks the checks of one outcome where the specification allows two.
  int skip_first = 0;
  int skip_last = -1;

  task automatic branch();
    longint unsigned addr;
    longint unsigned want;
    longint unsigned mask;
    longint first_lines;
    longint second_lines;
    logic [`ANM_APB_DATA_W-1:0] data;
    logic error;
    bit timed_out;
    bit matched;

    parse_error = words.size() != 6;
    addr = arg_hex(1, `ANM_APB_ADDR_W);
    want = arg_hex(2, `ANM_APB_DATA_W);
    mask = arg_hex(3, `ANM_APB_DATA_W);
    first_lines = arg_decimal(4);
    second_lines = arg_decimal(5);
    if (parse_error || first_lines < 0 || second_lines < 0) begin
      not_understood();
      return;
    end
    u_apb.read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
    check(!timed_out && error === 1'b0 && !$isunknown(data), $sformatf(
          "apb.txt line %0d: IF read %04h = %08h PSLVERR %b", line_number, addr, data, error));
    matched = (64'(data) & mask) === (want & mask);
    if (matched) begin
      skip_first = line_number + int'(first_lines) + 1;
      skip_last  = line_number + int'(first_lines + second_lines);
    end else begin
      skip_first = line_number + 1;
      skip_last  = line_number + int'(first_lines);
    end
    $display("IF at apb.txt line %0d: %04h = %08h, %s lines run", line_number, addr, data,
             matched ? "first" : "second");
  endtask

  task automatic run_line();
    longint value;
    string  text;

    case (words[0])
      "CFG": begin
        parse_error = words.size() != 3;
        value = arg_decimal(2);
        if (parse_error) begin
          not_understood();
        end else if (words[1] == "watchdog") begin
          watchdog = value;
        end else if (!u_mem.configure(words[1], value)) begin
          fail($sformatf("apb.txt line %0d: unknown setting %s", line_number, words[1]));
        end
      end
      "W": apb_write(1'b0);
      "WE": apb_write(1'b1);
      "R": apb_read(1'b0);
      "RE": apb_read(1'b1);
      "POLL": apb_poll();
      "WAITIRQ": wait_irq();
      "DELAY": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else wait_cycles(value);
      end
      "ERR": inject_error();
      "ERRAT": inject_error_at();
      "SLOWR": slow_reads();
      "NOERR": u_mem.clear_rules();
      "WAITADDR": wait_address();
      "PENDR": pending_read();
      "AXISNAP": begin
        snap_reads  = longint'(u_mem.read_bursts);
        snap_writes = longint'(u_mem.write_bursts);
        foreach (snap_reads_of_id[i]) snap_reads_of_id[i] = longint'(u_mem.read_bursts_of_id[i]);
      end
      "AXINEW": axi_new();
      "AXICOUNT": axi_count();
      "CHECKFILE": check_file();
      "QUIET": axi_quiet();
      "NOAR": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else u_mem.forbid_reads(value != 0);
      end
      "WAITS": begin
        parse_error = words.size() != 3;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else
          check(longint'(u_apb.last_waits) >= value &&
                    longint'(u_apb.last_waits) <= arg_decimal(2), $sformatf(
                "apb.txt line %0d: last access took %0d wait states", line_number,
                u_apb.last_waits));
      end
      "RACE": race();
      "PUSHRACE": push_race();
      "IF": branch();
      "RELEASEALL": u_mem.release_all();
      "ERRMARK": u_mem.mark_errors();
      "SAMECYCLE":
      check(u_mem.first_error_read >= 0 && u_mem.first_error_read == u_mem.first_error_write,
            $sformatf(
            "apb.txt line %0d: first error read beat taken in cycle %0d, error response in %0d",
            line_number,
            u_mem.first_error_read,
            u_mem.first_error_write
            ));
      "IRQLAT": irq_latency();
      "RLE": read_at_most();
      "ERRBURSTS": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else
          check(longint'(u_mem.error_bursts) >= value, $sformatf(
                "apb.txt line %0d: %0d error responses given, want at least %0d", line_number,
                u_mem.error_bursts, value));
      end
      "RESETHOLD": reset_hold();
      "RESETAPB": reset_then_access();
      "HOLDB": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else u_mem.hold_responses(value);
      end
      "RELEASEB": u_mem.release_responses();
      "HOLDBAT": hold_at_address();
      "CYCLES": report_cycles();
      "RESET": reset_line();
      "TIMER": timer_start = cycle;
      "RATE": report_rate();
      "CHECK": expected.compare(u_mem.image, $sformatf("CHECK at apb.txt line %0d", line_number));
      "MARK": begin
        text = trim(line_text);
        text = (text.len() > 5) ? text.substr(5, text.len() - 1) : "";
        $display("MARK %s (cycle %0d)", text, cycle);
      end
      default: fail($sformatf("apb.txt line %0d: unknown operation %s", line_number, words[0]));
    endcase
  endtask

  task automatic run_script(string path);
    int fd;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return;
    end
    line_number = 0;
    while ($fgets(
        line_text, fd
    ) != 0) begin
      line_number++;
      words = split(line_text);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (line_number >= skip_first && line_number <= skip_last) continue;
      run_line();
    end
    $fclose(fd);
  endtask

  initial begin
    cycle = 0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR given");
      finish_test();
    end
    $display("case %s, MAX_RANGE %0d, MAX_DOPPLER %0d", case_dir, MAX_RANGE, MAX_DOPPLER);
    beat_count   = u_mem.image.load_hex({case_dir, "/mem.hex"});
    expect_count = expected.load({case_dir, "/expect.txt"});
    if (beat_count < 0 || expect_count < 0) finish_test();
    $display("mem.hex %0d beats, expect.txt %0d beats", beat_count, expect_count);

    // Start in reset
    repeat (START_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    run_script({case_dir, "/apb.txt"});
    expected.compare(u_mem.image, "end of test");
    finish_test();
  end

endmodule
