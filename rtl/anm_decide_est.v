// Noise estimate of one look
//
// From the window sums of a CUT we form, over four stages, the estimator's
// noise sum Z, its divisor m, the table index n and whether a test is made at
// all. GO and SO compare the half means by cross products, WCA weighs the
// halves with UQ2.14 weights, and OS and CMLD take the sorted-window fields.

`include "anm_defs.vh"

module anm_decide_est #(
    parameter Z_W  = 55,
    parameter CA_W = 39
) (
    input  wire                      clk,
    input  wire [    `ANM_EST_W-1:0] est,
    input  wire [               5:0] tr,
    input  wire [               3:0] td,
    input  wire [              15:0] weight_a,
    input  wire [              15:0] weight_b,
    input  wire                      enable,
    input  wire [`ANM_WS_LOOK_W-1:0] ws,
    input  wire [`ANM_OS_LOOK_W-1:0] os,
    output reg  [           Z_W-1:0] z_reg,
    output reg  [   `ANM_NIDX_W-1:0] m_reg,
    output reg  [   `ANM_NIDX_W-1:0] n_reg,
    output reg                       ok_reg,
    output reg  [  `ANM_POWER_W-1:0] cut_reg,
    output reg  [          CA_W-1:0] ca_z_reg,
    output reg  [   `ANM_NIDX_W-1:0] ca_n_reg
);

  localparam HALF_W = 38;
  localparam HCNT_W = 6;
  localparam IDX_W = `ANM_NIDX_W;
  localparam CROSS_W = HALF_W + HCNT_W;
  localparam SPLIT = 19;
  localparam WPART_W = 16 + SPLIT;
  localparam WSUM_W = 16 + HALF_W;
  localparam OS_SUM_W = `ANM_CMLD_W;

  // Stage 1: halves
  reg  [        HALF_W-1:0] h1_reg;
  reg  [        HALF_W-1:0] h2_reg;
  reg  [        HCNT_W-1:0] n1_reg;
  reg  [        HCNT_W-1:0] n2_reg;
  reg  [        HALF_W-1:0] cc_range_reg;
  reg  [        HALF_W-1:0] cc_doppler_reg;
  reg  [         IDX_W-1:0] cc_n_reg;
  reg                       full1_reg;
  reg                       full2_reg;
  reg  [`ANM_OS_LOOK_W-1:0] os1_reg;
  reg  [  `ANM_POWER_W-1:0] cut1_reg;
  reg                       enable1_reg;

  wire [   `ANM_RCNT_W-1:0] nu = ws[`ANM_WS_NU];
  wire [   `ANM_RCNT_W-1:0] nv = ws[`ANM_WS_NV];

  always @(posedge clk) begin
    h1_reg <= {1'b0, ws[`ANM_WS_U]} + {3'd0, ws[`ANM_WS_A]};
    h2_reg <= {1'b0, ws[`ANM_WS_V]} + {3'd0, ws[`ANM_WS_B]};
    n1_reg <= nu + {2'd0, td};
    n2_reg <= nv + {2'd0, td};
    cc_range_reg <= {1'b0, ws[`ANM_WS_UC]} + {1'b0, ws[`ANM_WS_VC]};
    cc_doppler_reg <= {3'd0, ws[`ANM_WS_AC]} + {3'd0, ws[`ANM_WS_BC]};
    cc_n_reg       <= {1'b0, ws[`ANM_WS_NCU]} + {1'b0, ws[`ANM_WS_NCV]}
                    + {3'd0, ws[`ANM_WS_NCA]} + {3'd0, ws[`ANM_WS_NCB]};
    full1_reg <= (nu == tr);
    full2_reg <= (nv == tr);
    os1_reg <= os;
    cut1_reg <= ws[`ANM_WS_CUT];
    enable1_reg <= enable;
  end

  // Stage 2: sums and products
  reg [          CA_W-1:0] ca_z2_reg;
  reg [         IDX_W-1:0] ca_n2_reg;
  reg [          CA_W-1:0] cc_z2_reg;
  reg [         IDX_W-1:0] cc_n2_reg;
  reg [       CROSS_W-1:0] cross1_reg;
  reg [       CROSS_W-1:0] cross2_reg;
  reg [       WPART_W-1:0] wa_low_reg;
  reg [       WPART_W-1:0] wa_high_reg;
  reg [       WPART_W-1:0] wb_low_reg;
  reg [       WPART_W-1:0] wb_high_reg;
  reg [        HALF_W-1:0] h1_2_reg;
  reg [        HALF_W-1:0] h2_2_reg;
  reg [        HCNT_W-1:0] n1_2_reg;
  reg [        HCNT_W-1:0] n2_2_reg;
  reg                      full1_2_reg;
  reg                      full2_2_reg;
  reg [`ANM_OS_LOOK_W-1:0] os2_reg;
  reg [  `ANM_POWER_W-1:0] cut2_reg;
  reg                      enable2_reg;

  always @(posedge clk) begin
    ca_z2_reg   <= {1'b0, h1_reg} + {1'b0, h2_reg};
    ca_n2_reg   <= {1'b0, n1_reg} + {1'b0, n2_reg};
    cc_z2_reg   <= {1'b0, cc_range_reg} + {1'b0, cc_doppler_reg};
    cc_n2_reg   <= cc_n_reg;
    cross1_reg  <= h1_reg * n2_reg;
    cross2_reg  <= h2_reg * n1_reg;
    wa_low_reg  <= weight_a * h1_reg[SPLIT-1:0];
    wa_high_reg <= weight_a * h1_reg[HALF_W-1:SPLIT];
    wb_low_reg  <= weight_b * h2_reg[SPLIT-1:0];
    wb_high_reg <= weight_b * h2_reg[HALF_W-1:SPLIT];
    h1_2_reg    <= h1_reg;
    h2_2_reg    <= h2_reg;
    n1_2_reg    <= n1_reg;
    n2_2_reg    <= n2_reg;
    full1_2_reg <= full1_reg;
    full2_2_reg <= full2_reg;
    os2_reg     <= os1_reg;
    cut2_reg    <= cut1_reg;
    enable2_reg <= enable1_reg;
  end

  // Stage 3: half compare and weighted halves
  reg                      mean1_ge_reg;
  reg [        WSUM_W-1:0] wa_reg;
  reg [        WSUM_W-1:0] wb_reg;
  reg [          CA_W-1:0] ca_z3_reg;
  reg [         IDX_W-1:0] ca_n3_reg;
  reg [          CA_W-1:0] cc_z3_reg;
  reg [         IDX_W-1:0] cc_n3_reg;
  reg [        HALF_W-1:0] h1_3_reg;
  reg [        HALF_W-1:0] h2_3_reg;
  reg [        HCNT_W-1:0] n1_3_reg;
  reg [        HCNT_W-1:0] n2_3_reg;
  reg                      full1_3_reg;
  reg                      full2_3_reg;
  reg [`ANM_OS_LOOK_W-1:0] os3_reg;
  reg [  `ANM_POWER_W-1:0] cut3_reg;
  reg                      enable3_reg;

  always @(posedge clk) begin
    mean1_ge_reg <= (cross1_reg >= cross2_reg);
    wa_reg       <= {{SPLIT{1'b0}}, wa_low_reg} + {wa_high_reg, {SPLIT{1'b0}}};
    wb_reg       <= {{SPLIT{1'b0}}, wb_low_reg} + {wb_high_reg, {SPLIT{1'b0}}};
    ca_z3_reg    <= ca_z2_reg;
    ca_n3_reg    <= ca_n2_reg;
    cc_z3_reg    <= cc_z2_reg;
    cc_n3_reg    <= cc_n2_reg;
    h1_3_reg     <= h1_2_reg;
    h2_3_reg     <= h2_2_reg;
    n1_3_reg     <= n1_2_reg;
    n2_3_reg     <= n2_2_reg;
    full1_3_reg  <= full1_2_reg;
    full2_3_reg  <= full2_2_reg;
    os3_reg      <= os2_reg;
    cut3_reg     <= cut2_reg;
    enable3_reg  <= enable2_reg;
  end

  // Stage 4: estimator select
  wire has1 = (n1_3_reg != {HCNT_W{1'b0}});
  wire has2 = (n2_3_reg != {HCNT_W{1'b0}});
  wire so_use1 = has1 && full1_3_reg;
  wire so_use2 = has2 && full2_3_reg;
  wire go_pick1 = has1 && (!has2 || mean1_ge_reg);
  wire so_pick1 = so_use1 && (!so_use2 || !mean1_ge_reg);
  wire weight_used = ((weight_a != 16'd0) && has1) || ((weight_b != 16'd0) && has2);
  wire [IDX_W-1:0] wca_index = 7'd64 + {1'b0, n1_3_reg} - {1'b0, n2_3_reg};
  wire [`ANM_POWER_W-1:0] os_kth = os3_reg[`ANM_OS_KTH];
  wire [IDX_W-1:0] os_n = os3_reg[`ANM_OS_N];
  wire [IDX_W-1:0] os_kp = os3_reg[`ANM_OS_KP];
  wire [OS_SUM_W-1:0] os_sum = os3_reg[`ANM_OS_SUM];

  reg [Z_W-1:0] z_next;
  reg [IDX_W-1:0] m_next;
  reg [IDX_W-1:0] n_next;
  reg ok_next;

  always @* begin
    z_next  = {{(Z_W - CA_W) {1'b0}}, ca_z3_reg};
    m_next  = ca_n3_reg;
    n_next  = ca_n3_reg;
    ok_next = (ca_n3_reg != {IDX_W{1'b0}});
    case (est)
      `ANM_EST_GO: begin
        z_next  = {{(Z_W - HALF_W) {1'b0}}, go_pick1 ? h1_3_reg : h2_3_reg};
        m_next  = {1'b0, go_pick1 ? n1_3_reg : n2_3_reg};
        ok_next = has1 || has2;
      end
      `ANM_EST_SO: begin
        z_next  = {{(Z_W - HALF_W) {1'b0}}, so_pick1 ? h1_3_reg : h2_3_reg};
        m_next  = {1'b0, so_pick1 ? n1_3_reg : n2_3_reg};
        ok_next = so_use1 || so_use2;
      end
      `ANM_EST_WCA: begin
        z_next  = {1'b0, wa_reg} + {1'b0, wb_reg};
        n_next  = wca_index;
        ok_next = weight_used;
      end
      `ANM_EST_CC: begin
        z_next  = {{(Z_W - CA_W) {1'b0}}, cc_z3_reg};
        m_next  = cc_n3_reg;
        n_next  = cc_n3_reg;
        ok_next = (cc_n3_reg != {IDX_W{1'b0}});
      end
      `ANM_EST_OS: begin
        z_next  = {{(Z_W - `ANM_POWER_W) {1'b0}}, os_kth};
        m_next  = {{(IDX_W - 1) {1'b0}}, 1'b1};
        n_next  = os_n;
        ok_next = (os_n != {IDX_W{1'b0}});
      end
      `ANM_EST_CMLD: begin
        z_next  = {{(Z_W - OS_SUM_W) {1'b0}}, os_sum};
        m_next  = os_kp;
        n_next  = os_n;
        ok_next = (os_kp != {IDX_W{1'b0}});
      end
      default: begin
      end
    endcase
  end

  always @(posedge clk) begin
    z_reg    <= z_next;
    m_reg    <= m_next;
    n_reg    <= n_next;
    ok_reg   <= ok_next && enable3_reg;
    cut_reg  <= cut3_reg;
    ca_z_reg <= ca_z3_reg;
    ca_n_reg <= ca_n3_reg;
  end

endmodule
