// glint_vital_harness: glint_vital_driver with its clock and reset, its
// field-circuit model, its monitor and the specification's observation nets,
// and the checks and helpers that both of its benches use. A bench drives the
// command channel and healthy_i, times the reset through this instance's
// tasks, and reaches the rest through it.
module glint_vital_harness
  import glint_bench_pkg::*;
  import glint_vital_model_pkg::*;
  import glint_vital_bench_pkg::*;
#(
    parameter  int unsigned NUM_OUTPUTS        = 8,
    parameter  int unsigned HALF_PERIOD_CYCLES = 250,
    parameter  int unsigned READBACK_CYCLES    = 8,
    parameter  int unsigned REFRESH_CYCLES     = 8192,
    parameter  int unsigned SENDER_CREDITS     = 4,
    // The observation nets' widths, as the specification's unit interfaces
    // give them.
    localparam int unsigned CREDIT_W           = vm_count_width(SENDER_CREDITS),
    localparam int unsigned FRESH_W            = vm_count_width(REFRESH_CYCLES),
    localparam int unsigned FRAME_W            = vm_index_width(HALF_PERIOD_CYCLES),
    localparam int unsigned SETTLE_W           = vm_count_width(READBACK_CYCLES)
) (
    // Low from before time 0: no process that waits on the clock sees an edge
    // at time 0, whatever order the processes start in.
    output logic                   clk_o = 1'b0,
    // The reset of the driver, the field and the bench's senders, driven by
    // enter_reset and leave_reset. The driver's flops reset asynchronously on
    // it and the concurrent checks are disabled by it on the clock, so the
    // net is used both ways.
    output logic                   rst_no,
    input  logic                   cmd_valid_i,
    input  logic [VM_CMD_BITS-1:0] cmd_data_i,
    input  logic                   healthy_i,
    output logic                   cmd_credit_o,
    output logic [NUM_OUTPUTS-1:0] drive_o,
    output logic                   master_enable_o,
    output logic                   stale_o,
    output logic [NUM_OUTPUTS-1:0] open_fault_o,
    output logic [NUM_OUTPUTS-1:0] stuck_on_fault_o,
    output logic                   master_open_fault_o,
    output logic                   master_stuck_on_fault_o,
    output logic                   protocol_fault_o,
    output logic                   health_lost_o
);

  // ---------------------------------------------------------------------------
  // Clock, driver, field and monitor
  // ---------------------------------------------------------------------------

  logic [NUM_OUTPUTS-1:0] readback;
  logic                   master_readback;

  initial begin
    forever #(CLK_HALF) clk_o = ~clk_o;
  end

  glint_vital_driver #(
      .NUM_OUTPUTS       (NUM_OUTPUTS),
      .HALF_PERIOD_CYCLES(HALF_PERIOD_CYCLES),
      .READBACK_CYCLES   (READBACK_CYCLES),
      .REFRESH_CYCLES    (REFRESH_CYCLES),
      .SENDER_CREDITS    (SENDER_CREDITS)
  ) u_driver (
      .clk_i                  (clk_o),
      .rst_ni                 (rst_no),
      .cmd_valid_i            (cmd_valid_i),
      .cmd_data_i             (cmd_data_i),
      .cmd_credit_o           (cmd_credit_o),
      .healthy_i              (healthy_i),
      .readback_i             (readback),
      .master_readback_i      (master_readback),
      .drive_o                (drive_o),
      .master_enable_o        (master_enable_o),
      .stale_o                (stale_o),
      .open_fault_o           (open_fault_o),
      .stuck_on_fault_o       (stuck_on_fault_o),
      .master_open_fault_o    (master_open_fault_o),
      .master_stuck_on_fault_o(master_stuck_on_fault_o),
      .protocol_fault_o       (protocol_fault_o),
      .health_lost_o          (health_lost_o)
  );

  glint_vital_field_model #(
      .NUM_OUTPUTS (NUM_OUTPUTS),
      .CLOCK_PERIOD(CLOCK_PERIOD)
  ) u_field (
      .clk_i            (clk_o),
      .rst_ni           (rst_no),
      .drive_i          (drive_o),
      .master_enable_i  (master_enable_o),
      .readback_o       (readback),
      .master_readback_o(master_readback)
  );

  // The driver's observation nets (its specification, "Observation points").
  logic [NUM_OUTPUTS-1:0]               obs_cmd;
  logic [   CREDIT_W-1:0]               obs_sender_credits;
  logic                                 obs_flit_taken;
  logic                                 obs_protocol_violation;
  logic [    FRESH_W-1:0]               obs_fresh_count;
  logic                                 obs_expired;
  logic                                 obs_expiry_stop;
  logic [    FRAME_W-1:0]               obs_frame_count;
  logic [NUM_OUTPUTS-1:0]               obs_slot;
  logic                                 obs_master_slot;
  logic [NUM_OUTPUTS-1:0]               obs_readback_sync;
  logic                                 obs_master_readback_sync;
  logic [NUM_OUTPUTS-1:0][SETTLE_W-1:0] obs_settle_count;
  logic [   SETTLE_W-1:0]               obs_master_settle_count;
  logic [NUM_OUTPUTS-1:0]               obs_open_detect;
  logic [NUM_OUTPUTS-1:0]               obs_stuck_on_detect;
  logic                                 obs_master_open_detect;
  logic                                 obs_master_stuck_on_detect;
  logic [NUM_OUTPUTS-1:0]               obs_run;
  logic                                 obs_master_run;
  logic                                 obs_stop_all;

  assign obs_cmd                    = u_driver.cmd;
  assign obs_sender_credits         = u_driver.sender_credits;
  assign obs_flit_taken             = u_driver.flit_taken;
  assign obs_protocol_violation     = u_driver.protocol_violation;
  assign obs_fresh_count            = u_driver.fresh_count;
  assign obs_expired                = u_driver.expired;
  assign obs_expiry_stop            = u_driver.expiry_stop;
  assign obs_frame_count            = u_driver.frame_count;
  assign obs_slot                   = u_driver.slot;
  assign obs_master_slot            = u_driver.master_slot;
  assign obs_readback_sync          = u_driver.readback_sync;
  assign obs_master_readback_sync   = u_driver.master_readback_sync;
  assign obs_settle_count           = u_driver.settle_count;
  assign obs_master_settle_count    = u_driver.master_settle_count;
  assign obs_open_detect            = u_driver.open_detect;
  assign obs_stuck_on_detect        = u_driver.stuck_on_detect;
  assign obs_master_open_detect     = u_driver.master_open_detect;
  assign obs_master_stuck_on_detect = u_driver.master_stuck_on_detect;
  assign obs_run                    = u_driver.run;
  assign obs_master_run             = u_driver.master_run;
  assign obs_stop_all               = u_driver.stop_all;

  glint_vital_monitor #(
      .NUM_OUTPUTS       (NUM_OUTPUTS),
      .HALF_PERIOD_CYCLES(HALF_PERIOD_CYCLES),
      .READBACK_CYCLES   (READBACK_CYCLES),
      .REFRESH_CYCLES    (REFRESH_CYCLES),
      .SENDER_CREDITS    (SENDER_CREDITS)
  ) u_monitor (
      .clk_i                   (clk_o),
      .rst_ni                  (rst_no),
      .cmd_valid_i             (cmd_valid_i),
      .cmd_data_i              (cmd_data_i),
      .healthy_i               (healthy_i),
      .readback_i              (readback),
      .master_readback_i       (master_readback),
      .cmd_credit_i            (cmd_credit_o),
      .drive_i                 (drive_o),
      .master_enable_i         (master_enable_o),
      .stale_i                 (stale_o),
      .open_fault_i            (open_fault_o),
      .stuck_on_fault_i        (stuck_on_fault_o),
      .master_open_fault_i     (master_open_fault_o),
      .master_stuck_on_fault_i (master_stuck_on_fault_o),
      .protocol_fault_i        (protocol_fault_o),
      .health_lost_i           (health_lost_o),
      .cmd_i                   (obs_cmd),
      .sender_credits_i        (obs_sender_credits),
      .flit_taken_i            (obs_flit_taken),
      .protocol_violation_i    (obs_protocol_violation),
      .fresh_count_i           (obs_fresh_count),
      .expired_i               (obs_expired),
      .expiry_stop_i           (obs_expiry_stop),
      .frame_count_i           (obs_frame_count),
      .slot_i                  (obs_slot),
      .master_slot_i           (obs_master_slot),
      .readback_sync_i         (obs_readback_sync),
      .master_readback_sync_i  (obs_master_readback_sync),
      .settle_count_i          (obs_settle_count),
      .master_settle_count_i   (obs_master_settle_count),
      .open_detect_i           (obs_open_detect),
      .stuck_on_detect_i       (obs_stuck_on_detect),
      .master_open_detect_i    (obs_master_open_detect),
      .master_stuck_on_detect_i(obs_master_stuck_on_detect),
      .run_i                   (obs_run),
      .master_run_i            (obs_master_run),
      .stop_all_i              (obs_stop_all)
  );

  // The bench's checker, handed to the monitor by start_bench at time 0.
  glint_bench_checker checks;
  bit                 cycle_limit_set;

  // ---------------------------------------------------------------------------
  // Handshake and stop checks on the ports
  // ---------------------------------------------------------------------------

  // S as the channel shows it: the sender's credits from reset, less one per
  // flit sent with a credit held, plus one per pulse of an earlier cycle.
  int unsigned        port_credits_q;
  logic               port_flit_taken;

  assign port_flit_taken = cmd_valid_i === 1'b1 && port_credits_q != 0;

  always_ff @(posedge clk_o or negedge rst_no) begin
    if (!rst_no) begin
      port_credits_q <= SENDER_CREDITS;
    end else begin
      port_credits_q <= port_credits_q - int'(port_flit_taken) + int'(cmd_credit_o === 1'b1);
    end
  end

  a_credit_after_flit :
  assert property (@(posedge clk_o) disable iff (!rst_no) port_flit_taken |=> cmd_credit_o)
  else checks.report_error("no cmd_credit_o in the cycle after a taken flit");

  a_credit_only_after_flit :
  assert property (@(posedge clk_o) disable iff (!rst_no) !port_flit_taken |=> !cmd_credit_o)
  else checks.report_error("cmd_credit_o without a flit taken in the cycle before");

  a_health_stop :
  assert property (@(posedge clk_o) disable iff (!rst_no)
      !healthy_i |=> (drive_o == '0 && !master_enable_o))
  else checks.report_error("a drive or the master enable ran the cycle after healthy_i was low");

  // ---------------------------------------------------------------------------
  // Bench helpers
  // ---------------------------------------------------------------------------

  // Called first thing at time 0 by the bench's test process: builds the
  // checker, releases the reset until the first one, reads +SEED and +TEST,
  // and seeds the calling process and the field model on the bench seed.
  task automatic start_bench(input string bench_name, output glint_bench_checker bench_checks,
                             output int unsigned seed, output string test_name);
    checks = new(bench_name, MAX_ERRORS, DEFAULT_CYCLE_LIMIT);
    u_monitor.checks = checks;
    bench_checks = checks;
    rst_no = 1'b1;
    cycle_limit_set = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));
    u_field.set_seed(seed);
  endtask

  // The end of every test, after the bench's own final checks: the test set
  // its own cycle limit and compared cycles with the model; then the pass rule.
  function automatic void finish_bench(input string summary);
    if (!cycle_limit_set) checks.report_error("the test set no cycle limit of its own");
    if (u_monitor.compared_cycles == 0) checks.report_error("no cycle compared with the model");
    $display("%s: %0d checks, %0d cycles compared with the model%s", checks.bench_name,
             checks.check_count, u_monitor.compared_cycles, summary);
    checks.finish_test();
  endfunction

  function automatic void set_cycle_limit(input int unsigned cycles);
    checks.max_cycles = checks.total_cycles + cycles;
    cycle_limit_set   = 1'b1;
  endfunction

  function automatic int unsigned now();
    return u_monitor.cycle;
  endfunction

  // Moves on by whole cycles, to the drive point after an edge; zero cycles
  // stays where it is, so that the drive point never slips.
  task automatic tick(input int unsigned cycles = 1);
    if (cycles == 0) return;
    repeat (cycles) @(posedge clk_o);
    #(DRIVE_DELAY);
  endtask

  task automatic wait_cycle(input int unsigned target);
    if (now() > target) begin
      checks.report_error($sformatf("bench: cycle %0d wanted, already in %0d", target, now()));
    end
    while (now() < target) tick();
  endtask

  // The reset level, kept in the checker as well, so that an error message
  // says when it came in reset.
  function automatic void enter_reset();
    rst_no = 1'b0;
    checks.reset_n = 1'b0;
  endfunction

  function automatic void leave_reset();
    rst_no = 1'b1;
    checks.reset_n = 1'b1;
  endfunction

  // The reset falls before the first clock edge, whatever the flops' random
  // initial state, and is held for RESET_CYCLES edges; the test releases it.
  task automatic first_reset();
    #(DRIVE_DELAY);
    enter_reset();
    tick(RESET_CYCLES);
  endtask

  // Called just after a clock edge: moves on to a random point of this cycle,
  // in either half and never on an edge, where the bench lets the reset fall.
  task automatic wait_reset_point();
    int unsigned offset;
    offset = $urandom_range(CLOCK_PERIOD - 2, DRIVE_DELAY + 1);
    // never on the falling edge, where the monitor samples
    if (offset == CLK_HALF) offset++;
    // offset is above DRIVE_DELAY
    /* verilator lint_off ZERODLY */
    #(offset - DRIVE_DELAY);
    /* verilator lint_on ZERODLY */
  endtask

  // The field of the benches' usual run: every circuit healthy, each with
  // its own latency, jitter on.
  function automatic void field_defaults();
    for (int unsigned line = 0; line <= NUM_OUTPUTS; line++) begin
      u_field.set_latency(line, $urandom_range(field_latency_max(READBACK_CYCLES), 0));
    end
    u_field.set_jitter(JITTER_PERCENT);
  endfunction

  function automatic void expect_bit(input string what, input logic actual, input logic expected);
    checks.check_bit(what, actual, expected);
  endfunction

  function automatic void expect_number(input string what, input logic [31:0] actual,
                                        input logic [31:0] expected);
    checks.check_count++;
    if (actual !== expected) begin
      checks.report_mismatch(what, $sformatf("%0d", actual), $sformatf("%0d", expected));
    end
  endfunction

  function automatic void expect_outputs(input string what, input logic [NUM_OUTPUTS-1:0] actual,
                                         input logic [NUM_OUTPUTS-1:0] expected);
    checks.check_count++;
    if (actual !== expected) begin
      checks.report_mismatch(what, $sformatf("%b", actual), $sformatf("%b", expected));
    end
  endfunction

  function automatic void expect_event(input string name);
    if (u_monitor.events_of(name) == 0)
      checks.report_error($sformatf("test never reached %s", name));
  endfunction

  function automatic void expect_no_flags(input string what);
    checks.check_count++;
    if (stale_o !== 1'b0 || protocol_fault_o !== 1'b0 || health_lost_o !== 1'b0 ||
        open_fault_o !== '0 || stuck_on_fault_o !== '0 || master_open_fault_o !== 1'b0 ||
        master_stuck_on_fault_o !== 1'b0) begin
      checks.report_error($sformatf(
                          "%s: flags stale %b protocol %b health %b open %b stuck-on %b master open %b master stuck-on %b",
                          what,
                          stale_o,
                          protocol_fault_o,
                          health_lost_o,
                          open_fault_o,
                          stuck_on_fault_o,
                          master_open_fault_o,
                          master_stuck_on_fault_o
                          ));
    end
  endfunction

  function automatic bit all_stopped();
    return drive_o === '0 && master_enable_o === 1'b0;
  endfunction

  function automatic void expect_all_stopped(input string what);
    checks.check_count++;
    if (!all_stopped()) begin
      checks.report_error(
          $sformatf(
          "%s: drive_o %b, master_enable_o %b, expected all low", what, drive_o, master_enable_o));
    end
  endfunction

endmodule
