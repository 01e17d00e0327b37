// glint_link_harness: glint_link_monitor with its clock and reset, the APB
// master BFM on its register port, the cycle model compared with every output
// and observation point in every cycle, the event records the tests check
// and the cover points both benches share. A bench drives the channel taps
// and times the reset through this instance's tasks.
module glint_link_harness
  import glint_bench_pkg::*;
  import glint_link_model_pkg::*;
  import glint_link_bench_pkg::*;
#(
    parameter int unsigned CREDITS               = 4,
    parameter int unsigned FRAME_FLITS           = 8,
    parameter int unsigned SEQ_BITS              = 4,
    parameter int unsigned FLIT_TIMEOUT_CYCLES   = 4096,
    parameter int unsigned CREDIT_TIMEOUT_CYCLES = 4096
) (
    // Low from before time 0: no process that waits on the clock sees an edge
    // at time 0, whatever order the processes start in.
    output logic       clk_o = 1'b0,
    // The monitor's reset, driven by enter_reset and leave_reset; the flops
    // reset asynchronously on it and the concurrent checks are disabled by it.
    output logic       rst_no,
    input  logic       ch_valid_i,
    input  logic [7:0] ch_data_i,
    input  logic       ch_credit_i,
    output logic       alarm_o
);

  initial begin
    forever #(CLK_HALF) clk_o = ~clk_o;
  end

  // ---------------------------------------------------------------------------
  // The monitor and the APB master
  // ---------------------------------------------------------------------------

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [ 7:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  glint_link_monitor #(
      .CREDITS              (CREDITS),
      .FRAME_FLITS          (FRAME_FLITS),
      .SEQ_BITS             (SEQ_BITS),
      .FLIT_TIMEOUT_CYCLES  (FLIT_TIMEOUT_CYCLES),
      .CREDIT_TIMEOUT_CYCLES(CREDIT_TIMEOUT_CYCLES)
  ) u_link (
      .clk_i      (clk_o),
      .rst_ni     (rst_no),
      .ch_valid_i (ch_valid_i),
      .ch_data_i  (ch_data_i),
      .ch_credit_i(ch_credit_i),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .alarm_o    (alarm_o)
  );

  glint_apb_master_bfm #(
      .ADDR_WIDTH(8)
  ) u_apb (
      .clk_i    (clk_o),
      .rst_ni   (rst_no),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  // The specification's observation points, read and never driven.
  logic [ 7:0] obs_credits;
  logic [ 4:0] obs_strobes;
  logic [31:0] obs_cycle;

  assign obs_credits = 8'(u_link.u_credit.credits_q);
  assign obs_strobes = 5'(u_link.error_strobes);
  assign obs_cycle   = 32'(u_link.u_counters.cycle_q);

  // ---------------------------------------------------------------------------
  // Model and monitor
  // ---------------------------------------------------------------------------

  // Set by start_bench at time 0.
  glint_bench_checker checks;
  glint_link_model    model;
  bit                 cycle_limit_set;

  // The cycle now running, from the reset release: after each falling-edge
  // comparison it is the number of the cycle the next edge starts.
  int unsigned        cycle;
  bit                 armed;
  bit                 reset_pending;
  int unsigned        compared_cycles;
  // Records of the design's strobes (the observation point), since the
  // latest mark(): the cause cycles of each check, and alarm_o's rises.
  int unsigned        cause_q                 [LM_NUM_CHECKS] [$];
  int unsigned        alarm_rise_q            [            $];
  int unsigned        alarm_fall_q            [            $];
  // Totals since time 0, for the summary.
  int unsigned        total_causes            [LM_NUM_CHECKS];
  int unsigned        total_flits;
  int unsigned        total_reads;
  int unsigned        total_apb_errors;
  // the last step, for the benches' cover points and decisions
  lm_step_t           last_step;
  logic               alarm_q;
  // Per-cycle events of the model for the cover points, set at the falling
  // edge and sampled by the cover properties at the next rising edge.
  logic               ev_flit_one_short;
  logic               ev_credit_at_deadline;
  logic               ev_timeout_behind;
  logic               ev_saturated_event;
  logic               ev_flag_clear_race;
  logic               ev_counter_clear_race;
  logic               ev_capture_clear_race;
  logic               ev_capture_clear_idle;
  logic               ev_capture_replace_race;
  logic               ev_alarm_fall_clear;
  logic               ev_alarm_fall_mask;
  logic               ev_flag_falls;
  logic               ev_misaligned;
  logic               ev_unmapped;
  logic               ev_write_ro;
  // resets that fell in the middle of a frame with flits outstanding, and
  // in the middle of an APB transfer
  int unsigned        resets_mid_frame;
  int unsigned        resets_mid_transfer;
  logic               ev_flit_every_clock;
  logic               ev_timeout_after_reset;
  // a header checked against an earlier one, with no error
  logic               ev_header_checked;

  // Bench process: read by the falling-edge process at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_no) begin
    reset_pending = 1'b1;
    if (model != null && armed) begin
      // with one-flit frames every flit is a frame of its own
      if ((model.position != 0 || FRAME_FLITS == 1) && model.outstanding() != 0) begin
        resets_mid_frame++;
      end
      if (u_apb.busy) resets_mid_transfer++;
    end
  end
  /* verilator lint_on BLKSEQ */

  // The per-cycle comparisons run millions of times: the message is built
  // only on a mismatch.
  function automatic void expect_port(input logic [31:0] actual, input logic [31:0] expected,
                                      input int unsigned which);
    string name;
    checks.check_count++;
    if (actual !== expected) begin
      case (which)
        0: name = "alarm_o";
        1: name = "pready_o";
        2: name = "pslverr_o";
        3: name = "prdata_o";
        4: name = "u_credit.credits_q (H)";
        5: name = "u_counters.cycle_q (CYCLE)";
        6: name = "error_strobes";
        default: name = "an output";
      endcase
      checks.report_mismatch(name, $sformatf("%0h", actual), $sformatf("%0h (model)", expected));
    end
  endfunction

  initial begin
    armed = 1'b0;
    reset_pending = 1'b0;
    compared_cycles = 0;
    cycle = 0;
    total_flits = 0;
    total_reads = 0;
    total_apb_errors = 0;
    alarm_q = 1'b0;
    resets_mid_frame = 0;
    resets_mid_transfer = 0;
    foreach (total_causes[kind]) total_causes[kind] = 0;
    forever begin
      lm_inputs_t in;
      lm_step_t   seen;
      bit         capture_was_valid;
      bit         header_was_seen;
      @(negedge clk_o);
      if (checks == null || model == null) continue;
      if (rst_no !== 1'b1) begin
        // in reset: every output low, the model at its reset table
        model.reset();
        cycle = 0;
        reset_pending = 1'b0;
        if (rst_no === 1'b0) begin
          armed = 1'b1;
          expect_port(32'(alarm_o), 32'h0, 0);
          expect_port(32'(pready), 32'h0, 1);
          expect_port(32'(pslverr), 32'h0, 2);
          expect_port(prdata, 32'h0, 3);
        end
        alarm_q = 1'b0;
        continue;
      end
      if (!armed) continue;
      if (reset_pending) begin
        model.reset();
        cycle = 0;
        reset_pending = 1'b0;
      end
      checks.start_cycle(cycle);
      expect_port(32'(alarm_o), 32'(model.alarm), 0);
      expect_port(32'(pready), 32'(model.pready), 1);
      expect_port(32'(pslverr), 32'(model.pslverr), 2);
      expect_port(prdata, model.prdata, 3);
      expect_port(32'(obs_credits), 32'(model.held), 4);
      expect_port(obs_cycle, cycle, 5);
      if ($isunknown({ch_valid_i, ch_data_i, ch_credit_i})) begin
        checks.report_error(
            $sformatf(
            "channel inputs unknown: valid %b data %h credit %b", ch_valid_i, ch_data_i, ch_credit_i
            ));
      end
      in.valid = ch_valid_i;
      in.data = ch_data_i;
      in.credit = ch_credit_i;
      in.psel = psel;
      in.penable = penable;
      in.pwrite = pwrite;
      in.paddr = paddr;
      in.pwdata = pwdata;
      capture_was_valid = model.capture_valid;
      header_was_seen = model.header_seen;
      seen = model.step(in);
      expect_port(32'(obs_strobes), 32'(seen.causes), 6);
      for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
        if (obs_strobes[kind] === 1'b1) begin
          cause_q[kind].push_back(cycle);
          total_causes[kind]++;
        end
      end
      if (alarm_o === 1'b1 && !alarm_q) alarm_rise_q.push_back(cycle);
      if (alarm_o === 1'b0 && alarm_q) alarm_fall_q.push_back(cycle);
      alarm_q = alarm_o;
      if (in.valid) total_flits++;
      if (seen.setup && !in.pwrite) total_reads++;
      if (seen.apb_error) total_apb_errors++;
      ev_flit_one_short = seen.flit_one_short;
      ev_credit_at_deadline = seen.credit_at_deadline;
      ev_timeout_behind = seen.timeout_behind;
      ev_saturated_event = seen.saturated_event;
      ev_flag_clear_race = (seen.flags_w1c & seen.causes) != '0;
      ev_counter_clear_race = seen.clear_counters && (in.valid || in.credit || seen.causes != '0);
      ev_capture_clear_race = seen.clear_capture && seen.causes != '0;
      ev_capture_replace_race = ev_capture_clear_race && capture_was_valid;
      ev_capture_clear_idle = seen.clear_capture && seen.causes == '0;
      ev_alarm_fall_clear = seen.alarm_falls && !seen.mask_write;
      ev_alarm_fall_mask = seen.alarm_falls && seen.mask_write;
      ev_flag_falls = seen.flag_falls;
      ev_misaligned = seen.misaligned;
      ev_unmapped = seen.unmapped;
      ev_write_ro = seen.write_ro;
      ev_flit_every_clock = in.valid && last_step.taken && seen.taken;
      ev_header_checked = seen.header && header_was_seen && seen.causes == '0;
      ev_timeout_after_reset = seen.causes[LM_FLIT_TIMEOUT] && cycle == (FLIT_TIMEOUT_CYCLES) - 1;
      last_step = seen;
      cycle++;
      compared_cycles++;
    end
  end

  // ---------------------------------------------------------------------------
  // Cover points of the test plan shared by both benches
  // ---------------------------------------------------------------------------

  cp_no_credit :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b00001);
  cp_overflow :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b00010);
  cp_sequence :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b00100);
  cp_flit_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b01000);
  cp_credit_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b10000);
  // every pair that can cause in one cycle (NO_CREDIT needs H = 0,
  // CREDIT_OVERFLOW H = CREDITS and so no outstanding flit to time out;
  // FLIT_TIMEOUT needs no flit, NO_CREDIT and SEQUENCE a flit)
  cp_pair_no_credit_sequence :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b00101);
  cp_pair_no_credit_credit_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b10001);
  cp_pair_overflow_sequence :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b00110);
  cp_pair_overflow_flit_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b01010);
  cp_pair_sequence_credit_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b10100);
  cp_pair_both_timeouts :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b11000);
  cp_triple_no_credit_sequence_timeout :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes == 5'b10101);
  cp_overflow_beside_flit :
  cover property (@(posedge clk_o) disable iff (!rst_no) obs_strobes[LM_OVERFLOW] && ch_valid_i);
  cp_flit_one_short :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_flit_one_short);
  cp_flit_timeout_after_reset :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_timeout_after_reset);
  cp_credit_at_deadline :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_credit_at_deadline);
  cp_credit_timeout_behind :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_timeout_behind);
  cp_counter_saturated :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_saturated_event);
  cp_flag_clear_race :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_flag_clear_race);
  cp_counter_clear_race :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_counter_clear_race);
  cp_capture_clear_race :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_capture_clear_race);
  cp_capture_replace_race :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_capture_replace_race);
  cp_capture_clear_idle :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_capture_clear_idle);
  cp_flag_w1c_falls :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_flag_falls);
  cp_alarm_fall_clear :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_alarm_fall_clear);
  cp_alarm_fall_mask :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_alarm_fall_mask);
  cp_apb_misaligned :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_misaligned);
  cp_apb_unmapped :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_unmapped);
  cp_apb_write_ro :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_write_ro);
  cp_apb_back_to_back :
  cover property (@(posedge clk_o) disable iff (!rst_no) penable && pready ##1 psel && !penable);
  cp_header_checked :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_header_checked);
  cp_flit_every_clock :
  cover property (@(posedge clk_o) disable iff (!rst_no) ev_flit_every_clock);
  cp_reset_mid_frame :
  cover property (@(posedge clk_o) $changed(resets_mid_frame));
  cp_reset_mid_transfer :
  cover property (@(posedge clk_o) $changed(resets_mid_transfer));

  // ---------------------------------------------------------------------------
  // Bench helpers
  // ---------------------------------------------------------------------------

  // Called first thing at time 0 by the bench's test process: builds the
  // checker and the model, reads +SEED and +TEST and seeds the process.
  task automatic start_bench(input string bench_name, output glint_bench_checker bench_checks,
                             output int unsigned seed, output string test_name);
    checks = new(bench_name, MAX_ERRORS, DEFAULT_CYCLE_LIMIT);
    model = new(CREDITS, FRAME_FLITS, SEQ_BITS, FLIT_TIMEOUT_CYCLES, CREDIT_TIMEOUT_CYCLES);
    bench_checks = checks;
    rst_no = 1'b1;
    cycle_limit_set = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));
  endtask

  function automatic void finish_bench(input string summary);
    if (!cycle_limit_set) checks.report_error("the test set no cycle limit of its own");
    if (compared_cycles == 0) checks.report_error("no cycle compared with the model");
    $display(
        "%s: %0d checks, %0d cycles compared with the model, %0d flits, %0d register reads, %0d APB errors, causes %0d/%0d/%0d/%0d/%0d%s",
        checks.bench_name, checks.check_count, compared_cycles, total_flits, total_reads,
        total_apb_errors, total_causes[0], total_causes[1], total_causes[2], total_causes[3],
        total_causes[4], summary);
    checks.finish_test();
  endfunction

  function automatic void set_cycle_limit(input int unsigned cycles);
    checks.max_cycles = checks.total_cycles + int'(cycles);
    cycle_limit_set   = 1'b1;
  endfunction

  // The cycle the latest edge started (valid at the drive point).
  function automatic int unsigned now();
    return cycle;
  endfunction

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

  function automatic void enter_reset();
    rst_no = 1'b0;
    checks.reset_n = 1'b0;
  endfunction

  // Released at the drive point only, so the next falling edge is in cycle 0.
  function automatic void leave_reset();
    rst_no = 1'b1;
    checks.reset_n = 1'b1;
  endfunction

  task automatic first_reset();
    #(DRIVE_DELAY);
    enter_reset();
    tick(RESET_CYCLES);
    leave_reset();
  endtask

  // Called at the drive point: rst_ni falls at a random point of this
  // cycle, never on an edge, held for hold edges, released at a drive point.
  task automatic pulse_reset(input int unsigned hold);
    int unsigned offset;
    offset = $urandom_range(CLOCK_PERIOD - DRIVE_DELAY - 1, 1);
    // never on the falling edge, where the monitor samples
    if (offset == CLK_HALF - DRIVE_DELAY) offset++;
    // offset is at least 1
    /* verilator lint_off ZERODLY */
    #(offset);
    /* verilator lint_on ZERODLY */
    enter_reset();
    repeat (hold) @(posedge clk_o);
    #(DRIVE_DELAY);
    leave_reset();
  endtask

  // Forgets the records, so that a test checks only what follows.
  function automatic void mark();
    foreach (cause_q[kind]) cause_q[kind].delete();
    alarm_rise_q.delete();
    alarm_fall_q.delete();
  endfunction

  function automatic void expect_number(input string what, input int unsigned actual,
                                        input int unsigned expected);
    checks.check_count++;
    if (actual != expected) begin
      checks.report_mismatch(what, $sformatf("%0d", actual), $sformatf("%0d", expected));
    end
  endfunction

  function automatic void expect_bit(input string what, input logic actual, input logic expected);
    checks.check_bit(what, actual, expected);
  endfunction

  // The design's cause cycles of a check since mark(), against a list.
  function automatic void expect_causes(input string what, input int unsigned kind,
                                        input int unsigned expected[$]);
    string got;
    string want;
    checks.check_count++;
    got  = "";
    want = "";
    foreach (cause_q[kind][i]) got = {got, $sformatf(" %0d", cause_q[kind][i])};
    foreach (expected[i]) want = {want, $sformatf(" %0d", expected[i])};
    if (got != want) begin
      checks.report_mismatch($sformatf("%s: %s cause cycles", what, lm_kind_name(kind)),
                             got == "" ? " none" : got, want == "" ? " none" : want);
    end
  endfunction

  function automatic void expect_no_causes(input string what);
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      int unsigned none[$];
      expect_causes(what, kind, none);
    end
  endfunction

  // APB transfers; the monitor checks PRDATA and PSLVERR against the model in
  // every cycle, these check them against the test's own expectation.
  // Each returns at the drive point after its access cycle, or at the edge
  // itself when back-to-back transfers are on, so that the next one can
  // start its setup cycle there.
  task automatic read_reg(input bit [7:0] offset, output logic [31:0] data, output logic slverr);
    u_apb.apb_read(offset, data, slverr);
    if (!u_apb.back_to_back) #(DRIVE_DELAY);
  endtask

  task automatic write_reg(input bit [7:0] offset, input logic [31:0] data, output logic slverr);
    u_apb.apb_write(offset, data, slverr);
    if (!u_apb.back_to_back) #(DRIVE_DELAY);
  endtask

  // Transfers whose answer the monitor alone checks against the model; the
  // answer must at least be known.
  task automatic read_any(input bit [7:0] offset);
    logic [31:0] data;
    logic slverr;
    read_reg(offset, data, slverr);
    if ($isunknown({data, slverr})) checks.report_error("unknown PRDATA or PSLVERR");
  endtask

  task automatic write_any(input bit [7:0] offset, input logic [31:0] data);
    logic slverr;
    write_reg(offset, data, slverr);
    if ($isunknown(slverr)) checks.report_error("unknown PSLVERR");
  endtask

  task automatic expect_read(input string what, input bit [7:0] offset,
                             input logic [31:0] expected);
    logic [31:0] data;
    logic slverr;
    read_reg(offset, data, slverr);
    checks.check_count++;
    if (slverr !== 1'b0 || data !== expected) begin
      checks.report_mismatch($sformatf("%s: %s", what, lm_reg_name(offset)), $sformatf(
                             "%08h (PSLVERR %b)", data, slverr), $sformatf(
                             "%08h (PSLVERR 0)", expected));
    end
  endtask

  task automatic expect_write(input string what, input bit [7:0] offset, input logic [31:0] data,
                              input logic expected_slverr);
    logic slverr;
    write_reg(offset, data, slverr);
    checks.check_bit($sformatf("%s: PSLVERR of a write to %s", what, lm_reg_name(offset)), slverr,
                     expected_slverr);
  endtask

  // Every register once; the monitor compares each with the model.
  task automatic read_all();
    logic [31:0] data;
    logic slverr;
    for (int unsigned word = 0; word < LM_NUM_REGS; word++) begin
      read_reg(8'(4 * word), data, slverr);
      checks.check_bit($sformatf("PSLVERR of a read of %s", lm_reg_name(8'(4 * word))), slverr,
                       1'b0);
      if ($isunknown(data)) checks.report_error("unknown PRDATA");
    end
  endtask

  task automatic clear_all();
    write_any(LM_REG_FLAGS, 32'h1F);
    write_any(LM_REG_CLEAR, 32'h3);
  endtask

endmodule
