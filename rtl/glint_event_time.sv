// glint_event_time: tick prescaler and TIME counter of glint_event_recorder.
// TIME steps once every TICK_CYCLES cycles and wraps at 2^TIME_BITS; the wrap
// strobe marks the first cycle of TIME 0 after a wrap.
`include "glint_assert.svh"

module glint_event_time
  import glint_event_pkg::*;
#(
    parameter  int unsigned TICK_CYCLES = 50,
    parameter  int unsigned TIME_BITS   = 32,
    // Derived; not to be overridden.
    localparam int unsigned PRESCALE_W  = event_count_width(TICK_CYCLES - 1)
) (
    input  logic   clk_i,
    input  logic   rst_ni,
    output stamp_t time_o,
    output logic   wrap_o
);

  `GLINT_STATIC_RANGE(g_tick_cycles_range, TICK_CYCLES, TICK_CYCLES_MIN, TICK_CYCLES_MAX)
  `GLINT_STATIC_RANGE(g_time_bits_range, TIME_BITS, TIME_BITS_MIN, TIME_BITS_MAX)

  typedef logic [PRESCALE_W-1:0] prescale_t;
  typedef logic [TIME_BITS-1:0] time_t;

  localparam prescale_t PRESCALE_LAST = prescale_t'(TICK_CYCLES - 1);
  localparam prescale_t PRESCALE_ZERO = '0;
  localparam time_t TIME_ZERO = '0;
  localparam time_t TIME_LAST = '1;

  prescale_t prescale_d;
  prescale_t prescale_q;
  time_t     time_d;
  time_t     time_q;
  logic      tick;
  logic      wrap_d;
  logic      wrap_q;

  assign tick = (prescale_q == PRESCALE_LAST);
  assign prescale_d = tick ? PRESCALE_ZERO : prescale_q + prescale_t'(1);
  assign time_d = tick ? time_q + time_t'(1) : time_q;
  // High in the cycle after the step from the last value to 0.
  assign wrap_d = tick && (time_q == TIME_LAST);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= PRESCALE_ZERO;
      time_q     <= TIME_ZERO;
      wrap_q     <= 1'b0;
    end else begin
      prescale_q <= prescale_d;
      time_q     <= time_d;
      wrap_q     <= wrap_d;
    end
  end

  assign time_o = stamp_t'(time_q);
  assign wrap_o = wrap_q;

  `GLINT_ASSERT(a_prescale_in_range, int'(prescale_q) < TICK_CYCLES)
  `GLINT_ASSERT(a_time_steps_on_tick, !tick |=> time_q == $past(time_q))
  `GLINT_ASSERT(a_time_steps_by_one, tick |=> time_q == $past(time_q) + time_t'(1))
  `GLINT_ASSERT(a_wrap_at_zero, wrap_q |-> time_q == TIME_ZERO)
  `GLINT_ASSERT_RESET(a_reset_values, prescale_q == PRESCALE_ZERO && time_q == TIME_ZERO && !wrap_q)

endmodule
