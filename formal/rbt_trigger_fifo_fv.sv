// Trigger FIFO proof harness

module rbt_trigger_fifo_fv
  import rbt_pkg::*;
#(
    parameter int unsigned DEPTH = TRIG_FIFO_DEPTH,
    parameter int unsigned CONSUMERS = NUM_GROUPS + 1,
    // oldest window start behind now at the push, in ticks
    parameter int unsigned START_LAG_MAX = 240,
    // event number bits that tell entries apart
    parameter int unsigned TAG_W = 4
) (
    input logic                    clk_i,
    input coarse_t                 now_i,
    input logic                    push_i,
    input logic                    push_is_run_i,
    input logic                    push_time_invalid_i,
    input coarse_t                 push_start_i,
    input logic    [    TAG_W-1:0] push_tag_i,
    input logic    [CONSUMERS-1:0] req_pop_i
);

  request_t                 push_entry;

  logic                     rst_ni;
  logic                     boot_q = 1'b0;
  logic                     prior_q = 1'b0;
  coarse_t                  now_q;
  logic                     full;
  fill_t                    fill;
  logic     [CONSUMERS-1:0] req_valid;
  request_t                 req                     [  CONSUMERS];
  logic     [CONSUMERS-2:0] oldest_valid;
  coarse_t                  oldest_start            [CONSUMERS-1];
  logic                     count_expired;
  logic                     count_ecc_corrected;
  logic                     count_ecc_uncorrectable;
  logic                     tmr_error;

  // Only the fields that steer the FIFO vary, and a tag in the event number tells entries
  // apart; the other fields pass the same data path.
  always_comb begin
    push_entry                    = '0;
    push_entry.is_run             = push_is_run_i;
    push_entry.flags.time_invalid = push_time_invalid_i;
    push_entry.window_start       = push_start_i;
    push_entry.event_num          = event_num_t'(push_tag_i);
  end

  // Reset in the first cycle
  always_ff @(posedge clk_i) boot_q <= 1'b1;
  assign rst_ni = boot_q;

  always_ff @(posedge clk_i) begin
    prior_q <= 1'b1;
    now_q   <= now_i;
  end

  // Trigger unit and consumers keep the handshake; a window starts behind its trigger
  always_comb begin
    if (prior_q) assume (now_i == now_q + coarse_t'(2));
    if (!rst_ni) assume (!push_i && req_pop_i == '0);
    if (full) assume (!push_i);
    assume ((req_pop_i & ~req_valid) == '0);
    if (push_i && !push_entry.is_run) begin
      assume (!time_before(now_i, push_entry.window_start));
      assume (coarse_t'(now_i - push_entry.window_start) <= coarse_t'(START_LAG_MAX));
    end
  end

  rbt_trigger_fifo #(
      .DEPTH    (DEPTH),
      .CONSUMERS(CONSUMERS)
  ) u_dut (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .now_i                    (now_i),
      .restart_i                (1'b0),
      .push_i                   (push_i),
      .push_entry_i             (push_entry),
      .full_o                   (full),
      .fill_o                   (fill),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop_i),
      .req_stale_o              (),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .count_expired_o          (count_expired),
      .count_ecc_corrected_o    (count_ecc_corrected),
      .count_ecc_uncorrectable_o(count_ecc_uncorrectable),
      .tmr_error_o              (tmr_error)
  );

  rbt_trigger_fifo_props #(
      .DEPTH    (DEPTH),
      .CONSUMERS(CONSUMERS)
  ) u_props (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .now_i                    (now_i),
      .push_i                   (push_i),
      .push_entry_i             (push_entry),
      .full_o                   (full),
      .fill_o                   (fill),
      .req_valid_o              (req_valid),
      .req_o                    (req),
      .req_pop_i                (req_pop_i),
      .oldest_valid_o           (oldest_valid),
      .oldest_start_o           (oldest_start),
      .count_ecc_uncorrectable_o(count_ecc_uncorrectable)
  );

  // Cycles from the push of the watched entry to its first presentation at the last engine
  localparam int unsigned WAIT_W = 5;
  localparam int unsigned LAST_ENGINE = NUM_GROUPS - 1;

  logic [WAIT_W-1:0] wait_q;
  logic              seen_q;
  logic              empty_q;

  always_ff @(posedge clk_i) begin
    if (u_props.watch_start) begin
      wait_q  <= '0;
      seen_q  <= 1'b0;
      empty_q <= fill == '0;
    end else begin
      if (wait_q != '1) wait_q <= wait_q + 1'b1;
      if (u_props.at_head[LAST_ENGINE]) seen_q <= 1'b1;
    end
  end

  // Reach an entry pushed into an empty FIFO that the last engine sees 13 cycles later
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      SlowHead :
      cover (u_props.watch_q && empty_q && !seen_q && u_props.at_head[LAST_ENGINE] &&
                       u_props.ahead_q[LAST_ENGINE] == '0 && wait_q >= WAIT_W'(12));
    end
  end

  // No error is reported without an upset
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      NoFalseError : assert (!count_ecc_corrected && !count_ecc_uncorrectable && !tmr_error);
    end
  end

endmodule
