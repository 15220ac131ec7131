// Grid buffers of the calibration unit
//
// Each of the two buffers is split by azimuth half into two RAMs, so the
// transform reads both values of a pair in one cycle. We add a channel into its
// position by a read-modify-write over three stages, forwarding the two writes
// that its read cannot see. A written flag per position makes a position that
// no channel wrote since the clear read 0.

`include "anm_angle_defs.vh"

module anm_angle_cal_grid (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        flush,
    input  wire                        clear,
    input  wire                        clear_buf,
    input  wire                        acc_valid,
    input  wire                        acc_en,
    input  wire                        acc_buf,
    input  wire                        acc_half,
    input  wire [       `ANG_EL_W-1:0] acc_row,
    input  wire [     `ANG_PAIR_W-1:0] acc_pair,
    input  wire [        `ANG_Y_W-1:0] acc_re,
    input  wire [        `ANG_Y_W-1:0] acc_im,
    input  wire                        acc_end,
    output wire                        done,
    output wire                        done_buf,
    input  wire                        gr_en,
    input  wire                        gr_buf,
    input  wire [       `ANG_EL_W-1:0] gr_row,
    input  wire [     `ANG_PAIR_W-1:0] gr_pair,
    output wire [`ANG_GRID_CPLX_W-1:0] gr_data0,
    output wire [`ANG_GRID_CPLX_W-1:0] gr_data1,
    output wire [                 1:0] buf_write,
    output wire                        busy
);

  localparam GRID_W = `ANG_GRID_W;
  localparam CPLX_W = `ANG_GRID_CPLX_W;
  localparam Y_W = `ANG_Y_W;
  localparam ADDR_W = `ANG_EL_W + `ANG_PAIR_W;
  localparam DEPTH = 1 << ADDR_W;
  localparam INDEX_W = ADDR_W + 2;
  localparam POSITIONS = 2 * DEPTH;

  // Stage 0: read the position, and find which value the add will take.
  // The read misses the writes of the two channels ahead, which are then in
  // stages 1 and 2, so we compare against them here and register the
  // choice. Each part of the add gets its own copy of the choice.
  localparam SOURCES = 6;
  localparam SOURCE_NEAR = 0;
  localparam SOURCE_FAR = 1;
  localparam SOURCE_RAM = 2;

  wire [ADDR_W-1:0] acc_addr = {acc_row, acc_pair};
  wire [INDEX_W-1:0] acc_index = {acc_buf, acc_half, acc_addr};
  wire acc_read = acc_valid && acc_en;

  wire [POSITIONS-1:0] written[0:1];

  reg rd_valid_reg;
  reg rd_en_reg;
  reg rd_end_reg;
  reg [INDEX_W-1:0] rd_index_reg;
  reg [Y_W-1:0] rd_re_reg;
  reg [Y_W-1:0] rd_im_reg;
  (* keep *) reg [SOURCES-1:0] rd_source_re_reg;
  (* keep *) reg [SOURCES-1:0] rd_source_im_reg;

  reg sum_valid_reg;
  reg sum_en_reg;
  reg [INDEX_W-1:0] sum_index_reg;
  wire sum_write = sum_valid_reg && sum_en_reg;

  wire near_hit = rd_valid_reg && rd_en_reg && (rd_index_reg == acc_index);
  wire far_hit = sum_write && (sum_index_reg == acc_index);
  wire acc_written = written[acc_buf][{acc_half, acc_addr}];
  wire from_ram = acc_written && !near_hit && !far_hit;
  wire [3:0] acc_ram = 4'b0001 << acc_index[INDEX_W-1:INDEX_W-2];
  wire [SOURCES-1:0] acc_source = {{4{from_ram}} & acc_ram, far_hit && !near_hit, near_hit};

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      rd_valid_reg <= 1'b0;
    end else begin
      rd_valid_reg <= acc_valid;
    end
  end

  always @(posedge clk) begin
    if (acc_valid) begin
      rd_en_reg        <= acc_en;
      rd_end_reg       <= acc_end;
      rd_index_reg     <= acc_index;
      rd_re_reg        <= acc_re;
      rd_im_reg        <= acc_im;
      rd_source_re_reg <= acc_source;
      rd_source_im_reg <= acc_source;
    end
  end

  // Stage 1: RAM data and the add. A position no channel has written since
  // the clear reads 0.
  wire [CPLX_W-1:0] ram_rd_data[0:3];
  reg [CPLX_W-1:0] sum_data_reg;
  reg [CPLX_W-1:0] far_data_reg;

  reg [GRID_W-1:0] old_re;
  reg [GRID_W-1:0] old_im;
  integer s;

  always @(*) begin
    old_re = ({GRID_W{rd_source_re_reg[SOURCE_NEAR]}} & sum_data_reg[GRID_W-1:0]) |
        ({GRID_W{rd_source_re_reg[SOURCE_FAR]}} & far_data_reg[GRID_W-1:0]);
    old_im = ({GRID_W{rd_source_im_reg[SOURCE_NEAR]}} & sum_data_reg[CPLX_W-1:GRID_W]) |
        ({GRID_W{rd_source_im_reg[SOURCE_FAR]}} & far_data_reg[CPLX_W-1:GRID_W]);
    for (s = 0; s < 4; s = s + 1) begin
      old_re = old_re | ({GRID_W{rd_source_re_reg[SOURCE_RAM+s]}} & ram_rd_data[s][GRID_W-1:0]);
      old_im = old_im |
          ({GRID_W{rd_source_im_reg[SOURCE_RAM+s]}} & ram_rd_data[s][CPLX_W-1:GRID_W]);
    end
  end

  wire [GRID_W-1:0] new_re = old_re + {{(GRID_W - Y_W) {rd_re_reg[Y_W-1]}}, rd_re_reg};
  wire [GRID_W-1:0] new_im = old_im + {{(GRID_W - Y_W) {rd_im_reg[Y_W-1]}}, rd_im_reg};
  wire [CPLX_W-1:0] new_value = {new_im, new_re};

  // Stage 2: write. The RAMs take their own copies of the sum, so that the
  // adder never drives the wide load of the macro pins.
  reg sum_end_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      sum_valid_reg <= 1'b0;
    end else begin
      sum_valid_reg <= rd_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (rd_valid_reg) begin
      sum_en_reg    <= rd_en_reg;
      sum_end_reg   <= rd_end_reg;
      sum_index_reg <= rd_index_reg;
      sum_data_reg  <= new_value;
    end
    far_data_reg <= sum_data_reg;
  end

  // Written flags
  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_flags
      localparam [0:0] BUF_ID = b;
      wire flag_clear = clear && (clear_buf == BUF_ID);
      wire flag_set = sum_write && (sum_index_reg[INDEX_W-1] == BUF_ID);
      reg [POSITIONS-1:0] written_reg;

      always @(posedge clk) begin
        if (flag_clear) begin
          written_reg <= {POSITIONS{1'b0}};
        end
        if (flag_set) begin
          written_reg[sum_index_reg[INDEX_W-2:0]] <= 1'b1;
        end
      end

      assign written[b]   = written_reg;
      assign buf_write[b] = flag_set || flag_clear;
    end
  endgenerate

  // Transform reads, data two cycles after gr_en
  wire [ADDR_W-1:0] gr_addr = {gr_row, gr_pair};

  reg out_valid_reg;
  reg out_buf_reg;
  reg [1:0] out_written_reg;
  reg [CPLX_W-1:0] gr_data0_reg;
  reg [CPLX_W-1:0] gr_data1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      out_valid_reg <= gr_en;
    end
  end

  always @(posedge clk) begin
    if (gr_en) begin
      out_buf_reg     <= gr_buf;
      out_written_reg <= {written[gr_buf][{1'b1, gr_addr}], written[gr_buf][{1'b0, gr_addr}]};
    end
    if (out_valid_reg) begin
      gr_data0_reg <= out_written_reg[0] ? ram_rd_data[{out_buf_reg, 1'b0}] : {CPLX_W{1'b0}};
      gr_data1_reg <= out_written_reg[1] ? ram_rd_data[{out_buf_reg, 1'b1}] : {CPLX_W{1'b0}};
    end
  end

  assign gr_data0 = gr_data0_reg;
  assign gr_data1 = gr_data1_reg;

  // RAMs, one per buffer and azimuth half. The calibration read takes the
  // port of a buffer it owns, and the transform reads only the others.
  genvar r;
  generate
    for (r = 0; r < 4; r = r + 1) begin : g_ram
      localparam [1:0] RAM_ID = r;
      wire cal_read = acc_read && (acc_index[INDEX_W-1:INDEX_W-2] == RAM_ID);
      wire fft_read = gr_en && (gr_buf == RAM_ID[1]);
      reg ram_write_reg;
      (* keep *) reg [ADDR_W-1:0] ram_addr_reg;
      (* keep *) reg [CPLX_W-1:0] ram_data_reg;

      always @(posedge clk) begin
        if (!rst_n || flush) begin
          ram_write_reg <= 1'b0;
        end else begin
          ram_write_reg <= rd_valid_reg && rd_en_reg &&
              (rd_index_reg[INDEX_W-1:INDEX_W-2] == RAM_ID);
        end
      end

      always @(posedge clk) begin
        if (rd_valid_reg) begin
          ram_addr_reg <= rd_index_reg[ADDR_W-1:0];
          ram_data_reg <= new_value;
        end
      end

      anm_ram_1r1w #(
          .WIDTH (CPLX_W),
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (ram_write_reg),
          .wr_addr(ram_addr_reg),
          .wr_data(ram_data_reg),
          .rd_en  (cal_read || fft_read),
          .rd_addr(cal_read ? acc_addr : gr_addr),
          .rd_data(ram_rd_data[r])
      );
    end
  endgenerate

  assign done = sum_valid_reg && sum_end_reg;
  assign done_buf = sum_index_reg[INDEX_W-1];
  assign busy = rd_valid_reg || sum_valid_reg;

endmodule
