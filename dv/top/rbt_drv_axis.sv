// Serializer model: AXI4-Stream sink and event tally

`timescale 1ps / 1fs

// Models keep their state in blocking assignments inside clocked processes, and tally only
// some fields of the words they see.
// verilator lint_off BLKSEQ
// verilator lint_off UNUSEDSIGNAL

module rbt_drv_axis
  import rbt_pkg::*;
(
    input  logic              clk_core_i,
    input  logic              rst_core_ni,
    input  logic [DATA_W-1:0] m_axis_tdata_i,
    input  logic              m_axis_tvalid_i,
    input  logic              m_axis_tlast_i,
    output logic              m_axis_tready_o
);

  // hit as the harness compares it
  typedef struct {
    channel_t  channel;
    hit_kind_e kind;
    window_t   rel_coarse;
  } hit_entry_t;

  // one event as received
  typedef struct {
    bit                    frame;
    event_type_t           event_type;
    spill_num_t            spill;
    spill_time_t           spill_time;
    event_num_t            number;
    window_t               window_len;
    request_flags_t        request_flags;
    data_flags_t           data_flags;
    logic [NUM_GROUPS-1:0] loss_mask;
    int unsigned           hit_count;
    realtime               first_word;
    int unsigned           first_hit;
  } event_entry_t;

  // settings
  int unsigned     ready_percent;
  int unsigned     stall_ppm;
  int unsigned     stall_max_cycles;
  bit              hold_low;
  bit              keep_hits;

  // received data
  event_entry_t    events     [$];
  hit_entry_t      hits       [$];
  event_entry_t    current;
  bit              in_event;
  int unsigned     stall_left;
  realtime         shown_at;
  bit              new_word;

  // tallies
  longint unsigned words;
  longint unsigned partial_events;
  longint unsigned lost_events;
  longint unsigned expired_events;
  longint unsigned truncated_events;
  longint unsigned jump_events;
  longint unsigned time_invalid_events;
  longint unsigned loss_mask_events;
  longint unsigned frame_events;
  longint unsigned short_events;
  longint unsigned kind_count [4];

  // hold ready low for a number of cycles
  task automatic stall(int unsigned cycles);
    stall_left = cycles;
  endtask

  initial begin
    ready_percent = 100;
    stall_ppm = 0;
    stall_max_cycles = 0;
    hold_low = 0;
    keep_hits = 0;
    in_event = 0;
    stall_left = 0;
    shown_at = 0;
    new_word = 1;
    words = 0;
    partial_events = 0;
    lost_events = 0;
    expired_events = 0;
    truncated_events = 0;
    jump_events = 0;
    time_invalid_events = 0;
    loss_mask_events = 0;
    frame_events = 0;
    short_events = 0;
    kind_count = '{default: 0};
    m_axis_tready_o = 1'b0;
  end

  // take one word at every handshake
  always @(posedge clk_core_i) begin
    hit_word_t     hit;
    trailer_word_t trailer;

    // time each word from the first edge that samples it
    if (new_word && m_axis_tvalid_i) shown_at = $realtime;
    new_word = !m_axis_tvalid_i || m_axis_tready_o || !rst_core_ni;

    if (rst_core_ni && m_axis_tvalid_i && m_axis_tready_o) begin
      words++;
      case (word_tag_e'(m_axis_tdata_i[63:60]))
        TAG_HEADER0: begin
          if (in_event) partial_events++;
          in_event = 1;
          current = '{default: 0};
          current.frame = m_axis_tdata_i[59];
          current.event_type = m_axis_tdata_i[58:54];
          current.number = m_axis_tdata_i[53:30];
          current.spill = m_axis_tdata_i[29:14];
          current.window_len = m_axis_tdata_i[10:0];
          current.first_word = shown_at;
          current.first_hit = hits.size();
        end
        TAG_HEADER1: begin
          current.request_flags = m_axis_tdata_i[59:52];
          current.spill_time = m_axis_tdata_i[31:0];
        end
        TAG_HIT: begin
          hit = m_axis_tdata_i;
          current.hit_count++;
          kind_count[hit.kind]++;
          if (keep_hits) hits.push_back('{hit.channel, hit.kind, hit.rel_coarse});
        end
        TAG_TRAILER: begin
          trailer = m_axis_tdata_i;
          current.data_flags = trailer.flags;
          current.loss_mask = trailer.loss_mask;
          if (in_event) begin
            events.push_back(current);
            lost_events += current.request_flags.lost;
            jump_events += current.request_flags.number_jump;
            time_invalid_events += current.request_flags.time_invalid;
            expired_events += current.data_flags.expired;
            truncated_events += current.data_flags.truncated;
            loss_mask_events += (current.loss_mask != '0);
            frame_events += current.frame;
            short_events += current.request_flags.short_frame;
          end
          in_event = 0;
        end
        default: ;
      endcase
    end

    // draw ready for the next cycle
    if (stall_left == 0 && stall_ppm != 0 && $urandom_range(999_999) < stall_ppm) begin
      stall_left = $urandom_range(stall_max_cycles, 1);
    end
    if (stall_left != 0) begin
      stall_left--;
      m_axis_tready_o <= 1'b0;
    end else begin
      m_axis_tready_o <= !hold_low && ($urandom_range(99) < ready_percent);
    end
  end

  // drop a partial event cut off by a core reset
  always @(negedge rst_core_ni) begin
    if (in_event) partial_events++;
    in_event = 0;
  end

endmodule
