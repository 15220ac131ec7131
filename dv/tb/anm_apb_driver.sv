// APB4 master tasks for the top-level testbench

// The skew below must not round to zero, so the time unit is set here
`timescale 1ns / 1ps

`include "anm_defs.vh"

module anm_apb_driver (
    input  logic                       clk,
    output logic                       psel,
    output logic                       penable,
    output logic                       pwrite,
    output logic [`ANM_APB_ADDR_W-1:0] paddr,
    output logic [`ANM_APB_DATA_W-1:0] pwdata,
    output logic [                3:0] pstrb,
    output logic [                2:0] pprot,
    input  logic [`ANM_APB_DATA_W-1:0] prdata,
    input  logic                       pready,
    input  logic                       pslverr
);

  // TABLE_DATA may wait out the start-up copy of 640 entries
  localparam int WAIT_LIMIT = 2000;

  // Wait states of the last completed transfer
  int last_waits = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Requests change a little after the rising edge with blocking writes, so
  // the block never races them and consecutive calls need no ordering of
  // nonblocking updates. Callers start at or just after a rising edge.
  localparam realtime SKEW = 0.4ns;

  task automatic transfer(input bit write, input logic [`ANM_APB_ADDR_W-1:0] addr,
                          input logic [`ANM_APB_DATA_W-1:0] wdata, input logic [3:0] strobe,
                          output logic [`ANM_APB_DATA_W-1:0] rdata, output logic error,
                          output bit timed_out);
    int waited;

    // Setup phase
    waited = 0;
    #(SKEW);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = write ? wdata : $urandom();
    pstrb = write ? strobe : 4'h0;
    pprot = 3'($urandom_range(7));
    @(posedge clk);

    // Access phase
    #(SKEW);
    penable = 1'b1;
    @(posedge clk);
    while (pready !== 1'b1 && waited < WAIT_LIMIT) begin
      waited++;
      @(posedge clk);
    end
    timed_out = (pready !== 1'b1);
    last_waits = waited;
    rdata = prdata;
    error = pslverr;
    #(SKEW);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // An access that is left hanging in its access phase, for a reset to abandon
  task automatic begin_access(input bit write, input logic [`ANM_APB_ADDR_W-1:0] addr,
                              input logic [`ANM_APB_DATA_W-1:0] wdata);
    #(SKEW);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #(SKEW);
    penable = 1'b1;
  endtask

  task automatic end_access();
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write(input logic [`ANM_APB_ADDR_W-1:0] addr,
                       input logic [`ANM_APB_DATA_W-1:0] data, input logic [3:0] strobe,
                       output logic error, output bit timed_out);
    logic [`ANM_APB_DATA_W-1:0] unused_rdata;
    transfer(1'b1, addr, data, strobe, unused_rdata, error, timed_out);
  endtask

  task automatic read(input logic [`ANM_APB_ADDR_W-1:0] addr,
                      output logic [`ANM_APB_DATA_W-1:0] data, output logic error,
                      output bit timed_out);
    transfer(1'b0, addr, '0, 4'h0, data, error, timed_out);
  endtask

endmodule
