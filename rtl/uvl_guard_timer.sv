// One watchdog counter
//
// The counter runs while its wait is in force and returns to zero when the
// wait ends or restarts. A hold stops the counter without clearing it, which
// the progress timer uses for the waits that have their own watchdog. A wait
// that is still in force and not held after LIMIT counted cycles fires one
// expiry strobe, and the counter then holds until the wait ends, so one wait
// never reports twice. The expiry is also kept in a complemented flop of its
// own for the second error rail.
module uvl_guard_timer
  import uvl_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              timer_wait,
    input  logic              timer_hold,
    input  logic              timer_restart,
    input  logic [WDOG_W-1:0] timer_limit,
    output logic              timer_expired_q,
    output logic              timer_expired_inv_q
);

  logic [WDOG_W-1:0] timer_count_q;
  logic              timer_fired_q;
  logic              timer_at_limit;
  logic              timer_counting;
  logic              timer_expiry;

  assign timer_at_limit = timer_count_q == timer_limit;
  assign timer_counting = timer_wait && !timer_restart && !timer_hold;
  assign timer_expiry   = timer_counting && !timer_fired_q && timer_at_limit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_count_q <= '0;
    end else if (!timer_wait || timer_restart) begin
      timer_count_q <= '0;
    end else if (!timer_hold && !timer_at_limit) begin
      timer_count_q <= timer_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_fired_q       <= 1'b0;
      timer_expired_q     <= 1'b0;
      timer_expired_inv_q <= 1'b1;
    end else begin
      timer_fired_q       <= timer_wait && !timer_restart
                           && (timer_fired_q || (timer_counting && timer_at_limit));
      timer_expired_q <= timer_expiry;
      timer_expired_inv_q <= !timer_expiry;
    end
  end

endmodule
