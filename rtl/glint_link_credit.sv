// glint_link_credit: credit model of glint_link_monitor. The credits the
// sender holds, the queue of outstanding flits' send stamps with its expiry
// pointer, and the no-credit, credit-overflow and credit-timeout checks.
`include "glint_assert.svh"

module glint_link_credit
  import glint_link_pkg::*;
#(
    parameter  int unsigned CREDITS               = 4,
    parameter  int unsigned CREDIT_TIMEOUT_CYCLES = 4096,
    // Derived; not to be overridden.
    localparam int unsigned CREDIT_W              = link_count_width(CREDITS)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  ch_valid_i,
    input  logic                  ch_credit_i,
    input  cycle_t                cycle_i,
    output logic   [CREDIT_W-1:0] credits_o,
    output logic   [CREDIT_W-1:0] outstanding_o,
    output logic                  holds_credit_o,
    output logic                  no_credit_o,
    output logic                  overflow_o,
    output logic                  credit_timeout_o
);

  `GLINT_STATIC_RANGE(g_credits_range, CREDITS, CREDITS_MIN, CREDITS_MAX)
  `GLINT_STATIC_RANGE(g_credit_timeout_cycles_range, CREDIT_TIMEOUT_CYCLES, TIMEOUT_CYCLES_MIN,
                      TIMEOUT_CYCLES_MAX)

  // A stamp wide enough that the age of a flit up to its deadline is exact
  // modulo 2^STAMP_W; the low bits of the cycle counter are the stamp clock.
  localparam int unsigned STAMP_W = link_count_width(CREDIT_TIMEOUT_CYCLES);
  localparam int unsigned INDEX_W = link_index_width(CREDITS);

  typedef logic [CREDIT_W-1:0] credit_count_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [INDEX_W-1:0] queue_index_t;

  localparam credit_count_t CREDITS_NONE = '0;
  localparam credit_count_t CREDIT_ONE = credit_count_t'(1);
  localparam credit_count_t CREDITS_FULL = credit_count_t'(CREDITS);
  localparam queue_index_t INDEX_FIRST = '0;
  localparam queue_index_t INDEX_ONE = queue_index_t'(1);
  localparam queue_index_t INDEX_LAST = queue_index_t'(CREDITS - 1);
  localparam stamp_t STAMP_ZERO = '0;
  localparam stamp_t TIMEOUT_AGE = stamp_t'(CREDIT_TIMEOUT_CYCLES);

  // H, the credits the sender holds in the model (observation point).
  credit_count_t               credits_d;
  credit_count_t               credits_q;
  // Queue of the outstanding flits, oldest first. The tail is where the next
  // flit's stamp goes; the expiry pointer marks the oldest flit not yet
  // timed out, and armed counts the flits from it to the tail. No head
  // pointer is needed: a flit that has timed out is never read again, and a
  // credit takes off the armed flit only when nothing older is outstanding.
  queue_index_t                tail_d;
  queue_index_t                tail_q;
  queue_index_t                expiry_d;
  queue_index_t                expiry_q;
  credit_count_t               armed_d;
  credit_count_t               armed_q;
  stamp_t        [CREDITS-1:0] stamps_q;

  credit_count_t               outstanding;
  logic                        holds_credit;
  logic                        at_full;
  logic                        taken;
  logic                        returned;
  stamp_t                      stamp_now;
  stamp_t                      expiry_stamp;
  stamp_t                      expiry_age;
  stamp_t                      deadline_stamp;
  logic                        expiry_armed;
  logic                        expiry_is_oldest;
  logic                        expiry_due;
  logic                        expiry_returned;
  logic                        disarm;

  function automatic queue_index_t queue_next(input queue_index_t index);
    return (index == INDEX_LAST) ? INDEX_FIRST : index + INDEX_ONE;
  endfunction

  // Each term is one compare of the credit flop and one gate with a channel
  // wire, so the H update has the input budget of the Timing section.
  assign holds_credit = (credits_q != CREDITS_NONE);
  assign at_full      = (credits_q == CREDITS_FULL);
  assign taken        = ch_valid_i && holds_credit;
  assign returned     = ch_credit_i && !at_full;
  assign no_credit_o  = ch_valid_i && !holds_credit;
  assign overflow_o   = ch_credit_i && at_full;
  assign outstanding  = CREDITS_FULL - credits_q;

  // A credit usable only from the next cycle on, so a flit and a credit in
  // one cycle both act: H is unchanged.
  always_comb begin
    credits_d = credits_q;
    unique case ({
      taken, returned
    })
      2'b10:   credits_d = credits_q - CREDIT_ONE;
      2'b01:   credits_d = credits_q + CREDIT_ONE;
      default: credits_d = credits_q;
    endcase
  end

  assign stamp_now = cycle_i[STAMP_W-1:0];

  // Only the entry under the expiry pointer is aged; the flits behind it
  // were sent later, so none of them can be due first.
  always_comb begin
    expiry_stamp = STAMP_ZERO;
    for (int unsigned entry = 0; entry < CREDITS; entry++) begin
      if (expiry_q == queue_index_t'(entry)) begin
        expiry_stamp = stamps_q[entry];
      end
    end
  end

  // The age compare, age == TIMEOUT_AGE modulo 2^STAMP_W, is done as the
  // stamp against the stamp clock less the timeout: the subtract works on
  // the cycle counter's flops beside the entry mux instead of after it.
  assign expiry_age       = stamp_now - expiry_stamp;
  assign deadline_stamp   = stamp_now - TIMEOUT_AGE;
  assign expiry_armed     = (armed_q != CREDITS_NONE);
  // With no timed-out flit ahead of it the armed flit is the oldest, and a
  // credit in this cycle takes it off.
  assign expiry_is_oldest = (armed_q == outstanding);
  assign expiry_due       = expiry_armed && (expiry_stamp == deadline_stamp);
  assign expiry_returned  = returned && expiry_is_oldest;
  // A credit in the deadline cycle itself is in time.
  assign credit_timeout_o = expiry_due && !expiry_returned;
  // The armed flit leaves the armed part of the queue when it times out or
  // when its credit comes back, never both for two flits in one cycle.
  assign disarm           = expiry_due || expiry_returned;

  always_comb begin
    armed_d  = armed_q;
    expiry_d = expiry_q;
    tail_d   = tail_q;
    if (disarm) begin
      expiry_d = queue_next(expiry_q);
    end
    if (taken) begin
      tail_d = queue_next(tail_q);
    end
    unique case ({
      taken, disarm
    })
      2'b10:   armed_d = armed_q + CREDIT_ONE;
      2'b01:   armed_d = armed_q - CREDIT_ONE;
      default: armed_d = armed_q;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q <= CREDITS_FULL;
      tail_q    <= INDEX_FIRST;
      expiry_q  <= INDEX_FIRST;
      armed_q   <= CREDITS_NONE;
    end else begin
      credits_q <= credits_d;
      tail_q    <= tail_d;
      expiry_q  <= expiry_d;
      armed_q   <= armed_d;
    end
  end

  // Stamp storage has no reset: an entry is read only while it is armed,
  // and it is written when its flit is taken.
  always_ff @(posedge clk_i) begin
    for (int unsigned entry = 0; entry < CREDITS; entry++) begin
      if (taken && tail_q == queue_index_t'(entry)) begin
        stamps_q[entry] <= stamp_now;
      end
    end
  end

  if (STAMP_W < CYCLE_W) begin : g_upper_cycle_bits
    // The stamp clock needs only the cycle counter's low bits: an age never
    // exceeds the timeout, so the upper bits carry nothing for it.
    logic unused_upper_cycle_bits;
    assign unused_upper_cycle_bits = ^cycle_i[CYCLE_W-1:STAMP_W];
  end

  assign credits_o      = credits_q;
  assign outstanding_o  = outstanding;
  assign holds_credit_o = holds_credit;

`ifndef SYNTHESIS
  // Widened by one bit so that the sums cannot wrap.
  logic        [CREDIT_W:0] credit_total;
  int unsigned              expiry_span;
  assign credit_total = {1'b0, credits_q} + {1'b0, outstanding};
  // The expiry pointer plus the armed count, modulo CREDITS, is the tail.
  assign expiry_span  = (32'(expiry_q) + 32'(armed_q)) % CREDITS;
