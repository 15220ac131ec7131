// Angle peak unit
//
// The spectra of a record's looks are summed into a power buffer, and the last
// look's sums stream through the local-maximum search. The two best peaks get
// their offsets, dB and threshold test in a fixed pipeline, and each record
// descriptor takes its result in record order and leaves as one write. An
// empty record takes no result and is written in its turn.

`include "anm_angle_defs.vh"

module anm_angle_peak (
    input  wire                    clk,
    input  wire                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the grid sizes, the threshold and the record base are used here
    input  wire [  `ANG_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    job_clear,
    input  wire                    unwind,
    output wire                    peak_idle,
    // Record descriptors
    input  wire                    pd_valid,
    output wire                    pd_ready,
    input  wire [`ANG_COUNT_W-1:0] pd_index,
    input  wire [`ANG_LMASK_W-1:0] pd_looks,
    input  wire [            31:0] pd_cword0,
    input  wire [            31:0] pd_cword1,
    // Transform output, two bins a transfer
    input  wire                    fo_valid,
    output wire                    fo_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // The transfer order fixes every bin's place, so the bin tags go unused
    input  wire [   `ANG_AZ_W-1:0] fo_az0,
    input  wire [   `ANG_EL_W-1:0] fo_el0,
    input  wire [   `ANG_AZ_W-1:0] fo_az1,
    input  wire [   `ANG_EL_W-1:0] fo_el1,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `ANG_FFT_W-1:0] fo_re0,
    input  wire [  `ANG_FFT_W-1:0] fo_im0,
    input  wire [  `ANG_FFT_W-1:0] fo_re1,
    input  wire [  `ANG_FFT_W-1:0] fo_im1,
    input  wire                    fo_last,
    input  wire                    fo_look_last,
    // Angle record writes
    output wire                    gw_req_valid,
    input  wire                    gw_req_ready,
    output wire [ `ANM_ADDR_W-1:0] gw_req_addr,
    output wire [`ANM_BEATS_W-1:0] gw_req_beats,
    output wire                    gw_data_valid,
    input  wire                    gw_data_ready,
    output wire [ `ANM_DATA_W-1:0] gw_data
);

  localparam POWER_W = `ANG_POWER_W;
  localparam BIN_W = `ANG_BIN_W;
  localparam AZ_W = `ANG_AZ_W;
  localparam EL_W = `ANG_EL_W;
  localparam DB_W = `ANG_DB_W;
  localparam OFFSET_W = `ANG_OFFSET_W;
  localparam COUNT_W = `ANG_COUNT_W;
  localparam LMASK_W = `ANG_LMASK_W;
  localparam PEAK_W = BIN_W + DB_W + 2 * OFFSET_W;
  localparam RESULT_W = 2 * PEAK_W + 1;
  localparam RESULT_DEPTH = 2;
  localparam RESULT_COUNT_W = 2;
  localparam DESC_W = COUNT_W + LMASK_W + 64;
  localparam DESC_DEPTH = 4;
  localparam DESC_COUNT_W = 3;
  localparam [`ANM_BEATS_W-1:0] ONE_BEAT = 1;
  localparam RECORD_SHIFT = 5;

  // Record words
  localparam WORD_W = 32;
  localparam INDEX_LSB = 16;
  localparam EMPTY_BIT = 4;
  localparam VALID1_BIT = 5;
  localparam VALID2_BIT = 6;
  localparam EL_LSB = 8;
  localparam DB_LSB = 16;

  localparam [1:0] OUT_IDLE = 2'd0;
  localparam [1:0] OUT_REQUEST = 2'd1;
  localparam [1:0] OUT_DATA = 2'd2;

  wire drop = job_clear || unwind;

  // Job values, with NE_LOG2 above 3 held at 3 (the config check refuses it)
  wire [`ANG_LOG2_W-1:0] job_ne_log2 = job_cfg[`ANG_JOB_NE_LOG2];
  wire [`ANG_LOG2_W-1:0] job_na_log2 = job_cfg[`ANG_JOB_NA_LOG2];
  wire [AZ_W-1:0] az_one = 1;

  reg [1:0] ne_log2_reg;
  reg [AZ_W-1:0] na_last_reg;
  reg [`ANG_THR_W-1:0] threshold_reg;
  reg [`ANM_ADDR_W-1:0] base_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ne_log2_reg   <= 2'd0;
      na_last_reg   <= {AZ_W{1'b0}};
      threshold_reg <= {`ANG_THR_W{1'b0}};
      base_reg      <= {`ANM_ADDR_W{1'b0}};
    end else begin
      ne_log2_reg   <= job_ne_log2[2] ? 2'd3 : job_ne_log2[1:0];
      na_last_reg   <= (az_one << job_na_log2) - 1'b1;
      threshold_reg <= job_cfg[`ANG_JOB_THR];
      base_reg      <= job_cfg[`ANG_JOB_ABASE];
    end
  end

  // Transfer acceptance. The first transfer of a last look waits until the
  // search has handed on the previous record, and earlier looks only touch
  // the power buffer, so they pass.
  reg  in_last_look_reg;
  reg  search_busy_reg;

  wire search_release;
  wire starts_search = fo_valid && fo_look_last && !in_last_look_reg;
  assign fo_ready = unwind || !(starts_search && search_busy_reg);
  wire take = fo_valid && fo_ready && !drop;

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      in_last_look_reg <= 1'b0;
      search_busy_reg  <= 1'b0;
    end else begin
      if (take) begin
        in_last_look_reg <= fo_look_last && !fo_last;
      end
      if (take && starts_search) begin
        search_busy_reg <= 1'b1;
      end else if (search_release) begin
        search_busy_reg <= 1'b0;
      end
    end
  end

  // Power sums
  wire sum_valid;
  wire [POWER_W-1:0] sum0;
  wire [POWER_W-1:0] sum1;
  wire sum_end;
  wire power_first_look;
  wire power_busy;

  anm_angle_peak_power u_power (
      .clk       (clk),
      .rst_n     (rst_n),
      .drop      (drop),
      .take      (take),
      .re0       (fo_re0),
      .im0       (fo_im0),
      .re1       (fo_re1),
      .im1       (fo_im1),
      .look_end  (fo_last),
      .look_last (fo_look_last),
      .sum_valid (sum_valid),
      .sum0      (sum0),
      .sum1      (sum1),
      .sum_end   (sum_end),
      .first_look(power_first_look),
      .busy      (power_busy)
  );

  // Search
  wire search_done;
  wire second_valid;
  wire [POWER_W-1:0] first_power;
  wire [POWER_W-1:0] first_left;
  wire [POWER_W-1:0] first_right;
  wire [POWER_W-1:0] first_up;
  wire [POWER_W-1:0] first_down;
  wire [BIN_W-1:0] first_bin;
  wire [POWER_W-1:0] second_power;
  wire [POWER_W-1:0] second_left;
  wire [POWER_W-1:0] second_right;
  wire [POWER_W-1:0] second_up;
  wire [POWER_W-1:0] second_down;
  wire [BIN_W-1:0] second_bin;
  wire search_unit_busy;

  anm_angle_peak_search u_search (
      .clk           (clk),
      .rst_n         (rst_n),
      .drop          (drop),
      .ne_log2       (ne_log2_reg),
      .na_last       (na_last_reg),
      .sum_valid     (sum_valid),
      .sum0          (sum0),
      .sum1          (sum1),
      .sum_end       (sum_end),
      .release_result(search_release),
      .done          (search_done),
      .second_valid  (second_valid),
      .first_power   (first_power),
      .first_left    (first_left),
      .first_right   (first_right),
      .first_up      (first_up),
      .first_down    (first_down),
      .first_bin     (first_bin),
      .second_power  (second_power),
      .second_left   (second_left),
      .second_right  (second_right),
      .second_up     (second_up),
      .second_down   (second_down),
      .second_bin    (second_bin),
      .busy          (search_unit_busy)
  );

  // Finish, admitted while the result queue has room for every record in
  // flight
  reg [RESULT_COUNT_W-1:0] in_flight_reg;
  wire [RESULT_COUNT_W-1:0] result_count;
  wire finish_valid;
  wire finish_busy;
  wire [PEAK_W-1:0] finish_first;
  wire [PEAK_W-1:0] finish_second;
  wire finish_second_valid;

  wire [RESULT_COUNT_W:0] committed = {1'b0, result_count} + {1'b0, in_flight_reg};
  wire finish_start = search_done && !search_release && !drop &&
      (committed < RESULT_DEPTH[RESULT_COUNT_W:0]);

  always @(posedge clk) begin
    if (!rst_n || drop) begin
      in_flight_reg <= {RESULT_COUNT_W{1'b0}};
    end else begin
      in_flight_reg <= in_flight_reg + {{(RESULT_COUNT_W - 1) {1'b0}}, finish_start} -
          {{(RESULT_COUNT_W - 1) {1'b0}}, finish_valid};
    end
  end

  anm_angle_peak_finish #(
      .PEAK_W(PEAK_W)
  ) u_finish (
      .clk             (clk),
      .rst_n           (rst_n),
      .drop            (drop),
      .ne_log2         (ne_log2_reg),
      .threshold       (threshold_reg),
      .start           (finish_start),
      .second_valid    (second_valid),
      .first_power     (first_power),
      .first_left      (first_left),
      .first_right     (first_right),
      .first_up        (first_up),
      .first_down      (first_down),
      .first_bin       (first_bin),
      .second_power    (second_power),
      .second_left     (second_left),
      .second_right    (second_right),
      .second_up       (second_up),
      .second_down     (second_down),
      .second_bin      (second_bin),
      .release_result  (search_release),
      .out_valid       (finish_valid),
      .out_first       (finish_first),
      .out_second      (finish_second),
      .out_second_valid(finish_second_valid),
      .busy            (finish_busy)
  );

  // Result and descriptor queues
  wire result_valid;
  wire result_pop;
  wire [RESULT_W-1:0] result_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Admission keeps the queue from filling, which the checker asserts
  wire result_room;
  /* verilator lint_on UNUSEDSIGNAL */

  anm_fifo #(
      .WIDTH  (RESULT_W),
      .DEPTH  (RESULT_DEPTH),
      .COUNT_W(RESULT_COUNT_W)
  ) u_results (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drop),
      .in_valid (finish_valid),
      .in_ready (result_room),
      .in_data  ({finish_second_valid, finish_first, finish_second}),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result_head),
      .count    (result_count)
  );

  wire desc_room;
  wire desc_valid;
  wire desc_pop;
  wire [DESC_W-1:0] desc_head;
  /* verilator lint_off UNUSEDSIGNAL */
  // Emptiness is read from out_valid
  wire [DESC_COUNT_W-1:0] desc_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pd_ready = unwind || desc_room;

  anm_fifo #(
      .WIDTH  (DESC_W),
      .DEPTH  (DESC_DEPTH),
      .COUNT_W(DESC_COUNT_W)
  ) u_descriptors (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drop),
      .in_valid (pd_valid && !drop),
      .in_ready (desc_room),
      .in_data  ({pd_index, pd_looks, pd_cword1, pd_cword0}),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc_head),
      .count    (desc_count)
  );

  // Record assembly
  wire [COUNT_W-1:0] head_index = desc_head[DESC_W-1-:COUNT_W];
  wire [LMASK_W-1:0] head_looks = desc_head[64+:LMASK_W];
  wire [WORD_W-1:0] head_cword1 = desc_head[32+:WORD_W];
  wire [WORD_W-1:0] head_cword0 = desc_head[0+:WORD_W];
  wire head_empty = (head_looks == {LMASK_W{1'b0}});

  wire record_second_valid = !head_empty && result_head[RESULT_W-1];
  wire [PEAK_W-1:0] record_first = result_head[PEAK_W+:PEAK_W];
  wire [PEAK_W-1:0] record_second = result_head[0+:PEAK_W];

  // Peak words: {bin, DB, EOFF, AOFF} into the two words of the record
  function [2*WORD_W-1:0] peak_words;
    input [PEAK_W-1:0] peak;
    input [1:0] ne_log2;
    input shown;
    reg [ BIN_W-1:0] bin;
    reg [WORD_W-1:0] place;
    begin
      bin   = peak[PEAK_W-1-:BIN_W];
      place = {WORD_W{1'b0}};
      case (ne_log2)
        2'd0: place[AZ_W-1:0] = bin[AZ_W-1:0];
        2'd1: place[AZ_W-1:0] = bin[AZ_W:1];
        2'd2: place[AZ_W-1:0] = bin[AZ_W+1:2];
        default: place[AZ_W-1:0] = bin[AZ_W+2:3];
      endcase
      place[EL_LSB+:EL_W] = bin[EL_W-1:0] & ~({EL_W{1'b1}} << ne_log2);
      place[DB_LSB+:DB_W] = peak[2*OFFSET_W+:DB_W];
      peak_words = shown ? {peak[0+:2*OFFSET_W], place} : {(2 * WORD_W) {1'b0}};
    end
  endfunction

  reg [WORD_W-1:0] head_word0;
  always @(*) begin
    head_word0 = {WORD_W{1'b0}};
    head_word0[LMASK_W-1:0] = head_looks;
    head_word0[EMPTY_BIT] = head_empty;
    head_word0[VALID1_BIT] = !head_empty;
    head_word0[VALID2_BIT] = record_second_valid;
    head_word0[INDEX_LSB+:COUNT_W] = head_index;
  end

  wire [`ANM_DATA_W-1:0] head_record = {
    {WORD_W{1'b0}},
    head_cword1,
    head_cword0,
    peak_words(record_second, ne_log2_reg, record_second_valid),
    peak_words(record_first, ne_log2_reg, !head_empty),
    head_word0
  };
  wire [`ANM_ADDR_W-1:0] head_offset = {
    {(`ANM_ADDR_W - COUNT_W - RECORD_SHIFT) {1'b0}}, head_index, {RECORD_SHIFT{1'b0}}
  };
  wire [`ANM_ADDR_W-1:0] head_addr = base_reg + head_offset;

  // Output: the request, then its beat
  reg [1:0] out_state_reg;
  reg [`ANM_ADDR_W-1:0] out_addr_reg;
  reg [`ANM_DATA_W-1:0] out_record_reg;

  wire head_ready = desc_valid && (head_empty || result_valid) && !drop;
  wire out_free = (out_state_reg == OUT_IDLE) || ((out_state_reg == OUT_DATA) && gw_data_ready);
  wire load = head_ready && out_free;
  assign desc_pop   = load;
  assign result_pop = load && !head_empty;

  // While unwinding a request already offered is kept until it is taken and
  // its beat follows, because anm_axi_wr takes both at once then. peak_idle
  // is high by the third cycle of unwind when gw_req_ready and gw_data_ready
  // stay high, as anm_axi_wr keeps them while unwinding.
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      out_state_reg <= OUT_IDLE;
    end else begin
      case (out_state_reg)
        OUT_REQUEST: begin
          if (gw_req_ready) begin
            out_state_reg <= OUT_DATA;
          end
        end
        OUT_DATA: begin
          if (gw_data_ready) begin
            out_state_reg <= load ? OUT_REQUEST : OUT_IDLE;
          end
        end
        default: begin
          if (load) begin
            out_state_reg <= OUT_REQUEST;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (load) begin
      out_addr_reg   <= head_addr;
      out_record_reg <= head_record;
    end
  end

  assign gw_req_valid = (out_state_reg == OUT_REQUEST);
  assign gw_req_addr = out_addr_reg;
  assign gw_req_beats = ONE_BEAT;
  assign gw_data_valid = (out_state_reg == OUT_DATA);
  assign gw_data = out_record_reg;

  assign peak_idle = (out_state_reg == OUT_IDLE) && !desc_valid && !result_valid &&
      (in_flight_reg == {RESULT_COUNT_W{1'b0}}) && !search_busy_reg && !search_unit_busy &&
      !power_busy && !finish_busy && power_first_look;

endmodule
