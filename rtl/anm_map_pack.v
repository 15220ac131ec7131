// Map row packer
//
// Takes integrated words one at a time and packs eight to a beat, word r of
// a row in lane r mod 8. The first word of each look row also sends a write
// request for the row (address and beat count). Looks follow each other in
// every fill index and the Doppler row steps once all looks are done.

`include "anm_defs.vh"

module anm_map_pack (
    input  wire                    clk,
    input  wire                    rst_n,
    // Only the size, Doppler window and map base fields are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `ANM_JOB_W-1:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                    job_clear,
    input  wire                    flush,
    input  wire                    drop,
    // Integrated words
    input  wire                    map_valid,
    output wire                    map_ready,
    input  wire [ `ANM_WORD_W-1:0] map_word,
    input  wire                    map_row_end,
    // Row requests
    output wire                    req_valid,
    input  wire                    req_ready,
    output wire [ `ANM_ADDR_W-1:0] req_addr,
    output wire [`ANM_BEATS_W-1:0] req_beats,
    // Packed beats, lane count 0 meaning all eight
    output wire                    beat_valid,
    input  wire                    beat_ready,
    output wire [ `ANM_DATA_W-1:0] beat_data,
    output wire [             2:0] beat_words,
    output wire                    busy
);

  localparam LANES = `ANM_LANES;
  localparam ROW_SHIFT = 11;

  // Job fields
  wire [         `ANM_RANGE_W-1:0] range = job_cfg[`ANM_JOB_RANGE];
  wire [         `ANM_NLOOK_W-1:0] looks = job_cfg[`ANM_JOB_LOOKS];
  // Four looks give 3'b100, whose top bit drops out of the last look index
  /* verilator lint_off UNUSEDSIGNAL */
  wire [         `ANM_NLOOK_W-1:0] looks_less;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [       `ANM_DOPPLER_W-1:0] doppler = job_cfg[`ANM_JOB_DOPPLER];
  wire [                      3:0] train_d = job_cfg[`ANM_JOB_TD];
  wire [                      1:0] guard_d = job_cfg[`ANM_JOB_GD];
  wire [                      4:0] reach = {1'b0, train_d} + {3'b000, guard_d};
  wire [                      4:0] margin = (reach == 5'd0) ? 5'd1 : reach;
  wire [       `ANM_DOPPLER_W-1:0] first_row = doppler - {{(`ANM_DOPPLER_W - 5) {1'b0}}, margin};

  reg  [          `ANM_LOOK_W-1:0] look_reg;
  reg  [       `ANM_DOPPLER_W-1:0] row_reg;
  reg  [                      2:0] lane_reg;
  reg                              open_reg;
  reg  [`ANM_WORD_W*(LANES-1)-1:0] lanes_reg;

  // Word acceptance
  wire                             room = beat_ready && (open_reg || req_ready);
  wire                             take = map_valid && room && !drop;
  wire                             beat_full = (lane_reg == 3'd7) || map_row_end;
  assign looks_less = looks - 1'b1;
  wire [`ANM_LOOK_W-1:0] last_look = looks_less[`ANM_LOOK_W-1:0];
  wire                   last_row = (row_reg == doppler - 1'b1);

  assign map_ready = drop || room;

  // Row request
  reg [`ANM_ADDR_W-1:0] base;
  always @(*) begin
    case (look_reg)
      2'd0: base = job_cfg[`ANM_JOB_MAP_BASE_LSB(0)+:`ANM_ADDR_W];
      2'd1: base = job_cfg[`ANM_JOB_MAP_BASE_LSB(1)+:`ANM_ADDR_W];
      2'd2: base = job_cfg[`ANM_JOB_MAP_BASE_LSB(2)+:`ANM_ADDR_W];
      default: base = job_cfg[`ANM_JOB_MAP_BASE_LSB(3)+:`ANM_ADDR_W];
    endcase
  end

  assign req_valid = map_valid && !open_reg && beat_ready && !drop;
  assign req_addr = base + {{(`ANM_ADDR_W - `ANM_DOPPLER_W - ROW_SHIFT) {1'b0}}, row_reg,
                            {ROW_SHIFT{1'b0}}};
  assign req_beats = {{(`ANM_BEATS_W - `ANM_RANGE_W + 3) {1'b0}}, range[`ANM_RANGE_W-1:3]} +
                     {{(`ANM_BEATS_W - 1) {1'b0}}, (range[2:0] != 3'd0)};

  // Beat assembly
  genvar k;
  generate
    for (k = 0; k < LANES - 1; k = k + 1) begin : g_lane
      assign beat_data[`ANM_WORD_W*k+:`ANM_WORD_W] =
          (lane_reg == k) ? map_word : lanes_reg[`ANM_WORD_W*k+:`ANM_WORD_W];

      always @(posedge clk) begin
        if (take && !beat_full && (lane_reg == k)) begin
          lanes_reg[`ANM_WORD_W*k+:`ANM_WORD_W] <= map_word;
        end
      end
    end
  endgenerate
  assign beat_data[`ANM_WORD_W*(LANES-1)+:`ANM_WORD_W] = map_word;
  assign beat_valid = take && beat_full;
  assign beat_words = lane_reg + 1'b1;

  // Row and look counters
  always @(posedge clk) begin
    if (!rst_n || job_clear) begin
      look_reg <= {`ANM_LOOK_W{1'b0}};
      row_reg  <= first_row;
      lane_reg <= 3'd0;
      open_reg <= 1'b0;
    end else if (flush) begin
      lane_reg <= 3'd0;
      open_reg <= 1'b0;
    end else if (take) begin
      lane_reg <= beat_full ? 3'd0 : lane_reg + 1'b1;
      open_reg <= !map_row_end;
      if (map_row_end) begin
        if (look_reg == last_look) begin
          look_reg <= {`ANM_LOOK_W{1'b0}};
          row_reg  <= last_row ? {`ANM_DOPPLER_W{1'b0}} : row_reg + 1'b1;
        end else begin
          look_reg <= look_reg + 1'b1;
        end
      end
    end
  end

  assign busy = open_reg;

endmodule
