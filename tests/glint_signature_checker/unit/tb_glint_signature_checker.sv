// tb_glint_signature_checker: unit bench of the boot-time program-store
// signature checker. The shared code-store model on the store side, a random
// stand-in for the solver's code bus, the bench's own CRC-32 and cycle model
// compared with every port and observation net in every cycle, port-level
// isolation checks, the test plan's cover points; one test per +TEST=.
// The specification's fault injection forces one bit of the CRC register
// variable; IEEE 1800 allows a bit select in force and release only on a
// net, so slang's check of that rule is off in this file (Verilator forces
// the variable's bit as the specification means). The formatter drops a
// pragma's text, so it is kept out of formatting.
// verilog_format: off
`pragma diagnostic ignore="-Wbad-procedural-force"
// verilog_format: on

module tb_glint_signature_checker
  import glint_bench_pkg::*;
  import glint_signature_bench_pkg::*;
#(
    parameter int unsigned STORE_BYTES = 256
);
  localparam int unsigned RELEASE_CYCLE = RELEASE_OVERHEAD + STORE_BYTES;
  localparam int unsigned RESET_CYCLES = 3;
  // keeps the solver stand-in's stream apart from the store's garbage stream
  localparam bit [31:0] STAND_IN_SALT = 32'h5107_0B0A;
  localparam int unsigned STUCK_BIT_BLIND = 29;
  localparam bit [31:0] STUCK_BIT3_RESULT = 32'h7118_EE6E;

  // ---------------------------------------------------------------------------
  // Clock, reset, the checker, its store and the solver stand-in
  // ---------------------------------------------------------------------------

  logic        clk = 1'b0;
  // The checker's flops reset asynchronously on rst_n and the concurrent
  // checks disable on it on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [31:0] expected_signature;
  logic [14:0] solver_address;
  logic        solver_psen_n;
  logic [ 7:0] solver_code;
  logic        solver_rst_n;
  logic [14:0] store_address;
  logic        store_psen_n;
  logic [ 7:0] store_code;
  logic        done;
  logic        pass;
  logic        fail_safe;
  logic [ 1:0] cause;
  logic [31:0] signature;

  initial begin
    forever #(CLK_HALF) clk = ~clk;
  end

  glint_code_store u_store (
      .clk_i    (clk),
      .address_i(store_address),
      .psen_n_i (store_psen_n),
      .code_o   (store_code)
  );

  glint_signature_checker #(
      .STORE_BYTES(STORE_BYTES)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .expected_signature_i(expected_signature),
      .solver_address_i    (solver_address),
      .solver_psen_n_i     (solver_psen_n),
      .solver_code_o       (solver_code),
      .solver_rst_no       (solver_rst_n),
      .store_address_o     (store_address),
      .store_psen_n_o      (store_psen_n),
      .store_code_i        (store_code),
      .done_o              (done),
      .pass_o              (pass),
      .fail_safe_o         (fail_safe),
      .cause_o             (cause),
      .signature_o         (signature)
  );

  // The specification's observation nets, as plain bits for the compare.
  logic [ 2:0] obs_state;
  logic [ 3:0] obs_kat_index;
  logic [ 7:0] obs_kat_byte;
  logic        obs_kat_select;
  logic [ 7:0] obs_engine_byte;
  logic        obs_engine_step;
  logic        obs_engine_init;
  logic [31:0] obs_crc_value;
  logic [ 1:0] obs_verdict;
  logic [15:0] obs_check_bus;
  logic        obs_bus_select;

  assign obs_state       = u_dut.state;
  assign obs_kat_index   = u_dut.kat_index;
  assign obs_kat_byte    = u_dut.kat_byte;
  assign obs_kat_select  = u_dut.kat_select;
  assign obs_engine_byte = u_dut.engine_byte;
  assign obs_engine_step = u_dut.engine_step;
  assign obs_engine_init = u_dut.engine_init;
  assign obs_crc_value   = u_dut.crc_value;
  assign obs_verdict     = u_dut.verdict;
  assign obs_check_bus   = u_dut.check_bus;
  assign obs_bus_select  = u_dut.bus_select;

  glint_bench_checker checks;
  glint_signature_model model;
  // What the store holds, as the bench loaded it.
  image_t image;

  // The solver stand-in: a fresh random address and psen_n every cycle, as a
  // misbehaving solver would drive them, so that a leak through the mux shows
  // at once. The upper address bits are random only while psen_n is high:
  // the store model flags a read above its 256 bytes.
  glint_tb_pkg::glint_rng stand_in_rng;
  bit stand_in_quiet;

  initial begin
    solver_address = '0;
    solver_psen_n  = 1'b1;
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY);
      if (stand_in_rng == null || stand_in_quiet) begin
        solver_address = '0;
        solver_psen_n  = 1'b1;
      end else begin
        solver_psen_n  = stand_in_rng.next() % 3 == 0;
        solver_address = 15'(stand_in_rng.next());
        if (!solver_psen_n) solver_address[14:8] = '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Cycle count, reset tracking and the per-cycle compare with the model
  // ---------------------------------------------------------------------------

  // The cycle since the latest release of rst_ni: 0 in cycle 0.
  int unsigned cycle_now;
  // Rising edges from the latest rise of rst_ni to the rise of the solver's
  // reset, measured apart from the model.
  int unsigned edges_since_release;
  int unsigned release_clocks;
  int unsigned compared_cycles;
  // A fault the bench has injected, for the cover points and the messages.
  bit stuck_active;
  int unsigned stuck_bit;
  bit stuck_level;
  bit corrupt_active;
  bit garbage_active;
  // cycles in which the solver stand-in read through the mux
  int unsigned solver_reads;
  bit [2:0] last_reset_state;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_now <= 0;
    else cycle_now <= cycle_now + 1;
  end

  // The model's flops reset on every clock edge in reset as well, as an
  // asynchronous-reset flop does.
  always @(posedge clk) begin
    if (rst_n !== 1'b1 && model != null) model.reset();
  end

  // Bench process: the model follows the reset at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) begin
    if (model != null) model.reset();
    if (checks != null) checks.reset_n = 1'b0;
  end
  /* verilator lint_on BLKSEQ */

  initial begin
    edges_since_release = 0;
    release_clocks = NEVER;
    forever begin
      @(posedge rst_n);
      edges_since_release = 0;
      release_clocks = NEVER;
      while (rst_n === 1'b1 && release_clocks == NEVER) begin
        @(posedge clk or negedge rst_n);
        if (rst_n !== 1'b1) break;
        edges_since_release++;
        #1;
        if (solver_rst_n === 1'b1) release_clocks = edges_since_release;
      end
    end
  end

  function automatic void check_value(string name, logic [31:0] actual, logic [31:0] expected,
                                      int unsigned width);
    logic [31:0] mask;
    mask = (width >= 32) ? 32'hFFFF_FFFF : ((32'h1 << width) - 1);
    checks.check_count++;
    if ((actual & mask) !== (expected & mask)) begin
      checks.report_mismatch(name, $sformatf("%0h", actual & mask), $sformatf("%0h", expected & mask
                             ));
    end
  endfunction

  // Ports and nets in reset: the specification's reset table, at once.
  function automatic void check_reset_values(string when);
    check_value({"solver_rst_no ", when}, 32'(solver_rst_n), 0, 1);
    check_value({"store_psen_n_o ", when}, 32'(store_psen_n), 1, 1);
    check_value({"store_address_o ", when}, 32'(store_address), 0, 15);
    check_value({"done_o ", when}, 32'(done), 0, 1);
    check_value({"pass_o ", when}, 32'(pass), 0, 1);
    check_value({"fail_safe_o ", when}, 32'(fail_safe), 0, 1);
    check_value({"cause_o ", when}, 32'(cause), 0, 2);
    check_value({"signature_o ", when}, signature, 0, 32);
    check_value({"solver_code_o ", when}, 32'(solver_code), 32'(store_code), 8);
    check_value({"state ", when}, 32'(obs_state), 32'(ST_KAT), 3);
    check_value({"kat_index ", when}, 32'(obs_kat_index), 0, 4);
    check_value({"bus_select ", when}, 32'(obs_bus_select), 0, 1);
    check_value({"check_bus ", when}, 32'(obs_check_bus), 32'h0001, 16);
  endfunction

  function automatic void compare_cycle();
    sig_view_t view;
    logic [14:0] expected_address;
    logic expected_psen_n;
    string at;
    view = model.view(expected_signature);
    at = $sformatf("(state %s)", state_name(view.state));
    expected_address = view.select ? solver_address : {7'b0, view.read_address};
    expected_psen_n = view.select ? solver_psen_n : view.read_psen_n;
    check_value({"solver_rst_no ", at}, 32'(solver_rst_n), 32'(view.solver_rst_n), 1);
    check_value({"store_address_o ", at}, 32'(store_address), 32'(expected_address), 15);
    check_value({"store_psen_n_o ", at}, 32'(store_psen_n), 32'(expected_psen_n), 1);
    check_value({"solver_code_o ", at}, 32'(solver_code), 32'(store_code), 8);
    check_value({"done_o ", at}, 32'(done), 32'(view.done), 1);
    check_value({"pass_o ", at}, 32'(pass), 32'(view.pass), 1);
    check_value({"fail_safe_o ", at}, 32'(fail_safe), 32'(view.fail_safe), 1);
    check_value({"cause_o ", at}, 32'(cause), 32'(view.cause), 2);
    check_value({"signature_o ", at}, signature, view.signature, 32);
    check_value({"state ", at}, 32'(obs_state), 32'(view.state), 3);
    check_value({"kat_index ", at}, 32'(obs_kat_index), 32'(view.kat_index), 4);
    check_value({"kat_byte ", at}, 32'(obs_kat_byte), 32'(view.kat_byte), 8);
    check_value({"kat_select ", at}, 32'(obs_kat_select), 32'(view.kat_select), 1);
    check_value({"engine_step ", at}, 32'(obs_engine_step), 32'(view.engine_step), 1);
    check_value({"engine_init ", at}, 32'(obs_engine_init), 32'(view.engine_init), 1);
    check_value({"crc_value ", at}, obs_crc_value, view.crc_value, 32);
    check_value({"verdict ", at}, 32'(obs_verdict), 32'(view.verdict), 2);
    check_value({"check_bus ", at}, 32'(obs_check_bus), {23'b0, view.read_address, view.read_psen_n
                }, 16);
    check_value({"bus_select ", at}, 32'(obs_bus_select), 32'(view.select), 1);
    if (view.state == ST_KAT) begin
      check_value({"engine_byte ", at}, 32'(obs_engine_byte), 32'(view.kat_byte), 8);
    end else if (view.state == ST_READ) begin
      check_value($sformatf("store byte at %02h", view.read_address), 32'(store_code),
                  32'(image[view.read_address]), 8);
      check_value({"engine_byte ", at}, 32'(obs_engine_byte), 32'(image[view.read_address]), 8);
    end
    if (view.select && !solver_psen_n) begin
      check_value($sformatf("code byte at solver address %02h", solver_address[7:0]),
                  32'(solver_code), 32'(image[solver_address[7:0]]), 8);
    end
  endfunction

  // Mid-cycle, on the falling edge: compare, then let the model take the edge
  // at the end of the cycle. In reset the reset values must show.
  initial begin
    forever begin
      @(negedge clk);
      if (checks == null || model == null) continue;
      checks.start_cycle(cycle_now);
      if (rst_n !== 1'b1) begin
        check_reset_values("in reset");
        model.reset();
        continue;
      end
      compare_cycle();
      compared_cycles++;
      if (obs_bus_select === 1'b1 && solver_psen_n === 1'b0) solver_reads++;
      model.advance(expected_signature, image[model.get_read_address()]);
    end
  end

  // ---------------------------------------------------------------------------
  // Port-level checks apart from the model: isolation and release
  // ---------------------------------------------------------------------------

  a_release_only_with_pass :
  assert property (@(posedge clk) solver_rst_n |-> pass)
  else checks.report_error("solver_rst_no high without pass_o");

  a_no_release_after_fail :
  assert property (@(posedge clk) fail_safe |-> !solver_rst_n)
  else checks.report_error("solver_rst_no high with fail_safe_o");

  a_no_release_in_reset :
  assert property (@(posedge clk) !rst_n |-> !solver_rst_n)
  else checks.report_error("solver_rst_no high while rst_ni is low");

  // Before a pass the store sees only the checker's reads, in the read
  // window at address c - 10: never the solver's address or psen_n.
  a_store_only_check_reads :
  assert property (@(posedge clk) disable iff (!rst_n) (!pass && !store_psen_n) |->
      (cycle_now >= FIRST_READ_CYCLE && cycle_now < FIRST_READ_CYCLE + STORE_BYTES &&
       store_address == 15'(cycle_now - FIRST_READ_CYCLE)))
  else
    checks.report_error($sformatf(
                        "store read at %04h in cycle %0d before a pass", store_address, cycle_now));

  a_store_follows_solver_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) pass |->
      (store_address == solver_address && store_psen_n == solver_psen_n))
  else checks.report_error("after the pass the store does not see the solver's bus");

  a_release_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      solver_rst_n
  ) |-> cycle_now == RELEASE_CYCLE)
  else
    checks.report_error(
        $sformatf(
        "solver_rst_no rose in cycle %0d, the specification's is %0d", cycle_now, RELEASE_CYCLE));

  a_status_sticky :
  assert property (@(posedge clk) disable iff (!rst_n) done |=> (done && $stable(
      pass
  ) && $stable(
      fail_safe
  ) && $stable(
      cause
  ) && $stable(
      signature
  )))
  else checks.report_error("a status output changed after done_o");

  // ---------------------------------------------------------------------------
  // Cover points of the test plan
  // ---------------------------------------------------------------------------

  // Resets by the state they fell in, counted by begin_reset; reset_count
  // counts them all, last_reset_state is the latest one's.
  int unsigned resets_in_state[6];
  int unsigned reset_count;

  cp_pass :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(pass));

  cp_kat_fail :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fail_safe) && cause == CAUSE_KAT);

  cp_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(fail_safe) && cause == CAUSE_MISMATCH);

  cp_first_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      !pass && !store_psen_n && store_address == 15'd0 && cycle_now == FIRST_READ_CYCLE);

  cp_last_read :
  cover property (@(posedge clk) disable iff (!rst_n)
      !pass && !store_psen_n && store_address == 15'(STORE_BYTES - 1) ##1 store_psen_n);

  cp_solver_read_after_pass :
  cover property (@(posedge clk) disable iff (!rst_n) pass && !store_psen_n);

  cp_corrupt_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n) corrupt_active && obs_verdict == VD_MISMATCH);

  cp_garbage_above_pass :
  cover property (@(posedge clk) disable iff (!rst_n) garbage_active && obs_verdict == VD_PASS);

  cp_stuck_kat_fail :
  cover property (@(posedge clk) disable iff (!rst_n) stuck_active && obs_verdict == VD_KAT);

  cp_stuck_blind_bit_mismatch :
  cover property (@(posedge clk) disable iff (!rst_n)
      stuck_active && stuck_bit == STUCK_BIT_BLIND && !stuck_level && obs_verdict == VD_MISMATCH);

  cp_reset_in_kat :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_KAT);

  cp_reset_in_kat_check :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_KAT_CHECK);

  cp_reset_in_read :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_READ);

  cp_reset_in_compare :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_COMPARE);

  cp_reset_after_pass :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_PASS);

  cp_reset_after_fail :
  cover property (@(posedge clk) $changed(reset_count) && last_reset_state == ST_FAIL);

  // ---------------------------------------------------------------------------
  // Bench tasks
  // ---------------------------------------------------------------------------

  task automatic tick(int unsigned cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #(DRIVE_DELAY);
    end
  endtask

  // rst_ni falls at a random point of the current cycle, never on an edge or
  // at the mid-cycle sample; the reset outputs must show at once.
  task automatic begin_reset();
    int unsigned offset;
    if (rst_n !== 1'b1) return;
    offset = $urandom_range(CLOCK_PERIOD - DRIVE_DELAY - 1, 1);
    if (offset + DRIVE_DELAY == CLK_HALF) offset++;
    #(offset);
    last_reset_state = obs_state;
    reset_count++;
    if (obs_state <= ST_FAIL) resets_in_state[obs_state]++;
    rst_n = 1'b0;
    checks.reset_n = 1'b0;
    #1;
    check_reset_values("just after rst_ni fell");
  endtask

  // Released just after a rising edge, as the integrator's synchronizer does.
  task automatic end_reset(int unsigned hold = RESET_CYCLES);
    tick(hold);
    rst_n = 1'b1;
    checks.reset_n = 1'b1;
  endtask

  task automatic load_store(image_t store_image);
    image = store_image;
    u_store.load(store_image);
  endtask

  // The force of the specification's fault injection: one bit of the CRC
  // register held at a level, from now until unstick in reset. A force takes
  // a constant bit select, so each bit has its own pair of processes.
  event stick_now;
  event unstick_now;

  for (genvar bit_index = 0; bit_index < 32; bit_index++) begin : g_stuck
    initial begin
      forever begin
        @(stick_now);
        if (stuck_bit == bit_index) begin
          if (stuck_level) force u_dut.u_crc32.crc_q[bit_index] = 1'b1;
          else force u_dut.u_crc32.crc_q[bit_index] = 1'b0;
        end
      end
    end
    initial begin
      forever begin
        @(unstick_now);
        if (stuck_bit == bit_index) release u_dut.u_crc32.crc_q[bit_index];
      end
    end
  end

  task automatic stick(int unsigned bit_index, bit level);
    stuck_active = 1'b1;
    stuck_bit = bit_index;
    stuck_level = level;
    ->stick_now;
    model.stick(bit_index, level);
    #0;
  endtask

  task automatic unstick();
    if (!stuck_active) return;
    ->unstick_now;
    model.unstick();
    stuck_active = 1'b0;
    #0;
  endtask

  // Resets, loads the store and the expected value, releases: cycle 0
  // follows. The fault flags hold until the next boot. With stuck set, a
  // register bit is stuck from the time step of the release on, after the
  // last clock edge in reset: the register's own reset assertion checks it
  // at the edges in reset, where a stuck bit is a reset fault.
  task automatic boot(image_t store_image, bit [31:0] expected, int unsigned hold = RESET_CYCLES,
                      bit stuck = 1'b0, int unsigned bit_index = 0, bit level = 1'b0);
    begin_reset();
    unstick();
    corrupt_active = 1'b0;
    garbage_active = 1'b0;
    load_store(store_image);
    expected_signature = expected;
    tick(hold);
    if (stuck) stick(bit_index, level);
    end_reset(0);
  endtask

  // Runs the check to its end and holds the outcome for a while: the verdict
  // kind, the cycle it shows from, the signature.
  typedef enum int {
    OUTCOME_PASS,
    OUTCOME_KAT,
    OUTCOME_MISMATCH
  } outcome_e;

  task automatic expect_outcome(string what, outcome_e outcome, bit [31:0] expected_signature_o,
                                int unsigned watch = 24);
    int unsigned done_cycle;
    int unsigned expected_cycle;
    expected_cycle = (outcome == OUTCOME_KAT) ? KAT_FAIL_CYCLE : RELEASE_CYCLE;
    while (done !== 1'b1 && cycle_now < RELEASE_CYCLE + 4) tick();
    done_cycle = cycle_now;
    check_value({what, ": done_o"}, 32'(done), 1, 1);
    check_value({what, ": cycle done_o rose"}, done_cycle, expected_cycle, 32);
    check_value({what, ": pass_o"}, 32'(pass), 32'(outcome == OUTCOME_PASS), 1);
    check_value({what, ": fail_safe_o"}, 32'(fail_safe), 32'(outcome != OUTCOME_PASS), 1);
    check_value({what, ": cause_o"}, 32'(cause),
                (outcome == OUTCOME_KAT) ? 32'(CAUSE_KAT) :
                    (outcome == OUTCOME_MISMATCH) ? 32'(CAUSE_MISMATCH) : 32'(CAUSE_NONE),
                2);
    check_value({what, ": signature_o"}, signature, expected_signature_o, 32);
    if (outcome == OUTCOME_PASS) begin
      check_value({what, ": clocks to the release"}, release_clocks, RELEASE_CYCLE, 32);
    end
    repeat (watch) begin
      tick();
      check_value({what, ": solver_rst_no"}, 32'(solver_rst_n), 32'(outcome == OUTCOME_PASS), 1);
    end
  endtask

  function automatic image_t random_image();
    image_t result;
    foreach (result[addr]) result[addr] = 8'($urandom);
    return result;
  endfunction

  function automatic image_t constant_image(bit [7:0] value);
    image_t result;
    fill_image(result, FILL_CONSTANT, value);
    return result;
  endfunction

  // A base store for a round: zeros, ones, the route scan, a ramp, random.
  function automatic image_t base_image(int unsigned kind);
    image_t result;
    case (kind % 5)
      0: result = constant_image(8'h00);
      1: result = constant_image(8'hFF);
      2: result = route_scan_image();
      3: fill_image(result, FILL_RAMP, 8'h00);
      default: result = random_image();
    endcase
    return result;
  endfunction

  function automatic string base_name(int unsigned kind);
    case (kind % 5)
      0: return "all-zero";
      1: return "all-FFh";
      2: return "route-scan";
      3: return "ramp";
      default: return "random";
    endcase
  endfunction

  // The typed-in signature of a store, where the bench has one for this
  // STORE_BYTES: the zlib figures of the known vectors.
  function automatic bit typed_signature(int unsigned kind, output bit [31:0] value);
    crc_vector_t vector;
    fill_kind_e fill;
    bit [7:0] fill_value;
    if (kind % 5 == 2) begin
      value = ROUTE_SCAN_CRC_256;
      return STORE_BYTES == IMAGE_BYTES;
    end
    if (kind % 5 > 3) return 1'b0;
    fill = (kind % 5 == 3) ? FILL_RAMP : FILL_CONSTANT;
    fill_value = (kind % 5 == 1) ? 8'hFF : 8'h00;
    for (int unsigned index = 0; index < NUM_VECTORS; index++) begin
      vector = known_vector(5'(index));
      if (vector.length == STORE_BYTES && vector.kind == fill &&
          (fill == FILL_RAMP || vector.value == fill_value)) begin
        value = vector.expected;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // The bench's CRC-32 against the catalogue and zlib; then one pass.
  task automatic t_crc_model();
    image_t store_image;
    crc_vector_t vector;
    checks.max_cycles = 2 * (RELEASE_CYCLE + 40);
    for (int unsigned index = 0; index < NUM_VECTORS; index++) begin
      vector = known_vector(5'(index));
      $display("crc_model: vector %0d %s %02h x %0d: %08h", index, vector.kind.name(),
               vector.value, vector.length, vector.expected);
      checks.check_count++;
    end
    check_value("CRC-32 of \"123456789\"", crc_of_string(CRC_CHECK_STRING), CRC_CHECK, 32);
    check_value("CRC-32 of the route scan", crc_of_image(route_scan_image(), IMAGE_BYTES),
                ROUTE_SCAN_CRC_256, 32);
    fill_image(store_image, FILL_RAMP, 8'h00);
    boot(store_image, crc_of_image(store_image, STORE_BYTES));
    expect_outcome("crc_model ramp store", OUTCOME_PASS, crc_of_image(store_image, STORE_BYTES));
  endtask

  task automatic t_known_stores();
    image_t store_image;
    bit [31:0] crc;
    bit [31:0] typed;
    checks.max_cycles = 10 * (RELEASE_CYCLE + 40);
    for (int unsigned kind = 0; kind < 5; kind++) begin
      store_image = base_image(kind);
      crc = crc_of_image(store_image, STORE_BYTES);
      if (typed_signature(kind, typed))
        check_value({base_name(kind), ": typed-in CRC"}, crc, typed, 32);
      boot(store_image, crc, $urandom_range(4, 1));
      expect_outcome({"known_stores ", base_name(kind)}, OUTCOME_PASS, crc);
      $display(
          "known_stores: %s store, %0d bytes: signature %08h, solver released after %0d clocks",
          base_name(kind), STORE_BYTES, signature, release_clocks);
    end
  endtask

  // One bit of one byte flipped at a random address of each base store, the
  // expected value that of the clean store: a mismatch every time.
  task automatic t_corrupt_one_bit();
    localparam int unsigned ROUNDS = 60;
    image_t clean_image;
    image_t bad_image;
    int unsigned addr;
    int unsigned bit_index;
    bit [31:0] bad_crc;
    checks.max_cycles = ROUNDS * (RELEASE_CYCLE + 40);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      clean_image = base_image(round);
      addr = $urandom_range(STORE_BYTES - 1, 0);
      bit_index = (STORE_BYTES == 1) ? round % 8 : $urandom_range(7, 0);
      bad_image = clean_image;
      bad_image[addr][bit_index] = ~bad_image[addr][bit_index];
      bad_crc = crc_of_image(bad_image, STORE_BYTES);
      boot(bad_image, crc_of_image(clean_image, STORE_BYTES), $urandom_range(4, 1));
      corrupt_active = 1'b1;
      expect_outcome($sformatf(
                     "corrupt_one_bit %s, address %02h bit %0d", base_name(round), addr, bit_index),
                     OUTCOME_MISMATCH, bad_crc);
      $display("corrupt_one_bit: %s store, bit %0d of %02h: mismatch, signature %08h", base_name(
               round), bit_index, addr, signature);
    end
  endtask

  // The strap wrong in each one of its 32 bits.
  task automatic t_wrong_expected();
    image_t store_image;
    bit [31:0] crc;
    checks.max_cycles = 34 * (RELEASE_CYCLE + 40);
    store_image = route_scan_image();
    crc = crc_of_image(store_image, STORE_BYTES);
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      boot(store_image, crc ^ (32'h1 << bit_index), 1);
      expect_outcome($sformatf("wrong_expected bit %0d", bit_index), OUTCOME_MISMATCH, crc, 4);
    end
  endtask

  // STORE_BYTES below 256: new garbage above the signed bytes on every boot,
  // the signed bytes unchanged: a pass every time, the same signature.
  task automatic t_garbage_above();
    localparam int unsigned ROUNDS = 12;
    image_t store_image;
    image_t clean_image;
    bit [31:0] crc;
    // the first byte above the signed ones (a variable: no such byte at 256)
    bit [7:0] first_above;
    first_above = 8'(STORE_BYTES);
    checks.max_cycles = ROUNDS * (RELEASE_CYCLE + 40);
    if (STORE_BYTES >= IMAGE_BYTES) begin
      checks.report_error("garbage_above needs STORE_BYTES below 256");
      return;
    end
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      clean_image = base_image(round);
      store_image = clean_image;
      crc = crc_of_image(store_image, STORE_BYTES);
      for (int unsigned addr = STORE_BYTES; addr < IMAGE_BYTES; addr++) begin
        store_image[addr] = 8'($urandom);
      end
      // the first byte above differs from the base store in every round
      store_image[first_above] = ~clean_image[first_above];
      check_value("the garbage leaves the CRC of the signed bytes", crc_of_image(
                  store_image, STORE_BYTES), crc, 32);
      boot(store_image, crc, $urandom_range(4, 1));
      garbage_active = 1'b1;
      expect_outcome($sformatf("garbage_above %s", base_name(round)), OUTCOME_PASS, crc);
    end
    $display("garbage_above: %0d boots with random bytes at %02h..FFh, every one passed", ROUNDS,
             STORE_BYTES);
  endtask

  // The bench's own view of a stuck register bit: the known-answer result
  // and the store's CRC-32 as a register with that bit stuck computes them.
  function automatic bit [31:0] stuck_run(int unsigned bit_index, bit level,
                                          output bit [31:0] store_crc);
    bit [31:0] register;
    bit [31:0] mask;
    mask = 32'h1 << bit_index;
    register = 32'h0;
    for (int unsigned index = 0; index < KAT_BYTES; index++) begin
      register = level ? (register | mask) : (register & ~mask);
      register = register_step(register, 8'h31 + 8'(index));
    end
    register  = level ? (register | mask) : (register & ~mask);
    store_crc = 32'h0;
    for (int unsigned addr = 0; addr < STORE_BYTES; addr++) begin
      store_crc = level ? (store_crc | mask) : (store_crc & ~mask);
      store_crc = register_step(store_crc, image[addr]);
    end
    store_crc = level ? (store_crc | mask) : (store_crc & ~mask);
    return register;
  endfunction

  // Every register bit stuck at each level from before the release: the
  // known-answer test fails with its cause and the store is never read,
  // except bit 29 at 0 (the specification's blind spot), which must then
  // fail the store compare.
  task automatic t_kat_stuck();
    image_t store_image;
    bit [31:0] clean_crc;
    bit [31:0] kat_result;
    bit [31:0] store_crc;
    int unsigned kat_failures;
    int unsigned blind;
    checks.max_cycles = 70 * (RELEASE_CYCLE + 40);
    store_image = route_scan_image();
    clean_crc = crc_of_image(store_image, STORE_BYTES);
    kat_failures = 0;
    blind = 0;
    for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
      for (int level = 0; level < 2; level++) begin
        boot(store_image, clean_crc, $urandom_range(3, 1), 1'b1, bit_index, level[0]);
        kat_result = stuck_run(bit_index, level[0], store_crc);
        // the specification's example, also computed with python3 at
        // bench-writing time: bit 3 stuck at 1 gives 7118EE6Eh
        if (bit_index == 3 && level == 1) begin
          check_value("known answer with bit 3 stuck at 1", kat_result, STUCK_BIT3_RESULT, 32);
        end
        if (kat_result != CRC_CHECK) begin
          kat_failures++;
          expect_outcome($sformatf("kat_stuck bit %0d at %0d", bit_index, level), OUTCOME_KAT,
                         kat_result, 8);
        end else begin
          blind++;
          check_value($sformatf(
                      "bit %0d at %0d passes the known answer: blind bit", bit_index, level),
                      bit_index, STUCK_BIT_BLIND, 32);
          expect_outcome($sformatf("kat_stuck bit %0d at %0d", bit_index, level),
                         (store_crc == clean_crc) ? OUTCOME_PASS : OUTCOME_MISMATCH, store_crc, 8);
        end
      end
    end
    check_value("stuck faults that fail the known-answer test", kat_failures, 63, 32);
    $display("kat_stuck: %0d of 64 stuck register bits fail the known-answer test, %0d blind",
             kat_failures, blind);
    begin_reset();
    unstick();
  endtask

  // A register bit stuck from a random cycle of the store read on: the
  // store's CRC-32 is wrong and the compare fails (as the model predicts).
  task automatic t_stuck_mid_read();
    localparam int unsigned ROUNDS = 12;
    image_t store_image;
    int unsigned stick_cycle;
    checks.max_cycles = ROUNDS * (RELEASE_CYCLE + 40);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      store_image = base_image(round);
      boot(store_image, crc_of_image(store_image, STORE_BYTES), 1);
      // From the second read cycle to the compare: in the first, the
      // register's own assertion checks the init value; after the compare
      // the register holds and a stuck bit would change a held value.
      stick_cycle = $urandom_range(FIRST_READ_CYCLE + STORE_BYTES, FIRST_READ_CYCLE + 1);
      while (cycle_now < stick_cycle) tick();
      stick($urandom_range(31, 0), 1'($urandom_range(1, 0)));
      while (done !== 1'b1 && cycle_now < RELEASE_CYCLE + 4) tick();
      check_value($sformatf(
                  "stuck_mid_read: done_o after bit %0d stuck at %0d in cycle %0d",
                  stuck_bit,
                  stuck_level,
                  stick_cycle
                  ), 32'(done), 1, 1);
      $display("stuck_mid_read: bit %0d stuck at %0d from cycle %0d: %s", stuck_bit, stuck_level,
               stick_cycle, pass ? "pass" : "mismatch");
      tick(4);
    end
    begin_reset();
    unstick();
  endtask

  // rst_ni falls in a cycle of each phase of the check, and after a pass and
  // a fail; after the release the check starts over from the known answer
  // and ends as it must, the release counted from the new release.
  task automatic t_reset_mid_check();
    localparam int unsigned ROUNDS = 42;
    image_t store_image;
    bit [31:0] crc;
    int unsigned target;
    int unsigned phase;
    bit [7:0] flip_addr;
    bit corrupt;
    checks.max_cycles = ROUNDS * 3 * (RELEASE_CYCLE + 40);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      phase = round % 7;
      store_image = base_image(round / 7);
      crc = crc_of_image(store_image, STORE_BYTES);
      boot(store_image, crc, $urandom_range(3, 1), phase == 5, $urandom_range(31, 0), 1'b1);
      case (phase)
        0: target = $urandom_range(KAT_LAST_INDEX, 0);
        1: target = KAT_LAST_INDEX + 1;
        2: target = $urandom_range(FIRST_READ_CYCLE + STORE_BYTES - 1, FIRST_READ_CYCLE);
        3: target = FIRST_READ_CYCLE + STORE_BYTES;
        4: target = RELEASE_CYCLE + $urandom_range(20, 0);
        5: target = KAT_FAIL_CYCLE + $urandom_range(20, 0);
        default: begin
          expected_signature = ~crc;
          target = RELEASE_CYCLE + $urandom_range(20, 0);
        end
      endcase
      while (cycle_now < target) tick();
      begin_reset();
      unstick();
      // the check after the reset, clean or with one byte corrupted
      corrupt = 1'($urandom_range(1, 0));
      if (corrupt) begin
        flip_addr = 8'($urandom_range(STORE_BYTES - 1, 0));
        store_image[flip_addr] ^= 8'h01 << $urandom_range(7, 0);
        load_store(store_image);
        corrupt_active = 1'b1;
      end
      expected_signature = crc;
      end_reset($urandom_range(4, 1));
      expect_outcome(
          $sformatf("reset_mid_check in %s (cycle %0d)", state_name(last_reset_state), target),
          corrupt ? OUTCOME_MISMATCH : OUTCOME_PASS, crc_of_image(store_image, STORE_BYTES), 6);
    end
    $display(
        "reset_mid_check: resets in KAT %0d, KAT_CHECK %0d, READ %0d, COMPARE %0d, PASS %0d, FAIL %0d",
        resets_in_state[ST_KAT], resets_in_state[ST_KAT_CHECK], resets_in_state[ST_READ],
        resets_in_state[ST_COMPARE], resets_in_state[ST_PASS], resets_in_state[ST_FAIL]);
    foreach (resets_in_state[state]) begin
      if (resets_in_state[state] == 0)
        checks.report_error($sformatf("no reset in %s", state_name(3'(state))));
    end
  endtask

  // The release cycle, measured in clocks from the rise of rst_ni on several
  // boots, against the specification's exact figure and the target.
  task automatic t_release_cycle();
    localparam int unsigned ROUNDS = 6;
    image_t store_image;
    checks.max_cycles = ROUNDS * (RELEASE_CYCLE + 60);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      store_image = base_image(round);
      boot(store_image, crc_of_image(store_image, STORE_BYTES), round + 1);
      expect_outcome("release_cycle", OUTCOME_PASS, crc_of_image(store_image, STORE_BYTES), 0);
      check_value("release_cycle: clocks from rst_ni to solver_rst_no", release_clocks,
                  RELEASE_CYCLE, 32);
      $display(
          "release_cycle: boot %0d, reset held %0d cycles: solver_rst_no high after %0d clocks",
          round, round + 1, release_clocks);
    end
    if (STORE_BYTES == IMAGE_BYTES && release_clocks > RELEASE_TARGET_256) begin
      checks.report_error(
          $sformatf(
          "release after %0d clocks misses the target of %0d", release_clocks, RELEASE_TARGET_256));
    end
    if (STORE_BYTES == IMAGE_BYTES) begin
      $display("release_cycle: STORE_BYTES %0d: %0d clocks, specification %0d, target at most %0d",
               STORE_BYTES, release_clocks, RELEASE_CYCLE, RELEASE_TARGET_256);
    end else begin
      $display("release_cycle: STORE_BYTES %0d: %0d clocks, specification %0d", STORE_BYTES,
               release_clocks, RELEASE_CYCLE);
    end
  endtask

  // After a pass the solver's bus reaches the store, every bit, for many
  // cycles, and the status holds; after a fail it never does.
  task automatic t_hand_over();
    image_t store_image;
    bit [31:0] crc;
    int unsigned reads_before;
    checks.max_cycles = 4 * (RELEASE_CYCLE + 600);
    store_image = random_image();
    crc = crc_of_image(store_image, STORE_BYTES);
    boot(store_image, crc);
    reads_before = solver_reads;
    expect_outcome("hand_over", OUTCOME_PASS, crc, 500);
    if (solver_reads - reads_before < 100) begin
      checks.report_error(
          $sformatf(
          "only %0d solver reads through the mux after the pass", solver_reads - reads_before));
    end
    boot(store_image, ~crc);
    reads_before = solver_reads;
    expect_outcome("hand_over after a mismatch", OUTCOME_MISMATCH, crc, 500);
    check_value("hand_over: solver reads through the mux after a mismatch",
                solver_reads - reads_before, 0, 32);
    // a solver that behaves: quiet in reset, then the same
    stand_in_quiet = 1'b1;
    boot(store_image, crc);
    expect_outcome("hand_over, quiet solver", OUTCOME_PASS, crc, 20);
    stand_in_quiet = 1'b0;
  endtask

  // Random stores, corruptions, stuck bits and resets.
  task automatic t_random();
    localparam int unsigned ROUNDS = 40;
    image_t store_image;
    image_t clean_image;
    bit [31:0] clean_crc;
    bit [7:0] flip_addr;
    int unsigned reset_at;
    checks.max_cycles = ROUNDS * 2 * (RELEASE_CYCLE + 40);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      clean_image = base_image($urandom_range(4, 0));
      clean_crc   = crc_of_image(clean_image, STORE_BYTES);
      store_image = clean_image;
      if (chance(40)) begin
        flip_addr = 8'($urandom_range(STORE_BYTES - 1, 0));
        store_image[flip_addr] ^= 8'($urandom_range(255, 1));
      end
      boot(store_image, chance(10) ? 32'($urandom) : clean_crc, $urandom_range(4, 1), chance(20),
           $urandom_range(31, 0), 1'($urandom_range(1, 0)));
      corrupt_active = store_image != clean_image;
      reset_at = chance(30) ? $urandom_range(RELEASE_CYCLE + 10, 0) : RELEASE_CYCLE + 10;
      while (cycle_now < reset_at) tick();
    end
    begin_reset();
    unstick();
  endtask

  // ---------------------------------------------------------------------------
  // Test selection
  // ---------------------------------------------------------------------------

  initial begin
    string test_name;
    int unsigned seed;
    string problems[$];
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
    void'($urandom(seed));
    checks = new("tb_glint_signature_checker", MAX_ERRORS, DEFAULT_CYCLE_LIMIT);
    model = new(STORE_BYTES);
    stand_in_rng = new(seed ^ STAND_IN_SALT);
    stand_in_quiet = 1'b0;
    u_store.set_seed(seed);
    compared_cycles = 0;
    solver_reads = 0;
    reset_count = 0;
    last_reset_state = ST_KAT;
    stuck_active = 1'b0;
    stuck_bit = 0;
    stuck_level = 1'b0;
    corrupt_active = 1'b0;
    garbage_active = 1'b0;
    foreach (resets_in_state[state]) resets_in_state[state] = 0;
    expected_signature = '0;
    image = constant_image(8'h00);
    $display("tb_glint_signature_checker: TEST=%s SEED=%0d STORE_BYTES=%0d", test_name, seed,
             STORE_BYTES);
    // The bench's CRC-32 is checked first in every test: a model that
    // disagrees with the catalogue fails the run.
    self_test(problems);
    foreach (problems[index]) checks.report_error({"bench CRC-32: ", problems[index]});
    // rst_ni starts high and falls before the first edge, so that the first
    // reset is a real asserting edge whatever the flops' random start.
    rst_n = 1'b1;
    #(DRIVE_DELAY);
    rst_n = 1'b0;
    checks.reset_n = 1'b0;
    tick(RESET_CYCLES);
    case (test_name)
      "crc_model": t_crc_model();
      "known_stores": t_known_stores();
      "corrupt_one_bit": t_corrupt_one_bit();
      "wrong_expected": t_wrong_expected();
      "garbage_above": t_garbage_above();
      "kat_stuck": t_kat_stuck();
      "stuck_mid_read": t_stuck_mid_read();
      "reset_mid_check": t_reset_mid_check();
      "release_cycle": t_release_cycle();
      "hand_over": t_hand_over();
      "random": t_random();
      default: checks.report_error($sformatf("unknown test '%s'", test_name));
    endcase
    tick(2);
    if (compared_cycles == 0) checks.report_error("no cycle compared with the model");
    if (u_store.errors() != 0) checks.report_error("the store flagged a read above its 256 bytes");
    $display("tb_glint_signature_checker: %0d checks, %0d cycles compared with the model",
             checks.check_count, compared_cycles);
    checks.finish_test();
  end

endmodule
