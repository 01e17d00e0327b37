// tb_glint_link_monitor_gate: gate-level test of the credit-channel link
// monitor, its netlists in Icarus and its RTL in Verilator. Cycle by cycle it
// applies the vectors' channel and APB inputs and compares every output with
// the unit bench's cycle model; started from X, every output must be known.
module tb_glint_link_monitor_gate;
  import glint_link_gate_pkg::*;

  localparam int unsigned CLK_HALF = 10;  // 20 ns, the 50 MHz clock
  // Inputs change this long after the edge, within the specification's input
  // budget of 20 %, so that no flop of a netlist with unit delays races the
  // bench; outputs are compared at the falling edge, after every flop settled.
  localparam int unsigned INPUT_DELAY = 4;
  // A broken netlist repeats its error every cycle; the first few tell all.
  localparam int unsigned MAX_ERRORS = 20;

  logic                                clk;
  logic                                rst_n;
  logic                                ch_valid;
  logic        [                  7:0] ch_data;
  logic                                ch_credit;
  logic                                psel;
  logic                                penable;
  logic                                pwrite;
  logic        [                  7:0] paddr;
  logic        [                 31:0] pwdata;
  logic        [                 31:0] prdata;
  logic                                pready;
  logic                                pslverr;
  logic                                alarm;
  logic        [LGATE_OUTPUT_BITS-1:0] outputs_now;
  int unsigned                         num_cycles;
  int unsigned                         error_count;
  int unsigned                         compared;
  int unsigned                         reads;
  int unsigned                         slverrs;
  int unsigned                         alarm_rises;
  int unsigned                         alarm_falls;
  int unsigned                         alarm_cycles;
  int unsigned                         resets;
  // the vectors' phase of the cycle now compared, for the messages
  int unsigned                         phase;
  string                               test_name;
  int unsigned                         seed;

  glint_link_gate_vectors u_vectors ();

  // The netlist has the default parameters; the RTL takes them too.
  glint_link_monitor u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ch_valid_i (ch_valid),
      .ch_data_i  (ch_data),
      .ch_credit_i(ch_credit),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .alarm_o    (alarm)
  );

  // In the order of the vector word, from LGATE_ALARM up.
  assign outputs_now = {prdata, pslverr, pready, alarm};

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
    $display("ERROR cycle %0d (%s): %s", cycle_index, lgate_phase_name(phase), message);
    if (error_count == MAX_ERRORS) stop_failed($sformatf("stopped after %0d errors", MAX_ERRORS));
  endtask

  function automatic logic [LGATE_WORD_BITS-1:0] vector_word(input int unsigned index);
    logic [LGATE_WORD_BITS-1:0] word;
    word = u_vectors.vector_mem[index];
    if ((^word) === 1'bx) stop_failed($sformatf("vector word %0d is unknown", index));
    return word;
  endfunction

  // The inputs of one cycle; in a reset cycle of the vectors' choice every
  // input but the reset is unknown.
  task automatic apply(input logic [LGATE_WORD_BITS-1:0] word);
    rst_n = word[LGATE_RST_N];
    if (word[LGATE_INPUTS_X]) begin
      ch_valid = 1'bx;
      ch_data = 'x;
      ch_credit = 1'bx;
      psel = 1'bx;
      penable = 1'bx;
      pwrite = 1'bx;
      paddr = 'x;
      pwdata = 'x;
    end else begin
      ch_valid = word[LGATE_CH_VALID];
      ch_data = word[LGATE_CH_DATA+:8];
      ch_credit = word[LGATE_CH_CREDIT];
      psel = word[LGATE_PSEL];
      penable = word[LGATE_PENABLE];
      pwrite = word[LGATE_PWRITE];
      paddr = word[LGATE_PADDR+:8];
      pwdata = word[LGATE_PWDATA+:32];
    end
  endtask

  // The outputs of one cycle against the model's, each port named. The
  // control outputs must be known in every cycle; PRDATA is compared in
  // every cycle too, and named apart when a read's access cycle finds it
  // unknown.
  task automatic compare(input int unsigned cycle_index, input logic [LGATE_WORD_BITS-1:0] word);
    logic [LGATE_OUTPUT_BITS-1:0] expected;
    expected = word[LGATE_ALARM+:LGATE_OUTPUT_BITS];
    if ((^{alarm, pready, pslverr}) === 1'bx) begin
      fail(cycle_index, $sformatf(
           "unknown control output: alarm_o %b pready_o %b pslverr_o %b", alarm, pready, pslverr));
    end else if ((^prdata) === 1'bx && word[LGATE_PREADY]) begin
      fail(cycle_index, $sformatf("prdata_o %h unknown in the access cycle of a transfer", prdata));
    end else if (outputs_now !== expected) begin
      fail(cycle_index, $sformatf(
           "outputs differ from the model (reset %b): alarm_o %b/%b pready_o %b/%b pslverr_o %b/%b prdata_o %h/%h (actual/expected)",
           !word[LGATE_RST_N],
           alarm,
           word[LGATE_ALARM],
           pready,
           word[LGATE_PREADY],
           pslverr,
           word[LGATE_PSLVERR],
           prdata,
           word[LGATE_PRDATA+:32]
           ));
    end
    compared = compared + 1;
  endtask

  // The adapter's rules, which need no model (glint_apb_slave, section
  // "Transfer"): PREADY only in an access cycle, PSLVERR only with PREADY;
  // and the counts of what the ports showed.
  task automatic check_rules(input int unsigned cycle_index, input logic alarm_before);
    if (pready === 1'b1 && !(psel === 1'b1 && penable === 1'b1))
      fail(cycle_index, "pready_o outside an access cycle");
    if (pslverr === 1'b1 && pready !== 1'b1) fail(cycle_index, "pslverr_o without pready_o");
    if (pready === 1'b1 && pslverr === 1'b0 && pwrite === 1'b0) reads = reads + 1;
    if (pready === 1'b1 && pslverr === 1'b1) slverrs = slverrs + 1;
    if (alarm === 1'b1) alarm_cycles = alarm_cycles + 1;
    if (alarm === 1'b1 && alarm_before === 1'b0) alarm_rises = alarm_rises + 1;
    if (alarm === 1'b0 && alarm_before === 1'b1) alarm_falls = alarm_falls + 1;
  endtask

  task automatic expect_count(input string what, input int unsigned seen, input int unsigned word);
    if (seen != int'(vector_word(word)) || seen == 0) begin
      error_count = error_count + 1;
      $display("ERROR end of run: %0d %s at the ports, the vectors hold %0d", seen, what,
               vector_word(word));
    end
  endtask

  initial begin : run_test
    logic [LGATE_WORD_BITS-1:0] word;
    logic                       alarm_before;
    error_count = 0;
    compared = 0;
    reads = 0;
    slverrs = 0;
    alarm_rises = 0;
    alarm_falls = 0;
    alarm_cycles = 0;
    resets = 0;
    phase = LGATE_PH_RESET;
    // From time 0: the reset asserted, every other input unknown until the
    // first vector, every netlist flop at X until the reset acts.
    rst_n = 1'b0;
    ch_valid = 1'bx;
    ch_data = 'x;
    ch_credit = 1'bx;
    psel = 1'bx;
    penable = 1'bx;
    pwrite = 1'bx;
    paddr = 'x;
    pwdata = 'x;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "gate_link";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (test_name != "gate_link") stop_failed($sformatf("unknown test %s", test_name));
    $display("tb_glint_link_monitor_gate: test %s, seed %0d", test_name, seed);
    wait (u_vectors.loaded === 1'b1);
    if (u_vectors.vector_mem[LGATE_WORD_MAGIC] !== LGATE_MAGIC)
      stop_failed("no vectors: the magic word is missing");
    num_cycles = int'(vector_word(LGATE_WORD_CYCLES));
    if (num_cycles == 0 || num_cycles > LGATE_MAX_CYCLES)
      stop_failed($sformatf("vectors hold %0d cycles", num_cycles));
    $display("tb_glint_link_monitor_gate: vectors of seed %0d, %0d cycles", vector_word(
             LGATE_WORD_SEED), num_cycles);
    alarm_before = 1'b0;
    for (int unsigned index = 0; index < num_cycles; index++) begin
      word = vector_word(LGATE_HEADER_WORDS + index);
      @(posedge clk);
      #(INPUT_DELAY);
      if (index != 0 && !word[LGATE_RST_N] && rst_n) resets = resets + 1;
      apply(word);
      phase = int'(word[LGATE_PHASE+:4]);
      @(negedge clk);
      compare(index, word);
      check_rules(index, alarm_before);
      alarm_before = alarm;
    end
    $display(
        "tb_glint_link_monitor_gate: %0d cycles compared with the model, %0d reads answered, %0d PSLVERR answers, alarm_o high %0d cycles with %0d rises and %0d falls, %0d resets in operation; every output known in every cycle: %s",
        compared, reads, slverrs, alarm_cycles, alarm_rises, alarm_falls, resets,
        error_count == 0 ? "yes" : "no");
    // What the vectors hold must all have shown at the ports.
    expect_count("reads answered", reads, LGATE_WORD_READS);
    expect_count("PSLVERR answers", slverrs, LGATE_WORD_SLVERRS);
    expect_count("alarm_o rises", alarm_rises, LGATE_WORD_ALARM_RISES);
    expect_count("alarm_o falls", alarm_falls, LGATE_WORD_ALARM_FALLS);
    expect_count("resets in operation", resets, LGATE_WORD_RESETS);
    if (error_count == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      stop_failed($sformatf("%0d errors", error_count));
    end
  end

endmodule
