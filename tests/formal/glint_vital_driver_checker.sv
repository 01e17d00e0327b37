// glint_vital_driver_checker: the key control properties of the vital-output
// driver, bound into glint_vital_driver. Each property is written twice: once
// as a one-expression clocked assertion (prove_*) that SymbiYosys proves, and
// once as concurrent SVA (sva_*) that the Verilator regression runs. The
// expectations come from the specification, kept in a model of the checker's own.
`include "glint_assert.svh"

// One-expression form, the only one read_slang accepts. The simulator runs
// it as well, so both forms are exercised by the same tests.
`define GLINT_PROVE(name, expr) \
  name : assert property (@(posedge clk_i) disable iff (!rst_ni) (expr)) \
    else $error("%m: assertion %s failed", `"name`");

module glint_vital_driver_checker #(
    parameter int unsigned NUM_OUTPUTS = 8,
    parameter int unsigned HALF_PERIOD_CYCLES = 250,
    parameter int unsigned READBACK_CYCLES = 8,
    parameter int unsigned REFRESH_CYCLES = 8192,
    parameter int unsigned SENDER_CREDITS = 4,
    // Widths of the observation nets, as the specification's unit interfaces
    // give them: a count of 0..max, an index of 0..depth-1.
    localparam int unsigned CREDIT_W = (SENDER_CREDITS < 2) ? 1 : $clog2(SENDER_CREDITS + 1),
    localparam int unsigned FRESH_W = $clog2(REFRESH_CYCLES + 1),
    localparam int unsigned FRAME_W = $clog2(HALF_PERIOD_CYCLES),
    localparam int unsigned SETTLE_W = $clog2(READBACK_CYCLES + 1)
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    // Ports of glint_vital_driver (of cmd_data_i the bits of the outputs that
    // exist; the others are ignored by the specification).
    input logic                                 cmd_valid_i,
    input logic [NUM_OUTPUTS-1:0]               cmd_bits_i,
    input logic                                 cmd_credit_i,
    input logic                                 healthy_i,
    input logic [NUM_OUTPUTS-1:0]               readback_i,
    input logic                                 master_readback_i,
    input logic [NUM_OUTPUTS-1:0]               drive_i,
    input logic                                 master_enable_i,
    input logic                                 stale_i,
    input logic [NUM_OUTPUTS-1:0]               open_fault_i,
    input logic [NUM_OUTPUTS-1:0]               stuck_on_fault_i,
    input logic                                 master_open_fault_i,
    input logic                                 master_stuck_on_fault_i,
    input logic                                 protocol_fault_i,
    input logic                                 health_lost_i,
    // Observation points of the specification.
    input logic [NUM_OUTPUTS-1:0]               cmd_i,
    input logic [   CREDIT_W-1:0]               sender_credits_i,
    input logic                                 flit_taken_i,
    input logic                                 protocol_violation_i,
    input logic [    FRESH_W-1:0]               fresh_count_i,
    input logic                                 expired_i,
    input logic                                 expiry_stop_i,
    input logic [    FRAME_W-1:0]               frame_count_i,
    input logic [NUM_OUTPUTS-1:0]               slot_i,
    input logic                                 master_slot_i,
    input logic [NUM_OUTPUTS-1:0]               readback_sync_i,
    input logic                                 master_readback_sync_i,
    input logic [NUM_OUTPUTS-1:0][SETTLE_W-1:0] settle_count_i,
    input logic [   SETTLE_W-1:0]               master_settle_count_i,
    input logic [NUM_OUTPUTS-1:0]               open_detect_i,
    input logic [NUM_OUTPUTS-1:0]               stuck_on_detect_i,
    input logic                                 master_open_detect_i,
    input logic                                 master_stuck_on_detect_i,
    input logic [NUM_OUTPUTS-1:0]               run_i,
    input logic                                 master_run_i,
    input logic                                 stop_all_i
);

  // Sources of edges: the outputs 0 .. NUM_OUTPUTS - 1 and, as source
  // NUM_OUTPUTS, the master enable, which the specification checks alike.
  localparam int unsigned SOURCES = NUM_OUTPUTS + 1;
  localparam int unsigned MASTER = NUM_OUTPUTS;
  localparam int unsigned HP = HALF_PERIOD_CYCLES;
  localparam int unsigned RB = READBACK_CYCLES;
  // Slot spacing and positions (Slot frame): the master enable at 0, output
  // n at (n + 1) x SC.
  localparam int unsigned SLOT_CYCLES = HP / SOURCES;
  // Wide enough for 3 x HP, the largest sum reduced modulo HP below.
  localparam int unsigned WIDE_W = $clog2(3 * HP + 1);
  localparam int unsigned SYNC_STAGES = 2;

  typedef logic [NUM_OUTPUTS-1:0] outputs_t;
  typedef logic [SOURCES-1:0] sources_t;
  // One bit wider than S, so that a credit the design returns without a
  // flit shows as a count above SENDER_CREDITS instead of wrapping.
  typedef logic [CREDIT_W:0] credit_count_t;
  typedef logic [FRESH_W-1:0] fresh_count_t;
  typedef logic [FRAME_W-1:0] frame_t;
  typedef logic [SETTLE_W-1:0] settle_t;
  typedef logic [WIDE_W-1:0] wide_t;

  localparam outputs_t NONE = '0;
  localparam sources_t NO_SOURCE = '0;
  localparam credit_count_t CREDITS_FULL = credit_count_t'(SENDER_CREDITS);
  localparam credit_count_t CREDIT_ONE = credit_count_t'(1);
  localparam credit_count_t CREDIT_ZERO = '0;
  localparam fresh_count_t FRESH_LIMIT = fresh_count_t'(REFRESH_CYCLES);
  localparam fresh_count_t FRESH_ONE = fresh_count_t'(1);
  localparam frame_t FRAME_LAST = frame_t'(HP - 1);
  localparam frame_t FRAME_ONE = frame_t'(1);
  localparam settle_t SETTLE_FULL = settle_t'(RB);
  localparam settle_t SETTLE_ONE = settle_t'(1);
  // Cycles since an edge, held at HP + 1 ("none within a half period").
  localparam wide_t SINCE_HP = wide_t'(HP);
  localparam wide_t SINCE_NONE = wide_t'(HP + 1);
  localparam wide_t SINCE_ONE = wide_t'(1);
  // Cycles since a slot edge, held at RB + 1 ("none within the window").
  localparam wide_t RECENT_NONE = wide_t'(RB + 1);
  localparam wide_t RECENT_LAST = wide_t'(RB);

  // Position P of source s in the frame.
  function automatic wide_t slot_position(input int unsigned source);
    return (source == MASTER) ? '0 : wide_t'((source + 1) * SLOT_CYCLES);
  endfunction

  // value mod HP for a value below 3 x HP.
  function automatic wide_t mod_hp(input wide_t value);
    if (value >= wide_t'(2 * HP)) begin
      return value - wide_t'(2 * HP);
    end else if (value >= wide_t'(HP)) begin
      return value - wide_t'(HP);
    end
    return value;
  endfunction

  // The frame position a number of cycles after a slot edge of a source
  // (its slot edges fall in the cycles c with c mod HP = P + 1).
  function automatic wide_t frame_after_edge(input int unsigned source, input wide_t cycles);
    return mod_hp(slot_position(source) + SINCE_ONE + cycles);
  endfunction

`ifdef FORMAL
  // The only assumption. The specification numbers cycles from the first
  // reset release and leaves the state before it undefined: resetting the
  // block is the integrator's duty. After that first cycle rst_ni is free,
  // since a reset is legal at any time, and so are the channel, healthy_i
  // and every readback: any sender, any field, including the bad ones.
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
  // Command channel, counted from the channel (Command channel): S falls by
  // one for each taken flit and rises by one for each credit pulse the
  // sender sees. A flit presented in reset is not taken.
  // ---------------------------------------------------------------------------

  credit_count_t credits_q;
  credit_count_t credits_d;
  logic          spec_taken;
  logic          spec_violation;
  logic          taken_prev_q;

  assign spec_taken = rst_ni && cmd_valid_i && (credits_q != CREDIT_ZERO);
  assign spec_violation = rst_ni && cmd_valid_i && (credits_q == CREDIT_ZERO);
  assign credits_d      = credits_q - (spec_taken ? CREDIT_ONE : CREDIT_ZERO) +
      (cmd_credit_i ? CREDIT_ONE : CREDIT_ZERO);

  // ---------------------------------------------------------------------------
  // Freshness, the expiry stop and the command register (Freshness)
  // ---------------------------------------------------------------------------

  fresh_count_t fresh_q;
  fresh_count_t fresh_d;
  logic         spec_expired;
  logic         spec_expiry_stop;
  outputs_t     command_q;
  outputs_t     command_d;

  assign spec_expired     = (fresh_q == FRESH_LIMIT);
  assign spec_expiry_stop = spec_expired && !spec_taken;

  always_comb begin
    fresh_d = fresh_q;
    if (spec_taken) begin
      fresh_d = '0;
    end else if (!spec_expired) begin
      fresh_d = fresh_q + FRESH_ONE;
    end
  end

  always_comb begin
    command_d = command_q;
    if (spec_taken) begin
      command_d = cmd_bits_i;
    end else if (spec_expired) begin
      command_d = NONE;
    end
  end

  // ---------------------------------------------------------------------------
  // The frame: c mod HP in cycle c, and the slot strobes (Slot frame)
  // ---------------------------------------------------------------------------

  frame_t   frame_q;
  sources_t spec_slot;

  for (genvar source = 0; source < SOURCES; source++) begin : g_slot
    assign spec_slot[source] = (wide_t'(frame_q) == slot_position(source));
  end

  // ---------------------------------------------------------------------------
  // Readback: two synchronizer stages, the settle count and the verdict of
  // every source (Readback check, Window)
  // ---------------------------------------------------------------------------

  sources_t                   drive;
  sources_t [SYNC_STAGES-1:0] sync_q;
  sources_t                   spec_readback_sync;
  sources_t                   drive_prev_q;
  sources_t                   edge_now;
  settle_t  [    SOURCES-1:0] age_q;
  settle_t  [    SOURCES-1:0] age_d;
  settle_t  [    SOURCES-1:0] spec_settle;
  sources_t                   spec_checked;
  sources_t                   spec_open_detect;
  sources_t                   spec_stuck_on_detect;

  assign drive              = {master_enable_i, drive_i};
  assign spec_readback_sync = sync_q[SYNC_STAGES-1];
  assign edge_now           = drive ^ drive_prev_q;

  for (genvar source = 0; source < SOURCES; source++) begin : g_settle
    assign spec_settle[source] = edge_now[source] ? '0 : age_q[source];
    assign age_d[source] = (spec_settle[source] == SETTLE_FULL) ? SETTLE_FULL :
        spec_settle[source] + SETTLE_ONE;
    assign spec_checked[source] = (spec_settle[source] == SETTLE_FULL);
  end

  assign spec_open_detect     = spec_checked & drive & ~spec_readback_sync;
  assign spec_stuck_on_detect = spec_checked & ~drive & spec_readback_sync;

  // ---------------------------------------------------------------------------
  // Sticky flags, the global stop and the run condition (Stops and faults)
  // ---------------------------------------------------------------------------

  logic     health_seen_q;
  logic     protocol_seen_q;
  sources_t stuck_on_seen_q;
  sources_t open_seen_q;
  logic     stale_seen_q;
  logic     spec_stop_all;
  outputs_t spec_run;
  sources_t source_run;
  sources_t spec_drive_d;
  logic     global_fault;
  logic     all_off;

  // Stuck-on on any source and open on the master enable are global.
  assign spec_stop_all = !healthy_i || spec_violation || (spec_stuck_on_detect != NO_SOURCE) ||
      spec_open_detect[MASTER] || health_seen_q || protocol_seen_q ||
      (stuck_on_seen_q != NO_SOURCE) || open_seen_q[MASTER];
  // An output runs while commanded by a fresh command, healthy, free of
  // global faults and of an open fault of its own; the master enable while
  // there is no global stop.
  assign spec_run = command_q & ~spec_open_detect[NUM_OUTPUTS-1:0] &
      ~open_seen_q[NUM_OUTPUTS-1:0] & {NUM_OUTPUTS{!(spec_stop_all || spec_expiry_stop)}};
  assign source_run = {!spec_stop_all, spec_run};
  // Next state of every toggle generator (Toggle generator).
  assign spec_drive_d = source_run & (drive ^ spec_slot);
  // The flags of the ports, as the design shows them.
  assign global_fault = health_lost_i || protocol_fault_i || (stuck_on_fault_i != NONE) ||
      master_open_fault_i || master_stuck_on_fault_i;
  assign all_off = (drive == NO_SOURCE);

  // ---------------------------------------------------------------------------
  // Counter ranges: every code above a count's limit is unreachable (a
  // range that fills its counter's width has none)
  // ---------------------------------------------------------------------------

  logic     frame_in_range;
  logic     fresh_in_range;
  sources_t age_in_range;
  logic     counters_in_range;

  if (HP == (1 << FRAME_W)) begin : g_frame_full
    assign frame_in_range = 1'b1;
  end else begin : g_frame_part
    assign frame_in_range = (frame_q <= FRAME_LAST);
  end
  if (REFRESH_CYCLES + 1 == (1 << FRESH_W)) begin : g_fresh_full
    assign fresh_in_range = 1'b1;
  end else begin : g_fresh_part
    assign fresh_in_range = (fresh_q <= FRESH_LIMIT);
  end
  for (genvar source = 0; source < SOURCES; source++) begin : g_age_range
    if (RB + 1 == (1 << SETTLE_W)) begin : g_full
      assign age_in_range[source] = 1'b1;
    end else begin : g_part
      assign age_in_range[source] = (age_q[source] <= SETTLE_FULL);
    end
  end
  assign counters_in_range = frame_in_range && fresh_in_range && (&age_in_range);

  // ---------------------------------------------------------------------------
  // Edges: a slot edge follows a cycle in which its source ran; the time
  // since each source's last edge and last slot edge.
  // ---------------------------------------------------------------------------

  sources_t               run_prev_q;
  sources_t               slot_edge;
  wide_t    [SOURCES-1:0] since_q;
  wide_t    [SOURCES-1:0] since_d;
  sources_t               steady_q;
  sources_t               steady_d;
  wide_t    [SOURCES-1:0] recent_q;
  wide_t    [SOURCES-1:0] recent_d;
  wide_t    [SOURCES-1:0] low_run_q;
  wide_t    [SOURCES-1:0] low_run_d;
  sources_t               near_slot_edge;
  sources_t               crowded;
  sources_t               half_wrong;
  sources_t               phase_wrong;
  sources_t               position_wrong;
  sources_t               recent_wrong;
  sources_t               start_late;
  sources_t               low_run_wrong;
  wide_t    [SOURCES-1:0] since_strobe;
  wide_t                  frame_now;
  wide_t    [SOURCES-1:0] edge_position;
  wide_t    [SOURCES-1:0] since_position;
  wide_t    [SOURCES-1:0] recent_position;

  assign slot_edge = edge_now & run_prev_q;
  assign frame_now = wide_t'(frame_q);

  for (genvar source = 0; source < SOURCES; source++) begin : g_edges
    // since: cycles from the last edge before this cycle to this one.
    assign since_d[source] = edge_now[source] ? SINCE_ONE :
        (since_q[source] >= SINCE_NONE) ? SINCE_NONE : since_q[source] + SINCE_ONE;
    // steady: the last edge was a slot edge and the source ran in every
    // cycle from it up to the one before this.
    assign steady_d[source] = (edge_now[source] ? slot_edge[source] : steady_q[source]) &&
        source_run[source];
    // recent: cycles from the last slot edge before this cycle to this one.
    assign recent_d[source] = slot_edge[source] ? SINCE_ONE :
        (recent_q[source] >= RECENT_NONE) ? RECENT_NONE : recent_q[source] + SINCE_ONE;
    // low_run: the run of cycles before this one in which the source ran
    // with its drive low.
    assign low_run_d[source] = !(source_run[source] && !drive[source]) ? '0 :
        (low_run_q[source] >= SINCE_NONE) ? SINCE_NONE : low_run_q[source] + SINCE_ONE;

    // A steady source has its next edge exactly HP cycles after the last.
    assign half_wrong[source] = steady_q[source] &&
        (edge_now[source] != (since_q[source] == SINCE_HP));
    // Where the frame must be in this cycle after the source's last edge
    // and its last slot edge.
    assign edge_position[source] = frame_after_edge(source, '0);
    assign since_position[source] = frame_after_edge(source, since_q[source]);
    assign recent_position[source] = frame_after_edge(source, recent_q[source]);
    // Slot edges fall in the cycles c with c mod HP = P + 1.
    assign position_wrong[source] = slot_edge[source] && (frame_now != edge_position[source]);
    // Lemmas for the induction: the counters agree with the frame.
    assign phase_wrong[source] = steady_q[source] && ((since_q[source] < SINCE_ONE) ||
        (since_q[source] > SINCE_HP) || (frame_now != since_position[source]));
    assign recent_wrong[source] = (recent_q[source] <= RECENT_LAST) &&
        ((recent_q[source] < SINCE_ONE) || (frame_now != recent_position[source]));
    // A source that runs with its drive low rises on its slot, at most HP
    // cycles later.
    assign start_late[source] = source_run[source] && !drive[source] &&
        (low_run_q[source] >= SINCE_HP);
    // Lemma: in the low run before this cycle no strobe came, except in the
    // cycle just before it, after which the drive is high.
    assign since_strobe[source] = mod_hp(frame_now + wide_t'(HP - 1) - slot_position(source));
    assign low_run_wrong[source] = (low_run_q[source] > SINCE_HP) || ((low_run_q[source] != '0) &&
        !((since_strobe[source] >= low_run_q[source]) ||
          ((since_strobe[source] == '0) && drive[source])));
    // No other source has a slot edge in this cycle or in the RB before it.
    assign near_slot_edge[source] = slot_edge[source] || (recent_q[source] <= RECENT_LAST);
    assign crowded[source] = slot_edge[source] &&
        ((near_slot_edge & ~(SOURCES'(1) << source)) != NO_SOURCE);
  end

  // ---------------------------------------------------------------------------
  // The checker's state: the model above and the previous cycle's values
  // that the one-expression forms compare with.
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic     stale;
    outputs_t open_fault;
    outputs_t stuck_on_fault;
    logic     master_open_fault;
    logic     master_stuck_on_fault;
    logic     protocol_fault;
    logic     health_lost;
  } flags_t;

  flags_t   flags;
  flags_t   flags_prev_q;
  logic     stop_prev_q;
  sources_t expected_drive_q;

  assign flags = '{
          stale: stale_i,
          open_fault: open_fault_i,
          stuck_on_fault: stuck_on_fault_i,
          master_open_fault: master_open_fault_i,
          master_stuck_on_fault: master_stuck_on_fault_i,
          protocol_fault: protocol_fault_i,
          health_lost: health_lost_i
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_q        <= CREDITS_FULL;
      taken_prev_q     <= 1'b0;
      fresh_q          <= '0;
      command_q        <= NONE;
      frame_q          <= '0;
      sync_q           <= '0;
      drive_prev_q     <= NO_SOURCE;
      age_q            <= {SOURCES{SETTLE_FULL}};
      health_seen_q    <= 1'b0;
      protocol_seen_q  <= 1'b0;
      stuck_on_seen_q  <= NO_SOURCE;
      open_seen_q      <= NO_SOURCE;
      stale_seen_q     <= 1'b0;
      run_prev_q       <= NO_SOURCE;
      since_q          <= {SOURCES{SINCE_NONE}};
      steady_q         <= NO_SOURCE;
      recent_q         <= {SOURCES{RECENT_NONE}};
      low_run_q        <= '0;
      flags_prev_q     <= '0;
      stop_prev_q      <= 1'b0;
      expected_drive_q <= NO_SOURCE;
    end else begin
      credits_q        <= credits_d;
      taken_prev_q     <= spec_taken;
      fresh_q          <= fresh_d;
      command_q        <= command_d;
      frame_q          <= (frame_q == FRAME_LAST) ? '0 : frame_q + FRAME_ONE;
      sync_q           <= {sync_q[SYNC_STAGES-2:0], {master_readback_i, readback_i}};
      drive_prev_q     <= drive;
      age_q            <= age_d;
      health_seen_q    <= health_seen_q || !healthy_i;
      protocol_seen_q  <= protocol_seen_q || spec_violation;
      stuck_on_seen_q  <= stuck_on_seen_q | spec_stuck_on_detect;
      open_seen_q      <= open_seen_q | spec_open_detect;
      stale_seen_q     <= stale_seen_q || spec_expired;
      run_prev_q       <= source_run;
      since_q          <= since_d;
      steady_q         <= steady_d;
      recent_q         <= recent_d;
      low_run_q        <= low_run_d;
      flags_prev_q     <= flags;
      stop_prev_q      <= spec_stop_all;
      expected_drive_q <= spec_drive_d;
    end
  end

  // ---------------------------------------------------------------------------
  // The design's state tied to the model (proved in every task; the
  // induction of the groups below uses these as lemmas).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_tie_sender_credits, credit_count_t'(sender_credits_i) == credits_q)
  `GLINT_ASSERT(sva_tie_sender_credits, 1'b1 |-> (credit_count_t'(sender_credits_i) == credits_q))

  `GLINT_PROVE(prove_tie_flit_taken,
               (flit_taken_i == spec_taken) && (protocol_violation_i == spec_violation))
  `GLINT_ASSERT(sva_tie_flit_taken,
                1'b1 |-> ((flit_taken_i == spec_taken) && (protocol_violation_i == spec_violation)))

  `GLINT_PROVE(
      prove_tie_fresh,
      (fresh_count_i == fresh_q) && (expired_i == spec_expired) && (expiry_stop_i == spec_expiry_stop))
  `GLINT_ASSERT(
      sva_tie_fresh,
      1'b1 |-> ((fresh_count_i == fresh_q) && (expired_i == spec_expired) && (expiry_stop_i == spec_expiry_stop)))

  `GLINT_PROVE(prove_tie_command, cmd_i == command_q)
  `GLINT_ASSERT(sva_tie_command, 1'b1 |-> (cmd_i == command_q))

  // The model's counters stay in their ranges, which excludes the
  // unreachable codes above them from the induction.
  `GLINT_PROVE(prove_tie_ranges, counters_in_range)
  `GLINT_ASSERT(sva_tie_ranges, 1'b1 |-> counters_in_range)

  `GLINT_PROVE(prove_tie_frame,
               (frame_count_i == frame_q) && ({master_slot_i, slot_i} == spec_slot))
  `GLINT_ASSERT(sva_tie_frame,
                1'b1 |-> ((frame_count_i == frame_q) && ({master_slot_i, slot_i} == spec_slot)))

  `GLINT_PROVE(prove_tie_readback_sync,
               {master_readback_sync_i, readback_sync_i} == spec_readback_sync)
  `GLINT_ASSERT(sva_tie_readback_sync,
                1'b1 |-> ({master_readback_sync_i, readback_sync_i} == spec_readback_sync))

  `GLINT_PROVE(prove_tie_settle, {master_settle_count_i, settle_count_i} == spec_settle)
  `GLINT_ASSERT(sva_tie_settle, 1'b1 |-> ({master_settle_count_i, settle_count_i} == spec_settle))

  `GLINT_PROVE(
      prove_tie_detect,
      ({master_open_detect_i, open_detect_i} == spec_open_detect) && ({master_stuck_on_detect_i, stuck_on_detect_i} == spec_stuck_on_detect))
  `GLINT_ASSERT(
      sva_tie_detect,
      1'b1 |-> (({master_open_detect_i, open_detect_i} == spec_open_detect) && ({master_stuck_on_detect_i, stuck_on_detect_i} == spec_stuck_on_detect)))

  `GLINT_PROVE(prove_tie_run,
               (stop_all_i == spec_stop_all) && ({master_run_i, run_i} == source_run))
  `GLINT_ASSERT(sva_tie_run,
                1'b1 |-> ((stop_all_i == spec_stop_all) && ({master_run_i, run_i} == source_run)))

  // ---------------------------------------------------------------------------
  // 1. Health: healthy_i low in h stops every drive and the master enable
  // from h+1 and holds them off until reset (Health).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_health_flag, health_lost_i == health_seen_q)
  `GLINT_ASSERT(sva_health_flag, !healthy_i |=> health_lost_i)
  `GLINT_ASSERT(sva_health_no_spurious, (healthy_i && !health_lost_i) |=> !health_lost_i)

  `GLINT_PROVE(prove_health_off, !health_seen_q || all_off)
  `GLINT_ASSERT(sva_health_stop, !healthy_i |=> all_off)
  `GLINT_ASSERT(sva_health_holds, health_lost_i |-> all_off)

  // ---------------------------------------------------------------------------
  // 2. Global faults: every flag sticky until reset and set by its cause; a
  // global cause stops every drive and the master enable in the next cycle,
  // a latched global flag holds them off (Stops and faults).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_global_sticky, (flags_prev_q & ~flags) == '0)
  `GLINT_ASSERT(sva_global_sticky, 1'b1 |=> (($past(flags) & ~flags) == '0))

  `GLINT_PROVE(
      prove_global_flags,
      (protocol_fault_i == protocol_seen_q) && ({master_stuck_on_fault_i, stuck_on_fault_i} == stuck_on_seen_q) && ({master_open_fault_i, open_fault_i} == open_seen_q) && (stale_i == stale_seen_q))
  `GLINT_ASSERT(sva_global_flags,
                1'b1 |=> ((protocol_fault_i == ($past(protocol_fault_i) || $past(spec_violation)
                )) && ({master_stuck_on_fault_i, stuck_on_fault_i} == ($past
                ({master_stuck_on_fault_i, stuck_on_fault_i}) | $past(spec_stuck_on_detect)
                )) && ({master_open_fault_i, open_fault_i} == ($past
                ({master_open_fault_i, open_fault_i}) | $past(spec_open_detect)
                )) && (stale_i == ($past(stale_i) || $past(spec_expired)))))

  `GLINT_PROVE(prove_global_stop_next, !stop_prev_q || all_off)
  `GLINT_ASSERT(sva_global_stop_next, spec_stop_all |=> all_off)

  `GLINT_PROVE(prove_global_fault_off, !global_fault || all_off)
  `GLINT_ASSERT(sva_global_fault_off, global_fault |-> all_off)

  // ---------------------------------------------------------------------------
  // 3. Run: a drive is high only in the cycle after one in which its source
  // runs (commanded, fresh, healthy, free of faults); an open fault holds its
  // own drive low; every drive follows the next-state table of its toggle
  // generator (Toggle generator, Stops and faults).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_run_drive_needs_run, (drive & ~run_prev_q) == NO_SOURCE)
  `GLINT_ASSERT(sva_run_drive_needs_run, 1'b1 |=> ((drive & ~$past(source_run)) == NO_SOURCE))

  `GLINT_PROVE(prove_run_open_low, (drive_i & open_fault_i) == NONE)
  `GLINT_ASSERT(sva_run_open_low, 1'b1 |-> ((drive_i & open_fault_i) == NONE))

  `GLINT_PROVE(prove_run_next_state, drive == expected_drive_q)
  `GLINT_ASSERT(sva_run_next_state, 1'b1 |=> (drive == $past(spec_drive_d)))

  // ---------------------------------------------------------------------------
  // 4. Frame: every half of a running source exactly HP, slot edges only in
  // their slot's cycles, no two slot edges of different sources within RB
  // cycles, and a running source that is low rises within HP cycles (Slot
  // frame, Toggle generator, Targets).
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_frame_half_exact, half_wrong == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_half_exact, 1'b1 |-> (half_wrong == NO_SOURCE))

  `GLINT_PROVE(prove_frame_slot_position, position_wrong == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_slot_position, 1'b1 |-> (position_wrong == NO_SOURCE))

  `GLINT_PROVE(prove_frame_separation, crowded == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_separation, 1'b1 |-> (crowded == NO_SOURCE))

  `GLINT_PROVE(prove_frame_start_bound, start_late == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_start_bound, 1'b1 |-> (start_late == NO_SOURCE))

  `GLINT_PROVE(prove_frame_lemma_low_run, low_run_wrong == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_lemma_low_run, 1'b1 |-> (low_run_wrong == NO_SOURCE))

  `GLINT_PROVE(prove_frame_lemma_phase, phase_wrong == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_lemma_phase, 1'b1 |-> (phase_wrong == NO_SOURCE))

  `GLINT_PROVE(prove_frame_lemma_recent, recent_wrong == NO_SOURCE)
  `GLINT_ASSERT(sva_frame_lemma_recent, 1'b1 |-> (recent_wrong == NO_SOURCE))

  // ---------------------------------------------------------------------------
  // 5. Credits: S + cmd_credit_o = SENDER_CREDITS in every cycle, counted from
  // the channel; a credit pulse exactly in the cycle after a taken flit.
  // ---------------------------------------------------------------------------

  `GLINT_PROVE(prove_credit_conservation,
               credits_q + (cmd_credit_i ? CREDIT_ONE : CREDIT_ZERO) == CREDITS_FULL)
  `GLINT_ASSERT(sva_credit_conservation,
                1'b1 |-> (credits_q + (cmd_credit_i ? CREDIT_ONE : CREDIT_ZERO) == CREDITS_FULL))

  `GLINT_PROVE(prove_credit_after_taken, cmd_credit_i == taken_prev_q)
  `GLINT_ASSERT(sva_credit_after_taken, 1'b1 |=> (cmd_credit_i == $past(spec_taken)))

`ifdef FORMAL
  // Reachability of the antecedents, so that no proof above holds vacuously.
  cover_health_stops_high :
  cover property (@(posedge clk_i) rst_ni && !healthy_i && drive_i[0] && master_enable_i);
  cover_protocol_stops_high :
  cover property (@(posedge clk_i) rst_ni && spec_violation && drive_i[0] && master_enable_i);
  cover_master_open :
  cover property (@(posedge clk_i) rst_ni && healthy_i && spec_open_detect[MASTER]);
  cover_master_stuck_on :
  cover property (@(posedge clk_i) rst_ni && healthy_i && spec_stuck_on_detect[MASTER]);
  cover_expiry_stops_high :
  cover property (@(posedge clk_i) rst_ni && spec_expiry_stop && drive_i[0] && master_enable_i);
  cover_output_half_complete :
  cover property (@(posedge clk_i) rst_ni && steady_q[0] && edge_now[0] && !drive_i[0]);
  cover_master_half_complete :
  cover property (@(posedge clk_i) rst_ni && steady_q[MASTER] && edge_now[MASTER] &&
                                            master_enable_i);
  cover_slot_edges_adjacent :
  cover property (@(posedge clk_i) rst_ni && slot_edge[1] && (recent_q[0] == wide_t'(SLOT_CYCLES)));
  cover_longest_start :
  cover property (@(posedge clk_i) rst_ni && source_run[0] && !drive_i[0] &&
                                     (low_run_q[0] == wide_t'(HP - 1)) && !steady_q[0]);
  // With one sender credit, a flit in the cycle of the credit pulse.
  cover_flit_on_credit_pulse :
  cover property (@(posedge clk_i) rst_ni && cmd_credit_i && spec_violation);
  // Faults of one output seen while another runs.
  if (NUM_OUTPUTS > 1) begin : g_two_outputs
    cover_stuck_on_stops_high :
    cover property (@(posedge clk_i) rst_ni && healthy_i && spec_stuck_on_detect[0] && drive_i[1]);
    cover_open_keeps_others :
    cover property (@(posedge clk_i) rst_ni && open_fault_i[0] && drive_i[1] && master_enable_i);
  end
`endif

endmodule

`undef GLINT_PROVE
