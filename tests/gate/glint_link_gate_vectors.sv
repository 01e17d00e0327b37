// glint_link_gate_vectors: the link monitor's gate-level vectors from the
// unit bench's cycle model on the seed of +SEED, for the Verilator run: reset
// from X, a clean channel, each check's error, the timeouts of 4,096 cycles
// and their edges, clears, bad APB accesses and a reset in operation.
// +VECTORS_OUT=<file> also writes them for the netlist run in Icarus.
module glint_link_gate_vectors;
  import glint_tb_pkg::glint_rng;
  import glint_link_model_pkg::*;
  import glint_link_gate_pkg::*;

  localparam int unsigned CREDITS = LGATE_CREDITS;
  localparam int unsigned FRAME_FLITS = LGATE_FRAME_FLITS;
  localparam int unsigned SEQ_BITS = LGATE_SEQ_BITS;
  localparam int unsigned FLIT_TIMEOUT_CYCLES = LGATE_FLIT_TIMEOUT_CYCLES;
  localparam int unsigned CREDIT_TIMEOUT_CYCLES = LGATE_CREDIT_TIMEOUT_CYCLES;
  localparam bit [7:0] SEQ_MASK = 8'((32'h1 << SEQ_BITS) - 1);
  // The specification's register values at the defaults (section "Register
  // map"), typed in: ID, and CONFIG with CREDITS 4, SEQ_BITS 4, FRAME_FLITS 8.
  localparam bit [31:0] ID_VALUE = 32'h4C4D_0100;
  localparam bit [31:0] CONFIG_VALUE = 32'h0008_0404;
  localparam bit [4:0] ALL_FLAGS = 5'h1F;
  // Kind sets of the checks (the specification's section "Checks").
  localparam bit [4:0] SET_NO_CREDIT = 5'b00001;
  localparam bit [4:0] SET_OVERFLOW = 5'b00010;
  localparam bit [4:0] SET_SEQUENCE = 5'b00100;
  localparam bit [4:0] SET_FLIT_TIMEOUT = 5'b01000;
  localparam bit [4:0] SET_CREDIT_TIMEOUT = 5'b10000;
  localparam bit [4:0] MASK_NO_CREDIT_OFF = ALL_FLAGS & ~SET_NO_CREDIT;
  localparam bit [7:0] FIRST_UNMAPPED = 8'h48;
  localparam bit [7:0] TOP_ADDRESS = 8'hFC;
  localparam int unsigned FIRST_UNMAPPED_WORD = 18;
  localparam int unsigned LAST_WORD = 63;
  localparam int unsigned FIRST_RESET_MIN = 3;
  localparam int unsigned FIRST_RESET_MAX = 6;
  localparam int unsigned RESET_MIN = 2;
  localparam int unsigned RESET_MAX = 4;
  // The clean channel: a flit at most every CLEAN_GAP_MAX + 1 cycles while
  // credits are held, each credit due 1 to CLEAN_DELAY_MAX cycles after its
  // flit and withheld in bursts of up to CLEAN_HOLD_MAX cycles.
  localparam int unsigned CLEAN_CYCLES = 3000;
  localparam int unsigned CLEAN_GAP_MAX = 4;
  localparam int unsigned CLEAN_DELAY_MAX = 10;
  localparam int unsigned CLEAN_HOLD_PERCENT = 35;
  localparam int unsigned CLEAN_HOLD_MAX = 24;
  localparam int unsigned DRAIN_DELAY_MAX = 3;
  localparam int unsigned ERROR_GAP_MAX = 2;
  localparam int unsigned ERROR_DELAY_MAX = 6;
  localparam int unsigned ERROR_HOLD_PERCENT = 20;
  localparam int unsigned ERROR_HOLD_MAX = 8;
  // The withholding must stall the sender and hold due credits this often.
  localparam int unsigned MIN_STALL_CYCLES = 50;
  localparam int unsigned MIN_WITHHELD_CYCLES = 200;
  localparam int unsigned FLIT_RUN = 3;
  // Background reads: the chance of a read in a cycle with the bus idle, and
  // of a transfer starting right after an access cycle.
  localparam int unsigned BACKGROUND_PERCENT = 4;
  localparam int unsigned BACK_TO_BACK_PERCENT = 30;
  localparam int unsigned RESYNC_FRAMES = 3;
  // Watched after the last timeout: a stretch counts once however long.
  localparam int unsigned TIMEOUT_WATCH_CYCLES = 64;
  localparam int unsigned TIMEOUT_GAP_MAX = 3;
  // Background reads stop this long before a transfer timed to a cycle.
  localparam int unsigned CLEAR_LEAD_CYCLES = 20;
  localparam int unsigned AFTER_RESET_CYCLES = 400;
  // A wait for a condition of the channel that does not end is a bug here.
  localparam int unsigned WAIT_LIMIT = 2000;
  localparam int unsigned EXPECTED_ALARM_RISES = 4;
  localparam int unsigned EXPECTED_ALARM_FALLS = 4;
  localparam longint unsigned NEVER_CYCLE = 64'hFFFF_FFFF_FFFF_FFFF;

  typedef struct {
    bit        write;
    bit [7:0]  addr;
    bit [31:0] data;
    // a transfer whose answer the vectors check against the expectation
    // written here from the specification
    bit        check;
    bit        expect_error;
    // the expected data is the setup cycle's number (a read of CYCLE)
    bit        expect_cycle;
    bit [31:0] expect_data;
    string     what;
  } transfer_t;

  typedef struct {
    longint unsigned at;
    bit [4:0]        causes;
  } cause_t;

  logic            [LGATE_WORD_BITS-1:0] vector_mem          [LGATE_WORDS];
  logic                                  loaded;

  glint_link_model                       model;
  glint_rng                              rng;
  int unsigned                           num_cycles;
  int unsigned                           phase;
  bit                                    in_reset;
  bit                                    prev_alarm;

  // The channel as its own wires made it, in the cycle now running: the
  // credits the sender holds (the specification's H), the send and due
  // cycles of the outstanding flits, the frame position, the next sequence
  // number and the idle-with-credit stretch so far.
  bit                                    sender_on;
  bit                                    receiver_on;
  int unsigned                           gap_max;
  int unsigned                           delay_min;
  int unsigned                           delay_max;
  int unsigned                           hold_percent;
  int unsigned                           hold_max;
  int unsigned                           held;
  longint unsigned                       stamp_q             [          $];
  longint unsigned                       due_q               [          $];
  longint unsigned                       run_cycle;
  int unsigned                           position;
  bit              [                7:0] next_seq;
  longint unsigned                       idle_run;
  int unsigned                           gap_left;
  bit                                    hold_now;
  int unsigned                           hold_left;
  // added to the number of the next header sent, once
  bit              [                7:0] seq_offset;
  longint unsigned                       skip_at;
  // flits, headers and credits since reset or the latest counter clear, and
  // the flits since reset (the specification's flit number)
  int unsigned                           flits_counted;
  int unsigned                           headers_counted;
  int unsigned                           credits_counted;
  int unsigned                           flit_number;
  int unsigned                           stall_cycles;
  int unsigned                           withheld_cycles;
  int unsigned                           flits_in_row;
  int unsigned                           flit_runs;

  // The APB master: queued transfers, one setup and one access cycle each.
  transfer_t                             apb_q               [          $];
  transfer_t                             current;
  bit                                    access_next;
  bit                                    last_access;
  longint unsigned                       last_setup_at;
  bit                                    background_on;

  // Since the latest mark(): the model's cause cycles and alarm_o's edges.
  cause_t                                cause_log           [          $];
  // the model's view of the latest cycle
  lm_step_t                              last_seen;
  longint unsigned                       alarm_rise_q        [          $];
  longint unsigned                       alarm_fall_q        [          $];
  // What the vectors hold at the ports.
  int unsigned                           reads;
  int unsigned                           slverrs;
  int unsigned                           expected_slverrs;
  int unsigned                           checked_transfers;
  int unsigned                           alarm_rises;
  int unsigned                           alarm_falls;
  int unsigned                           resets_in_operation;

  function automatic void die(input string message);
    $display("TEST FAILED");
    $fatal(1, "glint_link_gate_vectors: %s", message);
  endfunction

  function automatic bit [31:0] credit_model_value(input int unsigned holds,
                                                   input int unsigned outstanding);
    if (holds > CREDITS || outstanding > CREDITS)
      die($sformatf("CREDIT_MODEL of %0d held and %0d outstanding", holds, outstanding));
    return {19'h0, 5'(outstanding), 3'h0, 5'(holds)};
  endfunction

  function automatic bit [31:0] capture_info_value(input bit [4:0] kind_set, input bit [2:0] kind,
                                                   input bit [7:0] data);
    return {1'b1, 10'h0, kind_set, 5'h0, kind, data};
  endfunction

  function automatic bit chance(input int unsigned percent);
    return rng.range(0, 99) < percent;
  endfunction

  function automatic void channel_reset();
    held = CREDITS;
    stamp_q.delete();
    due_q.delete();
    run_cycle = 0;
    position = 0;
    next_seq = 8'(rng.next()) & SEQ_MASK;
    idle_run = 0;
    gap_left = 0;
    hold_now = 1'b0;
    hold_left = 0;
    seq_offset = 8'h00;
    flits_counted = 0;
    headers_counted = 0;
    credits_counted = 0;
    flit_number = 0;
    flits_in_row = 0;
  endfunction

  function automatic void apb_reset();
    apb_q.delete();
    access_next = 1'b0;
    last_access = 1'b0;
  endfunction

  function automatic void set_sender(input bit on, input int unsigned max_gap);
    sender_on = on;
    gap_max   = max_gap;
    gap_left  = 0;
  endfunction

  function automatic void set_receiver(input bit on, input int unsigned max_delay,
                                       input int unsigned percent, input int unsigned max_hold);
    receiver_on  = on;
    delay_min    = 1;
    delay_max    = max_delay;
    hold_percent = percent;
    hold_max     = max_hold;
    hold_left    = 0;
  endfunction

  // A flit's byte: random, a header's low bits the next sequence number.
  function automatic bit [7:0] flit_data();
    bit [7:0] value;
    value = 8'(rng.next());
    if (position == 0) value = (value & ~SEQ_MASK) | ((next_seq + seq_offset) & SEQ_MASK);
    return value;
  endfunction

  // The clean pair's wires of this cycle: a flit with a credit held once
  // the gap has run out, at the latest in the cycle that would be the
  // stretch's FLIT_TIMEOUT_CYCLES-th idle one; the oldest credit once due
  // and not withheld, at the latest in its flit's deadline cycle.
  function automatic void policy_wires(output bit valid, output bit [7:0] data, output bit credit);
    valid = sender_on && held > 0 &&
        (gap_left == 0 || idle_run + 1 >= longint'(FLIT_TIMEOUT_CYCLES));
    if (sender_on && held > 0 && !valid) gap_left--;
    if (sender_on && held == 0) stall_cycles++;
    if (hold_left == 0) begin
      hold_now  = hold_percent != 0 && chance(hold_percent);
      hold_left = rng.range(1, hold_max);
    end
    hold_left--;
    credit = 1'b0;
    if (receiver_on && stamp_q.size() != 0) begin
      if (stamp_q[0] + longint'(CREDIT_TIMEOUT_CYCLES) <= run_cycle) credit = 1'b1;
      else if (due_q[0] <= run_cycle) begin
        if (hold_now) withheld_cycles++;
        else credit = 1'b1;
      end
    end
    // the data wire is garbage while valid is low
    data = valid ? flit_data() : 8'(rng.next());
    if (valid) gap_left = rng.range(0, gap_max);
  endfunction

  // The APB wires of this cycle from the queue; PADDR, PWRITE and PWDATA
  // are garbage while PSEL is low.
  function automatic void apb_wires(output bit psel, output bit penable, output bit pwrite,
                                    output bit [7:0] paddr, output bit [31:0] pwdata,
                                    output bit check_access);
    check_access = 1'b0;
    if (access_next) begin
      psel = 1'b1;
      penable = 1'b1;
      pwrite = current.write;
      paddr = current.addr;
      pwdata = current.data;
      access_next = 1'b0;
      last_access = 1'b1;
      check_access = current.check;
    end else if (apb_q.size() != 0 && (!last_access || chance(BACK_TO_BACK_PERCENT))) begin
      current = apb_q.pop_front();
      if (current.expect_cycle) current.expect_data = run_cycle[31:0];
      psel = 1'b1;
      penable = 1'b0;
      pwrite = current.write;
      paddr = current.addr;
      pwdata = current.data;
      access_next = 1'b1;
      last_access = 1'b0;
      last_setup_at = run_cycle;
    end else begin
      psel = 1'b0;
      penable = 1'b0;
      pwrite = rng.next() % 2 == 1;
      paddr = 8'(rng.next());
      pwdata = rng.next();
      last_access = 1'b0;
    end
  endfunction

  // The channel of the next cycle from the wires of this one, as the
  // specification's section "Checks" counts them.
  function automatic void channel_advance(input bit valid, input bit [7:0] data, input bit credit);
    bit taken;
    bit returned;
    taken = valid && held > 0;
    returned = credit && held < CREDITS;
    if (returned) begin
      void'(stamp_q.pop_front());
      void'(due_q.pop_front());
    end
    if (taken) begin
      stamp_q.push_back(run_cycle);
      due_q.push_back(run_cycle + longint'(rng.range(delay_min, delay_max)));
    end
    if (valid && position == 0) begin
      if (seq_offset != 0) begin
        skip_at = run_cycle;
        seq_offset = 8'h00;
      end
      next_seq = (data + 8'h1) & SEQ_MASK;
      headers_counted++;
    end
    idle_run = (held > 0 && !valid) ? idle_run + 1 : 0;
    held = held - int'(taken) + int'(returned);
    if (valid) begin
      position = (position + 1) % FRAME_FLITS;
      flits_counted++;
      flit_number++;
    end
    if (credit) credits_counted++;
    flits_in_row = taken ? flits_in_row + 1 : 0;
    if (flits_in_row == FLIT_RUN) flit_runs++;
    run_cycle++;
  endfunction

  // One cycle: the inputs applied in it, the outputs the model expects in
  // it, and the clock edge that ends it.
  function automatic void emit(input bit rst_n, input bit inputs_x, input bit valid_in,
                               input bit [7:0] data_in, input bit credit_in);
    logic       [LGATE_WORD_BITS-1:0] word;
    lm_inputs_t                       in;
    lm_step_t                         seen;
    bit                               valid;
    bit         [                7:0] data;
    bit                               credit;
    bit                               psel;
    bit                               penable;
    bit                               pwrite;
    bit         [                7:0] paddr;
    bit         [               31:0] pwdata;
    bit                               check_access;
    bit         [               31:0] want_data;
    if (num_cycles == LGATE_MAX_CYCLES) die($sformatf("more than %0d cycles", LGATE_MAX_CYCLES));
    if (inputs_x && rst_n) die("unknown inputs outside reset");
    if (phase > LGATE_PH_LAST) die($sformatf("no phase %0d", phase));
    valid = valid_in;
    data = data_in;
    credit = credit_in;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 8'h00;
    pwdata = 32'h0;
    check_access = 1'b0;
    if (!rst_n) begin
      // the monitor and the channel reset together; a transfer is lost
      if (!in_reset) resets_in_operation++;
      in_reset = 1'b1;
      model.reset();
      channel_reset();
      apb_reset();
      valid  = 1'b0;
      data   = 8'h00;
      credit = 1'b0;
    end else begin
      in_reset = 1'b0;
      apb_wires(psel, penable, pwrite, paddr, pwdata, check_access);
    end
    word = '0;
    word[LGATE_RST_N] = rst_n;
    if (inputs_x) begin
      word[LGATE_INPUTS_X] = 1'b1;
    end else begin
      word[LGATE_CH_VALID] = valid;
      word[LGATE_CH_DATA+:8] = data;
      word[LGATE_CH_CREDIT] = credit;
      word[LGATE_PSEL] = psel;
      word[LGATE_PENABLE] = penable;
      word[LGATE_PWRITE] = pwrite;
      word[LGATE_PADDR+:8] = paddr;
      word[LGATE_PWDATA+:32] = pwdata;
    end
    word[LGATE_ALARM] = model.alarm;
    word[LGATE_PREADY] = model.pready;
    word[LGATE_PSLVERR] = model.pslverr;
    word[LGATE_PRDATA+:32] = model.prdata;
    word[LGATE_PHASE+:4] = 4'(phase);
    vector_mem[LGATE_HEADER_WORDS+num_cycles] = word;
    if (model.pready && !model.pslverr && !pwrite) reads++;
    if (model.pready && model.pslverr) slverrs++;
    if (model.alarm && !prev_alarm) begin
      alarm_rises++;
      alarm_rise_q.push_back(run_cycle);
    end
    if (!model.alarm && prev_alarm) begin
      alarm_falls++;
      alarm_fall_q.push_back(run_cycle);
    end
    prev_alarm = model.alarm;
    if (rst_n) begin
      if (check_access) begin
        // the access cycle of a checked transfer: the model's answer against
        // the expectation written from the specification
        want_data = (current.write || current.expect_error) ? 32'h0 : current.expect_data;
        checked_transfers++;
        if (!model.pready || model.pslverr != current.expect_error || model.prdata != want_data)
          die($sformatf(
              "%s: the model answers PREADY %b PSLVERR %b PRDATA %08h in cycle %0d, the specification gives PSLVERR %b PRDATA %08h",
              current.what,
              model.pready,
              model.pslverr,
              model.prdata,
              run_cycle,
              current.expect_error,
              want_data
              ));
      end
      // a counter clear acts at the end of its setup cycle, and an event of
      // that cycle counts after it
      if (psel && !penable && pwrite && paddr == LM_REG_CLEAR && pwdata[LM_CLEAR_COUNTERS]) begin
        flits_counted   = 0;
        headers_counted = 0;
        credits_counted = 0;
      end
      in.valid = valid;
      in.data = data;
      in.credit = credit;
      in.psel = psel;
      in.penable = penable;
      in.pwrite = pwrite;
      in.paddr = paddr;
      in.pwdata = pwdata;
      seen = model.step(in);
      last_seen = seen;
      if (seen.causes != '0) cause_log.push_back(cause_t'{at: run_cycle, causes: seen.causes});
      channel_advance(valid, data, credit);
    end
    num_cycles++;
  endfunction

  function automatic void reset_cycles(input int unsigned cycles, input bit inputs_x);
    repeat (cycles) emit(1'b0, inputs_x, 1'b0, 8'h00, 1'b0);
  endfunction

  // Cycles of the clean pair's policy, with background reads if on.
  function automatic void run_channel(input int unsigned cycles);
    bit       valid;
    bit [7:0] data;
    bit       credit;
    repeat (cycles) begin
      if (background_on && apb_q.size() == 0 && !access_next && chance(BACKGROUND_PERCENT))
        read_any(8'(4 * rng.range(0, LM_NUM_REGS - 1)));
      policy_wires(valid, data, credit);
      emit(1'b1, 1'b0, valid, data, credit);
    end
  endfunction

  // One cycle with the channel's wires given.
  function automatic void force_cycle(input bit valid, input bit [7:0] data, input bit credit);
    emit(1'b1, 1'b0, valid, data, credit);
  endfunction

  function automatic void queue_transfer(input bit write, input bit [7:0] addr,
                                         input bit [31:0] data, input bit check,
                                         input bit expect_error, input bit expect_cycle,
                                         input bit [31:0] expect_data, input string what);
    transfer_t transfer;
    transfer.write = write;
    transfer.addr = addr;
    // a read's PWDATA is garbage the slave must ignore
    transfer.data = write ? data : rng.next();
    transfer.check = check;
    transfer.expect_error = expect_error;
    transfer.expect_cycle = expect_cycle;
    transfer.expect_data = expect_data;
    transfer.what = what;
    if (check && expect_error) expected_slverrs++;
    apb_q.push_back(transfer);
  endfunction

  function automatic void read_any(input bit [7:0] addr);
    queue_transfer(1'b0, addr, 32'h0, 1'b0, 1'b0, 1'b0, 32'h0, "");
  endfunction

  function automatic void read_expect(input bit [7:0] addr, input bit [31:0] value,
                                      input string what);
    queue_transfer(1'b0, addr, 32'h0, 1'b1, 1'b0, 1'b0, value, $sformatf(
                   "%s: read of %s", what, lm_reg_name(addr)));
  endfunction

  function automatic void read_expect_cycle(input string what);
    queue_transfer(1'b0, LM_REG_CYCLE, 32'h0, 1'b1, 1'b0, 1'b1, 32'h0, $sformatf(
                   "%s: read of CYCLE", what));
  endfunction

  function automatic void read_expect_error(input bit [7:0] addr, input string what);
    queue_transfer(1'b0, addr, 32'h0, 1'b1, 1'b1, 1'b0, 32'h0, $sformatf(
                   "%s: read of %02h", what, addr));
  endfunction

  function automatic void write_expect(input bit [7:0] addr, input bit [31:0] data,
                                       input bit expect_error, input string what);
    queue_transfer(1'b1, addr, data, 1'b1, expect_error, 1'b0, 32'h0, $sformatf(
                   "%s: write of %08h to %02h", what, data, addr));
  endfunction

  // Runs the channel until every queued transfer has had its access cycle.
  function automatic void finish_transfers();
    int unsigned waited;
    waited = 0;
    while (apb_q.size() != 0 || access_next) begin
      run_channel(1);
      waited++;
      if (waited > WAIT_LIMIT) die("the queued transfers never finished");
    end
  endfunction

  // The sender stops, the receiver returns every outstanding credit soon.
  function automatic void drain();
    int unsigned waited;
    sender_on = 1'b0;
    set_receiver(1'b1, DRAIN_DELAY_MAX, 0, 1);
    waited = 0;
    while (stamp_q.size() != 0) begin
      run_channel(1);
      waited++;
      if (waited > WAIT_LIMIT) die("the drain never ended");
    end
  endfunction

  function automatic void mark();
    cause_log.delete();
    alarm_rise_q.delete();
    alarm_fall_q.delete();
  endfunction

  function automatic string causes_text(input cause_t causes[$]);
    string text;
    text = "";
    foreach (causes[index]) begin
      text = {text, $sformatf(" %0d:%05b", causes[index].at, causes[index].causes)};
    end
    return text == "" ? " none" : text;
  endfunction

  function automatic string cycles_text(input longint unsigned cycles[$]);
    string text;
    text = "";
    foreach (cycles[index]) text = {text, $sformatf(" %0d", cycles[index])};
    return text == "" ? " none" : text;
  endfunction

  // The model's cause cycles and alarm_o edges since mark() against the
  // cycles the specification gives, computed here.
  function automatic void expect_events(input string what, input cause_t causes[$],
                                        input longint unsigned rises[$],
                                        input longint unsigned falls[$]);
    if (causes_text(cause_log) != causes_text(causes))
      die($sformatf(
          "%s: the model's causes (cycle:set)%s, the specification gives%s",
          what,
          causes_text(
              cause_log
          ),
          causes_text(
              causes
          )
          ));
    if (cycles_text(
            alarm_rise_q
        ) != cycles_text(
            rises
        ) || cycles_text(
            alarm_fall_q
        ) != cycles_text(
            falls
        ))
      die($sformatf(
          "%s: alarm_o rises in%s and falls in%s, the specification gives%s and%s",
          what,
          cycles_text(
              alarm_rise_q
          ),
          cycles_text(
              alarm_fall_q
          ),
          cycles_text(
              rises
          ),
          cycles_text(
              falls
          )
          ));
  endfunction

  function automatic void expect_quiet(input string what);
    cause_t          no_causes[$];
    longint unsigned no_cycles[$];
    expect_events(what, no_causes, no_cycles, no_cycles);
  endfunction

  // Waits in clean-pair cycles for the channel to be mid-frame with flits
  // outstanding and then starts a read: the reset that follows cuts it in
  // its access cycle.
  function automatic void start_read_mid_frame();
    int unsigned waited;
    waited = 0;
    forever begin
      while (!(position != 0 && stamp_q.size() != 0 && apb_q.size() == 0 && !access_next)) begin
        run_channel(1);
        waited++;
        if (waited > WAIT_LIMIT) die("the channel was never mid-frame with flits outstanding");
      end
      read_any(8'(4 * rng.range(0, LM_NUM_REGS - 1)));
      while (!access_next) run_channel(1);
      if (position != 0 && stamp_q.size() != 0) return;
      finish_transfers();
    end
  endfunction

  initial begin : generate_vectors
    int unsigned            seed;
    string                  out_path;
    cause_t                 causes             [$];
    cause_t                 no_causes          [$];
    longint unsigned        rises              [$];
    longint unsigned        falls              [$];
    longint unsigned        no_cycles          [$];
    longint unsigned        cause_at;
    longint unsigned        second_at;
    longint unsigned        sent_q             [$];
    longint unsigned        flit_timeout_at;
    longint unsigned        setup_at;
    bit              [ 7:0] cause_byte;
    bit              [31:0] first_capture;
    longint unsigned        first_capture_at;
    bit              [15:0] first_capture_flit;
    int unsigned            headers_before;
    int unsigned            flit_timeout_index;
    int unsigned            waited;
    loaded = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    foreach (vector_mem[index]) vector_mem[index] = '0;
    rng = new(seed);
    model = new(CREDITS, FRAME_FLITS, SEQ_BITS, FLIT_TIMEOUT_CYCLES, CREDIT_TIMEOUT_CYCLES);
    num_cycles = 0;
    in_reset = 1'b1;
    prev_alarm = 1'b0;
    reads = 0;
    slverrs = 0;
    expected_slverrs = 0;
    checked_transfers = 0;
    alarm_rises = 0;
    alarm_falls = 0;
    resets_in_operation = 0;
    stall_cycles = 0;
    withheld_cycles = 0;
    flit_runs = 0;
    last_setup_at = 0;
    skip_at = NEVER_CYCLE;
    background_on = 1'b0;
    set_sender(1'b0, 0);
    set_receiver(1'b0, 1, 0, 1);
    channel_reset();
    apb_reset();

    // From X: reset from time 0, every other input unknown.
    phase = LGATE_PH_RESET;
    reset_cycles(rng.range(FIRST_RESET_MIN, FIRST_RESET_MAX), 1'b1);

    // Every register after reset, the channel silent.
    phase = LGATE_PH_RESET_VALUES;
    mark();
    read_expect(LM_REG_ID, ID_VALUE, "reset");
    read_expect(LM_REG_CONFIG, CONFIG_VALUE, "reset");
    read_expect(LM_REG_FLAGS, 32'h0, "reset");
    read_expect(LM_REG_MASK, 32'(ALL_FLAGS), "reset");
    read_expect(LM_REG_CLEAR, 32'h0, "reset");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(CREDITS, 0), "reset");
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      read_expect(lm_error_reg(kind), 32'h0, "reset");
    end
    read_expect(LM_REG_FLIT_COUNT, 32'h0, "reset");
    read_expect(LM_REG_FRAME_COUNT, 32'h0, "reset");
    read_expect(LM_REG_CREDIT_COUNT, 32'h0, "reset");
    read_expect(LM_REG_CAPTURE_INFO, 32'h0, "reset");
    read_expect(LM_REG_CAPTURE_CYCLE, 32'h0, "reset");
    read_expect(LM_REG_CAPTURE_FLIT, 32'h0, "reset");
    read_expect_cycle("reset");
    finish_transfers();
    expect_quiet("reset values");

    // The clean pair: random gaps, random credit delays with bursts of
    // withholding, random reads; nothing may flag.
    phase = LGATE_PH_CLEAN;
    mark();
    set_sender(1'b1, CLEAN_GAP_MAX);
    set_receiver(1'b1, CLEAN_DELAY_MAX, CLEAN_HOLD_PERCENT, CLEAN_HOLD_MAX);
    background_on = 1'b1;
    run_channel(CLEAN_CYCLES);
    background_on = 1'b0;
    drain();
    finish_transfers();
    read_expect(LM_REG_FLAGS, 32'h0, "clean");
    read_expect(LM_REG_FLIT_COUNT, flits_counted, "clean");
    read_expect(LM_REG_FRAME_COUNT, headers_counted, "clean");
    read_expect(LM_REG_CREDIT_COUNT, credits_counted, "clean");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(CREDITS, 0), "clean");
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      read_expect(lm_error_reg(kind), 32'h0, "clean");
    end
    read_expect(LM_REG_CAPTURE_INFO, 32'h0, "clean");
    finish_transfers();
    expect_quiet("clean channel");
    if (stall_cycles < MIN_STALL_CYCLES || withheld_cycles < MIN_WITHHELD_CYCLES || flit_runs == 0)
      die($sformatf(
          "the clean channel stalled the sender %0d cycles, withheld %0d due credit cycles, ran %0d flits in a row %0d times",
          stall_cycles,
          withheld_cycles,
          FLIT_RUN,
          flit_runs
          ));
    $display(
        "glint_link_gate_vectors: clean channel, %0d flits, %0d headers, %0d credits, sender stalled %0d cycles, due credits withheld %0d cycles",
        flits_counted, headers_counted, credits_counted, stall_cycles, withheld_cycles);

    // NO_CREDIT masked: the sender spends every credit, none comes back, and
    // one more flit goes; the flag and the capture but no alarm until the
    // mask is opened, then a W1C drops it.
    phase = LGATE_PH_NO_CREDIT;
    mark();
    write_expect(LM_REG_MASK, 32'hFFFF_FFE0 | 32'(MASK_NO_CREDIT_OFF), 1'b0, "mask NO_CREDIT");
    read_expect(LM_REG_MASK, 32'(MASK_NO_CREDIT_OFF), "mask NO_CREDIT");
    finish_transfers();
    set_sender(1'b1, ERROR_GAP_MAX);
    receiver_on = 1'b0;
    waited = 0;
    while (held != 0) begin
      run_channel(1);
      waited++;
      if (waited > WAIT_LIMIT) die("the sender never spent its credits");
    end
    sender_on = 1'b0;
    run_channel(rng.range(0, 5));
    cause_at = run_cycle;
    cause_byte = flit_data();
    first_capture_flit = 16'(flit_number);
    force_cycle(1'b1, cause_byte, 1'b0);
    run_channel(rng.range(2, 6));
    first_capture = capture_info_value(SET_NO_CREDIT, 3'(LM_NO_CREDIT), cause_byte);
    first_capture_at = cause_at;
    read_expect(LM_REG_FLAGS, 32'(SET_NO_CREDIT), "no credit");
    read_expect(LM_REG_ERR_NO_CREDIT, 32'h1, "no credit");
    read_expect(LM_REG_CAPTURE_INFO, first_capture, "no credit");
    read_expect(LM_REG_CAPTURE_CYCLE, first_capture_at[31:0], "no credit");
    read_expect(LM_REG_CAPTURE_FLIT, {16'h0, first_capture_flit}, "no credit");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(0, CREDITS), "no credit");
    finish_transfers();
    causes.delete();
    causes.push_back(cause_t'{at: cause_at, causes: SET_NO_CREDIT});
    expect_events("masked NO_CREDIT", causes, no_cycles, no_cycles);
    write_expect(LM_REG_MASK, 32'(ALL_FLAGS), 1'b0, "unmask");
    finish_transfers();
    setup_at = last_setup_at;
    rises.delete();
    rises.push_back(setup_at + 1);
    write_expect(LM_REG_FLAGS, 32'(SET_NO_CREDIT), 1'b0, "W1C NO_CREDIT");
    finish_transfers();
    falls.delete();
    falls.push_back(last_setup_at + 1);
    run_channel(2);
    read_expect(LM_REG_FLAGS, 32'h0, "W1C NO_CREDIT");
    finish_transfers();
    expect_events("NO_CREDIT unmasked and cleared", causes, rises, falls);
    drain();

    // CREDIT_OVERFLOW: a credit with every credit home, then another beside
    // a flit (which takes its own credit); the alarm rises with the first.
    phase = LGATE_PH_OVERFLOW;
    mark();
    receiver_on = 1'b0;
    run_channel(rng.range(1, 4));
    cause_at = run_cycle;
    force_cycle(1'b0, 8'(rng.next()), 1'b1);
    run_channel(rng.range(1, 4));
    second_at = run_cycle;
    force_cycle(1'b1, flit_data(), 1'b1);
    run_channel(rng.range(2, 4));
    read_expect(LM_REG_FLAGS, 32'(SET_OVERFLOW), "overflow");
    read_expect(LM_REG_ERR_OVERFLOW, 32'h2, "overflow");
    read_expect(LM_REG_CREDIT_COUNT, credits_counted, "overflow");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(CREDITS - 1, 1), "overflow");
    // the capture holds the first error
    read_expect(LM_REG_CAPTURE_INFO, first_capture, "overflow");
    read_expect(LM_REG_CAPTURE_CYCLE, first_capture_at[31:0], "overflow");
    finish_transfers();
    causes.delete();
    causes.push_back(cause_t'{at: cause_at, causes: SET_OVERFLOW});
    causes.push_back(cause_t'{at: second_at, causes: SET_OVERFLOW});
    rises.delete();
    rises.push_back(cause_at + 1);
    expect_events("CREDIT_OVERFLOW", causes, rises, no_cycles);
    drain();

    // SEQUENCE: one header of the clean pair skips numbers; the frames after
    // it are checked against the new numbering.
    phase = LGATE_PH_SEQUENCE;
    mark();
    set_sender(1'b1, ERROR_GAP_MAX);
    set_receiver(1'b1, ERROR_DELAY_MAX, ERROR_HOLD_PERCENT, ERROR_HOLD_MAX);
    seq_offset = 8'(rng.range(1, int'(SEQ_MASK)));
    waited = 0;
    while (seq_offset != 0) begin
      run_channel(1);
      waited++;
      if (waited > WAIT_LIMIT) die("the skipped header never went out");
    end
    headers_before = headers_counted;
    waited = 0;
    while (headers_counted < headers_before + RESYNC_FRAMES) begin
      run_channel(1);
      waited++;
      if (waited > WAIT_LIMIT) die("the frames after the skip never went out");
    end
    drain();
    read_expect(LM_REG_FLAGS, 32'(SET_OVERFLOW | SET_SEQUENCE), "sequence");
    read_expect(LM_REG_ERR_SEQUENCE, 32'h1, "sequence");
    read_expect(LM_REG_FRAME_COUNT, headers_counted, "sequence");
    read_expect(LM_REG_FLIT_COUNT, flits_counted, "sequence");
    read_expect(LM_REG_CAPTURE_INFO, first_capture, "sequence");
    finish_transfers();
    causes.delete();
    causes.push_back(cause_t'{at: skip_at, causes: SET_SEQUENCE});
    expect_events("SEQUENCE", causes, no_cycles, no_cycles);

    // CLEAR of the counters and the capture (unused bits set as well), which
    // leaves FLAGS and CYCLE alone; then W1C of every flag.
    phase = LGATE_PH_CLEARS;
    mark();
    write_expect(LM_REG_CLEAR, {30'(rng.next()), 2'b11}, 1'b0, "clear");
    finish_transfers();
    if (flits_counted != 0 || headers_counted != 0 || credits_counted != 0)
      die("the channel moved during the clear");
    read_expect(LM_REG_FLIT_COUNT, 32'h0, "clear");
    read_expect(LM_REG_FRAME_COUNT, 32'h0, "clear");
    read_expect(LM_REG_CREDIT_COUNT, 32'h0, "clear");
    for (int unsigned kind = 0; kind < LM_NUM_CHECKS; kind++) begin
      read_expect(lm_error_reg(kind), 32'h0, "clear");
    end
    read_expect(LM_REG_CAPTURE_INFO, 32'h0, "clear");
    read_expect(LM_REG_CAPTURE_CYCLE, 32'h0, "clear");
    read_expect(LM_REG_CAPTURE_FLIT, 32'h0, "clear");
    read_expect(LM_REG_CLEAR, 32'h0, "clear");
    read_expect(LM_REG_FLAGS, 32'(SET_OVERFLOW | SET_SEQUENCE), "clear");
    read_expect_cycle("clear");
    finish_transfers();
    write_expect(LM_REG_FLAGS, 32'(ALL_FLAGS), 1'b0, "W1C all");
    finish_transfers();
    falls.delete();
    falls.push_back(last_setup_at + 1);
    run_channel(2);
    read_expect(LM_REG_FLAGS, 32'h0, "W1C all");
    finish_transfers();
    expect_events("clears", no_causes, no_cycles, falls);

    // Credit timeouts at the default 4,096 cycles: CREDITS flits a few
    // cycles apart. The oldest one's credit comes back in its deadline cycle
    // s + CREDIT_TIMEOUT_CYCLES itself, in time; the others' never do, and
    // each times out in its own cycle, behind the oldest. The late credits
    // then take the flits off without an error.
    phase = LGATE_PH_TIMEOUTS;
    mark();
    receiver_on = 1'b0;
    run_channel(rng.range(1, 8));
    sent_q.delete();
    for (int unsigned flit = 0; flit < CREDITS; flit++) begin
      if (flit != 0) run_channel(rng.range(0, TIMEOUT_GAP_MAX));
      sent_q.push_back(run_cycle);
      force_cycle(1'b1, flit_data(), 1'b0);
    end
    causes.delete();
    foreach (sent_q[index]) begin
      if (index != 0)
        causes.push_back(cause_t
'{at: sent_q[index] + longint'(CREDIT_TIMEOUT_CYCLES), causes: SET_CREDIT_TIMEOUT});
    end
    first_capture_at = causes[0].at;
    background_on = 1'b1;
    while (run_cycle < sent_q[0] + longint'(CREDIT_TIMEOUT_CYCLES)) run_channel(1);
    force_cycle(1'b0, 8'(rng.next()), 1'b1);
    if (!last_seen.credit_at_deadline) die("the oldest credit missed its deadline cycle");
    while (run_cycle <= causes[CREDITS-2].at + longint'(TIMEOUT_WATCH_CYCLES)) run_channel(1);
    background_on = 1'b0;
    finish_transfers();
    read_expect(LM_REG_FLAGS, 32'(SET_CREDIT_TIMEOUT), "credit timeouts");
    read_expect(LM_REG_ERR_CREDIT_TIMEOUT, CREDITS - 1, "credit timeouts");
    read_expect(LM_REG_ERR_FLIT_TIMEOUT, 32'h0, "credit timeouts");
    read_expect(LM_REG_CAPTURE_INFO, capture_info_value(
                SET_CREDIT_TIMEOUT, 3'(LM_CREDIT_TIMEOUT), 8'h00), "credit timeouts");
    read_expect(LM_REG_CAPTURE_CYCLE, first_capture_at[31:0], "credit timeouts");
    read_expect(LM_REG_CAPTURE_FLIT, {16'h0, 16'(flit_number)}, "credit timeouts");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(1, CREDITS - 1), "credit timeouts");
    read_expect(LM_REG_FLIT_COUNT, CREDITS, "credit timeouts");
    finish_transfers();
    drain();
    rises.delete();
    rises.push_back(first_capture_at + 1);
    expect_events("credit timeouts", causes, rises, no_cycles);
    $display("glint_link_gate_vectors: flits in cycle %0d and after, credit timeouts in cycles%s",
             sent_q[0], causes_text(causes));
    // The stretch that began with the oldest credit's return ends with a
    // flit in its FLIT_TIMEOUT_CYCLES-th cycle: no error.
    mark();
    background_on = 1'b1;
    while (idle_run + 1 < longint'(FLIT_TIMEOUT_CYCLES)) run_channel(1);
    background_on = 1'b0;
    cause_at = run_cycle;
    force_cycle(1'b1, flit_data(), 1'b0);
    if (!last_seen.flit_one_short) die("the flit missed the stretch's last cycle");
    drain();
    finish_transfers();
    expect_quiet("a flit one cycle short of the flit timeout");
    $display("glint_link_gate_vectors: a flit in cycle %0d, one short of the flit timeout",
             cause_at);
    // W1C of the flag, and a clear of the capture alone.
    mark();
    write_expect(LM_REG_FLAGS, 32'(ALL_FLAGS), 1'b0, "W1C all");
    finish_transfers();
    falls.delete();
    falls.push_back(last_setup_at + 1);
    write_expect(LM_REG_CLEAR, 32'h1 << LM_CLEAR_CAPTURE, 1'b0, "clear the capture");
    finish_transfers();
    read_expect(LM_REG_CAPTURE_INFO, 32'h0, "capture clear");
    read_expect(LM_REG_CAPTURE_CYCLE, 32'h0, "capture clear");
    read_expect(LM_REG_ERR_CREDIT_TIMEOUT, CREDITS - 1, "capture clear");
    read_expect(LM_REG_FLAGS, 32'h0, "capture clear");
    finish_transfers();
    expect_events("W1C and capture clear", no_causes, no_cycles, falls);

    // Both timeouts: CREDITS - 1 flits a few cycles apart whose credits never
    // come back, then silence with one credit held. Each credit times out in
    // s + CREDIT_TIMEOUT_CYCLES; the stretch starts after the last flit and
    // times out in its FLIT_TIMEOUT_CYCLES-th cycle, once: at the defaults
    // in the cycle of the last flit's credit timeout. A capture clear whose
    // setup cycle is that cycle leaves the capture holding it, with the lower
    // kind, FLIT_TIMEOUT, named.
    mark();
    receiver_on = 1'b0;
    run_channel(rng.range(1, 8));
    sent_q.delete();
    for (int unsigned flit = 0; flit + 1 < CREDITS; flit++) begin
      if (flit != 0) run_channel(rng.range(0, TIMEOUT_GAP_MAX));
      sent_q.push_back(run_cycle);
      force_cycle(1'b1, flit_data(), 1'b0);
    end
    flit_timeout_at = sent_q[CREDITS-2] + 1 + longint'(FLIT_TIMEOUT_CYCLES) - 1;
    // the credit timeouts, and the flit timeout merged in at its cycle
    causes.delete();
    foreach (sent_q[index]) begin
      causes.push_back(cause_t
'{at: sent_q[index] + longint'(CREDIT_TIMEOUT_CYCLES), causes: SET_CREDIT_TIMEOUT});
    end
    flit_timeout_index = causes.size();
    foreach (causes[index]) begin
      if (causes[index].at == flit_timeout_at) begin
        causes[index].causes = causes[index].causes | SET_FLIT_TIMEOUT;
        flit_timeout_index   = index;
      end
    end
    if (flit_timeout_index == causes.size()) begin
      foreach (causes[index]) begin
        if (causes[index].at > flit_timeout_at && flit_timeout_index == causes.size())
          flit_timeout_index = index;
      end
      causes.insert(flit_timeout_index, cause_t'{at: flit_timeout_at, causes: SET_FLIT_TIMEOUT});
    end
    // the capture clear's setup cycle: the flit timeout's cause cycle
    background_on = 1'b1;
    while (run_cycle + longint'(CLEAR_LEAD_CYCLES) < flit_timeout_at) run_channel(1);
    background_on = 1'b0;
    finish_transfers();
    while (run_cycle < flit_timeout_at) run_channel(1);
    write_expect(LM_REG_CLEAR, 32'h1 << LM_CLEAR_CAPTURE, 1'b0, "capture clear in a cause cycle");
    run_channel(1);
    if (last_setup_at != flit_timeout_at) die("the capture clear missed the flit timeout's cycle");
    background_on = 1'b1;
    while (run_cycle <= causes[causes.size()-1].at + longint'(TIMEOUT_WATCH_CYCLES)) begin
      run_channel(1);
    end
    background_on = 1'b0;
    finish_transfers();
    read_expect(LM_REG_FLAGS, 32'(SET_FLIT_TIMEOUT | SET_CREDIT_TIMEOUT), "both timeouts");
    read_expect(LM_REG_ERR_FLIT_TIMEOUT, 32'h1, "both timeouts");
    read_expect(LM_REG_ERR_CREDIT_TIMEOUT, 2 * (CREDITS - 1), "both timeouts");
    read_expect(
        LM_REG_CAPTURE_INFO, capture_info_value(
        causes[flit_timeout_index].causes, 3'(lm_lowest(causes[flit_timeout_index].causes)), 8'h00),
        "both timeouts");
    read_expect(LM_REG_CAPTURE_CYCLE, flit_timeout_at[31:0], "both timeouts");
    read_expect(LM_REG_CAPTURE_FLIT, {16'h0, 16'(flit_number)}, "both timeouts");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(1, CREDITS - 1), "both timeouts");
    read_expect(LM_REG_FLIT_COUNT, 2 * CREDITS, "both timeouts");
    finish_transfers();
    drain();
    rises.delete();
    rises.push_back(causes[0].at + 1);
    expect_events("both timeouts", causes, rises, no_cycles);
    $display("glint_link_gate_vectors: flits in cycle %0d and after, timeouts in cycles%s",
             sent_q[0], causes_text(causes));

    // Bad accesses: unmapped words, misaligned addresses, writes to
    // read-only words; each PSLVERR with PRDATA 0, and nothing changes.
    phase = LGATE_PH_BAD_ACCESS;
    mark();
    write_expect(LM_REG_FLAGS, 32'(ALL_FLAGS), 1'b0, "W1C all");
    finish_transfers();
    falls.delete();
    falls.push_back(last_setup_at + 1);
    read_expect_error(FIRST_UNMAPPED, "unmapped");
    read_expect_error(TOP_ADDRESS, "unmapped");
    read_expect_error(8'(4 * rng.range(FIRST_UNMAPPED_WORD, LAST_WORD)), "unmapped");
    write_expect(8'(4 * rng.range(FIRST_UNMAPPED_WORD, LAST_WORD)), rng.next(), 1'b1, "unmapped");
    read_expect_error(LM_REG_FLAGS + 8'h1, "misaligned");
    write_expect(LM_REG_MASK + 8'h2, 32'h0, 1'b1, "misaligned");
    write_expect(LM_REG_CLEAR + 8'h3, 32'h3, 1'b1, "misaligned");
    write_expect(LM_REG_ID, rng.next(), 1'b1, "read-only");
    write_expect(LM_REG_FLIT_COUNT, 32'h0, 1'b1, "read-only");
    write_expect(LM_REG_CYCLE, 32'h0, 1'b1, "read-only");
    read_expect(LM_REG_MASK, 32'(ALL_FLAGS), "after the bad accesses");
    read_expect(LM_REG_FLIT_COUNT, flits_counted, "after the bad accesses");
    read_expect(LM_REG_FLAGS, 32'h0, "after the bad accesses");
    read_expect(LM_REG_ID, ID_VALUE, "after the bad accesses");
    finish_transfers();
    expect_events("bad accesses", no_causes, no_cycles, falls);

    // A reset of monitor and channel mid-frame, with flits outstanding and a
    // read in its access cycle; then the clean pair again from reset.
    phase = LGATE_PH_RESET_IN_RUN;
    mark();
    set_sender(1'b1, CLEAN_GAP_MAX);
    set_receiver(1'b1, CLEAN_DELAY_MAX, CLEAN_HOLD_PERCENT, CLEAN_HOLD_MAX);
    run_channel(rng.range(20, 200));
    start_read_mid_frame();
    expect_quiet("before the reset in operation");
    reset_cycles(rng.range(RESET_MIN, RESET_MAX), 1'b0);
    mark();
    background_on = 1'b1;
    run_channel(AFTER_RESET_CYCLES);
    background_on = 1'b0;
    drain();
    finish_transfers();
    read_expect(LM_REG_FLAGS, 32'h0, "after reset");
    read_expect(LM_REG_MASK, 32'(ALL_FLAGS), "after reset");
    read_expect(LM_REG_FLIT_COUNT, flits_counted, "after reset");
    read_expect(LM_REG_FRAME_COUNT, headers_counted, "after reset");
    read_expect(LM_REG_CREDIT_COUNT, credits_counted, "after reset");
    read_expect(LM_REG_CAPTURE_INFO, 32'h0, "after reset");
    read_expect(LM_REG_CREDIT_MODEL, credit_model_value(CREDITS, 0), "after reset");
    read_expect_cycle("after reset");
    finish_transfers();
    expect_quiet("after the reset in operation");

    if (alarm_rises != EXPECTED_ALARM_RISES || alarm_falls != EXPECTED_ALARM_FALLS ||
        resets_in_operation != 1 || slverrs != expected_slverrs || slverrs == 0)
      die($sformatf(
          "the vectors hold %0d alarm rises, %0d falls, %0d resets in operation, %0d PSLVERR answers (%0d asked for)",
          alarm_rises,
          alarm_falls,
          resets_in_operation,
          slverrs,
          expected_slverrs
          ));
    vector_mem[LGATE_WORD_MAGIC] = LGATE_MAGIC;
    vector_mem[LGATE_WORD_SEED] = LGATE_WORD_BITS'(seed);
    vector_mem[LGATE_WORD_CYCLES] = LGATE_WORD_BITS'(num_cycles);
    vector_mem[LGATE_WORD_READS] = LGATE_WORD_BITS'(reads);
    vector_mem[LGATE_WORD_SLVERRS] = LGATE_WORD_BITS'(slverrs);
    vector_mem[LGATE_WORD_ALARM_RISES] = LGATE_WORD_BITS'(alarm_rises);
    vector_mem[LGATE_WORD_ALARM_FALLS] = LGATE_WORD_BITS'(alarm_falls);
    vector_mem[LGATE_WORD_RESETS] = LGATE_WORD_BITS'(resets_in_operation);
    if ($value$plusargs("VECTORS_OUT=%s", out_path)) begin
      $writememh(out_path, vector_mem);
      $display("glint_link_gate_vectors: wrote %s", out_path);
    end
    $display(
        "glint_link_gate_vectors: seed %0d, %0d cycles, %0d reads answered, %0d PSLVERR answers, %0d transfers checked against the specification, alarm_o %0d rises and %0d falls, %0d reset in operation",
        seed, num_cycles, reads, slverrs, checked_transfers, alarm_rises, alarm_falls,
        resets_in_operation);
    loaded = 1'b1;
  end

endmodule
