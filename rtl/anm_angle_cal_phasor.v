// Doppler phasors of the calibration unit
//
// For each look of a descriptor we form the phase step psi on one 16 x 16
// multiplier and step the phases of slots 0 to 15 through the quarter-wave
// table into one of two phasor banks. A bank is read until the following look
// starts, so the phasors of look n+1 are formed while the channels of look n
// flow.

`include "anm_angle_defs.vh"

module anm_angle_cal_phasor (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     flush,
    input  wire                     comp,
    input  wire [ `ANG_DSIZE_W-1:0] dsize,
    input  wire [ `ANG_SCALE_W-1:0] scale,
    input  wire [   `ANG_RHO_W-1:0] rho1,
    input  wire [   `ANG_RHO_W-1:0] rho2,
    input  wire [   `ANG_RHO_W-1:0] rho3,
    input  wire                     cd_valid,
    output wire                     cd_ready,
    input  wire [ `ANG_LMASK_W-1:0] cd_looks,
    input  wire [     `ANG_D_W-1:0] cd_doppler,
    input  wire [  `ANG_DOFF_W-1:0] cd_doff,
    input  wire [  `ANG_FOLD_W-1:0] cd_fold,
    output wire                     next_valid,
    output wire [  `ANG_LOOK_W-1:0] next_look,
    output wire                     next_last,
    input  wire                     start,
    input  wire [  `ANG_SLOT_W-1:0] slot,
    output wire [`ANG_PHASOR_W-1:0] cosine,
    output wire [`ANG_PHASOR_W-1:0] sine,
    output wire                     idle
);

  localparam LOOK_W = `ANG_LOOK_W;
  localparam LMASK_W = `ANG_LMASK_W;
  localparam D_W = `ANG_D_W;
  localparam DOFF_W = `ANG_DOFF_W;
  localparam FOLD_W = `ANG_FOLD_W;
  localparam DSIZE_W = `ANG_DSIZE_W;
  localparam U_W = `ANG_U_W;
  localparam RHO_W = `ANG_RHO_W;
  localparam SCALE_W = `ANG_SCALE_W;
  localparam PSI_W = `ANG_PSI_W;
  localparam PHASOR_W = `ANG_PHASOR_W;
  localparam SLOT_W = `ANG_SLOT_W;
  localparam SLOTS = `ANG_MAX_SLOTS;
  localparam PHASE_W = `ANG_PHASE_IDX_W;
  localparam QUARTER_W = 16;
  localparam QUARTER_IDX_W = 9;
  // DOFF and u count 2^-12 bin
  localparam DOFF_FRAC = 12;
  localparam BIN_W = U_W - DOFF_FRAC;

  // psi is bits [59:28] of u*rho*S, so the product is kept modulo 2^60
  localparam PSI_SHIFT = 28;
  localparam PRODUCT_W = PSI_SHIFT + PSI_W;
  localparam OPERAND_W = 64;
  localparam DIGIT_W = 16;
  localparam [RHO_W-1:0] RHO_LOOK0 = 18'd65536;

  // Partial products with digit shift i+j <= 3: steps 0 to 3 take X*Y0 and
  // steps 4 to 6 take X*Y1, X digit in the low two step bits
  localparam STEP_W = 3;
  localparam [STEP_W-1:0] STEPS = 3'd7;
  localparam [SLOT_W:0] SLOT_STEPS = SLOTS;

  localparam STATE_W = 3;
  localparam [STATE_W-1:0] S_IDLE = 3'd0;
  localparam [STATE_W-1:0] S_FORM = 3'd1;
  localparam [STATE_W-1:0] S_LOAD = 3'd2;
  localparam [STATE_W-1:0] S_MUL_RHO = 3'd3;
  localparam [STATE_W-1:0] S_MUL_SCALE = 3'd4;
  localparam [STATE_W-1:0] S_WAIT_BANK = 3'd5;
  localparam [STATE_W-1:0] S_SLOTS = 3'd6;

  reg [STATE_W-1:0] state_reg;

  // Descriptor
  reg [LMASK_W-1:0] looks_left_reg;
  reg [D_W-1:0] doppler_reg;
  reg [DOFF_W-1:0] doff_reg;
  reg [FOLD_W-1:0] fold_reg;
  reg [U_W-1:0] u_reg;

  assign cd_ready = flush || (state_reg == S_IDLE);
  wire cd_take = cd_valid && (state_reg == S_IDLE) && !flush;

  always @(posedge clk) begin
    if (cd_take) begin
      doppler_reg <= cd_doppler;
      doff_reg    <= cd_doff;
      fold_reg    <= cd_fold;
    end
  end

  // u = 4096*(d + m*DSIZE) + DOFF, formed modulo 2^25
  wire [BIN_W-1:0] fold_offset = {{(BIN_W - FOLD_W) {fold_reg[FOLD_W-1]}}, fold_reg} *
      {{(BIN_W - DSIZE_W) {1'b0}}, dsize};
  wire [BIN_W-1:0] bin_sum = {{(BIN_W - D_W) {1'b0}}, doppler_reg} + fold_offset;
  wire [U_W-1:0] u_next = {bin_sum, {DOFF_FRAC{1'b0}}} +
      {{(U_W - DOFF_W) {doff_reg[DOFF_W-1]}}, doff_reg};

  always @(posedge clk) begin
    if (state_reg == S_FORM) begin
      u_reg <= u_next;
    end
  end

  // Current look: lowest one left
  wire [LOOK_W-1:0] look = looks_left_reg[0] ? 2'd0 : looks_left_reg[1] ? 2'd1 :
                           looks_left_reg[2] ? 2'd2 : 2'd3;
  wire [LMASK_W-1:0] look_bit = {{(LMASK_W - 1) {1'b0}}, 1'b1} << look;
  wire [LMASK_W-1:0] looks_after = looks_left_reg & ~look_bit;
  wire [RHO_W-1:0] rho = (look == 2'd0) ? RHO_LOOK0 : (look == 2'd1) ? rho1 :
                         (look == 2'd2) ? rho2 : rho3;

  // Serial multiplier
  reg [OPERAND_W-1:0] mul_x_reg;
  reg [SCALE_W-1:0] mul_y_reg;
  reg [STEP_W-1:0] step_reg;
  reg op_valid_reg;
  reg [DIGIT_W-1:0] op_x_reg;
  reg [DIGIT_W-1:0] op_y_reg;
  reg [1:0] op_shift_reg;
  reg prod_valid_reg;
  reg [PRODUCT_W-1:0] prod_reg;
  reg [PRODUCT_W-1:0] acc_reg;

  wire multiplying = (state_reg == S_MUL_RHO) || (state_reg == S_MUL_SCALE);
  wire step_issue = multiplying && (step_reg != STEPS);
  reg carry_valid_reg;
  wire mul_done = multiplying && (step_reg == STEPS) && !op_valid_reg && !prod_valid_reg &&
      !carry_valid_reg;
  wire step_high = step_reg[STEP_W-1];
  wire [1:0] digit_x = step_reg[1:0];
  wire [1:0] digit_shift = digit_x + {1'b0, step_high};
  wire [PSI_W-1:0] psi = comp ? acc_reg[PRODUCT_W-1:PSI_SHIFT] : {PSI_W{1'b0}};
  wire [2*DIGIT_W-1:0] digit_product = op_x_reg * op_y_reg;

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      op_valid_reg    <= 1'b0;
      prod_valid_reg  <= 1'b0;
      carry_valid_reg <= 1'b0;
    end else begin
      op_valid_reg    <= step_issue;
      prod_valid_reg  <= op_valid_reg;
      carry_valid_reg <= prod_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (step_issue) begin
      op_x_reg     <= mul_x_reg[{digit_x, 4'd0}+:DIGIT_W];
      op_y_reg     <= step_high ? mul_y_reg[DIGIT_W+:DIGIT_W] : mul_y_reg[DIGIT_W-1:0];
      op_shift_reg <= digit_shift;
    end
    if (op_valid_reg) begin
      prod_reg <= {{(PRODUCT_W - 2 * DIGIT_W) {1'b0}}, digit_product} << {op_shift_reg, 4'd0};
    end
  end

  // The accumulate is split in halves, and the carry out of the lower half
  // goes into the upper half a cycle later, because one carry chain over all
  // 60 bits misses the clock. A multiply therefore ends a cycle after its
  // last product, when that carry is in.
  localparam ACC_LOW_W = PRODUCT_W / 2;
  localparam ACC_HIGH_W = PRODUCT_W - ACC_LOW_W;

  reg acc_carry_reg;
  wire [PRODUCT_W-1:0] addend = prod_valid_reg ? prod_reg : {PRODUCT_W{1'b0}};
  wire [ACC_LOW_W:0] acc_low = {1'b0, acc_reg[ACC_LOW_W-1:0]} + {1'b0, addend[ACC_LOW_W-1:0]};
  wire [ACC_HIGH_W-1:0] acc_high = acc_reg[PRODUCT_W-1:ACC_LOW_W] +
      addend[PRODUCT_W-1:ACC_LOW_W] + {{(ACC_HIGH_W - 1) {1'b0}}, acc_carry_reg};

  always @(posedge clk) begin
    if (state_reg == S_LOAD) begin
      mul_x_reg     <= {{(OPERAND_W - U_W) {u_reg[U_W-1]}}, u_reg};
      mul_y_reg     <= {{(SCALE_W - RHO_W) {1'b0}}, rho};
      step_reg      <= {STEP_W{1'b0}};
      acc_reg       <= {PRODUCT_W{1'b0}};
      acc_carry_reg <= 1'b0;
    end else if (state_reg == S_MUL_RHO && mul_done) begin
      mul_x_reg     <= {{(OPERAND_W - PRODUCT_W) {1'b0}}, acc_reg};
      mul_y_reg     <= scale;
      step_reg      <= {STEP_W{1'b0}};
      acc_reg       <= {PRODUCT_W{1'b0}};
      acc_carry_reg <= 1'b0;
    end else begin
      if (step_issue) begin
        step_reg <= step_reg + 1'b1;
      end
      acc_reg       <= {acc_high, acc_low[ACC_LOW_W-1:0]};
      acc_carry_reg <= acc_low[ACC_LOW_W];
    end
  end

  // Slot phases: phi = s*psi, k = ((phi + 2^21) >> 22) mod 1024
  reg [PSI_W-1:0] phi_reg;
  reg [SLOT_W:0] slot_step_reg;
  reg phase_valid_reg;
  reg [SLOT_W-1:0] phase_slot_reg;
  reg [PHASE_W-1:0] phase_reg;
  reg table_valid_reg;
  reg [SLOT_W-1:0] table_slot_reg;
  reg [1:0] table_quadrant_reg;
  reg [QUARTER_W-1:0] table_sin_reg;
  reg [QUARTER_W-1:0] table_cos_reg;

  wire slot_issue = (state_reg == S_SLOTS) && (slot_step_reg != SLOT_STEPS);
  wire slots_done = (state_reg == S_SLOTS) && (slot_step_reg == SLOT_STEPS) &&
      !phase_valid_reg && !table_valid_reg;
  wire [PHASE_W-1:0] phase_round = phi_reg[PSI_W-1:PSI_W-PHASE_W] +
      {{(PHASE_W - 1) {1'b0}}, phi_reg[PSI_W-PHASE_W-1]};

  always @(posedge clk) begin
    if (state_reg == S_WAIT_BANK) begin
      phi_reg       <= {PSI_W{1'b0}};
      slot_step_reg <= {(SLOT_W + 1) {1'b0}};
    end else if (slot_issue) begin
      phi_reg       <= phi_reg + psi;
      slot_step_reg <= slot_step_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      phase_valid_reg <= 1'b0;
      table_valid_reg <= 1'b0;
    end else begin
      phase_valid_reg <= slot_issue;
      table_valid_reg <= phase_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (slot_issue) begin
      phase_slot_reg <= slot_step_reg[SLOT_W-1:0];
      phase_reg      <= phase_round;
    end
  end

  // Quarter-wave lookups of r and 256 - r
  wire [QUARTER_IDX_W-1:0] sin_index = {1'b0, phase_reg[7:0]};
  wire [QUARTER_IDX_W-1:0] cos_index = 9'd256 - sin_index;
  wire [QUARTER_W-1:0] sin_value;
  wire [QUARTER_W-1:0] cos_value;

  anm_angle_quarter u_sin_table (
      .index(sin_index),
      .value(sin_value)
  );

  anm_angle_quarter u_cos_table (
      .index(cos_index),
      .value(cos_value)
  );

  always @(posedge clk) begin
    if (phase_valid_reg) begin
      table_slot_reg     <= phase_slot_reg;
      table_quadrant_reg <= phase_reg[PHASE_W-1:PHASE_W-2];
      table_sin_reg      <= sin_value;
      table_cos_reg      <= cos_value;
    end
  end

  // Quadrant signs
  wire [PHASOR_W-1:0] sin_pos = {1'b0, table_sin_reg};
  wire [PHASOR_W-1:0] cos_pos = {1'b0, table_cos_reg};
  wire [PHASOR_W-1:0] sin_neg = -sin_pos;
  wire [PHASOR_W-1:0] cos_neg = -cos_pos;
  reg  [PHASOR_W-1:0] phasor_cos;
  reg  [PHASOR_W-1:0] phasor_sin;

  always @(*) begin
    case (table_quadrant_reg)
      2'd0: begin
        phasor_cos = cos_pos;
        phasor_sin = sin_pos;
      end
      2'd1: begin
        phasor_cos = sin_neg;
        phasor_sin = cos_pos;
      end
      2'd2: begin
        phasor_cos = cos_neg;
        phasor_sin = sin_neg;
      end
      default: begin
        phasor_cos = sin_pos;
        phasor_sin = cos_neg;
      end
    endcase
  end

  // Phasor banks. The producer fills the write bank while it is empty, and
  // a bank started by the look engine stays full until the next start.
  reg [PHASOR_W-1:0] bank_cos_reg[0:2*SLOTS-1];
  reg [PHASOR_W-1:0] bank_sin_reg[0:2*SLOTS-1];
  reg [1:0] full_reg;
  reg [LOOK_W-1:0] bank_look_reg[0:1];
  reg [1:0] bank_last_reg;
  reg write_bank_reg;
  reg read_bank_reg;
  reg held_valid_reg;
  reg held_bank_reg;

  wire bank_free = !full_reg[write_bank_reg];
  wire bank_filled = (state_reg == S_SLOTS) && slots_done;

  always @(posedge clk) begin
    if (table_valid_reg) begin
      bank_cos_reg[{write_bank_reg, table_slot_reg}] <= phasor_cos;
      bank_sin_reg[{write_bank_reg, table_slot_reg}] <= phasor_sin;
    end
    if (bank_filled) begin
      bank_look_reg[write_bank_reg] <= look;
      bank_last_reg[write_bank_reg] <= (looks_after == {LMASK_W{1'b0}});
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      full_reg       <= 2'b00;
      write_bank_reg <= 1'b0;
      read_bank_reg  <= 1'b0;
      held_valid_reg <= 1'b0;
      held_bank_reg  <= 1'b0;
    end else begin
      if (bank_filled) begin
        full_reg[write_bank_reg] <= 1'b1;
        write_bank_reg <= !write_bank_reg;
      end
      if (start) begin
        if (held_valid_reg) begin
          full_reg[held_bank_reg] <= 1'b0;
        end
        held_valid_reg <= 1'b1;
        held_bank_reg  <= read_bank_reg;
        read_bank_reg  <= !read_bank_reg;
      end
    end
  end

  assign next_valid = full_reg[read_bank_reg];
  assign next_look = bank_look_reg[read_bank_reg];
  assign next_last = bank_last_reg[read_bank_reg];
  assign cosine = bank_cos_reg[{held_bank_reg, slot}];
  assign sine = bank_sin_reg[{held_bank_reg, slot}];

  // Sequence
  always @(posedge clk) begin
    if (!rst_n || flush) begin
      state_reg <= S_IDLE;
    end else begin
      case (state_reg)
        S_IDLE: if (cd_take) state_reg <= S_FORM;
        S_FORM: state_reg <= S_LOAD;
        S_LOAD: state_reg <= S_MUL_RHO;
        S_MUL_RHO: if (mul_done) state_reg <= S_MUL_SCALE;
        S_MUL_SCALE: if (mul_done) state_reg <= S_WAIT_BANK;
        S_WAIT_BANK: if (bank_free) state_reg <= S_SLOTS;
        S_SLOTS: begin
          if (slots_done) state_reg <= (looks_after == {LMASK_W{1'b0}}) ? S_IDLE : S_LOAD;
        end
        default: state_reg <= S_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n || flush) begin
      looks_left_reg <= {LMASK_W{1'b0}};
    end else if (cd_take) begin
      looks_left_reg <= cd_looks;
    end else if (bank_filled) begin
      looks_left_reg <= looks_after;
    end
  end

  // A started bank is no longer pending
  assign idle = (state_reg == S_IDLE) && !next_valid;

endmodule
