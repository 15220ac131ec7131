// Formal wrapper of the sorting network

module anm_os_sort_formal #(
    parameter int COUNT  = 16,
    parameter int KEY_W  = 1,
    parameter int STAGES = 5
) (
    input logic                   clk,
    input logic [COUNT*KEY_W-1:0] keys_in
);

  logic [COUNT*KEY_W-1:0] keys_out;

  anm_os_sort #(
      .KEY_W (KEY_W),
      .COUNT (COUNT),
      .STAGES(STAGES)
  ) u_sort (
      .clk     (clk),
      .in_flat (keys_in),
      .out_flat(keys_out)
  );

  // Input of STAGES cycles ago, and whether that many cycles have passed
  logic [STAGES-1:0][COUNT*KEY_W-1:0] keys_reg;
  logic [STAGES-1:0]                  ready_reg = '0;

  always_ff @(posedge clk) begin
    keys_reg[0]  <= keys_in;
    ready_reg[0] <= 1'b1;
    for (int s = 1; s < STAGES; s++) begin
      keys_reg[s]  <= keys_reg[s-1];
      ready_reg[s] <= ready_reg[s-1];
    end
  end

  // Ordered, and every key as often as it went in
  localparam int CNT_W = $clog2(COUNT + 1);

  logic ordered;
  logic same;

  always_comb begin
    logic [COUNT*KEY_W-1:0] keys_then;
    logic [CNT_W-1:0] count_then;
    logic [CNT_W-1:0] count_now;
    keys_then = keys_reg[STAGES-1];
    ordered   = 1'b1;
    same      = 1'b1;
    for (int i = 0; i + 1 < COUNT; i++) begin
      if (keys_out[i*KEY_W+:KEY_W] > keys_out[(i+1)*KEY_W+:KEY_W]) ordered = 1'b0;
    end
    // One-bit keys only need the count of ones
    if (KEY_W == 1) begin
      count_then = '0;
      count_now  = '0;
      for (int j = 0; j < COUNT; j++) begin
        count_then = count_then + CNT_W'(keys_then[j*KEY_W]);
        count_now  = count_now + CNT_W'(keys_out[j*KEY_W]);
      end
      same = (count_then == count_now);
    end else begin
      for (int i = 0; i < 2 * COUNT; i++) begin
        logic [KEY_W-1:0] key;
        key        = (i < COUNT) ? keys_out[i*KEY_W+:KEY_W] : keys_then[(i-COUNT)*KEY_W+:KEY_W];
        count_then = '0;
        count_now  = '0;
        for (int j = 0; j < COUNT; j++) begin
          if (keys_then[j*KEY_W+:KEY_W] == key) count_then = count_then + 1'b1;
          if (keys_out[j*KEY_W+:KEY_W] == key) count_now = count_now + 1'b1;
        end
        if (count_then != count_now) same = 1'b0;
      end
    end
  end

  always_comb begin
    if (ready_reg[STAGES-1]) begin
      assert (ordered);
      assert (same);
    end
  end

endmodule
