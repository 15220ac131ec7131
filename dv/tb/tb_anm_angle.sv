// Angle block testbench: runs one case directory (mem.hex, apb.txt, expect.txt)

`timescale 1ns / 1ps

`include "anm_angle_defs.vh"

// With TB_CHAIN the CFAR block runs beside the angle block on one memory
// image, and script lines that start with C go to the CFAR block.
`ifndef TB_ANGLE_TOP
`define TB_ANGLE_TOP tb_anm_angle
`endif

module `TB_ANGLE_TOP
  import anm_tb_pkg::*;
;

  localparam int START_RESET_CYCLES = 16;
  localparam int MAX_JOBS = 16;
  localparam int SNAP_BEATS = 24;
  localparam longint unsigned SNAP_BYTES = 768;
  localparam longint unsigned RECORD_BYTES = 32;
  localparam int CWORD1_SNR_LSB = 192;

  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  // 320 MHz
  always #1.5625 clk = ~clk;

  logic s_apb_psel;
  logic s_apb_penable;
  logic s_apb_pwrite;
  logic [`ANM_APB_ADDR_W-1:0] s_apb_paddr;
  logic [`ANM_APB_DATA_W-1:0] s_apb_pwdata;
  logic [3:0] s_apb_pstrb;
  logic [2:0] s_apb_pprot;
  logic [`ANM_APB_DATA_W-1:0] s_apb_prdata;
  logic s_apb_pready;
  logic s_apb_pslverr;

  logic m_axi_awvalid;
  logic m_axi_awready;
  logic [`ANM_ID_W-1:0] m_axi_awid;
  logic [`ANM_ADDR_W-1:0] m_axi_awaddr;
  logic [`ANM_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [`ANM_DATA_W-1:0] m_axi_wdata;
  logic [`ANM_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic [`ANM_ID_W-1:0] m_axi_bid;
  logic [1:0] m_axi_bresp;
  logic m_axi_arvalid;
  logic m_axi_arready;
  logic [`ANM_ID_W-1:0] m_axi_arid;
  logic [`ANM_ADDR_W-1:0] m_axi_araddr;
  logic [`ANM_LEN_W-1:0] m_axi_arlen;
  logic [2:0] m_axi_arsize;
  logic [1:0] m_axi_arburst;
  logic [3:0] m_axi_arcache;
  logic [2:0] m_axi_arprot;
  logic m_axi_rvalid;
  logic m_axi_rready;
  logic [`ANM_ID_W-1:0] m_axi_rid;
  logic [`ANM_DATA_W-1:0] m_axi_rdata;
  logic [1:0] m_axi_rresp;
  logic m_axi_rlast;
  logic irq;

  // Reset checks
  //
  // While rst_n is low the handshake outputs must be low in every cycle, and
  // irq from the first rising edge in reset on. Once rst_n is high no control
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
             reset_low_outputs
             ));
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
             control_outputs
             ));
      end
    end
  endtask

  initial #1 sample_control_outputs();
  always @(negedge clk) if ($time > 0) sample_control_outputs();

  function automatic void tally_reset_checks();
    $display("reset checks: %0d cycles in reset (irq in %0d), %0d cycles out of reset",
             reset_samples, irq_reset_samples, run_samples);
    if (irq_reset_samples == 0 || run_samples == 0) fail("reset checks never sampled");
  endfunction

  anm_angle u_dut (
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

`ifdef TB_CHAIN
`ifndef TB_MAX_RANGE
  `define TB_MAX_RANGE `ANM_MAX_RANGE
`endif
`ifndef TB_MAX_DOPPLER
  `define TB_MAX_DOPPLER `ANM_MAX_DOPPLER
`endif

  // CFAR block
  logic                       c_apb_psel;
  logic                       c_apb_penable;
  logic                       c_apb_pwrite;
  logic [`ANM_APB_ADDR_W-1:0] c_apb_paddr;
  logic [`ANM_APB_DATA_W-1:0] c_apb_pwdata;
  logic [                3:0] c_apb_pstrb;
  logic [                2:0] c_apb_pprot;
  logic [`ANM_APB_DATA_W-1:0] c_apb_prdata;
  logic                       c_apb_pready;
  logic                       c_apb_pslverr;
  logic                       c_awvalid;
  logic                       c_awready;
  logic [      `ANM_ID_W-1:0] c_awid;
  logic [    `ANM_ADDR_W-1:0] c_awaddr;
  logic [     `ANM_LEN_W-1:0] c_awlen;
  logic [                2:0] c_awsize;
  logic [                1:0] c_awburst;
  logic [                3:0] c_awcache;
  logic [                2:0] c_awprot;
  logic                       c_wvalid;
  logic                       c_wready;
  logic [    `ANM_DATA_W-1:0] c_wdata;
  logic [    `ANM_STRB_W-1:0] c_wstrb;
  logic                       c_wlast;
  logic                       c_bvalid;
  logic                       c_bready;
  logic [      `ANM_ID_W-1:0] c_bid;
  logic [                1:0] c_bresp;
  logic                       c_arvalid;
  logic                       c_arready;
  logic [      `ANM_ID_W-1:0] c_arid;
  logic [    `ANM_ADDR_W-1:0] c_araddr;
  logic [     `ANM_LEN_W-1:0] c_arlen;
  logic [                2:0] c_arsize;
  logic [                1:0] c_arburst;
  logic [                3:0] c_arcache;
  logic [                2:0] c_arprot;
  logic                       c_rvalid;
  logic                       c_rready;
  logic [      `ANM_ID_W-1:0] c_rid;
  logic [    `ANM_DATA_W-1:0] c_rdata;
  logic [                1:0] c_rresp;
  logic                       c_rlast;
  logic                       c_irq;

  anm_cfar #(
      .MAX_RANGE  (`TB_MAX_RANGE),
      .MAX_DOPPLER(`TB_MAX_DOPPLER)
  ) u_cfar (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_apb_psel   (c_apb_psel),
      .s_apb_penable(c_apb_penable),
      .s_apb_pwrite (c_apb_pwrite),
      .s_apb_paddr  (c_apb_paddr),
      .s_apb_pwdata (c_apb_pwdata),
      .s_apb_pstrb  (c_apb_pstrb),
      .s_apb_pprot  (c_apb_pprot),
      .s_apb_prdata (c_apb_prdata),
      .s_apb_pready (c_apb_pready),
      .s_apb_pslverr(c_apb_pslverr),
      .m_axi_awvalid(c_awvalid),
      .m_axi_awready(c_awready),
      .m_axi_awid   (c_awid),
      .m_axi_awaddr (c_awaddr),
      .m_axi_awlen  (c_awlen),
      .m_axi_awsize (c_awsize),
      .m_axi_awburst(c_awburst),
      .m_axi_awcache(c_awcache),
      .m_axi_awprot (c_awprot),
      .m_axi_wvalid (c_wvalid),
      .m_axi_wready (c_wready),
      .m_axi_wdata  (c_wdata),
      .m_axi_wstrb  (c_wstrb),
      .m_axi_wlast  (c_wlast),
      .m_axi_bvalid (c_bvalid),
      .m_axi_bready (c_bready),
      .m_axi_bid    (c_bid),
      .m_axi_bresp  (c_bresp),
      .m_axi_arvalid(c_arvalid),
      .m_axi_arready(c_arready),
      .m_axi_arid   (c_arid),
      .m_axi_araddr (c_araddr),
      .m_axi_arlen  (c_arlen),
      .m_axi_arsize (c_arsize),
      .m_axi_arburst(c_arburst),
      .m_axi_arcache(c_arcache),
      .m_axi_arprot (c_arprot),
      .m_axi_rvalid (c_rvalid),
      .m_axi_rready (c_rready),
      .m_axi_rid    (c_rid),
      .m_axi_rdata  (c_rdata),
      .m_axi_rresp  (c_rresp),
      .m_axi_rlast  (c_rlast),
      .irq          (c_irq)
  );

  anm_apb_driver u_capb (
      .clk    (clk),
      .psel   (c_apb_psel),
      .penable(c_apb_penable),
      .pwrite (c_apb_pwrite),
      .paddr  (c_apb_paddr),
      .pwdata (c_apb_pwdata),
      .pstrb  (c_apb_pstrb),
      .pprot  (c_apb_pprot),
      .prdata (c_apb_prdata),
      .pready (c_apb_pready),
      .pslverr(c_apb_pslverr)
  );

  // The CFAR block's own port on the memory image the angle block reads
  anm_axi_mem u_cmem (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awvalid(c_awvalid),
      .m_axi_awready(c_awready),
      .m_axi_awid   (c_awid),
      .m_axi_awaddr (c_awaddr),
      .m_axi_awlen  (c_awlen),
      .m_axi_awsize (c_awsize),
      .m_axi_awburst(c_awburst),
      .m_axi_awcache(c_awcache),
      .m_axi_awprot (c_awprot),
      .m_axi_wvalid (c_wvalid),
      .m_axi_wready (c_wready),
      .m_axi_wdata  (c_wdata),
      .m_axi_wstrb  (c_wstrb),
      .m_axi_wlast  (c_wlast),
      .m_axi_bvalid (c_bvalid),
      .m_axi_bready (c_bready),
      .m_axi_bid    (c_bid),
      .m_axi_bresp  (c_bresp),
      .m_axi_arvalid(c_arvalid),
      .m_axi_arready(c_arready),
      .m_axi_arid   (c_arid),
      .m_axi_araddr (c_araddr),
      .m_axi_arlen  (c_arlen),
      .m_axi_arsize (c_arsize),
      .m_axi_arburst(c_arburst),
      .m_axi_arcache(c_arcache),
      .m_axi_arprot (c_arprot),
      .m_axi_rvalid (c_rvalid),
      .m_axi_rready (c_rready),
      .m_axi_rid    (c_rid),
      .m_axi_rdata  (c_rdata),
      .m_axi_rresp  (c_rresp),
      .m_axi_rlast  (c_rlast)
  );
`endif

  // Script lines for the CFAR block set this while they run
  bit on_cfar = 1'b0;

  task automatic bus_write(input logic [`ANM_APB_ADDR_W-1:0] addr,
                           input logic [`ANM_APB_DATA_W-1:0] data, input logic [3:0] strobe,
                           output logic error, output bit timed_out);
`ifdef TB_CHAIN
    if (on_cfar) begin
      u_capb.write(addr, data, strobe, error, timed_out);
      return;
    end
`endif
    u_apb.write(addr, data, strobe, error, timed_out);
  endtask

  task automatic bus_read(input logic [`ANM_APB_ADDR_W-1:0] addr,
                          output logic [`ANM_APB_DATA_W-1:0] data, output logic error,
                          output bit timed_out);
`ifdef TB_CHAIN
    if (on_cfar) begin
      u_capb.read(addr, data, error, timed_out);
      return;
    end
`endif
    u_apb.read(addr, data, error, timed_out);
  endtask

  function automatic logic irq_line();
`ifdef TB_CHAIN
    if (on_cfar) return c_irq;
`endif
    return irq;
  endfunction

  // Cycle count and watchdog

  longint unsigned cycle;
  longint unsigned watchdog = 64'd5_000_000;
  longint unsigned timer_start = 0;
  bit finished = 1'b0;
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

  // Jobs
  //
  // A JOB line of the script names a job's regions. The monitor below ties
  // every burst to the job whose region holds its address, and JOBCHECK
  // compares the job's records and traffic once its result is at the head.

  int job_total = 0;
  string job_name[MAX_JOBS];
  longint unsigned job_tag[MAX_JOBS];
  longint unsigned job_rbase[MAX_JOBS];
  longint unsigned job_sbase[MAX_JOBS];
  longint unsigned job_abase[MAX_JOBS];
  int job_count[MAX_JOBS];
  int job_looks[MAX_JOBS];
  bit job_live[MAX_JOBS];
  int job_last_record[MAX_JOBS];
  longint job_last_snapshot[MAX_JOBS];
  int job_last_write[MAX_JOBS];
  int job_open_reads[MAX_JOBS];
  int job_open_writes[MAX_JOBS];
  int job_records_seen[MAX_JOBS];
  logic [31:0] job_grid[MAX_JOBS];
  logic [31:0] job_ctrl[MAX_JOBS];

  // Staging registers as the script last wrote them
  logic [31:0] staged_ctrl = '0;
  logic [31:0] staged_grid = '0;

  // Expected angle records and the traffic seen, keyed by beat address
  logic [255:0] expect_records[longint unsigned];
  int read_beats_at[longint unsigned];
  int writes_at[longint unsigned];
  bit record_arrived[longint unsigned];

  function automatic int job_index(string name);
    for (int i = 0; i < job_total; i++) if (job_name[i] == name) return i;
    return -1;
  endfunction

  // Job of a burst: 0 for the record region, 1 snapshots, 2 angle records
  function automatic int job_of(longint unsigned addr, int region);
    longint unsigned base;
    longint unsigned size;
    for (int i = 0; i < job_total; i++) begin
      case (region)
        0: begin
          base = job_rbase[i];
          size = RECORD_BYTES * longint'(job_count[i]);
        end
        1: begin
          base = job_sbase[i];
          size = SNAP_BYTES * longint'(job_count[i]) * longint'(job_looks[i]);
        end
        default: begin
          base = job_abase[i];
          size = RECORD_BYTES * longint'(job_count[i]);
        end
      endcase
      if (addr >= base && addr < base + size) return i;
    end
    return -1;
  endfunction

  // AXI monitor

  longint unsigned ar0_open[$];
  longint unsigned ar1_open[$];
  int ar1_job[$];
  int aw_job[$];
  int b_job[$];
  logic [255:0] w_data[$];
  int w_job_pending[$];
  int unsigned read_bursts_seen[2];
  int unsigned write_bursts_seen;

  // Cover samples, one pulse per angle record beat taken
  logic cover_beat = 1'b0;
  logic [2:0] cover_na = '0;
  logic [2:0] cover_ne = '0;
  logic cover_bank = 1'b0;
  logic cover_comp = 1'b0;
  logic cover_empty = 1'b0;
  logic cover_valid1 = 1'b0;
  logic cover_valid2 = 1'b0;
  logic [3:0] cover_looks = '0;

  function automatic void monitor_reset();
    ar0_open.delete();
    ar1_open.delete();
    ar1_job.delete();
    aw_job.delete();
    b_job.delete();
    w_data.delete();
    w_job_pending.delete();
    for (int i = 0; i < job_total; i++) begin
      job_open_reads[i]  = 0;
      job_open_writes[i] = 0;
    end
  endfunction

  function automatic void on_read_address(logic [3:0] id, longint unsigned addr, int beats);
    int index;
    int j;
    longint unsigned base;
    if (m_axi_arcache !== 4'b0011 || m_axi_arprot !== 3'b000) begin
      fail($sformatf(
           "AR %010h: ARCACHE %b ARPROT %b, want 0011 and 000", addr, m_axi_arcache, m_axi_arprot));
    end
    if (id == 4'd0) begin
      index = job_of(addr, 0);
      ar0_open.push_back(addr);
      if (index < 0) begin
        fail($sformatf("record read at %010h outside every job's records", addr));
        return;
      end
      job_open_reads[index]++;
      j = int'((addr - job_rbase[index]) / RECORD_BYTES);
      if (beats != 1) fail($sformatf("record read at %010h of %0d beats", addr, beats));
      if (j <= job_last_record[index]) begin
        fail($sformatf(
             "job %s: record %0d read after record %0d", job_name[index], j, job_last_record[index]
             ));
      end
      job_last_record[index] = j;
    end else if (id == 4'd1) begin
      index = job_of(addr, 1);
      ar1_open.push_back(addr);
      ar1_job.push_back(index);
      if (index < 0) begin
        fail($sformatf("snapshot read at %010h outside every job's snapshots", addr));
        return;
      end
      job_open_reads[index]++;
      base = job_sbase[index];
      j = int'((addr - base) / (SNAP_BYTES * longint'(job_looks[index])));
      if (longint'(addr) < job_last_snapshot[index]) begin
        fail($sformatf(
             "job %s: snapshot burst %010h after one at %010h",
             job_name[index],
             addr,
             job_last_snapshot[index]
             ));
      end
      job_last_snapshot[index] = longint'(addr);
      if (!record_arrived.exists(job_rbase[index] + RECORD_BYTES * longint'(j))) begin
        fail(
            $sformatf(
            "job %s: snapshot of record %0d read before its record beat arrived", job_name[index], j
            ));
      end
    end else begin
      fail($sformatf("read at %010h with ARID %0d", addr, id));
      return;
    end
    for (int b = 0; b < beats; b++) begin
      if (read_beats_at.exists(addr + 32 * b)) read_beats_at[addr+32*b]++;
      else read_beats_at[addr+32*b] = 1;
    end
  endfunction

  function automatic void on_write_address(longint unsigned addr);
    int index;
    int j;
    if (m_axi_awlen !== 8'd0 || m_axi_awcache !== 4'b0011 || m_axi_awprot !== 3'b000) begin
      fail($sformatf(
           "AW %010h: AWLEN %0d AWCACHE %b AWPROT %b, want 0, 0011 and 000",
           addr,
           m_axi_awlen,
           m_axi_awcache,
           m_axi_awprot
           ));
    end
    index = job_of(addr, 2);
    aw_job.push_back(index);
    b_job.push_back(index);
    if (writes_at.exists(addr)) writes_at[addr]++;
    else writes_at[addr] = 1;
    if (index < 0) begin
      fail($sformatf("write at %010h outside every job's angle records", addr));
      return;
    end
    job_open_writes[index]++;
    j = int'((addr - job_abase[index]) / RECORD_BYTES);
    if (j <= job_last_write[index]) begin
      fail($sformatf(
           "job %s: angle record %0d written after record %0d",
           job_name[index],
           j,
           job_last_write[index]
           ));
    end
    job_last_write[index] = j;
  endfunction

  // A W beat and its AW are paired in order, as the memory model pairs them
  function automatic void pair_write_beats();
    int index;
    logic [255:0] data;
    while (w_data.size() > 0 && aw_job.size() > 0) begin
      data  = w_data.pop_front();
      index = aw_job.pop_front();
      if (index >= 0) begin
        job_records_seen[index]++;
        cover_beat   <= 1'b1;
        cover_na     <= job_grid[index][2:0];
        cover_ne     <= job_grid[index][6:4];
        cover_bank   <= job_ctrl[index][25];
        cover_comp   <= job_ctrl[index][26];
        cover_empty  <= data[4];
        cover_valid1 <= data[5];
        cover_valid2 <= data[6];
        cover_looks  <= data[3:0];
      end
    end
  endfunction

  always @(posedge clk) begin
    cover_beat <= 1'b0;
    if (rst_n !== 1'b1) begin
      monitor_reset();
    end else begin
      if (m_axi_arvalid === 1'b1 && m_axi_arready === 1'b1) begin
        if (m_axi_arid <= 4'd1) read_bursts_seen[m_axi_arid[0]]++;
        on_read_address(m_axi_arid, longint'(m_axi_araddr), int'(m_axi_arlen) + 1);
      end
      if (m_axi_rvalid === 1'b1 && m_axi_rready === 1'b1 && m_axi_rlast === 1'b1) begin
        if (m_axi_rid == 4'd0 && ar0_open.size() > 0) begin
          if (m_axi_rresp == `ANM_RESP_OKAY) record_arrived[ar0_open[0]] = 1'b1;
          if (job_of(ar0_open[0], 0) >= 0) job_open_reads[job_of(ar0_open[0], 0)]--;
          void'(ar0_open.pop_front());
        end else if (m_axi_rid == 4'd1 && ar1_open.size() > 0) begin
          if (ar1_job[0] >= 0) job_open_reads[ar1_job[0]]--;
          void'(ar1_open.pop_front());
          void'(ar1_job.pop_front());
        end
      end
      if (m_axi_awvalid === 1'b1 && m_axi_awready === 1'b1) begin
        write_bursts_seen++;
        on_write_address(longint'(m_axi_awaddr));
      end
      if (m_axi_wvalid === 1'b1 && m_axi_wready === 1'b1) begin
        if (m_axi_wstrb !== '1 || m_axi_wlast !== 1'b1) begin
          fail($sformatf(
               "W beat with WSTRB %08h WLAST %b, want all ones and 1", m_axi_wstrb, m_axi_wlast));
        end
        w_data.push_back(m_axi_wdata);
      end
      pair_write_beats();
      if (m_axi_bvalid === 1'b1 && m_axi_bready === 1'b1 && b_job.size() > 0) begin
        if (b_job[0] >= 0) job_open_writes[b_job[0]]--;
        void'(b_job.pop_front());
      end
    end
  end

  // Cover points of the test plan: every grid, both banks, compensation on
  // and off, empty records, and the second peak present and absent

  c_grid_16x1 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd4 && cover_ne == 3'd0);
  c_grid_16x2 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd4 && cover_ne == 3'd1);
  c_grid_16x4 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd4 && cover_ne == 3'd2);
  c_grid_16x8 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd4 && cover_ne == 3'd3);
  c_grid_32x1 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd5 && cover_ne == 3'd0);
  c_grid_32x2 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd5 && cover_ne == 3'd1);
  c_grid_32x4 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd5 && cover_ne == 3'd2);
  c_grid_32x8 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd5 && cover_ne == 3'd3);
  c_grid_64x1 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd6 && cover_ne == 3'd0);
  c_grid_64x2 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd6 && cover_ne == 3'd1);
  c_grid_64x4 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd6 && cover_ne == 3'd2);
  c_grid_64x8 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd6 && cover_ne == 3'd3);
  c_grid_128x1 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd7 && cover_ne == 3'd0);
  c_grid_128x2 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd7 && cover_ne == 3'd1);
  c_grid_128x4 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd7 && cover_ne == 3'd2);
  c_grid_128x8 :
  cover property (@(posedge clk) cover_beat && cover_na == 3'd7 && cover_ne == 3'd3);
  c_bank_0 :
  cover property (@(posedge clk) cover_beat && !cover_bank && !cover_empty);
  c_bank_1 :
  cover property (@(posedge clk) cover_beat && cover_bank && !cover_empty);
  c_comp_off :
  cover property (@(posedge clk) cover_beat && !cover_comp && !cover_empty);
  c_comp_on :
  cover property (@(posedge clk) cover_beat && cover_comp && !cover_empty);
  c_record_empty :
  cover property (@(posedge clk) cover_beat && cover_empty);
  c_peak2_present :
  cover property (@(posedge clk) cover_beat && cover_valid1 && cover_valid2);
  c_peak2_absent :
  cover property (@(posedge clk) cover_beat && cover_valid1 && !cover_valid2);
  c_looks_4 :
  cover property (@(posedge clk) cover_beat && cover_looks == 4'hF);

  // Result codes as JOBCHECK reads them
  logic [2:0] cover_code = '0;
  logic cover_result = 1'b0;

  c_end_done :
  cover property (@(posedge clk) cover_result && cover_code == `ANG_CODE_DONE);
  c_end_config :
  cover property (@(posedge clk) cover_result && cover_code == `ANG_CODE_CONFIG);
  c_end_bus :
  cover property (@(posedge clk) cover_result && cover_code == `ANG_CODE_BUS);
  c_end_timeout :
  cover property (@(posedge clk) cover_result && cover_code == `ANG_CODE_TIMEOUT);
  c_end_aborted :
  cover property (@(posedge clk) cover_result && cover_code == `ANG_CODE_ABORTED);

  function automatic void finish_test();
    finished = 1'b1;
`ifdef TB_CHAIN
    u_cmem.tally();
`endif
    u_mem.tally();
    tally_reset_checks();
    $display("monitor: %0d record reads, %0d snapshot bursts, %0d angle record writes",
             read_bursts_seen[0], read_bursts_seen[1], write_bursts_seen);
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

  task automatic wait_cycles(longint count);
    for (longint i = 0; i < count; i++) @(posedge clk);
  endtask

  // Staging writes are mirrored for the cover points
  function automatic void mirror_staging(longint unsigned addr, longint unsigned data);
    if (addr == longint'(`ANG_REG_JOB_CTRL)) staged_ctrl = 32'(data);
    if (addr == longint'(`ANG_REG_JOB_GRID)) staged_grid = 32'(data);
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
    bus_write(`ANM_APB_ADDR_W'(addr), `ANM_APB_DATA_W'(data), 4'(strobe), error, timed_out);
    if (timed_out) begin
      fail($sformatf("apb.txt line %0d: write to %04h never completed", line_number, addr));
      finish_test();
    end
    if (!want_error && strobe == 64'hF && !on_cfar) mirror_staging(addr, data);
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
    bus_read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
    if (timed_out) begin
      fail($sformatf("apb.txt line %0d: read of %04h never completed", line_number, addr));
      finish_test();
    end
    if (want_error) begin
      check(error === 1'b1 && data === '0, $sformatf(
            "apb.txt line %0d: read %04h = %08h answered PSLVERR %b, want 1 and data 0",
            line_number,
            addr,
            data,
            error
            ));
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
      bus_read(`ANM_APB_ADDR_W'(addr), data, error, timed_out);
      if (timed_out) begin
        fail($sformatf("apb.txt line %0d: read of %04h never completed", line_number, addr));
        finish_test();
      end
      matched = (error === 1'b0) && ((64'(data) & mask) === (want & mask));
      if (!matched) wait_cycles(8);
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
    while (irq_line() !== 1'(level) && waited < timeout) begin
      @(posedge clk);
      waited++;
    end
    check(irq_line() === 1'(level), $sformatf(
          "apb.txt line %0d: irq still %b after %0d cycles", line_number, irq_line(), waited));
  endtask

  // Reset, with the outputs that must stay low checked in every reset cycle

  localparam realtime SETTLE = 0.5ns;

  function automatic void check_quiet_in_reset(string when, bit irq_too);
    check(
        s_apb_pready === 1'b0 && m_axi_awvalid === 1'b0 && m_axi_wvalid === 1'b0 &&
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

  // Called just after a rising edge. Leaves rst_n rising at the last reset
  // edge, so an access started at once has its setup phase in the first
  // cycle out of reset. An access left hanging is dropped in the last reset
  // cycle.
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
      if (s_apb_pready === 1'b1) break;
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

    rdata = '0;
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
    check(
        !timed_out && error === 1'b0 && u_apb.last_waits == 0 &&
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

  // AXI traffic checks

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
        fail($sformatf(
             "apb.txt line %0d: AXI request %0d cycles after the result", line_number, i + 1));
        break;
      end
    end
  endtask

  function automatic int read_id_of(string channel);
    case (channel)
      "AR0", "R0": return 0;
      "AR1", "R1": return 1;
      default: return -1;
    endcase
  endfunction

  // WAITADDR AR|AR0|AR1|AW low high timeout [count]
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
    if (parse_error || count < 1 || !(words[1] inside {"AR", "AR0", "AR1", "AW"})) begin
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
          line_number,
          u_mem.watch_hits,
          count,
          words[1],
          low,
          high,
          timeout
          ));
    @(posedge clk);
  endtask

  // ERRAT R0|R1|B low high resp skip count
  task automatic inject_error_at();
    longint unsigned low;
    longint unsigned high;
    longint resp;
    longint skip;
    longint count;
    parse_error = words.size() != 7;
    low = arg_hex(2, `ANM_ADDR_W);
    high = arg_hex(3, `ANM_ADDR_W);
    resp = arg_decimal(4);
    skip = arg_decimal(5);
    count = arg_decimal(6);
    if (parse_error || !(words[1] inside {"R0", "R1", "B"}) || !(resp inside {1, 2, 3})) begin
      not_understood();
      return;
    end
    u_mem.add_error_at(words[1] == "B", read_id_of(words[1]), low, high, 2'(resp), skip, count);
  endtask

  // CYCLES name max records: cycles since TIMER, at most max
  task automatic report_cycles();
    longint limit;
    longint records;
    longint unsigned cycles;

    cycles = cycle - timer_start;

    parse_error = words.size() != 4;
    limit = arg_decimal(2);
    records = arg_decimal(3);
    if (parse_error || records < 1) begin
      not_understood();
      return;
    end
    $display("CYCLES %s %0d, %0.1f a record over %0d records, limit %0d", words[1], cycles,
             real'(cycles) / real'(records), records, limit);
    // A limit of 0 reports the figure only
    if (limit != 0)
      check(cycles <= longint'(limit), $sformatf(
            "apb.txt line %0d: CYCLES %s took %0d cycles, limit %0d",
            line_number,
            words[1],
            cycles,
            limit
            ));
  endtask

  // CYCLESIN name low high: cycles since TIMER within a window
  task automatic cycles_within();
    longint low;
    longint high;
    longint unsigned cycles;
    cycles = cycle - timer_start;
    parse_error = words.size() != 4;
    low = arg_decimal(2);
    high = arg_decimal(3);
    if (parse_error) begin
      not_understood();
      return;
    end
    $display("CYCLESIN %s %0d, window %0d to %0d", words[1], cycles, low, high);
    check(cycles >= longint'(low) && cycles <= longint'(high), $sformatf(
          "apb.txt line %0d: %s took %0d cycles, want %0d to %0d",
          line_number,
          words[1],
          cycles,
          low,
          high
          ));
  endtask

  // Jobs

  // JOB name tag rbase sbase abase count looks
  task automatic declare_job();
    int index;
    parse_error = words.size() != 8;
    if (parse_error || job_total == MAX_JOBS) begin
      not_understood();
      return;
    end
    index = job_total;
    job_name[index] = words[1];
    job_tag[index] = arg_hex(2, 16);
    job_rbase[index] = arg_hex(3, `ANM_ADDR_W);
    job_sbase[index] = arg_hex(4, `ANM_ADDR_W);
    job_abase[index] = arg_hex(5, `ANM_ADDR_W);
    job_count[index] = int'(arg_decimal(6));
    job_looks[index] = int'(arg_decimal(7));
    if (parse_error || job_looks[index] > 7) begin
      not_understood();
      return;
    end
    job_live[index] = 1'b0;
    job_total++;
  endtask

  // Beats of a job's regions in the traffic tallies
  function automatic bit in_job(int index, longint unsigned addr);
    return (addr >= job_rbase[index] &&
            addr < job_rbase[index] + RECORD_BYTES * longint'(job_count[index])) ||
        (addr >= job_sbase[index] && addr < job_sbase[index] +
         SNAP_BYTES * longint'(job_count[index]) * longint'(job_looks[index])) ||
        (addr >= job_abase[index] &&
         addr < job_abase[index] + RECORD_BYTES * longint'(job_count[index]));
  endfunction

  // JOBSTART name: the job is about to be pushed, so its tallies start again
  task automatic start_job();
    int index;
    longint unsigned stale[$];
    parse_error = words.size() != 2;
    index = (words.size() > 1) ? job_index(words[1]) : -1;
    if (parse_error || index < 0) begin
      not_understood();
      return;
    end
    foreach (read_beats_at[addr]) if (in_job(index, addr)) stale.push_back(addr);
    foreach (stale[i]) read_beats_at.delete(stale[i]);
    stale.delete();
    foreach (writes_at[addr]) if (in_job(index, addr)) stale.push_back(addr);
    foreach (stale[i]) writes_at.delete(stale[i]);
    stale.delete();
    foreach (record_arrived[addr]) if (in_job(index, addr)) stale.push_back(addr);
    foreach (stale[i]) record_arrived.delete(stale[i]);
    job_last_record[index] = -1;
    job_last_snapshot[index] = -1;
    job_last_write[index] = -1;
    job_records_seen[index] = 0;
    job_grid[index] = staged_grid;
    job_ctrl[index] = staged_ctrl;
    job_live[index] = 1'b1;
  endtask

  function automatic int reads_at(longint unsigned addr);
    return read_beats_at.exists(addr) ? read_beats_at[addr] : 0;
  endfunction

  // Compare the records below the count and the job's traffic
  function automatic void check_job(int index, int code, int count);
    logic [255:0] got;
    logic [255:0] want;
    longint unsigned addr;
    int record_errors = 0;
    int read_errors = 0;
    int reads;
    int want_reads;
    int j;
    int look;
    logic [3:0] used;
    bit done;

    done = (code == int'(`ANG_CODE_DONE));
    check(job_open_reads[index] == 0 && job_open_writes[index] == 0, $sformatf(
          "job %s: result shown with %0d reads and %0d writes open",
          job_name[index],
          job_open_reads[index],
          job_open_writes[index]
          ));

    // Angle records below the count
    for (j = 0; j < count; j++) begin
      addr = job_abase[index] + RECORD_BYTES * longint'(j);
      if (!expect_records.exists(addr)) begin
        fail($sformatf("job %s: no expected record %0d in expect.txt", job_name[index], j));
        break;
      end
      want = expect_records[addr];
      got  = u_mem.image.read(addr >> 5);
`ifdef TB_CHAIN
      // CWORD1 carries the SNR of the CFAR record, which may differ from the
      // CFAR model's by 2 LSB, so that field is compared within 2 here
      if (!$isunknown(
              got[CWORD1_SNR_LSB+:16]
          ) && int'($signed(
              got[CWORD1_SNR_LSB+:16]
          )) - int'($signed(
              want[CWORD1_SNR_LSB+:16]
          )) <= 2 && int'($signed(
              want[CWORD1_SNR_LSB+:16]
          )) - int'($signed(
              got[CWORD1_SNR_LSB+:16]
          )) <= 2) begin
        got[CWORD1_SNR_LSB+:16] = want[CWORD1_SNR_LSB+:16];
      end
`endif
      if (got === want && writes_at.exists(addr) && writes_at[addr] == 1) begin
        passed++;
      end else if (record_errors++ < SHOWN_PER_KIND) begin
        fail($sformatf(
             "job %s: angle record %0d at %010h written %0d times differs in%s\n  got  %064h\n  want %064h",
             job_name[index],
             j,
             addr,
             writes_at.exists(
                 addr
             ) ? writes_at[addr] : 0,
             record_fields(
                 got, want
             ),
             got,
             want
             ));
      end else begin
        failed++;
      end
    end
    if (record_errors > SHOWN_PER_KIND) begin
      $display("FAIL job %s: %0d angle records differ in all", job_name[index], record_errors);
    end

    // No angle record written twice, nor one above the count for DONE
    for (j = count; j < job_count[index]; j++) begin
      addr = job_abase[index] + RECORD_BYTES * longint'(j);
      if (writes_at.exists(addr) && (writes_at[addr] > 1 || done)) begin
        fail($sformatf(
             "job %s: angle record %0d written %0d times with count %0d",
             job_name[index],
             j,
             writes_at[addr],
             count
             ));
      end
    end

    // Record reads: each at most once, each once for DONE
    for (j = 0; j < job_count[index]; j++) begin
      addr  = job_rbase[index] + RECORD_BYTES * longint'(j);
      reads = reads_at(addr);
      if (reads > 1 || (done && reads != 1)) begin
        if (read_errors++ < SHOWN_PER_KIND) begin
          fail($sformatf("job %s: record %0d read %0d times", job_name[index], j, reads));
        end else begin
          failed++;
        end
      end
    end

    // Snapshot beats: only the looks the record uses, each beat once
    for (j = 0; j < job_count[index]; j++) begin
      addr = job_abase[index] + RECORD_BYTES * longint'(j);
      used = expect_records.exists(addr) ? expect_records[addr][3:0] : 4'h0;
      for (look = 0; look < job_looks[index]; look++) begin
        want_reads = used[look] ? 1 : 0;
        for (int b = 0; b < SNAP_BEATS; b++) begin
          addr = job_sbase[index] + SNAP_BYTES * longint'(j * job_looks[index]) +
              SNAP_BYTES * longint'(look) + 32 * longint'(b);
          reads = reads_at(addr);
          if (reads > want_reads || (done && reads != want_reads)) begin
            if (read_errors++ < SHOWN_PER_KIND) begin
              fail($sformatf(
                   "job %s: snapshot beat %0d of record %0d look %0d read %0d times, want %0d",
                   job_name[index],
                   b,
                   j,
                   look,
                   reads,
                   want_reads
                   ));
            end else begin
              failed++;
            end
            break;
          end
        end
      end
    end
    if (read_errors == 0) passed++;
  endfunction

  // Names of the angle record fields that differ
  function automatic string record_fields(logic [255:0] got, logic [255:0] want);
    string differ = "";
    logic [255:0] diff = got ^ want;
    if ($isunknown(got)) differ = {differ, " unknown bits"};
    if (diff[3:0] != 0) differ = {differ, " LOOKS"};
    if (diff[6:4] != 0) differ = {differ, " EMPTY/VALID1/VALID2"};
    if (diff[28:16] != 0) differ = {differ, " INDEX"};
    if (diff[38:32] != 0 || diff[42:40] != 0) differ = {differ, " AZ1/EL1"};
    if (diff[63:48] != 0) differ = {differ, " DB1"};
    if (diff[95:64] != 0) differ = {differ, " AOFF1/EOFF1"};
    if (diff[102:96] != 0 || diff[106:104] != 0) differ = {differ, " AZ2/EL2"};
    if (diff[127:112] != 0) differ = {differ, " DB2"};
    if (diff[159:128] != 0) differ = {differ, " AOFF2/EOFF2"};
    if (diff[223:160] != 0) differ = {differ, " CWORD0/CWORD1"};
    if (diff[255:224] != 0 || diff[15:7] != 0 || diff[31:29] != 0 || diff[47:43] != 0 ||
        diff[39] != 0 || diff[111:107] != 0 || diff[103] != 0) begin
      differ = {differ, " unused bits"};
    end
    return differ;
  endfunction

  // JOBCHECK name code low high: the head result is this job's, with its
  // code and a record count in [low, high]; then its records and traffic
  task automatic job_check();
    int index;
    longint code;
    longint low;
    longint high;
    logic [`ANM_APB_DATA_W-1:0] status;
    logic [`ANM_APB_DATA_W-1:0] records;
    logic [`ANM_APB_DATA_W-1:0] tag;
    logic error;
    bit timed_out;
    parse_error = words.size() != 5;
    index = (words.size() > 1) ? job_index(words[1]) : -1;
    code = arg_decimal(2);
    low = arg_decimal(3);
    high = arg_decimal(4);
    if (parse_error || index < 0) begin
      not_understood();
      return;
    end
    u_apb.read(`ANG_REG_RES_STATUS, status, error, timed_out);
    u_apb.read(`ANG_REG_RES_RECS, records, error, timed_out);
    u_apb.read(`ANG_REG_RES_TAG, tag, error, timed_out);
    cover_code   <= status[2:0];
    cover_result <= 1'b1;
    @(posedge clk);
    cover_result <= 1'b0;
    check(status === (32'h8000_0000 | 32'(code)) && tag === 32'(job_tag[index]) && !$isunknown(
          records) && longint'(records) >= low && longint'(records) <= high, $sformatf(
          "apb.txt line %0d: job %s result status %08h tag %08h records %0d, want %08h, %04h and %0d to %0d",
          line_number,
          job_name[index],
          status,
          tag,
          records,
          32'h8000_0000 | 32'(code),
          job_tag[index],
          low,
          high
          ));
    $display("JOBCHECK %s: code %0d, %0d records (cycle %0d)", job_name[index], status[2:0],
             records, cycle);
    if (!$isunknown(records) && records <= 32'(job_count[index])) begin
      check_job(index, int'(code), int'(records));
    end
    job_live[index] = 1'b0;
  endtask

  // JOBRECS name code count: records and traffic of a job whose result a
  // racing POP has already removed
  task automatic job_records();
    int index;
    longint code;
    longint count;
    parse_error = words.size() != 4;
    index = (words.size() > 1) ? job_index(words[1]) : -1;
    code = arg_decimal(2);
    count = arg_decimal(3);
    if (parse_error || index < 0 || count > longint'(job_count[index])) begin
      not_understood();
      return;
    end
    check_job(index, int'(code), int'(count));
    job_live[index] = 1'b0;
  endtask

  // NOTRAFFIC name: the job issued no AXI transaction
  task automatic no_traffic();
    int index;
    int seen;
    parse_error = words.size() != 2;
    index = (words.size() > 1) ? job_index(words[1]) : -1;
    if (parse_error || index < 0) begin
      not_understood();
      return;
    end
    seen = 0;
    foreach (read_beats_at[addr]) if (in_job(index, addr)) seen++;
    foreach (writes_at[addr]) if (in_job(index, addr)) seen++;
    check(seen == 0, $sformatf("job %s: %0d beats of AXI traffic, want none", job_name[index], seen
          ));
  endtask

  // RACE POP|W1C tries, or RACE TDATA tries data: repeat the request back to
  // back while a result arrives (TDATA writes TABLE_DATA of the ending job's
  // bank). The irq flop rises one cycle after IRQ_STATUS.JOB_END is set,
  // which is the cycle the result is added. A POP whose access completes at
  // or before that edge finds the queue empty.
  longint irq_rise = -1;
  longint irq_fall = -1;
  bit irq_watch = 1'b0;

  always @(posedge clk) begin
    if (irq_watch) begin
      if (irq_rise < 0 && irq === 1'b1) irq_rise = longint'(cycle);
      if (irq_rise >= 0 && irq_fall < 0 && irq === 1'b0) irq_fall = longint'(cycle);
    end
  end

  task automatic race();
    longint tries;
    longint unsigned edges[$];
    bit effects[$];
    logic error;
    bit timed_out;
    bit done;
    bit seen;
    bit hit;
    longint arrival;
    longint next_write;
    longint unsigned entry;
    string kind;

    entry = 0;
    kind = (words.size() > 1) ? words[1] : "";
    parse_error = words.size() != ((kind == "TDATA") ? 4 : 3);
    tries = arg_decimal(2);
    if (kind == "TDATA") entry = arg_hex(3, 32);
    if (parse_error || !(kind inside {"POP", "W1C", "TDATA"})) begin
      not_understood();
      return;
    end
    irq_rise  = -1;
    irq_fall  = -1;
    irq_watch = 1'b1;
    if (irq !== 1'b0) begin
      fail($sformatf("apb.txt line %0d: irq is %b before the race", line_number, irq));
      return;
    end
    done = 1'b0;
    seen = 1'b0;
    for (longint i = 0; i < tries && !done; i++) begin
      if (kind == "POP") u_apb.write(`ANG_REG_CTRL, 32'h8, 4'hF, error, timed_out);
      else if (kind == "TDATA") u_apb.write(`ANG_REG_TBL_DATA, 32'(entry), 4'hF, error, timed_out);
      else u_apb.write(`ANG_REG_IRQ_STATUS, 32'h1, 4'hF, error, timed_out);
      if (timed_out) begin
        fail($sformatf("apb.txt line %0d: request never completed", line_number));
        finish_test();
      end
      edges.push_back(cycle);
      if (kind != "W1C") begin
        effects.push_back(error === 1'b0);
        done = effects[$];
      end else begin
        check(error === 1'b0, $sformatf(
              "apb.txt line %0d: IRQ_STATUS write answered PSLVERR", line_number));
        effects.push_back(1'b0);
        done = seen;
        seen = seen || irq === 1'b1 || irq_rise >= 0;
      end
    end
    check(done, $sformatf(
          "apb.txt line %0d: RACE %s took no effect in %0d tries", line_number, kind, tries));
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
        // A POP finds the result, and a TABLE_DATA access the bank free, only
        // after the edge that adds the result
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
      // JOB_END stays set from the arrival edge until the first write after it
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

  // C lines: the CFAR block's own script, with a subset of the operations
  task automatic cfar_line();
    anm_expect cfar_expect;
    void'(words.pop_front());
    if (words.size() == 0) begin
      not_understood();
      return;
    end
`ifdef TB_CHAIN
    on_cfar = 1'b1;
    case (words[0])
      "W", "WE", "R", "RE", "POLL", "WAITIRQ", "MARK", "DELAY": run_line();
      "CFG": begin
        parse_error = words.size() != 3;
        if (parse_error || !u_cmem.configure(words[1], arg_decimal(2))) not_understood();
      end
      "CHECK": begin
        cfar_expect = new();
        if (cfar_expect.load({case_dir, "/expect_cfar.txt"}) >= 0) begin
          cfar_expect.compare(u_cmem.image, $sformatf("CFAR CHECK at apb.txt line %0d", line_number
                              ));
        end
      end
      default: not_understood();
    endcase
    on_cfar = 1'b0;
`else
    cfar_expect = null;
    fail($sformatf(
         "apb.txt line %0d: a CFAR line in a testbench without the CFAR block", line_number));
`endif
  endtask

  // PUSHRACE tries: PUSH repeated back to back on a full job queue until one
  // is accepted, while the running job ends. Its result arrives at edge a and
  // irq rises at a+1. The head job can start in cycle a+1 at the earliest,
  // and a PUSH in its start cycle judges the queue as it stood before, so
  // every PUSH up to edge a+1 must be refused.
  task automatic push_race();
    longint tries;
    longint unsigned edges[$];
    logic error;
    bit timed_out;
    bit accepted;
    longint start;

    parse_error = words.size() != 2;
    tries = arg_decimal(1);
    if (parse_error) begin
      not_understood();
      return;
    end
    irq_rise  = -1;
    irq_fall  = -1;
    irq_watch = 1'b1;
    if (irq !== 1'b0) begin
      fail($sformatf("apb.txt line %0d: irq is %b before the race", line_number, irq));
      return;
    end
    accepted = 1'b0;
    for (longint i = 0; i < tries && !accepted; i++) begin
      u_apb.write(`ANG_REG_CTRL, 32'h1, 4'hF, error, timed_out);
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
    check(longint'(edges[0]) < start && longint'(edges[$]) > start, $sformatf(
          "apb.txt line %0d: PUSHRACE from edge %0d, accepted at edge %0d, result at edge %0d",
          line_number,
          edges[0],
          edges[$],
          start - 1
          ));
    $display("PUSHRACE result at edge %0d, %0d refused, accepted at edge %0d", start - 1,
             edges.size() - 1, edges[$]);
  endtask

  task automatic run_line();
    longint value;
    string  text;

    case (words[0])
      "C": cfar_line();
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
      "ERRAT": inject_error_at();
      "NOERR": u_mem.clear_rules();
      "WAITADDR": wait_address();
      "QUIET": axi_quiet();
      "RACE": race();
      "PUSHRACE": push_race();
      "RESET": reset_line();
      "RESETAPB": reset_then_access();
      "RESETHOLD": reset_hold();
      "TIMER": timer_start = cycle;
      "CYCLES": report_cycles();
      "CYCLESIN": cycles_within();
      "JOB": declare_job();
      "JOBSTART": start_job();
      "JOBCHECK": job_check();
      "JOBFORGET": for (int i = 0; i < job_total; i++) job_live[i] = 1'b0;
      "NOTRAFFIC": no_traffic();
      "JOBRECS": job_records();
      "JOBDROP": begin
        value = (words.size() == 2) ? longint'(job_index(words[1])) : -1;
        if (value < 0) not_understood();
        else job_live[int'(value)] = 1'b0;
      end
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

  // expect.txt: REC name index data, one line per expected angle record
  function automatic int load_expect(string path);
    int fd;
    int count = 0;
    int number = 0;
    int index;
    string line;
    words_t fields;
    longint unsigned j;
    logic [255:0] data;

    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail($sformatf("cannot open %s", path));
      return -1;
    end
    while ($fgets(
        line, fd
    ) != 0) begin
      number++;
      fields = split(line);
      if (fields.size() == 0 || fields[0][0] == "#") continue;
      index = (fields.size() == 4) ? job_index(fields[1]) : -1;
      parse_error = fields.size() != 4 || fields[0] != "REC" || fields[3].len() != 64;
      if (!parse_error) begin
        j = longint'(decimal_value(fields[2]));
        data = hex_value(fields[3]);
      end
      if (parse_error || index < 0) begin
        fail($sformatf("%s line %0d not understood: %s", path, number, trim(line)));
        $fclose(fd);
        return -1;
      end
      expect_records[job_abase[index]+RECORD_BYTES*j] = data;
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // The JOB lines of the script are read first, so that expect.txt can name the jobs
  task automatic read_job_lines(string path);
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
      if (words.size() > 0 && words[0] == "JOB") declare_job();
    end
    $fclose(fd);
  endtask

  initial begin
    cycle = 0;
    if (!$value$plusargs("case=%s", case_dir)) begin
      fail("no +case=DIR given");
      finish_test();
    end
    $display("case %s", case_dir);
`ifdef TB_CHAIN
    u_cmem.image = u_mem.image;
`endif
    beat_count = u_mem.image.load_hex({case_dir, "/mem.hex"});
    read_job_lines({case_dir, "/apb.txt"});
    expect_count = load_expect({case_dir, "/expect.txt"});
    if (beat_count < 0 || expect_count < 0) finish_test();
    $display("mem.hex %0d beats, %0d jobs, expect.txt %0d records", beat_count, job_total,
             expect_count);
    job_total = 0;

    // Start in reset
    repeat (START_RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    run_script({case_dir, "/apb.txt"});
    for (int i = 0; i < job_total; i++) begin
      if (job_live[i]) fail($sformatf("job %s pushed but never checked", job_name[i]));
    end
    finish_test();
  end

endmodule
