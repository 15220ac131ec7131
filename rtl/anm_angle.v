// Anemone-CFAR angle block top level
//
// The block reads the records and channel snapshots that a CFAR job left in
// memory, compensates and calibrates each look's channels onto an azimuth by
// elevation grid, takes its two-dimensional FFT and writes one angle record
// per CFAR record with the two strongest peaks. This level only wires the
// units, and gates the port handshakes with the reset.

`include "anm_angle_defs.vh"

module anm_angle (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ANM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`ANM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [`ANM_APB_STRB_W-1:0] s_apb_pstrb,
    input  wire [                2:0] s_apb_pprot,
    output wire [`ANM_APB_DATA_W-1:0] s_apb_prdata,
    output wire                       s_apb_pready,
    output wire                       s_apb_pslverr,

    // AXI4 master, write address
    output wire                   m_axi_awvalid,
    input  wire                   m_axi_awready,
    output wire [  `ANM_ID_W-1:0] m_axi_awid,
    output wire [`ANM_ADDR_W-1:0] m_axi_awaddr,
    output wire [ `ANM_LEN_W-1:0] m_axi_awlen,
    output wire [            2:0] m_axi_awsize,
    output wire [            1:0] m_axi_awburst,
    output wire [            3:0] m_axi_awcache,
    output wire [            2:0] m_axi_awprot,

    // AXI4 master, write data
    output wire                   m_axi_wvalid,
    input  wire                   m_axi_wready,
    output wire [`ANM_DATA_W-1:0] m_axi_wdata,
    output wire [`ANM_STRB_W-1:0] m_axi_wstrb,
    output wire                   m_axi_wlast,

    // AXI4 master, write response
    input  wire                 m_axi_bvalid,
    output wire                 m_axi_bready,
    input  wire [`ANM_ID_W-1:0] m_axi_bid,
    input  wire [          1:0] m_axi_bresp,

    // AXI4 master, read address
    output wire                   m_axi_arvalid,
    input  wire                   m_axi_arready,
    output wire [  `ANM_ID_W-1:0] m_axi_arid,
    output wire [`ANM_ADDR_W-1:0] m_axi_araddr,
    output wire [ `ANM_LEN_W-1:0] m_axi_arlen,
    output wire [            2:0] m_axi_arsize,
    output wire [            1:0] m_axi_arburst,
    output wire [            3:0] m_axi_arcache,
    output wire [            2:0] m_axi_arprot,

    // AXI4 master, read data
    input  wire                   m_axi_rvalid,
    output wire                   m_axi_rready,
    input  wire [  `ANM_ID_W-1:0] m_axi_rid,
    input  wire [`ANM_DATA_W-1:0] m_axi_rdata,
    input  wire [            1:0] m_axi_rresp,
    input  wire                   m_axi_rlast,

    output wire irq
);

  // Record reads need room for the five records a job may have in flight,
  // and snapshot reads for four looks, which covers 200 cycles of read
  // latency at the rate the transform takes them
  localparam RD0_POOL_BEATS = 8;
  localparam RD0_RUNS = 8;
  localparam RD1_POOL_BEATS = 96;
  localparam RD1_RUNS = 4;
  // Angle records are single beats, so a small buffer holds several, and
  // buffers this small stay in flops that the unused write sources give up
  localparam WR_BUF_BEATS = 8;

  // Job control
  wire                        head_valid;
  wire [      `ANG_JOB_W-1:0] head_job;
  wire [                31:0] wd_budget;
  wire                        abort_req;
  wire                        job_start;
  wire                        job_end;
  wire [     `ANG_CODE_W-1:0] end_code;
  wire [    `ANG_COUNT_W-1:0] end_records;
  wire [      `ANG_CFG_W-1:0] end_cfg;
  wire                        wd_expire;
  wire                        ctl_checking;
  wire                        ctl_unwinding;
  wire [      `ANG_JOB_W-1:0] job_cfg;
  wire                        job_clear;
  wire                        unwind;
  wire                        regs_pready;

  // Table reads
  wire                        chk_en;
  wire [       `ANG_CH_W-1:0] chk_index;
  wire [     `ANG_CHAN_W-1:0] chk_entry;
  wire                        cal_chan_en;
  wire [       `ANG_CH_W-1:0] cal_chan_index;
  wire [     `ANG_CHAN_W-1:0] cal_chan_entry;
  wire                        cal_coef_en;
  wire [ `ANG_COEF_IDX_W-1:0] cal_coef_index;
  wire [   2*`ANG_COEF_W-1:0] cal_coef;

  // Read master
  wire                        rd0_cmd_valid;
  wire                        rd0_cmd_ready;
  wire [     `ANM_ADDR_W-1:0] rd0_cmd_addr;
  wire [    `ANM_BEATS_W-1:0] rd0_cmd_beats;
  wire [     `ANM_RTAG_W-1:0] rd0_cmd_tag;
  wire                        rd1_cmd_valid;
  wire                        rd1_cmd_ready;
  wire [     `ANM_ADDR_W-1:0] rd1_cmd_addr;
  wire [    `ANM_BEATS_W-1:0] rd1_cmd_beats;
  wire                        cube_valid;
  wire                        cube_ready;
  wire [     `ANM_DATA_W-1:0] cube_data;
  wire                        snap_valid;
  wire                        snap_ready;
  wire [     `ANM_DATA_W-1:0] snap_data;
  wire                        snap_last;
  wire                        rd_err_valid;
  wire [                 1:0] rd_err_resp;
  wire [     `ANM_ADDR_W-1:0] rd_err_addr;
  wire [  `ANM_ERR_SRC_W-1:0] rd_err_source;
  wire [     `ANM_OUTS_W-1:0] rd_outstanding;
  wire                        rd_idle;

  // Records are single-beat runs of client 0 with no tag, and nothing uses
  // the client 2 and map read-back paths
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     `ANM_RTAG_W-1:0] cube_tag;
  wire                        cube_last;
  wire                        rd2_cmd_ready;
  wire                        mapbk_valid;
  wire [     `ANM_DATA_W-1:0] mapbk_data;
  wire [     `ANM_RTAG_W-1:0] mapbk_tag;
  wire                        mapbk_last;
  wire                        cmrd_valid;
  wire [     `ANM_DATA_W-1:0] cmrd_data;
  /* verilator lint_on UNUSEDSIGNAL */

  // Descriptors
  wire                        pd_valid;
  wire                        pd_ready;
  wire [    `ANG_COUNT_W-1:0] pd_index;
  wire [    `ANG_LMASK_W-1:0] pd_looks;
  wire [                31:0] pd_cword0;
  wire [                31:0] pd_cword1;
  wire                        cd_valid;
  wire                        cd_ready;
  wire [    `ANG_LMASK_W-1:0] cd_looks;
  wire [        `ANG_D_W-1:0] cd_doppler;
  wire [     `ANG_DOFF_W-1:0] cd_doff;
  wire [     `ANG_FOLD_W-1:0] cd_fold;

  // Grid buffers between cal and fft
  wire                        look_valid;
  wire                        look_ready;
  wire                        look_buf;
  wire                        look_last;
  wire                        buf_free;
  wire                        buf_free_id;
  wire                        gr_en;
  wire                        gr_buf;
  wire [       `ANG_EL_W-1:0] gr_row;
  wire [     `ANG_PAIR_W-1:0] gr_pair;
  wire [`ANG_GRID_CPLX_W-1:0] gr_data0;
  wire [`ANG_GRID_CPLX_W-1:0] gr_data1;

  // Spectrum from fft to peak
  wire                        fo_valid;
  wire                        fo_ready;
  wire [       `ANG_AZ_W-1:0] fo_az0;
  wire [       `ANG_EL_W-1:0] fo_el0;
  wire [      `ANG_FFT_W-1:0] fo_re0;
  wire [      `ANG_FFT_W-1:0] fo_im0;
  wire [       `ANG_AZ_W-1:0] fo_az1;
  wire [       `ANG_EL_W-1:0] fo_el1;
  wire [      `ANG_FFT_W-1:0] fo_re1;
  wire [      `ANG_FFT_W-1:0] fo_im1;
  wire                        fo_last;
  wire                        fo_look_last;

  // Angle record writes
  wire                        gw_req_valid;
  wire                        gw_req_ready;
  wire [     `ANM_ADDR_W-1:0] gw_req_addr;
  wire [    `ANM_BEATS_W-1:0] gw_req_beats;
  wire                        gw_data_valid;
  wire                        gw_data_ready;
  wire [     `ANM_DATA_W-1:0] gw_data;
  wire                        gw_ack;
  wire                        wr_err_valid;
  wire [                 1:0] wr_err_resp;
  wire [     `ANM_ADDR_W-1:0] wr_err_addr;
  wire [  `ANM_ERR_SRC_W-1:0] wr_err_source;
  wire [     `ANM_OUTS_W-1:0] wr_outstanding;
  wire                        wr_idle;

  // The map, clutter and mask write sources are tied off
  /* verilator lint_off UNUSEDSIGNAL */
  wire                        map_ready;
  wire                        map_row_ack;
  wire                        cw_req_ready;
  wire                        cw_data_ready;
  wire                        cw_ack;
  wire                        iw_req_ready;
  wire                        iw_data_ready;
  wire                        iw_ack;
  /* verilator lint_on UNUSEDSIGNAL */

  // Unit idle flags
  wire                        cal_idle;
  wire                        fft_idle;
  wire                        peak_idle;

  anm_angle_regs u_regs (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_apb_psel    (s_apb_psel),
      .s_apb_penable (s_apb_penable),
      .s_apb_pwrite  (s_apb_pwrite),
      .s_apb_paddr   (s_apb_paddr),
      .s_apb_pwdata  (s_apb_pwdata),
      .s_apb_pstrb   (s_apb_pstrb),
      .s_apb_pprot   (s_apb_pprot),
      .s_apb_prdata  (s_apb_prdata),
      .s_apb_pready  (regs_pready),
      .s_apb_pslverr (s_apb_pslverr),
      .irq           (irq),
      .head_valid    (head_valid),
      .head_job      (head_job),
      .job_start     (job_start),
      .wd_budget     (wd_budget),
      .abort_req     (abort_req),
      .job_end       (job_end),
      .end_code      (end_code),
      .end_records   (end_records),
      .end_cfg       (end_cfg),
      .wd_expire     (wd_expire),
      .ctl_checking  (ctl_checking),
      .ctl_unwinding (ctl_unwinding),
      .rd_err_valid  (rd_err_valid),
      .rd_err_resp   (rd_err_resp),
      .rd_err_addr   (rd_err_addr),
      .rd_err_source (rd_err_source),
      .wr_err_valid  (wr_err_valid),
      .wr_err_resp   (wr_err_resp),
      .wr_err_addr   (wr_err_addr),
      .wr_err_source (wr_err_source),
      .rd_outstanding(rd_outstanding),
      .wr_outstanding(wr_outstanding),
      .chk_en        (chk_en),
      .chk_index     (chk_index),
      .chk_entry     (chk_entry),
      .cal_chan_en   (cal_chan_en),
      .cal_chan_index(cal_chan_index),
      .cal_chan_entry(cal_chan_entry),
      .cal_coef_en   (cal_coef_en),
      .cal_coef_index(cal_coef_index),
      .cal_coef      (cal_coef)
  );

  // The front end holds PREADY low in reset
  assign s_apb_pready = regs_pready;

  anm_angle_ctl u_ctl (
      .clk          (clk),
      .rst_n        (rst_n),
      .head_valid   (head_valid),
      .head_job     (head_job),
      .wd_budget    (wd_budget),
      .abort_req    (abort_req),
      .job_start    (job_start),
      .job_end      (job_end),
      .end_code     (end_code),
      .end_records  (end_records),
      .end_cfg      (end_cfg),
      .wd_expire    (wd_expire),
      .ctl_checking (ctl_checking),
      .ctl_unwinding(ctl_unwinding),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .chk_en       (chk_en),
      .chk_index    (chk_index),
      .chk_entry    (chk_entry),
      .rd0_cmd_valid(rd0_cmd_valid),
      .rd0_cmd_ready(rd0_cmd_ready),
      .rd0_cmd_addr (rd0_cmd_addr),
      .rd0_cmd_beats(rd0_cmd_beats),
      .rd0_cmd_tag  (rd0_cmd_tag),
      .cube_valid   (cube_valid),
      .cube_ready   (cube_ready),
      .cube_data    (cube_data),
      .rd1_cmd_valid(rd1_cmd_valid),
      .rd1_cmd_ready(rd1_cmd_ready),
      .rd1_cmd_addr (rd1_cmd_addr),
      .rd1_cmd_beats(rd1_cmd_beats),
      .pd_valid     (pd_valid),
      .pd_ready     (pd_ready),
      .pd_index     (pd_index),
      .pd_looks     (pd_looks),
      .pd_cword0    (pd_cword0),
      .pd_cword1    (pd_cword1),
      .cd_valid     (cd_valid),
      .cd_ready     (cd_ready),
      .cd_looks     (cd_looks),
      .cd_doppler   (cd_doppler),
      .cd_doff      (cd_doff),
      .cd_fold      (cd_fold),
      .rec_ack      (gw_ack),
      .rd_err_valid (rd_err_valid),
      .wr_err_valid (wr_err_valid),
      .rd_idle      (rd_idle),
      .wr_idle      (wr_idle),
      .cal_idle     (cal_idle),
      .fft_idle     (fft_idle),
      .peak_idle    (peak_idle)
  );

  anm_axi_rd #(
      .RD0_POOL_BEATS(RD0_POOL_BEATS),
      .RD1_POOL_BEATS(RD1_POOL_BEATS),
      .RD0_RUNS      (RD0_RUNS),
      .RD1_RUNS      (RD1_RUNS)
  ) u_axi_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .rd0_cmd_valid(rd0_cmd_valid),
      .rd0_cmd_ready(rd0_cmd_ready),
      .rd0_cmd_addr (rd0_cmd_addr),
      .rd0_cmd_beats(rd0_cmd_beats),
      .rd0_cmd_tag  (rd0_cmd_tag),
      .rd1_cmd_valid(rd1_cmd_valid),
      .rd1_cmd_ready(rd1_cmd_ready),
      .rd1_cmd_addr (rd1_cmd_addr),
      .rd1_cmd_beats(rd1_cmd_beats),
      .rd2_cmd_valid(1'b0),
      .rd2_cmd_ready(rd2_cmd_ready),
      .rd2_cmd_addr ({`ANM_ADDR_W{1'b0}}),
      .rd2_cmd_beats({`ANM_BEATS_W{1'b0}}),
      .cube_valid   (cube_valid),
      .cube_ready   (cube_ready),
      .cube_data    (cube_data),
      .cube_tag     (cube_tag),
      .cube_last    (cube_last),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (1'b1),
      .mapbk_data   (mapbk_data),
      .mapbk_tag    (mapbk_tag),
      .mapbk_last   (mapbk_last),
      .snap_valid   (snap_valid),
      .snap_ready   (snap_ready),
      .snap_data    (snap_data),
      .snap_last    (snap_last),
      .cmrd_valid   (cmrd_valid),
      .cmrd_data    (cmrd_data),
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
      .err_valid    (rd_err_valid),
      .err_resp     (rd_err_resp),
      .err_addr     (rd_err_addr),
      .err_source   (rd_err_source),
      .outstanding  (rd_outstanding),
      .idle         (rd_idle)
  );

  anm_angle_cal u_cal (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_cfg       (job_cfg),
      .job_clear     (job_clear),
      .unwind        (unwind),
      .cd_valid      (cd_valid),
      .cd_ready      (cd_ready),
      .cd_looks      (cd_looks),
      .cd_doppler    (cd_doppler),
      .cd_doff       (cd_doff),
      .cd_fold       (cd_fold),
      .snap_valid    (snap_valid),
      .snap_ready    (snap_ready),
      .snap_data     (snap_data),
      .snap_last     (snap_last),
      .cal_chan_en   (cal_chan_en),
      .cal_chan_index(cal_chan_index),
      .cal_chan_entry(cal_chan_entry),
      .cal_coef_en   (cal_coef_en),
      .cal_coef_index(cal_coef_index),
      .cal_coef      (cal_coef),
      .look_valid    (look_valid),
      .look_ready    (look_ready),
      .look_buf      (look_buf),
      .look_last     (look_last),
      .buf_free      (buf_free),
      .buf_free_id   (buf_free_id),
      .gr_en         (gr_en),
      .gr_buf        (gr_buf),
      .gr_row        (gr_row),
      .gr_pair       (gr_pair),
      .gr_data0      (gr_data0),
      .gr_data1      (gr_data1),
      .idle          (cal_idle)
  );

  anm_angle_fft u_fft (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_cfg     (job_cfg),
      .job_clear   (job_clear),
      .unwind      (unwind),
      .look_valid  (look_valid),
      .look_ready  (look_ready),
      .look_buf    (look_buf),
      .look_last   (look_last),
      .buf_free    (buf_free),
      .buf_free_id (buf_free_id),
      .gr_en       (gr_en),
      .gr_buf      (gr_buf),
      .gr_row      (gr_row),
      .gr_pair     (gr_pair),
      .gr_data0    (gr_data0),
      .gr_data1    (gr_data1),
      .fo_valid    (fo_valid),
      .fo_ready    (fo_ready),
      .fo_az0      (fo_az0),
      .fo_el0      (fo_el0),
      .fo_re0      (fo_re0),
      .fo_im0      (fo_im0),
      .fo_az1      (fo_az1),
      .fo_el1      (fo_el1),
      .fo_re1      (fo_re1),
      .fo_im1      (fo_im1),
      .fo_last     (fo_last),
      .fo_look_last(fo_look_last),
      .fft_idle    (fft_idle)
  );

  anm_angle_peak u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .pd_valid     (pd_valid),
      .pd_ready     (pd_ready),
      .pd_index     (pd_index),
      .pd_looks     (pd_looks),
      .pd_cword0    (pd_cword0),
      .pd_cword1    (pd_cword1),
      .fo_valid     (fo_valid),
      .fo_ready     (fo_ready),
      .fo_az0       (fo_az0),
      .fo_el0       (fo_el0),
      .fo_re0       (fo_re0),
      .fo_im0       (fo_im0),
      .fo_az1       (fo_az1),
      .fo_el1       (fo_el1),
      .fo_re1       (fo_re1),
      .fo_im1       (fo_im1),
      .fo_last      (fo_last),
      .fo_look_last (fo_look_last),
      .gw_req_valid (gw_req_valid),
      .gw_req_ready (gw_req_ready),
      .gw_req_addr  (gw_req_addr),
      .gw_req_beats (gw_req_beats),
      .gw_data_valid(gw_data_valid),
      .gw_data_ready(gw_data_ready),
      .gw_data      (gw_data),
      .peak_idle    (peak_idle)
  );

  anm_axi_wr #(
      .BUF_BEATS(WR_BUF_BEATS)
  ) u_axi_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_cfg          ({`ANM_JOB_W{1'b0}}),
      .job_clear        (job_clear),
      .unwind           (unwind),
      .map_valid        (1'b0),
      .map_ready        (map_ready),
      .map_word         ({`ANM_WORD_W{1'b0}}),
      .map_look         ({`ANM_LOOK_W{1'b0}}),
      .map_row_end      (1'b0),
      .map_row_ack      (map_row_ack),
      .gw_req_valid     (gw_req_valid),
      .gw_req_ready     (gw_req_ready),
      .gw_req_addr      (gw_req_addr),
      .gw_req_beats     (gw_req_beats),
      .gw_data_valid    (gw_data_valid),
      .gw_data_ready    (gw_data_ready),
      .gw_data          (gw_data),
      .gw_ack           (gw_ack),
      .cw_req_valid     (1'b0),
      .cw_req_ready     (cw_req_ready),
      .cw_req_addr      ({`ANM_ADDR_W{1'b0}}),
      .cw_req_beats     ({`ANM_BEATS_W{1'b0}}),
      .cw_req_last_words({`ANM_CM_WORDS_W{1'b0}}),
      .cw_data_valid    (1'b0),
      .cw_data_ready    (cw_data_ready),
      .cw_data          ({`ANM_DATA_W{1'b0}}),
      .cw_ack           (cw_ack),
      .iw_req_valid     (1'b0),
      .iw_req_ready     (iw_req_ready),
      .iw_req_addr      ({`ANM_ADDR_W{1'b0}}),
      .iw_req_beats     ({`ANM_BEATS_W{1'b0}}),
      .iw_data_valid    (1'b0),
      .iw_data_ready    (iw_data_ready),
      .iw_data          ({`ANM_DATA_W{1'b0}}),
      .iw_ack           (iw_ack),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .err_valid        (wr_err_valid),
      .err_resp         (wr_err_resp),
      .err_addr         (wr_err_addr),
      .err_source       (wr_err_source),
      .outstanding      (wr_outstanding),
      .idle             (wr_idle)
  );

endmodule
