// Anemone-CFAR top level
//
// The block integrates the channel power of up to four looks of a radar cube,
// runs a two-dimensional CFAR over a sliding band of power rows and writes maps,
// detection records and channel snapshots. A job can add a clutter map test of
// each cell, a second pass that blanks the range columns an interferer raised,
// or stagger detection, where the look-0 detections have their Doppler fold
// resolved before they are written. This level only wires the units.

`include "anm_defs.vh"

module anm_cfar #(
    parameter MAX_RANGE   = `ANM_MAX_RANGE,
    parameter MAX_DOPPLER = `ANM_MAX_DOPPLER
) (
    input wire clk,
    input wire rst_n,

    // APB4 slave
    input  wire                       s_apb_psel,
    input  wire                       s_apb_penable,
    input  wire                       s_apb_pwrite,
    input  wire [`ANM_APB_ADDR_W-1:0] s_apb_paddr,
    input  wire [`ANM_APB_DATA_W-1:0] s_apb_pwdata,
    input  wire [                3:0] s_apb_pstrb,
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

  // Job and control
  wire [                       `ANM_JOB_W-1:0] job_cfg;
  wire                                         job_pending;
  wire [                                 31:0] watchdog_budget;
  wire                                         abort_req;
  wire                                         job_start;
  wire                                         job_clear;
  wire                                         job_run;
  wire                                         unwind;
  wire                                         job_end;
  wire [                       `ANM_RES_W-1:0] end_status;
  wire [                    `ANM_CFGERR_W-1:0] cfg_err;
  wire                                         timeout;
  wire                                         ctl_busy;
  wire                                         ctl_unwinding;

  // Threshold table copy
  wire                                         table_busy;
  wire                                         tbl_rd_en;
  wire [                     `ANM_TADDR_W-1:0] tbl_rd_addr;
  wire [                    `ANM_TENTRY_W-1:0] tbl_rd_data;
  wire                                         sh_wr_en;
  wire                                         sh_wr_pooled;
  wire [                                  8:0] sh_wr_addr;
  wire [                    `ANM_TENTRY_W-1:0] sh_wr_data;
  wire                                         kp_wr_en;
  wire [                   `ANM_KP_ADDR_W-1:0] kp_wr_addr;
  wire [                        `ANM_KP_W-1:0] kp_wr_data;

  // Read commands and data
  wire                                         rd0_cmd_valid;
  wire                                         rd0_cmd_ready;
  wire [                      `ANM_ADDR_W-1:0] rd0_cmd_addr;
  wire [                     `ANM_BEATS_W-1:0] rd0_cmd_beats;
  wire [                      `ANM_RTAG_W-1:0] rd0_cmd_tag;
  wire                                         rd1_cmd_valid;
  wire                                         rd1_cmd_ready;
  wire [                      `ANM_ADDR_W-1:0] rd1_cmd_addr;
  wire [                     `ANM_BEATS_W-1:0] rd1_cmd_beats;
  wire                                         cube_valid;
  wire                                         cube_ready;
  wire [                      `ANM_DATA_W-1:0] cube_data;
  wire [                      `ANM_RTAG_W-1:0] cube_tag;
  wire                                         cube_last;
  wire                                         mapbk_valid;
  wire                                         mapbk_ready;
  wire [                      `ANM_DATA_W-1:0] mapbk_data;
  wire [                      `ANM_RTAG_W-1:0] mapbk_tag;
  wire                                         mapbk_last;
  wire                                         snap_valid;
  wire                                         snap_ready;
  wire [                      `ANM_DATA_W-1:0] snap_data;
  wire                                         snap_last;
  wire                                         rd2_cmd_valid;
  wire                                         rd2_cmd_ready;
  wire [                      `ANM_ADDR_W-1:0] rd2_cmd_addr;
  wire [                     `ANM_BEATS_W-1:0] rd2_cmd_beats;
  wire                                         cmrd_valid;
  wire [                      `ANM_DATA_W-1:0] cmrd_data;

  // AXI status
  wire                                         rd_err_valid;
  wire [                                  1:0] rd_err_resp;
  wire [                      `ANM_ADDR_W-1:0] rd_err_addr;
  wire [                   `ANM_ERR_SRC_W-1:0] rd_err_source;
  wire [                      `ANM_OUTS_W-1:0] rd_outstanding;
  wire                                         rd_idle;
  wire                                         wr_err_valid;
  wire [                                  1:0] wr_err_resp;
  wire [                      `ANM_ADDR_W-1:0] wr_err_addr;
  wire [                   `ANM_ERR_SRC_W-1:0] wr_err_source;
  wire [                      `ANM_OUTS_W-1:0] wr_outstanding;
  wire                                         wr_idle;

  // Integrated words
  wire                                         int_rb_valid;
  wire                                         int_rb_ready;
  wire                                         int_mw_valid;
  wire                                         int_mw_ready;
  wire [                      `ANM_WORD_W-1:0] int_word;
  wire [                      `ANM_LOOK_W-1:0] int_look;
  wire                                         int_row_end;
  wire [                    `ANM_SATCNT_W-1:0] int_sat_count;
  wire                                         int_idle;
  wire                                         map_row_ack;

  // Scan columns
  wire                                         sc_valid;
  wire                                         sc_first;
  wire                                         sc_last;
  wire                                         sc_frame_last;
  wire [                   `ANM_DOPPLER_W-1:0] sc_row;
  wire [                       `ANM_COL_W-1:0] sc_lead_col;
  wire                                         sc_lead_valid;
  wire [                  `ANM_LOOK_BUS_W-1:0] sc_lead_data;
  wire                                         sc_col_valid;
  wire [                  `ANM_SCAN_BUS_W-1:0] sc_col_data;
  wire [                       `ANM_SLOTS-1:0] sc_arm_a_mask;
  wire [                       `ANM_SLOTS-1:0] sc_arm_b_mask;
  wire [                       `ANM_SLOTS-1:0] sc_prev_mask;
  wire [                       `ANM_SLOTS-1:0] sc_next_mask;
  wire                                         scan_done;
  // Read by the bound job-end checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire                                         rb_slots_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                                         rb_idle;
  wire                                         det_room;
  wire                                         cm_room;
  wire                                         cm_step;

  // Window sums
  wire                                         ws_valid;
  wire [                   `ANM_DOPPLER_W-1:0] ws_row;
  wire [                     `ANM_RANGE_W-1:0] ws_col;
  wire                                         ws_row_last;
  wire                                         ws_frame_last;
  wire [    `ANM_MAX_LOOKS*`ANM_WS_LOOK_W-1:0] ws_look;
  wire [                     `ANM_FUSED_W-1:0] ws_fp_prev;
  wire [                     `ANM_FUSED_W-1:0] ws_fp_cur;
  wire [                     `ANM_FUSED_W-1:0] ws_fp_next;
  wire                                         ws_fp_valid;
  wire [                  `ANM_LOOK_BUS_W-1:0] ws_lp_prev;
  wire [                  `ANM_LOOK_BUS_W-1:0] ws_lp_cur;
  wire [                  `ANM_LOOK_BUS_W-1:0] ws_lp_next;
  wire [    `ANM_MAX_LOOKS*`ANM_OS_LOOK_W-1:0] os_look;

  // Clutter map
  wire [                   `ANM_MAX_LOOKS-1:0] cm_look_pass;
  wire                                         cm_pool_pass;
  wire                                         cw_req_valid;
  wire                                         cw_req_ready;
  wire [                      `ANM_ADDR_W-1:0] cw_req_addr;
  wire [                     `ANM_BEATS_W-1:0] cw_req_beats;
  wire [                  `ANM_CM_WORDS_W-1:0] cw_req_last_words;
  wire                                         cw_data_valid;
  wire                                         cw_data_ready;
  wire [                      `ANM_DATA_W-1:0] cw_data;
  wire                                         cw_ack;
  wire                                         cm_idle;

  // Interference detection and blanking
  wire                                         mw_fire;
  wire                                         intf_done;
  wire                                         intf_idle;
  wire [                    `ANM_NBLANK_W-1:0] blank_count;
  wire [                     `ANM_RANGE_W-1:0] bl_col;
  wire [                   `ANM_MAX_LOOKS-1:0] bl_flags;
  wire [                   `ANM_MAX_LOOKS-1:0] sc_lead_blank;
  wire [                   `ANM_MAX_LOOKS-1:0] ws_blank;
  wire [                   `ANM_MAX_LOOKS-1:0] ws_fp_blank;
  wire [                   `ANM_MAX_LOOKS-1:0] dc_blank;
  wire [                   `ANM_MAX_LOOKS-1:0] dc_fp_blank;
  wire [                   `ANM_MAX_LOOKS-1:0] pk_blank;
  wire                                         iw_req_valid;
  wire                                         iw_req_ready;
  wire [                      `ANM_ADDR_W-1:0] iw_req_addr;
  wire [                     `ANM_BEATS_W-1:0] iw_req_beats;
  wire                                         iw_data_valid;
  wire                                         iw_data_ready;
  wire [                      `ANM_DATA_W-1:0] iw_data;
  wire                                         iw_ack;

  // Decisions
  wire                                         dc_valid;
  wire [                   `ANM_DOPPLER_W-1:0] dc_row;
  wire [                     `ANM_RANGE_W-1:0] dc_col;
  wire                                         dc_row_last;
  wire                                         dc_frame_last;
  wire [                   `ANM_MAX_LOOKS-1:0] dc_mask;
  wire                                         dc_fused;
  wire [                  `ANM_LOOK_BUS_W-1:0] dc_cut;
  wire [                     `ANM_FUSED_W-1:0] dc_fp_prev;
  wire [                     `ANM_FUSED_W-1:0] dc_fp_cur;
  wire [                     `ANM_FUSED_W-1:0] dc_fp_next;
  wire                                         dc_fp_valid;
  wire [                  `ANM_LOOK_BUS_W-1:0] dc_lp_prev;
  wire [                  `ANM_LOOK_BUS_W-1:0] dc_lp_cur;
  wire [                  `ANM_LOOK_BUS_W-1:0] dc_lp_next;
  wire [                     `ANM_SNR_P_W-1:0] dc_snr_p;
  wire [                     `ANM_SNR_N_W-1:0] dc_snr_n;
  wire [                     `ANM_SNR_Z_W-1:0] dc_snr_z;
  wire [                     `ANM_NLOOK_W-1:0] dc_snr_l;

  // Detections
  wire                                         pk_valid;
  wire                                         pk_frame_end;
  wire [                   `ANM_DOPPLER_W-1:0] pk_row;
  wire [                     `ANM_RANGE_W-1:0] pk_col;
  wire [                   `ANM_MAX_LOOKS-1:0] pk_mask;
  wire [                     `ANM_NLOOK_W-1:0] pk_npart;
  wire [                       `ANM_SNR_W-1:0] pk_snr;
  wire                                         pk_noise_zero;
  wire                                         pk_cut_zero;
  wire [                     `ANM_FUSED_W-1:0] pk_fp;
  wire [                    `ANM_OFFSET_W-1:0] pk_roff;
  wire [                    `ANM_OFFSET_W-1:0] pk_doff;
  wire [                  `ANM_LOOK_BUS_W-1:0] pk_cut;
  wire [                   `ANM_MAX_LOOKS-1:0] pk_det;

  // Fold check and resolved look-0 entries
  wire                                         st_check_done;
  wire                                         st_alias;
  wire                                         dr_valid;
  wire                                         dr_frame_end;
  wire [                   `ANM_DOPPLER_W-1:0] dr_row;
  wire [                     `ANM_RANGE_W-1:0] dr_col;
  wire [                   `ANM_MAX_LOOKS-1:0] dr_mask;
  wire [                   `ANM_MAX_LOOKS-1:0] dr_blank;
  wire [                     `ANM_NLOOK_W-1:0] dr_npart;
  wire [                       `ANM_SNR_W-1:0] dr_snr;
  wire                                         dr_noise_zero;
  wire                                         dr_cut_zero;
  wire [                    `ANM_OFFSET_W-1:0] dr_roff;
  wire [                    `ANM_OFFSET_W-1:0] dr_doff;
  wire [                  `ANM_LOOK_BUS_W-1:0] dr_cut;
  wire [                  `ANM_ST_STATE_W-1:0] dr_state;
  wire [                      `ANM_FOLD_W-1:0] dr_fold;
  wire [                      `ANM_NACC_W-1:0] dr_nacc;
  wire [                   `ANM_MAX_LOOKS-2:0] dr_matched;
  wire [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] dr_match_d;
  wire [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] dr_match_step;
  wire                                         dr_list_overflow;
  wire                                         dr_table_overflow;
  wire                                         dr_idle;

  // Gather input, the scan's detections or in stagger mode the resolved entries
  wire                                         job_stagger;
  wire                                         gi_valid;
  wire                                         gi_frame_end;
  wire [                   `ANM_DOPPLER_W-1:0] gi_row;
  wire [                     `ANM_RANGE_W-1:0] gi_col;
  wire [                   `ANM_MAX_LOOKS-1:0] gi_mask;
  wire [                     `ANM_NLOOK_W-1:0] gi_npart;
  wire [                       `ANM_SNR_W-1:0] gi_snr;
  wire                                         gi_noise_zero;
  wire                                         gi_cut_zero;
  wire [                     `ANM_FUSED_W-1:0] gi_fp;
  wire [                    `ANM_OFFSET_W-1:0] gi_roff;
  wire [                    `ANM_OFFSET_W-1:0] gi_doff;
  wire [                  `ANM_LOOK_BUS_W-1:0] gi_cut;
  wire [                   `ANM_MAX_LOOKS-1:0] gi_blank;
  wire [                  `ANM_ST_STATE_W-1:0] gi_state;
  wire [                      `ANM_FOLD_W-1:0] gi_fold;
  wire [                      `ANM_NACC_W-1:0] gi_nacc;
  wire [                   `ANM_MAX_LOOKS-2:0] gi_matched;
  wire [(`ANM_MAX_LOOKS-1)*`ANM_MATCH_D_W-1:0] gi_match_d;
  wire [   (`ANM_MAX_LOOKS-1)*`ANM_STEP_W-1:0] gi_match_step;

  // Gather writes
  wire                                         gw_req_valid;
  wire                                         gw_req_ready;
  wire [                      `ANM_ADDR_W-1:0] gw_req_addr;
  wire [                     `ANM_BEATS_W-1:0] gw_req_beats;
  wire                                         gw_data_valid;
  wire                                         gw_data_ready;
  wire [                      `ANM_DATA_W-1:0] gw_data;
  wire                                         gw_ack;
  wire [                    `ANM_RECCNT_W-1:0] gth_record_count;
  wire                                         gth_overflow;
  wire                                         gth_frame_done;
  wire                                         gth_idle;

  anm_regs u_regs (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_apb_psel     (s_apb_psel),
      .s_apb_penable  (s_apb_penable),
      .s_apb_pwrite   (s_apb_pwrite),
      .s_apb_paddr    (s_apb_paddr),
      .s_apb_pwdata   (s_apb_pwdata),
      .s_apb_pstrb    (s_apb_pstrb),
      .s_apb_pprot    (s_apb_pprot),
      .s_apb_prdata   (s_apb_prdata),
      .s_apb_pready   (s_apb_pready),
      .s_apb_pslverr  (s_apb_pslverr),
      .irq            (irq),
      .job_cfg        (job_cfg),
      .job_pending    (job_pending),
      .watchdog_budget(watchdog_budget),
      .abort_req      (abort_req),
      .job_start      (job_start),
      .job_end        (job_end),
      .end_status     (end_status),
      .cfg_err        (cfg_err),
      .timeout        (timeout),
      .ctl_busy       (ctl_busy),
      .ctl_unwinding  (ctl_unwinding),
      .table_busy     (table_busy),
      .tbl_rd_en      (tbl_rd_en),
      .tbl_rd_addr    (tbl_rd_addr),
      .tbl_rd_data    (tbl_rd_data),
      .record_count   (gth_record_count),
      .overflow       (gth_overflow || dr_list_overflow),
      .sat_count      (int_sat_count),
      .rd_err_valid   (rd_err_valid),
      .rd_err_resp    (rd_err_resp),
      .rd_err_addr    (rd_err_addr),
      .rd_err_source  (rd_err_source),
      .wr_err_valid   (wr_err_valid),
      .wr_err_resp    (wr_err_resp),
      .wr_err_addr    (wr_err_addr),
      .wr_err_source  (wr_err_source),
      .rd_outstanding (rd_outstanding),
      .wr_outstanding (wr_outstanding),
      .blank_tested   (intf_done),
      .blank_count    (blank_count),
      .table_overflow (dr_table_overflow)
  );

  anm_ctl #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_ctl (
      .clk            (clk),
      .rst_n          (rst_n),
      .job_cfg        (job_cfg),
      .job_pending    (job_pending),
      .watchdog_budget(watchdog_budget),
      .abort_req      (abort_req),
      .job_start      (job_start),
      .job_clear      (job_clear),
      .job_run        (job_run),
      .unwind         (unwind),
      .job_end        (job_end),
      .end_status     (end_status),
      .cfg_err        (cfg_err),
      .timeout        (timeout),
      .ctl_busy       (ctl_busy),
      .ctl_unwinding  (ctl_unwinding),
      .table_busy     (table_busy),
      .tbl_rd_en      (tbl_rd_en),
      .tbl_rd_addr    (tbl_rd_addr),
      .tbl_rd_data    (tbl_rd_data),
      .sh_wr_en       (sh_wr_en),
      .sh_wr_pooled   (sh_wr_pooled),
      .sh_wr_addr     (sh_wr_addr),
      .sh_wr_data     (sh_wr_data),
      .kp_wr_en       (kp_wr_en),
      .kp_wr_addr     (kp_wr_addr),
      .kp_wr_data     (kp_wr_data),
      .rd0_cmd_valid  (rd0_cmd_valid),
      .rd0_cmd_ready  (rd0_cmd_ready),
      .rd0_cmd_addr   (rd0_cmd_addr),
      .rd0_cmd_beats  (rd0_cmd_beats),
      .rd0_cmd_tag    (rd0_cmd_tag),
      .map_row_ack    (map_row_ack),
      .scan_done      (scan_done),
      .frame_done     (gth_frame_done),
      .rd_err_valid   (rd_err_valid),
      .wr_err_valid   (wr_err_valid),
      .rd_idle        (rd_idle),
      .wr_idle        (wr_idle),
      .int_idle       (int_idle),
      .rb_idle        (rb_idle),
      .gth_idle       (gth_idle),
      .cm_idle        (cm_idle),
      .intf_done      (intf_done),
      .intf_idle      (intf_idle),
      .st_check_done  (st_check_done),
      .st_alias       (st_alias),
      .dres_idle      (dr_idle)
  );

  anm_axi_rd u_axi_rd (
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
      .rd2_cmd_valid(rd2_cmd_valid),
      .rd2_cmd_ready(rd2_cmd_ready),
      .rd2_cmd_addr (rd2_cmd_addr),
      .rd2_cmd_beats(rd2_cmd_beats),
      .cube_valid   (cube_valid),
      .cube_ready   (cube_ready),
      .cube_data    (cube_data),
      .cube_tag     (cube_tag),
      .cube_last    (cube_last),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (mapbk_ready),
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

  anm_integ u_integ (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_cfg     (job_cfg),
      .job_clear   (job_clear),
      .unwind      (unwind),
      .cube_valid  (cube_valid),
      .cube_ready  (cube_ready),
      .cube_data   (cube_data),
      .cube_tag    (cube_tag),
      .cube_last   (cube_last),
      .rb_valid    (int_rb_valid),
      .rb_ready    (int_rb_ready),
      .mw_valid    (int_mw_valid),
      .mw_ready    (int_mw_ready),
      .word        (int_word),
      .word_look   (int_look),
      .word_row_end(int_row_end),
      .sat_count   (int_sat_count),
      .idle        (int_idle)
  );

  anm_rowbuf #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_rowbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .fill_valid   (int_rb_valid),
      .fill_ready   (int_rb_ready),
      .fill_word    (int_word),
      .fill_look    (int_look),
      .fill_row_end (int_row_end),
      .mapbk_valid  (mapbk_valid),
      .mapbk_ready  (mapbk_ready),
      .mapbk_data   (mapbk_data),
      .mapbk_tag    (mapbk_tag),
      .mapbk_last   (mapbk_last),
      .det_room     (det_room),
      .cm_room      (cm_room),
      .cm_step      (cm_step),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_frame_last(sc_frame_last),
      .sc_row       (sc_row),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_col_valid (sc_col_valid),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .sc_prev_mask (sc_prev_mask),
      .sc_next_mask (sc_next_mask),
      .scan_done    (scan_done),
      .slots_free   (rb_slots_free),
      .idle         (rb_idle),
      .bl_col       (bl_col),
      .bl_flags     (bl_flags),
      .sc_lead_blank(sc_lead_blank)
  );

  anm_winsum u_winsum (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_frame_last(sc_frame_last),
      .sc_row       (sc_row),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_col_valid (sc_col_valid),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .sc_prev_mask (sc_prev_mask),
      .sc_next_mask (sc_next_mask),
      .sc_lead_blank(sc_lead_blank),
      .ws_valid     (ws_valid),
      .ws_row       (ws_row),
      .ws_col       (ws_col),
      .ws_row_last  (ws_row_last),
      .ws_frame_last(ws_frame_last),
      .ws_look      (ws_look),
      .ws_fp_prev   (ws_fp_prev),
      .ws_fp_cur    (ws_fp_cur),
      .ws_fp_next   (ws_fp_next),
      .ws_fp_valid  (ws_fp_valid),
      .ws_fp_blank  (ws_fp_blank),
      .ws_blank     (ws_blank),
      .ws_lp_prev   (ws_lp_prev),
      .ws_lp_cur    (ws_lp_cur),
      .ws_lp_next   (ws_lp_next)
  );

  anm_os u_os (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .kp_wr_en     (kp_wr_en),
      .kp_wr_addr   (kp_wr_addr),
      .kp_wr_data   (kp_wr_data),
      .sc_valid     (sc_valid),
      .sc_first     (sc_first),
      .sc_last      (sc_last),
      .sc_lead_col  (sc_lead_col),
      .sc_lead_valid(sc_lead_valid),
      .sc_lead_data (sc_lead_data),
      .sc_col_data  (sc_col_data),
      .sc_arm_a_mask(sc_arm_a_mask),
      .sc_arm_b_mask(sc_arm_b_mask),
      .sc_lead_blank(sc_lead_blank),
      .os_look      (os_look)
  );

  anm_decide u_decide (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .sh_wr_en     (sh_wr_en),
      .sh_wr_pooled (sh_wr_pooled),
      .sh_wr_addr   (sh_wr_addr),
      .sh_wr_data   (sh_wr_data),
      .ws_valid     (ws_valid),
      .ws_row       (ws_row),
      .ws_col       (ws_col),
      .ws_row_last  (ws_row_last),
      .ws_frame_last(ws_frame_last),
      .ws_look      (ws_look),
      .ws_fp_prev   (ws_fp_prev),
      .ws_fp_cur    (ws_fp_cur),
      .ws_fp_next   (ws_fp_next),
      .ws_fp_valid  (ws_fp_valid),
      .ws_lp_prev   (ws_lp_prev),
      .ws_lp_cur    (ws_lp_cur),
      .ws_lp_next   (ws_lp_next),
      .os_look      (os_look),
      .cm_look_pass (cm_look_pass),
      .cm_pool_pass (cm_pool_pass),
      .ws_blank     (ws_blank),
      .ws_fp_blank  (ws_fp_blank),
      .dc_valid     (dc_valid),
      .dc_row       (dc_row),
      .dc_col       (dc_col),
      .dc_row_last  (dc_row_last),
      .dc_frame_last(dc_frame_last),
      .dc_mask      (dc_mask),
      .dc_fused     (dc_fused),
      .dc_cut       (dc_cut),
      .dc_fp_prev   (dc_fp_prev),
      .dc_fp_cur    (dc_fp_cur),
      .dc_fp_next   (dc_fp_next),
      .dc_fp_valid  (dc_fp_valid),
      .dc_lp_prev   (dc_lp_prev),
      .dc_lp_cur    (dc_lp_cur),
      .dc_lp_next   (dc_lp_next),
      .dc_snr_p     (dc_snr_p),
      .dc_snr_n     (dc_snr_n),
      .dc_snr_z     (dc_snr_z),
      .dc_snr_l     (dc_snr_l),
      .dc_blank     (dc_blank),
      .dc_fp_blank  (dc_fp_blank)
  );

  anm_cmap #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_cmap (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_cfg          (job_cfg),
      .job_clear        (job_clear),
      .job_run          (job_run),
      .unwind           (unwind),
      .rd_cmd_valid     (rd2_cmd_valid),
      .rd_cmd_ready     (rd2_cmd_ready),
      .rd_cmd_addr      (rd2_cmd_addr),
      .rd_cmd_beats     (rd2_cmd_beats),
      .rd_valid         (cmrd_valid),
      .rd_data          (cmrd_data),
      .cm_room          (cm_room),
      .cm_step          (cm_step),
      .ws_valid         (ws_valid),
      .ws_row           (ws_row),
      .ws_col           (ws_col),
      .ws_row_last      (ws_row_last),
      .ws_frame_last    (ws_frame_last),
      .ws_look          (ws_look),
      .ws_blank         (ws_blank),
      .cm_look_pass     (cm_look_pass),
      .cm_pool_pass     (cm_pool_pass),
      .wr_req_valid     (cw_req_valid),
      .wr_req_ready     (cw_req_ready),
      .wr_req_addr      (cw_req_addr),
      .wr_req_beats     (cw_req_beats),
      .wr_req_last_words(cw_req_last_words),
      .wr_data_valid    (cw_data_valid),
      .wr_data_ready    (cw_data_ready),
      .wr_data          (cw_data),
      .wr_ack           (cw_ack),
      .idle             (cm_idle)
  );

  anm_peak u_peak (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .dc_valid     (dc_valid),
      .dc_row       (dc_row),
      .dc_col       (dc_col),
      .dc_row_last  (dc_row_last),
      .dc_frame_last(dc_frame_last),
      .dc_mask      (dc_mask),
      .dc_fused     (dc_fused),
      .dc_cut       (dc_cut),
      .dc_fp_prev   (dc_fp_prev),
      .dc_fp_cur    (dc_fp_cur),
      .dc_fp_next   (dc_fp_next),
      .dc_fp_valid  (dc_fp_valid),
      .dc_lp_prev   (dc_lp_prev),
      .dc_lp_cur    (dc_lp_cur),
      .dc_lp_next   (dc_lp_next),
      .dc_snr_p     (dc_snr_p),
      .dc_snr_n     (dc_snr_n),
      .dc_snr_z     (dc_snr_z),
      .dc_snr_l     (dc_snr_l),
      .dc_blank     (dc_blank),
      .dc_fp_blank  (dc_fp_blank),
      .pk_valid     (pk_valid),
      .pk_frame_end (pk_frame_end),
      .pk_row       (pk_row),
      .pk_col       (pk_col),
      .pk_mask      (pk_mask),
      .pk_npart     (pk_npart),
      .pk_snr       (pk_snr),
      .pk_noise_zero(pk_noise_zero),
      .pk_cut_zero  (pk_cut_zero),
      .pk_fp        (pk_fp),
      .pk_roff      (pk_roff),
      .pk_doff      (pk_doff),
      .pk_cut       (pk_cut),
      .pk_blank     (pk_blank),
      .pk_det       (pk_det)
  );

  anm_dres #(
      .MAX_RANGE  (MAX_RANGE),
      .MAX_DOPPLER(MAX_DOPPLER)
  ) u_dres (
      .clk           (clk),
      .rst_n         (rst_n),
      .job_cfg       (job_cfg),
      .job_clear     (job_clear),
      .unwind        (unwind),
      .st_check_done (st_check_done),
      .st_alias      (st_alias),
      .pk_valid      (pk_valid),
      .pk_frame_end  (pk_frame_end),
      .pk_row        (pk_row),
      .pk_col        (pk_col),
      .pk_det        (pk_det),
      .pk_mask       (pk_mask),
      .pk_blank      (pk_blank),
      .pk_snr        (pk_snr),
      .pk_noise_zero (pk_noise_zero),
      .pk_cut_zero   (pk_cut_zero),
      .pk_roff       (pk_roff),
      .pk_doff       (pk_doff),
      .pk_cut        (pk_cut),
      .det_room      (det_room),
      .dr_valid      (dr_valid),
      .dr_frame_end  (dr_frame_end),
      .dr_row        (dr_row),
      .dr_col        (dr_col),
      .dr_mask       (dr_mask),
      .dr_blank      (dr_blank),
      .dr_npart      (dr_npart),
      .dr_snr        (dr_snr),
      .dr_noise_zero (dr_noise_zero),
      .dr_cut_zero   (dr_cut_zero),
      .dr_roff       (dr_roff),
      .dr_doff       (dr_doff),
      .dr_cut        (dr_cut),
      .dr_state      (dr_state),
      .dr_fold       (dr_fold),
      .dr_nacc       (dr_nacc),
      .dr_matched    (dr_matched),
      .dr_match_d    (dr_match_d),
      .dr_match_step (dr_match_step),
      .list_overflow (dr_list_overflow),
      .table_overflow(dr_table_overflow),
      .idle          (dr_idle)
  );

  // In stagger mode gather writes the resolved entries
  assign job_stagger = job_cfg[`ANM_JOB_ST_MODE];
  assign gi_valid = job_stagger ? dr_valid : pk_valid;
  assign gi_frame_end = job_stagger ? dr_frame_end : pk_frame_end;
  assign gi_row = job_stagger ? dr_row : pk_row;
  assign gi_col = job_stagger ? dr_col : pk_col;
  assign gi_mask = job_stagger ? dr_mask : pk_mask;
  assign gi_npart = job_stagger ? dr_npart : pk_npart;
  assign gi_snr = job_stagger ? dr_snr : pk_snr;
  assign gi_noise_zero = job_stagger ? dr_noise_zero : pk_noise_zero;
  assign gi_cut_zero = job_stagger ? dr_cut_zero : pk_cut_zero;
  assign gi_fp = job_stagger ? {`ANM_FUSED_W{1'b0}} : pk_fp;
  assign gi_roff = job_stagger ? dr_roff : pk_roff;
  assign gi_doff = job_stagger ? dr_doff : pk_doff;
  assign gi_cut = job_stagger ? dr_cut : pk_cut;
  assign gi_blank = job_stagger ? dr_blank : pk_blank;
  assign gi_state = job_stagger ? dr_state : {`ANM_ST_STATE_W{1'b0}};
  assign gi_fold = job_stagger ? dr_fold : {`ANM_FOLD_W{1'b0}};
  assign gi_nacc = job_stagger ? dr_nacc : {`ANM_NACC_W{1'b0}};
  assign gi_matched = job_stagger ? dr_matched : {(`ANM_MAX_LOOKS - 1) {1'b0}};
  assign gi_match_d = job_stagger ? dr_match_d : {((`ANM_MAX_LOOKS - 1) * `ANM_MATCH_D_W) {1'b0}};
  assign gi_match_step = job_stagger ? dr_match_step : {((`ANM_MAX_LOOKS - 1) * `ANM_STEP_W) {1'b0}};

  // gather reads none of the clutter map fields, which would only add pins
  // around its register files in the unit layout
  anm_gather u_gather (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg[`ANM_JOB_BASE_W-1:0]),
      .job_stagger  (job_stagger),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .pk_valid     (gi_valid),
      .pk_frame_end (gi_frame_end),
      .pk_row       (gi_row),
      .pk_col       (gi_col),
      .pk_mask      (gi_mask),
      .pk_npart     (gi_npart),
      .pk_snr       (gi_snr),
      .pk_noise_zero(gi_noise_zero),
      .pk_cut_zero  (gi_cut_zero),
      .pk_fp        (gi_fp),
      .pk_roff      (gi_roff),
      .pk_doff      (gi_doff),
      .pk_cut       (gi_cut),
      .pk_blank     (gi_blank),
      .pk_state     (gi_state),
      .pk_fold      (gi_fold),
      .pk_nacc      (gi_nacc),
      .pk_matched   (gi_matched),
      .pk_match_d   (gi_match_d),
      .pk_match_step(gi_match_step),
      .det_room     (det_room),
      .rd_cmd_valid (rd1_cmd_valid),
      .rd_cmd_ready (rd1_cmd_ready),
      .rd_cmd_addr  (rd1_cmd_addr),
      .rd_cmd_beats (rd1_cmd_beats),
      .snap_valid   (snap_valid),
      .snap_ready   (snap_ready),
      .snap_data    (snap_data),
      .snap_last    (snap_last),
      .wr_req_valid (gw_req_valid),
      .wr_req_ready (gw_req_ready),
      .wr_req_addr  (gw_req_addr),
      .wr_req_beats (gw_req_beats),
      .wr_data_valid(gw_data_valid),
      .wr_data_ready(gw_data_ready),
      .wr_data      (gw_data),
      .wr_ack       (gw_ack),
      .record_count (gth_record_count),
      .overflow     (gth_overflow),
      .frame_done   (gth_frame_done),
      .idle         (gth_idle)
  );

  // intf sees every map word as the map writer takes it
  assign mw_fire = int_mw_valid && int_mw_ready;

  anm_intf #(
      .MAX_RANGE(MAX_RANGE)
  ) u_intf (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .job_clear    (job_clear),
      .unwind       (unwind),
      .mw_fire      (mw_fire),
      .mw_word      (int_word),
      .mw_look      (int_look),
      .mw_row_end   (int_row_end),
      .bl_col       (bl_col),
      .bl_flags     (bl_flags),
      .iw_req_valid (iw_req_valid),
      .iw_req_ready (iw_req_ready),
      .iw_req_addr  (iw_req_addr),
      .iw_req_beats (iw_req_beats),
      .iw_data_valid(iw_data_valid),
      .iw_data_ready(iw_data_ready),
      .iw_data      (iw_data),
      .iw_ack       (iw_ack),
      .intf_done    (intf_done),
      .intf_idle    (intf_idle),
      .blank_count  (blank_count)
  );

  anm_axi_wr u_axi_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .job_cfg          (job_cfg),
      .job_clear        (job_clear),
      .unwind           (unwind),
      .map_valid        (int_mw_valid),
      .map_ready        (int_mw_ready),
      .map_word         (int_word),
      .map_look         (int_look),
      .map_row_end      (int_row_end),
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
