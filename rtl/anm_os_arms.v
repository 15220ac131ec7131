// Doppler arm words of one scan column
//
// The arms of the Doppler window sit in runs of slots that rotate by one slot
// a row. We find where each run starts from its mask and rotate the column so
// that run begins at lane 0, then keep the first MAX_TD lanes of each arm. A
// lane is live when its slot belongs to the arm, so lanes at and above Td are
// dead.

`include "anm_defs.vh"

module anm_os_arms #(
    parameter SLOTS  = `ANM_SLOTS,
    parameter SLOT_W = `ANM_POWER_W,
    parameter MAX_TD = `ANM_MAX_TD
) (
    input  wire [   SLOTS*SLOT_W-1:0] col_data,
    input  wire [          SLOTS-1:0] arm_a_mask,
    input  wire [          SLOTS-1:0] arm_b_mask,
    output wire [2*MAX_TD*SLOT_W-1:0] lane_data,
    output wire [       2*MAX_TD-1:0] lane_live
);

  localparam SHIFT_W = $clog2(SLOTS);
  localparam ENTRY_W = SLOT_W + 1;

  genvar arm;
  genvar level;
  genvar slot;

  generate
    for (arm = 0; arm < 2; arm = arm + 1) begin : g_arm
      wire [SLOTS-1:0] mask = (arm == 0) ? arm_a_mask : arm_b_mask;
      wire [SLOTS-1:0] start = mask & ~{mask[SLOTS-2:0], mask[SLOTS-1]};
      reg [SHIFT_W-1:0] shift;
      integer s;

      // Run start as a slot index
      always @* begin
        shift = {SHIFT_W{1'b0}};
        for (s = 0; s < SLOTS; s = s + 1) begin
          shift = shift | ({SHIFT_W{start[s]}} & s[SHIFT_W-1:0]);
        end
      end

      // Rotation by the start, one shift bit a level
      /* verilator lint_off UNUSEDSIGNAL */
      // Only the first MAX_TD entries of the last level are read
      wire [(SHIFT_W+1)*SLOTS*ENTRY_W-1:0] rot;
      /* verilator lint_on UNUSEDSIGNAL */

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_entry
        assign rot[slot*ENTRY_W+:ENTRY_W] = {mask[slot], col_data[slot*SLOT_W+:SLOT_W]};
      end

      for (level = 0; level < SHIFT_W; level = level + 1) begin : g_level
        for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
          localparam FROM = (slot + (1 << level)) % SLOTS;
          assign rot[((level+1)*SLOTS+slot)*ENTRY_W+:ENTRY_W] =
              shift[level] ? rot[(level*SLOTS+FROM)*ENTRY_W+:ENTRY_W] :
                             rot[(level*SLOTS+slot)*ENTRY_W+:ENTRY_W];
        end
      end

      for (slot = 0; slot < MAX_TD; slot = slot + 1) begin : g_lane
        wire [ENTRY_W-1:0] entry = rot[(SHIFT_W*SLOTS+slot)*ENTRY_W+:ENTRY_W];
        assign lane_data[(arm*MAX_TD+slot)*SLOT_W+:SLOT_W] = entry[SLOT_W-1:0];
        assign lane_live[arm*MAX_TD+slot] = entry[SLOT_W];
      end
    end
  endgenerate

endmodule
