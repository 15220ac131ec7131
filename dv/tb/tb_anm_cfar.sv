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
    if (parse_error || !(words[1] inside {"R", "B"}) || !(resp inside {2, 3})) begin
      not_understood();
      return;
    end
    u_mem.add_error(words[1] == "B", low, high, 2'(resp), count);
  endtask

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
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
      "HOLDB": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error) not_understood();
        else u_mem.hold_responses(value);
      end
      "RELEASEB": u_mem.release_responses();
      "RESET": begin
        parse_error = words.size() != 2;
        value = arg_decimal(1);
        if (parse_error || value < 1) begin
          not_understood();
        end else begin
          rst_n <= 1'b0;
          wait_cycles(value);
          rst_n <= 1'b1;
        end
      end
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
