// Channel driver of the link monitor's unit bench: a sender and a receiver
// of one credit channel in one module, driving valid, data and credit from
// flops. As a clean pair it sends with random gaps and returns credits after
// random delays with random withholding, on its own seeded stream, and never
// breaks the protocol; one-shot forces put any wire values on the next cycle.
module glint_link_channel_driver #(
    parameter int unsigned CREDITS               = 4,
    parameter int unsigned FRAME_FLITS           = 8,
    parameter int unsigned SEQ_BITS              = 4,
    parameter int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter int unsigned CREDIT_TIMEOUT_CYCLES = 4096
) (
    input  logic       clk_i,
    input  logic       rst_ni,
    output logic       valid_o,
    output logic [7:0] data_o,
    output logic       credit_o
);
  // keeps the stream apart from the other streams of one bench seed
  localparam bit [31:0] SEED_SALT = 32'h11AB_E004;
  localparam bit [7:0] SEQ_MASK = 8'((32'h1 << SEQ_BITS) - 1);

  // Settings, held across resets until changed.
  bit sender_on;
  bit receiver_on;
  // A clean pair: the sender sends before its idle stretch reaches the flit
  // timeout and the receiver returns each credit by its flit's deadline.
  bit guard_on;
  int unsigned gap_min;
  int unsigned gap_max;
  int unsigned delay_min;
  int unsigned delay_max;
  int unsigned hold_percent;
  int unsigned hold_max;
  // Added to the sequence number of the next header the driver chooses the
  // data of, once; the header on the wire in this cycle carried it.
  bit [7:0] seq_offset;
  bit offset_on_wire;

  // One-shot forces of the next cycle's wires.
  bit force_valid_on;
  bit force_valid;
  bit force_credit_on;
  bit force_credit;
  bit force_data_on;
  bit [7:0] force_data;

  // The channel as the driver's wires made it, in the cycle now running:
  // the credits the sender holds (the specification's H), the send cycles
  // of the outstanding flits with their earliest return cycles, the frame
  // position and the next sequence number.
  int unsigned held;
  longint unsigned stamp_q[$];
  longint unsigned due_q[$];
  longint unsigned cycle;
  int unsigned position;
  bit [7:0] next_seq;
  longint unsigned idle_run;
  int unsigned gap_left;
  bit hold_now;
  int unsigned hold_left;
  // totals since time 0
  int unsigned flits_sent;
  int unsigned credits_sent;
  int unsigned headers_sent;

  glint_tb_pkg::glint_rng rng;

  initial begin
    sender_on = 1'b0;
    receiver_on = 1'b0;
    guard_on = 1'b1;
    gap_min = 0;
    gap_max = 0;
    delay_min = 1;
    delay_max = 1;
    hold_percent = 0;
    hold_max = 1;
    seq_offset = 8'h00;
    offset_on_wire = 1'b0;
    force_valid_on = 1'b0;
    force_credit_on = 1'b0;
    force_data_on = 1'b0;
    flits_sent = 0;
    credits_sent = 0;
    headers_sent = 0;
  end

  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic int unsigned draw(input int unsigned lo, input int unsigned hi);
    if (rng == null) rng = new($urandom);
    return rng.range(lo, hi);
  endfunction

  task automatic set_sender(input bit on, input int unsigned min_gap, input int unsigned max_gap);
    sender_on = on;
    gap_min   = min_gap;
    gap_max   = max_gap;
    gap_left  = 0;
  endtask

  task automatic set_receiver(input bit on, input int unsigned min_delay,
                              input int unsigned max_delay, input int unsigned percent,
                              input int unsigned max_hold);
    receiver_on  = on;
    delay_min    = (min_delay == 0) ? 1 : min_delay;
    delay_max    = (max_delay < delay_min) ? delay_min : max_delay;
    hold_percent = percent;
    hold_max     = (max_hold == 0) ? 1 : max_hold;
  endtask

  task automatic set_guard(input bit on);
    guard_on = on;
  endtask

  task automatic skip_sequence(input bit [7:0] offset);
    seq_offset = offset;
  endtask

  // The wires of the next cycle, exactly; a flit's data is the driver's own
  // choice (a header with its sequence number) unless given.
  task automatic force_next(input bit valid, input bit credit);
    force_valid_on  = 1'b1;
    force_valid     = valid;
    force_credit_on = 1'b1;
    force_credit    = credit;
    force_data_on   = 1'b0;
  endtask

  // A flit in the next cycle; the credit wire stays the receiver's.
  task automatic send_next();
    force_valid_on = 1'b1;
    force_valid    = 1'b1;
  endtask

  // A credit in the next cycle; the valid wire stays the sender's.
  task automatic credit_next();
    force_credit_on = 1'b1;
    force_credit    = 1'b1;
  endtask

  // The sequence number a header would need in the next cycle.
  function automatic bit [7:0] expected_seq();
    if (valid_o && position == 0) return (data_o + 8'h1) & SEQ_MASK;
    return next_seq;
  endfunction

  // Idle cycles with credit of the stretch up to and including this cycle.
  function automatic longint unsigned idle_run_now();
    return (held > 0 && !valid_o) ? idle_run + 1 : 0;
  endfunction

  task automatic force_next_data(input bit valid, input bit credit, input bit [7:0] data);
    force_next(valid, credit);
    force_data_on = 1'b1;
    force_data    = data;
  endtask

  // H of the next cycle, from this cycle's state and wires.
  function automatic int unsigned held_next();
    int unsigned next_held;
    next_held = held;
    if (valid_o && held > 0) next_held--;
    if (credit_o && held < CREDITS) next_held++;
    return next_held;
  endfunction

  // The frame position of the next cycle.
  function automatic int unsigned position_next();
    return valid_o ? (position + 1) % FRAME_FLITS : position;
  endfunction

  function automatic int unsigned outstanding();
    return stamp_q.size();
  endfunction

  // The send cycle of the oldest outstanding flit (after this cycle).
  function automatic longint unsigned oldest_stamp();
    return stamp_q.size() != 0 ? stamp_q[0] : 0;
  endfunction

  function automatic bit [7:0] flit_data(input int unsigned flit_position);
    bit [7:0] value;
    value = 8'(draw(0, 255));
    if (flit_position == 0) value = (value & ~SEQ_MASK) | ((next_seq + seq_offset) & SEQ_MASK);
    return value;
  endfunction

  // Bench process: its random stream and the settings shared with the tasks
  // update at once; the three wires come from nonblocking assignments.
  /* verilator lint_off BLKSEQ */
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_o  <= 1'b0;
      data_o   <= 8'h00;
      credit_o <= 1'b0;
      held = CREDITS;
      stamp_q.delete();
      due_q.delete();
      cycle = 0;
      position = 0;
      next_seq = 8'(draw(0, 255));
      idle_run = 0;
      gap_left = 0;
      hold_now = 1'b0;
      hold_left = 0;
      force_valid_on = 1'b0;
      force_credit_on = 1'b0;
      force_data_on = 1'b0;
      seq_offset = 8'h00;
      offset_on_wire = 1'b0;
    end else begin
      bit send;
      bit give;
      bit [7:0] data;
      int unsigned hold_roll;
      // The state of the next cycle from the wires of this one.
      if (credit_o && held < CREDITS) begin
        void'(stamp_q.pop_front());
        void'(due_q.pop_front());
      end
      if (valid_o && held > 0) begin
        stamp_q.push_back(cycle);
        due_q.push_back(cycle + longint'(draw(delay_min, delay_max)));
      end
      if (valid_o && position == 0) begin
        next_seq = (data_o + 8'h1) & SEQ_MASK;
        headers_sent++;
      end
      idle_run = (held > 0 && !valid_o) ? idle_run + 1 : 0;
      held = held_next();
      if (valid_o) position = (position + 1) % FRAME_FLITS;
      if (valid_o) flits_sent++;
      if (credit_o) credits_sent++;
      cycle++;

      // The sender: a flit with a credit held once the gap has run out, at
      // the latest in the cycle that would be the stretch's
      // FLIT_TIMEOUT_CYCLES-th idle one (one short of the timeout).
      send = sender_on && held > 0 &&
          (gap_left == 0 || (guard_on && idle_run + 1 >= longint'(FLIT_TIMEOUT_CYCLES)));
      if (sender_on && held > 0 && !send && gap_left != 0) gap_left--;
      // The receiver: the oldest credit once due and not withheld, and at
      // the latest in its flit's deadline cycle, which is still in time.
      // Every draw is a statement of its own, never a term of a condition:
      // the expression coverage of the simulator evaluates the terms of a
      // logic expression again for its points, which would draw more with
      // coverage on and give another stimulus on the same seed.
      if (hold_left == 0) begin
        hold_now = 1'b0;
        if (hold_percent != 0) begin
          hold_roll = draw(0, 99);
          hold_now  = hold_roll < hold_percent;
        end
        hold_left = draw(1, hold_max);
      end
      hold_left--;
      give = receiver_on && stamp_q.size() != 0 &&
          ((due_q[0] <= cycle && !hold_now) ||
           (guard_on && stamp_q[0] + longint'(CREDIT_TIMEOUT_CYCLES) <= cycle));
      data = flit_data(position);
      if (force_valid_on) send = force_valid;
      if (force_credit_on) give = force_credit;
      if (force_data_on) data = force_data;
      offset_on_wire = send && position == 0 && !force_data_on && seq_offset != 0;
      if (offset_on_wire) seq_offset = 8'h00;
      force_valid_on  = 1'b0;
      force_credit_on = 1'b0;
      force_data_on   = 1'b0;
      if (send) gap_left = draw(gap_min, gap_max);
      valid_o  <= send;
      credit_o <= give;
      if (send) data_o <= data;
    end
  end
  /* verilator lint_on BLKSEQ */

endmodule
