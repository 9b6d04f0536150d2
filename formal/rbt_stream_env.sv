// Group stream assumptions for the proofs

module rbt_stream_env
  import rbt_pkg::*;
#(
    // oldest watermark behind now, in ticks
    parameter int unsigned WM_LAG_MAX = 256,
    // walk corrections stay below this many ticks
    parameter int unsigned REACH = WALK_REACH
) (
    input logic         clk_i,
    input logic         flush_i,
    input coarse_t      now_i,
    input walk_stream_t stream_i
);

  logic    prior_q = 1'b0;
  coarse_t wm_q;
  key_t    key_q;
  logic    key_valid_q = 1'b0;
  coarse_t now_q;
  logic    chained;

  // Remember the previous beat
  always_ff @(posedge clk_i) begin
    prior_q <= 1'b1;
    wm_q    <= stream_i.watermark;
    now_q   <= now_i;
    if (flush_i) begin
      key_valid_q <= 1'b0;
    end else if (stream_i.hit_valid) begin
      key_valid_q <= 1'b1;
      key_q       <= stream_i.hit.hit.key;
    end
  end

  // A flush restarts time and the stream, so a beat during a flush starts them afresh
  assign chained = prior_q && !flush_i;

  always_comb begin
    // Core time advances two ticks per core cycle
    if (chained) assume (now_i == now_q + coarse_t'(2));

    // A beat carries a hit, a loss mark or neither
    assume (!(stream_i.hit_valid && stream_i.loss_valid));

    // Only a marked hit carries a correction, and it stays below the reach
    assume (stream_i.hit.walk || stream_i.hit.correction == '0);
    assume (32'(stream_i.hit.correction) < REACH << FINE_W);

    // Watermark and keys lie behind now, within the stream's reach
    assume (!time_before(now_i, stream_i.watermark));
    assume (coarse_t'(now_i - stream_i.watermark) <= coarse_t'(WM_LAG_MAX));
    if (stream_i.hit_valid || stream_i.loss_valid) begin
      assume (!time_before(now_i, stream_i.hit.hit.key.coarse));
      assume (coarse_t'(now_i - stream_i.hit.hit.key.coarse) <= coarse_t'(WM_LAG_MAX));
    end

    // The watermark never moves back and no later mark falls behind it
    if (chained) begin
      assume (!time_before(stream_i.watermark, wm_q));
      if (stream_i.hit_valid || stream_i.loss_valid) begin
        assume (!time_before(stream_i.hit.hit.key.coarse, wm_q));
      end
    end

    // Hits in nondecreasing key order
    if (chained && key_valid_q && stream_i.hit_valid) begin
      assume (!time_before(stream_i.hit.hit.key.coarse, key_q.coarse));
      if (stream_i.hit.hit.key.coarse == key_q.coarse) begin
        assume (stream_i.hit.hit.key.pos >= key_q.pos);
      end
    end
  end

endmodule
