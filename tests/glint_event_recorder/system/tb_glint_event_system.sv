// tb_glint_event_system: system bench of the event recorder with a real
// glint_solver. The sender BFM feeds the solver's input channel, which the
// recorder taps (valid, data and the solver's credit wire); the solver's
// fail_safe_o freezes the recorder. A scan program pops track, point and
// request bytes and pushes a command; a trip byte in the point slot sends it
// to an illegal opcode, a stopped feed lets its watchdog trip. The
// post-mortem is read out over APB; the bench's cycle model (the checker)
// predicts every word. One test per +TEST=<name>.
module tb_glint_event_system
  import glint_tb_pkg::*;
  import glint_bench_pkg::*;
  import glint_event_model_pkg::*;
#(
    parameter int unsigned IN_CREDITS  = 4,
    parameter int unsigned OUT_CREDITS = 4,
    parameter int unsigned WDOG_CYCLES = 4096,
    parameter int unsigned NUM_SLOTS   = 3,
    parameter int unsigned TICK_CYCLES = 50,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned TIME_BITS   = 32
);
  import glint_pkg::TRIP_ILLEGAL_OPCODE;
  import glint_pkg::TRIP_WATCHDOG;

  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_CYCLES = 200000;
  localparam bit [7:0] TRIP_BYTE = 8'hC3;
  localparam bit [7:0] COMMAND_MASK = 8'h5A;
  localparam int unsigned BYTES_PER_SCAN = 3;
  localparam int unsigned POINT_SLOT = 1;
  localparam int unsigned FEED_LOW_WATER = 4;

  logic        clk = 1'b0;
  // asynchronous reset of every flop; the bench's checks disable on it
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        in_valid;
  logic [ 7:0] in_data;
  logic        in_credit;
  logic        out_valid;
  logic [ 7:0] out_data;
  logic        out_credit;
  logic        fail_safe;
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [ 7:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;
  logic        irq;

  initial forever #(CLK_HALF) clk = ~clk;

  glint_solver_system #(
      .IN_CREDITS (IN_CREDITS),
      .OUT_CREDITS(OUT_CREDITS),
      .WDOG_CYCLES(WDOG_CYCLES)
  ) u_system (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .in_valid_o  (in_valid),
      .in_data_o   (in_data),
      .in_credit_o (in_credit),
      .out_valid_o (out_valid),
      .out_data_o  (out_data),
      .out_credit_i(out_credit),
      .fail_safe_o (fail_safe)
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

  glint_apb_master_bfm #(
      .ADDR_WIDTH(8)
  ) u_apb (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_o   (psel),
      .penable_o(penable),
      .pwrite_o (pwrite),
      .paddr_o  (paddr),
      .pwdata_o (pwdata),
      .prdata_i (prdata),
      .pready_i (pready),
      .pslverr_i(pslverr)
  );

  glint_event_recorder #(
      .NUM_SLOTS  (NUM_SLOTS),
      .TICK_CYCLES(TICK_CYCLES),
      .DEPTH      (DEPTH),
      .TIME_BITS  (TIME_BITS)
  ) u_recorder (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ch_valid_i (in_valid),
      .ch_data_i  (in_data),
      .ch_credit_i(in_credit),
      .freeze_i   (fail_safe),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .irq_o      (irq)
  );

  glint_event_checker #(
      .NUM_SLOTS  (NUM_SLOTS),
      .TICK_CYCLES(TICK_CYCLES),
      .DEPTH      (DEPTH),
      .TIME_BITS  (TIME_BITS),
      .MAX_CYCLES (MAX_CYCLES)
  ) u_check (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .ch_valid_i   (in_valid),
      .ch_data_i    (in_data),
      .freeze_i     (fail_safe),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr),
      .irq_i        (irq),
      .ram_we_i     (u_recorder.ram_we),
      .ram_waddr_i  (8'(u_recorder.ram_waddr)),
      .ram_wdata_i  (u_recorder.ram_wdata),
      .queue_count_i(3'(u_recorder.queue_count)),
      .event_count_i(9'(u_recorder.event_count)),
      .frozen_i     (u_recorder.frozen),
      .time_now_i   (32'(u_recorder.time_now))
  );

  glint_bench_checker checks;
  glint_event_model model;

  // The tests' tasks take whole APB words and the PSLVERR of every transfer;
  // many use only some bits or only the checker's compare of the word (the
  // model checks every word read), and the watchdog's count is its own.
  /* verilator lint_off UNUSEDSIGNAL */
  // ---------------------------------------------------------------------------
  // Bench state: the feed, the trip cycle, the cover points
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned seed;
  int unsigned watchdog_count;
  bit feed_on;
  bit trip_asked;
  int unsigned feed_slot;
  int unsigned change_percent;
  bit [7:0] feed_last[BYTES_PER_SCAN];
  // the cycle since reset release, and the first with fail_safe_o high
  int unsigned cycle_now;
  int unsigned trip_cycle;
  bit trip_seen;
  bit [63:0] read_log[$];
  int unsigned post_mortems;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle_now <= 0;
    else cycle_now <= cycle_now + 1;
  end

  // Bench process: the trip cycle is read by the test at once.
  /* verilator lint_off BLKSEQ */
  always @(negedge clk) begin
    if (rst_n === 1'b1 && fail_safe === 1'b1 && !trip_seen) begin
      trip_seen  = 1'b1;
      trip_cycle = cycle_now;
    end
  end
  always @(negedge rst_n) begin
    trip_seen = 1'b0;
    feed_slot = 0;
    read_log.delete();
  end
  /* verilator lint_on BLKSEQ */

  cp_ers_trip_illegal :
  cover property (@(posedge clk) disable iff (!rst_n)
      !fail_safe ##1 (fail_safe && u_system.u_solver.trip_cause == TRIP_ILLEGAL_OPCODE));
  cp_ers_trip_watchdog :
  cover property (@(posedge clk) disable iff (!rst_n)
      !fail_safe ##1 (fail_safe && u_system.u_solver.trip_cause == TRIP_WATCHDOG));
  cp_ers_freeze_recorded :
  cover property (@(posedge clk) disable iff (!rst_n)
      fail_safe && u_recorder.ram_we && u_recorder.ram_wdata[63:60] == 4'd4);
  cp_ers_post_mortem :
  cover property (@(posedge clk) $changed(post_mortems));

  function automatic bit [7:0] next_feed_byte();
    bit [7:0] value;
    int unsigned position;
    position = feed_slot % BYTES_PER_SCAN;
    value = chance(change_percent) ? 8'($urandom) : feed_last[position];
    if (position == POINT_SLOT) begin
      if (trip_asked) begin
        value = TRIP_BYTE;
        trip_asked = 1'b0;
        feed_on = 1'b0;
      end else if (value == TRIP_BYTE) begin
        value = ~TRIP_BYTE;
      end
    end
    feed_last[position] = value;
    feed_slot++;
    return value;
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      #(DRIVE_DELAY + 1);
      if (feed_on && rst_n === 1'b1 && u_system.u_sender.queued() < FEED_LOW_WATER) begin
        u_system.u_sender.send(next_feed_byte());
      end
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic apb_rd(bit [7:0] addr, output bit [31:0] data);
    logic [31:0] value;
    logic slverr;
    u_apb.apb_read(addr, value, slverr);
    data = value;
    checks.check_bit($sformatf("PSLVERR of a read of %02h", addr), slverr, 1'b0);
  endtask

  // A fresh boot of solver, sender, receiver and recorder with the feed on.
  task automatic boot(int unsigned percent);
    glint_program prog;
    rst_n = 1'b0;
    prog  = new();
    emit_trip_scan(prog, TRIP_BYTE, COMMAND_MASK);
    u_system.u_code_store.load(prog.image);
    u_system.u_sender.set_gaps(0, 3);
    change_percent = percent;
    foreach (feed_last[i]) feed_last[i] = 8'h00;
    trip_asked = 1'b0;
    feed_on = 1'b1;
    repeat (RESET_CYCLES) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
  endtask

  // Runs until fail_safe_o, the host reading now and then before the trip.
  task automatic run_to_trip(int unsigned run_cycles, bit by_watchdog);
    bit [31:0] value;
    int unsigned waited;
    for (int unsigned i = 0; i < run_cycles / 40; i++) begin
      wait_cycles(40);
      if (chance(20)) begin
        apb_rd(ADDR_EVENT_LO, value);
        apb_rd(ADDR_EVENT_HI, value);
      end
    end
    if (by_watchdog) feed_on = 1'b0;
    else trip_asked = 1'b1;
    waited = 0;
    while (!trip_seen && waited < WDOG_CYCLES + 2000) begin
      wait_cycles(1);
      waited++;
    end
    checks.check_count++;
    if (!trip_seen) checks.report_error("the solver did not trip");
  endtask

  // The post-mortem: every event out, the FREEZE last and stamped with the
  // trip cycle's TIME, the trip byte among them for an illegal-opcode trip.
  task automatic post_mortem(bit by_watchdog);
    bit [31:0] lo, hi, status;
    bit found_trip_byte;
    int unsigned freezes;
    wait_cycles(20);
    apb_rd(ADDR_STATUS, status);
    checks.check_bit("STATUS.FROZEN after the trip", status[17], 1'b1);
    read_log.delete();
    forever begin
      apb_rd(ADDR_STATUS, status);
      if (status[8:0] == 0) break;
      apb_rd(ADDR_EVENT_LO, lo);
      apb_rd(ADDR_EVENT_HI, hi);
      read_log.push_back({hi, lo});
    end
    freezes = 0;
    found_trip_byte = 1'b0;
    foreach (read_log[i]) begin
      if (32'(read_log[i][63:60]) == KIND_FREEZE) freezes++;
      if (32'(read_log[i][63:60]) == KIND_CHANGE && read_log[i][55:48] == 8'(POINT_SLOT) &&
          read_log[i][39:32] == TRIP_BYTE)
        found_trip_byte = 1'b1;
    end
    checks.check_count++;
    if (freezes != 1 || 32'(read_log[$][63:60]) != KIND_FREEZE) begin
      checks.report_error(
          $sformatf("%0d FREEZE events in the post-mortem, the last %h", freezes, read_log[$]));
    end
    checks.check_count++;
    if (read_log[$][31:0] != model.time_of_cycle(trip_cycle)) begin
      checks.report_error($sformatf(
                          "FREEZE stamped %0h, fail_safe_o rose in cycle %0d (TIME %0h)",
                          read_log[$][31:0],
                          trip_cycle,
                          model.time_of_cycle(
                              trip_cycle
                          )
                          ));
    end
    if (!by_watchdog) begin
      checks.check_count++;
      if (!found_trip_byte) checks.report_error("the trip byte's CHANGE is not in the post-mortem");
    end
    post_mortems++;
    $display("post-mortem: %0d events read, trip in cycle %0d (%s), FREEZE stamp %0h",
             read_log.size(), trip_cycle, by_watchdog ? "watchdog" : "illegal opcode",
             read_log[$][31:0]);
  endtask

  initial begin
    rst_n = 1'b0;
    feed_on = 1'b0;
    trip_asked = 1'b0;
    trip_seen = 1'b0;
    trip_cycle = 0;
    post_mortems = 0;
    feed_slot = 0;
    change_percent = 20;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "sys_trip_illegal";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_system.u_sender.set_seed(seed);
    u_receiver.set_seed(seed);
    u_system.u_code_store.set_seed(seed);
    #0;
    checks = u_check.checks;
    model  = u_check.model;
    $display("tb_glint_event_system: test %s seed %0d NUM_SLOTS %0d TICK_CYCLES %0d DEPTH %0d",
             test_name, seed, NUM_SLOTS, TICK_CYCLES, DEPTH);
    fork
      run_cycle_watchdog(clk, watchdog_count, MAX_CYCLES + 1000);
    join_none
    wait_cycles(2);
    case (test_name)
      "sys_trip_illegal": begin
        boot(20);
        run_to_trip($urandom_range(3000, 500), 1'b0);
        post_mortem(1'b0);
      end
      "sys_trip_watchdog": begin
        boot(50);
        run_to_trip($urandom_range(2000, 300), 1'b1);
        post_mortem(1'b1);
      end
      "sys_overwrite_trip": begin
        // more changes than the buffer holds before the trip: the last
        // DEPTH - 1 events and the FREEZE survive
        boot(90);
        run_to_trip(6 * DEPTH * 4, 1'b0);
        post_mortem(1'b0);
      end
      "sys_reset_after_trip": begin
        for (int unsigned round = 0; round < 3; round++) begin
          boot($urandom_range(80, 10));
          run_to_trip($urandom_range(1500, 200), round == 1);
          post_mortem(round == 1);
        end
      end
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    checks.check_count++;
    if (u_apb.error_count != 0 || u_system.u_sender.errors() != 0 || u_receiver.errors() != 0) begin
      checks.report_error("the BFMs counted protocol errors");
    end
    $display("figures: %0d events written, %0d read, %0d exact timestamps, %0d overwrites",
             model.total_writes, u_check.returned_events, u_check.exact_stamps,
             model.total_overwrites);
    checks.finish_test();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
