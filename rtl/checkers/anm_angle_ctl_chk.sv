// Bound checks of the angle sequencer

`include "anm_angle_defs.vh"

module anm_angle_ctl_chk #(
    // Cycles every unit needs to reach idle once unwind is high
    parameter longint UNIT_DRAIN = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    head_valid,
    input logic [  `ANG_JOB_W-1:0] head_job,
    input logic [            31:0] wd_budget,
    input logic                    abort_req,
    input logic                    job_start,
    input logic                    job_end,
    input logic [ `ANG_CODE_W-1:0] end_code,
    input logic [`ANG_COUNT_W-1:0] end_records,
    input logic [  `ANG_CFG_W-1:0] end_cfg,
    input logic                    wd_expire,
    input logic                    ctl_checking,
    input logic                    ctl_unwinding,
    input logic [  `ANG_JOB_W-1:0] job_cfg,
    input logic                    job_clear,
    input logic                    unwind,
    input logic                    chk_en,
    input logic [   `ANG_CH_W-1:0] chk_index,
    input logic [ `ANG_CHAN_W-1:0] chk_entry,
    input logic                    rd0_cmd_valid,
    input logic                    rd0_cmd_ready,
    input logic [ `ANM_ADDR_W-1:0] rd0_cmd_addr,
    input logic [`ANM_BEATS_W-1:0] rd0_cmd_beats,
    input logic [ `ANM_RTAG_W-1:0] rd0_cmd_tag,
    input logic                    cube_valid,
    input logic                    cube_ready,
    input logic [ `ANM_DATA_W-1:0] cube_data,
    input logic                    rd1_cmd_valid,
    input logic                    rd1_cmd_ready,
    input logic [ `ANM_ADDR_W-1:0] rd1_cmd_addr,
    input logic [`ANM_BEATS_W-1:0] rd1_cmd_beats,
    input logic                    pd_valid,
    input logic                    pd_ready,
    input logic [`ANG_COUNT_W-1:0] pd_index,
    input logic [`ANG_LMASK_W-1:0] pd_looks,
    input logic [            31:0] pd_cword0,
    input logic [            31:0] pd_cword1,
    input logic                    cd_valid,
    input logic                    cd_ready,
    input logic [`ANG_LMASK_W-1:0] cd_looks,
    input logic [    `ANG_D_W-1:0] cd_doppler,
    input logic [ `ANG_DOFF_W-1:0] cd_doff,
    input logic [ `ANG_FOLD_W-1:0] cd_fold,
    input logic                    rec_ack,
    input logic                    rd_err_valid,
    input logic                    wr_err_valid,
    input logic                    rd_idle,
    input logic                    wr_idle,
    input logic                    cal_idle,
    input logic                    fft_idle,
    input logic                    peak_idle,
    input logic                    m_axi_arvalid,
    input logic                    m_axi_arready,
    input logic [   `ANM_ID_W-1:0] m_axi_arid,
    input logic                    m_axi_rvalid,
    input logic                    m_axi_rready,
    input logic [   `ANM_ID_W-1:0] m_axi_rid,
    input logic                    m_axi_rlast,
    input logic                    m_axi_awvalid,
    input logic                    m_axi_awready,
    input logic                    m_axi_bvalid,
    input logic                    m_axi_bready
);

  // Job-end bound
  localparam longint T_CHK = 192;
  localparam longint RECORD_MARGIN = 32;
  localparam int AHEAD_LIMIT = 5;

  // Per-look and per-record times of the transform and the peak search, as
  // the units state them for a grid of na x ne bins
  function automatic longint t_look(input int na, input int ne);
    return longint'(2 * na * ne) + 400;
  endfunction

  function automatic longint t_rec(input int na, input int ne);
    return longint'(2 * na * ne) + 200;
  endfunction

  // Job bookkeeping. The age is 1 in the cycle after job_start.
  logic job_open;
  logic [`ANG_JOB_W-1:0] job_word;
  longint age;
  logic [31:0] budget;
  logic stopped;
  logic [`ANG_CODE_W-1:0] first_cause;
  longint stop_age;
  logic cmd_seen;

  wire [`ANG_CODE_W-1:0] cause_now = abort_req ? `ANG_CODE_ABORTED :
      (rd_err_valid || wr_err_valid) ? `ANG_CODE_BUS :
      wd_expire ? `ANG_CODE_TIMEOUT : 3'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open <= 1'b0;
      age <= 0;
      stopped <= 1'b0;
      first_cause <= '0;
      stop_age <= 0;
      cmd_seen <= 1'b0;
    end else begin
      if (job_start) begin
        job_open <= 1'b1;
        job_word <= head_job;
        budget <= wd_budget;
        age <= 1;
        stopped <= 1'b0;
        first_cause <= '0;
        stop_age <= 0;
        cmd_seen <= 1'b0;
      end else begin
        if (job_end) job_open <= 1'b0;
        age <= age + 1;
        if (job_open && !job_end && !stopped && cause_now != 3'd0) begin
          stopped <= 1'b1;
          first_cause <= cause_now;
          stop_age <= age;
        end
        if (rd0_cmd_valid || rd1_cmd_valid) cmd_seen <= 1'b1;
      end
    end
  end

  // Job fields
  wire [12:0] f_count = job_word[`ANG_JOB_COUNT];
  wire [2:0] f_looks = job_word[`ANG_JOB_LOOKS];
  wire [3:0] f_mask = job_word[`ANG_JOB_MASK];
  wire f_stagger = job_word[`ANG_JOB_STAGGER];
  wire f_comp = job_word[`ANG_JOB_COMP];
  wire [2:0] f_na_log2 = job_word[`ANG_JOB_NA_LOG2];
  wire [2:0] f_ne_log2 = job_word[`ANG_JOB_NE_LOG2];
  wire [4:0] f_slots = job_word[`ANG_JOB_SLOTS];
  wire [8:0] f_dsize = job_word[`ANG_JOB_DSIZE];
  wire [39:0] f_rbase = job_word[`ANG_JOB_RBASE];
  wire [39:0] f_sbase = job_word[`ANG_JOB_SBASE];
  wire [39:0] f_abase = job_word[`ANG_JOB_ABASE];
  wire [3:0] f_span = (f_looks >= 3'd4) ? 4'hF : 4'((1 << f_looks) - 1);

  // Start and end
  a_start_head :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_start |-> head_valid && !job_open)
  else $error("job_start without head_valid or while a job runs");

  a_clear_start :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_clear == job_start)
  else $error("job_clear is not the job_start pulse");

  a_cfg_at_start :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_start |-> job_cfg == head_job)
  else $error("job_cfg does not show the head job in the start cycle");

  a_cfg_stable :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && !job_start |-> job_cfg == job_word)
  else $error("job_cfg changed within the job");

  a_end_once :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |-> job_open && !job_start)
  else $error("job_end without a running job");

  a_end_code :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) job_end |->
      end_code >= `ANG_CODE_DONE && end_code <= `ANG_CODE_ABORTED)
  else $error("job_end with code %0d", $sampled(end_code));

  a_code_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      !job_end |-> end_code == '0 && end_cfg == '0)
  else $error("end code or config bits outside job_end");

  // Config check: the channel entries in cycles 1 to 192, every bit on the
  // raw fields, and a failing job ends in cycle T_chk + 3 with no command
  logic pos_bad;
  logic entry_due;
  int   entries_read;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      pos_bad <= 1'b0;
      entry_due <= 1'b0;
      entries_read <= 0;
    end else begin
      entry_due <= chk_en;
      if (chk_en) entries_read <= entries_read + 1;
      if (entry_due && chk_entry[`ANG_CHAN_EN] &&
          ((int'(chk_entry[`ANG_CHAN_APOS]) >= (1 << f_na_log2)) ||
           (int'(chk_entry[`ANG_CHAN_EPOS]) >= (1 << f_ne_log2)) ||
           (f_comp && int'(chk_entry[`ANG_CHAN_SLOT]) >= int'(f_slots)))) begin
        pos_bad <= 1'b1;
      end
    end
  end

  logic [`ANG_CFG_W-1:0] expect_cfg;

  always_comb begin
    expect_cfg = '0;
    expect_cfg[`ANG_CFG_COUNT] = (f_count == 0) || (f_count > 4096);
    expect_cfg[`ANG_CFG_LOOKS] = (f_looks == 0) || (f_looks > 4);
    expect_cfg[`ANG_CFG_MASK] = (f_mask & ~f_span) != 0;
    expect_cfg[`ANG_CFG_GRID] = (f_na_log2 < 4) || (f_ne_log2 > 3);
    expect_cfg[`ANG_CFG_COMP] = f_comp && ((f_slots == 0) || (f_slots > 16) || (f_dsize == 0) ||
                                           (f_dsize > 256));
    expect_cfg[`ANG_CFG_ALIGN] = (f_rbase[4:0] != 0) || (f_sbase[4:0] != 0) || (f_abase[4:0] != 0);
    expect_cfg[`ANG_CFG_POS] = pos_bad;
  end

  a_chk_reads :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      chk_en |-> job_open && ctl_checking && age >= 1 && age <= T_CHK && longint'(chk_index) == age - 1)
  else $error("channel entry %0d read in cycle %0d", $sampled(chk_index), $sampled(age));

  a_chk_all :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && !stopped && age >= 1 && age <= T_CHK |-> chk_en)
  else $error("channel entry read missing in cycle %0d", $sampled(age));

  a_checking :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && !stopped && !job_start |-> ctl_checking == (age >= 1 && age <= T_CHK + 2))
  else $error("CHECKING wrong in cycle %0d", $sampled(age));

  a_checking_stop :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      ctl_checking |-> job_open && !ctl_unwinding)
  else $error("CHECKING outside the check");

  a_config_end :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && !job_start && !stopped && age == T_CHK + 3 && expect_cfg != '0 |->
        job_end && end_code == `ANG_CODE_CONFIG && end_cfg == expect_cfg && end_records == '0)
  else
    $error(
        "config check gave %h and code %0d, expected %h at cycle T_chk + 3",
        $sampled(
            end_cfg
        ),
        $sampled(
            end_code
        ),
        $sampled(
            expect_cfg
        )
    );

  a_config_only_bad :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code == `ANG_CODE_CONFIG |-> age == T_CHK + 3 && expect_cfg != '0 &&
        !cmd_seen && entries_read == `ANG_CHANNELS)
  else $error("CONFIG end that is late, unfounded or after a read command");

  a_bad_no_run :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && age > T_CHK + 2 && expect_cfg != '0 |-> !rd0_cmd_valid && !rd1_cmd_valid)
  else $error("read command in a job that fails its config check");

  a_no_cmd_check :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && age <= T_CHK + 3 |-> !rd0_cmd_valid && !rd1_cmd_valid && !pd_valid && !cd_valid)
  else $error("command or descriptor before the check ended");

  // Watchdog: expiry in cycle B+1 unless the job ended or stopped first
  a_wd_when :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      wd_expire |-> job_open && budget != 0 && age == longint'(budget) + 1 && !stopped)
  else $error("watchdog expired in cycle %0d with budget %0d", $sampled(age), $sampled(budget));

  a_wd_due :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && !job_start && !stopped && !job_end && budget != 0 &&
        age == longint'(budget) + 1 |-> wd_expire)
  else $error("watchdog did not expire in cycle B+1");

  // Stop causes: the first decides, the job unwinds and sends nothing more
  a_stop_unwinds :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_open && stopped && !job_end |-> unwind)
  else $error("job stopped and not unwinding");

  a_unwind_status :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n)) ctl_unwinding == unwind)
  else $error("UNWINDING differs from unwind");

  a_unwind_quiet :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      unwind |-> !rd0_cmd_valid && !rd1_cmd_valid && !pd_valid && !cd_valid)
  else $error("command or descriptor while unwinding");

  a_cause_code :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code != `ANG_CODE_CONFIG |->
        (stopped ? end_code == first_cause : end_code == `ANG_CODE_DONE))
  else $error("job ended %0d, first cause %0d", $sampled(end_code), $sampled(first_cause));

  a_end_idle :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && job_end && end_code != `ANG_CODE_CONFIG |->
        $past(rd_idle && wr_idle && cal_idle && fft_idle && peak_idle))
  else $error("job ended with a unit or the AXI port busy");

  // No new burst on AR or AW once unwinding has begun
  a_unwind_no_ar :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $past(unwind) && m_axi_arvalid |-> $past(m_axi_arvalid))
  else $error("new AR while unwinding");

  a_unwind_no_aw :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      $past(rst_n) && $past(unwind) && m_axi_awvalid |-> $past(m_axi_awvalid))
  else $error("new AW while unwinding");

  // Handshakes of the sequencer outputs, except where a stop withdraws them
  a_rd0_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      rd0_cmd_valid && !rd0_cmd_ready |=> rd0_cmd_valid && $stable(
      rd0_cmd_addr
  ) || unwind)
  else $error("record read withdrawn or changed before ready");

  a_rd1_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      rd1_cmd_valid && !rd1_cmd_ready |=> rd1_cmd_valid && $stable(
      rd1_cmd_addr
  ) || unwind)
  else $error("snapshot read withdrawn or changed before ready");

  a_pd_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      pd_valid && !pd_ready |=> (pd_valid && $stable(
      {pd_index, pd_looks, pd_cword0, pd_cword1}
  )) || unwind)
  else $error("peak descriptor withdrawn or changed before ready");

  a_cd_held :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      cd_valid && !cd_ready |=> (cd_valid && $stable(
      {cd_looks, cd_doppler, cd_doff, cd_fold}
  )) || unwind)
  else $error("cal descriptor withdrawn or changed before ready");

  // Reference stream. Records are read in order at RBASE + 32j, at most
  // AHEAD_LIMIT past the oldest unacknowledged angle record; each record
  // taken gives a peak descriptor, a cal descriptor when a look is used and
  // one 24-beat snapshot read per used look at SBASE + 768(jL + l).
  wire rd0_fire = rd0_cmd_valid && rd0_cmd_ready && !unwind;
  wire rd1_fire = rd1_cmd_valid && rd1_cmd_ready && !unwind;
  wire cube_fire = cube_valid && cube_ready && !unwind;
  wire pd_fire = pd_valid && pd_ready && !unwind;
  wire cd_fire = cd_valid && cd_ready && !unwind;

  int reads_issued;
  int acks_seen;
  int records_taken;
  int pd_sent;
  logic [3:0] pd_expect_looks[$];
  logic [63:0] pd_expect_words[$];
  logic [3:0] cd_expect_looks[$];
  logic [28:0] cd_expect_fields[$];
  logic [39:0] snap_expect[$];

  function automatic logic [3:0] looks_used(input logic [255:0] data);
    logic [3:0] used;
    logic [1:0] state;
    used  = f_mask & ~data[31:28] & f_span;
    state = data[59:58];
    if (f_stagger) begin
      for (int l = 1; l < 4; l++) begin
        if (!(data[24+l] && (state == 2'd1 || state == 2'd2))) used[l] = 1'b0;
      end
    end
    return used;
  endfunction

  logic [3:0] take_looks;
  assign take_looks = looks_used(cube_data);

  always_ff @(posedge clk) begin
    if (!rst_n || job_start || unwind) begin
      if (!rst_n || job_start) begin
        reads_issued  <= 0;
        acks_seen     <= 0;
        records_taken <= 0;
        pd_sent       <= 0;
      end
      pd_expect_looks.delete();
      pd_expect_words.delete();
      cd_expect_looks.delete();
      cd_expect_fields.delete();
      snap_expect.delete();
    end else begin
      if (rd0_fire) reads_issued <= reads_issued + 1;
      if (rec_ack) acks_seen <= acks_seen + 1;
      if (pd_fire) begin
        pd_sent <= pd_sent + 1;
        void'(pd_expect_looks.pop_front());
        void'(pd_expect_words.pop_front());
      end
      if (cd_fire) begin
        void'(cd_expect_looks.pop_front());
        void'(cd_expect_fields.pop_front());
      end
      if (rd1_fire) void'(snap_expect.pop_front());
      if (cube_fire) begin
        records_taken <= records_taken + 1;
        pd_expect_looks.push_back(take_looks);
        pd_expect_words.push_back(cube_data[63:0]);
        if (take_looks != 0) begin
          cd_expect_looks.push_back(take_looks);
          cd_expect_fields.push_back(
              {f_stagger ? cube_data[63:60] : 4'd0, cube_data[95:80], cube_data[24:16]});
        end
        for (int l = 0; l < 4; l++) begin
          if (take_looks[l]) begin
            snap_expect.push_back(
                40'(longint'(f_sbase) + 768 * (longint'(records_taken) *
                                                                  longint'(f_looks) + longint'(l))));
          end
        end
      end
    end
  end

  a_rd0_cmd :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind) rd0_fire |->
      rd0_cmd_addr == 40'(longint'(f_rbase) + 32 * longint'(reads_issued)) &&
        rd0_cmd_beats == 1 && rd0_cmd_tag == '0 && reads_issued < int'(f_count))
  else $error("record read %0d at %h", $sampled(reads_issued), $sampled(rd0_cmd_addr));

  a_read_ahead :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      reads_issued - acks_seen <= AHEAD_LIMIT)
  else $error("records read more than %0d ahead of the acknowledged ones", AHEAD_LIMIT);

  a_taken_read :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      cube_fire |-> records_taken < reads_issued)
  else $error("record beat taken with no read issued");

  a_pd_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind) pd_fire |->
      pd_expect_looks.size() > 0 && int'(pd_index) == pd_sent &&
        pd_looks == pd_expect_looks[0] && {pd_cword1, pd_cword0} == pd_expect_words[0])
  else $error("peak descriptor %0d out of order or wrong", $sampled(pd_index));

  a_cd_order :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind) cd_fire |->
      cd_expect_looks.size() > 0 && cd_looks == cd_expect_looks[0] &&
        {cd_fold, cd_doff, cd_doppler} == cd_expect_fields[0])
  else $error("cal descriptor out of order, wrong, or for an empty record");

  a_snap_cmd :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind) rd1_fire |->
      snap_expect.size() > 0 && rd1_cmd_addr == snap_expect[0] &&
        rd1_cmd_beats == `ANG_SNAP_BEATS)
  else $error("snapshot read at %h is not the next used look", $sampled(rd1_cmd_addr));

  a_pd_before_next :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n) || unwind)
      cube_fire |-> pd_expect_looks.size() == 0 && cd_expect_looks.size() == 0)
  else $error("record taken before the previous record was dispatched");

  // Angle records written, counted up to the first write error
  int   count_ok;
  logic wr_err_seen;

  always_ff @(posedge clk) begin
    if (!rst_n || job_start) begin
      count_ok <= 0;
      wr_err_seen <= 1'b0;
    end else begin
      if (wr_err_valid) wr_err_seen <= 1'b1;
      if (rec_ack && !wr_err_valid && !wr_err_seen) count_ok <= count_ok + 1;
    end
  end

  a_records :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code != `ANG_CODE_CONFIG |-> int'(end_records) == count_ok)
  else $error("RESULT_RECORDS %0d, %0d acknowledged", $sampled(end_records), $sampled(count_ok));

  a_done_all :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code == `ANG_CODE_DONE |-> int'(end_records) == int'(f_count) &&
        reads_issued == int'(f_count) && pd_sent == int'(f_count))
  else $error("DONE with %0d of %0d records", $sampled(end_records), $sampled(f_count));

  // Read and write latencies from the cycle a burst is first offered to its
  // last beat or its response, stalls included
  longint ar_offer_age;
  longint aw_offer_age;
  longint ar_age_q[2][$];
  longint aw_age_q[$];
  longint read_max;
  longint write_max;
  logic ar_waiting;
  logic aw_waiting;

  wire ar_fire = m_axi_arvalid && m_axi_arready;
  wire r_end = m_axi_rvalid && m_axi_rready && m_axi_rlast;
  wire aw_fire = m_axi_awvalid && m_axi_awready;
  wire b_fire = m_axi_bvalid && m_axi_bready;
  wire ar_known = (m_axi_arid == `ANM_ARID_CUBE) || (m_axi_arid == `ANM_ARID_SNAP);
  wire r_known = (m_axi_rid == `ANM_ARID_CUBE) || (m_axi_rid == `ANM_ARID_SNAP);
  wire ar_id = m_axi_arid[0];
  wire r_id = m_axi_rid[0];
  longint ar_start;
  longint aw_start;

  assign ar_start = ar_waiting ? ar_offer_age : age;
  assign aw_start = aw_waiting ? aw_offer_age : age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_waiting <= 1'b0;
      aw_waiting <= 1'b0;
      read_max   <= 0;
      write_max  <= 0;
      ar_age_q[0].delete();
      ar_age_q[1].delete();
      aw_age_q.delete();
    end else begin
      ar_waiting <= m_axi_arvalid && !m_axi_arready;
      aw_waiting <= m_axi_awvalid && !m_axi_awready;
      if (m_axi_arvalid && !ar_waiting) ar_offer_age <= age;
      if (m_axi_awvalid && !aw_waiting) aw_offer_age <= age;
      if (ar_fire && ar_known) ar_age_q[ar_id].push_back(ar_start);
      if (aw_fire) aw_age_q.push_back(aw_start);
      if (r_end && r_known && ar_age_q[r_id].size() > 0) begin
        if (age - ar_age_q[r_id][0] > read_max) read_max <= age - ar_age_q[r_id][0];
        void'(ar_age_q[r_id].pop_front());
      end
      if (b_fire && aw_age_q.size() > 0) begin
        if (age - aw_age_q[0] > write_max) write_max <= age - aw_age_q[0];
        void'(aw_age_q.pop_front());
      end
    end
  end

  // DONE bound: T_chk + 3 + J ((n+5) R + n T_look + T_rec + W + 32), with n
  // the looks in MASK
  function automatic longint done_bound(input logic [`ANG_JOB_W-1:0] cfg, input longint r,
                                        input longint w);
    int na, ne, looks;
    logic [3:0] span;
    logic [3:0] mask;
    longint per_record;
    na = 1 << cfg[`ANG_JOB_NA_LOG2];
    ne = 1 << cfg[`ANG_JOB_NE_LOG2];
    span = (cfg[`ANG_JOB_LOOKS] >= 3'd4) ? 4'hF : 4'((1 << cfg[`ANG_JOB_LOOKS]) - 1);
    mask = cfg[`ANG_JOB_MASK] & span;
    looks = $countones(mask);
    per_record = (longint'(looks) + 5) * r + longint'(looks) * t_look(na, ne) + t_rec(na, ne) + w +
        RECORD_MARGIN;
    return T_CHK + 3 + longint'(cfg[`ANG_JOB_COUNT]) * per_record;
  endfunction

  a_done_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && end_code == `ANG_CODE_DONE |-> age <= done_bound(
      job_word, read_max, write_max
  ))
  else
    $error(
        "DONE job ended in cycle %0d, past its bound of %0d",
        $sampled(
            age
        ),
        $sampled(
            done_bound(job_word, read_max, write_max)
        )
    );

  // Unwinding ends by t + max(R, W, unit drain) + 3, where t is the cycle in
  // which the cause reaches the sequencer: abort_req, the error report, or
  // the watchdog expiry in cycle B+1
  longint drain;
  assign drain = (read_max > write_max) ? read_max : write_max;

  a_unwind_bound :
  assert property (@(posedge clk) disable iff (!$sampled(rst_n))
      job_end && stopped |-> age <= stop_age + ((drain > UNIT_DRAIN) ? drain : UNIT_DRAIN) + 3)
  else
    $error(
        "unwound job ended in cycle %0d, stopped in cycle %0d", $sampled(age), $sampled(stop_age)
    );

endmodule

// Bound at the top, where the read and write latencies can be measured on
// the AXI port
bind anm_angle anm_angle_ctl_chk u_angle_ctl_chk (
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
    .peak_idle    (peak_idle),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready)
);
