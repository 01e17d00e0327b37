// glint_lockstep_checker: the release, trip, fail-safe (with the self-test's
// causes) and delay properties of glint_lockstep, bound into it. Each is
// written twice: a one-expression clocked assertion (prove_*) that SymbiYosys
// proves and concurrent SVA (sva_*) that the Verilator regression runs.
// Expectations come from the specification, through a delay line and compare
// of the checker's own.
`include "glint_assert.svh"

// One-expression form, the only one read_slang accepts. The simulator runs
// it as well, so both forms are exercised by the same tests.
`define GLINT_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

// The same for the wires and the reset values, which hold in reset too.
`define GLINT_PROVE_ALWAYS(name, expr) \
  name : assert property (@(posedge clk_i) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

// Concurrent form that is not disabled in reset; like GLINT_ASSERT, not read
// in synthesis, which is how read_slang reads the checker for the proofs.
`ifdef SYNTHESIS
`define GLINT_ASSERT_ALWAYS(name, prop)
`else
`define GLINT_ASSERT_ALWAYS(name, prop) \
  name : assert property (@(posedge clk_i) (prop)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

module glint_lockstep_checker
  import glint_lockstep_pkg::ls_addr_t;
  import glint_lockstep_pkg::ls_cause_e;
  import glint_lockstep_pkg::ls_data_t;
  import glint_lockstep_pkg::ls_obs_t;
#(
    parameter int unsigned DELAY_CYCLES = 2
) (
    input logic            clk_i,
    input logic            rst_ni,
    // System side of glint_lockstep.
    input logic            in_valid_i,
    input ls_data_t        in_data_i,
    input logic            in_credit_i,
    input logic            out_valid_i,
    input ls_data_t        out_data_i,
    input logic            out_credit_i,
    input logic            fail_safe_i,
    input ls_cause_e       cause_i,
    input logic            selftest_done_i,
    input logic            selftest_pass_i,
    input logic      [5:0] selftest_bit_i,
    // Primary port group.
    input logic            primary_rst_ni,
    input logic            primary_in_valid_i,
    input ls_data_t        primary_in_data_i,
    input logic            primary_out_credit_i,
    input logic            primary_in_credit_i,
    input logic            primary_out_valid_i,
    input ls_data_t        primary_out_data_i,
    input logic            primary_fail_safe_i,
    input ls_addr_t        primary_address_i,
    input logic            primary_psen_n_i,
    input ls_data_t        primary_code_i,
    // Shadow port group.
    input logic            shadow_rst_ni,
    input logic            shadow_in_valid_i,
    input ls_data_t        shadow_in_data_i,
    input logic            shadow_out_credit_i,
    input logic            shadow_in_credit_i,
    input logic            shadow_out_valid_i,
    input ls_data_t        shadow_out_data_i,
    input logic            shadow_fail_safe_i,
    input ls_addr_t        shadow_address_i,
    input logic            shadow_psen_n_i,
    input ls_data_t        shadow_code_i,
    // Observation points of the specification.
    input ls_obs_t         primary_delayed_i,
    input logic            trip_i,
    // Self-test observation points: the injection, which the lanes' expected
    // flags take, and the wait count, which a cover property reads.
    input logic      [3:0] inject_a_i,
    input logic      [3:0] inject_b_i,
    input ls_obs_t         inject_mask_a_i,
    input ls_obs_t         inject_mask_b_i,
    input logic      [3:0] wait_i,
    // The lane flags, which a blind lane (a bench's force) shows.
    input logic      [3:0] flag_a_i,
    input logic      [3:0] flag_b_i
);

  // ---------------------------------------------------------------------------
  // Values typed in from the specification: the solver's reset outputs (table
  // of "The primary's bundle") and the cause encoding ("Cause register").
  // ---------------------------------------------------------------------------

  localparam ls_data_t SPEC_CODE_RESET = 8'h00;
  localparam logic SPEC_PSEN_N_RESET = 1'b1;
  localparam ls_addr_t SPEC_ADDRESS_RESET = 15'h0000;
  localparam ls_data_t SPEC_DATA_RESET = 8'h00;
  localparam logic [3:0] SPEC_CAUSE_NONE = 4'd0;
  localparam logic [3:0] SPEC_CAUSE_PRI_FS = 4'd1;
  localparam logic [3:0] SPEC_CAUSE_MM_FS = 4'd2;
  localparam logic [3:0] SPEC_CAUSE_MM_CB = 4'd3;
  localparam logic [3:0] SPEC_CAUSE_MM_IC = 4'd4;
  localparam logic [3:0] SPEC_CAUSE_MM_OC = 4'd5;
  localparam logic [3:0] SPEC_CAUSE_ST_FIRST = 4'd6;
  localparam logic [3:0] SPEC_CAUSE_ST_NF_A = 4'd14;
  localparam logic [3:0] SPEC_CAUSE_ST_NF_B = 4'd15;
  localparam logic [5:0] SPEC_BIT_NONE = 6'h3F;
  localparam logic [5:0] SPEC_BIT_LAST = 6'd34;
  // A code-byte step waits at most this many cycles for both to fetch.
  localparam int unsigned SPEC_FETCH_WAIT = 16;
  localparam int unsigned WAIT_RUN_W = 5;
  typedef logic [WAIT_RUN_W-1:0] wait_run_t;
  localparam wait_run_t WAIT_RUN_FULL = wait_run_t'(SPEC_FETCH_WAIT);
  localparam wait_run_t WAIT_RUN_ONE = wait_run_t'(1);
  // Group vector bits (Compare groups).
  localparam int unsigned GROUP_FS = 0;
  localparam int unsigned GROUP_CB = 1;
  localparam int unsigned GROUP_IC = 2;
  localparam int unsigned GROUP_OC = 3;
  localparam int unsigned EDGE_COUNT_W = 4;
  typedef logic [EDGE_COUNT_W-1:0] edge_count_t;
  localparam edge_count_t RELEASE_EDGES = edge_count_t'(DELAY_CYCLES);
  localparam edge_count_t EDGE_ONE = edge_count_t'(1);

  // What the comparator sees of one solver, in the checker's own fields.
  typedef struct packed {
    ls_data_t code;
    logic     psen_n;
    ls_addr_t address;
    logic     in_credit;
    ls_data_t out_data;
    logic     out_valid;
    logic     fail_safe;
  } spec_obs_t;

  localparam spec_obs_t SPEC_OBS_RESET = '{
      code: SPEC_CODE_RESET,
      psen_n: SPEC_PSEN_N_RESET,
      address: SPEC_ADDRESS_RESET,
      in_credit: 1'b0,
      out_data: SPEC_DATA_RESET,
      out_valid: 1'b0,
      fail_safe: 1'b0
  };

  // The system's inputs that reach the shadow late.
  typedef struct packed {
    logic     in_valid;
    ls_data_t in_data;
    logic     out_credit;
  } spec_stream_t;

  localparam spec_stream_t SPEC_STREAM_RESET = '{
      in_valid: 1'b0,
      in_data: SPEC_DATA_RESET,
      out_credit: 1'b0
  };

`ifdef FORMAL
  // The only assumption: the block is reset first (the specification leaves
  // the state before the first reset release undefined). After that rst_ni
  // and every solver-side and system input are free.
  logic first_cycle_q = 1'b1;
  always_ff @(posedge clk_i) begin
    first_cycle_q <= 1'b0;
  end
  always_comb begin
    if (first_cycle_q) begin
      assume_reset_first : assume (!rst_ni);
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reference delay lines and the cycle count since reset release (Reset and
  // shadow reset release, Delay lines)
  // ---------------------------------------------------------------------------

  spec_obs_t    primary_now;
  spec_obs_t    spec_delayed;
  spec_stream_t stream_now;
  spec_stream_t spec_stream;

  assign primary_now = '{
          code: primary_code_i,
          psen_n: primary_psen_n_i,
          address: primary_address_i,
          in_credit: primary_in_credit_i,
          out_data: primary_out_data_i,
          out_valid: primary_out_valid_i,
          fail_safe: primary_fail_safe_i
      };
  assign stream_now = '{in_valid: in_valid_i, in_data: in_data_i, out_credit: out_credit_i};

  // In cycle c: min(c, DELAY_CYCLES). The shadow runs from the cycle in which
  // it reaches DELAY_CYCLES.
  edge_count_t released_edges_q;
  logic        shadow_running;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      released_edges_q <= '0;
    end else if (released_edges_q != RELEASE_EDGES) begin
      released_edges_q <= released_edges_q + EDGE_ONE;
    end
  end
  assign shadow_running = (released_edges_q == RELEASE_EDGES);

  if (DELAY_CYCLES == 0) begin : gen_plain
    assign spec_delayed = primary_now;
    assign spec_stream  = stream_now;
  end else begin : gen_delayed
    spec_obs_t    [DELAY_CYCLES-1:0] primary_line_q;
    spec_stream_t [DELAY_CYCLES-1:0] stream_line_q;
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        primary_line_q <= {DELAY_CYCLES{SPEC_OBS_RESET}};
        stream_line_q  <= {DELAY_CYCLES{SPEC_STREAM_RESET}};
      end else begin
        primary_line_q[0] <= primary_now;
        stream_line_q[0]  <= stream_now;
        for (int unsigned stage = 1; stage < DELAY_CYCLES; stage++) begin
          primary_line_q[stage] <= primary_line_q[stage-1];
          stream_line_q[stage]  <= stream_line_q[stage-1];
        end
      end
    end
    assign spec_delayed = primary_line_q[DELAY_CYCLES-1];
    assign spec_stream  = stream_line_q[DELAY_CYCLES-1];
  end

  // ---------------------------------------------------------------------------
  // Reference comparison (Compare groups) and trip sources (Trip sources)
  // ---------------------------------------------------------------------------

  logic both_fetch;
  logic mm_fail_safe;
  logic mm_code_bus;
  logic mm_in_credit;
  logic mm_out_channel;
  logic any_mismatch;
  logic trip_source;
  logic release_ok;
  logic expect_release;
  logic [3:0] expected_cause;

  assign both_fetch = !spec_delayed.psen_n && !shadow_psen_n_i;
  assign mm_fail_safe = (spec_delayed.fail_safe != shadow_fail_safe_i);
  assign mm_code_bus = (spec_delayed.address != shadow_address_i) ||
      (spec_delayed.psen_n != shadow_psen_n_i) || (both_fetch && (spec_delayed.code != shadow_code_i));
  assign mm_in_credit = (spec_delayed.in_credit != shadow_in_credit_i);
  assign mm_out_channel = (spec_delayed.out_valid != shadow_out_valid_i) ||
      (spec_delayed.out_data != shadow_out_data_i);
  assign any_mismatch = mm_fail_safe || mm_code_bus || mm_in_credit || mm_out_channel;
  assign trip_source = primary_fail_safe_i || any_mismatch;

  // What each lane must flag: its group's bits of the delayed primary against
  // its copy of the shadow's, with the self-test's injected bit flipped, the
  // code byte only while both operands fetch (Cycle model). A lane that stays
  // quiet where it must flag is blind, the latent fault the self-test is for;
  // group g's lane L is bit 2g + L, the order of the self-test causes.
  function automatic logic [3:0] spec_flags(input spec_obs_t primary, input spec_obs_t copy);
    logic [3:0] flags;
    flags[GROUP_FS] = (primary.fail_safe != copy.fail_safe);
    flags[GROUP_CB] = (primary.address != copy.address) || (primary.psen_n != copy.psen_n) ||
        (!primary.psen_n && !copy.psen_n && (primary.code != copy.code));
    flags[GROUP_IC] = (primary.in_credit != copy.in_credit);
    flags[GROUP_OC] = (primary.out_valid != copy.out_valid) || (primary.out_data != copy.out_data);
    return flags;
  endfunction

  spec_obs_t shadow_now;
  logic [3:0] blind_a;
  logic [3:0] blind_b;
  logic [7:0] lane_blind;
  assign shadow_now = '{
          code: shadow_code_i,
          psen_n: shadow_psen_n_i,
          address: shadow_address_i,
          in_credit: shadow_in_credit_i,
          out_data: shadow_out_data_i,
          out_valid: shadow_out_valid_i,
          fail_safe: shadow_fail_safe_i
      };
  assign blind_a = spec_flags(spec_delayed, shadow_now ^ spec_obs_t'(inject_mask_a_i)) & ~flag_a_i;
  assign blind_b = spec_flags(spec_delayed, shadow_now ^ spec_obs_t'(inject_mask_b_i)) & ~flag_b_i;
  // The bundle bit the self-test injects this cycle, in either lane: the
  // failing bit a self-test trip records (Requests, done and pass).
  logic [5:0] injected_bit;
  always_comb begin
    injected_bit = SPEC_BIT_NONE;
    for (int unsigned index = 0; index < $bits(ls_obs_t); index++) begin
      if (inject_mask_a_i[index] || inject_mask_b_i[index]) begin
        injected_bit = 6'(index);
      end
    end
  end

  for (genvar group = 0; group < 4; group++) begin : gen_lane_blind
    assign lane_blind[2*group]   = blind_a[group];
    assign lane_blind[2*group+1] = blind_b[group];
  end

  // A flit may leave next cycle only if it is the delayed primary flit, every
  // group matched, nothing tripped and the pair is not failed safe; it must
  // leave if it is valid and nothing tripped (Release rule).
  assign release_ok = spec_delayed.out_valid && !trip_source && !trip_i && !fail_safe_i;
  assign expect_release = spec_delayed.out_valid && !trip_i && !fail_safe_i;

  // The lowest value of the cycle's sources; a self-test cause when none of
  // the others is present.
  always_comb begin
    expected_cause = SPEC_CAUSE_NONE;
    if (primary_fail_safe_i) begin
      expected_cause = SPEC_CAUSE_PRI_FS;
    end else if (mm_fail_safe) begin
      expected_cause = SPEC_CAUSE_MM_FS;
    end else if (mm_code_bus) begin
      expected_cause = SPEC_CAUSE_MM_CB;
    end else if (mm_in_credit) begin
      expected_cause = SPEC_CAUSE_MM_IC;
    end else if (mm_out_channel) begin
      expected_cause = SPEC_CAUSE_MM_OC;
    end
  end

  logic cause_is_selftest;
  logic cause_is_no_fetch;
  // Every value from the first self-test cause up is one (Cause register).
  assign cause_is_selftest = (4'(cause_i) >= SPEC_CAUSE_ST_FIRST);
  assign cause_is_no_fetch = (4'(cause_i) == SPEC_CAUSE_ST_NF_A) ||
      (4'(cause_i) == SPEC_CAUSE_ST_NF_B);
  // The lane a self-test cause ST_<g>_<L> names, as a bit of lane_blind.
  logic [2:0] cause_lane;
  assign cause_lane = 3'(4'(cause_i) - SPEC_CAUSE_ST_FIRST);

  // Cycles in a row, up to the bound and this one included, in which the two
  // solvers did not both fetch: only such a run lets a code-byte step of the
  // self-test meet its bound (Fetch wait).
  wait_run_t no_fetch_run_q;
  wait_run_t no_fetch_run;
  logic      no_fetch_bound;
  assign no_fetch_run = both_fetch ? '0 :
      ((no_fetch_run_q == WAIT_RUN_FULL) ? WAIT_RUN_FULL : no_fetch_run_q + WAIT_RUN_ONE);
  assign no_fetch_bound = (no_fetch_run == WAIT_RUN_FULL);
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      no_fetch_run_q <= '0;
    end else begin
      no_fetch_run_q <= no_fetch_run;
    end
  end

  // ---------------------------------------------------------------------------
  // Past values for the one-expression forms, reset with the block.
  // ---------------------------------------------------------------------------

  logic           release_ok_prev_q;
  logic           expect_release_prev_q;
  ls_data_t       release_data_prev_q;
  ls_data_t       out_data_prev_q;
  logic           mismatch_prev_q;
  logic           primary_fail_safe_prev_q;
  logic           fail_safe_prev_q;
  logic     [3:0] cause_prev_q;
  logic           trip_prev_q;
  logic     [3:0] expected_cause_prev_q;
  logic     [5:0] selftest_bit_prev_q;
  logic           no_fetch_bound_prev_q;
  logic     [7:0] lane_blind_prev_q;
  logic     [5:0] injected_bit_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_ok_prev_q        <= 1'b0;
      expect_release_prev_q    <= 1'b0;
      release_data_prev_q      <= SPEC_DATA_RESET;
      out_data_prev_q          <= SPEC_DATA_RESET;
      mismatch_prev_q          <= 1'b0;
      primary_fail_safe_prev_q <= 1'b0;
      fail_safe_prev_q         <= 1'b0;
      cause_prev_q             <= SPEC_CAUSE_NONE;
      trip_prev_q              <= 1'b0;
      expected_cause_prev_q    <= SPEC_CAUSE_NONE;
      selftest_bit_prev_q      <= SPEC_BIT_NONE;
      no_fetch_bound_prev_q    <= 1'b0;
      lane_blind_prev_q        <= '0;
      injected_bit_prev_q      <= SPEC_BIT_NONE;
    end else begin
      release_ok_prev_q        <= release_ok;
      expect_release_prev_q    <= expect_release;
      release_data_prev_q      <= spec_delayed.out_data;
      out_data_prev_q          <= out_data_i;
      mismatch_prev_q          <= any_mismatch;
      primary_fail_safe_prev_q <= primary_fail_safe_i;
      fail_safe_prev_q         <= fail_safe_i;
      cause_prev_q             <= 4'(cause_i);
      trip_prev_q              <= trip_i;
      expected_cause_prev_q    <= expected_cause;
      selftest_bit_prev_q      <= selftest_bit_i;
      no_fetch_bound_prev_q    <= no_fetch_bound;
      lane_blind_prev_q        <= lane_blind;
      injected_bit_prev_q      <= injected_bit;
    end
  end

  // Reset seen at the edge before: the reset values must show by the second
  // edge in reset, even with rst_ni low from time 0.
  // The initial value stands for "no edge yet", in the proofs and at time 0
  // in simulation alike; the flop has no reset since it watches the reset.
  /* verilator lint_off PROCASSINIT */
  logic rst_low_prev_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  always_ff @(posedge clk_i) begin
    rst_low_prev_q <= !rst_ni;
  end
  logic held_in_reset;
  assign held_in_reset = !rst_ni && rst_low_prev_q;

  // ---------------------------------------------------------------------------
  // 1. Release: only the delayed primary flit of a cycle that matched, with
  // its data, one clock after the comparison; out_data_o holds otherwise.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_release_only_matched, !out_valid_i || release_ok_prev_q)
  `GLINT_ASSERT(sva_release_only_matched, !release_ok |=> !out_valid_i)

  `GLINT_PROVE(prove_release_every_matched, !expect_release_prev_q || out_valid_i)
  `GLINT_ASSERT(sva_release_every_matched, expect_release |=> out_valid_i)

  `GLINT_PROVE(prove_release_data, !out_valid_i || (out_data_i == release_data_prev_q))
  `GLINT_ASSERT(sva_release_data, 1'b1 |=> (!out_valid_i || (out_data_i == $past
                                  (spec_delayed.out_data))))

  `GLINT_PROVE(prove_release_data_holds, out_valid_i || (out_data_i == out_data_prev_q))
  `GLINT_ASSERT(sva_release_data_holds, 1'b1 |=> (out_valid_i || $stable(out_data_i)))

  // ---------------------------------------------------------------------------
  // 2. Trips: a difference in any compared bit, or the primary's fail-safe,
  // sets fail_safe_o one clock later (the target allows two), whatever the
  // self-test does.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_trip_mismatch, !mismatch_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_trip_mismatch, any_mismatch |=> fail_safe_i)

  `GLINT_PROVE(prove_trip_primary_fail_safe, !primary_fail_safe_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_trip_primary_fail_safe, primary_fail_safe_i |=> fail_safe_i)

  // Every trip source is seen in its own cycle.
  `GLINT_PROVE(prove_trip_sources, !trip_source || trip_i)
  `GLINT_ASSERT(sva_trip_sources, trip_source |-> trip_i)

  // ---------------------------------------------------------------------------
  // 3. Fail-safe: sticky, with a stable cause, no release and no credit.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_fail_safe_sticky, !fail_safe_prev_q || fail_safe_i)
  `GLINT_ASSERT(sva_fail_safe_sticky, fail_safe_i |=> fail_safe_i)

  `GLINT_PROVE(prove_fail_safe_cause_stable, !fail_safe_prev_q || (4'(cause_i) == cause_prev_q))
  `GLINT_ASSERT(sva_fail_safe_cause_stable, fail_safe_i |=> $stable(cause_i))

  `GLINT_PROVE(prove_fail_safe_no_release, !fail_safe_i || !out_valid_i)
  `GLINT_ASSERT(sva_fail_safe_no_release, fail_safe_i |-> !out_valid_i)

  `GLINT_PROVE(prove_fail_safe_no_credit, !fail_safe_i || !in_credit_i)
  `GLINT_ASSERT(sva_fail_safe_no_credit, fail_safe_i |-> !in_credit_i)

  // Outside fail-safe the primary's credit passes undelayed.
  `GLINT_PROVE(prove_fail_safe_credit_gate, in_credit_i == (primary_in_credit_i && !fail_safe_i))
  `GLINT_ASSERT(sva_fail_safe_credit_gate,
                1'b1 |-> (in_credit_i == (primary_in_credit_i && !fail_safe_i)))

  `GLINT_PROVE(prove_fail_safe_cause_none, fail_safe_i == (4'(cause_i) != SPEC_CAUSE_NONE))
  `GLINT_ASSERT(sva_fail_safe_cause_none,
                1'b1 |-> (fail_safe_i == (4'(cause_i) != SPEC_CAUSE_NONE)))

  // fail_safe_o rises only after a trip, and records the cause of that cycle:
  // the highest-priority real source. With none, only the self-test trips:
  // a code-byte step's fetch bound, or a step whose lane under test is blind
  // (which the benches plant by a force). A comparator without fault passes
  // every self-test step.
  `GLINT_PROVE(prove_fail_safe_needs_trip, fail_safe_prev_q || !fail_safe_i || trip_prev_q)
  `GLINT_ASSERT(sva_fail_safe_needs_trip, (!fail_safe_i && !trip_i) |=> !fail_safe_i)

  `GLINT_PROVE(
      prove_fail_safe_first_cause,
      fail_safe_prev_q || !fail_safe_i || ((expected_cause_prev_q == SPEC_CAUSE_NONE) ? (cause_is_no_fetch || (cause_is_selftest && lane_blind_prev_q[cause_lane])) : (4'(cause_i) == expected_cause_prev_q)))
  `GLINT_ASSERT(sva_fail_safe_first_cause, (!fail_safe_i && trip_source) |=> (4'(cause_i) == $past
                                           (expected_cause)))
  `GLINT_ASSERT(sva_fail_safe_selftest_cause,
                (!fail_safe_i && !trip_source && trip_i) |=> (cause_is_no_fetch || (
                cause_is_selftest && $past(lane_blind) [cause_lane])))

  `GLINT_PROVE(prove_fail_safe_no_fetch_bound,
               fail_safe_prev_q || !fail_safe_i || !cause_is_no_fetch || no_fetch_bound_prev_q)
  `GLINT_ASSERT(sva_fail_safe_no_fetch_bound, both_fetch |=> (!(fail_safe_i && !$past(fail_safe_i)
                                              && cause_is_no_fetch)) [* SPEC_FETCH_WAIT])

  // A self-test trip records the bit its step injected.
  `GLINT_PROVE(
      prove_fail_safe_bit_of_step,
      fail_safe_prev_q || !fail_safe_i || !cause_is_selftest || (selftest_bit_i == injected_bit_prev_q))
  `GLINT_ASSERT(sva_fail_safe_bit_of_step,
                (!fail_safe_i && !trip_source && trip_i) |=> (selftest_bit_i == $past(injected_bit)
                ))

  // The failing bit is shown exactly with a self-test cause, is a bundle bit,
  // and holds with the cause.
  `GLINT_PROVE(prove_fail_safe_bit_stable,
               !fail_safe_prev_q || (selftest_bit_i == selftest_bit_prev_q))
  `GLINT_ASSERT(sva_fail_safe_bit_stable, fail_safe_i |=> $stable(selftest_bit_i))

  `GLINT_PROVE(
      prove_fail_safe_bit_iff_cause,
      ((selftest_bit_i != SPEC_BIT_NONE) == cause_is_selftest) && ((selftest_bit_i == SPEC_BIT_NONE) || (selftest_bit_i <= SPEC_BIT_LAST)))
  `GLINT_ASSERT(
      sva_fail_safe_bit_iff_cause,
      1'b1 |-> (((selftest_bit_i != SPEC_BIT_NONE) == cause_is_selftest) && ((selftest_bit_i == SPEC_BIT_NONE) || (selftest_bit_i <= SPEC_BIT_LAST))))

  // ---------------------------------------------------------------------------
  // 4. Delays: the primary's wires, the shadow's reset release and inputs, and
  // the compared primary bundle, exactly DELAY_CYCLES behind.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE_ALWAYS(
      prove_delay_primary_wires,
      (primary_rst_ni == rst_ni) && (primary_in_valid_i == in_valid_i) && (primary_in_data_i == in_data_i) && (primary_out_credit_i == out_credit_i))
  `GLINT_ASSERT_ALWAYS(
      sva_delay_primary_wires,
      1'b1 |-> ((primary_rst_ni == rst_ni) && (primary_in_valid_i == in_valid_i) && (primary_in_data_i == in_data_i) && (primary_out_credit_i == out_credit_i)))

  // High at an edge exactly when rst_ni is high at it and at the D edges
  // before; low in reset.
  `GLINT_PROVE_ALWAYS(
      prove_delay_shadow_reset,
      held_in_reset ? !shadow_rst_ni : (!rst_ni || (shadow_rst_ni == shadow_running)))
  `GLINT_ASSERT_ALWAYS(sva_delay_shadow_release, rst_ni [* DELAY_CYCLES + 1] |-> shadow_rst_ni)
  `GLINT_ASSERT(sva_delay_shadow_held, !shadow_running |-> !shadow_rst_ni)
  `GLINT_ASSERT_RESET(sva_delay_shadow_in_reset, !shadow_rst_ni)

  `GLINT_PROVE(prove_delay_shadow_stream,
               {shadow_in_valid_i, shadow_in_data_i, shadow_out_credit_i} == spec_stream)
  `GLINT_PROVE(
      prove_delay_primary_bundle,
      (primary_delayed_i.code_bus.code == spec_delayed.code) && (primary_delayed_i.code_bus.psen_n == spec_delayed.psen_n) && (primary_delayed_i.code_bus.address == spec_delayed.address) && (primary_delayed_i.in_credit == spec_delayed.in_credit) && (primary_delayed_i.out_channel.data == spec_delayed.out_data) && (primary_delayed_i.out_channel.valid == spec_delayed.out_valid) && (primary_delayed_i.fail_safe == spec_delayed.fail_safe))

  // The twins read the inputs of D cycles before with $past, not the
  // checker's delay line.
  if (DELAY_CYCLES == 0) begin : gen_sva_plain
    `GLINT_ASSERT_ALWAYS(
        sva_delay_shadow_stream,
        1'b1 |-> ({shadow_in_valid_i, shadow_in_data_i, shadow_out_credit_i} == stream_now))
    `GLINT_ASSERT(sva_delay_primary_bundle, 1'b1 |-> (primary_delayed_i == ls_obs_t'(primary_now)))
  end else begin : gen_sva_delayed
    `GLINT_ASSERT(sva_delay_shadow_stream,
                  shadow_running |-> (
                  {shadow_in_valid_i, shadow_in_data_i, shadow_out_credit_i} == $past(
                      stream_now, DELAY_CYCLES
                  )))
    `GLINT_ASSERT(sva_delay_shadow_stream_start,
                  !shadow_running |-> (
                  {shadow_in_valid_i, shadow_in_data_i, shadow_out_credit_i} == SPEC_STREAM_RESET))
    `GLINT_ASSERT(
        sva_delay_primary_bundle,
        shadow_running |-> (primary_delayed_i == ls_obs_t'($past(primary_now, DELAY_CYCLES))))
    `GLINT_ASSERT(sva_delay_primary_bundle_start,
                  !shadow_running |-> (primary_delayed_i == ls_obs_t'(SPEC_OBS_RESET)))
    `GLINT_ASSERT_RESET(
        sva_delay_stream_in_reset,
        {shadow_in_valid_i, shadow_in_data_i, shadow_out_credit_i} == SPEC_STREAM_RESET)
  end

  // In reset every output of the system side is at its reset value.
  `GLINT_PROVE_ALWAYS(
      prove_delay_reset_values,
      !held_in_reset || (!out_valid_i && (out_data_i == SPEC_DATA_RESET) && !fail_safe_i && (4'(cause_i) == SPEC_CAUSE_NONE) && !selftest_done_i && !selftest_pass_i && (selftest_bit_i == SPEC_BIT_NONE)))
  `GLINT_ASSERT_RESET(
      sva_delay_reset_values,
      !out_valid_i && (out_data_i == SPEC_DATA_RESET) && !fail_safe_i && (4'(cause_i) == SPEC_CAUSE_NONE) && !selftest_done_i && !selftest_pass_i && (selftest_bit_i == SPEC_BIT_NONE))

  // Reachability of the antecedents, so that no proof above holds vacuously:
  // releases, each trip source, and a real difference in each self-test
  // state that matters (each group's step in each lane, the injected bit
  // itself, a code-byte step that waits), a no-fetch trip and a pass. The
  // simulator counts them too.
  logic mismatch_on_injected;
  logic pass_prev_q;
  assign mismatch_on_injected = |((ls_obs_t'(spec_delayed) ^ {
      shadow_code_i,
      shadow_psen_n_i,
      shadow_address_i,
      shadow_in_credit_i,
      shadow_out_data_i,
      shadow_out_valid_i,
      shadow_fail_safe_i
  }) & (inject_mask_a_i | inject_mask_b_i));
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_prev_q <= 1'b0;
    end else begin
      pass_prev_q <= selftest_pass_i;
    end
  end

  cover_release :
  cover property (@(posedge clk_i) rst_ni && shadow_running && out_valid_i);
  cover_release_burst :
  cover property (@(posedge clk_i) rst_ni && out_valid_i && release_ok_prev_q && release_ok);
  cover_trip_pri_fs :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && expected_cause == SPEC_CAUSE_PRI_FS);
  cover_trip_mm_cb_code :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && both_fetch &&
                                          (spec_delayed.code != shadow_code_i) &&
                                          (expected_cause == SPEC_CAUSE_MM_CB));
  cover_credit_in_fail_safe :
  cover property (@(posedge clk_i) rst_ni && fail_safe_i && primary_in_credit_i);
  cover_mismatch_fs_a :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_fail_safe && inject_a_i[GROUP_FS]);
  cover_mismatch_fs_b :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_fail_safe && inject_b_i[GROUP_FS]);
  cover_mismatch_cb_a :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_code_bus && inject_a_i[GROUP_CB]);
  cover_mismatch_cb_b :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_code_bus && inject_b_i[GROUP_CB]);
  cover_mismatch_ic_a :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_in_credit && inject_a_i[GROUP_IC]);
  cover_mismatch_ic_b :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_in_credit && inject_b_i[GROUP_IC]);
  cover_mismatch_oc_a :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_out_channel && inject_a_i[GROUP_OC]);
  cover_mismatch_oc_b :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mm_out_channel && inject_b_i[GROUP_OC]);
  cover_mismatch_on_injected_bit :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && mismatch_on_injected);
  cover_mismatch_while_waiting :
  cover property (@(posedge clk_i) rst_ni && !fail_safe_i && (wait_i != '0) && any_mismatch);
  cover_trip_no_fetch :
  cover property (@(posedge clk_i) rst_ni && fail_safe_i && !fail_safe_prev_q && cause_is_no_fetch);
  cover_selftest_pass :
  cover property (@(posedge clk_i) rst_ni && selftest_pass_i && !pass_prev_q);

endmodule

`undef GLINT_PROVE
`undef GLINT_PROVE_ALWAYS
`undef GLINT_ASSERT_ALWAYS
