// glint_link_monitor_checker: the key control properties of the credit-channel
// link monitor, bound into glint_link_monitor. Each is written twice: a
// one-expression assertion (prove_*) that SymbiYosys proves and concurrent
// SVA (sva_*) that the Verilator regression runs. The expectations
// come from the specification, kept in a cycle model of the checker's own.
`include "glint_assert.svh"

// One-expression form, the only one read_slang accepts. The proofs read it
// as an immediate assertion on the cycle's settled values, which lets
// k-induction close in one step; the simulator runs it as the clocked
// assertion of the same expression, sampled at the edge that ends the
// cycle, so both forms are exercised by the same tests.
`ifdef FORMAL
`define GLINT_PROVE(name, expr) \
  always_comb begin \
    if (rst_ni) begin \
      name : assert (expr); \
    end \
  end
`else
`define GLINT_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

// The same for the reset values, which hold in reset too.
`ifdef FORMAL
`define GLINT_PROVE_ALWAYS(name, expr) \
  always_comb begin \
    name : assert (expr); \
  end
`else
`define GLINT_PROVE_ALWAYS(name, expr) \
  name : assert property (@(posedge clk_i) (expr)) \
    else $error("%m: assertion %s failed", `"name`");
`endif

module glint_link_monitor_checker #(
    parameter  int unsigned CREDITS               = 4,
    parameter  int unsigned FRAME_FLITS           = 8,
    parameter  int unsigned SEQ_BITS              = 4,
    parameter  int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter  int unsigned CREDIT_TIMEOUT_CYCLES = 4096,
    // Widths of the unit state that the induction ties to the model: a count
    // of 0..max, an index of 0..depth-1 (at least one bit), a stamp of the
    // specification's W = clog2(CREDIT_TIMEOUT_CYCLES + 1) bits, an idle
    // count of 0..FLIT_TIMEOUT_CYCLES - 1.
    localparam int unsigned HELD_W                = (CREDITS < 2) ? 1 : $clog2(CREDITS + 1),
    localparam int unsigned INDEX_W               = (CREDITS < 2) ? 1 : $clog2(CREDITS),
    localparam int unsigned STAMP_W               = $clog2(CREDIT_TIMEOUT_CYCLES + 1),
    localparam int unsigned IDLE_W                = $clog2(FLIT_TIMEOUT_CYCLES),
    localparam int unsigned POSITION_W            = (FRAME_FLITS < 2) ? 1 : $clog2(FRAME_FLITS)
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    // Ports of glint_link_monitor (its outputs arrive here as inputs); of
    // PWDATA the bits that the writable registers hold.
    input logic                               ch_valid_i,
    input logic [           7:0]              ch_data_i,
    input logic                               ch_credit_i,
    input logic                               psel_i,
    input logic                               penable_i,
    input logic                               pwrite_i,
    input logic [           7:0]              paddr_i,
    input logic [           4:0]              pwdata_i,
    input logic [          31:0]              prdata_i,
    input logic                               pready_i,
    input logic                               pslverr_i,
    input logic                               alarm_i,
    // Observation points of the specification: H, the cause strobes, CYCLE.
    input logic [    HELD_W-1:0]              credits_i,
    input logic [           4:0]              error_strobes_i,
    input logic [          31:0]              cycle_i,
    // Unit state, for the induction only: the outstanding queue, the frame
    // and sequence state, the flit timer, the flit number, the counters, the
    // capture, FLAGS and MASK.
    input logic [   INDEX_W-1:0]              queue_tail_i,
    input logic [   INDEX_W-1:0]              queue_expiry_i,
    input logic [    HELD_W-1:0]              queue_armed_i,
    input logic [   CREDITS-1:0][STAMP_W-1:0] queue_stamps_i,
    input logic [POSITION_W-1:0]              frame_position_i,
    input logic                               header_seen_i,
    input logic [  SEQ_BITS-1:0]              expected_sequence_i,
    input logic [    IDLE_W-1:0]              idle_count_i,
    input logic                               idle_fired_i,
    input logic [          15:0]              flit_number_i,
    input logic [          15:0]              flit_count_i,
    input logic [          15:0]              frame_count_i,
    input logic [          15:0]              credit_count_i,
    input logic [           4:0][       15:0] error_counts_i,
    input logic                               capture_valid_i,
    input logic [           4:0]              capture_kinds_i,
    input logic [           2:0]              capture_kind_i,
    input logic [          31:0]              capture_stamp_i,
    input logic [          15:0]              capture_flit_i,
    input logic [           7:0]              capture_data_i,
    input logic [           4:0]              flags_i,
    input logic [           4:0]              mask_i
);

  // ---------------------------------------------------------------------------
  // Figures and encodings of the specification, typed in (Checks, Counters
  // and capture, Register map)
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_CHECKS = 5;
  localparam int unsigned BIT_NO_CREDIT = 0;
  localparam int unsigned BIT_OVERFLOW = 1;
  localparam int unsigned BIT_SEQUENCE = 2;
  localparam int unsigned BIT_FLIT_TIMEOUT = 3;
  localparam int unsigned BIT_CREDIT_TIMEOUT = 4;
  // The counters in the order of the register map: flits, frames, credits,
  // then one per check.
  localparam int unsigned NUM_COUNTERS = 3 + NUM_CHECKS;
  localparam int unsigned COUNTER_FLITS = 0;
  localparam int unsigned COUNTER_FRAMES = 1;
  localparam int unsigned COUNTER_CREDITS = 2;
  // The age of an outstanding flit: cycles since it was sent, held at
  // CREDIT_TIMEOUT_CYCLES + 1 once it has timed out.
  localparam int unsigned AGE_W = $clog2(CREDIT_TIMEOUT_CYCLES + 2);
  // The idle-with-credit cycles of a stretch before this cycle, held at
  // FLIT_TIMEOUT_CYCLES.
  localparam int unsigned RUN_W = $clog2(FLIT_TIMEOUT_CYCLES + 1);

  typedef logic [NUM_CHECKS-1:0] checks_t;
  typedef logic [HELD_W-1:0] held_t;
  typedef logic [AGE_W-1:0] age_t;
  typedef logic [CREDITS-1:0][AGE_W-1:0] ages_t;
  typedef logic [STAMP_W-1:0] stamp_t;
  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [RUN_W-1:0] run_t;
  typedef logic [IDLE_W-1:0] idle_t;
  typedef logic [POSITION_W-1:0] position_t;
  typedef logic [SEQ_BITS-1:0] sequence_t;
  typedef logic [15:0] count_t;
  typedef logic [NUM_COUNTERS-1:0] events_t;
  typedef logic [NUM_COUNTERS-1:0][15:0] counts_t;
  typedef logic [31:0] word_t;
  typedef logic [2:0] kind_t;
  typedef logic [7:0] address_t;

  // The first-error capture as the register map shows its fields.
  typedef struct packed {
    logic    valid;
    checks_t kinds;
    kind_t   kind;
    word_t   stamp;
    count_t  flit;
    logic [7:0] data;
  } capture_t;

  localparam held_t HELD_FULL = held_t'(CREDITS);
  localparam held_t HELD_NONE = '0;
  localparam held_t HELD_ONE = held_t'(1);
  localparam age_t AGE_ZERO = '0;
  localparam age_t AGE_ONE = age_t'(1);
  localparam age_t AGE_DEADLINE = age_t'(CREDIT_TIMEOUT_CYCLES);
  localparam age_t AGE_TIMED_OUT = age_t'(CREDIT_TIMEOUT_CYCLES + 1);
  localparam run_t RUN_ZERO = '0;
  localparam run_t RUN_ONE = run_t'(1);
  localparam run_t RUN_CAUSE = run_t'(FLIT_TIMEOUT_CYCLES - 1);
  localparam run_t RUN_LIMIT = run_t'(FLIT_TIMEOUT_CYCLES);
  localparam idle_t IDLE_LAST = idle_t'(FLIT_TIMEOUT_CYCLES - 1);
  localparam position_t POSITION_FIRST = '0;
  localparam position_t POSITION_ONE = position_t'(1);
  localparam position_t POSITION_LAST = position_t'(FRAME_FLITS - 1);
  localparam sequence_t SEQUENCE_ONE = sequence_t'(1);
  localparam count_t COUNT_ZERO = '0;
  localparam count_t COUNT_ONE = count_t'(1);
  localparam count_t COUNT_MAX = 16'hFFFF;
  localparam word_t WORD_ZERO = '0;
  localparam word_t CYCLE_ONE = 32'd1;
  localparam checks_t NO_CHECKS = '0;
  localparam checks_t MASK_RESET = 5'h1F;
  localparam capture_t CAPTURE_NONE = '0;
  localparam logic [7:0] DATA_NONE = 8'h00;

  // Register map: byte offsets, the last mapped word, ID and CONFIG.
  localparam address_t REG_ID = 8'h00;
  localparam address_t REG_CONFIG = 8'h04;
  localparam address_t REG_FLAGS = 8'h08;
  localparam address_t REG_MASK = 8'h0C;
  localparam address_t REG_CLEAR = 8'h10;
  localparam address_t REG_CREDIT_MODEL = 8'h14;
  localparam address_t REG_FLIT_COUNT = 8'h18;
  localparam address_t REG_FRAME_COUNT = 8'h1C;
  localparam address_t REG_CREDIT_COUNT = 8'h20;
  localparam address_t REG_ERR_NO_CREDIT = 8'h24;
  localparam address_t REG_ERR_OVERFLOW = 8'h28;
  localparam address_t REG_ERR_SEQUENCE = 8'h2C;
  localparam address_t REG_ERR_FLIT_TIMEOUT = 8'h30;
  localparam address_t REG_ERR_CREDIT_TIMEOUT = 8'h34;
  localparam address_t REG_CAPTURE_INFO = 8'h38;
  localparam address_t REG_CAPTURE_CYCLE = 8'h3C;
  localparam address_t REG_CAPTURE_FLIT = 8'h40;
  localparam address_t REG_CYCLE = 8'h44;
  localparam address_t REG_LAST = REG_CYCLE;
  localparam word_t ID_VALUE = 32'h4C4D_0100;
  // [4:0] CREDITS, [11:8] SEQ_BITS, [22:16] FRAME_FLITS.
  localparam word_t CONFIG_VALUE = {9'h000, 7'(FRAME_FLITS), 4'h0, 4'(SEQ_BITS), 3'h0, 5'(CREDITS)};
  localparam int unsigned CLEAR_COUNTERS_BIT = 0;
  localparam int unsigned CLEAR_CAPTURE_BIT = 1;

  // The capture's kind: the lowest bit of the kind set (Same-cycle errors).
  function automatic kind_t lowest_kind(input checks_t checks);
    kind_t kind;
    if (checks[BIT_NO_CREDIT]) begin
      kind = kind_t'(BIT_NO_CREDIT);
    end else if (checks[BIT_OVERFLOW]) begin
      kind = kind_t'(BIT_OVERFLOW);
    end else if (checks[BIT_SEQUENCE]) begin
      kind = kind_t'(BIT_SEQUENCE);
    end else if (checks[BIT_FLIT_TIMEOUT]) begin
      kind = kind_t'(BIT_FLIT_TIMEOUT);
    end else begin
      kind = kind_t'(BIT_CREDIT_TIMEOUT);
    end
    return kind;
  endfunction

  // A counter that saturates at FFFFh (Counters and capture).
  function automatic count_t saturating_step(input count_t count, input logic event_now);
    return (event_now && (count != COUNT_MAX)) ? count + COUNT_ONE : count;
  endfunction

`ifdef FORMAL
  // The only assumption. The specification numbers cycles from the first
  // reset release and leaves the state before it undefined: resetting the
  // block is the integrator's duty. After that first cycle rst_ni is free (a
  // reset is legal in any cycle), and so are the three channel wires and
  // every APB input: any sender, any receiver and any master, the broken
  // ones among them.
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
  // The credit model (Checks): H, taken and returned, the no-credit and
  // overflow causes
  // ---------------------------------------------------------------------------

  held_t held_q;
  held_t held_d;
  held_t outstanding;
  logic  has_credit;
  logic  all_held;
  logic  spec_taken;
  logic  spec_returned;
  logic  cause_no_credit;
  logic  cause_overflow;

  assign has_credit = (held_q != HELD_NONE);
  assign all_held = (held_q == HELD_FULL);
  assign spec_taken = ch_valid_i && has_credit;
  assign spec_returned = ch_credit_i && !all_held;
  assign cause_no_credit = ch_valid_i && !has_credit;
  assign cause_overflow = ch_credit_i && all_held;
  assign outstanding = HELD_FULL - held_q;
  assign held_d          = held_q - (spec_taken ? HELD_ONE : HELD_NONE) +
      (spec_returned ? HELD_ONE : HELD_NONE);

  // ---------------------------------------------------------------------------
  // The outstanding flits, each with its age (Credit timeout), kept in a ring
  // of CREDITS slots from the oldest one, the head: a flit goes into the slot
  // after the youngest, a returned credit takes off the head. A flit times
  // out when its age reaches CREDIT_TIMEOUT_CYCLES with no credit back in
  // that cycle; its age then stays at CREDIT_TIMEOUT_CYCLES + 1.
  // ---------------------------------------------------------------------------

  // A slot some steps after another, modulo CREDITS; one bit wider than an
  // index, so that the sum cannot wrap.
  typedef logic [INDEX_W:0] ring_t;

  function automatic ring_t ring_after(input index_t base, input ring_t steps);
    ring_t sum;
    sum = ring_t'(base) + steps;
    return (32'(sum) >= CREDITS) ? sum - ring_t'(CREDITS) : sum;
  endfunction

  // How many steps a slot lies after the head.
  function automatic ring_t ring_distance(input index_t head, input int unsigned slot);
    return (slot >= 32'(head)) ? ring_t'(slot - 32'(head)) : ring_t'(slot + CREDITS - 32'(head));
  endfunction

  index_t               head_q;
  index_t               head_d;
  ages_t                age_q;
  ages_t                age_d;
  ring_t  [CREDITS-1:0] slot_distance;
  logic   [CREDITS-1:0] slot_live;
  logic   [CREDITS-1:0] slot_armed;
  logic   [CREDITS-1:0] slot_leaves;
  age_t                 head_age;
  logic                 cause_credit_timeout;
  // The timed-out flits are the oldest ones (a flit times out before any
  // flit sent after it): the model counts them, so that each slot's state is
  // a matter of its distance from the head.
  held_t                timed_out_q;
  held_t                timed_out_d;
  held_t                model_armed;
  logic                 queue_consistent;

  always_comb begin
    cause_credit_timeout = 1'b0;
    head_age             = AGE_ZERO;
    for (int unsigned slot = 0; slot < CREDITS; slot++) begin
      slot_distance[slot] = ring_distance(head_q, slot);
      slot_live[slot]     = (32'(slot_distance[slot]) < 32'(outstanding));
      slot_armed[slot]    = slot_live[slot] && (age_q[slot] != AGE_TIMED_OUT);
      // A returned credit belongs to the oldest flit only.
      slot_leaves[slot]   = slot_live[slot] && spec_returned && (slot_distance[slot] == '0);
      // A credit in the deadline cycle itself is in time.
      if (slot_live[slot] && (age_q[slot] == AGE_DEADLINE) && !slot_leaves[slot]) begin
        cause_credit_timeout = 1'b1;
      end
      if (slot_live[slot] && (slot_distance[slot] == '0)) begin
        head_age = age_q[slot];
      end
    end
  end

  assign model_armed = outstanding - timed_out_q;
  // A timeout adds one; a credit taking off a timed-out head removes one.
  assign timed_out_d = timed_out_q + (cause_credit_timeout ? HELD_ONE : HELD_NONE) -
      ((spec_returned && (timed_out_q != HELD_NONE)) ? HELD_ONE : HELD_NONE);
  assign head_d = spec_returned ? index_t'(ring_after(head_q, ring_t'(1))) : head_q;

  always_comb begin
    for (int unsigned slot = 0; slot < CREDITS; slot++) begin
      age_d[slot] = AGE_ZERO;
      if (slot_live[slot] && !slot_leaves[slot]) begin
        age_d[slot] = (age_q[slot] == AGE_TIMED_OUT) ? AGE_TIMED_OUT : age_q[slot] + AGE_ONE;
      end else if (spec_taken && (32'(slot_distance[slot]) == 32'(outstanding))) begin
        age_d[slot] = AGE_ONE;
      end
    end
  end

  // A range that fills the width of H has no value above it.
  logic model_held_in_range;
  if ((1 << HELD_W) == CREDITS + 1) begin : g_model_held_full
    assign model_held_in_range = 1'b1;
  end else begin : g_model_held_part
    assign model_held_in_range = (held_q <= HELD_FULL);
  end

  // The model's own invariant: H within 0..CREDITS, the head within the
  // ring, every outstanding flit of age 1..CREDIT_TIMEOUT_CYCLES + 1, timed
  // out exactly when among the oldest timed_out_q, the ages falling from the
  // head on (two flits never share a cycle), the free slots 0; so an armed
  // flit at its deadline is the oldest armed one.
  always_comb begin
    queue_consistent = model_held_in_range && (32'(head_q) < CREDITS) &&
        (32'(timed_out_q) <= 32'(outstanding));
    for (int unsigned slot = 0; slot < CREDITS; slot++) begin
      if (slot_live[slot]) begin
        queue_consistent = queue_consistent && (age_q[slot] != AGE_ZERO) &&
            (32'(age_q[slot]) <= 32'(AGE_TIMED_OUT)) &&
            ((age_q[slot] == AGE_TIMED_OUT) == (32'(slot_distance[slot]) < 32'(timed_out_q))) &&
            (!(slot_armed[slot] && (age_q[slot] == AGE_DEADLINE)) ||
             (32'(slot_distance[slot]) == 32'(timed_out_q)));
        if (32'(slot_distance[slot]) + 1 < 32'(outstanding)) begin
          queue_consistent = queue_consistent &&
              ((age_q[slot] > age_q[(slot+1)%CREDITS]) || (age_q[slot] == AGE_TIMED_OUT));
        end
      end else begin
        queue_consistent = queue_consistent && (age_q[slot] == AGE_ZERO);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Frame position and sequence (Sequence)
  // ---------------------------------------------------------------------------

  position_t position_q;
  position_t position_d;
  logic      header_seen_q;
  sequence_t expected_q;
  sequence_t received;
  logic      spec_header;
  logic      cause_sequence;

  assign received       = ch_data_i[SEQ_BITS-1:0];
  assign spec_header    = ch_valid_i && (position_q == POSITION_FIRST);
  assign cause_sequence = spec_header && header_seen_q && (received != expected_q);

  always_comb begin
    position_d = position_q;
    if (ch_valid_i) begin
      position_d = (position_q == POSITION_LAST) ? POSITION_FIRST : position_q + POSITION_ONE;
    end
  end

  // ---------------------------------------------------------------------------
  // Flit timeout (Flit timeout): the idle-with-credit cycles of the stretch
  // so far, held at FLIT_TIMEOUT_CYCLES, so that a stretch errs once.
  // ---------------------------------------------------------------------------

  run_t idle_run_q;
  run_t idle_run_d;
  logic spec_idle;
  logic cause_flit_timeout;

  assign spec_idle = has_credit && !ch_valid_i;
  assign cause_flit_timeout = spec_idle && (idle_run_q == RUN_CAUSE);
  assign idle_run_d         = !spec_idle ? RUN_ZERO :
      ((idle_run_q == RUN_LIMIT) ? RUN_LIMIT : idle_run_q + RUN_ONE);

  checks_t spec_causes;
  logic    any_cause;
  logic    credit_timeout_seen;

  // The proofs of the flags, counters, capture and APB on the 16-credit
  // build take the design's credit-timeout strobe as the cause, so that they
  // need no lemma on its 16-flit queue; the timeout group proves that strobe
  // against the model on the same build.
`ifdef GLINT_LINK_CREDIT_TIMEOUT_GIVEN
  assign credit_timeout_seen = error_strobes_i[BIT_CREDIT_TIMEOUT];
`else
  assign credit_timeout_seen = cause_credit_timeout;
`endif

  assign spec_causes = {
    credit_timeout_seen, cause_flit_timeout, cause_sequence, cause_overflow, cause_no_credit
  };
  assign any_cause = (spec_causes != NO_CHECKS);

  // ---------------------------------------------------------------------------
  // Host writes (Register map, Clears and their races): a write acts at the
  // end of its setup cycle, on an aligned word that the map marks writable.
  // ---------------------------------------------------------------------------

  logic    setup;
  logic    aligned;
  logic    mapped;
  logic    writable;
  logic    spec_error;
  logic    write_accepted;
  checks_t spec_w1c;
  logic    mask_write;
  logic    spec_clear_counters;
  logic    spec_clear_capture;

  assign setup = psel_i && !penable_i;
  assign aligned = (paddr_i[1:0] == 2'b00);
  assign mapped = aligned && (paddr_i <= REG_LAST);
  assign writable = (paddr_i == REG_FLAGS) || (paddr_i == REG_MASK) || (paddr_i == REG_CLEAR);
  // Misaligned, outside the map, or a write to a read-only word.
  assign spec_error = !mapped || (pwrite_i && !writable);
  assign write_accepted = setup && pwrite_i && writable;
  assign spec_w1c = (write_accepted && (paddr_i == REG_FLAGS)) ? pwdata_i : NO_CHECKS;
  assign mask_write = write_accepted && (paddr_i == REG_MASK);
  assign spec_clear_counters = write_accepted && (paddr_i == REG_CLEAR) &&
      pwdata_i[CLEAR_COUNTERS_BIT];
  assign spec_clear_capture = write_accepted && (paddr_i == REG_CLEAR) &&
      pwdata_i[CLEAR_CAPTURE_BIT];

  // ---------------------------------------------------------------------------
  // Flags, mask, counters, the time base and the capture (Counters and
  // capture, Clears and their races, alarm_o)
  // ---------------------------------------------------------------------------

  checks_t  flags_q;
  checks_t  flags_d;
  checks_t  mask_q;
  checks_t  mask_d;
  word_t    cycle_q;
  count_t   flit_number_q;
  counts_t  count_q;
  counts_t  count_d;
  events_t  count_events;
  capture_t capture_q;
  capture_t capture_d;
  capture_t capture_new;
  logic     capture_load;

  // A new event wins over a clear in the same cycle.
  assign flags_d = (flags_q & ~spec_w1c) | spec_causes;
  assign mask_d = mask_write ? pwdata_i : mask_q;

  assign count_events = {spec_causes, ch_credit_i, spec_header, ch_valid_i};

  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      if (spec_clear_counters) begin
        count_d[counter] = count_events[counter] ? COUNT_ONE : COUNT_ZERO;
      end else begin
        count_d[counter] = saturating_step(count_q[counter], count_events[counter]);
      end
    end
  end

  assign capture_new = '{
          valid: 1'b1,
          kinds: spec_causes,
          kind: lowest_kind(spec_causes),
          stamp: cycle_q,
          flit: flit_number_q,
          data: ch_valid_i ? ch_data_i : DATA_NONE
      };
  assign capture_load = any_cause && (!capture_q.valid || spec_clear_capture);

  always_comb begin
    capture_d = capture_q;
    if (capture_load) begin
      capture_d = capture_new;
    end else if (spec_clear_capture) begin
      capture_d = CAPTURE_NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // The registers as a read shows them, and the adapter's answer (Register
  // map; glint_apb_slave, Transfer): PREADY and PSLVERR the cycle after the
  // setup cycle, PRDATA loaded at its end and held until the next one.
  // ---------------------------------------------------------------------------

  word_t spec_register;
  word_t read_answer;

  always_comb begin
    case (paddr_i)
      REG_ID:                 spec_register = ID_VALUE;
      REG_CONFIG:             spec_register = CONFIG_VALUE;
      REG_FLAGS:              spec_register = {27'h0, flags_q};
      REG_MASK:               spec_register = {27'h0, mask_q};
      REG_CREDIT_MODEL:       spec_register = {19'h0, 5'(outstanding), 3'h0, 5'(held_q)};
      REG_FLIT_COUNT:         spec_register = {16'h0, count_q[COUNTER_FLITS]};
      REG_FRAME_COUNT:        spec_register = {16'h0, count_q[COUNTER_FRAMES]};
      REG_CREDIT_COUNT:       spec_register = {16'h0, count_q[COUNTER_CREDITS]};
      REG_ERR_NO_CREDIT:      spec_register = {16'h0, count_q[3+BIT_NO_CREDIT]};
      REG_ERR_OVERFLOW:       spec_register = {16'h0, count_q[3+BIT_OVERFLOW]};
      REG_ERR_SEQUENCE:       spec_register = {16'h0, count_q[3+BIT_SEQUENCE]};
      REG_ERR_FLIT_TIMEOUT:   spec_register = {16'h0, count_q[3+BIT_FLIT_TIMEOUT]};
      REG_ERR_CREDIT_TIMEOUT: spec_register = {16'h0, count_q[3+BIT_CREDIT_TIMEOUT]};
      REG_CAPTURE_INFO: begin
        spec_register = {
          capture_q.valid, 10'h0, capture_q.kinds, 5'h0, capture_q.kind, capture_q.data
        };
      end
      REG_CAPTURE_CYCLE:      spec_register = capture_q.stamp;
      REG_CAPTURE_FLIT:       spec_register = {16'h0, capture_q.flit};
      REG_CYCLE:              spec_register = cycle_q;
      // CLEAR reads 0; the rest is refused.
      default:                spec_register = WORD_ZERO;
    endcase
  end

  // A read without error returns the register, anything else zero.
  assign read_answer = (!pwrite_i && !spec_error) ? spec_register : WORD_ZERO;

  // ---------------------------------------------------------------------------
  // Trackers of the timeouts' direct statements: no flit since reset and the
  // cycles since it (a sender that never starts), and the age of the first
  // flit after reset while no credit has come back since.
  // ---------------------------------------------------------------------------

  logic no_flit_q;
  run_t since_reset_q;
  logic first_waiting_q;
  age_t first_age_q;
  age_t first_age_d;
  logic first_waiting_d;

  // The first flit after reset is always taken (H = CREDITS); a credit in
  // its own cycle finds H = CREDITS and takes nothing off.
  assign first_waiting_d = no_flit_q ? ch_valid_i : (first_waiting_q && !ch_credit_i);

  assign first_age_d = no_flit_q ? AGE_ONE :
      ((first_age_q == AGE_TIMED_OUT) ? AGE_TIMED_OUT : first_age_q + AGE_ONE);

  // ---------------------------------------------------------------------------
  // The model's state and the previous cycle's values that the
  // one-expression forms compare with (the twins use $past instead).
  // ---------------------------------------------------------------------------

  capture_t capture_seen;
  counts_t  counts_seen;
  held_t    credits_next_seen;
  counts_t  counts_next_seen;
  capture_t capture_next_quiet;
  events_t  at_max_seen;
  counts_t  clear_result;

  assign capture_seen = '{
          valid: capture_valid_i,
          kinds: capture_kinds_i,
          kind: capture_kind_i,
          stamp: capture_stamp_i,
          flit: capture_flit_i,
          data: capture_data_i
      };
  assign counts_seen = {error_counts_i, credit_count_i, frame_count_i, flit_count_i};
  // H's step from the value the design shows (Checks).
  assign credits_next_seen = credits_i -
      ((ch_valid_i && (credits_i != HELD_NONE)) ? HELD_ONE : HELD_NONE) +
      ((ch_credit_i && (credits_i != HELD_FULL)) ? HELD_ONE : HELD_NONE);

  // What the channel alone makes of the host-visible state: the counters
  // step, an invalid capture loads on an error, a valid one holds.
  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      counts_next_seen[counter] = saturating_step(counts_seen[counter], count_events[counter]);
    end
  end
  assign capture_next_quiet = (!capture_seen.valid && any_cause) ? capture_new : capture_seen;

  // The counters the design shows at FFFFh, and what a clear leaves: 1 for
  // an event of its cycle, 0 for the others.
  always_comb begin
    for (int unsigned counter = 0; counter < NUM_COUNTERS; counter++) begin
      at_max_seen[counter]  = (counts_seen[counter] == COUNT_MAX);
      clear_result[counter] = count_events[counter] ? COUNT_ONE : COUNT_ZERO;
    end
  end

  logic     live_prev_q;
  held_t    credits_next_prev_q;
  checks_t  causes_prev_q;
  checks_t  flags_prev_q;
  checks_t  mask_prev_q;
  checks_t  w1c_prev_q;
  logic     quiet_prev_q;
  counts_t  clear_result_prev_q;
  logic     clear_counters_prev_q;
  counts_t  counts_next_prev_q;
  capture_t capture_prev_q;
  capture_t capture_new_prev_q;
  capture_t capture_quiet_prev_q;
  logic     capture_load_prev_q;
  logic     clear_capture_prev_q;
  logic     any_cause_prev_q;
  word_t    cycle_prev_q;
  count_t   flit_number_prev_q;
  logic     valid_prev_q;
  logic     setup_prev_q;
  logic     error_prev_q;
  word_t    answer_prev_q;
  word_t    prdata_prev_q;
  events_t  at_max_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q                <= HELD_FULL;
      head_q                <= '0;
      timed_out_q           <= HELD_NONE;
      age_q                 <= '0;
      position_q            <= POSITION_FIRST;
      header_seen_q         <= 1'b0;
      expected_q            <= '0;
      idle_run_q            <= RUN_ZERO;
      flags_q               <= NO_CHECKS;
      mask_q                <= MASK_RESET;
      cycle_q               <= WORD_ZERO;
      flit_number_q         <= COUNT_ZERO;
      count_q               <= '0;
      capture_q             <= CAPTURE_NONE;
      no_flit_q             <= 1'b1;
      since_reset_q         <= RUN_ZERO;
      first_waiting_q       <= 1'b0;
      first_age_q           <= AGE_ZERO;
      live_prev_q           <= 1'b0;
      credits_next_prev_q   <= HELD_FULL;
      causes_prev_q         <= NO_CHECKS;
      flags_prev_q          <= NO_CHECKS;
      mask_prev_q           <= MASK_RESET;
      w1c_prev_q            <= NO_CHECKS;
      quiet_prev_q          <= 1'b1;
      clear_result_prev_q   <= '0;
      clear_counters_prev_q <= 1'b0;
      counts_next_prev_q    <= '0;
      capture_prev_q        <= CAPTURE_NONE;
      capture_new_prev_q    <= CAPTURE_NONE;
      capture_quiet_prev_q  <= CAPTURE_NONE;
      capture_load_prev_q   <= 1'b0;
      clear_capture_prev_q  <= 1'b0;
      any_cause_prev_q      <= 1'b0;
      cycle_prev_q          <= WORD_ZERO;
      flit_number_prev_q    <= COUNT_ZERO;
      valid_prev_q          <= 1'b0;
      setup_prev_q          <= 1'b0;
      error_prev_q          <= 1'b0;
      answer_prev_q         <= WORD_ZERO;
      prdata_prev_q         <= WORD_ZERO;
      at_max_prev_q         <= '0;
    end else begin
      held_q <= held_d;
      head_q <= head_d;
      timed_out_q <= timed_out_d;
      age_q <= age_d;
      position_q <= position_d;
      header_seen_q <= header_seen_q || spec_header;
      expected_q <= spec_header ? received + SEQUENCE_ONE : expected_q;
      idle_run_q <= idle_run_d;
      flags_q <= flags_d;
      mask_q <= mask_d;
      cycle_q <= cycle_q + CYCLE_ONE;
      flit_number_q <= ch_valid_i ? flit_number_q + COUNT_ONE : flit_number_q;
      count_q <= count_d;
      capture_q <= capture_d;
      no_flit_q <= no_flit_q && !ch_valid_i;
      since_reset_q <= (since_reset_q == RUN_LIMIT) ? RUN_LIMIT : since_reset_q + RUN_ONE;
      first_waiting_q <= first_waiting_d;
      first_age_q <= first_age_d;
      live_prev_q <= 1'b1;
      credits_next_prev_q <= credits_next_seen;
      causes_prev_q <= spec_causes;
      flags_prev_q <= flags_i;
      mask_prev_q <= mask_i;
      w1c_prev_q <= spec_w1c;
      quiet_prev_q <= !write_accepted;
      clear_result_prev_q <= clear_result;
      clear_counters_prev_q <= spec_clear_counters;
      counts_next_prev_q <= counts_next_seen;
      capture_prev_q <= capture_seen;
      capture_new_prev_q <= capture_new;
      capture_quiet_prev_q <= capture_next_quiet;
      capture_load_prev_q <= capture_load;
      clear_capture_prev_q <= spec_clear_capture;
      any_cause_prev_q <= any_cause;
      cycle_prev_q <= cycle_i;
      flit_number_prev_q <= flit_number_i;
      valid_prev_q <= ch_valid_i;
      setup_prev_q <= setup;
      error_prev_q <= setup && spec_error;
      answer_prev_q <= read_answer;
      prdata_prev_q <= prdata_i;
      at_max_prev_q <= at_max_seen;
    end
  end

  // ---------------------------------------------------------------------------
  // The model's own invariants, which every group's induction uses: the
  // queue, the timer and the frame in range, the trackers consistent with
  // the model, an invalid capture all 0 and a valid one with its kind.
  // ---------------------------------------------------------------------------

  logic  timer_consistent;
  logic  frame_consistent;
  logic  tracker_consistent;
  logic  capture_consistent;
  logic  capture_kind_right;
  kind_t capture_lowest;

  assign timer_consistent = (32'(idle_run_q) <= 32'(RUN_LIMIT)) &&
      (32'(since_reset_q) <= 32'(RUN_LIMIT));
  assign frame_consistent = (32'(position_q) <= 32'(POSITION_LAST));
  // With no flit since reset every cycle so far was idle with all credits
  // held; while the first flit waits it is the oldest outstanding one.
  assign tracker_consistent = (!no_flit_q || ((held_q == HELD_FULL) &&
      (idle_run_q == since_reset_q) && !first_waiting_q)) && (!first_waiting_q ||
      ((outstanding != HELD_NONE) && (head_age == first_age_q)));
  assign capture_lowest = lowest_kind(capture_q.kinds);
  assign capture_kind_right = (capture_q.kinds != NO_CHECKS) && (capture_q.kind == capture_lowest);
  assign capture_consistent = capture_q.valid ? capture_kind_right : (capture_q == CAPTURE_NONE);

  `GLINT_PROVE(prove_model_queue, queue_consistent)
  `GLINT_ASSERT(sva_model_queue, 1'b1 |-> queue_consistent)

  `GLINT_PROVE(prove_model_counts, timer_consistent && frame_consistent && tracker_consistent)
  `GLINT_ASSERT(sva_model_counts,
                1'b1 |-> (timer_consistent && frame_consistent && tracker_consistent))

  `GLINT_PROVE(prove_model_capture, capture_consistent)
  `GLINT_ASSERT(sva_model_capture, 1'b1 |-> capture_consistent)

  // ---------------------------------------------------------------------------
  // Ties of the unit state to the model, for the induction of every group
  // (proved in every task). The queue follows the specification's
  // implementation note, slot by slot with the model's ring: the expiry
  // pointer past the timed-out flits at the head, the tail past the youngest
  // flit, and every armed flit (outstanding, not timed out) with its send
  // stamp from CYCLE's low W bits; the flit timer counts the stretch up to
  // FLIT_TIMEOUT_CYCLES - 1 and then holds with its fired bit.
  // ---------------------------------------------------------------------------

  logic queue_tied;
  logic timer_tied;

  always_comb begin
    queue_tied = (queue_armed_i == model_armed) &&
        (ring_t'(queue_expiry_i) == ring_after(head_q, ring_t'(timed_out_q))) &&
        (ring_t'(queue_tail_i) == ring_after(head_q, ring_t'(outstanding)));
    for (int unsigned slot = 0; slot < CREDITS; slot++) begin
      if (slot_armed[slot]) begin
        queue_tied = queue_tied &&
            (queue_stamps_i[slot] == stamp_t'(cycle_q) - stamp_t'(age_q[slot]));
      end
    end
  end

  assign timer_tied = (idle_run_q == RUN_LIMIT) ? ((idle_count_i == IDLE_LAST) && idle_fired_i) :
      ((32'(idle_count_i) == 32'(idle_run_q)) && !idle_fired_i);

  `GLINT_PROVE(prove_tie_held, credits_i == held_q)
  `GLINT_ASSERT(sva_tie_held, 1'b1 |-> (credits_i == held_q))

  `GLINT_PROVE(prove_tie_queue, queue_tied)
  `GLINT_ASSERT(sva_tie_queue, 1'b1 |-> queue_tied)

  `GLINT_PROVE(
      prove_tie_sequence,
      (frame_position_i == position_q) && (header_seen_i == header_seen_q) && (expected_sequence_i == expected_q))
  `GLINT_ASSERT(
      sva_tie_sequence,
      1'b1 |-> ((frame_position_i == position_q) && (header_seen_i == header_seen_q) && (expected_sequence_i == expected_q)))

  `GLINT_PROVE(prove_tie_timer, timer_tied)
  `GLINT_ASSERT(sva_tie_timer, 1'b1 |-> timer_tied)

  `GLINT_PROVE(prove_tie_time, (cycle_i == cycle_q) && (flit_number_i == flit_number_q))
  `GLINT_ASSERT(sva_tie_time, 1'b1 |-> ((cycle_i == cycle_q) && (flit_number_i == flit_number_q)))

  `GLINT_PROVE(prove_tie_counters, counts_seen == count_q)
  `GLINT_ASSERT(sva_tie_counters, 1'b1 |-> (counts_seen == count_q))

  `GLINT_PROVE(prove_tie_capture, capture_seen == capture_q)
  `GLINT_ASSERT(sva_tie_capture, 1'b1 |-> (capture_seen == capture_q))

  `GLINT_PROVE(prove_tie_registers, (flags_i == flags_q) && (mask_i == mask_q))
  `GLINT_ASSERT(sva_tie_registers, 1'b1 |-> ((flags_i == flags_q) && (mask_i == mask_q)))

  // ---------------------------------------------------------------------------
  // 1. Credit model and its checks: H never above CREDITS (nor below 0, by
  // its width), CREDITS in cycle 0, minus one per taken flit and plus one per
  // returned credit from the value the design shows; the no-credit and
  // overflow strobes exactly in their cause cycle, from the H the design
  // shows (Checks).
  // ---------------------------------------------------------------------------

  // A range that fills the width of H has no value above it.
  logic credits_in_range;
  if ((1 << HELD_W) == CREDITS + 1) begin : g_held_full
    assign credits_in_range = 1'b1;
  end else begin : g_held_part
    assign credits_in_range = (credits_i <= HELD_FULL);
  end

  `GLINT_PROVE(prove_credit_range, credits_in_range)
  `GLINT_ASSERT(sva_credit_range, 1'b1 |-> credits_in_range)

  `GLINT_PROVE(prove_credit_start, live_prev_q || (credits_i == HELD_FULL))
  `GLINT_ASSERT(sva_credit_start, !$past(rst_ni) |-> (credits_i == HELD_FULL))

  `GLINT_PROVE(prove_credit_step, !live_prev_q || (credits_i == credits_next_prev_q))
  `GLINT_ASSERT(sva_credit_step, 1'b1 |=> (credits_i == $past(credits_next_seen)))

  `GLINT_PROVE(prove_credit_no_credit,
               error_strobes_i[BIT_NO_CREDIT] == (ch_valid_i && (credits_i == HELD_NONE)))
  `GLINT_ASSERT(
      sva_credit_no_credit,
      1'b1 |-> (error_strobes_i[BIT_NO_CREDIT] == (ch_valid_i && (credits_i == HELD_NONE))))

  `GLINT_PROVE(prove_credit_overflow,
               error_strobes_i[BIT_OVERFLOW] == (ch_credit_i && (credits_i == HELD_FULL)))
  `GLINT_ASSERT(
      sva_credit_overflow,
      1'b1 |-> (error_strobes_i[BIT_OVERFLOW] == (ch_credit_i && (credits_i == HELD_FULL))))

  // ---------------------------------------------------------------------------
  // 2. Sequence: the strobe exactly on a header, after the first one since
  // reset, whose number is not the previous header's plus one; the model
  // resynchronizes on every header (Sequence).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_sequence_strobe, error_strobes_i[BIT_SEQUENCE] == cause_sequence)
  `GLINT_ASSERT(sva_sequence_strobe, 1'b1 |-> (error_strobes_i[BIT_SEQUENCE] == cause_sequence))

  `GLINT_PROVE(prove_sequence_first_header,
               !(spec_header && !header_seen_q) || !error_strobes_i[BIT_SEQUENCE])
  `GLINT_ASSERT(sva_sequence_first_header,
                (spec_header && !header_seen_q) |-> !error_strobes_i[BIT_SEQUENCE])

  // ---------------------------------------------------------------------------
  // 3. Timeouts at their exact cycle: the flit timeout on the
  // FLIT_TIMEOUT_CYCLES-th idle-with-credit cycle of a stretch, once per
  // stretch; the credit timeout when an outstanding flit reaches
  // CREDIT_TIMEOUT_CYCLES cycles without its credit, a credit in that very
  // cycle being in time. Stated on the model, and directly: a sender that
  // never starts trips in cycle FLIT_TIMEOUT_CYCLES - 1, and the first flit
  // after reset, with no credit back, times out exactly
  // CREDIT_TIMEOUT_CYCLES cycles after it was sent.
  // ---------------------------------------------------------------------------

  // The first flit waits and has not reached its deadline yet: no younger
  // flit can be due before it.
  logic first_due;
  assign first_due = first_waiting_q && (32'(first_age_q) <= 32'(AGE_DEADLINE));

  `GLINT_PROVE(prove_timeout_flit, error_strobes_i[BIT_FLIT_TIMEOUT] == cause_flit_timeout)
  `GLINT_ASSERT(sva_timeout_flit,
                1'b1 |-> (error_strobes_i[BIT_FLIT_TIMEOUT] == cause_flit_timeout))

  `GLINT_PROVE(prove_timeout_credit, error_strobes_i[BIT_CREDIT_TIMEOUT] == cause_credit_timeout)
  `GLINT_ASSERT(sva_timeout_credit,
                1'b1 |-> (error_strobes_i[BIT_CREDIT_TIMEOUT] == cause_credit_timeout))

  `GLINT_PROVE(
      prove_timeout_flit_never_started,
      !no_flit_q || (error_strobes_i[BIT_FLIT_TIMEOUT] == (!ch_valid_i && (since_reset_q == RUN_CAUSE))))
  `GLINT_ASSERT(
      sva_timeout_flit_never_started,
      no_flit_q |-> (error_strobes_i[BIT_FLIT_TIMEOUT] == (!ch_valid_i && (since_reset_q == RUN_CAUSE))))

  `GLINT_PROVE(
      prove_timeout_credit_first,
      !first_due || (error_strobes_i[BIT_CREDIT_TIMEOUT] == ((first_age_q == AGE_DEADLINE) && !ch_credit_i)))
  `GLINT_ASSERT(
      sva_timeout_credit_first,
      first_due |-> (error_strobes_i[BIT_CREDIT_TIMEOUT] == ((first_age_q == AGE_DEADLINE) && !ch_credit_i)))

  // ---------------------------------------------------------------------------
  // 4. Flags and alarm_o: every cause sets its flag in the next cycle, a
  // W1C write in the same cycle notwithstanding; a flag rises only by its
  // cause and falls only by a W1C write of its bit with no cause; alarm_o is
  // the OR of FLAGS AND MASK as they are, from a flop, so it follows a cause
  // or a clear one cycle after (Clears and their races, alarm_o).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_flags_set_by_cause, (causes_prev_q & ~flags_i) == NO_CHECKS)
  `GLINT_ASSERT(sva_flags_set_by_cause, 1'b1 |=> (($past(spec_causes) & ~flags_i) == NO_CHECKS))

  `GLINT_PROVE(prove_flags_rise_by_cause, (flags_i & ~flags_prev_q & ~causes_prev_q) == NO_CHECKS)
  `GLINT_ASSERT(sva_flags_rise_by_cause, 1'b1 |=> ((flags_i & ~$past(flags_i) & ~$past(spec_causes)
                                         ) == NO_CHECKS))

  `GLINT_PROVE(prove_flags_fall_by_w1c,
               (flags_prev_q & ~flags_i & ~(w1c_prev_q & ~causes_prev_q)) == NO_CHECKS)
  `GLINT_ASSERT(sva_flags_fall_by_w1c, 1'b1 |=> (($past(flags_i) & ~flags_i & ~($past(spec_w1c)
                                       & ~$past(spec_causes))) == NO_CHECKS))

  `GLINT_PROVE(prove_flags_w1c_clears, (flags_i & w1c_prev_q & ~causes_prev_q) == NO_CHECKS)
  `GLINT_ASSERT(sva_flags_w1c_clears, (spec_w1c != NO_CHECKS) |=> ((flags_i & $past
                                      (spec_w1c & ~spec_causes)) == NO_CHECKS))

  `GLINT_PROVE(prove_flags_alarm, alarm_i == ((flags_q & mask_q) != NO_CHECKS))
  `GLINT_ASSERT(sva_flags_alarm, 1'b1 |-> (alarm_i == ((flags_q & mask_q) != NO_CHECKS)))

  `GLINT_PROVE(prove_flags_alarm_registers, alarm_i == ((flags_i & mask_i) != NO_CHECKS))
  `GLINT_ASSERT(sva_flags_alarm_registers, 1'b1 |-> (alarm_i == ((flags_i & mask_i) != NO_CHECKS)))

  `GLINT_PROVE_ALWAYS(prove_flags_reset_values,
                      rst_ni || ((flags_i == NO_CHECKS) && (mask_i == MASK_RESET) && !alarm_i))
  `GLINT_ASSERT_RESET(sva_flags_reset_values,
                      (flags_i == NO_CHECKS) && (mask_i == MASK_RESET) && !alarm_i)

  // ---------------------------------------------------------------------------
  // 5. Counters: each counts its events, saturates at FFFFh and never wraps;
  // a clear leaves 1 in a counter whose event comes in the clear's cycle and
  // 0 in the others; CYCLE counts every clock from 0 and the flit number
  // every flit, neither ever cleared (Counters and capture, Clears and their
  // races).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_count_step, clear_counters_prev_q || (counts_seen == counts_next_prev_q))
  `GLINT_ASSERT(sva_count_step, !spec_clear_counters |=> (counts_seen == $past(counts_next_seen)))

  `GLINT_PROVE(prove_count_saturate,
               clear_counters_prev_q || ((at_max_prev_q & ~at_max_seen) == '0))
  `GLINT_ASSERT(sva_count_saturate, !spec_clear_counters |=> (($past(at_max_seen)
                                    & ~at_max_seen) == '0))

  `GLINT_PROVE(prove_count_clear, !clear_counters_prev_q || (counts_seen == clear_result_prev_q))
  `GLINT_ASSERT(sva_count_clear, spec_clear_counters |=> (counts_seen == $past(clear_result)))

  `GLINT_PROVE(prove_count_time_start,
               live_prev_q || ((cycle_i == WORD_ZERO) && (flit_number_i == COUNT_ZERO)))
  `GLINT_ASSERT(sva_count_time_start,
                !$past(rst_ni) |-> ((cycle_i == WORD_ZERO) && (flit_number_i == COUNT_ZERO)))

  `GLINT_PROVE(
      prove_count_time_step,
      !live_prev_q || ((cycle_i == cycle_prev_q + CYCLE_ONE) && (flit_number_i == flit_number_prev_q + (valid_prev_q ? COUNT_ONE : COUNT_ZERO))))
  `GLINT_ASSERT(sva_count_time_step, 1'b1 |=> ((cycle_i == $past(cycle_i)
                                     + CYCLE_ONE) && (flit_number_i == $past(flit_number_i)
                                     + ($past(ch_valid_i) ? COUNT_ONE : COUNT_ZERO))))

  // ---------------------------------------------------------------------------
  // 6. First-error capture: loaded in the first cause cycle after reset or a
  // capture clear (a clear racing an error keeps the new error) with the kind
  // set, its lowest bit as the kind, CYCLE, the flit number and the byte;
  // held until cleared; a clear with no error returns every field to 0
  // (Counters and capture, Same-cycle errors).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_capture_load, !capture_load_prev_q || (capture_seen == capture_new_prev_q))
  `GLINT_ASSERT(sva_capture_load, capture_load |=> (capture_seen == $past(capture_new)))

  `GLINT_PROVE(prove_capture_hold,
               !(capture_prev_q.valid && !clear_capture_prev_q) || (capture_seen == capture_prev_q))
  `GLINT_ASSERT(sva_capture_hold, (capture_seen.valid && !spec_clear_capture) |=> $stable
                                  (capture_seen))

  `GLINT_PROVE(prove_capture_clear_idle,
               !(clear_capture_prev_q && !any_cause_prev_q) || (capture_seen == CAPTURE_NONE))
  `GLINT_ASSERT(sva_capture_clear_idle,
                (spec_clear_capture && !any_cause) |=> (capture_seen == CAPTURE_NONE))

  // A valid capture names the lowest bit of its set; an invalid one is 0.
  kind_t seen_lowest;
  logic  seen_kind_right;
  assign seen_lowest = lowest_kind(capture_seen.kinds);
  assign seen_kind_right = capture_seen.valid ?
      ((capture_seen.kinds != NO_CHECKS) && (capture_seen.kind == seen_lowest)) :
      (capture_seen == CAPTURE_NONE);

  `GLINT_PROVE(prove_capture_kind, seen_kind_right)
  `GLINT_ASSERT(sva_capture_kind, 1'b1 |-> seen_kind_right)

  // ---------------------------------------------------------------------------
  // 7. APB: PREADY exactly in the cycle after a setup cycle; PSLVERR there
  // exactly for a misaligned address, one outside the map or a write to a
  // read-only word; PRDATA the register's value in the setup cycle on a read
  // without error, 0 on any other transfer, held between transfers; a read,
  // a refused write or no transfer changes no register; every output low in
  // reset (glint_apb_slave, Transfer and Error cases; Register map).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_apb_pready, pready_i == setup_prev_q)
  `GLINT_ASSERT(sva_apb_pready, 1'b1 |=> (pready_i == $past(setup)))

  `GLINT_PROVE(prove_apb_pslverr, (pslverr_i == error_prev_q) && (!pslverr_i || pready_i))
  `GLINT_ASSERT(sva_apb_pslverr, 1'b1 |=> ((pslverr_i == $past(setup && spec_error)
                                 ) && (!pslverr_i || pready_i)))

  `GLINT_PROVE(prove_apb_prdata_load, !setup_prev_q || (prdata_i == answer_prev_q))
  `GLINT_ASSERT(sva_apb_prdata_load, setup |=> (prdata_i == $past(read_answer)))

  `GLINT_PROVE(prove_apb_prdata_hold, !live_prev_q || setup_prev_q || (prdata_i == prdata_prev_q))
  `GLINT_ASSERT(sva_apb_prdata_hold, !setup |=> $stable(prdata_i))

  `GLINT_PROVE(
      prove_apb_no_write_no_change,
      !quiet_prev_q || ((flags_i == (flags_prev_q | causes_prev_q)) && (mask_i == mask_prev_q) && (counts_seen == counts_next_prev_q) && (capture_seen == capture_quiet_prev_q)))
  `GLINT_ASSERT(sva_apb_no_write_no_change, !write_accepted |=> ((flags_i == $past
                                            (flags_i | spec_causes)) && (mask_i == $past(mask_i)
                                            ) && (counts_seen == $past(counts_next_seen)
                                            ) && (capture_seen == $past(capture_next_quiet))))

  `GLINT_PROVE_ALWAYS(prove_apb_reset_values,
                      rst_ni || (!pready_i && !pslverr_i && (prdata_i == WORD_ZERO) && !alarm_i))
  `GLINT_ASSERT_RESET(sva_apb_reset_values,
                      !pready_i && !pslverr_i && (prdata_i == WORD_ZERO) && !alarm_i)

`ifdef FORMAL
  // ---------------------------------------------------------------------------
  // Reachability of the antecedents, so that no proof above holds vacuously:
  // each check alone, two at once, the clear races, a capture replaced by a
  // racing error, a flag and the alarm falling, each kind of PSLVERR, a
  // resynchronized header, and the timeouts' corner cases (the cover_timeout_*
  // need short timeouts).
  // ---------------------------------------------------------------------------

  logic alarm_prev_q = 1'b0;
  logic sequence_broken_q = 1'b0;
  always_ff @(posedge clk_i) begin
    alarm_prev_q      <= rst_ni && alarm_i;
    sequence_broken_q <= rst_ni && (sequence_broken_q || cause_sequence);
  end

  cover_no_credit :
  cover property (@(posedge clk_i) rst_ni && cause_no_credit);
  cover_overflow :
  cover property (@(posedge clk_i) rst_ni && cause_overflow);
  cover_sequence :
  cover property (@(posedge clk_i) rst_ni && cause_sequence);
  cover_resynchronized :
  cover property (@(posedge clk_i) rst_ni && sequence_broken_q && spec_header && header_seen_q &&
                  !cause_sequence);
  cover_two_checks :
  cover property (@(posedge clk_i) rst_ni && cause_no_credit && cause_sequence);
  cover_flag_clear_race :
  cover property (@(posedge clk_i) rst_ni && ((spec_w1c & spec_causes) != NO_CHECKS));
  cover_counter_clear_race :
  cover property (@(posedge clk_i) rst_ni && spec_clear_counters && ch_valid_i);
  cover_capture_replaced :
  cover property (@(posedge clk_i) rst_ni && spec_clear_capture && any_cause && capture_q.valid);
  cover_capture_clear_idle :
  cover property (@(posedge clk_i) rst_ni && spec_clear_capture && !any_cause && capture_q.valid);
  cover_flag_falls :
  cover property (@(posedge clk_i) rst_ni && ((flags_q & spec_w1c & ~spec_causes) != NO_CHECKS));
  cover_alarm_falls :
  cover property (@(posedge clk_i) rst_ni && alarm_prev_q && !alarm_i);
  cover_misaligned :
  cover property (@(posedge clk_i) rst_ni && setup && !aligned);
  cover_unmapped :
  cover property (@(posedge clk_i) rst_ni && setup && aligned && !mapped);
  cover_write_read_only :
  cover property (@(posedge clk_i) rst_ni && setup && pwrite_i && mapped && !writable);
  cover_read_capture :
  cover property (@(posedge clk_i) rst_ni && setup && !pwrite_i && (paddr_i == REG_CAPTURE_INFO) &&
                  capture_q.valid);
  cover_timeout_flit :
  cover property (@(posedge clk_i) rst_ni && cause_flit_timeout && !no_flit_q);
  cover_timeout_flit_never_started :
  cover property (@(posedge clk_i) rst_ni && cause_flit_timeout && no_flit_q);
  cover_timeout_credit :
  cover property (@(posedge clk_i) rst_ni && cause_credit_timeout);
  cover_timeout_credit_in_time :
  cover property (@(posedge clk_i) rst_ni && spec_returned && (head_age == AGE_DEADLINE));
  cover_timeout_credit_behind :
  cover property (@(posedge clk_i) rst_ni && cause_credit_timeout && (timed_out_q != HELD_NONE));
  cover_timeout_both :
  cover property (@(posedge clk_i) rst_ni && cause_flit_timeout && cause_credit_timeout);
`endif

endmodule

`undef GLINT_PROVE
`undef GLINT_PROVE_ALWAYS
