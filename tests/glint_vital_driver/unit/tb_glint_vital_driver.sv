// tb_glint_vital_driver: unit bench of the pulsed vital-output driver. The
// solver's sender BFM on the command channel, the driver in the shared
// harness with its field-circuit model and the monitor that compares every
// port and observation net with the model in every cycle, bench-side
// assertions, the test plan's cover points and unit tests, one per +TEST=.
module tb_glint_vital_driver
  import glint_bench_pkg::*;
  import glint_vital_model_pkg::*;
  import glint_vital_bench_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS        = 8,
    parameter int unsigned HALF_PERIOD_CYCLES = 250,
    parameter int unsigned READBACK_CYCLES    = 8,
    parameter int unsigned REFRESH_CYCLES     = 8192,
    parameter int unsigned SENDER_CREDITS     = 4
);
  // The edge recorder looks one step before the drive point, the refresher
  // and the watches one step after it.
  localparam int unsigned EDGE_WATCH_DELAY = 1;
  localparam int unsigned PERIOD = 2 * HALF_PERIOD_CYCLES;
  localparam logic [7:0] OUTPUT_MASK = 8'((32'h1 << NUM_OUTPUTS) - 1);
  localparam int unsigned UPPER_VALUES = 1 << (8 - NUM_OUTPUTS);
  localparam int unsigned WIDE_SENDER_CREDITS = 16;
  localparam int unsigned FRAME_W = vm_index_width(HALF_PERIOD_CYCLES);
  // The slot frame of the specification: SC clocks between slots, the
  // master enable's at 0 and output n's at (n + 1) x SC.
  localparam int unsigned SLOT_CYCLES = HALF_PERIOD_CYCLES / (NUM_OUTPUTS + 1);
  // The master enable's line in the field model.
  localparam int unsigned MASTER_LINE = NUM_OUTPUTS;
  // The longest wait from a flit to its output's first edge: HP + 1, within
  // the specification's target of HP + 2.
  localparam int unsigned START_LATENCY_TARGET = HALF_PERIOD_CYCLES + 2;
  localparam int unsigned SETTLE_W = vm_count_width(READBACK_CYCLES);
  localparam int unsigned FRESH_W = vm_count_width(REFRESH_CYCLES);
  // The longest wait for a flit to leave the sender.
  localparam int unsigned SEND_LIMIT = 64;
  localparam int unsigned QUIET_REFRESH_GAP = (REFRESH_CYCLES / 4 > 2) ? REFRESH_CYCLES / 4 : 2;
  // The longest gap between the flits of a test that keeps its command
  // fresh without the refresher: half the refresh limit (on the shortest
  // builds the limit is shorter than a half period).
  localparam int unsigned FRESH_GAP_MAX = REFRESH_CYCLES / 2;

  // ---------------------------------------------------------------------------
  // Clock, reset, senders and the driver's harness
  // ---------------------------------------------------------------------------

  logic                   clk;
  // From the harness: the driver's and the senders' reset, which also
  // disables the bench's assertions.
  logic                   rst_n;
  logic                   sender_valid;
  logic [            7:0] sender_data;
  logic                   sender_credit;
  logic                   wide_valid;
  logic [            7:0] wide_data;
  logic                   wide_credit;
  // The 16-credit sender drives the channel instead of the ordinary one;
  // switched only while rst_ni is low, when both senders are reset.
  logic                   wide_sender_on;
  // A flit the bench presents while rst_ni is low, when the senders drive
  // nothing: it must not be taken.
  logic                   reset_flit_valid;
  logic [            7:0] reset_flit_data;
  logic                   cmd_valid;
  logic [            7:0] cmd_data;
  logic                   cmd_credit;
  logic                   healthy;
  logic [NUM_OUTPUTS-1:0] drive;
  logic                   master_enable;
  logic                   stale;
  logic [NUM_OUTPUTS-1:0] open_fault;
  logic [NUM_OUTPUTS-1:0] stuck_on_fault;
  logic                   master_open_fault;
  logic                   master_stuck_on_fault;
  logic                   protocol_fault;
  logic                   health_lost;

  assign cmd_valid = reset_flit_valid || (wide_sender_on ? wide_valid : sender_valid);
  assign cmd_data = reset_flit_valid ? reset_flit_data : (wide_sender_on ? wide_data : sender_data);
  assign sender_credit = cmd_credit && !wide_sender_on;
  assign wide_credit = cmd_credit && wide_sender_on;

  glint_sender_bfm #(
      .IN_CREDITS(SENDER_CREDITS)
  ) u_sender (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_o (sender_valid),
      .in_data_o  (sender_data),
      .in_credit_i(sender_credit)
  );

  glint_sender_bfm #(
      .IN_CREDITS(WIDE_SENDER_CREDITS)
  ) u_wide_sender (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_o (wide_valid),
      .in_data_o  (wide_data),
      .in_credit_i(wide_credit)
  );

  glint_vital_harness #(
      .NUM_OUTPUTS       (NUM_OUTPUTS),
      .HALF_PERIOD_CYCLES(HALF_PERIOD_CYCLES),
      .READBACK_CYCLES   (READBACK_CYCLES),
      .REFRESH_CYCLES    (REFRESH_CYCLES),
      .SENDER_CREDITS    (SENDER_CREDITS)
  ) u_harness (
      .clk_o                  (clk),
      .rst_no                 (rst_n),
      .cmd_valid_i            (cmd_valid),
      .cmd_data_i             (cmd_data),
      .healthy_i              (healthy),
      .cmd_credit_o           (cmd_credit),
      .drive_o                (drive),
      .master_enable_o        (master_enable),
      .stale_o                (stale),
      .open_fault_o           (open_fault),
      .stuck_on_fault_o       (stuck_on_fault),
      .master_open_fault_o    (master_open_fault),
      .master_stuck_on_fault_o(master_stuck_on_fault),
      .protocol_fault_o       (protocol_fault),
      .health_lost_o          (health_lost)
  );

  // Counts, error messages and the pass rule; handed out by the harness first
  // thing at time 0.
  glint_bench_checker checks;

  // ---------------------------------------------------------------------------
  // Handshake and stop checks from the bench side, on the ports only (the
  // harness checks the credit pulses and the stop on healthy_i)
  // ---------------------------------------------------------------------------

  // The first asserting edge of rst_ni has been seen.
  bit reset_seen;

  // Bench process: read by the assertions from the next clock edge on.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) reset_seen = 1'b1;
  /* verilator lint_on BLKSEQ */

  logic [NUM_OUTPUTS*2+5-1:0] sticky_flags;
  assign sticky_flags = {
    stale,
    protocol_fault,
    health_lost,
    master_open_fault,
    master_stuck_on_fault,
    open_fault,
    stuck_on_fault
  };

  a_credit_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_harness.port_credits_q + int'(cmd_credit) == SENDER_CREDITS)
  else checks.report_error("S + cmd_credit_o differs from SENDER_CREDITS");

  a_latched_stop :
  assert property (@(posedge clk) disable iff (!rst_n)
      (health_lost || protocol_fault || stuck_on_fault != '0 || master_open_fault ||
       master_stuck_on_fault) |-> (drive == '0 && !master_enable))
  else checks.report_error("a drive or the master enable ran while a global flag was set");

  a_open_output_off :
  assert property (@(posedge clk) disable iff (!rst_n) (drive & open_fault) == '0)
  else checks.report_error("a drive ran while its open_fault_o was set");

  a_flags_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ((sticky_flags & $past(
      sticky_flags
  )) == $past(
      sticky_flags
  )))
  else checks.report_error("a sticky flag fell without reset");

  a_reset_outputs :
  assert property (@(posedge clk)
      (!rst_n && reset_seen) |-> (!cmd_credit && drive == '0 && !master_enable && sticky_flags == '0))
  else checks.report_error("an output away from its reset value in reset");

  // ---------------------------------------------------------------------------
  // Cover points of the test plan, on the observation nets
  // ---------------------------------------------------------------------------

  logic [NUM_OUTPUTS-1:0] cover_next_cmd;
  logic [NUM_OUTPUTS-1:0] cover_phase_last;
  logic [NUM_OUTPUTS-1:0] cover_window_closing;
  logic [NUM_OUTPUTS-1:0] cover_window_closed_before;
  logic [NUM_OUTPUTS-1:0] cover_lag_max;
  logic [NUM_OUTPUTS-1:0] previous_sync_q;
  logic [NUM_OUTPUTS-1:0][SETTLE_W-1:0] previous_settle_q;
  logic cover_stop_latched;
  // rst_ni fell while a drive was high, or while a sticky flag was set;
  // counted by the reset task just before it drives rst_ni low.
  int unsigned resets_while_running;
  int unsigned resets_with_fault;

  always_ff @(posedge clk) begin
    previous_sync_q   <= u_harness.obs_readback_sync;
    previous_settle_q <= u_harness.obs_settle_count;
  end

  assign cover_stop_latched = health_lost || protocol_fault || stuck_on_fault != '0 ||
      master_open_fault || master_stuck_on_fault;

  for (genvar n = 0; n < NUM_OUTPUTS; n++) begin : g_cover
    // the last cycle before a slot edge: the output's slot strobe is high
    assign cover_phase_last[n] = u_harness.obs_frame_count == FRAME_W'((n + 1) * SLOT_CYCLES);
    assign cover_window_closing[n] = u_harness.obs_settle_count[n] == SETTLE_W'(READBACK_CYCLES) &&
        previous_settle_q[n] == SETTLE_W'(READBACK_CYCLES - 1);
    assign cover_window_closed_before[n] =
        u_harness.obs_settle_count[n] == SETTLE_W'(READBACK_CYCLES) &&
        previous_settle_q[n] == SETTLE_W'(READBACK_CYCLES);
    assign cover_lag_max[n] = cover_window_closing[n] &&
        u_harness.obs_readback_sync[n] == drive[n] && previous_sync_q[n] != drive[n];
  end

  assign cover_next_cmd = u_harness.obs_flit_taken ? cmd_data[NUM_OUTPUTS-1:0] :
      (u_harness.obs_expired ? '0 : u_harness.obs_cmd);

  cp_flit_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken ##1 u_harness.obs_flit_taken);

  cp_flit_with_credit_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) u_harness.obs_flit_taken && cmd_credit);

  cp_protocol_violation :
  cover property (@(posedge clk) disable iff (!rst_n) u_harness.obs_protocol_violation);

  cp_flit_upper_bits :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken && (cmd_data & ~OUTPUT_MASK) != 8'h00);

  cp_energize :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cover_next_cmd & ~u_harness.obs_cmd & ~u_harness.obs_run & ~drive) != '0);

  cp_deenergize_high :
  cover property (@(posedge clk) disable iff (!rst_n)
      (u_harness.obs_cmd & ~cover_next_cmd & drive) != '0);

  cp_recommand_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken && (cmd_data[NUM_OUTPUTS-1:0] & u_harness.obs_run) != '0);

  cp_all_outputs_running :
  cover property (@(posedge clk) disable iff (!rst_n) u_harness.obs_run == '1);

  cp_fresh_last_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken && u_harness.obs_fresh_count == FRESH_W'(REFRESH_CYCLES - 1));

  cp_expiry_clear :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_expired && !u_harness.obs_flit_taken && u_harness.obs_cmd != '0);

  cp_flit_in_expiry_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      !u_harness.obs_expired ##1 (u_harness.obs_expired && u_harness.obs_flit_taken));

  cp_recover_after_stale :
  cover property (@(posedge clk) disable iff (!rst_n)
      stale && u_harness.obs_flit_taken && (cmd_data[NUM_OUTPUTS-1:0] & ~u_harness.obs_cmd) != '0);

  cp_readback_lag_max :
  cover property (@(posedge clk) disable iff (!rst_n) cover_lag_max != '0);

  cp_open_late_rise :
  cover property (@(posedge clk) disable iff (!rst_n)
      (u_harness.obs_open_detect & cover_window_closing) != '0);

  cp_open_mid_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      (u_harness.obs_open_detect & cover_window_closed_before) != '0);

  cp_stuck_on_late_fall :
  cover property (@(posedge clk) disable iff (!rst_n)
      (u_harness.obs_stuck_on_detect & cover_window_closing) != '0);

  cp_stuck_on_idle :
  cover property (@(posedge clk) disable iff (!rst_n)
      (u_harness.obs_stuck_on_detect & ~u_harness.obs_cmd) != '0);

  cp_stuck_on_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_stuck_on_detect != '0 && cover_stop_latched);

  cp_open_and_stuck_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_open_detect != '0 && u_harness.obs_stuck_on_detect != '0);

  cp_health_loss_drive_high :
  cover property (@(posedge clk) disable iff (!rst_n) !healthy && drive != '0);

  cp_health_loss_before_rise :
  cover property (@(posedge clk) disable iff (!rst_n)
      !healthy && !cover_stop_latched &&
      (u_harness.obs_cmd & ~open_fault & ~drive & cover_phase_last) != '0);

  cp_health_loss_before_fall :
  cover property (@(posedge clk) disable iff (!rst_n)
      !healthy && !cover_stop_latched &&
      (u_harness.obs_cmd & ~open_fault & drive & cover_phase_last) != '0);

  cp_health_return :
  cover property (@(posedge clk) disable iff (!rst_n) healthy && health_lost);

  cp_flit_after_stop :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_flit_taken && u_harness.obs_stop_all);

  cp_reset_while_running :
  cover property (@(posedge clk) $changed(resets_while_running));

  cp_reset_with_fault :
  cover property (@(posedge clk) $changed(resets_with_fault));

  // The slot frame, the master enable's readback and the wiring faults.
  // Counted by the stagger watch: restarts whose rise came less than HP
  // after a stop edge, and slot edges of two sources exactly SC apart.
  int unsigned stagger_short_lows;
  int unsigned stagger_adjacent_edges;
  logic [NUM_OUTPUTS-1:0] cover_start_wait_max;
  logic [NUM_OUTPUTS-1:0] cover_start_wait_min;
  logic [NUM_OUTPUTS-1:0] cover_slot_now;
  logic [   SETTLE_W-1:0] previous_master_settle_q;
  logic [  NUM_OUTPUTS:0] cover_crossed;
  logic [  NUM_OUTPUTS:0] cover_shorted;
  logic [NUM_OUTPUTS-1:0] cover_master_shorted;
  logic [  NUM_OUTPUTS:0] cover_stuck_on_any;
  logic [  NUM_OUTPUTS:0] cover_open_any;

  always_ff @(posedge clk) previous_master_settle_q <= u_harness.obs_master_settle_count;

  for (genvar n = 0; n < NUM_OUTPUTS; n++) begin : g_cover_frame
    localparam int unsigned POSITION = (n + 1) * SLOT_CYCLES;
    assign cover_slot_now[n] = u_harness.obs_frame_count == FRAME_W'(POSITION);
    // a flit that energizes an idle output in its slot's cycle waits HP + 1,
    // in the cycle before its slot 2
    assign cover_start_wait_max[n] = u_harness.obs_flit_taken && cmd_data[n] &&
        !u_harness.obs_cmd[n] && cover_slot_now[n];
    assign cover_start_wait_min[n] = u_harness.obs_flit_taken && cmd_data[n] &&
        !u_harness.obs_cmd[n] && u_harness.obs_frame_count == FRAME_W'(POSITION - 1);
  end

  assign cover_crossed = u_harness.u_field.crossed_lines;
  assign cover_shorted = u_harness.u_field.shorted_lines;
  assign cover_master_shorted = u_harness.u_field.master_shorted_lines[NUM_OUTPUTS-1:0];
  assign cover_stuck_on_any = {u_harness.obs_master_stuck_on_detect, u_harness.obs_stuck_on_detect};
  assign cover_open_any = {u_harness.obs_master_open_detect, u_harness.obs_open_detect};

  cp_start_wait_max :
  cover property (@(posedge clk) disable iff (!rst_n) cover_start_wait_max != '0);

  cp_start_wait_min :
  cover property (@(posedge clk) disable iff (!rst_n) cover_start_wait_min != '0);

  cp_all_sources_toggle :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_run == '1 && master_enable && u_harness.obs_master_run);

  cp_stop_edge_off_slot :
  cover property (@(posedge clk) disable iff (!rst_n)
      (drive & ~u_harness.obs_run & ~cover_slot_now) != '0);

  cp_expiry_stop_running :
  cover property (@(posedge clk) disable iff (!rst_n) u_harness.obs_expiry_stop && drive != '0);

  cp_restart_short_low :
  cover property (@(posedge clk) $changed(stagger_short_lows));

  cp_slot_edges_adjacent :
  cover property (@(posedge clk) $changed(stagger_adjacent_edges));

  cp_master_readback_checked :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_master_settle_count == SETTLE_W'(READBACK_CYCLES) &&
      previous_master_settle_q == SETTLE_W'(READBACK_CYCLES - 1) &&
      u_harness.obs_master_readback_sync == master_enable && master_enable);

  cp_master_open_at_start :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_master_open_detect &&
      u_harness.obs_frame_count == FRAME_W'(READBACK_CYCLES + 1));

  cp_master_open_running :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_master_open_detect && drive != '0);

  cp_master_stuck_on_after_fall :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_master_stuck_on_detect &&
      previous_master_settle_q == SETTLE_W'(READBACK_CYCLES - 1));

  cp_master_stuck_on_low_half :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_harness.obs_master_stuck_on_detect &&
      previous_master_settle_q == SETTLE_W'(READBACK_CYCLES));

  cp_crossed_stuck_on :
  cover property (@(posedge clk) disable iff (!rst_n) (cover_crossed & cover_stuck_on_any) != '0);

  cp_crossed_open_and_stuck_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cover_crossed & cover_stuck_on_any) != '0 && (cover_crossed & cover_open_any) != '0);

  cp_crossed_open_first :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cover_crossed & cover_open_any) != '0 && cover_stuck_on_any == '0 && !cover_stop_latched);

  cp_shorted_stuck_on :
  cover property (@(posedge clk) disable iff (!rst_n) (cover_shorted & cover_stuck_on_any) != '0);

  cp_short_to_master_stuck_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      (cover_master_shorted & u_harness.obs_stuck_on_detect) != '0);

  // ---------------------------------------------------------------------------
  // Bench state, helpers
  // ---------------------------------------------------------------------------

  string             test_name;
  int unsigned       seed;
  // The command the bench means the driver to hold; the refresher repeats it.
  logic        [7:0] current_cmd;
  bit                refresh_on;
  int unsigned       refresh_gap;

  function automatic logic [7:0] random_upper(input logic [7:0] lower);
    return (lower & OUTPUT_MASK) | (8'($urandom) & ~OUTPUT_MASK);
  endfunction

  function automatic logic [7:0] output_bit(input int unsigned index);
    return 8'(1) << index;
  endfunction

  // The frame position of output index's slot; the master enable's is 0.
  function automatic int unsigned slot_position(input int unsigned index);
    return (index + 1) * SLOT_CYCLES;
  endfunction

  // The start rule of the specification: a flit in cycle k that energizes an
  // output that does not run gives its first rise in
  // k + 2 + ((P_n - k - 1) mod HP), frame_count being c mod HP in cycle c.
  function automatic int unsigned start_edge(input int unsigned index,
                                             input int unsigned flit_cycle);
    return flit_cycle + 2 + (slot_position(index) + HALF_PERIOD_CYCLES -
                             (flit_cycle + 1) % HALF_PERIOD_CYCLES) % HALF_PERIOD_CYCLES;
  endfunction

  // A source's slot edges fall in the cycles c with c mod HP = P + 1.
  function automatic bit on_slot_edge(input int unsigned source, input int unsigned edge_cycle);
    int unsigned position;
    position = (source == MASTER_LINE) ? 0 : slot_position(source);
    return edge_cycle != 0 && (edge_cycle - 1) % HALF_PERIOD_CYCLES == position;
  endfunction

  function automatic bit flags_clear();
    return sticky_flags == '0;
  endfunction

  // The same in a loop, the message built only on a failure.
  function automatic void expect_stopped_after(input string what, input int unsigned offset,
                                               input int position);
    checks.check_count++;
    if (!u_harness.all_stopped()) begin
      u_harness.expect_all_stopped($sformatf("%s + %0d (position %0d)", what, offset, position));
    end
  endfunction

  // ---- senders ----

  function automatic int unsigned sender_sent();
    return wide_sender_on ? u_wide_sender.sent_count : u_sender.sent_count;
  endfunction

  function automatic int unsigned sender_queued();
    return wide_sender_on ? u_wide_sender.queued() : u_sender.queued();
  endfunction

  task automatic sender_send(input logic [7:0] data);
    if (wide_sender_on) u_wide_sender.send(data);
    else u_sender.send(data);
  endtask

  task automatic set_gaps(input int unsigned min_gap, input int unsigned max_gap);
    u_sender.set_gaps(min_gap, max_gap);
    u_wide_sender.set_gaps(min_gap, max_gap);
  endtask

  // The cycle of the latest flit sent by send_command.
  int unsigned last_sent_cycle;

  // Queues a command and waits for the cycle in which it is on the channel;
  // the bench's command follows it.
  task automatic send_command(input logic [7:0] data);
    int unsigned ticket;
    int unsigned waited;
    ticket = sender_sent() + sender_queued();
    current_cmd = data & OUTPUT_MASK;
    sender_send(data);
    waited = 0;
    do begin
      u_harness.tick();
      waited++;
    end while (sender_sent() <= ticket && waited < SEND_LIMIT && rst_n === 1'b1);
    if (sender_sent() <= ticket) begin
      checks.report_error($sformatf("bench: flit %02h not sent within %0d cycles", data, SEND_LIMIT
                          ));
    end
    last_sent_cycle = u_harness.now();
  endtask

  task automatic send_flit(input logic [7:0] data, output int unsigned flit_cycle);
    send_command(data);
    flit_cycle = last_sent_cycle;
  endtask

  // A flit in exactly the cycle target, from an idle sender holding a credit.
  task automatic flit_at(input int unsigned target, input logic [7:0] data);
    int unsigned ticket;
    if (u_harness.now() + 1 > target) begin
      checks.report_error($sformatf(
                          "bench: flit for cycle %0d asked in cycle %0d", target, u_harness.now()));
    end
    u_harness.wait_cycle(target - 1);
    if (sender_queued() != 0) checks.report_error("bench: sender busy before a placed flit");
    ticket = sender_sent();
    current_cmd = data & OUTPUT_MASK;
    sender_send(data);
    u_harness.tick();
    if (sender_sent() == ticket || u_harness.now() != target || cmd_valid !== 1'b1) begin
      checks.report_error($sformatf("bench: flit %02h not placed in cycle %0d", data, target));
    end
  endtask

  // ---- reset ----

  // Called just after a clock edge. rst_ni falls inside this cycle, in
  // either half and never on an edge; the outputs must be low at once.
  task automatic begin_reset();
    if (rst_n !== 1'b1) return;
    u_harness.wait_reset_point();
    if (drive != '0) resets_while_running++;
    if (!flags_clear()) resets_with_fault++;
    u_harness.enter_reset();
    refresh_on = 1'b0;
    #1;
    checks.check_count++;
    if (cmd_credit !== 1'b0 || drive !== '0 || master_enable !== 1'b0 || sticky_flags !== '0) begin
      checks.report_error("outputs not low at once when rst_ni fell");
    end
  endtask

  // Releases rst_ni just after a clock edge, hold edges later; with
  // flits_in_reset the channel carries a flit in random cycles of the reset.
  task automatic end_reset(input int unsigned hold, input bit flits_in_reset = 1'b0);
    repeat (hold) begin
      reset_flit_valid = flits_in_reset && chance(70);
      reset_flit_data  = 8'($urandom);
      @(posedge clk);
    end
    #(DRIVE_DELAY);
    reset_flit_valid = 1'b0;
    u_harness.leave_reset();
    current_cmd = 8'h00;
  endtask

  // Reset of driver, senders and field; back in cycle 0 with healthy_i high.
  task automatic restart(input int unsigned hold = RESET_CYCLES, input bit wide = 1'b0);
    begin_reset();
    healthy = 1'b1;
    wide_sender_on = wide;
    u_harness.field_defaults();
    end_reset(hold);
  endtask

  // A restart for a test whose outputs run a long time: a sender without
  // gaps, and the refresher repeating the bench's command.
  task automatic restart_refreshed();
    restart();
    set_gaps(0, 0);
    refresh_gap = QUIET_REFRESH_GAP;
    refresh_on  = 1'b1;
  endtask

  // ---- background processes ----

  // The cycle of the latest falling edge of each drive.
  int unsigned last_fall[NUM_OUTPUTS];
  logic [NUM_OUTPUTS-1:0] drive_seen;

  initial begin
    drive_seen = '0;
    foreach (last_fall[n]) last_fall[n] = NEVER;
    forever begin
      @(posedge clk);
      #(EDGE_WATCH_DELAY);
      if (rst_n !== 1'b1) begin
        drive_seen = '0;
      end else begin
        for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
          if (drive[n] === 1'b0 && drive_seen[n]) last_fall[n] = u_harness.now();
        end
        drive_seen = drive;
      end
    end
  end

  // Repeats the bench's command whenever the channel has been quiet for
  // refresh_gap cycles, so that a long test keeps its outputs fresh. A
  // repeated command is invisible on the drives.
  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (refresh_on && rst_n === 1'b1 && sender_queued() == 0 &&
          (u_harness.u_monitor.last_flit_cycle == NEVER ? u_harness.now() :
           u_harness.now() - u_harness.u_monitor.last_flit_cycle) >= refresh_gap) begin
        sender_send(random_upper(current_cmd));
      end
    end
  end

  // Half-period watch: every run of every output and of the master enable
  // between two of its edges must last exactly HALF_PERIOD_CYCLES.
  bit          run_watch_on;
  int unsigned run_last_edge [NUM_OUTPUTS+1];
  logic        run_last_level[NUM_OUTPUTS+1];
  int unsigned run_count     [NUM_OUTPUTS+1];
  int unsigned run_shortest;
  int unsigned run_longest;

  function automatic void run_watch_start();
    foreach (run_last_edge[n]) begin
      run_last_edge[n]  = NEVER;
      run_last_level[n] = (n == NUM_OUTPUTS) ? master_enable : drive[n];
      run_count[n]      = 0;
    end
    run_shortest = NEVER;
    run_longest  = 0;
    run_watch_on = 1'b1;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (run_watch_on && rst_n === 1'b1) begin
        foreach (run_last_edge[n]) begin
          logic level;
          level = (n == NUM_OUTPUTS) ? master_enable : drive[n];
          if (level !== run_last_level[n]) begin
            if (run_last_edge[n] != NEVER) begin
              int unsigned length;
              length = u_harness.now() - run_last_edge[n];
              run_count[n]++;
              if (length < run_shortest) run_shortest = length;
              if (length > run_longest) run_longest = length;
              if (length != HALF_PERIOD_CYCLES) begin
                checks.report_error($sformatf(
                                    "%s: a run of %0d cycles, expected %0d",
                                    (n == NUM_OUTPUTS) ? "master_enable_o" : $sformatf(
                                        "drive_o[%0d]", n
                                    ),
                                    length,
                                    HALF_PERIOD_CYCLES
                                    ));
              end
            end
            run_last_edge[n]  = u_harness.now();
            run_last_level[n] = level;
          end
        end
      end
    end
  end

  // Phase watch: each output energized at a known cycle and never stopped
  // must be high in the first HALF_PERIOD_CYCLES cycles from its start, low
  // in the next, and so on; an output never energized stays low.
  bit          phase_watch_on;
  int unsigned phase_start    [NUM_OUTPUTS];

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (phase_watch_on && rst_n === 1'b1) begin
        for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
          logic expected;
          expected = 1'b0;
          if (phase_start[n] != NEVER && u_harness.now() >= phase_start[n]) begin
            expected = ((u_harness.now() - phase_start[n]) / HALF_PERIOD_CYCLES) % 2 == 0;
          end
          checks.check_count++;
          if (drive[n] !== expected) begin
            checks.report_mismatch($sformatf("drive_o[%0d] against its own phase", n), $sformatf(
                                   "%b", drive[n]), $sformatf("%b", expected));
          end
        end
      end
    end
  end

  // Stagger watch, in every test: every edge of every drive and of the
  // master enable. A rise falls on its source's slot (a slot edge); a fall
  // falls on its slot or is a stop edge, which ends a high half early. Slot
  // edges of two different sources are at least READBACK_CYCLES + 1 apart
  // (the specification's separation; SC by the frame). Every high half that
  // ends on a slot edge is exactly HP, every low half between slot edges a
  // whole number of HP, exactly HP when the source ran throughout.
  int unsigned stagger_slot_edges;
  int unsigned stagger_stop_edges;
  int unsigned stagger_exact_halves;
  int unsigned stagger_min_separation;
  int unsigned stagger_last_slot_edge[NUM_OUTPUTS+1];
  int unsigned stagger_last_edge[NUM_OUTPUTS+1];
  bit stagger_last_was_slot[NUM_OUTPUTS+1];
  bit stagger_stopped[NUM_OUTPUTS+1];
  logic stagger_level[NUM_OUTPUTS+1];

  function automatic void stagger_clear();
    foreach (stagger_last_edge[source]) begin
      stagger_last_slot_edge[source] = NEVER;
      stagger_last_edge[source] = NEVER;
      stagger_last_was_slot[source] = 1'b0;
      stagger_stopped[source] = 1'b0;
      stagger_level[source] = 1'b0;
    end
  endfunction

  function automatic string source_name(input int unsigned source);
    return (source == MASTER_LINE) ? "master_enable_o" : $sformatf("drive_o[%0d]", source);
  endfunction

  function automatic void stagger_edge(input int unsigned source, input logic level,
                                       input int unsigned edge_cycle);
    bit slot_edge;
    int unsigned length;
    slot_edge = on_slot_edge(source, edge_cycle);
    length = (stagger_last_edge[source] == NEVER) ? NEVER : edge_cycle - stagger_last_edge[source];
    checks.check_count++;
    if (level && !slot_edge) begin
      checks.report_error($sformatf(
                          "%s rose in cycle %0d, off its slot", source_name(source), edge_cycle));
    end
    if (slot_edge) begin
      stagger_slot_edges++;
      foreach (stagger_last_slot_edge[other]) begin
        if (other != source && stagger_last_slot_edge[other] != NEVER) begin
          int unsigned separation;
          separation = edge_cycle - stagger_last_slot_edge[other];
          if (separation < stagger_min_separation) stagger_min_separation = separation;
          if (separation == SLOT_CYCLES) stagger_adjacent_edges++;
          if (separation < READBACK_CYCLES + 1) begin
            checks.report_error($sformatf(
                                "%s edge in cycle %0d, %0d cycles after an edge of %s",
                                source_name(
                                    source
                                ),
                                edge_cycle,
                                separation,
                                source_name(
                                    other
                                )
                                ));
          end
        end
      end
      stagger_last_slot_edge[source] = edge_cycle;
      if (stagger_last_was_slot[source] && length != NEVER) begin
        if (!level && length != HALF_PERIOD_CYCLES) begin
          checks.report_error($sformatf(
                              "%s: a high half of %0d cycles, expected %0d",
                              source_name(
                                  source
                              ),
                              length,
                              HALF_PERIOD_CYCLES
                              ));
        end else if (level && (length % HALF_PERIOD_CYCLES != 0 ||
                               (!stagger_stopped[source] && length != HALF_PERIOD_CYCLES))) begin
          checks.report_error($sformatf(
                              "%s: a low half of %0d cycles%s, expected %0d",
                              source_name(
                                  source
                              ),
                              length,
                              stagger_stopped[source] ? " with a stop" : "",
                              HALF_PERIOD_CYCLES
                              ));
        end else if (length == HALF_PERIOD_CYCLES) begin
          stagger_exact_halves++;
        end
      end
    end else begin
      stagger_stop_edges++;
    end
    if (level && !stagger_last_was_slot[source] && length != NEVER &&
        length < HALF_PERIOD_CYCLES) begin
      stagger_short_lows++;
    end
    if (!slot_edge) begin
      if (length != NEVER && length >= HALF_PERIOD_CYCLES) begin
        checks.report_error(
            $sformatf("%s: a stop edge %0d cycles after its rise", source_name(source), length));
      end
    end
    stagger_last_edge[source] = edge_cycle;
    stagger_last_was_slot[source] = slot_edge;
    stagger_stopped[source] = 1'b0;
  endfunction

  // Bench process: the watch reads the cleared records at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) stagger_clear();
  /* verilator lint_on BLKSEQ */

  initial begin
    stagger_slot_edges = 0;
    stagger_short_lows = 0;
    stagger_adjacent_edges = 0;
    stagger_stop_edges = 0;
    stagger_exact_halves = 0;
    stagger_min_separation = NEVER;
    stagger_clear();
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (rst_n === 1'b1 && checks != null) begin
        foreach (stagger_level[source]) begin
          logic level;
          level = (source == MASTER_LINE) ? master_enable : drive[source];
          if (level !== stagger_level[source]) stagger_edge(source, level, u_harness.now());
          stagger_level[source] = level;
          // the source does not run in this cycle: a low half may run long
          if (source == MASTER_LINE ? !u_harness.u_monitor.model.master_run :
              !u_harness.u_monitor.model.run[source]) begin
            stagger_stopped[source] = 1'b1;
          end
        end
      end
    end
  end

  // ---- waits on the model ----

  // Output index is inside the readback window of an edge in this cycle.
  function automatic bit in_window(input int unsigned index);
    if (index >= NUM_OUTPUTS) $fatal(1, "bench: no output %0d", index);
    return u_harness.u_monitor.model.drive[index] !=
        u_harness.u_monitor.model.previous_drive[index] ||
        u_harness.u_monitor.model.settle_age[index] < READBACK_CYCLES;
  endfunction

  // The cycle of the edge found by the latest wait_for_edge.
  int unsigned last_waited_edge;

  // Waits for the next edge of output index to the given level, as the model
  // predicts it; an error after limit cycles.
  task automatic wait_for_edge(input int unsigned index, input logic level,
                               input int unsigned limit);
    logic level_before;
    int unsigned waited;
    level_before = u_harness.u_monitor.model.drive[index];
    waited = 0;
    last_waited_edge = NEVER;
    forever begin
      u_harness.tick();
      waited++;
      if (u_harness.u_monitor.model.drive[index] == level && level_before != level) begin
        last_waited_edge = u_harness.now();
        return;
      end
      level_before = u_harness.u_monitor.model.drive[index];
      if (waited > limit) begin
        checks.report_error($sformatf(
                            "bench: no %s edge of output %0d within %0d cycles",
                            level ? "rising" : "falling",
                            index,
                            limit
                            ));
        return;
      end
    end
  endtask

  task automatic wait_edge(input int unsigned index, input logic level, input int unsigned limit,
                           output int unsigned edge_cycle);
    wait_for_edge(index, level, limit);
    edge_cycle = last_waited_edge;
  endtask

  // Energizes the outputs of mask one by one, random gaps apart, so that
  // each has its own phase.
  task automatic energize_staggered(input logic [7:0] mask, input int unsigned max_gap);
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      if (mask[n]) begin
        u_harness.tick($urandom_range((max_gap < FRESH_GAP_MAX) ? max_gap : FRESH_GAP_MAX, 1));
        send_command(random_upper(current_cmd | output_bit(n)));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Reset values in reset and in cycle 0, the master enable from cycle 1, the
  // expiry with no flit; and a field that reads back high at reset release.
  task automatic t_reset_values();
    int unsigned last_cycle;
    u_harness.set_cycle_limit(REFRESH_CYCLES + 4 * PERIOD + 200);
    begin_reset();
    healthy = 1'b1;
    wide_sender_on = 1'b0;
    u_harness.field_defaults();
    repeat (RESET_CYCLES) begin
      u_harness.tick();
      u_harness.expect_bit("cmd_credit_o in reset", cmd_credit, 1'b0);
      u_harness.expect_outputs("drive_o in reset", drive, '0);
      u_harness.expect_bit("master_enable_o in reset", master_enable, 1'b0);
      u_harness.expect_no_flags("in reset");
    end
    end_reset(1);
    // cycle 0: the reset table
    u_harness.expect_number("cycle after the release", 32'(u_harness.now()), 32'(0));
    u_harness.expect_bit("cmd_credit_o in cycle 0", cmd_credit, 1'b0);
    u_harness.expect_outputs("drive_o in cycle 0", drive, '0);
    u_harness.expect_bit("master_enable_o in cycle 0", master_enable, 1'b0);
    u_harness.expect_no_flags("cycle 0");
    u_harness.expect_number("sender_credits in cycle 0", 32'(u_harness.obs_sender_credits),
                            32'(SENDER_CREDITS));
    u_harness.expect_outputs("cmd in cycle 0", u_harness.obs_cmd, '0);
    u_harness.expect_number("fresh_count in cycle 0", 32'(u_harness.obs_fresh_count), 32'(0));
    u_harness.expect_bit("expired in cycle 0", u_harness.obs_expired, 1'b0);
    u_harness.expect_outputs("readback_sync in cycle 0", u_harness.obs_readback_sync, '0);
    u_harness.expect_number("frame_count in cycle 0", 32'(u_harness.obs_frame_count), 32'(0));
    u_harness.expect_bit("master_slot in cycle 0", u_harness.obs_master_slot, 1'b1);
    u_harness.expect_outputs("slot in cycle 0", u_harness.obs_slot, '0);
    u_harness.expect_bit("master_readback_sync in cycle 0", u_harness.obs_master_readback_sync,
                         1'b0);
    u_harness.expect_number("master_settle_count in cycle 0",
                            32'(u_harness.obs_master_settle_count), 32'(READBACK_CYCLES));
    u_harness.expect_bit("master_open_fault_o in cycle 0", master_open_fault, 1'b0);
    u_harness.expect_bit("master_stuck_on_fault_o in cycle 0", master_stuck_on_fault, 1'b0);
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      u_harness.expect_number($sformatf("settle_count[%0d] in cycle 0", n),
                              32'(u_harness.obs_settle_count[n]), 32'(READBACK_CYCLES));
    end
    u_harness.expect_outputs("open_detect in cycle 0", u_harness.obs_open_detect, '0);
    u_harness.expect_outputs("stuck_on_detect in cycle 0", u_harness.obs_stuck_on_detect, '0);
    u_harness.expect_outputs("run in cycle 0", u_harness.obs_run, '0);
    u_harness.expect_bit("stop_all in cycle 0", u_harness.obs_stop_all, 1'b0);
    // The master enable is high in cycles 1 .. HP, low in HP+1 .. 2HP, ...;
    // with no flit the expiry cycle is REFRESH_CYCLES and stale_o follows.
    last_cycle = (REFRESH_CYCLES + 1 > 2 * PERIOD) ? REFRESH_CYCLES + 1 : 2 * PERIOD;
    while (u_harness.now() < last_cycle) begin
      u_harness.tick();
      u_harness.expect_bit($sformatf("master_enable_o in cycle %0d", u_harness.now()),
                           master_enable, ((u_harness.now() - 1) / HALF_PERIOD_CYCLES) % 2 == 0);
      u_harness.expect_bit($sformatf("expired in cycle %0d", u_harness.now()),
                           u_harness.obs_expired, u_harness.now() >= REFRESH_CYCLES);
      u_harness.expect_bit($sformatf("stale_o in cycle %0d", u_harness.now()), stale,
                           u_harness.now() >= REFRESH_CYCLES + 1);
      u_harness.expect_outputs("drive_o with no command", drive, '0);
      u_harness.expect_number($sformatf("frame_count in cycle %0d", u_harness.now()),
                              32'(u_harness.obs_frame_count),
                              32'(u_harness.now() % HALF_PERIOD_CYCLES));
    end
    $display("reset_values: master_enable_o high from cycle 1, stale_o from cycle %0d (%0d + 1)",
             REFRESH_CYCLES + 1, REFRESH_CYCLES);

    // A field reading back high at the release: readback_sync in cycle 2, the
    // master enable stopped from cycle 3.
    begin_reset();
    u_harness.u_field.inject(0, FIELD_STUCK_ON);
    end_reset(RESET_CYCLES);
    u_harness.expect_bit("readback_sync[0] in cycle 0 with readback high",
                         u_harness.obs_readback_sync[0], 1'b0);
    u_harness.tick();
    u_harness.expect_bit("readback_sync[0] in cycle 1 with readback high",
                         u_harness.obs_readback_sync[0], 1'b0);
    u_harness.expect_bit("master_enable_o in cycle 1 with readback high", master_enable, 1'b1);
    u_harness.tick();
    u_harness.expect_bit("readback_sync[0] in cycle 2 with readback high",
                         u_harness.obs_readback_sync[0], 1'b1);
    u_harness.expect_bit("stuck_on_detect[0] in cycle 2", u_harness.obs_stuck_on_detect[0], 1'b1);
    u_harness.expect_bit("master_enable_o in cycle 2 with readback high", master_enable, 1'b1);
    u_harness.tick();
    u_harness.expect_bit("stuck_on_fault_o[0] in cycle 3", stuck_on_fault[0], 1'b1);
    u_harness.expect_bit("master_enable_o in cycle 3 with readback high", master_enable, 1'b0);
    u_harness.tick(PERIOD);
    u_harness.expect_bit("master_enable_o a period later", master_enable, 1'b0);
  endtask

  // Every taken flit is credited the clock after, and only then; bursts of a
  // flit every clock (every other clock at SENDER_CREDITS = 1).
  task automatic t_credit_return();
    localparam int unsigned NUM_PHASES = 16;
    localparam int unsigned BURST_FLITS = 40;
    localparam int unsigned RANDOM_FLITS = 40;
    localparam int unsigned RANDOM_GAP_MAX = 6;
    int unsigned burst_first;
    int unsigned burst_last;
    int unsigned expected_span;
    int unsigned flits_before;
    int unsigned credits_before;
    int unsigned burst_flits;
    int unsigned burst_cycles;
    bit taken_before;
    u_harness.set_cycle_limit(
        NUM_PHASES * (2 * BURST_FLITS + RANDOM_FLITS * (RANDOM_GAP_MAX + 2)) + 1000);
    restart();
    burst_flits = 0;
    burst_cycles = 0;
    flits_before = u_harness.u_monitor.flits_total;
    credits_before = u_harness.u_monitor.credits_total;
    for (int unsigned phase = 0; phase < NUM_PHASES; phase++) begin
      bit burst;
      int unsigned phase_flits;
      burst = phase % 2 == 0;
      phase_flits = burst ? BURST_FLITS : RANDOM_FLITS;
      if (burst) set_gaps(0, 0);
      else set_gaps(0, RANDOM_GAP_MAX);
      burst_first = NEVER;
      burst_last  = NEVER;
      for (int unsigned index = 0; index < phase_flits; index++) begin
        sender_send(8'($urandom));
      end
      taken_before = 1'b0;
      while (sender_queued() != 0 || cmd_valid === 1'b1) begin
        u_harness.tick();
        // the pulse answers the flit of the cycle before, and nothing else
        u_harness.expect_bit("cmd_credit_o against the flit of the cycle before", cmd_credit,
                             taken_before);
        u_harness.expect_number("sender_credits + cmd_credit_o",
                                32'(u_harness.obs_sender_credits) + 32'(cmd_credit),
                                32'(SENDER_CREDITS));
        u_harness.expect_bit("protocol_violation from an honest sender",
                             u_harness.obs_protocol_violation, 1'b0);
        taken_before = u_harness.port_flit_taken;
        if (burst && u_harness.port_flit_taken) begin
          if (burst_first == NEVER) burst_first = u_harness.now();
          burst_last = u_harness.now();
        end
      end
      u_harness.tick();
      u_harness.expect_bit("cmd_credit_o after the last flit", cmd_credit, taken_before);
      if (burst) begin
        // SENDER_CREDITS >= 2: a flit every clock; 1: every other clock.
        expected_span = (SENDER_CREDITS >= 2) ? BURST_FLITS : 2 * BURST_FLITS - 1;
        u_harness.expect_number("cycles spanned by a burst", 32'(burst_last - burst_first + 1),
                                32'(expected_span));
        burst_flits += BURST_FLITS;
        burst_cycles += burst_last - burst_first + 1;
      end
      u_harness.tick($urandom_range(4, 1));
    end
    u_harness.expect_no_flags("after the credit traffic");
    u_harness.expect_number("credits returned against flits taken",
                            32'(u_harness.u_monitor.credits_total - credits_before),
                            32'(u_harness.u_monitor.flits_total - flits_before));
    $display("credit_return: %0d flits, each credited 1 cycle after it, none otherwise",
             u_harness.u_monitor.flits_total - flits_before);
    $display("credit_return: bursts of %0d flits in %0d cycles: %0d.%02d flits per clock",
             burst_flits, burst_cycles, burst_flits / burst_cycles,
             (100 * burst_flits / burst_cycles) % 100);
  endtask

  // SENDER_CREDITS = 1: a flit in the pulse cycle is a violation and is
  // dropped; SENDER_CREDITS >= 2: no sender can cause one.
  task automatic t_protocol_fault();
    localparam int unsigned ROUNDS = 4;
    localparam int unsigned BURST_FLITS = 300;
    int unsigned flit_cycle;
    int unsigned later_cycle;
    logic [7:0] kept;
    logic [7:0] dropped;
    logic [7:0] later;
    if (SENDER_CREDITS == 1) begin
      u_harness.set_cycle_limit(ROUNDS * (6 * PERIOD + 400));
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        restart();
        set_gaps(0, 0);
        u_harness.field_defaults();
        send_command(random_upper(8'h01));
        // output 0 running and high, anywhere in a high half
        wait_for_edge(0, 1'b1, PERIOD + HALF_PERIOD_CYCLES + 4);
        u_harness.tick($urandom_range(HALF_PERIOD_CYCLES - 3, 0));
        kept = random_upper(8'h01 | (8'($urandom) & OUTPUT_MASK));
        dropped = random_upper(~kept);
        send_flit(kept, flit_cycle);
        // j = flit_cycle: the flit of j+1 finds S = 0, in the pulse cycle
        u_sender.violate_next();
        u_sender.send(dropped);
        u_harness.tick();
        u_harness.expect_number("cycle of the dropped flit", 32'(u_harness.now()),
                                32'(flit_cycle + 1));
        u_harness.expect_bit("cmd_valid_i in j+1", cmd_valid, 1'b1);
        u_harness.expect_bit("cmd_credit_o in j+1", cmd_credit, 1'b1);
        u_harness.expect_number("sender_credits in j+1", 32'(u_harness.obs_sender_credits), 32'(0));
        u_harness.expect_bit("protocol_violation in j+1", u_harness.obs_protocol_violation, 1'b1);
        u_harness.expect_bit("flit_taken in j+1", u_harness.obs_flit_taken, 1'b0);
        u_harness.expect_bit("protocol_fault_o in j+1", protocol_fault, 1'b0);
        u_harness.tick();
        u_harness.expect_bit("violation_done() of the sender", u_sender.violation_done(), 1'b1);
        u_harness.expect_bit("protocol_fault_o in j+2", protocol_fault, 1'b1);
        u_harness.expect_bit("cmd_credit_o in j+2: the dropped flit is not credited", cmd_credit,
                             1'b0);
        u_harness.expect_outputs("cmd in j+2: the dropped flit is not loaded", u_harness.obs_cmd,
                                 kept[NUM_OUTPUTS-1:0]);
        u_harness.expect_number("fresh_count in j+2: no restart by the dropped flit",
                                32'(u_harness.obs_fresh_count), 32'(1));
        u_harness.expect_all_stopped("j+2 after the violation");
        // later flits are taken and credited as usual
        for (int unsigned index = 0; index < 6; index++) begin
          u_harness.tick($urandom_range(3, 1));
          later = 8'($urandom);
          send_flit(later, later_cycle);
          u_harness.expect_bit("flit_taken after the fault", u_harness.obs_flit_taken, 1'b1);
          u_harness.tick();
          u_harness.expect_number("cycle of the credit", 32'(u_harness.now()),
                                  32'(later_cycle + 1));
          u_harness.expect_bit("cmd_credit_o after a flit after the fault", cmd_credit, 1'b1);
          u_harness.expect_outputs("cmd after a flit after the fault", u_harness.obs_cmd,
                                   later[NUM_OUTPUTS-1:0]);
          u_harness.expect_all_stopped("after the protocol fault");
        end
        u_harness.tick(PERIOD);
        u_harness.expect_all_stopped("a period after the protocol fault");
        u_harness.expect_bit("protocol_fault_o stays", protocol_fault, 1'b1);
      end
      u_harness.expect_event("protocol_violation");
      $display("protocol_fault: %0d violations in the pulse cycle, each dropped and latched",
               ROUNDS);
    end else begin
      u_harness.set_cycle_limit(4 * BURST_FLITS + 400);
      for (int unsigned wide = 0; wide < 2; wide++) begin
        restart(RESET_CYCLES, wide == 1);
        set_gaps(0, 0);
        for (int unsigned index = 0; index < BURST_FLITS; index++) sender_send(8'($urandom));
        while (sender_queued() != 0 || cmd_valid === 1'b1) begin
          u_harness.tick();
          u_harness.expect_bit("protocol_violation", u_harness.obs_protocol_violation, 1'b0);
          if (u_harness.obs_sender_credits == 0)
            checks.report_error("S reached 0 with SENDER_CREDITS >= 2");
        end
        u_harness.tick(2);
        u_harness.expect_bit("protocol_fault_o", protocol_fault, 1'b0);
        $display(
            "protocol_fault: a sender holding %0d credits sent %0d flits back to back: no fault",
            wide == 1 ? WIDE_SENDER_CREDITS : SENDER_CREDITS, BURST_FLITS);
      end
      if (u_harness.u_monitor.events_of("protocol_violation") != 0) begin
        checks.report_error("a protocol violation with SENDER_CREDITS >= 2");
      end
    end
  endtask

  // A flit in k that energizes an output: its drive low until its slot and
  // high from k + 2 + ((P_n - k - 1) mod HP), 2 to HP + 1 clocks, against
  // every frame position (all of them on a short frame); a flit that
  // de-energizes it: low from k+2, also cutting a high half short; the unused
  // bits do nothing. Prints the start and stop latencies.
  task automatic t_cmd_latency();
    int unsigned positions;
    int unsigned flit_cycle;
    int unsigned energized;
    int unsigned deenergized;
    int unsigned cut_short;
    int unsigned start_min;
    int unsigned start_max;
    int unsigned stop_latency;
    int unsigned rise_cycle;
    logic high_before;
    logic [7:0] data;
    positions = (HALF_PERIOD_CYCLES <= 40) ? HALF_PERIOD_CYCLES : 18;
    start_min = NEVER;
    start_max = 0;
    stop_latency = 0;
    u_harness.set_cycle_limit(
        NUM_OUTPUTS * positions * (4 * PERIOD + 40) + UPPER_VALUES * 8 + 4 * PERIOD + 2000);
    restart_refreshed();
    energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    energized   = 0;
    deenergized = 0;
    cut_short   = 0;
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      send_command(random_upper(current_cmd & ~output_bit(n)));
      u_harness.tick(2);
      for (int unsigned trial = 0; trial < positions; trial++) begin
        int unsigned position;
        int unsigned waited;
        // the frame position of the flit: each one on a short frame; else
        // the two ends of the wait (the slot in the flit's cycle, HP + 1,
        // and in the next, 2) and random ones
        if (HALF_PERIOD_CYCLES <= 40) position = trial;
        else if (trial == 0) position = slot_position(n);
        else if (trial == 1)
          position = (slot_position(n) + HALF_PERIOD_CYCLES - 1) % HALF_PERIOD_CYCLES;
        else position = $urandom_range(HALF_PERIOD_CYCLES - 1, 0);
        // the flit is sent in the cycle after the one it is queued in
        // and leaves only from an idle sender that holds a credit
        waited = 0;
        while ((u_harness.u_monitor.model.frame_count != (position + HALF_PERIOD_CYCLES - 1) %
                HALF_PERIOD_CYCLES || sender_queued() != 0 ||
                u_sender.credits_q + int'(cmd_credit) == 0) && waited < 8 * HALF_PERIOD_CYCLES) begin
          u_harness.tick();
          waited++;
        end
        data = random_upper(current_cmd | output_bit(n));
        send_flit(data, flit_cycle);
        rise_cycle = start_edge(n, flit_cycle);
        while (u_harness.now() < rise_cycle) begin
          u_harness.tick();
          if (u_harness.now() < rise_cycle && drive[n] !== 1'b0) begin
            checks.report_error($sformatf(
                                "drive_o[%0d] high in cycle %0d, before its first slot edge in %0d",
                                n,
                                u_harness.now(),
                                rise_cycle
                                ));
          end
        end
        u_harness.expect_bit($sformatf("drive_o[%0d] in its first slot edge cycle", n), drive[n],
                             1'b1);
        if (drive[n] === 1'b1) begin
          if (rise_cycle - flit_cycle < start_min) start_min = rise_cycle - flit_cycle;
          if (rise_cycle - flit_cycle > start_max) start_max = rise_cycle - flit_cycle;
        end
        if (rise_cycle - flit_cycle > START_LATENCY_TARGET) begin
          checks.report_error($sformatf(
                              "start latency %0d above the target %0d",
                              rise_cycle - flit_cycle,
                              START_LATENCY_TARGET
                              ));
        end
        energized++;
        if (trial % 2 == 0) begin
          u_harness.tick($urandom_range(PERIOD, 1));
        end else begin
          // stop inside a high half, cutting it short
          if (drive[n] !== 1'b1) wait_for_edge(n, 1'b1, PERIOD + HALF_PERIOD_CYCLES + 4);
          u_harness.tick($urandom_range(HALF_PERIOD_CYCLES - 2, 0) / 2);
        end
        data = random_upper(current_cmd & ~output_bit(n));
        send_flit(data, flit_cycle);
        u_harness.tick();
        high_before = drive[n];
        if (drive[n] === 1'b1 && !on_slot_edge(n, flit_cycle + 2)) cut_short++;
        u_harness.tick();
        u_harness.expect_bit($sformatf("drive_o[%0d] in k+2 of its stop", n), drive[n], 1'b0);
        if (high_before === 1'b1 && drive[n] === 1'b0 && stop_latency < 2) stop_latency = 2;
        if (drive[n] !== 1'b0) stop_latency = NEVER;
        deenergized++;
        repeat (READBACK_CYCLES + 1) begin
          u_harness.tick();
          u_harness.expect_bit($sformatf("drive_o[%0d] after its stop", n), drive[n], 1'b0);
        end
      end
      send_command(random_upper(current_cmd | output_bit(n)));
    end
    // every value of the unused bits, on flits that keep the command
    for (int unsigned upper = 0; upper < UPPER_VALUES; upper++) begin
      data = (current_cmd & OUTPUT_MASK) | 8'((upper << NUM_OUTPUTS) & 32'hFF);
      send_flit(data, flit_cycle);
      u_harness.tick();
      u_harness.expect_outputs("cmd after a flit with unused bits", u_harness.obs_cmd,
                               current_cmd[NUM_OUTPUTS-1:0]);
    end
    u_harness.expect_no_flags("after the command changes");
    if (cut_short == 0) checks.report_error("no stop cut a high half short");
    if (start_min != 2 || start_max != HALF_PERIOD_CYCLES + 1) begin
      checks.report_error($sformatf(
                          "start latencies %0d .. %0d measured, the frame's ends 2 .. %0d not both reached",
                          start_min,
                          start_max,
                          HALF_PERIOD_CYCLES + 1
                          ));
    end
    $display(
        "cmd_latency: flit to first edge measured %0d .. %0d clocks on a start (target at most %0d = HP + 2), %0d on a stop of a high drive (target at most 2)",
        start_min, start_max, START_LATENCY_TARGET, stop_latency);
    $display(
        "cmd_latency: %0d starts, each on its slot as the start rule gives, and %0d stops, each 2 clocks after its flit (%0d cutting a high half short); %0d values of the unused bits",
        energized, deenergized, cut_short, UPPER_VALUES);
  endtask

  // Re-commands leave a running output's phase alone; every output runs on
  // the phase of its own start.
  task automatic t_phase_keep();
    localparam int unsigned NUM_FLITS = 48;
    int unsigned flit_cycle;
    int unsigned same_byte;
    int unsigned new_output;
    int unsigned other_bits;
    int unsigned gap_max;
    logic [7:0] data;
    gap_max = (HALF_PERIOD_CYCLES / 2 > 1) ? HALF_PERIOD_CYCLES / 2 : 1;
    if (gap_max > FRESH_GAP_MAX) gap_max = FRESH_GAP_MAX;
    u_harness.set_cycle_limit(NUM_FLITS * (gap_max + 8) + 200);
    restart();
    set_gaps(0, 0);
    // the refresher repeats the bench's command, invisible on the drives
    refresh_gap = QUIET_REFRESH_GAP;
    refresh_on  = 1'b1;
    foreach (phase_start[n]) phase_start[n] = NEVER;
    phase_watch_on = 1'b1;
    send_flit(random_upper(8'h01), flit_cycle);
    phase_start[0] = start_edge(0, flit_cycle);
    same_byte = 0;
    new_output = 0;
    other_bits = 0;
    for (int unsigned index = 0; index < NUM_FLITS; index++) begin
      int unsigned idle_output;
      u_harness.tick($urandom_range(gap_max, 1));
      idle_output = NEVER;
      for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
        if (phase_start[n] == NEVER && idle_output == NEVER) idle_output = n;
      end
      if (idle_output != NEVER && chance(30)) begin
        data = random_upper(current_cmd | output_bit(idle_output));
        send_flit(data, flit_cycle);
        phase_start[idle_output] = start_edge(idle_output, flit_cycle);
        new_output++;
      end else if (chance(50)) begin
        data = current_cmd;
        send_flit(data, flit_cycle);
        same_byte++;
      end else begin
        data = random_upper(current_cmd);
        send_flit(data, flit_cycle);
        other_bits++;
      end
    end
    u_harness.tick(PERIOD + HALF_PERIOD_CYCLES);
    phase_watch_on = 1'b0;
    u_harness.expect_no_flags("after the re-commands");
    if (same_byte == 0) checks.report_error("no re-command with the same byte");
    if (NUM_OUTPUTS > 1 && new_output == 0)
      checks.report_error("no output energized beside one running");
    $display(
        "phase_keep: %0d re-commands with the same byte, %0d with other bits, %0d outputs started beside running ones: no phase moved",
        same_byte, other_bits, new_output);
  endtask

  // Every high and low run of every output and of the master enable lasts
  // exactly HALF_PERIOD_CYCLES, over at least eight periods.
  task automatic t_half_period();
    localparam int unsigned MIN_PERIODS = 8;
    int unsigned watch_cycles;
    watch_cycles = (MIN_PERIODS + 1) * PERIOD;
    u_harness.set_cycle_limit(NUM_OUTPUTS * (HALF_PERIOD_CYCLES + 8) + watch_cycles + 500);
    restart_refreshed();
    run_watch_start();
    energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    u_harness.tick(watch_cycles);
    run_watch_on = 1'b0;
    for (int unsigned n = 0; n <= NUM_OUTPUTS; n++) begin
      if (run_count[n] < 2 * MIN_PERIODS) begin
        checks.report_error($sformatf(
                            "%s: only %0d runs measured",
                            (n == NUM_OUTPUTS) ? "master_enable_o" : $sformatf(
                                "drive_o[%0d]", n
                            ),
                            run_count[n]
                            ));
      end
    end
    u_harness.expect_no_flags("after the toggling");
    $display(
        "half_period: %0d outputs and the master enable, runs of %0d to %0d cycles, %0d expected",
        NUM_OUTPUTS, run_shortest, run_longest, HALF_PERIOD_CYCLES);
  endtask

  // Fields of every latency up to READBACK_CYCLES - 3, with jitter: no fault
  // over thousands of edges.
  task automatic t_readback_follow();
    localparam int unsigned TOTAL_EDGES = 2400;
    int unsigned latencies[$];
    int unsigned edge_target;
    int unsigned edges_before;
    int unsigned edges_seen;
    int unsigned gap_max;
    if (READBACK_CYCLES - 3 <= 8) begin
      for (int unsigned latency = 0; latency <= READBACK_CYCLES - 3; latency++) begin
        latencies.push_back(latency);
      end
    end else begin
      latencies = '{0, 1, (READBACK_CYCLES - 3) / 2, READBACK_CYCLES - 3};
    end
    edge_target = TOTAL_EDGES / latencies.size();
    // A command is held long enough for its outputs to reach their slots
    // (up to HP + 1 clocks) in most cases; the refresher keeps it fresh.
    gap_max = (PERIOD < 200) ? PERIOD : 200;
    u_harness.set_cycle_limit(
        TOTAL_EDGES * (gap_max + 4 + 2 * PERIOD / (NUM_OUTPUTS + 1)) + latencies.size() * 100);
    edges_seen = 0;
    foreach (latencies[i]) begin
      restart_refreshed();
      u_harness.u_field.set_all_latencies(latencies[i]);
      u_harness.u_field.set_jitter(JITTER_PERCENT);
      edges_before = u_harness.u_monitor.edges_total;
      while (u_harness.u_monitor.edges_total - edges_before < edge_target &&
             checks.error_count == 0) begin
        u_harness.tick($urandom_range(gap_max, 1));
        send_command(8'($urandom));
      end
      u_harness.tick(READBACK_CYCLES + 4);
      u_harness.expect_no_flags($sformatf("field latency %0d", latencies[i]));
      $display("readback_follow: field latency %0d (lag %0d..%0d): %0d edges, no fault",
               latencies[i], latencies[i] + 2, latencies[i] + 3,
               u_harness.u_monitor.edges_total - edges_before);
      edges_seen += u_harness.u_monitor.edges_total - edges_before;
    end
    if (edges_seen < TOTAL_EDGES) checks.report_error("fewer edges than planned");
  endtask

  // The readback of one edge reaching readback_sync exactly lag cycles
  // after it: a lag of READBACK_CYCLES passes, one more faults.
  task automatic expect_lag_passes(input int unsigned index, input int unsigned edge_cycle,
                                   input logic level);
    string what;
    what = $sformatf(
        "output %0d, %s edge in %0d, lag %0d",
        index,
        level ? "rising" : "falling",
        edge_cycle,
        READBACK_CYCLES
    );
    u_harness.wait_cycle(edge_cycle + READBACK_CYCLES - 1);
    u_harness.expect_bit($sformatf("%s: readback_sync a cycle early", what),
                         u_harness.obs_readback_sync[index], !level);
    u_harness.tick();
    u_harness.expect_bit($sformatf("%s: readback_sync in the first checked cycle", what),
                         u_harness.obs_readback_sync[index], level);
    u_harness.expect_bit($sformatf("%s: open_detect", what), u_harness.obs_open_detect[index],
                         1'b0);
    u_harness.expect_bit($sformatf("%s: stuck_on_detect", what),
                         u_harness.obs_stuck_on_detect[index], 1'b0);
  endtask

  // One output alone, a field without latency or jitter, fresh commands.
  task automatic restart_exact_field();
    restart_refreshed();
    u_harness.u_field.set_all_latencies(0);
    u_harness.u_field.set_jitter(0);
  endtask

  // Every output, rising and falling edges, by start, toggle and stop: a lag
  // of READBACK_CYCLES passes; READBACK_CYCLES + 1 faults in e + RB, open on
  // a rise, stuck-on on a fall.
  task automatic t_readback_window_edge();
    int unsigned flit_cycle;
    int unsigned edge_cycle;
    int unsigned passes;
    int unsigned faults;
    passes = 0;
    faults = 0;
    u_harness.set_cycle_limit(NUM_OUTPUTS * (8 * PERIOD + 400));
    for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
      // lag READBACK_CYCLES on a start, a toggle fall, a toggle rise and a stop
      restart_exact_field();
      u_harness.u_field.late_edge(n, 1'b1, READBACK_CYCLES);
      send_flit(random_upper(output_bit(n)), flit_cycle);
      expect_lag_passes(n, start_edge(n, flit_cycle), 1'b1);
      u_harness.u_field.late_edge(n, 1'b0, READBACK_CYCLES);
      wait_edge(n, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
      expect_lag_passes(n, edge_cycle, 1'b0);
      u_harness.u_field.late_edge(n, 1'b1, READBACK_CYCLES);
      wait_edge(n, 1'b1, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
      expect_lag_passes(n, edge_cycle, 1'b1);
      u_harness.u_field.late_edge(n, 1'b0, READBACK_CYCLES);
      send_flit(random_upper(8'h00), flit_cycle);
      u_harness.tick(2);
      u_harness.expect_bit($sformatf("drive_o[%0d] low from k+2 of its stop", n), drive[n], 1'b0);
      // the stop's edge, or the toggle's if the half ended first
      expect_lag_passes(n, last_fall[n], 1'b0);
      passes += 4;
      // lag READBACK_CYCLES + 1 on a rise: a start for even outputs, a
      // toggle rise for odd ones
      if (n % 2 == 0) begin
        u_harness.u_field.late_edge(n, 1'b1, READBACK_CYCLES + 1);
        send_flit(random_upper(output_bit(n)), flit_cycle);
        edge_cycle = start_edge(n, flit_cycle);
      end else begin
        send_flit(random_upper(output_bit(n)), flit_cycle);
        u_harness.wait_cycle(start_edge(n, flit_cycle) + 1);
        u_harness.u_field.late_edge(n, 1'b1, READBACK_CYCLES + 1);
        wait_edge(n, 1'b1, 2 * PERIOD, edge_cycle);
      end
      u_harness.wait_cycle(edge_cycle + READBACK_CYCLES);
      u_harness.expect_bit($sformatf("readback_sync[%0d] in e + RB of a late rise", n),
                           u_harness.obs_readback_sync[n], 1'b0);
      u_harness.expect_bit($sformatf("open_detect[%0d] in e + RB of a late rise", n),
                           u_harness.obs_open_detect[n], 1'b1);
      u_harness.tick();
      u_harness.expect_bit($sformatf("open_fault_o[%0d] in e + RB + 1", n), open_fault[n], 1'b1);
      u_harness.expect_bit($sformatf("drive_o[%0d] in e + RB + 1", n), drive[n], 1'b0);
      u_harness.expect_bit("stop_all after an open fault", u_harness.obs_stop_all, 1'b0);
      faults++;
      // lag READBACK_CYCLES + 1 on a fall: a toggle fall for even outputs, a
      // stop for odd ones
      restart_exact_field();
      send_flit(random_upper(output_bit(n)), flit_cycle);
      if (n % 2 == 0) begin
        u_harness.wait_cycle(start_edge(n, flit_cycle));
        u_harness.u_field.late_edge(n, 1'b0, READBACK_CYCLES + 1);
        wait_edge(n, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
      end else begin
        u_harness.wait_cycle(start_edge(n, flit_cycle));
        u_harness.u_field.late_edge(n, 1'b0, READBACK_CYCLES + 1);
        send_flit(random_upper(8'h00), flit_cycle);
        u_harness.tick(2);
        edge_cycle = last_fall[n];
      end
      u_harness.wait_cycle(edge_cycle + READBACK_CYCLES);
      u_harness.expect_bit($sformatf("readback_sync[%0d] in f + RB of a late fall", n),
                           u_harness.obs_readback_sync[n], 1'b1);
      u_harness.expect_bit($sformatf("stuck_on_detect[%0d] in f + RB of a late fall", n),
                           u_harness.obs_stuck_on_detect[n], 1'b1);
      u_harness.tick();
      u_harness.expect_bit($sformatf("stuck_on_fault_o[%0d] in f + RB + 1", n), stuck_on_fault[n],
                           1'b1);
      u_harness.expect_all_stopped("f + RB + 1 after a late fall");
      faults++;
    end
    u_harness.expect_event("open_detect");
    u_harness.expect_event("stuck_on_detect");
    $display(
        "readback_window_edge: %0d edges with lag %0d passed, %0d edges with lag %0d faulted in e + %0d",
        passes, READBACK_CYCLES, faults, READBACK_CYCLES + 1, READBACK_CYCLES);
  endtask

  // After an open detection in cycle d: the flag and the drive low from d+1,
  // the rest going on, commands no longer starting the output.
  task automatic expect_open_effects(input int unsigned index, input int unsigned expected_detect,
                                     input string what);
    int unsigned detect_cycle;
    int unsigned master_edges;
    logic master_before;
    u_harness.wait_cycle(expected_detect + 1);
    detect_cycle = u_harness.u_monitor.first_open_detect[index];
    u_harness.expect_number($sformatf("%s: open detection cycle of output %0d", what, index),
                            32'(detect_cycle), 32'(expected_detect));
    u_harness.expect_bit($sformatf("%s: open_fault_o[%0d] in d+1", what, index), open_fault[index],
                         1'b1);
    u_harness.expect_bit($sformatf("%s: drive_o[%0d] in d+1", what, index), drive[index], 1'b0);
    u_harness.expect_bit($sformatf("%s: stop_all", what), u_harness.obs_stop_all, 1'b0);
    master_edges  = 0;
    master_before = master_enable;
    send_command(random_upper(current_cmd | output_bit(index)));
    repeat (PERIOD + 2) begin
      u_harness.tick();
      if (master_enable !== master_before) master_edges++;
      master_before = master_enable;
      u_harness.expect_bit($sformatf("%s: drive_o[%0d] after its open fault", what, index),
                           drive[index], 1'b0);
    end
    if (master_edges == 0) checks.report_error($sformatf("%s: the master enable stopped", what));
    u_harness.expect_bit($sformatf("%s: protocol, health and stuck-on flags", what),
                         cover_stop_latched, 1'b0);
  endtask

  task automatic t_open_circuit();
    localparam int unsigned NUM_CASES = 4;
    int unsigned flit_cycle;
    int unsigned edge_cycle;
    int unsigned inject_cycle;
    int unsigned expected;
    int unsigned index;
    string case_name;
    u_harness.set_cycle_limit(NUM_CASES * (8 * PERIOD + 200) + NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    for (int unsigned case_index = 0; case_index < NUM_CASES; case_index++) begin
      restart_refreshed();
      index = case_index % NUM_OUTPUTS;
      energize_staggered(OUTPUT_MASK & ~output_bit(index), HALF_PERIOD_CYCLES);
      case (case_index)
        0: begin
          case_name = "open in the window of a rise";
          send_flit(random_upper(current_cmd | output_bit(index)), flit_cycle);
          edge_cycle = start_edge(index, flit_cycle);
          u_harness.wait_cycle(edge_cycle + $urandom_range(READBACK_CYCLES - 2, 0));
          u_harness.u_field.inject(index, FIELD_OPEN);
          expected = edge_cycle + READBACK_CYCLES;
        end
        1: begin
          case_name = "open after the window in a high half";
          send_flit(random_upper(current_cmd | output_bit(index)), flit_cycle);
          edge_cycle = start_edge(index, flit_cycle);
          if (READBACK_CYCLES + 2 <= HALF_PERIOD_CYCLES - 1) begin
            inject_cycle = edge_cycle + $urandom_range(HALF_PERIOD_CYCLES - 3, READBACK_CYCLES - 1);
          end else begin
            // the high half has no cycle after its checked one
            inject_cycle = edge_cycle + READBACK_CYCLES - 2;
          end
          u_harness.wait_cycle(inject_cycle);
          u_harness.u_field.inject(index, FIELD_OPEN);
          expected = (inject_cycle + 2 > edge_cycle + READBACK_CYCLES) ? inject_cycle + 2 :
              edge_cycle + READBACK_CYCLES;
        end
        2: begin
          case_name = "open in a low half";
          send_flit(random_upper(current_cmd | output_bit(index)), flit_cycle);
          wait_edge(index, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
          u_harness.wait_cycle(edge_cycle + $urandom_range(HALF_PERIOD_CYCLES - 1, 0));
          u_harness.u_field.inject(index, FIELD_OPEN);
          expected = edge_cycle + HALF_PERIOD_CYCLES + READBACK_CYCLES;
        end
        default: begin
          case_name = "open on an idle output";
          u_harness.u_field.inject(index, FIELD_OPEN);
          u_harness.tick($urandom_range(HALF_PERIOD_CYCLES, 1));
          u_harness.expect_bit("open_fault_o of an idle open output", open_fault[index], 1'b0);
          send_flit(random_upper(current_cmd | output_bit(index)), flit_cycle);
          expected = start_edge(index, flit_cycle) + READBACK_CYCLES;
        end
      endcase
      expect_open_effects(index, expected, case_name);
      $display("open_circuit: %s, output %0d: detected in cycle %0d as expected, latched off",
               case_name, index, expected);
    end
  endtask

  task automatic t_stuck_off();
    int unsigned flit_cycle;
    int unsigned edge_cycle;
    int unsigned index;
    int unsigned expected;
    u_harness.set_cycle_limit(2 * (8 * PERIOD + 200) + NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    for (int unsigned trial = 0; trial < 2; trial++) begin
      restart_refreshed();
      index = $urandom_range(NUM_OUTPUTS - 1, 0);
      energize_staggered(OUTPUT_MASK & ~output_bit(index), HALF_PERIOD_CYCLES);
      send_flit(random_upper(current_cmd | output_bit(index)), flit_cycle);
      edge_cycle = start_edge(index, flit_cycle);
      if (trial == 0) begin
        // in a high half, after its window: the fall still reads back
        u_harness.wait_cycle(edge_cycle + $urandom_range(HALF_PERIOD_CYCLES - 1, READBACK_CYCLES));
        expected = edge_cycle + PERIOD + READBACK_CYCLES;
      end else begin
        wait_edge(index, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
        u_harness.tick($urandom_range(HALF_PERIOD_CYCLES - 1, 0));
        expected = edge_cycle + HALF_PERIOD_CYCLES + READBACK_CYCLES;
      end
      u_harness.u_field.inject(index, FIELD_STUCK_OFF);
      expect_open_effects(index, expected,
                          trial == 0 ? "stuck-off in a high half" : "stuck-off in a low half");
      $display("stuck_off: output %0d detected in cycle %0d, %0d after its next rising edge",
               index, expected, READBACK_CYCLES);
    end
  endtask

  task automatic t_intermittent_open();
    int unsigned edge_cycle;
    int unsigned index;
    int unsigned expected;
    u_harness.set_cycle_limit(8 * PERIOD + 400 + NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    restart_refreshed();
    index = $urandom_range(NUM_OUTPUTS - 1, 0);
    energize_staggered(OUTPUT_MASK & ~output_bit(index), HALF_PERIOD_CYCLES);
    send_command(random_upper(current_cmd | output_bit(index)));
    wait_edge(index, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
    u_harness.tick($urandom_range(HALF_PERIOD_CYCLES - 1, 0));
    u_harness.u_field.inject(index, FIELD_MISSING_PULSE);
    expected = edge_cycle + HALF_PERIOD_CYCLES + READBACK_CYCLES;
    expect_open_effects(index, expected, "one missing readback pulse");
    u_harness.tick(PERIOD);
    u_harness.expect_bit("open_fault_o after the field is healthy again", open_fault[index], 1'b1);
    u_harness.expect_bit("drive_o after the field is healthy again", drive[index], 1'b0);
    $display("intermittent_open: output %0d missed one pulse, latched off from cycle %0d", index,
             expected + 1);
  endtask

  // Stuck-on detected in cycle d: the flag, every drive and the master
  // enable low from d+1 and until reset.
  task automatic expect_stuck_on_effects(input int unsigned index,
                                         input int unsigned expected_detect, input string what);
    u_harness.wait_cycle(expected_detect);
    u_harness.expect_bit($sformatf("%s: stuck_on_detect[%0d] in d", what, index),
                         u_harness.obs_stuck_on_detect[index], 1'b1);
    u_harness.tick();
    u_harness.expect_number($sformatf("%s: stuck-on detection cycle of output %0d", what, index),
                            32'(u_harness.u_monitor.first_stuck_on_detect[index]),
                            32'(expected_detect));
    u_harness.expect_bit($sformatf("%s: stuck_on_fault_o[%0d] in d+1", what, index),
                         stuck_on_fault[index], 1'b1);
    u_harness.expect_all_stopped($sformatf("%s: d+1", what));
    repeat (PERIOD + 2) begin
      u_harness.tick();
      u_harness.expect_all_stopped($sformatf("%s: after d+1", what));
    end
  endtask

  task automatic t_stuck_on_idle();
    int unsigned index;
    int unsigned inject_cycle;
    int unsigned health_cycle;
    logic [7:0] running;
    u_harness.set_cycle_limit(3 * (6 * PERIOD + 300) + 3 * NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    // an idle output reads back high while the others (or the master) run
    restart_refreshed();
    index = $urandom_range(NUM_OUTPUTS - 1, 0);
    energize_staggered(OUTPUT_MASK & ~output_bit(index), HALF_PERIOD_CYCLES);
    u_harness.tick($urandom_range(PERIOD, 1));
    inject_cycle = u_harness.now();
    u_harness.u_field.inject(index, FIELD_STUCK_ON);
    expect_stuck_on_effects(index, inject_cycle + 2, "stuck-on on an idle output");
    // an output latched off by an open fault reads back high
    restart_refreshed();
    energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    u_harness.wait_cycle(u_harness.now() + READBACK_CYCLES + 2);
    u_harness.u_field.inject(index, FIELD_OPEN);
    inject_cycle = u_harness.now();
    while (open_fault[index] !== 1'b1 && u_harness.now() < inject_cycle + 4 * PERIOD)
      u_harness.tick();
    u_harness.expect_bit("open_fault_o before the stuck-on", open_fault[index], 1'b1);
    u_harness.tick(READBACK_CYCLES + $urandom_range(HALF_PERIOD_CYCLES, 0));
    inject_cycle = u_harness.now();
    u_harness.u_field.inject(index, FIELD_STUCK_ON);
    expect_stuck_on_effects(index, inject_cycle + 2, "stuck-on on an output latched off");
    // after a health loss every output is stopped; a stuck-on still latches
    restart_refreshed();
    energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    u_harness.tick($urandom_range(PERIOD, 1));
    running = current_cmd;
    healthy = 1'b0;
    health_cycle = u_harness.now();
    u_harness.tick();
    healthy = 1'b1;
    u_harness.expect_all_stopped("after the health loss");
    u_harness.tick(READBACK_CYCLES + $urandom_range(HALF_PERIOD_CYCLES, 0));
    inject_cycle = u_harness.now();
    u_harness.u_field.inject(index, FIELD_STUCK_ON);
    expect_stuck_on_effects(index, inject_cycle + 2, "stuck-on after a health loss");
    u_harness.expect_bit("health_lost_o", health_lost, 1'b1);
    $display(
        "stuck_on_idle: output %0d, idle, latched off and after a health loss (%02h running until cycle %0d): stopped everything one cycle after detection",
        index, running, health_cycle);
  endtask

  task automatic t_stuck_on_toggling();
    int unsigned edge_cycle;
    int unsigned index;
    int unsigned victim;
    u_harness.set_cycle_limit(2 * (8 * PERIOD + 300) + 2 * NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    // stuck high after a falling edge of a running output
    restart_refreshed();
    index = $urandom_range(NUM_OUTPUTS - 1, 0);
    energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    wait_edge(index, 1'b0, 2 * PERIOD, edge_cycle);
    u_harness.u_field.inject(index, FIELD_STUCK_ON);
    expect_stuck_on_effects(index, edge_cycle + READBACK_CYCLES, "stuck high after a fall");
    if (NUM_OUTPUTS < 2) begin
      $display("stuck_on_toggling: one output, no crossed readback to try");
      return;
    end
    // an idle output's readback crossed with a running output's drive
    restart_refreshed();
    u_harness.u_field.set_jitter(0);
    victim = (index + 1) % NUM_OUTPUTS;
    send_command(random_upper(output_bit(index)));
    wait_edge(index, 1'b0, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
    u_harness.wait_cycle(edge_cycle + field_latency_max(READBACK_CYCLES) + 1);
    u_harness.u_field.inject(victim, FIELD_CROSSED, index);
    wait_edge(index, 1'b1, PERIOD + HALF_PERIOD_CYCLES, edge_cycle);
    expect_stuck_on_effects(victim, edge_cycle + u_harness.u_field.latency[victim] + 2,
                            "idle readback crossed with a running output");
    $display(
        "stuck_on_toggling: output %0d stuck high after a fall, output %0d crossed with it: stuck-on both times",
        index, victim);
  endtask

  task automatic t_fault_both_kinds();
    int unsigned edge_cycle;
    int unsigned inject_cycle;
    int unsigned open_index;
    int unsigned stuck_index;
    u_harness.set_cycle_limit(6 * PERIOD + 400 + NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    restart_refreshed();
    open_index  = $urandom_range(NUM_OUTPUTS - 1, 0);
    stuck_index = (open_index + 1) % NUM_OUTPUTS;
    if (NUM_OUTPUTS > 1) begin
      energize_staggered(OUTPUT_MASK & ~output_bit(stuck_index), HALF_PERIOD_CYCLES);
    end else begin
      energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES);
    end
    wait_edge(open_index, 1'b1, 2 * PERIOD, edge_cycle);
    // both seen in c + 2, inside the open output's high half and window
    inject_cycle = edge_cycle + READBACK_CYCLES - 2 +
        $urandom_range(HALF_PERIOD_CYCLES - 1 - READBACK_CYCLES, 0);
    u_harness.wait_cycle(inject_cycle);
    u_harness.u_field.inject(open_index, FIELD_OPEN);
    if (NUM_OUTPUTS > 1) begin
      u_harness.u_field.inject(stuck_index, FIELD_STUCK_ON);
      u_harness.wait_cycle(inject_cycle + 2);
      u_harness.expect_bit("open_detect in the common cycle", u_harness.obs_open_detect[open_index],
                           1'b1);
      u_harness.expect_bit("stuck_on_detect in the common cycle",
                           u_harness.obs_stuck_on_detect[stuck_index], 1'b1);
      u_harness.tick();
      u_harness.expect_bit("open_fault_o after both", open_fault[open_index], 1'b1);
      u_harness.expect_bit("stuck_on_fault_o after both", stuck_on_fault[stuck_index], 1'b1);
    end else begin
      // one output: the open fault meets a health loss in the same cycle
      u_harness.wait_cycle(inject_cycle + 2);
      healthy = 1'b0;
      #(DRIVE_DELAY);
      u_harness.expect_bit("open_detect in the common cycle", u_harness.obs_open_detect[open_index],
                           1'b1);
      u_harness.tick();
      healthy = 1'b1;
      u_harness.expect_bit("open_fault_o after both", open_fault[open_index], 1'b1);
      u_harness.expect_bit("health_lost_o after both", health_lost, 1'b1);
    end
    u_harness.expect_all_stopped("after both kinds");
    repeat (PERIOD) begin
      u_harness.tick();
      u_harness.expect_all_stopped("after both kinds");
    end
    $display("fault_both_kinds: open on output %0d and %s in cycle %0d: both flags, all stopped",
             open_index, NUM_OUTPUTS > 1 ? $sformatf("stuck-on on output %0d", stuck_index)
             : "a health loss", inject_cycle + 2);
  endtask

  // healthy_i low in cycle h, in every cycle of a full period of output 0
  // and the cycle before its first rise: everything low from h+1 until reset.
  task automatic t_health_loss_phase();
    int unsigned flit_cycle;
    int unsigned start_cycle;
    int unsigned health_cycle;
    int unsigned hold;
    int unsigned latency_max;
    int unsigned stop_latency;
    int unsigned trials;
    u_harness.set_cycle_limit((PERIOD + 1) * (PERIOD + 4 * HALF_PERIOD_CYCLES + 40));
    latency_max = 0;
    trials = 0;
    // position -1 is the cycle before output 0's first rise
    for (int position = -1; position < int'(PERIOD); position++) begin
      restart(2);
      set_gaps(0, 0);
      u_harness.u_field.set_jitter(0);
      send_flit(random_upper(8'h01), flit_cycle);
      start_cycle  = start_edge(0, flit_cycle);
      health_cycle = int'(start_cycle) + position;
      // a flit energizing output 1 in h-1, so that output 1 runs and waits
      // for its slot in h, or a flit in h itself
      if (position % 2 == 0 && (SENDER_CREDITS > 1 || health_cycle >= flit_cycle + 3)) begin
        flit_at(health_cycle - 1, random_upper(8'h03));
      end else if (health_cycle >= flit_cycle + 2 - (SENDER_CREDITS > 1 ? 1 : 0)) begin
        u_harness.wait_cycle(health_cycle - 1);
        u_sender.send(random_upper(8'h03));
      end
      u_harness.wait_cycle(health_cycle);
      hold = (position % 2 == 0) ? 1 : $urandom_range(HALF_PERIOD_CYCLES + 2, 2);
      u_harness.expect_bit("health_lost_o in h", health_lost, 1'b0);
      healthy = 1'b0;
      stop_latency = NEVER;
      for (int unsigned cycle = 1; cycle <= hold + HALF_PERIOD_CYCLES + 2; cycle++) begin
        u_harness.tick();
        if (cycle == hold) healthy = 1'b1;
        if (stop_latency == NEVER && drive == '0 && master_enable === 1'b0) stop_latency = cycle;
        expect_stopped_after("h, h = output 0's start + position", cycle, position);
        u_harness.expect_bit("health_lost_o after h", health_lost, 1'b1);
      end
      if (stop_latency != NEVER && stop_latency > latency_max) latency_max = stop_latency;
      trials++;
    end
    healthy = 1'b1;
    $display(
        "health_loss_phase: %0d cycles of the period and the one before the first rise: every drive and the master enable stopped %0d clock after healthy_i fell",
        trials, latency_max);
  endtask

  // Expiry from reset in cycle REFRESH_CYCLES; after a flit in f in
  // f + REFRESH_CYCLES + 1; prevented by a flit in the last permitted cycle;
  // not prevented by a flit in the expiry cycle itself.
  task automatic t_freshness_expiry();
    int unsigned flit_cycle;
    int unsigned expiry;
    logic [7:0] first_cmd;
    logic [7:0] second_cmd;
    u_harness.set_cycle_limit(7 * REFRESH_CYCLES + 8 * PERIOD + 400);
    // from reset, no flit
    restart();
    u_harness.wait_cycle(REFRESH_CYCLES - 1);
    u_harness.expect_bit("expired in REFRESH_CYCLES - 1", u_harness.obs_expired, 1'b0);
    u_harness.tick();
    u_harness.expect_bit("expired in REFRESH_CYCLES", u_harness.obs_expired, 1'b1);
    u_harness.expect_bit("stale_o in REFRESH_CYCLES", stale, 1'b0);
    u_harness.tick();
    u_harness.expect_bit("stale_o in REFRESH_CYCLES + 1", stale, 1'b1);
    u_harness.expect_bit("stop_all after an expiry", u_harness.obs_stop_all, 1'b0);
    // after a flit in f: expiry in f + R + 1 with the expiry stop, stale_o
    // and every drive low in f + R + 2, the master enable going on
    restart();
    set_gaps(0, 0);
    first_cmd = random_upper(OUTPUT_MASK);
    flit_at(2, first_cmd);
    flit_cycle = 2;
    expiry = flit_cycle + REFRESH_CYCLES + 1;
    u_harness.wait_cycle(expiry - 1);
    u_harness.expect_bit("expired in the last permitted cycle", u_harness.obs_expired, 1'b0);
    u_harness.tick();
    u_harness.expect_bit("expired in f + R + 1", u_harness.obs_expired, 1'b1);
    u_harness.expect_outputs("cmd in the expiry cycle", u_harness.obs_cmd,
                             first_cmd[NUM_OUTPUTS-1:0]);
    u_harness.expect_bit("stale_o in the expiry cycle", stale, 1'b0);
    u_harness.expect_bit("expiry_stop in the expiry cycle", u_harness.obs_expiry_stop, 1'b1);
    u_harness.expect_outputs("run in the expiry cycle", u_harness.obs_run, '0);
    u_harness.tick();
    u_harness.expect_outputs("cmd in f + R + 2", u_harness.obs_cmd, '0);
    u_harness.expect_bit("stale_o in f + R + 2", stale, 1'b1);
    u_harness.expect_outputs("drive_o in f + R + 2", drive, '0);
    // expired and no flit taken: the expiry stop holds while the count does
    u_harness.expect_bit("expiry_stop in f + R + 2", u_harness.obs_expiry_stop, 1'b1);
    repeat (PERIOD + 1) begin
      u_harness.tick();
      u_harness.expect_outputs("drive_o after the expiry", drive, '0);
    end
    u_harness.expect_bit("stop_all after the expiry", u_harness.obs_stop_all, 1'b0);
    u_harness.expect_event("expiry");
    // a flit in the last permitted cycle f + R prevents the expiry
    restart();
    set_gaps(0, 0);
    first_cmd = random_upper(OUTPUT_MASK);
    flit_at(2, first_cmd);
    flit_at(2 + REFRESH_CYCLES, first_cmd);
    u_harness.tick();
    u_harness.expect_bit("expired after a flit in the last permitted cycle", u_harness.obs_expired,
                         1'b0);
    u_harness.expect_number("fresh_count after a flit in the last permitted cycle",
                            32'(u_harness.obs_fresh_count), 32'(0));
    u_harness.wait_cycle(2 + 2 * REFRESH_CYCLES + 1);
    u_harness.expect_bit("expired R + 1 after the second flit", u_harness.obs_expired, 1'b1);
    u_harness.tick();
    u_harness.expect_bit("stale_o R + 2 after the second flit", stale, 1'b1);
    // a flit in the expiry cycle is applied, and stale_o rises anyway
    restart();
    set_gaps(0, 0);
    u_harness.u_field.set_jitter(0);
    first_cmd  = random_upper(OUTPUT_MASK);
    second_cmd = random_upper(8'($urandom) | 8'h01);
    flit_at(2, first_cmd);
    flit_at(2 + REFRESH_CYCLES + 1, second_cmd);
    u_harness.expect_bit("expired with the late flit", u_harness.obs_expired, 1'b1);
    u_harness.expect_bit("expiry_stop with the late flit", u_harness.obs_expiry_stop, 1'b0);
    u_harness.tick();
    u_harness.expect_outputs("cmd after the late flit", u_harness.obs_cmd,
                             second_cmd[NUM_OUTPUTS-1:0]);
    u_harness.expect_bit("stale_o after the late flit", stale, 1'b1);
    u_harness.expect_number("fresh_count after the late flit", 32'(u_harness.obs_fresh_count),
                            32'(0));
    u_harness.tick(2);
    u_harness.expect_outputs("running outputs after the late flit", u_harness.obs_run,
                             second_cmd[NUM_OUTPUTS-1:0]);
    u_harness.expect_event("expiry");
    $display(
        "freshness_expiry: expiry in cycle %0d from reset and in f + %0d after a flit, drives off in f + %0d (1 clock after the expiry cycle); prevented by a flit in f + %0d; a flit in the expiry cycle applied",
        REFRESH_CYCLES, REFRESH_CYCLES + 1, REFRESH_CYCLES + 2, REFRESH_CYCLES);
  endtask

  task automatic t_freshness_recovery();
    int unsigned flit_cycle;
    logic [7:0] data;
    u_harness.set_cycle_limit(3 * REFRESH_CYCLES + 8 * PERIOD + 400);
    restart();
    set_gaps(0, 0);
    u_harness.u_field.set_jitter(0);
    data = random_upper(OUTPUT_MASK);
    send_flit(data, flit_cycle);
    for (int unsigned expiry_index = 0; expiry_index < 2; expiry_index++) begin
      u_harness.wait_cycle(flit_cycle + REFRESH_CYCLES + 2);
      u_harness.expect_outputs("drive_o after the expiry", drive, '0);
      u_harness.expect_bit("stale_o after the expiry", stale, 1'b1);
      u_harness.tick($urandom_range(PERIOD, 1));
      // the next flit energizes each output on its next slot
      send_flit(data, flit_cycle);
      foreach (phase_start[n]) phase_start[n] = data[n] ? start_edge(n, flit_cycle) : NEVER;
      phase_watch_on = 1'b1;
      u_harness.tick();
      u_harness.expect_outputs("drive_o in k+1 after the expiry", drive, '0);
      // while the command is fresh: it expires again R + 1 after its flit
      u_harness.tick(
          (PERIOD + HALF_PERIOD_CYCLES < REFRESH_CYCLES) ? PERIOD + HALF_PERIOD_CYCLES :
                     REFRESH_CYCLES - 1);
      phase_watch_on = 1'b0;
      u_harness.expect_bit("stale_o stays high", stale, 1'b1);
    end
    u_harness.expect_bit("stop_all", u_harness.obs_stop_all, 1'b0);
    $display(
        "freshness_recovery: two expiries, each cured by the next flit, every output on its next slot, stale_o sticky");
  endtask

  // After each kind of stop the receiver goes on taking, loading and
  // crediting every flit; the stopped drives stay low.
  task automatic t_flit_after_fault();
    localparam int unsigned NUM_FLITS = 12;
    int unsigned causes;
    int unsigned index;
    logic [7:0] data;
    causes = (SENDER_CREDITS == 1) ? 4 : 3;
    u_harness.set_cycle_limit(causes * (6 * PERIOD + NUM_FLITS * 8 + 300));
    for (int unsigned cause = 0; cause < causes; cause++) begin
      string what;
      restart_refreshed();
      index = $urandom_range(NUM_OUTPUTS - 1, 0);
      energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES / 2 + 1);
      u_harness.tick(READBACK_CYCLES + 2);
      case (cause)
        0: begin
          what = "health loss";
          healthy = 1'b0;
          u_harness.tick();
          healthy = 1'b1;
        end
        1: begin
          what = "stuck-on";
          u_harness.u_field.inject(index, FIELD_STUCK_ON);
          while (stuck_on_fault[index] !== 1'b1 && u_harness.now() < 8 * PERIOD) u_harness.tick();
        end
        2: begin
          what = "open";
          u_harness.u_field.inject(index, FIELD_OPEN);
          while (open_fault[index] !== 1'b1 && u_harness.now() < 8 * PERIOD) u_harness.tick();
        end
        default: begin
          what = "protocol violation";
          send_command(current_cmd);
          u_sender.violate_next();
          u_sender.send(current_cmd);
          u_harness.tick(2);
          u_harness.expect_bit("protocol_fault_o", protocol_fault, 1'b1);
        end
      endcase
      for (int unsigned flit = 0; flit < NUM_FLITS; flit++) begin
        u_harness.tick($urandom_range(3, 1));
        data = 8'($urandom);
        send_command(data);
        u_harness.expect_bit($sformatf("after %s: flit_taken", what), u_harness.obs_flit_taken,
                             1'b1);
        u_harness.tick();
        u_harness.expect_bit($sformatf("after %s: cmd_credit_o", what), cmd_credit, 1'b1);
        u_harness.expect_outputs($sformatf("after %s: cmd", what), u_harness.obs_cmd,
                                 data[NUM_OUTPUTS-1:0]);
        u_harness.expect_number($sformatf("after %s: fresh_count", what),
                                32'(u_harness.obs_fresh_count), 32'(0));
        if (cause == 2)
          u_harness.expect_bit($sformatf("after %s: drive_o[%0d]", what, index), drive[index],
                               1'b0);
        else u_harness.expect_all_stopped($sformatf("after %s", what));
      end
      $display("flit_after_fault: after %s, %0d flits taken, loaded and credited", what, NUM_FLITS);
    end
    u_harness.expect_event("flit_after_stop");
  endtask

  // Resets at random cycles in every kind of situation; flits presented
  // in reset are not taken.
  task automatic t_reset_in_operation();
    localparam int unsigned NUM_RESETS = 30;
    localparam int unsigned NUM_SITUATIONS = 5;
    int unsigned landed[NUM_SITUATIONS];
    int unsigned flag_kind;
    int unsigned index;
    int unsigned waited;
    u_harness.set_cycle_limit(NUM_RESETS * (2 * REFRESH_CYCLES + 4 * PERIOD + 200));
    foreach (landed[s]) landed[s] = 0;
    flag_kind = 0;
    restart();
    for (int unsigned reset_index = 0; reset_index < NUM_RESETS; reset_index++) begin
      int unsigned situation;
      situation = reset_index % NUM_SITUATIONS;
      set_gaps(0, $urandom_range(3, 0));
      index = $urandom_range(NUM_OUTPUTS - 1, 0);
      // output index among them, so that its windows come
      energize_staggered(OUTPUT_MASK & (8'($urandom) | output_bit(index)),
                         HALF_PERIOD_CYCLES / 2 + 1);
      case (situation)
        0: begin
          // outputs running, at a random place
          u_harness.tick($urandom_range(PERIOD, 1));
          if (drive != '0 || u_harness.obs_run != '0) landed[situation]++;
        end
        1: begin
          // inside the readback window of an edge; the refresher keeps the
          // command fresh until the output's slot comes
          refresh_gap = QUIET_REFRESH_GAP;
          refresh_on = 1'b1;
          waited = 0;
          while (!in_window(
              index
          ) && waited < 2 * PERIOD) begin
            u_harness.tick();
            waited++;
          end
          if (in_window(index)) landed[situation]++;
        end
        2: begin
          // a flit taken in this cycle, its credit owed
          sender_send(random_upper(current_cmd));
          waited = 0;
          while (!u_harness.port_flit_taken && waited < SEND_LIMIT) begin
            u_harness.tick();
            waited++;
          end
          if (u_harness.port_flit_taken) landed[situation]++;
        end
        3: begin
          // a flag set: each kind in turn
          case (flag_kind % ((SENDER_CREDITS == 1) ? 5 : 4))
            0: begin
              healthy = 1'b0;
              u_harness.tick();
              healthy = 1'b1;
            end
            1: begin
              u_harness.u_field.inject(index, FIELD_STUCK_ON);
              waited = 0;
              while (stuck_on_fault == '0 && waited < 2 * PERIOD + 8) begin
                u_harness.tick();
                waited++;
              end
            end
            2: begin
              u_harness.u_field.inject(index, FIELD_OPEN);
              waited = 0;
              while (open_fault == '0 && waited < 2 * PERIOD + 8) begin
                u_harness.tick();
                waited++;
              end
            end
            3: begin
              u_harness.wait_cycle(last_sent_cycle + REFRESH_CYCLES + 2);
            end
            default: begin
              send_command(current_cmd);
              u_sender.violate_next();
              u_sender.send(current_cmd);
              u_harness.tick(2);
            end
          endcase
          flag_kind++;
          u_harness.tick($urandom_range(4, 0));
          if (!flags_clear()) landed[situation]++;
        end
        default: begin
          // in an expiry cycle
          u_harness.wait_cycle(last_sent_cycle + REFRESH_CYCLES + 1);
          if (u_harness.obs_expired === 1'b1) landed[situation]++;
        end
      endcase
      begin_reset();
      healthy = chance(50);
      wide_sender_on = 1'b0;
      u_harness.field_defaults();
      end_reset($urandom_range(5, 1), 1'b1);
      healthy = 1'b1;
      // as from reset: no credit for a flit of the reset, S at its reset value
      u_harness.expect_bit("cmd_credit_o in cycle 0", cmd_credit, 1'b0);
      u_harness.expect_outputs("cmd in cycle 0", u_harness.obs_cmd, '0);
      u_harness.expect_number("sender_credits in cycle 0", 32'(u_harness.obs_sender_credits),
                              32'(SENDER_CREDITS));
      u_harness.tick();
      u_harness.expect_bit("cmd_credit_o in cycle 1", cmd_credit, 1'b0);
      u_harness.expect_bit("master_enable_o in cycle 1", master_enable, 1'b1);
    end
    foreach (landed[s]) begin
      if (landed[s] == 0) checks.report_error($sformatf("no reset landed in situation %0d", s));
    end
    if (resets_while_running == 0) checks.report_error("no reset while a drive was high");
    if (resets_with_fault == 0) checks.report_error("no reset with a flag set");
    $display(
        "reset_in_operation: %0d resets: %0d running, %0d in a window, %0d with a credit owed, %0d with a flag, %0d in an expiry cycle",
        NUM_RESETS, landed[0], landed[1], landed[2], landed[3], landed[4]);
  endtask

  // ---- wiring faults and the master enable's readback ----

  // A fault verdict on any readback in this cycle, from the driver's nets.
  function automatic bit any_detect();
    return u_harness.obs_open_detect != '0 || u_harness.obs_stuck_on_detect != '0 ||
        u_harness.obs_master_open_detect === 1'b1 || u_harness.obs_master_stuck_on_detect === 1'b1;
  endfunction

  function automatic string verdicts();
    return $sformatf(
        "open_detect %b stuck_on_detect %b master_open_detect %b master_stuck_on_detect %b",
        u_harness.obs_open_detect,
        u_harness.obs_stuck_on_detect,
        u_harness.obs_master_open_detect,
        u_harness.obs_master_stuck_on_detect
    );
  endfunction

  // Moves on to cycle target; a fault verdict before it is an error.
  task automatic quiet_until(input int unsigned target, input string what);
    if (u_harness.now() > target) begin
      checks.report_error(
          $sformatf("bench: %s: cycle %0d wanted, already in %0d", what, target, u_harness.now()));
    end
    while (u_harness.now() < target) begin
      checks.check_count++;
      if (any_detect()) begin
        checks.report_error(
            $sformatf(
            "%s: %s in cycle %0d, before cycle %0d", what, verdicts(), u_harness.now(), target));
      end
      u_harness.tick();
    end
  endtask

  // The flags other than those named stay low, every drive and the master
  // enable low, for a period after a global fault.
  task automatic expect_global_stop_held(input string what);
    repeat (PERIOD + 2) begin
      u_harness.tick();
      expect_stopped_after(what, 0, 0);
    end
  endtask

  // One field for a wiring test: every line L cycles late, no jitter, so
  // that each lag is exactly L + 2.
  task automatic restart_wiring(input int unsigned latency);
    restart_refreshed();
    u_harness.u_field.set_all_latencies(latency);
    u_harness.u_field.set_jitter(0);
  endtask

  // A lag of the wiring tests: the longest healthy one, READBACK_CYCLES, in
  // every third trial, else a random one.
  function automatic int unsigned wiring_latency(input int unsigned trial);
    return (trial % 3 == 0) ? READBACK_CYCLES - 2 : $urandom_range(READBACK_CYCLES - 3, 0);
  endfunction

  // Two outputs A and B crossed or shorted from before the commands, both
  // energized by one flit, apart by two flits in either order, or only A:
  // X rises first in x, Y stays low; the table of the specification's
  // Wiring faults: stuck_on_detect[Y] in x + lag, its flag and the global
  // stop from x + lag + 1; crossed with a lag of READBACK_CYCLES also
  // open_detect[X] in x + READBACK_CYCLES; nothing else.
  task automatic t_wiring_pair(input vm_field_fault_e kind);
    localparam int unsigned NUM_TRIALS = 12;
    string kind_name;
    int unsigned modes[4];
    if (kind == FIELD_CROSSED_PAIR) kind_name = "crossed";
    else kind_name = "shorted";
    u_harness.set_cycle_limit(NUM_TRIALS * (5 * PERIOD + 200));
    if (NUM_OUTPUTS < 2) begin
      checks.report_error("a wiring pair needs two outputs");
      return;
    end
    foreach (modes[m]) modes[m] = 0;
    for (int unsigned trial = 0; trial < NUM_TRIALS; trial++) begin
      int unsigned latency;
      int unsigned lag;
      int unsigned line_a;
      int unsigned line_b;
      int unsigned first;
      int unsigned other;
      int unsigned rise_a;
      int unsigned rise_b;
      int unsigned flit_cycle;
      int unsigned mode;
      int unsigned x_cycle;
      bit both_flags;
      string mode_name;
      mode = trial % 4;
      latency = wiring_latency(trial);
      lag = latency + 2;
      restart_wiring(latency);
      line_a = $urandom_range(NUM_OUTPUTS - 1, 0);
      line_b = (line_a + $urandom_range(NUM_OUTPUTS - 1, 1)) % NUM_OUTPUTS;
      u_harness.u_field.inject(line_a, kind, line_b);
      u_harness.tick($urandom_range(HALF_PERIOD_CYCLES, 1));
      rise_a = NEVER;
      rise_b = NEVER;
      case (mode)
        0: begin
          mode_name = "together";
          send_flit(random_upper(output_bit(line_a) | output_bit(line_b)), flit_cycle);
          rise_a = start_edge(line_a, flit_cycle);
          rise_b = start_edge(line_b, flit_cycle);
        end
        1, 2: begin
          // the first commanded alone, the second by a later flit; the one
          // whose slot comes first rises first
          first = (mode == 1) ? line_a : line_b;
          other = (mode == 1) ? line_b : line_a;
          mode_name = (mode == 1) ? "apart, A first" : "apart, B first";
          send_flit(random_upper(output_bit(first)), flit_cycle);
          if (first == line_a) rise_a = start_edge(first, flit_cycle);
          else rise_b = start_edge(first, flit_cycle);
          // the second flit before the first rise, so that both run
          u_harness.tick($urandom_range((start_edge(first, flit_cycle) - flit_cycle) - 2, 0));
          send_flit(random_upper(output_bit(first) | output_bit(other)), flit_cycle);
          if (other == line_a) rise_a = start_edge(other, flit_cycle);
          else rise_b = start_edge(other, flit_cycle);
        end
        default: begin
          mode_name = "A alone";
          send_flit(random_upper(output_bit(line_a)), flit_cycle);
          rise_a = start_edge(line_a, flit_cycle);
        end
      endcase
      modes[mode]++;
      // X rises first, Y is the other and still low
      if (rise_a < rise_b) begin
        first   = line_a;
        other   = line_b;
        x_cycle = rise_a;
      end else begin
        first   = line_b;
        other   = line_a;
        x_cycle = rise_b;
      end
      both_flags = kind == FIELD_CROSSED_PAIR && lag == READBACK_CYCLES;
      quiet_until(x_cycle + lag, $sformatf("%s %0d-%0d, %s", kind_name, line_a, line_b, mode_name));
      u_harness.expect_bit($sformatf("%s: drive_o[X=%0d] in x + lag", kind_name, first),
                           drive[first], 1'b1);
      u_harness.expect_bit($sformatf("%s: stuck_on_detect[Y=%0d] in x + lag", kind_name, other),
                           u_harness.obs_stuck_on_detect[other], 1'b1);
      u_harness.expect_bit($sformatf("%s: open_detect[X=%0d] in x + lag", kind_name, first),
                           u_harness.obs_open_detect[first], both_flags);
      u_harness.expect_bit($sformatf("%s: master_open_detect in x + lag", kind_name),
                           u_harness.obs_master_open_detect, 1'b0);
      u_harness.tick();
      u_harness.expect_bit($sformatf("%s: stuck_on_fault_o[Y] in x + lag + 1", kind_name),
                           stuck_on_fault[other], 1'b1);
      u_harness.expect_bit($sformatf("%s: open_fault_o[X] in x + lag + 1", kind_name),
                           open_fault[first], both_flags);
      u_harness.expect_all_stopped($sformatf("%s: x + lag + 1", kind_name));
      u_harness.expect_number($sformatf("%s: the model's detection cycle", kind_name),
                              32'(u_harness.u_monitor.first_stuck_on_detect[other]),
                              32'(x_cycle + lag));
      expect_global_stop_held($sformatf("%s: after the detection", kind_name));
      u_harness.expect_bit($sformatf("%s: stuck_on_fault_o[X]", kind_name), stuck_on_fault[first],
                           1'b0);
      u_harness.expect_bit($sformatf("%s: open_fault_o[X] later", kind_name), open_fault[first],
                           both_flags);
      u_harness.expect_outputs($sformatf("%s: open_fault_o of the others", kind_name),
                               open_fault & ~(NUM_OUTPUTS'(1) << first), '0);
      u_harness.expect_outputs($sformatf("%s: stuck_on_fault_o of the others", kind_name),
                               stuck_on_fault & ~(NUM_OUTPUTS'(1) << other), '0);
      u_harness.expect_bit($sformatf("%s: master flags", kind_name),
                           master_open_fault || master_stuck_on_fault, 1'b0);
      $display(
          "wiring_%s: outputs %0d and %0d, %s: X = %0d rose in %0d, lag %0d, stuck_on_detect[%0d] in %0d%s, all stopped from %0d",
          kind_name, line_a, line_b, mode_name, first, x_cycle, lag, other, x_cycle + lag,
          both_flags ? $sformatf(" with open_detect[%0d]", first) : "", x_cycle + lag + 1);
    end
    foreach (modes[m]) begin
      if (modes[m] == 0) checks.report_error($sformatf("command mode %0d not tried", m));
    end
  endtask

  // Output A's readback shorted to the master enable's from reset, with
  // and without commands, and crossed with it: the master enable's first
  // rise in cycle 1 shows on A's readback while A is low, stuck_on_detect[A]
  // in 1 + lag, everything stopped from 2 + lag.
  task automatic t_wiring_short_to_master();
    localparam int unsigned NUM_TRIALS = 9;
    int unsigned both_flags;
    both_flags = 0;
    u_harness.set_cycle_limit(NUM_TRIALS * (2 * PERIOD + 200));
    for (int unsigned trial = 0; trial < NUM_TRIALS; trial++) begin
      int unsigned latency;
      int unsigned lag;
      int unsigned line_a;
      int unsigned variant;
      bit master_flag;
      string what;
      variant = trial % 3;
      // each variant with the longest lag and with a random one
      latency = wiring_latency(((trial / 3) % 2 == 0) ? 0 : 1);
      lag = latency + 2;
      restart_wiring(latency);
      line_a = $urandom_range(NUM_OUTPUTS - 1, 0);
      if (variant == 2) begin
        what = "crossed with the master enable";
        u_harness.u_field.inject(line_a, FIELD_CROSSED_PAIR, MASTER_LINE);
      end else begin
        if (variant == 0) what = "shorted to the master enable";
        else what = "shorted to the master enable, commanded";
        u_harness.u_field.inject(line_a, FIELD_SHORT_TO_MASTER);
      end
      // a command at once: A's slot is at least SC + 1 cycles away
      if (variant != 0) sender_send(random_upper(OUTPUT_MASK));
      // crossed, the master's own readback shows A (low): with a lag of
      // READBACK_CYCLES its first checked cycle is the detection cycle
      master_flag = variant == 2 && lag == READBACK_CYCLES;
      if (master_flag) both_flags++;
      quiet_until(1 + lag, what);
      u_harness.expect_bit($sformatf("%s: stuck_on_detect[%0d] in 1 + lag", what, line_a),
                           u_harness.obs_stuck_on_detect[line_a], 1'b1);
      u_harness.expect_bit($sformatf("%s: master_open_detect in 1 + lag", what),
                           u_harness.obs_master_open_detect, master_flag);
      u_harness.tick();
      u_harness.expect_bit($sformatf("%s: stuck_on_fault_o[%0d] in 2 + lag", what, line_a),
                           stuck_on_fault[line_a], 1'b1);
      u_harness.expect_all_stopped($sformatf("%s: 2 + lag", what));
      expect_global_stop_held(what);
      u_harness.expect_bit($sformatf("%s: master_open_fault_o", what), master_open_fault,
                           master_flag);
      u_harness.expect_bit($sformatf("%s: master_stuck_on_fault_o", what), master_stuck_on_fault,
                           1'b0);
      u_harness.expect_outputs($sformatf("%s: open_fault_o", what), open_fault, '0);
      $display(
          "wiring_short_to_master: output %0d %s, lag %0d: stuck_on_detect in %0d, master_open_detect %b, all stopped from %0d",
          line_a, what, lag, 1 + lag, master_flag, 2 + lag);
    end
    if (both_flags == 0) checks.report_error("no crossing with the master enable at a lag of RB");
  endtask

  // Waits for the next edge of the master enable to the given level, as the
  // model predicts it.
  task automatic wait_master_edge(input logic level, output int unsigned edge_cycle);
    logic level_before;
    int unsigned waited;
    level_before = u_harness.u_monitor.model.master_enable;
    waited = 0;
    edge_cycle = NEVER;
    while (waited <= PERIOD + 2) begin
      u_harness.tick();
      waited++;
      if (u_harness.u_monitor.model.master_enable == level && level_before != level) begin
        edge_cycle = u_harness.now();
        return;
      end
      level_before = u_harness.u_monitor.model.master_enable;
    end
    checks.report_error($sformatf(
                        "bench: no %s edge of the master enable", level ? "rising" : "falling"));
  endtask

  // The master enable's readback open (or its cut-off stuck off) or stuck
  // on: from reset, as the specification's table gives (open: detected in
  // 1 + RB; stuck-on: after the first fall, in HP + 1 + RB), and appearing
  // while outputs run, in a high and in a low half; every time the flag and
  // everything stopped one cycle after the detection.
  task automatic t_master_readback(input vm_field_fault_e kind);
    string what;
    int unsigned edge_cycle;
    int unsigned inject_cycle;
    int unsigned expected;
    bit stuck;
    stuck = kind == FIELD_STUCK_ON;
    if (stuck) what = "master enable stuck-on";
    else what = "master enable open";
    u_harness.set_cycle_limit(3 * (6 * PERIOD + 400) + 3 * NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    for (int unsigned part = 0; part < 3; part++) begin
      string where;
      restart_refreshed();
      if (part == 0) begin
        where = "from reset";
        u_harness.u_field.inject(MASTER_LINE, kind);
        sender_send(random_upper(8'($urandom)));
        expected = stuck ? HALF_PERIOD_CYCLES + 1 + READBACK_CYCLES : 1 + READBACK_CYCLES;
      end else begin
        energize_staggered(OUTPUT_MASK, HALF_PERIOD_CYCLES / 2 + 1);
        // part 1: in the half whose level the fault contradicts, after its
        // window: seen in c + 2; part 2: in the other half: seen in the
        // first checked cycle after the next edge
        if ((part == 1) == stuck) wait_master_edge(1'b0, edge_cycle);
        else wait_master_edge(1'b1, edge_cycle);
        if (part == 1) begin
          if (stuck) where = "in a low half";
          else where = "in a high half";
          inject_cycle = edge_cycle + READBACK_CYCLES - 2 +
              $urandom_range(HALF_PERIOD_CYCLES - READBACK_CYCLES - 1, 0);
          expected = inject_cycle + 2;
        end else begin
          if (stuck) where = "in a high half";
          else where = "in a low half";
          inject_cycle = edge_cycle + $urandom_range(HALF_PERIOD_CYCLES - 3, 0);
          expected = edge_cycle + HALF_PERIOD_CYCLES + READBACK_CYCLES;
        end
        u_harness.wait_cycle(inject_cycle);
        u_harness.u_field.inject(MASTER_LINE, kind);
      end
      quiet_until(expected, $sformatf("%s %s", what, where));
      u_harness.expect_bit(
          $sformatf("%s %s: its verdict in the expected cycle", what, where),
          stuck ? u_harness.obs_master_stuck_on_detect : u_harness.obs_master_open_detect, 1'b1);
      u_harness.tick();
      u_harness.expect_bit($sformatf("%s %s: its flag one cycle later", what, where),
                           stuck ? master_stuck_on_fault : master_open_fault, 1'b1);
      u_harness.expect_all_stopped($sformatf("%s %s: one cycle after the detection", what, where));
      u_harness.expect_number($sformatf("%s %s: the model's detection cycle", what, where),
                              32'(stuck ? u_harness.u_monitor.first_master_stuck_on_detect :
                                  u_harness.u_monitor.first_master_open_detect),
                              32'(expected));
      expect_global_stop_held($sformatf("%s %s", what, where));
      u_harness.expect_bit($sformatf("%s %s: the other master flag", what, where),
                           stuck ? master_open_fault : master_stuck_on_fault, 1'b0);
      u_harness.expect_outputs($sformatf("%s %s: output flags", what, where),
                               open_fault | stuck_on_fault, '0);
      $display("%s: %s: detected in cycle %0d as expected, all stopped from %0d", test_name, where,
               expected, expected + 1);
    end
  endtask

  // Wiring faults that appear while the outputs run, at random places of
  // the frame: a readback involved is flagged within HP + RB cycles of the
  // fault, its flag and what it stops one cycle later.
  task automatic t_wiring_mid_run();
    localparam int unsigned NUM_TRIALS = 18;
    int unsigned worst;
    int unsigned open_first;
    u_harness.set_cycle_limit(
        NUM_TRIALS * (5 * PERIOD + 400) + NUM_TRIALS * NUM_OUTPUTS * HALF_PERIOD_CYCLES);
    worst = 0;
    open_first = 0;
    for (int unsigned trial = 0; trial < NUM_TRIALS; trial++) begin
      vm_field_fault_e kind;
      int unsigned line_a;
      int unsigned line_b;
      int unsigned inject_cycle;
      int unsigned waited;
      logic [NUM_OUTPUTS:0] involved;
      logic [NUM_OUTPUTS:0] flagged;
      string what;
      restart_refreshed();
      line_a = $urandom_range(NUM_OUTPUTS - 1, 0);
      line_b = (NUM_OUTPUTS > 1) ? (line_a + $urandom_range(NUM_OUTPUTS - 1, 1)) % NUM_OUTPUTS :
          MASTER_LINE;
      case (trial % 3)
        0: kind = FIELD_CROSSED_PAIR;
        1: kind = (NUM_OUTPUTS > 1) ? FIELD_SHORTED_PAIR : FIELD_SHORT_TO_MASTER;
        default: kind = FIELD_SHORT_TO_MASTER;
      endcase
      if (kind == FIELD_SHORT_TO_MASTER) line_b = MASTER_LINE;
      what = $sformatf("%s %0d-%0d", kind.name(), line_a, line_b);
      // A runs, B runs in most trials
      energize_staggered(OUTPUT_MASK & (output_bit(line_a) | ((line_b != MASTER_LINE && chance(70
                         )) ? output_bit(line_b) : 8'h00) | 8'($urandom)),
                         HALF_PERIOD_CYCLES / 2 + 1);
      u_harness.tick($urandom_range(PERIOD, READBACK_CYCLES + HALF_PERIOD_CYCLES));
      inject_cycle = u_harness.now();
      u_harness.u_field.inject(line_a, kind, line_b);
      involved = '0;
      involved[line_a] = 1'b1;
      involved[line_b] = 1'b1;
      waited = 0;
      while (!any_detect() && waited <= HALF_PERIOD_CYCLES + READBACK_CYCLES + 1) begin
        u_harness.tick();
        waited++;
      end
      if (any_detect() && waited > HALF_PERIOD_CYCLES + READBACK_CYCLES) begin
        checks.report_error(
            $sformatf("%s: flagged %0d cycles after it appeared, above HP + RB", what, waited));
      end
      flagged = {
        u_harness.obs_master_open_detect || u_harness.obs_master_stuck_on_detect,
        u_harness.obs_open_detect | u_harness.obs_stuck_on_detect
      };
      checks.check_count++;
      if (!any_detect()) begin
        checks.report_error($sformatf(
                            "%s: not flagged within HP + RB = %0d cycles",
                            what,
                            HALF_PERIOD_CYCLES + READBACK_CYCLES
                            ));
        continue;
      end
      if (u_harness.now() - inject_cycle > worst) worst = u_harness.now() - inject_cycle;
      if ((flagged & ~involved) != '0) begin
        checks.report_error($sformatf(
                            "%s: a readback not involved flagged first: %s", what, verdicts()));
      end
      if (u_harness.obs_stuck_on_detect == '0 && !u_harness.obs_master_stuck_on_detect &&
          !u_harness.obs_master_open_detect) begin
        // an open verdict alone latches only that output off
        open_first++;
        u_harness.tick();
        u_harness.expect_outputs($sformatf("%s: open_fault_o after an open first", what),
                                 open_fault, u_harness.u_monitor.model.open_fault[NUM_OUTPUTS-1:0]);
        u_harness.expect_bit($sformatf("%s: no global stop after an open first", what),
                             cover_stop_latched, 1'b0);
      end else begin
        u_harness.tick();
        u_harness.expect_all_stopped($sformatf("%s: one cycle after a global verdict", what));
      end
      $display("wiring_mid_run: %s appeared in cycle %0d, first verdict %0d cycles later", what,
               inject_cycle, waited);
    end
    $display(
        "wiring_mid_run: %0d faults appearing while outputs ran, each flagged within %0d cycles (bound HP + RB = %0d); %0d seen as open first",
        NUM_TRIALS, worst, HALF_PERIOD_CYCLES + READBACK_CYCLES, open_first);
  endtask

  // Random commands over many frames, with stops, restarts and re-commands:
  // the stagger watch checks every edge; every source makes slot edges.
  task automatic t_slot_stagger();
    localparam int unsigned NUM_FLITS = 120;
    int unsigned gap_max;
    int unsigned slot_edges_before;
    int unsigned stop_edges_before;
    int unsigned halves_before;
    logic [7:0] data;
    gap_max = HALF_PERIOD_CYCLES;
    u_harness.set_cycle_limit(NUM_FLITS * (gap_max + 8) + 4 * PERIOD + 500);
    restart_refreshed();
    slot_edges_before = stagger_slot_edges;
    stop_edges_before = stagger_stop_edges;
    halves_before = stagger_exact_halves;
    stagger_min_separation = NEVER;
    for (int unsigned index = 0; index < NUM_FLITS; index++) begin
      u_harness.tick($urandom_range(chance(20) ? 3 : gap_max, 1));
      // mostly keep what runs, often set or clear a few bits
      data = chance(30) ? 8'($urandom) : (current_cmd ^ (8'(1) << $urandom_range(7, 0)));
      if (index > NUM_FLITS - 8) data = OUTPUT_MASK;
      send_command(random_upper(data));
    end
    u_harness.tick(2 * PERIOD);
    u_harness.expect_no_flags("after the stagger run");
    if (stagger_exact_halves == halves_before) checks.report_error("no exact half measured");
    if (stagger_min_separation == NEVER || stagger_min_separation < READBACK_CYCLES + 1) begin
      checks.report_error($sformatf("slot edge separation %0d measured", stagger_min_separation));
    end
    $display(
        "slot_stagger: %0d slot edges, %0d stop edges, %0d halves of exactly %0d cycles; slot edges of two sources at least %0d cycles apart (target READBACK_CYCLES + 1 = %0d, SC = %0d)",
        stagger_slot_edges - slot_edges_before, stagger_stop_edges - stop_edges_before,
        stagger_exact_halves - halves_before, HALF_PERIOD_CYCLES, stagger_min_separation,
        READBACK_CYCLES + 1, SLOT_CYCLES);
  endtask

  // Random commands, sender gaps, field latencies and jitter, faults of
  // every kind, health losses, violations and resets, in phases. Each phase
  // has its sender gaps (every fourth one longer than REFRESH_CYCLES) and
  // its fault kind in turn; the cycles are random.
  task automatic t_random();
    localparam int unsigned NUM_PHASES = 20;
    // the field faults of vm_field_fault_e from FIELD_OPEN on, then the
    // master enable's open and stuck-on
    localparam int unsigned NUM_KINDS = 10;
    localparam int unsigned KIND_MASTER_OPEN = 8;
    localparam int unsigned KIND_MASTER_STUCK_ON = 9;
    int unsigned phase_cycles;
    int unsigned long_phase_cycles;
    int unsigned resets;
    int unsigned injected[NUM_KINDS];
    int unsigned health_losses;
    int unsigned violations;
    phase_cycles = (6 * PERIOD > 1500) ? 6 * PERIOD : 1500;
    long_phase_cycles = REFRESH_CYCLES + REFRESH_CYCLES / 2 + PERIOD + 64;
    u_harness.set_cycle_limit(NUM_PHASES * (phase_cycles + long_phase_cycles + 100) + 1000);
    resets = 0;
    health_losses = 0;
    violations = 0;
    foreach (injected[k]) injected[k] = 0;
    restart();
    for (int unsigned phase = 0; phase < NUM_PHASES; phase++) begin
      int unsigned fault_at;
      int unsigned health_at;
      int unsigned reset_at;
      int unsigned violate_at;
      bit violation_armed;
      logic [7:0] keep_on;
      logic [7:0] data;
      int unsigned gap_min;
      int unsigned gap_max;
      int unsigned change_percent;
      int unsigned cycles;
      bit long_gaps;
      vm_field_fault_e kind;
      int unsigned kind_index;
      int unsigned index;
      int unsigned other;
      // after a global stop, and after a phase of long gaps (whose last gap
      // would run on), everything restarts
      if (phase != 0 && (cover_stop_latched || phase % 4 == 0 || chance(40))) begin
        begin_reset();
        healthy = 1'b1;
        wide_sender_on = 1'b0;
        end_reset($urandom_range(4, 1), chance(50));
        resets++;
      end
      long_gaps = phase % 4 == 3;
      case (phase % 4)
        0: begin
          gap_min = 0;
          gap_max = 0;
        end
        1: begin
          gap_min = 0;
          gap_max = 3;
        end
        2: begin
          gap_min = 0;
          gap_max = HALF_PERIOD_CYCLES;
        end
        default: begin
          gap_min = REFRESH_CYCLES + 1;
          gap_max = REFRESH_CYCLES + REFRESH_CYCLES / 4;
        end
      endcase
      set_gaps(gap_min, gap_max);
      cycles = long_gaps ? long_phase_cycles : phase_cycles;
      for (int unsigned n = 0; n < NUM_OUTPUTS; n++) begin
        u_harness.u_field.set_latency(n, $urandom_range(READBACK_CYCLES - 3, 0));
      end
      u_harness.u_field.set_jitter(chance(70) ? JITTER_PERCENT : 0);
      change_percent = $urandom_range(100, 5);
      kind_index = phase % NUM_KINDS;
      index = $urandom_range(NUM_OUTPUTS - 1, 0);
      // a second line: another output, or the master enable's on one output
      other = (NUM_OUTPUTS > 1) ? (index + 1) % NUM_OUTPUTS : MASTER_LINE;
      if (kind_index == KIND_MASTER_OPEN || kind_index == KIND_MASTER_STUCK_ON) begin
        kind  = (kind_index == KIND_MASTER_OPEN) ? FIELD_OPEN : FIELD_STUCK_ON;
        index = MASTER_LINE;
      end else begin
        kind = vm_field_fault_e'(int'(FIELD_OPEN) + kind_index);
      end
      fault_at = chance(75) ? $urandom_range(cycles - 1, 0) : NEVER;
      violation_armed = 1'b0;
      keep_on = 8'h00;
      health_at = (phase == 2 || chance(15)) ? $urandom_range(cycles - 1, 0) : NEVER;
      reset_at = chance(20) ? $urandom_range(cycles - 1, 0) : NEVER;
      violate_at = (SENDER_CREDITS == 1 && (phase == 1 || chance(30))) ?
          $urandom_range(cycles - 1, 0) : NEVER;
      for (int unsigned phase_cycle = 0; phase_cycle < cycles; phase_cycle++) begin
        if (sender_queued() < 2) begin
          data = (chance(change_percent) ? 8'($urandom) : random_upper(current_cmd)) | keep_on;
          current_cmd = data & OUTPUT_MASK;
          sender_send(data);
        end
        // A violation needs the sender out of credit: the flit right after
        // one sent with no gap, so the gaps go to zero first.
        if (phase_cycle == violate_at) begin
          set_gaps(0, 0);
          violation_armed = 1'b1;
        end else if (violation_armed && u_harness.port_flit_taken && sender_queued() != 0) begin
          u_sender.violate_next();
          set_gaps(gap_min, gap_max);
          violation_armed = 1'b0;
          violations++;
        end
        if (phase_cycle == fault_at) begin
          u_harness.u_field.inject(index, kind, other);
          injected[kind_index]++;
          // an open kind shows only on an output that runs: the commands
          // keep it energized from here on
          if (index != MASTER_LINE && kind inside {FIELD_OPEN, FIELD_STUCK_OFF, FIELD_MISSING_PULSE})
            keep_on = output_bit(index);
        end
        healthy = phase_cycle != health_at;
        if (phase_cycle == health_at) health_losses++;
        if (phase_cycle == reset_at) begin
          begin_reset();
          healthy = 1'b1;
          end_reset($urandom_range(4, 1), chance(50));
          resets++;
        end
        u_harness.tick();
      end
      healthy = 1'b1;
    end
    set_gaps(0, 0);
    $display(
        "random: %0d phases, %0d resets, %0d health losses, %0d violations asked, faults injected: open %0d, stuck-off %0d, missing pulse %0d, stuck-on %0d, crossed %0d, crossed pair %0d, shorted pair %0d, shorted to the master %0d, master open %0d, master stuck-on %0d",
        NUM_PHASES, resets, health_losses, violations, injected[0], injected[1], injected[2],
        injected[3], injected[4], injected[5], injected[6], injected[7],
        injected[KIND_MASTER_OPEN], injected[KIND_MASTER_STUCK_ON]);
    $display(
        "random: %0d cycles with open detections, %0d with stuck-on detections, %0d with healthy_i low, %0d expiries, %0d violations",
        u_harness.u_monitor.events_of("open_detect"), u_harness.u_monitor.events_of(
        "stuck_on_detect"), u_harness.u_monitor.events_of("health_low"),
        u_harness.u_monitor.events_of("expiry"), u_harness.u_monitor.events_of("protocol_violation"
        ));
    if (resets == 0) checks.report_error("random: no reset");
    u_harness.expect_event("open_detect");
    u_harness.expect_event("stuck_on_detect");
    u_harness.expect_event("health_low");
    u_harness.expect_event("expiry");
    if (SENDER_CREDITS == 1) u_harness.expect_event("protocol_violation");
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    u_harness.start_bench("tb_glint_vital_driver", checks, seed, test_name);
    healthy = 1'b1;
    wide_sender_on = 1'b0;
    reset_flit_valid = 1'b0;
    reset_flit_data = 8'h00;
    current_cmd = 8'h00;
    refresh_on = 1'b0;
    refresh_gap = QUIET_REFRESH_GAP;
    run_watch_on = 1'b0;
    phase_watch_on = 1'b0;
    resets_while_running = 0;
    resets_with_fault = 0;
    reset_seen = 1'b0;
    u_sender.set_seed(seed);
    u_wide_sender.set_seed(seed + 1);
    $display(
        "tb_glint_vital_driver: TEST=%s SEED=%0d NUM_OUTPUTS=%0d HALF_PERIOD_CYCLES=%0d READBACK_CYCLES=%0d REFRESH_CYCLES=%0d SENDER_CREDITS=%0d",
        test_name, seed, NUM_OUTPUTS, HALF_PERIOD_CYCLES, READBACK_CYCLES, REFRESH_CYCLES,
        SENDER_CREDITS);
    u_harness.first_reset();
    case (test_name)
      "reset_values": t_reset_values();
      "credit_return": t_credit_return();
      "protocol_fault": t_protocol_fault();
      "cmd_latency": t_cmd_latency();
      "phase_keep": t_phase_keep();
      "half_period": t_half_period();
      "readback_follow": t_readback_follow();
      "readback_window_edge": t_readback_window_edge();
      "open_circuit": t_open_circuit();
      "stuck_off": t_stuck_off();
      "intermittent_open": t_intermittent_open();
      "stuck_on_idle": t_stuck_on_idle();
      "stuck_on_toggling": t_stuck_on_toggling();
      "fault_both_kinds": t_fault_both_kinds();
      "health_loss_phase": t_health_loss_phase();
      "freshness_expiry": t_freshness_expiry();
      "freshness_recovery": t_freshness_recovery();
      "flit_after_fault": t_flit_after_fault();
      "reset_in_operation": t_reset_in_operation();
      "random": t_random();
      "wiring_crossed": t_wiring_pair(FIELD_CROSSED_PAIR);
      "wiring_shorted": t_wiring_pair(FIELD_SHORTED_PAIR);
      "wiring_short_to_master": t_wiring_short_to_master();
      "master_open": t_master_readback(FIELD_OPEN);
      "master_stuck_on": t_master_readback(FIELD_STUCK_ON);
      "wiring_mid_run": t_wiring_mid_run();
      "slot_stagger": t_slot_stagger();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    u_harness.tick(2);
    u_harness.finish_bench($sformatf(
                           "; stagger: %0d slot edges, %0d stop edges, %0d exact halves checked",
                           stagger_slot_edges,
                           stagger_stop_edges,
                           stagger_exact_halves
                           ));
  end

endmodule
