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

  // Wait states of a direct access, and the bounds of a CALIB_DATA or WALK_DATA access: the
  // group answers within 16 core cycles, or ends the access with pslverr after 32, and the
  // registered response adds one
  localparam int unsigned DirectWaits = 1;
  localparam int unsigned WindowWaitLimit = 16 + DirectWaits;
  localparam int unsigned WindowErrorLimit = 32 + DirectWaits;
  localparam int unsigned WaitLimit = 100_000;

  longint unsigned transfers;
  longint unsigned errors;
  longint unsigned timing_errors;
  int unsigned     wait_states;
  int unsigned     last_waits;
  int unsigned     worst_window_waits;
  realtime         last_done;
  bit              busy;
  bit              back_to_back;

  initial begin
    transfers = 0;
    errors = 0;
    timing_errors = 0;
    wait_states = 0;
    last_waits = 0;
    worst_window_waits = 0;
    last_done = 0;
    busy = 0;
    back_to_back = 0;
    psel_o = 1'b0;
    penable_o = 1'b0;
    pwrite_o = 1'b0;
    paddr_o = '0;
    pwdata_o = '0;
    pstrb_o = '0;
    pprot_o = '0;
  end

  function automatic bit window_address(apb_addr_t addr);
    return addr == ADDR_CALIB_DATA || addr == ADDR_WALK_DATA;
  endfunction

  function automatic void timing_error(string what);
    timing_errors++;
    $error("APB: %s", what);
  endfunction

  // Compare the wait states of a completed access with the registered response's
  function automatic void check_waits(apb_addr_t addr, bit error, int unsigned waited);
    int unsigned limit;
    if (!window_address(addr)) begin
      if (waited != DirectWaits)
        timing_error($sformatf("access to 0x%03h completed after %0d wait states, expected %0d",
                               addr, waited, DirectWaits));
    end else begin
      limit = error ? WindowErrorLimit : WindowWaitLimit;
      if (waited < DirectWaits || waited > limit)
        timing_error($sformatf("window access to 0x%03h completed after %0d wait states, expected %0d to %0d",
                               addr, waited, DirectWaits, limit));
    end
  endfunction

  // One transfer: setup at the next edge, then the access phase until pready_i. With
  // at_release the access is presented while the core may still be in reset, so its wait
  // states include the rest of the reset and are not compared. With back_to_back set, a
  // transfer that follows one completing at this edge starts its setup phase at once,
  // without the idle cycle.
  task automatic transfer(input bit write, input apb_addr_t addr, input apb_data_t data,
                          input logic [3:0] strb, output apb_data_t rdata, output bit error,
                          input bit at_release = 0);
    int unsigned waited;
    while (busy) @(posedge clk_core_i);
    busy = 1;
    if (!(back_to_back && transfers > 0 && last_done == $realtime)) @(posedge clk_core_i);
    psel_o <= 1'b1;
    penable_o <= 1'b0;
    pwrite_o <= write;
    paddr_o <= addr;
    pwdata_o <= write ? data : apb_data_t'($urandom);
    pstrb_o <= write ? strb : 4'b0000;
    pprot_o <= 3'($urandom);
    @(posedge clk_core_i);
    if (pready_i === 1'b1 && !at_release)
      timing_error($sformatf("pready_o high in the setup phase of 0x%03h", addr));
    penable_o <= 1'b1;

    // access phase; pslverr_i counts only together with pready_i
    waited = 0;
    forever begin
      @(posedge clk_core_i);
      if (pready_i === 1'b1) break;
      if (pslverr_i === 1'b1)
        timing_error($sformatf("pslverr_o high without pready_o at 0x%03h", addr));
      waited++;
      if (waited > WaitLimit) $fatal(1, "APB: no pready at 0x%03h", addr);
    end
    rdata = prdata_i;
    error = pslverr_i;
    wait_states = waited;
    last_done = $realtime;
    if (!at_release) check_waits(addr, error, waited);
    if (!at_release && !error && window_address(addr) && waited > worst_window_waits)
      worst_window_waits = waited;

    // last_waits keeps the wait states a window access adds to the registered response
    last_waits = waited > DirectWaits ? waited - DirectWaits : 0;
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

  // read presented while the core is still in reset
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

  final begin
    if (worst_window_waits > 0)
      $display("APB: %0d transfers, at most %0d wait states in a window access that ended without pslverr",
               transfers, worst_window_waits);
  end

endmodule
