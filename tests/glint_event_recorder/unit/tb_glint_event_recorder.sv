// tb_glint_event_recorder: unit bench of the timestamped input-change event
// recorder. The sender BFM on the tapped channel (its credits echoed back a
// cycle later), the APB master BFM on the host port and the bench's cycle
// model in glint_event_checker, which compares every output and observation
// net every cycle; the tests add expectations of their own from the
// specification. One test per +TEST=<name>, seed +SEED=<n>.
module tb_glint_event_recorder
  import glint_bench_pkg::*;
  import glint_event_model_pkg::*;
#(
    parameter int unsigned NUM_SLOTS   = 16,
    parameter int unsigned TICK_CYCLES = 50,
    parameter int unsigned DEPTH       = 256,
    parameter int unsigned TIME_BITS   = 32
);
  localparam int unsigned CLK_HALF = 5;
  localparam int unsigned DRIVE_DELAY = 1;
  localparam int unsigned RESET_CYCLES = 3;
  localparam int unsigned MAX_CYCLES = 400000;
  localparam int unsigned APB_LATENCY = 2;
  localparam int unsigned NEVER_LATENCY = 32'hFFFF_FFFF;
  localparam int unsigned WATCHDOG_CYCLES = MAX_CYCLES + 1000;
  // no WRAP within the first few thousand cycles
  localparam bit QUIET = (64'(TICK_CYCLES) << TIME_BITS) > 64'd5000;

  logic        clk = 1'b0;
  // The recorder's flops reset asynchronously on rst_n and the bench's
  // checks disable on it on the clock, so the net is used both ways.
  /* verilator lint_off SYNCASYNCNET */
  logic        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic        ch_valid;
  logic [ 7:0] ch_data;
  logic        ch_credit;
  logic        freeze;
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

  glint_sender_bfm #(
      .IN_CREDITS(4)
  ) u_sender (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_o (ch_valid),
      .in_data_o  (ch_data),
      .in_credit_i(ch_credit)
  );

  // The channel's partner returns each flit's credit one cycle later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) ch_credit <= 1'b0;
    else ch_credit <= ch_valid;
  end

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
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .ch_valid_i (ch_valid),
      .ch_data_i  (ch_data),
      .ch_credit_i(ch_credit),
      .freeze_i   (freeze),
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
      .ch_valid_i   (ch_valid),
      .ch_data_i    (ch_data),
      .freeze_i     (freeze),
      .psel_i       (psel),
      .penable_i    (penable),
      .pwrite_i     (pwrite),
      .paddr_i      (paddr),
      .pwdata_i     (pwdata),
      .prdata_i     (prdata),
      .pready_i     (pready),
      .pslverr_i    (pslverr),
      .irq_i        (irq),
      .ram_we_i     (u_dut.ram_we),
      .ram_waddr_i  (8'(u_dut.ram_waddr)),
      .ram_wdata_i  (u_dut.ram_wdata),
      .queue_count_i(3'(u_dut.queue_count)),
      .event_count_i(9'(u_dut.event_count)),
      .frozen_i     (u_dut.frozen),
      .time_now_i   (32'(u_dut.time_now))
  );

  glint_bench_checker checks;
  glint_event_model model;

  // The tests' tasks take whole APB words and the PSLVERR of every transfer;
  // many use only some bits or only the checker's compare of the word (the
  // model checks every word read), and the watchdog's count is its own.
  /* verilator lint_off UNUSEDSIGNAL */
  // ---------------------------------------------------------------------------
  // Bench state and helpers
  // ---------------------------------------------------------------------------

  string test_name;
  int unsigned seed;
  int unsigned watchdog_count;
  // the bench's own slot count and last bytes of the flits it queued
  int unsigned gen_slot;
  bit [7:0] gen_last[64];
  bit gen_valid[64];
  // reads and their latency
  int unsigned apb_reads;
  int unsigned latency_min;
  int unsigned latency_max;
  // resets with a write, a flit or an APB transfer in flight
  int unsigned resets_in_burst;
  int unsigned resets_in_transfer;
  // events read since the latest reset, as whole 64-bit words
  bit [63:0] read_log[$];
  bit [31:0] last_lo;
  // one APB transfer at a time among the bench's processes
  semaphore apb_lock = new(1);

  cp_reset_in_burst :
  cover property (@(posedge clk) $changed(resets_in_burst));
  cp_reset_in_transfer :
  cover property (@(posedge clk) $changed(resets_in_transfer));

  // A reset forgets what the bench queued; slot 0 comes next.
  /* verilator lint_off BLKSEQ */
  always @(negedge rst_n) begin
    read_log.delete();
    gen_slot = 0;
    foreach (gen_valid[i]) gen_valid[i] = 1'b0;
  end
  /* verilator lint_on BLKSEQ */

  // A byte for the next queued flit: a change of its slot's last byte with
  // the given percent, else that byte again (a slot's first flit is new).
  function automatic bit [7:0] next_byte(int unsigned change_percent);
    bit [7:0] value;
    int unsigned slot;
    slot = gen_slot;
    if (gen_valid[slot] && !chance(change_percent)) value = gen_last[slot];
    else if (gen_valid[slot]) value = gen_last[slot] + 8'($urandom_range(255, 1));
    else value = 8'($urandom);
    gen_last[slot] = value;
    gen_valid[slot] = 1'b1;
    gen_slot = (gen_slot + 1) % NUM_SLOTS;
    return value;
  endfunction

  task automatic queue_flits(int unsigned count, int unsigned change_percent);
    repeat (count) u_sender.send(next_byte(change_percent));
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #(DRIVE_DELAY);
  endtask

  task automatic wait_sent();
    int unsigned guard;
    guard = 0;
    while ((u_sender.queued() != 0 || ch_valid === 1'b1) && guard < 4 * MAX_CYCLES) begin
      wait_cycles(1);
      guard++;
    end
  endtask

  // Cycles until the queue has drained into the buffer.
  task automatic wait_quiet();
    wait_sent();
    wait_cycles(QUEUE_DEPTH + 2);
  endtask

  task automatic do_reset(int unsigned hold);
    rst_n  = 1'b0;
    freeze = 1'b0;
    repeat (hold) @(posedge clk);
    #(DRIVE_DELAY);
    rst_n = 1'b1;
  endtask

  task automatic apb_rd(bit [7:0] addr, output bit [31:0] data, output bit err);
    logic [31:0] value;
    logic slverr;
    int unsigned latency;
    apb_lock.get(1);
    u_apb.apb_read(addr, value, slverr);
    apb_lock.put(1);
    data = value;
    // every event the host gets, by pairs or by lone reads
    if (addr == ADDR_EVENT_LO && !slverr) last_lo = value;
    if (addr == ADDR_EVENT_HI && !slverr && value[31:28] != 0) read_log.push_back({value, last_lo});
    err = slverr;
    if (rst_n === 1'b1) begin
      latency = int'(u_apb.last_ready_edge - u_apb.last_setup_edge);
      apb_reads++;
      if (latency < latency_min) latency_min = latency;
      if (latency > latency_max) latency_max = latency;
      checks.check_count++;
      if (latency != APB_LATENCY) begin
        checks.report_error($sformatf(
                            "APB read latency %0d clocks, target %0d", latency, APB_LATENCY));
      end
    end
  endtask

  task automatic apb_wr(bit [7:0] addr, bit [31:0] data, output bit err);
    logic slverr;
    apb_lock.get(1);
    u_apb.apb_write(addr, data, slverr);
    apb_lock.put(1);
    err = slverr;
  endtask

  function automatic bit [31:0] read_expect(string what, bit [31:0] actual, bit [31:0] expected);
    checks.check_count++;
    if (actual !== expected)
      checks.report_mismatch(what, $sformatf("%h", actual), $sformatf("%h", expected));
    return actual;
  endfunction

  // One read pair; the checker compares both words with the model.
  task automatic read_event(output bit [63:0] word);
    bit [31:0] lo, hi;
    bit err;
    apb_rd(ADDR_EVENT_LO, lo, err);
    apb_rd(ADDR_EVENT_HI, hi, err);
    word = {hi, lo};
  endtask

  task automatic read_status(output int unsigned count, output bit full, output bit frozen);
    bit [31:0] value;
    bit err;
    apb_rd(ADDR_STATUS, value, err);
    count  = 32'(value[8:0]);
    full   = value[16];
    frozen = value[17];
  endtask

  // Reads events until STATUS.COUNT is 0 and the queue is empty.
  task automatic drain(output int unsigned got);
    bit [63:0] word;
    bit [31:0] status;
    bit err;
    got = 0;
    forever begin
      apb_rd(ADDR_STATUS, status, err);
      if (status[8:0] == 0 && !status[18]) break;
      read_event(word);
      if (word[63:60] != 0) got++;
      if (got > 4 * DEPTH + 16) begin
        checks.report_error("drain: more events than the buffer can hold");
        break;
      end
    end
  endtask

  // The host side of a random run: read pairs, status and the odd lone
  // EVENT_HI or repeated EVENT_LO, until stop is set.
  bit host_stop;
  task automatic host_reader(int unsigned idle_max);
    bit [63:0] word;
    bit [31:0] value;
    bit err;
    while (!host_stop) begin
      wait_cycles($urandom_range(idle_max, 0));
      if (rst_n !== 1'b1) continue;
      case ($urandom_range(
          9, 0
      ))
        0: apb_rd(ADDR_STATUS, value, err);
        1: apb_rd(ADDR_EVENT_HI, value, err);
        2: apb_rd(ADDR_EVENT_LO, value, err);
        3: apb_rd(ADDR_LOST, value, err);
        default: read_event(word);
      endcase
    end
  endtask

  // The extended time of the events read, rebuilt from WRAP events, never
  // goes back between events read with nothing lost in between.
  task automatic check_time_order();
    longint unsigned epoch, last, now;
    bit [31:0] value;
    bit err;
    apb_rd(ADDR_LOST, value, err);
    if (value != 0) begin
      $display("extended time order: not checked, %0d events lost", value);
      return;
    end
    $display("extended time order: checked over %0d events read", read_log.size());
    epoch = 0;
    last  = 0;
    foreach (read_log[i]) begin
      if (32'(read_log[i][63:60]) == KIND_WRAP) epoch += (64'h1 << TIME_BITS);
      now = epoch + 64'(read_log[i][31:0]);
      checks.check_count++;
      if (now < last) begin
        checks.report_error($sformatf(
                            "event %0d read (%h) goes back in extended time", i, read_log[i]));
      end
      last = now;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_registers();
    bit [31:0] value;
    bit err;
    apb_rd(ADDR_ID, value, err);
    void'(read_expect("ID", value, 32'h4552_0100));
    apb_rd(ADDR_CONFIG, value, err);
    void'(read_expect(
        "CONFIG", value, 32'(DEPTH) | (32'(NUM_SLOTS) << 16) | (32'(TIME_BITS) << 24)
    ));
    apb_rd(ADDR_TICK, value, err);
    void'(read_expect("TICK", value, 32'(TICK_CYCLES)));
    // with a short WRAP period events come before these reads; the model
    // still checks every word
    apb_rd(ADDR_STATUS, value, err);
    if (QUIET) void'(read_expect("STATUS after reset", value, 32'h0));
    apb_rd(ADDR_LOST, value, err);
    void'(read_expect("LOST after reset", value, 32'h0));
    apb_rd(ADDR_IRQ_ENABLE, value, err);
    void'(read_expect("IRQ_ENABLE after reset", value, 32'h0));
    apb_rd(ADDR_IRQ_STATUS, value, err);
    if (QUIET) void'(read_expect("IRQ_STATUS after reset", value, 32'h0));
    apb_rd(ADDR_IRQ_THRESHOLD, value, err);
    void'(read_expect("IRQ_THRESHOLD after reset", value, 32'h0));
    apb_wr(ADDR_IRQ_ENABLE, 32'hFFFF_FFF8, err);
    apb_rd(ADDR_IRQ_ENABLE, value, err);
    void'(read_expect("IRQ_ENABLE unused bits", value, 32'h0));
    apb_wr(ADDR_IRQ_THRESHOLD, 32'hFFFF_FFFF, err);
    apb_rd(ADDR_IRQ_THRESHOLD, value, err);
    void'(read_expect("IRQ_THRESHOLD", value, 32'h1FF));
    apb_wr(ADDR_IRQ_ENABLE, 32'h5, err);
    apb_rd(ADDR_IRQ_ENABLE, value, err);
    void'(read_expect("IRQ_ENABLE", value, 32'h5));
    // TIME steps as the formula says while the bench watches
    repeat (5) begin
      wait_cycles($urandom_range(3 * TICK_CYCLES, 0) % 2000);
      apb_rd(ADDR_TIME, value, err);
    end
    // a read pair on an empty buffer: 0 and 0, no pop
    apb_rd(ADDR_EVENT_HI, value, err);
    void'(read_expect("EVENT_HI without a snapshot", value, 32'h0));
    apb_rd(ADDR_EVENT_LO, value, err);
    if (QUIET) void'(read_expect("EVENT_LO empty", value, 32'h0));
    apb_rd(ADDR_EVENT_HI, value, err);
    if (QUIET) void'(read_expect("EVENT_HI empty", value, 32'h0));
  endtask

  task automatic test_bad_apb();
    bit [31:0] value;
    bit err;
    int unsigned count;
    bit full, frozen;
    bit [7:0] addr;
    queue_flits(NUM_SLOTS + 3, 100);
    wait_quiet();
    // frozen, so that COUNT can only change by a pop
    @(posedge clk);
    freeze <= 1'b1;
    wait_quiet();
    read_status(count, full, frozen);
    // misaligned, unmapped and read-only, reads and writes
    for (int unsigned i = 0; i < 60; i++) begin
      case (i % 4)
        0: addr = 8'($urandom_range(63, 0) * 4 + $urandom_range(3, 1));
        1: addr = 8'($urandom_range(63, 11) * 4);
        2: addr = 8'($urandom_range(7, 0) * 4);
        default: addr = 8'($urandom_range(255, 0));
      endcase
      if (i % 4 == 2 || chance(50)) begin
        apb_wr(addr, $urandom, err);
        checks.check_bit($sformatf("PSLVERR of a write to %02h", addr), err,
                         addr[1:0] != 0 || addr < ADDR_IRQ_ENABLE || addr > ADDR_LAST);
      end else begin
        apb_rd(addr, value, err);
        checks.check_bit($sformatf("PSLVERR of a read of %02h", addr), err,
                         addr[1:0] != 0 || addr > ADDR_LAST);
      end
    end
    apb_wr(ADDR_EVENT_LO, 32'h0, err);
    checks.check_bit("PSLVERR of a write to EVENT_LO", err, 1'b1);
    apb_wr(ADDR_EVENT_HI, 32'h0, err);
    checks.check_bit("PSLVERR of a write to EVENT_HI", err, 1'b1);
    apb_rd(ADDR_EVENT_HI, value, err);
    void'(read_expect("EVENT_HI after a refused EVENT_LO write", value, 32'h0));
    apb_rd(8'h19, value, err);
    checks.check_bit("PSLVERR of a misaligned EVENT_LO", err, 1'b1);
    apb_rd(ADDR_EVENT_HI, value, err);
    void'(read_expect("EVENT_HI after a misaligned EVENT_LO", value, 32'h0));
    apb_rd(ADDR_STATUS, value, err);
    void'(read_expect("COUNT after refused accesses", 32'(value[8:0]), 32'(count)));
  endtask

  // Flits with the given change percent and gaps, the host reading at once.
  task automatic test_stream(int unsigned flits, int unsigned change_percent, int unsigned gap_max,
                             int unsigned idle_max);
    int unsigned got;
    u_sender.set_gaps(0, gap_max);
    host_stop = 1'b0;
    fork
      host_reader(idle_max);
      begin
        for (int unsigned sent = 0; sent < flits; sent += 8) begin
          queue_flits(8, change_percent);
          while (u_sender.queued() > 4) wait_cycles(1);
        end
        wait_quiet();
        host_stop = 1'b1;
      end
    join
    drain(got);
    check_time_order();
  endtask

  // One change on every clock for several buffer lengths: events per clock.
  task automatic test_per_clock(int unsigned lengths);
    int unsigned flits, writes, first_cycle, written_before, got;
    bit [63:0] word;
    bit [31:0] value;
    bit err;
    bit no_pops;
    longint unsigned t0, t1;
    no_pops = model.total_pops == 0 && model.total_drops == 0;
    u_sender.set_gaps(0, 0);
    flits = lengths * DEPTH + NUM_SLOTS;
    written_before = u_check.events_written;
    queue_flits(flits, 100);
    while (u_dut.ram_we !== 1'b1) wait_cycles(1);
    first_cycle = model.cycle;
    wait_quiet();
    writes = u_check.events_written - written_before;
    $display(
        "events per clock sustained: %0d events written in %0d clocks (%0.3f), longest run of writes %0d clocks, %0d flits",
        writes, u_check.last_write_cycle - first_cycle + 1,
        real'(writes) / real'(u_check.last_write_cycle - first_cycle + 1),
        u_check.longest_write_run, flits);
    checks.check_count++;
    if (u_check.longest_write_run < flits || writes != u_check.last_write_cycle - first_cycle + 1)
    begin
      checks.report_error($sformatf(
                          "writes ran %0d clocks without a gap, %0d writes in %0d clocks, the burst %0d flits",
                          u_check.longest_write_run,
                          writes,
                          u_check.last_write_cycle - first_cycle + 1,
                          flits
                          ));
    end
    apb_rd(ADDR_STATUS, value, err);
    void'(read_expect("STATUS.FULL after the burst", 32'(value[16]), 32'(1)));
    apb_rd(ADDR_LOST, value, err);
    if (QUIET && no_pops && model.total_pops == 0) begin
      // nothing read: every write beyond DEPTH overwrote one, every drop lost one
      checks.check_count++;
      if (value != 32'(u_check.events_written - DEPTH + model.total_drops)) begin
        checks.report_error($sformatf(
                            "LOST %0d after %0d writes into %0d entries, %0d drops",
                            value,
                            u_check.events_written,
                            DEPTH,
                            model.total_drops
                            ));
      end
    end
    // freeze, then read out back to back: four clocks per event
    @(posedge clk);
    freeze <= 1'b1;
    wait_quiet();
    u_apb.set_back_to_back(1'b1);
    // eight read pairs alone, then the rest with a status read each
    t0 = u_apb.edge_count;
    repeat (8) read_event(word);
    t1 = u_apb.edge_count;
    $display(
        "events read back to back: 8 read pairs in %0d clocks (%0.2f clocks per event, target 4)",
        t1 - t0, real'(t1 - t0) / 8.0);
    checks.check_count++;
    if (t1 - t0 != 32) checks.report_error($sformatf("8 read pairs took %0d clocks", t1 - t0));
    t0 = u_apb.edge_count;
    drain(got);
    got += 8;
    t1 = u_apb.edge_count;
    u_apb.set_back_to_back(1'b0);
    $display(
        "events read back to back: %0d in %0d clocks (%0.2f clocks per event with a status read each)",
        got, t1 - t0, real'(t1 - t0) / real'(got));
    checks.check_count++;
    if (got != DEPTH) checks.report_error($sformatf("%0d events read from a full buffer", got));
    check_time_order();
  endtask

  // The read races of the specification's table, timed to the cycle.
  task automatic test_race();
    bit [63:0] word;
    bit [31:0] lo, hi, value;
    bit err;
    int unsigned races, stale;
    u_sender.set_gaps(0, 0);
    queue_flits(DEPTH + NUM_SLOTS, 100);
    wait_quiet();
    for (int round = 0; round < 24; round++) begin
      int offset;
      races  = model.total_races;
      stale  = model.total_stale;
      offset = (round < 8) ? 0 : (round < 16 ? 1 : int'($urandom_range(3, 0)) - 1);
      apb_rd(ADDR_EVENT_LO, lo, err);
      // in the middle of cycle m: a flit in m + 1, written at the end of
      // m + 2; EVENT_HI's setup cycle m + 2 + offset: 0 is the overwrite
      // race, later the snapshot is stale, -1 pops before the write
      #(DRIVE_DELAY);
      queue_flits(1, 100);
      if (offset >= 0) wait_cycles(1 + offset);
      apb_rd(ADDR_EVENT_HI, hi, err);
      wait_quiet();
      if (!QUIET) begin
        // WRAP events come too often here for the timing aimed at
      end else if (round < 8) begin
        checks.check_count++;
        if (model.total_races != races + 1) begin
          checks.report_error("the bench missed the overwrite race it aimed at");
        end
        apb_rd(ADDR_STATUS, value, err);
        void'(read_expect("COUNT after the race", 32'(value[8:0]), 32'(DEPTH)));
      end else if (round < 16) begin
        checks.check_count++;
        if (model.total_stale != stale + 1) begin
          checks.report_error("the bench missed the stale snapshot it aimed at");
        end
        // the next read pair reads the new oldest event; refill
        read_event(word);
        queue_flits(1, 100);
        wait_quiet();
      end
    end
  endtask

  // Freeze in a burst; recording stops, readout goes on; freeze_i again and
  // falling changes nothing.
  task automatic test_freeze();
    int unsigned got, freezes;
    bit [31:0] value;
    bit err;
    u_sender.set_gaps(0, 1);
    queue_flits($urandom_range(DEPTH + 40, 20), 80);
    wait_cycles($urandom_range(3 * DEPTH, 10));
    @(posedge clk);
    freeze <= 1'b1;
    wait_cycles($urandom_range(20, 1));
    @(posedge clk);
    freeze <= 1'b0;
    queue_flits(3 * NUM_SLOTS, 100);
    wait_cycles(30);
    @(posedge clk);
    freeze <= 1'b1;
    wait_quiet();
    apb_rd(ADDR_STATUS, value, err);
    void'(read_expect("STATUS.FROZEN", 32'(value[17]), 32'(1)));
    read_log.delete();
    drain(got);
    freezes = 0;
    foreach (read_log[i]) if (32'(read_log[i][63:60]) == KIND_FREEZE) freezes++;
    checks.check_count++;
    if (freezes != 1 || read_log.size() == 0 || 32'(read_log[$][63:60]) != KIND_FREEZE) begin
      checks.report_error($sformatf(
                          "%0d FREEZE events read, the last read %h",
                          freezes,
                          read_log.size() != 0 ? read_log[$] : 64'h0
                          ));
    end
    // nothing is recorded after the freeze, however long the channel runs
    queue_flits(2 * NUM_SLOTS, 100);
    wait_quiet();
    apb_rd(ADDR_STATUS, value, err);
    void'(read_expect("COUNT after the freeze", 32'(value[8:0]), 32'h0));
    @(posedge clk);
    freeze <= 1'b0;
  endtask

  // Resets at random points of bursts and transfers; recording restarts.
  task automatic test_reset(int unsigned rounds);
    int unsigned got;
    for (int unsigned round = 0; round < rounds; round++) begin
      u_sender.set_gaps(0, $urandom_range(2, 0));
      queue_flits($urandom_range(2 * DEPTH, 4), $urandom_range(100, 10));
      host_stop = 1'b0;
      fork
        host_reader(4);
        begin
          wait_cycles($urandom_range(DEPTH + 60, 2));
          if (chance(30)) begin
            @(posedge clk);
            freeze <= 1'b1;
            wait_cycles($urandom_range(10, 0));
          end
          #($urandom_range(2 * CLK_HALF - 2, 0));
          if (ch_valid === 1'b1 || u_dut.ram_we === 1'b1) resets_in_burst++;
          if (psel === 1'b1) resets_in_transfer++;
          host_stop = 1'b1;
          do_reset($urandom_range(4, 1));
        end
      join
      wait_cycles(2);
    end
    // a final run after the last reset shows recording from INITIAL events
    u_sender.set_gaps(0, 0);
    queue_flits(2 * NUM_SLOTS, 50);
    wait_quiet();
    read_log.delete();
    drain(got);
    checks.check_count++;
    if (read_log.size() == 0 || 32'(read_log[0][63:60]) != KIND_INITIAL || read_log[0][55:48] != 0) begin
      checks.report_error("the first event after a reset is not slot 0's INITIAL");
    end
  endtask

  task automatic test_irq();
    bit [31:0] value;
    bit err;
    int unsigned got, threshold;
    threshold = $urandom_range(DEPTH / 2, 1);
    apb_wr(ADDR_IRQ_THRESHOLD, threshold, err);
    for (int unsigned bit_index = 0; bit_index < 3; bit_index++) begin
      apb_wr(ADDR_IRQ_ENABLE, 32'h1 << bit_index, err);
      u_sender.set_gaps(0, 0);
      if (bit_index == 2) begin
        queue_flits(3, 100);
        wait_cycles(2);
        @(posedge clk);
        freeze <= 1'b1;
      end else begin
        queue_flits(DEPTH + 2, 100);
      end
      wait_quiet();
      apb_rd(ADDR_IRQ_STATUS, value, err);
      checks.check_count++;
      if (!value[bit_index] || irq !== 1'b1) begin
        checks.report_error($sformatf(
                            "IRQ_STATUS %h, irq_o %b with bit %0d enabled", value, irq, bit_index));
      end
      apb_wr(ADDR_IRQ_STATUS, 32'h7, err);
      wait_cycles(1);
      checks.check_bit("irq_o after W1C", irq, 1'b0);
      drain(got);
      apb_wr(ADDR_IRQ_STATUS, 32'h7, err);
      if (bit_index == 0) begin
        // the strobe wins over the W1C of its own cycle: flit in m + 1,
        // written at the end of m + 2, COUNT 1 above threshold 0 in m + 3
        apb_wr(ADDR_IRQ_THRESHOLD, 0, err);
        for (int k = 0; k < 3; k++) begin
          queue_flits(1, 100);
          wait_cycles(2 + k - 1);
          apb_wr(ADDR_IRQ_STATUS, 32'h1, err);
          wait_quiet();
          drain(got);
        end
        apb_wr(ADDR_IRQ_THRESHOLD, threshold, err);
      end
    end
    do_reset(RESET_CYCLES);
    // random writes of the three registers against a random stream
    u_sender.set_gaps(0, 3);
    host_stop = 1'b0;
    fork
      host_reader(6);
      begin
        for (int unsigned i = 0; i < 40; i++) begin
          queue_flits($urandom_range(DEPTH / 2, 1), 70);
          wait_cycles($urandom_range(DEPTH, 1));
        end
        wait_quiet();
        host_stop = 1'b1;
      end
      begin
        while (!host_stop) begin
          wait_cycles($urandom_range(40, 1));
          case ($urandom_range(
              2, 0
          ))
            0: apb_wr(ADDR_IRQ_ENABLE, $urandom, err);
            1: apb_wr(ADDR_IRQ_THRESHOLD, $urandom_range(DEPTH, 0), err);
            default: apb_wr(ADDR_IRQ_STATUS, $urandom, err);
          endcase
        end
      end
    join
  endtask

  // The queue's overflow: changes on every clock across WRAPs.
  task automatic test_wrap();
    int unsigned got;
    bit [31:0] value;
    bit err;
    int unsigned wrap_cycles;
    wrap_cycles = (TIME_BITS >= 20) ? 0 : int'(64'(TICK_CYCLES) << TIME_BITS);
    u_sender.set_gaps(0, 0);
    // a run of changes long enough for four WRAPs, then gaps to drain
    queue_flits(4 * wrap_cycles + 8, 100);
    host_stop = 1'b0;
    fork
      host_reader(2);
      begin
        wait_quiet();
        u_sender.set_gaps(0, 6);
        queue_flits(wrap_cycles + 8, 60);
        wait_quiet();
        host_stop = 1'b1;
      end
    join
    apb_rd(ADDR_LOST, value, err);
    if (TICK_CYCLES == 1) begin
      checks.check_count++;
      if (model.total_drops == 0) begin
        checks.report_error("four WRAPs in a change on every clock dropped nothing");
      end
    end
    drain(got);
  endtask

  // Collisions in the freeze cycle: WRAP, a flit event and FREEZE in one
  // cycle, then (after a reset) the FREEZE into a queue of three.
  task automatic test_collide();
    int unsigned got;
    int unsigned waited;
    int unsigned period;
    period = (TIME_BITS >= 16) ? 32'h0001_0000 : int'(64'(TICK_CYCLES) << TIME_BITS);
    for (int unsigned round = 0; round < 2; round++) begin
      u_sender.set_gaps(0, 0);
      queue_flits(6 * period + 8 * NUM_SLOTS, 100);
      wait_cycles(2 * NUM_SLOTS);
      // in the middle of cycle f - 1: the freeze cycle f is a WRAP cause
      // cycle (round 0) or finds three entries in the queue (round 1)
      waited = 0;
      while (waited < 8 * period &&
             !(round == 0 ? (model.prescaler == TICK_CYCLES - 1 && model.time_now == model.time_max())
                          : (model.queue_count() == 3 && u_sender.queued() > 4))) begin
        wait_cycles(1);
        waited++;
      end
      @(posedge clk);
      freeze <= 1'b1;
      // the middle of f + 1: the queue after the freeze cycle's edge
      wait_cycles(1);
      checks.check_count++;
      // round 0: three causes at the freeze cycle's edge (the model's count
      // of the latest edge); round 1: four entries after it
      if (round == 0 ? model.last_candidates != 3 : u_dut.queue_count != 3'd4) begin
        checks.report_error($sformatf(
                            "round %0d: the bench missed the collision it aimed at (%0d causes, queue %0d)",
                            round,
                            model.last_candidates,
                            u_dut.queue_count
                            ));
      end
      wait_quiet();
      drain(got);
      do_reset(RESET_CYCLES);
    end
  endtask

  // LOST saturates at FFFFh.
  task automatic test_lost_saturate();
    bit [31:0] value;
    bit err;
    u_sender.set_gaps(0, 0);
    for (int unsigned sent = 0; sent < 65535 + DEPTH + 200; sent += 64) begin
      queue_flits(64, 100);
      while (u_sender.queued() > 16) wait_cycles(8);
    end
    wait_quiet();
    apb_rd(ADDR_LOST, value, err);
    void'(read_expect("LOST saturated", value, 32'hFFFF));
  endtask

  // Every mixture at random.
  task automatic test_random(int unsigned rounds);
    for (int unsigned round = 0; round < rounds; round++) begin
      u_sender.set_gaps(0, $urandom_range(4, 0));
      host_stop = 1'b0;
      fork
        host_reader($urandom_range(12, 0));
        begin
          for (int unsigned burst = 0; burst < 6; burst++) begin
            queue_flits($urandom_range(DEPTH, 1), $urandom_range(100, 0));
            wait_cycles($urandom_range(DEPTH, 1));
            if (chance(5)) begin
              @(posedge clk);
              freeze <= 1'b1;
            end
          end
          wait_quiet();
          host_stop = 1'b1;
        end
      join
      if (chance(60)) begin
        #($urandom_range(2 * CLK_HALF - 2, 0));
        if (ch_valid === 1'b1 || u_dut.ram_we === 1'b1) resets_in_burst++;
        do_reset($urandom_range(3, 1));
      end
    end
  endtask

  // The slowest tick: TIME steps every TICK_CYCLES clocks, stamps exact.
  task automatic test_slow_tick();
    bit [31:0] value;
    bit err;
    u_sender.set_gaps(0, 20);
    for (int unsigned i = 0; i < 3; i++) begin
      queue_flits(NUM_SLOTS + 4, 50);
      wait_cycles(TICK_CYCLES + $urandom_range(TICK_CYCLES / 4, 0));
      apb_rd(ADDR_TIME, value, err);
    end
    wait_quiet();
    apb_rd(ADDR_TIME, value, err);
    checks.check_count++;
    if (value < 3) checks.report_error($sformatf("TIME %0d after three ticks", value));
  endtask

  initial begin
    int unsigned got;
    rst_n = 1'b0;
    freeze = 1'b0;
    apb_reads = 0;
    latency_min = NEVER_LATENCY;
    latency_max = 0;
    resets_in_burst = 0;
    resets_in_transfer = 0;
    host_stop = 1'b0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    u_sender.set_seed(seed);
    #0;
    checks = u_check.checks;
    model  = u_check.model;
    $display(
        "tb_glint_event_recorder: test %s seed %0d NUM_SLOTS %0d TICK_CYCLES %0d DEPTH %0d TIME_BITS %0d",
        test_name, seed, NUM_SLOTS, TICK_CYCLES, DEPTH, TIME_BITS);
    fork
      run_cycle_watchdog(clk, watchdog_count, WATCHDOG_CYCLES);
    join_none
    wait_cycles(2);
    do_reset(RESET_CYCLES);
    wait_cycles($urandom_range(5, 0));
    case (test_name)
      "registers": test_registers();
      "bad_apb": test_bad_apb();
      "few_changes": test_stream(8 * DEPTH + 200, 8, 4, 20);
      "many_changes": test_stream(8 * DEPTH + 200, 90, 1, 2);
      "per_clock": test_per_clock(3);
      "overwrite": begin
        test_stream(4 * DEPTH, 100, 0, 3 * DEPTH);
        test_per_clock(2);
      end
      "race": test_race();
      "freeze": test_freeze();
      "reset": test_reset(12);
      "irq": test_irq();
      "wrap": test_wrap();
      "lost_saturate": test_lost_saturate();
      "collide": test_collide();
      "random": test_random(8);
      "slow_tick": test_slow_tick();
      default: checks.report_error($sformatf("unknown test %s", test_name));
    endcase
    wait_quiet();
    drain(got);
    $display(
        "figures: %0d events written, %0d read, %0d exact timestamps, %0d overwrites, %0d dropped, %0d races, %0d stale reads",
        model.total_writes, u_check.returned_events, u_check.exact_stamps, model.total_overwrites,
        model.total_drops, model.total_races, model.total_stale);
    $display("figures: APB read latency %0d to %0d clocks over %0d reads (target %0d)",
             latency_min, latency_max, apb_reads, APB_LATENCY);
    checks.check_count++;
    if (u_apb.error_count != 0 || u_sender.errors() != 0) begin
      checks.report_error("the BFMs counted protocol errors");
    end
    checks.finish_test();
  end

  /* verilator lint_on UNUSEDSIGNAL */

endmodule
