// Noise estimate of one look
//
// From the window sums of a CUT we form, over six stages, the estimator's
// noise sum Z, its divisor m, the table index n and whether a test is made at
// all. GO and SO compare the half means by cross products, WCA weighs the
// halves with UQ2.14 weights, and OS, CMLD and their 2D forms take the os fields.
// Every product is formed from narrow partial products in one stage and
// summed in the stages after it, to keep every carry chain short.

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
    input  wire                      valid,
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
  localparam SPLIT = 19;
  localparam CPART_W = SPLIT + HCNT_W;
  localparam CROSS_W = HALF_W + HCNT_W;
  localparam WBYTE_W = 8;
  localparam WNIBBLE_W = WBYTE_W / 2;
  localparam WNPART_W = WNIBBLE_W + SPLIT;
  localparam WPAIR_W = WBYTE_W + SPLIT + 1;
  localparam WHALF_W = WPAIR_W + WBYTE_W;
  localparam WSUM_W = WHALF_W + SPLIT;
  localparam OS_SUM_W = `ANM_CMLD_W;
  localparam LAST = 5;

  // Stage 1: halves
  reg  [        HALF_W-1:0] h1_reg              [1:LAST];
  reg  [        HALF_W-1:0] h2_reg              [1:LAST];
  reg  [        HCNT_W-1:0] n1_reg              [1:LAST];
  reg  [        HCNT_W-1:0] n2_reg              [1:LAST];
  reg                       full1_reg           [1:LAST];
  reg                       full2_reg           [1:LAST];
  reg  [`ANM_OS_LOOK_W-1:0] os_delay_reg        [1:LAST];
  reg  [  `ANM_POWER_W-1:0] cut_delay_reg       [1:LAST];
  reg                       enable_reg          [1:LAST];
  reg  [        HALF_W-1:0] cc_range_reg;
  reg  [        HALF_W-1:0] cc_doppler_reg;
  reg  [         IDX_W-1:0] cc_kept_reg;
  reg  [        HALF_W-1:0] cross_h1_reg;
  reg  [        HALF_W-1:0] cross_h2_reg;
  reg  [        HCNT_W-1:0] cross_n1_reg;
  reg  [        HCNT_W-1:0] cross_n2_reg;
  reg  [        HALF_W-1:0] weighted_h1_reg;
  reg  [        HALF_W-1:0] weighted_h2_reg;

  wire [   `ANM_RCNT_W-1:0] nu = ws[`ANM_WS_NU];
  wire [   `ANM_RCNT_W-1:0] nv = ws[`ANM_WS_NV];
  wire [        HALF_W-1:0] half1;
  wire [        HALF_W-1:0] half2;
  wire [        HCNT_W-1:0] count1;
  wire [        HCNT_W-1:0] count2;

  assign half1  = {1'b0, ws[`ANM_WS_U]} + {3'd0, ws[`ANM_WS_A]};
  assign half2  = {1'b0, ws[`ANM_WS_V]} + {3'd0, ws[`ANM_WS_B]};
  assign count1 = nu + {2'd0, td};
  assign count2 = nv + {2'd0, td};

  always @(posedge clk) begin
    h1_reg[1] <= half1;
    h2_reg[1] <= half2;
    n1_reg[1] <= count1;
    n2_reg[1] <= count2;
    full1_reg[1] <= (nu == tr);
    full2_reg[1] <= (nv == tr);
    cut_delay_reg[1] <= ws[`ANM_WS_CUT];
    enable_reg[1] <= enable;
  end

  // Estimator groups of the job
  wire go_so_job = (est == `ANM_EST_GO) || (est == `ANM_EST_SO);
  wire weighted_job = (est == `ANM_EST_WCA);
  wire cc_job = (est == `ANM_EST_CC);
  wire os_job = (est == `ANM_EST_OS) || (est == `ANM_EST_CMLD) || (est == `ANM_EST_OS2D) ||
      (est == `ANM_EST_CMLD2D);

  // Operand loads. The product and CC operands load only on the cells of a
  // look below L in a job whose estimator reads them, so the logic behind
  // them is quiet in the other jobs.
  wire look_load = valid && enable;
  wire cross_load = look_load && go_so_job;
  wire weighted_load = look_load && weighted_job;
  wire cc_load = look_load && cc_job;
  wire os_load = look_load && os_job;
  wire halves_pass_load = go_so_job;

  // Operands of the cross products, the weighted halves, the CC sums and
  // the os fields
  always @(posedge clk) begin
    if (cross_load) begin
      cross_h1_reg <= half1;
      cross_h2_reg <= half2;
      cross_n1_reg <= count1;
      cross_n2_reg <= count2;
    end
    if (weighted_load) begin
      weighted_h1_reg <= half1;
      weighted_h2_reg <= half2;
    end
    if (cc_load) begin
      cc_range_reg <= {1'b0, ws[`ANM_WS_UC]} + {1'b0, ws[`ANM_WS_VC]};
      cc_doppler_reg <= {3'd0, ws[`ANM_WS_AC]} + {3'd0, ws[`ANM_WS_BC]};
      cc_kept_reg    <= {1'b0, ws[`ANM_WS_NCU]} + {1'b0, ws[`ANM_WS_NCV]}
                      + {3'd0, ws[`ANM_WS_NCA]} + {3'd0, ws[`ANM_WS_NCB]};
    end
    if (os_load) begin
      os_delay_reg[1] <= os;
    end
  end

  // Pass-through fields
  integer stage;
  integer part;

  always @(posedge clk) begin
    for (stage = 2; stage <= LAST; stage = stage + 1) begin
      n1_reg[stage]        <= n1_reg[stage-1];
      n2_reg[stage]        <= n2_reg[stage-1];
      full1_reg[stage]     <= full1_reg[stage-1];
      full2_reg[stage]     <= full2_reg[stage-1];
      os_delay_reg[stage]  <= os_delay_reg[stage-1];
      cut_delay_reg[stage] <= cut_delay_reg[stage-1];
      enable_reg[stage]    <= enable_reg[stage-1];
    end
  end

  // Halves past the CA sum, read by GO and SO alone
  always @(posedge clk) begin
    h1_reg[2] <= h1_reg[1];
    h2_reg[2] <= h2_reg[1];
    if (halves_pass_load) begin
      h1_reg[3] <= h1_reg[2];
      h2_reg[3] <= h2_reg[2];
    end
    for (stage = 4; stage <= LAST; stage = stage + 1) begin
      h1_reg[stage] <= h1_reg[stage-1];
      h2_reg[stage] <= h2_reg[stage-1];
    end
  end

  // Weights of this look. They are static for a job, so the copy a cycle
  // late is harmless, and keep stops synthesis from joining the four looks'
  // copies back into one register that drives every multiplier.
  (* keep *) reg [15:0] weight_a_local_reg;
  (* keep *) reg [15:0] weight_b_local_reg;

  always @(posedge clk) begin
    weight_a_local_reg <= weight_a;
    weight_b_local_reg <= weight_b;
  end

  // Stage 2: partial products. The weights drive dozens of multiplier inputs
  // per bit, so they are taken a nibble at a time to keep the arrays behind
  // that load shallow. Part 2*i+j is byte j of the weight times half i of the
  // sum, kept as its low and high nibble products. A byte-wide product ended
  // in a 27-bit ripple adder that missed the clock by about 0.2 ns.
  reg [    CA_W-1:0] cc_z_reg        [2:LAST];
  reg [   IDX_W-1:0] cc_n_reg        [2:LAST];
  reg [ CPART_W-1:0] cross1_low_reg;
  reg [ CPART_W-1:0] cross1_high_reg;
  reg [ CPART_W-1:0] cross2_low_reg;
  reg [ CPART_W-1:0] cross2_high_reg;
  reg [WNPART_W-1:0] wa_low_reg      [   0:3];
  reg [WNPART_W-1:0] wa_high_reg     [   0:3];
  reg [WNPART_W-1:0] wb_low_reg      [   0:3];
  reg [WNPART_W-1:0] wb_high_reg     [   0:3];

  always @(posedge clk) begin
    cc_z_reg[2]     <= {1'b0, cc_range_reg} + {1'b0, cc_doppler_reg};
    cc_n_reg[2]     <= cc_kept_reg;
    cross1_low_reg  <= cross_h1_reg[SPLIT-1:0] * cross_n2_reg;
    cross1_high_reg <= cross_h1_reg[HALF_W-1:SPLIT] * cross_n2_reg;
    cross2_low_reg  <= cross_h2_reg[SPLIT-1:0] * cross_n1_reg;
    cross2_high_reg <= cross_h2_reg[HALF_W-1:SPLIT] * cross_n1_reg;
    for (part = 0; part < 4; part = part + 1) begin
      wa_low_reg[part] <= weight_a_local_reg[(part%2)*WBYTE_W+:WNIBBLE_W] *
          weighted_h1_reg[(part/2)*SPLIT+:SPLIT];
      wa_high_reg[part] <= weight_a_local_reg[(part%2)*WBYTE_W+WNIBBLE_W+:WNIBBLE_W] *
          weighted_h1_reg[(part/2)*SPLIT+:SPLIT];
      wb_low_reg[part] <= weight_b_local_reg[(part%2)*WBYTE_W+:WNIBBLE_W] *
          weighted_h2_reg[(part/2)*SPLIT+:SPLIT];
      wb_high_reg[part] <= weight_b_local_reg[(part%2)*WBYTE_W+WNIBBLE_W+:WNIBBLE_W] *
          weighted_h2_reg[(part/2)*SPLIT+:SPLIT];
    end
  end

  // Stage 3: cross products, weighted pairs and CA sums
  reg [CROSS_W-1:0] cross1_reg;
  reg [CROSS_W-1:0] cross2_reg;
  reg [WPAIR_W-1:0] weighted_pair_reg[   0:3];
  reg [   CA_W-1:0] ca_sum_reg       [3:LAST];
  reg [  IDX_W-1:0] ca_count_reg     [3:LAST];

  always @(posedge clk) begin
    ca_sum_reg[3] <= {1'b0, h1_reg[2]} + {1'b0, h2_reg[2]};
    ca_count_reg[3] <= {1'b0, n1_reg[2]} + {1'b0, n2_reg[2]};
    cross1_reg <= {{(CROSS_W - CPART_W) {1'b0}}, cross1_low_reg} + {cross1_high_reg, {SPLIT{1'b0}}};
    cross2_reg <= {{(CROSS_W - CPART_W) {1'b0}}, cross2_low_reg} + {cross2_high_reg, {SPLIT{1'b0}}};
    for (part = 0; part < 4; part = part + 1) begin
      weighted_pair_reg[part] <= {{(WPAIR_W - WNPART_W) {1'b0}}, wa_low_reg[part]}
                               + {1'b0, wa_high_reg[part], {WNIBBLE_W{1'b0}}}
                               + {{(WPAIR_W - WNPART_W) {1'b0}}, wb_low_reg[part]}
                               + {1'b0, wb_high_reg[part], {WNIBBLE_W{1'b0}}};
    end
  end

  // Stage 4: half compare and weighted halves
  reg               mean1_ge_reg      [4:LAST];
  reg [WHALF_W-1:0] weighted_low_reg;
  reg [WHALF_W-1:0] weighted_high_reg;

  always @(posedge clk) begin
    mean1_ge_reg[4] <= (cross1_reg >= cross2_reg);
    weighted_low_reg <= {{WBYTE_W{1'b0}}, weighted_pair_reg[0]}
                      + {weighted_pair_reg[1], {WBYTE_W{1'b0}}};
    weighted_high_reg <= {{WBYTE_W{1'b0}}, weighted_pair_reg[2]}
                       + {weighted_pair_reg[3], {WBYTE_W{1'b0}}};
  end

  // Stage 5: weighted sum
  reg [WSUM_W-1:0] weighted_z_reg;

  always @(posedge clk) begin
    mean1_ge_reg[5] <= mean1_ge_reg[4];
    weighted_z_reg  <= {{SPLIT{1'b0}}, weighted_low_reg} + {weighted_high_reg, {SPLIT{1'b0}}};
  end

  always @(posedge clk) begin
    for (stage = 4; stage <= LAST; stage = stage + 1) begin
      ca_sum_reg[stage]   <= ca_sum_reg[stage-1];
      ca_count_reg[stage] <= ca_count_reg[stage-1];
    end
    for (stage = 3; stage <= LAST; stage = stage + 1) begin
      cc_z_reg[stage] <= cc_z_reg[stage-1];
      cc_n_reg[stage] <= cc_n_reg[stage-1];
    end
  end

  // Stage 6: estimator select
  wire has1 = (n1_reg[LAST] != {HCNT_W{1'b0}});
  wire has2 = (n2_reg[LAST] != {HCNT_W{1'b0}});
  wire so_use1 = has1 && full1_reg[LAST];
  wire so_use2 = has2 && full2_reg[LAST];
  wire go_pick1 = has1 && (!has2 || mean1_ge_reg[LAST]);
  wire so_pick1 = so_use1 && (!so_use2 || !mean1_ge_reg[LAST]);
  wire weight_used = ((weight_a != 16'd0) && has1) || ((weight_b != 16'd0) && has2);
  wire [IDX_W-1:0] wca_index = 7'd64 + {1'b0, n1_reg[LAST]} - {1'b0, n2_reg[LAST]};
  wire [`ANM_OS_LOOK_W-1:0] os_late = os_delay_reg[LAST];
  wire [`ANM_POWER_W-1:0] os_kth = os_late[`ANM_OS_KTH];
  wire [IDX_W-1:0] os_n = os_late[`ANM_OS_N];
  wire [IDX_W-1:0] os_kp = os_late[`ANM_OS_KP];
  wire [OS_SUM_W-1:0] os_sum = os_late[`ANM_OS_SUM];
  wire [CA_W-1:0] ca_z = ca_sum_reg[LAST];
  wire [IDX_W-1:0] ca_n = ca_count_reg[LAST];

  reg [Z_W-1:0] z_next;
  reg [IDX_W-1:0] m_next;
  reg [IDX_W-1:0] n_next;
  reg ok_next;

  always @* begin
    z_next  = {{(Z_W - CA_W) {1'b0}}, ca_z};
    m_next  = ca_n;
    n_next  = ca_n;
    ok_next = (ca_n != {IDX_W{1'b0}});
    case (est)
      `ANM_EST_GO: begin
        z_next  = {{(Z_W - HALF_W) {1'b0}}, go_pick1 ? h1_reg[LAST] : h2_reg[LAST]};
        m_next  = {1'b0, go_pick1 ? n1_reg[LAST] : n2_reg[LAST]};
        ok_next = has1 || has2;
      end
      `ANM_EST_SO: begin
        z_next  = {{(Z_W - HALF_W) {1'b0}}, so_pick1 ? h1_reg[LAST] : h2_reg[LAST]};
        m_next  = {1'b0, so_pick1 ? n1_reg[LAST] : n2_reg[LAST]};
        ok_next = so_use1 || so_use2;
      end
      `ANM_EST_WCA: begin
        z_next  = weighted_z_reg;
        n_next  = wca_index;
        ok_next = weight_used;
      end
      `ANM_EST_CC: begin
        z_next  = {{(Z_W - CA_W) {1'b0}}, cc_z_reg[LAST]};
        m_next  = cc_n_reg[LAST];
        n_next  = cc_n_reg[LAST];
        ok_next = (cc_n_reg[LAST] != {IDX_W{1'b0}});
      end
      `ANM_EST_OS, `ANM_EST_OS2D: begin
        z_next  = {{(Z_W - `ANM_POWER_W) {1'b0}}, os_kth};
        m_next  = {{(IDX_W - 1) {1'b0}}, 1'b1};
        n_next  = os_n;
        ok_next = (os_n != {IDX_W{1'b0}});
      end
      `ANM_EST_CMLD, `ANM_EST_CMLD2D: begin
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
    ok_reg   <= ok_next && enable_reg[LAST];
    cut_reg  <= cut_delay_reg[LAST];
    ca_z_reg <= ca_z;
    ca_n_reg <= ca_n;
  end

endmodule
