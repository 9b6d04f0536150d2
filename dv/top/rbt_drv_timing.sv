// Timing receiver model

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_timing
  import rbt_pkg::*;
(
    input  logic              clk_core_i,
    input  logic              rst_core_ni,
    input  logic              ready_i,
    input  logic              busy_i,
    output logic              timing_valid_o,
    output logic [DATA_W-1:0] timing_msg_o
);

  // message waiting to be driven; ref is filled in when it goes out
  typedef struct {
    logic [2:0]  kind;
    event_type_t event_type;
    event_num_t  number;
    spill_num_t  spill;
    bit          bad_ref;
  } message_t;

  // trigger as the core sampled it
  typedef struct {
    event_num_t  number;
    event_type_t event_type;
    spill_num_t  spill;
    realtime     sampled;
    bit          taken;
  } trigger_entry_t;

  // begin-of-spill or end-of-spill as the core sampled it
  typedef struct {
    logic [2:0] kind;
    spill_num_t spill;
    realtime    sampled;
    bit         taken;
  } spill_entry_t;

  // settings
  event_type_t    event_type;
  spill_num_t     spill;
  event_num_t     next_number;
  ref_tick_t      resync_offset;
  int unsigned    bad_ref_ppm;
  int unsigned    malformed_ppm;
  int unsigned    jump_ppm;
  bit             obey_busy;
  bit             hold_until_ready;
  // when not 0, a held message is taken from this many edges after the core pin rose
  int unsigned    take_after_edges;

  // steady or Poisson trigger source
  real            trigger_mean_cycles;
  bit             trigger_poisson;
  bit             trigger_on;
  real            trigger_next;

  // state
  longint         cycle;
  longint         bos_cycle;
  message_t       queue      [$];
  trigger_entry_t sent       [$];
  spill_entry_t   spill_log  [$];
  longint unsigned triggers_taken;
  longint unsigned messages_taken;
  longint unsigned malformed_sent;
  longint unsigned bad_ref_sent;
  longint unsigned jumps_sent;
  realtime        bos_sampled;
  logic [2:0]     kind_driven;

  function automatic real uniform();
    return real'($urandom) / 4294967296.0;
  endfunction

  // queue one trigger, with an occasional number jump
  function automatic void trigger();
    if (jump_ppm != 0 && $urandom_range(999_999) < jump_ppm) begin
      next_number += event_num_t'($urandom_range(1000, 2));
      jumps_sent++;
    end
    queue.push_back('{MSG_TRIGGER, event_type, next_number, spill,
                      bad_ref_ppm != 0 && $urandom_range(999_999) < bad_ref_ppm});
    next_number++;
    if (malformed_ppm != 0 && $urandom_range(999_999) < malformed_ppm) malformed();
  endfunction

  // queue a run of triggers on consecutive cycles
  function automatic void burst(int count);
    for (int k = 0; k < count; k++) trigger();
  endfunction

  // skip event numbers before the next trigger
  function automatic void jump(int count);
    next_number += event_num_t'(count);
    jumps_sent++;
  endfunction

  // queue a begin-of-spill with the next spill number
  function automatic void begin_spill();
    spill++;
    queue.push_back('{MSG_BOS, event_type, next_number, spill, 1'b0});
  endfunction

  function automatic void end_spill();
    queue.push_back('{MSG_EOS, event_type, next_number, spill, 1'b0});
  endfunction

  // queue a message whose kind is not one-hot
  function automatic void malformed();
    logic [2:0] kind;
    case ($urandom_range(4))
      0: kind = 3'b000;
      1: kind = 3'b011;
      2: kind = 3'b101;
      3: kind = 3'b110;
      default: kind = 3'b111;
    endcase
    queue.push_back('{kind, event_type, next_number, spill, 1'b0});
    malformed_sent++;
  endfunction

  // queue a trigger whose reference tick fails the resync check
  function automatic void trigger_bad_ref();
    queue.push_back('{MSG_TRIGGER, event_type, next_number, spill, 1'b1});
    next_number++;
  endfunction

  // start or stop the background trigger source
  function automatic void source(real rate_mhz, bit poisson);
    trigger_on = rate_mhz > 0.0;
    trigger_poisson = poisson;
    if (trigger_on) begin
      trigger_mean_cycles = 311.04 / rate_mhz;
      trigger_next = real'(cycle) + 1.0;
    end
  endfunction

  function automatic int pending();
    return queue.size();
  endfunction

  initial begin
    event_type = '0;
    spill = spill_num_t'($urandom);
    next_number = event_num_t'($urandom);
    resync_offset = '0;
    bad_ref_ppm = 0;
    malformed_ppm = 0;
    jump_ppm = 0;
    obey_busy = 0;
    hold_until_ready = 0;
    take_after_edges = 0;
    trigger_on = 0;
    trigger_poisson = 0;
    trigger_mean_cycles = 311.04;
    trigger_next = 0.0;
    cycle = 0;
    bos_cycle = 0;
    triggers_taken = 0;
    messages_taken = 0;
    malformed_sent = 0;
    bad_ref_sent = 0;
    jumps_sent = 0;
    bos_sampled = 0;
    kind_driven = '0;
    timing_valid_o = 1'b0;
    timing_msg_o = '0;
  end

  // core domain seen out of reset since its last reset, and edges since its pin rose
  bit     core_up;
  longint released_edges;

  // message on the bus that hold_until_ready keeps for the core
  bit     held;

  // record the message the core samples at this edge, then drive the next one
  always @(posedge clk_core_i) begin
    timing_msg_t message;
    longint      spill_ticks;
    bit          taken;
    cycle++;

    // The core takes messages from the edge after a core reset ends, and busy_o falls one
    // edge later, so the end shows three edges after the pin rose at the earliest. Hold every
    // message from the pin's rise until busy_o shows the end, because the core can take one
    // driven in between at an edge that the testbench cannot tell.
    if (rst_core_ni !== 1'b1) begin
      core_up = 0;
      released_edges = 0;
    end else if (!core_up) begin
      released_edges++;
      core_up = take_after_edges != 0 ? released_edges >= take_after_edges :
          busy_i === 1'b0 && released_edges > 2;
    end
    taken = core_up;
    if (timing_valid_o && hold_until_ready && !taken) begin
      held = 1;
    end else if (timing_valid_o) begin
      held = 0;
      hold_until_ready = 0;
      messages_taken += taken ? 1 : 0;
      if (kind_driven == MSG_BOS) bos_sampled = $realtime;
      if (kind_driven == MSG_BOS || kind_driven == MSG_EOS) begin
        spill_log.push_back('{kind: kind_driven, spill: timing_msg_o[31:16], sampled: $realtime,
                              taken: taken});
      end
      if (kind_driven == MSG_TRIGGER) begin
        sent.push_back('{number: timing_msg_o[55:32], event_type: timing_msg_o[60:56],
                         spill: timing_msg_o[31:16], sampled: $realtime, taken: taken});
        triggers_taken += taken ? 1 : 0;
      end
    end

    // run the background source, held off by busy when asked
    if (trigger_on && real'(cycle) >= trigger_next && !(obey_busy && busy_i)) begin
      trigger();
      trigger_next += trigger_poisson ?
          -trigger_mean_cycles * $ln(1.0 - uniform()) : trigger_mean_cycles;
      if (trigger_next < real'(cycle) + 1.0) trigger_next = real'(cycle) + 1.0;
    end

    // drive; spill time of the sampling edge is two ticks a core cycle
    if (held) begin
      timing_valid_o <= core_up || rst_core_ni !== 1'b1;
    end else if (queue.size() > 0 && (core_up || rst_core_ni !== 1'b1)) begin
      if (queue[0].kind == MSG_BOS) bos_cycle = cycle + 1;
      spill_ticks = 2 * (cycle + 1 - bos_cycle);
      message.kind = queue[0].kind;
      message.event_type = queue[0].event_type;
      message.event_num = queue[0].number;
      message.spill_num = queue[0].spill;
      message.ref_tick = ref_tick_t'(spill_ticks >> REF_TICK_SHIFT) - resync_offset;
      if (queue[0].bad_ref) begin
        message.ref_tick = message.ref_tick + ref_tick_t'($urandom_range(100, 1));
        bad_ref_sent++;
      end
      kind_driven = queue[0].kind;
      void'(queue.pop_front());
      timing_valid_o <= 1'b1;
      timing_msg_o <= message;
    end else begin
      kind_driven = '0;
      timing_valid_o <= 1'b0;
      timing_msg_o <= {$urandom, $urandom};
    end
  end

endmodule
