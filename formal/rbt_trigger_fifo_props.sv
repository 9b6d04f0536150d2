// Trigger FIFO properties

`include "rbt_assert.svh"

// Check each property as an immediate assertion for SymbiYosys, else as concurrent SVA
`ifdef FORMAL
`define RBT_PROP(name, prop) \
  always_ff @(posedge clk_i) if (rst_ni) name: assert (prop);
`else
`define RBT_PROP(name, prop) `RBT_ASSERT(name, prop, clk_i, rst_ni)
`endif

module rbt_trigger_fifo_props
  import rbt_pkg::*;
#(
    parameter  int unsigned DEPTH     = TRIG_FIFO_DEPTH,
    parameter  int unsigned CONSUMERS = NUM_GROUPS + 1,
    localparam int unsigned IndexW    = $clog2(DEPTH),
    localparam int unsigned Engines   = CONSUMERS - 1
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input coarse_t                  now_i,
    input logic                     push_i,
    input request_t                 push_entry_i,
    input logic                     full_o,
    input fill_t                    fill_o,
    input logic     [CONSUMERS-1:0] req_valid_o,
    input request_t                 req_o                    [CONSUMERS],
    input logic     [CONSUMERS-1:0] req_pop_i,
    input logic                     count_ecc_uncorrectable_o,
    input logic     [  Engines-1:0] oldest_valid_o,
    input coarse_t                  oldest_start_o           [  Engines]
);

  // Sweep reach in ticks: one visit every DEPTH cycles plus the age pipeline
  localparam int unsigned SWEEP_TICKS = 2 * (DEPTH + 4);
  localparam int unsigned COUNT_W = IndexW + 2;
  localparam int unsigned AGE_W = COARSE_W + 1;

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [AGE_W-1:0] age_t;

  localparam age_t AGE_MAX = '1;

  // Cycles from a push, or from reaching an engine's read position, to the export
  localparam int unsigned EXPORT_CYCLES = 2;

  // Compare an entry without its live expired bit
  function automatic logic same_entry(request_t a, request_t b);
    a.expired = 1'b0;
    b.expired = 1'b0;
    return a == b;
  endfunction

`ifdef FORMAL
  (* anyseq *) logic pick;
`else
  logic pick;

  always_ff @(posedge clk_i) pick <= ($urandom_range(0, 3) == 0);
`endif

  count_t                   pending_q      [CONSUMERS];
  logic                     watch_q;
  request_t                 entry_q;
  age_t                     age_q;
  count_t                   ahead_q        [CONSUMERS];
  logic     [CONSUMERS-1:0] done_q;
  logic     [CONSUMERS-1:0] at_head;
  logic     [CONSUMERS-1:0] seen_expired_q;
  logic                     watch_start;
  logic                     damaged_q;
  logic     [          1:0] pushed_q;
  logic     [          1:0] front_q        [  Engines];
  logic                     reads_hits;

  assign watch_start = !watch_q && pick && push_i;

  // Count the entries each consumer still has to pop
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned c = 0; c < CONSUMERS; c++) pending_q[c] <= '0;
    end else begin
      for (int unsigned c = 0; c < CONSUMERS; c++) begin
        pending_q[c] <= pending_q[c] + count_t'(push_i) - count_t'(req_pop_i[c]);
      end
    end
  end

  // Follow one pushed entry through every consumer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q        <= 1'b0;
      done_q         <= '0;
      seen_expired_q <= '0;
    end else if (watch_start) begin
      watch_q        <= 1'b1;
      done_q         <= '0;
      seen_expired_q <= '0;
    end else if (watch_q) begin
      for (int unsigned c = 0; c < CONSUMERS; c++) begin
        if (at_head[c] && req_o[c].expired) seen_expired_q[c] <= 1'b1;
        if (at_head[c] && req_pop_i[c]) done_q[c] <= 1'b1;
      end
      if (&(done_q | (at_head & req_pop_i))) watch_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      entry_q <= push_entry_i;
      age_q   <= age_t'(coarse_t'(now_i - push_entry_i.window_start)) + age_t'(2);
      for (int unsigned c = 0; c < CONSUMERS; c++) begin
        ahead_q[c] <= pending_q[c] - count_t'(req_pop_i[c]);
      end
    end else if (watch_q) begin
      if (age_q <= AGE_MAX - age_t'(2)) age_q <= age_q + age_t'(2);
      for (int unsigned c = 0; c < CONSUMERS; c++) begin
        if (!done_q[c] && ahead_q[c] != '0 && req_pop_i[c]) ahead_q[c] <= ahead_q[c] - count_t'(1);
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      at_head[c] = watch_q && !done_q[c] && ahead_q[c] == '0 && req_valid_o[c];
    end
  end

  // Count the cycles since the push, and since the entry became each engine's next
  always_ff @(posedge clk_i) begin
    if (watch_start) begin
      pushed_q <= '0;
    end else if (pushed_q != 2'd3) begin
      pushed_q <= pushed_q + 2'd1;
    end
    for (int unsigned g = 0; g < Engines; g++) begin
      if (watch_start || !watch_q || done_q[g] || ahead_q[g] != '0) begin
        front_q[g] <= '0;
      end else if (front_q[g] != 2'd3) begin
        front_q[g] <= front_q[g] + 2'd1;
      end
    end
  end

  assign reads_hits = !entry_q.is_run && !entry_q.flags.time_invalid;

  // Skip the data check once a double-bit error has been read, as such an entry leaves as read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      damaged_q <= 1'b0;
    end else if (watch_start) begin
      damaged_q <= 1'b0;
    end else if (count_ecc_uncorrectable_o) begin
      damaged_q <= 1'b1;
    end
  end

  // Fill and full agree with the pushes, and every consumer's entries are still held
  `RBT_PROP(FillBounded, fill_o <= fill_t'(DEPTH))
  `RBT_PROP(FullAtDepth, full_o == (fill_o == fill_t'(DEPTH)))

  for (genvar c = 0; c < CONSUMERS; c++) begin : gen_consumer
    `RBT_PROP(EntriesHeldForConsumer, fill_t'(pending_q[c]) <= fill_o)
    `RBT_PROP(ValidOnlyWithEntry, !req_valid_o[c] || pending_q[c] != '0)
    `RBT_PROP(EntryInOrder, !at_head[c] || damaged_q || count_ecc_uncorrectable_o || same_entry(
              req_o[c], entry_q))
    `RBT_PROP(NoEarlyExpiry, !at_head[c] || !req_o[c].expired || age_q > age_t'(EXPIRY_TICKS))
    `RBT_PROP(ExpiryInTime,
              !at_head[c] || entry_q.is_run || req_o[c].expired ||
              age_q <= age_t'(EXPIRY_TICKS + SWEEP_TICKS))
    `RBT_PROP(ExpiredSticky, !at_head[c] || !seen_expired_q[c] || req_o[c].expired)
  end

  // Age-out sees every engine's next unexpired request from shortly after its push
  for (genvar g = 0; g < Engines; g++) begin : gen_engine
    `RBT_PROP(OldestExported,
              !watch_q || done_q[g] || ahead_q[g] != '0 || !reads_hits ||
              pushed_q < 2'(EXPORT_CYCLES) || front_q[g] < 2'(EXPORT_CYCLES) ||
              age_q > age_t'(EXPIRY_TICKS) ||
              (oldest_valid_o[g] && !time_before(
              entry_q.window_start, oldest_start_o[g])))
  end

endmodule

`undef RBT_PROP
