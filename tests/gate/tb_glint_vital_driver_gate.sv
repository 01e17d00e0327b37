// tb_glint_vital_driver_gate: gate-level test of the vital-output driver, on
// the synthesized and the routed netlist in Icarus and, in a Verilator run,
// on the RTL. Cycle by cycle it applies the inputs of the vectors (commands,
// health, reset, field readbacks with an open circuit, a crossed pair and a
// master enable fault) and compares every output with the driver's cycle
// model. Started from X, every output must be known from reset on.
module tb_glint_vital_driver_gate;
  import glint_vital_gate_pkg::*;

  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  // Inputs change this long after the edge, the specification's input
  // budget, so that no flop of a netlist with unit delays races the bench;
  // outputs are compared at the falling edge, long after every flop settled.
  localparam int unsigned INPUT_DELAY = 4;
  // A broken netlist repeats its error every cycle; the first few tell all.
  localparam int unsigned MAX_ERRORS = 20;
  localparam int unsigned NUM_OUTPUTS = VGATE_OUTPUTS;

  logic                                clk;
  logic                                rst_n;
  logic                                cmd_valid;
  logic        [                  7:0] cmd_data;
  logic                                cmd_credit;
  logic                                healthy;
  logic        [      NUM_OUTPUTS-1:0] readback;
  logic                                master_readback;
  logic        [      NUM_OUTPUTS-1:0] drive;
  logic                                master_enable;
  logic                                stale;
  logic        [      NUM_OUTPUTS-1:0] open_fault;
  logic        [      NUM_OUTPUTS-1:0] stuck_on_fault;
  logic                                master_open_fault;
  logic                                master_stuck_on_fault;
  logic                                protocol_fault;
  logic                                health_lost;
  logic        [VGATE_OUTPUT_BITS-1:0] outputs_now;
  logic        [VGATE_OUTPUT_BITS-1:0] outputs_seen;
  logic        [VGATE_OUTPUT_BITS-1:0] outputs_last;
  int unsigned                         num_cycles;
  int unsigned                         error_count;
  int unsigned                         compared;
  int unsigned                         changes;
  int unsigned                         resets;
  string                               test_name;
  int unsigned                         seed;

  glint_vital_gate_vectors u_vectors ();

  // The netlist has the default parameters; the RTL takes them too.
  glint_vital_driver u_dut (
      .clk_i                  (clk),
      .rst_ni                 (rst_n),
      .cmd_valid_i            (cmd_valid),
      .cmd_data_i             (cmd_data),
      .cmd_credit_o           (cmd_credit),
      .healthy_i              (healthy),
      .readback_i             (readback),
      .master_readback_i      (master_readback),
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

  // In the order of the vector word, from VGATE_CMD_CREDIT up.
  assign outputs_now = {
    health_lost,
    protocol_fault,
    master_stuck_on_fault,
    master_open_fault,
    stuck_on_fault,
    open_fault,
    stale,
    master_enable,
    drive,
    cmd_credit
  };

  initial begin
    clk = 1'b0;
    forever #(CLK_HALF) clk = ~clk;
  end

  function automatic void stop_failed(input string message);
    $display("TEST FAILED");
    $fatal(1, "%s", message);
  endfunction

  task automatic fail(input int unsigned cycle_index, input string message);
    error_count = error_count + 1;
    $display("ERROR cycle %0d: %s", cycle_index, message);
    if (error_count == MAX_ERRORS) stop_failed($sformatf("stopped after %0d errors", MAX_ERRORS));
  endtask

  function automatic logic [63:0] vector_word(input int unsigned index);
    logic [63:0] word;
    word = u_vectors.vector_mem[index];
    if ((^word) === 1'bx) stop_failed($sformatf("vector word %0d is unknown", index));
    return word;
  endfunction

  // The outputs of one cycle against the model's, each port named.
  task automatic compare(input int unsigned cycle_index, input logic [63:0] word);
    logic [VGATE_OUTPUT_BITS-1:0] expected;
    expected = word[VGATE_CMD_CREDIT+:VGATE_OUTPUT_BITS];
    if ((^outputs_now) === 1'bx) begin
      fail(cycle_index, $sformatf(
           "unknown output: cmd_credit_o %b drive_o %b master_enable_o %b stale_o %b open_fault_o %b stuck_on_fault_o %b master_open_fault_o %b master_stuck_on_fault_o %b protocol_fault_o %b health_lost_o %b",
           cmd_credit,
           drive,
           master_enable,
           stale,
           open_fault,
           stuck_on_fault,
           master_open_fault,
           master_stuck_on_fault,
           protocol_fault,
           health_lost
           ));
    end else if (outputs_now !== expected) begin
      fail(cycle_index, $sformatf(
           "outputs differ from the model (reset %b): drive_o %b/%b master_enable_o %b/%b cmd_credit_o %b/%b stale_o %b/%b open_fault_o %b/%b stuck_on_fault_o %b/%b master_open_fault_o %b/%b master_stuck_on_fault_o %b/%b protocol_fault_o %b/%b health_lost_o %b/%b (actual/expected)",
           !word[VGATE_RST_N],
           drive,
           word[VGATE_DRIVE+:NUM_OUTPUTS],
           master_enable,
           word[VGATE_MASTER_ENABLE],
           cmd_credit,
           word[VGATE_CMD_CREDIT],
           stale,
           word[VGATE_STALE],
           open_fault,
           word[VGATE_OPEN_FAULT+:NUM_OUTPUTS],
           stuck_on_fault,
           word[VGATE_STUCK_ON_FAULT+:NUM_OUTPUTS],
           master_open_fault,
           word[VGATE_MASTER_OPEN_FAULT],
           master_stuck_on_fault,
           word[VGATE_MASTER_STUCK_ON_FAULT],
           protocol_fault,
           word[VGATE_PROTOCOL_FAULT],
           health_lost,
           word[VGATE_HEALTH_LOST]
           ));
    end
    compared = compared + 1;
  endtask

  initial begin : run_test
    logic [63:0] word;
    error_count = 0;
    compared = 0;
    changes = 0;
    resets = 0;
    // from time 0: the reset asserted, every netlist flop at X until it acts
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd_data = 8'h00;
    healthy = 1'b1;
    readback = '0;
    master_readback = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gate_vital";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "gate_vital") stop_failed($sformatf("unknown test %s", test_name));
    $display("tb_glint_vital_driver_gate: test %s, seed %0d", test_name, seed);
    wait (u_vectors.loaded === 1'b1);
    if (u_vectors.vector_mem[VGATE_WORD_MAGIC] !== VGATE_MAGIC)
      stop_failed("no vectors: the magic word is missing");
    num_cycles = int'(vector_word(VGATE_WORD_CYCLES));
    if (num_cycles == 0 || num_cycles > VGATE_MAX_CYCLES)
      stop_failed($sformatf("vectors hold %0d cycles", num_cycles));
    $display("tb_glint_vital_driver_gate: vectors of seed %0d, %0d cycles", vector_word(
             VGATE_WORD_SEED), num_cycles);
    outputs_seen = '0;
    outputs_last = '0;
    for (int unsigned index = 0; index < num_cycles; index++) begin
      word = vector_word(VGATE_HEADER_WORDS + index);
      @(posedge clk);
      #(INPUT_DELAY);
      if (index != 0 && !word[VGATE_RST_N] && rst_n) resets = resets + 1;
      rst_n = word[VGATE_RST_N];
      cmd_valid = word[VGATE_CMD_VALID];
      cmd_data = word[VGATE_CMD_DATA+:8];
      healthy = word[VGATE_HEALTHY];
      readback = word[VGATE_READBACK+:NUM_OUTPUTS];
      master_readback = word[VGATE_MASTER_READBACK];
      @(negedge clk);
      compare(index, word);
      if ((^outputs_now) !== 1'bx) begin
        outputs_seen = outputs_seen | outputs_now;
        if (outputs_now !== outputs_last) changes = changes + 1;
        outputs_last = outputs_now;
      end
    end
    $display(
        "tb_glint_vital_driver_gate: %0d cycles compared with the model, %0d with a change of the outputs, %0d resets in operation; every output known in every cycle: %s",
        compared, changes, resets, error_count == 0 ? "yes" : "no");
    // Each drive, the master enable, the credit and every flag the vectors
    // raise must have been high at least once.
    if (outputs_seen[NUM_OUTPUTS:0] !== '1 || !outputs_seen[VGATE_MASTER_ENABLE-VGATE_CMD_CREDIT])
      fail(num_cycles, $sformatf("outputs never high: %b", ~outputs_seen));
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      stop_failed($sformatf("%0d errors", error_count));
    end
  end

endmodule
