// Fine-time stage testbench

`timescale 1ps / 1ps

module tb_rbt_fine_time;
  import rbt_pkg::*;

  localparam int CHANNELS = GROUP_CHANNELS;
  localparam int CODES = 1 << POS_W;
  localparam int FINE_MAX = (1 << FINE_W) - 1;
  // delay of the constant-table build, above 1 so that its fine-value pipeline has stages
  localparam int CONSTANT_LATENCY = 2;
  localparam int LOOKUP_LATENCY = CALIB_LOOKUP_LATENCY;
  localparam int MAX_CYCLES = 400000;

  typedef enum int {
    TABLE_INCREASING,
    TABLE_DECREASING,
    TABLE_RANDOM
  } table_shape_e;

  // one input beat as the stage samples it
  typedef struct {
    bit       hit_valid;
    bit       loss_valid;
    raw_hit_t hit;
    coarse_t  watermark;
    bit       flush;
  } beat_t;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   flush;
  logic                                   hit_valid;
  logic                                   loss_valid;
  raw_hit_t                               hit;
  coarse_t                                watermark;

  logic                                   constant_lookup_valid;
  slice_t                                 constant_lookup_slice;
  pos_t                                   constant_lookup_lead;
  pos_t                                   constant_lookup_trail;
  group_stream_t                          constant_stream;

  logic                                   lookup_valid;
  slice_t                                 lookup_slice;
  pos_t                                   lookup_lead;
  pos_t                                   lookup_trail;
  fine_t                                  lookup_lead_fine;
  fine_t                                  lookup_trail_fine;
  group_stream_t                          lookup_stream;

  // lookup requests in flight, and the table the testbench answers from
  slice_t                                 request_slice  [LOOKUP_LATENCY];
  pos_t                                   request_lead   [LOOKUP_LATENCY];
  pos_t                                   request_trail  [LOOKUP_LATENCY];
  int                                     fine_table     [CHANNELS][CODES];
  table_shape_e                           shape          [CHANNELS];

  beat_t                                  history        [$];
  int                                     cycle;
  int                                     first_checked;
  int                                     errors;
  int                                     hits_checked;
  int                                     marks_checked;
  int                                     flushed;
  int                                     clamped;
  int                                     cycles;
  int                                     hit_percent;
  int                                     flush_per_mille;

  rbt_fine_time #(
      .LOOKUP_LATENCY(CONSTANT_LATENCY),
      .CONSTANT_TABLE(1'b1)
  ) u_constant (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .hit_valid_i        (hit_valid),
      .loss_valid_i       (loss_valid),
      .hit_i              (hit),
      .watermark_i        (watermark),
      .lookup_valid_o     (constant_lookup_valid),
      .lookup_slice_o     (constant_lookup_slice),
      .lookup_lead_pos_o  (constant_lookup_lead),
      .lookup_trail_pos_o (constant_lookup_trail),
      .lookup_lead_fine_i ('0),
      .lookup_trail_fine_i('0),
      .stream_o           (constant_stream)
  );

  rbt_fine_time #(
      .LOOKUP_LATENCY(LOOKUP_LATENCY),
      .CONSTANT_TABLE(1'b0)
  ) u_lookup (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .flush_i            (flush),
      .hit_valid_i        (hit_valid),
      .loss_valid_i       (loss_valid),
      .hit_i              (hit),
      .watermark_i        (watermark),
      .lookup_valid_o     (lookup_valid),
      .lookup_slice_o     (lookup_slice),
      .lookup_lead_pos_o  (lookup_lead),
      .lookup_trail_pos_o (lookup_trail),
      .lookup_lead_fine_i (lookup_lead_fine),
      .lookup_trail_fine_i(lookup_trail_fine),
      .walk_i             ('0),
      .walk_settled_i     (1'b0),
      .stream_o           (lookup_stream)
  );

  initial clk = 1'b0;
  always #1607.5 clk = ~clk;

  // Answer each lookup LOOKUP_LATENCY cycles after its request
  always @(posedge clk) begin
    for (int s = LOOKUP_LATENCY - 1; s > 0; s--) begin
      request_slice[s] <= request_slice[s-1];
      request_lead[s]  <= request_lead[s-1];
      request_trail[s] <= request_trail[s-1];
    end
    request_slice[0] <= lookup_slice;
    request_lead[0]  <= lookup_lead;
    request_trail[0] <= lookup_trail;
  end

  assign lookup_lead_fine = fine_t'(fine_table[request_slice[LOOKUP_LATENCY-1]][request_lead[LOOKUP_LATENCY-1]]);
  assign lookup_trail_fine = fine_t'(fine_table[request_slice[LOOKUP_LATENCY-1]][request_trail[LOOKUP_LATENCY-1]]);

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("[cycle %0d] %s", cycle, text);
  endfunction

  // Draw one table per slice: increasing like a calibration, decreasing, or arbitrary
  function automatic void draw_tables();
    int value;
    for (int s = 0; s < CHANNELS; s++) begin
      shape[s] = table_shape_e'(s % 3);
      value = $urandom_range(40);
      for (int i = 0; i < CODES; i++) begin
        case (shape[s])
          TABLE_INCREASING: begin
            value += $urandom_range(1, 30);
            fine_table[s][i] = value > FINE_MAX ? FINE_MAX : value;
          end
          TABLE_DECREASING: fine_table[s][i] = FINE_MAX - 16 * i - $urandom_range(10);
          default: fine_table[s][i] = $urandom_range(FINE_MAX);
        endcase
      end
    end
  endfunction

  // Expected output of one build for a beat that left the pipeline unflushed
  function automatic void check_one(string name, group_stream_t seen, beat_t beat, bit constant);
    int lead_fine;
    int trail_fine;
    longint tot;
    int span;
    if (seen.hit_valid !== beat.hit_valid || seen.loss_valid !== beat.loss_valid) begin
      fail($sformatf("%s: valid hit %b mark %b, expected %b %b", name, seen.hit_valid,
                     seen.loss_valid, beat.hit_valid, beat.loss_valid));
      return;
    end
    if (!beat.hit_valid && !beat.loss_valid) return;
    if (constant) begin
      lead_fine = int'(beat.hit.key.pos) * 16 + 8;
      trail_fine = int'(beat.hit.tot_pos) * 16 + 8;
    end else begin
      lead_fine = fine_table[beat.hit.slice][beat.hit.key.pos];
      trail_fine = fine_table[beat.hit.slice][beat.hit.tot_pos];
    end
    if (seen.hit.key !== beat.hit.key || seen.hit.slice !== beat.hit.slice ||
        seen.hit.kind !== beat.hit.kind || seen.hit.fine !== fine_t'(lead_fine))
      fail($sformatf("%s: slice %0d key %0d.%0d kind %0d fine %0d, expected slice %0d key %0d.%0d kind %0d fine %0d",
                     name, seen.hit.slice, seen.hit.key.coarse, seen.hit.key.pos, seen.hit.kind,
                     seen.hit.fine, beat.hit.slice, beat.hit.key.coarse, beat.hit.key.pos,
                     beat.hit.kind, lead_fine));
    if (beat.hit_valid) begin
      tot = 0;
      if (beat.hit.kind == KIND_PAIRED) begin
        tot = longint'(beat.hit.tot_coarse) * 512 + trail_fine - lead_fine;
        if (tot < 0) begin
          tot = 0;
          if (!constant) clamped++;
        end
      end
      if (seen.hit.tot !== tot_t'(tot) || seen.loss_span !== '0)
        fail($sformatf("%s: slice %0d key %0d.%0d ToT %0d span %0d, expected ToT %0d span 0",
                       name, beat.hit.slice, beat.hit.key.coarse, beat.hit.key.pos, seen.hit.tot,
                       seen.loss_span, tot));
      if (constant) hits_checked++;
    end else begin
      span = (int'({beat.hit.tot_coarse, beat.hit.tot_pos}) - int'(beat.hit.key.coarse)) &
          ((1 << (ORPHAN_W + POS_W)) - 1);
      if (seen.loss_span !== coarse_t'(span) || seen.hit.tot !== '0)
        fail($sformatf("%s: loss mark slice %0d key %0d span %0d ToT %0d, expected span %0d ToT 0",
                       name, beat.hit.slice, beat.hit.key.coarse, seen.loss_span, seen.hit.tot,
                       span));
      if (constant) marks_checked++;
    end
  endfunction

  // Compare both builds with the beat their latency brings out now
  function automatic void check_outputs();
    int index;
    int latency;
    bit lost;
    beat_t beat;
    for (int build = 0; build < 2; build++) begin
      latency = build == 0 ? CONSTANT_LATENCY : LOOKUP_LATENCY;
      index = history.size() - 1 - latency;
      if (index < first_checked) continue;
      beat = history[index];

      // a flush at any edge from the beat's own to its output edge drops it
      lost = 1'b0;
      for (int k = index; k <= index + latency; k++) lost |= history[k].flush;
      if (build == 0) begin
        if (constant_stream.watermark !== beat.watermark)
          fail($sformatf("constant: watermark %0d, expected %0d", constant_stream.watermark,
                         beat.watermark));
        if (lost) begin
          if (constant_stream.hit_valid !== 1'b0 || constant_stream.loss_valid !== 1'b0)
            fail("constant: beat out after a flush");
          if (beat.hit_valid || beat.loss_valid) flushed++;
        end else begin
          check_one("constant", constant_stream, beat, 1'b1);
        end
      end else begin
        if (lookup_stream.watermark !== beat.watermark)
          fail($sformatf("lookup: watermark %0d, expected %0d", lookup_stream.watermark,
                         beat.watermark));
        if (lost) begin
          if (lookup_stream.hit_valid !== 1'b0 || lookup_stream.loss_valid !== 1'b0)
            fail("lookup: beat out after a flush");
        end else begin
          check_one("lookup", lookup_stream, beat, 1'b0);
        end
      end
    end
  endfunction

  // Draw the next input beat. A paired hit within one tick never ends before it starts,
  // as the derandomizer guarantees.
  function automatic beat_t draw_beat(coarse_t wm);
    beat_t beat;
    int roll;
    beat.hit_valid = 1'b0;
    beat.loss_valid = 1'b0;
    beat.hit = '0;
    beat.watermark = wm;
    beat.flush = $urandom_range(999) < flush_per_mille;
    roll = $urandom_range(99);
    if (roll >= hit_percent) return beat;
    beat.hit.key.coarse = coarse_t'(int'(wm) + $urandom_range(4));
    beat.hit.key.pos = pos_t'($urandom_range(CODES - 1));
    beat.hit.slice = slice_t'($urandom_range(CHANNELS - 1));
    if (roll < 5) begin
      beat.loss_valid = 1'b1;
      beat.hit.kind = hit_kind_e'($urandom_range(3));
      {beat.hit.tot_coarse, beat.hit.tot_pos} =
          (ORPHAN_W + POS_W)'(int'(beat.hit.key.coarse) + $urandom_range(20000));
      return beat;
    end
    beat.hit_valid = 1'b1;
    beat.hit.kind = hit_kind_e'($urandom_range(3));
    case ($urandom_range(3))
      0: beat.hit.tot_coarse = '0;
      1: beat.hit.tot_coarse = 1;
      2: beat.hit.tot_coarse = $urandom_range(40);
      default: beat.hit.tot_coarse = $urandom_range((1 << ORPHAN_W) - 1);
    endcase
    beat.hit.tot_pos = pos_t'($urandom_range(CODES - 1));
    if (beat.hit.kind == KIND_PAIRED && beat.hit.tot_coarse == '0 &&
        beat.hit.tot_pos < beat.hit.key.pos)
      beat.hit.tot_pos = beat.hit.key.pos;
    return beat;
  endfunction

  initial begin
    beat_t  beat;
    longint wm_abs;
    int     reset_cycles;

    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 40000;
    if (!$value$plusargs("HIT_PERCENT=%d", hit_percent)) hit_percent = 70;
    if (!$value$plusargs("FLUSH_PER_MILLE=%d", flush_per_mille)) flush_per_mille = 4;
    $display("fine-time stage: %0d cycles, %0d%% beats, flush %0d per mille, latencies %0d and %0d",
             cycles, hit_percent, flush_per_mille, CONSTANT_LATENCY, LOOKUP_LATENCY);
    errors = 0;
    hits_checked = 0;
    marks_checked = 0;
    flushed = 0;
    clamped = 0;
    cycle = 0;
    draw_tables();
    for (int s = 0; s < LOOKUP_LATENCY; s++) begin
      request_slice[s] = '0;
      request_lead[s] = '0;
      request_trail[s] = '0;
    end

    // Reset with the inputs idle
    rst_n = 1'b0;
    flush = 1'b0;
    hit_valid = 1'b0;
    loss_valid = 1'b0;
    hit = '0;
    wm_abs = 3 * (longint'(1) << COARSE_W) - 5000;
    watermark = coarse_t'(wm_abs);
    reset_cycles = 4;
    repeat (reset_cycles) @(negedge clk);
    rst_n = 1'b1;

    // Drive at the falling edge, record what the rising edge samples, and check after it.
    // The first beats out still hold the reset value of the pipeline.
    first_checked = LOOKUP_LATENCY + 2;
    while (cycle < cycles) begin
      if ($urandom_range(3) == 0) wm_abs += 2;
      beat = draw_beat(coarse_t'(wm_abs));
      flush = beat.flush;
      hit_valid = beat.hit_valid;
      loss_valid = beat.loss_valid;
      hit = beat.hit;
      watermark = beat.watermark;
      @(posedge clk);
      history.push_back(beat);
      cycle++;
      if (cycle > MAX_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
      @(negedge clk);
      check_outputs();
      if (cycle % 10000 == 0)
        $display("cycle %0d: %0d hits and %0d marks checked, %0d ToTs clamped, %0d beats flushed",
                 cycle, hits_checked, marks_checked, clamped, flushed);
    end

    $display("%0d hits and %0d loss marks checked in each build, %0d negative ToTs sent as 0, %0d beats flushed",
             hits_checked, marks_checked, clamped, flushed);
    if (clamped == 0) fail("no ToT went negative");
    if (flushed == 0) fail("no flush met a beat");
    if (hits_checked < cycles / 4) fail($sformatf("only %0d hits checked", hits_checked));
    if (errors != 0) $fatal(1, "FAIL: %0d errors", errors);
    $display("PASS tb_rbt_fine_time");
    $finish;
  end

endmodule
