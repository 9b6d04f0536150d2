// Reference streaming framer

// The model counts in int and longint and narrows to port fields on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
// The package holds the model's classes, which carry their own names
/* verilator lint_off DECLFILENAME */
// Class members are set and read through handles, which lint does not follow
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNDRIVEN */

package rbt_ref_stream_pkg;

  import rbt_pkg::*;
  import rbt_reg_pkg::*;
  import rbt_ref_capture_pkg::*;

  // Request flag bit of a frame that ended early
  localparam int FLAG_SHORT_FRAME = 5;

  // The core learns of a fast reset some cycles after the pin falls, so a frame that ends
  // this close after the pin may still leave whole, and the reset then ends the next one.
  localparam longint FRAME_DOUBT_TICKS = 40;

  // Register words the framer owns, by index
  localparam int WORD_MODE = 0;
  localparam int WORD_LENGTH = 1;
  localparam int WORD_MODE_ACTIVE = 2;
  localparam int WORD_LENGTH_ACTIVE = 3;

  // One frame request as the framer issues it. A begin-of-spill taken while the core may not
  // yet know that a fast reset has ended may leave time invalid, and then no frame of that
  // spill leaves, so such frames are optional as a group.
  typedef struct {
    int unsigned number;
    int unsigned spill;
    longint      start;
    int          length;
    logic [31:0] spill_time;
    bit          spill_time_known;
    bit          short_frame;
    bit          time_invalid;
    bit          time_doubt;
    bit          optional;
    bit          alternative;
    int          pair;
  } frame_request_t;

  class rbt_ref_framer;
    // configuration
    run_mode_e      mode_shadow;
    run_mode_e      mode_active;
    int             length_shadow;
    int             length_active;
    apb_data_t      words_recent [4];
    apb_data_t      words_prior  [4];

    // open frame
    bit             open;
    int unsigned    number;
    int unsigned    spill;
    longint         spill_start;
    longint         start;
    int             length;
    bit             spill_time_known;
    bit             time_doubt;

    // fast reset that the core has not yet seen
    bit             reset_pending;
    longint         reset_fall;
    int             reset_edges;
    bit             reset_doubt;
    bit             reset_reopened;
    int             pairs;

    frame_request_t issued       [$];

    // counters and tallies
    rbt_ref_tally   frames;
    rbt_ref_tally   short_frames;
    rbt_ref_tally   ignored;
    longint         frames_since_reset;
    longint         frames_issued;
    longint         short_issued;
    longint         ignored_total;
    longint         meets;
    longint         doubtful_resets;

    function new();
      frames       = new();
      short_frames = new();
      ignored      = new();
      reset_config();
    endfunction

    // Core reset: configuration to reset values, no frame open
    function void reset_config();
      mode_shadow   = RUN_TRIGGERED;
      mode_active   = RUN_TRIGGERED;
      length_shadow = FRAME_LENGTH_RESET;
      length_active = FRAME_LENGTH_RESET;
      open          = 1'b0;
      reset_pending = 1'b0;
      issued.delete();
      foreach (words_recent[i]) words_recent[i] = word(i);
      words_prior = words_recent;
    endfunction

    function void copy();
      mode_active   = mode_shadow;
      length_active = length_shadow;
    endfunction

    function bit streaming();
      return mode_active == RUN_STREAMING;
    endfunction

    function void clear_counts(longint cycle);
      frames.clear(cycle);
      short_frames.clear(cycle);
      ignored.clear(cycle);
    endfunction

    // ------------------------------------------------------------------
    // Registers

    static function bit owns(apb_addr_t addr);
      return addr == ADDR_MODE || addr == ADDR_FRAME_LENGTH || addr == ADDR_MODE + ACTIVE_OFFSET ||
          addr == ADDR_FRAME_LENGTH + ACTIVE_OFFSET;
    endfunction

    function apb_data_t word(int index);
      case (index)
        WORD_MODE: return apb_data_t'(mode_shadow);
        WORD_LENGTH: return apb_data_t'(length_shadow);
        WORD_MODE_ACTIVE: return apb_data_t'(mode_active);
        default: return apb_data_t'(length_active);
      endcase
    endfunction

    static function int index_of(apb_addr_t addr);
      if (addr == ADDR_MODE) return WORD_MODE;
      if (addr == ADDR_FRAME_LENGTH) return WORD_LENGTH;
      if (addr == ADDR_MODE + ACTIVE_OFFSET) return WORD_MODE_ACTIVE;
      return WORD_LENGTH_ACTIVE;
    endfunction

    // Keep the words of the last two core cycles, since a read shows its setup cycle
    function void core_edge();
      words_prior = words_recent;
      foreach (words_recent[i]) words_recent[i] = word(i);
    endfunction

    // Expected pslverr of a write, and whether reserved bits leave it open; the shadow takes
    // the write only when the design accepted it
    function bit write(apb_addr_t addr, apb_data_t data, logic [3:0] strobe, logic slverr,
                       output bit either, output bit taken);
      apb_data_t merged;
      bit error;
      int index;

      either = 1'b0;
      taken  = 1'b0;
      index  = index_of(addr);
      if (index >= WORD_MODE_ACTIVE) return 1'b1;
      merged = word(index);
      for (int b = 0; b < 4; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
      if (index == WORD_MODE) begin
        either = merged[31:1] != 0;
        error  = 1'b0;
      end else begin
        either = merged[31:WINDOW_W] != 0;
        merged &= apb_data_t'((1 << WINDOW_W) - 1);
        error = merged < FRAME_MIN || merged > FRAME_MAX;
      end
      either = either && !error;
      if (error || slverr) return error;
      if (index == WORD_MODE) mode_shadow = run_mode_e'(merged[0]);
      else length_shadow = int'(merged);
      taken = 1'b1;
      return 1'b0;
    endfunction

    function apb_data_t read_prior(apb_addr_t addr);
      return words_prior[index_of(addr)];
    endfunction

    // ------------------------------------------------------------------
    // Frames

    function void issue(int length, bit short_frame, bit time_invalid, bit optional,
                        int unsigned frame_number, longint cycle, bit alternative = 1'b0,
                        int pair = 0);
      frame_request_t request;
      request.number           = frame_number & 24'hff_ffff;
      request.spill            = spill;
      request.start            = start;
      request.length           = length;
      request.spill_time       = 32'(start - spill_start);
      request.spill_time_known = spill_time_known;
      request.short_frame      = short_frame;
      request.time_invalid     = time_invalid;
      request.time_doubt       = time_doubt;
      request.optional         = optional || time_doubt;
      request.alternative      = alternative;
      request.pair             = pair;
      issued.push_back(request);
      frames_since_reset++;
      if (optional || time_doubt) begin
        frames.add_maybe(cycle);
        if (short_frame) short_frames.add_maybe(cycle);
      end else begin
        frames.add(cycle);
        frames_issued++;
        if (short_frame) begin
          short_frames.add(cycle);
          short_issued++;
        end
      end
    endfunction

    // Issue every frame whose end the coarse count has reached. A frame that ends this close
    // after a fast reset pin fell may leave whole or be ended by the reset.
    function void due(longint now, longint cycle);
      while (open && start + length <= now) begin
        if (reset_pending && start + length - reset_fall <= FRAME_DOUBT_TICKS) begin
          doubtful_resets++;
          reset_doubt = 1'b1;
          issue(length, 1'b0, 1'b0, 1'b1, number, cycle);
          issue(0, 1'b1, 1'b1, 1'b1, number, cycle);
        end else issue(length, 1'b0, 1'b0, 1'b0, number, cycle);
        number++;
        start += length;
      end
    endfunction

    // End the open frame at 'now'; a frame of length 0 is not sent
    function void cut(longint now, longint cycle);
      if (!open) return;

      // at the second core edge after the pin fell the message and the reset meet in either
      // order, so the frame leaves cut by the message or empty, ended by the reset
      if (reset_pending && reset_edges == 2) begin
        open = 1'b0;
        if (now == start) begin
          meets++;
          issue(0, 1'b1, 1'b1, 1'b1, number, cycle, 1'b1);
          return;
        end

        // exactly one of the two leaves
        pairs++;
        issue(int'(now - start), 1'b1, 1'b0, 1'b1, number, cycle, 1'b1, pairs);
        issue(0, 1'b1, 1'b1, 1'b1, number, cycle, 1'b1, pairs);
        return;
      end
      open = 1'b0;
      if (now == start) meets++;
      else issue(int'(now - start), 1'b1, 1'b0, 1'b0, number, cycle);
    endfunction

    // Begin-of-spill at trigger time 'now': cut, copy, and open frame 0 when streaming
    function void begin_spill(longint now, int unsigned spill_number, bit time_ok, longint cycle);
      cut(now, cycle);
      copy();
      if (!streaming()) return;
      open             = 1'b1;
      number           = 0;
      spill            = spill_number;
      spill_start      = now;
      start            = now;
      length           = length_active;
      spill_time_known = time_ok;
      time_doubt       = !time_ok;
      if (reset_pending && reset_edges == 2) reset_reopened = 1'b1;
    endfunction

    function void end_spill(longint now, longint cycle);
      cut(now, cycle);
    endfunction

    // Fast reset pin seen low at tick 'now'. The core sees the reset at the second or third
    // core edge after the fall, and a message taken at the first edge still counts for the
    // open frame, so the frame is ended at the third edge.
    function void fast_reset_fall(longint now);
      reset_pending = 1'b1;
      reset_fall    = now;
      reset_edges   = 0;
      reset_doubt   = 1'b0;
      reset_reopened = 1'b0;
    endfunction

    // Count core edges after the fall; returns 1 at the edge where the reset ends the frame
    function bit reset_edge();
      if (!reset_pending) return 1'b0;
      reset_edges++;
      return reset_edges >= 3;
    endfunction

    // Fast reset seen by the core: the open frame leaves at once, empty and flagged, and none
    // opens until the next begin-of-spill
    function void fast_reset(longint cycle);
      bit doubt;
      doubt = reset_doubt;
      reset_pending = 1'b0;
      if (!open) return;

      // A begin-of-spill at the second edge may come after the reset, and then its frames
      // run on flagged. Its frame 0 may leave empty instead, ended by the reset.
      if (reset_reopened) begin
        issue(0, 1'b1, 1'b1, 1'b1, number, cycle, 1'b1);
        return;
      end
      open = 1'b0;
      if (doubt) begin
        issue(0, 1'b1, 1'b1, 1'b1, number, cycle);
        return;
      end
      if (start + length - reset_fall > FRAME_DOUBT_TICKS) begin
        issue(0, 1'b1, 1'b1, 1'b0, number, cycle);
        return;
      end
      doubtful_resets++;
      issue(length, 1'b0, 1'b0, 1'b1, number, cycle);
      issue(0, 1'b1, 1'b1, 1'b1, number, cycle);
      start += length;
      issue(0, 1'b1, 1'b1, 1'b1, number + 1, cycle);
    endfunction

    // A trigger taken in streaming mode
    function void ignore(longint cycle);
      ignored.add(cycle);
      ignored_total++;
    endfunction

    function void report();
      $display(
          "checker: frames %0d (%0d short), triggers ignored %0d, begin-of-spill at a frame end %0d, doubtful fast resets %0d",
          frames_issued, short_issued, ignored_total, meets, doubtful_resets);
    endfunction
  endclass

endpackage

/* verilator lint_on WIDTHTRUNC */
/* verilator lint_on WIDTHEXPAND */
