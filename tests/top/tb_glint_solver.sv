// tb_glint_solver: top-level bench of glint-solver. Clock, reset, code-store
// model, sender and receiver BFMs, the bound retire monitor, the output
// scoreboard, protocol checks from the bench side and the top-level tests of
// the test plan, one selected by +TEST=<name>.
module tb_glint_solver
  import glint_tb_pkg::*;
  import glint_top_env_pkg::*;
#(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096
);
  import glint_pkg::trip_cause_e;
  import glint_pkg::TRIP_ILLEGAL_OPCODE;
  import glint_pkg::TRIP_IN_OVERFLOW;
  import glint_pkg::TRIP_OUT_CREDIT_OVERFLOW;
  import glint_pkg::TRIP_WATCHDOG;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned RESET_CYCLES = 4;
  // rst_ni starts high and falls here, before the first clock edge, so that
  // the first reset is a real asserting edge whatever the variable's random
  // initial value was.
  localparam int unsigned FIRST_RESET_AT = 1;
  // Bench sampling point after a clock edge: every process of the edge has
  // run and the DUT's outputs for the new cycle are settled.
  localparam int unsigned SETTLE = 1;
  localparam bit [7:0] TRAP = 8'hA5;  // an illegal opcode, never executed
  // Longer than any push-free stretch of a running test program (the random
  // generator puts at most 14 instructions between pushes), so a program
  // that has been quiet this long is stalled for good once the sender is
  // empty and credits are withheld.
  localparam int unsigned DRAIN_QUIET_CYCLES = 64;
  // A push retired in cycle c shows on out_valid_o in cycle c+1, and the
  // scoreboard takes it at the end of that cycle.
  localparam int unsigned PUSH_TO_SEEN_CYCLES = 2;
  localparam int unsigned DRAIN_LIMIT = 4000;
  // Specification targets.
  localparam int unsigned SCAN_REQUIREMENT = 76;
  localparam int unsigned SCAN_DESIGN_POINT = 72;
  localparam int unsigned SCAN_ONE_BYTE = 48;
  localparam int unsigned SCAN_TWO_BYTE = 8;
  localparam int unsigned SCAN_TAKEN = 4;
  localparam int unsigned ONE_BYTE_CLOCKS = 1;
  localparam int unsigned TWO_BYTE_CLOCKS = 2;
  localparam int unsigned TAKEN_REQUIREMENT = 3;
  localparam int unsigned BRANCH_DESIGN_POINT = 2;
  // The cycle watchdog's limit from time 0 until a test sets its own: it
  // bounds the first reset and a test that never sets one, which also fails
  // when it ends.
  localparam int unsigned DEFAULT_CYCLE_LIMIT = 100000;

  // ---------------------------------------------------------------------------
  // Clock, reset, DUT and its partners
  // ---------------------------------------------------------------------------

  logic        clk;
  logic        rst_n;
  logic [14:0] address;
  logic        psen_n;
  logic [ 7:0] code;
  logic        in_valid;
  logic [ 7:0] in_data;
  logic        in_credit;
  logic        out_valid;
  logic [ 7:0] out_data;
  logic        out_credit;
  logic        fail_safe;
  // A flit the bench puts on the input channel while rst_ni is low, beside
  // the sender BFM (which is in reset then and drives nothing).
  logic        reset_flit_valid;
  logic [ 7:0] reset_flit_data;
  logic        dut_in_valid;
  logic [ 7:0] dut_in_data;

  assign dut_in_valid = in_valid || reset_flit_valid;
  assign dut_in_data  = reset_flit_valid ? reset_flit_data : in_data;

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  glint_code_store u_code_store (
      .clk_i    (clk),
      .address_i(address),
      .psen_n_i (psen_n),
      .code_o   (code)
  );

  glint_sender_bfm #(
      .IN_CREDITS(IN_CREDITS)
  ) u_sender (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_o (in_valid),
      .in_data_o  (in_data),
      .in_credit_i(in_credit)
  );

  glint_receiver_bfm #(
      .OUT_CREDITS(OUT_CREDITS)
  ) u_receiver (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .out_valid_i (out_valid),
      .out_data_i  (out_data),
      .out_credit_o(out_credit)
  );

  glint_solver #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .address_o   (address),
      .psen_n_o    (psen_n),
      .code_i      (code),
      .in_valid_i  (dut_in_valid),
      .in_data_i   (dut_in_data),
      .in_credit_o (in_credit),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (fail_safe)
  );

  bind glint_solver glint_retire_monitor #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_retire_monitor (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .retire_i    (retire),
      .retire_pc_i (retire_pc),
      .stall_i     (stall),
      .acc_i       (acc),
      .carry_i     (carry),
      .zero_i      (zero),
      .trip_cause_i(trip_cause),
      .address_i   (address_o),
      .psen_n_i    (psen_n_o),
      .in_valid_i  (in_valid_i),
      .in_data_i   (in_data_i),
      .in_credit_i (in_credit_o),
      .out_valid_i (out_valid_o),
      .out_data_i  (out_data_o),
      .out_credit_i(out_credit_i),
      .fail_safe_i (fail_safe_o)
  );

  glint_out_scoreboard u_scoreboard (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .out_valid_i(out_valid),
      .out_data_i (out_data)
  );

  // ---------------------------------------------------------------------------
  // Protocol checks from the bench side, on the ports only
  // ---------------------------------------------------------------------------

  // Credits the DUT may have spent by each flit: a pulse of cycle t is usable
  // from cycle t+1 and a flit in cycle f was pushed in cycle f-1, so the
  // pulse counts for a flit from cycle t+2 on.
  int unsigned port_out_credits_q;
  logic        out_credit_d_q;
  // Credits the sender holds, counted from the channel.
  int unsigned port_sender_credits_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_out_credits_q <= OUT_CREDITS;
      out_credit_d_q <= 1'b0;
      port_sender_credits_q <= IN_CREDITS;
    end else begin
      out_credit_d_q <= out_credit;
      port_out_credits_q <= port_out_credits_q + int'(out_credit_d_q)
          - int'(out_valid && port_out_credits_q != 0);
      port_sender_credits_q <= port_sender_credits_q + int'(in_credit)
          - int'(in_valid && port_sender_credits_q != 0);
    end
  end

  a_out_flit_has_credit :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> port_out_credits_q != 0)
  else report_error("output flit sent without a credit in hand");

  a_no_flit_in_fail_safe :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_valid && fail_safe))
  else report_error("out_valid_o while fail_safe_o");

  a_reset_flit_only_in_reset :
  assert property (@(posedge clk) reset_flit_valid |-> !rst_n)
  else report_error("bench put a flit on the channel outside reset");

  a_fail_safe_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) fail_safe |=> fail_safe)
  else report_error("fail_safe_o fell without reset");

  a_psen_high_in_fail_safe :
  assert property (@(posedge clk) disable iff (!rst_n) fail_safe |-> psen_n)
  else report_error("psen_n_o low while fail_safe_o");

  a_in_credit_within_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_credit |-> port_sender_credits_q < IN_CREDITS)
  else report_error("in_credit_o pulse beyond the sender's count");

  // From the first asserting edge of rst_ni on; before it the flops hold
  // their random initial state.
  a_reset_outputs :
  assert property (@(posedge clk)
      !rst_n && reset_edge_count != 0
      |-> (!out_valid && !in_credit && !fail_safe && psen_n && address == '0))
  else report_error("outputs not at their reset values in reset");

  // rst_ni fell while X was stalled and a flit was buffered or on the channel;
  // counted by the reset task just before it drives rst_ni low.
  int unsigned reset_mid_stall_count;

  cp_reset_mid_stall :
  cover property (@(posedge clk) $changed(reset_mid_stall_count));

  // What was in flight when a test's reset landed, counted by the reset task
  // just before it drives rst_ni low: X stalled on R7 (the core running), an
  // input flit buffered, on in_valid_i or its credit pulse on in_credit_o,
  // and an output flit not yet out or its credit still owed by the receiver.
  int unsigned resets_landed;
  int unsigned resets_in_flight;
  int unsigned resets_with_stall;
  int unsigned resets_with_input;
  int unsigned resets_with_output_owed;

  // ---------------------------------------------------------------------------
  // Bench processes: input feed, credit withholding, cycle watchdog
  // ---------------------------------------------------------------------------

  typedef enum int {
    FEED_RANDOM,
    FEED_BIASED,  // 00h, FFh or random: both outcomes of every equation
    FEED_COUNT
  } feed_mode_e;

  bit                feed_enable;
  feed_mode_e        feed_mode;
  int unsigned       feed_low_water;
  bit          [7:0] feed_counter;

  bit                chaos_enable;
  bit                chaos_withholding;
  int unsigned       chaos_countdown;
  int unsigned       chaos_max_hold;

  int unsigned       total_cycles;
  int unsigned       cycle_limit = DEFAULT_CYCLE_LIMIT;
  bit                cycle_limit_set = 1'b0;
  int unsigned       seed;
  string             test_name;
  bit                test_started;

  function automatic bit [7:0] next_flit();
    bit [7:0] value;
    case (feed_mode)
      FEED_BIASED: begin
        case ($urandom_range(
            2, 0
        ))
          0: value = 8'h00;
          1: value = 8'hFF;
          default: value = 8'($urandom);
        endcase
      end
      FEED_COUNT: begin
        value = feed_counter;
        feed_counter++;
      end
      default: value = 8'($urandom);
    endcase
    return value;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #(SETTLE);
      if (feed_enable && rst_n && u_sender.queued() < feed_low_water) begin
        u_sender.send(next_flit());
      end
      if (chaos_enable && rst_n) begin
        if (chaos_countdown != 0) begin
          chaos_countdown--;
        end else if (chaos_withholding) begin
          u_receiver.withhold(1'b0);
          chaos_withholding = 1'b0;
          chaos_countdown   = $urandom_range(300, 10);
        end else begin
          u_receiver.withhold(1'b1);
          chaos_withholding = 1'b1;
          chaos_countdown   = $urandom_range(chaos_max_hold, 1);
        end
      end
    end
  end

  initial begin
    total_cycles = 0;
    forever begin
      @(posedge clk);
      total_cycles++;
      if (total_cycles > cycle_limit) begin
        report_error($sformatf(
                     "test %s still running after %0d cycles%s",
                     test_name,
                     cycle_limit,
                     cycle_limit_set ? "" : " (the default limit: the test set none)"
                     ));
        finish_test(1'b0);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  // Each test sets the cycle watchdog's limit (cycles since time 0) first.
  function automatic void set_cycle_limit(input int unsigned cycles);
    if (cycles == 0) report_error("a cycle limit of 0");
    cycle_limit = cycles;
    cycle_limit_set = 1'b1;
  endfunction

  task automatic tick(input int unsigned cycles = 1);
    repeat (cycles) @(posedge clk);
    #(SETTLE);
  endtask

  // Waits until the named cycle (since reset) is running.
  task automatic wait_cycle(input int unsigned cycle);
    while (cur_cycle < cycle) tick();
  endtask

  function automatic void count_reset_activity();
    bit stalled, input_in_flight, output_owed;
    stalled = u_dut.stall === 1'b1 && fail_safe !== 1'b1;
    input_in_flight = inputs_pending != 0 || in_valid === 1'b1 || in_credit === 1'b1;
    output_owed = expected_q.size() != 0 || out_credits < OUT_CREDITS;
    resets_landed++;
    if (stalled) resets_with_stall++;
    if (input_in_flight) resets_with_input++;
    if (output_owed) resets_with_output_owed++;
    if (stalled || input_in_flight || output_owed) resets_in_flight++;
  endfunction

  // Asserts rst_ni asynchronously, at a random point in the second half of
  // a cycle, so that it never coincides with a clock edge.
  task automatic begin_reset();
    if (rst_n !== 1'b1) return;
    @(negedge clk);
    // A random point strictly inside the second half of the cycle, never #0.
    /* verilator lint_off ZERODLY */
    #($urandom_range(CLK_HALF - 1, 1));
    /* verilator lint_on ZERODLY */
    if (u_dut.stall && (inputs_pending != 0 || in_valid)) begin
      reset_mid_stall_count++;
    end
    count_reset_activity();
    rst_n = 1'b0;
  endtask

  // Deasserts rst_ni just after a clock edge: synchronous release.
  task automatic end_reset(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #(SETTLE);
    rst_n = 1'b1;
  endtask

  // With flit_in_reset, the input channel carries a flit in every cycle of
  // the reset, which the solver must not receive.
  task automatic start_program(input glint_program prog, input int unsigned hold = RESET_CYCLES,
                               input bit flit_in_reset = 1'b0);
    begin_reset();
    u_code_store.load(prog.image);
    load_program(prog);
    u_receiver.withhold(1'b0);
    chaos_withholding = 1'b0;
    chaos_countdown   = $urandom_range(300, 10);
    if (flit_in_reset) begin
      reset_flit_data  = 8'($urandom);
      reset_flit_valid = 1'b1;
      repeat (hold) @(posedge clk);
      count_event("flit_in_reset");
      #(SETTLE);
      reset_flit_valid = 1'b0;
      rst_n = 1'b1;
    end else begin
      end_reset(hold);
    end
  endtask

  // What wait_event waits for: a port strobe, or the retire strobe of the
  // instruction at a given address.
  typedef enum int {
    EVENT_RETIRE_AT,
    EVENT_IN_VALID,
    EVENT_OUT_VALID,
    EVENT_OUT_CREDIT
  } wait_event_e;

  function automatic bit event_seen(input wait_event_e kind, input bit [7:0] addr);
    case (kind)
      EVENT_RETIRE_AT: return u_dut.retire === 1'b1 && u_dut.retire_pc === addr;
      EVENT_IN_VALID: return in_valid === 1'b1;
      EVENT_OUT_VALID: return out_valid === 1'b1;
      default: return out_credit === 1'b1;
    endcase
  endfunction

  function automatic string event_name(input wait_event_e kind, input bit [7:0] addr);
    case (kind)
      EVENT_RETIRE_AT: return $sformatf("retire at %h", addr);
      EVENT_IN_VALID: return "input flit";
      EVENT_OUT_VALID: return "output flit";
      default: return "output credit";
    endcase
  endfunction

  // Waits for the event, cycle by cycle, and returns the cycle it came in; an
  // error (and cycle 0) when it has not come within limit cycles. addr is the
  // instruction address of EVENT_RETIRE_AT.
  task automatic wait_event(input wait_event_e kind, input int unsigned limit,
                            output int unsigned cycle, input bit [7:0] addr = '0);
    int unsigned waited;
    waited = 0;
    cycle  = 0;
    forever begin
      tick();
      if (event_seen(kind, addr)) begin
        cycle = cur_cycle;
        return;
      end
      waited++;
      if (waited > limit) begin
        report_error($sformatf("no %s within %0d cycles", event_name(kind, addr), limit));
        return;
      end
    end
  endtask

  typedef enum int {
    STALL_ON_POP,
    STALL_ON_PUSH
  } stall_kind_e;

  // Waits until X has been stalled on a pop (or a push) for the given number
  // of cycles in a row.
  task automatic wait_stalled(input stall_kind_e kind, input int unsigned cycles,
                              input int unsigned limit);
    int unsigned run, waited;
    bit [7:0] opcode;
    run = 0;
    waited = 0;
    while (run < cycles) begin
      tick();
      opcode = code_image[ref_model.get_pc()];
      if (u_dut.stall === 1'b1 && (kind == STALL_ON_POP ? op_pops(opcode) : op_pushes(opcode)))
        run++;
      else run = 0;
      waited++;
      if (waited > limit) begin
        report_error($sformatf("X not stalled for %0d cycles within %0d", cycles, limit));
        return;
      end
    end
  endtask

  function automatic void expect_bit(input string what, input logic actual, input bit expected);
    if (actual !== expected) begin
      report_error($sformatf("%s is %b, expected %b", what, actual, expected));
    end
  endfunction

  function automatic void expect_byte(input string what, input logic [7:0] actual,
                                      input bit [7:0] expected);
    if (actual !== expected) begin
      report_error($sformatf("%s is %h, expected %h", what, actual, expected));
    end
  endfunction

  function automatic void expect_cause(input trip_cause_e expected);
    if (u_dut.trip_cause !== expected) begin
      report_error($sformatf("trip_cause %s, expected %s", u_dut.trip_cause.name(), expected.name()
                   ));
    end
  endfunction

  // Events reached while a test's own traffic ran, without its drains (which
  // withhold every credit and stop the feed, so they stall on their own).
  int unsigned traffic_events[string];

  function automatic void add_traffic_events(input int unsigned events_before[string]);
    foreach (event_count[name]) begin
      traffic_events[name] += event_count[name] -
          (events_before.exists(name) ? events_before[name] : 0);
    end
  endfunction

  function automatic int unsigned traffic_events_of(input string name);
    return traffic_events.exists(name) ? traffic_events[name] : 0;
  endfunction

  function automatic void expect_traffic_event(input string name);
    if (traffic_events_of(name) == 0) begin
      report_error($sformatf("test traffic never reached %s", name));
    end
  endfunction

  function automatic void expect_event(input string name);
    if (events_of(name) == 0) begin
      report_error($sformatf("test never reached %s", name));
    end
  endfunction

  // Lets the outstanding flits come out: credits are withheld so that a
  // program that keeps pushing stops; then every model push must have been
  // seen on the output channel.
  task automatic drain();
    int unsigned waited;
    chaos_enable = 1'b0;
    feed_enable  = 1'b0;
    u_receiver.withhold(1'b1);
    waited = 0;
    // Flits the sender can still send keep the program going.
    while (rst_n && !fail_safe && waited < DRAIN_LIMIT
           && (cur_cycle - last_push_cycle <= DRAIN_QUIET_CYCLES || in_valid === 1'b1
               || (u_sender.queued() != 0 && (sender_credits != 0 || in_credit === 1'b1)))) begin
      tick();
      waited++;
    end
    if (waited >= DRAIN_LIMIT) begin
      report_error($sformatf(
                   "drain: still pushing after %0d cycles with credits withheld", DRAIN_LIMIT));
    end
    while (rst_n && cur_cycle < last_push_cycle + PUSH_TO_SEEN_CYCLES) tick();
    tick();
    if (expected_q.size() != 0) begin
      report_error($sformatf("%0d model pushes never came out", expected_q.size()));
    end
    u_receiver.withhold(1'b0);
  endtask

  function automatic bit same_flits(input bit [7:0] actual_flits[$],
                                    input bit [7:0] expected_flits[$]);
    if (actual_flits.size() != expected_flits.size()) return 1'b0;
    foreach (actual_flits[i]) begin
      if (actual_flits[i] != expected_flits[i]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void check_receiver();
    if (u_receiver.received_q.size() != matched_q.size()) begin
      report_error($sformatf(
                   "receiver took %0d flits, scoreboard matched %0d",
                   u_receiver.received_q.size(),
                   matched_q.size()
                   ));
    end else begin
      foreach (matched_q[i]) begin
        if (u_receiver.received_q[i] != matched_q[i]) begin
          report_error($sformatf(
                       "receiver flit %0d is %h, scoreboard saw %h",
                       i,
                       u_receiver.received_q[i],
                       matched_q[i]
                       ));
          break;
        end
      end
    end
  endfunction

  task automatic finish_test(input bit let_drain);
    if (let_drain && rst_n === 1'b1 && fail_safe !== 1'b1) begin
      drain();
    end
    if (expected_q.size() != 0) begin
      report_error($sformatf("%0d model pushes never came out", expected_q.size()));
    end
    check_receiver();
    if (u_code_store.errors() != 0) begin
      report_error($sformatf("code store flagged %0d bad fetches", u_code_store.errors()));
    end
    if (!cycle_limit_set) begin
      report_error($sformatf("test %s ran without a cycle limit of its own", test_name));
    end
    $display("%s: %0d retires, %0d pushes, %0d flits out, %0d cut off by reset, %0d cycles",
             test_name, num_retired, num_pushed, matched_q.size(), pushes_cut_by_reset,
             total_cycles);
    if (num_pushed != matched_q.size() + pushes_cut_by_reset) begin
      report_error($sformatf(
                   "%0d pushes, but %0d flits out and %0d cut off by reset",
                   num_pushed,
                   matched_q.size(),
                   pushes_cut_by_reset
                   ));
    end
    if (num_errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $display("%0d errors", num_errors);
      $display("TEST FAILED");
      $fatal(1, "test %s failed", test_name);
    end
  endtask

  // One-byte instructions without R7, rotating through every kind.
  function automatic void emit_fillers(input glint_program prog, input int unsigned count,
                                       inout int unsigned index);
    int unsigned reg_num;
    repeat (count) begin
      reg_num = index % 7;
      case (index % 9)
        0: prog.swap_a();
        1: prog.orl_a_rn(reg_num);
        2: prog.anl_a_rn(reg_num);
        3: prog.xrl_a_rn(reg_num);
        4: prog.addc_a_rn(reg_num);
        5: prog.mov_rn_a(reg_num);
        6: prog.mov_a_rn(reg_num);
        7: prog.clr_c();
        default: prog.setb_c();
      endcase
      index++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Every instruction of the table, every register R0-R7, against the model.
  task automatic t_instr_each();
    glint_program prog;
    int unsigned done_cycle, num_pops, num_seen;
    bit seen[CODE_BYTES];
    prog = new();
    for (int unsigned n = 0; n < 7; n++) begin
      prog.mov_a_imm(8'($urandom_range(255, 1)));
      prog.mov_rn_a(n);
    end
    prog.mov_rn_a(7);
    for (int unsigned kind = 0; kind < 5; kind++) begin
      for (int unsigned n = 0; n < 8; n++) begin
        if (n % 2 == 1) prog.setb_c();
        else prog.clr_c();
        case (kind)
          0: prog.mov_a_rn(n);
          1: prog.addc_a_rn(n);
          2: prog.orl_a_rn(n);
          3: prog.anl_a_rn(n);
          default: prog.xrl_a_rn(n);
        endcase
        prog.mov_rn_a(7);
      end
    end
    prog.mov_a_imm(8'h96);
    prog.swap_a();
    prog.mov_rn_a(7);
    prog.setb_c();
    prog.addc_a_imm(8'hF0);
    prog.mov_rn_a(7);
    prog.clr_c();
    prog.addc_a_imm(8'h0C);
    prog.mov_rn_a(7);
    prog.sjmp("fwd");
    prog.raw(TRAP);
    prog.label("fwd");
    prog.mov_a_imm(8'h00);
    prog.jz("z_fwd");
    prog.raw(TRAP);
    prog.label("z_fwd");
    prog.mov_a_imm(8'h3C);
    prog.jz("trap");
    prog.sjmp("ahead");
    prog.label("back");
    prog.mov_rn_a(7);
    prog.sjmp("ahead2");
    prog.label("ahead");
    prog.sjmp("back");
    prog.label("ahead2");
    prog.sjmp("jz_site");
    prog.label("jz_back");
    prog.mov_rn_a(7);
    prog.sjmp("done");
    prog.label("jz_site");
    prog.mov_a_imm(8'h00);
    prog.jz("jz_back");
    prog.label("done");
    prog.sjmp("done");
    prog.label("trap");
    prog.raw(TRAP);
    prog.resolve();

    set_cycle_limit(20000);
    log_enable = 1'b1;
    u_receiver.set_delays(1, 4);
    u_sender.set_gaps(0, 2);
    start_program(prog);
    repeat (5) u_sender.send(8'($urandom));
    wait_event(EVENT_RETIRE_AT, 3000, done_cycle, 8'(prog.label_addr("done")));
    tick(8);

    num_pops = 0;
    foreach (seen[i]) seen[i] = 1'b0;
    foreach (retire_log[i]) begin
      seen[retire_log[i].info.opcode] = 1'b1;
      if (retire_log[i].info.popped) num_pops++;
    end
    num_seen = 0;
    for (int unsigned op = 0; op < CODE_BYTES; op++) begin
      if (op_legal(8'(op))) begin
        if (seen[op]) num_seen++;
        else report_error($sformatf("opcode %h never retired", op));
      end else if (seen[op]) begin
        report_error($sformatf("illegal opcode %h retired", op));
      end
    end
    if (num_seen != NUM_LEGAL_OPCODES) begin
      report_error($sformatf("%0d of %0d opcodes retired", num_seen, NUM_LEGAL_OPCODES));
    end
    if (num_pops != 5) report_error($sformatf("%0d pops, expected 5", num_pops));
    expect_event("cp_taken_sjmp");
    expect_event("cp_taken_jz");
    expect_event("cp_not_taken_jz");
    $display("instr_each: %0d opcodes retired, %0d pops, done in cycle %0d", num_seen, num_pops,
             done_cycle);
  endtask

  // Clocks per instruction from the retire strobes, and the code bus from
  // reset release on.
  task automatic t_instr_timing();
    glint_program prog;
    int unsigned interval, opcode_cycle;
    int unsigned max_one, max_two, max_sjmp, max_jz, max_njz;
    int unsigned n_one, n_two, n_sjmp, n_jz, n_njz;
    retire_rec_t prev, rec;
    bit [7:0] instr_pc;
    prog = new();
    prog.label("start");
    prog.swap_a();
    prog.clr_c();
    prog.setb_c();
    prog.mov_rn_a(0);
    prog.mov_a_rn(0);
    prog.addc_a_rn(1);
    prog.orl_a_rn(2);
    prog.anl_a_rn(3);
    prog.xrl_a_rn(4);
    prog.mov_a_imm(8'h00);
    prog.clr_c();
    prog.addc_a_imm(8'h00);
    prog.jz("t1");
    prog.raw(TRAP);
    prog.label("t1");
    prog.sjmp("t2");
    prog.raw(TRAP);
    prog.label("t2");
    prog.mov_a_imm(8'h05);
    prog.jz("trap");
    prog.mov_rn_a(7);
    prog.mov_a_rn(7);
    prog.sjmp("start");
    prog.label("trap");
    prog.raw(TRAP);
    prog.resolve();

    set_cycle_limit(20000);
    log_enable = 1'b1;
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 0);
    feed_mode = FEED_RANDOM;
    feed_low_water = 2;
    addr_log_enable = 1'b1;
    clear_logs();
    feed_enable = 1'b1;
    start_program(prog);
    while (retire_count_at[0] < 6) tick();
    feed_enable = 1'b0;

    // Reset release and first fetch.
    expect_bit("psen_n_o in cycle 0", psen_n_log[0], 1'b1);
    expect_bit("psen_n_o in cycle 1", psen_n_log[1], 1'b0);
    expect_byte("address_o in cycle 0", 8'(addr_log[0]), 8'h00);
    expect_byte("address_o in cycle 1", 8'(addr_log[1]), 8'h00);
    expect_byte("address_o in cycle 2", 8'(addr_log[2]), 8'h01);
    expect_byte("address_o in cycle 3", 8'(addr_log[3]), 8'h02);
    if (retire_log.size() == 0 || retire_log[0].cycle != FIRST_EXEC_CYCLE) begin
      report_error("first instruction did not retire in cycle 2");
    end

    max_one = 0;
    max_two = 0;
    max_sjmp = 0;
    max_jz = 0;
    max_njz = 0;
    n_one = 0;
    n_two = 0;
    n_sjmp = 0;
    n_jz = 0;
    n_njz = 0;
    for (int i = 1; i < retire_log.size(); i++) begin
      prev = retire_log[i-1];
      rec = retire_log[i];
      instr_pc = rec.info.pc;
      // Code bus: the opcode phase fetches instr_pc + 1; a two-byte
      // instruction's operand phase fetches instr_pc + 2, or the target of a
      // taken branch.
      opcode_cycle = rec.cycle - (rec.info.num_bytes - 1);
      if (rec.stall_total == prev.stall_total) begin
        if (addr_log.exists(opcode_cycle)) begin
          expect_byte($sformatf("address_o in the opcode phase of %h", instr_pc),
                      8'(addr_log[opcode_cycle]), 8'(instr_pc + 1));
        end
        if (rec.info.num_bytes == 2 && addr_log.exists(rec.cycle)) begin
          expect_byte($sformatf("address_o in the operand phase of %h", instr_pc),
                      8'(addr_log[rec.cycle]),
                      rec.info.taken ? rec.info.next_pc : 8'(instr_pc + 2));
        end
        interval = rec.cycle - prev.cycle;
        if (!rec.info.is_branch && rec.info.num_bytes == 1) begin
          n_one++;
          if (interval > max_one) max_one = interval;
          if (interval != ONE_BYTE_CLOCKS) begin
            report_error($sformatf(
                         "one-byte %h at %h took %0d clocks", rec.info.opcode, instr_pc, interval));
          end
        end else begin
          if (!rec.info.is_branch) begin
            n_two++;
            if (interval > max_two) max_two = interval;
          end else if (rec.info.opcode == OPC_SJMP) begin
            n_sjmp++;
            if (interval > max_sjmp) max_sjmp = interval;
          end else if (rec.info.taken) begin
            n_jz++;
            if (interval > max_jz) max_jz = interval;
          end else begin
            n_njz++;
            if (interval > max_njz) max_njz = interval;
          end
          if (interval != TWO_BYTE_CLOCKS) begin
            report_error($sformatf(
                         "two-byte %h at %h took %0d clocks", rec.info.opcode, instr_pc, interval));
          end
        end
      end
    end
    if (n_one == 0 || n_two == 0 || n_sjmp == 0 || n_jz == 0 || n_njz == 0) begin
      report_error("an instruction class was never timed");
    end
    if (max_sjmp > TAKEN_REQUIREMENT || max_jz > TAKEN_REQUIREMENT) begin
      report_error("taken branch above the requirement of 3 clocks");
    end
    $display(
        "instr_timing: one-byte %0d, two-byte %0d, taken SJMP %0d, taken JZ %0d, not-taken JZ %0d clocks (requirement 1, 2, <= %0d, <= %0d, 2; design point 1, 2, %0d, %0d, 2)",
        max_one, max_two, max_sjmp, max_jz, max_njz, TAKEN_REQUIREMENT, TAKEN_REQUIREMENT,
        BRANCH_DESIGN_POINT, BRANCH_DESIGN_POINT);
    addr_log_enable = 1'b0;
  endtask

  // The scan of the targets table: 48 one-byte, 8 two-byte, 4 taken branches.
  task automatic t_perf_scan();
    glint_program prog;
    int unsigned filler, first, last, cycles, worst, best, passes, stalled_passes;
    int unsigned n_one, n_two, n_taken, n_other;
    int starts[$];
    filler = 0;
    prog   = new();
    prog.label("scan");
    prog.mov_a_rn(7);
    emit_fillers(prog, 12, filler);
    prog.mov_a_imm(8'h5A);
    prog.addc_a_imm(8'h21);
    emit_fillers(prog, 10, filler);
    prog.mov_rn_a(7);
    prog.sjmp("p1");
    prog.raw(TRAP);
    prog.label("p1");
    prog.mov_a_imm(8'h00);
    prog.jz("p2");
    prog.raw(TRAP);
    prog.label("p2");
    prog.clr_c();
    prog.jz("p3");
    prog.raw(TRAP);
    prog.label("p3");
    emit_fillers(prog, 11, filler);
    prog.mov_a_imm(8'h3C);
    prog.addc_a_imm(8'h7F);
    prog.mov_a_imm(8'h81);
    prog.addc_a_imm(8'h11);
    prog.addc_a_imm(8'h42);
    emit_fillers(prog, 12, filler);
    prog.sjmp("scan");
    prog.resolve();
    if (filler != SCAN_ONE_BYTE - 3) begin
      report_error($sformatf("scan built with %0d fillers", filler));
    end

    set_cycle_limit(20000);
    log_enable = 1'b1;
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 0);
    feed_mode = FEED_RANDOM;
    feed_low_water = 4;
    feed_enable = 1'b1;
    start_program(prog);
    while (retire_count_at[0] < 40) tick();

    foreach (retire_log[i]) begin
      if (retire_log[i].info.pc == 8'h00) starts.push_back(i);
    end
    worst = 0;
    best = 0;
    passes = 0;
    stalled_passes = 0;
    // The first pass starts from reset; measure the steady state after it.
    for (int p = 1; p + 1 < starts.size(); p++) begin
      first = starts[p];
      last = starts[p+1];
      cycles = (retire_log[last].cycle - retire_log[first].cycle)
          - (retire_log[last].stall_total - retire_log[first].stall_total);
      n_one = 0;
      n_two = 0;
      n_taken = 0;
      n_other = 0;
      for (int unsigned i = first; i < last; i++) begin
        if (!retire_log[i].info.is_branch) begin
          if (retire_log[i].info.num_bytes == 1) n_one++;
          else n_two++;
        end else if (retire_log[i].info.taken) n_taken++;
        else n_other++;
      end
      if (n_one != SCAN_ONE_BYTE || n_two != SCAN_TWO_BYTE || n_taken != SCAN_TAKEN
          || n_other != 0) begin
        report_error($sformatf(
                     "scan pass %0d holds %0d one-byte, %0d two-byte, %0d taken, %0d not-taken",
                     p,
                     n_one,
                     n_two,
                     n_taken,
                     n_other
                     ));
      end
      if (cycles > worst) worst = cycles;
      if (passes == 0 || cycles < best) best = cycles;
      if (retire_log[last].stall_total != retire_log[first].stall_total) stalled_passes++;
      if (cycles != SCAN_DESIGN_POINT) begin
        report_error($sformatf(
                     "scan pass %0d took %0d cycles, design point %0d", p, cycles, SCAN_DESIGN_POINT
                     ));
      end
      passes++;
    end
    if (passes < 10) report_error($sformatf("only %0d scan passes measured", passes));
    $display(
        "perf_scan: %0d cycles per scan, worst of %0d passes (best %0d; %0d passes with channel waits, not counted) (requirement <= %0d, design point %0d)",
        worst, passes, best, stalled_passes, SCAN_REQUIREMENT, SCAN_DESIGN_POINT);
    if (passes - stalled_passes < 10) begin
      report_error($sformatf("only %0d scan passes without channel waits", passes - stalled_passes
                   ));
    end
    if (worst > SCAN_REQUIREMENT) begin
      report_error($sformatf(
                   "scan of %0d cycles misses the requirement of %0d", worst, SCAN_REQUIREMENT));
    end
    feed_enable = 1'b0;
  endtask

  task automatic t_route_scan();
    glint_program prog;
    localparam int unsigned NUM_SCANS = 500;
    // The sender alternates every SCANS_PER_PHASE scans between short gaps,
    // which keep the buffer filled, and long ones, on which the pops stall.
    localparam int unsigned SCANS_PER_PHASE = 50;
    localparam int unsigned FAST_GAP_MAX = 3;
    localparam int unsigned SLOW_GAP_MIN = 6;
    localparam int unsigned SLOW_GAP_MAX = 30;
    // Holds long enough to spend every credit of the largest build, so that
    // pushes stall on the withheld credits.
    localparam int unsigned ROUTE_MAX_HOLD = 150;
    int unsigned gap_stalls, withheld_before, withheld_in_scan, phase;
    int unsigned push_stalls_in_scan, exhausted_in_scan;
    // The route-locking scan over random track, point and request bytes.
    prog = new();
    void'(emit_route_scan(prog));
    set_cycle_limit(400000);
    u_receiver.set_delays(1, 8);
    u_sender.set_gaps(0, FAST_GAP_MAX);
    feed_mode = FEED_BIASED;
    feed_low_water = 4;
    chaos_max_hold = ROUTE_MAX_HOLD;
    feed_enable = 1'b1;
    chaos_enable = 1'b1;
    start_program(prog);
    gap_stalls = 0;
    phase = 0;
    withheld_before = u_receiver.withheld_cycles;
    while (retire_count_at[0] < NUM_SCANS) begin
      tick();
      if (retire_count_at[0] / SCANS_PER_PHASE != phase) begin
        phase = retire_count_at[0] / SCANS_PER_PHASE;
        if (phase % 2 == 1) u_sender.set_gaps(SLOW_GAP_MIN, SLOW_GAP_MAX);
        else u_sender.set_gaps(0, FAST_GAP_MAX);
      end
      if (fail_safe === 1'b1) begin
        report_error("fail-safe during the route scan");
        break;
      end
      // A pop stalled while the sender held a credit and a queued flit and
      // sent nothing: it waits out one of its gaps.
      if (u_dut.stall === 1'b1 && op_pops(
              code_image[ref_model.get_pc()]
          ) && in_valid !== 1'b1 && sender_credits != 0 && u_sender.queued() != 0) begin
        gap_stalls++;
      end
    end
    // Counted before the drain, which withholds every credit itself.
    withheld_in_scan = u_receiver.withheld_cycles - withheld_before;
    push_stalls_in_scan = events_of("cp_push_stall");
    exhausted_in_scan = events_of("cp_credits_exhausted");
    drain();
    expect_event("cp_taken_jz");
    expect_event("cp_not_taken_jz");
    expect_event("cp_credits_exhausted");
    $display("route_scan: %0d scans, %0d flits in, %0d flits out", retire_count_at[0],
             u_sender.sent_count, matched_q.size());
    $display(
        "route_scan: %0d pop stall cycles on a sender gap, %0d cycles of credits withheld, %0d push stall cycles, %0d cycles with no credit in hand",
        gap_stalls, withheld_in_scan, push_stalls_in_scan, exhausted_in_scan);
    if (gap_stalls == 0) report_error("no pop stalled on a sender gap during the scan");
    if (withheld_in_scan == 0) report_error("the receiver withheld no credit during the scan");
    if (push_stalls_in_scan == 0) report_error("no push stalled on no credit during the scan");
    if (exhausted_in_scan == 0) report_error("credits never ran out during the scan");
  endtask

  // A pop stalled on an empty buffer executes in cycle k+1 after the flit of
  // cycle k; in_credit_o follows in k+2.
  task automatic t_stall_pop_resume();
    glint_program prog;
    int unsigned flit_cycle, resumed;
    bit [7:0] pop_pc;
    prog = new();
    prog.mov_a_imm(8'h11);
    prog.label("loop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.addc_a_rn(7);
    prog.orl_a_rn(7);
    prog.anl_a_rn(7);
    prog.xrl_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();

    set_cycle_limit(20000);
    u_receiver.set_delays(1, 3);
    u_sender.set_gaps(0, 0);
    start_program(prog);
    resumed = 0;
    for (int iter = 0; iter < 30; iter++) begin
      wait_stalled(STALL_ON_POP, $urandom_range(10, 1), 200);
      pop_pc = ref_model.get_pc();
      if (!op_pops(code_image[pop_pc])) begin
        report_error($sformatf("stalled at %h, not on a pop", pop_pc));
      end
      u_sender.send(8'($urandom));
      wait_event(EVENT_IN_VALID, 20, flit_cycle);
      expect_bit($sformatf("stall in cycle %0d, the flit's cycle", flit_cycle), u_dut.stall, 1'b1);
      expect_bit("retire in the flit's cycle", u_dut.retire, 1'b0);
      tick();
      expect_bit($sformatf("retire in cycle %0d, after the flit", flit_cycle + 1), u_dut.retire,
                 1'b1);
      expect_byte("retire_pc of the resumed pop", u_dut.retire_pc, pop_pc);
      expect_bit("stall in the resume cycle", u_dut.stall, 1'b0);
      if (u_dut.retire === 1'b1 && u_dut.retire_pc === pop_pc) resumed++;
      tick();
      expect_bit("in_credit_o in the cycle after the pop", in_credit, 1'b1);
    end
    $display("stall_pop_resume: %0d of 30 stalled pops executed in cycle k+1 (flit in cycle k)",
             resumed);
  endtask

  // A push stalled on no credit executes in the cycle after the credit pulse.
  task automatic t_stall_push_resume();
    glint_program prog;
    int unsigned credit_cycle, resumed;
    bit [7:0] push_pc;
    prog = new();
    prog.mov_a_imm(8'h01);
    prog.label("loop");
    prog.mov_rn_a(7);
    prog.addc_a_imm(8'h03);
    prog.sjmp("loop");
    prog.resolve();

    set_cycle_limit(20000);
    u_receiver.set_delays(1, 4);
    start_program(prog);
    resumed = 0;
    for (int iter = 0; iter < 30; iter++) begin
      u_receiver.withhold(1'b1);
      wait_stalled(STALL_ON_PUSH, $urandom_range(12, 1), 400);
      push_pc = ref_model.get_pc();
      if (!op_pushes(code_image[push_pc]) || out_credits != 0) begin
        report_error($sformatf("stalled at %h with %0d credits, not on a push", push_pc, out_credits
                     ));
      end
      u_receiver.withhold(1'b0);
      wait_event(EVENT_OUT_CREDIT, 40, credit_cycle);
      expect_bit($sformatf("stall in cycle %0d, the credit's cycle", credit_cycle), u_dut.stall,
                 1'b1);
      expect_bit("retire in the credit's cycle", u_dut.retire, 1'b0);
      tick();
      expect_bit($sformatf("retire in cycle %0d, after the credit", credit_cycle + 1), u_dut.retire,
                 1'b1);
      expect_byte("retire_pc of the resumed push", u_dut.retire_pc, push_pc);
      if (u_dut.retire === 1'b1 && u_dut.retire_pc === push_pc) resumed++;
      tick();
      expect_bit("out_valid_o in the cycle after the push", out_valid, 1'b1);
    end
    u_receiver.withhold(1'b0);
    $display(
        "stall_push_resume: %0d of 30 stalled pushes executed in cycle t+1 (credit in cycle t), flit out in t+2",
        resumed);
  endtask

  task automatic configure_traffic();
    u_sender.set_gaps(0, $urandom_range(4, 0));
    u_receiver.set_delays(1, $urandom_range(8, 1));
    feed_mode = FEED_RANDOM;
    feed_low_water = $urandom_range(6, 1);
    chaos_max_hold = 80;
  endtask

  // Random legal programs against the model. Across the run, outside the
  // drains, pops and pushes happen and stall, and JZ goes both ways.
  task automatic t_random_prog();
    glint_program  prog;
    glint_prog_gen gen;
    localparam int unsigned NUM_RETIRES = 5000;
    localparam int unsigned NUM_RUNS = 24;
    // Every third program gets a slow sender, so that pops stall on an empty
    // buffer; the others keep it filled.
    localparam int unsigned SLOW_SENDER_EVERY = 3;
    localparam int unsigned SLOW_GAP_MIN = 8;
    localparam int unsigned SLOW_GAP_MAX = 30;
    // About 8,000 cycles per program with its drain, 20,000 with a slow
    // sender.
    localparam int unsigned CYCLES_PER_RUN = 30000;
    int unsigned events_before[string];
    int unsigned pops_in_traffic, pushes_in_traffic, pops_before, pushes_before;
    set_cycle_limit(NUM_RUNS * CYCLES_PER_RUN);
    gen = new(seed);
    pops_in_traffic = 0;
    pushes_in_traffic = 0;
    for (int run = 0; run < NUM_RUNS; run++) begin
      prog = new();
      gen.generate_program(prog, $urandom_range(120, 30));
      configure_traffic();
      if (run % SLOW_SENDER_EVERY == SLOW_SENDER_EVERY - 1) begin
        u_sender.set_gaps(SLOW_GAP_MIN, SLOW_GAP_MAX);
      end
      feed_enable  = 1'b1;
      chaos_enable = 1'b1;
      start_program(prog);
      events_before = event_count;
      pops_before   = num_popped;
      pushes_before = num_pushed;
      while (num_retired < (run + 1) * NUM_RETIRES) begin
        tick();
        if (fail_safe === 1'b1) begin
          report_error("fail-safe during a random program");
          break;
        end
      end
      add_traffic_events(events_before);
      pops_in_traffic += num_popped - pops_before;
      pushes_in_traffic += num_pushed - pushes_before;
      drain();
    end
    $display("random_prog: %0d programs, %0d retires, %0d stall cycles in the last run", NUM_RUNS,
             num_retired, stall_total);
    $display(
        "random_prog: outside the drains %0d pops, %0d pop stall cycles, %0d pushes, %0d push stall cycles, %0d taken JZ, %0d not-taken JZ",
        pops_in_traffic, traffic_events_of("cp_pop_stall"), pushes_in_traffic, traffic_events_of(
        "cp_push_stall"), traffic_events_of("cp_taken_jz"), traffic_events_of("cp_not_taken_jz"));
    if (pops_in_traffic == 0) report_error("no pop outside the drains");
    if (pushes_in_traffic == 0) report_error("no push outside the drains");
    expect_traffic_event("cp_pop_stall");
    expect_traffic_event("cp_push_stall");
    expect_traffic_event("cp_taken_jz");
    expect_traffic_event("cp_not_taken_jz");
  endtask

  // Random programs with rst_ni asserted at random cycles.
  task automatic t_reset_in_operation();
    glint_program  prog;
    glint_prog_gen gen;
    localparam int unsigned NUM_SEGMENTS = 60;
    set_cycle_limit(400000);
    gen = new(seed + 1);
    for (int seg = 0; seg < NUM_SEGMENTS; seg++) begin
      prog = new();
      gen.generate_program(prog, $urandom_range(100, 20));
      configure_traffic();
      feed_enable  = 1'b1;
      chaos_enable = 1'b1;
      start_program(prog, $urandom_range(5, 1), 1'($urandom_range(1, 0)));
      for (int unsigned c = $urandom_range(1500, 20); c != 0; c--) begin
        tick();
        if (fail_safe === 1'b1) begin
          report_error("fail-safe during a random program");
          break;
        end
      end
    end
    drain();
    $display("reset_in_operation: %0d segments, %0d retires", NUM_SEGMENTS, num_retired);
    $display(
        "reset_in_operation: %0d resets landed, %0d with activity in flight: %0d with X stalled, %0d with an input flit or its credit in flight, %0d with an output flit or its credit owed",
        resets_landed, resets_in_flight, resets_with_stall, resets_with_input,
        resets_with_output_owed);
    if (resets_with_stall == 0) report_error("no reset landed with X stalled");
    if (resets_with_input == 0) report_error("no reset landed with an input flit in flight");
    if (resets_with_output_owed == 0) report_error("no reset landed with an output flit owed");
  endtask

  // ADDC FFh + 01h + C = 1 gives 01h, C = 1, Z = 0: immediate, register and
  // R7 forms; and FFh + 01h + C = 0 gives 00h, C = 1, Z = 1.
  task automatic check_addc_result(input glint_program prog, input string at,
                                   input bit [7:0] acc_exp, input bit z_exp);
    int unsigned cycle;
    wait_event(EVENT_RETIRE_AT, 200, cycle, 8'(prog.label_addr(at)));
    tick();
    expect_byte($sformatf("ACC in cycle %0d, after ADDC at %s", cycle + 1, at), u_dut.acc, acc_exp);
    expect_bit($sformatf("C in cycle %0d, after ADDC at %s", cycle + 1, at), u_dut.carry, 1'b1);
    expect_bit($sformatf("Z in cycle %0d, after ADDC at %s", cycle + 1, at), u_dut.zero, z_exp);
    $display("addc_ff_01_carry: %s: ACC %h C %b Z %b (expected %h 1 %b)", at, u_dut.acc,
             u_dut.carry, u_dut.zero, acc_exp, z_exp);
  endtask

  task automatic t_addc_ff_01_carry();
    glint_program       prog;
    bit           [7:0] expected_flits[$];
    prog = new();
    prog.mov_a_imm(8'h01);
    prog.mov_rn_a(3);
    prog.setb_c();
    prog.mov_a_imm(8'hFF);
    prog.label("imm_form");
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(7);
    prog.setb_c();
    prog.mov_a_imm(8'hFF);
    prog.label("reg_form");
    prog.addc_a_rn(3);
    prog.mov_rn_a(7);
    prog.setb_c();
    prog.mov_a_imm(8'hFF);
    prog.label("pop_form");
    prog.addc_a_rn(7);
    prog.mov_rn_a(7);
    prog.clr_c();
    prog.mov_a_imm(8'hFF);
    prog.label("no_carry");
    prog.addc_a_imm(8'h01);
    prog.mov_rn_a(7);
    prog.label("done");
    prog.sjmp("done");
    prog.resolve();

    set_cycle_limit(5000);
    u_receiver.set_delays(1, 2);
    start_program(prog);
    u_sender.send(8'h01);
    check_addc_result(prog, "imm_form", 8'h01, 1'b0);
    check_addc_result(prog, "reg_form", 8'h01, 1'b0);
    check_addc_result(prog, "pop_form", 8'h01, 1'b0);
    check_addc_result(prog, "no_carry", 8'h00, 1'b1);
    tick(10);
    expected_flits = '{8'h01, 8'h01, 8'h01, 8'h00};
    if (!same_flits(u_receiver.received_q, expected_flits)) begin
      report_error($sformatf("flits %p, expected %p", u_receiver.received_q, expected_flits));
    end
    $display("addc_ff_01_carry: flits %p", u_receiver.received_q);
    if (events_of("cp_addc_ff_01_carry") != 3) begin
      report_error($sformatf(
                   "ADDC corner seen %0d times, expected 3", events_of("cp_addc_ff_01_carry")));
    end
  endtask

  // A negative rel near 00h wraps the target past 00h to the top of the
  // store; sequential fetch wraps from FFh to 00h.
  task automatic expect_retire_sequence(input bit [7:0] pcs[$], input int unsigned limit);
    for (int unsigned c = 0; c < limit && retire_log.size() < pcs.size(); c++) tick();
    if (retire_log.size() < pcs.size()) begin
      report_error($sformatf("%0d retires, expected %0d", retire_log.size(), pcs.size()));
      return;
    end
    foreach (pcs[i]) begin
      if (retire_log[i].info.pc != pcs[i]) begin
        report_error($sformatf("retire %0d at %h, expected %h", i, retire_log[i].info.pc, pcs[i]));
      end
    end
    $display("rel_wrap_negative: %0d retires at %p", pcs.size(), pcs);
  endtask

  task automatic t_rel_wrap_negative();
    glint_program       prog;
    bit           [7:0] pcs  [$];
    int unsigned        base;
    set_cycle_limit(10000);
    u_receiver.set_delays(1, 2);

    // 02h + 2 + F0h = F4h; F7h + 2 + 0Dh = 06h; 07h + 2 + F5h = FEh;
    // FEh + 2 + 1Bh = 1Bh.
    prog = new();
    prog.mov_a_imm(8'h00);
    prog.jz_rel(8'hF0);
    prog.org(32'hF4);
    prog.mov_rn_a(7);
    prog.mov_a_imm(8'h5A);
    prog.sjmp_rel(8'h0D);
    prog.org(32'h06);
    prog.mov_rn_a(7);
    prog.sjmp_rel(8'hF5);
    prog.org(32'hFE);
    prog.sjmp_rel(8'h1B);
    prog.org(32'h1B);
    prog.sjmp_rel(8'hFE);
    prog.resolve();
    log_enable = 1'b1;
    clear_logs();
    start_program(prog);
    pcs = '{8'h00, 8'h02, 8'hF4, 8'hF5, 8'hF7, 8'h06, 8'h07, 8'hFE, 8'h1B, 8'h1B};
    expect_retire_sequence(pcs, 100);
    expect_event("cp_rel_wrap_negative");
    if (events_of("cp_rel_wrap_negative") != 2) begin
      report_error(
          $sformatf(
          "negative wrapping branch seen %0d times, expected 2", events_of("cp_rel_wrap_negative")
          ));
    end
    drain();

    // 01h + 2 + FAh = FDh; the MOV A,#D at FFh takes D from 00h (C3h).
    prog = new();
    prog.clr_c();
    prog.sjmp_rel(8'hFA);
    prog.org(32'hFD);
    prog.setb_c();
    prog.mov_rn_a(7);
    prog.mov_a_imm(8'h00);  // at FFh: its operand is the C3h at 00h
    prog.resolve();
    prog.org(32'h00);
    prog.clr_c();
    base = u_receiver.received_q.size();
    clear_logs();
    start_program(prog);
    pcs = '{8'h00, 8'h01, 8'hFD, 8'hFE, 8'hFF, 8'h01, 8'hFD, 8'hFE, 8'hFF, 8'h01};
    expect_retire_sequence(pcs, 100);
    if (retire_log[4].info.acc != 8'hC3) begin
      report_error($sformatf(
                   "model ACC %h after MOV A,#D at FFh, expected C3h", retire_log[4].info.acc));
    end
    drain();
    if (u_receiver.received_q.size() < base + 2 || u_receiver.received_q[base] != 8'h00
        || u_receiver.received_q[base+1] != 8'hC3) begin
      report_error($sformatf(
                   "flits %p, expected 00h then C3h from flit %0d", u_receiver.received_q, base));
    end
  endtask

  // A pop stalls in the same cycle as an in_credit_o pulse and as an
  // out_credit_i pulse; it still resumes in the cycle after its flit.
  task automatic t_pop_stall_credit_return();
    glint_program       prog;
    int unsigned        flit_cycle;
    bit           [7:0] pop_pc;
    prog = new();
    prog.mov_a_imm(8'h5A);
    prog.label("loop");
    prog.mov_rn_a(7);
    prog.mov_a_rn(7);
    prog.label("stall_pop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();

    set_cycle_limit(40000);
    u_sender.set_gaps(0, 0);
    start_program(prog);
    u_sender.send(8'($urandom));
    for (int iter = 0; iter < 60; iter++) begin
      u_receiver.set_delays(1, $urandom_range(6, 1));
      wait_stalled(STALL_ON_POP, $urandom_range(8, 1), 200);
      pop_pc = ref_model.get_pc();
      if (pop_pc != 8'(prog.label_addr("stall_pop"))) begin
        report_error($sformatf("stalled at %h, expected the second pop", pop_pc));
      end
      u_sender.send(8'($urandom));
      u_sender.send(8'($urandom));
      wait_event(EVENT_IN_VALID, 20, flit_cycle);
      expect_bit($sformatf("stall in cycle %0d, the flit's cycle", flit_cycle), u_dut.stall, 1'b1);
      tick();
      expect_bit($sformatf("retire in cycle %0d, after the flit", flit_cycle + 1), u_dut.retire,
                 1'b1);
      expect_byte("retire_pc of the resumed pop", u_dut.retire_pc, pop_pc);
    end
    expect_event("cp_pop_stall_in_credit");
    expect_event("cp_pop_stall_out_credit");
    expect_event("cp_pop_stall_both_credits");
    $display(
        "pop_stall_credit_return: pop stalled with in_credit_o %0d, out_credit_i %0d, both %0d times",
        events_of("cp_pop_stall_in_credit"), events_of("cp_pop_stall_out_credit"), events_of(
        "cp_pop_stall_both_credits"));
  endtask

  // rst_ni asserted while a pop or a push is stalled and flits are in flight
  // on both channels; the run after reset starts clean.
  task automatic t_reset_mid_stall();
    glint_program prog;
    int unsigned pop_resets, push_resets, waited;
    prog = new();
    prog.label("loop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.xrl_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();

    set_cycle_limit(100000);
    feed_mode = FEED_COUNT;
    feed_counter = 8'h00;
    pop_resets = 0;
    push_resets = 0;
    start_program(prog);
    for (int iter = 0; iter < 16; iter++) begin
      if (iter % 2 == 0) begin
        // Pop stalled, a flit arriving on in_valid_i, credits still owed on
        // the output channel.
        u_receiver.set_delays(6, 12);
        u_sender.set_gaps(3, 9);
        feed_low_water = 2;
        feed_enable = 1'b1;
        waited = 0;
        do begin
          tick();
          waited++;
        end while (!(u_dut.stall === 1'b1 && in_valid === 1'b1 && op_pops(
            code_image[ref_model.get_pc()]
        ) && out_credits < OUT_CREDITS) && waited < 2000);
        if (waited >= 2000) report_error("no pop stall with a flit arriving");
        else pop_resets++;
      end else begin
        // Push stalled on no credit, flits buffered, credits withheld.
        u_receiver.set_delays(1, 3);
        u_sender.set_gaps(0, 1);
        feed_low_water = 4;
        feed_enable = 1'b1;
        u_receiver.withhold(1'b1);
        waited = 0;
        do begin
          tick();
          waited++;
        end while (!(u_dut.stall === 1'b1 && op_pushes(
            code_image[ref_model.get_pc()]
        ) && inputs_pending != 0 && waited > 20) && waited < 2000);
        if (waited >= 2000) report_error("no push stall with flits buffered");
        else push_resets++;
      end
      feed_enable = 1'b0;
      start_program(prog, $urandom_range(4, 1), 1'b1);
      feed_enable = 1'b1;
      tick($urandom_range(60, 20));
    end
    feed_enable = 1'b0;
    drain();
    expect_event("flit_in_reset");
    if (reset_mid_stall_count != pop_resets + push_resets) begin
      report_error(
          $sformatf(
          "%0d resets mid-stall counted, %0d made", reset_mid_stall_count, pop_resets + push_resets
          ));
    end
    $display("reset_mid_stall: %0d resets with a pop stalled, %0d with a push stalled", pop_resets,
             push_resets);
  endtask

  // Each of the 201 illegal opcodes trips: no retire, fail_safe_o the next
  // cycle, psen_n_o high, no output flit afterwards. The same byte as an
  // operand and as a rel does not trip. A pop and a push follow the illegal
  // byte, with a flit buffered, so a core that ran on would show both.
  localparam int unsigned ILL_TRIP_CYCLE = 7;
  localparam int unsigned ILL_WATCH_CYCLES = 20;
  localparam int unsigned ILL_RANDOM_PROGRAMS = 24;
  localparam int unsigned ILL_RANDOM_LIMIT = 3000;
  localparam int unsigned ILL_RANDOM_RETIRES = 300;

  // Watches the halted core: nothing retires, pops or pushes.
  task automatic watch_halted(input string what, input trip_cause_e cause);
    for (int unsigned c = 0; c < ILL_WATCH_CYCLES; c++) begin
      tick();
      expect_bit($sformatf("%s: fail_safe_o after the trip", what), fail_safe, 1'b1);
      expect_bit($sformatf("%s: psen_n_o after the trip", what), psen_n, 1'b1);
      expect_bit($sformatf("%s: out_valid_o after the trip", what), out_valid, 1'b0);
      expect_bit($sformatf("%s: retire after the trip", what), u_dut.retire, 1'b0);
      expect_bit($sformatf("%s: in_credit_o after the trip", what), in_credit, 1'b0);
      expect_cause(cause);
    end
  endtask

  task automatic t_illegal_opcode();
    glint_program  prog;
    glint_prog_gen gen;
    int unsigned num_illegal, num_reached, retires_before;
    bit [7:0] planted_at;
    bit [7:0] feed_start;
    bit [7:0] illegal_ops[$];
    bit [7:0] target;
    bit [7:0] op;
    set_cycle_limit(60000 + ILL_RANDOM_PROGRAMS * (2 * ILL_RANDOM_LIMIT + DRAIN_LIMIT));
    u_receiver.set_delays(1, 2);
    log_enable  = 1'b1;
    num_illegal = 0;
    for (int unsigned value = 0; value < CODE_BYTES; value++) begin
      op = 8'(value);
      if (op_legal(op)) continue;
      illegal_ops.push_back(op);
      num_illegal++;
      // 00h MOV A,#op; 02h SJMP op, to T = op + 4; T: MOV R7,A; T+1: op;
      // T+2: MOV A,R7; T+3: MOV R7,A.
      target = 8'(op + 4);
      prog   = new();
      prog.mov_a_imm(op);
      prog.sjmp_rel(op);
      prog.org(int'(target));
      prog.mov_rn_a(7);
      prog.raw(op);
      prog.mov_a_rn(7);
      prog.mov_rn_a(7);
      prog.resolve();
      clear_logs();
      start_program(prog, $urandom_range(3, 1));
      u_sender.send(8'($urandom));
      wait_cycle(ILL_TRIP_CYCLE);
      expect_bit($sformatf("opcode %h: fail_safe_o in the trip cycle", op), fail_safe, 1'b0);
      expect_bit($sformatf("opcode %h: retire in the trip cycle", op), u_dut.retire, 1'b0);
      expect_bit($sformatf("opcode %h: out_valid_o of the last push", op), out_valid, 1'b1);
      expect_byte($sformatf("opcode %h: out_data_o of the last push", op), out_data, op);
      if (inputs_pending != 1) begin
        report_error($sformatf("opcode %h: %0d flits buffered at the trip", op, inputs_pending));
      end
      u_sender.send(8'($urandom));
      watch_halted($sformatf("opcode %h", op), TRIP_ILLEGAL_OPCODE);
      if (retire_log.size() != 3 || retire_log[0].cycle != 3 || retire_log[1].cycle != 5
          || retire_log[2].cycle != 6 || retire_log[2].info.pc != target) begin
        report_error($sformatf("opcode %h: retires before the trip %p", op, retire_log));
      end
      if (!trip_seen || trip_cycle != ILL_TRIP_CYCLE) begin
        report_error($sformatf(
                     "opcode %h: trip cycle %0d, expected %0d", op, trip_cycle, ILL_TRIP_CYCLE));
      end
    end
    if (num_illegal != CODE_BYTES - NUM_LEGAL_OPCODES) begin
      report_error($sformatf("%0d illegal opcodes tried", num_illegal));
    end
    $display("illegal_opcode: %0d illegal opcodes tripped in cycle %0d, fail_safe_o in cycle %0d",
             num_illegal, ILL_TRIP_CYCLE, ILL_TRIP_CYCLE + 1);

    // Random programs on the run's seed with traffic on both channels. A
    // first run logs the path; the opcode of a random retire on it is then
    // replaced by a random illegal one and the program runs again on the
    // same input bytes, so that it takes the same path up to the trap. The
    // retire monitor predicts the trip cycle from the model.
    gen = new(seed + 11);
    num_reached = 0;
    for (int run = 0; run < ILL_RANDOM_PROGRAMS; run++) begin
      prog = new();
      gen.generate_program(prog, $urandom_range(80, 10));
      retires_before = $urandom_range(ILL_RANDOM_RETIRES, 1);
      feed_start = 8'($urandom);
      configure_traffic();
      feed_mode = FEED_COUNT;
      feed_enable = 1'b0;
      chaos_enable = 1'b1;
      clear_logs();
      start_program(prog);
      // The same input bytes from reset on, in both runs.
      feed_counter = feed_start;
      feed_enable  = 1'b1;
      for (
          int unsigned c = 0; c < ILL_RANDOM_LIMIT && retire_log.size() < retires_before; c++
      ) begin
        tick();
      end
      if (retire_log.size() < retires_before) begin
        report_error($sformatf(
                     "random program %0d: %0d retires in %0d cycles",
                     run,
                     retire_log.size(),
                     ILL_RANDOM_LIMIT
                     ));
        continue;
      end
      planted_at = retire_log[retires_before-1].info.pc;
      op = illegal_ops[$urandom_range(illegal_ops.size()-1, 0)];
      drain();
      prog.image[planted_at] = op;
      chaos_enable = 1'b1;
      clear_logs();
      start_program(prog);
      feed_counter = feed_start;
      feed_enable  = 1'b1;
      for (int unsigned c = 0; c < ILL_RANDOM_LIMIT && fail_safe !== 1'b1; c++) tick();
      if (fail_safe !== 1'b1) begin
        report_error(
            $sformatf(
            "opcode %h planted at %h: no trip in %0d cycles", op, planted_at, ILL_RANDOM_LIMIT));
        continue;
      end
      num_reached++;
      expect_cause(TRIP_ILLEGAL_OPCODE);
      if (ref_model.get_pc() != planted_at) begin
        report_error($sformatf(
                     "trip with the model at %h, illegal opcode %h planted at %h",
                     ref_model.get_pc(),
                     op,
                     planted_at
                     ));
      end
      if (retire_log.size() >= retires_before) begin
        report_error($sformatf(
                     "%0d retires before the trap, at most %0d expected",
                     retire_log.size(),
                     retires_before - 1
                     ));
      end
      watch_halted($sformatf("opcode %h planted at %h", op, planted_at), TRIP_ILLEGAL_OPCODE);
      if (expected_q.size() != 0) begin
        report_error($sformatf("%0d pushes before the trip never came out", expected_q.size()));
      end
      $display("illegal_opcode: opcode %h at %h tripped in cycle %0d after %0d retires", op,
               planted_at, trip_cycle, retire_log.size());
    end
    feed_enable  = 1'b0;
    chaos_enable = 1'b0;
    feed_mode    = FEED_RANDOM;
    log_enable   = 1'b0;
    $display("illegal_opcode: %0d of %0d random programs reached their illegal opcode",
             num_reached, ILL_RANDOM_PROGRAMS);
    if (num_reached != ILL_RANDOM_PROGRAMS) begin
      report_error("a random program did not reach its illegal opcode");
    end
  endtask

  // Checks a trip in cycle t that the test observed itself.
  task automatic check_trip_at(input int unsigned trip_at, input trip_cause_e cause);
    expect_bit($sformatf("fail_safe_o in the trip cycle %0d", trip_at), fail_safe, 1'b0);
    expect_bit("retire in the trip cycle", u_dut.retire, 1'b0);
    tick();
    expect_bit($sformatf("fail_safe_o in cycle %0d, after the trip", trip_at + 1), fail_safe, 1'b1);
    expect_bit("psen_n_o after the trip", psen_n, 1'b1);
    expect_cause(cause);
    watch_halted(cause.name(), cause);
    // The monitor records the trip at the end of the first fail-safe cycle.
    if (!trip_seen || trip_cycle != trip_at) begin
      report_error($sformatf("%s: trip cycle %0d, expected %0d", cause.name(), trip_cycle, trip_at
                   ));
    end
    $display("%s: trip cycle %0d measured, %0d expected; fail_safe_o from cycle %0d", cause.name(),
             trip_cycle, trip_at, trip_at + 1);
  endtask

  // The pop-and-push loop the credit tests run.
  function automatic glint_program echo_program();
    glint_program prog;
    prog = new();
    prog.label("loop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    return prog;
  endfunction

  // The sender sends a flit while holding no credit: with the buffer full
  // and nothing popped, and in the very cycle of an in_credit_o pulse, which
  // counts only from the next cycle.
  task automatic t_in_overflow();
    glint_program prog;
    int unsigned  violation_cycle;
    prog = new();
    prog.mov_a_imm(8'h33);
    prog.label("loop");
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    set_cycle_limit(5000);
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 1);
    start_program(prog);
    repeat (IN_CREDITS) u_sender.send(8'($urandom));
    for (int unsigned c = 0; c < 100 && (u_sender.queued() != 0 || sender_credits != 0); c++) begin
      tick();
    end
    if (sender_credits != 0) report_error("sender still holds credits");
    tick(10);
    expect_bit("fail_safe_o with the buffer full", fail_safe, 1'b0);
    u_sender.violate_next();
    u_sender.send(8'hEE);
    wait_event(EVENT_IN_VALID, 20, violation_cycle);
    if (sender_credits != 0) report_error("the flit had a credit");
    check_trip_at(violation_cycle, TRIP_IN_OVERFLOW);
    expect_event("cp_buffer_full");

    // Buffer full, the program stalled on a push; once the credits come
    // back it pops, and the violating flit lands in the cycle of that pop's
    // in_credit_o pulse.
    prog = echo_program();
    u_sender.set_gaps(0, 0);
    start_program(prog);
    u_receiver.withhold(1'b1);
    repeat (OUT_CREDITS + 1 + IN_CREDITS) u_sender.send(8'($urandom));
    for (int unsigned c = 0; c < 200 && (u_sender.queued() != 0 || sender_credits != 0); c++) begin
      tick();
    end
    tick(4);
    if (sender_credits != 0 || inputs_pending != IN_CREDITS || out_credits != 0) begin
      report_error($sformatf(
                   "set-up: sender holds %0d, %0d buffered, %0d output credits",
                   sender_credits,
                   inputs_pending,
                   out_credits
                   ));
    end
    u_receiver.withhold(1'b0);
    for (
        int unsigned c = 0;
        c < 50 && !(u_dut.retire === 1'b1 && op_pops(code_image[u_dut.retire_pc]));
        c++
    ) begin
      tick();
    end
    expect_bit("a pop with the buffer full", u_dut.retire, 1'b1);
    u_sender.violate_next();
    u_sender.send(8'hDD);
    tick();
    violation_cycle = cur_cycle;
    expect_bit($sformatf("in_credit_o in cycle %0d", violation_cycle), in_credit, 1'b1);
    expect_bit($sformatf("the violating flit in cycle %0d", violation_cycle), in_valid, 1'b1);
    if (sender_credits != 0) report_error("the flit had a credit");
    check_trip_at(violation_cycle, TRIP_IN_OVERFLOW);
  endtask

  // The receiver returns a credit beyond OUT_CREDITS; one less full is
  // legal. An excess credit in the cycle of a push trips too, and the push
  // does not happen.
  task automatic t_out_credit_overflow();
    glint_program prog;
    int unsigned excess_credit_cycle, flits_before;
    prog = echo_program();
    set_cycle_limit(5000);
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 0);

    // All OUT_CREDITS in hand, the program stalled on a pop.
    start_program(prog);
    tick(10);
    u_receiver.extra_credit();
    wait_event(EVENT_OUT_CREDIT, 10, excess_credit_cycle);
    if (out_credits != OUT_CREDITS) report_error("credits not all in hand");
    check_trip_at(excess_credit_cycle, TRIP_OUT_CREDIT_OVERFLOW);

    // One flit out with its credit withheld: one extra credit is legal, the
    // next one overflows.
    start_program(prog);
    u_receiver.withhold(1'b1);
    u_sender.send(8'h42);
    tick(20);
    if (out_credits != OUT_CREDITS - 1) report_error("the pushed flit's credit came back");
    u_receiver.extra_credit();
    wait_event(EVENT_OUT_CREDIT, 10, excess_credit_cycle);
    for (int unsigned c = 0; c < 20; c++) begin
      tick();
      expect_bit("fail_safe_o after a legal extra credit", fail_safe, 1'b0);
    end
    u_receiver.extra_credit();
    wait_event(EVENT_OUT_CREDIT, 10, excess_credit_cycle);
    check_trip_at(excess_credit_cycle, TRIP_OUT_CREDIT_OVERFLOW);
    u_receiver.withhold(1'b0);

    // All credits in hand: a flit sent in cycle c is popped in c+2 and
    // pushed in c+3, the cycle of the excess credit.
    start_program(prog);
    flits_before = matched_q.size();
    tick(10);
    u_sender.send(8'h24);
    tick(2);
    u_receiver.extra_credit();
    wait_event(EVENT_OUT_CREDIT, 10, excess_credit_cycle);
    if (out_credits != OUT_CREDITS || !op_pushes(code_image[ref_model.get_pc()])) begin
      report_error($sformatf(
                   "excess credit with %0d credits, model at %h", out_credits, ref_model.get_pc()));
    end
    check_trip_at(excess_credit_cycle, TRIP_OUT_CREDIT_OVERFLOW);
    if (matched_q.size() != flits_before) begin
      report_error($sformatf(
                   "%0d flits out after the excess credit in the push's cycle",
                   matched_q.size() - flits_before
                   ));
    end
  endtask

  // Output-credit pulses in the cycle of a sent flit (out_valid_o high).
  // The flit's push spent a credit, so K is at most OUT_CREDITS - 1 in that
  // cycle and a pulse there is counted, never a credit overflow, even one
  // not owed; the overflow comes with the first pulse that finds
  // K = OUT_CREDITS, here in the cycle right after the flit. The expected
  // trips come from the retire monitor's count of K.
  task automatic wait_push_retire(input string what);
    for (int unsigned c = 0; c < 50; c++) begin
      tick();
      if (u_dut.retire === 1'b1 && op_pushes(code_image[u_dut.retire_pc])) return;
    end
    report_error($sformatf("%s: no push retired within 50 cycles", what));
  endtask

  task automatic expect_flit_cycle(input string what, input bit [7:0] data);
    expect_bit($sformatf("%s: out_valid_o", what), out_valid, 1'b1);
    expect_byte($sformatf("%s: out_data_o", what), out_data, data);
    expect_bit($sformatf("%s: out_credit_i", what), out_credit, 1'b1);
    if (out_credits != OUT_CREDITS - 1) begin
      report_error($sformatf(
                   "%s: %0d credits in hand, expected %0d", what, out_credits, OUT_CREDITS - 1));
    end
  endtask

  task automatic t_out_credit_flit_cycle();
    glint_program prog;
    int unsigned flit_cycle, credit_cycle, flits_before;
    prog = echo_program();
    set_cycle_limit(5000);
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 0);

    // An extra credit in the cycle of the flit, whose own credit is held
    // back: counted, K back to OUT_CREDITS, no trip. The held-back credit
    // is then the excess one and trips in the cycle it comes.
    start_program(prog);
    u_receiver.withhold(1'b1);
    tick(10);
    flits_before = matched_q.size();
    u_sender.send(8'h5A);
    wait_push_retire("extra credit");
    // The pulse asked for now comes in the next cycle, the flit's.
    u_receiver.extra_credit();
    tick();
    flit_cycle = cur_cycle;
    expect_flit_cycle("extra credit in the flit cycle", 8'h5A);
    for (int unsigned c = 0; c < 10; c++) begin
      expect_bit($sformatf("fail_safe_o %0d cycles after the flit cycle %0d", c, flit_cycle),
                 fail_safe, 1'b0);
      tick();
    end
    if (out_credits != OUT_CREDITS) report_error("the extra credit was not counted");
    if (u_receiver.extra_was_excess()) report_error("the extra credit counted as an excess");
    if (matched_q.size() != flits_before + 1) report_error("the flit did not reach the receiver");
    u_receiver.withhold(1'b0);
    wait_event(EVENT_OUT_CREDIT, 10, credit_cycle);
    if (out_credits != OUT_CREDITS) report_error("the owed credit came with credits not full");
    check_trip_at(credit_cycle, TRIP_OUT_CREDIT_OVERFLOW);

    // Two extra credits, in the flit cycle and the cycle after it: the
    // first brings K to OUT_CREDITS, the second overflows in its cycle, the
    // first cycle after the flit in which an overflow can be.
    start_program(prog);
    u_receiver.withhold(1'b1);
    tick(10);
    flits_before = matched_q.size();
    u_sender.send(8'hA5);
    wait_push_retire("two extra credits");
    u_receiver.extra_credit();
    tick();
    flit_cycle = cur_cycle;
    expect_flit_cycle("first extra credit in the flit cycle", 8'hA5);
    expect_bit("fail_safe_o in the flit cycle", fail_safe, 1'b0);
    u_receiver.extra_credit();
    tick();
    credit_cycle = cur_cycle;
    if (credit_cycle != flit_cycle + 1) report_error("the second extra credit came late");
    expect_bit("out_credit_i after the flit cycle", out_credit, 1'b1);
    expect_bit("out_valid_o after the flit cycle", out_valid, 1'b0);
    if (out_credits != OUT_CREDITS) begin
      report_error(
          $sformatf(
          "%0d credits in hand after the flit cycle, expected %0d", out_credits, OUT_CREDITS));
    end
    check_trip_at(credit_cycle, TRIP_OUT_CREDIT_OVERFLOW);
    if (!u_receiver.extra_was_excess()) report_error("the second extra credit was no excess");
    if (matched_q.size() != flits_before + 1) report_error("the flit did not reach the receiver");
    u_receiver.withhold(1'b0);
    $display("out_credit_flit_cycle: flit in cycle %0d, overflow trip in cycle %0d", flit_cycle,
             credit_cycle);
    expect_event("cp_trip_out_credit_overflow");
  endtask

  // Watchdog: trip cycle exact from reset and from a flit; a flit in the last
  // permitted cycle prevents the trip, one a cycle later does not. Each
  // expected trip cycle is written from the specification's count; the trip
  // cycle measured is the one before fail_safe_o rose.
  task automatic expect_wdog_trip(input string what, input int unsigned trip_at);
    wait_cycle(trip_at);
    expect_bit($sformatf("fail_safe_o in the watchdog trip cycle %0d", trip_at), fail_safe, 1'b0);
    tick();
    expect_bit($sformatf("fail_safe_o in cycle %0d, after the watchdog trip", trip_at + 1),
               fail_safe, 1'b1);
    expect_bit("psen_n_o after the watchdog trip", psen_n, 1'b1);
    expect_cause(TRIP_WATCHDOG);
    tick(4);
    expect_bit("out_valid_o after the watchdog trip", out_valid, 1'b0);
    $display("watchdog: %s: trip cycle %0d measured, %0d expected", what,
             trip_seen ? trip_cycle : 0, trip_at);
    if (!trip_seen || trip_cycle != trip_at) begin
      report_error($sformatf(
                   "%s: watchdog trip in cycle %0d, expected %0d", what, trip_cycle, trip_at));
    end
  endtask

  // Sends one flit so that its output flit comes in cycle out_at, using the
  // latency measured at the start of the test; checks that it did.
  task automatic place_flit(input int unsigned out_at, input int unsigned latency);
    int unsigned seen_cycle;
    if (out_at < cur_cycle + latency) begin
      report_error($sformatf("flit for cycle %0d asked for in cycle %0d", out_at, cur_cycle));
    end
    wait_cycle(out_at - latency);
    u_sender.send(8'($urandom));
    wait_event(EVENT_OUT_VALID, out_at + 10, seen_cycle);
    if (seen_cycle != out_at) begin
      report_error($sformatf("flit placed in cycle %0d, wanted %0d", seen_cycle, out_at));
    end
  endtask

  localparam int unsigned WDOG_FIRST_SEND = (WDOG_CYCLES / 4 < 20) ? WDOG_CYCLES / 4 : 20;
  localparam int unsigned WDOG_RANDOM_FLITS = 6;

  task automatic t_watchdog();
    glint_program prog;
    int unsigned
        call_cycle, first_in_cycle, first_out_cycle, next_out_cycle, last_out_cycle, latency;
    prog = new();
    prog.label("loop");
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    set_cycle_limit(12 * WDOG_CYCLES + 4000);
    u_receiver.set_delays(1, 1);
    u_sender.set_gaps(0, 0);

    // No flit at all: the trip cycle is WDOG_CYCLES, the pop stalled all along.
    start_program(prog);
    expect_wdog_trip("no flit", WDOG_CYCLES);

    // From a flit in cycle first_out_cycle: the next may come in first_out_cycle + WDOG_CYCLES; after
    // that one, with nothing more, the trip cycle is next_out_cycle + WDOG_CYCLES + 1.
    start_program(prog);
    wait_cycle(WDOG_FIRST_SEND);
    call_cycle = cur_cycle;
    u_sender.send(8'($urandom));
    wait_event(EVENT_IN_VALID, 20, first_in_cycle);
    wait_event(EVENT_OUT_VALID, 20, first_out_cycle);
    latency = first_out_cycle - call_cycle;
    $display("watchdog: send() in cycle %0d, input flit in %0d, output flit in %0d", call_cycle,
             first_in_cycle, first_out_cycle);
    place_flit(first_out_cycle + WDOG_CYCLES, latency);
    tick();
    expect_bit("fail_safe_o after a flit in the last permitted cycle", fail_safe, 1'b0);
    expect_wdog_trip("flit in the last permitted cycle after a flit",
                     first_out_cycle + 2 * WDOG_CYCLES + 1);

    // From reset: a flit in cycle WDOG_CYCLES - 1 prevents the trip.
    start_program(prog);
    place_flit(WDOG_CYCLES - 1, latency);
    wait_cycle(WDOG_CYCLES + 2);
    expect_bit("fail_safe_o after a flit in cycle WDOG_CYCLES - 1", fail_safe, 1'b0);
    expect_wdog_trip("flit in cycle WDOG_CYCLES - 1", 2 * WDOG_CYCLES);

    // A flit one cycle late does not: from reset, and after a flit.
    start_program(prog);
    place_flit(WDOG_CYCLES, latency);
    tick();
    expect_bit("fail_safe_o after a flit one cycle late", fail_safe, 1'b1);
    expect_cause(TRIP_WATCHDOG);
    tick();
    $display("watchdog: flit in cycle WDOG_CYCLES: trip cycle %0d measured, %0d expected",
             trip_cycle, WDOG_CYCLES);
    if (trip_cycle != WDOG_CYCLES) begin
      report_error($sformatf(
                   "flit one cycle late: trip in cycle %0d, expected %0d", trip_cycle, WDOG_CYCLES
                   ));
    end
    start_program(prog);
    place_flit(WDOG_FIRST_SEND + latency, latency);
    first_out_cycle = WDOG_FIRST_SEND + latency;
    place_flit(first_out_cycle + WDOG_CYCLES + 1, latency);
    tick();
    expect_bit("fail_safe_o after a flit one cycle late after a flit", fail_safe, 1'b1);
    expect_cause(TRIP_WATCHDOG);
    tick();
    $display("watchdog: flit one cycle late after a flit: trip cycle %0d measured, %0d expected",
             trip_cycle, first_out_cycle + WDOG_CYCLES + 1);
    if (trip_cycle != first_out_cycle + WDOG_CYCLES + 1) begin
      report_error($sformatf(
                   "flit one cycle late after a flit: trip in cycle %0d, expected %0d",
                   trip_cycle,
                   first_out_cycle + WDOG_CYCLES + 1
                   ));
    end

    // Flits at random spacing within the limit, on the run's seed; the trip
    // comes WDOG_CYCLES + 1 cycles after the last.
    start_program(prog);
    next_out_cycle = WDOG_FIRST_SEND + latency;
    last_out_cycle = next_out_cycle;
    for (int unsigned n = 0; n < WDOG_RANDOM_FLITS; n++) begin
      place_flit(next_out_cycle, latency);
      last_out_cycle = next_out_cycle;
      next_out_cycle += $urandom_range(WDOG_CYCLES, latency + 1);
    end
    expect_wdog_trip("random flits", last_out_cycle + WDOG_CYCLES + 1);
    expect_event("cp_wdog_last_cycle");
    expect_event("cp_trip_watchdog");
  endtask

  // First trip wins, at the top level. Each cause trips first; then the
  // causes that can still be provoked from outside are provoked, in an order
  // drawn from the run's seed: a flit with no credit (the halted core pops
  // nothing, so the sender spends its credits and then violates), a credit
  // beyond OUT_CREDITS, both in one cycle, and a wait beyond WDOG_CYCLES
  // (the watchdog stops counting in the fail-safe state). An illegal opcode
  // cannot come later: nothing is fetched. Every cycle after the trip the
  // recorded cause stays the first one, fail_safe_o and psen_n_o stay high,
  // out_valid_o and in_credit_o stay low and nothing retires. Then an input
  // overflow and a credit overflow in the same cycle, with no trip before:
  // the input overflow is recorded.
  // The illegal byte follows MOV A,#D (opcode phase in cycle 2, operand in
  // 3) and MOV R7,A (cycle 4), so it is in X in its opcode phase in cycle 5.
  localparam int unsigned FTW_ILL_TRIP_CYCLE = 5;
  // Longest wait for one step of the set-up of a later violation.
  localparam int unsigned FTW_STEP_LIMIT = 100;
  // Cycles watched after the watchdog limit has passed in the fail-safe state.
  localparam int unsigned FTW_WDOG_MARGIN = 20;
  // Cycle in which the flits of the same-cycle case are sent; the sender
  // spends its credits before it, and the watchdog of the smallest build
  // has not tripped yet.
  localparam int unsigned FTW_SAME_CYCLE_AT = 16;

  typedef enum int {
    LATER_IN_OVERFLOW,
    LATER_OUT_OVERFLOW,
    LATER_BOTH,
    LATER_WDOG_WAIT,
    LATER_COUNT
  } later_cause_e;
  typedef logic [$clog2(LATER_COUNT)-1:0] later_index_t;

  int unsigned ftw_violations;

  function automatic void ftw_expect_halted(input string what, input trip_cause_e cause);
    expect_bit($sformatf("%s: fail_safe_o", what), fail_safe, 1'b1);
    expect_bit($sformatf("%s: psen_n_o", what), psen_n, 1'b1);
    expect_bit($sformatf("%s: out_valid_o", what), out_valid, 1'b0);
    expect_bit($sformatf("%s: in_credit_o", what), in_credit, 1'b0);
    expect_bit($sformatf("%s: retire", what), u_dut.retire, 1'b0);
    expect_cause(cause);
  endfunction

  task automatic ftw_tick(input string what, input trip_cause_e cause,
                          input int unsigned cycles = 1);
    repeat (cycles) begin
      tick();
      ftw_expect_halted(what, cause);
    end
  endtask

  // The halted core pops nothing: every credit the sender still holds goes
  // on a flit that is buffered, and none comes back.
  task automatic ftw_exhaust_sender(input string what, input trip_cause_e cause);
    int unsigned waited;
    repeat (sender_credits) u_sender.send(8'($urandom));
    waited = 0;
    while ((u_sender.queued() != 0 || sender_credits != 0 || in_valid === 1'b1)
           && waited < FTW_STEP_LIMIT) begin
      ftw_tick(what, cause);
      waited++;
    end
    if (sender_credits != 0 || u_sender.queued() != 0) begin
      report_error($sformatf(
                   "%s: sender still holds %0d credits, %0d flits queued",
                   what,
                   sender_credits,
                   u_sender.queued()
                   ));
    end
  endtask

  // The receiver returns the credits still owed, so that K = OUT_CREDITS.
  task automatic ftw_fill_out_credits(input string what, input trip_cause_e cause);
    int unsigned waited;
    waited = 0;
    while (out_credits != OUT_CREDITS && waited < FTW_STEP_LIMIT) begin
      ftw_tick(what, cause);
      waited++;
    end
    if (out_credits != OUT_CREDITS) begin
      report_error($sformatf("%s: %0d output credits in hand, not all", what, out_credits));
    end
  endtask

  task automatic ftw_later_in_overflow(input string what, input trip_cause_e cause);
    int unsigned waited;
    ftw_exhaust_sender(what, cause);
    u_sender.violate_next();
    u_sender.send(8'hEE);
    waited = 0;
    while (!u_sender.violation_done() && waited < FTW_STEP_LIMIT) begin
      ftw_tick(what, cause);
      waited++;
    end
    if (!u_sender.violation_done() || in_valid !== 1'b1 || sender_credits != 0) begin
      report_error($sformatf("%s: no flit without a credit (sender holds %0d)", what, sender_credits
                   ));
    end else begin
      ftw_violations++;
      $display("first_trip_wins: %s: flit with no credit in cycle %0d", what, cur_cycle);
    end
    ftw_tick(what, cause, 4);
  endtask

  task automatic ftw_later_out_overflow(input string what, input trip_cause_e cause);
    int unsigned waited, pulse_cycle;
    bit in_hand;
    ftw_fill_out_credits(what, cause);
    u_receiver.extra_credit();
    waited = 0;
    while (out_credit !== 1'b1 && waited < FTW_STEP_LIMIT) begin
      ftw_tick(what, cause);
      waited++;
    end
    pulse_cycle = cur_cycle;
    in_hand = out_credits == OUT_CREDITS;
    ftw_tick(what, cause);
    if (!u_receiver.extra_was_excess() || !in_hand) begin
      report_error($sformatf("%s: the extra credit of cycle %0d was no overflow", what, pulse_cycle
                   ));
    end else begin
      ftw_violations++;
      $display("first_trip_wins: %s: credit beyond OUT_CREDITS in cycle %0d", what, pulse_cycle);
    end
    ftw_tick(what, cause, 4);
  endtask

  // A flit with no credit and a credit beyond OUT_CREDITS in one cycle: both
  // BFMs drive their wire in the cycle after the call.
  task automatic ftw_send_both(input string what);
    u_sender.violate_next();
    u_sender.send(8'hBB);
    u_receiver.extra_credit();
    tick();
    if (in_valid !== 1'b1 || out_credit !== 1'b1) begin
      report_error($sformatf(
                   "%s: in_valid_o %b and out_credit_o %b, both expected in cycle %0d",
                   what,
                   in_valid,
                   out_credit,
                   cur_cycle
                   ));
    end
    if (!u_sender.violation_done() || sender_credits != 0 || out_credits != OUT_CREDITS) begin
      report_error($sformatf(
                   "%s: no double overflow in cycle %0d (sender holds %0d, %0d output credits)",
                   what,
                   cur_cycle,
                   sender_credits,
                   out_credits
                   ));
    end
  endtask

  task automatic ftw_later_both(input string what, input trip_cause_e cause);
    int unsigned both_cycle;
    ftw_exhaust_sender(what, cause);
    ftw_fill_out_credits(what, cause);
    ftw_send_both(what);
    both_cycle = cur_cycle;
    ftw_expect_halted(what, cause);
    ftw_tick(what, cause);
    if (!u_receiver.extra_was_excess()) begin
      report_error($sformatf("%s: the extra credit of cycle %0d was no overflow", what, both_cycle
                   ));
    end else begin
      ftw_violations++;
      $display("first_trip_wins: %s: both overflows in cycle %0d", what, both_cycle);
    end
    ftw_tick(what, cause, 4);
  endtask

  // Every later cause, in an order drawn from the run's seed.
  task automatic ftw_provoke_later(input trip_cause_e cause);
    later_cause_e order[LATER_COUNT];
    later_cause_e swap_kind;
    later_index_t pick;
    int unsigned violations_before;
    string what;
    foreach (order[i]) order[i] = later_cause_e'(i);
    for (int i = LATER_COUNT - 1; i > 0; i--) begin
      pick = later_index_t'($urandom_range(i, 0));
      swap_kind = order[i];
      order[i] = order[pick];
      order[pick] = swap_kind;
    end
    violations_before = ftw_violations;
    foreach (order[i]) begin
      what = $sformatf("first %s, later %s", cause.name(), order[i].name());
      case (order[i])
        LATER_IN_OVERFLOW: ftw_later_in_overflow(what, cause);
        LATER_OUT_OVERFLOW: ftw_later_out_overflow(what, cause);
        LATER_BOTH: ftw_later_both(what, cause);
        default: begin
          ftw_tick(what, cause, WDOG_CYCLES + FTW_WDOG_MARGIN);
          $display("first_trip_wins: %s: %0d cycles halted, no change", what,
                   WDOG_CYCLES + FTW_WDOG_MARGIN);
        end
      endcase
    end
    if (ftw_violations - violations_before != LATER_COUNT - 1) begin
      report_error($sformatf(
                   "first %s: %0d of %0d later violations happened",
                   cause.name(),
                   ftw_violations - violations_before,
                   LATER_COUNT - 1
                   ));
    end
  endtask

  task automatic t_first_trip_wins();
    glint_program prog;
    int unsigned  event_cycle;
    set_cycle_limit(8 * WDOG_CYCLES + 8000);
    u_receiver.set_delays(1, 2);
    u_sender.set_gaps(0, 0);
    ftw_violations = 0;

    // Illegal opcode first, after a push whose credit comes back.
    prog = new();
    prog.mov_a_imm(8'($urandom));
    prog.mov_rn_a(7);
    prog.raw(TRAP);
    prog.mov_a_rn(7);
    prog.mov_rn_a(7);
    prog.resolve();
    start_program(prog);
    wait_cycle(FTW_ILL_TRIP_CYCLE);
    check_trip_at(FTW_ILL_TRIP_CYCLE, TRIP_ILLEGAL_OPCODE);
    ftw_provoke_later(TRIP_ILLEGAL_OPCODE);

    // Input overflow first, from a program that keeps pushing (so that the
    // watchdog stays quiet) and never pops.
    prog = new();
    prog.label("loop");
    prog.mov_a_imm(8'($urandom));
    prog.mov_rn_a(7);
    prog.sjmp("loop");
    prog.resolve();
    start_program(prog);
    repeat (IN_CREDITS) u_sender.send(8'($urandom));
    for (
        int unsigned c = 0;
        c < FTW_STEP_LIMIT && (u_sender.queued() != 0 || sender_credits != 0);
        c++
    ) begin
      tick();
    end
    if (sender_credits != 0) report_error("input overflow first: sender still holds credits");
    u_sender.violate_next();
    u_sender.send(8'hEE);
    wait_event(EVENT_IN_VALID, FTW_STEP_LIMIT, event_cycle);
    if (!u_sender.violation_done() || sender_credits != 0) begin
      report_error("input overflow first: the flit had a credit");
    end
    check_trip_at(event_cycle, TRIP_IN_OVERFLOW);
    ftw_provoke_later(TRIP_IN_OVERFLOW);

    // Credit overflow first: every credit in hand, the core stalled on a pop.
    prog = echo_program();
    start_program(prog);
    tick(10);
    u_receiver.extra_credit();
    wait_event(EVENT_OUT_CREDIT, FTW_STEP_LIMIT, event_cycle);
    if (out_credits != OUT_CREDITS) report_error("credit overflow first: credits not all in hand");
    check_trip_at(event_cycle, TRIP_OUT_CREDIT_OVERFLOW);
    if (!u_receiver.extra_was_excess()) report_error("credit overflow first: no overflow");
    ftw_provoke_later(TRIP_OUT_CREDIT_OVERFLOW);

    // Watchdog first: the core stalled on a pop from reset, no flit at all.
    start_program(prog);
    expect_wdog_trip("first_trip_wins", WDOG_CYCLES);
    ftw_provoke_later(TRIP_WATCHDOG);

    // Input overflow and credit overflow in one cycle, nothing tripped
    // before: the input overflow comes first in the priority order. The
    // program neither pops nor pushes.
    prog = new();
    prog.label("spin");
    prog.sjmp("spin");
    prog.resolve();
    start_program(prog);
    repeat (IN_CREDITS) u_sender.send(8'($urandom));
    wait_cycle(FTW_SAME_CYCLE_AT - 1);
    if (sender_credits != 0 || u_sender.queued() != 0 || fail_safe !== 1'b0) begin
      report_error($sformatf(
                   "same cycle: set-up, sender holds %0d, fail_safe_o %b", sender_credits, fail_safe
                   ));
    end
    ftw_send_both("same cycle");
    event_cycle = cur_cycle;
    check_trip_at(event_cycle, TRIP_IN_OVERFLOW);
    if (!u_receiver.extra_was_excess()) begin
      report_error($sformatf(
                   "same cycle: the extra credit of cycle %0d was no overflow", event_cycle));
    end
    $display("first_trip_wins: input overflow and credit overflow in cycle %0d: %s recorded",
             event_cycle, u_dut.trip_cause.name());
    ftw_provoke_later(TRIP_IN_OVERFLOW);
    $display("first_trip_wins: %0d later violations, all ignored", ftw_violations);
    expect_event("cp_trip_illegal_opcode");
    expect_event("cp_trip_in_overflow");
    expect_event("cp_trip_out_credit_overflow");
    expect_event("cp_trip_watchdog");
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    rst_n = 1'b1;
    reset_edge_count = 0;
    reset_flit_valid = 1'b0;
    reset_flit_data = 8'h00;
    pushes_cut_by_reset = 0;
    num_retired = 0;
    num_pushed = 0;
    num_popped = 0;
    foreach (retire_count_at[i]) retire_count_at[i] = 0;
    feed_enable = 1'b0;
    feed_mode = FEED_RANDOM;
    feed_low_water = 4;
    feed_counter = 8'h00;
    chaos_enable = 1'b0;
    chaos_withholding = 1'b0;
    chaos_countdown = 0;
    chaos_max_hold = 60;
    test_started = 1'b0;
    reset_mid_stall_count = 0;
    resets_landed = 0;
    resets_in_flight = 0;
    resets_with_stall = 0;
    resets_with_input = 0;
    resets_with_output_owed = 0;
    num_errors = 0;
    log_enable = 1'b0;
    addr_log_enable = 1'b0;
    ref_model = new();
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));
    $display("TEST=%s SEED=%0d IN_CREDITS=%0d OUT_CREDITS=%0d WDOG_CYCLES=%0d", test_name, seed,
             IN_CREDITS, OUT_CREDITS, WDOG_CYCLES);
    #(FIRST_RESET_AT);
    rst_n = 1'b0;
    tick(RESET_CYCLES);
    if (reset_edge_count == 0) begin
      report_error("rst_ni never fell: the first reset did not happen");
    end
    test_started = 1'b1;
    if (!known_test(test_name)) begin
      report_error($sformatf("unknown test '%s'", test_name));
      finish_test(1'b0);
    end
  end

  function automatic bit known_test(input string name);
    return name inside {"instr_each", "instr_timing", "perf_scan", "route_scan", "stall_pop_resume", "stall_push_resume", "random_prog", "reset_in_operation", "addc_ff_01_carry", "rel_wrap_negative", "pop_stall_credit_return", "reset_mid_stall", "illegal_opcode", "in_overflow", "out_credit_overflow", "out_credit_flit_cycle", "watchdog", "first_trip_wins"};
  endfunction

  // One process per test, so that each test is compiled on its own.
  initial begin
    wait (test_started);
    if (test_name == "instr_each") begin
      t_instr_each();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "instr_timing") begin
      t_instr_timing();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "perf_scan") begin
      t_perf_scan();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "route_scan") begin
      t_route_scan();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stall_pop_resume") begin
      t_stall_pop_resume();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "stall_push_resume") begin
      t_stall_push_resume();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "random_prog") begin
      t_random_prog();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reset_in_operation") begin
      t_reset_in_operation();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "addc_ff_01_carry") begin
      t_addc_ff_01_carry();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "rel_wrap_negative") begin
      t_rel_wrap_negative();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "pop_stall_credit_return") begin
      t_pop_stall_credit_return();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "reset_mid_stall") begin
      t_reset_mid_stall();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "illegal_opcode") begin
      t_illegal_opcode();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "in_overflow") begin
      t_in_overflow();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "out_credit_overflow") begin
      t_out_credit_overflow();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "out_credit_flit_cycle") begin
      t_out_credit_flit_cycle();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "watchdog") begin
      t_watchdog();
      finish_test(1'b1);
    end
  end

  initial begin
    wait (test_started);
    if (test_name == "first_trip_wins") begin
      t_first_trip_wins();
      finish_test(1'b1);
    end
  end

endmodule
