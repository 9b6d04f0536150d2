// APB4 host model

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_apb
  import rbt_reg_pkg::*;
(
    input  logic      clk_core_i,
    output logic      psel_o,
    output logic      penable_o,
    output logic      pwrite_o,
    output apb_addr_t paddr_o,
    output apb_data_t pwdata_o,
    output logic [3:0] pstrb_o,
    output logic [2:0] pprot_o,
    input  apb_data_t prdata_i,
    input  logic      pready_i,
    input  logic      pslverr_i
);

  localparam int unsigned WaitLimit = 100_000;

  longint unsigned transfers;
  longint unsigned errors;
  int unsigned     last_waits;
  bit              busy;

  initial begin
    transfers = 0;
    errors = 0;
    last_waits = 0;
    busy = 0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  // one transfer: setup at the next edge, access until pready; with hold_setup the setup
  // phase is repeated until an edge at which pready_o shows the core out of reset
  task automatic transfer(input bit write, input apb_addr_t addr, input apb_data_t data,
                          input logic [3:0] strb, output apb_data_t rdata, output bit error,
                          input bit hold_setup = 0);
    int unsigned waited;
    while (busy) @(posedge clk_core_i);
    busy = 1;
    @(posedge clk_core_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? data : apb_data_t'($urandom);
    pstrb_o <= write ? strb : 4'b0000;
    pprot_o <= 3'($urandom);
    @(posedge clk_core_i);
    while (hold_setup && !pready_i) @(posedge clk_core_i);
    penable_o <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk_core_i);
      waited++;
      if (waited > WaitLimit) $fatal(1, "APB: no pready at 0x%03h", addr);
    end while (!pready_i);
    rdata = prdata_i;
    error = pslverr_i;
    last_waits = waited - 1;
    psel_o <= 1'b0;
    penable_o <= 1'b0;
    transfers++;
    errors += error;
    busy = 0;
  endtask

  task automatic write(input apb_addr_t addr, input apb_data_t data, input logic [3:0] strb,
                       output bit error);
    apb_data_t unused;
    transfer(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic read(input apb_addr_t addr, output apb_data_t data, output bit error);
    transfer(1'b0, addr, '0, 4'b0000, data, error);
  endtask

  // read whose setup phase waits at the end of a core reset
  task automatic read_at_release(input apb_addr_t addr, output apb_data_t data,
                                 output bit error);
    transfer(1'b0, addr, '0, 4'b0000, data, error, 1'b1);
  endtask

  // write that must be accepted
  task automatic write_ok(input apb_addr_t addr, input apb_data_t data);
    bit error;
    write(addr, data, 4'b1111, error);
    if (error) $error("APB: write of 0x%08h to 0x%03h refused", data, addr);
  endtask

  // read that must be accepted
  task automatic read_ok(input apb_addr_t addr, output apb_data_t data);
    bit error;
    read(addr, data, error);
    if (error) $error("APB: read of 0x%03h refused", addr);
  endtask

endmodule