`endif

  // A check that a width holds no value beyond its limit is constant, and
  // left out, when the limit is the width's largest value.
  if (2 ** CREDIT_W - 1 != CREDITS) begin : g_credits_check
    `GLINT_ASSERT(a_credits_range, credits_q <= CREDITS_FULL)
  end
  `GLINT_ASSERT(a_credit_conservation, credit_total == (CREDIT_W + 1)'(CREDITS))
  `GLINT_ASSERT(a_credit_step, 1'b1 |=> (credits_q == $past(credits_d)))
  `GLINT_ASSERT(a_expiry_within_queue, armed_q <= outstanding)
  `GLINT_ASSERT(a_expiry_behind_tail, expiry_span == 32'(tail_q))
  if (2 ** INDEX_W != CREDITS) begin : g_pointer_check
    `GLINT_ASSERT(a_pointers_in_queue, tail_q <= INDEX_LAST && expiry_q <= INDEX_LAST)
  end
  if (2 ** STAMP_W - 1 != CREDIT_TIMEOUT_CYCLES) begin : g_age_check
    `GLINT_ASSERT(a_expiry_age_bound, expiry_armed |-> (expiry_age <= TIMEOUT_AGE))
  end
  `GLINT_ASSERT(a_due_at_timeout_age, expiry_due == (expiry_armed && expiry_age == TIMEOUT_AGE))
  `GLINT_ASSERT(a_credit_takes_armed_only_if_oldest, expiry_returned |-> expiry_armed)
  `GLINT_ASSERT(a_no_credit_not_overflow, !(no_credit_o && overflow_o))
  `GLINT_ASSERT(a_timeout_outstanding, credit_timeout_o |-> (outstanding != CREDITS_NONE))
  `GLINT_ASSERT(a_known_channel, !$isunknown({ch_valid_i, ch_credit_i}))
  `GLINT_ASSERT_RESET(
      a_reset_values,
      credits_q == CREDITS_FULL && armed_q == CREDITS_NONE && tail_q == INDEX_FIRST && expiry_q == INDEX_FIRST)

endmodule
