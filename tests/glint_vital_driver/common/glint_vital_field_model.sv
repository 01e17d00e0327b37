// glint_vital_field_model: the field circuits behind glint_vital_driver. Each
// readback follows its drive a chosen number of whole cycles late, changing
// 30 % of the clock period after the edge, with optional synchronizer jitter
// and faults injected per output; it resets with the driver.
module glint_vital_field_model
  import glint_vital_model_pkg::*;
#(
    parameter int unsigned NUM_OUTPUTS  = 8,
    parameter int unsigned CLOCK_PERIOD = 10
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic [NUM_OUTPUTS-1:0] drive_i,
    output logic [NUM_OUTPUTS-1:0] readback_o
);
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

  typedef struct {
    int unsigned output_index;
    longint unsigned due_cycle;
    bit level;
  } change_t;

  // Settings hold across resets until changed.
  int unsigned latency[NUM_OUTPUTS];
  int unsigned jitter_percent;
  // Faults, cleared by reset and by clear_faults().
  vm_field_fault_e fault_kind[NUM_OUTPUTS];
  int unsigned cross_source[NUM_OUTPUTS];
  bit stuck_off_armed[NUM_OUTPUTS];
  bit stuck_off_active[NUM_OUTPUTS];
  bit missing_armed[NUM_OUTPUTS];
  bit missing_active[NUM_OUTPUTS];
  bit late_armed[NUM_OUTPUTS];
  bit late_on_rise[NUM_OUTPUTS];
  int unsigned late_lag[NUM_OUTPUTS];
  // Circuit state.
  bit level_q[NUM_OUTPUTS];
  bit last_drive_q[NUM_OUTPUTS];
  longint unsigned last_due_q[NUM_OUTPUTS];
  change_t pending_q[$];
  longint unsigned cycle_q;
  // drive edges seen since time 0, per output
  int unsigned edge_count[NUM_OUTPUTS];
  glint_tb_pkg::glint_rng rng;

  initial begin
    readback_o = '0;
    jitter_percent = 0;
    cycle_q = 0;
    foreach (latency[n]) begin
      latency[n] = 0;
      edge_count[n] = 0;
    end
    clear_state();
  end

  function automatic void clear_faults();
    foreach (fault_kind[n]) begin
      fault_kind[n] = FIELD_HEALTHY;
      cross_source[n] = n;
      stuck_off_armed[n] = 1'b0;
      stuck_off_active[n] = 1'b0;
      missing_armed[n] = 1'b0;
      missing_active[n] = 1'b0;
      late_armed[n] = 1'b0;
      late_on_rise[n] = 1'b0;
      late_lag[n] = 0;
    end
  endfunction

  function automatic void clear_state();
    clear_faults();
    pending_q.delete();
    foreach (level_q[n]) begin
      level_q[n] = 1'b0;
      last_drive_q[n] = 1'b0;
      last_due_q[n] = 0;
    end
  endfunction

  task automatic set_seed(input int unsigned seed);
    rng = new(seed ^ SEED_SALT);
  endtask

  function automatic int unsigned draw(input int unsigned lo, input int unsigned hi);
    if (rng == null) rng = new($urandom);
    return rng.range(lo, hi);
  endfunction

  function automatic void check_index(input int unsigned index);
    if (index >= NUM_OUTPUTS) $fatal(1, "glint_vital_field_model: no output %0d", index);
  endfunction

  function automatic void set_latency(input int unsigned index, input int unsigned cycles);
    check_index(index);
    latency[index] = cycles;
  endfunction

  function automatic void set_all_latencies(input int unsigned cycles);
    foreach (latency[n]) latency[n] = cycles;
  endfunction

  // The chance in 100 that a change resolves one cycle late.
  function automatic void set_jitter(input int unsigned percent);
    jitter_percent = percent;
  endfunction

  // A fault of the given kind from the cycle of the call (a call in the
  // first 30 % of a cycle acts in that cycle). source names the output that
  // a crossed readback follows.
  function automatic void inject(input int unsigned index, input vm_field_fault_e kind,
                                 input int unsigned source = 0);
    check_index(index);
    check_index(source);
    fault_kind[index] = kind;
    case (kind)
      FIELD_STUCK_OFF: stuck_off_armed[index] = 1'b1;
      FIELD_MISSING_PULSE: missing_armed[index] = 1'b1;
      FIELD_CROSSED: cross_source[index] = source;
      FIELD_HEALTHY: begin
        cross_source[index] = index;
        stuck_off_armed[index] = 1'b0;
        stuck_off_active[index] = 1'b0;
        missing_armed[index] = 1'b0;
        missing_active[index] = 1'b0;
      end
      default: ;
    endcase
  endfunction

  // The next edge of the given polarity reaches the synchronizer output
  // exactly lag cycles after the drive edge, without jitter.
  function automatic void late_edge(input int unsigned index, input bit on_rise,
                                    input int unsigned lag);
    check_index(index);
    if (lag < SYNC_CYCLES) $fatal(1, "glint_vital_field_model: a lag of %0d is impossible", lag);
    late_armed[index] = 1'b1;
    late_on_rise[index] = on_rise;
    late_lag[index] = lag;
  endfunction

  function automatic void schedule(input int unsigned index, input bit level);
    change_t change;
    longint unsigned due;
    int unsigned delay;
    delay = latency[index];
    if (late_armed[index] && late_on_rise[index] == level) begin
      delay = late_lag[index] - SYNC_CYCLES;
      late_armed[index] = 1'b0;
    end else if (jitter_percent != 0 && draw(0, PERCENT_ALL - 1) < jitter_percent) begin
      // the first stage resolves the change one clock late
      delay++;
    end
    due = cycle_q + longint'(delay);
    // A circuit does not reorder its own edges: a change never overtakes the
    // one before it, and two in one cycle leave the later level.
    if (due < last_due_q[index]) due = last_due_q[index];
    last_due_q[index] = due;
    change.output_index = index;
    change.due_cycle = due;
    change.level = level;
    pending_q.push_back(change);
  endfunction

  // The edges of one cycle, each scheduled on the outputs that follow it.
  function automatic void watch_drives();
    bit rose[NUM_OUTPUTS];
    bit fell[NUM_OUTPUTS];
    foreach (rose[n]) begin
      rose[n] = drive_i[n] === 1'b1 && !last_drive_q[n];
      fell[n] = drive_i[n] === 1'b0 && last_drive_q[n];
      if (rose[n] || fell[n]) edge_count[n]++;
    end
    foreach (rose[n]) begin
      if (rose[cross_source[n]]) begin
        if (stuck_off_armed[n]) begin
          stuck_off_armed[n]  = 1'b0;
          stuck_off_active[n] = 1'b1;
        end
        if (missing_armed[n]) begin
          missing_armed[n]  = 1'b0;
          missing_active[n] = 1'b1;
        end else if (!stuck_off_active[n]) begin
          schedule(n, 1'b1);
        end
      end else if (fell[cross_source[n]]) begin
        if (missing_active[n]) missing_active[n] = 1'b0;
        else schedule(n, 1'b0);
      end
    end
    foreach (last_drive_q[n]) last_drive_q[n] = drive_i[n] === 1'b1;
  endfunction

  function automatic void apply_changes();
    change_t kept[$];
    foreach (pending_q[i]) begin
      if (pending_q[i].due_cycle <= cycle_q)
        level_q[pending_q[i].output_index] = pending_q[i].level;
      else kept.push_back(pending_q[i]);
    end
    pending_q = kept;
  endfunction

  function automatic void drive_readback();
    foreach (level_q[n]) begin
      case (fault_kind[n])
        FIELD_OPEN: readback_o[n] = 1'b0;
        FIELD_STUCK_ON: readback_o[n] = 1'b1;
        default: readback_o[n] = level_q[n];
      endcase
    end
  endfunction

  // The field is reset with the driver: no change in flight, every circuit
  // de-energized and healthy.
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
