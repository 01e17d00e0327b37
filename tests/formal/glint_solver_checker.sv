// glint_solver_checker: the key control properties of glint-solver, bound into
// glint_solver. Each property is written twice: once as a one-expression
// clocked assertion (prove_*) that SymbiYosys proves, and once as concurrent
// SVA (sva_*) that the Verilator regression runs. Expectations come from the
// specification, kept in counters of the checker's own.
`include "glint_assert.svh"

// One-expression form, the only one read_slang accepts. The simulator runs
// it as well, so both forms are exercised by the same tests.
`define GLINT_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

module glint_solver_checker
  import glint_pkg::count_width;
  import glint_pkg::data_t;
  import glint_pkg::pc_t;
  import glint_pkg::phase_e;
  import glint_pkg::PHASE_OPCODE;
  import glint_pkg::trip_cause_e;
  import glint_pkg::TRIP_NONE;
  import glint_pkg::TRIP_ILLEGAL_OPCODE;
  import glint_pkg::TRIP_IN_OVERFLOW;
  import glint_pkg::TRIP_OUT_CREDIT_OVERFLOW;
  import glint_pkg::TRIP_WATCHDOG;
#(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    // Ports of glint_solver.
    input logic        [                        14:0] address_i,
    input logic                                       psen_n_i,
    input data_t                                      code_i,
    input logic                                       in_valid_i,
    input data_t                                      in_data_i,
    input logic                                       in_credit_i,
    input logic                                       out_valid_i,
    input logic                                       out_credit_i,
    input logic                                       fail_safe_i,
    // Observation points of the specification.
    input logic                                       retire_i,
    input logic                                       stall_i,
    input data_t                                      acc_i,
    input logic                                       carry_i,
    input logic                                       zero_i,
    input trip_cause_e                                trip_cause_i,
    // Nets between the units (block diagram of the specification).
    input logic                                       halt_i,
    input logic                                       pop_i,
    input logic                                       push_i,
    input data_t                                      in_head_data_i,
    // Unit state that the properties name: X stage, register file, counts.
    input data_t                                      fetch_reg_i,
    input logic                                       fetch_valid_i,
    input pc_t                                        fetch_addr_i,
    input phase_e                                     phase_i,
    input data_t                                      held_opcode_i,
    input pc_t                                        held_pc_i,
    input logic        [                        55:0] regs_i,
    input logic        [ count_width(IN_CREDITS)-1:0] in_occupancy_i,
    input logic        [ count_width(IN_CREDITS)-1:0] in_sender_credits_i,
    input logic        [count_width(OUT_CREDITS)-1:0] out_credits_i,
    input logic        [count_width(WDOG_CYCLES)-1:0] wdog_count_i
);

  // ---------------------------------------------------------------------------
  // The instruction table, typed in from the specification's opcode map so
  // that no expectation reuses the design's decoder.
  // ---------------------------------------------------------------------------

  localparam data_t SPEC_SJMP = 8'h80;
  localparam data_t SPEC_JZ = 8'h60;
  localparam data_t SPEC_MOV_R7_A = 8'hFF;
  // SJMP and JZ jump to opcode address + 2 + rel.
  localparam pc_t SPEC_BRANCH_OFFSET = 8'd2;
  localparam pc_t SPEC_TWO_BYTE_STEP = 8'd2;

  function automatic logic spec_legal(input data_t opcode);
    return opcode inside {8'h74, 8'h34, 8'hC4, 8'hC3, 8'hD3, 8'h80, 8'h60, [8'h38 : 8'h3F],
                          [8'h48 : 8'h4F], [8'h58 : 8'h5F], [8'h68 : 8'h6F], [8'hE8 : 8'hEF],
                          [8'hF8 : 8'hFF]};
  endfunction

  // MOV, ADDC, ORL, ANL and XRL A,R7 pop the input buffer.
  function automatic logic spec_reads_r7(input data_t opcode);
    return opcode inside {8'hEF, 8'h3F, 8'h4F, 8'h5F, 8'h6F};
  endfunction

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------

`ifdef FORMAL
  // The only assumption. The specification numbers cycles from the first
  // reset release and leaves the state before it undefined: resetting the
  // block is the integrator's duty. After that first cycle rst_ni is free,
  // since a reset is legal at any time. code_i, in_valid_i, in_data_i and
  // out_credit_i are never constrained: any program, any channel behaviour,
  // including the bad inputs that must trip.
  logic first_cycle_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end
  always_comb begin
    if (first_cycle_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end

  // Which honored flit the order check follows: any one, chosen by the
  // solver, so that the proof covers every flit.
  (* anyseq *) logic track_pick;
`else
  // In simulation a fixed-seed random choice stands in for the solver's.
  logic track_pick;
  always_ff @(posedge clk_i) begin
    track_pick <= 1'($urandom);
  end
`endif

  // ---------------------------------------------------------------------------
  // Input channel, counted from the channel (Credit protocol)
  // ---------------------------------------------------------------------------

  // One spare bit, so that a count above IN_CREDITS shows instead of wrapping.
  localparam int unsigned IN_MODEL_W = count_width(IN_CREDITS) + 1;
  typedef logic [IN_MODEL_W-1:0] in_count_t;
  typedef logic [IN_MODEL_W:0] in_sum_t;
  localparam in_count_t IN_FULL = in_count_t'(IN_CREDITS);
  localparam in_count_t IN_ZERO = '0;
  localparam in_count_t IN_ONE = in_count_t'(1);

  // S: the sender's credits; the occupancy: flits received and not popped.
  in_count_t sender_credits_q;
  in_count_t sender_credits_d;
  in_count_t occupancy_q;
  in_count_t occupancy_d;
  logic      honored_flit;
  logic      in_overflow_cause;
  logic      pop_prev_q;

  assign honored_flit      = in_valid_i && (sender_credits_q != IN_ZERO);
  assign in_overflow_cause = in_valid_i && (sender_credits_q == IN_ZERO);

  always_comb begin
    sender_credits_d = sender_credits_q;
    if (honored_flit) begin
      sender_credits_d = sender_credits_d - IN_ONE;
    end
    if (in_credit_i) begin
      sender_credits_d = sender_credits_d + IN_ONE;
    end
  end

  always_comb begin
    occupancy_d = occupancy_q;
    if (honored_flit) begin
      occupancy_d = occupancy_d + IN_ONE;
    end
    if (pop_i) begin
      occupancy_d = occupancy_d - IN_ONE;
    end
  end

  // One honored flit, followed from its arrival to its pop: the number of
  // flits ahead of it tells which pop must return it.
  logic      tracked_q;
  logic      tracked_d;
  data_t     tracked_data_q;
  data_t     tracked_data_d;
  in_count_t tracked_ahead_q;
  in_count_t tracked_ahead_d;
  logic      tracked_popped;

  assign tracked_popped = tracked_q && pop_i && (tracked_ahead_q == IN_ZERO);

  always_comb begin
    tracked_d       = tracked_q;
    tracked_data_d  = tracked_data_q;
    tracked_ahead_d = tracked_ahead_q;
    if (tracked_q) begin
      if (tracked_popped) begin
        tracked_d = 1'b0;
      end else if (pop_i) begin
        tracked_ahead_d = tracked_ahead_q - IN_ONE;
      end
    end else if (honored_flit && track_pick) begin
      // A pop in this cycle takes the old head, so it is not ahead any more.
      tracked_d       = 1'b1;
      tracked_data_d  = in_data_i;
      tracked_ahead_d = pop_i ? occupancy_q - IN_ONE : occupancy_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Output channel, counted from the channel (Credit protocol)
  // ---------------------------------------------------------------------------

  // Room for the excess credits that trip, counted until fail-safe.
  localparam int unsigned OUT_MODEL_W = count_width(OUT_CREDITS + 3);
  typedef logic [OUT_MODEL_W-1:0] out_count_t;
  localparam out_count_t OUT_FULL = out_count_t'(OUT_CREDITS);
  localparam out_count_t OUT_ZERO = '0;

  // A credit pulsed in cycle t is usable from t+1, and a flit in cycle f was
  // pushed in f-1: spendable is what the push behind the current flit may
  // have spent, OUT_CREDITS + credits up to c-2 - flits up to c-1. It stops
  // at fail-safe, after which no flit may leave at all.
  out_count_t out_spendable_q;
  out_count_t out_spendable_d;
  logic       out_credit_prev_q;
  // K, the credits in hand in this cycle as the channel shows them.
  out_count_t credits_in_hand;
  logic       out_overflow_cause;

  assign credits_in_hand = out_spendable_q + out_count_t'(out_credit_prev_q) -
      out_count_t'(out_valid_i);
  assign out_overflow_cause = out_credit_i && (credits_in_hand == OUT_FULL);
  assign out_spendable_d = fail_safe_i ? out_spendable_q : credits_in_hand;

  // ---------------------------------------------------------------------------
  // Watchdog, as the Watchdog table gives it
  // ---------------------------------------------------------------------------

  localparam int unsigned QUIET_W = count_width(WDOG_CYCLES + 1);
  typedef logic [QUIET_W-1:0] quiet_t;
  // No flit since reset: trip in cycle W. Last flit in cycle f: trip in
  // cycle f + W + 1.
  localparam quiet_t TRIP_CYCLE_FROM_RESET = quiet_t'(WDOG_CYCLES);
  localparam quiet_t TRIP_CYCLES_AFTER_FLIT = quiet_t'(WDOG_CYCLES + 1);
  localparam quiet_t QUIET_ONE = quiet_t'(1);

  // The cycle number until the first flit, then the cycles since the last
  // flit; it stops where no trip cycle lies beyond.
  quiet_t quiet_q;
  quiet_t quiet_d;
  logic   flit_seen_q;
  logic   watchdog_cause;
  quiet_t spec_wdog_count;

  assign watchdog_cause = flit_seen_q ? (quiet_q == TRIP_CYCLES_AFTER_FLIT) :
      (quiet_q == TRIP_CYCLE_FROM_RESET);

  always_comb begin
    quiet_d = quiet_q;
    if (out_valid_i) begin
      quiet_d = QUIET_ONE;
    end else if (quiet_q != TRIP_CYCLES_AFTER_FLIT) begin
      quiet_d = quiet_q + QUIET_ONE;
    end
  end

  // The specification's count: 0 in cycle 0 and in the cycle after a flit.
  assign spec_wdog_count = flit_seen_q ? quiet_q - QUIET_ONE : quiet_q;

  // ---------------------------------------------------------------------------
  // X stage and trip causes (Fail-safe state)
  // ---------------------------------------------------------------------------

  logic        running;
  logic        x_opcode_phase;
  data_t       x_opcode;
  logic        illegal_cause;
  logic        any_cause;
  trip_cause_e first_cause;
  logic        trip_seen_q;
  trip_cause_e expected_cause_q;
  trip_cause_e expected_cause_d;

  // psen_n_o is low exactly while the core runs.
  assign running = !psen_n_i;
  assign x_opcode_phase = fetch_valid_i && (phase_i == PHASE_OPCODE);
  assign x_opcode = (phase_i == PHASE_OPCODE) ? fetch_reg_i : held_opcode_i;
  assign illegal_cause = x_opcode_phase && running && !spec_legal(fetch_reg_i);
  assign any_cause = illegal_cause || in_overflow_cause || out_overflow_cause || watchdog_cause;

  // Same-cycle priority of the specification.
  always_comb begin
    first_cause = TRIP_NONE;
    if (illegal_cause) begin
      first_cause = TRIP_ILLEGAL_OPCODE;
    end else if (in_overflow_cause) begin
      first_cause = TRIP_IN_OVERFLOW;
    end else if (out_overflow_cause) begin
      first_cause = TRIP_OUT_CREDIT_OVERFLOW;
    end else if (watchdog_cause) begin
      first_cause = TRIP_WATCHDOG;
    end
  end

  assign expected_cause_d = trip_seen_q ? expected_cause_q : first_cause;

  // ---------------------------------------------------------------------------
  // Stall (Stalls and the freeze) and branch (Taken SJMP, Taken JZ)
  // ---------------------------------------------------------------------------

  logic spec_stall;
  logic branch_taken;
  logic jz_not_taken;
  pc_t  branch_target;
  pc_t  branch_fall_through;

  // The stall formula, on the counts of the channels.
  assign spec_stall = x_opcode_phase && ((spec_reads_r7(
      fetch_reg_i
  ) && (occupancy_q == IN_ZERO)) ||
      ((fetch_reg_i == SPEC_MOV_R7_A) && (credits_in_hand == OUT_ZERO)));

  // Z means ACC is zero; the decision is made in the opcode phase, in which
  // the rel byte is on code_i.
  assign branch_taken = x_opcode_phase && running && !halt_i &&
      ((fetch_reg_i == SPEC_SJMP) || ((fetch_reg_i == SPEC_JZ) && (acc_i == '0)));
  assign jz_not_taken = x_opcode_phase && running && !halt_i &&
      (fetch_reg_i == SPEC_JZ) && (acc_i != '0);
  assign branch_target = fetch_addr_i + SPEC_BRANCH_OFFSET + code_i;
  assign branch_fall_through = fetch_addr_i + SPEC_TWO_BYTE_STEP;

  // Architectural and pipeline state that a stall must leave alone.
  localparam int unsigned FROZEN_W = 8 + 1 + 1 + 56 + 15 + 8 + 1 + 8 + 1 + 8 + 8;
  typedef logic [FROZEN_W-1:0] frozen_t;
  frozen_t frozen_state;
  assign frozen_state = {
    acc_i,
    carry_i,
    zero_i,
    regs_i,
    address_i,
    fetch_reg_i,
    fetch_valid_i,
    fetch_addr_i,
    phase_i,
    held_opcode_i,
    held_pc_i
  };

  // ---------------------------------------------------------------------------
  // Registers: the counts above and the past values the one-expression forms
  // need. Reset with the block, since both partners reset with it.
  // ---------------------------------------------------------------------------

  logic               fail_safe_prev_q;
  trip_cause_e        trip_cause_prev_q;
  logic        [14:0] address_prev_q;
  logic               halted_prev_q;
  logic               illegal_prev_q;
  logic               watchdog_prev_q;
  logic               stall_prev_q;
  frozen_t            frozen_prev_q;
  logic               psen_n_prev_q;
  logic               branch_taken_prev_q;
  pc_t                branch_target_prev_q;
  logic               jz_not_taken_prev_q;
  pc_t                branch_fall_through_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sender_credits_q           <= IN_FULL;
      occupancy_q                <= IN_ZERO;
      pop_prev_q                 <= 1'b0;
      tracked_q                  <= 1'b0;
      tracked_data_q             <= '0;
      tracked_ahead_q            <= IN_ZERO;
      out_spendable_q            <= OUT_FULL;
      out_credit_prev_q          <= 1'b0;
      quiet_q                    <= '0;
      flit_seen_q                <= 1'b0;
      trip_seen_q                <= 1'b0;
      expected_cause_q           <= TRIP_NONE;
      fail_safe_prev_q           <= 1'b0;
      trip_cause_prev_q          <= TRIP_NONE;
      address_prev_q             <= '0;
      halted_prev_q              <= 1'b0;
      illegal_prev_q             <= 1'b0;
      watchdog_prev_q            <= 1'b0;
      stall_prev_q               <= 1'b0;
      frozen_prev_q              <= '0;
      psen_n_prev_q              <= 1'b1;
      branch_taken_prev_q        <= 1'b0;
      branch_target_prev_q       <= '0;
      jz_not_taken_prev_q        <= 1'b0;
      branch_fall_through_prev_q <= '0;
    end else begin
      sender_credits_q           <= sender_credits_d;
      occupancy_q                <= occupancy_d;
      pop_prev_q                 <= pop_i;
      tracked_q                  <= tracked_d;
      tracked_data_q             <= tracked_data_d;
      tracked_ahead_q            <= tracked_ahead_d;
      out_spendable_q            <= out_spendable_d;
      out_credit_prev_q          <= out_credit_i;
      quiet_q                    <= quiet_d;
      flit_seen_q                <= flit_seen_q || out_valid_i;
      trip_seen_q                <= trip_seen_q || any_cause;
      expected_cause_q           <= expected_cause_d;
      fail_safe_prev_q           <= fail_safe_i;
      trip_cause_prev_q          <= trip_cause_i;
      address_prev_q             <= address_i;
      halted_prev_q              <= fail_safe_i || any_cause;
      illegal_prev_q             <= illegal_cause;
      watchdog_prev_q            <= watchdog_cause;
      stall_prev_q               <= spec_stall;
      frozen_prev_q              <= frozen_state;
      psen_n_prev_q              <= psen_n_i;
      branch_taken_prev_q        <= branch_taken;
      branch_target_prev_q       <= branch_target;
      jz_not_taken_prev_q        <= jz_not_taken;
      branch_fall_through_prev_q <= branch_fall_through;
    end
  end

  // ---------------------------------------------------------------------------
  // 1. Output credits: no flit without a credit in hand, at most OUT_CREDITS
  // in hand.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_p1_flit_has_credit, !out_valid_i || (out_spendable_q != OUT_ZERO))
  `GLINT_ASSERT(sva_p1_flit_has_credit, out_valid_i |-> (out_spendable_q != OUT_ZERO))

  `GLINT_PROVE(prove_p1_push_has_credit, !push_i || (credits_in_hand != OUT_ZERO))
  `GLINT_ASSERT(sva_p1_push_has_credit, push_i |-> (credits_in_hand != OUT_ZERO))

  `GLINT_PROVE(prove_p1_credits_max, out_count_t'(out_credits_i) <= OUT_FULL)
  `GLINT_ASSERT(sva_p1_credits_max, 1'b1 |-> (out_count_t'(out_credits_i) <= OUT_FULL))

  // An excess credit trips before the count could pass OUT_CREDITS.
  `GLINT_PROVE(prove_p1_excess_credit_trips, fail_safe_i || (credits_in_hand <= OUT_FULL))
  `GLINT_ASSERT(sva_p1_excess_credit_trips, !fail_safe_i |-> (credits_in_hand <= OUT_FULL))

  // The port's count is the channel's count until fail-safe.
  `GLINT_PROVE(prove_p1_credits_match,
               fail_safe_i || (out_count_t'(out_credits_i) == credits_in_hand))
  `GLINT_ASSERT(sva_p1_credits_match,
                !fail_safe_i |-> (out_count_t'(out_credits_i) == credits_in_hand))

  // ---------------------------------------------------------------------------
  // 2. Input credits: occupancy + S + in_credit_o = IN_CREDITS; no honored
  // flit is dropped or overwritten.
  // ---------------------------------------------------------------------------

  in_sum_t channel_credit_total;
  in_sum_t port_credit_total;
  assign channel_credit_total = in_sum_t'(occupancy_q) + in_sum_t'(sender_credits_q) +
      in_sum_t'(in_credit_i);
  assign port_credit_total = in_sum_t'(in_occupancy_i) + in_sum_t'(in_sender_credits_i) +
      in_sum_t'(in_credit_i);

  `GLINT_PROVE(prove_p2_conservation, channel_credit_total == in_sum_t'(IN_CREDITS))
  `GLINT_ASSERT(sva_p2_conservation, 1'b1 |-> (channel_credit_total == in_sum_t'(IN_CREDITS)))

  `GLINT_PROVE(prove_p2_port_conservation, port_credit_total == in_sum_t'(IN_CREDITS))
  `GLINT_ASSERT(sva_p2_port_conservation, 1'b1 |-> (port_credit_total == in_sum_t'(IN_CREDITS)))

  `GLINT_PROVE(prove_p2_occupancy_match, in_count_t'(in_occupancy_i) == occupancy_q)
  `GLINT_ASSERT(sva_p2_occupancy_match, 1'b1 |-> (in_count_t'(in_occupancy_i) == occupancy_q))

  `GLINT_PROVE(prove_p2_sender_credits_match, in_count_t'(in_sender_credits_i) == sender_credits_q)
  `GLINT_ASSERT(sva_p2_sender_credits_match,
                1'b1 |-> (in_count_t'(in_sender_credits_i) == sender_credits_q))

  // Exactly one in_credit_o pulse per pop, in the next cycle.
  `GLINT_PROVE(prove_p2_credit_after_pop, in_credit_i == pop_prev_q)
  `GLINT_ASSERT(sva_p2_credit_after_pop, 1'b1 |=> (in_credit_i == $past(pop_i)))

  // The followed flit stays in the buffer until its pop returns it intact.
  `GLINT_PROVE(prove_p2_tracked_kept, !tracked_q || (tracked_ahead_q < occupancy_q))
  `GLINT_ASSERT(sva_p2_tracked_kept, tracked_q |-> (tracked_ahead_q < occupancy_q))

  `GLINT_PROVE(prove_p2_tracked_in_order, !tracked_popped || (in_head_data_i == tracked_data_q))
  `GLINT_ASSERT(sva_p2_tracked_in_order, tracked_popped |-> (in_head_data_i == tracked_data_q))

  // ---------------------------------------------------------------------------
  // 3. Fail-safe: the halt, sticky flag and cause, and the trip priority.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_p3_no_flit_in_fail_safe, !fail_safe_i || !out_valid_i)
  `GLINT_ASSERT(sva_p3_no_flit_in_fail_safe, fail_safe_i |-> !out_valid_i)

  `GLINT_PROVE(prove_p3_no_credit_in_fail_safe, !fail_safe_i || !in_credit_i)
  `GLINT_ASSERT(sva_p3_no_credit_in_fail_safe, fail_safe_i |-> !in_credit_i)

  `GLINT_PROVE(prove_p3_no_fetch_in_fail_safe, !fail_safe_i || psen_n_i)
  `GLINT_ASSERT(sva_p3_no_fetch_in_fail_safe, fail_safe_i |-> psen_n_i)

  `GLINT_PROVE(prove_p3_no_retire_in_fail_safe, !fail_safe_i || !(retire_i || pop_i || push_i))
  `GLINT_ASSERT(sva_p3_no_retire_in_fail_safe, fail_safe_i |-> !(retire_i || pop_i || push_i))

  `GLINT_PROVE(prove_p3_fail_safe_holds, !fail_safe_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_p3_fail_safe_holds, fail_safe_i |=> fail_safe_i)

  `GLINT_PROVE(prove_p3_cause_holds, !fail_safe_prev_q || (trip_cause_i == trip_cause_prev_q))
  `GLINT_ASSERT(sva_p3_cause_holds, fail_safe_i |=> $stable(trip_cause_i))

  // In the trip cycle and after it nothing retires and the fetch PC holds.
  `GLINT_PROVE(prove_p3_trip_cycle_no_retire, !any_cause || !(retire_i || pop_i || push_i))
  `GLINT_ASSERT(sva_p3_trip_cycle_no_retire, any_cause |-> !(retire_i || pop_i || push_i))

  `GLINT_PROVE(prove_p3_halt_holds_address, !halted_prev_q || (address_i == address_prev_q))
  `GLINT_ASSERT(sva_p3_halt_holds_address, (fail_safe_i || any_cause) |=> $stable(address_i))

  // fail_safe_o rises in the cycle after the first cause, and only then.
  `GLINT_PROVE(prove_p3_p6_fail_safe_exact, fail_safe_i == trip_seen_q)
  `GLINT_ASSERT(sva_p3_p6_fail_safe_exact, any_cause |=> fail_safe_i)
  `GLINT_ASSERT(sva_p3_p6_no_spurious_trip, (!fail_safe_i && !any_cause) |=> !fail_safe_i)

  // The recorded cause is the first one, by the same-cycle priority.
  `GLINT_PROVE(prove_p3_first_cause, trip_cause_i == expected_cause_q)
  `GLINT_ASSERT(sva_p3_first_cause, (!fail_safe_i && any_cause) |=> (trip_cause_i == $past
                                    (first_cause)))
  `GLINT_ASSERT(sva_p3_no_cause_before_trip, !fail_safe_i |-> (trip_cause_i == TRIP_NONE))

  // ---------------------------------------------------------------------------
  // 4. Stall: the freeze, and no pop on an empty buffer.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_p4_stall_formula, fail_safe_i || (stall_i == spec_stall))
  `GLINT_ASSERT(sva_p4_stall_formula, !fail_safe_i |-> (stall_i == spec_stall))

  `GLINT_PROVE(prove_p4_stall_no_effect, !spec_stall || !(retire_i || pop_i || push_i))
  `GLINT_ASSERT(sva_p4_stall_no_effect, spec_stall |-> !(retire_i || pop_i || push_i))

  `GLINT_PROVE(prove_p4_stall_freezes, !stall_prev_q || (frozen_state == frozen_prev_q))
  `GLINT_ASSERT(sva_p4_stall_freezes, spec_stall |=> $stable(frozen_state))

  `GLINT_PROVE(prove_p4_stall_no_channel, !stall_prev_q || !(in_credit_i || out_valid_i))
  `GLINT_ASSERT(sva_p4_stall_no_channel, spec_stall |=> !(in_credit_i || out_valid_i))

  // psen_n_o holds too, unless a trip in the stalled cycle raises it.
  `GLINT_PROVE(prove_p4_stall_holds_psen,
               !stall_prev_q || fail_safe_i || (psen_n_i == psen_n_prev_q))
  `GLINT_ASSERT(sva_p4_stall_holds_psen, spec_stall |=> (fail_safe_i || $stable(psen_n_i)))

  `GLINT_PROVE(prove_p4_pop_has_flit, !pop_i || (occupancy_q != IN_ZERO))
  `GLINT_ASSERT(sva_p4_pop_has_flit, pop_i |-> (occupancy_q != IN_ZERO))

  // ---------------------------------------------------------------------------
  // 5. Illegal opcode: never retires, trips in its X cycle.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_p5_illegal_no_retire, !illegal_cause || !retire_i)
  `GLINT_ASSERT(sva_p5_illegal_no_retire, illegal_cause |-> !retire_i)

  `GLINT_PROVE(prove_p5_illegal_halts_now, !illegal_cause || halt_i)
  `GLINT_ASSERT(sva_p5_illegal_halts_now, illegal_cause |-> halt_i)

  `GLINT_PROVE(prove_p5_illegal_fail_safe_next, !illegal_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_p5_illegal_fail_safe_next, illegal_cause |=> fail_safe_i)

  `GLINT_PROVE(prove_p5_retire_is_legal, !retire_i || spec_legal(x_opcode))
  `GLINT_ASSERT(sva_p5_retire_is_legal, retire_i |-> spec_legal(x_opcode))

  // ---------------------------------------------------------------------------
  // 6. Watchdog: the trip cycle of the Watchdog table.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_p6_watchdog_halts_now, !watchdog_cause || halt_i)
  `GLINT_ASSERT(sva_p6_watchdog_halts_now, watchdog_cause |-> halt_i)

  `GLINT_PROVE(prove_p6_watchdog_fail_safe_next, !watchdog_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_p6_watchdog_fail_safe_next, watchdog_cause |=> fail_safe_i)

  // The supervisor's count is the specification's, until fail-safe stops it.
  `GLINT_PROVE(prove_p6_count_match, fail_safe_i || (quiet_t'(wdog_count_i) == spec_wdog_count))
  `GLINT_ASSERT(sva_p6_count_match, !fail_safe_i |-> (quiet_t'(wdog_count_i) == spec_wdog_count))

  // ---------------------------------------------------------------------------
  // 7. Taken branch: the fetch PC loads opcode address + 2 + rel, mod 256.
  // ---------------------------------------------------------------------------

  // Z is "ACC is zero" at all times; JZ decides on the Z flop.
  `GLINT_PROVE(prove_p7_zero_is_acc_zero, zero_i == (acc_i == '0))
  `GLINT_ASSERT(sva_p7_zero_is_acc_zero, 1'b1 |-> (zero_i == (acc_i == '0)))

  `GLINT_PROVE(prove_p7_taken_target,
               !branch_taken_prev_q || (address_i == {7'b0, branch_target_prev_q}))
  `GLINT_ASSERT(sva_p7_taken_target, branch_taken |=> (address_i == {7'b0, $past(fetch_addr_i)
                                     + SPEC_BRANCH_OFFSET + $past(code_i)}))

  `GLINT_PROVE(prove_p7_not_taken_jz,
               !jz_not_taken_prev_q || (address_i == {7'b0, branch_fall_through_prev_q}))
  `GLINT_ASSERT(sva_p7_not_taken_jz, jz_not_taken |=> (address_i == {7'b0, $past(fetch_addr_i)
                                     + SPEC_TWO_BYTE_STEP}))

`ifdef FORMAL
  // Reachability of the antecedents, so that no proof above holds vacuously.
  cover_tracked_popped :
  cover property (@(posedge clk_i) rst_ni && tracked_popped);
  cover_pop_stall :
  cover property (@(posedge clk_i) rst_ni && spec_stall && !fail_safe_i &&
                                    (fetch_reg_i != SPEC_MOV_R7_A));
  cover_push_stall :
  cover property (@(posedge clk_i) rst_ni && spec_stall && !fail_safe_i &&
                                     (fetch_reg_i == SPEC_MOV_R7_A));
  cover_taken_jz :
  cover property (@(posedge clk_i) rst_ni && branch_taken && (fetch_reg_i == SPEC_JZ));
  cover_not_taken_jz :
  cover property (@(posedge clk_i) rst_ni && jz_not_taken);
  cover_trip_illegal :
  cover property (@(posedge clk_i) rst_ni && !trip_seen_q && illegal_cause);
  cover_trip_in_overflow :
  cover property (@(posedge clk_i) rst_ni && !trip_seen_q && (first_cause == TRIP_IN_OVERFLOW));
  cover_trip_out_overflow :
  cover property (@(posedge clk_i) rst_ni && !trip_seen_q &&
                                            (first_cause == TRIP_OUT_CREDIT_OVERFLOW));
  cover_trip_watchdog :
  cover property (@(posedge clk_i) rst_ni && !trip_seen_q && (first_cause == TRIP_WATCHDOG));
  cover_all_causes :
  cover property (@(posedge clk_i) rst_ni && !trip_seen_q && illegal_cause &&
                                     in_overflow_cause && out_overflow_cause && watchdog_cause);
`endif

endmodule

`undef GLINT_PROVE
