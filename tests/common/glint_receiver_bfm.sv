// Receiver BFM of the output channel: takes every flit, checks that it was
// covered by a credit, and returns each credit after a random delay, one
// pulse per cycle and in order. It withholds credits on command or at random,
// and can return one that is not owed; it tells which pulses overran.
module glint_receiver_bfm #(
    parameter int unsigned OUT_CREDITS = 4
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    input  logic       out_valid_i,
    input  logic [7:0] out_data_i,
    output logic       out_credit_o
);
  // keeps the delay stream apart from the other BFMs' streams on one bench seed
  localparam bit [31:0] SEED_SALT = 32'h2EC0_E002;

  bit [7:0] received_q[$];
  // cycles in which a due credit was held back, across resets
  int unsigned withheld_cycles;

  int unsigned delay_min;
  int unsigned delay_max;
  bit withhold_on;
  bit extra_pending;
  // the pulse of the latest extra_credit() took the credits returned beyond
  // the flits received
  bit extra_excess_q;
  bit report_on;
  int unsigned random_hold_percent;
  int unsigned random_hold_max;
  // earliest cycle at which each owed credit may be pulsed, oldest first
  longint unsigned owed_due_q[$];
  longint unsigned cycle_q;
  // credits the sender holds as far as this receiver has given them
  int unsigned sender_credits_q;
  int unsigned error_count;
  // pulses, extra or owed, that left the sender more than OUT_CREDITS
  int unsigned excess_count;
  // The BFM's own stream, made by set_seed() or, failing that, from the
  // simulator's seed at the first draw. No initial block touches it, so a
  // set_seed() at time 0 holds whichever initial block runs first.
  glint_tb_pkg::glint_rng rng;
  // a random withholding period: on or off, and its cycles still to run
  bit random_held_q;
  int unsigned hold_left_q;
  // the pulse on out_credit_o is the one extra_credit() asked for
  logic extra_pulse_q;
  // flits received less credits returned for them, from the channel wires
  int unsigned wire_owed_q;

  // the counts run across resets; the settings hold until changed
  initial begin
    withheld_cycles = 0;
    delay_min = 1;
    delay_max = 1;
    withhold_on = 1'b0;
    extra_pending = 1'b0;
    extra_excess_q = 1'b0;
    report_on = 1'b1;
    random_hold_percent = 0;
    random_hold_max = 1;
    error_count = 0;
    excess_count = 0;
  end

  task automatic set_delays(input int unsigned min_delay, input int unsigned max_delay);
    if (max_delay < min_delay) begin
      $fatal(1, "glint_receiver_bfm: delay range %0d..%0d", min_delay, max_delay);
    end
    // a credit is never returned in its flit's own cycle
    delay_min = (min_delay == 0) ? 1 : min_delay;
    delay_max = (max_delay == 0) ? 1 : max_delay;
  endtask

  task automatic withhold(input bit on);
    withhold_on = on;
  endtask

  // Random withholding, on top of withhold(): the receiver runs periods of
  // 1..max_hold cycles, each one withholding with a chance of percent in 100,
  // so that credits come home late in bursts as from a busy consumer.
  task automatic withhold_random(input int unsigned percent, input int unsigned max_hold);
    if (percent > 100 || max_hold == 0) begin
      $fatal(1, "glint_receiver_bfm: random withholding %0d%% for up to %0d cycles", percent,
             max_hold);
    end
    random_hold_percent = percent;
    random_hold_max = max_hold;
  endtask

  // A bench seed must reproduce the delays and the withholding whatever the
  // simulator's own seed and whatever other processes draw; without one they
  // follow the simulator's seed.
  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic int unsigned draw(input int unsigned lo, input int unsigned hi);
    if (rng == null) rng = new($urandom);
    return rng.range(lo, hi);
  endfunction

  task automatic extra_credit();
    extra_pending  = 1'b1;
    extra_excess_q = 1'b0;
  endtask

  // An extra pulse while a credit is still owed only brings the sender back
  // to OUT_CREDITS; the owed one overruns later. A test of the partner's
  // overflow check must know which pulse did.
  function automatic bit extra_was_excess();
    return extra_excess_q;
  endfunction

  function automatic int unsigned excess_credits();
    return excess_count;
  endfunction

  // $error fails the run, yet a test that sends a flit without a credit on
  // purpose must pass; errors() keeps counting while the message is off.
  task automatic report_errors(input bit on);
    report_on = on;
  endtask

  // flits that arrived with no credit given, each also reported by $error
  function automatic int unsigned errors();
    return error_count;
  endfunction

  // Bench process: its temporaries, its random stream and the flag shared
  // with extra_credit() update at once; out_credit_o comes from a nonblocking
  // assignment, so it is a flop.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_credit_o <= 1'b0;
      cycle_q <= 0;
      sender_credits_q <= OUT_CREDITS;
      owed_due_q.delete();
      extra_pending = 1'b0;
      random_held_q <= 1'b0;
      hold_left_q   <= 0;
      extra_pulse_q <= 1'b0;
    end else begin
      int unsigned credits_next;
      bit          pulse_next;
      bit          held;
      bit          due;
      // this cycle's pulse cannot cover this cycle's flit
      credits_next = sender_credits_q + int'(out_credit_o);
      if (out_valid_i) begin
        received_q.push_back(out_data_i);
        if (sender_credits_q == 0) begin
          error_count <= error_count + 1;
          if (report_on)
            $error("glint_receiver_bfm: flit %02h arrived with no credit given", out_data_i);
        end else begin
          credits_next = credits_next - 1;
          owed_due_q.push_back(cycle_q + longint'(draw(delay_min, delay_max)));
        end
      end
      // A credit not owed is allowed to overflow the sender: that is its
      // point. The pulse of this cycle is the one that overran.
      if (credits_next > OUT_CREDITS) begin
        excess_count <= excess_count + 1;
        if (extra_pulse_q) extra_excess_q = 1'b1;
        credits_next = OUT_CREDITS;
      end

      if (random_hold_percent == 0) begin
        random_held_q <= 1'b0;
        hold_left_q   <= 0;
      end else if (hold_left_q == 0) begin
        random_held_q <= draw(0, 99) < random_hold_percent;
        hold_left_q   <= draw(1, random_hold_max) - 1;
      end else begin
        hold_left_q <= hold_left_q - 1;
      end

      held = withhold_on || random_held_q;
      due = owed_due_q.size() != 0 && owed_due_q[0] <= cycle_q + 1;
      pulse_next = 1'b0;
      extra_pulse_q <= 1'b0;
      if (extra_pending) begin
        pulse_next = 1'b1;
        extra_pulse_q <= 1'b1;
        extra_pending = 1'b0;
      end else if (due && !held) begin
        pulse_next = 1'b1;
        void'(owed_due_q.pop_front());
      end
      if (due && held) withheld_cycles <= withheld_cycles + 1;
      out_credit_o <= pulse_next;
      sender_credits_q <= credits_next;
      cycle_q <= cycle_q + 1;
    end
  end
  /* verilator lint_on BLKSEQ */

  // Owed in a cycle: flits of earlier cycles less the owed credits pulsed in
  // earlier cycles, so no credit can answer a flit of its own cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wire_owed_q <= 0;
    end else begin
      int unsigned after_credit;
      after_credit = (out_credit_o && !extra_pulse_q && wire_owed_q != 0) ? wire_owed_q - 1 :
          wire_owed_q;
      wire_owed_q <= after_credit + int'(out_valid_i);
    end
  end

  receiver_credit_owed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_credit_o && !extra_pulse_q |-> wire_owed_q != 0)
  else $error("glint_receiver_bfm: credit returned with no flit received for it");

endmodule
