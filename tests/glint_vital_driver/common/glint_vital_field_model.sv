// glint_vital_field_model: the field circuits behind glint_vital_driver, one
// readback line per output and one for the master enable. Each line follows
// the circuits wired to it a chosen number of whole cycles late, changing 30 %
// of the clock period after the edge, with optional synchronizer jitter,
// circuit faults and wiring faults injected by the bench; it resets with the
// driver.
module glint_vital_field_model
  import glint_vital_model_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS  = 8,
    parameter int unsigned CLOCK_PERIOD = 10
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [NUM_OUTPUTS-1:0] drive_i,
    input  logic                   master_enable_i,
    output logic [NUM_OUTPUTS-1:0] readback_o,
    output logic                   master_readback_o
);
  // Lines 0 .. NUM_OUTPUTS - 1 read back the outputs, line MASTER_LINE the
  // master enable; a circuit has the number of its line.
  localparam int unsigned NUM_LINES = NUM_OUTPUTS + 1;
  localparam int unsigned MASTER_LINE = NUM_OUTPUTS;
  // The drive flops have settled this long after the edge.
  localparam int unsigned WATCH_DELAY = 1;
  // A readback changes at a fixed point inside the cycle, so that the first
  // synchronizer stage captures it at the edge that ends the cycle: the lag
  // is the latency plus the two synchronizer cycles.
  localparam int unsigned CHANGE_DELAY = CLOCK_PERIOD * 3 / 10;
  localparam int unsigned SYNC_CYCLES = 2;
  localparam int unsigned PERCENT_ALL = 100;
  // keeps the jitter stream apart from the BFMs' streams on one bench seed
  localparam bit [31:0] SEED_SALT = 32'hF1E1_D004;

  typedef bit [NUM_LINES-1:0] line_mask_t;

  typedef struct {
    int unsigned line;
    longint unsigned due_cycle;
    bit level;
  } change_t;

  // Settings hold across resets until changed.
  int unsigned latency[NUM_LINES];
  int unsigned jitter_percent;
  // Faults, cleared by reset and by clear_faults(). A line reads back the OR
  // of the circuits of its wiring mask: its own circuit when healthy,
  // another's when crossed, both when shorted (an energized wire wins).
  vm_field_fault_e fault_kind[NUM_LINES];
  line_mask_t wiring[NUM_LINES];
  // The lines in each kind of wiring fault, for the benches' cover points.
  line_mask_t crossed_lines;
  line_mask_t shorted_lines;
  line_mask_t master_shorted_lines;
  bit stuck_off_armed[NUM_LINES];
  bit stuck_off_active[NUM_LINES];
  bit missing_armed[NUM_LINES];
  bit missing_active[NUM_LINES];
  bit late_armed[NUM_LINES];
  bit late_on_rise[NUM_LINES];
  int unsigned late_lag[NUM_LINES];
  // Line state: the level it shows, the level of its wired circuits at the
  // latest watch, and the due cycle of its latest change.
  bit level_q[NUM_LINES];
  bit last_source_q[NUM_LINES];
  longint unsigned last_due_q[NUM_LINES];
  change_t pending_q[$];
  longint unsigned cycle_q;
  // drive edges seen since time 0, per circuit
  int unsigned edge_count[NUM_LINES];
  bit last_drive_q[NUM_LINES];
  glint_tb_pkg::glint_rng rng;

  initial begin
    readback_o = '0;
    master_readback_o = 1'b0;
    jitter_percent = 0;
    cycle_q = 0;
    foreach (latency[line]) begin
      latency[line] = 0;
      edge_count[line] = 0;
      last_drive_q[line] = 1'b0;
    end
    clear_state();
  end

  function automatic int unsigned master_line();
    return MASTER_LINE;
  endfunction

  function automatic line_mask_t own_line(input int unsigned line);
    return line_mask_t'(1) << line;
  endfunction

  function automatic void clear_faults();
    crossed_lines = '0;
    shorted_lines = '0;
    master_shorted_lines = '0;
    foreach (fault_kind[line]) begin
      fault_kind[line] = FIELD_HEALTHY;
      wiring[line] = own_line(line);
      stuck_off_armed[line] = 1'b0;
      stuck_off_active[line] = 1'b0;
      missing_armed[line] = 1'b0;
      missing_active[line] = 1'b0;
      late_armed[line] = 1'b0;
      late_on_rise[line] = 1'b0;
      late_lag[line] = 0;
    end
  endfunction

  function automatic void clear_state();
    clear_faults();
    pending_q.delete();
    foreach (level_q[line]) begin
      level_q[line] = 1'b0;
      last_source_q[line] = 1'b0;
      last_due_q[line] = 0;
    end
  endfunction

  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic int unsigned draw(input int unsigned lo, input int unsigned hi);
    if (rng == null) rng = new($urandom);
    return rng.range(lo, hi);
  endfunction

  function automatic void check_line(input int unsigned line);
    if (line >= NUM_LINES) $fatal(1, "glint_vital_field_model: no line %0d", line);
  endfunction

  function automatic void set_latency(input int unsigned line, input int unsigned cycles);
    check_line(line);
    latency[line] = cycles;
  endfunction

  // Every line, the master enable's too.
  function automatic void set_all_latencies(input int unsigned cycles);
    foreach (latency[line]) latency[line] = cycles;
  endfunction

  // The chance in 100 that a change resolves one cycle late.
  function automatic void set_jitter(input int unsigned percent);
    jitter_percent = percent;
  endfunction

  // A fault of the given kind from the cycle of the call (a call in the
  // first 30 % of a cycle acts in that cycle), on line index (master_line()
  // for the master enable). other names the second line of a wiring fault:
  // FIELD_CROSSED makes index follow other alone, FIELD_CROSSED_PAIR swaps
  // the two lines, FIELD_SHORTED_PAIR joins them, FIELD_SHORT_TO_MASTER joins
  // line index to the master enable's circuit (other unused).
  function automatic void inject(input int unsigned index, input vm_field_fault_e kind,
                                 input int unsigned other = 0);
    check_line(index);
    check_line(other);
    case (kind)
      FIELD_STUCK_OFF: stuck_off_armed[index] = 1'b1;
      FIELD_MISSING_PULSE: missing_armed[index] = 1'b1;
      FIELD_CROSSED: begin
        wiring[index] = own_line(other);
        crossed_lines = crossed_lines | own_line(index);
      end
      FIELD_CROSSED_PAIR: begin
        wiring[index] = own_line(other);
        wiring[other] = own_line(index);
        crossed_lines = crossed_lines | own_line(index) | own_line(other);
      end
      FIELD_SHORTED_PAIR: begin
        wiring[index] = own_line(index) | own_line(other);
        wiring[other] = own_line(index) | own_line(other);
        shorted_lines = shorted_lines | own_line(index) | own_line(other);
      end
      FIELD_SHORT_TO_MASTER: begin
        // both wires show the output's circuit or the cut-off
        wiring[index] = own_line(index) | own_line(MASTER_LINE);
        wiring[MASTER_LINE] = wiring[MASTER_LINE] | own_line(index);
        master_shorted_lines = master_shorted_lines | own_line(index) | own_line(MASTER_LINE);
      end
      FIELD_HEALTHY: begin
        wiring[index] = own_line(index);
        stuck_off_armed[index] = 1'b0;
        stuck_off_active[index] = 1'b0;
        missing_armed[index] = 1'b0;
        missing_active[index] = 1'b0;
      end
      default: ;
    endcase
    // the open and stuck-on kinds act on the line's level in drive_readback
    if (kind inside {FIELD_HEALTHY, FIELD_OPEN, FIELD_STUCK_OFF, FIELD_MISSING_PULSE,
                     FIELD_STUCK_ON}) begin
      fault_kind[index] = kind;
    end
  endfunction

  // The next edge of the given polarity reaches the synchronizer output
  // exactly lag cycles after the drive edge, without jitter.
  function automatic void late_edge(input int unsigned line, input bit on_rise,
                                    input int unsigned lag);
    check_line(line);
    if (lag < SYNC_CYCLES) $fatal(1, "glint_vital_field_model: a lag of %0d is impossible", lag);
    late_armed[line] = 1'b1;
    late_on_rise[line] = on_rise;
    late_lag[line] = lag;
  endfunction

  function automatic void schedule(input int unsigned line, input bit level);
    change_t change;
    longint unsigned due;
    int unsigned delay;
    delay = latency[line];
    if (late_armed[line] && late_on_rise[line] == level) begin
      delay = late_lag[line] - SYNC_CYCLES;
      late_armed[line] = 1'b0;
    end else if (jitter_percent != 0 && draw(0, PERCENT_ALL - 1) < jitter_percent) begin
      // the first stage resolves the change one clock late
      delay++;
    end
    due = cycle_q + longint'(delay);
    // A circuit does not reorder its own edges: a change never overtakes the
    // one before it, and two in one cycle leave the later level.
    if (due < last_due_q[line]) due = last_due_q[line];
    last_due_q[line] = due;
    change.line = line;
    change.due_cycle = due;
    change.level = level;
    pending_q.push_back(change);
  endfunction

  function automatic bit circuit_drive(input int unsigned circuit);
    return (circuit == MASTER_LINE) ? master_enable_i === 1'b1 : drive_i[circuit] === 1'b1;
  endfunction

  // The edges of one cycle on the wired circuits of each line, each
  // scheduled on that line.
  function automatic void watch_drives();
    foreach (last_drive_q[circuit]) begin
      if (circuit_drive(circuit) != last_drive_q[circuit]) edge_count[circuit]++;
      last_drive_q[circuit] = circuit_drive(circuit);
    end
    foreach (level_q[line]) begin
      bit source;
      source = 1'b0;
      for (int unsigned circuit = 0; circuit < NUM_LINES; circuit++) begin
        if (wiring[line][circuit] && circuit_drive(circuit)) source = 1'b1;
      end
      if (source && !last_source_q[line]) begin
        if (stuck_off_armed[line]) begin
          stuck_off_armed[line]  = 1'b0;
          stuck_off_active[line] = 1'b1;
        end
        if (missing_armed[line]) begin
          missing_armed[line]  = 1'b0;
          missing_active[line] = 1'b1;
        end else if (!stuck_off_active[line]) begin
          schedule(line, 1'b1);
        end
      end else if (!source && last_source_q[line]) begin
        if (missing_active[line]) missing_active[line] = 1'b0;
        else schedule(line, 1'b0);
      end
      last_source_q[line] = source;
    end
  endfunction

  function automatic void apply_changes();
    change_t kept[$];
    foreach (pending_q[i]) begin
      if (pending_q[i].due_cycle <= cycle_q) level_q[pending_q[i].line] = pending_q[i].level;
      else kept.push_back(pending_q[i]);
    end
    pending_q = kept;
  endfunction

  function automatic bit line_level(input int unsigned line);
    check_line(line);
    case (fault_kind[line])
      FIELD_OPEN: return 1'b0;
      FIELD_STUCK_ON: return 1'b1;
      default: return level_q[line];
    endcase
  endfunction

  function automatic void drive_readback();
    for (int unsigned line = 0; line < NUM_OUTPUTS; line++) readback_o[line] = line_level(line);
    master_readback_o = line_level(MASTER_LINE);
  endfunction

  // The field is reset with the driver: no change in flight, every circuit
  // de-energized, healthy and wired as built.
  always @(negedge rst_ni) begin
    clear_state();
    drive_readback();
  end

  initial begin
    forever begin
      @(posedge clk_i);
      cycle_q++;
      #(WATCH_DELAY);
      if (rst_ni === 1'b1) watch_drives();
      #(CHANGE_DELAY - WATCH_DELAY);
      if (rst_ni === 1'b1) apply_changes();
      drive_readback();
    end
  end

endmodule
