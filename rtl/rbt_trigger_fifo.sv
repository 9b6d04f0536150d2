// Trigger FIFO with one read position per consumer

`include "rbt_assert.svh"

module rbt_trigger_fifo
  import rbt_pkg::*;
#(
    parameter int unsigned DEPTH = TRIG_FIFO_DEPTH,
    parameter int unsigned CONSUMERS = NUM_GROUPS + 1,
    // farthest a window that is pushed can start behind now
    parameter int unsigned START_REACH = LATENCY_MAX + TRIGGER_MARGIN,
    localparam int unsigned IndexW = $clog2(DEPTH),
    localparam int unsigned ConsumerW = $clog2(CONSUMERS),
    localparam int unsigned Engines = CONSUMERS - 1
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  coarse_t                  now_i,
    // high while the entries pushed belong to the count of before a fast-domain reset
    input  logic                     restart_i,
    input  logic                     push_i,
    input  request_t                 push_entry_i,
    output logic                     full_o,
    output fill_t                    fill_o,
    output logic     [CONSUMERS-1:0] req_valid_o,
    output request_t                 req_o                    [CONSUMERS],
    input  logic     [CONSUMERS-1:0] req_pop_i,
    output logic     [  Engines-1:0] req_stale_o,
    output logic     [  Engines-1:0] oldest_valid_o,
    output coarse_t                  oldest_start_o           [  Engines],
    output logic                     count_expired_o,
    output logic                     count_ecc_corrected_o,
    output logic                     count_ecc_uncorrectable_o,
    output logic                     tmr_error_o
);

  // The uncorrectable bit, the entry's first field, is made by the decoder and not stored.
  localparam int unsigned EntryW = $bits(request_t) - 1;
  localparam int unsigned CodeW = EntryW + secded_check_w(EntryW);

  typedef logic [IndexW:0] pointer_t;

  typedef struct packed {
    pointer_t                 write;
    pointer_t                 tail;
    pointer_t [CONSUMERS-1:0] read;
  } pointers_t;

  localparam pointers_t POINTERS_RESET = '0;

  // Cycles from a push to the export of its window start at the group, which registers it at
  // its boundary, and the ticks a trigger may spend in decode before its push, so that the
  // export is seen before the latency bound of age-out passes the window start.
  localparam int unsigned EXPORT_CYCLES = 3;
  localparam int unsigned DECODE_TICKS = TRIGGER_MARGIN - 2 * EXPORT_CYCLES;

  // Age past which an exported start is moved up to now - STALE_TICKS. It matches the expiry
  // floor of age-out, which holds nothing older, and a start this old would read as recent
  // again once the counter turns.
  localparam int unsigned STALE_TICKS = EXPIRY_TICKS + 2 * DEPTH + 8;

  function automatic logic reads_hits(logic is_run, logic time_invalid);
    return !is_run && !time_invalid;
  endfunction

  typedef struct packed {
    logic [CONSUMERS-1:0] valid;
    logic [CONSUMERS-1:0] in_flight;
  } heads_t;

  // An engine's oldest queued start behind its read position: the earliest start of the
  // entries pushed out of order since it last reached the end of such an entry
  typedef struct packed {
    logic     valid;
    coarse_t  start;
    pointer_t stop;
  } behind_t;

  typedef struct packed {
    coarse_t               last_start;
    behind_t [Engines-1:0] engine;
  } order_t;

  // Store and refill steps. A false or lost step, or a wrong slot or consumer, would hand a
  // consumer another entry than its own without a flag, so the steps are triplicated.
  typedef struct packed {
    logic                 store;
    logic [IndexW-1:0]    store_index;
    logic                 read_valid;
    logic [ConsumerW-1:0] read_grant;
    logic                 code_valid;
    logic [ConsumerW-1:0] code_grant;
  } steps_t;

  // Age-out export of one engine
  typedef struct packed {
    logic    valid;
    coarse_t start;
  } export_t;

  // Per-slot marks of the two sweeps, sticky until the slot is written
  typedef struct packed {
    logic [DEPTH-1:0] expired;
    logic [DEPTH-1:0] stale;
    logic [DEPTH-1:0] old;
  } marks_t;

  // Entries pushed up to the end of the last restart, per engine: stale until its read
  // position reaches stop
  typedef struct packed {
    logic     valid;
    pointer_t stop;
  } restart_t;

  pointers_t                 pointers_d;
  pointers_t                 pointers_q;
  logic                      pointers_tmr_error;
  pointer_t                  fill;
  logic                      full_d;
  logic                      full_q;
  logic                      full_tmr_error;
  logic      [CONSUMERS-1:0] passed_tail;
  logic                      free;
  logic      [   IndexW-1:0] write_index;
  logic      [CONSUMERS-1:0] pop;

  coarse_t                   window_start_q      [    DEPTH];
  coarse_t                   order_start_q       [    DEPTH];
  coarse_t                   push_order_start;
  coarse_t                   last_start;
  coarse_t                   store_order_start_q;
  logic      [    DEPTH-1:0] is_run_q;
  logic      [  Engines-1:0] oldest_valid_d;
  coarse_t                   oldest_start_d      [  Engines];
  coarse_t                   head_start          [  Engines];
  logic                      push_reads;
  logic                      push_out_of_order;
  order_t                    order_d;
  order_t                    order_q;
  logic                      order_tmr_error;
  restart_t  [  Engines-1:0] restart_d;
  restart_t  [  Engines-1:0] restart_q;
  logic                      restart_tmr_error;
  logic      [  Engines-1:0] stale;
  logic      [  Engines-1:0] oldest_valid_q;
  coarse_t                   oldest_start_q      [  Engines];
  logic      [    DEPTH-1:0] expired_q;
  logic      [    DEPTH-1:0] old_q;
  logic                      store_old_q;
  logic      [   IndexW-1:0] sweep_index;
  logic                      sweep_set;
  logic      [   IndexW-1:0] sweep_set_index;
  logic                      sweep_tmr_error;
  coarse_t                   stale_start;
  logic      [    DEPTH-1:0] stale_q;
  logic      [   IndexW-1:0] stale_index;
  logic                      stale_set;
  logic      [   IndexW-1:0] stale_set_index;
  logic                      stale_tmr_error;
  marks_t                    marks_d;
  marks_t                    marks_q;
  logic                      marks_tmr_error;
  steps_t                    steps_d;
  steps_t                    steps_q;
  logic                      steps_tmr_error;

  heads_t                    heads_d;
  heads_t                    heads_q;
  logic                      heads_tmr_error;
  logic      [CONSUMERS-1:0] head_valid_q;
  request_t                  head_q              [CONSUMERS];
  logic      [CONSUMERS-1:0] in_flight_q;
  logic      [CONSUMERS-1:0] needs;
  logic                      read_issue;
  logic                      store_q;
  logic      [   IndexW-1:0] store_index_q;
  // The uncorrectable bit of a new entry is not stored.
  /* verilator lint_off UNUSEDSIGNAL */
  request_t                  store_entry_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [ConsumerW-1:0] last_grant_q;
  logic      [ConsumerW-1:0] grant;
  logic      [   IndexW-1:0] read_index;
  logic      [    CodeW-1:0] write_code;
  logic      [    CodeW-1:0] read_code;
  logic                      read_valid_q;
  logic      [ConsumerW-1:0] read_grant_q;
  logic                      code_valid_q;
  logic      [ConsumerW-1:0] code_grant_q;
  logic      [    CodeW-1:0] code_q;
  logic      [   EntryW-1:0] decoded;
  logic                      corrected;
  logic                      uncorrectable;
  logic                      corrected_q;
  logic                      uncorrectable_q;

  assign write_index = pointers_q.write[IndexW-1:0];
  assign fill = pointers_q.write - pointers_q.tail;
  assign full_o = full_q;
  assign fill_o = fill_t'(fill);

  // free the tail entry once every consumer has passed it
  always_comb begin
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      passed_tail[c] = pointers_q.read[c] != pointers_q.tail;
    end
  end
  assign free = (pointers_q.tail != pointers_q.write) && (&passed_tail);

  // Take a pop only at a valid head. A stray pop would move the read position past the write
  // position, and the age-out export would then load the window start of a slot that was never
  // written and has no reset.
  assign pop  = req_pop_i & head_valid_q;

  // advance pointers
  always_comb begin
    pointers_d = pointers_q;
    if (push_i) begin
      pointers_d.write = pointers_q.write + 1'b1;
    end
    if (free) begin
      pointers_d.tail = pointers_q.tail + 1'b1;
    end
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      if (pop[c]) begin
        pointers_d.read[c] = pointers_q.read[c] + 1'b1;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(pointers_t)),
      .RESET_VALUE(POINTERS_RESET)
  ) u_pointers (
      .clk_i,
      .rst_ni,
      .d_i(pointers_d),
      .q_o(pointers_q),
      .mismatch_o(pointers_tmr_error)
  );

  // Register the full flag from the next pointers. It equals a compare of the current ones,
  // but the trigger's push decision then starts at a flop instead of behind the subtraction.
  assign full_d = pointer_t'(pointers_d.write - pointers_d.tail) == pointer_t'(DEPTH);

  rbt_tmr_reg #(
      .WIDTH(1),
      .RESET_VALUE(1'b0)
  ) u_full (
      .clk_i,
      .rst_ni,
      .d_i(full_d),
      .q_o(full_q),
      .mismatch_o(full_tmr_error)
  );

  // pick one consumer to refill in round-robin order; writes go first
  always_comb begin
    grant = '0;
    for (int c = CONSUMERS - 1; c >= 0; c--) begin
      needs[c] = !head_valid_q[c] && !in_flight_q[c] && (pointers_q.read[c] != pointers_q.write);
      if (needs[c]) begin
        grant = ConsumerW'(c);
      end
    end
    for (int c = CONSUMERS - 1; c >= 0; c--) begin
      if (needs[c] && ConsumerW'(c) > last_grant_q) begin
        grant = ConsumerW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_grant_q <= '0;
    end else if (read_issue) begin
      last_grant_q <= grant;
    end
  end

  assign read_issue = !store_q && (|needs);
  always_comb begin
    read_index = '0;
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      if (grant == ConsumerW'(c)) begin
        read_index = pointers_q.read[c][IndexW-1:0];
      end
    end
  end

  // Entries are written into the RAM one cycle after the push, to keep the run selection and
  // the SECDED encoder in separate cycles. A refill read of that slot waits for the write.
  always_comb begin
    steps_d = steps_q;
    steps_d.store = push_i;
    if (push_i) begin
      steps_d.store_index = write_index;
    end
    steps_d.read_valid = read_issue;
    steps_d.read_grant = grant;
    steps_d.code_valid = read_valid_q;
    steps_d.code_grant = read_grant_q;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(steps_t)),
      .RESET_VALUE('0)
  ) u_steps (
      .clk_i,
      .rst_ni,
      .d_i(steps_d),
      .q_o(steps_q),
      .mismatch_o(steps_tmr_error)
  );

  assign store_q = steps_q.store;
  assign store_index_q = steps_q.store_index;
  assign read_valid_q = steps_q.read_valid;
  assign read_grant_q = steps_q.read_grant;
  assign code_valid_q = steps_q.code_valid;
  assign code_grant_q = steps_q.code_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_order_start_q <= '0;
      store_old_q         <= 1'b0;
    end else if (push_i) begin
      store_order_start_q <= push_order_start;
      store_old_q         <= restart_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_i) begin
      store_entry_q <= push_entry_i;
    end
  end

  // store entries with SECDED
  rbt_secded_enc #(
      .DATA_W(EntryW)
  ) u_encode (
      .data_i(store_entry_q[EntryW-1:0]),
      .code_o(write_code)
  );

  rbt_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(CodeW)
  ) u_ram (
      .clk_i,
      .req_i(store_q || read_issue),
      .we_i(store_q),
      .addr_i(store_q ? store_index_q : read_index),
      .wdata_i(write_code),
      .rdata_o(read_code)
  );

  // register read data, then decode into the consumer's head
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= 1'b0;
      uncorrectable_q <= 1'b0;
    end else begin
      corrected_q <= code_valid_q && corrected;
      uncorrectable_q <= code_valid_q && uncorrectable;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_q) begin
      code_q <= read_code;
    end
  end

  rbt_secded_dec #(
      .DATA_W(EntryW)
  ) u_decode (
      .code_i(code_q),
      .data_o(decoded),
      .corrected_o(corrected),
      .uncorrectable_o(uncorrectable)
  );

  // A double-bit error is counted, and the consumer's copy of the entry is marked unusable.
  assign count_ecc_corrected_o = corrected_q;
  assign count_ecc_uncorrectable_o = uncorrectable_q;

  // head state, triplicated because a false valid would let a consumer pass the write pointer
  always_comb begin
    heads_d = heads_q;
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      if (read_issue && grant == ConsumerW'(c)) begin
        heads_d.in_flight[c] = 1'b1;
      end
      if (code_valid_q && code_grant_q == ConsumerW'(c)) begin
        heads_d.in_flight[c] = 1'b0;
        heads_d.valid[c] = 1'b1;
      end
      if (pop[c]) begin
        heads_d.valid[c] = 1'b0;
      end
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(heads_t)),
      .RESET_VALUE('0)
  ) u_heads (
      .clk_i,
      .rst_ni,
      .d_i(heads_d),
      .q_o(heads_q),
      .mismatch_o(heads_tmr_error)
  );

  assign head_valid_q = heads_q.valid;
  assign in_flight_q  = heads_q.in_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '{default: '0};
    end else begin
      for (int unsigned c = 0; c < CONSUMERS; c++) begin
        if (code_valid_q && code_grant_q == ConsumerW'(c)) begin
          head_q[c] <= request_t'({uncorrectable, decoded});
        end
      end
    end
  end

  // window starts kept beside the RAM for the sweep and the export
  always_ff @(posedge clk_i) begin
    if (store_q) begin
      window_start_q[store_index_q] <= store_entry_q.window_start;
      order_start_q[store_index_q]  <= store_order_start_q;
    end
  end

  // The sweep reads every slot, written or not, and its valid follows this bit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      is_run_q <= '0;
    end else if (store_q) begin
      is_run_q[store_index_q] <= store_entry_q.is_run;
    end
  end

  // An entry that reads no hits takes the start of the last entry that does, so that every
  // entry starts no earlier than the one pushed before it, except after a latency increase.
  // Then a new window can start before one already queued, and each engine keeps the
  // earliest such start until it has popped the last entry pushed out of order. The start at
  // the read position and that one cover every queued window without a search.
  //
  // The last start is moved up to now - START_REACH once it falls further behind, which no
  // later window can start before. Otherwise it would turn stale while no entry that reads
  // hits comes, after a reset or a time restart among them, and compare at random. The
  // order check takes the register, which is at most a cycle behind, to keep one compare
  // per cycle on that path.
  assign last_start = coarse_t'(now_i - order_q.last_start) > coarse_t'(START_REACH) ?
      now_i - coarse_t'(START_REACH) : order_q.last_start;
  assign push_reads = reads_hits(push_entry_i.is_run, push_entry_i.flags.time_invalid);
  assign push_order_start = push_reads ? push_entry_i.window_start : last_start;
  assign push_out_of_order = push_reads && time_before(
      push_entry_i.window_start, order_q.last_start
  );

  // An engine's out-of-order start is moved up to now - STALE_TICKS in the same way, because
  // a stalled engine can keep it for longer than the counter takes to turn.
  assign stale_start = now_i - coarse_t'(STALE_TICKS);

  always_comb begin
    order_d = order_q;
    order_d.last_start = push_i ? push_order_start : last_start;
    for (int unsigned g = 0; g < Engines; g++) begin
      logic reached;
      logic queued;
      logic keep;
      if (coarse_t'(now_i - order_q.engine[g].start) > coarse_t'(STALE_TICKS)) begin
        order_d.engine[g].start = stale_start;
      end
      reached = order_q.engine[g].valid && pointers_q.read[g] == order_q.engine[g].stop;
      queued = pointers_q.read[g] != pointers_q.write;
      keep = order_q.engine[g].valid && !reached &&
          time_before(order_q.engine[g].start, push_entry_i.window_start);
      if (reached) order_d.engine[g].valid = 1'b0;
      if (push_i && push_out_of_order && queued) begin
        order_d.engine[g].valid = 1'b1;
        order_d.engine[g].stop  = pointers_q.write + 1'b1;
        if (!keep) order_d.engine[g].start = push_entry_i.window_start;
      end
      if (restart_i) order_d.engine[g].valid = 1'b0;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(order_t)),
      .RESET_VALUE('0)
  ) u_order (
      .clk_i,
      .rst_ni,
      .d_i(order_d),
      .q_o(order_q),
      .mismatch_o(order_tmr_error)
  );

  // Mark every entry pushed while restart_i is high, or before, as stale for each engine.
  // Their windows belong to the old time base.
  always_comb begin
    for (int unsigned g = 0; g < Engines; g++) begin
      restart_d[g] = restart_q[g];
      if (pointers_q.read[g] == restart_q[g].stop) restart_d[g].valid = 1'b0;
      if (restart_i) begin
        restart_d[g].valid = 1'b1;
        restart_d[g].stop  = pointers_d.write;
      end
      stale[g] = restart_q[g].valid && pointers_q.read[g] != restart_q[g].stop;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(restart_t) * Engines),
      .RESET_VALUE('0)
  ) u_restart (
      .clk_i,
      .rst_ni,
      .d_i(restart_d),
      .q_o(restart_q),
      .mismatch_o(restart_tmr_error)
  );

  assign req_stale_o = stale;

  // Export, per engine, the older of the start at its read position and its earliest
  // out-of-order start, from the cycle after the entry is stored. Entries taken before a
  // fast-domain reset are not exported, and while an engine reads them the export is taken
  // from the first entry pushed after the reset. The slot being stored is taken from the
  // store register, as its flop copy is written at the end of that cycle.
  //
  // An entry can wait at the read position of a stalled engine for longer than the counter
  // takes to turn, and its start then reads as recent. A start the stale sweep has marked is
  // therefore exported as now - STALE_TICKS, which holds every entry behind it that can still
  // be read, as the expiry sweep marks the others first.
  always_comb begin
    for (int unsigned g = 0; g < Engines; g++) begin
      logic [IndexW-1:0] slot;
      slot = stale[g] ? restart_q[g].stop[IndexW-1:0] : pointers_q.read[g][IndexW-1:0];
      if (store_q && slot == store_index_q) begin
        head_start[g] = store_order_start_q;
      end else if (stale_q[slot]) begin
        head_start[g] = stale_start;
      end else begin
        head_start[g] = order_start_q[slot];
      end
      oldest_valid_d[g] = stale[g] ? restart_q[g].stop != pointers_q.write :
          pointers_q.read[g] != pointers_q.write;
      oldest_start_d[g] = order_q.engine[g].valid && time_before(
          order_q.engine[g].start, head_start[g]) ? order_q.engine[g].start : head_start[g];
    end
  end

  // Keep the export in three copies, because age-out frees buckets for good on what it reads
  export_t [Engines-1:0] export_d;
  export_t [Engines-1:0] export_q;
  logic                  export_tmr_error;

  for (genvar g = 0; g < Engines; g++) begin : gen_export
    assign export_d[g] = '{
            valid: oldest_valid_d[g],
            start: oldest_valid_d[g] ? oldest_start_d[g] : '0
        };
    assign oldest_valid_q[g] = export_q[g].valid;
    assign oldest_start_q[g] = export_q[g].start;
  end

  rbt_tmr_reg #(
      .WIDTH($bits(export_t) * Engines)
  ) u_export (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .d_i       (export_d),
      .q_o       (export_q),
      .mismatch_o(export_tmr_error)
  );

  assign oldest_valid_o = oldest_valid_q;
  assign oldest_start_o = oldest_start_q;

  // Set the sweeps' marks and clear both when the slot is written. A lost expired mark would
  // serve an aged-out window unflagged, so the marks are triplicated. Slots pushed up to the
  // end of a restart are marked old, because their window starts name the old count and the
  // sweep would take them for expired against the restarted one.
  always_comb begin
    marks_d = marks_q;
    if (sweep_set && !marks_q.old[sweep_set_index]) begin
      marks_d.expired[sweep_set_index] = 1'b1;
    end
    if (stale_set) begin
      marks_d.stale[stale_set_index] = 1'b1;
    end
    if (store_q) begin
      marks_d.expired[store_index_q] = 1'b0;
      marks_d.stale[store_index_q]   = 1'b0;
    end
    if (restart_i) begin
      marks_d.old = '1;
    end else if (store_q) begin
      marks_d.old[store_index_q] = store_old_q;
    end
  end

  rbt_tmr_reg #(
      .WIDTH($bits(marks_t)),
      .RESET_VALUE('0)
  ) u_marks (
      .clk_i,
      .rst_ni,
      .d_i(marks_d),
      .q_o(marks_q),
      .mismatch_o(marks_tmr_error)
  );

  assign expired_q = marks_q.expired;
  assign stale_q = marks_q.stale;
  assign old_q = marks_q.old;

  assign count_expired_o = sweep_set && !expired_q[sweep_set_index] && !old_q[sweep_set_index];

  rbt_trigger_sweep #(
      .DEPTH(DEPTH)
  ) u_sweep (
      .clk_i,
      .rst_ni,
      .now_i,
      .read_index_o(sweep_index),
      .read_window_start_i(window_start_q[sweep_index]),
      .read_is_run_i(is_run_q[sweep_index]),
      .write_i(store_q),
      .write_index_i(store_index_q),
      .tail_index_i(pointers_q.tail[IndexW-1:0]),
      .fill_i(fill),
      .set_o(sweep_set),
      .set_index_o(sweep_set_index),
      .tmr_error_o(sweep_tmr_error)
  );

  // Mark the slots whose start is older than STALE_TICKS. Lost runs are marked too, as they
  // also take part in the export.
  rbt_trigger_sweep #(
      .DEPTH (DEPTH),
      .EXPIRY(STALE_TICKS)
  ) u_stale_sweep (
      .clk_i,
      .rst_ni,
      .now_i,
      .read_index_o(stale_index),
      .read_window_start_i(order_start_q[stale_index]),
      .read_is_run_i(1'b0),
      .write_i(store_q),
      .write_index_i(store_index_q),
      .tail_index_i(pointers_q.tail[IndexW-1:0]),
      .fill_i(fill),
      .set_o(stale_set),
      .set_index_o(stale_set_index),
      .tmr_error_o(stale_tmr_error)
  );

  // present each consumer's entry with its live expired bit
  always_comb begin
    for (int unsigned c = 0; c < CONSUMERS; c++) begin
      req_valid_o[c] = head_valid_q[c];
      req_o[c] = head_q[c];
      req_o[c].expired = expired_q[pointers_q.read[c][IndexW-1:0]];
    end
  end

  assign tmr_error_o = pointers_tmr_error || full_tmr_error || sweep_tmr_error || stale_tmr_error
      || heads_tmr_error || order_tmr_error || restart_tmr_error || steps_tmr_error
      || marks_tmr_error || export_tmr_error;

  // assertions
  `RBT_ASSERT(NoPushWhenFull, push_i |-> !full_o, clk_i, rst_ni)
  `RBT_ASSERT(FullMatchesFill, full_o == (fill == pointer_t'(DEPTH)), clk_i, rst_ni)
  `RBT_ASSERT(PushUnmarked, push_i |-> !push_entry_i.uncorrectable, clk_i, rst_ni)
  `RBT_ASSERT(FillBounded, fill <= pointer_t'(DEPTH), clk_i, rst_ni)
  `RBT_ASSERT(PopOnlyValid, (req_pop_i & ~req_valid_o) == '0, clk_i, rst_ni)
  `RBT_ASSERT(HeadOnlyWithEntry, (head_valid_q & in_flight_q) == '0, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(PopKnown, req_pop_i, clk_i, rst_ni)
  `RBT_ASSERT_KNOWN(RefillKnown, {store_q, store_index_q, read_issue, grant, code_grant_q}, clk_i,
                    rst_ni)
  `RBT_ASSERT_KNOWN(HeadValidKnown, {head_valid_q, in_flight_q}, clk_i, rst_ni)

  // an unread entry is never overwritten, so a head stays true to its slot
  for (genvar c = 0; c < CONSUMERS; c++) begin : gen_check
    `RBT_ASSERT(ReadInsideFifo, pointer_t'(pointers_q.read[c] - pointers_q.tail) <= fill, clk_i,
                rst_ni)
    `RBT_ASSERT(WriteNotOnUnread,
                push_i |-> pointer_t'(pointers_q.write - pointers_q.read[c]) < pointer_t'(DEPTH),
                clk_i, rst_ni)
    `RBT_ASSERT(HeadHasEntry, head_valid_q[c] |-> pointers_q.read[c] != pointers_q.write, clk_i,
                rst_ni)
    `RBT_ASSERT(ValidUntilPop, req_valid_o[c] && !req_pop_i[c] |=> req_valid_o[c], clk_i, rst_ni)
  end

  `RBT_ASSERT_INIT(ReachInRange, START_REACH < (1 << (COARSE_W - 1)))
  `RBT_ASSERT_INIT(StaleInRange, STALE_TICKS + 2 * DEPTH + 8 < (1 << (COARSE_W - 1)))

  // an out-of-order start ends at an entry the engine has not passed
  for (genvar g = 0; g < Engines; g++) begin : gen_order_check
    `RBT_ASSERT(OrderEndInsideQueue,
                order_q.engine[g].valid |-> pointer_t'(order_q.engine[g].stop
                - pointers_q.read[g]) <= pointer_t'(pointers_q.write - pointers_q.read[g]),
                clk_i, rst_ni)
  end
  `RBT_COVER(PushedOutOfOrder, push_i && push_out_of_order, clk_i, rst_ni)

  // a stale run ends at an entry the engine has not passed
  for (genvar g = 0; g < Engines; g++) begin : gen_restart_check
    `RBT_ASSERT(StaleEndInsideQueue,
                restart_q[g].valid |-> pointer_t'(restart_q[g].stop - pointers_q.read[g])
                <= pointer_t'(pointers_q.write - pointers_q.read[g]),
                clk_i, rst_ni)
  end
  `RBT_COVER(StaleEntryShown, |(stale & head_valid_q[Engines-1:0]), clk_i, rst_ni)

  // Every live entry an engine has not popped starts no earlier than its export, stale
  // entries aside. The slot being stored is checked from the next cycle, when its export
  // has caught up. An entry the sweep has marked expired is left out, because its start
  // reads as recent again once the counter has turned.
  for (genvar g = 0; g < Engines; g++) begin : gen_export_check
    for (genvar k = 0; k < DEPTH; k++) begin : gen_slot
      logic [IndexW-1:0] offset;
      logic              queued;
      logic              live;
      assign offset = IndexW'(k) - pointers_q.read[g][IndexW-1:0];
      assign queued = {1'b0, offset} < pointer_t'(pointers_q.write - pointers_q.read[g])
          && !(store_q && store_index_q == IndexW'(k))
          && !(stale[g]
          && {1'b0, offset} < pointer_t'(restart_q[g].stop - pointers_q.read[g]));
      assign live = !expired_q[k] && coarse_t'(now_i - order_start_q[k]) <= coarse_t'(EXPIRY_TICKS);
      `RBT_ASSERT(
          QueuedStartExported,
          queued && live |-> oldest_valid_q[g] && !time_before(order_start_q[k], oldest_start_q[g]),
          clk_i, rst_ni)
    end
  end

  // the age-out margin covers the decode pipeline up to the push
  `RBT_ASSERT(PushWithinMargin,
              push_i && reads_hits(push_entry_i.is_run, push_entry_i.flags.time_invalid
              ) |-> coarse_t'(now_i - push_entry_i.arrival) <= coarse_t'(DECODE_TICKS), clk_i,
              rst_ni)

  `RBT_COVER(FifoFull, full_o, clk_i, rst_ni)
  `RBT_COVER(EntryExpired, count_expired_o, clk_i, rst_ni)
  `RBT_COVER(ReadWaitsForWrite, store_q && (|needs), clk_i, rst_ni)

endmodule
